// Netlist SRAM macro pin checks

bind fakeram7_256x256 dv_ram_sp_checker #(
    .ADDR_W(8),
    .WIDTH (256)
) u_dv_ram_sp_checker (
    .clk      (clk),
    .ram_ce   (ce_in),
    .ram_we   (we_in),
    .ram_addr (addr_in),
    .ram_wdata(wd_in)
);

// SRAM wrapper pin checker

module dv_ram_sp_checker #(
    parameter int unsigned ADDR_W = 8,
    parameter int unsigned WIDTH  = 256
) (
    input logic              clk,
    input logic              ram_ce,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [ WIDTH-1:0] ram_wdata
);

  realtime                    edge_time = 0;
  realtime                    change_time = 0;
  logic    [ADDR_W+WIDTH+1:0] pins;
  logic    [ADDR_W+WIDTH+1:0] pins_seen;

  assign pins = {ram_ce, ram_we, ram_addr, ram_wdata};

  // Note when a macro input last moved. The body reads the pins, because a
  // block that reads none of its triggers never runs under Verilator.
  always @(pins) begin
    if (pins !== pins_seen) begin
      pins_seen   = pins;
      change_time = $realtime;
    end
  end

  // Flag a move since the previous rising edge, or after time 0 before the
  // first, that no edge made. The check runs ahead of the flops of this
  // edge, so their moves count for the next.
  always @(posedge clk) begin
    a_pins_on_edges :
    assert (change_time <= edge_time)
    else
      $error(
          "macro inputs moved at %0t, between the rising edges at %0t and %0t",
          change_time,
          edge_time,
          $realtime
      );
    edge_time = $realtime;
  end

endmodule

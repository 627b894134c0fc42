// Tile netlist reset from unknown state

module dv_pnr_tile_gate_tb;
  import dv_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 64;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   cmd_array_cmd_valid;
  logic                                   array_cmd_cmd_ready;
  logic        [ $bits(dv_eng_cmd_t)-1:0] cmd_array_cmd;
  logic                                   array_cmd_done_valid;
  // Data outputs may stay unknown while no command has run
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [$bits(dv_eng_done_t)-1:0] array_cmd_done;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   cmd_array_abort;
  logic                                   array_cmd_idle;
  logic                                   dma_spm_rd_valid;
  logic                                   spm_dma_rd_ready;
  logic        [ $bits(dv_spm_req_t)-1:0] dma_spm_rd_req;
  // Data outputs may stay unknown while no command has run
  /* verilator lint_off UNUSEDSIGNAL */
  dv_spm_rsp_t                            spm_dma_rd_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   dma_spm_wr_valid;
  logic                                   spm_dma_wr_ready;
  logic        [ $bits(dv_spm_req_t)-1:0] dma_spm_wr_req;
  // Data outputs may stay unknown while no command has run
  /* verilator lint_off UNUSEDSIGNAL */
  dv_spm_rsp_t                            spm_dma_wr_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   array_mux_aw_valid;
  logic                                   mux_array_aw_ready;
  logic                                   array_mux_w_valid;
  logic                                   mux_array_w_ready;
  logic                                   mux_array_b_valid;
  logic                                   array_mux_b_ready;
  logic        [   $bits(dv_axi_b_t)-1:0] mux_array_b;
  logic                                   array_regs_step;
  // Data outputs may stay unknown while no command has run
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  $bits(dv_axi_ax_t)-1:0] array_mux_aw;
  logic        [   $bits(dv_axi_w_t)-1:0] array_mux_w;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [                    10:0] control;
  int                                     errors;

  dv_pnr_tile dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cmd_array_cmd_valid (cmd_array_cmd_valid),
      .array_cmd_cmd_ready (array_cmd_cmd_ready),
      .cmd_array_cmd       (cmd_array_cmd),
      .array_cmd_done_valid(array_cmd_done_valid),
      .array_cmd_done      (array_cmd_done),
      .cmd_array_abort     (cmd_array_abort),
      .array_cmd_idle      (array_cmd_idle),
      .dma_spm_rd_valid    (dma_spm_rd_valid),
      .spm_dma_rd_ready    (spm_dma_rd_ready),
      .dma_spm_rd_req      (dma_spm_rd_req),
      .spm_dma_rd_rsp      (spm_dma_rd_rsp),
      .dma_spm_wr_valid    (dma_spm_wr_valid),
      .spm_dma_wr_ready    (spm_dma_wr_ready),
      .dma_spm_wr_req      (dma_spm_wr_req),
      .spm_dma_wr_rsp      (spm_dma_wr_rsp),
      .array_mux_aw_valid  (array_mux_aw_valid),
      .mux_array_aw_ready  (mux_array_aw_ready),
      .array_mux_aw        (array_mux_aw),
      .array_mux_w_valid   (array_mux_w_valid),
      .mux_array_w_ready   (mux_array_w_ready),
      .array_mux_w         (array_mux_w),
      .mux_array_b_valid   (mux_array_b_valid),
      .array_mux_b_ready   (array_mux_b_ready),
      .mux_array_b         (mux_array_b),
      .array_regs_step     (array_regs_step)
  );

  assign control = {
    array_cmd_cmd_ready,
    array_cmd_done_valid,
    array_cmd_idle,
    spm_dma_rd_ready,
    spm_dma_rd_rsp.rvalid,
    spm_dma_wr_ready,
    spm_dma_wr_rsp.wdone,
    array_mux_aw_valid,
    array_mux_w_valid,
    array_mux_b_ready,
    array_regs_step
  };

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Reset with every other input unknown, then idle with data still unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    cmd_array_cmd_valid = 1'bx;
    cmd_array_cmd = 'x;
    cmd_array_abort = 1'bx;
    dma_spm_rd_valid = 1'bx;
    dma_spm_rd_req = 'x;
    dma_spm_wr_valid = 1'bx;
    dma_spm_wr_req = 'x;
    mux_array_aw_ready = 1'bx;
    mux_array_w_ready = 1'bx;
    mux_array_b_valid = 1'bx;
    mux_array_b = 'x;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    cmd_array_cmd_valid = 1'b0;
    cmd_array_abort = 1'b0;
    dma_spm_rd_valid = 1'b0;
    dma_spm_wr_valid = 1'b0;
    mux_array_aw_ready = 1'b0;
    mux_array_w_ready = 1'b0;
    mux_array_b_valid = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        $display("error: control outputs %b at %0t", control, $time);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS: control outputs known after reset");
    end else begin
      $error("FAIL: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule

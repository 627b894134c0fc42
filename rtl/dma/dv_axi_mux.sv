// AXI4 master port mux

module dv_axi_mux
  import dv_pkg::*;
#(
    parameter bit TRAINING = 1'b0,
    parameter int unsigned W_ORDER_DEPTH = 32
) (
    input  logic       clk,
    input  logic       rst_n,
    // DMA
    input  dv_axi_ax_t dma_mux_ar,
    input  logic       dma_mux_ar_valid,
    output logic       mux_dma_ar_ready,
    output dv_axi_r_t  mux_dma_r,
    output logic       mux_dma_r_valid,
    input  logic       dma_mux_r_ready,
    input  dv_axi_ax_t dma_mux_aw,
    input  logic       dma_mux_aw_valid,
    output logic       mux_dma_aw_ready,
    input  dv_axi_w_t  dma_mux_w,
    input  logic       dma_mux_w_valid,
    output logic       mux_dma_w_ready,
    output dv_axi_b_t  mux_dma_b,
    output logic       mux_dma_b_valid,
    input  logic       dma_mux_b_ready,
    // Command processor
    input  dv_axi_ax_t cmd_mux_ar,
    input  logic       cmd_mux_ar_valid,
    output logic       mux_cmd_ar_ready,
    output dv_axi_r_t  mux_cmd_r,
    output logic       mux_cmd_r_valid,
    input  logic       cmd_mux_r_ready,
    input  dv_axi_ax_t cmd_mux_aw,
    input  logic       cmd_mux_aw_valid,
    output logic       mux_cmd_aw_ready,
    input  dv_axi_w_t  cmd_mux_w,
    input  logic       cmd_mux_w_valid,
    output logic       mux_cmd_w_ready,
    output dv_axi_b_t  mux_cmd_b,
    output logic       mux_cmd_b_valid,
    input  logic       cmd_mux_b_ready,
    // Drain to memory, training build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_axi_ax_t drain_mux_aw,
    input  logic       drain_mux_aw_valid,
    output logic       mux_drain_aw_ready,
    input  dv_axi_w_t  drain_mux_w,
    input  logic       drain_mux_w_valid,
    output logic       mux_drain_w_ready,
    output dv_axi_b_t  mux_drain_b,
    output logic       mux_drain_b_valid,
    input  logic       drain_mux_b_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // AXI4 master
    output dv_axi_ax_t mux_axi_ar,
    output logic       mux_axi_ar_valid,
    input  logic       axi_mux_ar_ready,
    input  dv_axi_r_t  axi_mux_r,
    input  logic       axi_mux_r_valid,
    output logic       mux_axi_r_ready,
    output dv_axi_ax_t mux_axi_aw,
    output logic       mux_axi_aw_valid,
    input  logic       axi_mux_aw_ready,
    output dv_axi_w_t  mux_axi_w,
    output logic       mux_axi_w_valid,
    input  logic       axi_mux_w_ready,
    input  dv_axi_b_t  axi_mux_b,
    input  logic       axi_mux_b_valid,
    output logic       mux_axi_b_ready
);

  localparam int unsigned MASTER_DMA = 0;
  localparam int unsigned MASTER_CMD = 1;
  localparam int unsigned MASTER_DRAIN = 2;

  // ---------------------------------------------------------------------------
  // AR, round robin

  logic       [1:0] ar_req;
  logic       [1:0] ar_grant;
  logic             ar_grant_index;
  logic             ar_grant_valid;
  logic             ar_fifo_ready;
  logic             ar_push;
  dv_axi_ax_t       ar_data;

  assign ar_req = {cmd_mux_ar_valid, dma_mux_ar_valid};
  assign ar_push = ar_grant_valid && ar_fifo_ready;
  assign ar_data = ar_grant_index ? cmd_mux_ar : dma_mux_ar;
  assign mux_dma_ar_ready = ar_fifo_ready && ar_grant[MASTER_DMA];
  assign mux_cmd_ar_ready = ar_fifo_ready && ar_grant[MASTER_CMD];

  dv_rr_arb #(
      .N(2)
  ) u_ar_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(ar_req),
      .advance(ar_push),
      .grant(ar_grant),
      .grant_index(ar_grant_index),
      .grant_valid(ar_grant_valid)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  dv_fifo #(
      .WIDTH($bits(dv_axi_ax_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_push),
      .in_ready(ar_fifo_ready),
      .in_data(ar_data),
      .out_valid(mux_axi_ar_valid),
      .out_ready(axi_mux_ar_ready),
      .out_data(mux_axi_ar),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // AW, round robin, with the W order recorded

  logic       [2:0] aw_req;
  logic       [2:0] aw_grant;
  logic       [1:0] aw_grant_index;
  logic             aw_grant_valid;
  logic             aw_fifo_ready;
  logic             order_ready;
  logic             aw_push;
  dv_axi_ax_t       aw_data;

  assign aw_req = {TRAINING && drain_mux_aw_valid, cmd_mux_aw_valid, dma_mux_aw_valid};
  assign aw_push = aw_grant_valid && aw_fifo_ready && order_ready;
  assign mux_dma_aw_ready = aw_fifo_ready && order_ready && aw_grant[MASTER_DMA];
  assign mux_cmd_aw_ready = aw_fifo_ready && order_ready && aw_grant[MASTER_CMD];
  assign mux_drain_aw_ready = TRAINING && aw_fifo_ready && order_ready && aw_grant[MASTER_DRAIN];

  always_comb begin
    case (aw_grant_index)
      2'(MASTER_CMD): aw_data = cmd_mux_aw;
      2'(MASTER_DRAIN): aw_data = drain_mux_aw;
      default: aw_data = dma_mux_aw;
    endcase
  end

  dv_rr_arb #(
      .N(3)
  ) u_aw_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(aw_req),
      .advance(aw_push),
      .grant(aw_grant),
      .grant_index(aw_grant_index),
      .grant_valid(aw_grant_valid)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  dv_fifo #(
      .WIDTH($bits(dv_axi_ax_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_push),
      .in_ready(aw_fifo_ready),
      .in_data(aw_data),
      .out_valid(mux_axi_aw_valid),
      .out_ready(axi_mux_aw_ready),
      .out_data(mux_axi_aw),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // W in AW order

  logic            order_valid;
  logic      [1:0] order_master;
  logic            w_fifo_ready;
  logic            w_sel_valid;
  dv_axi_w_t       w_sel;
  logic            w_push;

  /* verilator lint_off PINCONNECTEMPTY */
  dv_fifo #(
      .WIDTH(2),
      .DEPTH(W_ORDER_DEPTH)
  ) u_order_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_push),
      .in_ready(order_ready),
      .in_data(aw_grant_index),
      .out_valid(order_valid),
      .out_ready(w_push && w_sel.last),
      .out_data(order_master),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    case (order_master)
      2'(MASTER_CMD): begin
        w_sel = cmd_mux_w;
        w_sel_valid = cmd_mux_w_valid;
      end
      2'(MASTER_DRAIN): begin
        w_sel = drain_mux_w;
        w_sel_valid = TRAINING && drain_mux_w_valid;
      end
      default: begin
        w_sel = dma_mux_w;
        w_sel_valid = dma_mux_w_valid;
      end
    endcase
  end

  assign w_push = order_valid && w_sel_valid && w_fifo_ready;
  assign mux_dma_w_ready = order_valid && w_fifo_ready && (order_master == 2'(MASTER_DMA));
  assign mux_cmd_w_ready = order_valid && w_fifo_ready && (order_master == 2'(MASTER_CMD));
  assign mux_drain_w_ready = TRAINING && order_valid && w_fifo_ready &&
      (order_master == 2'(MASTER_DRAIN));

  /* verilator lint_off PINCONNECTEMPTY */
  dv_fifo #(
      .WIDTH($bits(dv_axi_w_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_push),
      .in_ready(w_fifo_ready),
      .in_data(w_sel),
      .out_valid(mux_axi_w_valid),
      .out_ready(axi_mux_w_ready),
      .out_data(mux_axi_w),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // R by ID

  logic      r_fifo_ready;
  logic      r_valid;
  dv_axi_r_t r_head;
  logic      r_to_dma;
  logic      r_to_cmd;

  // Take no R beat in reset, where the emptied FIFO would show ready
  assign mux_axi_r_ready = rst_n && r_fifo_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  dv_fifo #(
      .WIDTH($bits(dv_axi_r_t)),
      .DEPTH(2)
  ) u_r_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(axi_mux_r_valid && mux_axi_r_ready),
      .in_ready(r_fifo_ready),
      .in_data(axi_mux_r),
      .out_valid(r_valid),
      .out_ready(r_to_dma ? dma_mux_r_ready : (r_to_cmd ? cmd_mux_r_ready : 1'b1)),
      .out_data(r_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Sink an ID that no master owns, so the channel never locks
  assign r_to_dma = (r_head.id < AXI_ID_W'(DMA_RD_IDS));
  assign r_to_cmd = (r_head.id == ID_CMD_RD);
  assign mux_dma_r = r_head;
  assign mux_cmd_r = r_head;
  assign mux_dma_r_valid = r_valid && r_to_dma;
  assign mux_cmd_r_valid = r_valid && r_to_cmd;

  // ---------------------------------------------------------------------------
  // B by ID

  logic      b_fifo_ready;
  logic      b_valid;
  dv_axi_b_t b_head;
  logic      b_to_dma;
  logic      b_to_cmd;
  logic      b_to_drain;
  logic      b_ready;

  // Take no B response in reset
  assign mux_axi_b_ready = rst_n && b_fifo_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  dv_fifo #(
      .WIDTH($bits(dv_axi_b_t)),
      .DEPTH(2)
  ) u_b_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(axi_mux_b_valid && mux_axi_b_ready),
      .in_ready(b_fifo_ready),
      .in_data(axi_mux_b),
      .out_valid(b_valid),
      .out_ready(b_ready),
      .out_data(b_head),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign b_to_dma = (b_head.id < AXI_ID_W'(DMA_WR_IDS));
  assign b_to_cmd = (b_head.id == ID_CMD_WR);
  assign b_to_drain = TRAINING && (b_head.id == ID_DRAIN_WR);
  assign b_ready = b_to_dma ? dma_mux_b_ready : b_to_cmd ? cmd_mux_b_ready :
      b_to_drain ? drain_mux_b_ready : 1'b1;
  assign mux_dma_b = b_head;
  assign mux_cmd_b = b_head;
  assign mux_drain_b = b_head;
  assign mux_dma_b_valid = b_valid && b_to_dma;
  assign mux_cmd_b_valid = b_valid && b_to_cmd;
  assign mux_drain_b_valid = b_valid && b_to_drain;

endmodule

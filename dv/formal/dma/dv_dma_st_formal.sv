// DMA write ID formal harness

module dv_dma_st_formal
  import dv_pkg::*;
  import dv_dma_pkg::*;
#(
    parameter int unsigned WR_IDS = 4,
    localparam int unsigned ID_W = $clog2(WR_IDS)
) (
    input logic                          clk,
    input logic                          new_valid,
    input dv_dma_burst_t                 new_burst,
    input logic          [DMA_SLOTS-1:0] kill,
    input logic                          abort,
    input logic                          aw_ready,
    input logic                          w_ready,
    input logic                          b_valid,
    input logic          [     ID_W-1:0] b_pick,
    input logic          [          1:0] b_resp,
    input logic          [          1:0] rd_ready
);

  // Scratchpad read latency of the model, and AW order depth
  localparam int unsigned RD_LATENCY = 3;
  localparam int unsigned ORDER_W = $clog2(WR_IDS) + 1;

  // The harness makes the asynchronous reset from a flop
  logic rst_n;
  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic split_valid_q;
  dv_dma_burst_t split_burst_q;
  logic split_ready;
  dv_axi_ax_t aw;
  logic aw_valid;
  dv_axi_w_t w;
  logic w_valid;
  dv_axi_b_t b;
  logic b_ready;
  dv_spm_req_t [1:0] rd_req;
  logic [1:0] rd_valid;
  dv_spm_rsp_t [1:0] rd_rsp;
  logic [1:0] rd_pipe_q[RD_LATENCY];
  logic [WR_IDS-1:0] out_q;
  logic [WR_IDS-1:0] written_q;
  logic [ID_W-1:0] order_q[WR_IDS];
  logic [ORDER_W-1:0] order_count_q;
  logic aw_fire;
  logic w_last_fire;
  logic b_fire;

  // Offer bursts at will, each held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (!split_valid_q || split_ready) begin
      split_valid_q <= new_valid;
      split_burst_q <= new_burst;
    end
  end

  dv_dma_st #(
      .WR_IDS(WR_IDS)
  ) u_st (
      .clk                 (clk),
      .rst_n               (rst_n),
      .split_st_valid      (split_valid_q),
      .st_split_ready      (split_ready),
      .split_burst         (split_burst_q),
      .slot_err_kill       (kill),
      .abort               (abort),
      .st_slot_drop        (),
      .st_slot_retire      (),
      .st_slot_err         (),
      .st_idle             (),
      .dma_mux_aw          (aw),
      .dma_mux_aw_valid    (aw_valid),
      .mux_dma_aw_ready    (aw_ready),
      .dma_mux_w           (w),
      .dma_mux_w_valid     (w_valid),
      .mux_dma_w_ready     (w_ready),
      .mux_dma_b           (b),
      .mux_dma_b_valid     (b_valid),
      .dma_mux_b_ready     (b_ready),
      .dma_spm_rd_req      (rd_req),
      .dma_spm_rd_req_valid(rd_valid),
      .spm_dma_rd_req_ready(rd_ready),
      .spm_dma_rd_rsp      (rd_rsp)
  );

  // Scratchpad model: every accepted read returns after a fixed latency, in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < RD_LATENCY; i++) begin
        rd_pipe_q[i] <= '0;
      end
    end else begin
      rd_pipe_q[0] <= rd_valid & rd_ready;
      for (int i = 1; i < RD_LATENCY; i++) begin
        rd_pipe_q[i] <= rd_pipe_q[i-1];
      end
    end
  end

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      rd_rsp[p] = '0;
      rd_rsp[p].rvalid = rd_pipe_q[RD_LATENCY-1][p];
    end
  end

  // Memory model: W beats follow AW order, and B comes only after a burst's last W beat
  assign aw_fire = aw_valid && aw_ready;
  assign w_last_fire = w_valid && w_ready && w.last;
  assign b_fire = b_valid && b_ready;
  assign b.id = AXI_ID_W'(b_pick);
  assign b.resp = b_resp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      written_q <= '0;
      order_count_q <= '0;
    end else begin
      for (int i = 0; i < WR_IDS; i++) begin
        if (aw_fire && aw.id == AXI_ID_W'(i)) begin
          out_q[i] <= 1'b1;
        end else if (b_fire && b_pick == ID_W'(i)) begin
          out_q[i] <= 1'b0;
        end
        if (b_fire && b_pick == ID_W'(i)) begin
          written_q[i] <= 1'b0;
        end else if (w_last_fire && order_q[0] == ID_W'(i)) begin
          written_q[i] <= 1'b1;
        end
      end
      order_count_q <= order_count_q + ORDER_W'(aw_fire) - ORDER_W'(w_last_fire);
    end
  end

  // Keep the IDs of bursts whose W data is not complete, in AW order
  always_ff @(posedge clk) begin
    for (int i = 0; i < WR_IDS; i++) begin
      if (w_last_fire) begin
        if (i + 1 < WR_IDS) begin
          order_q[i] <= order_q[i+1];
        end
        if (aw_fire && ORDER_W'(i + 1) == order_count_q) begin
          order_q[i] <= aw.id[ID_W-1:0];
        end
      end else if (aw_fire && ORDER_W'(i) == order_count_q) begin
        order_q[i] <= aw.id[ID_W-1:0];
      end
    end
  end

  a_assume_w_after_aw :
  assume property (@(posedge clk) !rst_n || !w_valid || !w_ready || order_count_q != '0);

  a_assume_b_after_w :
  assume property (@(posedge clk) !rst_n || !b_valid || (out_q[b_pick] && written_q[b_pick]));

  // Issue IDs inside the range only, and none with a burst outstanding
  a_id_in_range :
  assert property (@(posedge clk) !rst_n || !aw_valid || aw.id < AXI_ID_W'(WR_IDS));

  a_id_fresh :
  assert property (@(posedge clk) !rst_n || !aw_fire || !out_q[aw.id[ID_W-1:0]]);

endmodule

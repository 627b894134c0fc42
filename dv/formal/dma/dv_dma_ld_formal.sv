// DMA read ID formal harness

module dv_dma_ld_formal
  import dv_pkg::*;
  import dv_dma_pkg::*;
#(
    parameter int unsigned RD_IDS = 4,
    localparam int unsigned ID_W = $clog2(RD_IDS)
) (
    input logic                      clk,
    input logic                      new_valid,
    input dv_dma_burst_t             new_burst,
    input dv_dma_ld_place_t          new_place,
    input logic          [DMA_SLOTS-1:0] kill,
    input logic                      abort,
    input logic                      ar_ready,
    input logic                      r_valid,
    input logic          [ID_W-1:0]  r_pick,
    input logic          [     1:0]  r_resp,
    input logic          [     1:0] wr_ready
);

  // The harness makes the asynchronous reset from a flop
  logic rst_n;
  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  logic split_valid_q;
  dv_dma_burst_t split_burst_q;
  dv_dma_ld_place_t split_place_q;
  logic split_ready;
  dv_axi_ax_t ar;
  logic ar_valid;
  dv_axi_r_t r;
  logic r_ready;
  dv_spm_rsp_t [1:0] wr_rsp;
  logic [RD_IDS-1:0] out_q;
  logic [DMA_BEATS_W:0] left_q[RD_IDS];
  logic ar_fire;
  logic r_fire;

  // Offer bursts at will, each held until taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (!split_valid_q || split_ready) begin
      split_valid_q <= new_valid;
      split_burst_q <= new_burst;
      split_place_q <= new_place;
    end
  end

  dv_dma_ld #(
      .RD_IDS(RD_IDS)
  ) u_ld (
      .clk                 (clk),
      .rst_n               (rst_n),
      .split_ld_valid      (split_valid_q),
      .ld_split_ready      (split_ready),
      .split_burst         (split_burst_q),
      .split_ld_place      (split_place_q),
      .slot_err_kill       (kill),
      .abort               (abort),
      .ld_slot_drop        (),
      .ld_slot_retire      (),
      .ld_slot_err         (),
      .ld_slot_writing     (),
      .ld_idle             (),
      .dma_mux_ar          (ar),
      .dma_mux_ar_valid    (ar_valid),
      .mux_dma_ar_ready    (ar_ready),
      .mux_dma_r           (r),
      .mux_dma_r_valid     (r_valid),
      .dma_mux_r_ready     (r_ready),
      .dma_spm_wr_req      (),
      .dma_spm_wr_req_valid(),
      .spm_dma_wr_req_ready(wr_ready),
      .spm_dma_wr_rsp      (wr_rsp)
  );

  assign wr_rsp = '0;

  // Memory model: R beats only for bursts in flight, last on the burst's last beat
  assign ar_fire = ar_valid && ar_ready;
  assign r_fire = r_valid && r_ready;
  assign r.id = AXI_ID_W'(r_pick);
  assign r.data = '0;
  assign r.resp = r_resp;
  assign r.last = (left_q[r_pick] == (DMA_BEATS_W + 1)'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
      for (int i = 0; i < RD_IDS; i++) begin
        left_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < RD_IDS; i++) begin
        if (ar_fire && ar.id == AXI_ID_W'(i)) begin
          out_q[i]  <= 1'b1;
          left_q[i] <= (DMA_BEATS_W + 1)'(ar.len) + 1'b1;
        end else if (r_fire && r_pick == ID_W'(i)) begin
          out_q[i]  <= !r.last;
          left_q[i] <= left_q[i] - 1'b1;
        end
      end
    end
  end

  a_assume_r_in_flight :
  assume property (@(posedge clk) !rst_n || !r_valid || out_q[r_pick]);

  // Issue IDs inside the range only, and none with a burst outstanding
  a_id_in_range :
  assert property (@(posedge clk) !rst_n || !ar_valid || ar.id < AXI_ID_W'(RD_IDS));

  a_id_fresh :
  assert property (@(posedge clk) !rst_n || !ar_fire || !out_q[ar.id[ID_W-1:0]]);

endmodule

// Ring fetch and descriptor buffer

module dv_cmd_fetch
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ring registers
    input logic [AXI_ADDR_W-1:6] regs_fetch_ring_base,
    input logic [RING_IDX_W-1:0] regs_fetch_ring_mask,
    input logic [  RING_IDX_W:0] regs_fetch_ring_entries,
    input logic [RING_IDX_W-1:0] regs_fetch_tail,
    input logic [RING_IDX_W-1:0] regs_fetch_head_masked,

    // Sequencer control
    input  logic                            job_fetch_flush,
    output logic                            fetch_job_idle,
    output logic [AXI_ADDR_W-1:RING_SPAN_W] fetch_job_base_hi,
    output logic [AXI_ADDR_W-1:RING_SPAN_W] fetch_job_base_hi_inc,

    // AXI read through the mux
    output dv_axi_ax_t cmd_mux_ar,
    output logic       cmd_mux_ar_valid,
    input  logic       mux_cmd_ar_ready,
    // Beats of the one read ID arrive in order, so ID and LAST are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_axi_r_t  mux_cmd_r,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       mux_cmd_r_valid,
    output logic       cmd_mux_r_ready,

    // Descriptors in ring order
    output logic                      fetch_dec_valid,
    input  logic                      dec_fetch_ready,
    output dv_desc_t                  fetch_dec_desc,
    output logic     [RING_IDX_W-1:0] fetch_dec_index,
    output logic     [           1:0] fetch_dec_resp
);

  localparam int unsigned LANES = 4;
  localparam int unsigned LANE_W = DESC_W / LANES;
  localparam int unsigned META_W = RING_IDX_W + 2;

  logic [RING_IDX_W-1:0] fetch_ptr_q;
  logic [RING_IDX_W-1:0] fetch_rptr_q;
  logic [FETCH_CNT_W-1:0] fetch_pending_q;
  logic fetch_ar_valid_q;
  dv_axi_ax_t fetch_ar_q;
  logic fetch_ar_carry_q;

  logic [RING_IDX_W-1:0] fetch_avail;
  logic [RING_IDX_W:0] fetch_to_end;
  logic [6:0] fetch_to_page;
  logic [5:0] fetch_page_beat;
  logic [FETCH_CNT_W-1:0] buf_count;
  logic [FETCH_CNT_W:0] fetch_credit;
  logic [BURST_W-1:0] fetch_beats_head;
  logic [BURST_W-1:0] fetch_beats_run;
  logic [BURST_W-1:0] fetch_beats;
  logic [BURST_W-1:0] fetch_beats_q;
  logic fetch_flush_q;
  logic fetch_hold;
  logic fetch_hold_q;
  logic [RING_IDX_W-1:0] fetch_ptr_now;
  logic [BURST_W-1:0] fetch_beats_now;
  logic fetch_issue;
  logic [RING_IDX_W:0] fetch_addr_mid;
  logic [AXI_ADDR_W-1:RING_SPAN_W] fetch_base_hi_q;
  logic [AXI_ADDR_W-1:RING_SPAN_W] fetch_base_hi_inc_q;

  logic r_fire;
  logic buf_push;
  logic buf_meta_valid;

  // The buffer FIFOs move in lockstep and room is reserved before each AR
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LANES-1:0] buf_lane_ready;
  logic [LANES-1:0] buf_lane_valid;
  logic buf_meta_ready;
  logic [FETCH_CNT_W-1:0] buf_lane_count[LANES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic [META_W-1:0] buf_meta_out;

  // Free buffer room
  assign fetch_credit = (FETCH_CNT_W + 1)'(FETCH_DEPTH) - buf_count - fetch_pending_q;

  // Ring limit from the pointer
  assign fetch_avail = (regs_fetch_tail - fetch_ptr_q) & regs_fetch_ring_mask;
  assign fetch_to_end = regs_fetch_ring_entries - {1'b0, fetch_ptr_q};
  assign fetch_page_beat = regs_fetch_ring_base[11:6] + fetch_ptr_q[5:0];
  assign fetch_to_page = 7'(PAGE_BEATS) - {1'b0, fetch_page_beat};

  // Burst length: the ring limit and free buffer room. The first burst after the hold is sized
  // from HEAD in parallel, from the decoded ring registers, and picked late.
  assign fetch_beats_head = dv_cmd_burst_min(
      dv_cmd_ring_limit(
          regs_fetch_head_masked,
          regs_fetch_tail,
          regs_fetch_ring_mask,
          regs_fetch_ring_entries,
          regs_fetch_ring_base[11:6]
      ),
      dv_cmd_burst_clamp(
          (RING_IDX_W + 1)'(fetch_credit))
  );
  assign fetch_beats_run = dv_cmd_burst_min(
      dv_cmd_burst_min(
          dv_cmd_burst_clamp({1'b0, fetch_avail}), dv_cmd_burst_clamp(fetch_to_end)
      ),
      dv_cmd_burst_min(
          dv_cmd_burst_clamp(
              (RING_IDX_W + 1)'(fetch_to_page)
          ),
          dv_cmd_burst_clamp(
              (RING_IDX_W + 1)'(fetch_credit)))
  );

  // Hold the fetcher one cycle past the flush. An RWS write that is checked in the last
  // stopped cycle lands one cycle later, at the end of the hold.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_flush_q <= 1'b1;
      fetch_hold_q  <= 1'b1;
    end else begin
      fetch_flush_q <= job_fetch_flush;
      fetch_hold_q  <= fetch_hold;
    end
  end

  assign fetch_hold = job_fetch_flush || fetch_flush_q;

  // Start from the registers in the first cycle after the hold. The pointer copy misses a
  // write that lands at the end of the hold, and the first AR must issue in this cycle.
  assign fetch_ptr_now = fetch_hold_q ? regs_fetch_head_masked : fetch_ptr_q;
  assign fetch_beats = fetch_hold_q ? fetch_beats_head : fetch_beats_run;

  // Register the length; it is stale only in the cycle after an issue, when the AR still
  // waits. It is cleared while held, since the pointer may still take a new HEAD then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beats_q <= '0;
    end else if (fetch_hold) begin
      fetch_beats_q <= '0;
    end else begin
      fetch_beats_q <= fetch_beats;
    end
  end

  assign fetch_beats_now = fetch_hold_q ? fetch_beats_head : fetch_beats_q;
  assign fetch_issue = !fetch_hold && !fetch_ar_valid_q && (fetch_beats_now != '0);

  // Keep the ring base above the index bits, and its increment, in registers. They load
  // through the hold and the cycle after it, so they are current from the first AR on, and
  // the AR picks one of them at the output by the carry out of the index bits.
  always_ff @(posedge clk) begin
    if (fetch_hold || fetch_hold_q) begin
      fetch_base_hi_q <= regs_fetch_ring_base[AXI_ADDR_W-1:RING_SPAN_W];
      fetch_base_hi_inc_q <= regs_fetch_ring_base[AXI_ADDR_W-1:RING_SPAN_W] + 1'b1;
    end
  end

  assign fetch_job_base_hi = fetch_base_hi_q;
  assign fetch_job_base_hi_inc = fetch_base_hi_inc_q;

  // Entry address: the low ring base bits plus the index
  assign fetch_addr_mid = {1'b0, regs_fetch_ring_base[RING_SPAN_W-1:6]} + {1'b0, fetch_ptr_now};

  // Hold the AR until the mux takes it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ar_valid_q <= 1'b0;
    end else if (fetch_issue) begin
      fetch_ar_valid_q <= 1'b1;
    end else if (mux_cmd_ar_ready) begin
      fetch_ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_issue) begin
      fetch_ar_q.id <= ID_CMD_RD;
      fetch_ar_q.addr <= {
        {(AXI_ADDR_W - RING_SPAN_W) {1'b0}}, fetch_addr_mid[RING_IDX_W-1:0], 6'd0
      };
      fetch_ar_q.len <= AXI_LEN_W'(fetch_beats_now - 1'b1);
      fetch_ar_q.size <= 3'd6;
      fetch_ar_q.burst <= 2'b01;
      fetch_ar_carry_q <= fetch_addr_mid[RING_IDX_W];
    end
  end

  // Fill in the upper address bits by the carry
  always_comb begin
    cmd_mux_ar = fetch_ar_q;
    cmd_mux_ar.addr[AXI_ADDR_W-1:RING_SPAN_W] = fetch_ar_carry_q ? fetch_base_hi_inc_q :
        fetch_base_hi_q;
  end

  assign cmd_mux_ar_valid = fetch_ar_valid_q;

  // Room is reserved at issue, so R beats are always taken
  assign cmd_mux_r_ready = 1'b1;
  assign r_fire = mux_cmd_r_valid;
  assign buf_push = r_fire && !job_fetch_flush;

  // Advance the fetch and return pointers; reload from HEAD while flushing and after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr_q <= '0;
      fetch_rptr_q <= '0;
      fetch_pending_q <= '0;
    end else begin
      if (fetch_issue) begin
        fetch_ptr_q <= (fetch_ptr_now + RING_IDX_W'(fetch_beats_now)) & regs_fetch_ring_mask;
      end else if (fetch_hold || fetch_hold_q) begin
        fetch_ptr_q <= regs_fetch_head_masked;
      end
      if (fetch_hold || fetch_hold_q) begin
        fetch_rptr_q <= regs_fetch_head_masked;
      end else if (r_fire) begin
        fetch_rptr_q <= (fetch_rptr_q + 1'b1) & regs_fetch_ring_mask;
      end
      if (fetch_issue || r_fire) begin
        fetch_pending_q <= fetch_pending_q + (fetch_issue ? FETCH_CNT_W'(fetch_beats_now) : '0) -
            (r_fire ? FETCH_CNT_W'(1) : '0);
      end
    end
  end

  // Descriptor buffer, stored as four lanes and the ring index with the response
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    dv_fifo #(
        .WIDTH(LANE_W),
        .DEPTH(FETCH_DEPTH)
    ) u_buf_lane (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(buf_push),
        .in_ready(buf_lane_ready[l]),
        .in_data(mux_cmd_r.data[l*LANE_W+:LANE_W]),
        .out_valid(buf_lane_valid[l]),
        .out_ready(dec_fetch_ready && fetch_dec_valid),
        .out_data(fetch_dec_desc[l*LANE_W+:LANE_W]),
        .count(buf_lane_count[l])
    );
  end

  dv_fifo #(
      .WIDTH(META_W),
      .DEPTH(FETCH_DEPTH)
  ) u_buf_meta (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(buf_push),
      .in_ready(buf_meta_ready),
      .in_data({fetch_rptr_q, mux_cmd_r.resp}),
      .out_valid(buf_meta_valid),
      .out_ready(dec_fetch_ready && fetch_dec_valid),
      .out_data(buf_meta_out),
      .count(buf_count)
  );

  assign fetch_dec_valid = buf_meta_valid;
  assign fetch_dec_index = buf_meta_out[META_W-1:2];
  assign fetch_dec_resp  = buf_meta_out[1:0];
  assign fetch_job_idle  = !fetch_ar_valid_q && (fetch_pending_q == '0) && !buf_meta_valid;

endmodule

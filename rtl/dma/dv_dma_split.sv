// DMA burst splitter

module dv_dma_split
  import dv_pkg::*;
  import dv_dma_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    // Segments in
    input  logic                             walk_split_valid,
    output logic                             split_walk_ready,
    input  dv_dma_seg_t                      walk_split_seg,
    // Kill per slot
    input  logic             [DMA_SLOTS-1:0] slot_err_kill,
    input  logic                             abort,
    // Bursts out, to the load or the store side
    output logic                             split_ld_valid,
    input  logic                             ld_split_ready,
    output logic                             split_st_valid,
    input  logic                             st_split_ready,
    output dv_dma_burst_t                    split_burst,
    output dv_dma_ld_place_t                 split_ld_place,
    // Slot accounting
    output dv_dma_slot_evt_t                 split_slot_burst,
    output dv_dma_slot_evt_t                 split_slot_walked,
    output logic                             split_idle
);

  localparam int unsigned PAGE_W = 12;
  localparam int unsigned PAGE_BEATS_W = PAGE_W - DMA_OFS_W;
  localparam int unsigned HIGH_LSB = DMA_SEG_W;

  logic                                     seg_valid_q;
  dv_dma_seg_t                              seg_q;
  logic                                     seg_first_q;
  logic                                     out_valid_q;
  dv_dma_burst_t                            out_burst_q;
  dv_dma_ld_place_t                         out_place_q;

  logic                                     out_free;
  logic                                     seg_killed;
  logic                                     split_abort_q;
  logic                                     emit;
  logic                                     seg_done;
  logic             [        DMA_OFS_W-1:0] beat_ofs;
  logic             [       PAGE_BEATS_W:0] page_beats;
  logic             [        DMA_BEATS_W:0] burst_beats_max;
  logic             [        DMA_BURST_W:0] burst_cap;
  logic             [      DMA_BURST_W-1:0] burst_len;
  logic             [      DMA_BEATS_W-1:0] burst_beats_m1;
  logic             [             PAGE_W:0] page_next;
  logic             [    HIGH_LSB-1:PAGE_W] mid_up;
  logic                                     mid_wrap;
  logic             [AXI_ADDR_W-1:HIGH_LSB] seg_high_up_q;
  logic             [       AXI_ADDR_W-1:0] mem_next;
  logic signed      [                  6:0] place_skew;
  logic             [      DMA_BURST_W-1:0] place_end;
  dv_dma_ld_place_t                         place_next;

  assign out_free = !out_valid_q || (out_burst_q.store ? st_split_ready : ld_split_ready);
  // Drop segments of killed slots, and under abort from its second cycle on; a burst sent in
  // the first cycle of an abort is dropped by the load or store side
  assign seg_killed = slot_err_kill[seg_q.slot] || split_abort_q;

  // Size the burst: 32 beats at most, never past a 4 KiB page
  assign beat_ofs = seg_q.mem_addr[DMA_OFS_W-1:0];
  assign page_beats = (PAGE_BEATS_W + 1)'(2 ** PAGE_BEATS_W) -
      (PAGE_BEATS_W + 1)'(seg_q.mem_addr[PAGE_W-1:DMA_OFS_W]);
  assign burst_beats_max = (page_beats > (PAGE_BEATS_W + 1)'(AXI_MAX_BEATS)) ?
      (DMA_BEATS_W + 1)'(AXI_MAX_BEATS) : (DMA_BEATS_W + 1)'(page_beats);
  assign burst_cap = {burst_beats_max, {DMA_OFS_W{1'b0}}} - (DMA_BURST_W + 1)'(beat_ofs);
  assign seg_done = (seg_q.len <= DMA_SEG_W'(burst_cap));
  assign burst_len = seg_done ? DMA_BURST_W'(seg_q.len) : DMA_BURST_W'(burst_cap);
  assign burst_beats_m1 = DMA_BEATS_W'(((DMA_BURST_W + 1)'(beat_ofs) +
      (DMA_BURST_W + 1)'(burst_len) - 1'b1) >> DMA_OFS_W);

  // Step the address within its page, and let the page carry select the incremented upper
  // bits. A segment spans at most 1 MiB, so the bits above DMA_SEG_W step at most once in a
  // segment, and their increment is formed when the segment is taken.
  assign page_next = (PAGE_W + 1)'(seg_q.mem_addr[PAGE_W-1:0]) + (PAGE_W + 1)'(burst_len);
  assign mid_up = seg_q.mem_addr[HIGH_LSB-1:PAGE_W] + 1'b1;
  assign mid_wrap = (seg_q.mem_addr[HIGH_LSB-1:PAGE_W] == '1);
  assign mem_next = {
    (page_next[PAGE_W] && mid_wrap) ? seg_high_up_q : seg_q.mem_addr[AXI_ADDR_W-1:HIGH_LSB],
    page_next[PAGE_W] ? mid_up : seg_q.mem_addr[HIGH_LSB-1:PAGE_W],
    page_next[PAGE_W-1:0]
  };

  // Place beat 0 of a load burst against the scratchpad words. This is formed here and
  // registered with the burst, because the load side copies it into any of its read contexts.
  assign place_skew = 7'(seg_q.spm_addr[DMA_WORD_OFS_W-1:0]) - 7'(seg_q.mem_addr[DMA_OFS_W-1:0]);
  assign place_end = DMA_BURST_W'(seg_q.spm_addr[DMA_WORD_OFS_W-1:0]) + burst_len - 1'b1;
  assign place_next.widx = DMA_WIDX_W'(place_skew >>> DMA_WORD_OFS_W);
  assign place_next.word = seg_q.spm_addr[SPM_ADDR_W-1:DMA_WORD_OFS_W] +
      SPM_WADDR_W'(signed'(place_skew >>> DMA_WORD_OFS_W));
  assign place_next.wlast = DMA_WORDS_W'(place_end >> DMA_WORD_OFS_W);
  assign place_next.first_ofs = seg_q.spm_addr[DMA_WORD_OFS_W-1:0];
  assign place_next.last_ofs = place_end[DMA_WORD_OFS_W-1:0];
  assign place_next.rot = place_skew[DMA_WORD_OFS_W-1:0];

  assign emit = seg_valid_q && !seg_killed && out_free;
  assign split_walk_ready = !seg_valid_q || seg_killed || (emit && seg_done);

  // Hold the segment and walk it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_valid_q   <= 1'b0;
      split_abort_q <= 1'b0;
    end else begin
      if (split_walk_ready) begin
        seg_valid_q <= walk_split_valid;
      end
      split_abort_q <= abort;
    end
  end

  always_ff @(posedge clk) begin
    if (split_walk_ready && walk_split_valid) begin
      seg_q <= walk_split_seg;
      seg_high_up_q <= walk_split_seg.mem_addr[AXI_ADDR_W-1:HIGH_LSB] + 1'b1;
      seg_first_q <= 1'b1;
    end else if (emit) begin
      seg_q.mem_addr <= mem_next;
      seg_q.spm_addr <= seg_q.spm_addr + SPM_ADDR_W'(burst_len);
      seg_q.len <= seg_q.len - DMA_SEG_W'(burst_len);
      seg_first_q <= 1'b0;
    end
  end

  // Register the burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      out_burst_q.mem_addr <= seg_q.mem_addr;
      out_burst_q.spm_addr <= seg_q.spm_addr;
      out_burst_q.len <= burst_len;
      out_burst_q.beats_m1 <= burst_beats_m1;
      out_burst_q.seg_first <= seg_first_q;
      out_burst_q.slot <= seg_q.slot;
      out_burst_q.store <= seg_q.store;
      out_place_q <= place_next;
    end
  end

  assign split_ld_valid = out_valid_q && !out_burst_q.store;
  assign split_st_valid = out_valid_q && out_burst_q.store;
  assign split_burst = out_burst_q;
  assign split_ld_place = out_place_q;

  // Count the burst for its slot, and mark the slot's walk complete
  assign split_slot_burst.valid = emit;
  assign split_slot_burst.slot = seg_q.slot;
  assign split_slot_walked.valid = emit && seg_done && seg_q.desc_last;
  assign split_slot_walked.slot = seg_q.slot;

  assign split_idle = !seg_valid_q && !out_valid_q;

endmodule

// DMA load path

module dv_dma_ld
  import dv_pkg::*;
  import dv_dma_pkg::*;
#(
    parameter int unsigned WR_DEPTH = 2,
    parameter int unsigned RD_IDS = DMA_RD_IDS,
    parameter int unsigned RD_BEATS = DMA_RD_BEATS,
    parameter int unsigned RD_MARGIN = DMA_RD_MARGIN,
    parameter int unsigned RD_SAMPLES = DMA_RD_SAMPLES
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Load bursts as placed by the splitter; the other burst fields serve the store side
    input  logic                             split_ld_valid,
    output logic                             ld_split_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_dma_burst_t                    split_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dv_dma_ld_place_t                 split_ld_place,
    // Slot control
    input  logic             [DMA_SLOTS-1:0] slot_err_kill,
    input  logic                             abort,
    output dv_dma_slot_evt_t                 ld_slot_drop,
    output dv_dma_slot_evt_t                 ld_slot_retire,
    output dv_dma_err_evt_t                  ld_slot_err,
    output logic             [DMA_SLOTS-1:0] ld_slot_writing,
    output logic                             ld_idle,
    // AXI read
    output dv_axi_ax_t                       dma_mux_ar,
    output logic                             dma_mux_ar_valid,
    input  logic                             mux_dma_ar_ready,
    input  dv_axi_r_t                        mux_dma_r,
    input  logic                             mux_dma_r_valid,
    output logic                             dma_mux_r_ready,
    // Scratchpad writes
    output dv_spm_req_t      [          1:0] dma_spm_wr_req,
    output logic             [          1:0] dma_spm_wr_req_valid,
    input  logic             [          1:0] spm_dma_wr_req_ready,
    input  dv_spm_rsp_t      [          1:0] spm_dma_wr_rsp
);

  localparam int unsigned ID_W = $clog2(RD_IDS);
  localparam int unsigned BEATS_W = $clog2(RD_BEATS + 1);
  localparam int unsigned OUT_W = $clog2(RD_IDS * (2 ** DMA_BEATS_W) + 1);
  localparam int unsigned TRIP_W = BEATS_W;
  localparam int unsigned SAMPLE_W = $clog2(RD_SAMPLES);
  localparam logic [TRIP_W-1:0] TRIP_MAX = '1;
  localparam logic [BEATS_W:0] CAP_MAX = (BEATS_W + 1)'(RD_BEATS);
  localparam int unsigned CARRY_W = DMA_CARRY_BYTES * 8;
  localparam int unsigned WR_COUNT_W = 8;
  localparam int unsigned WR_SEQ_W = 8;
  localparam int unsigned WR_FIFO_COUNT_W = $clog2(WR_DEPTH + 1);
  localparam logic [RD_IDS-1:0] ID_ONE = 1;

  // Burst context, one per read ID
  typedef struct packed {
    logic [DMA_WIDX_W-1:0]     widx;
    logic [SPM_WADDR_W-1:0]    word;
    logic [DMA_WORDS_W-1:0]    wlast;
    logic [DMA_WORD_OFS_W-1:0] first_ofs;
    logic [DMA_WORD_OFS_W-1:0] last_ofs;
    logic [DMA_WORD_OFS_W-1:0] rot;
    logic [DMA_SLOT_W-1:0]     slot;
    logic [AXI_ADDR_W-1:0]     addr;
  } ld_ctx_t;

  // ---------------------------------------------------------------------------
  // AR issue

  logic       [    RD_IDS-1:0] id_busy_q;
  logic       [      ID_W-1:0] id_free;
  logic                        id_avail;
  logic                        ar_killed;
  logic                        ld_abort_q;
  logic                        ar_issue;
  logic                        ar_fifo_ready;
  logic       [           1:0] ar_fifo_count;
  dv_axi_ax_t                  ar_req;
  ld_ctx_t                     ar_ctx;
  logic       [    RD_IDS-1:0] id_release;
  logic       [     OUT_W-1:0] beats_out_q;
  logic       [   BEATS_W-1:0] beats_cap_q;
  logic                        beats_fit;
  logic                        beats_oldest;
  logic       [DMA_SLOT_W-1:0] issue_slot_q;
  logic       [     OUT_W-1:0] older_beats_q;
  logic                        r_older;

  // Pick the lowest free ID
  always_comb begin
    id_free = '0;
    for (int i = RD_IDS - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = ID_W'(i);
      end
    end
  end

  assign id_avail = (id_busy_q != '1);

  // Hold a burst back until its beats fit under the cap on read beats in flight. The memory may
  // return ready bursts of different IDs in any order, so a backlog deeper than the round trip
  // needs would let the bursts of a younger descriptor overtake the last ones of an older one.
  // A burst of the oldest descriptor with reads in flight has nothing to overtake, so it waits
  // only for an ID.
  assign beats_oldest = (split_burst.slot == issue_slot_q) ? (older_beats_q == '0) : (beats_out_q == '0);
  assign beats_fit = beats_oldest ||
      (((OUT_W + 1)'(beats_out_q) + (OUT_W + 1)'(split_burst.beats_m1)) < (OUT_W + 1)'(beats_cap_q));

  // Drop bursts of killed slots, and under abort from its second cycle on. In the first cycle
  // of an abort a burst that could issue is dropped instead, so the abort reaches the issue
  // and the drop but not the handshake with the splitter.
  assign ar_killed = slot_err_kill[split_burst.slot] || ld_abort_q;
  assign ld_split_ready = ar_killed || (id_avail && beats_fit && ar_fifo_ready);
  assign ar_issue = split_ld_valid && !ar_killed && !abort && id_avail && beats_fit && ar_fifo_ready;

  assign ld_slot_drop.valid = split_ld_valid &&
      (ar_killed || (abort && id_avail && beats_fit && ar_fifo_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_abort_q <= 1'b0;
    end else begin
      ld_abort_q <= abort;
    end
  end
  assign ld_slot_drop.slot = split_burst.slot;

  // Request the burst from its first byte
  assign ar_req.id = AXI_ID_W'(id_free);
  assign ar_req.addr = split_burst.mem_addr;
  assign ar_req.len = AXI_LEN_W'(split_burst.beats_m1);
  assign ar_req.size = AXI_SIZE_BEAT;
  assign ar_req.burst = AXI_BURST_INCR;

  // Take the burst's placement as the splitter registered it
  assign ar_ctx.widx = split_ld_place.widx;
  assign ar_ctx.word = split_ld_place.word;
  assign ar_ctx.wlast = split_ld_place.wlast;
  assign ar_ctx.first_ofs = split_ld_place.first_ofs;
  assign ar_ctx.last_ofs = split_ld_place.last_ofs;
  assign ar_ctx.rot = split_ld_place.rot;
  assign ar_ctx.slot = split_burst.slot;
  assign ar_ctx.addr = split_burst.mem_addr;

  dv_fifo #(
      .WIDTH($bits(dv_axi_ax_t)),
      .DEPTH(2)
  ) u_ar_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(ar_issue),
      .in_ready(ar_fifo_ready),
      .in_data(ar_req),
      .out_valid(dma_mux_ar_valid),
      .out_ready(mux_dma_ar_ready),
      .out_data(dma_mux_ar),
      .count(ar_fifo_count)
  );

  // Track busy IDs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      id_busy_q <= (id_busy_q | (ar_issue ? (ID_ONE << id_free) : '0)) & ~id_release;
    end
  end

  // ---------------------------------------------------------------------------
  // R accept and context update

  logic                     r_take;
  logic                     l1_valid_q;
  logic                     l1_advance;
  logic    [AXI_DATA_W-1:0] l1_data_q;
  logic    [   CARRY_W-1:0] l1_carry_q;
  ld_ctx_t                  l1_ctx_q;
  logic                     l1_last_q;
  logic    [           1:0] l1_resp_q;
  logic    [      ID_W-1:0] l1_id_q;
  ld_ctx_t                  ctx_rd     [RD_IDS];
  logic    [   CARRY_W-1:0] carry_rd   [RD_IDS];
  logic    [      ID_W-1:0] r_id;

  assign r_id = mux_dma_r.id[ID_W-1:0];
  assign dma_mux_r_ready = !l1_valid_q || l1_advance;
  assign r_take = mux_dma_r_valid && dma_mux_r_ready;

  // Count read beats in flight: added at AR issue, removed with each R beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_out_q <= '0;
    end else if (ar_issue || r_take) begin
      beats_out_q <= beats_out_q - OUT_W'(r_take) +
          (ar_issue ? (OUT_W'(split_burst.beats_m1) + 1'b1) : '0);
    end
  end

  // Count the read beats in flight of descriptors before the one issuing. When a new descriptor
  // issues its first burst, every beat in flight is older.
  assign r_older = r_take && (ctx_rd[r_id].slot != issue_slot_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot_q  <= '0;
      older_beats_q <= '0;
    end else if (ar_issue && (split_burst.slot != issue_slot_q)) begin
      issue_slot_q  <= split_burst.slot;
      older_beats_q <= beats_out_q - OUT_W'(r_take);
    end else if (r_older) begin
      older_beats_q <= older_beats_q - 1'b1;
    end
  end

  // Time one burst at a time from AR issue to its first R beat
  logic                trip_busy_q;
  logic [    ID_W-1:0] trip_id_q;
  logic [  TRIP_W-1:0] trip_time_q;
  logic                trip_done;
  logic [SAMPLE_W-1:0] trip_count_q;
  logic [  TRIP_W-1:0] trip_min_q;
  logic [  TRIP_W-1:0] trip_max_q;
  logic [  TRIP_W-1:0] trip_low;
  logic [  TRIP_W-1:0] trip_high;
  logic                trip_first;
  logic                cap_set_q;
  logic                group_done_q;
  logic [   BEATS_W:0] cap_trip;
  logic [   BEATS_W:0] cap_group;

  assign trip_done = trip_busy_q && r_take && (r_id == trip_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_busy_q <= 1'b0;
    end else if (trip_done || (!trip_busy_q && ar_issue)) begin
      trip_busy_q <= !trip_busy_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!trip_busy_q && ar_issue) begin
      trip_id_q <= id_free;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_time_q <= '0;
    end else if (!trip_busy_q) begin
      trip_time_q <= '0;
    end else if (trip_time_q != TRIP_MAX) begin
      trip_time_q <= trip_time_q + 1'b1;
    end
  end

  // Keep the shortest and longest trip of each group of samples
  assign trip_first = (trip_count_q == '0);
  assign trip_low   = (trip_first || (trip_time_q < trip_min_q)) ? trip_time_q : trip_min_q;
  assign trip_high  = (trip_first || (trip_time_q > trip_max_q)) ? trip_time_q : trip_max_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trip_count_q <= '0;
      trip_min_q   <= '0;
      trip_max_q   <= '0;
      group_done_q <= 1'b0;
    end else begin
      group_done_q <= trip_done && (trip_count_q == SAMPLE_W'(RD_SAMPLES - 1));
      if (trip_done) begin
        trip_count_q <= trip_count_q + 1'b1;
        trip_min_q   <= trip_low;
        trip_max_q   <= trip_high;
      end
    end
  end

  // Set the cap a margin above the mid-point of the group's shortest and longest trip, in the
  // cycle after the group's last trip. Queueing in the memory lengthens the longest trip by about
  // the backlog, so the cap adds half the backlog and the backlog settles near twice the margin.
  // The shortest trip alone would set a cap near the margin whenever the latency varies between
  // bursts. The first trip after reset sets the cap at once, to keep the first loads shallow.
  assign cap_trip = (BEATS_W + 1)'(trip_time_q) + (BEATS_W + 1)'(RD_MARGIN);
  assign cap_group = (BEATS_W + 1)'(({1'b0, trip_min_q} + {1'b0, trip_max_q}) >> 1) +
      (BEATS_W + 1)'(RD_MARGIN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_set_q   <= 1'b0;
      beats_cap_q <= BEATS_W'(RD_BEATS);
    end else if (group_done_q) begin
      beats_cap_q <= (cap_group < CAP_MAX) ? BEATS_W'(cap_group) : BEATS_W'(RD_BEATS);
    end else if (trip_done && !cap_set_q) begin
      cap_set_q   <= 1'b1;
      beats_cap_q <= (cap_trip < CAP_MAX) ? BEATS_W'(cap_trip) : BEATS_W'(RD_BEATS);
    end
  end

  // Keep one context per ID: set at AR, stepped by two words per beat. The lowest free ID's
  // context takes every load burst on offer, issued or not, to keep the issue decision off its
  // enable. A free ID's context is never read, and the issued ID's is set in its issue cycle.
  // The busy test covers the cycles with every ID busy, in which the pick reads 0.
  for (genvar i = 0; i < RD_IDS; i++) begin : g_ctx
    ld_ctx_t ctx_q;
    logic [CARRY_W-1:0] carry_q;

    always_ff @(posedge clk) begin
      if (split_ld_valid && !id_busy_q[i] && (id_free == ID_W'(i))) begin
        ctx_q <= ar_ctx;
      end else if (r_take && (r_id == ID_W'(i))) begin
        ctx_q.widx <= ctx_q.widx + DMA_WIDX_W'(2);
        ctx_q.word <= ctx_q.word + SPM_WADDR_W'(2);
      end
      if (r_take && (r_id == ID_W'(i))) begin
        carry_q <= mux_dma_r.data[AXI_DATA_W-1-:CARRY_W];
      end
    end

    assign ctx_rd[i]   = ctx_q;
    assign carry_rd[i] = carry_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid_q <= 1'b0;
    end else if (dma_mux_r_ready) begin
      l1_valid_q <= mux_dma_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      l1_data_q  <= mux_dma_r.data;
      l1_carry_q <= carry_rd[r_id];
      l1_ctx_q   <= ctx_rd[r_id];
      l1_last_q  <= mux_dma_r.last;
      l1_resp_q  <= mux_dma_r.resp;
      l1_id_q    <= r_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Align the beat to scratchpad words

  localparam int unsigned WIN_W = 4 * SPM_WORD_W;

  logic        [       WIN_W-1:0] l1_window;
  logic        [3*SPM_WORD_W-1:0] l1_shifted;
  dv_spm_req_t [             2:0] l1_word;
  logic        [             2:0] l1_word_valid;

  assign l1_window  = {{SPM_WORD_W{1'b0}}, l1_data_q, l1_carry_q, 8'h00};
  assign l1_shifted = (3 * SPM_WORD_W)'(l1_window >> ((SPM_WORD_BYTES - 32'(l1_ctx_q.rot)) * 8));

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      logic [DMA_WIDX_W-1:0] index;
      index = l1_ctx_q.widx + DMA_WIDX_W'(i);
      l1_word_valid[i] = !index[DMA_WIDX_W-1] &&
          (index[DMA_WIDX_W-2:0] <= l1_ctx_q.wlast) && ((i < 2) || l1_last_q);
      l1_word[i].addr = l1_ctx_q.word + SPM_WADDR_W'(i);
      l1_word[i].write = 1'b1;
      l1_word[i].data = l1_shifted[i*SPM_WORD_W+:SPM_WORD_W];
      l1_word[i].mask = '1;
      if (index == '0) begin
        l1_word[i].mask = l1_word[i].mask & ('1 << l1_ctx_q.first_ofs);
      end
      if (index == DMA_WIDX_W'(l1_ctx_q.wlast)) begin
        l1_word[i].mask = l1_word[i].mask & ('1 >> (DMA_WORD_OFS_W'(SPM_WORD_BYTES - 1) - l1_ctx_q.last_ofs));
      end

      // Zero the bytes outside the mask, which may hold no transfer's data
      for (int j = 0; j < SPM_WORD_BYTES; j++) begin
        if (!l1_word[i].mask[j]) begin
          l1_word[i].data[j*8+:8] = 8'h00;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hand words to the two write ports, up to two words of spill between beats

  logic                                              l2_valid_q;
  dv_spm_req_t [           2:0]                      l2_word_q;
  logic        [           1:0]                      l2_word_valid_q;
  logic        [DMA_SLOT_W-1:0]                      l2_slot_q;
  logic                                              l2_last_q;
  logic        [           1:0]                      l2_resp_q;
  logic        [      ID_W-1:0]                      l2_id_q;
  logic        [AXI_ADDR_W-1:0]                      l2_addr_q;
  logic        [           1:0]                      spill_count_q;
  dv_spm_req_t [           1:0]                      spill_q;
  logic        [           1:0][     DMA_SLOT_W-1:0] spill_slot_q;

  logic                                              l2_drop;
  logic                                              l2_error;
  logic                                              l2_try;
  logic                                              l2_advance;
  logic        [           1:0]                      l2_words_q;
  logic        [           1:0]                      l2_count;
  logic        [           2:0]                      total;
  logic        [           2:0]                      taken;
  logic        [           1:0]                      avail;
  logic        [           2:0]                      push_total;
  logic        [           1:0]                      spill_next_count;
  logic                                              wr_one;
  logic                                              wr_two;
  logic                                              fit;
  logic        [           1:0]                      wr_push;
  dv_spm_req_t [           1:0]                      wr_push_data;
  dv_spm_req_t [           5:0]                      queue;
  logic        [           7:0][     DMA_SLOT_W-1:0] queue_slot;
  dv_spm_req_t [           1:0]                      spill_next;
  logic        [           1:0][     DMA_SLOT_W-1:0] spill_slot_next;
  logic        [           1:0][     DMA_SLOT_W-1:0] wr_push_slot;
  logic        [           1:0]                      wr_fifo_ready;
  logic        [           1:0][WR_FIFO_COUNT_W-1:0] wr_fifo_count;

  assign l1_advance = !l2_valid_q || l2_advance;

  // Drop beats of killed slots, and under abort from its second cycle on. A beat taken in
  // the first cycle of an abort is not written either, because the abort stops the write
  // ports.
  assign l2_error = l2_resp_q[1];
  assign l2_drop = slot_err_kill[l2_slot_q] || ld_abort_q || l2_error;
  assign l2_try = l2_valid_q;
  assign l2_count = l2_drop ? 2'd0 : l2_words_q;

  // Line up the spill, then the beat's words
  always_comb begin
    dv_spm_req_t [2:0] beat;
    beat = l2_word_q;
    if (!l2_word_valid_q[0]) begin
      beat = {l2_word_q[2], l2_word_q[2], l2_word_q[1]};
      if (!l2_word_valid_q[1]) begin
        beat = {l2_word_q[2], l2_word_q[2], l2_word_q[2]};
      end
    end
    case (spill_count_q)
      2'd1: queue = {beat[2], beat[2], beat, spill_q[0]};
      2'd2: queue = {beat[2], beat, spill_q};
      default: queue = {beat[2], beat[2], beat[2], beat};
    endcase
  end

  // Tag each queued word with its slot
  always_comb begin
    queue_slot = {8{l2_slot_q}};
    if (spill_count_q != 2'd0) begin
      queue_slot[0] = spill_slot_q[0];
    end
    if (spill_count_q == 2'd2) begin
      queue_slot[1] = spill_slot_q[1];
    end
  end

  assign avail = 2'(wr_fifo_ready[0]) + 2'(wr_fifo_ready[1]);

  // Take the beat when all but two words fit, else move spill words alone
  assign total = 3'(spill_count_q) + (l2_try ? 3'(l2_count) : 3'd0);
  assign fit = (total <= 3'(avail) + 3'd2);
  assign l2_advance = l2_try && fit;
  assign taken = fit ? total : 3'(spill_count_q);
  assign push_total = (taken < 3'(avail)) ? taken : 3'(avail);
  assign spill_next_count = abort ? 2'd0 : 2'(taken - push_total);
  assign spill_next = {queue[push_total+3'd1], queue[push_total]};
  assign spill_slot_next = {queue_slot[push_total+3'd1], queue_slot[push_total]};

  // Push the first queued word to the first ready port, and the second one when both are
  // ready. This equals pushing min(taken, avail) words, formed without the fit decision.
  assign wr_one = (spill_count_q != 2'd0) || (l2_try && (l2_count != 2'd0));
  assign wr_two = (3'(spill_count_q) + (l2_try ? 3'(l2_count) : 3'd0)) >= 3'd2;

  always_comb begin
    wr_push = '0;
    wr_push_data = {queue[1], queue[0]};
    wr_push_slot = {queue_slot[1], queue_slot[0]};
    if (!abort) begin
      if (wr_fifo_ready[0]) begin
        wr_push[0] = wr_one;
        wr_push[1] = wr_fifo_ready[1] && wr_two;
      end else begin
        wr_push[1] = wr_fifo_ready[1] && wr_one;
        wr_push_data[1] = queue[0];
        wr_push_slot[1] = queue_slot[0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l2_valid_q <= 1'b0;
      spill_count_q <= '0;
    end else begin
      if (l1_advance) begin
        l2_valid_q <= l1_valid_q;
      end
      spill_count_q <= spill_next_count;
    end
  end

  always_ff @(posedge clk) begin
    if (l1_valid_q && l1_advance) begin
      l2_word_q <= l1_word;
      l2_word_valid_q <= l1_word_valid[1:0];
      l2_words_q <= 2'(l1_word_valid[0]) + 2'(l1_word_valid[1]) + 2'(l1_word_valid[2]);
      l2_slot_q <= l1_ctx_q.slot;
      l2_last_q <= l1_last_q;
      l2_resp_q <= l1_resp_q;
      l2_id_q <= l1_id_q;
      l2_addr_q <= l1_ctx_q.addr;
    end
    if (spill_next_count != '0) begin
      spill_q <= spill_next;
      spill_slot_q <= spill_slot_next;
    end
  end

  // Retire the burst with its last beat
  assign id_release = (l2_advance && l2_last_q) ? (ID_ONE << l2_id_q) : '0;
  assign ld_slot_retire.valid = l2_advance && l2_last_q;
  assign ld_slot_retire.slot = l2_slot_q;
  assign ld_slot_err.valid = l2_advance && l2_error;
  assign ld_slot_err.slot = l2_slot_q;
  assign ld_slot_err.code = (l2_resp_q == AXI_RESP_DECERR) ? ERR_DMA_RD_DECERR : ERR_DMA_RD_SLVERR;
  assign ld_slot_err.addr = l2_addr_q;

  // Write port queues. From the second cycle of an abort a queued word is dropped unless the
  // port already saw it and has not taken it yet, so that no new write starts under abort.
  logic [1:0] wr_wait_q;
  logic [1:0] wr_hide;
  logic [1:0] wr_out_valid;
  logic [1:0] wr_drop;

  for (genvar p = 0; p < 2; p++) begin : g_wr
    dv_fifo #(
        .WIDTH($bits(dv_spm_req_t)),
        .DEPTH(WR_DEPTH)
    ) u_wr_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(wr_push[p]),
        .in_ready(wr_fifo_ready[p]),
        .in_data(wr_push_data[p]),
        .out_valid(wr_out_valid[p]),
        .out_ready(spm_dma_wr_req_ready[p] || wr_hide[p]),
        .out_data(dma_spm_wr_req[p]),
        .count(wr_fifo_count[p])
    );

    assign wr_hide[p] = ld_abort_q && !wr_wait_q[p];
    assign wr_drop[p] = wr_out_valid[p] && wr_hide[p];
    assign dma_spm_wr_req_valid[p] = wr_out_valid[p] && !wr_hide[p];
  end

  // Note each word the ports saw and did not take
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_wait_q <= '0;
    end else begin
      wr_wait_q <= dma_spm_wr_req_valid & ~spm_dma_wr_req_ready;
    end
  end

  // Count words taken and not yet committed
  logic [WR_COUNT_W-1:0] wr_count_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_count_q <= '0;
    end else begin
      wr_count_q <= wr_count_q
          + ((l2_advance && !abort) ? WR_COUNT_W'(l2_count) : '0)
          - (abort ? WR_COUNT_W'(spill_count_q) : '0)
          - WR_COUNT_W'(wr_drop[0]) - WR_COUNT_W'(wr_drop[1])
          - WR_COUNT_W'(spm_dma_wr_rsp[0].wdone) - WR_COUNT_W'(spm_dma_wr_rsp[1].wdone);
    end
  end

  // Number each port's writes and count its commits, which wdone reports in write order. The
  // words dropped under abort are the youngest on their port, so their numbers are given back.
  logic [1:0][WR_SEQ_W-1:0] wr_seq_q;
  logic [1:0][WR_SEQ_W-1:0] wr_done_seq_q;
  logic [1:0][WR_SEQ_W-1:0] wr_open_next;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_seq_q <= '0;
      wr_done_seq_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        wr_seq_q[p] <= wr_seq_q[p] + WR_SEQ_W'(wr_push[p]) - WR_SEQ_W'(wr_drop[p]);
        wr_done_seq_q[p] <= wr_done_seq_q[p] + WR_SEQ_W'(spm_dma_wr_rsp[p].wdone);
      end
    end
  end

  // Count the words of each port still to commit after this cycle
  for (genvar p = 0; p < 2; p++) begin : g_open
    assign wr_open_next[p] = wr_seq_q[p] + WR_SEQ_W'(wr_push[p]) - WR_SEQ_W'(wr_drop[p]) -
        wr_done_seq_q[p] - WR_SEQ_W'(spm_dma_wr_rsp[p].wdone);
  end

  // Keep each slot's latest write number per port, until wdone counts past it
  logic [DMA_SLOTS-1:0][1:0][WR_SEQ_W-1:0] slot_seq_q;
  logic [DMA_SLOTS-1:0][1:0] slot_pend_q;
  logic [DMA_SLOTS-1:0] slot_spill;
  for (genvar i = 0; i < DMA_SLOTS; i++) begin : g_slot_wr
    for (genvar p = 0; p < 2; p++) begin : g_port
      logic slot_push;
      logic [WR_SEQ_W-1:0] slot_ahead;
      logic slot_dropped;

      assign slot_push = wr_push[p] && (wr_push_slot[p] == DMA_SLOT_W'(i));
      assign slot_ahead = slot_seq_q[i][p] - wr_done_seq_q[p];

      // Under abort, release a slot whose latest word on the port is no longer open
      assign slot_dropped = ld_abort_q &&
          ((slot_ahead - WR_SEQ_W'(spm_dma_wr_rsp[p].wdone)) >= wr_open_next[p]);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_pend_q[i][p] <= 1'b0;
        end else if (slot_push) begin
          slot_pend_q[i][p] <= 1'b1;
        end else if (slot_dropped || (slot_ahead < WR_SEQ_W'(spm_dma_wr_rsp[p].wdone))) begin
          slot_pend_q[i][p] <= 1'b0;
        end
      end

      always_ff @(posedge clk) begin
        if (slot_push) begin
          slot_seq_q[i][p] <= wr_seq_q[p];
        end
      end
    end

    assign slot_spill[i] = ((spill_count_q != 2'd0) && (spill_slot_q[0] == DMA_SLOT_W'(i))) ||
        ((spill_count_q == 2'd2) && (spill_slot_q[1] == DMA_SLOT_W'(i)));
    assign ld_slot_writing[i] = slot_spill[i] || (slot_pend_q[i] != '0);
  end

  assign ld_idle = (id_busy_q == '0) && (ar_fifo_count == '0) && !l1_valid_q && !l2_valid_q &&
      (spill_count_q == '0) && (wr_count_q == '0) && (wr_fifo_count[0] == '0) &&
      (wr_fifo_count[1] == '0);

endmodule

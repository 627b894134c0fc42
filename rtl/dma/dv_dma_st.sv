// DMA store path

module dv_dma_st
  import dv_pkg::*;
  import dv_dma_pkg::*;
#(
    parameter int unsigned RD_DEPTH = 12,
    parameter int unsigned WR_IDS   = DMA_WR_IDS
) (
    input  logic                             clk,
    input  logic                             rst_n,
    // Store bursts; the direction flag serves the splitter
    input  logic                             split_st_valid,
    output logic                             st_split_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_dma_burst_t                    split_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    // Slot control
    input  logic             [DMA_SLOTS-1:0] slot_err_kill,
    input  logic                             abort,
    output dv_dma_slot_evt_t                 st_slot_drop,
    output dv_dma_slot_evt_t                 st_slot_retire,
    output dv_dma_err_evt_t                  st_slot_err,
    output logic                             st_idle,
    // AXI write
    output dv_axi_ax_t                       dma_mux_aw,
    output logic                             dma_mux_aw_valid,
    input  logic                             mux_dma_aw_ready,
    output dv_axi_w_t                        dma_mux_w,
    output logic                             dma_mux_w_valid,
    input  logic                             mux_dma_w_ready,
    input  dv_axi_b_t                        mux_dma_b,
    input  logic                             mux_dma_b_valid,
    output logic                             dma_mux_b_ready,
    // Scratchpad reads
    output dv_spm_req_t      [          1:0] dma_spm_rd_req,
    output logic             [          1:0] dma_spm_rd_req_valid,
    input  logic             [          1:0] spm_dma_rd_req_ready,
    input  dv_spm_rsp_t      [          1:0] spm_dma_rd_rsp
);

  localparam int unsigned ID_W = $clog2(WR_IDS);
  localparam int unsigned CREDIT_W = $clog2(RD_DEPTH + 1);
  localparam int unsigned WIN_W = 3 * SPM_WORD_W;

  // ---------------------------------------------------------------------------
  // AW issue

  logic             [    WR_IDS-1:0] id_busy_q;
  logic             [      ID_W-1:0] id_free;
  logic                              id_avail;
  logic             [    WR_IDS-1:0] id_release;
  logic                              aw_killed;
  logic                              aw_room;
  logic                              st_abort_q;
  logic                              aw_issue;
  logic                              aw_fifo_ready;
  logic             [           1:0] aw_fifo_count;
  logic                              rdq_ready;
  dv_axi_ax_t                        aw_req;
  dv_dma_st_burst_t                  aw_burst;
  logic             [DMA_SLOT_W-1:0] id_slot_q     [WR_IDS];
  logic             [AXI_ADDR_W-1:0] id_addr_q     [WR_IDS];
  logic                              aw_skip;
  logic             [          11:0] aw_spm_end;
  logic             [   DMA_OFS_W:0] aw_skew;
  logic             [ DMA_OFS_W-1:0] aw_mem_end;

  // Pick the lowest free ID
  always_comb begin
    id_free = '0;
    for (int i = WR_IDS - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = ID_W'(i);
      end
    end
  end

  assign id_avail = (id_busy_q != '1);
  // Drop bursts of killed slots, and under abort from its second cycle on. In the first cycle
  // of an abort a burst that could issue is dropped instead.
  assign aw_killed = slot_err_kill[split_burst.slot] || st_abort_q;
  assign aw_room = id_avail && aw_fifo_ready && rdq_ready;
  assign st_split_ready = aw_killed || aw_room;
  assign aw_issue = split_st_valid && !aw_killed && !abort && aw_room;

  assign st_slot_drop.valid = split_st_valid && (aw_killed || (abort && aw_room));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_abort_q <= 1'b0;
    end else begin
      st_abort_q <= abort;
    end
  end
  assign st_slot_drop.slot = split_burst.slot;

  assign aw_req.id = AXI_ID_W'(id_free);
  assign aw_req.addr = split_burst.mem_addr;
  assign aw_req.len = AXI_LEN_W'(split_burst.beats_m1);
  assign aw_req.size = AXI_SIZE_BEAT;
  assign aw_req.burst = AXI_BURST_INCR;

  // Skip the word that the previous burst of the segment already read
  assign aw_skip = !split_burst.seg_first && (split_burst.spm_addr[DMA_WORD_OFS_W-1:0] != '0);
  assign aw_spm_end = 12'(split_burst.spm_addr[DMA_WORD_OFS_W-1:0]) + split_burst.len - 1'b1;
  assign aw_mem_end = split_burst.mem_addr[DMA_OFS_W-1:0] + DMA_OFS_W'(split_burst.len) - 1'b1;

  // Place the segment's scratchpad bytes against its beats
  assign aw_skew = (DMA_OFS_W + 1)'(split_burst.spm_addr[DMA_WORD_OFS_W-1:0]) -
      (DMA_OFS_W + 1)'(split_burst.mem_addr[DMA_OFS_W-1:0]) + (DMA_OFS_W + 1)'(DMA_BEAT_BYTES - 1);

  assign aw_burst.word_addr = split_burst.spm_addr[SPM_ADDR_W-1:DMA_WORD_OFS_W] +
      SPM_WADDR_W'(aw_skip);
  assign aw_burst.words = DMA_WORDS_W'(aw_spm_end >> DMA_WORD_OFS_W) + 1'b1 - DMA_WORDS_W'(aw_skip);
  assign aw_burst.beats_m1 = split_burst.beats_m1;
  assign aw_burst.first_ofs = split_burst.mem_addr[DMA_OFS_W-1:0];
  assign aw_burst.last_ofs = aw_mem_end;
  assign aw_burst.shift = (DMA_WORD_OFS_W + 1)'(aw_skew[DMA_WORD_OFS_W-1:0]) + 1'b1;
  assign aw_burst.prime = (aw_skew[DMA_OFS_W:DMA_WORD_OFS_W] == 2'd2);
  assign aw_burst.lo_virtual = !aw_skew[DMA_WORD_OFS_W];
  assign aw_burst.seg_first = split_burst.seg_first;

  dv_fifo #(
      .WIDTH($bits(dv_axi_ax_t)),
      .DEPTH(2)
  ) u_aw_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_issue),
      .in_ready(aw_fifo_ready),
      .in_data(aw_req),
      .out_valid(dma_mux_aw_valid),
      .out_ready(mux_dma_aw_ready),
      .out_data(dma_mux_aw),
      .count(aw_fifo_count)
  );

  // Track busy IDs and what each belongs to
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy_q <= '0;
    end else begin
      id_busy_q <= (id_busy_q | (aw_issue ? (WR_IDS'(1) << id_free) : '0)) & ~id_release;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_issue) begin
      id_slot_q[id_free] <= split_burst.slot;
      id_addr_q[id_free] <= split_burst.mem_addr;
    end
  end

  // ---------------------------------------------------------------------------
  // B responses

  logic                  b_valid_q;
  logic [      ID_W-1:0] b_id_q;
  logic [DMA_SLOT_W-1:0] b_slot_q;
  logic [           1:0] b_resp_q;

  assign dma_mux_b_ready = 1'b1;

  // Register each response with its slot, so the slot compares in dv_dma_slots start at a flop.
  // The ID cannot be reissued before its response is registered, so the lookup matches.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= mux_dma_b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mux_dma_b_valid) begin
      b_id_q   <= mux_dma_b.id[ID_W-1:0];
      b_slot_q <= id_slot_q[mux_dma_b.id[ID_W-1:0]];
      b_resp_q <= mux_dma_b.resp;
    end
  end

  assign id_release = b_valid_q ? (WR_IDS'(1) << b_id_q) : '0;

  assign st_slot_retire.valid = b_valid_q;
  assign st_slot_retire.slot = b_slot_q;
  assign st_slot_err.valid = b_valid_q && b_resp_q[1];
  assign st_slot_err.slot = b_slot_q;
  assign st_slot_err.code = (b_resp_q == AXI_RESP_DECERR) ? ERR_DMA_WR_DECERR : ERR_DMA_WR_SLVERR;
  assign st_slot_err.addr = id_addr_q[b_id_q];

  // ---------------------------------------------------------------------------
  // Scratchpad read requests, two words a cycle in port order

  logic                                                rdq_valid;
  dv_dma_st_burst_t                                    rdq_burst;
  logic             [            2:0]                  rdq_count;
  logic                                                wq_ready;
  logic             [            2:0]                  wq_count;
  logic                                                rq_load;
  logic                                                rq_finish;
  logic             [SPM_WADDR_W-1:0]                  rq_addr_q;
  logic             [DMA_WORDS_W-1:0]                  rq_left_q;
  logic                                                rq_tog_q;
  logic             [            1:0]                  rq_fifo_ready;
  logic             [            1:0][            1:0] rq_fifo_count;
  logic             [            1:0]                  rq_push;
  logic             [            1:0][SPM_WADDR_W-1:0] rq_push_addr;
  logic             [            1:0][SPM_WADDR_W-1:0] rq_out_addr;
  logic             [            1:0][   CREDIT_W-1:0] credit_q;
  logic             [            1:0]                  port_open;
  logic                                                rq_first;
  logic                                                rq_second;
  logic             [            1:0]                  rq_issued;
  logic             [            1:0]                  data_pop;

  dv_fifo #(
      .WIDTH($bits(dv_dma_st_burst_t)),
      .DEPTH(4)
  ) u_rdq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(aw_issue),
      .in_ready(rdq_ready),
      .in_data(aw_burst),
      .out_valid(rdq_valid),
      .out_ready(rq_load),
      .out_data(rdq_burst),
      .count(rdq_count)
  );

  for (genvar p = 0; p < 2; p++) begin : g_open
    assign port_open[p] = (credit_q[p] != '0) && rq_fifo_ready[p];
  end

  // Issue up to two reads of the current burst
  assign rq_first = (rq_left_q != '0) && port_open[rq_tog_q];
  assign rq_second = rq_first && (rq_left_q >= DMA_WORDS_W'(2)) && port_open[!rq_tog_q];
  assign rq_issued = 2'(rq_first) + 2'(rq_second);
  assign rq_finish = (rq_left_q == DMA_WORDS_W'(rq_issued));
  assign rq_load = rdq_valid && wq_ready && rq_finish;

  assign rq_push[0] = rq_tog_q ? rq_second : rq_first;
  assign rq_push[1] = rq_tog_q ? rq_first : rq_second;
  assign rq_push_addr[0] = rq_tog_q ? (rq_addr_q + 1'b1) : rq_addr_q;
  assign rq_push_addr[1] = rq_tog_q ? rq_addr_q : (rq_addr_q + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_left_q <= '0;
      rq_tog_q  <= 1'b0;
    end else begin
      rq_left_q <= rq_load ? rdq_burst.words : (rq_left_q - DMA_WORDS_W'(rq_issued));
      rq_tog_q  <= rq_tog_q ^ rq_issued[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rq_load) begin
      rq_addr_q <= rdq_burst.word_addr;
    end else begin
      rq_addr_q <= rq_addr_q + SPM_WADDR_W'(rq_issued);
    end
  end

  // Reserve read data room per request, return it per pop
  for (genvar p = 0; p < 2; p++) begin : g_rd
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_q[p] <= CREDIT_W'(RD_DEPTH);
      end else begin
        credit_q[p] <= credit_q[p] - CREDIT_W'(rq_push[p]) + CREDIT_W'(data_pop[p]);
      end
    end

    dv_fifo #(
        .WIDTH(SPM_WADDR_W),
        .DEPTH(2)
    ) u_rq_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(rq_push[p]),
        .in_ready(rq_fifo_ready[p]),
        .in_data(rq_push_addr[p]),
        .out_valid(dma_spm_rd_req_valid[p]),
        .out_ready(spm_dma_rd_req_ready[p]),
        .out_data(rq_out_addr[p]),
        .count(rq_fifo_count[p])
    );

    assign dma_spm_rd_req[p].addr  = rq_out_addr[p];
    assign dma_spm_rd_req[p].write = 1'b0;
    assign dma_spm_rd_req[p].mask  = '0;
    assign dma_spm_rd_req[p].data  = '0;
  end

  // ---------------------------------------------------------------------------
  // Read data and beat forming

  logic             [             1:0]                 data_valid;
  logic             [             1:0][SPM_WORD_W-1:0] data_word;
  logic             [             1:0][  CREDIT_W-1:0] data_count;
  logic                                                wq_valid;
  dv_dma_st_burst_t                                    wq_burst;
  logic                                                wf_valid_q;
  // Only the beat offsets of the held burst are used after it is loaded
  /* verilator lint_off UNUSEDSIGNAL */
  dv_dma_st_burst_t                                    wf_burst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [   DMA_BEATS_W:0]                 wf_beats_left_q;
  logic             [ DMA_WORDS_W-1:0]                 wf_words_left_q;
  logic                                                wf_prime_q;
  logic                                                wf_lo_virtual_q;
  logic                                                wf_first_beat_q;
  logic             [DMA_WORD_OFS_W:0]                 wf_shift_q;
  logic             [  SPM_WORD_W-1:0]                 wf_carry_q;
  logic                                                wf_tog_q;
  logic                                                need_lo;
  logic                                                need_hi;
  logic             [             1:0]                 pops;
  logic                                                data_ok;
  logic                                                w_fifo_ready;
  logic             [             1:0]                 w_fifo_count;
  logic                                                step;
  logic                                                beat;
  logic                                                wf_finish;
  logic                                                wf_load;
  logic             [  SPM_WORD_W-1:0]                 word_lo;
  logic             [  SPM_WORD_W-1:0]                 word_hi;
  logic             [       WIN_W-1:0]                 window;
  dv_axi_w_t                                           w_beat;

  // Credits reserve room for every read in flight, so the data queue never fills
  for (genvar p = 0; p < 2; p++) begin : g_data
    /* verilator lint_off PINCONNECTEMPTY */
    dv_fifo #(
        .WIDTH(SPM_WORD_W),
        .DEPTH(RD_DEPTH)
    ) u_data_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(spm_dma_rd_rsp[p].rvalid),
        .in_ready(),
        .in_data(spm_dma_rd_rsp[p].rdata),
        .out_valid(data_valid[p]),
        .out_ready(data_pop[p]),
        .out_data(data_word[p]),
        .count(data_count[p])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  dv_fifo #(
      .WIDTH($bits(dv_dma_st_burst_t)),
      .DEPTH(4)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(rq_load),
      .in_ready(wq_ready),
      .in_data(rdq_burst),
      .out_valid(wq_valid),
      .out_ready(wf_load),
      .out_data(wq_burst),
      .count(wq_count)
  );

  // Take two word slots per step; slots past the segment's ends are not read
  assign need_lo = !wf_lo_virtual_q && (wf_words_left_q != '0);
  assign need_hi = wf_lo_virtual_q ? (wf_words_left_q != '0) : (wf_words_left_q >= DMA_WORDS_W'(2));
  assign pops = 2'(need_lo) + 2'(need_hi);
  assign data_ok = (pops == 2'd0) || ((pops == 2'd1) && data_valid[wf_tog_q]) ||
      ((pops == 2'd2) && data_valid[0] && data_valid[1]);
  assign beat = !wf_prime_q;
  assign step = wf_valid_q && data_ok && (!beat || w_fifo_ready);
  assign wf_finish = step && beat && (wf_beats_left_q == (DMA_BEATS_W + 1)'(1));
  assign wf_load = wq_valid && (!wf_valid_q || wf_finish);

  assign data_pop[0] = step && (wf_tog_q ? (pops == 2'd2) : (pops != 2'd0));
  assign data_pop[1] = step && (wf_tog_q ? (pops != 2'd0) : (pops == 2'd2));

  assign word_lo = need_lo ? data_word[wf_tog_q] : '0;
  assign word_hi = !need_hi ? '0 : (need_lo ? data_word[!wf_tog_q] : data_word[wf_tog_q]);
  assign window = {word_hi, word_lo, wf_carry_q};

  // Cut the beat out of the three-word window
  always_comb begin
    w_beat.data = AXI_DATA_W'(window >> (32'(wf_shift_q) * 8));
    w_beat.strb = '1;
    if (wf_first_beat_q) begin
      w_beat.strb = w_beat.strb & ('1 << wf_burst_q.first_ofs);
    end
    if (wf_beats_left_q == (DMA_BEATS_W + 1)'(1)) begin
      w_beat.strb = w_beat.strb & ('1 >> (DMA_OFS_W'(DMA_BEAT_BYTES - 1) - wf_burst_q.last_ofs));
    end
    w_beat.last = (wf_beats_left_q == (DMA_BEATS_W + 1)'(1));

    // Zero the disabled lanes, which may hold bytes of no transfer
    for (int i = 0; i < AXI_STRB_W; i++) begin
      if (!w_beat.strb[i]) begin
        w_beat.data[i*8+:8] = 8'h00;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wf_valid_q <= 1'b0;
      wf_tog_q   <= 1'b0;
    end else begin
      if (wf_load) begin
        wf_valid_q <= 1'b1;
      end else if (wf_finish) begin
        wf_valid_q <= 1'b0;
      end
      if (step) begin
        wf_tog_q <= wf_tog_q ^ pops[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (wf_load) begin
      wf_burst_q <= wq_burst;
      wf_beats_left_q <= (DMA_BEATS_W + 1)'(wq_burst.beats_m1) + 1'b1;
      wf_words_left_q <= wq_burst.words;
      wf_first_beat_q <= 1'b1;
      wf_prime_q <= wq_burst.seg_first && wq_burst.prime;
      wf_lo_virtual_q <= wq_burst.seg_first && wq_burst.lo_virtual;
      if (wq_burst.seg_first) begin
        wf_shift_q <= wq_burst.shift;
      end
    end else if (step) begin
      wf_words_left_q <= wf_words_left_q - DMA_WORDS_W'(pops);
      wf_lo_virtual_q <= 1'b0;
      if (beat) begin
        wf_beats_left_q <= wf_beats_left_q - 1'b1;
        wf_first_beat_q <= 1'b0;
      end else begin
        wf_prime_q <= 1'b0;
      end
    end
    if (step) begin
      wf_carry_q <= word_hi;
    end
  end

  dv_fifo #(
      .WIDTH($bits(dv_axi_w_t)),
      .DEPTH(2)
  ) u_w_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(step && beat),
      .in_ready(w_fifo_ready),
      .in_data(w_beat),
      .out_valid(dma_mux_w_valid),
      .out_ready(mux_dma_w_ready),
      .out_data(dma_mux_w),
      .count(w_fifo_count)
  );

  assign st_idle = (id_busy_q == '0) && (aw_fifo_count == '0) && (rdq_count == '0) &&
      (rq_left_q == '0) && (wq_count == '0) && !wf_valid_q && (w_fifo_count == '0) &&
      (credit_q[0] == CREDIT_W'(RD_DEPTH)) && (credit_q[1] == CREDIT_W'(RD_DEPTH)) &&
      (rq_fifo_count[0] == '0) && (rq_fifo_count[1] == '0) && (data_count[0] == '0) &&
      (data_count[1] == '0);

endmodule

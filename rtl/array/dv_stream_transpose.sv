// Streamer transpose stage

module dv_stream_transpose
  import dv_pkg::*;
  import dv_array_pkg::*;
#(
    parameter int unsigned LANES = 16,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SEG_DEPTH = 8,
    localparam int unsigned READERS = LANES,
    localparam int unsigned SLOTS = 4,
    localparam int unsigned GROUPS = (READERS > SLOTS) ? READERS / SLOTS : 1,
    localparam int unsigned GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned SLICE_W = 16 * LANES,
    localparam int unsigned SLICES      = (2 * LANES >= SPM_WORD_BYTES) ? 1 : SPM_WORD_BYTES / (2 * LANES),
    localparam int unsigned SLICE_IDX_W = (SLICES > 1) ? $clog2(SLICES) : 1,
    localparam int unsigned SEG_PTR_W = $clog2(SEG_DEPTH),
    localparam int unsigned RESV_W = $clog2(DEPTH + 1),
    localparam int unsigned PRIME_ROWS = (READERS > 6 * SLOTS) ? READERS : 6 * SLOTS,
    localparam int unsigned PRIME_WORDS = (PRIME_ROWS + READERS - 1) / READERS,
    localparam int unsigned PRIME_W = $clog2(PRIME_WORDS + 1),
    localparam int unsigned PRIME_ROWS_W = $clog2(PRIME_ROWS + 1)
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         flush,
    input  logic                                         walk_trans_seg_valid,
    output logic                                         trans_walk_seg_ready,
    input  dv_trans_seg_t                                walk_trans_seg,
    output logic          [READERS-1:0]                  trans_lane_req_valid,
    input  logic          [READERS-1:0]                  lane_trans_req_ready,
    output logic          [READERS-1:0][SPM_WADDR_W-1:0] trans_lane_req_addr,
    input  logic          [READERS-1:0]                  lane_trans_rsp_valid,
    input  logic          [READERS-1:0][ SPM_WORD_W-1:0] lane_trans_rsp_data,
    output logic                                         trans_issue_block_valid,
    input  logic                                         issue_trans_block_ready,
    output logic          [  LANES-1:0][           63:0] trans_issue_block_data,
    output logic                                         trans_idle
);

  localparam int unsigned READERS_LOG2 = (READERS > 1) ? $clog2(READERS) : 0;
  localparam int unsigned SLICE_SHIFT = $clog2(2 * LANES);

  dv_trans_seg_t                             seg_mem_q     [SEG_DEPTH];
  logic          [ SEG_PTR_W:0]              seg_wr_ptr_q;
  logic          [ SEG_PTR_W:0]              seg_asm_ptr_q;
  logic          [ READERS-1:0][SEG_PTR_W:0] seg_rd_ptr_q;
  logic                                      seg_push;

  logic          [ READERS-1:0]              rd_take;
  logic          [ READERS-1:0]              rd_pop;
  logic          [ READERS-1:0]              rd_fifo_valid;
  logic          [ READERS-1:0][SLICE_W-1:0] rd_fifo_data;
  logic          [ READERS-1:0][ RESV_W-1:0] rd_fifo_count;
  logic          [ READERS-1:0]              rd_arrive;
  logic          [ READERS-1:0][ RESV_W-1:0] rd_resv_q;
  logic          [ READERS-1:0]              rd_seg_end;
  // Room is reserved before the read, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ READERS-1:0]              rd_tag_room;
  logic          [ READERS-1:0]              rd_data_room;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                                      asm_valid;
  // Readers and the assembly each use their own fields of a segment
  /* verilator lint_off UNUSEDSIGNAL */
  dv_trans_seg_t                             asm_seg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                      asm_first_q;
  logic          [ GROUP_W-1:0]              group_q;
  logic          [ GROUP_W-1:0]              group;
  logic          [        16:0]              rows_left_q;
  logic          [BLOCKS_W-1:0]              blocks_left_q;
  logic          [        16:0]              rows_left;
  logic          [BLOCKS_W-1:0]              blocks_left;
  logic                                      last_block;
  logic          [   SLOTS-1:0]              need;
  logic          [   SLOTS-1:0]              have_q;
  logic          [   SLOTS-1:0]              pick;
  logic          [   SLOTS-1:0]              fill;
  logic                                      free;
  logic                                      complete;

  logic          [ SEG_PTR_W:0]              seg_next_ptr;
  logic          [ READERS-1:0][PRIME_W-1:0] prime_need_q;
  logic                                      primed;
  logic                                      primed_q;
  logic                                      go;

  logic                                      out_valid_q;
  logic          [   SLOTS-1:0]              out_need_q;
  logic          [         4:0]              out_lanes_q;
  logic          [   SLOTS-1:0][SLICE_W-1:0] out_word_q;

  // Reader of slot s in block group g
  function automatic int unsigned slot_reader(int unsigned slot, logic [GROUP_W-1:0] grp);
    slot_reader = (SLOTS * 32'(grp) + slot) & (READERS - 1);
  endfunction

  // Count the words each reader owes the first PRIME_ROWS rows of a segment
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [READERS-1:0][PRIME_W-1:0] prime_words(dv_trans_seg_t seg);
    logic [PRIME_ROWS_W-1:0] first;
    first = (seg.rows >= 16'(PRIME_ROWS)) ? PRIME_ROWS_W'(PRIME_ROWS) : PRIME_ROWS_W'(seg.rows);
    for (int r = 0; r < READERS; r++) begin
      prime_words[r] = '0;
      if (seg.trans && (first > PRIME_ROWS_W'(r))) begin
        prime_words[r] = PRIME_W'(((first - PRIME_ROWS_W'(r) - 1'b1) >> READERS_LOG2) + 1'b1);
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep every segment in walk order
  assign trans_walk_seg_ready = !flush && ((seg_wr_ptr_q - seg_asm_ptr_q) != (SEG_PTR_W + 1)'(SEG_DEPTH));
  assign seg_push = walk_trans_seg_valid && trans_walk_seg_ready;

  always_ff @(posedge clk) begin
    if (seg_push) begin
      seg_mem_q[seg_wr_ptr_q[SEG_PTR_W-1:0]] <= walk_trans_seg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_wr_ptr_q <= '0;
    end else if (flush) begin
      seg_wr_ptr_q <= '0;
    end else if (seg_push) begin
      seg_wr_ptr_q <= seg_wr_ptr_q + 1'b1;
    end
  end

  // One reader per stored row modulo READERS, each on the port of its lane
  for (genvar r = 0; r < READERS; r++) begin : g_reader
    // Readers and the assembly each use their own fields of a segment
    /* verilator lint_off UNUSEDSIGNAL */
    dv_trans_seg_t                   seg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                            seg_valid;
    logic                            started_q;
    logic          [           16:0] row_q;
    logic          [SPM_WADDR_W-1:0] word_q;
    logic          [SPM_WADDR_W-1:0] pitch_words;
    logic          [           16:0] row_now;
    logic          [SPM_WADDR_W-1:0] word_now;
    logic                            no_rows;
    logic                            skip;
    logic                            want;
    logic                            tag_valid;
    logic          [SLICE_IDX_W-1:0] tag_slice;
    // Only the tile's lanes of a returned word are kept
    /* verilator lint_off UNUSEDSIGNAL */
    logic          [ SPM_WORD_W-1:0] rsp_shifted;
    /* verilator lint_on UNUSEDSIGNAL */

    assign seg_valid = (seg_rd_ptr_q[r] != seg_wr_ptr_q);
    assign seg = seg_mem_q[seg_rd_ptr_q[r][SEG_PTR_W-1:0]];
    assign pitch_words = seg.pitch[SPM_ADDR_W-1:5];

    // Pass a segment with no row for this reader
    assign no_rows = !seg.trans || (17'(r) >= {1'b0, seg.rows});
    assign skip = !flush && seg_valid && !started_q && no_rows;

    // Read stored rows r, r + READERS, ... below the row count, the first
    // in the cycle the segment arrives, as a lane does
    assign row_now = started_q ? row_q : 17'(r);
    assign word_now = started_q ? word_q : seg.base[SPM_ADDR_W-1:5] + SPM_WADDR_W'(r) * pitch_words;
    assign want = !flush && seg_valid && (started_q || !no_rows) && (rd_resv_q[r] != RESV_W'(DEPTH));
    assign trans_lane_req_valid[r] = want;
    assign trans_lane_req_addr[r] = word_now;
    assign rd_take[r] = want && lane_trans_req_ready[r];
    assign rd_seg_end[r] = skip || (rd_take[r] && ((row_now + 17'(READERS)) >= {1'b0, seg.rows}));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        seg_rd_ptr_q[r] <= '0;
        started_q       <= 1'b0;
        row_q           <= '0;
        word_q          <= '0;
      end else if (flush) begin
        seg_rd_ptr_q[r] <= '0;
        started_q       <= 1'b0;
      end else if (rd_seg_end[r]) begin
        seg_rd_ptr_q[r] <= seg_rd_ptr_q[r] + 1'b1;
        started_q       <= 1'b0;
      end else if (rd_take[r]) begin
        started_q <= 1'b1;
        row_q     <= row_now + 17'(READERS);
        word_q    <= word_now + (pitch_words << READERS_LOG2);
      end
    end

    // Reserve FIFO room for every read in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_resv_q[r] <= '0;
      end else if (rd_take[r] != rd_pop[r]) begin
        rd_resv_q[r] <= rd_take[r] ? rd_resv_q[r] + 1'b1 : rd_resv_q[r] - 1'b1;
      end
    end

    // Remember which part of the word holds the tile's lanes
    dv_fifo #(
        .WIDTH(SLICE_IDX_W),
        .DEPTH(DEPTH)
    ) u_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rd_take[r]),
        .in_ready (rd_tag_room[r]),
        .in_data  (SLICE_IDX_W'({1'b0, seg.base[4:0]} >> SLICE_SHIFT)),
        .out_valid(tag_valid),
        .out_ready(lane_trans_rsp_valid[r]),
        .out_data (tag_slice),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    // Keep only the tile's lanes of each returned word
    assign rd_arrive[r] = lane_trans_rsp_valid[r] && tag_valid;
    assign rsp_shifted  = lane_trans_rsp_data[r] >> (32'(tag_slice) * SLICE_W);

    dv_fifo #(
        .WIDTH(SLICE_W),
        .DEPTH(DEPTH)
    ) u_data_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rd_arrive[r]),
        .in_ready (rd_data_room[r]),
        .in_data  (rsp_shifted[SLICE_W-1:0]),
        .out_valid(rd_fifo_valid[r]),
        .out_ready(rd_pop[r]),
        .out_data (rd_fifo_data[r]),
        .count    (rd_fifo_count[r])
    );
  end

  // Build one K-step of four stored rows for every lane
  assign asm_valid = !flush && (seg_asm_ptr_q != seg_wr_ptr_q);
  assign asm_seg = seg_mem_q[seg_asm_ptr_q[SEG_PTR_W-1:0]];
  assign rows_left = asm_first_q ? {1'b0, asm_seg.rows} : rows_left_q;
  assign blocks_left = asm_first_q ? asm_seg.blocks : blocks_left_q;
  assign last_block = (blocks_left == BLOCKS_W'(1));
  assign free = !out_valid_q || issue_trans_block_ready;

  // Start a segment only when every reader holds its words of the first
  // PRIME_ROWS stored rows (6 K-steps). A B reader must deliver a word every
  // two cycles, and one that starts with only 4 K-steps in hand runs dry
  // when a run of stalls follows its first reads. The wait ends on a B
  // reader's third word, two cycles after an untransposed lane's first. A
  // word counts in the cycle it arrives, because the first K-step only takes
  // words that are already held.
  always_comb begin
    primed = 1'b1;
    for (int r = 0; r < READERS; r++) begin
      primed = primed && (({1'b0, rd_fifo_count[r]} + (RESV_W + 1)'(rd_arrive[r])) >=
                          (RESV_W + 1)'(prime_need_q[r]));
    end
  end

  // Hold the words owed for the segment at the assembly in a register, to
  // keep the segment multiplexer off the start path. A segment that arrives
  // after the assembly reached its slot is taken from the walk.
  assign seg_next_ptr = seg_asm_ptr_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prime_need_q <= '0;
    end else if (flush) begin
      prime_need_q <= '0;
    end else if (complete && last_block) begin
      prime_need_q <= (seg_push && (seg_wr_ptr_q == seg_next_ptr)) ? prime_words(walk_trans_seg) :
          prime_words(seg_mem_q[seg_next_ptr[SEG_PTR_W-1:0]]);
    end else if (seg_push && (seg_wr_ptr_q == seg_asm_ptr_q)) begin
      prime_need_q <= prime_words(walk_trans_seg);
    end
  end

  // Once started, the first block fills as words come, because its own
  // fills lower the counts
  assign go = asm_valid && free && (!asm_first_q || primed || primed_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      primed_q <= 1'b0;
    end else if (flush || complete) begin
      primed_q <= 1'b0;
    end else if (go) begin
      primed_q <= 1'b1;
    end
  end

  // Rows at and past K give zero elements and are never read
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      need[s] = asm_seg.trans && (rows_left > 17'(s));
    end
  end

  // Row 4b + s of block b comes from reader (4b + s) mod READERS. With
  // fewer readers than slots, a reader fills its lowest missing slot first.
  assign group = asm_first_q ? '0 : group_q;

  always_comb begin
    logic [SLOTS-1:0] earlier;
    for (int s = 0; s < SLOTS; s++) begin
      earlier[s] = 1'b0;
      for (int t = 0; t < s; t++) begin
        if (((t ^ s) & (READERS - 1)) == 0) begin
          earlier[s] = earlier[s] || (need[t] && !have_q[t]);
        end
      end
      pick[s] = need[s] && !have_q[s] && !earlier[s];
    end
  end

  always_comb begin
    rd_pop = '0;
    fill   = '0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int r = 0; r < READERS; r++) begin
        if (r == slot_reader(s, group)) begin
          fill[s]   = go && pick[s] && rd_fifo_valid[r];
          rd_pop[r] = rd_pop[r] || fill[s];
        end
      end
    end
    for (int r = 0; r < READERS; r++) begin
      rd_pop[r] = rd_pop[r] || (flush && rd_fifo_valid[r]);
    end
  end

  assign complete = go && ((need & ~(have_q | fill)) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_asm_ptr_q <= '0;
      asm_first_q   <= 1'b1;
      group_q       <= '0;
      rows_left_q   <= '0;
      blocks_left_q <= '0;
      have_q        <= '0;
      out_valid_q   <= 1'b0;
      out_need_q    <= '0;
      out_lanes_q   <= '0;
    end else if (flush) begin
      seg_asm_ptr_q <= '0;
      asm_first_q   <= 1'b1;
      have_q        <= '0;
      out_valid_q   <= 1'b0;
    end else if (complete) begin
      out_valid_q   <= 1'b1;
      out_need_q    <= need;
      out_lanes_q   <= asm_seg.lanes;
      have_q        <= '0;
      asm_first_q   <= last_block;
      group_q       <= (GROUPS > 1) ? group + 1'b1 : '0;
      rows_left_q   <= (rows_left > 17'(SLOTS)) ? rows_left - 17'(SLOTS) : '0;
      blocks_left_q <= blocks_left - 1'b1;
      if (last_block) begin
        seg_asm_ptr_q <= seg_asm_ptr_q + 1'b1;
      end
    end else begin
      if (issue_trans_block_ready) begin
        out_valid_q <= 1'b0;
      end
      have_q <= have_q | fill;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (fill[s]) begin
        out_word_q[s] <= rd_fifo_data[slot_reader(s, group)];
      end
    end
  end

  // Element e of lane i is lane i's element of stored row 4b + e
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      for (int e = 0; e < SLOTS; e++) begin
        trans_issue_block_data[i][16*e+:16] = (out_need_q[e] && (5'(i) < out_lanes_q)) ?
            out_word_q[e][16*i+:16] : 16'd0;
      end
    end
  end
  assign trans_issue_block_valid = out_valid_q && !flush;

  always_comb begin
    trans_idle = !out_valid_q && (seg_asm_ptr_q == seg_wr_ptr_q);
    for (int r = 0; r < READERS; r++) begin
      trans_idle = trans_idle && (rd_resv_q[r] == '0) && (seg_rd_ptr_q[r] == seg_wr_ptr_q);
    end
  end

endmodule

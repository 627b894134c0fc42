// Operand streamer lane

module dv_stream_lane
  import dv_pkg::*;
  import dv_array_pkg::*;
#(
    parameter int unsigned LANE = 0,
    parameter int unsigned DATA_DEPTH = 8,
    parameter int unsigned SCALE_DEPTH = 4,
    parameter int unsigned TILE_DEPTH = 4,
    parameter bit SHARED = 1'b0,
    parameter int unsigned SHARED_DEPTH = 4,
    parameter bit SECOND = 1'b0,
    parameter bit INDICES = 1'b0,
    localparam int unsigned PORTS = SECOND ? 2 : 1,
    localparam int unsigned SCALE_PORT = PORTS - 1,
    localparam int unsigned TILE_PTR_W = $clog2(TILE_DEPTH),
    // A repeat can only be the first scale word of a tile, so at most one
    // repeat token waits per queued tile, and reads wait on SCALE_DEPTH. The
    // walker stops for room, which it needs only with eight scale words
    // queued ahead of the unpacker.
    localparam int unsigned TOKEN_DEPTH = TILE_DEPTH,
    // The scale walk loads its word and count in groups of bits, each group
    // with its own copy of the started flag and of the step. Register copies
    // are marked keep, because synthesis merges equal registers otherwise.
    localparam int unsigned SCALE_GROUPS = 4,
    localparam int unsigned WORD_SPLIT = SPM_WADDR_W / 2,
    localparam int unsigned LEFT_SPLIT = (BLOCKS_W + 2) / 2,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            flush,
    input  logic                            walk_lane_tile_valid,
    output logic                            lane_walk_tile_ready,
    input  dv_lane_tile_t                   walk_lane_tile,
    input  dv_lane_row_t                    walk_lane_row,
    output logic                            lane_spm_req_valid,
    input  logic                            spm_lane_req_ready,
    output dv_spm_req_t                     lane_spm_req,
    input  dv_spm_rsp_t                     spm_lane_rsp,
    output logic                            lane_spm_second_req_valid,
    // Lanes with one port leave the second unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            spm_lane_second_req_ready,
    input  dv_spm_rsp_t                     spm_lane_second_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output dv_spm_req_t                     lane_spm_second_req,
    // Transpose reads use the port in the training build only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            trans_lane_req_valid,
    input  logic          [SPM_WADDR_W-1:0] trans_lane_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                            lane_trans_req_ready,
    output logic                            lane_trans_rsp_valid,
    output logic                            lane_issue_block_valid,
    input  logic                            issue_lane_block_ready,
    output logic          [    BLOCK_W-1:0] lane_issue_block_data,
    output logic          [            7:0] lane_issue_block_scale,
    output logic          [           31:0] lane_issue_block_index,
    output logic                            lane_issue_fill,
    output logic                            lane_idle
);

  // Per-lane tile command
  typedef struct packed {
    logic                   active;
    logic [SPM_WADDR_W-1:0] row_word;
    logic [2:0]             start;
    logic [WORDS_W-1:0]     row_words;
    logic [SPM_ADDR_W-1:0]  scale_addr;
    dv_fmt_e                fmt;
    logic [BLOCKS_W-1:0]    blocks;
    logic [TAIL_W-1:0]      tail;
    logic [2:0]             dead;
    logic [3:0]             quads;
    logic                   scaled;
    logic                   scale_keep;
    logic                   scale_single;
    logic                   sparse;
    logic [BLOCKS_W-1:0]    tap_blocks;
    logic [SPM_WADDR_W-1:0] index_word;
    logic [WORDS_W-1:0]     index_words;
  } lane_tile_t;

  lane_tile_t                     tile_mem_q           [TILE_DEPTH];
  logic        [    TILE_PTR_W:0] tile_wr_ptr_q;
  logic        [    TILE_PTR_W:0] tile_scale_ptr_q;
  logic        [    TILE_PTR_W:0] tile_unpack_ptr_q;
  logic                           tile_push;
  lane_tile_t                     tile_new;
  // Rows start on a 4-byte boundary and index rows on a word
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  SPM_ADDR_W-1:0] tile_row_addr;
  logic        [  SPM_ADDR_W-1:0] tile_index_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Data walk of each port
  logic        [    TILE_PTR_W:0] tile_data_ptr_q      [     PORTS];
  // Copies of the tile pointers for the address fields
  (* keep *)
  logic        [  TILE_PTR_W-1:0] data_addr_ptr_q      [     PORTS];
  logic        [     WORDS_W-1:0] data_count_q         [     PORTS];
  logic        [       PORTS-1:0] data_req_want;
  logic        [       PORTS-1:0] data_take;
  logic        [       PORTS-1:0] data_credit;
  logic        [ SPM_WADDR_W-1:0] data_addr            [     PORTS];

  // Each walker reads its own fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tile_t                     scale_tile;
  lane_tile_t                     scale_word_tile;
  lane_tile_t                     scale_left_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  // Copies of the tile pointer for the word and count fields
  (* keep *)
  logic        [  TILE_PTR_W-1:0] scale_word_ptr_q;
  (* keep *)
  logic        [  TILE_PTR_W-1:0] scale_left_ptr_q;
  logic                           scale_tile_valid;
  logic                           scale_started_q;
  (* keep *)
  logic        [SCALE_GROUPS-1:0] scale_started_copy_q;
  logic        [SCALE_GROUPS-1:0] scale_step_copy;
  logic        [ SPM_WADDR_W-1:0] scale_word_q;
  logic signed [    BLOCKS_W+1:0] scale_left_q;
  logic                           scale_last_q;
  logic        [ SPM_WADDR_W-1:0] scale_word_next;
  logic        [    BLOCKS_W+1:0] scale_left_first;
  logic        [    BLOCKS_W+1:0] scale_left_more;
  logic signed [    BLOCKS_W+1:0] scale_left_next;
  logic        [ SPM_WADDR_W-1:0] scale_word_now;
  logic                           scale_last;
  logic                           scale_req_want;
  logic                           scale_tile_end;
  logic                           scale_take;
  logic        [    TILE_PTR_W:0] scale_lead;
  logic                           scale_ahead;
  logic                           scale_repeat;
  logic                           scale_step;

  // Reuse of the last scale word
  logic                           kept_valid_q;
  logic                           kept_hit;
  logic                           kept_match;
  logic        [  SPM_WORD_W-1:0] held_word_q;
  logic                           scale_read_want;
  logic                           token_ready;
  logic                           token_valid;
  logic                           token_repeat;
  logic                           port_scale_pop;

  // Index words of a compressed row
  // Each walker reads its own fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tile_t                     index_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           index_tile_valid;
  logic        [    TILE_PTR_W:0] tile_index_ptr_q;
  logic        [     WORDS_W-1:0] index_count_q;
  logic                           index_req_want;
  logic                           index_tile_end;
  logic                           index_take;
  logic        [    TILE_PTR_W:0] index_lead;
  logic                           index_ahead;

  // Port outputs
  logic        [       PORTS-1:0] port_req_valid;
  dv_spm_req_t                    port_req             [     PORTS];
  dv_spm_rsp_t                    port_rsp             [     PORTS];
  logic        [       PORTS-1:0] port_req_ready;
  logic        [       PORTS-1:0] port_scale_grant;
  logic        [       PORTS-1:0] port_scale_take;
  logic        [       PORTS-1:0] port_index_take;
  logic        [       PORTS-1:0] port_index_valid;
  logic        [  SPM_WORD_W-1:0] port_index_word      [     PORTS];
  logic        [       PORTS-1:0] port_data_valid;
  logic        [  SPM_WORD_W-1:0] port_data_word       [     PORTS];
  logic        [       PORTS-1:0] port_data_pop;
  logic        [DATA_COUNT_W-1:0] port_data_count      [     PORTS];
  logic        [DATA_COUNT_W-1:0] port_data_resv       [     PORTS];
  logic        [       PORTS-1:0] port_data_quiet;
  logic        [       PORTS-1:0] port_scale_valid;
  logic        [  SPM_WORD_W-1:0] port_scale_word      [     PORTS];
  logic        [       PORTS-1:0] port_idle;
  logic        [  DATA_COUNT_W:0] held_words;

  // Unpacker side
  logic                           pick_second_q;
  logic                           pick;
  logic                           data_valid;
  logic        [  SPM_WORD_W-1:0] data_word;
  logic                           data_pop;
  logic                           scale_valid;
  logic        [  SPM_WORD_W-1:0] scale_word;
  logic                           scale_pop;
  logic                           index_valid;
  logic        [  SPM_WORD_W-1:0] index_word;
  logic                           index_pop;
  logic        [  DATA_COUNT_W:0] fill_words;

  logic                           unpack_tile_valid;
  // Each walker reads its own fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tile_t                     unpack_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           unpack_tile_done;
  logic                           unpack_idle;

  // Accept tiles and place this lane's row
  assign tile_push = walk_lane_tile_valid && lane_walk_tile_ready;
  assign lane_walk_tile_ready = !flush && ((tile_wr_ptr_q - tile_unpack_ptr_q) != (TILE_PTR_W + 1)'(TILE_DEPTH));
  assign tile_row_addr = walk_lane_tile.own_rows ? ({walk_lane_row.word, 5'd0} + walk_lane_tile.base) :
      (walk_lane_tile.base + SPM_ADDR_W'(LANE) * walk_lane_tile.pitch);

  assign tile_index_addr = walk_lane_tile.index_base + SPM_ADDR_W'(LANE) * walk_lane_tile.index_pitch;

  always_comb begin
    tile_new = '0;
    tile_new.active = (5'(LANE) < walk_lane_tile.lanes);
    tile_new.row_word = tile_row_addr[SPM_ADDR_W-1:5];
    tile_new.start = tile_row_addr[4:2];
    if (walk_lane_tile.own_rows) begin
      tile_new.active = tile_new.active && walk_lane_row.valid;
    end
    tile_new.row_words = walk_lane_tile.row_words;
    tile_new.scale_addr = walk_lane_tile.own_rows ? (walk_lane_row.scale + walk_lane_tile.scale_base) :
        walk_lane_tile.scale_base + SPM_ADDR_W'(LANE) * SPM_ADDR_W'(walk_lane_tile.scale_pitch);
    tile_new.fmt = walk_lane_tile.fmt;
    tile_new.blocks = walk_lane_tile.blocks;
    tile_new.tail = walk_lane_tile.tail;
    tile_new.dead = walk_lane_tile.dead;
    // Size the block and mark the scales when the tile is taken, to keep
    // the format decode out of the unpacker's per-block path. A BF16
    // depthwise step takes 8 channels, two BF16 groups.
    tile_new.quads = walk_lane_tile.wide ? 4'd4 : block_quads(walk_lane_tile.fmt, INDICES && walk_lane_tile.sparse);
    tile_new.scaled = (walk_lane_tile.fmt != FMT_BF16);
    tile_new.scale_keep = walk_lane_tile.scale_keep;
    tile_new.scale_single =
        ({1'b0, walk_lane_tile.blocks} + (BLOCKS_W + 1)'(tile_new.scale_addr[4:0])) <= (BLOCKS_W + 1)'(32);
    tile_new.sparse = INDICES && walk_lane_tile.sparse;
    tile_new.tap_blocks = walk_lane_tile.tap_blocks;
    tile_new.index_word = tile_index_addr[SPM_ADDR_W-1:5];
    tile_new.index_words = walk_lane_tile.index_words;
  end

  always_ff @(posedge clk) begin
    if (tile_push) begin
      tile_mem_q[tile_wr_ptr_q[TILE_PTR_W-1:0]] <= tile_new;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_wr_ptr_q     <= '0;
      tile_unpack_ptr_q <= '0;
    end else if (flush) begin
      tile_wr_ptr_q     <= '0;
      tile_unpack_ptr_q <= '0;
    end else begin
      if (tile_push) begin
        tile_wr_ptr_q <= tile_wr_ptr_q + 1'b1;
      end
      if (unpack_tile_done) begin
        tile_unpack_ptr_q <= tile_unpack_ptr_q + 1'b1;
      end
    end
  end

  // Walk the data words of each row. With a second port, port p reads the
  // words of a row whose index has parity p.
  for (genvar p = 0; p < PORTS; p++) begin : g_data_walk
    // Each walker reads its own fields of the tile
    /* verilator lint_off UNUSEDSIGNAL */
    lane_tile_t             data_tile;
    lane_tile_t             data_addr_tile;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                   data_tile_valid;
    logic                   data_left;
    logic                   data_tile_end;
    logic       [WORDS_W:0] data_count_next;

    assign data_tile_valid = (tile_data_ptr_q[p] != tile_wr_ptr_q);
    assign data_tile = tile_mem_q[tile_data_ptr_q[p][TILE_PTR_W-1:0]];
    assign data_left = (data_count_q[p] < data_tile.row_words);
    assign data_count_next = {1'b0, data_count_q[p]} + (WORDS_W + 1)'(PORTS);
    assign data_req_want[p] = !flush && data_tile_valid && data_tile.active && data_left;
    assign data_tile_end = data_tile_valid && (!data_tile.active || !data_left ||
        (data_take[p] && (data_count_next >= {1'b0, data_tile.row_words})));
    assign data_addr_tile = tile_mem_q[data_addr_ptr_q[p]];
    assign data_addr[p] = data_addr_tile.row_word + SPM_WADDR_W'(data_count_q[p]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tile_data_ptr_q[p] <= '0;
        data_addr_ptr_q[p] <= '0;
        data_count_q[p]    <= WORDS_W'(p);
      end else if (flush) begin
        tile_data_ptr_q[p] <= '0;
        data_addr_ptr_q[p] <= '0;
        data_count_q[p]    <= WORDS_W'(p);
      end else if (data_tile_end) begin
        tile_data_ptr_q[p] <= tile_data_ptr_q[p] + 1'b1;
        data_addr_ptr_q[p] <= data_addr_ptr_q[p] + 1'b1;
        data_count_q[p]    <= WORDS_W'(p);
      end else if (data_take[p]) begin
        data_count_q[p] <= data_count_next[WORDS_W-1:0];
      end
    end
  end

  // Scale words of the row, walked by blocks left to cover. scale_word_q
  // holds the last word taken, which is also the word a repeat gives again.
  assign scale_tile_valid = (tile_scale_ptr_q != tile_wr_ptr_q);
  assign scale_tile = tile_mem_q[tile_scale_ptr_q[TILE_PTR_W-1:0]];
  assign scale_last = scale_started_q ? scale_last_q : scale_tile.scale_single;
  assign scale_req_want = !flush && scale_tile_valid && scale_tile.active && (scale_tile.fmt != FMT_BF16) &&
      token_ready;
  assign scale_step = scale_take || scale_repeat;
  assign scale_tile_end = scale_tile_valid &&
      (!scale_tile.active || (scale_tile.fmt == FMT_BF16) || (scale_step && scale_last));
  assign scale_take = port_scale_take[SCALE_PORT];

  // Select the word and the count by groups of bits (word low and high,
  // count low and high)
  assign scale_word_next = scale_word_q + 1'b1;
  assign scale_word_tile = tile_mem_q[scale_word_ptr_q];
  assign scale_left_tile = tile_mem_q[scale_left_ptr_q];
  assign scale_word_now[WORD_SPLIT-1:0] = scale_started_copy_q[0] ? scale_word_next[WORD_SPLIT-1:0] :
      scale_word_tile.scale_addr[5+:WORD_SPLIT];
  assign scale_word_now[SPM_WADDR_W-1:WORD_SPLIT] = scale_started_copy_q[1] ?
      scale_word_next[SPM_WADDR_W-1:WORD_SPLIT] : scale_word_tile.scale_addr[SPM_ADDR_W-1:5+WORD_SPLIT];
  assign scale_left_more = scale_left_q - (BLOCKS_W + 2)'(32);
  assign scale_left_first = {2'b00, scale_left_tile.blocks} + (BLOCKS_W + 2)'(scale_left_tile.scale_addr[4:0]) -
      (BLOCKS_W + 2)'(32);
  assign scale_left_next[LEFT_SPLIT-1:0] = scale_started_copy_q[2] ? scale_left_more[LEFT_SPLIT-1:0] :
      scale_left_first[LEFT_SPLIT-1:0];
  assign scale_left_next[BLOCKS_W+1:LEFT_SPLIT] = scale_started_copy_q[3] ? scale_left_more[BLOCKS_W+1:LEFT_SPLIT] :
      scale_left_first[BLOCKS_W+1:LEFT_SPLIT];

  // Repeat the held word when the first scale word of a tile is the kept
  // one. Later words of a row follow the last word taken, so they never
  // match it. The first word of a descriptor is always read, because another
  // queue may have rewritten it after the last descriptor.
  assign kept_hit = kept_valid_q && scale_tile.scale_keep && (scale_tile.scale_addr[SPM_ADDR_W-1:5] == scale_word_q);
  assign kept_match = kept_hit && !scale_started_q;
  assign scale_repeat = scale_req_want && kept_match;
  assign scale_read_want = scale_req_want && !kept_match;

  // Give each group its own step, to keep the fan-out of one net off the
  // load of the word and count
  for (genvar g = 0; g < SCALE_GROUPS; g++) begin : g_scale_step
    assign scale_step_copy[g] = scale_req_want &&
        (port_scale_grant[SCALE_PORT] || (kept_hit && !scale_started_copy_q[g]));
  end

  // Mark the last word taken as kept. A tile that starts a descriptor and
  // reads no scales (inactive or BF16) drops it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_valid_q <= 1'b0;
    end else if (flush) begin
      kept_valid_q <= 1'b0;
    end else if (scale_step) begin
      kept_valid_q <= 1'b1;
    end else if (scale_tile_end && !scale_tile.scale_keep) begin
      kept_valid_q <= 1'b0;
    end
  end

  // Queue one token per scale word, set for a repeat of the held word
  dv_fifo #(
      .WIDTH(1),
      .DEPTH(TOKEN_DEPTH)
  ) u_token_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (scale_step),
      .in_ready (token_ready),
      .in_data  (scale_repeat),
      .out_valid(token_valid),
      .out_ready(scale_pop),
      .out_data (token_repeat),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hold the last word popped from the port
  assign port_scale_pop = scale_pop && token_valid && !token_repeat;

  always_ff @(posedge clk) begin
    if (port_scale_pop) begin
      held_word_q <= port_scale_word[SCALE_PORT];
    end
  end

  // Read a later tile's scales only in cycles the data walk of the scale
  // port leaves free. At a job start every lane would otherwise spend its
  // first reads on the scales of four tiles, and the lanes meet on the same
  // banks before their first block is in.
  assign scale_lead  = tile_scale_ptr_q - tile_data_ptr_q[SCALE_PORT];
  assign scale_ahead = (scale_lead != '0) && !scale_lead[TILE_PTR_W];

  // Advance the walk. The word and the count load on every step, also the
  // last of a row, so that their load does not wait for the end test.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_scale_ptr_q     <= '0;
      scale_word_ptr_q     <= '0;
      scale_left_ptr_q     <= '0;
      scale_started_q      <= 1'b0;
      scale_started_copy_q <= '0;
    end else if (flush) begin
      tile_scale_ptr_q     <= '0;
      scale_word_ptr_q     <= '0;
      scale_left_ptr_q     <= '0;
      scale_started_q      <= 1'b0;
      scale_started_copy_q <= '0;
    end else if (scale_tile_end) begin
      tile_scale_ptr_q     <= tile_scale_ptr_q + 1'b1;
      scale_word_ptr_q     <= scale_word_ptr_q + 1'b1;
      scale_left_ptr_q     <= scale_left_ptr_q + 1'b1;
      scale_started_q      <= 1'b0;
      scale_started_copy_q <= '0;
    end else if (scale_step) begin
      scale_started_q      <= 1'b1;
      scale_started_copy_q <= '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_word_q <= '0;
      scale_left_q <= '0;
      scale_last_q <= 1'b0;
    end else begin
      if (scale_step_copy[0]) begin
        scale_word_q[WORD_SPLIT-1:0] <= scale_word_now[WORD_SPLIT-1:0];
      end
      if (scale_step_copy[1]) begin
        scale_word_q[SPM_WADDR_W-1:WORD_SPLIT] <= scale_word_now[SPM_WADDR_W-1:WORD_SPLIT];
      end
      if (scale_step_copy[2]) begin
        scale_left_q[LEFT_SPLIT-1:0] <= scale_left_next[LEFT_SPLIT-1:0];
      end
      if (scale_step_copy[3]) begin
        scale_left_q[BLOCKS_W+1:LEFT_SPLIT] <= scale_left_next[BLOCKS_W+1:LEFT_SPLIT];
        scale_last_q                        <= (scale_left_next <= $signed((BLOCKS_W + 2)'(32)));
      end
    end
  end

  // Index words of a compressed row, on the port of the scales
  assign index_tile_valid = (tile_index_ptr_q != tile_wr_ptr_q);
  assign index_tile = tile_mem_q[tile_index_ptr_q[TILE_PTR_W-1:0]];
  assign index_req_want = INDICES && !flush && index_tile_valid && index_tile.active && index_tile.sparse;
  assign index_tile_end = index_tile_valid && (!index_tile.active || !index_tile.sparse ||
      (index_take && (index_count_q == index_tile.index_words - 1'b1)));
  assign index_take = port_index_take[SCALE_PORT];
  assign index_lead = tile_index_ptr_q - tile_data_ptr_q[SCALE_PORT];
  assign index_ahead = (index_lead != '0) && !index_lead[TILE_PTR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_index_ptr_q <= '0;
      index_count_q    <= '0;
    end else if (flush) begin
      tile_index_ptr_q <= '0;
      index_count_q    <= '0;
    end else if (index_tile_end) begin
      tile_index_ptr_q <= tile_index_ptr_q + 1'b1;
      index_count_q    <= '0;
    end else if (index_take) begin
      index_count_q <= index_count_q + 1'b1;
    end
  end

  // Read ports. The first carries the transpose stage's reads, the last the
  // scales and indices.
  assign port_req_ready[0] = spm_lane_req_ready;
  assign port_rsp[0] = spm_lane_rsp;
  assign lane_spm_req_valid = port_req_valid[0];
  assign lane_spm_req = port_req[0];
  if (SECOND) begin : g_second
    assign port_req_ready[1] = spm_lane_second_req_ready;
    assign port_rsp[1] = spm_lane_second_rsp;
    assign lane_spm_second_req_valid = port_req_valid[1];
    assign lane_spm_second_req = port_req[1];
  end else begin : g_one
    assign lane_spm_second_req_valid = 1'b0;
    assign lane_spm_second_req = '0;
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Only the first port lends itself to the transpose stage
    /* verilator lint_off UNUSEDSIGNAL */
    logic shared_ready;
    logic shared_rsp_valid;
    /* verilator lint_on UNUSEDSIGNAL */

    dv_stream_port #(
        .DATA_DEPTH  (DATA_DEPTH),
        .SCALE_DEPTH (SCALE_DEPTH),
        .SCALES      (p == SCALE_PORT),
        .INDICES     (INDICES && (p == SCALE_PORT)),
        .SHARED      (SHARED && (p == 0)),
        .SHARED_DEPTH(SHARED_DEPTH)
    ) u_port (
        .clk               (clk),
        .rst_n             (rst_n),
        .data_want         (data_req_want[p]),
        .data_addr         (data_addr[p]),
        .data_take         (data_take[p]),
        .data_credit       (data_credit[p]),
        .scale_want        ((p == SCALE_PORT) && scale_read_want),
        .scale_addr        (scale_word_now),
        .scale_defer       (scale_ahead),
        .scale_pop         (port_scale_pop),
        .index_want        ((p == SCALE_PORT) && index_req_want),
        .index_addr        (index_tile.index_word + SPM_WADDR_W'(index_count_q)),
        .index_defer       (index_ahead),
        .index_pop         (index_pop),
        .shared_valid      (trans_lane_req_valid),
        .shared_addr       (trans_lane_req_addr),
        .scale_grant       (port_scale_grant[p]),
        .scale_take        (port_scale_take[p]),
        .index_take        (port_index_take[p]),
        .shared_ready      (shared_ready),
        .shared_rsp_valid  (shared_rsp_valid),
        .port_spm_req_valid(port_req_valid[p]),
        .spm_port_req_ready(port_req_ready[p]),
        .port_spm_req      (port_req[p]),
        .spm_port_rsp      (port_rsp[p]),
        .data_valid        (port_data_valid[p]),
        .data_word         (port_data_word[p]),
        .data_pop          (port_data_pop[p]),
        .data_count        (port_data_count[p]),
        .data_resv         (port_data_resv[p]),
        .scale_valid       (port_scale_valid[p]),
        .scale_word        (port_scale_word[p]),
        .index_valid       (port_index_valid[p]),
        .index_word        (port_index_word[p]),
        .port_idle         (port_idle[p])
    );

    if (p == 0) begin : g_shared
      assign lane_trans_req_ready = shared_ready;
      assign lane_trans_rsp_valid = shared_rsp_valid;
    end

    // Quiet once no data read is left to make and none is in flight
    assign port_data_quiet[p] = (port_data_resv[p] == port_data_count[p]) && !(data_req_want[p] && data_credit[p]);

    // Pop every word on abort, and otherwise the port that holds the next
    // word of the row
    assign port_data_pop[p]   = flush ? port_data_valid[p] : (data_pop && (pick == (p == 1)));
  end

  // Put the words of a row back in order. The pick restarts at the first
  // port with every row.
  assign pick = SECOND && pick_second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_second_q <= 1'b0;
    end else if (flush || unpack_tile_done) begin
      pick_second_q <= 1'b0;
    end else if (data_pop) begin
      pick_second_q <= !pick_second_q;
    end
  end

  assign data_valid  = port_data_valid[pick];
  assign data_word   = port_data_word[pick];
  assign scale_valid = token_valid && (token_repeat || port_scale_valid[SCALE_PORT]);
  assign scale_word  = token_repeat ? held_word_q : port_scale_word[SCALE_PORT];
  assign index_valid = port_index_valid[SCALE_PORT];
  assign index_word  = port_index_word[SCALE_PORT];

  // Hold words for about six more K-steps, one read's round trip through the
  // scratchpad, before the first K-step from an idle array. MXINT8 and BF16
  // lanes read at most one word every four K-steps, meet few other lanes on
  // their banks and skip the wait.
  always_comb begin
    case (unpack_tile.fmt)
      FMT_MXINT8, FMT_BF16: fill_words = '0;
      default:              fill_words = (DATA_COUNT_W + 1)'(3);
    endcase
    held_words = '0;
    for (int p = 0; p < PORTS; p++) begin
      held_words = held_words + (DATA_COUNT_W + 1)'(port_data_count[p]);
    end
  end

  // Report the read-ahead filled, or complete once no data read is left to
  // make and none is in flight
  assign lane_issue_fill = (held_words >= fill_words) || (&port_data_quiet);

  // Cut words into blocks
  assign unpack_tile_valid = !flush && (tile_unpack_ptr_q != tile_wr_ptr_q);
  assign unpack_tile = tile_mem_q[tile_unpack_ptr_q[TILE_PTR_W-1:0]];

  dv_stream_unpack u_unpack (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .tile_valid       (unpack_tile_valid),
      .tile_active      (unpack_tile.active),
      .tile_fmt         (unpack_tile.fmt),
      .tile_blocks      (unpack_tile.blocks),
      .tile_tail        (unpack_tile.tail),
      .tile_dead        (unpack_tile.dead),
      .tile_quads       (unpack_tile.quads),
      .tile_scaled      (unpack_tile.scaled),
      .tile_start       (unpack_tile.start),
      .tile_scale_offset(unpack_tile.scale_addr[4:0]),
      .tile_sparse      (unpack_tile.sparse),
      .tile_tap_blocks  (unpack_tile.tap_blocks),
      .tile_done        (unpack_tile_done),
      .data_valid       (data_valid),
      .data_word        (data_word),
      .data_pop         (data_pop),
      .scale_valid      (scale_valid),
      .scale_word       (scale_word),
      .scale_pop        (scale_pop),
      .index_valid      (index_valid),
      .index_word       (index_word),
      .index_pop        (index_pop),
      .block_valid      (lane_issue_block_valid),
      .block_ready      (issue_lane_block_ready),
      .block_data       (lane_issue_block_data),
      .block_scale      (lane_issue_block_scale),
      .block_index      (lane_issue_block_index),
      .unpack_idle      (unpack_idle)
  );

  assign lane_idle = (&port_idle) && (tile_wr_ptr_q == tile_unpack_ptr_q) && unpack_idle && !token_valid;

endmodule

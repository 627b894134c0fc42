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
    localparam int unsigned TILE_PTR_W = $clog2(TILE_DEPTH),
    // Reservations hold the tags in flight to the sum of the depths. A power
    // of two keeps every read of the tag FIFO inside it.
    localparam int unsigned TAG_DEPTH = 2 ** $clog2(
        DATA_DEPTH + SCALE_DEPTH + (SHARED ? SHARED_DEPTH : 0)
    ),
    localparam int unsigned TAG_W = SHARED ? 2 : 1,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1),
    localparam int unsigned SCALE_COUNT_W = $clog2(SCALE_DEPTH + 1)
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
    // A read port gets no write commits
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_spm_rsp_t                     spm_lane_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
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
    output logic                            lane_issue_fill,
    output logic                            lane_idle
);

  localparam logic [TAG_W-1:0] TAG_DATA = TAG_W'(0);
  localparam logic [TAG_W-1:0] TAG_SCALE = TAG_W'(1);
  localparam logic [TAG_W-1:0] TAG_SHARED = TAG_W'(2);

  // Per-lane tile command
  typedef struct packed {
    logic                   active;
    logic [SPM_WADDR_W-1:0] row_word;
    logic [1:0]             start;
    logic [WORDS_W-1:0]     row_words;
    logic [SPM_ADDR_W-1:0]  scale_addr;
    dv_fmt_e                fmt;
    logic [BLOCKS_W-1:0]    blocks;
    logic [TAIL_W-1:0]      tail;
    logic [2:0]             dead;
    logic                   wide;
  } lane_tile_t;

  lane_tile_t                      tile_mem_q          [TILE_DEPTH];
  logic        [     TILE_PTR_W:0] tile_wr_ptr_q;
  logic        [     TILE_PTR_W:0] tile_data_ptr_q;
  logic        [     TILE_PTR_W:0] tile_scale_ptr_q;
  logic        [     TILE_PTR_W:0] tile_unpack_ptr_q;
  logic                            tile_push;
  lane_tile_t                      tile_new;
  // Rows start on an 8-byte boundary
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [   SPM_ADDR_W-1:0] tile_row_addr;
  /* verilator lint_on UNUSEDSIGNAL */

  // Each walker reads its own fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tile_t                      data_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            data_tile_valid;
  logic        [      WORDS_W-1:0] data_count_q;
  logic                            data_req_want;
  logic                            data_tile_end;

  // Each walker reads its own fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tile_t                      scale_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            scale_tile_valid;
  logic                            scale_started_q;
  logic        [  SPM_WADDR_W-1:0] scale_word_q;
  logic signed [     BLOCKS_W+1:0] scale_left_q;
  logic signed [     BLOCKS_W+1:0] scale_left_now;
  logic        [  SPM_WADDR_W-1:0] scale_word_now;
  logic signed [     BLOCKS_W+1:0] scale_left_next;
  logic                            scale_req_want;
  logic                            scale_tile_end;

  logic                            req_valid_q;
  logic        [  SPM_WADDR_W-1:0] req_addr_q;
  logic                            req_load;
  logic                            req_take_scale;
  logic                            req_take_data;
  logic                            req_take_shared;
  logic        [     TILE_PTR_W:0] scale_lead;
  logic                            scale_ahead;
  logic                            data_first;

  logic        [ DATA_COUNT_W-1:0] data_resv_q;
  logic        [SCALE_COUNT_W-1:0] scale_resv_q;
  logic                            data_credit;
  logic                            scale_credit;

  logic                            tag_out_valid;
  logic        [        TAG_W-1:0] tag_out;
  logic        [        TAG_W-1:0] tag_in;
  // Room is reserved before the read, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            tag_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Room is reserved before the read, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            data_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            data_fifo_valid;
  logic                            data_fifo_pop;
  logic        [ DATA_COUNT_W-1:0] data_fifo_count;
  logic        [ DATA_COUNT_W-1:0] fill_words;
  logic        [   SPM_WORD_W-1:0] data_fifo_data;
  // Room is reserved before the read, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            scale_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            scale_fifo_valid;
  logic                            scale_fifo_pop;
  logic        [   SPM_WORD_W-1:0] scale_fifo_data;

  logic                            unpack_tile_valid;
  // Each walker reads its own fields of the tile
  /* verilator lint_off UNUSEDSIGNAL */
  lane_tile_t                      unpack_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                            unpack_tile_done;
  logic                            unpack_idle;

  // Accept tiles and place this lane's row
  assign tile_push = walk_lane_tile_valid && lane_walk_tile_ready;
  assign lane_walk_tile_ready = !flush && ((tile_wr_ptr_q - tile_unpack_ptr_q) != (TILE_PTR_W + 1)'(TILE_DEPTH));
  assign tile_row_addr = walk_lane_tile.own_rows ? ({walk_lane_row.word, 5'd0} + walk_lane_tile.base) :
      (walk_lane_tile.base + SPM_ADDR_W'(LANE) * walk_lane_tile.pitch);

  always_comb begin
    tile_new = '0;
    tile_new.active = (5'(LANE) < walk_lane_tile.lanes);
    tile_new.row_word = tile_row_addr[SPM_ADDR_W-1:5];
    tile_new.start = tile_row_addr[4:3];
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
    tile_new.wide = walk_lane_tile.wide;
  end

  always_ff @(posedge clk) begin
    if (tile_push) begin
      tile_mem_q[tile_wr_ptr_q[TILE_PTR_W-1:0]] <= tile_new;
    end
  end

  // Data words of the row
  assign data_tile_valid = (tile_data_ptr_q != tile_wr_ptr_q);
  assign data_tile = tile_mem_q[tile_data_ptr_q[TILE_PTR_W-1:0]];
  assign data_req_want = !flush && data_tile_valid && data_tile.active;
  assign data_tile_end = data_tile_valid &&
      (!data_tile.active || (req_take_data && (data_count_q == data_tile.row_words - 1'b1)));

  // Scale words of the row, walked by blocks left to cover
  assign scale_tile_valid = (tile_scale_ptr_q != tile_wr_ptr_q);
  assign scale_tile = tile_mem_q[tile_scale_ptr_q[TILE_PTR_W-1:0]];
  assign scale_word_now = scale_started_q ? scale_word_q : scale_tile.scale_addr[SPM_ADDR_W-1:5];
  assign scale_left_now = scale_started_q ? scale_left_q : $signed({2'b00, scale_tile.blocks});
  assign scale_left_next = scale_left_now - (scale_started_q ?
      (BLOCKS_W + 2)'(32) : (BLOCKS_W + 2)'(6'd32 - {1'b0, scale_tile.scale_addr[4:0]}));
  assign scale_req_want = !flush && scale_tile_valid && scale_tile.active && (scale_tile.fmt != FMT_BF16);
  assign scale_tile_end = scale_tile_valid &&
      (!scale_tile.active || (scale_tile.fmt == FMT_BF16) || (req_take_scale && (scale_left_next <= 0)));

  // Pick one request, scales first
  assign data_credit = (data_resv_q != DATA_COUNT_W'(DATA_DEPTH));
  assign scale_credit = (scale_resv_q != SCALE_COUNT_W'(SCALE_DEPTH));
  assign req_load = !req_valid_q || spm_lane_req_ready;

  // Read a later tile's scales only in cycles the data walk leaves free. At a
  // job start every lane would otherwise spend its first reads on the scales
  // of four tiles, and the lanes meet on the same banks before their first
  // block is in.
  assign scale_lead = tile_scale_ptr_q - tile_data_ptr_q;
  assign scale_ahead = (scale_lead != '0) && !scale_lead[TILE_PTR_W];
  assign data_first = scale_ahead && data_req_want && data_credit;
  assign req_take_scale = req_load && scale_req_want && scale_credit && !data_first;
  assign req_take_data = req_load && !req_take_scale && data_req_want && data_credit;

  // Lend the port to the transpose stage when the lane has no read of its own
  assign lane_trans_req_ready = SHARED && req_load && !(scale_req_want && scale_credit) &&
      !(data_req_want && data_credit);
  assign req_take_shared = lane_trans_req_ready && trans_lane_req_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= req_take_scale || req_take_data || req_take_shared;
    end
  end

  always_ff @(posedge clk) begin
    if (req_take_scale) begin
      req_addr_q <= scale_word_now;
    end else if (req_take_data) begin
      req_addr_q <= data_tile.row_word + SPM_WADDR_W'(data_count_q);
    end else if (req_take_shared) begin
      req_addr_q <= trans_lane_req_addr;
    end
  end

  assign lane_spm_req_valid = req_valid_q;
  always_comb begin
    lane_spm_req       = '0;
    lane_spm_req.addr  = req_addr_q;
    lane_spm_req.write = 1'b0;
  end

  // Walk pointers and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_wr_ptr_q     <= '0;
      tile_data_ptr_q   <= '0;
      tile_scale_ptr_q  <= '0;
      tile_unpack_ptr_q <= '0;
      data_count_q      <= '0;
      scale_started_q   <= 1'b0;
      scale_word_q      <= '0;
      scale_left_q      <= '0;
    end else if (flush) begin
      tile_wr_ptr_q     <= '0;
      tile_data_ptr_q   <= '0;
      tile_scale_ptr_q  <= '0;
      tile_unpack_ptr_q <= '0;
      data_count_q      <= '0;
      scale_started_q   <= 1'b0;
    end else begin
      if (tile_push) begin
        tile_wr_ptr_q <= tile_wr_ptr_q + 1'b1;
      end
      if (data_tile_end) begin
        tile_data_ptr_q <= tile_data_ptr_q + 1'b1;
        data_count_q    <= '0;
      end else if (req_take_data) begin
        data_count_q <= data_count_q + 1'b1;
      end
      if (scale_tile_end) begin
        tile_scale_ptr_q <= tile_scale_ptr_q + 1'b1;
        scale_started_q  <= 1'b0;
      end else if (req_take_scale) begin
        scale_started_q <= 1'b1;
        scale_word_q    <= scale_word_now + 1'b1;
        scale_left_q    <= scale_left_next;
      end
      if (unpack_tile_done) begin
        tile_unpack_ptr_q <= tile_unpack_ptr_q + 1'b1;
      end
    end
  end

  // Reserve FIFO room for every read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_resv_q  <= '0;
      scale_resv_q <= '0;
    end else begin
      if (req_take_data != data_fifo_pop) begin
        data_resv_q <= req_take_data ? data_resv_q + 1'b1 : data_resv_q - 1'b1;
      end
      if (req_take_scale != scale_fifo_pop) begin
        scale_resv_q <= req_take_scale ? scale_resv_q + 1'b1 : scale_resv_q - 1'b1;
      end
    end
  end

  // Remember the kind of every read in flight
  assign tag_in = req_take_scale ? TAG_SCALE : (req_take_data ? TAG_DATA : TAG_SHARED);

  dv_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_take_scale || req_take_data || req_take_shared),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_out_valid),
      .out_ready(spm_lane_rsp.rvalid),
      .out_data (tag_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hand the transpose stage its words
  assign lane_trans_rsp_valid = SHARED && spm_lane_rsp.rvalid && (tag_out == TAG_SHARED);

  // Returned words
  dv_fifo #(
      .WIDTH(SPM_WORD_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spm_lane_rsp.rvalid && (tag_out == TAG_DATA)),
      .in_ready (data_fifo_in_ready),
      .in_data  (spm_lane_rsp.rdata),
      .out_valid(data_fifo_valid),
      .out_ready(data_fifo_pop),
      .out_data (data_fifo_data),
      .count    (data_fifo_count)
  );

  // Hold words for about six more K-steps, one read's round trip through the
  // scratchpad, before the first K-step from an idle array. MXINT8 and BF16
  // lanes read at most one word every four K-steps, meet few other lanes on
  // their banks and skip the wait.
  always_comb begin
    case (unpack_tile.fmt)
      FMT_MXINT8, FMT_BF16: fill_words = '0;
      default:              fill_words = DATA_COUNT_W'(3);
    endcase
  end

  // Report the read-ahead filled, or complete once no data read is left to
  // make and none is in flight
  assign lane_issue_fill = (data_fifo_count >= fill_words) ||
      ((data_resv_q == data_fifo_count) && !(data_req_want && data_credit));

  dv_fifo #(
      .WIDTH(SPM_WORD_W),
      .DEPTH(SCALE_DEPTH)
  ) u_scale_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (spm_lane_rsp.rvalid && (tag_out == TAG_SCALE)),
      .in_ready (scale_fifo_in_ready),
      .in_data  (spm_lane_rsp.rdata),
      .out_valid(scale_fifo_valid),
      .out_ready(scale_fifo_pop),
      .out_data (scale_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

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
      .tile_wide        (unpack_tile.wide),
      .tile_start       (unpack_tile.start),
      .tile_scale_offset(unpack_tile.scale_addr[4:0]),
      .tile_done        (unpack_tile_done),
      .data_valid       (data_fifo_valid),
      .data_word        (data_fifo_data),
      .data_pop         (data_fifo_pop),
      .scale_valid      (scale_fifo_valid),
      .scale_word       (scale_fifo_data),
      .scale_pop        (scale_fifo_pop),
      .block_valid      (lane_issue_block_valid),
      .block_ready      (issue_lane_block_ready),
      .block_data       (lane_issue_block_data),
      .block_scale      (lane_issue_block_scale),
      .unpack_idle      (unpack_idle)
  );

  assign lane_idle = !req_valid_q && !tag_out_valid && (data_resv_q == '0) && (scale_resv_q == '0) &&
      (tile_wr_ptr_q == tile_unpack_ptr_q) && unpack_idle;

endmodule

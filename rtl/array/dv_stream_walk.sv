// Streamer tile walk

module dv_stream_walk
  import dv_pkg::DESC_INDEX_W, dv_pkg::DESC_W, dv_pkg::AXI_ADDR_W, dv_pkg::OUT_MEM, dv_pkg::SPM_ADDR_W, dv_pkg::FMT_BF16, dv_pkg::ACC_LOAD, dv_pkg::OP_GEMM, dv_pkg::OP_CONV, dv_pkg::OP_DWCONV,
      dv_pkg::dv_fmt_e, dv_pkg::dv_eng_cmd_t, dv_pkg::dv_desc_gemm_t, dv_pkg::dv_desc_conv_t;
  import dv_array_pkg::*;
#(
    parameter int unsigned ROWS     = dv_pkg::ROWS,
    parameter int unsigned COLS     = dv_pkg::COLS,
    parameter bit          TRAINING = 1'b0
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      flush,
    input  logic                      cmd_walk_valid,
    output logic                      walk_cmd_ready,
    // The array takes no rounding seed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_eng_cmd_t               cmd_walk_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                      walk_a_tile_valid,
    input  logic                      a_walk_tile_ready,
    output dv_lane_tile_t             walk_a_tile,
    output dv_lane_row_t   [ROWS-1:0] walk_a_rows,
    output logic                      walk_b_tile_valid,
    input  logic                      b_walk_tile_ready,
    output dv_lane_tile_t             walk_b_tile,
    output logic                      walk_ta_seg_valid,
    input  logic                      ta_walk_seg_ready,
    output dv_trans_seg_t             walk_ta_seg,
    output logic                      walk_tb_seg_valid,
    input  logic                      tb_walk_seg_ready,
    output dv_trans_seg_t             walk_tb_seg,
    output logic                      walk_issue_tile_valid,
    input  logic                      issue_walk_tile_ready,
    output dv_issue_tile_t            walk_issue_tile,
    output logic                      walk_out_tile_valid,
    input  logic                      out_walk_tile_ready,
    output dv_out_tile_t              walk_out_tile,
    output logic                      walk_idle
);

  localparam int unsigned ROWS_LOG2 = $clog2(ROWS);
  localparam int unsigned COLS_LOG2 = $clog2(COLS);
  localparam int unsigned M_W = 32;
  localparam int unsigned N_W = 17;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SIZE,
    WALK_WORDS,
    WALK_CONV,
    WALK_TILES,
    WALK_SPARSE
  } walk_state_e;

  walk_state_e                       walk_state_q;
  logic                              walk_live_q;
  // Each view uses its own fields of the descriptor
  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_gemm_t                     gemm;
  dv_desc_conv_t                     conv;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [       DESC_W-1:0] desc_q;
  logic          [ DESC_INDEX_W-1:0] index_q;

  // Descriptor constants
  logic                              conv_q;
  logic                              depthwise_q;
  logic          [             15:0] channel_q;
  logic          [             15:0] channel_next;
  logic          [             13:0] a_channel_units_q;
  logic                              dw_bf16;
  logic          [             13:0] b_channel_units_q;
  logic          [   SPM_ADDR_W-1:0] a_channel_offset;
  logic          [   SPM_ADDR_W-1:0] b_channel_offset;
  logic          [      WORDS_W-1:0] a_channel_words;
  // Only whole words of the rounded-up sums count
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [              3:0] a_channel_sum;
  logic          [              3:0] b_channel_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [      WORDS_W-1:0] b_channel_words;
  dv_fmt_e                           fmt_a_q;
  dv_fmt_e                           fmt_b_q;
  logic                              acc_load_q;
  logic                              trans_a_q;
  logic                              trans_b_q;
  logic                              sparse_q;
  logic          [   SPM_ADDR_W-1:0] index_addr_q;
  logic          [   SPM_ADDR_W-1:0] index_pitch_q;
  logic          [      WORDS_W-1:0] index_words_q;
  logic          [   SPM_ADDR_W-1:0] index_tile_q;
  // Only whole words of the rounded-up sums count
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [     BLOCKS_W+3:0] b_sparse_quads;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [             15:0] k_q;
  logic          [              3:0] panel_q;
  logic          [              3:0] steps_q;
  logic          [          M_W-1:0] m_q;
  logic          [          N_W-1:0] n_q;
  logic          [     BLOCKS_W-1:0] seg_blocks_q;
  logic          [     BLOCKS_W-1:0] tile_blocks_q;
  logic          [              5:0] taps_q;
  logic          [       TAIL_W-1:0] tail_q;
  logic          [              2:0] dead_q;
  // Groups of 4 channels drop the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [             15:0] c_in_m1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     BLOCKS_W-1:0] conv_groups;
  logic          [      WORDS_W-1:0] a_words_q;
  logic          [      WORDS_W-1:0] b_words_q;
  logic          [          M_W-1:0] stripes_q;
  logic          [          N_W-1:0] col_tiles_q;
  logic          [   SPM_ADDR_W-1:0] a_addr_q;
  logic          [   SPM_ADDR_W-1:0] a_pitch_q;
  logic          [   SPM_ADDR_W-1:0] a_scale_addr_q;
  logic          [SCALE_PITCH_W-1:0] a_scale_pitch_q;
  logic          [   SPM_ADDR_W-1:0] b_addr_q;
  logic          [   SPM_ADDR_W-1:0] b_pitch_q;
  logic          [   SPM_ADDR_W-1:0] b_scale_addr_q;
  logic          [SCALE_PITCH_W-1:0] b_scale_pitch_q;
  logic          [   SPM_ADDR_W-1:0] out_addr_q;
  logic          [   SPM_ADDR_W-1:0] out_pitch_q;
  logic                              bf16;
  // BF16 groups drop the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [             16:0] k_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [     BLOCKS_W+2:0] a_units;
  logic          [     BLOCKS_W+2:0] b_units;

  // Walk position
  logic          [          M_W-1:0] stripe_q;
  logic          [          M_W-1:0] panel_stripe_q;
  logic          [              3:0] stripe_in_panel_q;
  logic          [          N_W-1:0] col_tile_q;
  logic                              first_seg_q;
  logic                              desc_start_q;
  logic          [   SPM_ADDR_W-1:0] a_stripe_q;
  logic          [   SPM_ADDR_W-1:0] a_panel_q;
  logic          [   SPM_ADDR_W-1:0] a_scale_stripe_q;
  logic          [   SPM_ADDR_W-1:0] a_scale_panel_q;
  logic          [   SPM_ADDR_W-1:0] b_tile_q;
  logic          [   SPM_ADDR_W-1:0] b_scale_tile_q;
  logic          [   SPM_ADDR_W-1:0] b_tap_q;
  logic          [   SPM_ADDR_W-1:0] b_tap_scale_q;
  logic          [   SPM_ADDR_W-1:0] out_stripe_q;
  logic          [   SPM_ADDR_W-1:0] out_panel_q;
  logic          [   SPM_ADDR_W-1:0] out_col_q;
  logic                              mem_q;
  logic          [   AXI_ADDR_W-1:0] mem_stripe_q;
  logic          [   AXI_ADDR_W-1:0] mem_panel_q;
  logic          [            M_W:0] m_left_q;
  logic          [            M_W:0] m_panel_left_q;
  logic          [            N_W:0] n_left_q;
  logic          [              4:0] a_lanes;
  logic          [              4:0] b_lanes;

  logic                              seg_fire;
  logic                              seg_last;
  logic                              tile_last;
  logic                              last_stripe;
  logic                              last_col_tile;
  logic                              last_panel;
  logic          [   SPM_ADDR_W-1:0] a_stripe_step;
  logic          [   SPM_ADDR_W-1:0] a_scale_stripe_step;
  logic          [   SPM_ADDR_W-1:0] out_stripe_step;
  logic          [   SPM_ADDR_W-1:0] b_tile_step;

  logic                              conv_start;
  logic                              conv_ready;
  logic                              conv_stripe_step;
  logic                              conv_tap_reset;
  logic                              conv_tap_step;
  logic                              conv_tap_last;

  assign gemm = dv_desc_gemm_t'(desc_q);
  assign conv = dv_desc_conv_t'(desc_q);
  assign walk_cmd_ready = walk_live_q && !flush && (walk_state_q == WALK_IDLE);
  assign walk_idle = (walk_state_q == WALK_IDLE);

  // Take no command until the first edge out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_live_q <= 1'b0;
    end else begin
      walk_live_q <= 1'b1;
    end
  end

  // Size the blocks of a row or of a kernel tap
  assign bf16 = (gemm.fmt_a == FMT_BF16);
  assign k_round = bf16 ? ({1'b0, gemm.k} + 17'd3) : ({1'b0, gemm.k} + 17'd31);
  assign a_units = (BLOCKS_W + 3)'(seg_blocks_q) * (BLOCKS_W + 3)'(block_units(fmt_a_q)) + (BLOCKS_W + 3)'(3);
  assign b_units = (BLOCKS_W + 3)'(seg_blocks_q) * (BLOCKS_W + 3)'(block_units(fmt_b_q)) + (BLOCKS_W + 3)'(3);

  // A BF16 tap is read as groups of 4 channels, 8 to a block of 32, and the
  // groups past C in its last block are dead
  assign c_in_m1 = conv.c_in - 1'b1;
  assign conv_groups = BLOCKS_W'({c_in_m1[15:5], 3'd0}) + BLOCKS_W'(8);

  // Stripe strides. A transposed stripe or tile starts 2 bytes per lane
  // further along the stored row.
  assign a_stripe_step = trans_a_q ? SPM_ADDR_W'(2 * ROWS) : (a_pitch_q << ROWS_LOG2);
  assign b_tile_step = trans_b_q ? SPM_ADDR_W'(2 * COLS) : (b_pitch_q << COLS_LOG2);
  assign a_scale_stripe_step = SPM_ADDR_W'(a_scale_pitch_q) << ROWS_LOG2;
  assign out_stripe_step = out_pitch_q << ROWS_LOG2;

  // Position within the walk
  assign seg_last = !conv_q || conv_tap_last;
  assign last_stripe = (stripe_in_panel_q == panel_q - 1'b1) || (stripe_q == stripes_q - 1'b1);
  assign last_col_tile = (col_tile_q == col_tiles_q - 1'b1);
  assign last_panel = (stripe_q == stripes_q - 1'b1);
  assign tile_last = seg_last && last_stripe && last_col_tile && last_panel;
  assign a_lanes = (m_left_q >= (M_W + 1)'(ROWS)) ? 5'(ROWS) : 5'(m_left_q);
  assign b_lanes = (n_left_q >= (N_W + 1)'(COLS)) ? 5'(COLS) : 5'(n_left_q);

  // Every lane takes each segment, the issue and the drain each tile
  assign seg_fire = (walk_state_q == WALK_TILES) && a_walk_tile_ready && b_walk_tile_ready &&
      ta_walk_seg_ready && tb_walk_seg_ready &&
      (!first_seg_q || (issue_walk_tile_ready && out_walk_tile_ready));
  assign walk_a_tile_valid = seg_fire;
  assign walk_b_tile_valid = seg_fire && (!sparse_q || first_seg_q);
  assign walk_ta_seg_valid = seg_fire;
  assign walk_tb_seg_valid = seg_fire;
  assign walk_issue_tile_valid = seg_fire && first_seg_q;
  assign walk_out_tile_valid = seg_fire && first_seg_q;

  // Segment and tile fields per consumer
  always_comb begin
    walk_a_tile = '0;
    walk_a_tile.own_rows = conv_q;
    walk_a_tile.base = conv_q ? a_channel_offset : a_stripe_q;
    walk_a_tile.pitch = a_pitch_q;
    // A CONV lane reads every block of its pixel, a DWCONV lane only the
    // block of the tile's channels
    walk_a_tile.scale_base = !conv_q ? a_scale_stripe_q : (depthwise_q ? SPM_ADDR_W'(channel_q[15:5]) : '0);
    walk_a_tile.scale_pitch = a_scale_pitch_q;
    walk_a_tile.fmt = fmt_a_q;
    walk_a_tile.blocks = seg_blocks_q;
    walk_a_tile.tail = tail_q;
    walk_a_tile.dead = dead_q;
    walk_a_tile.wide = dw_bf16;
    walk_a_tile.row_words = depthwise_q ? a_channel_words : a_words_q;
    walk_a_tile.lanes = trans_a_q ? 5'd0 : a_lanes;
    walk_a_tile.scale_keep = !desc_start_q;

    walk_b_tile = '0;
    walk_b_tile.own_rows = 1'b0;
    walk_b_tile.base = b_tile_q + b_tap_q + b_channel_offset;
    walk_b_tile.pitch = b_pitch_q;
    walk_b_tile.scale_base = b_scale_tile_q + b_tap_scale_q + (depthwise_q ? SPM_ADDR_W'(channel_q[15:5]) : '0);
    walk_b_tile.scale_pitch = b_scale_pitch_q;
    walk_b_tile.fmt = fmt_b_q;
    walk_b_tile.blocks = sparse_q ? tile_blocks_q : seg_blocks_q;
    walk_b_tile.tail = tail_q;
    walk_b_tile.dead = dead_q;
    walk_b_tile.wide = dw_bf16;
    walk_b_tile.row_words = depthwise_q ? b_channel_words : b_words_q;
    walk_b_tile.lanes = trans_b_q ? 5'd0 : (depthwise_q ? 5'd1 : b_lanes);
    walk_b_tile.scale_keep = !desc_start_q;
    walk_b_tile.sparse = sparse_q;
    walk_b_tile.tap_blocks = seg_blocks_q;
    walk_b_tile.index_base = index_tile_q;
    walk_b_tile.index_pitch = index_pitch_q;
    walk_b_tile.index_words = index_words_q;

    // Transposed operands skip the lanes and go through the transpose stages
    walk_ta_seg = '0;
    walk_ta_seg.trans = trans_a_q;
    walk_ta_seg.base = a_stripe_q;
    walk_ta_seg.pitch = a_pitch_q;
    walk_ta_seg.rows = k_q;
    walk_ta_seg.blocks = seg_blocks_q;
    walk_ta_seg.lanes = a_lanes;

    walk_tb_seg = '0;
    walk_tb_seg.trans = trans_b_q;
    walk_tb_seg.base = b_tile_q;
    walk_tb_seg.pitch = b_pitch_q;
    walk_tb_seg.rows = k_q;
    walk_tb_seg.blocks = seg_blocks_q;
    walk_tb_seg.lanes = b_lanes;

    walk_issue_tile = '0;
    walk_issue_tile.fmt_a = fmt_a_q;
    walk_issue_tile.fmt_b = fmt_b_q;
    walk_issue_tile.steps = steps_q;
    walk_issue_tile.blocks = tile_blocks_q;
    walk_issue_tile.acc_load = acc_load_q;
    walk_issue_tile.depthwise = depthwise_q;
    walk_issue_tile.sparse = sparse_q;
    walk_issue_tile.channel = dw_bf16 ? {3'd0, channel_q[1:0]} : channel_q[4:0];

    walk_out_tile = '0;
    walk_out_tile.index = index_q;
    walk_out_tile.desc_last = last_stripe && last_col_tile && last_panel;
    walk_out_tile.acc_load = acc_load_q;
    walk_out_tile.out_base = out_stripe_q + out_col_q;
    walk_out_tile.mem = mem_q;
    walk_out_tile.mem_base = mem_stripe_q + AXI_ADDR_W'(out_col_q);
    walk_out_tile.out_pitch = out_pitch_q;
    walk_out_tile.rows = a_lanes;
    walk_out_tile.cols = 4'(b_lanes);
  end

  // Sequence descriptors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_state_q <= WALK_IDLE;
    end else if (flush) begin
      walk_state_q <= WALK_IDLE;
    end else begin
      case (walk_state_q)
        WALK_IDLE: begin
          if (cmd_walk_valid && walk_cmd_ready) begin
            walk_state_q <= WALK_SIZE;
          end
        end
        WALK_SIZE: begin
          walk_state_q <= WALK_WORDS;
        end
        WALK_WORDS: begin
          walk_state_q <= sparse_q ? WALK_SPARSE : (conv_q ? WALK_CONV : WALK_TILES);
        end
        WALK_SPARSE: begin
          walk_state_q <= conv_q ? WALK_CONV : WALK_TILES;
        end
        WALK_CONV: begin
          if (conv_ready) begin
            walk_state_q <= WALK_TILES;
          end
        end
        WALK_TILES: begin
          if (seg_fire && tile_last) begin
            walk_state_q <= WALK_IDLE;
          end
        end
        default: begin
          walk_state_q <= WALK_IDLE;
        end
      endcase
    end
  end

  // Capture the descriptor
  always_ff @(posedge clk) begin
    if (cmd_walk_valid && walk_cmd_ready) begin
      desc_q  <= cmd_walk_cmd.desc;
      index_q <= cmd_walk_cmd.index;
    end
  end

  // Bring GEMM and CONV to one set of constants
  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_SIZE) begin
      conv_q      <= (gemm.hdr.opcode == OP_CONV) || (gemm.hdr.opcode == OP_DWCONV);
      depthwise_q <= (gemm.hdr.opcode == OP_DWCONV);
      fmt_a_q     <= gemm.fmt_a;
      fmt_b_q     <= gemm.fmt_b;
      acc_load_q  <= (gemm.acc == ACC_LOAD);
      mem_q       <= TRAINING && (gemm.out_kind == OUT_MEM);
      trans_a_q   <= TRAINING && (gemm.hdr.opcode == OP_GEMM) && gemm.trans_a;
      trans_b_q   <= TRAINING && (gemm.hdr.opcode == OP_GEMM) && gemm.trans_b;
      sparse_q    <= (gemm.hdr.opcode != OP_DWCONV) && gemm.sparse;
      k_q         <= gemm.k;
      if (gemm.hdr.opcode == OP_DWCONV) begin
        steps_q <= 4'd1;
      end else if (gemm.sparse) begin
        steps_q <= sparse_steps(gemm.fmt_a);
      end else begin
        steps_q <= pair_steps(gemm.fmt_a, gemm.fmt_b);
      end
      // GEMM and CONV keep the index fields in the same bits
      index_addr_q  <= {gemm.idx_addr_hi, gemm.idx_addr_lo};
      index_pitch_q <= {gemm.idx_pitch_hi, gemm.idx_pitch_lo};
      if (gemm.hdr.opcode == OP_DWCONV) begin
        panel_q         <= 4'd1;
        m_q             <= M_W'(conv.out_h) * M_W'(conv.out_w);
        n_q             <= N_W'(conv.c_in);
        seg_blocks_q    <= BLOCKS_W'(1);
        tail_q          <= bf16 ? 6'd8 : 6'd32;
        dead_q          <= 3'd0;
        taps_q          <= 6'(conv.kernel_h_m1 + 3'd1) * 6'(conv.kernel_w_m1 + 3'd1);
        a_addr_q        <= conv.ifm_addr;
        a_pitch_q       <= conv.pixel_pitch;
        a_scale_addr_q  <= conv.ifm_scale_addr;
        a_scale_pitch_q <= conv.ifm_scale_pitch;
        b_addr_q        <= conv.w_addr;
        b_pitch_q       <= conv.w_pitch;
        b_scale_addr_q  <= conv.w_scale_addr;
        b_scale_pitch_q <= conv.w_scale_pitch;
        out_addr_q      <= conv.out_addr;
        out_pitch_q     <= conv.out_pitch;
      end else if (gemm.hdr.opcode == OP_CONV) begin
        panel_q <= 4'd1;
        m_q <= M_W'(conv.out_h) * M_W'(conv.out_w);
        n_q <= N_W'(conv.c_out);
        seg_blocks_q <= bf16 ? conv_groups : BLOCKS_W'(({1'b0, conv.c_in} + 17'd31) >> 5);
        tail_q          <= bf16 ? ((conv.c_in[1:0] == 2'd0) ? 6'd4 : 6'(conv.c_in[1:0]))
                                : ((conv.c_in[4:0] == 5'd0) ? 6'd32 : 6'(conv.c_in[4:0]));
        dead_q <= bf16 ? ~c_in_m1[4:2] : 3'd0;
        taps_q <= 6'(conv.kernel_h_m1 + 3'd1) * 6'(conv.kernel_w_m1 + 3'd1);
        a_addr_q <= conv.ifm_addr;
        a_pitch_q <= conv.pixel_pitch;
        a_scale_addr_q <= conv.ifm_scale_addr;
        a_scale_pitch_q <= conv.ifm_scale_pitch;
        b_addr_q <= conv.w_addr;
        b_pitch_q <= conv.w_pitch;
        b_scale_addr_q <= conv.w_scale_addr;
        b_scale_pitch_q <= conv.w_scale_pitch;
        out_addr_q <= conv.out_addr;
        out_pitch_q <= conv.out_pitch;
      end else begin
        panel_q <= gemm.panel;
        m_q <= M_W'(gemm.m);
        n_q <= N_W'(gemm.n);
        seg_blocks_q <= bf16 ? BLOCKS_W'(k_round[16:2]) : BLOCKS_W'(k_round[16:5]);
        tail_q          <= bf16 ? ((gemm.k[1:0] == 2'd0) ? 6'd4 : 6'(gemm.k[1:0]))
                                : ((gemm.k[4:0] == 5'd0) ? 6'd32 : 6'(gemm.k[4:0]));
        dead_q <= 3'd0;
        taps_q <= 6'd1;
        a_addr_q <= gemm.a_addr;
        a_pitch_q <= gemm.a_pitch;
        a_scale_addr_q <= gemm.a_scale_addr;
        a_scale_pitch_q <= gemm.a_scale_pitch;
        b_addr_q <= gemm.b_addr;
        b_pitch_q <= gemm.b_pitch;
        b_scale_addr_q <= gemm.b_scale_addr;
        b_scale_pitch_q <= gemm.b_scale_pitch;
        out_addr_q <= gemm.out_addr;
        out_pitch_q <= gemm.out_pitch;
      end
    end
    if (walk_state_q == WALK_WORDS) begin
      a_words_q     <= WORDS_W'(a_units >> 2);
      b_words_q     <= WORDS_W'(b_units >> 2);
      tile_blocks_q <= BLOCKS_W'(taps_q) * seg_blocks_q;
      stripes_q     <= M_W'(({1'b0, m_q} + (M_W + 1)'(ROWS - 1)) >> ROWS_LOG2);
      col_tiles_q   <= N_W'(({1'b0, n_q} + (N_W + 1)'(COLS - 1)) >> COLS_LOG2);
    end

    // A compressed B row holds the blocks of every tap back to back, so the B
    // lanes walk it as one segment per tile, one index word per 8 blocks
    if (walk_state_q == WALK_SPARSE) begin
      b_words_q     <= WORDS_W'(b_sparse_quads >> 3);
      index_words_q <= WORDS_W'(({4'd0, tile_blocks_q} + (BLOCKS_W + 4)'(7)) >> 3);
    end
  end

  assign b_sparse_quads = (BLOCKS_W + 4)'(tile_blocks_q) * (BLOCKS_W + 4)'(block_quads(
      fmt_b_q, 1'b1
  )) + (BLOCKS_W + 4)'(7);

  // Find the block offset of a channel group, from the channel's 4-channel
  // group number
  function automatic logic [13:0] channel_units(logic [13:0] quad, dv_fmt_e fmt, logic depthwise, logic wide);
    if (!depthwise) begin
      channel_units = '0;
    end else if (wide) begin
      channel_units = quad;
    end else begin
      channel_units = 14'(quad[13:3]) * 14'(block_units(fmt));
    end
  endfunction

  // Channel group of a depthwise tile, and where its block starts. The
  // block offsets are registered with the channel, because their multiply
  // would otherwise sit in front of every lane's tile address.
  assign channel_next = last_col_tile ? '0 : channel_q + 16'(COLS);

  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_WORDS) begin
      channel_q <= '0;
      a_channel_units_q <= '0;
      b_channel_units_q <= '0;
    end else if (seg_fire && seg_last && last_stripe) begin
      channel_q <= channel_next;
      a_channel_units_q <= channel_units(channel_next[15:2], fmt_a_q, depthwise_q, dw_bf16);
      b_channel_units_q <= channel_units(channel_next[15:2], fmt_b_q, depthwise_q, dw_bf16);
    end
  end

  // A BF16 depthwise tile reads 8 channels from the 8-byte group that holds
  // its first channel, and the issue moves that channel to element 0
  assign dw_bf16 = depthwise_q && (fmt_a_q == FMT_BF16);
  assign a_channel_offset = SPM_ADDR_W'({a_channel_units_q, 3'd0});
  assign b_channel_offset = SPM_ADDR_W'({b_channel_units_q, 3'd0});
  assign a_channel_sum = 4'(a_channel_units_q[1:0]) + (dw_bf16 ? 4'd2 : 4'(block_units(fmt_a_q))) + 4'd3;
  assign b_channel_sum = 4'(b_channel_units_q[1:0]) + (dw_bf16 ? 4'd2 : 4'(block_units(fmt_b_q))) + 4'd3;
  assign a_channel_words = WORDS_W'(a_channel_sum[3:2]);
  assign b_channel_words = WORDS_W'(b_channel_sum[3:2]);

  // Pixel rows of a convolution
  assign conv_start = (walk_state_q == WALK_WORDS) && conv_q;
  assign conv_tap_reset = (walk_state_q == WALK_WORDS) || (seg_fire && seg_last);
  assign conv_tap_step = seg_fire && !seg_last;
  assign conv_stripe_step = seg_fire && seg_last && last_stripe && last_col_tile;

  dv_stream_conv #(
      .ROWS(ROWS)
  ) u_conv (
      .clk             (clk),
      .rst_n           (rst_n),
      .conv_start      (conv_start),
      .conv_desc       (conv),
      .conv_ready      (conv_ready),
      .conv_stripe_step(conv_stripe_step),
      .conv_tap_reset  (conv_tap_reset),
      .conv_tap_step   (conv_tap_step),
      .conv_tap_last   (conv_tap_last),
      .conv_rows       (walk_a_rows)
  );

  // Step through taps, stripes, column tiles and panels
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stripe_q          <= '0;
      panel_stripe_q    <= '0;
      stripe_in_panel_q <= '0;
      col_tile_q        <= '0;
      first_seg_q       <= 1'b1;
      desc_start_q      <= 1'b1;
    end else if (walk_state_q == WALK_WORDS) begin
      stripe_q          <= '0;
      panel_stripe_q    <= '0;
      stripe_in_panel_q <= '0;
      col_tile_q        <= '0;
      first_seg_q       <= 1'b1;
      desc_start_q      <= 1'b1;
    end else if (seg_fire) begin
      first_seg_q  <= seg_last;
      desc_start_q <= 1'b0;
      if (seg_last) begin
        if (!last_stripe) begin
          stripe_q          <= stripe_q + 1'b1;
          stripe_in_panel_q <= stripe_in_panel_q + 1'b1;
        end else if (!last_col_tile) begin
          stripe_q          <= panel_stripe_q;
          stripe_in_panel_q <= '0;
          col_tile_q        <= col_tile_q + 1'b1;
        end else begin
          stripe_q          <= stripe_q + 1'b1;
          panel_stripe_q    <= stripe_q + 1'b1;
          stripe_in_panel_q <= '0;
          col_tile_q        <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_state_q == WALK_WORDS) begin
      a_stripe_q       <= a_addr_q;
      a_panel_q        <= a_addr_q;
      a_scale_stripe_q <= a_scale_addr_q;
      a_scale_panel_q  <= a_scale_addr_q;
      b_tile_q         <= b_addr_q;
      b_scale_tile_q   <= b_scale_addr_q;
      index_tile_q     <= index_addr_q;
      b_tap_q          <= '0;
      b_tap_scale_q    <= '0;
      out_stripe_q     <= out_addr_q;
      out_panel_q      <= out_addr_q;
      mem_stripe_q     <= conv_q ? conv.out_mem_addr : gemm.out_mem_addr;
      mem_panel_q      <= conv_q ? conv.out_mem_addr : gemm.out_mem_addr;
      out_col_q        <= '0;
      m_left_q         <= {1'b0, m_q};
      m_panel_left_q   <= {1'b0, m_q};
      n_left_q         <= {1'b0, n_q};
    end else if (seg_fire && !seg_last) begin
      b_tap_q <= b_tap_q + (depthwise_q ? b_pitch_q : {b_words_q[SPM_ADDR_W-6:0], 5'd0});
      b_tap_scale_q <= b_tap_scale_q + (depthwise_q ? SPM_ADDR_W'(b_scale_pitch_q) : SPM_ADDR_W'(seg_blocks_q));
    end else if (seg_fire) begin
      b_tap_q       <= '0;
      b_tap_scale_q <= '0;
      if (!last_stripe) begin
        a_stripe_q       <= a_stripe_q + a_stripe_step;
        a_scale_stripe_q <= a_scale_stripe_q + a_scale_stripe_step;
        out_stripe_q     <= out_stripe_q + out_stripe_step;
        mem_stripe_q     <= mem_stripe_q + (AXI_ADDR_W'(out_pitch_q) << ROWS_LOG2);
        m_left_q         <= m_left_q - (M_W + 1)'(ROWS);
      end else if (!last_col_tile) begin
        a_stripe_q       <= a_panel_q;
        a_scale_stripe_q <= a_scale_panel_q;
        out_stripe_q     <= out_panel_q;
        mem_stripe_q     <= mem_panel_q;
        m_left_q         <= m_panel_left_q;
        if (!depthwise_q) begin
          b_tile_q       <= b_tile_q + b_tile_step;
          b_scale_tile_q <= b_scale_tile_q + (SPM_ADDR_W'(b_scale_pitch_q) << COLS_LOG2);
          index_tile_q   <= index_tile_q + (index_pitch_q << COLS_LOG2);
        end
        out_col_q <= out_col_q + SPM_ADDR_W'(COLS * 4);
        n_left_q  <= n_left_q - (N_W + 1)'(COLS);
      end else begin
        a_stripe_q       <= a_stripe_q + a_stripe_step;
        a_panel_q        <= a_stripe_q + a_stripe_step;
        a_scale_stripe_q <= a_scale_stripe_q + a_scale_stripe_step;
        a_scale_panel_q  <= a_scale_stripe_q + a_scale_stripe_step;
        out_stripe_q     <= out_stripe_q + out_stripe_step;
        out_panel_q      <= out_stripe_q + out_stripe_step;
        mem_stripe_q     <= mem_stripe_q + (AXI_ADDR_W'(out_pitch_q) << ROWS_LOG2);
        mem_panel_q      <= mem_stripe_q + (AXI_ADDR_W'(out_pitch_q) << ROWS_LOG2);
        out_col_q        <= '0;
        m_left_q         <= m_left_q - (M_W + 1)'(ROWS);
        m_panel_left_q   <= m_left_q - (M_W + 1)'(ROWS);
        b_tile_q         <= b_addr_q;
        b_scale_tile_q   <= b_scale_addr_q;
        index_tile_q     <= index_addr_q;
        n_left_q         <= {1'b0, n_q};
      end
    end
  end

endmodule

// VQ read sequencer

module dv_vq_seq
  import dv_pkg::*;
  import dv_vq_pkg::*;
#(
    parameter bit TRAINING = 1'b0
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              cmd_valid,
    output logic                              cmd_ready,
    input  dv_eng_cmd_t                       cmd,
    input  logic         [         SEQ_W-1:0] cmd_seq,
    input  logic                              slot_free,
    input  logic                              abort,
    output logic                              group_valid,
    input  logic                              group_ready,
    output dv_vq_group_t                      group,
    output logic         [   SPM_WADDR_W-1:0] group_addr   [RD_PORTS],
    output logic         [      RD_PORTS-1:0] claim,
    output logic         [   SPM_WADDR_W-1:0] claim_addr   [RD_PORTS],
    output logic         [FACTOR_ISSUE_W-1:0] factor_count,
    output logic         [   SPM_WADDR_W-1:0] factor_addr,
    output logic         [ FACTOR_SLOT_W-1:0] factor_slot,
    output logic                              factor_urgent,
    input  logic         [FACTOR_ISSUE_W-1:0] factor_taken,
    input  logic                              factor_free,
    output logic                              busy
);

  typedef enum logic [2:0] {
    SEQ_IDLE  = 3'd0,
    SEQ_QUANT = 3'd1,
    SEQ_PARAM = 3'd2,
    SEQ_ROWS  = 3'd3,
    SEQ_QCOL  = 3'd4
  } dv_vq_seq_state_e;

  localparam int unsigned BLK_W = 11;
  localparam int unsigned VECTOR_W = 14;
  localparam int unsigned STRIPE_W = 12;
  localparam int unsigned FACTOR_STEPS = 2 ** FACTOR_ISSUE_W;

  dv_vq_seq_state_e                     seq_state_q;
  // Each view of the raw descriptor uses only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_quant_t                       cmd_quant;
  dv_desc_vec_t                         cmd_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                 seq_accept;
  logic             [             15:0] cmd_cols;
  logic                                 seq_step;
  logic                                 seq_desc_first_q;

  // Descriptor fields held while running
  logic             [        SEQ_W-1:0] desc_seq_q;
  dv_fmt_e                              desc_fmt_q;
  dv_round_e                            desc_round_q;
  dv_vec_ops_t                          desc_ops_q;
  logic             [             15:0] desc_rows_q;
  logic             [             15:0] desc_cols_q;
  logic             [             31:0] desc_seed_q;
  logic             [ DESC_INDEX_W-1:0] desc_index_q;
  logic             [  SPM_WADDR_W-1:0] desc_src_pitch_q;
  logic             [  SPM_WADDR_W-1:0] desc_dst_pitch_q;
  logic             [  SPM_WADDR_W-1:0] desc_res_pitch_q;
  logic             [   SPM_ADDR_W-1:0] desc_scale_pitch_q;
  logic             [  SPM_WADDR_W-1:0] desc_src_base_q;
  logic             [  SPM_WADDR_W-1:0] desc_dst_base_q;
  logic             [  SPM_WADDR_W-1:0] desc_res_base_q;
  logic             [  SPM_WADDR_W-1:0] desc_vscale_q;
  logic             [  SPM_WADDR_W-1:0] desc_vbias_q;
  logic             [        BLK_W-1:0] desc_last_blk_q;
  logic                                 desc_rowscale_q;
  logic             [  SPM_WADDR_W-1:0] desc_factor_base_q;
  logic             [     VECTOR_W-1:0] desc_factor_words_q;

  // Walk position
  logic             [             15:0] walk_row_q;
  logic             [        BLK_W-1:0] walk_blk_q;
  logic                                 walk_half_q;
  logic             [             15:0] walk_col_q;
  logic             [  SPM_WADDR_W-1:0] walk_src_row_q;
  logic             [  SPM_WADDR_W-1:0] walk_dst_row_q;
  logic             [  SPM_WADDR_W-1:0] walk_res_row_q;
  logic             [   SPM_ADDR_W-1:0] walk_scale_row_q;
  logic             [  SPM_WADDR_W-1:0] walk_src_ptr_q;
  logic             [FACTOR_SLOT_W-1:0] walk_slot_q;

  logic                                 walk_row_last;
  logic                                 walk_blk_last;
  logic             [             16:0] walk_left;
  logic             [             16:0] walk_left_q;
  logic             [        LANES-1:0] walk_lanes;
  logic                                 walk_hi_word;
  logic             [             16:0] walk_left_next;
  logic                                 walk_stripe_last;
  logic                                 walk_has_param;
  logic                                 walk_window_first;
  logic                                 walk_window_last;
  logic                                 walk_row_step;
  logic                                 walk_row_wait;
  logic                                 walk_row_blocked;
  logic                                 walk_vec;
  logic             [  SPM_WADDR_W-1:0] walk_src_stripe;
  logic             [  SPM_WADDR_W-1:0] walk_dst_stripe;
  logic             [  SPM_WADDR_W-1:0] walk_res_stripe;

  // First source or scale word and first residual or bias word of the VEC group, with the
  // words after them
  logic             [  SPM_WADDR_W-1:0] claim_word          [           2];
  logic             [  SPM_WADDR_W-1:0] claim_word_q        [           2];
  logic             [  SPM_WADDR_W-1:0] claim_next_q        [           2];

  // Row factors of a VEC row scale
  logic                                 cmd_rowscale;
  logic             [     VECTOR_W-1:0] cmd_vector_words;
  logic             [     STRIPE_W-1:0] cmd_stripes;
  logic             [  SPM_WADDR_W-1:0] cmd_factor_base;

  // Row factor stream, read ahead of the rows into the factor buffer
  logic             [  SPM_WADDR_W-1:0] factor_addr_q;
  logic             [     VECTOR_W-1:0] factor_pass_left_q;
  logic             [     STRIPE_W-1:0] factor_passes_q;
  logic             [FACTOR_SLOT_W-1:0] factor_slot_q;
  logic             [ FACTOR_CNT_W-1:0] factor_used_q;
  logic             [ FACTOR_CNT_W-1:0] factor_lead_q;
  logic             [ FACTOR_CNT_W-1:0] factor_room;
  logic                                 factor_active;
  logic                                 factor_issue;
  logic                                 factor_pass_end;
  logic             [  SPM_WADDR_W-1:0] factor_addr_next    [FACTOR_STEPS];
  logic             [     VECTOR_W-1:0] factor_left_next    [FACTOR_STEPS];
  logic             [ FACTOR_STEPS-1:0] factor_end_at;

  // Column-axis walk
  logic                                 col_start;
  logic                                 col_quant;
  dv_vq_group_t                         col_group;
  logic             [  SPM_WADDR_W-1:0] col_addr            [    RD_PORTS];
  logic                                 col_last;
  dv_vq_group_t                         row_group;
  logic             [  SPM_WADDR_W-1:0] row_addr            [    RD_PORTS];

  assign cmd_quant = dv_desc_quant_t'(cmd.desc);
  assign cmd_vec = dv_desc_vec_t'(cmd.desc);
  assign col_quant = TRAINING && (cmd_quant.hdr.opcode == OP_QUANT) && (cmd_quant.axis == AXIS_COL);
  assign col_start = seq_accept && col_quant;
  assign cmd_cols = (cmd_quant.hdr.opcode == OP_QUANT) ? cmd_quant.cols : cmd_vec.cols;

  // Column-axis walk, built only for training
  if (TRAINING) begin : g_col
    dv_vq_seq_col u_col (
        .clk(clk),
        .rst_n(rst_n),
        .start(col_start),
        .cmd(cmd),
        .cmd_seq(cmd_seq),
        .step(seq_step && (seq_state_q == SEQ_QCOL)),
        .group(col_group),
        .group_addr(col_addr),
        .group_last(col_last)
    );
  end else begin : g_no_col
    logic unused_col;

    assign unused_col = col_start;
    assign col_group  = '0;
    assign col_last   = 1'b1;
    for (genvar p = 0; p < RD_PORTS; p++) begin : g_port
      assign col_addr[p] = '0;
    end
  end

  assign cmd_ready = (seq_state_q == SEQ_IDLE) && slot_free && !abort;
  assign seq_accept = cmd_valid && cmd_ready;
  assign busy = (seq_state_q != SEQ_IDLE);

  // Elements left from the current group position, stepped down with the walk, because a
  // subtraction here misses the clock on its way through the port claims into the factor reads
  assign walk_left = walk_left_q;
  assign walk_hi_word = (walk_left > 17'd8);

  always_comb begin
    walk_lanes = '0;
    for (int l = 0; l < LANES; l++) begin
      walk_lanes[l] = (walk_left > 17'(l));
    end
  end

  // Step the count one group on
  assign walk_left_next = (walk_left_q > 17'd16) ? (walk_left_q - 17'd16) : '0;

  assign walk_row_last = (walk_row_q == desc_rows_q - 16'd1);
  assign walk_blk_last = (walk_blk_q == desc_last_blk_q);
  assign walk_stripe_last = ({1'b0, walk_col_q} + 17'd16 >= {1'b0, desc_cols_q});
  assign walk_has_param = desc_ops_q.scale || desc_ops_q.bias;

  // Factor windows: each factor word serves eight rows of a stripe
  assign walk_window_first = (walk_row_q[2:0] == '0);
  assign walk_window_last = (walk_row_q[2:0] == 3'd7) || walk_row_last;

  // Factor vector: the alpha or recip vector of the statistics, 2 or 3 vectors of
  // ceil(rows / 8) words past stats_addr, read once per stripe
  assign cmd_rowscale = (cmd_vec.rowscale != ROWSCALE_NONE);
  assign cmd_vector_words = VECTOR_W'((17'(cmd_vec.rows) + 17'd7) >> 3);
  assign cmd_stripes = STRIPE_W'((17'(cmd_vec.cols) + 17'd15) >> 4);
  assign cmd_factor_base = cmd_vec.stats_addr[SPM_ADDR_W-1:5] +
      SPM_WADDR_W'({cmd_vector_words, 1'b0}) +
      ((cmd_vec.rowscale == ROWSCALE_RECIP) ? SPM_WADDR_W'(cmd_vector_words) : '0);

  // Offer up to one factor word per read port, within the stripe's pass and the free slots
  assign factor_active = desc_rowscale_q && (factor_pass_left_q != '0) &&
      ((seq_state_q == SEQ_PARAM) || (seq_state_q == SEQ_ROWS));
  assign factor_room = FACTOR_CNT_W'(FACTOR_SLOTS) - factor_used_q;

  always_comb begin
    factor_count = FACTOR_ISSUE_W'(RD_PORTS);
    if (factor_pass_left_q < VECTOR_W'(RD_PORTS)) begin
      factor_count = FACTOR_ISSUE_W'(factor_pass_left_q);
    end
    if (factor_room < FACTOR_CNT_W'(factor_count)) begin
      factor_count = FACTOR_ISSUE_W'(factor_room);
    end
    if (!factor_active) begin
      factor_count = '0;
    end
  end

  assign factor_addr = factor_addr_q;
  assign factor_slot = factor_slot_q;
  assign factor_urgent = (factor_lead_q == '0);
  assign factor_issue = (factor_taken != '0);
  assign factor_pass_end = factor_end_at[factor_taken];

  // Step the factor stream by every count ahead of the port claims, which settle late, so that
  // their count only selects the next address and words left
  always_comb begin
    for (int k = 0; k < FACTOR_STEPS; k++) begin
      factor_addr_next[k] = factor_addr_q + SPM_WADDR_W'(k);
      factor_left_next[k] = factor_pass_left_q - VECTOR_W'(k);
      factor_end_at[k]    = (factor_pass_left_q == VECTOR_W'(k));
    end
  end

  // A row that opens a factor window waits until its word is read, in this cycle at the
  // latest. A row group that takes every port leaves them to the factor reads instead.
  assign walk_row_wait = desc_rowscale_q && (seq_state_q == SEQ_ROWS) && walk_window_first &&
      (factor_lead_q == '0);
  assign walk_row_blocked = walk_row_wait && (&row_group.rd_en);

  // Form the group of this cycle
  always_comb begin
    row_group = '0;
    row_group.lane_valid = walk_lanes;
    row_group.qtag.seq = desc_seq_q;
    row_group.qtag.fmt = desc_fmt_q;
    row_group.qtag.round = desc_round_q;
    row_group.qtag.half = walk_half_q;
    row_group.qtag.row_first = (walk_blk_q == '0) && !walk_half_q;
    row_group.qtag.row_last = walk_blk_last && walk_half_q;
    row_group.qtag.desc_first = seq_desc_first_q;
    row_group.qtag.desc_last = walk_blk_last && walk_half_q && walk_row_last;
    row_group.qtag.dst_row = walk_dst_row_q;
    row_group.qtag.scale_addr = walk_scale_row_q + SPM_ADDR_W'(walk_blk_q);
    row_group.qtag.seed = desc_seed_q;
    row_group.qtag.index = desc_index_q;
    row_group.vtag.seq = desc_seq_q;
    row_group.vtag.ops = desc_ops_q;
    row_group.vtag.desc_last = walk_row_last && walk_stripe_last;
    row_group.vtag.dst_word = walk_dst_row_q;
    row_group.vtag.rowscale = desc_rowscale_q;
    row_group.vtag.factor_slot = walk_slot_q;
    row_group.vtag.factor_lane = walk_row_q[2:0];
    row_group.vtag.factor_last = walk_window_last;
    for (int p = 0; p < RD_PORTS; p++) begin
      row_addr[p] = '0;
    end
    case (seq_state_q)
      SEQ_QUANT: begin
        row_group.kind = GROUP_QUANT;
        row_group.rd_en = {2'b00, walk_hi_word, walk_left != '0};
        row_addr[0] = walk_src_ptr_q;
        row_addr[1] = walk_src_ptr_q + 1'b1;
      end
      SEQ_PARAM: begin
        row_group.kind = GROUP_VEC_PARAM;
        row_group.rd_en = {
          desc_ops_q.bias && walk_hi_word,
          desc_ops_q.bias,
          desc_ops_q.scale && walk_hi_word,
          desc_ops_q.scale
        };
        row_addr[0] = desc_vscale_q;
        row_addr[1] = desc_vscale_q + 1'b1;
        row_addr[2] = desc_vbias_q;
        row_addr[3] = desc_vbias_q + 1'b1;
      end
      SEQ_ROWS: begin
        row_group.kind = GROUP_VEC_ROW;
        row_group.rd_en = {
          desc_ops_q.residual && walk_hi_word, desc_ops_q.residual, walk_hi_word, 1'b1
        };
        row_addr[0] = walk_src_row_q;
        row_addr[1] = walk_src_row_q + 1'b1;
        row_addr[2] = walk_res_row_q;
        row_addr[3] = walk_res_row_q + 1'b1;
      end
      default: begin
        row_group.kind  = GROUP_QUANT;
        row_group.rd_en = '0;
      end
    endcase
  end

  // Take the column walk's group while it runs
  always_comb begin
    group = row_group;
    for (int p = 0; p < RD_PORTS; p++) begin
      group_addr[p] = row_addr[p];
    end
    if (seq_state_q == SEQ_QCOL) begin
      group = col_group;
      for (int p = 0; p < RD_PORTS; p++) begin
        group_addr[p] = col_addr[p];
      end
    end
  end

  assign group_valid = (seq_state_q != SEQ_IDLE) && !abort && !walk_row_blocked &&
      !(walk_row_wait && !factor_issue);

  // Claim ports and words for the factor reads to steer around. Factor reads run only beside VEC
  // groups, so the claims leave out QUANT groups and the column walk.
  assign walk_vec = (seq_state_q == SEQ_PARAM) || (seq_state_q == SEQ_ROWS);
  assign claim = (walk_vec && !walk_row_blocked) ? row_group.rd_en : '0;

  // Hold the claimed words in registers of their own, stepped with the walk, so that the factor
  // reads' bank check starts from flops instead of the walk's adders and state decode. They hold
  // the words of SEQ_PARAM and SEQ_ROWS and mean nothing in other states.
  assign claim_addr[0] = claim_word_q[0];
  assign claim_addr[1] = claim_next_q[0];
  assign claim_addr[2] = claim_word_q[1];
  assign claim_addr[3] = claim_next_q[1];

  // First words of the next stripe
  assign walk_src_stripe = desc_src_base_q + SPM_WADDR_W'({walk_col_q[15:4] + 12'd1, 1'b0});
  assign walk_dst_stripe = desc_dst_base_q + SPM_WADDR_W'({walk_col_q[15:4] + 12'd1, 1'b0});
  assign walk_res_stripe = desc_res_base_q + SPM_WADDR_W'({walk_col_q[15:4] + 12'd1, 1'b0});

  // Pick the claimed words of the next state
  always_comb begin
    claim_word[0] = walk_src_row_q;
    claim_word[1] = walk_res_row_q;
    if (seq_accept) begin
      if (cmd_vec.ops.scale || cmd_vec.ops.bias) begin
        claim_word[0] = cmd_vec.scale_addr[SPM_ADDR_W-1:5];
        claim_word[1] = cmd_vec.bias_addr[SPM_ADDR_W-1:5];
      end else begin
        claim_word[0] = cmd_vec.src_addr[SPM_ADDR_W-1:5];
        claim_word[1] = cmd_vec.res_addr[SPM_ADDR_W-1:5];
      end
    end else if ((seq_state_q == SEQ_ROWS) && !walk_row_last) begin
      claim_word[0] = walk_src_row_q + desc_src_pitch_q;
      claim_word[1] = walk_res_row_q + desc_res_pitch_q;
    end else if ((seq_state_q == SEQ_ROWS) && walk_has_param) begin
      claim_word[0] = desc_vscale_q + SPM_WADDR_W'(2);
      claim_word[1] = desc_vbias_q + SPM_WADDR_W'(2);
    end else if (seq_state_q == SEQ_ROWS) begin
      claim_word[0] = walk_src_stripe;
      claim_word[1] = walk_res_stripe;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 2; i++) begin
        claim_word_q[i] <= '0;
        claim_next_q[i] <= '0;
      end
    end else if (seq_accept || seq_step) begin
      for (int i = 0; i < 2; i++) begin
        claim_word_q[i] <= claim_word[i];
        claim_next_q[i] <= claim_word[i] + 1'b1;
      end
    end
  end

  assign seq_step = group_valid && group_ready;
  assign walk_row_step = seq_step && (seq_state_q == SEQ_ROWS);

  // Latch the descriptor
  always_ff @(posedge clk) begin
    if (seq_accept) begin
      desc_seq_q   <= cmd_seq;
      desc_seed_q  <= cmd.seed;
      desc_index_q <= cmd.index;
      if (cmd_quant.hdr.opcode == OP_QUANT) begin
        desc_fmt_q          <= cmd_quant.fmt;
        desc_round_q        <= cmd_quant.round;
        desc_ops_q          <= '0;
        desc_rows_q         <= cmd_quant.rows;
        desc_cols_q         <= cmd_quant.cols;
        desc_src_pitch_q    <= cmd_quant.src_pitch[SPM_ADDR_W-1:5];
        desc_dst_pitch_q    <= cmd_quant.dst_pitch[SPM_ADDR_W-1:5];
        desc_res_pitch_q    <= '0;
        desc_scale_pitch_q  <= cmd_quant.scale_pitch;
        desc_src_base_q     <= cmd_quant.src_addr[SPM_ADDR_W-1:5];
        desc_dst_base_q     <= cmd_quant.dst_addr[SPM_ADDR_W-1:5];
        desc_res_base_q     <= '0;
        desc_vscale_q       <= '0;
        desc_vbias_q        <= '0;
        desc_last_blk_q     <= BLK_W'((cmd_quant.cols - 16'd1) >> 5);
        desc_rowscale_q     <= 1'b0;
        desc_factor_base_q  <= '0;
        desc_factor_words_q <= '0;
      end else begin
        desc_fmt_q          <= FMT_FP32;
        desc_round_q        <= ROUND_RNE;
        desc_ops_q          <= cmd_vec.ops;
        desc_rows_q         <= cmd_vec.rows;
        desc_cols_q         <= cmd_vec.cols;
        desc_src_pitch_q    <= cmd_vec.src_pitch[SPM_ADDR_W-1:5];
        desc_dst_pitch_q    <= cmd_vec.dst_pitch[SPM_ADDR_W-1:5];
        desc_res_pitch_q    <= cmd_vec.res_pitch[SPM_ADDR_W-1:5];
        desc_scale_pitch_q  <= '0;
        desc_src_base_q     <= cmd_vec.src_addr[SPM_ADDR_W-1:5];
        desc_dst_base_q     <= cmd_vec.dst_addr[SPM_ADDR_W-1:5];
        desc_res_base_q     <= cmd_vec.res_addr[SPM_ADDR_W-1:5];
        desc_vscale_q       <= cmd_vec.scale_addr[SPM_ADDR_W-1:5];
        desc_vbias_q        <= cmd_vec.bias_addr[SPM_ADDR_W-1:5];
        desc_last_blk_q     <= '0;
        desc_rowscale_q     <= cmd_rowscale;
        desc_factor_base_q  <= cmd_factor_base;
        desc_factor_words_q <= cmd_vector_words;
      end
    end else if (seq_step && (seq_state_q == SEQ_ROWS) && walk_row_last) begin
      desc_vscale_q <= desc_vscale_q + SPM_WADDR_W'(2);
      desc_vbias_q  <= desc_vbias_q + SPM_WADDR_W'(2);
    end
  end

  // Walk the descriptor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q      <= SEQ_IDLE;
      seq_desc_first_q <= 1'b0;
      walk_row_q       <= '0;
      walk_blk_q       <= '0;
      walk_half_q      <= 1'b0;
      walk_col_q       <= '0;
      walk_src_row_q   <= '0;
      walk_dst_row_q   <= '0;
      walk_res_row_q   <= '0;
      walk_scale_row_q <= '0;
      walk_src_ptr_q   <= '0;
      walk_left_q      <= '0;
    end else if (abort) begin
      seq_state_q      <= SEQ_IDLE;
      seq_desc_first_q <= 1'b0;
    end else if (seq_accept) begin
      seq_desc_first_q <= 1'b1;
      walk_row_q       <= '0;
      walk_blk_q       <= '0;
      walk_half_q      <= 1'b0;
      walk_col_q       <= '0;
      walk_left_q      <= {1'b0, cmd_cols};
      if (col_quant) begin
        seq_state_q <= SEQ_QCOL;
      end else if (cmd_quant.hdr.opcode == OP_QUANT) begin
        seq_state_q      <= SEQ_QUANT;
        walk_src_row_q   <= cmd_quant.src_addr[SPM_ADDR_W-1:5];
        walk_src_ptr_q   <= cmd_quant.src_addr[SPM_ADDR_W-1:5];
        walk_dst_row_q   <= cmd_quant.dst_addr[SPM_ADDR_W-1:5];
        walk_res_row_q   <= '0;
        walk_scale_row_q <= cmd_quant.scale_addr;
      end else begin
        walk_src_row_q   <= cmd_vec.src_addr[SPM_ADDR_W-1:5];
        walk_src_ptr_q   <= '0;
        walk_dst_row_q   <= cmd_vec.dst_addr[SPM_ADDR_W-1:5];
        walk_res_row_q   <= cmd_vec.res_addr[SPM_ADDR_W-1:5];
        walk_scale_row_q <= '0;
        if (cmd_vec.ops.scale || cmd_vec.ops.bias) begin
          seq_state_q <= SEQ_PARAM;
        end else begin
          seq_state_q <= SEQ_ROWS;
        end
      end
    end else if (seq_step) begin
      seq_desc_first_q <= 1'b0;
      case (seq_state_q)
        SEQ_QUANT: begin
          walk_half_q    <= !walk_half_q;
          walk_src_ptr_q <= walk_src_ptr_q + SPM_WADDR_W'(2);
          walk_left_q    <= walk_left_next;
          if (walk_half_q) begin
            walk_blk_q <= walk_blk_q + 1'b1;
            if (walk_blk_last) begin
              walk_blk_q       <= '0;
              walk_left_q      <= {1'b0, desc_cols_q};
              walk_row_q       <= walk_row_q + 1'b1;
              walk_src_row_q   <= walk_src_row_q + desc_src_pitch_q;
              walk_src_ptr_q   <= walk_src_row_q + desc_src_pitch_q;
              walk_dst_row_q   <= walk_dst_row_q + desc_dst_pitch_q;
              walk_scale_row_q <= walk_scale_row_q + desc_scale_pitch_q;
              if (walk_row_last) begin
                seq_state_q <= SEQ_IDLE;
              end
            end
          end
        end
        SEQ_PARAM: begin
          seq_state_q <= SEQ_ROWS;
        end
        SEQ_QCOL: begin
          if (col_last) begin
            seq_state_q <= SEQ_IDLE;
          end
        end
        SEQ_ROWS: begin
          walk_row_q     <= walk_row_q + 1'b1;
          walk_src_row_q <= walk_src_row_q + desc_src_pitch_q;
          walk_dst_row_q <= walk_dst_row_q + desc_dst_pitch_q;
          walk_res_row_q <= walk_res_row_q + desc_res_pitch_q;
          if (walk_row_last) begin
            walk_row_q     <= '0;
            walk_col_q     <= walk_col_q + 16'd16;
            walk_left_q    <= walk_left_next;
            walk_src_row_q <= walk_src_stripe;
            walk_dst_row_q <= walk_dst_stripe;
            walk_res_row_q <= walk_res_stripe;
            if (walk_stripe_last) begin
              seq_state_q <= SEQ_IDLE;
            end else if (walk_has_param) begin
              seq_state_q <= SEQ_PARAM;
            end else begin
              seq_state_q <= SEQ_ROWS;
            end
          end
        end
        default: begin
          seq_state_q <= SEQ_IDLE;
        end
      endcase
    end
  end

  // Walk the factor stream, one pass over the factor vector per stripe
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_addr_q      <= '0;
      factor_pass_left_q <= '0;
      factor_passes_q    <= '0;
    end else if (abort) begin
      factor_pass_left_q <= '0;
      factor_passes_q    <= '0;
    end else if (seq_accept) begin
      factor_addr_q <= cmd_factor_base;
      factor_pass_left_q <= (cmd_rowscale && (cmd_quant.hdr.opcode != OP_QUANT)) ?
          cmd_vector_words : '0;
      factor_passes_q <= cmd_stripes - 1'b1;
    end else if (factor_issue) begin
      factor_addr_q      <= factor_addr_next[factor_taken];
      factor_pass_left_q <= factor_left_next[factor_taken];
      if (factor_pass_end && (factor_passes_q != '0)) begin
        factor_addr_q      <= desc_factor_base_q;
        factor_pass_left_q <= desc_factor_words_q;
        factor_passes_q    <= factor_passes_q - 1'b1;
      end
    end
  end

  // Count factor slots held until their last row leaves, and words read ahead of the walk
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      factor_slot_q <= '0;
      factor_used_q <= '0;
      factor_lead_q <= '0;
      walk_slot_q   <= '0;
    end else if (abort) begin
      factor_slot_q <= '0;
      factor_used_q <= '0;
      factor_lead_q <= '0;
      walk_slot_q   <= '0;
    end else begin
      factor_slot_q <= factor_slot_q + FACTOR_SLOT_W'(factor_taken);
      factor_used_q <= factor_used_q + FACTOR_CNT_W'(factor_taken) - FACTOR_CNT_W'(factor_free);
      factor_lead_q <= factor_lead_q + FACTOR_CNT_W'(factor_taken) -
          FACTOR_CNT_W'(walk_row_step && desc_rowscale_q && walk_window_first);
      if (walk_row_step && desc_rowscale_q && walk_window_last) begin
        walk_slot_q <= walk_slot_q + 1'b1;
      end
    end
  end

endmodule

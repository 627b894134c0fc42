// VQ engine: vector unit and MX quantizer

module dv_vq
  import dv_pkg::*;
  import dv_vq_pkg::*;
#(
    parameter bit          TRAINING  = 1'b0,
    parameter int unsigned SPM_BANKS = dv_pkg::BANKS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Command processor
    input  logic                        cmd_vq_cmd_valid,
    output logic                        vq_cmd_cmd_ready,
    input  dv_eng_cmd_t                 cmd_vq_cmd,
    output logic                        vq_cmd_done_valid,
    output dv_eng_done_t                vq_cmd_done,
    input  logic                        cmd_vq_abort,
    output logic                        vq_cmd_idle,
    // Scratchpad read ports
    output logic         [RD_PORTS-1:0] vq_spm_rd_valid,
    input  logic         [RD_PORTS-1:0] spm_vq_rd_ready,
    output dv_spm_req_t                 vq_spm_rd_req    [RD_PORTS],
    input  dv_spm_rsp_t                 spm_vq_rd_rsp    [RD_PORTS],
    // Scratchpad write ports
    output logic         [WR_PORTS-1:0] vq_spm_wr_valid,
    input  logic         [WR_PORTS-1:0] spm_vq_wr_ready,
    output dv_spm_req_t                 vq_spm_wr_req    [WR_PORTS],
    input  dv_spm_rsp_t                 spm_vq_wr_rsp    [WR_PORTS]
);

  localparam int unsigned RET_CNT_W = $clog2(RET_DEPTH + 1);
  localparam int unsigned GROUP_W = $bits(dv_vq_group_t);
  localparam int unsigned GROUP_CNT_W = $clog2(GROUP_DEPTH + 1);
  localparam int unsigned RTAG_W = $bits(dv_vq_rtag_t);
  localparam int unsigned BANK_W = $clog2(SPM_BANKS);

  // Each view of the raw descriptor uses only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_quant_t                      cmd_quant;
  dv_desc_vec_t                        cmd_vec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                cmd_accept;
  dv_flag_mode_e                       cmd_flag_mode;
  logic           [         SEQ_W-1:0] alloc_seq;
  logic                                slot_free;
  logic                                seq_busy;
  logic                                seq_cmd_ready;
  logic                                cmd_is_smx;
  logic                                cmd_smx_valid;
  logic                                vq_clear;

  // Read groups
  logic                                seq_group_valid;
  dv_vq_group_t                        seq_group;
  logic           [   SPM_WADDR_W-1:0] seq_group_addr   [RD_PORTS];
  logic                                group_valid;
  logic                                group_ready;
  dv_vq_group_t                        group;
  logic           [   SPM_WADDR_W-1:0] group_addr       [RD_PORTS];
  logic                                group_issue;
  logic                                group_fifo_ready;
  logic                                head_valid;
  logic           [       GROUP_W-1:0] head_bits;
  dv_vq_group_t                        head;
  logic                                head_pop;
  logic           [   GROUP_CNT_W-1:0] group_count;
  logic                                vq_pop;
  logic           [      RD_PORTS-1:0] seq_claim;
  logic           [   SPM_WADDR_W-1:0] seq_claim_addr   [RD_PORTS];

  // Row factor reads
  logic           [FACTOR_ISSUE_W-1:0] factor_count;
  logic           [   SPM_WADDR_W-1:0] factor_addr;
  logic           [ FACTOR_SLOT_W-1:0] factor_slot;
  logic                                factor_urgent;
  logic           [FACTOR_ISSUE_W-1:0] factor_taken;
  logic           [      RD_PORTS-1:0] factor_open;
  logic           [               1:0] factor_rank      [RD_PORTS];
  logic           [      RD_PORTS-1:0] factor_word_ok;
  logic           [   SPM_WADDR_W-1:0] factor_word_addr [RD_PORTS];
  logic           [      RD_PORTS-1:0] factor_clash;
  logic           [     SPM_BANKS-1:0] bank_busy;
  logic           [               1:0] rd_sent_valid_q  [RD_PORTS];
  logic           [        BANK_W-1:0] rd_sent_bank_q   [RD_PORTS] [2];
  logic           [      WR_PORTS-1:0] wr_sent_valid_q;
  logic           [        BANK_W-1:0] wr_sent_bank_q   [WR_PORTS];
  logic           [      RD_PORTS-1:0] factor_load;
  logic           [   SPM_WADDR_W-1:0] factor_load_addr [RD_PORTS];
  logic           [ FACTOR_SLOT_W-1:0] factor_load_slot [RD_PORTS];
  logic           [      RD_PORTS-1:0] factor_fill;
  logic           [ FACTOR_SLOT_W-1:0] factor_fill_slot [RD_PORTS];
  logic                                factor_free;
  logic                                vec_factor_ready;

  // Read ports
  logic           [      RD_PORTS-1:0] rd_valid_q;
  logic           [   SPM_WADDR_W-1:0] rd_addr_q        [RD_PORTS];
  logic           [      RD_PORTS-1:0] rd_accept;
  logic           [      RD_PORTS-1:0] rd_free;
  logic           [      RD_PORTS-1:0] rd_load;
  logic           [     RET_CNT_W-1:0] rd_used          [RD_PORTS];
  logic           [     RET_CNT_W-1:0] rd_held          [RD_PORTS];
  logic           [      RD_PORTS-1:0] rd_room;
  dv_vq_rtag_t                         rd_tag           [RD_PORTS];
  logic           [      RD_PORTS-1:0] tag_push_q;
  dv_vq_rtag_t                         tag_push_data_q  [RD_PORTS];
  logic           [      RD_PORTS-1:0] tag_in_ready;
  logic           [      RD_PORTS-1:0] tag_valid;
  logic           [        RTAG_W-1:0] tag_bits         [RD_PORTS];
  dv_vq_rtag_t                         tag_head         [RD_PORTS];
  logic           [      RD_PORTS-1:0] ret_valid;
  logic           [      RD_PORTS-1:0] ret_in_ready;
  logic           [    SPM_WORD_W-1:0] ret_data         [RD_PORTS];
  logic           [      RD_PORTS-1:0] ret_pop;
  logic           [     RET_CNT_W-1:0] ret_count        [RD_PORTS];

  // Assembly
  logic                                head_ready;
  logic                                head_data_ok;
  logic                                advance;
  logic                                wr_room;
  logic           [    SPM_WORD_W-1:0] word_data        [RD_PORTS];
  logic           [              31:0] lane_a           [   LANES];
  logic           [              31:0] lane_b           [   LANES];
  logic                                quant_valid_s0;
  logic           [              31:0] quant_elem_s0    [   LANES];
  dv_vq_qtag_t                         quant_tag_s0;
  logic                                quant_idle;
  logic                                vec_valid_s0;
  logic                                vec_param_s0;
  logic                                quant_empty;
  logic                                vec_empty;
  logic                                vec_quant_clear;
  dv_vq_out_t                          quant_out;
  dv_vq_out_t                          vec_out;
  dv_vq_out_t                          dp_out;
  logic                                wr_empty;

  // Softmax
  dv_flag_mode_e                       smx_flag_mode;
  logic                                smx_cmd_ready;
  logic                                smx_group_valid;
  dv_vq_group_t                        smx_group;
  logic           [   SPM_WADDR_W-1:0] smx_group_addr   [RD_PORTS];
  logic                                smx_head_own;
  logic                                smx_head_ready;
  logic                                smx_quant_valid;
  logic           [              31:0] smx_quant_elem   [   LANES];
  dv_vq_qtag_t                         smx_quant_tag;
  dv_vq_out_t                          smx_out;
  logic                                smx_busy;
  logic                                smx_idle;

  // Column-axis tiles
  logic                                col_fill;
  logic                                col_fill_ready;
  logic           [    SPM_WORD_W-1:0] col_words        [       2];
  logic                                col_valid_s0;
  logic           [              31:0] col_elem_s0      [   LANES];
  dv_vq_qtag_t                         col_tag_s0;
  logic                                col_empty;

  // Accept a descriptor
  assign cmd_quant = dv_desc_quant_t'(cmd_vq_cmd.desc);
  assign cmd_vec = dv_desc_vec_t'(cmd_vq_cmd.desc);
  assign cmd_flag_mode = cmd_is_smx ? smx_flag_mode :
      (cmd_quant.hdr.opcode == OP_QUANT) ? cmd_quant.flag_mode : cmd_vec.flag_mode;
  assign cmd_accept = cmd_vq_cmd_valid && vq_cmd_cmd_ready;

  // A SOFTMAX starts on an empty engine and VEC and QUANT wait for it, so the two sequencers
  // never share the quantizer or the write path
  assign vq_clear = !seq_busy && !head_valid && quant_idle && vec_empty;

  // Pick the ready term by opcode only while a descriptor is offered, because an empty queue
  // holds an unknown descriptor
  assign cmd_smx_valid = cmd_vq_cmd_valid && cmd_is_smx;
  assign vq_cmd_cmd_ready = cmd_smx_valid ? (smx_cmd_ready && vq_clear) :
      (seq_cmd_ready && !smx_busy);

  dv_vq_seq #(
      .TRAINING(TRAINING)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_vq_cmd_valid && !cmd_is_smx && !smx_busy),
      .cmd_ready(seq_cmd_ready),
      .cmd(cmd_vq_cmd),
      .cmd_seq(alloc_seq),
      .slot_free(slot_free),
      .abort(cmd_vq_abort),
      .group_valid(seq_group_valid),
      .group_ready(group_ready),
      .group(seq_group),
      .group_addr(seq_group_addr),
      .claim(seq_claim),
      .claim_addr(seq_claim_addr),
      .factor_count(factor_count),
      .factor_addr(factor_addr),
      .factor_slot(factor_slot),
      .factor_urgent(factor_urgent),
      .factor_taken(factor_taken),
      .factor_free(factor_free),
      .busy(seq_busy)
  );

  dv_smx #(
      .TRAINING(TRAINING)
  ) u_smx (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(cmd_smx_valid && vq_clear),
      .cmd_ready(smx_cmd_ready),
      .cmd(cmd_vq_cmd),
      .cmd_match(cmd_is_smx),
      .cmd_flag_mode(smx_flag_mode),
      .cmd_seq(alloc_seq),
      .slot_free(slot_free),
      .abort(cmd_vq_abort),
      .advance(advance),
      .group_valid(smx_group_valid),
      .group_ready(group_ready),
      .group(smx_group),
      .group_addr(smx_group_addr),
      .head_own(smx_head_own),
      .head_ready(smx_head_ready),
      .head_pop(head_pop),
      .head_words(word_data),
      .quant_valid_s0(smx_quant_valid),
      .quant_elem_s0(smx_quant_elem),
      .quant_tag_s0(smx_quant_tag),
      .quant_out(quant_out),
      .smx_out(smx_out),
      .busy(smx_busy),
      .idle(smx_idle)
  );

  // Take the group of whichever sequencer runs
  assign group_valid = seq_group_valid || smx_group_valid;
  assign group = smx_group_valid ? smx_group : seq_group;
  always_comb begin
    for (int p = 0; p < RD_PORTS; p++) begin
      group_addr[p] = smx_group_valid ? smx_group_addr[p] : seq_group_addr[p];
    end
  end

  // Issue a group when every port it uses is free and has reserved room
  always_comb begin
    group_ready = group_fifo_ready;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (group.rd_en[p] && !(rd_free[p] && rd_room[p])) begin
        group_ready = 1'b0;
      end
    end
  end

  assign group_issue = group_valid && group_ready;

  // Bank of a word address, by the scratchpad's address map, from its low 2 * BANK_W bits.
  // A SPM_BANKS that differs from the scratchpad's costs cycles but never changes a result.
  function automatic logic [BANK_W-1:0] bank_of(logic [2*BANK_W-1:0] low);
    return BANK_W'(spm_bank_of(SPM_WADDR_W'(low), BANK_W));
  endfunction

  // Remember the banks of the last two words each port handed over, which the scratchpad's
  // port queue can still hold
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rd_sent
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_sent_valid_q[p] <= '0;
      end else if (rd_accept[p]) begin
        rd_sent_valid_q[p] <= {rd_sent_valid_q[p][0], 1'b1};
      end
    end

    always_ff @(posedge clk) begin
      if (rd_accept[p]) begin
        rd_sent_bank_q[p][0] <= bank_of(rd_addr_q[p][2*BANK_W-1:0]);
        rd_sent_bank_q[p][1] <= rd_sent_bank_q[p][0];
      end
    end
  end

  for (genvar p = 0; p < WR_PORTS; p++) begin : g_wr_sent
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_sent_valid_q[p] <= 1'b0;
      end else if (vq_spm_wr_valid[p] && spm_vq_wr_ready[p]) begin
        wr_sent_valid_q[p] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (vq_spm_wr_valid[p] && spm_vq_wr_ready[p]) begin
        wr_sent_bank_q[p] <= bank_of(vq_spm_wr_req[p].addr[2*BANK_W-1:0]);
      end
    end
  end

  // Mark the banks that the engine's own words can meet a factor read at: words the group
  // sends now, words the ports still hold, and words the port queues may still hold. The
  // second-last word of a read port counts only while that queue is full.
  always_comb begin
    bank_busy = '0;
    for (int q = 0; q < RD_PORTS; q++) begin
      if (seq_claim[q]) begin
        bank_busy[bank_of(seq_claim_addr[q][2*BANK_W-1:0])] = 1'b1;
      end
      if (rd_valid_q[q]) begin
        bank_busy[bank_of(rd_addr_q[q][2*BANK_W-1:0])] = 1'b1;
      end
      if (rd_sent_valid_q[q][0]) begin
        bank_busy[rd_sent_bank_q[q][0]] = 1'b1;
      end
      if (rd_sent_valid_q[q][1] && !spm_vq_rd_ready[q]) begin
        bank_busy[rd_sent_bank_q[q][1]] = 1'b1;
      end
    end
    for (int q = 0; q < WR_PORTS; q++) begin
      if (vq_spm_wr_valid[q]) begin
        bank_busy[bank_of(vq_spm_wr_req[q].addr[2*BANK_W-1:0])] = 1'b1;
      end
      if (wr_sent_valid_q[q]) begin
        bank_busy[wr_sent_bank_q[q]] = 1'b1;
      end
    end
  end

  // Hold back a factor word on a busy bank, because a factor read that wins a bank from a
  // row's word costs the row stream a cycle. Words that a waiting row needs go regardless.
  always_comb begin
    for (int i = 0; i < RD_PORTS; i++) begin
      factor_word_addr[i] = factor_addr + SPM_WADDR_W'(i);
      factor_clash[i] = bank_busy[bank_of(factor_word_addr[i][2*BANK_W-1:0])] && !factor_urgent;
    end
  end

  // Read factor words, in stream order, on the ports that the group leaves free. The k-th free
  // port takes word k while words 0 to k are all offered and clear of busy banks, so that every
  // port decides at once instead of after the ports below it.
  always_comb begin
    for (int k = 0; k < RD_PORTS; k++) begin
      factor_word_ok[k] = (FACTOR_ISSUE_W'(k) < factor_count) &&
          ((factor_clash & RD_PORTS'((2 << k) - 1)) == '0);
    end
  end

  always_comb begin
    factor_taken = '0;
    for (int p = 0; p < RD_PORTS; p++) begin
      factor_open[p] = !seq_claim[p] && rd_free[p] && rd_room[p];
      factor_rank[p] = '0;
      for (int q = 0; q < p; q++) begin
        factor_rank[p] = factor_rank[p] + 2'(factor_open[q]);
      end
      factor_load[p] = factor_open[p] && factor_word_ok[factor_rank[p]] && !cmd_vq_abort;
      factor_load_addr[p] = factor_word_addr[factor_rank[p]];
      factor_load_slot[p] = factor_slot + FACTOR_SLOT_W'(factor_rank[p]);
      factor_taken = factor_taken + FACTOR_ISSUE_W'(factor_load[p]);
    end
  end

  dv_fifo #(
      .WIDTH(GROUP_W),
      .DEPTH(GROUP_DEPTH)
  ) u_group_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(group_issue),
      .in_ready(group_fifo_ready),
      .in_data(group),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_bits),
      .count(group_count)
  );

  assign head = dv_vq_group_t'(head_bits);

  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rd
    assign rd_accept[p] = rd_valid_q[p] && spm_vq_rd_ready[p];
    assign rd_free[p]   = !rd_valid_q[p] || rd_accept[p];
    assign rd_held[p]   = rd_used[p] + RET_CNT_W'(tag_push_q[p]);
    assign rd_room[p]   = (rd_held[p] < RET_CNT_W'(RET_DEPTH));
    assign rd_load[p]   = (group_issue && group.rd_en[p]) || factor_load[p];

    // Hold each request until the port takes it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rd_valid_q[p] <= 1'b0;
      end else if (rd_load[p]) begin
        rd_valid_q[p] <= 1'b1;
      end else if (rd_accept[p]) begin
        rd_valid_q[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (rd_load[p]) begin
        rd_addr_q[p] <= factor_load[p] ? factor_load_addr[p] : group_addr[p];
      end
    end

    assign vq_spm_rd_valid[p]     = rd_valid_q[p];
    assign vq_spm_rd_req[p].addr  = rd_addr_q[p];
    assign vq_spm_rd_req[p].write = 1'b0;
    assign vq_spm_rd_req[p].mask  = '0;
    assign vq_spm_rd_req[p].data  = '0;

    // Tag each read from request to pop, which also counts the return entries reserved
    assign rd_tag[p]              = '{factor: factor_load[p], slot: factor_load_slot[p]};

    // Push the tag a cycle after the load, from registers, to keep the late port picks off the
    // tag queue, and count it meanwhile. Its word cannot be back earlier, because the request
    // itself leaves the port a cycle after the load.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tag_push_q[p] <= 1'b0;
      end else begin
        tag_push_q[p] <= rd_load[p];
      end
    end

    always_ff @(posedge clk) begin
      if (rd_load[p]) begin
        tag_push_data_q[p] <= rd_tag[p];
      end
    end

    dv_fifo #(
        .WIDTH(RTAG_W),
        .DEPTH(RET_DEPTH)
    ) u_tag_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(tag_push_q[p]),
        .in_ready(tag_in_ready[p]),
        .in_data(tag_push_data_q[p]),
        .out_valid(tag_valid[p]),
        .out_ready(ret_pop[p]),
        .out_data(tag_bits[p]),
        .count(rd_used[p])
    );

    assign tag_head[p] = dv_vq_rtag_t'(tag_bits[p]);

    dv_fifo #(
        .WIDTH(SPM_WORD_W),
        .DEPTH(RET_DEPTH)
    ) u_ret_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(spm_vq_rd_rsp[p].rvalid),
        .in_ready(ret_in_ready[p]),
        .in_data(spm_vq_rd_rsp[p].rdata),
        .out_valid(ret_valid[p]),
        .out_ready(ret_pop[p]),
        .out_data(ret_data[p]),
        .count(ret_count[p])
    );

    // Move a factor word into its slot as soon as it is back
    assign factor_fill[p]      = ret_valid[p] && tag_head[p].factor;
    assign factor_fill_slot[p] = tag_head[p].slot;

    assign word_data[p]        = head.rd_en[p] ? ret_data[p] : '0;
    assign ret_pop[p]          = (head_pop && head.rd_en[p]) || factor_fill[p];
  end

  // Take the head group when its words are back and its datapath can take it
  always_comb begin
    head_data_ok = head_valid;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (head.rd_en[p] && !(ret_valid[p] && !tag_head[p].factor)) begin
        head_data_ok = 1'b0;
      end
    end
  end

  assign advance = wr_room;

  always_comb begin
    head_ready = 1'b0;
    if (cmd_vq_abort) begin
      head_ready = 1'b1;
    end else if (smx_head_own) begin
      head_ready = smx_head_ready;
    end else begin
      case (head.kind)
        GROUP_QUANT:     head_ready = advance && vec_quant_clear && col_empty;
        GROUP_QUANT_COL: head_ready = col_fill_ready;
        GROUP_VEC_ROW:   head_ready = advance && col_empty && vec_factor_ready;
        GROUP_VEC_PARAM: head_ready = 1'b1;
        default:         head_ready = 1'b1;
      endcase
    end
  end

  assign head_pop = head_data_ok && head_ready;
  assign vq_pop   = head_pop && !cmd_vq_abort && !smx_head_own;

  // Split the words into lanes, zeroing lanes past the last column
  always_comb begin
    for (int l = 0; l < 8; l++) begin
      lane_a[l]   = head.lane_valid[l] ? word_data[0][32*l+:32] : 32'h0;
      lane_a[l+8] = head.lane_valid[l+8] ? word_data[1][32*l+:32] : 32'h0;
      lane_b[l]   = word_data[2][32*l+:32];
      lane_b[l+8] = word_data[3][32*l+:32];
    end
  end

  assign col_fill = vq_pop && (head.kind == GROUP_QUANT_COL);
  assign col_words[0] = word_data[0];
  assign col_words[1] = word_data[1];

  // Column-axis tile buffer, built only for training
  if (TRAINING) begin : g_col
    dv_quant_col u_col (
        .clk(clk),
        .rst_n(rst_n),
        .flush(cmd_vq_abort),
        .advance(advance),
        .emit_enable(vec_quant_clear),
        .fill_valid(col_fill),
        .fill_ready(col_fill_ready),
        .fill_words(col_words),
        .fill_qtag(head.qtag),
        .fill_ctag(head.ctag),
        .col_valid_s0(col_valid_s0),
        .col_elem_s0(col_elem_s0),
        .col_tag_s0(col_tag_s0),
        .col_empty(col_empty)
    );
  end else begin : g_no_col
    logic unused_col;

    assign col_fill_ready = 1'b1;
    assign col_valid_s0 = 1'b0;
    assign col_tag_s0 = '0;
    assign col_empty = 1'b1;
    assign unused_col = ^{col_fill, col_words[0], col_words[1], head.ctag};
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      assign col_elem_s0[l] = '0;
    end
  end

  // Row-axis groups wait for the tile buffer to drain, so the two never meet
  assign quant_valid_s0 = (vq_pop && (head.kind == GROUP_QUANT)) || col_valid_s0 || smx_quant_valid;
  assign quant_tag_s0 = smx_quant_valid ? smx_quant_tag : (col_valid_s0 ? col_tag_s0 : head.qtag);
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      quant_elem_s0[l] = smx_quant_valid ? smx_quant_elem[l] :
          (col_valid_s0 ? col_elem_s0[l] : lane_a[l]);
    end
  end
  assign vec_valid_s0 = vq_pop && (head.kind == GROUP_VEC_ROW);
  assign vec_param_s0 = vq_pop && (head.kind == GROUP_VEC_PARAM);

  dv_quant #(
      .TRAINING(TRAINING)
  ) u_quant (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .flush(cmd_vq_abort),
      .quant_valid_s0(quant_valid_s0),
      .quant_elem_s0(quant_elem_s0),
      .quant_tag_s0(quant_tag_s0),
      .quant_out(quant_out),
      .quant_empty(quant_empty)
  );

  assign quant_idle = quant_empty && col_empty;

  dv_vec u_vec (
      .clk(clk),
      .rst_n(rst_n),
      .advance(advance),
      .flush(cmd_vq_abort),
      .vec_param_s0(vec_param_s0),
      .vec_valid_s0(vec_valid_s0),
      .vec_a_s0(lane_a),
      .vec_b_s0(lane_b),
      .vec_lanes_s0(head.lane_valid),
      .vec_tag_s0(head.vtag),
      .vec_factor_fill_valid(factor_fill),
      .vec_factor_fill_slot(factor_fill_slot),
      .vec_factor_fill_word(ret_data),
      .vec_factor_ready(vec_factor_ready),
      .vec_factor_free(factor_free),
      .vec_out(vec_out),
      .vec_empty(vec_empty),
      .vec_quant_clear(vec_quant_clear)
  );

  // A datapath starts only once the other's results all come out ahead of its own, so the two
  // never drive the write path in one cycle and their writes stay in descriptor order
  assign dp_out = cmd_vq_abort ? '0 : (smx_busy ? smx_out : (quant_out | vec_out));

  dv_vq_wr u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .abort(cmd_vq_abort),
      .alloc_valid(cmd_accept),
      .alloc_index(cmd_vq_cmd.index),
      .alloc_flag_mode(cmd_flag_mode),
      .alloc_seq(alloc_seq),
      .slot_free(slot_free),
      .wr_room(wr_room),
      .dp_out(dp_out),
      .vq_spm_wr_valid(vq_spm_wr_valid),
      .spm_vq_wr_ready(spm_vq_wr_ready),
      .vq_spm_wr_req(vq_spm_wr_req),
      .spm_vq_wr_rsp(spm_vq_wr_rsp),
      .done_valid(vq_cmd_done_valid),
      .done(vq_cmd_done),
      .wr_empty(wr_empty)
  );

  // Idle once nothing is held or outstanding
  always_comb begin
    vq_cmd_idle = !seq_busy && !head_valid && quant_idle && vec_empty && wr_empty && smx_idle;
    for (int p = 0; p < RD_PORTS; p++) begin
      if (rd_held[p] != '0) begin
        vq_cmd_idle = 1'b0;
      end
    end
  end

  // Unused status
  logic unused_status;
  assign unused_status = ^{group_count, ret_in_ready, ret_count[0], ret_count[1], ret_count[2],
                           ret_count[3], tag_in_ready, tag_valid};

endmodule

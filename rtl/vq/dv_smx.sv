// Softmax engine

module dv_smx
  import dv_pkg::*;
  import dv_vq_pkg::*;
  import dv_smx_pkg::*;
#(
    parameter bit TRAINING = 1'b0
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // Descriptors
    input  logic                            cmd_valid,
    output logic                            cmd_ready,
    input  dv_eng_cmd_t                     cmd,
    output logic                            cmd_match,
    output dv_flag_mode_e                   cmd_flag_mode,
    input  logic          [      SEQ_W-1:0] cmd_seq,
    input  logic                            slot_free,
    input  logic                            abort,
    input  logic                            advance,
    // Read groups
    output logic                            group_valid,
    input  logic                            group_ready,
    output dv_vq_group_t                    group,
    output logic          [SPM_WADDR_W-1:0] group_addr    [RD_PORTS],
    output logic                            head_own,
    output logic                            head_ready,
    input  logic                            head_pop,
    input  logic          [ SPM_WORD_W-1:0] head_words    [RD_PORTS],
    // Quantizer row path
    output logic                            quant_valid_s0,
    output logic          [           31:0] quant_elem_s0 [   LANES],
    output dv_vq_qtag_t                     quant_tag_s0,
    input  dv_vq_out_t                      quant_out,
    // Write path
    output dv_vq_out_t                      smx_out,
    output logic                            busy,
    output logic                            idle
);

  localparam int unsigned RTAG_W = $bits(dv_smx_rtag_t);
  localparam int unsigned PTAG_W = $bits(dv_smx_ptag_t);
  localparam int unsigned QUEUE_DEPTH = GROUP_DEPTH - 1;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned DRAIN = PATH_LAT + PARTIALS_LAT + ROWEND_LAT + 3;
  localparam int unsigned CLOSE_AT = DRAIN - PATH_LAT - 1;
  localparam int unsigned DRAIN_W = $clog2(DRAIN + 1);
  localparam int unsigned CLOSE_COPIES = 3;

  // Descriptor
  dv_desc_softmax_t                    cmd_smx;
  // Only the fields of a SOFTMAX are kept
  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_softmax_t                    desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                accept;
  logic                                start_q;
  logic                                busy_q;
  logic             [       SEQ_W-1:0] seq_q;
  logic             [            31:0] seed_q;
  logic             [DESC_INDEX_W-1:0] index_q;
  logic                                seq_busy;
  logic                                live;
  logic                                enable;
  logic             [     DRAIN_W-1:0] drain_q;
  logic                                drain_start;
  logic                                close_q;
  // Keep the copies apart, because synthesis joins registers that are equal
  // from reset
  (* keep *)
  logic                [CLOSE_COPIES-1:0] close_copy_q;
  logic                                abort_q;

  // Scale constant
  logic                                const_valid;
  dv_smx_const_t                       const_c;
  logic                                const_ready_q;
  dv_smx_const_t                       const_q;
  logic                                const_tag;

  // Read group tags
  logic                                seq_group_valid;
  dv_smx_rtag_t                        seq_tag;
  logic                                tag_in_ready;
  logic                                tag_push;
  logic                                queue_push;
  logic                                queue_valid;
  logic                                queue_pop;
  logic             [      RTAG_W-1:0] queue_bits;
  logic             [ QUEUE_CNT_W-1:0] queue_count;
  logic                                head_load;
  logic                                tag_valid;
  dv_smx_rtag_t                        head_tag;
  logic                                tag_pop;
  logic                                reuse_ok;
  logic                                stats_ok;
  logic             [   SMX_ROW_W+2:0] reuse_limit;

  // Datapath input
  logic                                path_in_valid;
  logic             [            31:0] path_in_score     [SMX_LANES];
  dv_smx_ptag_t                        path_in_tag;
  dv_smx_max_t                         row_m;
  logic             [            31:0] row_recip;
  logic                                row_nan;

  // Datapath output
  logic                                path_out_valid;
  logic                                path_out_pass;
  dv_smx_pair_t                        path_out_pair;
  logic             [            31:0] path_out_result   [SMX_LANES];
  logic             [      PTAG_W-1:0] path_out_bits;
  dv_smx_ptag_t                        path_out_tag;
  logic                                chunk_take;
  logic                                row_open_q;
  logic                                row_close;
  (* keep *)
  logic                [CLOSE_COPIES-1:0] row_open_copy_q;
  logic                [CLOSE_COPIES-1:0] row_close_copy;
  dv_smx_pair_t                        part_in_pair;
  logic                                part_in_valid;
  logic                                out_take;
  logic                                out_fp32;

  // Row end
  logic                                part_valid;
  dv_smx_pair_t     [    PARTIALS-1:0] part_pairs;
  logic             [ SMX_ENTRY_W-1:0] part_entry;
  logic             [            31:0] end_m_old;
  logic             [            31:0] end_d_old;
  logic                                row_out_valid;
  dv_smx_row_t                         row_out;
  logic             [ SMX_ENTRY_W-1:0] row_out_entry;
  logic                                row_take;
  logic             [     SMX_ROW_W:0] rows_done;
  logic             [   SMX_ROW_W-3:0] words_done;
  logic                                invalid_q;

  // Output walker
  logic             [ SMX_CHUNK_W-1:0] out_chunk_q;
  logic             [ SPM_WADDR_W-1:0] out_dst_q;
  logic             [  SPM_ADDR_W-1:0] out_scale_q;
  logic                                out_first_q;
  logic                                out_done_q;
  logic             [ SPM_WADDR_W-1:0] out_word;

  // Write ports
  logic                                fp_wr0_valid;
  logic                                fp_wr1_valid;
  dv_vq_wr_t                           fp_wr0;
  dv_vq_wr_t                           fp_wr1;
  logic                                stats_wr_valid;
  dv_vq_wr_t                           stats_wr;
  logic                                stats_wr_take;
  logic                                stats_wr_finished;
  logic                                port0_used;
  logic                                port1_used;
  logic                                end_fire;

  // Accept a descriptor
  assign cmd_smx = dv_desc_softmax_t'(cmd.desc);
  assign cmd_match = (cmd_smx.hdr.opcode == OP_SOFTMAX);
  assign cmd_flag_mode = cmd_smx.flag_mode;
  assign cmd_ready = !busy_q && slot_free && !abort && (drain_q == '0);
  assign accept = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      desc_q  <= cmd_smx;
      seq_q   <= cmd_seq;
      seed_q  <= cmd.seed;
      index_q <= cmd.index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      busy_q  <= 1'b0;
      abort_q <= 1'b0;
      drain_q <= '0;
      close_q <= 1'b0;
      close_copy_q <= '0;
    end else begin
      start_q <= accept;
      abort_q <= abort;
      if (abort) begin
        busy_q <= 1'b0;
      end else if (accept) begin
        busy_q <= 1'b1;
      end else if (end_fire) begin
        busy_q <= 1'b0;
      end
      if (drain_start) begin
        drain_q <= DRAIN_W'(DRAIN);
      end else if (drain_q != '0) begin
        drain_q <= drain_q - 1'b1;
      end
      close_q <= !drain_start && (drain_q == DRAIN_W'(CLOSE_AT + 1));
      close_copy_q <= {CLOSE_COPIES{!drain_start && (drain_q == DRAIN_W'(CLOSE_AT + 1))}};
    end
  end

  assign drain_start = abort && !abort_q && (busy_q || seq_busy || tag_valid);

  // The pipelines run freely while they drain after an abort, and their results are dropped. An
  // abort that finds the stage empty starts no drain, so the engine stays idle through it.
  assign live = !abort && (drain_q == '0);
  assign enable = advance || !live;
  assign busy = busy_q;

  // Form the scale constant once per descriptor
  dv_smx_const #(
      .TAG_W(1)
  ) u_const (
      .clk(clk),
      .rst_n(rst_n),
      .enable(1'b1),
      .const_valid_k0(accept),
      .const_scale_k0(cmd_smx.scale),
      .const_tag_k0(1'b0),
      .const_valid_k5(const_valid),
      .const_c_k5(const_c),
      .const_tag_k5(const_tag)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      const_ready_q <= 1'b0;
    end else if (abort || accept) begin
      const_ready_q <= 1'b0;
    end else if (const_valid) begin
      const_ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (const_valid) begin
      const_q <= const_c;
    end
  end

  // Walk the two passes
  dv_smx_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .start(start_q),
      .desc(desc_q),
      .group_valid(seq_group_valid),
      .group_ready(group_ready && tag_in_ready),
      .group(group),
      .group_addr(group_addr),
      .group_tag(seq_tag),
      .busy(seq_busy)
  );

  assign group_valid = seq_group_valid && tag_in_ready;

  // Keep each group's tag until its words are back. The oldest tag is held in a register ahead
  // of a queue one entry shorter, so that the head's decode starts at a flop and not at the
  // queue's read mux. The queue is full exactly when all GROUP_DEPTH tags are held.
  assign tag_push = group_valid && group_ready;
  assign tag_pop = head_pop && tag_valid;
  assign head_load = !tag_valid || tag_pop;
  assign queue_pop = head_load && queue_valid;
  assign queue_push = tag_push && !(head_load && !queue_valid);

  dv_fifo #(
      .WIDTH(RTAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_tag_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(queue_push),
      .in_ready(tag_in_ready),
      .in_data(seq_tag),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data(queue_bits),
      .count(queue_count)
  );

  // Refill the head from the queue, or straight from the sequencer when the queue is empty
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= 1'b0;
    end else if (head_load) begin
      tag_valid <= queue_valid || tag_push;
    end
  end

  always_ff @(posedge clk) begin
    if (head_load && (queue_valid || tag_push)) begin
      head_tag <= queue_valid ? dv_smx_rtag_t'(queue_bits) : seq_tag;
    end
  end

  assign head_own = tag_valid;

  // A statistics row may take its entry once the row two groups back is written out, and an
  // output row waits for its own statistics
  assign reuse_limit = (SMX_ROW_W + 3)'({words_done, 3'd0}) + (SMX_ROW_W + 3)'(SMX_ENTRIES);
  assign reuse_ok = (head_tag.pass == SMX_PASS_OUT) || !head_tag.row_first ||
      (reuse_limit > (SMX_ROW_W + 3)'(head_tag.row));
  assign stats_ok = (head_tag.pass == SMX_PASS_STATS) || (rows_done > {1'b0, head_tag.row});
  assign head_ready = advance && const_ready_q && reuse_ok && stats_ok;

  // Feed the datapath
  assign path_in_valid = tag_pop && live;

  always_comb begin
    for (int l = 0; l < 8; l++) begin
      path_in_score[l]   = head_words[0][32*l+:32];
      path_in_score[l+8] = head_words[1][32*l+:32];
    end
  end

  assign path_in_tag = '{
          pass: head_tag.pass,
          row_first: head_tag.row_first,
          row_last: head_tag.row_last,
          desc_last: head_tag.desc_last,
          entry: head_tag.row[SMX_ENTRY_W-1:0],
          lanes: head_tag.lanes
      };

  dv_smx_path #(
      .TAG_W(PTAG_W)
  ) u_path (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .path_valid_p0(path_in_valid),
      .path_pass_p0(head_tag.pass == SMX_PASS_OUT),
      .path_score_p0(path_in_score),
      .path_masked_p0(head_tag.masked),
      .path_c_p0(const_q),
      .path_max_p0(row_m),
      .path_recip_p0(row_recip),
      .path_norm_p0(desc_q.norm),
      .path_row_nan_p0(row_nan),
      .path_tag_p0(path_in_tag),
      .path_valid_p15(path_out_valid),
      .path_pass_p15(path_out_pass),
      .path_tag_p15(path_out_bits),
      .path_pair_p15(path_out_pair),
      .path_result_p15(path_out_result)
  );

  assign path_out_tag = dv_smx_ptag_t'(path_out_bits);
  assign chunk_take = path_out_valid && live && (path_out_tag.pass == SMX_PASS_STATS);

  // An abort can cut a row short, so once the datapath has drained the open row is closed with an
  // empty chunk, which leaves the partials between rows for the next descriptor. The drain count
  // is decoded a cycle early (close_q), because the close steers the partials' merge inputs.
  assign row_close = row_open_q && close_q;
  assign part_in_valid = chunk_take || row_close;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_open_q <= 1'b0;
      row_open_copy_q <= '0;
    end else if (enable && part_in_valid) begin
      row_open_q <= !row_close && !path_out_tag.row_last;
      row_open_copy_q <= {CLOSE_COPIES{!row_close && !path_out_tag.row_last}};
    end
  end

  // Empty the chunk pair on a close, each part of the pair under its own copy of
  // the close, so that no one net steers the whole pair into the merge
  assign row_close_copy = row_open_copy_q & close_copy_q;

  always_comb begin
    part_in_pair = path_out_pair;
    if (row_close_copy[0]) begin
      part_in_pair.m = SMX_PAIR_EMPTY.m;
    end
    if (row_close_copy[1]) begin
      part_in_pair.d[15:0] = SMX_PAIR_EMPTY.d[15:0];
    end
    if (row_close_copy[2]) begin
      part_in_pair.d[31:16] = SMX_PAIR_EMPTY.d[31:16];
    end
  end
  assign out_take = path_out_valid && live && advance && (path_out_tag.pass == SMX_PASS_OUT);

  // Merge chunk pairs into the row's partials
  dv_smx_partials #(
      .TAG_W(SMX_ENTRY_W)
  ) u_partials (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .chunk_valid_c0(part_in_valid),
      .chunk_first_c0(path_out_tag.row_first && !row_close),
      .chunk_last_c0(path_out_tag.row_last || row_close),
      .chunk_pair_c0(part_in_pair),
      .chunk_tag_c0(path_out_tag.entry),
      .row_valid_c5(part_valid),
      .row_partials_c5(part_pairs),
      .row_tag_c5(part_entry)
  );

  // Finish the row with its old statistics
  dv_smx_rowend #(
      .TAG_W(SMX_ENTRY_W)
  ) u_rowend (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .row_valid_e0(part_valid && live),
      .row_partials_e0(part_pairs),
      .row_old_m_e0(end_m_old),
      .row_old_d_e0(end_d_old),
      .row_init_e0(desc_q.init),
      .row_tag_e0(part_entry),
      .stats_valid_e20(row_out_valid),
      .stats_row_e20(row_out),
      .stats_tag_e20(row_out_entry)
  );

  assign row_take = row_out_valid && live && advance;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_q <= 1'b0;
    end else if (accept) begin
      invalid_q <= 1'b0;
    end else if (row_take && row_out.invalid) begin
      invalid_q <= 1'b1;
    end
  end

  // Row statistics for both passes and the four vectors
  dv_smx_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .start(start_q),
      .desc(desc_q),
      .desc_seq(seq_q),
      .old_valid(path_in_valid && head_tag.old_load),
      .old_slot(head_tag.row[SMX_ENTRY_W-1:3]),
      .old_m_word(head_words[2]),
      .old_d_word(head_words[3]),
      .out_entry(head_tag.row[SMX_ENTRY_W-1:0]),
      .out_m(row_m),
      .out_recip(row_recip),
      .out_nan(row_nan),
      .end_entry(part_entry),
      .end_m_old(end_m_old),
      .end_d_old(end_d_old),
      .row_valid(row_take),
      .row_entry(row_out_entry),
      .row_stats(row_out),
      .rows_done(rows_done),
      .words_done(words_done),
      .wr_valid(stats_wr_valid),
      .wr(stats_wr),
      .wr_take(stats_wr_take),
      .wr_finished(stats_wr_finished)
  );

  // Walk the results of the output pass
  assign out_fp32 = (desc_q.fmt == FMT_FP32);
  assign out_word = out_dst_q + SPM_WADDR_W'({out_chunk_q, 1'b0});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_chunk_q <= '0;
      out_dst_q   <= '0;
      out_scale_q <= '0;
      out_first_q <= 1'b0;
      out_done_q  <= 1'b0;
    end else if (start_q) begin
      out_chunk_q <= '0;
      out_dst_q   <= desc_q.dst_addr[SPM_ADDR_W-1:5];
      out_scale_q <= desc_q.scale_addr;
      out_first_q <= 1'b1;
      out_done_q  <= 1'b0;
    end else if (out_take) begin
      out_first_q <= 1'b0;
      out_chunk_q <= out_chunk_q + 1'b1;
      if (path_out_tag.row_last) begin
        out_chunk_q <= '0;
        out_dst_q   <= out_dst_q + desc_q.dst_pitch[SPM_ADDR_W-1:5];
        out_scale_q <= out_scale_q + desc_q.scale_pitch;
      end
      if (path_out_tag.desc_last && out_fp32) begin
        out_done_q <= 1'b1;
      end
    end else if (busy_q && quant_out.end_valid) begin
      out_done_q <= 1'b1;
    end
  end

  // FP32 results, eight lanes per word
  always_comb begin
    fp_wr0 = '{seq: seq_q, addr: out_word, mask: '0, data: '0};
    fp_wr1 = '{seq: seq_q, addr: out_word + 1'b1, mask: '0, data: '0};
    for (int l = 0; l < 8; l++) begin
      fp_wr0.data[32*l+:32] = path_out_result[l];
      fp_wr1.data[32*l+:32] = path_out_result[l+8];
      fp_wr0.mask[4*l+:4]   = {4{path_out_tag.lanes[l]}};
      fp_wr1.mask[4*l+:4]   = {4{path_out_tag.lanes[l+8]}};
    end
  end

  assign fp_wr0_valid = out_take && out_fp32 && path_out_tag.lanes[0];
  assign fp_wr1_valid = out_take && out_fp32 && path_out_tag.lanes[8];

  // Send MX results through the quantizer's row path, with +0 past the last column
  assign quant_valid_s0 = path_out_valid && live && !out_fp32 &&
      (path_out_tag.pass == SMX_PASS_OUT);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      quant_elem_s0[l] = path_out_tag.lanes[l] ? path_out_result[l] : 32'h0;
    end
    quant_tag_s0 = '0;
    quant_tag_s0.seq = seq_q;
    quant_tag_s0.fmt = desc_q.fmt;
    quant_tag_s0.round = TRAINING ? desc_q.round : ROUND_RNE;
    quant_tag_s0.axis = AXIS_ROW;
    quant_tag_s0.half = out_chunk_q[0];
    quant_tag_s0.row_first = (out_chunk_q == '0);
    quant_tag_s0.row_last = path_out_tag.row_last;
    quant_tag_s0.desc_first = out_first_q;
    quant_tag_s0.desc_last = path_out_tag.desc_last;
    quant_tag_s0.dst_row = out_dst_q;
    quant_tag_s0.scale_addr = out_scale_q + SPM_ADDR_W'(out_chunk_q[SMX_CHUNK_W-1:1]);
    quant_tag_s0.seed = seed_q;
    quant_tag_s0.index = index_q;
  end

  // Statistics words take a port that the results leave free
  assign port0_used = quant_out.wr0_valid || fp_wr0_valid;
  assign port1_used = quant_out.wr1_valid || fp_wr1_valid;
  assign stats_wr_take = stats_wr_valid && busy_q && live && advance && !(port0_used && port1_used);

  // Retire once every row, result and statistics word is out
  assign end_fire = busy_q && live && !start_q && !seq_busy && !tag_valid && out_done_q &&
      stats_wr_finished;

  // Drive the write path, with the quantizer's flags cut down to saturate
  always_comb begin
    smx_out = '0;
    smx_out.wr0_valid = quant_out.wr0_valid || fp_wr0_valid || (stats_wr_take && port1_used);
    smx_out.wr0 = quant_out.wr0_valid ? quant_out.wr0 : (fp_wr0_valid ? fp_wr0 : stats_wr);
    smx_out.wr1_valid = quant_out.wr1_valid || fp_wr1_valid || (stats_wr_take && !port1_used);
    smx_out.wr1 = quant_out.wr1_valid ? quant_out.wr1 : (fp_wr1_valid ? fp_wr1 : stats_wr);
    smx_out.end_valid = end_fire;
    smx_out.end_seq = seq_q;
    smx_out.flag_valid = quant_out.flag_valid || end_fire;
    smx_out.flag_seq = seq_q;
    smx_out.flags.saturate = quant_out.flag_valid && quant_out.flags.saturate;
    smx_out.flags.invalid = end_fire && invalid_q;
  end

  assign idle = !busy_q && !seq_busy && !tag_valid && (drain_q == '0);

  // Unused status
  logic unused_status;
  assign unused_status = ^{queue_count, const_tag, path_out_pass, quant_out.end_seq, quant_out.flag_seq,
                           quant_out.flags.overflow, quant_out.flags.underflow,
                           quant_out.flags.invalid};

endmodule

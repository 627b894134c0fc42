// Softmax read sequencer

module dv_smx_seq
  import dv_pkg::*;
  import dv_vq_pkg::*;
  import dv_smx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               abort,
    input  logic                               start,
    // Only the fields of the walk are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_desc_softmax_t                   desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               group_valid,
    input  logic                               group_ready,
    output dv_vq_group_t                       group,
    output logic             [SPM_WADDR_W-1:0] group_addr [RD_PORTS],
    output dv_smx_rtag_t                       group_tag,
    output logic                               busy
);

  localparam int unsigned LEFT_W = 18;
  localparam int unsigned DIAG_W = 20;
  localparam int unsigned GROUP_BITS = $clog2(SMX_GROUP_ROWS);

  typedef enum logic {
    SMX_SEQ_IDLE = 1'b0,
    SMX_SEQ_RUN  = 1'b1
  } dv_smx_seq_state_e;

  dv_smx_seq_state_e                   seq_state_q;
  dv_smx_pass_e                        pass_q;
  logic              [SMX_CHUNK_W-1:0] chunk_q;
  logic              [SMX_CHUNK_W-1:0] chunk_last_stats_q;
  logic              [SMX_CHUNK_W-1:0] chunk_last_out_q;
  logic                                step;

  // Row walkers of the two passes
  logic              [  SMX_ROW_W-1:0] stats_row_q;
  logic              [SPM_WADDR_W-1:0] stats_src_q;
  logic signed       [     DIAG_W-1:0] stats_diag_q;
  logic              [SPM_WADDR_W-1:0] stats_m_ptr_q;
  logic              [SPM_WADDR_W-1:0] stats_d_ptr_q;
  logic              [  SMX_ROW_W-1:0] out_row_q;
  logic              [SPM_WADDR_W-1:0] out_src_q;
  logic signed       [     DIAG_W-1:0] out_diag_q;

  // Current chunk
  logic              [  SMX_ROW_W-1:0] row;
  logic              [SPM_WADDR_W-1:0] row_src;
  logic signed       [     DIAG_W-1:0] row_diag;
  logic              [SMX_CHUNK_W-1:0] chunk_last;
  logic signed       [     LEFT_W-1:0] chunk_left;
  logic signed       [     DIAG_W-1:0] chunk_diag;
  logic              [SPM_WADDR_W-1:0] chunk_ptr;
  logic              [  SMX_LANES-1:0] chunk_lanes;
  logic              [  SMX_LANES-1:0] chunk_masked;
  logic                                chunk_end;
  logic                                row_end;
  logic                                phase_end;
  logic                                old_load;

  // Next phase
  logic              [    SMX_ROW_W:0] stats_next;
  logic              [    SMX_ROW_W:0] out_next;
  logic              [    SMX_ROW_W:0] rows_total;
  logic                                next_stats;
  logic                                next_out;

  logic              [SPM_WADDR_W-1:0] start_words;
  logic signed       [     DIAG_W-1:0] start_diag;

  assign busy = (seq_state_q == SMX_SEQ_RUN);
  assign group_valid = busy && !abort;
  assign step = group_valid && group_ready;

  // Select the walker of the running pass
  assign row = (pass_q == SMX_PASS_OUT) ? out_row_q : stats_row_q;
  assign row_src = (pass_q == SMX_PASS_OUT) ? out_src_q : stats_src_q;
  assign row_diag = (pass_q == SMX_PASS_OUT) ? out_diag_q : stats_diag_q;
  assign chunk_last = (pass_q == SMX_PASS_OUT) ? chunk_last_out_q : chunk_last_stats_q;

  // Columns left and the causal diagonal at this chunk
  assign chunk_left = signed'(LEFT_W'(desc.cols)) - signed'(LEFT_W'({chunk_q, 4'd0}));
  assign chunk_diag = row_diag - signed'(DIAG_W'({chunk_q, 4'd0}));
  assign chunk_ptr = row_src + SPM_WADDR_W'({chunk_q, 1'b0});

  always_comb begin
    for (int l = 0; l < SMX_LANES; l++) begin
      chunk_lanes[l]  = (chunk_left > signed'(LEFT_W'(l)));
      chunk_masked[l] = !chunk_lanes[l] || (desc.causal && (chunk_diag < signed'(DIAG_W'(l))));
    end
  end

  assign chunk_end = (chunk_q == chunk_last);
  assign row_end = step && chunk_end;
  assign phase_end = row_end && ((row[GROUP_BITS-1:0] == '1) || (row == desc.rows - 1'b1));
  assign old_load = (pass_q == SMX_PASS_STATS) && (chunk_q == '0) && (row[2:0] == 3'd0) &&
      !desc.init;

  // Keep the statistics pass up to two groups ahead of the output pass
  assign rows_total = {1'b0, desc.rows};
  assign stats_next = {1'b0, stats_row_q} + (SMX_ROW_W + 1)'(pass_q == SMX_PASS_STATS);
  assign out_next = {1'b0, out_row_q} + (SMX_ROW_W + 1)'(pass_q == SMX_PASS_OUT);
  assign next_stats = (stats_next < rows_total) &&
      ((stats_next - out_next) < (SMX_ROW_W + 1)'(SMX_ENTRIES));
  assign next_out = (out_next < rows_total);

  // Form the group of this cycle
  always_comb begin
    group = '0;
    group.kind = GROUP_QUANT;
    group.rd_en = {
      old_load, old_load, chunk_left > signed'(LEFT_W'(8)), chunk_left > signed'(LEFT_W'(0))
    };
    group.lane_valid = chunk_lanes;
    group_addr[0] = chunk_ptr;
    group_addr[1] = chunk_ptr + 1'b1;
    group_addr[2] = stats_m_ptr_q;
    group_addr[3] = stats_d_ptr_q;
    group_tag = '{
        pass: pass_q,
        row: row,
        row_first: (chunk_q == '0),
        row_last: chunk_end,
        old_load: old_load,
        desc_last: (pass_q == SMX_PASS_OUT) && chunk_end && (row == desc.rows - 1'b1),
        lanes: chunk_lanes,
        masked: chunk_masked
    };
  end

  // Values of the descriptor at its start
  assign start_words = SPM_WADDR_W'((SPM_ADDR_W'(desc.rows) + SPM_ADDR_W'(7)) >> 3);
  assign start_diag  = signed'(DIAG_W'(desc.q0)) - signed'(DIAG_W'(desc.k0));

  // Walk the phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q        <= SMX_SEQ_IDLE;
      pass_q             <= SMX_PASS_STATS;
      chunk_q            <= '0;
      chunk_last_stats_q <= '0;
      chunk_last_out_q   <= '0;
      stats_row_q        <= '0;
      stats_src_q        <= '0;
      stats_diag_q       <= '0;
      stats_m_ptr_q      <= '0;
      stats_d_ptr_q      <= '0;
      out_row_q          <= '0;
      out_src_q          <= '0;
      out_diag_q         <= '0;
    end else if (abort) begin
      seq_state_q <= SMX_SEQ_IDLE;
    end else if (start) begin
      seq_state_q <= SMX_SEQ_RUN;
      pass_q <= SMX_PASS_STATS;
      chunk_q <= '0;
      chunk_last_stats_q <= SMX_CHUNK_W'((desc.cols - 1'b1) >> 4);
      chunk_last_out_q   <= (desc.fmt == FMT_FP32) ? SMX_CHUNK_W'((desc.cols - 1'b1) >> 4) :
          {(SMX_CHUNK_W - 1)'((desc.cols - 1'b1) >> 5), 1'b1};
      stats_row_q <= '0;
      stats_src_q <= desc.src_addr[SPM_ADDR_W-1:5];
      stats_diag_q <= start_diag;
      stats_m_ptr_q <= desc.stats_addr[SPM_ADDR_W-1:5];
      stats_d_ptr_q <= desc.stats_addr[SPM_ADDR_W-1:5] + start_words;
      out_row_q <= '0;
      out_src_q <= desc.src_addr[SPM_ADDR_W-1:5];
      out_diag_q <= start_diag;
    end else if (step) begin
      chunk_q <= chunk_q + 1'b1;
      if (chunk_end) begin
        chunk_q <= '0;
        if (pass_q == SMX_PASS_STATS) begin
          stats_row_q  <= stats_row_q + 1'b1;
          stats_src_q  <= stats_src_q + desc.src_pitch[SPM_ADDR_W-1:5];
          stats_diag_q <= stats_diag_q + 1'b1;
          if (stats_row_q[2:0] == 3'd7) begin
            stats_m_ptr_q <= stats_m_ptr_q + 1'b1;
            stats_d_ptr_q <= stats_d_ptr_q + 1'b1;
          end
        end else begin
          out_row_q  <= out_row_q + 1'b1;
          out_src_q  <= out_src_q + desc.src_pitch[SPM_ADDR_W-1:5];
          out_diag_q <= out_diag_q + 1'b1;
        end
      end
      if (phase_end) begin
        if (next_stats) begin
          pass_q <= SMX_PASS_STATS;
        end else if (next_out) begin
          pass_q <= SMX_PASS_OUT;
        end else begin
          seq_state_q <= SMX_SEQ_IDLE;
        end
      end
    end
  end

endmodule

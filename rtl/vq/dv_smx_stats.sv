// Softmax row statistics buffer and writer

module dv_smx_stats
  import dv_pkg::*;
  import dv_vq_pkg::*;
  import dv_smx_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic                               abort,
    input  logic                               start,
    // Only the rows and the statistics address are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_desc_softmax_t                   desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             [      SEQ_W-1:0] desc_seq,
    // Old statistics of eight rows, from the vectors M and d
    input  logic                               old_valid,
    input  logic             [SMX_ENTRY_W-4:0] old_slot,
    input  logic             [ SPM_WORD_W-1:0] old_m_word,
    input  logic             [ SPM_WORD_W-1:0] old_d_word,
    // Row statistics for the output pass
    input  logic             [SMX_ENTRY_W-1:0] out_entry,
    output dv_smx_max_t                        out_m,
    output logic             [           31:0] out_recip,
    output logic                               out_nan,
    // Old statistics at the row end
    input  logic             [SMX_ENTRY_W-1:0] end_entry,
    output logic             [           31:0] end_m_old,
    output logic             [           31:0] end_d_old,
    // New statistics of a row
    input  logic                               row_valid,
    input  logic             [SMX_ENTRY_W-1:0] row_entry,
    input  dv_smx_row_t                        row_stats,
    output logic             [    SMX_ROW_W:0] rows_done,
    output logic             [  SMX_ROW_W-3:0] words_done,
    // Statistics writes
    output logic                               wr_valid,
    output dv_vq_wr_t                          wr,
    input  logic                               wr_take,
    output logic                               wr_finished
);

  localparam int unsigned WORD_SLOTS = SMX_ENTRIES / 8;
  localparam int unsigned SLOT_W = $clog2(WORD_SLOTS);
  localparam int unsigned WORD_W = SMX_ROW_W - 2;

  // Four statistics, the integer maximum and the NaN mark of each row
  logic        [           31:0] stat_q        [SMX_ENTRIES] [SMX_STATS];
  dv_smx_max_t                   max_q         [SMX_ENTRIES];
  logic        [SMX_ENTRIES-1:0] nan_q;

  // Writer
  logic        [    SMX_ROW_W:0] rows_done_q;
  logic        [     WORD_W-1:0] word_q;
  logic        [            1:0] vector_q;
  logic        [     WORD_W-1:0] words_total_q;
  logic        [SPM_WADDR_W-1:0] vector_base_q [  SMX_STATS];
  logic        [    SMX_ROW_W:0] word_end;
  logic        [    SMX_ROW_W:0] word_rows;
  logic        [     SLOT_W-1:0] word_slot;
  logic        [SPM_WADDR_W-1:0] start_words;
  logic                          word_ready;

  // Fill the entries
  always_ff @(posedge clk) begin
    for (int e = 0; e < SMX_ENTRIES; e++) begin
      if (row_valid && (row_entry == SMX_ENTRY_W'(e))) begin
        stat_q[e][0] <= row_stats.m_fp;
        stat_q[e][1] <= row_stats.d;
        stat_q[e][2] <= row_stats.alpha;
        stat_q[e][3] <= row_stats.recip;
        max_q[e]     <= row_stats.m;
        nan_q[e]     <= row_stats.invalid;
      end else if (old_valid && (old_slot == (SMX_ENTRY_W - 3)'(e / 8))) begin
        stat_q[e][0] <= old_m_word[32*(e%8)+:32];
        stat_q[e][1] <= old_d_word[32*(e%8)+:32];
      end
    end
  end

  // Read the entries
  assign out_m = max_q[out_entry];
  assign out_recip = stat_q[out_entry][3];
  assign out_nan = nan_q[out_entry];
  assign end_m_old = stat_q[end_entry][0];
  assign end_d_old = stat_q[end_entry][1];

  // Count finished rows
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_done_q <= '0;
    end else if (abort || start) begin
      rows_done_q <= '0;
    end else if (row_valid) begin
      rows_done_q <= rows_done_q + 1'b1;
    end
  end

  assign rows_done   = rows_done_q;

  // Place the four vectors
  assign start_words = SPM_WADDR_W'((SPM_ADDR_W'(desc.rows) + SPM_ADDR_W'(7)) >> 3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      words_total_q <= '0;
    end else if (abort) begin
      words_total_q <= '0;
    end else if (start) begin
      words_total_q <= WORD_W'(start_words);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      vector_base_q[0] <= desc.stats_addr[SPM_ADDR_W-1:5];
      vector_base_q[1] <= desc.stats_addr[SPM_ADDR_W-1:5] + start_words;
      vector_base_q[2] <= desc.stats_addr[SPM_ADDR_W-1:5] + {start_words[SPM_WADDR_W-2:0], 1'b0};
      vector_base_q[3] <= desc.stats_addr[SPM_ADDR_W-1:5] + start_words +
          {start_words[SPM_WADDR_W-2:0], 1'b0};
    end
  end

  // Write a word of each vector once its eight rows are done
  assign word_end = {word_q, 3'd0} + (SMX_ROW_W + 1)'(8);
  assign word_rows = {1'b0, desc.rows} - {word_q, 3'd0};
  assign word_ready = (rows_done_q >= word_end) || (rows_done_q == {1'b0, desc.rows});
  assign word_slot = word_q[SLOT_W-1:0];
  assign wr_finished = (word_q == words_total_q);
  assign wr_valid = !wr_finished && word_ready;

  always_comb begin
    wr.seq  = desc_seq;
    wr.addr = vector_base_q[vector_q] + SPM_WADDR_W'(word_q);
    for (int i = 0; i < 8; i++) begin
      wr.data[32*i+:32] = stat_q[{word_slot, 3'(i)}][vector_q];
      wr.mask[4*i+:4]   = (word_rows > (SMX_ROW_W + 1)'(i)) ? 4'hF : 4'h0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_q   <= '0;
      vector_q <= '0;
    end else if (abort || start) begin
      word_q   <= '0;
      vector_q <= '0;
    end else if (wr_valid && wr_take) begin
      vector_q <= vector_q + 1'b1;
      if (vector_q == 2'd3) begin
        word_q <= word_q + 1'b1;
      end
    end
  end

  assign words_done = word_q;

endmodule

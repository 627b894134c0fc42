// Softmax engine checker

module dv_smx_checker
  import dv_pkg::*;
  import dv_vq_pkg::*;
  import dv_smx_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           abort,
    input logic                           live,
    input logic                           busy,
    input logic                           accept,
    input logic                           head_pop,
    input logic                           tag_valid,
    input logic                           tag_push,
    input logic                           tag_in_ready,
    input dv_smx_rtag_t                   head_tag,
    input logic                           path_in_valid,
    input logic         [  SMX_ROW_W+2:0] reuse_limit,
    input logic         [    SMX_ROW_W:0] rows_done,
    input logic         [  SMX_ROW_W-3:0] words_done,
    input logic                           row_take,
    input logic         [SMX_ENTRY_W-1:0] row_entry,
    input logic                           stats_wr_valid,
    input logic                           stats_wr_take,
    input logic                           port0_used,
    input logic                           port1_used,
    input logic                           quant_wr0,
    input logic                           quant_wr1,
    input logic                           fp_wr0,
    input logic                           fp_wr1,
    input logic                           advance,
    input logic                           end_fire,
    input logic         [           15:0] rows,
    input logic                           stats_finished,
    input logic                           out_done,
    input logic                           row_open,
    input logic         [            2:0] row_open_copy,
    input logic                           close,
    input logic         [            2:0] close_copy
);

  // Copies of the close flags equal their sources
  a_close_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      (row_open_copy == {3{row_open}}) && (close_copy == {3{close}}));

  // Keep one tag for every group issued
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);

  a_pop_has_tag :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop && !abort && busy |-> tag_valid);

  // An entry is refilled only once its row two groups back is written out
  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_in_valid && (head_tag.pass == SMX_PASS_STATS) && head_tag.row_first |->
      reuse_limit > (SMX_ROW_W + 3)'(head_tag.row));

  // An output row reads its own finished statistics
  a_row_finished :
  assert property (@(posedge clk) disable iff (!rst_n)
      path_in_valid && (head_tag.pass == SMX_PASS_OUT) |-> rows_done > {1'b0, head_tag.row});

  // Rows finish in order, each into its own entry
  a_rows_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_take |-> row_entry == rows_done[SMX_ENTRY_W-1:0]);

  a_rows_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> rows_done < {1'b0, rows});

  // A statistics word waits for a free port and never goes out during a stall
  a_stats_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      stats_wr_take |-> stats_wr_valid && advance && !(port0_used && port1_used));

  // MX results come from the quantizer and FP32 results from the datapath, never both
  a_one_result_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((quant_wr0 || quant_wr1) && (fp_wr0 || fp_wr1)));

  // Retire only with every row, result and statistics word out
  a_end_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_fire |-> (rows_done == {1'b0, rows}) && stats_finished && out_done && live);

  a_no_end_twice :
  assert property (@(posedge clk) disable iff (!rst_n) end_fire |=> !end_fire);

  // Abort leaves nothing running
  a_abort_stops :
  assert property (@(posedge clk) disable iff (!rst_n) abort |=> !busy);

  a_accept_idle :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !busy && live);

  // Cover the stalls that the interleave must hide
  c_out_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      tag_valid && (head_tag.pass == SMX_PASS_OUT) && (rows_done <= {1'b0, head_tag.row}));

  c_entry_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
      tag_valid && (head_tag.pass == SMX_PASS_STATS) && head_tag.row_first &&
      (reuse_limit <= (SMX_ROW_W + 3)'(head_tag.row)));

  c_stats_port_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
      stats_wr_valid && busy && advance && port0_used && port1_used);

  c_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) abort && busy);

  logic unused_words;
  assign unused_words = ^words_done;

endmodule

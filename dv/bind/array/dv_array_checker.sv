// Array engine checker

module dv_array_checker
  import dv_pkg::*;
#(
    parameter  int unsigned ROWS  = 16,
    parameter  int unsigned COLS  = 8,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      cmd_array_abort,
    input logic                                      cmd_array_cmd_valid,
    input logic                                      array_cmd_cmd_ready,
    input logic                                      array_cmd_done_valid,
    input logic                                      array_cmd_idle,
    input dv_step_ctl_t                              issue_ctl,
    input dv_step_ctl_t  [ ROWS-1:0][COLS-1:0]       skew_ctl,
    input dv_step_ctl_t  [ ROWS-1:1]                 skew_feed,
    input dv_lane_step_t [ ROWS-1:0]                 issue_a,
    input dv_a_ext_t     [ ROWS-1:0]                 issue_a_ext,
    input dv_lane_step_t [ ROWS-1:0]                 skew_a,
    input dv_a_ext_t     [ ROWS-1:0]                 skew_a_ext,
    input dv_lane_step_t [   ROWS:0][COLS-1:0]       grid_b,
    input logic          [   ROWS:0][COLS-1:0][31:0] grid_b_index,
    input logic          [ ROWS-1:0]                 array_spm_a_valid,
    input logic          [ ROWS-1:0]                 array_spm_a_second_valid,
    input logic          [ COLS-1:0]                 array_spm_b_valid,
    input logic                                      array_spm_reload_valid,
    input logic                                      array_spm_reload_second_valid,
    input logic          [      1:0]                 array_spm_drain_valid,
    input logic          [      1:0]                 spm_array_drain_ready,
    input dv_spm_req_t   [      1:0]                 array_spm_drain_req,
    input logic          [ ROWS-1:0][     1:0]       drain_pending,
    input logic                                      drain_row_read,
    input logic          [ROW_W-1:0]                 drain_row,
    input logic          [ ROWS-1:0]                 drain_grid_read,
    input logic                                      drain_tile_drained,
    input logic          [      1:0][     5:0]       writer_outstanding,
    input logic                                      writer_head_committed,
    input logic                                      writer_retire_valid,
    input logic          [      1:0][    11:0]       writer_spm_ahead,
    input logic          [     11:0]                 writer_mem_ahead,
    input dv_spm_rsp_t   [      1:0]                 spm_array_drain_rsp,
    input logic                                      array_mux_aw_valid,
    input logic                                      mux_array_aw_ready,
    input dv_axi_ax_t                                array_mux_aw,
    input logic                                      array_mux_w_valid,
    input logic                                      mux_array_w_ready,
    input dv_axi_w_t                                 array_mux_w,
    input logic                                      array_mux_b_ready,
    input logic                                      issue_busy,
    input logic                                      issue_last_step,
    input logic                                      issue_slot_free
);

  logic [2:0] tiles_held;

  // Keep the issue's start register equal to the slot it stands for
  a_issue_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_slot_free == (!issue_busy || issue_last_step));

  // Hold a result store until the port takes it
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_mux_aw_valid && !mux_array_aw_ready |=> array_mux_aw_valid && $stable(
      array_mux_aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_mux_w_valid && !mux_array_w_ready |=> array_mux_w_valid && $stable(
      array_mux_w
  ));

  // Store single beats on the drain's own ID and always take responses
  a_aw_single_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_mux_aw_valid |-> array_mux_aw.id == ID_DRAIN_WR && array_mux_aw.len == '0 && array_mux_w.last);
  a_b_ready :
  assert property (@(posedge clk) disable iff (!rst_n) array_mux_b_ready);

  // Keep a block's K-steps back to back
  a_block_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && !issue_ctl.block_last |=> issue_ctl.valid && !issue_ctl.block_first);

  // Open a block only after the last one closed
  a_block_starts_after_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && issue_ctl.block_last |=> !issue_ctl.valid || issue_ctl.block_first);

  // Hold the format pair within a block
  a_block_mode_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && !issue_ctl.block_last |=> $stable(
      issue_ctl.fmt_a
  ) && $stable(
      issue_ctl.fmt_b
  ) && $stable(
      issue_ctl.sparse
  ));

  // Run sparse steps only for MX formats and never depthwise
  a_sparse_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && issue_ctl.sparse |-> issue_ctl.fmt_a != FMT_BF16 && issue_ctl.fmt_b != FMT_BF16 &&
      !issue_ctl.depthwise);

  // Flag no special A element in a dense step
  a_dense_no_special :
  assert property (@(posedge clk) disable iff (!rst_n)
      skew_ctl[0][0].valid && !skew_ctl[0][0].sparse |-> skew_a_ext[0].special == '0);

  // Tile markers sit on block markers
  a_tile_first_on_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && issue_ctl.tile_first |-> issue_ctl.block_first);
  a_tile_last_on_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && issue_ctl.tile_last |-> issue_ctl.block_last);

  // Mark nothing on a bubble
  a_bubble_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n)
      !issue_ctl.valid |-> !issue_ctl.block_first && !issue_ctl.block_last && !issue_ctl.tile_first &&
      !issue_ctl.tile_last);

  // Give each PE of row 0 the issue stage's markers in the same cycle
  for (genvar c = 0; c < COLS; c++) begin : g_row0_copy
    a_row0_copy :
    assert property (@(posedge clk) disable iff (!rst_n) skew_ctl[0][c] == issue_ctl);
  end

  // Delay row i by i cycles
  for (genvar r = 1; r < ROWS; r++) begin : g_skew
    for (genvar c = 0; c < COLS; c++) begin : g_col
      a_row_skew :
      assert property (@(posedge clk) disable iff (!rst_n) skew_ctl[r][c] == $past(skew_ctl[r-1][c]));

      // Load every copy of a row's last register from the row's chain
      a_row_copy :
      assert property (@(posedge clk) disable iff (!rst_n) skew_ctl[r][c] == $past(skew_feed[r]));
    end

    // Bring each row its own A step and extension with its markers
    a_row_skew_a :
    assert property (@(posedge clk) disable iff (!rst_n) skew_ctl[r][0].valid |-> skew_a[r] == $past(
        issue_a[r], r
    ) && skew_a_ext[r] == $past(
        issue_a_ext[r], r
    ));

    // Hand B and its indices down one row per step, together
    a_b_chain :
    assert property (@(posedge clk) disable iff (!rst_n) skew_ctl[r][0].valid |-> grid_b[r] == $past(
        grid_b[r-1]
    ) && grid_b_index[r] == $past(
        grid_b_index[r-1]
    ));
  end

  // Count tiles from their first step until the drain reads their last row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tiles_held <= '0;
    end else begin
      tiles_held <= tiles_held + 3'(issue_ctl.valid && issue_ctl.tile_first) - 3'(drain_tile_drained);
    end
  end

  // Start a tile only after the drain of the tile two before it, because a
  // PE holds two finished tiles at most
  a_tile_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_ctl.valid && issue_ctl.tile_first |-> tiles_held <= 3'd1);

  for (genvar r = 0; r < ROWS; r++) begin : g_pending
    a_two_tiles_per_row :
    assert property (@(posedge clk) disable iff (!rst_n || cmd_array_abort) drain_pending[r] <= 2'd2);

    // Read a row again only after its PEs took the strobe of the last read,
    // so that a waiting tile is shown by then
    a_read_after_strobe :
    assert property (@(posedge clk) disable iff (!rst_n)
        drain_row_read && (drain_row == ROW_W'(r)) |-> !drain_grid_read[r]);
  end

  for (genvar p = 0; p < 2; p++) begin : g_drain_port
    // Hold a drain write until the scratchpad takes it
    a_drain_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        array_spm_drain_valid[p] && !spm_array_drain_ready[p] |=> array_spm_drain_valid[p] && $stable(
        array_spm_drain_req[p]
    ));

    // Count commits only of writes in flight on the same port
    a_wdone_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        6'(spm_array_drain_rsp[p].wdone) <= writer_outstanding[p]);

    // Keep the waiting descriptor's write numbers inside half their range, so
    // that the sign of a difference orders them. The writer stalls at 1,024
    // writes ahead and keeps at most 64 scratchpad writes behind on a port.
    a_spm_sequence_window :
    assert property (@(posedge clk) disable iff (!rst_n)
        writer_retire_valid |-> writer_spm_ahead[p] <= 12'd1024 || writer_spm_ahead[p] >= 12'd4032);
  end

  // Report done only once the oldest descriptor's writes are in, and never in an abort
  a_done_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_cmd_done_valid |-> writer_head_committed && !cmd_array_abort);

  // Likewise for memory writes, of which at most 512 are behind
  a_mem_sequence_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      writer_retire_valid |-> writer_mem_ahead <= 12'd1024 || writer_mem_ahead >= 12'd3584);

  // Stay quiet while idle
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_cmd_idle |-> !(|array_spm_a_valid) && !(|array_spm_a_second_valid) && !(|array_spm_b_valid) &&
      !array_spm_reload_valid && !array_spm_reload_second_valid && !(|array_spm_drain_valid) &&
      !issue_ctl.valid);

  // Take no command during an abort
  a_no_command_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_array_abort |-> !array_cmd_cmd_ready);

  // Drive known controls
  a_known_controls :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        array_cmd_cmd_ready,
        array_cmd_done_valid,
        array_cmd_idle,
        array_spm_a_valid,
        array_spm_a_second_valid,
        array_spm_b_valid,
        array_spm_reload_valid,
        array_spm_reload_second_valid,
        array_spm_drain_valid,
        issue_ctl.valid
      }
  ));

endmodule

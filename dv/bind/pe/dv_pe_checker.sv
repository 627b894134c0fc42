// PE checker

module dv_pe_checker
  import dv_pkg::*;
  import dv_pe_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    // Only some of the markers matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input dv_step_ctl_t                        array_pe_ctl,
    input logic                                array_pe_reload_valid,
    input logic                                entry_buffer,
    input logic                                drain_buffer,
    input dv_pe_ctl_t                          merge_ctl,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                merge_phase_next,
    input logic          [          3:0][31:0] acc_phase,
    input dv_pe_fop_t                          merge_operand,
    input dv_pe_falign_t                       merge_align,
    input logic signed   [PE_BEXP_W-1:0]       merge_block_exp,
    input logic                                merge_result_valid,
    input logic          [         31:0]       merge_result,
    input dv_pe_fop_t                          merge_result_op,
    input logic                                merge_tile_done,
    input logic                                merge_done_buffer,
    input logic                                pe_array_done_valid,
    input logic          [         31:0]       pe_array_phase0,
    input logic          [         31:0]       pe_array_phase1,
    input logic                                array_pe_drain_read,
    input logic                                shown_unread,
    input logic                                tile_waiting
);

  localparam int unsigned STEP_COUNT_W = 4;

  logic                    in_block;
  logic                    in_tile;
  logic [STEP_COUNT_W-1:0] block_steps;
  logic [STEP_COUNT_W-1:0] steps_expected;
  logic [             1:0] buffer_busy;
  logic [             1:0] buffer_released;
  logic                    done_buffer;
  logic                    step;
  logic                    merge_phase;
  logic [             3:0] merge_select_expected;
  logic [            31:0] merge_operand_expected;

  assign step = array_pe_ctl.valid;

  // Steps per block of the step's format pair; a sparse MX floating-point
  // step is a whole block
  always_comb begin
    if (array_pe_ctl.depthwise || (array_pe_ctl.fmt_a == FMT_BF16)) begin
      steps_expected = STEP_COUNT_W'(1);
    end else if (array_pe_ctl.fmt_a == FMT_MXINT8) begin
      steps_expected = array_pe_ctl.sparse ? STEP_COUNT_W'(4) : STEP_COUNT_W'(8);
    end else if (array_pe_ctl.sparse
        || ((array_pe_ctl.fmt_a == FMT_E2M1) && (array_pe_ctl.fmt_b == FMT_E2M1))) begin
      steps_expected = STEP_COUNT_W'(1);
    end else begin
      steps_expected = STEP_COUNT_W'(2);
    end
  end

  // A buffer is busy from its tile's first merge to the tile's done pulse;
  // the result can still be read in the cycle of the pulse
  always_comb begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      buffer_released[buffer] = !buffer_busy[buffer]
          || (pe_array_done_valid && (done_buffer == buffer[0]));
    end
  end

  // Track the buffer of the done pulse, which the display may not show yet
  always_ff @(posedge clk) begin
    if (merge_tile_done) begin
      done_buffer <= merge_done_buffer;
    end
  end

  // Operand select of a merge, decoded from its own markers
  always_comb begin
    merge_phase = merge_ctl.tile_first ? 1'b0 : merge_phase_next;
    for (int buffer = 0; buffer < 2; buffer++) begin
      for (int phase = 0; phase < 2; phase++) begin
        merge_select_expected[2*buffer+phase] = (merge_ctl.buffer == buffer[0])
            && (merge_phase == phase[0]) && !(merge_ctl.tile_first && !merge_ctl.acc_load);
      end
    end
    merge_operand_expected = FP32_POS_ZERO;
    for (int select = 0; select < 4; select++) begin
      if (merge_select_expected[select]) begin
        merge_operand_expected = acc_phase[select];
      end
    end
  end

  // Track blocks, tiles and buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_block <= 1'b0;
      in_tile <= 1'b0;
      block_steps <= '0;
      buffer_busy <= '0;
    end else begin
      if (step) begin
        in_block <= !array_pe_ctl.block_last;
        in_tile <= !array_pe_ctl.tile_last;
        block_steps <= array_pe_ctl.block_first ? STEP_COUNT_W'(1) : block_steps + STEP_COUNT_W'(1);
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (merge_ctl.valid && merge_ctl.tile_first && (merge_ctl.buffer == buffer[0])) begin
          buffer_busy[buffer] <= 1'b1;
        end else if (pe_array_done_valid && (done_buffer == buffer[0])) begin
          buffer_busy[buffer] <= 1'b0;
        end
      end
    end
  end

  // Open a block with block_first and a tile with tile_first
  a_block_opens :
  assert property (@(posedge clk) disable iff (!rst_n) step && !in_block |-> array_pe_ctl.block_first);
  a_block_no_reopen :
  assert property (@(posedge clk) disable iff (!rst_n) step && in_block |-> !array_pe_ctl.block_first);
  a_tile_opens :
  assert property (@(posedge clk) disable iff (!rst_n) step && !in_tile |-> array_pe_ctl.tile_first);
  a_tile_no_reopen :
  assert property (@(posedge clk) disable iff (!rst_n) step && in_tile |-> !array_pe_ctl.tile_first);
  a_tile_first_on_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && array_pe_ctl.tile_first |-> array_pe_ctl.block_first);
  a_tile_last_on_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && array_pe_ctl.tile_last |-> array_pe_ctl.block_last);

  // Keep a block's K-steps back to back, so a two-cycle block's second half
  // follows its first in the next cycle
  a_block_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && !array_pe_ctl.block_last |=> step && !array_pe_ctl.block_first);
  a_two_step_second_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && array_pe_ctl.block_first && (steps_expected == STEP_COUNT_W'(2))
      |=> step && array_pe_ctl.block_last);

  // Hold the mode within a block and match its step count to the pair
  a_block_mode_stable :
  assert property (@(posedge clk) disable iff (!rst_n) step && !array_pe_ctl.block_last |=> $stable(
      array_pe_ctl.fmt_a
  ) && $stable(
      array_pe_ctl.fmt_b
  ) && $stable(
      array_pe_ctl.depthwise
  ) && $stable(
      array_pe_ctl.sparse
  ));

  // Sparse steps have no depthwise or BF16 form
  a_sparse_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && array_pe_ctl.sparse |-> !array_pe_ctl.depthwise && (array_pe_ctl.fmt_a != FMT_BF16));
  a_block_step_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && array_pe_ctl.block_last
      |-> (array_pe_ctl.block_first ? STEP_COUNT_W'(1) : block_steps + STEP_COUNT_W'(1))
          == steps_expected);

  // Reload only a buffer whose earlier tile is done
  a_reload_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_pe_reload_valid |-> buffer_released[!entry_buffer]);

  // Merge a tile's first block only into a buffer whose earlier tile is done
  a_merge_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctl.valid && merge_ctl.tile_first |-> buffer_released[merge_ctl.buffer]);

  // Match the operand that was registered a cycle early to the phase
  // register, or +0, that the merge reads
  a_merge_operand_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctl.valid |-> (merge_operand == fp32_unpack(
      merge_operand_expected
  )));

  // Match the alignment that was registered a cycle early to the one of the
  // merge's own operands
  a_merge_align_early :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_ctl.valid |-> (merge_align == fadd_align(
      merge_operand.exp, merge_block_exp
  )));

  // Give the merge result unpacked exactly as its packed value unpacks
  a_merge_result_unpacked :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge_result_valid |-> (merge_result_op == fp32_unpack(
      merge_result
  )));

  // Signal a tile done exactly eight cycles after its last step
  a_done_after_last_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      step && array_pe_ctl.tile_last |-> ##8 pe_array_done_valid);
  a_done_only_after_last_step :
  assert property (@(posedge clk) disable iff (!rst_n) pe_array_done_valid |-> $past(
      step && array_pe_ctl.tile_last, 8
  ));

  // Finish a tile only while no finished tile waits behind the shown one
  a_done_none_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) merge_tile_done |-> !tile_waiting);
  a_waiting_behind_unread :
  assert property (@(posedge clk) disable iff (!rst_n) tile_waiting |-> shown_unread);

  // Take a read strobe only for a shown tile that is still unread
  a_read_shown_unread :
  assert property (@(posedge clk) disable iff (!rst_n) array_pe_drain_read |-> shown_unread);

  // Show a finished tile at its done pulse unless an unread one is shown
  a_done_shown :
  assert property (@(posedge clk) disable iff (!rst_n)
      pe_array_done_valid && !tile_waiting |-> drain_buffer == done_buffer);

  // Drive known outputs
  a_known_done :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pe_array_done_valid));
  a_known_phases :
  assert property (@(posedge clk) disable iff (!rst_n) pe_array_done_valid |-> !$isunknown(
      {pe_array_phase0, pe_array_phase1}
  ));

endmodule

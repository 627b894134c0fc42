// PE accumulator buffers and the two-cycle merge loop

module dv_pe_acc
  import dv_pe_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // Block markers are not needed past stage 5
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_pe_ctl_t                  tree_acc_ctl_s4,
    input  dv_pe_ctl_t                  tree_acc_ctl_s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic signed [PE_BEXP_W-1:0] tree_acc_exp_s4,
    input  dv_pe_fop_t                  tree_acc_block_s5,
    input  logic                        array_pe_reload_valid,
    input  logic        [         31:0] array_pe_reload_data,
    input  logic                        pe_acc_reload_buffer,
    input  logic                        array_pe_drain_read,
    output logic                        pe_array_done_valid,
    output logic        [         31:0] pe_array_phase0,
    output logic        [         31:0] pe_array_phase1
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned PHASES = 2;

  logic          [BUFFERS-1:0][PHASES-1:0][31:0] acc_phase;
  logic                                          phase_next;
  logic                                          drain_buffer;
  logic                                          tile_done;
  logic                                          shown_unread_q;
  logic                                          tile_waiting_q;

  logic                                          merge_phase;
  logic                                          phase_after;
  logic                                          entry_phase;
  logic          [BUFFERS-1:0][PHASES-1:0]       entry_select;
  logic                                          operand_from_result;
  logic          [       31:0]                   operand_held;
  logic                                          operand_from_phase;
  dv_pe_fop_t                                    operand_unpacked;
  dv_pe_fop_t                                    operand_next;
  dv_pe_fop_t                                    merge_operand_s5;
  dv_pe_falign_t                                 align_next;
  dv_pe_falign_t                                 merge_align_s5;
  logic                                          merge_buffer_a1;
  logic                                          merge_phase_a1;
  logic                                          merge_tile_last_a1;
  logic                                          result_valid;
  logic          [       31:0]                   result;
  dv_pe_fop_t                                    result_op;
  dv_pe_falign_t                                 result_align;

  // Block b of a tile merges into phase b mod 2; the tile's first block
  // starts phase 0 from +0 unless the tile reloads it
  always_comb begin
    merge_phase = tree_acc_ctl_s5.tile_first ? 1'b0 : phase_next;
    phase_after = tree_acc_ctl_s5.valid ? !merge_phase : phase_next;
    entry_phase = tree_acc_ctl_s4.tile_first ? 1'b0 : phase_after;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        entry_select[buffer][phase] = (tree_acc_ctl_s4.buffer == buffer[0])
            && (entry_phase == phase[0])
            && !(tree_acc_ctl_s4.tile_first && !tree_acc_ctl_s4.acc_load);
      end
    end
  end

  // Register the operand of the next merge, unpacked, as the block enters
  // stage 5. It is the value that the selected phase register will hold in
  // the merge cycle, or +0 without a select. The merge result bypasses its
  // phase register, and so does the phase 1 clear of a tile's first merge.
  // A reload never meets the select, because it is written no later than
  // the first step of its tile and only into a buffer whose tile is done,
  // so the late reload data from the array stays off this path.
  always_comb begin
    operand_from_result = 1'b0;
    operand_from_phase = 1'b0;
    operand_held = FP32_POS_ZERO;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        logic result_write;
        logic phase_clear;
        result_write = result_valid && (merge_buffer_a1 == buffer[0])
            && (merge_phase_a1 == phase[0]);
        phase_clear = tree_acc_ctl_s5.valid && tree_acc_ctl_s5.tile_first
            && (tree_acc_ctl_s5.buffer == buffer[0]) && (phase == 1);
        if (entry_select[buffer][phase]) begin
          operand_from_result = operand_from_result || result_write;
          operand_from_phase = operand_from_phase || (!result_write && !phase_clear);
          operand_held = operand_held | acc_phase[buffer][phase];
        end
      end
    end
    operand_unpacked = fp32_unpack(operand_from_phase ? operand_held : FP32_POS_ZERO);
    operand_next = operand_from_result ? result_op : operand_unpacked;
  end

  // Register the operand's alignment against the entering block with it, so
  // that the first merge cycle starts at the shifters. The adder aligns its
  // own result, because the bypassed exponent settles too late for a
  // compare.
  always_comb begin
    if (operand_from_result) begin
      align_next = result_align;
    end else if (operand_from_phase) begin
      align_next = fadd_align(fp32_unpack(operand_held).exp, tree_acc_exp_s4);
    end else begin
      align_next = fadd_align(PE_BEXP_W'(1), tree_acc_exp_s4);
    end
  end

  always_ff @(posedge clk) begin
    if (tree_acc_ctl_s4.valid) begin
      merge_operand_s5 <= operand_next;
      merge_align_s5   <= align_next;
    end
  end

  dv_pe_fadd_core u_fadd (
      .clk                (clk),
      .rst_n              (rst_n),
      .fadd_in_valid      (tree_acc_ctl_s5.valid),
      .fadd_in_a          (merge_operand_s5),
      .fadd_in_b          (tree_acc_block_s5),
      .fadd_in_align      (merge_align_s5),
      .fadd_in_next_exp   (tree_acc_exp_s4),
      .fadd_out_valid     (result_valid),
      .fadd_out_sum       (result),
      .fadd_out_op        (result_op),
      .fadd_out_next_align(result_align)
  );

  // Merge pipeline markers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_next <= 1'b0;
    end else if (tree_acc_ctl_s5.valid) begin
      phase_next <= !merge_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (tree_acc_ctl_s5.valid) begin
      merge_buffer_a1 <= tree_acc_ctl_s5.buffer;
      merge_phase_a1 <= merge_phase;
      merge_tile_last_a1 <= tree_acc_ctl_s5.tile_last;
    end
  end

  // Phase registers: merge results first, then the phase 1 clear at a
  // tile's first block, then reloads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_phase <= '0;
    end else begin
      for (int buffer = 0; buffer < BUFFERS; buffer++) begin
        for (int phase = 0; phase < PHASES; phase++) begin
          if (result_valid && (merge_buffer_a1 == buffer[0]) && (merge_phase_a1 == phase[0])) begin
            acc_phase[buffer][phase] <= result;
          end else if (tree_acc_ctl_s5.valid && tree_acc_ctl_s5.tile_first
                       && (tree_acc_ctl_s5.buffer == buffer[0]) && (phase == 1)) begin
            acc_phase[buffer][phase] <= FP32_POS_ZERO;
          end else if (array_pe_reload_valid && (pe_acc_reload_buffer == buffer[0])) begin
            acc_phase[buffer][phase] <= (phase == 0) ? array_pe_reload_data : FP32_POS_ZERO;
          end
        end
      end
    end
  end

  // Tile done once its last block is written
  assign tile_done = result_valid && merge_tile_last_a1;

  // Show a finished tile until the drain has read its row. A tile that
  // finishes before then waits in the other buffer, and the read strobe
  // switches the display to it. No third tile may finish while one waits,
  // which the array ensures by starting a tile only after the drain has
  // read the tile two before it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_array_done_valid <= 1'b0;
      drain_buffer <= 1'b1;
      shown_unread_q <= 1'b0;
      tile_waiting_q <= 1'b0;
    end else begin
      pe_array_done_valid <= tile_done;
      if (array_pe_drain_read && tile_waiting_q) begin
        drain_buffer   <= !drain_buffer;
        tile_waiting_q <= 1'b0;
      end else if (tile_done && (!shown_unread_q || array_pe_drain_read)) begin
        drain_buffer   <= merge_buffer_a1;
        shown_unread_q <= 1'b1;
      end else if (tile_done) begin
        tile_waiting_q <= 1'b1;
      end else if (array_pe_drain_read) begin
        shown_unread_q <= 1'b0;
      end
    end
  end

  assign pe_array_phase0 = acc_phase[drain_buffer][0];
  assign pe_array_phase1 = acc_phase[drain_buffer][1];

endmodule

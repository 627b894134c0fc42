// PE accumulator buffers and the two-cycle merge loop

module dv_pe_acc
  import dv_pe_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    // Block markers are not needed past stage 5
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_pe_ctl_t        tree_acc_ctl_s4,
    input  dv_pe_ctl_t        tree_acc_ctl_s5,
    /* verilator lint_on UNUSEDSIGNAL */
    input  dv_pe_fop_t        tree_acc_block_s5,
    input  logic              array_pe_reload_valid,
    input  logic       [31:0] array_pe_reload_data,
    input  logic              pe_acc_reload_buffer,
    output logic              pe_array_done_valid,
    output logic       [31:0] pe_array_phase0,
    output logic       [31:0] pe_array_phase1
);

  localparam int unsigned BUFFERS = 2;
  localparam int unsigned PHASES = 2;

  logic          [BUFFERS-1:0][PHASES-1:0][31:0] acc_phase;
  logic                                          phase_next;
  logic                                          drain_buffer;
  logic                                          tile_done;

  logic                                          merge_phase;
  logic                                          phase_after;
  logic                                          entry_phase;
  logic          [BUFFERS-1:0][PHASES-1:0]       entry_select;
  logic          [BUFFERS-1:0][PHASES-1:0]       merge_select_s5;
  logic                                          merge_zero_s5;
  logic          [       31:0]                   merge_operand;
  dv_pe_falign_t                                 merge_align;
  logic                                          merge_buffer_a1;
  logic                                          merge_phase_a1;
  logic                                          merge_tile_last_a1;
  logic                                          result_valid;
  logic          [       31:0]                   result;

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

  // Decode the operand select a cycle early, as the block enters stage 5;
  // no select gives +0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_select_s5 <= '0;
      merge_zero_s5   <= 1'b1;
    end else if (tree_acc_ctl_s4.valid) begin
      merge_select_s5 <= entry_select;
      merge_zero_s5   <= !(|entry_select);
    end
  end

  // Select the operand, and align every candidate with the block before the
  // select, so that the exponent compare starts at the phase registers
  always_comb begin
    merge_operand = FP32_POS_ZERO;
    merge_align = merge_zero_s5 ?
        fadd_align(fp32_unpack(FP32_POS_ZERO).exp, tree_acc_block_s5.exp) : '0;
    for (int buffer = 0; buffer < BUFFERS; buffer++) begin
      for (int phase = 0; phase < PHASES; phase++) begin
        merge_operand = merge_operand
                      | ({32{merge_select_s5[buffer][phase]}} & acc_phase[buffer][phase]);
        merge_align = merge_align |
            ({$bits(dv_pe_falign_t) {merge_select_s5[buffer][phase]}} &
             fadd_align(fp32_unpack(acc_phase[buffer][phase]).exp, tree_acc_block_s5.exp));
      end
    end
  end

  dv_pe_fadd_core u_fadd (
      .clk           (clk),
      .rst_n         (rst_n),
      .fadd_in_valid (tree_acc_ctl_s5.valid),
      .fadd_in_a     (fp32_unpack(merge_operand)),
      .fadd_in_b     (tree_acc_block_s5),
      .fadd_in_align (merge_align),
      .fadd_out_valid(result_valid),
      .fadd_out_sum  (result)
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_array_done_valid <= 1'b0;
      drain_buffer <= 1'b1;
    end else begin
      pe_array_done_valid <= tile_done;
      if (tile_done) begin
        drain_buffer <= merge_buffer_a1;
      end
    end
  end

  assign pe_array_phase0 = acc_phase[drain_buffer][0];
  assign pe_array_phase1 = acc_phase[drain_buffer][1];

endmodule

// Convolution input pixel ranges

module dv_cmd_decode_input
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic clk,

    // Stage loads
    input logic load_s2,
    input logic load_s3,
    input logic load_s4,
    input logic load_s5,
    input logic load_s6,
    input logic load_s7,
    input logic load_s8,

    // Stage 1 descriptor, read as a convolution whatever its opcode
    input dv_desc_t desc_s1,

    // Input pixels and their scales, up to the highest pixel read
    output dv_cmd_range_t [INPUT_RANGES-1:0] input_range_s8
);

  localparam int unsigned OUT_SCALED_W = 18;
  localparam int unsigned LAST_W = 20;
  localparam int unsigned PITCH_BYTES = (SPM_ADDR_W + 7) / 8;
  localparam int unsigned SCALE_BYTES = 2;
  localparam int unsigned PART_W = 24;
  localparam int unsigned ROW_W = 36;
  localparam int unsigned TERM_W = 36;
  localparam int unsigned END_W = SPM_ADDR_W + 2;
  localparam int unsigned TAIL_W = 18;
  localparam int unsigned AXES = 2;
  localparam int unsigned PIXELS = 0;
  localparam int unsigned SCALES = 1;

  // One axis of the input: rows (0) or columns (1)
  typedef struct packed {
    logic [OUT_SCALED_W-1:0] out_scaled;
    logic [5:0]              offset;
    logic [LAST_W-1:0]       limit;
    logic [15:0]             in_m1;
    logic [1:0]              phase;
    logic [2:0]              kernel_m1;
  } dv_cmd_axis_t;

  // Residue modulo 3, from the sum of base-4 digits
  function automatic logic [1:0] dv_cmd_mod3(input logic [15:0] value);
    logic [4:0] digits;
    logic [2:0] folded;
    digits = '0;
    for (int i = 0; i < 8; i++) digits = digits + 5'(value[2*i+:2]);
    folded = 3'(digits[1:0]) + 3'(digits[3:2]) + 3'(digits[4]);
    case (folded)
      3'd0, 3'd3, 3'd6: return 2'd0;
      3'd1, 3'd4, 3'd7: return 2'd1;
      default: return 2'd2;
    endcase
  endfunction

  // Output span, bound and stride phase of one axis
  function automatic dv_cmd_axis_t dv_cmd_axis(input logic [15:0] out_n, input logic [15:0] in_n,
                                               input logic [2:0] kernel_m1,
                                               input logic [1:0] stride_m1, input logic [2:0] pad);
    dv_cmd_axis_t axis;
    case (stride_m1)
      2'd0: axis.out_scaled = OUT_SCALED_W'(out_n);
      2'd1: axis.out_scaled = OUT_SCALED_W'({out_n, 1'b0});
      2'd2: axis.out_scaled = OUT_SCALED_W'(out_n) + OUT_SCALED_W'({out_n, 1'b0});
      default: axis.out_scaled = OUT_SCALED_W'({out_n, 2'b00});
    endcase

    // The top row that a tap reaches is out_scaled + offset in two's complement, and it lies
    // past the input when out_scaled is above limit
    axis.offset = 6'(kernel_m1) - 6'(stride_m1) - 6'd1 - 6'(pad);
    axis.limit  = LAST_W'(in_n) + LAST_W'(stride_m1) + LAST_W'(pad) - LAST_W'(kernel_m1);
    axis.in_m1  = in_n - 16'd1;

    // Phase of the last input row within the stride, (in_n - 1 + pad) mod stride
    case (stride_m1)
      2'd0: axis.phase = 2'd0;
      2'd1: axis.phase = {1'b0, in_n[0] ^ pad[0] ^ 1'b1};
      2'd2: axis.phase = dv_cmd_mod3(16'(dv_cmd_mod3(in_n)) + 16'(pad) + 16'd2);
      default: axis.phase = in_n[1:0] + pad[1:0] + 2'd3;
    endcase
    axis.kernel_m1 = kernel_m1;
    return axis;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_conv_t conv_s1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2: axes, row pitch products, blocks per pixel
  logic conv_s2;
  logic scaled_s2;
  dv_cmd_axis_t [AXES-1:0] axis_s2;
  logic [PITCH_BYTES-1:0][PART_W-1:0] row_part_s2;
  logic [SCALE_BYTES-1:0][PART_W-1:0] scale_row_part_s2;
  logic [SPM_ADDR_W-1:0] pitch_s2;
  logic [15:0] scale_pitch_s2;
  logic [11:0] blocks_s2;
  dv_fmt_e fmt_s2;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s2;

  // Stage 3: highest row and column read, row pitches, tails
  logic conv_s3;
  logic scaled_s3;
  logic [AXES-1:0] read_s3;
  logic [AXES-1:0][15:0] last_s3;
  logic [SPM_ADDR_W-1:0] row_pitch_s3;
  logic row_big_s3;
  logic [SPM_ADDR_W-1:0] scale_row_s3;
  logic scale_row_big_s3;
  logic [SPM_ADDR_W-1:0] pitch_s3;
  logic [15:0] scale_pitch_s3;
  logic [AXES-1:0] read_next_s2;
  logic [AXES-1:0][15:0] last_next_s2;
  logic [ROW_W-1:0] row_pitch_next_s2;
  logic [ROW_W-1:0] scale_row_next_s2;
  logic [INPUT_RANGES-1:0][TAIL_W-1:0] tail_s3;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s3;

  // Stage 4: row and column products by byte
  logic [INPUT_RANGES-1:0] rd_s4;
  logic [INPUT_RANGES-1:0] big_s4;
  logic [INPUT_RANGES-1:0][PITCH_BYTES-1:0][PART_W-1:0] row_term_part_s4;
  logic [INPUT_RANGES-1:0][PITCH_BYTES-1:0][PART_W-1:0] column_term_part_s4;
  logic [INPUT_RANGES-1:0][END_W-1:0] base_tail_s4;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s4;

  // Stage 5: row and column terms
  logic [INPUT_RANGES-1:0] rd_s5;
  logic [INPUT_RANGES-1:0] big_s5;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] row_term_s5;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] column_term_s5;
  logic [INPUT_RANGES-1:0][TERM_W-1:0] row_term_next_s4;
  logic [INPUT_RANGES-1:0][TERM_W-1:0] column_term_next_s4;
  logic [INPUT_RANGES-1:0][END_W-1:0] base_tail_s5;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s5;

  // Stage 6: offset of the highest pixel
  logic [INPUT_RANGES-1:0] rd_s6;
  logic [INPUT_RANGES-1:0] big_s6;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W:0] span_s6;
  logic [INPUT_RANGES-1:0][END_W-1:0] base_tail_s6;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s6;

  // Stages 7 and 8: last byte
  logic [INPUT_RANGES-1:0] rd_s7;
  logic [INPUT_RANGES-1:0] big_s7;
  logic [INPUT_RANGES-1:0][END_W-1:0] end_s7;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s7;
  logic [INPUT_RANGES-1:0] rd_s8;
  logic [INPUT_RANGES-1:0] big_s8;
  logic [INPUT_RANGES-1:0][END_W-1:0] end_s8;
  logic [INPUT_RANGES-1:0][SPM_ADDR_W-1:0] base_s8;

  assign conv_s1 = dv_desc_conv_t'(desc_s1);

  // Stage 2
  always_ff @(posedge clk) begin
    if (load_s2) begin
      conv_s2 <= (conv_s1.hdr.opcode == OP_CONV) || (conv_s1.hdr.opcode == OP_DWCONV);
      scaled_s2 <= (conv_s1.fmt_a != FMT_BF16);
      axis_s2[0] <= dv_cmd_axis(
          conv_s1.out_h, conv_s1.in_h, conv_s1.kernel_h_m1, conv_s1.stride_m1[1:0], conv_s1.pad
      );
      axis_s2[1] <= dv_cmd_axis(
          conv_s1.out_w, conv_s1.in_w, conv_s1.kernel_w_m1, conv_s1.stride_m1[1:0], conv_s1.pad
      );
      for (int b = 0; b < PITCH_BYTES; b++) begin
        row_part_s2[b] <= PART_W'(conv_s1.in_w) * PART_W'(8'(conv_s1.pixel_pitch >> (8 * b)));
      end
      for (int b = 0; b < SCALE_BYTES; b++) begin
        scale_row_part_s2[b] <= PART_W'(conv_s1.in_w) * PART_W'(conv_s1.ifm_scale_pitch[8*b+:8]);
      end
      pitch_s2 <= conv_s1.pixel_pitch;
      scale_pitch_s2 <= conv_s1.ifm_scale_pitch;
      blocks_s2 <= 12'((17'(conv_s1.c_in) + 17'd31) >> 5);
      fmt_s2 <= conv_s1.fmt_a;
      base_s2[PIXELS] <= conv_s1.ifm_addr;
      base_s2[SCALES] <= conv_s1.ifm_scale_addr;
    end
  end

  // Stage 3: an axis past the input ends at its last row of the stride phase that a tap reaches
  always_comb begin
    for (int a = 0; a < AXES; a++) begin
      logic [LAST_W-1:0] top;
      logic [LAST_W-1:0] edge_row;
      logic [1:0] gap;
      top = LAST_W'(axis_s2[a].out_scaled) + {{(LAST_W - 6) {axis_s2[a].offset[5]}}, axis_s2[a].offset};
      gap = (3'(axis_s2[a].phase) > axis_s2[a].kernel_m1) ?
          2'(3'(axis_s2[a].phase) - axis_s2[a].kernel_m1) : 2'd0;
      edge_row = LAST_W'(axis_s2[a].in_m1) - LAST_W'(gap);
      if ($signed(LAST_W'(axis_s2[a].out_scaled)) > $signed(axis_s2[a].limit)) top = edge_row;
      read_next_s2[a] = !top[LAST_W-1];
      last_next_s2[a] = top[15:0];
    end
    row_pitch_next_s2 = ROW_W'(row_part_s2[0]) + (ROW_W'(row_part_s2[1]) << 8) +
        (ROW_W'(row_part_s2[2]) << 16);
    scale_row_next_s2 = ROW_W'(scale_row_part_s2[0]) + (ROW_W'(scale_row_part_s2[1]) << 8);
  end

  always_ff @(posedge clk) begin
    if (load_s3) begin
      conv_s3 <= conv_s2;
      scaled_s3 <= scaled_s2;
      read_s3 <= read_next_s2;
      last_s3 <= last_next_s2;
      row_pitch_s3 <= row_pitch_next_s2[SPM_ADDR_W-1:0];
      row_big_s3 <= (row_pitch_next_s2[ROW_W-1:SPM_ADDR_W] != '0);
      scale_row_s3 <= scale_row_next_s2[SPM_ADDR_W-1:0];
      scale_row_big_s3 <= (scale_row_next_s2[ROW_W-1:SPM_ADDR_W] != '0);
      pitch_s3 <= pitch_s2;
      scale_pitch_s3 <= scale_pitch_s2;
      tail_s3[PIXELS] <= TAIL_W'(dv_cmd_tap_bytes(blocks_s2, fmt_s2));
      tail_s3[SCALES] <= TAIL_W'(blocks_s2);
      base_s3 <= base_s2;
    end
  end

  // Stage 4: the highest row times the row pitch, the highest column times the pixel pitch
  always_ff @(posedge clk) begin
    if (load_s4) begin
      rd_s4[PIXELS]  <= conv_s3 && (&read_s3);
      rd_s4[SCALES]  <= conv_s3 && (&read_s3) && scaled_s3;
      big_s4[PIXELS] <= row_big_s3 && (last_s3[0] != '0);
      big_s4[SCALES] <= scale_row_big_s3 && (last_s3[0] != '0);
      for (int b = 0; b < PITCH_BYTES; b++) begin
        row_term_part_s4[PIXELS][b] <= PART_W'(last_s3[0]) * PART_W'(8'(row_pitch_s3 >> (8 * b)));
        row_term_part_s4[SCALES][b] <= PART_W'(last_s3[0]) * PART_W'(8'(scale_row_s3 >> (8 * b)));
        column_term_part_s4[PIXELS][b] <= PART_W'(last_s3[1]) * PART_W'(8'(pitch_s3 >> (8 * b)));
        column_term_part_s4[SCALES][b] <= (b < SCALE_BYTES) ?
            PART_W'(last_s3[1]) * PART_W'(8'(scale_pitch_s3 >> (8 * b))) : '0;
      end
      for (int r = 0; r < INPUT_RANGES; r++) begin
        base_tail_s4[r] <= END_W'(base_s3[r]) + END_W'(tail_s3[r]) - END_W'(1);
      end
      base_s4 <= base_s3;
    end
  end

  // Stage 5: sum the byte products, keeping the bits below the scratchpad size
  always_comb begin
    for (int r = 0; r < INPUT_RANGES; r++) begin
      row_term_next_s4[r] = TERM_W'(row_term_part_s4[r][0]) +
          (TERM_W'(row_term_part_s4[r][1]) << 8) + (TERM_W'(row_term_part_s4[r][2]) << 16);
      column_term_next_s4[r] = TERM_W'(column_term_part_s4[r][0]) +
          (TERM_W'(column_term_part_s4[r][1]) << 8) + (TERM_W'(column_term_part_s4[r][2]) << 16);
    end
  end

  always_ff @(posedge clk) begin
    if (load_s5) begin
      rd_s5 <= rd_s4;
      base_tail_s5 <= base_tail_s4;
      base_s5 <= base_s4;
      for (int r = 0; r < INPUT_RANGES; r++) begin
        row_term_s5[r] <= row_term_next_s4[r][SPM_ADDR_W-1:0];
        column_term_s5[r] <= column_term_next_s4[r][SPM_ADDR_W-1:0];
        big_s5[r] <= big_s4[r] || (row_term_next_s4[r][TERM_W-1:SPM_ADDR_W] != '0) ||
            (column_term_next_s4[r][TERM_W-1:SPM_ADDR_W] != '0);
      end
    end
  end

  // Stage 6
  always_ff @(posedge clk) begin
    if (load_s6) begin
      rd_s6 <= rd_s5;
      big_s6 <= big_s5;
      base_tail_s6 <= base_tail_s5;
      base_s6 <= base_s5;
      for (int r = 0; r < INPUT_RANGES; r++) begin
        span_s6[r] <= (SPM_ADDR_W + 1)'(row_term_s5[r]) + (SPM_ADDR_W + 1)'(column_term_s5[r]);
      end
    end
  end

  // Stage 7
  always_ff @(posedge clk) begin
    if (load_s7) begin
      rd_s7   <= rd_s6;
      big_s7  <= big_s6;
      base_s7 <= base_s6;
      for (int r = 0; r < INPUT_RANGES; r++) begin
        end_s7[r] <= base_tail_s6[r] + END_W'(span_s6[r]);
      end
    end
  end

  // Stage 8
  always_ff @(posedge clk) begin
    if (load_s8) begin
      rd_s8   <= rd_s7;
      big_s8  <= big_s7;
      end_s8  <= end_s7;
      base_s8 <= base_s7;
    end
  end

  // A range that passes 2^20 ends at the top of the last byte field, which is out of bounds
  for (genvar r = 0; r < INPUT_RANGES; r++) begin : g_range
    assign input_range_s8[r].rd   = rd_s8[r];
    assign input_range_s8[r].wr   = 1'b0;
    assign input_range_s8[r].mem  = 1'b0;
    assign input_range_s8[r].base = AXI_ADDR_W'(base_s8[r]);
    assign input_range_s8[r].hi   = big_s8[r] ? '1 : SLOT_HI_W'(end_s8[r]);
  end

endmodule

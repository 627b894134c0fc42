// Output pixel span of a convolution

module dv_cmd_decode_pixels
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

    // Stage 1 descriptor, read as a convolution whatever its opcode
    input dv_desc_t desc_s1,

    // Offset of the last output pixel, (out_h * out_w - 1) * out_pitch
    output logic [SLOT_SPAN_W-1:0] pixels_span_s6
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned HALF_W = COUNT_W / 2;
  localparam int unsigned PART_W = HALF_W + 8;
  localparam int unsigned PITCH_BYTES = (SPM_ADDR_W + 7) / 8;
  localparam int unsigned SUM_W = PART_W + 8 * (PITCH_BYTES - 1) + 1;

  // Only the output geometry is read
  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_conv_t conv_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0][PART_W-1:0] pixels_part_s2;
  logic [COUNT_W-1:0] last_pixel_s3;
  logic [SPM_ADDR_W-1:0] pitch_s2;
  logic [SPM_ADDR_W-1:0] pitch_s3;
  logic [1:0][PITCH_BYTES-1:0][PART_W-1:0] offset_part_s4;
  logic [1:0][SUM_W-1:0] offset_sum_s5;

  assign conv_s1 = dv_desc_conv_t'(desc_s1);

  // Multiply out_h by each byte of out_w
  always_ff @(posedge clk) begin
    if (load_s2) begin
      pixels_part_s2[0] <= PART_W'(conv_s1.out_h) * PART_W'(conv_s1.out_w[7:0]);
      pixels_part_s2[1] <= PART_W'(conv_s1.out_h) * PART_W'(conv_s1.out_w[15:8]);
      pitch_s2 <= conv_s1.out_pitch;
    end
  end

  // Index of the last pixel; a zero dimension is caught by the field checks
  always_ff @(posedge clk) begin
    if (load_s3) begin
      last_pixel_s3 <= COUNT_W'(pixels_part_s2[0]) + (COUNT_W'(pixels_part_s2[1]) << 8) -
          COUNT_W'(1);
      pitch_s3 <= pitch_s2;
    end
  end

  // Multiply each half of the index by each byte of the pitch
  always_ff @(posedge clk) begin
    if (load_s4) begin
      for (int h = 0; h < 2; h++) begin
        for (int b = 0; b < PITCH_BYTES; b++) begin
          offset_part_s4[h][b] <= PART_W'(last_pixel_s3[h*HALF_W+:HALF_W]) *
              PART_W'(8'(pitch_s3 >> (8 * b)));
        end
      end
    end
  end

  // Sum the bytes of each half
  always_ff @(posedge clk) begin
    if (load_s5) begin
      for (int h = 0; h < 2; h++) begin
        offset_sum_s5[h] <= SUM_W'(offset_part_s4[h][0]) + (SUM_W'(offset_part_s4[h][1]) << 8) +
            (SUM_W'(offset_part_s4[h][2]) << 16);
      end
    end
  end

  // Join the halves
  always_ff @(posedge clk) begin
    if (load_s6) begin
      pixels_span_s6 <= SLOT_SPAN_W'(offset_sum_s5[0]) + (SLOT_SPAN_W'(offset_sum_s5[1]) << HALF_W);
    end
  end

endmodule

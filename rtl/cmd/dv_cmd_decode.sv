// Descriptor decode pipeline

module dv_cmd_decode
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter bit          TRAINING   = 1'b0,
    // The parameters give reduced builds their own sizes over the package defaults
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BANKS      = dv_pkg::BANKS,
    parameter int unsigned BANK_WORDS = dv_pkg::BANK_WORDS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RING_LOG2_W-1:0] regs_dec_ring_log2,

    // Descriptors from the buffer
    input  logic                      fetch_dec_valid,
    output logic                      dec_fetch_ready,
    input  dv_desc_t                  fetch_dec_desc,
    input  logic     [RING_IDX_W-1:0] fetch_dec_index,
    input  logic     [           1:0] fetch_dec_resp,

    // Decoded descriptors to the sequencer
    output logic        dec_job_valid,
    input  logic        job_dec_ready,
    output dv_cmd_dec_t dec_job_entry,
    output logic        dec_job_busy
);

  // Stage valid and ready
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic ready_s1;
  logic ready_s2;
  logic ready_s3;
  logic ready_s4;
  logic ready_s5;
  logic ready_s6;
  logic ready_s7;
  logic ready_s8;
  logic ready_s9;

  // Stage loads
  logic load_s2;
  logic load_s3;
  logic load_s4;
  logic load_s5;
  logic load_s6;
  logic load_s7;
  logic load_s8;
  logic load_s9;

  // Stage 1: raw descriptor
  dv_desc_t desc_s1;
  logic [RING_IDX_W-1:0] ring_index_s1;
  logic [1:0] resp_s1;

  // Stage 2: checks and slot operands
  dv_cmd_info_t info_next_s2;
  dv_cmd_slot_t [SLOTS-1:0] slot_next_s2;
  dv_cmd_info_t info_s2;
  dv_cmd_slot_t [SLOTS-1:0] slot_s2;

  // Stages 3 to 8: fields beside the range arithmetic
  dv_cmd_info_t info_s3;
  dv_cmd_info_t info_s4;
  dv_cmd_info_t info_s5;
  dv_cmd_info_t info_s6;
  dv_cmd_info_t info_s7;
  dv_cmd_info_t info_s8;
  logic [SLOT_SPAN_W-1:0] pixels_span_s6;
  dv_cmd_range_t [SLOTS-1:0] range_s8;
  dv_cmd_range_t [INPUT_RANGES-1:0] input_range_s8;
  logic [SLOT_PROD_W:0] row_ext_s8;

  // Stage 9: result
  dv_cmd_dec_t entry_next_s9;
  dv_cmd_dec_t entry_s9;

  // Pipeline handshake
  assign ready_s9 = !valid_s9 || job_dec_ready;
  assign ready_s8 = !valid_s8 || ready_s9;
  assign ready_s7 = !valid_s7 || ready_s8;
  assign ready_s6 = !valid_s6 || ready_s7;
  assign ready_s5 = !valid_s5 || ready_s6;
  assign ready_s4 = !valid_s4 || ready_s5;
  assign ready_s3 = !valid_s3 || ready_s4;
  assign ready_s2 = !valid_s2 || ready_s3;
  assign ready_s1 = !valid_s1 || ready_s2;
  assign dec_fetch_ready = ready_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
      valid_s7 <= 1'b0;
      valid_s8 <= 1'b0;
      valid_s9 <= 1'b0;
    end else begin
      if (ready_s1) valid_s1 <= fetch_dec_valid;
      if (ready_s2) valid_s2 <= valid_s1;
      if (ready_s3) valid_s3 <= valid_s2;
      if (ready_s4) valid_s4 <= valid_s3;
      if (ready_s5) valid_s5 <= valid_s4;
      if (ready_s6) valid_s6 <= valid_s5;
      if (ready_s7) valid_s7 <= valid_s6;
      if (ready_s8) valid_s8 <= valid_s7;
      if (ready_s9) valid_s9 <= valid_s8;
    end
  end

  assign load_s2 = ready_s2 && valid_s1;
  assign load_s3 = ready_s3 && valid_s2;
  assign load_s4 = ready_s4 && valid_s3;
  assign load_s5 = ready_s5 && valid_s4;
  assign load_s6 = ready_s6 && valid_s5;
  assign load_s7 = ready_s7 && valid_s6;
  assign load_s8 = ready_s8 && valid_s7;
  assign load_s9 = ready_s9 && valid_s8;

  assign dec_job_valid = valid_s9;
  assign dec_job_entry = entry_s9;
  assign dec_job_busy = valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5 || valid_s6 ||
      valid_s7 || valid_s8 || valid_s9;

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (ready_s1 && fetch_dec_valid) begin
      desc_s1 <= fetch_dec_desc;
      ring_index_s1 <= fetch_dec_index;
      resp_s1 <= fetch_dec_resp;
    end
  end

  // Stage 2: field checks and footprint slots
  dv_cmd_decode_check #(
      .TRAINING(TRAINING)
  ) u_check (
      .regs_dec_ring_log2(regs_dec_ring_log2),
      .desc_s1(desc_s1),
      .ring_index_s1(ring_index_s1),
      .resp_s1(resp_s1),
      .info_next_s2(info_next_s2),
      .slot_next_s2(slot_next_s2)
  );

  always_ff @(posedge clk) begin
    if (load_s2) begin
      info_s2 <= info_next_s2;
      slot_s2 <= slot_next_s2;
    end
  end

  // Fields travel beside the arithmetic
  always_ff @(posedge clk) begin
    if (load_s3) info_s3 <= info_s2;
    if (load_s4) info_s4 <= info_s3;
    if (load_s5) info_s5 <= info_s4;
    if (load_s6) info_s6 <= info_s5;
    if (load_s7) info_s7 <= info_s6;
    if (load_s8) info_s8 <= info_s7;
  end

  // Stages 2 to 6: last output pixel offset of a convolution
  dv_cmd_decode_pixels u_pixels (
      .clk(clk),
      .load_s2(load_s2),
      .load_s3(load_s3),
      .load_s4(load_s4),
      .load_s5(load_s5),
      .load_s6(load_s6),
      .desc_s1(desc_s1),
      .pixels_span_s6(pixels_span_s6)
  );

  // Stages 2 to 8: input pixels and scales of a convolution
  dv_cmd_decode_input u_input (
      .clk(clk),
      .load_s2(load_s2),
      .load_s3(load_s3),
      .load_s4(load_s4),
      .load_s5(load_s5),
      .load_s6(load_s6),
      .load_s7(load_s7),
      .load_s8(load_s8),
      .desc_s1(desc_s1),
      .input_range_s8(input_range_s8)
  );

  // Stages 3 to 8: last byte of every range
  dv_cmd_decode_span u_span (
      .clk(clk),
      .load_s3(load_s3),
      .load_s4(load_s4),
      .load_s5(load_s5),
      .load_s6(load_s6),
      .load_s7(load_s7),
      .load_s8(load_s8),
      .slot_s2(slot_s2),
      .plane_mem_s4(info_s4.plane.mem),
      .plane_taps_s4(info_s4.plane.taps),
      .plane_bytes_s4(info_s4.plane.bytes),
      .pixels_s6(info_s6.pixels),
      .pixels_span_s6(pixels_span_s6),
      .range_s8(range_s8),
      .row_ext_s8(row_ext_s8)
  );

  // Stage 9: bounds, destination overlap, footprint union and error code
  dv_cmd_decode_result #(
      .BANKS(BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_result (
      .info_s8(info_s8),
      .range_s8(range_s8),
      .input_range_s8(input_range_s8),
      .row_ext_s8(row_ext_s8),
      .entry_next_s9(entry_next_s9)
  );

  always_ff @(posedge clk) begin
    if (load_s9) begin
      entry_s9 <= entry_next_s9;
    end
  end

endmodule

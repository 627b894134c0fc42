// FP32 adder for the drain network

module dv_pe_fadd
  import dv_pe_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        drain_fadd_valid,
    input  logic [31:0] drain_fadd_a,
    input  logic [31:0] drain_fadd_b,
    output logic        fadd_drain_valid,
    output logic [31:0] fadd_drain_sum
);

  dv_pe_fop_t           operand_a;
  dv_pe_fop_t           operand_b;
  logic                 valid_i1;
  dv_pe_fop_t           operand_a_i1;
  dv_pe_fop_t           operand_b_i1;
  dv_pe_falign_t        align_i1;
  logic                 core_valid;
  logic          [31:0] core_sum;

  always_comb begin
    operand_a = fp32_unpack(drain_fadd_a);
    operand_b = fp32_unpack(drain_fadd_b);
  end

  // Register the unpacked and aligned operands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_i1 <= 1'b0;
    end else begin
      valid_i1 <= drain_fadd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (drain_fadd_valid) begin
      operand_a_i1 <= operand_a;
      operand_b_i1 <= operand_b;
      align_i1 <= fadd_align(operand_a.exp, operand_b.exp);
    end
  end

  dv_pe_fadd_core u_core (
      .clk                (clk),
      .rst_n              (rst_n),
      .fadd_in_valid      (valid_i1),
      .fadd_in_a          (operand_a_i1),
      .fadd_in_b          (operand_b_i1),
      .fadd_in_align      (align_i1),
      .fadd_in_next_exp   ('0),
      .fadd_out_valid     (core_valid),
      .fadd_out_sum       (core_sum),
      /* verilator lint_off PINCONNECTEMPTY */
      .fadd_out_op        (),
      .fadd_out_next_align()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fadd_drain_valid <= 1'b0;
    end else begin
      fadd_drain_valid <= core_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (core_valid) begin
      fadd_drain_sum <= core_sum;
    end
  end

endmodule

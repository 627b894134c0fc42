// Carry-select adder

module dv_pe_add #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned SECTION_W = 8
) (
    input  logic [WIDTH-1:0] add_a,
    input  logic [WIDTH-1:0] add_b,
    input  logic             add_carry,
    output logic [WIDTH-1:0] add_sum
);

  localparam int unsigned SECTIONS = (WIDTH + SECTION_W - 1) / SECTION_W;

  // Every section adds for both carries in, and the carries only select.
  // Synthesis maps a plain adder in a large design to a ripple chain, and
  // the sections keep that chain short.
  for (genvar section = 0; section < SECTIONS; section++) begin : g_section
    localparam int unsigned LOW = section * SECTION_W;
    localparam int unsigned BITS = (WIDTH - LOW < SECTION_W) ? WIDTH - LOW : SECTION_W;

    logic          carry_in;
    // The carry out of the top section is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic          carry_out;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [BITS:0] sum_carry_clear;
    logic [BITS:0] sum_carry_set;

    if (section == 0) begin : g_first
      assign carry_in = add_carry;
    end else begin : g_next
      assign carry_in = g_section[section-1].carry_out;
    end

    // Add both ways. The sum with a carry is written with inverted words,
    // because synthesis otherwise folds the two sums and the select back
    // into one ripple adder.
    assign sum_carry_clear = {1'b0, add_a[LOW+:BITS]} + {1'b0, add_b[LOW+:BITS]};
    assign sum_carry_set = ~(~{1'b0, add_a[LOW+:BITS]} + ~{1'b0, add_b[LOW+:BITS]});

    // Select by the carry in
    assign add_sum[LOW+:BITS] = carry_in ? sum_carry_set[BITS-1:0] : sum_carry_clear[BITS-1:0];
    assign carry_out = carry_in ? sum_carry_set[BITS] : sum_carry_clear[BITS];
  end

endmodule

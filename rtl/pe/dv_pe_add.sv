// Parallel-prefix adder

module dv_pe_add #(
    parameter int unsigned WIDTH = 32
) (
    input  logic [WIDTH-1:0] add_a,
    input  logic [WIDTH-1:0] add_b,
    input  logic             add_carry,
    output logic [WIDTH-1:0] add_sum
);

  localparam int unsigned LEVELS = $clog2(WIDTH);

  logic [WIDTH-1:0] generate_bit;
  logic [WIDTH-1:0] propagate_bit;
  logic [WIDTH-1:0] group_generate;
  logic [WIDTH-1:0] group_propagate;
  logic [WIDTH-1:0] next_generate;
  logic [WIDTH-1:0] next_propagate;

  // The carries are built as an explicit Kogge-Stone tree, because
  // synthesis maps a plain adder in a large design to a ripple chain. Every
  // node drives two others, so no carry net has a large fanout.
  always_comb begin
    generate_bit = add_a & add_b;
    propagate_bit = add_a ^ add_b;
    group_generate = generate_bit;
    group_generate[0] = generate_bit[0] | (propagate_bit[0] & add_carry);
    group_propagate = propagate_bit;
    for (int level = 0; level < LEVELS; level++) begin
      next_generate  = group_generate;
      next_propagate = group_propagate;
      for (int position = 1 << level; position < WIDTH; position++) begin
        next_generate[position] = group_generate[position]
            | (group_propagate[position] & group_generate[position-(1<<level)]);
        next_propagate[position] = group_propagate[position] & group_propagate[position-(1<<level)];
      end
      group_generate  = next_generate;
      group_propagate = next_propagate;
    end
  end

  // Add the carry into each position
  assign add_sum = propagate_bit ^ {group_generate[WIDTH-2:0], add_carry};

endmodule

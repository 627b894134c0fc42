// Carry-save adder tree

module dv_vec_csa #(
    parameter int unsigned ROWS  = 3,
    parameter int unsigned WIDTH = 8
) (
    input  logic [WIDTH-1:0] csa_rows [ROWS],
    output logic [WIDTH-1:0] csa_sum,
    output logic [WIDTH-1:0] csa_carry
);

  // Rows left after a number of 3:2 levels
  function automatic int unsigned rows_after(int unsigned levels);
    int unsigned count;
    count = ROWS;
    for (int unsigned level = 0; level < levels; level++) begin
      count = 2 * (count / 3) + count % 3;
    end
    return count;
  endfunction

  function automatic int unsigned level_count();
    int unsigned levels;
    levels = 0;
    for (int unsigned level = 0; level < ROWS; level++) begin
      if (rows_after(level) > 2) begin
        levels = level + 1;
      end
    end
    return levels;
  endfunction

  localparam int unsigned LEVELS = level_count();

  // Compress each group of three rows into a sum and a carry row
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = rows_after(level);
    localparam int unsigned GROUPS = rows_after((level == 0) ? 0 : level - 1) / 3;

    logic [WIDTH-1:0] rows[COUNT];

    if (level == 0) begin : g_input
      assign rows = csa_rows;
    end else begin : g_reduce
      for (genvar group = 0; group < GROUPS; group++) begin : g_group
        logic [WIDTH-1:0] first;
        logic [WIDTH-1:0] second;
        logic [WIDTH-1:0] third;
        logic [WIDTH-1:0] majority;

        assign first = g_level[level-1].rows[3*group];
        assign second = g_level[level-1].rows[3*group+1];
        assign third = g_level[level-1].rows[3*group+2];
        assign majority = (first & second) | (first & third) | (second & third);
        assign rows[2*group] = first ^ second ^ third;
        assign rows[2*group+1] = majority << 1;
      end

      for (genvar row = 2 * GROUPS; row < COUNT; row++) begin : g_pass
        assign rows[row] = g_level[level-1].rows[row+GROUPS];
      end
    end
  end

  assign csa_sum   = g_level[LEVELS].rows[0];
  assign csa_carry = g_level[LEVELS].rows[1];

endmodule

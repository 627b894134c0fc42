// GELU checker

module dv_vec_gelu_checker
  import dv_vq_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             row_valid,
    input logic             row_gelu,
    input logic [LANES-1:0] row_lanes,
    input logic [     23:0] p0       [LANES]
);

  // Keep Phi inside [0, 1] without a clamp on every lane of a GELU row
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_phi_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        row_valid && row_gelu && row_lanes[l] |-> p0[l] <= 24'd8388608);
  end

endmodule

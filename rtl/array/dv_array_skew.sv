// Array left-edge row skew

module dv_array_skew
  import dv_pkg::dv_step_ctl_t, dv_pkg::dv_lane_step_t, dv_pkg::dv_a_ext_t;
#(
    parameter int unsigned ROWS = dv_pkg::ROWS
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  dv_step_ctl_t             issue_skew_ctl,
    input  dv_lane_step_t [ROWS-1:0] issue_skew_a,
    input  dv_a_ext_t     [ROWS-1:0] issue_skew_a_ext,
    output dv_step_ctl_t  [ROWS-1:0] skew_row_ctl,
    output dv_lane_step_t [ROWS-1:0] skew_row_a,
    output dv_a_ext_t     [ROWS-1:0] skew_row_a_ext
);

  // Row 0 takes the issue output as it is
  assign skew_row_ctl[0] = issue_skew_ctl;
  assign skew_row_a[0] = issue_skew_a[0];
  assign skew_row_a_ext[0] = issue_skew_a_ext[0];

  // Row i passes through i registers
  for (genvar r = 1; r < ROWS; r++) begin : g_row
    dv_step_ctl_t  ctl_q  [r];
    dv_lane_step_t a_q    [r];
    dv_a_ext_t     a_ext_q[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int s = 0; s < r; s++) begin
          ctl_q[s] <= '0;
        end
      end else begin
        ctl_q[0] <= issue_skew_ctl;
        for (int s = 1; s < r; s++) begin
          ctl_q[s] <= ctl_q[s-1];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (issue_skew_ctl.valid) begin
        a_q[0]     <= issue_skew_a[r];
        a_ext_q[0] <= issue_skew_a_ext[r];
      end
      for (int s = 1; s < r; s++) begin
        if (ctl_q[s-1].valid) begin
          a_q[s]     <= a_q[s-1];
          a_ext_q[s] <= a_ext_q[s-1];
        end
      end
    end

    assign skew_row_ctl[r] = ctl_q[r-1];
    assign skew_row_a[r] = a_q[r-1];
    assign skew_row_a_ext[r] = a_ext_q[r-1];
  end

endmodule

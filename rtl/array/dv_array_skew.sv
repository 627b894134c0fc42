// Array left-edge row skew

module dv_array_skew
  import dv_pkg::dv_step_ctl_t, dv_pkg::dv_lane_step_t, dv_pkg::dv_a_ext_t;
#(
    parameter int unsigned ROWS = dv_pkg::ROWS,
    parameter int unsigned COLS = dv_pkg::COLS
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  dv_step_ctl_t                       issue_skew_ctl,
    input  dv_step_ctl_t  [COLS-1:0]           issue_skew_pe_ctl,
    input  dv_lane_step_t [ROWS-1:0]           issue_skew_a,
    input  dv_a_ext_t     [ROWS-1:0]           issue_skew_a_ext,
    output dv_step_ctl_t  [ROWS-1:0][COLS-1:0] skew_pe_ctl,
    output dv_lane_step_t [ROWS-1:0]           skew_row_a,
    output dv_a_ext_t     [ROWS-1:0]           skew_row_a_ext
);

  // Markers that load the last register of each row
  dv_step_ctl_t [ROWS-1:1] row_feed;

  // Row 0 takes the issue output as it is
  assign skew_pe_ctl[0] = issue_skew_pe_ctl;
  assign skew_row_a[0] = issue_skew_a[0];
  assign skew_row_a_ext[0] = issue_skew_a_ext[0];

  // Row i passes through i registers
  for (genvar r = 1; r < ROWS; r++) begin : g_row
    logic          [   r-1:0] stage_valid;
    // Keep the copies apart, because synthesis joins registers that are
    // equal from reset
    (* keep *)
    dv_step_ctl_t  [COLS-1:0] pe_ctl_q;
    dv_lane_step_t            a_q         [r];
    dv_a_ext_t                a_ext_q     [r];

    // Delay the markers in one register per stage up to the last
    if (r == 1) begin : g_head
      assign row_feed[r] = issue_skew_ctl;
      assign stage_valid = issue_skew_ctl.valid;
    end else begin : g_chain
      dv_step_ctl_t ctl_q[r-1];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (int s = 0; s < r - 1; s++) begin
            ctl_q[s] <= '0;
          end
        end else begin
          ctl_q[0] <= issue_skew_ctl;
          for (int s = 1; s < r - 1; s++) begin
            ctl_q[s] <= ctl_q[s-1];
          end
        end
      end

      assign row_feed[r] = ctl_q[r-2];

      always_comb begin
        stage_valid[0] = issue_skew_ctl.valid;
        for (int s = 1; s < r; s++) begin
          stage_valid[s] = ctl_q[s-1].valid;
        end
      end
    end

    // Copy the last register once per column, so that each copy drives the
    // select and decode logic of one PE only
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pe_ctl_q <= '0;
      end else begin
        for (int c = 0; c < COLS; c++) begin
          pe_ctl_q[c] <= row_feed[r];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (stage_valid[0]) begin
        a_q[0]     <= issue_skew_a[r];
        a_ext_q[0] <= issue_skew_a_ext[r];
      end
      for (int s = 1; s < r; s++) begin
        if (stage_valid[s]) begin
          a_q[s]     <= a_q[s-1];
          a_ext_q[s] <= a_ext_q[s-1];
        end
      end
    end

    assign skew_pe_ctl[r] = pe_ctl_q;
    assign skew_row_a[r] = a_q[r-1];
    assign skew_row_a_ext[r] = a_ext_q[r-1];
  end

endmodule

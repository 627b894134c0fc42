// Array PE grid

module dv_array_grid
  import dv_pkg::dv_step_ctl_t, dv_pkg::dv_lane_step_t, dv_pkg::dv_a_ext_t;
#(
    parameter int unsigned ROWS     = dv_pkg::ROWS,
    parameter int unsigned COLS     = dv_pkg::COLS,
    parameter bit          TRAINING = 1'b0
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  dv_step_ctl_t  [ROWS-1:0][COLS-1:0]       skew_grid_ctl,
    input  dv_lane_step_t [ROWS-1:0]                 skew_grid_a,
    input  dv_lane_step_t [COLS-1:0]                 issue_grid_b,
    input  dv_a_ext_t     [ROWS-1:0]                 skew_grid_a_ext,
    input  logic          [COLS-1:0][    31:0]       issue_grid_b_index,
    input  logic          [ROWS-1:0]                 reload_grid_valid,
    input  logic          [ROWS-1:0]                 drain_grid_read,
    input  logic          [COLS-1:0][    31:0]       reload_grid_data,
    output logic          [ROWS-1:0]                 grid_drain_done,
    output logic          [ROWS-1:0][COLS-1:0][31:0] grid_drain_phase0,
    output logic          [ROWS-1:0][COLS-1:0][31:0] grid_drain_phase1
);

  // The bottom row passes B nowhere
  /* verilator lint_off UNUSEDSIGNAL */
  dv_lane_step_t [  ROWS:0][COLS-1:0]       pe_b;
  logic          [  ROWS:0][COLS-1:0][31:0] pe_b_index;
  /* verilator lint_on UNUSEDSIGNAL */
  // Every PE of a row finishes together, so column 0 speaks for the row
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [ROWS-1:0][COLS-1:0]       pe_done;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pe_b[0] = issue_grid_b;
  assign pe_b_index[0] = issue_grid_b_index;

  // B and its indices move down one PE per cycle, A with its extension
  // reaches a whole row, and each PE has its own copy of the markers
  for (genvar r = 0; r < ROWS; r++) begin : g_row
    for (genvar c = 0; c < COLS; c++) begin : g_col
      dv_pe #(
          .TRAINING(TRAINING)
      ) u_pe (
          .clk                  (clk),
          .rst_n                (rst_n),
          .pe_col               (3'(c)),
          .array_pe_ctl         (skew_grid_ctl[r][c]),
          .array_pe_a           (skew_grid_a[r]),
          .array_pe_a_ext       (skew_grid_a_ext[r]),
          .array_pe_b           (pe_b[r][c]),
          .array_pe_b_index     (pe_b_index[r][c]),
          .pe_array_b_s0        (pe_b[r+1][c]),
          .pe_array_b_index_s0  (pe_b_index[r+1][c]),
          .pe_array_done_valid  (pe_done[r][c]),
          .pe_array_phase0      (grid_drain_phase0[r][c]),
          .pe_array_phase1      (grid_drain_phase1[r][c]),
          .array_pe_reload_valid(reload_grid_valid[r]),
          .array_pe_drain_read  (drain_grid_read[r]),
          .array_pe_reload_data (reload_grid_data[c])
      );
    end

    // Every PE of a row finishes in the same cycle
    assign grid_drain_done[r] = pe_done[r][0];
  end

endmodule

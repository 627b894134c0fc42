// PE netlist reset from unknown state

module dv_pe_gate_tb;
  import dv_pkg::*;

  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned IDLE_CYCLES = 32;

  logic                             clk;
  logic                             rst_n;
  logic [                      2:0] pe_col;
  logic [ $bits(dv_step_ctl_t)-1:0] array_pe_ctl;
  logic [$bits(dv_lane_step_t)-1:0] array_pe_a;
  logic [    $bits(dv_a_ext_t)-1:0] array_pe_a_ext;
  logic [$bits(dv_lane_step_t)-1:0] array_pe_b;
  logic [                     31:0] array_pe_b_index;
  // Data outputs may stay unknown while no step has run
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$bits(dv_lane_step_t)-1:0] pe_array_b_s0;
  logic [                     31:0] pe_array_b_index_s0;
  logic                             pe_array_done_valid;
  logic [                     31:0] pe_array_phase0;
  logic [                     31:0] pe_array_phase1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             array_pe_reload_valid;
  logic                             array_pe_drain_read;
  logic [                     31:0] array_pe_reload_data;
  int                               errors;

  dv_pe dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pe_col               (pe_col),
      .array_pe_ctl         (array_pe_ctl),
      .array_pe_a           (array_pe_a),
      .array_pe_a_ext       (array_pe_a_ext),
      .array_pe_b           (array_pe_b),
      .array_pe_b_index     (array_pe_b_index),
      .pe_array_b_s0        (pe_array_b_s0),
      .pe_array_b_index_s0  (pe_array_b_index_s0),
      .pe_array_done_valid  (pe_array_done_valid),
      .pe_array_phase0      (pe_array_phase0),
      .pe_array_phase1      (pe_array_phase1),
      .array_pe_reload_valid(array_pe_reload_valid),
      .array_pe_drain_read  (array_pe_drain_read),
      .array_pe_reload_data (array_pe_reload_data)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  // Reset with every other input unknown, then idle with data still unknown
  initial begin
    errors = 0;
    rst_n = 1'b0;
    pe_col = 3'd5;
    array_pe_ctl = 'x;
    array_pe_a = 'x;
    array_pe_a_ext = 'x;
    array_pe_b = 'x;
    array_pe_b_index = 'x;
    array_pe_reload_valid = 1'bx;
    array_pe_drain_read = 1'bx;
    array_pe_reload_data = 'x;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.5;
    array_pe_ctl[$bits(dv_step_ctl_t)-1] = 1'b0;
    array_pe_reload_valid = 1'b0;
    array_pe_drain_read = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (IDLE_CYCLES) begin
      @(negedge clk);
      if ($isunknown(pe_array_done_valid) || pe_array_done_valid !== 1'b0) begin
        $display("error: pe_array_done_valid is %b at %0t", pe_array_done_valid, $time);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS: control outputs known after reset");
    end else begin
      $error("FAIL: %0d unknown control outputs", errors);
    end
    $finish;
  end

endmodule

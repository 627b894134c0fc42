// Array writer checker

module dv_array_writer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        flush,
    input logic        retire_valid,
    input logic [11:0] spm_distance,
    input logic [11:0] mem_distance,
    input logic        mem_take,
    input logic [ 1:0] mem_addr_low,
    input logic        mem_track_miss,
    input logic        done_valid,
    input logic        head_error,
    input logic        fault_ready,
    input logic        last_row_held
);

  // Keep every waiting mark within the stall distance of the writes issued
  a_spm_distance :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> spm_distance <= 12'd1024);
  a_mem_distance :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> mem_distance <= 12'd1024);

  // Store whole FP32 results, as the run table keeps addresses in 4-byte units
  a_store_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mem_take |-> mem_addr_low == '0);

  // Find every answered burst in the oldest run
  a_run_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) !mem_track_miss);

  // Report a store error only with its address
  a_fault_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid && head_error |-> fault_ready);

  // Last row waiting for room in the retire queue
  c_last_row_held :
  cover property (@(posedge clk) disable iff (!rst_n || flush) last_row_held);

endmodule

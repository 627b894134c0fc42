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
    input logic        last_row_held,
    input logic        write_take,
    input logic        retire_push,
    input logic        retire_full
);

  logic early_write_q;

  // Note a write issued while four descriptors wait. The descriptor's own
  // retire entry must come with a later write, or the write was its last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_write_q <= 1'b0;
    end else if (flush || retire_push) begin
      early_write_q <= 1'b0;
    end else if (write_take) begin
      early_write_q <= retire_full;
    end
  end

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

  // Hold the last write of a descriptor while four wait to retire
  a_last_write_held :
  assert property (@(posedge clk) disable iff (!rst_n || flush) retire_push && !write_take |-> !early_write_q);
  a_last_write_room :
  assert property (@(posedge clk) disable iff (!rst_n || flush) write_take && retire_push |-> !retire_full);

  // Write issued while four descriptors wait
  c_early_write :
  cover property (@(posedge clk) disable iff (!rst_n || flush) write_take && retire_full);

  // Last row waiting for room in the retire queue
  c_last_row_held :
  cover property (@(posedge clk) disable iff (!rst_n || flush) last_row_held);

endmodule

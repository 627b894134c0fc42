// Array writer checker

module dv_array_writer_checker (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              retire_valid,
    input logic [ 1:0][11:0] spm_distance,
    input logic [11:0]       mem_distance,
    input logic              mem_take,
    input logic [ 1:0]       mem_addr_low,
    input logic              mem_track_miss,
    input logic              done_valid,
    input logic              head_error,
    input logic              fault_ready,
    input logic              last_row_held,
    input logic              write_take,
    input logic              retire_push,
    input logic              retire_full,
    input logic [ 1:0]       spm_take,
    input logic [ 1:0][ 1:0] spm_wdone,
    input logic [ 1:0]       spm_valid,
    input logic [ 1:0]       spm_ready
);

  localparam int unsigned MARK_DEPTH = 8;

  logic early_write_q;
  logic [1:0][11:0] issued_q;
  logic [1:0][11:0] committed_q;
  logic [1:0][11:0] issued_now;
  logic [1:0][11:0] mark_q[MARK_DEPTH];
  logic [$clog2(MARK_DEPTH):0] mark_wr_q;
  logic [$clog2(MARK_DEPTH):0] mark_rd_q;
  logic [1:0][11:0] mark_head;
  logic [1:0][11:0] mark_lead;

  // Count each port's writes as issued and as committed
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q    <= '0;
      committed_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        issued_q[p]    <= issued_q[p] + 12'(spm_take[p]);
        committed_q[p] <= committed_q[p] + 12'(spm_wdone[p]);
      end
    end
  end

  // Keep each descriptor's last write per port, in retire order
  for (genvar p = 0; p < 2; p++) begin : g_issued_now
    assign issued_now[p] = issued_q[p] + 12'(spm_take[p]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_wr_q <= '0;
      mark_rd_q <= '0;
    end else if (flush) begin
      mark_wr_q <= '0;
      mark_rd_q <= '0;
    end else begin
      if (retire_push) begin
        mark_wr_q <= mark_wr_q + 1'b1;
      end
      if (done_valid) begin
        mark_rd_q <= mark_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retire_push) begin
      mark_q[mark_wr_q[$clog2(MARK_DEPTH)-1:0]] <= issued_now;
    end
  end

  assign mark_head = mark_q[mark_rd_q[$clog2(MARK_DEPTH)-1:0]];
  for (genvar p = 0; p < 2; p++) begin : g_mark_lead
    assign mark_lead[p] = committed_q[p] - mark_head[p];
  end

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
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_valid |-> spm_distance[0] <= 12'd1024 && spm_distance[1] <= 12'd1024);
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

  // Send a row to one scratchpad port or to memory, never to two
  a_one_port_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({spm_take, mem_take}));

  // Retire a descriptor only when both ports have committed its writes
  a_committed_per_port :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      done_valid |-> (mark_wr_q != mark_rd_q) && !mark_lead[0][11] && !mark_lead[1][11]);

  for (genvar p = 0; p < 2; p++) begin : g_port
    // Hold a write until the scratchpad takes it
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        spm_valid[p] && !spm_ready[p] |=> spm_valid[p]);

    // Port in use
    c_port_write :
    cover property (@(posedge clk) disable iff (!rst_n || flush) spm_take[p]);

    // Row sent while the other port holds an older row
    c_row_ahead :
    cover property (@(posedge clk) disable iff (!rst_n || flush)
        spm_take[p] && spm_valid[1-p] && !spm_ready[1-p]);
  end

  // Write issued while four descriptors wait
  c_early_write :
  cover property (@(posedge clk) disable iff (!rst_n || flush) write_take && retire_full);

  // Last row waiting for room in the retire queue
  c_last_row_held :
  cover property (@(posedge clk) disable iff (!rst_n || flush) last_row_held);

endmodule

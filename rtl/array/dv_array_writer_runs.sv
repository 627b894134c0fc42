// Array writer store address runs

module dv_array_writer_runs
  import dv_pkg::*;
#(
    parameter int unsigned MEM_RUNS = 32,
    parameter int unsigned RUN_COUNT_W = 10
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  writer_runs_take,
    // Addresses hold whole FP32 results
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AXI_ADDR_W-1:0] writer_runs_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  writer_runs_resp,
    input  logic                  writer_runs_error,
    input  logic                  writer_runs_clear,
    output logic                  runs_writer_room,
    output logic                  runs_writer_busy,
    output logic                  runs_writer_miss,
    output logic                  runs_writer_fault_ready,
    output logic [AXI_ADDR_W-1:0] runs_writer_fault
);

  localparam int unsigned UNIT_LOW = 2;
  localparam int unsigned UNIT_W = AXI_ADDR_W - UNIT_LOW;
  localparam int unsigned STEP_W = SPM_ADDR_W - UNIT_LOW;
  localparam int unsigned RUN_PTR_W = $clog2(MEM_RUNS);
  localparam int unsigned RUN_FILL_W = $clog2(MEM_RUNS + 1);
  localparam int unsigned OFFSET_W = RUN_COUNT_W + STEP_W;
  localparam int unsigned HIGH_W = UNIT_W - STEP_W;
  localparam int unsigned FAULT_HIGH_W = UNIT_W - OFFSET_W;
  localparam int unsigned RESP_DELAY = 2;

  // Run table: the store addresses in flight, in 4-byte units, as
  // arithmetic runs of start, step and count
  logic [      UNIT_W-1:0] run_start_q       [MEM_RUNS];
  logic [      STEP_W-1:0] run_step_q        [MEM_RUNS];
  logic [ RUN_COUNT_W-1:0] run_count_q       [MEM_RUNS];
  logic [   RUN_PTR_W-1:0] run_wr_ptr_q;
  logic [   RUN_PTR_W-1:0] run_rd_ptr_q;
  logic [   RUN_PTR_W-1:0] run_tail_ptr;
  logic [  RUN_FILL_W-1:0] run_fill_q;
  logic [ RUN_COUNT_W-1:0] run_pos_q;
  logic [ RUN_COUNT_W-1:0] run_pos_next;
  logic [ RUN_COUNT_W-1:0] tail_count;
  logic [ RUN_COUNT_W-1:0] head_count;
  logic                    head_closed;
  logic                    run_join;
  logic                    run_open;
  logic                    run_pop;

  logic                    track_valid_q;
  logic [      UNIT_W-1:0] track_addr_q;
  logic [      UNIT_W-1:0] last_addr_q;
  logic [      HIGH_W-1:0] last_high_next_q;
  logic [        STEP_W:0] track_low_delta;
  logic                    track_near;
  logic                    join_valid_q;
  logic [      UNIT_W-1:0] join_addr_q;
  logic [      STEP_W-1:0] join_delta_q;
  logic                    join_near_q;

  logic [  RESP_DELAY-1:0] resp_valid_q;
  logic [  RESP_DELAY-1:0] resp_first_q;
  logic                    resp_event;
  logic                    fault_capture_q;
  logic                    fault_scale_q;
  logic                    fault_ready_q;
  logic [      UNIT_W-1:0] fault_start_q;
  logic [      STEP_W-1:0] fault_step_q;
  logic [ RUN_COUNT_W-1:0] fault_pos_q;
  logic [      UNIT_W-1:0] fault_base_q;
  logic [FAULT_HIGH_W-1:0] fault_high_next_q;
  logic [    OFFSET_W-1:0] fault_offset_q;
  logic [      OFFSET_W:0] fault_low_sum;

  // Track each burst's address two cycles behind its issue, first its
  // distance from the one before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= 1'b0;
      join_valid_q  <= 1'b0;
    end else begin
      track_valid_q <= writer_runs_take;
      join_valid_q  <= track_valid_q;
    end
  end

  // Subtract the low parts only. The distance fits the step field when the
  // high parts are equal, or one apart with a borrow from the low parts.
  assign track_low_delta = {1'b0, track_addr_q[STEP_W-1:0]} - {1'b0, last_addr_q[STEP_W-1:0]};
  assign track_near = track_low_delta[STEP_W] ? (track_addr_q[UNIT_W-1:STEP_W] == last_high_next_q) :
      (track_addr_q[UNIT_W-1:STEP_W] == last_addr_q[UNIT_W-1:STEP_W]);

  always_ff @(posedge clk) begin
    if (writer_runs_take) begin
      track_addr_q <= writer_runs_addr[AXI_ADDR_W-1:UNIT_LOW];
    end
    if (track_valid_q) begin
      last_addr_q      <= track_addr_q;
      last_high_next_q <= track_addr_q[UNIT_W-1:STEP_W] + 1'b1;
      join_addr_q      <= track_addr_q;
      join_delta_q     <= track_low_delta[STEP_W-1:0];
      join_near_q      <= track_near;
    end
  end

  // Extend the newest run when the burst continues its step, else open a run
  assign run_tail_ptr = run_wr_ptr_q - 1'b1;
  assign tail_count = run_count_q[run_tail_ptr];
  assign run_join = join_valid_q && (run_fill_q != '0) && join_near_q && (tail_count != '1) &&
      ((tail_count == RUN_COUNT_W'(1)) || (join_delta_q == run_step_q[run_tail_ptr]));
  assign run_open = join_valid_q && !run_join;

  always_ff @(posedge clk) begin
    if (run_open) begin
      run_start_q[run_wr_ptr_q] <= join_addr_q;
      run_step_q[run_wr_ptr_q]  <= '0;
    end else if (run_join && (tail_count == RUN_COUNT_W'(1))) begin
      run_step_q[run_tail_ptr] <= join_delta_q;
    end
  end

  // Answer responses two cycles late, so that their burst is in the table.
  // The oldest run leaves once every burst of it is answered and a newer one exists.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_valid_q <= '0;
      resp_first_q <= '0;
    end else begin
      resp_valid_q <= {resp_valid_q[RESP_DELAY-2:0], writer_runs_resp};
      resp_first_q <= {resp_first_q[RESP_DELAY-2:0], writer_runs_error && !writer_runs_clear} &
          {RESP_DELAY{!writer_runs_clear}};
    end
  end

  assign resp_event = resp_valid_q[RESP_DELAY-1];
  assign head_count = run_count_q[run_rd_ptr_q];
  assign head_closed = (run_fill_q > RUN_FILL_W'(1));
  assign run_pos_next = run_pos_q + 1'b1;
  assign run_pop = head_closed && (resp_event ? (run_pos_next == head_count) : (run_pos_q == head_count));
  assign runs_writer_miss = resp_event && (run_pos_q >= head_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < MEM_RUNS; r++) begin
        run_count_q[r] <= '0;
      end
      run_wr_ptr_q <= '0;
      run_rd_ptr_q <= '0;
      run_fill_q   <= '0;
      run_pos_q    <= '0;
    end else begin
      if (run_open) begin
        run_count_q[run_wr_ptr_q] <= RUN_COUNT_W'(1);
        run_wr_ptr_q <= run_wr_ptr_q + 1'b1;
      end else if (run_join) begin
        run_count_q[run_tail_ptr] <= tail_count + 1'b1;
      end
      if (run_pop) begin
        run_rd_ptr_q <= run_rd_ptr_q + 1'b1;
        run_pos_q    <= '0;
      end else if (resp_event) begin
        run_pos_q <= run_pos_next;
      end
      run_fill_q <= run_fill_q + RUN_FILL_W'(run_open) - RUN_FILL_W'(run_pop);
    end
  end

  // Find the first failing burst's address in three steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_capture_q <= 1'b0;
      fault_scale_q   <= 1'b0;
      fault_ready_q   <= 1'b0;
    end else begin
      fault_capture_q <= resp_event && resp_first_q[RESP_DELAY-1] && !writer_runs_clear;
      fault_scale_q   <= fault_capture_q && !writer_runs_clear;
      if (writer_runs_clear || writer_runs_error) begin
        fault_ready_q <= 1'b0;
      end else if (fault_scale_q) begin
        fault_ready_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resp_event && resp_first_q[RESP_DELAY-1]) begin
      fault_start_q <= run_start_q[run_rd_ptr_q];
      fault_step_q  <= run_step_q[run_rd_ptr_q];
      fault_pos_q   <= run_pos_q;
    end
    if (fault_capture_q) begin
      fault_base_q      <= fault_start_q;
      fault_high_next_q <= fault_start_q[UNIT_W-1:OFFSET_W] + 1'b1;
      fault_offset_q    <= OFFSET_W'(fault_pos_q) * OFFSET_W'(fault_step_q);
    end
    if (fault_scale_q) begin
      runs_writer_fault <= {
        fault_low_sum[OFFSET_W] ? fault_high_next_q : fault_base_q[UNIT_W-1:OFFSET_W],
        fault_low_sum[OFFSET_W-1:0],
        UNIT_LOW'(0)
      };
    end
  end

  // Add the offset to the low part and select the high part by its carry
  assign fault_low_sum = {1'b0, fault_base_q[OFFSET_W-1:0]} + {1'b0, fault_offset_q};

  // Take a burst only with room for a new run, counting the two in tracking
  assign runs_writer_room = (run_fill_q < RUN_FILL_W'(MEM_RUNS - 2));
  assign runs_writer_busy = track_valid_q || join_valid_q || (resp_valid_q != '0);
  assign runs_writer_fault_ready = fault_ready_q;

endmodule

// Queue issue and retirement checker

module dv_cmd_queue_checker
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             job_queue_abort,
    input logic                                             cmd_eng_cmd_valid,
    input logic                                             eng_cmd_cmd_ready,
    input dv_eng_cmd_t                                      cmd_eng_cmd,
    input logic                                             eng_cmd_done_valid,
    input dv_eng_done_t                                     eng_cmd_done,
    input logic                                             eng_cmd_idle,
    input logic                                             queue_sem_wait_valid,
    input logic                                             sem_queue_wait_grant,
    input logic          [   INFLIGHT-1:0]                  flight_valid_q,
    input logic          [   INFLIGHT-1:0]                  flight_conflict,
    input dv_cmd_qmeta_t                                    flight_oldest,
    input logic                                             queue_head_valid,
    input dv_footprint_t                                    queue_head_footprint,
    input dv_cmd_qmeta_t [   INFLIGHT-1:0]                  flight_meta,
    input logic                                             queue_job_empty,
    input logic                                             disp_queue_valid,
    input logic                                             queue_disp_ready,
    input dv_cmd_qmeta_t                                    disp_queue_meta,
    input logic          [   SEM_ID_W-1:0]                  queue_sem_wait_id,
    input logic          [SEM_COUNT_W-1:0]                  queue_sem_wait_count,
    input logic                                             queue_sem_inc_valid,
    input logic          [   SEM_ID_W-1:0]                  queue_sem_inc_id,
    input logic          [            1:0]                  queue_job_retired,
    input logic          [       SEMS-1:0][SEM_COUNT_W-1:0] sem_count
);

  // Hold an offered descriptor until the engine takes it or the job aborts
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_eng_cmd_valid && !eng_cmd_cmd_ready && !job_queue_abort |=>
      job_queue_abort || (cmd_eng_cmd_valid && $stable(
      cmd_eng_cmd
  )));

  // Issue nothing while aborting and nothing that conflicts
  a_no_issue_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) job_queue_abort |-> !cmd_eng_cmd_valid);
  a_no_conflict_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_eng_cmd_valid |-> flight_conflict == '0 && !(&flight_valid_q));

  // Recompute the head's conflicts from the footprints themselves
  function automatic logic dv_cmd_check_overlap(input logic a_en, input logic [63:0] a_lo,
                                                input logic [63:0] a_hi, input logic b_en,
                                                input logic [63:0] b_lo, input logic [63:0] b_hi);
    return a_en && b_en && !((a_hi < b_lo) || (b_hi < a_lo));
  endfunction

  logic [INFLIGHT-1:0] expect_conflict;
  dv_footprint_t [INFLIGHT-1:0] flight_footprint;

  always_comb begin
    for (int e = 0; e < INFLIGHT; e++) begin
      flight_footprint[e] = flight_meta[e].footprint;
      expect_conflict[e] = flight_valid_q[e] && (dv_cmd_check_overlap(
        queue_head_footprint.spm_rd_en,
        64'(queue_head_footprint.spm_rd_lo),
        64'(queue_head_footprint.spm_rd_hi),
        flight_footprint[e].spm_wr_en,
        64'(flight_footprint[e].spm_wr_lo),
        64'(flight_footprint[e].spm_wr_hi)
      ) || dv_cmd_check_overlap(
        queue_head_footprint.spm_wr_en,
        64'(queue_head_footprint.spm_wr_lo),
        64'(queue_head_footprint.spm_wr_hi),
        flight_footprint[e].spm_rd_en,
        64'(flight_footprint[e].spm_rd_lo),
        64'(flight_footprint[e].spm_rd_hi)
      ) || dv_cmd_check_overlap(
        queue_head_footprint.spm_wr_en,
        64'(queue_head_footprint.spm_wr_lo),
        64'(queue_head_footprint.spm_wr_hi),
        flight_footprint[e].spm_wr_en,
        64'(flight_footprint[e].spm_wr_lo),
        64'(flight_footprint[e].spm_wr_hi)
      ) || dv_cmd_check_overlap(
        queue_head_footprint.mem_rd_en,
        queue_head_footprint.mem_rd_lo,
        queue_head_footprint.mem_rd_hi,
        flight_footprint[e].mem_wr_en,
        flight_footprint[e].mem_wr_lo,
        flight_footprint[e].mem_wr_hi
      ) || dv_cmd_check_overlap(
        queue_head_footprint.mem_wr_en,
        queue_head_footprint.mem_wr_lo,
        queue_head_footprint.mem_wr_hi,
        flight_footprint[e].mem_rd_en,
        flight_footprint[e].mem_rd_lo,
        flight_footprint[e].mem_rd_hi
      ) || dv_cmd_check_overlap(
        queue_head_footprint.mem_wr_en,
        queue_head_footprint.mem_wr_lo,
        queue_head_footprint.mem_wr_hi,
        flight_footprint[e].mem_wr_en,
        flight_footprint[e].mem_wr_lo,
        flight_footprint[e].mem_wr_hi
      ));
    end
  end

  // The registered conflicts match the footprints of the head and the descriptors in flight
  a_conflict_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_head_valid |-> flight_conflict == expect_conflict);

  // Take dones only for descriptors in flight, oldest first
  a_done_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) eng_cmd_done_valid |-> flight_valid_q != '0);
  a_done_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cmd_done_valid |-> eng_cmd_done.index == flight_oldest.index);

  // Keep an engine with work in flight from reporting idle
  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cmd_idle && !job_queue_abort && !eng_cmd_done_valid &&
      !$past(
      cmd_eng_cmd_valid && eng_cmd_cmd_ready
  ) |-> flight_valid_q == '0);

  // Grant only a wait that asks
  a_grant_asked :
  assert property (@(posedge clk) disable iff (!rst_n) sem_queue_wait_grant |-> queue_sem_wait_valid);

  // Report empty only with nothing in flight
  a_empty :
  assert property (@(posedge clk) disable iff (!rst_n) queue_job_empty |-> flight_valid_q == '0);

  // Reference queue and in-flight list, kept from the ports alone
  localparam int unsigned SHADOW_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned ISSUED_W = $clog2(INFLIGHT + 1);

  dv_cmd_qmeta_t shadow_q[QUEUE_DEPTH];
  logic [SHADOW_W-1:0] shadow_count_q;
  int unsigned shadow_rd_q;
  dv_cmd_qmeta_t issued_q[INFLIGHT];
  logic [ISSUED_W-1:0] issued_count_q;
  int unsigned issued_rd_q;
  dv_cmd_qmeta_t shadow_head;
  dv_cmd_qmeta_t issued_oldest;
  logic shadow_push;
  logic shadow_pop;
  logic issue_fire;
  logic wait_pass;
  logic retire_ok;
  logic issued_clear;

  assign shadow_head = shadow_q[shadow_rd_q];
  assign issued_oldest = issued_q[issued_rd_q];
  assign shadow_push = disp_queue_valid && queue_disp_ready;
  assign issue_fire = cmd_eng_cmd_valid && eng_cmd_cmd_ready;
  assign wait_pass = queue_sem_wait_valid && sem_queue_wait_grant;
  assign shadow_pop = issue_fire || wait_pass || (job_queue_abort && (shadow_count_q != '0));
  assign retire_ok = eng_cmd_done_valid && !eng_cmd_done.error;
  assign issued_clear = job_queue_abort && eng_cmd_idle;

  // Queue every dispatch and drop the head as it issues, passes or is discarded
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count_q <= '0;
      shadow_rd_q <= 0;
    end else begin
      if (shadow_push) begin
        shadow_q[(shadow_rd_q+int'(shadow_count_q))%QUEUE_DEPTH] <= disp_queue_meta;
      end
      if (shadow_pop) begin
        shadow_rd_q <= (shadow_rd_q + 1) % QUEUE_DEPTH;
      end
      shadow_count_q <= shadow_count_q + SHADOW_W'(shadow_push) - SHADOW_W'(shadow_pop);
    end
  end

  // List issued descriptors until they retire; an abort with the engine idle drops them
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_count_q <= '0;
      issued_rd_q <= 0;
    end else if (issued_clear) begin
      issued_count_q <= '0;
      issued_rd_q <= 0;
    end else begin
      if (issue_fire) begin
        issued_q[(issued_rd_q+int'(issued_count_q))%INFLIGHT] <= shadow_head;
      end
      if (eng_cmd_done_valid) begin
        issued_rd_q <= (issued_rd_q + 1) % INFLIGHT;
      end
      issued_count_q <= issued_count_q + ISSUED_W'(issue_fire) - ISSUED_W'(eng_cmd_done_valid);
    end
  end

  // Hold no more than the queue depth and the in-flight limit
  a_shadow_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_count_q <= SHADOW_W'(QUEUE_DEPTH) && issued_count_q <= ISSUED_W'(INFLIGHT));
  a_head_matches :
  assert property (@(posedge clk) disable iff (!rst_n) queue_head_valid == (shadow_count_q != '0));

  // Issue in dispatch order and never past a WAIT at the head
  a_issue_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_eng_cmd_valid |-> !shadow_head.is_wait && cmd_eng_cmd.index == shadow_head.index);

  // Present the head WAIT's own semaphore and count, and pass it only when the
  // semaphore holds the count. The count comes from the command processor's
  // semaphore block, which sits beside the queues.
  a_wait_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_sem_wait_valid |->
      shadow_head.is_wait && queue_sem_wait_id == shadow_head.wait_sem &&
      queue_sem_wait_count == shadow_head.wait_count);
  a_wait_needs_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_pass |-> sem_count[queue_sem_wait_id] >= queue_sem_wait_count);

  // Retire the oldest issued descriptor, with its own semaphore increment
  a_retire_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_cmd_done_valid |-> issued_count_q != '0 && eng_cmd_done.index == issued_oldest.index);
  a_retire_signal :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_sem_inc_valid == (retire_ok && issued_oldest.signal_en) &&
      (!queue_sem_inc_valid || queue_sem_inc_id == issued_oldest.signal_sem));
  a_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_job_retired == 2'(retire_ok) + 2'(wait_pass));

endmodule

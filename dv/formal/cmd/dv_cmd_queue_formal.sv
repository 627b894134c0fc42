// Queue order proof harness

module dv_cmd_queue_formal
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter int unsigned QUEUE_SLOT = 1,
    parameter int unsigned INFLIGHT_LIMIT = INFLIGHT,
    parameter int unsigned RANGE_W = 2,
    parameter int unsigned SEM_USED_W = 1,
    parameter int unsigned COUNT_USED_W = 2,
    parameter bit CHECK_ORDER = 1'b0,
    localparam int unsigned SEQ_W = $clog2(QUEUE_DEPTH + INFLIGHT_LIMIT) + 1,
    localparam int unsigned HALF_W = DESC_W / 2
) (
    input logic clk,
    input logic rst_n,

    // Dispatch
    input logic                    disp_valid,
    input logic                    disp_is_wait,
    input logic [  SEM_USED_W-1:0] disp_wait_sem,
    input logic [COUNT_USED_W-1:0] disp_wait_count,
    input logic                    disp_signal_en,
    input logic [  SEM_USED_W-1:0] disp_signal_sem,
    input logic                    disp_spm_rd_en,
    input logic [     RANGE_W-1:0] disp_spm_rd_lo,
    input logic [     RANGE_W-1:0] disp_spm_rd_hi,
    input logic                    disp_spm_wr_en,
    input logic [     RANGE_W-1:0] disp_spm_wr_lo,
    input logic [     RANGE_W-1:0] disp_spm_wr_hi,

    // Job control and engine
    input logic abort,
    input logic eng_ready,
    input logic eng_done_valid,
    input logic eng_done_error,
    input logic eng_flush,

    // Other queues at the semaphores
    input logic                                sem_clear,
    input logic [QUEUES-1:0]                   other_inc_valid,
    input logic [QUEUES-1:0][  SEM_USED_W-1:0] other_inc_id,
    input logic [QUEUES-1:0]                   other_wait_valid,
    input logic [QUEUES-1:0][  SEM_USED_W-1:0] other_wait_id,
    input logic [QUEUES-1:0][COUNT_USED_W-1:0] other_wait_count,

    // Entry whose fields are followed
    input logic [SEQ_W-1:0] watch_seq
);

  // Queue ports
  logic queue_disp_ready;
  dv_desc_t disp_desc;
  dv_cmd_qmeta_t disp_meta;
  logic queue_job_empty;
  logic cmd_eng_cmd_valid;
  dv_eng_cmd_t cmd_eng_cmd;
  dv_eng_done_t eng_done;
  logic eng_idle;
  logic queue_sem_wait_valid;
  logic [SEM_ID_W-1:0] queue_sem_wait_id;
  logic [SEM_COUNT_W-1:0] queue_sem_wait_count;
  logic queue_sem_inc_valid;
  logic [SEM_ID_W-1:0] queue_sem_inc_id;
  logic [1:0] queue_job_retired;
  logic queue_job_error_valid;
  dv_eng_done_t queue_job_error;
  dv_flags_t queue_job_flags;

  // Semaphore ports
  logic [QUEUES-1:0] sem_inc_valid;
  logic [QUEUES-1:0][SEM_ID_W-1:0] sem_inc_id;
  logic [QUEUES-1:0] sem_wait_valid;
  logic [QUEUES-1:0][SEM_ID_W-1:0] sem_wait_id;
  logic [QUEUES-1:0][SEM_COUNT_W-1:0] sem_wait_count;
  logic [QUEUES-1:0] sem_wait_grant;
  logic sem_overflow;
  logic [SEMS-1:0][SEM_COUNT_W-1:0] sem_count;

  // Reference state
  logic started_q;
  logic [SEQ_W-1:0] seq_in_q;
  logic [SEQ_W-1:0] seq_out_q;
  logic [SEQ_W-1:0] issue_q;
  logic [SEQ_W-1:0] done_q;
  logic [SEQ_W-1:0] watch_q;
  logic watch_held_q;
  logic watch_issued_q;
  logic [SEQ_W-1:0] watch_issue_q;
  logic watch_is_wait_q;
  logic [SEM_ID_W-1:0] watch_wait_sem_q;
  logic [SEM_COUNT_W-1:0] watch_wait_count_q;
  logic watch_signal_en_q;
  logic [SEM_ID_W-1:0] watch_signal_sem_q;
  logic [SEM_ID_W-1:0] disp_wait_id;
  logic [SEM_COUNT_W-1:0] disp_wait_full;
  logic [SEM_ID_W-1:0] disp_signal_id;
  logic abort_q;
  logic quiet_q;

  logic disp_fire;
  logic issue_fire;
  logic wait_pass;
  logic done_fire;
  logic [SEQ_W-1:0] queued;
  logic [SEQ_W-1:0] in_flight;
  logic watch_at_head;
  logic watch_take;
  logic watch_retiring;

  assign disp_fire = disp_valid && queue_disp_ready;
  assign issue_fire = cmd_eng_cmd_valid && eng_ready;
  assign wait_pass = queue_sem_wait_valid && sem_wait_grant[QUEUE_SLOT];
  assign done_fire = eng_done_valid;
  assign queued = seq_in_q - seq_out_q;
  assign in_flight = issue_q - done_q;
  assign eng_idle = (in_flight == '0);
  assign watch_at_head = watch_held_q && !watch_issued_q && (seq_out_q == watch_q);
  assign watch_retiring = watch_held_q && watch_issued_q && done_fire && (done_q == watch_issue_q);

  // Use the low semaphores and small counts only, to keep the proof small
  assign disp_wait_id = SEM_ID_W'(disp_wait_sem);
  assign disp_wait_full = SEM_COUNT_W'(disp_wait_count);
  assign disp_signal_id = SEM_ID_W'(disp_signal_sem);

  // Mark the watched entry as it is dispatched; its index and both descriptor
  // halves carry the mark, every other entry carries zero. Watching any one
  // entry at a time keeps the proof to the invariants of that entry.
  assign watch_take = !watch_held_q && disp_fire && (seq_in_q == watch_seq);

  always_comb begin
    disp_meta = '0;
    disp_meta.index = DESC_INDEX_W'(watch_take);
    disp_meta.is_wait = disp_is_wait;
    disp_meta.wait_sem = disp_wait_id;
    disp_meta.wait_count = disp_wait_full;
    disp_meta.signal_en = disp_signal_en;
    disp_meta.signal_sem = disp_signal_id;
    disp_meta.footprint.spm_rd_en = disp_spm_rd_en;
    disp_meta.footprint.spm_rd_lo = SPM_ADDR_W'(disp_spm_rd_lo);
    disp_meta.footprint.spm_rd_hi = SPM_ADDR_W'(disp_spm_rd_hi);
    disp_meta.footprint.spm_wr_en = disp_spm_wr_en;
    disp_meta.footprint.spm_wr_lo = SPM_ADDR_W'(disp_spm_wr_lo);
    disp_meta.footprint.spm_wr_hi = SPM_ADDR_W'(disp_spm_wr_hi);
    disp_desc = {HALF_W'(watch_take), HALF_W'(watch_take)};
  end

  // Engine finishes in issue order; the queue takes no field of a done but its error
  always_comb begin
    eng_done = '0;
    eng_done.error = eng_done_error;
  end

  dv_cmd_queue u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .disp_queue_valid(disp_valid),
      .queue_disp_ready(queue_disp_ready),
      .disp_queue_desc(disp_desc),
      .disp_queue_meta(disp_meta),
      .job_queue_seed(32'd0),
      .job_queue_abort(abort),
      .queue_job_empty(queue_job_empty),
      .cmd_eng_cmd_valid(cmd_eng_cmd_valid),
      .eng_cmd_cmd_ready(eng_ready),
      .cmd_eng_cmd(cmd_eng_cmd),
      .eng_cmd_done_valid(eng_done_valid),
      .eng_cmd_done(eng_done),
      .eng_cmd_idle(eng_idle),
      .queue_sem_wait_valid(queue_sem_wait_valid),
      .queue_sem_wait_id(queue_sem_wait_id),
      .queue_sem_wait_count(queue_sem_wait_count),
      .sem_queue_wait_grant(sem_wait_grant[QUEUE_SLOT]),
      .queue_sem_inc_valid(queue_sem_inc_valid),
      .queue_sem_inc_id(queue_sem_inc_id),
      .queue_job_retired(queue_job_retired),
      .queue_job_error_valid(queue_job_error_valid),
      .queue_job_error(queue_job_error),
      .queue_job_flags(queue_job_flags)
  );

  // Put the queue in its slot among the other two
  always_comb begin
    sem_inc_valid  = other_inc_valid;
    sem_wait_valid = other_wait_valid;
    for (int q = 0; q < QUEUES; q++) begin
      sem_inc_id[q] = SEM_ID_W'(other_inc_id[q]);
      sem_wait_id[q] = SEM_ID_W'(other_wait_id[q]);
      sem_wait_count[q] = SEM_COUNT_W'(other_wait_count[q]);
    end
    sem_inc_valid[QUEUE_SLOT] = queue_sem_inc_valid;
    sem_inc_id[QUEUE_SLOT] = queue_sem_inc_id;
    sem_wait_valid[QUEUE_SLOT] = queue_sem_wait_valid;
    sem_wait_id[QUEUE_SLOT] = queue_sem_wait_id;
    sem_wait_count[QUEUE_SLOT] = queue_sem_wait_count;
  end

  dv_cmd_sem u_sem (
      .clk(clk),
      .rst_n(rst_n),
      .job_sem_clear(sem_clear),
      .queue_sem_inc_valid(sem_inc_valid),
      .queue_sem_inc_id(sem_inc_id),
      .queue_sem_wait_valid(sem_wait_valid),
      .queue_sem_wait_id(sem_wait_id),
      .queue_sem_wait_count(sem_wait_count),
      .sem_queue_wait_grant(sem_wait_grant),
      .sem_job_overflow(sem_overflow),
      .sem_count(sem_count)
  );

  // Start in reset
  initial started_q = 1'b0;
  always_ff @(posedge clk) started_q <= 1'b1;

  // Hold the abort until the queue and engine are quiet, dispatch nothing
  // during it, and let the engine report a done only with work in flight
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (abort_q && !quiet_q) assume (abort);
    if (abort) assume (!disp_valid);
    if (abort || (in_flight == '0)) assume (!eng_done_valid);
    if (!abort) assume (!eng_flush);
  end

  // Count dispatches, departures from the head and dones; an abort drops
  // everything queued and, once the engine flushes, everything in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_in_q <= '0;
      seq_out_q <= '0;
      issue_q <= '0;
      done_q <= '0;
      abort_q <= 1'b0;
      quiet_q <= 1'b0;
    end else begin
      abort_q <= abort;
      quiet_q <= queue_job_empty && eng_idle;
      if (disp_fire) begin
        seq_in_q <= seq_in_q + 1'b1;
      end
      if (abort) begin
        seq_out_q <= seq_in_q;
      end else if (issue_fire || wait_pass) begin
        seq_out_q <= seq_out_q + 1'b1;
      end
      if (issue_fire) begin
        issue_q <= issue_q + 1'b1;
      end
      if (eng_flush) begin
        done_q <= issue_q;
      end else if (done_fire) begin
        done_q <= done_q + 1'b1;
      end
    end
  end

  // Record the fields of the watched entry as it is dispatched; it is
  // forgotten once it leaves, or when an abort drops it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q <= '0;
      watch_held_q <= 1'b0;
      watch_issued_q <= 1'b0;
      watch_issue_q <= '0;
      watch_is_wait_q <= 1'b0;
      watch_wait_sem_q <= '0;
      watch_wait_count_q <= '0;
      watch_signal_en_q <= 1'b0;
      watch_signal_sem_q <= '0;
    end else begin
      if (watch_take) begin
        watch_q <= watch_seq;
        watch_held_q <= 1'b1;
        watch_issued_q <= 1'b0;
        watch_is_wait_q <= disp_is_wait;
        watch_wait_sem_q <= disp_wait_id;
        watch_wait_count_q <= disp_wait_full;
        watch_signal_en_q <= disp_signal_en;
        watch_signal_sem_q <= disp_signal_id;
      end else if (abort || (watch_at_head && wait_pass) || watch_retiring) begin
        watch_held_q <= 1'b0;
      end else if (watch_at_head && issue_fire) begin
        watch_issued_q <= 1'b1;
        watch_issue_q  <= issue_q;
      end
    end
  end

  // Safety of the head and the WAIT, proved without a bound
  always_comb begin
    if (rst_n && started_q && !CHECK_ORDER) begin
      // Accept a dispatch exactly when the queue has room; an abort drops
      // the queue one entry a cycle, so the count is compared outside it
      a_room : assert (abort || (queue_disp_ready == (queued != SEQ_W'(QUEUE_DEPTH))));
      a_bounded : assert (queued <= SEQ_W'(QUEUE_DEPTH));

      // Let one entry leave the head per cycle, and none while aborting
      a_one_departure : assert (!(cmd_eng_cmd_valid && queue_sem_wait_valid));
      a_abort_quiet :
      assert (!abort || (!cmd_eng_cmd_valid && !queue_sem_wait_valid && !queue_sem_inc_valid &&
          (queue_job_retired == '0)));

      // Pass a WAIT only when its semaphore holds the count
      a_wait_count : assert (!wait_pass || (sem_count[queue_sem_wait_id] >= queue_sem_wait_count));
      a_no_stray_signal : assert (!queue_sem_inc_valid || done_fire);
    end
  end

  // Order of issue and retirement, proved to the depth of the bounded task
  always_comb begin
    if (rst_n && started_q && CHECK_ORDER) begin
      // Keep at most the in-flight limit with the engine
      a_flight_limit : assert (!issue_fire || (in_flight < SEQ_W'(INFLIGHT_LIMIT)));
      a_flight_bounded : assert (in_flight <= SEQ_W'(INFLIGHT_LIMIT));

      // Issue the watched entry exactly when every earlier one has left, with
      // both halves of its own descriptor
      a_issue_order :
      assert (!cmd_eng_cmd_valid || (cmd_eng_cmd.index == DESC_INDEX_W'(watch_at_head)));
      a_issue_desc :
      assert (!cmd_eng_cmd_valid ||
          (cmd_eng_cmd.desc == {HALF_W'(watch_at_head), HALF_W'(watch_at_head)}));

      // Present the watched WAIT only at the head, with its own semaphore and
      // count, and never issue it to the engine
      a_wait_is_head :
      assert (!(watch_at_head && queue_sem_wait_valid) || (watch_is_wait_q &&
          (queue_sem_wait_id == watch_wait_sem_q) && (queue_sem_wait_count == watch_wait_count_q)));
      a_no_issue_of_wait : assert (!(watch_at_head && cmd_eng_cmd_valid) || !watch_is_wait_q);

      // Retire in issue order: count, error and semaphore increment of the oldest
      a_retired : assert (queue_job_retired == (2'(done_fire && !eng_done_error) + 2'(wait_pass)));
      a_error : assert (queue_job_error_valid == (done_fire && eng_done_error));
      a_signal :
      assert (!watch_retiring || ((queue_sem_inc_valid == (watch_signal_en_q && !eng_done_error)) &&
          (!queue_sem_inc_valid || (queue_sem_inc_id == watch_signal_sem_q))));

      // Report empty exactly when nothing is queued or in flight
      a_empty : assert (abort || (queue_job_empty == ((queued == '0) && (in_flight == '0))));
    end
  end

endmodule

// Job sequencer, abort and completion records

module dv_cmd_job
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Registers
    input  logic                          regs_job_enable,
    input  logic        [RING_SPAN_W-1:6] regs_job_ring_base,
    input  logic        [RING_LOG2_W-1:0] regs_job_ring_log2,
    input  logic        [           31:0] regs_job_watchdog,
    output logic                          job_regs_stopped,
    output logic                          job_regs_active,
    output logic                          job_regs_halt,
    output logic                          job_regs_head_valid,
    output logic        [ RING_IDX_W-1:0] job_regs_head,
    output dv_cmd_irq_t                   job_regs_irq_set,
    output logic                          job_regs_err_valid,
    output dv_cmd_err_t                   job_regs_err,
    output logic        [           31:0] job_regs_err_job,
    output logic                          job_regs_job_ok,
    output logic                          job_regs_job_aborted,
    output logic        [   RETIRE_W-1:0] job_regs_retired,
    output logic                          job_regs_cycles_valid,
    output logic        [           63:0] job_regs_cycles,

    // Fetch and decode
    output logic                                   job_fetch_flush,
    input  logic                                   fetch_job_idle,
    input  logic        [AXI_ADDR_W-1:RING_SPAN_W] fetch_job_base_hi,
    input  logic        [AXI_ADDR_W-1:RING_SPAN_W] fetch_job_base_hi_inc,
    input  logic                                   dec_job_valid,
    output logic                                   job_dec_ready,
    input  dv_cmd_dec_t                            dec_job_entry,
    input  logic                                   dec_job_busy,

    // Queues
    output logic          [QUEUES-1:0]      job_queue_valid,
    input  logic          [QUEUES-1:0]      queue_job_ready,
    output dv_desc_t                        job_queue_desc,
    output dv_cmd_qmeta_t                   job_queue_meta,
    output logic          [      31:0]      job_queue_seed,
    output logic                            job_queue_abort,
    input  logic          [QUEUES-1:0]      queue_job_empty,
    input  logic          [QUEUES-1:0][1:0] queue_job_retired,
    input  logic          [QUEUES-1:0]      queue_job_error_valid,
    input  dv_eng_done_t  [QUEUES-1:0]      queue_job_error,
    input  dv_flags_t     [QUEUES-1:0]      queue_job_flags,
    input  logic          [QUEUES-1:0]      eng_job_idle,

    // Semaphores
    output logic job_sem_clear,
    input  logic sem_job_overflow,

    // Completion record writes through the mux
    output dv_axi_ax_t cmd_mux_aw,
    output logic       cmd_mux_aw_valid,
    input  logic       mux_cmd_aw_ready,
    output dv_axi_w_t  cmd_mux_w,
    output logic       cmd_mux_w_valid,
    input  logic       mux_cmd_w_ready,
    // Only the record uses the write ID, so the B ID is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_axi_b_t  mux_cmd_b,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       mux_cmd_b_valid,
    output logic       cmd_mux_b_ready
);

  typedef enum logic [2:0] {
    SEQ_STOPPED  = 3'd0,
    SEQ_STOPPING = 3'd1,
    SEQ_IDLE     = 3'd2,
    SEQ_RUN      = 3'd3,
    SEQ_FENCE    = 3'd4,
    SEQ_ABORT    = 3'd5,
    SEQ_RECORD   = 3'd6,
    SEQ_DISCARD  = 3'd7
  } dv_cmd_seq_e;

  dv_cmd_seq_e seq_state_q;
  dv_cmd_seq_e seq_state_next;

  // Job context
  logic [31:0] job_id_q;
  logic [RING_IDX_W-1:0] job_length_q;
  logic [RING_IDX_W-1:0] job_start_q;
  logic [AXI_ADDR_W-1:0] job_record_addr_q;
  logic [31:0] job_seed_q;
  logic [DESC_INDEX_W-1:0] job_pos_q;
  logic job_irq_q;
  logic job_halt_after_q;
  dv_flags_t job_flags_q;
  dv_cmd_err_t job_err_q;
  logic job_err_valid_q;
  logic [63:0] job_cycles_q;
  logic [RING_IDX_W-1:0] job_retired_q;
  logic record_aw_pending_q;
  logic record_w_pending_q;

  // Error event one cycle after it arose, taken apart by source
  logic job_live_q;
  logic err_engine_valid_q;
  dv_cmd_err_t err_engine_q;
  logic err_sem_q;
  logic err_watchdog_q;
  dv_cmd_err_t err_sync_q;
  logic err_halt_after_q;

  // Entry at the dispatch point; each view reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  dv_desc_hdr_t entry_hdr;
  dv_desc_job_t entry_job;
  dv_desc_wait_t entry_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_fetch_error;
  logic entry_last;
  logic [RING_IDX_W:0] entry_addr_mid;
  logic [AXI_ADDR_W-1:0] entry_addr;
  logic [RING_IDX_W-1:0] ring_mask;

  // Per-cycle decisions
  logic consume;
  logic dispatch;
  logic start_job;
  logic halt_now;
  logic abort_sync;
  logic abort_async;
  logic abort_start;
  logic go_fence;
  logic halt_after_set;
  dv_cmd_err_t sync_err;
  logic engine_err_valid;
  dv_cmd_err_t engine_err;
  logic abort_first;
  logic abort_first_async;
  dv_cmd_err_t abort_err;
  dv_cmd_err_t halt_err;
  logic [31:0] halt_job_id;
  logic watchdog_hit;
  logic engines_quiet;
  logic record_b;
  logic record_b_error;
  logic record_ok;
  logic discard_done;

  assign ring_mask = RING_IDX_W'((RING_IDX_W + 1)'(1) << regs_job_ring_log2) - 1'b1;
  assign entry_hdr = dv_desc_hdr_t'(dec_job_entry.desc[31:0]);
  assign entry_job = dv_desc_job_t'(dec_job_entry.desc);
  assign entry_wait = dv_desc_wait_t'(dec_job_entry.desc);
  assign entry_fetch_error = dec_job_entry.resp[1];
  assign entry_last = (job_pos_q == DESC_INDEX_W'(job_length_q) - 1'b1);
  assign entry_addr_mid = {1'b0, regs_job_ring_base[RING_SPAN_W-1:6]} +
      {1'b0, dec_job_entry.ring_index};
  assign entry_addr = {
    entry_addr_mid[RING_IDX_W] ? fetch_job_base_hi_inc : fetch_job_base_hi,
    entry_addr_mid[RING_IDX_W-1:0],
    6'd0
  };
  assign engines_quiet = (&eng_job_idle) && (&queue_job_empty);
  assign discard_done = (job_pos_q == DESC_INDEX_W'(job_length_q));
  assign watchdog_hit = (regs_job_watchdog != '0) && (job_cycles_q >= 64'(regs_job_watchdog));

  // Errors raised while the job runs start the abort at once. Their codes are chosen a cycle
  // later from registered copies, to keep the late semaphore overflow off the wide error mux.
  assign abort_async = ((seq_state_q == SEQ_RUN) || (seq_state_q == SEQ_FENCE)) &&
      ((|queue_job_error_valid) || sem_job_overflow || watchdog_hit);

  // Engine errors, DMA first
  always_comb begin
    engine_err_valid = 1'b0;
    engine_err = '0;
    engine_err.status = STATUS_ABORTED;
    for (int q = QUEUES - 1; q >= 0; q--) begin
      if (queue_job_error_valid[q]) begin
        engine_err_valid = 1'b1;
        engine_err.code  = queue_job_error[q].code;
        engine_err.index = queue_job_error[q].index;
        engine_err.addr  = queue_job_error[q].fault_addr;
      end
    end
  end

  // Consume the entry at the dispatch point. The engine errors do not gate this, to keep
  // them off the dispatch path; an entry taken in an aborting cycle is flushed or discarded.
  always_comb begin
    consume = 1'b0;
    dispatch = 1'b0;
    start_job = 1'b0;
    halt_now = 1'b0;
    abort_sync = 1'b0;
    go_fence = 1'b0;
    halt_after_set = 1'b0;
    sync_err = '0;
    sync_err.status = STATUS_ABORTED;
    sync_err.index = job_pos_q;
    halt_err = '0;
    halt_err.status = STATUS_ABORTED;
    halt_job_id = '0;

    case (seq_state_q)
      SEQ_STOPPED, SEQ_STOPPING: begin
        consume = dec_job_valid;
      end

      SEQ_IDLE: begin
        if (regs_job_enable && dec_job_valid) begin
          consume = 1'b1;
          if (entry_fetch_error) begin
            halt_now = 1'b1;
            halt_err.status = STATUS_FETCH_ERROR;
            halt_err.code = dec_job_entry.resp[0] ? ERR_FETCH_DECERR : ERR_FETCH_SLVERR;
            halt_err.addr = entry_addr;
          end else if (dec_job_entry.desc_class != CLASS_JOB) begin
            halt_now = 1'b1;
            halt_err.code = ERR_OPCODE;
          end else if (dec_job_entry.code != ERR_NONE) begin
            halt_now = 1'b1;
            halt_err.code = dec_job_entry.code;
            halt_job_id = entry_job.job_id;
          end else begin
            start_job = 1'b1;
          end
        end
      end

      SEQ_RUN: begin
        if (dec_job_valid) begin
          if (entry_fetch_error) begin
            consume = 1'b1;
            abort_sync = 1'b1;
            halt_after_set = 1'b1;
            sync_err.status = STATUS_FETCH_ERROR;
            sync_err.code = dec_job_entry.resp[0] ? ERR_FETCH_DECERR : ERR_FETCH_SLVERR;
            sync_err.addr = entry_addr;
          end else if (entry_last) begin
            consume = 1'b1;
            if (dec_job_entry.desc_class != CLASS_SIGNAL) begin
              abort_sync = 1'b1;
              halt_after_set = 1'b1;
              sync_err.code = ERR_JOB_NO_SIGNAL;
            end else if (dec_job_entry.code != ERR_NONE) begin
              abort_sync = 1'b1;
              sync_err.code = dec_job_entry.code;
            end else begin
              go_fence = 1'b1;
            end
          end else if ((dec_job_entry.desc_class == CLASS_JOB) ||
                       (dec_job_entry.desc_class == CLASS_SIGNAL)) begin
            consume = 1'b1;
            abort_sync = 1'b1;
            sync_err.code = ERR_PLACEMENT;
          end else if (dec_job_entry.code != ERR_NONE) begin
            consume = 1'b1;
            abort_sync = 1'b1;
            sync_err.code = dec_job_entry.code;
          end else begin
            dispatch = queue_job_ready[dec_job_entry.target];
            consume  = dispatch;
          end
        end
      end

      SEQ_DISCARD: begin
        consume = dec_job_valid && !discard_done;
      end

      default: begin
      end
    endcase
  end

  assign job_dec_ready = consume;
  assign abort_start   = abort_async || abort_sync;

  // Capture every error source of each running cycle; only the cycle that starts an abort
  // is read back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_live_q <= 1'b0;
      err_engine_valid_q <= 1'b0;
      err_sem_q <= 1'b0;
      err_watchdog_q <= 1'b0;
      err_halt_after_q <= 1'b0;
    end else begin
      job_live_q <= (seq_state_q == SEQ_RUN) || (seq_state_q == SEQ_FENCE);
      if ((seq_state_q == SEQ_RUN) || (seq_state_q == SEQ_FENCE)) begin
        err_engine_valid_q <= engine_err_valid;
        err_sem_q <= sem_job_overflow;
        err_watchdog_q <= watchdog_hit;
        err_halt_after_q <= halt_after_set;
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((seq_state_q == SEQ_RUN) || (seq_state_q == SEQ_FENCE)) begin
      err_engine_q <= engine_err;
      err_sync_q   <= sync_err;
    end
  end

  // First abort cycle: an engine error, then a semaphore overflow, then the watchdog, then
  // the descriptor at the dispatch point
  assign abort_first = (seq_state_q == SEQ_ABORT) && job_live_q;
  assign abort_first_async = err_engine_valid_q || err_sem_q || err_watchdog_q;

  always_comb begin
    abort_err = err_sync_q;
    if (err_engine_valid_q) begin
      abort_err = err_engine_q;
    end else if (err_sem_q) begin
      abort_err = '0;
      abort_err.status = STATUS_ABORTED;
      abort_err.code = ERR_SEM_OVERFLOW;
    end else if (err_watchdog_q) begin
      abort_err = '0;
      abort_err.status = STATUS_ABORTED;
      abort_err.code = ERR_WATCHDOG;
    end
  end

  // Dispatch to the named queue
  always_comb begin
    job_queue_valid = '0;
    job_queue_valid[dec_job_entry.target] = dispatch;
    job_queue_desc = dec_job_entry.desc;
    job_queue_meta.index = job_pos_q;
    job_queue_meta.is_wait = (dec_job_entry.desc_class == CLASS_WAIT);
    job_queue_meta.wait_sem = entry_wait.sem;
    job_queue_meta.wait_count = entry_wait.count;
    job_queue_meta.signal_en = entry_hdr.signal_en && (dec_job_entry.desc_class == CLASS_ENGINE);
    job_queue_meta.signal_sem = entry_hdr.signal_sem;
    job_queue_meta.collect_flags = (dec_job_entry.target == QUEUE_VQ) &&
        (dec_job_entry.desc_class == CLASS_ENGINE) && dv_cmd_vq_flag_mode(dec_job_entry.desc);
    job_queue_meta.footprint = dec_job_entry.footprint;
  end

  // VEC keeps its flag mode in word 1 bits [10:9], QUANT and SOFTMAX in bits [9:8]
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic dv_cmd_vq_flag_mode(input dv_desc_t desc);
    dv_desc_vec_t   vec;
    dv_desc_quant_t quant;
    vec   = dv_desc_vec_t'(desc);
    quant = dv_desc_quant_t'(desc);
    if (vec.hdr.opcode == OP_VEC) begin
      return vec.flag_mode != FLAGS_IGNORE;
    end
    return quant.flag_mode != FLAGS_IGNORE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign job_queue_seed = job_seed_q;
  assign job_queue_abort = (seq_state_q == SEQ_ABORT);
  assign job_sem_clear = start_job || ((seq_state_q == SEQ_ABORT) && engines_quiet);

  // Record handshake
  assign record_b = (seq_state_q == SEQ_RECORD) && mux_cmd_b_valid && !record_aw_pending_q &&
      !record_w_pending_q;
  assign record_b_error = mux_cmd_b.resp[1];
  assign record_ok = !job_err_valid_q;
  assign cmd_mux_b_ready = (seq_state_q == SEQ_RECORD) && !record_aw_pending_q &&
      !record_w_pending_q;

  // Next state
  always_comb begin
    seq_state_next = seq_state_q;
    case (seq_state_q)
      SEQ_STOPPED: begin
        if (regs_job_enable) seq_state_next = SEQ_IDLE;
      end
      SEQ_STOPPING: begin
        if (fetch_job_idle && !dec_job_busy && engines_quiet) seq_state_next = SEQ_STOPPED;
      end
      SEQ_IDLE: begin
        if (!regs_job_enable) seq_state_next = SEQ_STOPPING;
        else if (halt_now) seq_state_next = SEQ_STOPPING;
        else if (start_job) seq_state_next = SEQ_RUN;
      end
      SEQ_RUN: begin
        if (abort_start) seq_state_next = SEQ_ABORT;
        else if (go_fence) seq_state_next = SEQ_FENCE;
      end
      SEQ_FENCE: begin
        if (abort_async) seq_state_next = SEQ_ABORT;
        else if (engines_quiet) seq_state_next = SEQ_RECORD;
      end
      SEQ_ABORT: begin
        if (engines_quiet) seq_state_next = SEQ_RECORD;
      end
      SEQ_RECORD: begin
        if (record_b) begin
          if (job_halt_after_q) seq_state_next = SEQ_STOPPING;
          else if (discard_done) seq_state_next = SEQ_IDLE;
          else seq_state_next = SEQ_DISCARD;
        end
      end
      SEQ_DISCARD: begin
        if (discard_done) seq_state_next = SEQ_IDLE;
      end
      default: seq_state_next = SEQ_STOPPED;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q <= SEQ_STOPPED;
    end else begin
      seq_state_q <= seq_state_next;
    end
  end

  // Job context
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_id_q <= '0;
      job_length_q <= '0;
      job_start_q <= '0;
      job_record_addr_q <= '0;
      job_seed_q <= '0;
      job_pos_q <= '0;
      job_irq_q <= 1'b0;
      job_halt_after_q <= 1'b0;
      job_flags_q <= '0;
      job_err_q <= '0;
      job_err_valid_q <= 1'b0;
      job_cycles_q <= '0;
      job_retired_q <= '0;
    end else begin
      if (start_job) begin
        job_id_q <= entry_job.job_id;
        job_length_q <= entry_job.length[RING_IDX_W-1:0];
        job_start_q <= dec_job_entry.ring_index;
        job_record_addr_q <= entry_job.record_addr;
        job_seed_q <= entry_job.seed;
        job_irq_q <= 1'b0;
        job_halt_after_q <= 1'b0;
        job_err_valid_q <= 1'b0;
        job_err_q <= '0;
      end
      if (start_job) begin
        job_pos_q <= DESC_INDEX_W'(1);
      end else if (consume && ((seq_state_q == SEQ_RUN) || (seq_state_q == SEQ_DISCARD))) begin
        job_pos_q <= job_pos_q + 1'b1;
      end
      if (go_fence) begin
        job_irq_q <= entry_hdr.irq;
      end
      if (abort_first && err_halt_after_q && !abort_first_async) begin
        job_halt_after_q <= 1'b1;
      end
      if (start_job) begin
        job_flags_q <= '0;
      end else begin
        job_flags_q <= job_flags_q | queue_job_flags[0] | queue_job_flags[1] | queue_job_flags[2];
      end
      if (abort_first) begin
        job_err_valid_q <= 1'b1;
        job_err_q <= abort_err;
      end
      if (start_job) begin
        job_retired_q <= RING_IDX_W'(1);
      end else if (queue_job_retired != '0) begin
        job_retired_q <= job_retired_q + RING_IDX_W'(queue_job_retired[0]) +
            RING_IDX_W'(queue_job_retired[1]) + RING_IDX_W'(queue_job_retired[2]);
      end
      if (start_job) begin
        job_cycles_q <= 64'd1;
      end else if (seq_state_q inside {SEQ_RUN, SEQ_FENCE, SEQ_ABORT, SEQ_RECORD}) begin
        job_cycles_q <= job_cycles_q + 1'b1;
      end
    end
  end

  // Completion record, one 64-byte beat on write ID 32
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_aw_pending_q <= 1'b0;
      record_w_pending_q  <= 1'b0;
    end else begin
      if ((seq_state_q != SEQ_RECORD) && (seq_state_next == SEQ_RECORD)) begin
        record_aw_pending_q <= 1'b1;
        record_w_pending_q  <= 1'b1;
      end else begin
        if (mux_cmd_aw_ready) record_aw_pending_q <= 1'b0;
        if (mux_cmd_w_ready) record_w_pending_q <= 1'b0;
      end
    end
  end

  assign cmd_mux_aw_valid = record_aw_pending_q;
  assign cmd_mux_aw.id = ID_CMD_WR;
  assign cmd_mux_aw.addr = job_record_addr_q;
  assign cmd_mux_aw.len = '0;
  assign cmd_mux_aw.size = 3'd6;
  assign cmd_mux_aw.burst = 2'b01;

  assign cmd_mux_w_valid = record_w_pending_q;
  assign cmd_mux_w.strb = '1;
  assign cmd_mux_w.last = 1'b1;
  always_comb begin
    cmd_mux_w.data = '0;
    cmd_mux_w.data[31:0] = job_id_q;
    if (!record_ok) begin
      cmd_mux_w.data[39:32]  = job_err_q.status;
      cmd_mux_w.data[47:40]  = job_err_q.code;
      cmd_mux_w.data[79:64]  = job_err_q.index;
      cmd_mux_w.data[159:96] = job_err_q.addr;
    end
    cmd_mux_w.data[163:160] = job_flags_q;
  end

  // Register events
  assign job_regs_stopped = (seq_state_q == SEQ_STOPPED);
  assign job_regs_active = !(seq_state_q inside {SEQ_STOPPED, SEQ_STOPPING, SEQ_IDLE});
  assign job_regs_halt = halt_now || (record_b && job_halt_after_q);
  assign job_regs_head_valid = (((seq_state_q == SEQ_RECORD) && record_b && !job_halt_after_q) ||
                                (seq_state_q == SEQ_DISCARD)) && discard_done;
  assign job_regs_head = (job_start_q + job_length_q) & ring_mask;

  assign job_regs_irq_set.job_done = record_b && record_ok && job_irq_q;
  assign job_regs_irq_set.job_error = record_b && !record_ok;
  assign job_regs_irq_set.ring_halt = job_regs_halt;
  assign job_regs_irq_set.record_error = record_b && record_b_error;

  // Error log: the abort in its first cycle, a halt without record, or a failed record write
  always_comb begin
    job_regs_err_valid = 1'b0;
    job_regs_err = '0;
    job_regs_err_job = job_id_q;
    if (halt_now) begin
      job_regs_err_valid = 1'b1;
      job_regs_err = halt_err;
      job_regs_err_job = halt_job_id;
    end else if (abort_first) begin
      job_regs_err_valid = 1'b1;
      job_regs_err = abort_err;
    end else if (record_b && record_b_error) begin
      job_regs_err_valid  = 1'b1;
      job_regs_err.status = job_err_q.status;
      job_regs_err.code   = mux_cmd_b.resp[0] ? ERR_RECORD_DECERR : ERR_RECORD_SLVERR;
      job_regs_err.addr   = job_record_addr_q;
    end
  end

  assign job_regs_job_ok = record_b && record_ok;
  assign job_regs_job_aborted = record_b && !record_ok;
  // Count a job's descriptors only once its status 0 record is written, so
  // that an aborted job adds nothing whatever its engines had finished
  assign job_regs_retired = (record_b && record_ok) ? RETIRE_W'(job_retired_q + 1'b1) : '0;
  assign job_regs_cycles_valid = record_b;
  assign job_regs_cycles = job_cycles_q;

  assign job_fetch_flush = (seq_state_q == SEQ_STOPPING) || (seq_state_q == SEQ_STOPPED);

endmodule

// Command processor

module dv_cmd
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter bit          TRAINING   = 1'b0,
    // The parameters give reduced builds their own sizes over the package defaults
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BANKS      = dv_pkg::BANKS,
    parameter int unsigned BANK_WORDS = dv_pkg::BANK_WORDS
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // Register block
    input  logic                          regs_cmd_enable,
    input  logic        [ AXI_ADDR_W-1:6] regs_cmd_ring_base,
    input  logic        [RING_LOG2_W-1:0] regs_cmd_ring_log2,
    input  logic        [ RING_IDX_W-1:0] regs_cmd_tail,
    input  logic        [ RING_IDX_W-1:0] regs_cmd_ring_mask,
    input  logic        [   RING_IDX_W:0] regs_cmd_ring_entries,
    input  logic        [ RING_IDX_W-1:0] regs_cmd_head_masked,
    input  logic        [           31:0] regs_cmd_watchdog,
    output logic                          cmd_regs_stopped,
    output logic                          cmd_regs_job_active,
    output logic                          cmd_regs_halt,
    output logic                          cmd_regs_head_valid,
    output logic        [ RING_IDX_W-1:0] cmd_regs_head,
    output dv_cmd_irq_t                   cmd_regs_irq_set,
    output logic                          cmd_regs_err_valid,
    output dv_cmd_err_t                   cmd_regs_err,
    output logic        [           31:0] cmd_regs_err_job,
    output logic                          cmd_regs_job_ok,
    output logic                          cmd_regs_job_aborted,
    output logic        [   RETIRE_W-1:0] cmd_regs_retired,
    output logic                          cmd_regs_cycles_valid,
    output logic        [           63:0] cmd_regs_cycles,

    // AXI master port through the mux
    output dv_axi_ax_t cmd_mux_ar,
    output logic       cmd_mux_ar_valid,
    input  logic       mux_cmd_ar_ready,
    input  dv_axi_r_t  mux_cmd_r,
    input  logic       mux_cmd_r_valid,
    output logic       cmd_mux_r_ready,
    output dv_axi_ax_t cmd_mux_aw,
    output logic       cmd_mux_aw_valid,
    input  logic       mux_cmd_aw_ready,
    output dv_axi_w_t  cmd_mux_w,
    output logic       cmd_mux_w_valid,
    input  logic       mux_cmd_w_ready,
    input  dv_axi_b_t  mux_cmd_b,
    input  logic       mux_cmd_b_valid,
    output logic       cmd_mux_b_ready,

    // DMA engine
    output logic         cmd_dma_cmd_valid,
    input  logic         dma_cmd_cmd_ready,
    output dv_eng_cmd_t  cmd_dma_cmd,
    input  logic         dma_cmd_done_valid,
    input  dv_eng_done_t dma_cmd_done,
    output logic         cmd_dma_abort,
    input  logic         dma_cmd_idle,

    // Array engine
    output logic         cmd_array_cmd_valid,
    input  logic         array_cmd_cmd_ready,
    output dv_eng_cmd_t  cmd_array_cmd,
    input  logic         array_cmd_done_valid,
    input  dv_eng_done_t array_cmd_done,
    output logic         cmd_array_abort,
    input  logic         array_cmd_idle,

    // Vector unit and quantizer
    output logic         cmd_vq_cmd_valid,
    input  logic         vq_cmd_cmd_ready,
    output dv_eng_cmd_t  cmd_vq_cmd,
    input  logic         vq_cmd_done_valid,
    input  dv_eng_done_t vq_cmd_done,
    output logic         cmd_vq_abort,
    input  logic         vq_cmd_idle
);

  // Fetch to decode
  logic fetch_dec_valid;
  logic dec_fetch_ready;
  dv_desc_t fetch_dec_desc;
  logic [RING_IDX_W-1:0] fetch_dec_index;
  logic [1:0] fetch_dec_resp;
  logic fetch_job_idle;
  logic job_fetch_flush;
  logic [AXI_ADDR_W-1:RING_SPAN_W] fetch_job_base_hi;
  logic [AXI_ADDR_W-1:RING_SPAN_W] fetch_job_base_hi_inc;

  // Decode to sequencer
  logic dec_job_valid;
  logic job_dec_ready;
  dv_cmd_dec_t dec_job_entry;
  logic dec_job_busy;

  // Sequencer to queues
  logic [QUEUES-1:0] job_queue_valid;
  logic [QUEUES-1:0] queue_job_ready;
  dv_desc_t job_queue_desc;
  dv_cmd_qmeta_t job_queue_meta;
  logic [31:0] job_queue_seed;
  logic job_queue_abort;
  logic [QUEUES-1:0] queue_job_empty;
  logic [QUEUES-1:0][1:0] queue_job_retired;
  logic [QUEUES-1:0] queue_job_error_valid;
  dv_eng_done_t [QUEUES-1:0] queue_job_error;
  dv_flags_t [QUEUES-1:0] queue_job_flags;
  logic [QUEUES-1:0] eng_job_idle;

  // Queues to semaphores
  logic job_sem_clear;
  logic sem_job_overflow;
  logic [QUEUES-1:0] queue_sem_inc_valid;
  logic [QUEUES-1:0][SEM_ID_W-1:0] queue_sem_inc_id;
  logic [QUEUES-1:0] queue_sem_wait_valid;
  logic [QUEUES-1:0][SEM_ID_W-1:0] queue_sem_wait_id;
  logic [QUEUES-1:0][SEM_COUNT_W-1:0] queue_sem_wait_count;
  logic [QUEUES-1:0] sem_queue_wait_grant;
  // The counts are read only by the checkers and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEMS-1:0][SEM_COUNT_W-1:0] sem_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Engine channels by queue
  logic [QUEUES-1:0] cmd_eng_cmd_valid;
  logic [QUEUES-1:0] eng_cmd_cmd_ready;
  dv_eng_cmd_t [QUEUES-1:0] cmd_eng_cmd;
  logic [QUEUES-1:0] eng_cmd_done_valid;
  dv_eng_done_t [QUEUES-1:0] eng_cmd_done;

  assign cmd_dma_cmd_valid = cmd_eng_cmd_valid[QUEUE_DMA];
  assign cmd_dma_cmd = cmd_eng_cmd[QUEUE_DMA];
  assign cmd_array_cmd_valid = cmd_eng_cmd_valid[QUEUE_ARRAY];
  assign cmd_array_cmd = cmd_eng_cmd[QUEUE_ARRAY];
  assign cmd_vq_cmd_valid = cmd_eng_cmd_valid[QUEUE_VQ];
  assign cmd_vq_cmd = cmd_eng_cmd[QUEUE_VQ];
  assign eng_cmd_cmd_ready = {vq_cmd_cmd_ready, array_cmd_cmd_ready, dma_cmd_cmd_ready};
  assign eng_cmd_done_valid = {vq_cmd_done_valid, array_cmd_done_valid, dma_cmd_done_valid};
  assign eng_cmd_done = {vq_cmd_done, array_cmd_done, dma_cmd_done};
  assign eng_job_idle = {vq_cmd_idle, array_cmd_idle, dma_cmd_idle};
  assign cmd_dma_abort = job_queue_abort;
  assign cmd_array_abort = job_queue_abort;
  assign cmd_vq_abort = job_queue_abort;

  // Ring fetch
  dv_cmd_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .regs_fetch_ring_base(regs_cmd_ring_base),
      .regs_fetch_ring_mask(regs_cmd_ring_mask),
      .regs_fetch_ring_entries(regs_cmd_ring_entries),
      .regs_fetch_tail(regs_cmd_tail),
      .regs_fetch_head_masked(regs_cmd_head_masked),
      .job_fetch_flush(job_fetch_flush),
      .fetch_job_idle(fetch_job_idle),
      .fetch_job_base_hi(fetch_job_base_hi),
      .fetch_job_base_hi_inc(fetch_job_base_hi_inc),
      .cmd_mux_ar(cmd_mux_ar),
      .cmd_mux_ar_valid(cmd_mux_ar_valid),
      .mux_cmd_ar_ready(mux_cmd_ar_ready),
      .mux_cmd_r(mux_cmd_r),
      .mux_cmd_r_valid(mux_cmd_r_valid),
      .cmd_mux_r_ready(cmd_mux_r_ready),
      .fetch_dec_valid(fetch_dec_valid),
      .dec_fetch_ready(dec_fetch_ready),
      .fetch_dec_desc(fetch_dec_desc),
      .fetch_dec_index(fetch_dec_index),
      .fetch_dec_resp(fetch_dec_resp)
  );

  // Decode and checks
  dv_cmd_decode #(
      .TRAINING(TRAINING),
      .BANKS(BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .regs_dec_ring_log2(regs_cmd_ring_log2),
      .fetch_dec_valid(fetch_dec_valid),
      .dec_fetch_ready(dec_fetch_ready),
      .fetch_dec_desc(fetch_dec_desc),
      .fetch_dec_index(fetch_dec_index),
      .fetch_dec_resp(fetch_dec_resp),
      .dec_job_valid(dec_job_valid),
      .job_dec_ready(job_dec_ready),
      .dec_job_entry(dec_job_entry),
      .dec_job_busy(dec_job_busy)
  );

  // Job sequencer
  dv_cmd_job u_job (
      .clk(clk),
      .rst_n(rst_n),
      .regs_job_enable(regs_cmd_enable),
      .regs_job_ring_base(regs_cmd_ring_base[RING_SPAN_W-1:6]),
      .regs_job_ring_log2(regs_cmd_ring_log2),
      .regs_job_watchdog(regs_cmd_watchdog),
      .job_regs_stopped(cmd_regs_stopped),
      .job_regs_active(cmd_regs_job_active),
      .job_regs_halt(cmd_regs_halt),
      .job_regs_head_valid(cmd_regs_head_valid),
      .job_regs_head(cmd_regs_head),
      .job_regs_irq_set(cmd_regs_irq_set),
      .job_regs_err_valid(cmd_regs_err_valid),
      .job_regs_err(cmd_regs_err),
      .job_regs_err_job(cmd_regs_err_job),
      .job_regs_job_ok(cmd_regs_job_ok),
      .job_regs_job_aborted(cmd_regs_job_aborted),
      .job_regs_retired(cmd_regs_retired),
      .job_regs_cycles_valid(cmd_regs_cycles_valid),
      .job_regs_cycles(cmd_regs_cycles),
      .job_fetch_flush(job_fetch_flush),
      .fetch_job_idle(fetch_job_idle),
      .fetch_job_base_hi(fetch_job_base_hi),
      .fetch_job_base_hi_inc(fetch_job_base_hi_inc),
      .dec_job_valid(dec_job_valid),
      .job_dec_ready(job_dec_ready),
      .dec_job_entry(dec_job_entry),
      .dec_job_busy(dec_job_busy),
      .job_queue_valid(job_queue_valid),
      .queue_job_ready(queue_job_ready),
      .job_queue_desc(job_queue_desc),
      .job_queue_meta(job_queue_meta),
      .job_queue_seed(job_queue_seed),
      .job_queue_abort(job_queue_abort),
      .queue_job_empty(queue_job_empty),
      .queue_job_retired(queue_job_retired),
      .queue_job_error_valid(queue_job_error_valid),
      .queue_job_error(queue_job_error),
      .queue_job_flags(queue_job_flags),
      .eng_job_idle(eng_job_idle),
      .job_sem_clear(job_sem_clear),
      .sem_job_overflow(sem_job_overflow),
      .cmd_mux_aw(cmd_mux_aw),
      .cmd_mux_aw_valid(cmd_mux_aw_valid),
      .mux_cmd_aw_ready(mux_cmd_aw_ready),
      .cmd_mux_w(cmd_mux_w),
      .cmd_mux_w_valid(cmd_mux_w_valid),
      .mux_cmd_w_ready(mux_cmd_w_ready),
      .mux_cmd_b(mux_cmd_b),
      .mux_cmd_b_valid(mux_cmd_b_valid),
      .cmd_mux_b_ready(cmd_mux_b_ready)
  );

  // DMA, array and VQ queues
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    dv_cmd_queue u_queue (
        .clk(clk),
        .rst_n(rst_n),
        .disp_queue_valid(job_queue_valid[q]),
        .queue_disp_ready(queue_job_ready[q]),
        .disp_queue_desc(job_queue_desc),
        .disp_queue_meta(job_queue_meta),
        .job_queue_seed(job_queue_seed),
        .job_queue_abort(job_queue_abort),
        .queue_job_empty(queue_job_empty[q]),
        .cmd_eng_cmd_valid(cmd_eng_cmd_valid[q]),
        .eng_cmd_cmd_ready(eng_cmd_cmd_ready[q]),
        .cmd_eng_cmd(cmd_eng_cmd[q]),
        .eng_cmd_done_valid(eng_cmd_done_valid[q]),
        .eng_cmd_done(eng_cmd_done[q]),
        .eng_cmd_idle(eng_job_idle[q]),
        .queue_sem_wait_valid(queue_sem_wait_valid[q]),
        .queue_sem_wait_id(queue_sem_wait_id[q]),
        .queue_sem_wait_count(queue_sem_wait_count[q]),
        .sem_queue_wait_grant(sem_queue_wait_grant[q]),
        .queue_sem_inc_valid(queue_sem_inc_valid[q]),
        .queue_sem_inc_id(queue_sem_inc_id[q]),
        .queue_job_retired(queue_job_retired[q]),
        .queue_job_error_valid(queue_job_error_valid[q]),
        .queue_job_error(queue_job_error[q]),
        .queue_job_flags(queue_job_flags[q])
    );
  end

  // Semaphores
  dv_cmd_sem u_sem (
      .clk(clk),
      .rst_n(rst_n),
      .job_sem_clear(job_sem_clear),
      .queue_sem_inc_valid(queue_sem_inc_valid),
      .queue_sem_inc_id(queue_sem_inc_id),
      .queue_sem_wait_valid(queue_sem_wait_valid),
      .queue_sem_wait_id(queue_sem_wait_id),
      .queue_sem_wait_count(queue_sem_wait_count),
      .sem_queue_wait_grant(sem_queue_wait_grant),
      .sem_job_overflow(sem_job_overflow),
      .sem_count(sem_count)
  );

endmodule

// Semaphore grant probe

module dv_top_sem_probe
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               job_sem_clear,
    input logic [QUEUES-1:0]                  queue_sem_wait_valid,
    input logic [QUEUES-1:0][   SEM_ID_W-1:0] queue_sem_wait_id,
    input logic [QUEUES-1:0][SEM_COUNT_W-1:0] queue_sem_wait_count,
    input logic [QUEUES-1:0]                  sem_queue_wait_grant,
    input logic [  SEMS-1:0][SEM_COUNT_W-1:0] sem_count
);

  // Collect the grants and their semaphores for the testbench monitor
  logic [            QUEUES-1:0] probe_grant;
  logic [   QUEUES*SEM_ID_W-1:0] probe_sem;
  logic [QUEUES*SEM_COUNT_W-1:0] probe_count;

  assign probe_grant = sem_queue_wait_grant;
  assign probe_sem   = queue_sem_wait_id;
  assign probe_count = queue_sem_wait_count;

  // Check a grant only passes a WAIT whose count is held
  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    property p_grant_held;
      @(posedge clk) disable iff (!rst_n)
        sem_queue_wait_grant[q] |->
          queue_sem_wait_valid[q] && sem_count[queue_sem_wait_id[q]] >= queue_sem_wait_count[q];
    endproperty
    a_grant_held :
    assert property (p_grant_held)
    else $error("queue %0d WAIT granted on semaphore %0d below its count", q, queue_sem_wait_id[q]);
  end

endmodule

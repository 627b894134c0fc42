// Semaphore cover points

module dv_cmd_sem_cover
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic [QUEUES-1:0]                  queue_sem_wait_valid,
    input logic [QUEUES-1:0][   SEM_ID_W-1:0] queue_sem_wait_id,
    input logic [QUEUES-1:0][SEM_COUNT_W-1:0] queue_sem_wait_count,
    input logic [QUEUES-1:0]                  sem_queue_wait_grant,
    input logic                               sem_job_overflow,
    input logic [  SEMS-1:0][SEM_COUNT_W-1:0] sem_count
);

  logic [QUEUES-1:0] wait_met;
  logic [2:0] contention;
  logic at_max;
  logic zero_pass;

  // Find satisfied waits on one semaphore: bit 0 DMA and array, 1 DMA and VQ, 2 array and VQ
  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      wait_met[q] = queue_sem_wait_valid[q] &&
          (sem_count[queue_sem_wait_id[q]] >= queue_sem_wait_count[q]);
    end
    contention[0] = wait_met[0] && wait_met[1] && (queue_sem_wait_id[0] == queue_sem_wait_id[1]);
    contention[1] = wait_met[0] && wait_met[2] && (queue_sem_wait_id[0] == queue_sem_wait_id[2]);
    contention[2] = wait_met[1] && wait_met[2] && (queue_sem_wait_id[1] == queue_sem_wait_id[2]);
    at_max = 1'b0;
    for (int s = 0; s < SEMS; s++) begin
      at_max = at_max || (sem_count[s] == '1);
    end
    zero_pass = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      zero_pass = zero_pass || (sem_queue_wait_grant[q] && (queue_sem_wait_count[q] == '0));
    end
  end

  // WAITs of several queues meeting on one semaphore
  covergroup cg_sem_priority;
    cp_contention: coverpoint contention {
      bins dma_array = {3'b001};
      bins dma_vq = {3'b010};
      bins array_vq = {3'b100};
      bins all_three = {3'b111};
    }
  endgroup

  // Counts at the top of their range, past it, and WAITs of count 0
  covergroup cg_sem_wrap;
    cp_at_max: coverpoint at_max {bins held = {1'b1};}
    cp_overflow: coverpoint sem_job_overflow {bins overflow = {1'b1};}
    cp_zero_pass: coverpoint zero_pass {bins zero_count = {1'b1};}
  endgroup

  cg_sem_priority priority_cover = new();
  cg_sem_wrap wrap_cover = new();

  always @(posedge clk) begin
    if (rst_n) begin
      if (contention != '0) priority_cover.sample();
      wrap_cover.sample();
    end
  end

endmodule

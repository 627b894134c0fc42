// Scratchpad port request queue

module dv_spm_port
  import dv_pkg::SPM_WADDR_W;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::spm_bank_of;
#(
    parameter int unsigned BANKS = 32,
    parameter bit AGING = 1'b0,
    parameter int unsigned AGE_LIMIT = 16,
    parameter bit AGE_IN_QUEUE = 1'b0,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          port_spm_valid,
    output logic                          spm_port_ready,
    input  dv_spm_req_t                   port_spm_req,
    output logic                          port_bank_valid,
    output logic        [     BANK_W-1:0] port_bank_index,
    output logic        [SPM_WADDR_W-1:0] port_bank_addr,
    output logic                          port_bank_urgent,
    output logic                          port_bank_write,
    output logic                          port_bank_partial,
    input  logic                          bank_port_grant,
    output dv_spm_req_t                   port_bank_entry
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned COUNT_W = 2;

  dv_spm_req_t               queue_req_q        [SLOTS];
  logic        [ BANK_W-1:0] queue_bank_q       [SLOTS];
  logic                      queue_partial_q    [SLOTS];
  logic                      queue_wr_ptr_q;
  logic                      queue_rd_ptr_q;
  logic        [COUNT_W-1:0] queue_count_q;
  logic        [COUNT_W-1:0] queue_count_kept;
  logic        [COUNT_W-1:0] queue_count_popped;
  logic                      queue_open_q;
  logic                      queue_launch_q;
  logic        [  AGE_W-1:0] queue_age_q        [SLOTS];
  logic        [  SLOTS-1:0] queue_aging;
  logic                      queue_push;
  logic                      queue_pop;
  logic        [ BANK_W-1:0] queue_push_bank;

  // Accept only out of reset and with room, both from flops
  assign spm_port_ready = queue_open_q && (queue_count_q != COUNT_W'(SLOTS));
  assign queue_push = port_spm_valid && spm_port_ready;
  assign queue_pop = bank_port_grant;

  // Decode the bank before the request is stored
  assign queue_push_bank = BANK_W'(spm_bank_of(port_spm_req.addr, BANK_W));

  // Store requests
  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_req_q[queue_wr_ptr_q] <= port_spm_req;
      queue_bank_q[queue_wr_ptr_q] <= queue_push_bank;
      queue_partial_q[queue_wr_ptr_q] <= port_spm_req.write && (port_spm_req.mask != '1);
    end
  end

  // Count for either pop ahead of it. The pop of a second A port carries
  // its bank's tier choice and the join, so it only selects at the flop.
  assign queue_count_kept   = queue_push ? queue_count_q + 1'b1 : queue_count_q;
  assign queue_count_popped = queue_push ? queue_count_q : queue_count_q - 1'b1;

  // Advance pointers and count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q <= 1'b0;
      queue_rd_ptr_q <= 1'b0;
      queue_count_q  <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_ptr_q <= !queue_wr_ptr_q;
      end
      if (queue_pop) begin
        queue_rd_ptr_q <= !queue_rd_ptr_q;
      end
      queue_count_q <= queue_pop ? queue_count_popped : queue_count_kept;
    end
  end

  // Open the queue on the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_open_q <= 1'b0;
    end else begin
      queue_open_q <= 1'b1;
    end
  end

  // Remember the granted slot for the bank to read next cycle. The slot
  // cannot be refilled before that read, because a push into it needs the
  // count that the pop has just lowered.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_launch_q <= 1'b0;
    end else if (queue_pop) begin
      queue_launch_q <= queue_rd_ptr_q;
    end
  end

  // Count cycles each request has waited, at the head only or, with
  // AGE_IN_QUEUE, from acceptance on. A request that ages behind the head
  // can take its bank as soon as it reaches the head.
  for (genvar s = 0; s < SLOTS; s++) begin : g_age
    assign queue_aging[s] = (queue_count_q == COUNT_W'(SLOTS)) ? AGE_IN_QUEUE || (queue_rd_ptr_q == 1'(s))
        : (queue_count_q != '0) && (queue_rd_ptr_q == 1'(s));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_age_q[s] <= '0;
      end else if (queue_push && (queue_wr_ptr_q == 1'(s))) begin
        queue_age_q[s] <= '0;
      end else if (queue_aging[s] && (queue_age_q[s] != AGE_W'(AGE_LIMIT))) begin
        queue_age_q[s] <= queue_age_q[s] + 1'b1;
      end
    end
  end

  // Present the head
  assign port_bank_valid   = (queue_count_q != '0);
  assign port_bank_index   = queue_bank_q[queue_rd_ptr_q];
  assign port_bank_addr    = queue_req_q[queue_rd_ptr_q].addr;
  assign port_bank_write   = queue_req_q[queue_rd_ptr_q].write;
  assign port_bank_partial = queue_partial_q[queue_rd_ptr_q];
  assign port_bank_urgent  = AGING && (queue_age_q[queue_rd_ptr_q] == AGE_W'(AGE_LIMIT));
  assign port_bank_entry   = queue_req_q[queue_launch_q];

endmodule

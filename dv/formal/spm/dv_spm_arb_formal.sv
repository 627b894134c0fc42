// Bank arbiter formal harness

module dv_spm_arb_formal #(
    parameter int unsigned OPERAND_PORTS = 3,
    parameter int unsigned ENGINE_PORTS = 2,
    parameter int unsigned DMA_PORTS = 1,
    parameter int unsigned AGE_LIMIT = 4,
    parameter bit CHECK_WAIT = 1'b1,
    localparam int unsigned PORTS = OPERAND_PORTS + ENGINE_PORTS + DMA_PORTS,
    localparam int unsigned LOWER_PORTS = ENGINE_PORTS + DMA_PORTS
) (
    input logic                                        clk,
    input logic [PORTS-1:0]                            port_new_req,
    input logic [PORTS-1:0]                            port_new_partial,
    input logic [PORTS-1:0][$clog2(AGE_LIMIT + 1)-1:0] port_new_age
);

  // Same bounds as the bound checker
  localparam int unsigned SLOT = 3;
  localparam int unsigned OPERAND_BOUND = (SLOT - 1) + SLOT * (2 * (OPERAND_PORTS - 1) + 1);
  localparam int unsigned LOWER_BOUND = AGE_LIMIT + (SLOT - 1) + SLOT * (2 * (LOWER_PORTS - 1) + 1);
  localparam int unsigned WAIT_W = $clog2(OPERAND_BOUND + LOWER_BOUND + 2);
  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);

  // Build the class masks at the port width, which can exceed 32 bits
  localparam logic [PORTS-1:0] OPERAND_MASK = ~({PORTS{1'b1}} << OPERAND_PORTS);
  localparam logic [PORTS-1:0] DMA_MASK = {PORTS{1'b1}} << (OPERAND_PORTS + ENGINE_PORTS);
  localparam logic [PORTS-1:0] ENGINE_MASK = ~(OPERAND_MASK | DMA_MASK);

  // The harness makes the arbiter's asynchronous reset from a flop
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [PORTS-1:0] head_valid_q;
  logic [PORTS-1:0] head_partial_q;
  logic [PORTS-1:0] head_urgent;
  logic [AGE_W-1:0] head_age_q[PORTS];
  logic [WAIT_W-1:0] head_wait_q[PORTS];
  logic [PORTS-1:0] grant;
  logic [OPERAND_PORTS-1:0] operand_grant;
  logic operand_open;
  logic grant_valid;
  logic overtake;

  // Reset in the first cycle only. The start value is what the proof
  // assumes, so this flop uses a plain always block with an initial value.
  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Model each port head: held until granted, replaced at will, aged while
  // it waits. A new head starts at any age up to the limit, which covers
  // the DMA read ports, whose requests age from acceptance and sooner.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[p] <= 1'b0;
        head_partial_q[p] <= 1'b0;
        head_age_q[p] <= '0;
        head_wait_q[p] <= '0;
      end else begin
        if (!head_valid_q[p] || grant[p]) begin
          head_valid_q[p]   <= port_new_req[p];
          head_partial_q[p] <= port_new_partial[p];
        end
        if (!head_valid_q[p] || grant[p]) begin
          head_age_q[p] <= (port_new_age[p] > AGE_W'(AGE_LIMIT)) ? AGE_W'(AGE_LIMIT) : port_new_age[p];
        end else if (head_age_q[p] != AGE_W'(AGE_LIMIT)) begin
          head_age_q[p] <= head_age_q[p] + 1'b1;
        end
        if (head_valid_q[p] && !grant[p]) begin
          head_wait_q[p] <= head_wait_q[p] + 1'b1;
        end else begin
          head_wait_q[p] <= '0;
        end
      end
    end

    assign head_urgent[p] = (p >= OPERAND_PORTS) && (head_age_q[p] == AGE_W'(AGE_LIMIT));

    // Grant every request within its class bound
    if (!CHECK_WAIT) begin : g_no_wait
    end else if (p < OPERAND_PORTS) begin : g_operand
      a_bounded_wait :
      assert property (@(posedge clk) !rst_n || head_wait_q[p] <= WAIT_W'(OPERAND_BOUND));
    end else begin : g_lower
      a_bounded_wait :
      assert property (@(posedge clk) !rst_n || head_wait_q[p] <= WAIT_W'(LOWER_BOUND));
    end
  end

  dv_spm_arb #(
      .OPERAND_PORTS(OPERAND_PORTS),
      .ENGINE_PORTS (ENGINE_PORTS),
      .DMA_PORTS    (DMA_PORTS)
  ) u_arb (
      .clk              (clk),
      .rst_n            (rst_n),
      .port_arb_req     (head_valid_q),
      .port_arb_urgent  (head_urgent),
      .port_arb_partial (head_partial_q),
      .arb_port_grant   (grant),
      .arb_operand_grant(operand_grant),
      .arb_operand_open (operand_open),
      .arb_bank_valid   (grant_valid)
  );

  // Grant at most one requester, and only a requester
  a_one_grant :
  assert property (@(posedge clk) !rst_n || (grant & (grant - 1'b1)) == '0);

  a_grant_to_requester :
  assert property (@(posedge clk) !rst_n || (grant & ~head_valid_q) == '0);

  a_grant_valid :
  assert property (@(posedge clk) !rst_n || grant_valid == (grant != '0));

  // Grant the operand pick exactly when the bank is open to it
  a_operand_pick_to_requester :
  assert property (@(posedge clk) !rst_n || (operand_grant & ~head_valid_q[OPERAND_PORTS-1:0]) == '0);

  a_operand_pick_granted :
  assert property (@(posedge clk)
      !rst_n || grant[OPERAND_PORTS-1:0] == (operand_grant & {OPERAND_PORTS{operand_open}}));

  // Serve a lower class ahead of a waiting higher class only when aged
  assign overtake = ((grant & ENGINE_MASK) != '0 && (head_valid_q & OPERAND_MASK) != '0)
      || ((grant & DMA_MASK) != '0 && (head_valid_q & (OPERAND_MASK | ENGINE_MASK)) != '0);

  a_class_priority :
  assert property (@(posedge clk) !rst_n || !overtake || (grant & head_urgent) != '0);

endmodule

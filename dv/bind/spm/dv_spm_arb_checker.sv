// Bank arbiter checker

module dv_spm_arb_checker #(
    parameter int unsigned OPERAND_PORTS = 40,
    parameter int unsigned ENGINE_PORTS = 10,
    parameter int unsigned DMA_PORTS = 4,
    parameter int unsigned AGE_LIMIT = 16,
    parameter int unsigned JOIN_FIRST = 0,
    parameter int unsigned JOIN_PORTS = 0,
    localparam int unsigned PORTS = OPERAND_PORTS + ENGINE_PORTS + DMA_PORTS,
    localparam int unsigned LOWER_PORTS = ENGINE_PORTS + DMA_PORTS
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        PORTS-1:0] port_arb_req,
    input logic [        PORTS-1:0] port_arb_urgent,
    input logic [        PORTS-1:0] port_arb_partial,
    input logic [        PORTS-1:0] arb_port_grant,
    input logic [OPERAND_PORTS-1:0] arb_operand_grant,
    input logic                     arb_operand_open,
    input logic                     arb_last_urgent_q
);

  // Longest head wait: a bank slot costs at most three cycles, and aged
  // grants alternate with the others while both are waiting
  localparam int unsigned SLOT = 3;
  localparam int unsigned OPERAND_BOUND = (SLOT - 1) + SLOT * (2 * (OPERAND_PORTS - 1) + 1);
  localparam int unsigned LOWER_BOUND = AGE_LIMIT + (SLOT - 1) + SLOT * (2 * (LOWER_PORTS - 1) + 1);
  localparam int unsigned WAIT_W = $clog2(OPERAND_BOUND + LOWER_BOUND + 2);

  // Build the class masks at the port width, which can exceed 32 bits
  localparam logic [PORTS-1:0] OPERAND_MASK = ~({PORTS{1'b1}} << OPERAND_PORTS);
  localparam logic [PORTS-1:0] DMA_MASK = {PORTS{1'b1}} << (OPERAND_PORTS + ENGINE_PORTS);
  localparam logic [PORTS-1:0] ENGINE_MASK = ~(OPERAND_MASK | DMA_MASK);

  logic [WAIT_W-1:0] wait_q[PORTS];
  logic overtake;
  logic calm_any;

  // Grant at most one requester
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(arb_port_grant));

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (arb_port_grant & ~port_arb_req) == '0);

  // Grant the operand pick exactly when the bank is open to it, which the
  // joined reads of the scratchpad rely on
  a_operand_pick_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_operand_grant & ~port_arb_req[OPERAND_PORTS-1:0]) == '0);

  a_operand_pick_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      arb_port_grant[OPERAND_PORTS-1:0] == (arb_operand_grant & {OPERAND_PORTS{arb_operand_open}}));

  // Serve a lower class ahead of a waiting higher class only when aged,
  // and not twice running while a request that has not aged waits
  assign overtake = ((arb_port_grant & ENGINE_MASK) != '0 && (port_arb_req & OPERAND_MASK) != '0)
      || ((arb_port_grant & DMA_MASK) != '0 && (port_arb_req & (OPERAND_MASK | ENGINE_MASK)) != '0);
  assign calm_any = (port_arb_req & ~port_arb_urgent) != '0;

  a_class_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      overtake |-> (arb_port_grant & port_arb_urgent) != '0);

  a_overtake_alternates :
  assert property (@(posedge clk) disable iff (!rst_n)
      overtake |-> !(arb_last_urgent_q && calm_any));

  // Age only the lower classes
  a_operand_never_urgent :
  assert property (@(posedge clk) disable iff (!rst_n) (port_arb_urgent & OPERAND_MASK) == '0);

  // Keep the bank for the merge after a partial write
  a_merge_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
      (arb_port_grant & port_arb_partial) != '0 |=> arb_port_grant == '0 ##1 arb_port_grant == '0);

  // Grant every request within its class bound. A joined read leaves its
  // queue without a grant of the bank, so the scratchpad checker holds the
  // ports that join to their bound instead.
  for (genvar p = 0; p < PORTS; p++) begin : g_wait
    localparam int unsigned BOUND = (p < OPERAND_PORTS) ? OPERAND_BOUND : LOWER_BOUND;
    localparam bit JOINS = (p >= JOIN_FIRST) && (p < JOIN_FIRST + JOIN_PORTS);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[p] <= '0;
      end else if (port_arb_req[p] && !arb_port_grant[p]) begin
        wait_q[p] <= wait_q[p] + 1'b1;
      end else begin
        wait_q[p] <= '0;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) JOINS || (wait_q[p] <= WAIT_W'(BOUND)));

    // Hold a request until it is granted
    a_request_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        !JOINS && port_arb_req[p] && !arb_port_grant[p] |=> port_arb_req[p]);
  end

endmodule

// Scratchpad bank arbiter

module dv_spm_arb #(
    parameter int unsigned OPERAND_PORTS = 40,
    parameter int unsigned ENGINE_PORTS = 10,
    parameter int unsigned DMA_PORTS = 4,
    localparam int unsigned PORTS = OPERAND_PORTS + ENGINE_PORTS + DMA_PORTS,
    localparam int unsigned LOWER_PORTS = ENGINE_PORTS + DMA_PORTS
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic [        PORTS-1:0] port_arb_req,
    input  logic [        PORTS-1:0] port_arb_urgent,
    input  logic [        PORTS-1:0] port_arb_partial,
    output logic [        PORTS-1:0] arb_port_grant,
    output logic [OPERAND_PORTS-1:0] arb_operand_grant,
    output logic                     arb_operand_open,
    output logic                     arb_bank_valid
);

  localparam int unsigned ENGINE_BASE = OPERAND_PORTS;
  localparam int unsigned DMA_BASE = OPERAND_PORTS + ENGINE_PORTS;
  localparam int unsigned OPERAND_W = (OPERAND_PORTS > 1) ? $clog2(OPERAND_PORTS) : 1;
  localparam int unsigned ENGINE_W = (ENGINE_PORTS > 1) ? $clog2(ENGINE_PORTS) : 1;
  localparam int unsigned DMA_W = (DMA_PORTS > 1) ? $clog2(DMA_PORTS) : 1;
  localparam int unsigned LOWER_W = (LOWER_PORTS > 1) ? $clog2(LOWER_PORTS) : 1;
  localparam int unsigned LOCK_W = 2;
  localparam logic [LOCK_W-1:0] LOCK_RMW = 2'd2;

  typedef enum logic [1:0] {
    TIER_URGENT,
    TIER_OPERAND,
    TIER_ENGINE,
    TIER_DMA
  } tier_e;

  logic [OPERAND_PORTS-1:0] operand_req;
  logic [ENGINE_PORTS-1:0] engine_req;
  logic [DMA_PORTS-1:0] dma_req;
  logic [LOWER_PORTS-1:0] urgent_req;
  logic [OPERAND_PORTS-1:0] operand_grant;
  logic [ENGINE_PORTS-1:0] engine_grant;
  logic [DMA_PORTS-1:0] dma_grant;
  logic [LOWER_PORTS-1:0] urgent_grant;
  // The bank registers the one-hot grant, so the encoded indexes of the
  // round-robin arbiters go unused
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OPERAND_W-1:0] operand_index;
  logic [ENGINE_W-1:0] engine_index;
  logic [DMA_W-1:0] dma_index;
  logic [LOWER_W-1:0] urgent_index;
  /* verilator lint_on UNUSEDSIGNAL */
  logic operand_any;
  logic engine_any;
  logic dma_any;
  logic urgent_any;
  logic calm_any;
  logic arb_free;
  logic arb_urgent_first;
  tier_e arb_tier;
  logic [LOCK_W-1:0] arb_lock_q;
  logic arb_last_urgent_q;
  logic arb_urgent;

  // Split requests by class
  assign operand_req = port_arb_req[OPERAND_PORTS-1:0];
  assign engine_req = port_arb_req[DMA_BASE-1:ENGINE_BASE];
  assign dma_req = port_arb_req[PORTS-1:DMA_BASE];
  assign urgent_req = port_arb_req[PORTS-1:ENGINE_BASE] & port_arb_urgent[PORTS-1:ENGINE_BASE];
  assign calm_any = |(port_arb_req & ~port_arb_urgent);

  // Choose the tier. An aged request goes first, but not twice in a row
  // while a request that has not aged is waiting, so aged traffic alone
  // cannot starve the operand lanes.
  assign arb_urgent_first = urgent_any && !(arb_last_urgent_q && calm_any);

  always_comb begin
    if (arb_urgent_first) begin
      arb_tier = TIER_URGENT;
    end else if (operand_any) begin
      arb_tier = TIER_OPERAND;
    end else if (engine_any) begin
      arb_tier = TIER_ENGINE;
    end else begin
      arb_tier = TIER_DMA;
    end
  end

  assign arb_free = (arb_lock_q == '0);

  // Round robin within each tier
  dv_rr_arb #(
      .N(OPERAND_PORTS)
  ) u_operand_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (operand_req),
      .advance    (arb_free && (arb_tier == TIER_OPERAND)),
      .grant      (operand_grant),
      .grant_index(operand_index),
      .grant_valid(operand_any)
  );

  dv_rr_arb #(
      .N(ENGINE_PORTS)
  ) u_engine_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (engine_req),
      .advance    (arb_free && (arb_tier == TIER_ENGINE)),
      .grant      (engine_grant),
      .grant_index(engine_index),
      .grant_valid(engine_any)
  );

  dv_rr_arb #(
      .N(DMA_PORTS)
  ) u_dma_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (dma_req),
      .advance    (arb_free && (arb_tier == TIER_DMA)),
      .grant      (dma_grant),
      .grant_index(dma_index),
      .grant_valid(dma_any)
  );

  dv_rr_arb #(
      .N(LOWER_PORTS)
  ) u_urgent_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (urgent_req),
      .advance    (arb_free && (arb_tier == TIER_URGENT)),
      .grant      (urgent_grant),
      .grant_index(urgent_index),
      .grant_valid(urgent_any)
  );

  // Drive the winner
  always_comb begin
    arb_port_grant = '0;
    if (arb_free) begin
      unique case (arb_tier)
        TIER_URGENT: begin
          arb_port_grant[PORTS-1:ENGINE_BASE] = urgent_grant;
        end
        TIER_OPERAND: begin
          arb_port_grant[OPERAND_PORTS-1:0] = operand_grant;
        end
        TIER_ENGINE: begin
          arb_port_grant[DMA_BASE-1:ENGINE_BASE] = engine_grant;
        end
        TIER_DMA: begin
          arb_port_grant[PORTS-1:DMA_BASE] = dma_grant;
        end
      endcase
    end
  end

  // Offer the operand pick apart from the tier choice. The pick is granted
  // exactly when the bank is open to it, which the joined reads use to bring
  // the tier choice in after their word compare.
  assign arb_operand_grant = operand_grant;
  assign arb_operand_open = arb_free && !arb_urgent_first;

  assign arb_bank_valid = arb_free && (operand_any || engine_any || dma_any);
  assign arb_urgent = arb_bank_valid && (arb_tier == TIER_URGENT);

  // Hold the bank for the two cycles after a read-modify-write grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_lock_q <= '0;
    end else if (|(arb_port_grant & port_arb_partial)) begin
      arb_lock_q <= LOCK_RMW;
    end else if (!arb_free) begin
      arb_lock_q <= arb_lock_q - 1'b1;
    end
  end

  // Remember whether the last grant went to an aged request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_last_urgent_q <= 1'b0;
    end else if (arb_bank_valid) begin
      arb_last_urgent_q <= arb_urgent;
    end
  end

endmodule

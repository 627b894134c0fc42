// Round-robin arbiter

module dv_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_index,
    output logic             grant_valid
);

  localparam int unsigned LEVELS = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0] arb_mask_q;
  logic [N-1:0] arb_masked_req;
  logic [N-1:0] arb_masked_below;
  logic [N-1:0] arb_plain_below;
  logic [N-1:0] arb_masked_grant;
  logic [N-1:0] arb_plain_grant;
  logic arb_masked_any;

  assign arb_masked_req = req & arb_mask_q;

  // Mark the requests below each position with a prefix OR of log depth.
  // Both the grant and the next pointer come from these marks, so that
  // neither needs a ripple through all N positions.
  always_comb begin
    arb_masked_below = arb_masked_req << 1;
    arb_plain_below  = req << 1;
    for (int l = 0; l < LEVELS; l++) begin
      arb_masked_below = arb_masked_below | (arb_masked_below << (1 << l));
      arb_plain_below  = arb_plain_below | (arb_plain_below << (1 << l));
    end
  end

  // Pick lowest requester at or above the pointer, else lowest overall
  assign arb_masked_grant = arb_masked_req & ~arb_masked_below;
  assign arb_plain_grant = req & ~arb_plain_below;
  assign arb_masked_any = (arb_masked_req != '0);

  assign grant = arb_masked_any ? arb_masked_grant : arb_plain_grant;
  assign grant_valid = (req != '0);

  // Encode grant
  always_comb begin
    grant_index = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_index = IDX_W'(i);
      end
    end
  end

  // Move pointer past the winner, whose lower requests are exactly those
  // marked below it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= '1;
    end else if (advance && grant_valid) begin
      arb_mask_q <= arb_masked_any ? arb_masked_below : arb_plain_below;
    end
  end

endmodule

// Softmax partials checker

module dv_smx_partials_checker
  import dv_smx_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic chunk_valid,
    input logic chunk_first,
    input logic chunk_last,
    input logic row_valid
);

  localparam int unsigned FLIGHT_W = $clog2(PARTIALS_LAT + 2);

  logic                open_q;
  logic [FLIGHT_W-1:0] flight_q;
  logic                chunk_take;
  logic                row_take;

  // Reuse a partial only after its previous merge has left the pipeline
  if (MERGE_LAT > PARTIALS) begin : g_merge_too_long
    $fatal(1, "MERGE_LAT %0d exceeds the %0d partials", MERGE_LAT, PARTIALS);
  end

  assign chunk_take = enable && chunk_valid;
  assign row_take   = enable && row_valid;

  // Track the open row and the rows in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= 1'b0;
      flight_q <= '0;
    end else begin
      if (chunk_take) begin
        open_q <= !chunk_last;
      end
      flight_q <= flight_q + FLIGHT_W'(chunk_take && chunk_last) - FLIGHT_W'(row_take);
    end
  end

  a_first_opens_row :
  assert property (@(posedge clk) disable iff (!rst_n) chunk_take |-> (chunk_first == !open_q));

  a_row_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) row_take |-> (flight_q != '0));

  a_rows_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q <= FLIGHT_W'(PARTIALS_LAT));

  a_hold_when_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |=> $stable(row_valid));

endmodule

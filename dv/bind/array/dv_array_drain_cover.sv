// Array drain cover points

module dv_array_drain_cover #(
    parameter int unsigned ROWS = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 flush,
    input logic [ROWS-1:0][1:0] pending
);

  logic row_waiting;

  // Rows whose PEs hold a finished tile behind an unread one
  always_comb begin
    row_waiting = 1'b0;
    for (int r = 0; r < ROWS; r++) begin
      row_waiting = row_waiting || (pending[r] == 2'd2);
    end
  end

  // Tile waiting behind an unread tile
  c_row_tile_waiting :
  cover property (@(posedge clk) disable iff (!rst_n || flush) row_waiting);

endmodule

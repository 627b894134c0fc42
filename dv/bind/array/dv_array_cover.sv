// Array stream walk cover points

module dv_array_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       flush,
    input logic [2:0] walk_state
);

  logic flush_q;

  // Mark the first cycle of an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_q <= 1'b0;
    end else begin
      flush_q <= flush;
    end
  end

  // Abort in every walk state, numbered as the walk's state type
  covergroup cg_array_abort_state;
    cp_state: coverpoint walk_state {
      bins idle = {3'd0};
      bins size = {3'd1};
      bins words = {3'd2};
      bins conv = {3'd3};
      bins tiles = {3'd4};
    }
  endgroup

  cg_array_abort_state abort_cover = new();

  always @(posedge clk) begin
    if (rst_n && flush && !flush_q) abort_cover.sample();
  end

endmodule

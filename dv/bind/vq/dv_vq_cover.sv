// VQ sequencer cover points

module dv_vq_cover (
    input logic       clk,
    input logic       rst_n,
    input logic       seq_abort,
    input logic [2:0] seq_state
);

  logic abort_q;

  // Mark the first cycle of an abort
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
    end else begin
      abort_q <= seq_abort;
    end
  end

  // Abort in every sequencer state
  covergroup cg_vq_abort_state;
    cp_state: coverpoint seq_state {
      bins idle = {3'd0};
      bins quant = {3'd1};
      bins param = {3'd2};
      bins rows = {3'd3};
      bins quant_col = {3'd4};
    }
  endgroup

  cg_vq_abort_state abort_cover = new();

  always @(posedge clk) begin
    if (rst_n && seq_abort && !abort_q) abort_cover.sample();
  end

endmodule

// Transpose stage checker

module dv_stream_transpose_checker #(
    parameter  int unsigned LANES     = 16,
    parameter  int unsigned DEPTH     = 4,
    parameter  int unsigned SEG_DEPTH = 8,
    localparam int unsigned SEG_PTR_W = $clog2(SEG_DEPTH),
    localparam int unsigned RESV_W    = $clog2(DEPTH + 1)
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            flush,
    input logic [SEG_PTR_W:0]              seg_wr_ptr,
    input logic [SEG_PTR_W:0]              seg_asm_ptr,
    input logic [  LANES-1:0][SEG_PTR_W:0] seg_rd_ptr,
    input logic [  LANES-1:0]              rd_take,
    input logic [  LANES-1:0]              rsp_valid,
    input logic [  LANES-1:0]              tag_room,
    input logic [  LANES-1:0]              data_room,
    input logic [  LANES-1:0][ RESV_W-1:0] rd_resv,
    input logic                            trans_issue_block_valid,
    input logic                            issue_trans_block_ready,
    input logic [  LANES-1:0][       63:0] trans_issue_block_data
);

  for (genvar r = 0; r < LANES; r++) begin : g_reader
    // Keep each reader at or ahead of the assembly, so no segment it still
    // reads is overwritten
    a_reader_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        (SEG_PTR_W + 1)'(seg_rd_ptr[r] - seg_asm_ptr) <= (SEG_PTR_W + 1)'(seg_wr_ptr - seg_asm_ptr));

    // Return words only for reads in flight
    a_rsp_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[r] |-> rd_resv[r] != '0);

    // Reserved room is always there
    a_tag_room :
    assert property (@(posedge clk) disable iff (!rst_n) rd_take[r] |-> tag_room[r]);
    a_data_room :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[r] |-> data_room[r]);
  end

  // Keep room for the words of the first 24 stored rows, which a tile waits
  // for before its first K-step, or the stage would never start it
  localparam int unsigned PRIME_WORDS = (24 + LANES - 1) / LANES;

  a_prime_fits :
  assert property (@(posedge clk) disable iff (!rst_n) PRIME_WORDS <= DEPTH);

  // Hold a block until the issue takes it
  a_block_stable :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      trans_issue_block_valid && !issue_trans_block_ready |=> trans_issue_block_valid && $stable(
      trans_issue_block_data
  ));

endmodule

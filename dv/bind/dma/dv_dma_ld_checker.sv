// DMA load path checker

module dv_dma_ld_checker (
    input logic             clk,
    input logic             rst_n,
    input logic             ar_issue,
    input logic [31:0]      id_busy,
    input logic [ 4:0]      id_free,
    input logic             r_take,
    input logic [ 4:0]      r_id,
    input logic             abort,
    input logic [ 1:0]      wr_push,
    input logic [ 7:0]      wr_count,
    input logic [ 1:0][7:0] wr_seq,
    input logic [ 1:0][7:0] wr_done_seq,
    input logic [ 7:0][1:0] slot_pend,
    input logic [ 7:0]      slot_writing,
    input logic [10:0]      beats_out,
    input logic [ 9:0]      beats_cap,
    input logic [ 4:0]      ar_beats_m1,
    input logic             ar_oldest,
    input logic             cap_hold,
    input logic [ 1:0]      wr_valid,
    input logic [ 1:0]      wr_ready
);

  import dv_dma_pkg::*;

  // Give each read burst its own ID
  a_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) ar_issue |-> !id_busy[id_free]);

  // Keep read beats in flight under the cap, except for the oldest descriptor's bursts
  a_beats_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_issue && !ar_oldest |-> (12'(beats_out) + 12'(ar_beats_m1) < 12'(beats_cap)));

  a_beats_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beats_out <= 11'(dv_pkg::DMA_RD_IDS * 32)) && (beats_cap <= 10'(DMA_RD_BEATS)) &&
      (beats_cap > 10'(DMA_RD_MARGIN - 1)));

  // See the cap hold a burst back, pass one of the oldest descriptor, and drop below its reset value
  c_cap_hold :
  cover property (@(posedge clk) disable iff (!rst_n) cap_hold);

  c_oldest_past_cap :
  cover property (@(posedge clk) disable iff (!rst_n)
      ar_issue && ar_oldest && (12'(beats_out) + 12'(ar_beats_m1) >= 12'(beats_cap)));

  c_cap_low :
  cover property (@(posedge clk) disable iff (!rst_n) beats_cap < 10'(DMA_RD_BEATS));

  // Take no R beat that was not asked for
  a_beats_known :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> (beats_out != '0));

  // Take R beats only for IDs in flight
  a_r_known_id :
  assert property (@(posedge clk) disable iff (!rst_n) r_take |-> id_busy[r_id]);

  // Start no scratchpad write under abort
  a_no_write_under_abort :
  assert property (@(posedge clk) disable iff (!rst_n) abort |-> (wr_push == '0));

  // Offer no new write from the second cycle of an abort
  logic       abort_q;
  logic [1:0] wr_wait_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_q   <= 1'b0;
      wr_wait_q <= '0;
    end else begin
      abort_q   <= abort;
      wr_wait_q <= wr_valid & ~wr_ready;
    end
  end

  a_no_new_write_under_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
      (abort && abort_q) |-> ((wr_valid & ~wr_wait_q) == '0));

  // Never commit more writes than were sent
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wr_count < 8'd128);

  // Hold a slot's writes open only while its port has writes to commit
  for (genvar p = 0; p < 2; p++) begin : g_port
    for (genvar i = 0; i < 8; i++) begin : g_slot
      a_pend_outstanding :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_pend[i][p] |-> (wr_seq[p] != wr_done_seq[p]));
    end
  end

  // Report no slot as writing once every write is committed
  a_writing_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_count == '0) |-> (slot_writing == '0));

endmodule

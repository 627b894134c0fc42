// VQ engine checker

module dv_vq_checker
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            cmd_valid,
    input logic                            cmd_ready,
    input logic                            done_valid,
    input logic                            abort,
    input logic                            idle,
    input logic        [     RD_PORTS-1:0] rd_valid,
    input logic        [     RD_PORTS-1:0] rd_ready,
    input dv_spm_req_t                     rd_req            [RD_PORTS],
    input dv_spm_rsp_t                     rd_rsp            [RD_PORTS],
    input logic        [     RD_PORTS-1:0] ret_in_ready,
    input logic        [     RD_PORTS-1:0] rd_room,
    input logic        [     WR_PORTS-1:0] wr_valid,
    input logic        [     WR_PORTS-1:0] wr_ready,
    input dv_spm_req_t                     wr_req            [WR_PORTS],
    input dv_spm_rsp_t                     wr_rsp            [WR_PORTS],
    input logic        [     WR_CNT_W-1:0] wr_pending,
    input logic                            wr_room,
    input dv_vq_out_t                      dp_out,
    input dv_vq_out_t                      quant_out,
    input dv_vq_out_t                      vec_out,
    input logic                            quant_empty,
    input logic                            vec_empty,
    input logic                            quant_block_load,
    input logic                            quant_block_valid,
    input logic                            quant_block_phase,
    input logic                            pack_pend_emit,
    input logic                            pack_fill_emit,
    input logic                            col_fill,
    input logic                            col_fill_ready,
    input logic                            col_valid,
    input logic                            col_empty,
    input logic                            quant_row_valid,
    input logic        [     RD_PORTS-1:0] group_load,
    input logic        [     RD_PORTS-1:0] factor_load,
    input logic        [     RD_PORTS-1:0] tag_push,
    input logic        [     RD_PORTS-1:0] tag_in_ready,
    input logic        [     RD_PORTS-1:0] tag_valid,
    input logic        [     RD_PORTS-1:0] ret_valid,
    input logic                            factor_offered,
    input logic        [     RD_PORTS-1:0] seq_claim,
    input logic        [  SPM_WADDR_W-1:0] seq_claim_addr    [RD_PORTS],
    input logic        [     RD_PORTS-1:0] seq_group_claim,
    input logic        [  SPM_WADDR_W-1:0] seq_group_addr    [RD_PORTS],
    input logic        [     RD_PORTS-1:0] factor_fill,
    input logic        [FACTOR_SLOT_W-1:0] factor_fill_slot  [RD_PORTS],
    input logic        [ FACTOR_SLOTS-1:0] factor_valid,
    input logic        [ FACTOR_CNT_W-1:0] factor_used,
    input logic        [ FACTOR_CNT_W-1:0] factor_lead,
    input logic                            factor_stream_idle,
    input logic                            seq_busy
);

  // Take no descriptor and report no retirement while aborting
  a_no_accept_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && cmd_ready |-> !abort);

  a_no_done_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !abort);

  // Copy the ports into packed arrays at module level. Verilator takes no
  // sampled value function of an unpacked array element, and in a generate
  // loop it takes that of a loop-local signal from the first iteration.
  dv_spm_req_t [WR_PORTS-1:0] wr_req_packed;
  logic [RD_PORTS-1:0][SPM_WADDR_W:0] rd_req_packed;

  always_comb begin
    for (int p = 0; p < WR_PORTS; p++) begin
      wr_req_packed[p] = wr_req[p];
    end
    for (int p = 0; p < RD_PORTS; p++) begin
      rd_req_packed[p] = {rd_req[p].addr, rd_req[p].write};
    end
  end

  // Start no write while aborting
  for (genvar p = 0; p < WR_PORTS; p++) begin : g_wr
    a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] && !wr_ready[p] |=> wr_valid[p] && $stable(
        wr_req_packed[p]
    ));

    a_wr_no_new_in_abort :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort && !wr_valid[p] |=> !wr_valid[p] || !abort);

    a_wr_is_write :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[p] |-> wr_req[p].write && (wr_req[p].mask != '0));
  end

  // Hold read requests and keep room for every read in flight. The data and
  // mask of a read mean nothing and are not compared.
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_rd
    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[p] && !rd_ready[p] |=> rd_valid[p] && $stable(
        rd_req_packed[p]
    ));

    a_rd_is_read :
    assert property (@(posedge clk) disable iff (!rst_n) rd_valid[p] |-> !rd_req[p].write);

    a_return_has_room :
    assert property (@(posedge clk) disable iff (!rst_n) rd_rsp[p].rvalid |-> ret_in_ready[p]);
  end

  // Count no more commits than writes outstanding
  a_wdone_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      WR_CNT_W'(wr_rsp[0].wdone) + WR_CNT_W'(wr_rsp[1].wdone) <= wr_pending);

  // Push datapath results only when the write FIFOs have room
  a_push_with_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (dp_out.wr0_valid || dp_out.wr1_valid) |-> wr_room);

  // Keep the two datapaths from holding work together
  a_outputs_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !((quant_out.wr0_valid || quant_out.wr1_valid || quant_out.end_valid ||
         quant_out.flag_valid) &&
        (vec_out.wr0_valid || vec_out.wr1_valid || vec_out.end_valid || vec_out.flag_valid)));

  // A new block never lands on one whose halves are still going out
  a_block_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      quant_block_load |-> !(quant_block_valid && !quant_block_phase));

  // A held row tail never meets a new element word
  a_one_element_word :
  assert property (@(posedge clk) disable iff (!rst_n) !(pack_pend_emit && pack_fill_emit));

  // Column tiles take row pairs only with room, and row-axis halves never meet them
  a_col_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) col_fill |-> col_fill_ready);

  a_row_after_col :
  assert property (@(posedge clk) disable iff (!rst_n) quant_row_valid |-> col_empty && !col_valid);


  // A port takes a group word or a factor word in one cycle, never both, its tag queue always
  // has room, and the tag of every word is queued by the time the word is back
  for (genvar p = 0; p < RD_PORTS; p++) begin : g_factor
    a_one_load :
    assert property (@(posedge clk) disable iff (!rst_n) !(group_load[p] && factor_load[p]));

    a_tag_room :
    assert property (@(posedge clk) disable iff (!rst_n) tag_push[p] |-> tag_in_ready[p]);

    a_tag_before_word :
    assert property (@(posedge clk) disable iff (!rst_n) ret_valid[p] |-> tag_valid[p]);

    // Factor reads see the ports and words of the group whenever a factor word is offered
    a_claim_is_group :
    assert property (@(posedge clk) disable iff (!rst_n)
        factor_offered |-> (seq_claim[p] == seq_group_claim[p]) &&
        (!seq_claim[p] || (seq_claim_addr[p] == seq_group_addr[p])));

    // A factor word lands only in a free slot, and no two land in one slot together
    a_factor_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        factor_fill[p] |-> !factor_valid[factor_fill_slot[p]]);

    for (genvar q = p + 1; q < RD_PORTS; q++) begin : g_other
      a_factor_slot_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(factor_fill[p] && factor_fill[q] && (factor_fill_slot[p] == factor_fill_slot[q])));
    end
  end

  // Slots held never exceed the buffer, and words read ahead are among them
  a_factor_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (factor_used <= FACTOR_CNT_W'(FACTOR_SLOTS)) && (factor_lead <= factor_used));

  // A descriptor leaves the sequencer with every factor word read
  a_factor_stream_done :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_busy |-> factor_stream_idle);

  // Idle means nothing outstanding
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> (wr_pending == '0) && (rd_valid == '0) && (wr_valid == '0) && (&rd_room) &&
      (factor_used == '0) && (factor_valid == '0));

  // Controls are known out of reset
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_ready, done_valid, idle, rd_valid, wr_valid}
  ));

  // Cover the interesting cases
  c_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) abort && !idle);

  c_block_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) quant_block_load && quant_block_valid);

  c_row_tail_word :
  cover property (@(posedge clk) disable iff (!rst_n) pack_pend_emit);

  c_datapaths_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) !quant_empty && !vec_empty);

  c_col_full_rate :
  cover property (@(posedge clk) disable iff (!rst_n) col_valid [* 32]);

  c_factor_fill_many :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(factor_fill) > 1);

  c_abort_factor_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) abort && (factor_used != '0));

  c_factor_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) factor_used == FACTOR_CNT_W'(FACTOR_SLOTS));

endmodule

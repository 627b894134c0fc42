// Command processor port checker

module dv_cmd_checker
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input dv_axi_ax_t        cmd_mux_ar,
    input logic              cmd_mux_ar_valid,
    input logic              mux_cmd_ar_ready,
    input logic              mux_cmd_r_valid,
    input logic              cmd_mux_r_ready,
    input dv_axi_ax_t        cmd_mux_aw,
    input logic              cmd_mux_aw_valid,
    input logic              mux_cmd_aw_ready,
    input dv_axi_w_t         cmd_mux_w,
    input logic              cmd_mux_w_valid,
    input logic              mux_cmd_w_ready,
    input logic              cmd_dma_abort,
    input logic              cmd_array_abort,
    input logic              cmd_vq_abort,
    input logic              dma_cmd_idle,
    input logic              array_cmd_idle,
    input logic              vq_cmd_idle,
    input logic              cmd_regs_stopped,
    input logic              cmd_regs_head_valid,
    input logic              cmd_regs_halt,
    input logic              cmd_regs_job_ok,
    input logic       [14:0] cmd_regs_retired,
    input logic       [14:0] job_length,
    input logic              decode_valid_s2,
    input dv_cmd_slot_t [SLOTS-1:0] decode_slot_s2
);

  // Keep a paired slot in its partner's address space
  for (genvar k = 0; k < SLOTS; k++) begin : g_pair_space
    localparam int unsigned PARTNER = (k == INDEX_SLOT) ? INDEX_PAIR_SLOT : k + 1;
    if (PARTNER < SLOTS) begin : g_partner
      a_pair_space :
      assert property (@(posedge clk) disable iff (!rst_n)
          decode_valid_s2 && decode_slot_s2[k].pair |->
          decode_slot_s2[PARTNER].mem == decode_slot_s2[k].mem);
    end
  end

  // Keep AXI requests stable until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_mux_ar_valid && !mux_cmd_ar_ready |=> cmd_mux_ar_valid && $stable(
      cmd_mux_ar
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_mux_aw_valid && !mux_cmd_aw_ready |=> cmd_mux_aw_valid && $stable(
      cmd_mux_aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_mux_w_valid && !mux_cmd_w_ready |=> cmd_mux_w_valid && $stable(
      cmd_mux_w
  ));

  // Fetch bursts: ID 32, at most 8 beats, within a 4 KiB page
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_mux_ar_valid |-> cmd_mux_ar.id == ID_CMD_RD && cmd_mux_ar.len < AXI_LEN_W'(FETCH_BURST) &&
      cmd_mux_ar.size == 3'd6 && cmd_mux_ar.burst == 2'b01 &&
      ({1'b0, cmd_mux_ar.addr[11:0]} + {cmd_mux_ar.len, 6'd0} < 14'h1000));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_mux_aw_valid |-> cmd_mux_aw.id == ID_CMD_WR && cmd_mux_aw.len == '0 &&
      cmd_mux_aw.addr[5:0] == '0);

  // Room is reserved before AR, so R is always taken
  a_r_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_mux_r_ready);

  // Hold abort until every engine is idle, the same on every engine
  a_abort_same :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_dma_abort == cmd_array_abort && cmd_dma_abort == cmd_vq_abort);
  a_abort_release :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cmd_dma_abort
  ) |-> $past(
      dma_cmd_idle && array_cmd_idle && vq_cmd_idle
  ));

  // Stop only with every engine idle
  a_stopped_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_regs_stopped |-> dma_cmd_idle && array_cmd_idle && vq_cmd_idle && !cmd_mux_ar_valid &&
      !cmd_mux_aw_valid);

  // Never move HEAD and halt together
  a_head_or_halt :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmd_regs_head_valid && cmd_regs_halt));

  // Count a job whole at its status 0 record and nothing at an abort
  a_retired_whole_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_regs_retired == (cmd_regs_job_ok ? job_length : '0));

  // Drive no request in reset; a random start state settles at the first edge
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |=> rst_n || (!cmd_mux_ar_valid && !cmd_mux_aw_valid && !cmd_mux_w_valid));

endmodule

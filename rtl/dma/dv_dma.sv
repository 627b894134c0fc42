// DMA engine

module dv_dma
  import dv_pkg::*;
  import dv_dma_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    // Command processor
    input  logic               cmd_dma_cmd_valid,
    output logic               dma_cmd_cmd_ready,
    // The job's rounding seed has no use here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_eng_cmd_t        cmd_dma_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               dma_cmd_done_valid,
    output dv_eng_done_t       dma_cmd_done,
    input  logic               cmd_dma_abort,
    output logic               dma_cmd_idle,
    // AXI master, through the mux
    output dv_axi_ax_t         dma_mux_ar,
    output logic               dma_mux_ar_valid,
    input  logic               mux_dma_ar_ready,
    input  dv_axi_r_t          mux_dma_r,
    input  logic               mux_dma_r_valid,
    output logic               dma_mux_r_ready,
    output dv_axi_ax_t         dma_mux_aw,
    output logic               dma_mux_aw_valid,
    input  logic               mux_dma_aw_ready,
    output dv_axi_w_t          dma_mux_w,
    output logic               dma_mux_w_valid,
    input  logic               mux_dma_w_ready,
    input  dv_axi_b_t          mux_dma_b,
    input  logic               mux_dma_b_valid,
    output logic               dma_mux_b_ready,
    // Scratchpad ports DMA_WR0/1 and DMA_RD0/1
    output dv_spm_req_t  [1:0] dma_spm_wr_req,
    output logic         [1:0] dma_spm_wr_req_valid,
    input  logic         [1:0] spm_dma_wr_req_ready,
    input  dv_spm_rsp_t  [1:0] spm_dma_wr_rsp,
    output dv_spm_req_t  [1:0] dma_spm_rd_req,
    output logic         [1:0] dma_spm_rd_req_valid,
    input  logic         [1:0] spm_dma_rd_req_ready,
    input  dv_spm_rsp_t  [1:0] spm_dma_rd_rsp
);

  logic                              walk_ready;
  logic                              accept;
  logic             [DMA_SLOT_W-1:0] slot_tail;
  logic                              slot_free;
  logic             [ DMA_SLOTS-1:0] slot_err_kill;
  logic                              slot_halt;
  dv_desc_dma_t                      cmd_desc;

  logic                              walk_split_valid;
  logic                              split_walk_ready;
  dv_dma_seg_t                       walk_split_seg;
  logic                              walk_idle;

  logic                              split_ld_valid;
  logic                              ld_split_ready;
  logic                              split_st_valid;
  logic                              st_split_ready;
  dv_dma_burst_t                     split_burst;
  dv_dma_ld_place_t                  split_ld_place;
  dv_dma_slot_evt_t                  split_slot_burst;
  dv_dma_slot_evt_t                  split_slot_walked;
  logic                              split_idle;

  dv_dma_slot_evt_t                  ld_slot_drop;
  dv_dma_slot_evt_t                  ld_slot_retire;
  dv_dma_err_evt_t                   ld_slot_err;
  logic             [ DMA_SLOTS-1:0] ld_slot_writing;
  logic                              ld_idle;

  dv_dma_slot_evt_t                  st_slot_drop;
  dv_dma_slot_evt_t                  st_slot_retire;
  dv_dma_err_evt_t                   st_slot_err;
  logic                              st_idle;

  logic                              paths_idle;

  // Take a descriptor into a free slot
  assign cmd_desc = dv_desc_dma_t'(cmd_dma_cmd.desc);
  assign dma_cmd_cmd_ready = walk_ready && slot_free && !slot_halt && !cmd_dma_abort;
  assign accept = cmd_dma_cmd_valid && dma_cmd_cmd_ready;
  assign paths_idle = walk_idle && split_idle && ld_idle && st_idle;

  dv_dma_slots u_slots (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(accept),
      .alloc_index(cmd_dma_cmd.index),
      .alloc_store(cmd_desc.hdr.opcode == OP_DMA_ST),
      .slot_tail(slot_tail),
      .slot_free(slot_free),
      .split_slot_burst(split_slot_burst),
      .split_slot_walked(split_slot_walked),
      .ld_slot_drop(ld_slot_drop),
      .ld_slot_retire(ld_slot_retire),
      .st_slot_drop(st_slot_drop),
      .st_slot_retire(st_slot_retire),
      .ld_slot_err(ld_slot_err),
      .st_slot_err(st_slot_err),
      .ld_slot_writing(ld_slot_writing),
      .abort(cmd_dma_abort),
      .paths_idle(paths_idle),
      .slot_err_kill(slot_err_kill),
      .slot_halt(slot_halt),
      .done_valid(dma_cmd_done_valid),
      .done(dma_cmd_done),
      .slots_idle(dma_cmd_idle)
  );

  dv_dma_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_walk_valid(accept),
      .walk_cmd_ready(walk_ready),
      .cmd_walk_desc(cmd_desc),
      .cmd_walk_slot(slot_tail),
      .slot_err_kill(slot_err_kill),
      .abort(cmd_dma_abort),
      .walk_split_valid(walk_split_valid),
      .split_walk_ready(split_walk_ready),
      .walk_split_seg(walk_split_seg),
      .walk_idle(walk_idle)
  );

  dv_dma_split u_split (
      .clk(clk),
      .rst_n(rst_n),
      .walk_split_valid(walk_split_valid),
      .split_walk_ready(split_walk_ready),
      .walk_split_seg(walk_split_seg),
      .slot_err_kill(slot_err_kill),
      .abort(cmd_dma_abort),
      .split_ld_valid(split_ld_valid),
      .ld_split_ready(ld_split_ready),
      .split_st_valid(split_st_valid),
      .st_split_ready(st_split_ready),
      .split_burst(split_burst),
      .split_ld_place(split_ld_place),
      .split_slot_burst(split_slot_burst),
      .split_slot_walked(split_slot_walked),
      .split_idle(split_idle)
  );

  dv_dma_ld u_ld (
      .clk(clk),
      .rst_n(rst_n),
      .split_ld_valid(split_ld_valid),
      .ld_split_ready(ld_split_ready),
      .split_burst(split_burst),
      .split_ld_place(split_ld_place),
      .slot_err_kill(slot_err_kill),
      .abort(cmd_dma_abort),
      .ld_slot_drop(ld_slot_drop),
      .ld_slot_retire(ld_slot_retire),
      .ld_slot_err(ld_slot_err),
      .ld_slot_writing(ld_slot_writing),
      .ld_idle(ld_idle),
      .dma_mux_ar(dma_mux_ar),
      .dma_mux_ar_valid(dma_mux_ar_valid),
      .mux_dma_ar_ready(mux_dma_ar_ready),
      .mux_dma_r(mux_dma_r),
      .mux_dma_r_valid(mux_dma_r_valid),
      .dma_mux_r_ready(dma_mux_r_ready),
      .dma_spm_wr_req(dma_spm_wr_req),
      .dma_spm_wr_req_valid(dma_spm_wr_req_valid),
      .spm_dma_wr_req_ready(spm_dma_wr_req_ready),
      .spm_dma_wr_rsp(spm_dma_wr_rsp)
  );

  dv_dma_st u_st (
      .clk(clk),
      .rst_n(rst_n),
      .split_st_valid(split_st_valid),
      .st_split_ready(st_split_ready),
      .split_burst(split_burst),
      .slot_err_kill(slot_err_kill),
      .abort(cmd_dma_abort),
      .st_slot_drop(st_slot_drop),
      .st_slot_retire(st_slot_retire),
      .st_slot_err(st_slot_err),
      .st_idle(st_idle),
      .dma_mux_aw(dma_mux_aw),
      .dma_mux_aw_valid(dma_mux_aw_valid),
      .mux_dma_aw_ready(mux_dma_aw_ready),
      .dma_mux_w(dma_mux_w),
      .dma_mux_w_valid(dma_mux_w_valid),
      .mux_dma_w_ready(mux_dma_w_ready),
      .mux_dma_b(mux_dma_b),
      .mux_dma_b_valid(mux_dma_b_valid),
      .dma_mux_b_ready(dma_mux_b_ready),
      .dma_spm_rd_req(dma_spm_rd_req),
      .dma_spm_rd_req_valid(dma_spm_rd_req_valid),
      .spm_dma_rd_req_ready(spm_dma_rd_req_ready),
      .spm_dma_rd_rsp(spm_dma_rd_rsp)
  );

endmodule

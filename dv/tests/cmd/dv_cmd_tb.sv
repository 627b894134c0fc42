// Command processor and register block testbench top

module dv_cmd_tb
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter bit TRAINING = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input  logic [  REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    output logic [             1:0] s_axil_bresp,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    input  logic [  REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    output logic [  REG_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic                    irq,
    input  logic                    array_step,

    // Mux side, flattened
    output logic [  AXI_ID_W-1:0] ar_id,
    output logic [AXI_ADDR_W-1:0] ar_addr,
    output logic [ AXI_LEN_W-1:0] ar_len,
    output logic [           2:0] ar_size,
    output logic [           1:0] ar_burst,
    output logic                  ar_valid,
    input  logic                  ar_ready,
    input  logic [  AXI_ID_W-1:0] r_id,
    input  logic [AXI_DATA_W-1:0] r_data,
    input  logic [           1:0] r_resp,
    input  logic                  r_last,
    input  logic                  r_valid,
    output logic                  r_ready,
    output logic [  AXI_ID_W-1:0] aw_id,
    output logic [AXI_ADDR_W-1:0] aw_addr,
    output logic [ AXI_LEN_W-1:0] aw_len,
    output logic [           2:0] aw_size,
    output logic [           1:0] aw_burst,
    output logic                  aw_valid,
    input  logic                  aw_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic                  w_last,
    output logic                  w_valid,
    input  logic                  w_ready,
    input  logic [  AXI_ID_W-1:0] b_id,
    input  logic [           1:0] b_resp,
    input  logic                  b_valid,
    output logic                  b_ready,

    // Engines, flattened, index 0 DMA, 1 array, 2 VQ
    output logic [QUEUES-1:0]                   eng_cmd_valid,
    input  logic [QUEUES-1:0]                   eng_cmd_ready,
    output logic [QUEUES-1:0][DESC_INDEX_W-1:0] eng_cmd_index,
    output logic [QUEUES-1:0][            31:0] eng_cmd_seed,
    output logic [QUEUES-1:0][      DESC_W-1:0] eng_cmd_desc,
    input  logic [QUEUES-1:0]                   eng_done_valid,
    input  logic [QUEUES-1:0][DESC_INDEX_W-1:0] eng_done_index,
    input  logic [QUEUES-1:0]                   eng_done_error,
    input  logic [QUEUES-1:0][             7:0] eng_done_code,
    input  logic [QUEUES-1:0][  AXI_ADDR_W-1:0] eng_done_addr,
    input  logic [QUEUES-1:0][             3:0] eng_done_flags,
    output logic [QUEUES-1:0]                   eng_abort,
    input  logic [QUEUES-1:0]                   eng_idle,

    // Observation
    output logic                             stopped,
    output logic [SEMS-1:0][SEM_COUNT_W-1:0] sem_count
);

  logic rst_sync_n;
  logic regs_cmd_enable;
  logic [AXI_ADDR_W-1:6] regs_cmd_ring_base;
  logic [RING_LOG2_W-1:0] regs_cmd_ring_log2;
  logic [RING_IDX_W-1:0] regs_cmd_tail;
  logic [RING_IDX_W-1:0] regs_cmd_ring_mask;
  logic [RING_IDX_W:0] regs_cmd_ring_entries;
  logic [RING_IDX_W-1:0] regs_cmd_head_masked;
  logic [31:0] regs_cmd_watchdog;
  logic cmd_regs_stopped;
  logic cmd_regs_job_active;
  logic cmd_regs_halt;
  logic cmd_regs_head_valid;
  logic [RING_IDX_W-1:0] cmd_regs_head;
  dv_cmd_irq_t cmd_regs_irq_set;
  logic cmd_regs_err_valid;
  dv_cmd_err_t cmd_regs_err;
  logic [31:0] cmd_regs_err_job;
  logic cmd_regs_job_ok;
  logic cmd_regs_job_aborted;
  logic [RETIRE_W-1:0] cmd_regs_retired;
  logic cmd_regs_cycles_valid;
  logic [63:0] cmd_regs_cycles;
  dv_axi_ax_t cmd_mux_ar;
  dv_axi_r_t mux_cmd_r;
  dv_axi_ax_t cmd_mux_aw;
  dv_axi_w_t cmd_mux_w;
  dv_axi_b_t mux_cmd_b;
  dv_eng_cmd_t [QUEUES-1:0] cmd_eng_cmd;
  dv_eng_done_t [QUEUES-1:0] eng_cmd_done;

  dv_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  dv_regs #(
      .TRAINING(TRAINING)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_sync_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .regs_cmd_enable(regs_cmd_enable),
      .regs_cmd_ring_base(regs_cmd_ring_base),
      .regs_cmd_ring_log2(regs_cmd_ring_log2),
      .regs_cmd_tail(regs_cmd_tail),
      .regs_cmd_ring_mask(regs_cmd_ring_mask),
      .regs_cmd_ring_entries(regs_cmd_ring_entries),
      .regs_cmd_head_masked(regs_cmd_head_masked),
      .regs_cmd_watchdog(regs_cmd_watchdog),
      .cmd_regs_stopped(cmd_regs_stopped),
      .cmd_regs_job_active(cmd_regs_job_active),
      .cmd_regs_halt(cmd_regs_halt),
      .cmd_regs_head_valid(cmd_regs_head_valid),
      .cmd_regs_head(cmd_regs_head),
      .cmd_regs_irq_set(cmd_regs_irq_set),
      .cmd_regs_err_valid(cmd_regs_err_valid),
      .cmd_regs_err(cmd_regs_err),
      .cmd_regs_err_job(cmd_regs_err_job),
      .cmd_regs_job_ok(cmd_regs_job_ok),
      .cmd_regs_job_aborted(cmd_regs_job_aborted),
      .cmd_regs_retired(cmd_regs_retired),
      .cmd_regs_cycles_valid(cmd_regs_cycles_valid),
      .cmd_regs_cycles(cmd_regs_cycles),
      .array_regs_step(array_step)
  );

  dv_cmd #(
      .TRAINING(TRAINING)
  ) u_cmd (
      .clk(clk),
      .rst_n(rst_sync_n),
      .regs_cmd_enable(regs_cmd_enable),
      .regs_cmd_ring_base(regs_cmd_ring_base),
      .regs_cmd_ring_log2(regs_cmd_ring_log2),
      .regs_cmd_tail(regs_cmd_tail),
      .regs_cmd_ring_mask(regs_cmd_ring_mask),
      .regs_cmd_ring_entries(regs_cmd_ring_entries),
      .regs_cmd_head_masked(regs_cmd_head_masked),
      .regs_cmd_watchdog(regs_cmd_watchdog),
      .cmd_regs_stopped(cmd_regs_stopped),
      .cmd_regs_job_active(cmd_regs_job_active),
      .cmd_regs_halt(cmd_regs_halt),
      .cmd_regs_head_valid(cmd_regs_head_valid),
      .cmd_regs_head(cmd_regs_head),
      .cmd_regs_irq_set(cmd_regs_irq_set),
      .cmd_regs_err_valid(cmd_regs_err_valid),
      .cmd_regs_err(cmd_regs_err),
      .cmd_regs_err_job(cmd_regs_err_job),
      .cmd_regs_job_ok(cmd_regs_job_ok),
      .cmd_regs_job_aborted(cmd_regs_job_aborted),
      .cmd_regs_retired(cmd_regs_retired),
      .cmd_regs_cycles_valid(cmd_regs_cycles_valid),
      .cmd_regs_cycles(cmd_regs_cycles),
      .cmd_mux_ar(cmd_mux_ar),
      .cmd_mux_ar_valid(ar_valid),
      .mux_cmd_ar_ready(ar_ready),
      .mux_cmd_r(mux_cmd_r),
      .mux_cmd_r_valid(r_valid),
      .cmd_mux_r_ready(r_ready),
      .cmd_mux_aw(cmd_mux_aw),
      .cmd_mux_aw_valid(aw_valid),
      .mux_cmd_aw_ready(aw_ready),
      .cmd_mux_w(cmd_mux_w),
      .cmd_mux_w_valid(w_valid),
      .mux_cmd_w_ready(w_ready),
      .mux_cmd_b(mux_cmd_b),
      .mux_cmd_b_valid(b_valid),
      .cmd_mux_b_ready(b_ready),
      .cmd_dma_cmd_valid(eng_cmd_valid[0]),
      .dma_cmd_cmd_ready(eng_cmd_ready[0]),
      .cmd_dma_cmd(cmd_eng_cmd[0]),
      .dma_cmd_done_valid(eng_done_valid[0]),
      .dma_cmd_done(eng_cmd_done[0]),
      .cmd_dma_abort(eng_abort[0]),
      .dma_cmd_idle(eng_idle[0]),
      .cmd_array_cmd_valid(eng_cmd_valid[1]),
      .array_cmd_cmd_ready(eng_cmd_ready[1]),
      .cmd_array_cmd(cmd_eng_cmd[1]),
      .array_cmd_done_valid(eng_done_valid[1]),
      .array_cmd_done(eng_cmd_done[1]),
      .cmd_array_abort(eng_abort[1]),
      .array_cmd_idle(eng_idle[1]),
      .cmd_vq_cmd_valid(eng_cmd_valid[2]),
      .vq_cmd_cmd_ready(eng_cmd_ready[2]),
      .cmd_vq_cmd(cmd_eng_cmd[2]),
      .vq_cmd_done_valid(eng_done_valid[2]),
      .vq_cmd_done(eng_cmd_done[2]),
      .cmd_vq_abort(eng_abort[2]),
      .vq_cmd_idle(eng_idle[2])
  );

  // Flatten the channels
  assign ar_id = cmd_mux_ar.id;
  assign ar_addr = cmd_mux_ar.addr;
  assign ar_len = cmd_mux_ar.len;
  assign ar_size = cmd_mux_ar.size;
  assign ar_burst = cmd_mux_ar.burst;
  assign mux_cmd_r.id = r_id;
  assign mux_cmd_r.data = r_data;
  assign mux_cmd_r.resp = r_resp;
  assign mux_cmd_r.last = r_last;
  assign aw_id = cmd_mux_aw.id;
  assign aw_addr = cmd_mux_aw.addr;
  assign aw_len = cmd_mux_aw.len;
  assign aw_size = cmd_mux_aw.size;
  assign aw_burst = cmd_mux_aw.burst;
  assign w_data = cmd_mux_w.data;
  assign w_strb = cmd_mux_w.strb;
  assign w_last = cmd_mux_w.last;
  assign mux_cmd_b.id = b_id;
  assign mux_cmd_b.resp = b_resp;

  for (genvar q = 0; q < QUEUES; q++) begin : g_eng
    assign eng_cmd_index[q] = cmd_eng_cmd[q].index;
    assign eng_cmd_seed[q] = cmd_eng_cmd[q].seed;
    assign eng_cmd_desc[q] = cmd_eng_cmd[q].desc;
    assign eng_cmd_done[q].index = eng_done_index[q];
    assign eng_cmd_done[q].error = eng_done_error[q];
    assign eng_cmd_done[q].code = dv_err_e'(eng_done_code[q]);
    assign eng_cmd_done[q].fault_addr = eng_done_addr[q];
    assign eng_cmd_done[q].flags = eng_done_flags[q];
  end

  assign stopped   = cmd_regs_stopped;
  assign sem_count = u_cmd.sem_count;

endmodule

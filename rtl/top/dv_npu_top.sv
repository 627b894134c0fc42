// Davit-NPU top level

module dv_npu_top
  import dv_pkg::AXI_ADDR_W;
  import dv_pkg::AXI_DATA_W;
  import dv_pkg::AXI_STRB_W;
  import dv_pkg::AXI_ID_W;
  import dv_pkg::AXI_LEN_W;
  import dv_pkg::REG_ADDR_W;
  import dv_pkg::REG_DATA_W;
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_A0;
  import dv_pkg::SPM_PORT_A_SECOND0;
  import dv_pkg::SPM_PORT_B0;
  import dv_pkg::SPM_PORT_RELOAD;
  import dv_pkg::SPM_PORT_RELOAD_SECOND;
  import dv_pkg::SPM_PORT_DRAIN;
  import dv_pkg::SPM_PORT_DRAIN_SECOND;
  import dv_pkg::SPM_PORT_VQ_RD0;
  import dv_pkg::SPM_PORT_VQ_WR0;
  import dv_pkg::SPM_PORT_DMA_RD0;
  import dv_pkg::SPM_PORT_DMA_WR0;
  import dv_pkg::dv_axi_ax_t;
  import dv_pkg::dv_axi_w_t;
  import dv_pkg::dv_axi_r_t;
  import dv_pkg::dv_axi_b_t;
  import dv_pkg::dv_eng_cmd_t;
  import dv_pkg::dv_eng_done_t;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::dv_spm_rsp_t;
  import dv_cmd_pkg::RING_IDX_W;
  import dv_cmd_pkg::RING_LOG2_W;
  import dv_cmd_pkg::RETIRE_W;
  import dv_cmd_pkg::dv_cmd_irq_t;
  import dv_cmd_pkg::dv_cmd_err_t;
#(
    parameter bit          TRAINING   = 1'b0,
    parameter int unsigned ROWS       = dv_pkg::ROWS,
    parameter int unsigned COLS       = dv_pkg::COLS,
    parameter int unsigned BANKS      = dv_pkg::BANKS,
    parameter int unsigned BANK_WORDS = dv_pkg::BANK_WORDS
) (
    input logic clk,
    input logic rst_n,

    // AXI4 master
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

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

    // Interrupt
    output logic irq
);

  localparam int unsigned VQ_RD_PORTS = 4;
  localparam int unsigned VQ_WR_PORTS = 2;
  localparam int unsigned DMA_PORTS = 2;

  logic rst_sync_n;

  // Register block and command processor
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
  logic array_regs_step;

  // Command processor to the mux
  dv_axi_ax_t cmd_mux_ar;
  logic cmd_mux_ar_valid;
  logic mux_cmd_ar_ready;
  dv_axi_r_t mux_cmd_r;
  logic mux_cmd_r_valid;
  logic cmd_mux_r_ready;
  dv_axi_ax_t cmd_mux_aw;
  logic cmd_mux_aw_valid;
  logic mux_cmd_aw_ready;
  dv_axi_w_t cmd_mux_w;
  logic cmd_mux_w_valid;
  logic mux_cmd_w_ready;
  dv_axi_b_t mux_cmd_b;
  logic mux_cmd_b_valid;
  logic cmd_mux_b_ready;

  // DMA to the mux
  dv_axi_ax_t dma_mux_ar;
  logic dma_mux_ar_valid;
  logic mux_dma_ar_ready;
  dv_axi_r_t mux_dma_r;
  logic mux_dma_r_valid;
  logic dma_mux_r_ready;
  dv_axi_ax_t dma_mux_aw;
  logic dma_mux_aw_valid;
  logic mux_dma_aw_ready;
  dv_axi_w_t dma_mux_w;
  logic dma_mux_w_valid;
  logic mux_dma_w_ready;
  dv_axi_b_t mux_dma_b;
  logic mux_dma_b_valid;
  logic dma_mux_b_ready;

  // Array result writes to the mux
  dv_axi_ax_t drain_mux_aw;
  logic drain_mux_aw_valid;
  logic mux_drain_aw_ready;
  dv_axi_w_t drain_mux_w;
  logic drain_mux_w_valid;
  logic mux_drain_w_ready;
  dv_axi_b_t mux_drain_b;
  logic mux_drain_b_valid;
  logic drain_mux_b_ready;

  // Mux to the AXI4 master port
  dv_axi_ax_t mux_axi_ar;
  logic mux_axi_ar_valid;
  dv_axi_r_t axi_mux_r;
  dv_axi_ax_t mux_axi_aw;
  logic mux_axi_aw_valid;
  dv_axi_w_t mux_axi_w;
  logic mux_axi_w_valid;
  dv_axi_b_t axi_mux_b;
  logic mux_axi_r_ready;
  logic mux_axi_b_ready;

  // Engines
  logic cmd_dma_cmd_valid;
  logic dma_cmd_cmd_ready;
  dv_eng_cmd_t cmd_dma_cmd;
  logic dma_cmd_done_valid;
  dv_eng_done_t dma_cmd_done;
  logic cmd_dma_abort;
  logic dma_cmd_idle;
  logic cmd_array_cmd_valid;
  logic array_cmd_cmd_ready;
  dv_eng_cmd_t cmd_array_cmd;
  logic array_cmd_done_valid;
  dv_eng_done_t array_cmd_done;
  logic cmd_array_abort;
  logic array_cmd_idle;
  logic cmd_vq_cmd_valid;
  logic vq_cmd_cmd_ready;
  dv_eng_cmd_t cmd_vq_cmd;
  logic vq_cmd_done_valid;
  dv_eng_done_t vq_cmd_done;
  logic cmd_vq_abort;
  logic vq_cmd_idle;

  // Scratchpad ports
  logic [SPM_PORTS-1:0] port_spm_valid;
  logic [SPM_PORTS-1:0] spm_port_ready;
  dv_spm_req_t port_spm_req[SPM_PORTS];
  dv_spm_rsp_t spm_port_rsp[SPM_PORTS];
  logic [ROWS-1:0] array_spm_a_valid;
  logic [ROWS-1:0] spm_array_a_ready;
  dv_spm_req_t array_spm_a_req[ROWS];
  dv_spm_rsp_t spm_array_a_rsp[ROWS];
  logic [COLS-1:0] array_spm_b_valid;
  logic [COLS-1:0] spm_array_b_ready;
  dv_spm_req_t array_spm_b_req[COLS];
  dv_spm_rsp_t spm_array_b_rsp[COLS];
  logic array_spm_reload_valid;
  logic spm_array_reload_ready;
  dv_spm_req_t array_spm_reload_req;
  dv_spm_rsp_t spm_array_reload_rsp;
  logic array_spm_drain_valid;
  logic spm_array_drain_ready;
  dv_spm_req_t array_spm_drain_req;
  dv_spm_rsp_t spm_array_drain_rsp;
  logic [VQ_RD_PORTS-1:0] vq_spm_rd_valid;
  logic [VQ_RD_PORTS-1:0] spm_vq_rd_ready;
  dv_spm_req_t vq_spm_rd_req[VQ_RD_PORTS];
  dv_spm_rsp_t spm_vq_rd_rsp[VQ_RD_PORTS];
  logic [VQ_WR_PORTS-1:0] vq_spm_wr_valid;
  logic [VQ_WR_PORTS-1:0] spm_vq_wr_ready;
  dv_spm_req_t vq_spm_wr_req[VQ_WR_PORTS];
  dv_spm_rsp_t spm_vq_wr_rsp[VQ_WR_PORTS];
  dv_spm_req_t [DMA_PORTS-1:0] dma_spm_wr_req;
  logic [DMA_PORTS-1:0] dma_spm_wr_req_valid;
  logic [DMA_PORTS-1:0] spm_dma_wr_req_ready;
  dv_spm_rsp_t [DMA_PORTS-1:0] spm_dma_wr_rsp;
  dv_spm_req_t [DMA_PORTS-1:0] dma_spm_rd_req;
  logic [DMA_PORTS-1:0] dma_spm_rd_req_valid;
  logic [DMA_PORTS-1:0] spm_dma_rd_req_ready;
  dv_spm_rsp_t [DMA_PORTS-1:0] spm_dma_rd_rsp;

  // Second A, reload and drain ports of the array
  logic [ROWS-1:0] array_spm_a_second_valid;
  dv_spm_req_t array_spm_a_second_req[ROWS];
  logic array_spm_reload_second_valid;
  dv_spm_req_t array_spm_reload_second_req;
  logic array_spm_drain_second_valid;
  dv_spm_req_t array_spm_drain_second_req;
  logic [ROWS-1:0] spm_array_a_second_ready;
  dv_spm_rsp_t spm_array_a_second_rsp[ROWS];
  logic spm_array_reload_second_ready;
  dv_spm_rsp_t spm_array_reload_second_rsp;
  logic spm_array_drain_second_ready;
  dv_spm_rsp_t spm_array_drain_second_rsp;

  // Reset synchronizer
  dv_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Register block
  dv_regs #(
      .TRAINING(TRAINING),
      .ROWS(ROWS),
      .COLS(COLS),
      .BANKS(BANKS)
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
      .array_regs_step(array_regs_step)
  );

  // Command processor
  dv_cmd #(
      .TRAINING(TRAINING),
      .BANKS(BANKS),
      .BANK_WORDS(BANK_WORDS)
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
      .cmd_mux_ar_valid(cmd_mux_ar_valid),
      .mux_cmd_ar_ready(mux_cmd_ar_ready),
      .mux_cmd_r(mux_cmd_r),
      .mux_cmd_r_valid(mux_cmd_r_valid),
      .cmd_mux_r_ready(cmd_mux_r_ready),
      .cmd_mux_aw(cmd_mux_aw),
      .cmd_mux_aw_valid(cmd_mux_aw_valid),
      .mux_cmd_aw_ready(mux_cmd_aw_ready),
      .cmd_mux_w(cmd_mux_w),
      .cmd_mux_w_valid(cmd_mux_w_valid),
      .mux_cmd_w_ready(mux_cmd_w_ready),
      .mux_cmd_b(mux_cmd_b),
      .mux_cmd_b_valid(mux_cmd_b_valid),
      .cmd_mux_b_ready(cmd_mux_b_ready),
      .cmd_dma_cmd_valid(cmd_dma_cmd_valid),
      .dma_cmd_cmd_ready(dma_cmd_cmd_ready),
      .cmd_dma_cmd(cmd_dma_cmd),
      .dma_cmd_done_valid(dma_cmd_done_valid),
      .dma_cmd_done(dma_cmd_done),
      .cmd_dma_abort(cmd_dma_abort),
      .dma_cmd_idle(dma_cmd_idle),
      .cmd_array_cmd_valid(cmd_array_cmd_valid),
      .array_cmd_cmd_ready(array_cmd_cmd_ready),
      .cmd_array_cmd(cmd_array_cmd),
      .array_cmd_done_valid(array_cmd_done_valid),
      .array_cmd_done(array_cmd_done),
      .cmd_array_abort(cmd_array_abort),
      .array_cmd_idle(array_cmd_idle),
      .cmd_vq_cmd_valid(cmd_vq_cmd_valid),
      .vq_cmd_cmd_ready(vq_cmd_cmd_ready),
      .cmd_vq_cmd(cmd_vq_cmd),
      .vq_cmd_done_valid(vq_cmd_done_valid),
      .vq_cmd_done(vq_cmd_done),
      .cmd_vq_abort(cmd_vq_abort),
      .vq_cmd_idle(vq_cmd_idle)
  );

  // AXI master mux
  dv_axi_mux #(
      .TRAINING(TRAINING)
  ) u_axi_mux (
      .clk(clk),
      .rst_n(rst_sync_n),
      .dma_mux_ar(dma_mux_ar),
      .dma_mux_ar_valid(dma_mux_ar_valid),
      .mux_dma_ar_ready(mux_dma_ar_ready),
      .mux_dma_r(mux_dma_r),
      .mux_dma_r_valid(mux_dma_r_valid),
      .dma_mux_r_ready(dma_mux_r_ready),
      .dma_mux_aw(dma_mux_aw),
      .dma_mux_aw_valid(dma_mux_aw_valid),
      .mux_dma_aw_ready(mux_dma_aw_ready),
      .dma_mux_w(dma_mux_w),
      .dma_mux_w_valid(dma_mux_w_valid),
      .mux_dma_w_ready(mux_dma_w_ready),
      .mux_dma_b(mux_dma_b),
      .mux_dma_b_valid(mux_dma_b_valid),
      .dma_mux_b_ready(dma_mux_b_ready),
      .cmd_mux_ar(cmd_mux_ar),
      .cmd_mux_ar_valid(cmd_mux_ar_valid),
      .mux_cmd_ar_ready(mux_cmd_ar_ready),
      .mux_cmd_r(mux_cmd_r),
      .mux_cmd_r_valid(mux_cmd_r_valid),
      .cmd_mux_r_ready(cmd_mux_r_ready),
      .cmd_mux_aw(cmd_mux_aw),
      .cmd_mux_aw_valid(cmd_mux_aw_valid),
      .mux_cmd_aw_ready(mux_cmd_aw_ready),
      .cmd_mux_w(cmd_mux_w),
      .cmd_mux_w_valid(cmd_mux_w_valid),
      .mux_cmd_w_ready(mux_cmd_w_ready),
      .mux_cmd_b(mux_cmd_b),
      .mux_cmd_b_valid(mux_cmd_b_valid),
      .cmd_mux_b_ready(cmd_mux_b_ready),
      .drain_mux_aw(drain_mux_aw),
      .drain_mux_aw_valid(drain_mux_aw_valid),
      .mux_drain_aw_ready(mux_drain_aw_ready),
      .drain_mux_w(drain_mux_w),
      .drain_mux_w_valid(drain_mux_w_valid),
      .mux_drain_w_ready(mux_drain_w_ready),
      .mux_drain_b(mux_drain_b),
      .mux_drain_b_valid(mux_drain_b_valid),
      .drain_mux_b_ready(drain_mux_b_ready),
      .mux_axi_ar(mux_axi_ar),
      .mux_axi_ar_valid(mux_axi_ar_valid),
      .axi_mux_ar_ready(m_axi_arready),
      .axi_mux_r(axi_mux_r),
      .axi_mux_r_valid(m_axi_rvalid),
      .mux_axi_r_ready(mux_axi_r_ready),
      .mux_axi_aw(mux_axi_aw),
      .mux_axi_aw_valid(mux_axi_aw_valid),
      .axi_mux_aw_ready(m_axi_awready),
      .mux_axi_w(mux_axi_w),
      .mux_axi_w_valid(mux_axi_w_valid),
      .axi_mux_w_ready(m_axi_wready),
      .axi_mux_b(axi_mux_b),
      .axi_mux_b_valid(m_axi_bvalid),
      .mux_axi_b_ready(mux_axi_b_ready)
  );

  // DMA engine
  dv_dma u_dma (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_dma_cmd_valid(cmd_dma_cmd_valid),
      .dma_cmd_cmd_ready(dma_cmd_cmd_ready),
      .cmd_dma_cmd(cmd_dma_cmd),
      .dma_cmd_done_valid(dma_cmd_done_valid),
      .dma_cmd_done(dma_cmd_done),
      .cmd_dma_abort(cmd_dma_abort),
      .dma_cmd_idle(dma_cmd_idle),
      .dma_mux_ar(dma_mux_ar),
      .dma_mux_ar_valid(dma_mux_ar_valid),
      .mux_dma_ar_ready(mux_dma_ar_ready),
      .mux_dma_r(mux_dma_r),
      .mux_dma_r_valid(mux_dma_r_valid),
      .dma_mux_r_ready(dma_mux_r_ready),
      .dma_mux_aw(dma_mux_aw),
      .dma_mux_aw_valid(dma_mux_aw_valid),
      .mux_dma_aw_ready(mux_dma_aw_ready),
      .dma_mux_w(dma_mux_w),
      .dma_mux_w_valid(dma_mux_w_valid),
      .mux_dma_w_ready(mux_dma_w_ready),
      .mux_dma_b(mux_dma_b),
      .mux_dma_b_valid(mux_dma_b_valid),
      .dma_mux_b_ready(dma_mux_b_ready),
      .dma_spm_wr_req(dma_spm_wr_req),
      .dma_spm_wr_req_valid(dma_spm_wr_req_valid),
      .spm_dma_wr_req_ready(spm_dma_wr_req_ready),
      .spm_dma_wr_rsp(spm_dma_wr_rsp),
      .dma_spm_rd_req(dma_spm_rd_req),
      .dma_spm_rd_req_valid(dma_spm_rd_req_valid),
      .spm_dma_rd_req_ready(spm_dma_rd_req_ready),
      .spm_dma_rd_rsp(spm_dma_rd_rsp)
  );

  // Operand streamers and array
  dv_array #(
      .ROWS(ROWS),
      .COLS(COLS),
      .TRAINING(TRAINING)
  ) u_array (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_array_cmd_valid(cmd_array_cmd_valid),
      .array_cmd_cmd_ready(array_cmd_cmd_ready),
      .cmd_array_cmd(cmd_array_cmd),
      .array_cmd_done_valid(array_cmd_done_valid),
      .array_cmd_done(array_cmd_done),
      .cmd_array_abort(cmd_array_abort),
      .array_cmd_idle(array_cmd_idle),
      .array_spm_a_valid(array_spm_a_valid),
      .spm_array_a_ready(spm_array_a_ready),
      .array_spm_a_req(array_spm_a_req),
      .spm_array_a_rsp(spm_array_a_rsp),
      .array_spm_a_second_valid(array_spm_a_second_valid),
      .spm_array_a_second_ready(spm_array_a_second_ready),
      .array_spm_a_second_req(array_spm_a_second_req),
      .spm_array_a_second_rsp(spm_array_a_second_rsp),
      .array_spm_b_valid(array_spm_b_valid),
      .spm_array_b_ready(spm_array_b_ready),
      .array_spm_b_req(array_spm_b_req),
      .spm_array_b_rsp(spm_array_b_rsp),
      .array_spm_reload_valid(array_spm_reload_valid),
      .spm_array_reload_ready(spm_array_reload_ready),
      .array_spm_reload_req(array_spm_reload_req),
      .spm_array_reload_rsp(spm_array_reload_rsp),
      .array_spm_reload_second_valid(array_spm_reload_second_valid),
      .spm_array_reload_second_ready(spm_array_reload_second_ready),
      .array_spm_reload_second_req(array_spm_reload_second_req),
      .spm_array_reload_second_rsp(spm_array_reload_second_rsp),
      .array_spm_drain_valid(array_spm_drain_valid),
      .spm_array_drain_ready(spm_array_drain_ready),
      .array_spm_drain_req(array_spm_drain_req),
      .spm_array_drain_rsp(spm_array_drain_rsp),
      .array_spm_drain_second_valid(array_spm_drain_second_valid),
      .spm_array_drain_second_ready(spm_array_drain_second_ready),
      .array_spm_drain_second_req(array_spm_drain_second_req),
      .spm_array_drain_second_rsp(spm_array_drain_second_rsp),
      .array_mux_aw_valid(drain_mux_aw_valid),
      .mux_array_aw_ready(mux_drain_aw_ready),
      .array_mux_aw(drain_mux_aw),
      .array_mux_w_valid(drain_mux_w_valid),
      .mux_array_w_ready(mux_drain_w_ready),
      .array_mux_w(drain_mux_w),
      .mux_array_b_valid(mux_drain_b_valid),
      .array_mux_b_ready(drain_mux_b_ready),
      .mux_array_b(mux_drain_b),
      .array_regs_step(array_regs_step)
  );

  // Vector unit and quantizer
  dv_vq #(
      .TRAINING (TRAINING),
      .SPM_BANKS(BANKS)
  ) u_vq (
      .clk(clk),
      .rst_n(rst_sync_n),
      .cmd_vq_cmd_valid(cmd_vq_cmd_valid),
      .vq_cmd_cmd_ready(vq_cmd_cmd_ready),
      .cmd_vq_cmd(cmd_vq_cmd),
      .vq_cmd_done_valid(vq_cmd_done_valid),
      .vq_cmd_done(vq_cmd_done),
      .cmd_vq_abort(cmd_vq_abort),
      .vq_cmd_idle(vq_cmd_idle),
      .vq_spm_rd_valid(vq_spm_rd_valid),
      .spm_vq_rd_ready(spm_vq_rd_ready),
      .vq_spm_rd_req(vq_spm_rd_req),
      .spm_vq_rd_rsp(spm_vq_rd_rsp),
      .vq_spm_wr_valid(vq_spm_wr_valid),
      .spm_vq_wr_ready(spm_vq_wr_ready),
      .vq_spm_wr_req(vq_spm_wr_req),
      .spm_vq_wr_rsp(spm_vq_wr_rsp)
  );

  // Scratchpad
  dv_spm #(
      .BANKS(BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_spm (
      .clk(clk),
      .rst_n(rst_sync_n),
      .port_spm_valid(port_spm_valid),
      .spm_port_ready(spm_port_ready),
      .port_spm_req(port_spm_req),
      .spm_port_rsp(spm_port_rsp)
  );

  // Scratchpad port map; ports of a reduced array beyond ROWS or COLS stay idle
  always_comb begin
    port_spm_valid = '0;
    for (int p = 0; p < SPM_PORTS; p++) begin
      port_spm_req[p] = '0;
    end
    for (int r = 0; r < ROWS; r++) begin
      port_spm_valid[SPM_PORT_A0+r] = array_spm_a_valid[r];
      port_spm_req[SPM_PORT_A0+r] = array_spm_a_req[r];
      port_spm_valid[SPM_PORT_A_SECOND0+r] = array_spm_a_second_valid[r];
      port_spm_req[SPM_PORT_A_SECOND0+r] = array_spm_a_second_req[r];
    end
    for (int c = 0; c < COLS; c++) begin
      port_spm_valid[SPM_PORT_B0+c] = array_spm_b_valid[c];
      port_spm_req[SPM_PORT_B0+c]   = array_spm_b_req[c];
    end
    port_spm_valid[SPM_PORT_RELOAD] = array_spm_reload_valid;
    port_spm_req[SPM_PORT_RELOAD] = array_spm_reload_req;
    port_spm_valid[SPM_PORT_DRAIN] = array_spm_drain_valid;
    port_spm_req[SPM_PORT_DRAIN] = array_spm_drain_req;
    port_spm_valid[SPM_PORT_RELOAD_SECOND] = array_spm_reload_second_valid;
    port_spm_req[SPM_PORT_RELOAD_SECOND] = array_spm_reload_second_req;
    port_spm_valid[SPM_PORT_DRAIN_SECOND] = array_spm_drain_second_valid;
    port_spm_req[SPM_PORT_DRAIN_SECOND] = array_spm_drain_second_req;
    for (int v = 0; v < VQ_RD_PORTS; v++) begin
      port_spm_valid[SPM_PORT_VQ_RD0+v] = vq_spm_rd_valid[v];
      port_spm_req[SPM_PORT_VQ_RD0+v]   = vq_spm_rd_req[v];
    end
    for (int v = 0; v < VQ_WR_PORTS; v++) begin
      port_spm_valid[SPM_PORT_VQ_WR0+v] = vq_spm_wr_valid[v];
      port_spm_req[SPM_PORT_VQ_WR0+v]   = vq_spm_wr_req[v];
    end
    for (int d = 0; d < DMA_PORTS; d++) begin
      port_spm_valid[SPM_PORT_DMA_RD0+d] = dma_spm_rd_req_valid[d];
      port_spm_req[SPM_PORT_DMA_RD0+d]   = dma_spm_rd_req[d];
      port_spm_valid[SPM_PORT_DMA_WR0+d] = dma_spm_wr_req_valid[d];
      port_spm_req[SPM_PORT_DMA_WR0+d]   = dma_spm_wr_req[d];
    end
  end

  always_comb begin
    for (int r = 0; r < ROWS; r++) begin
      spm_array_a_ready[r] = spm_port_ready[SPM_PORT_A0+r];
      spm_array_a_rsp[r] = spm_port_rsp[SPM_PORT_A0+r];
      spm_array_a_second_ready[r] = spm_port_ready[SPM_PORT_A_SECOND0+r];
      spm_array_a_second_rsp[r] = spm_port_rsp[SPM_PORT_A_SECOND0+r];
    end
    for (int c = 0; c < COLS; c++) begin
      spm_array_b_ready[c] = spm_port_ready[SPM_PORT_B0+c];
      spm_array_b_rsp[c]   = spm_port_rsp[SPM_PORT_B0+c];
    end
    spm_array_reload_ready = spm_port_ready[SPM_PORT_RELOAD];
    spm_array_reload_rsp = spm_port_rsp[SPM_PORT_RELOAD];
    spm_array_drain_ready = spm_port_ready[SPM_PORT_DRAIN];
    spm_array_drain_rsp = spm_port_rsp[SPM_PORT_DRAIN];
    spm_array_reload_second_ready = spm_port_ready[SPM_PORT_RELOAD_SECOND];
    spm_array_reload_second_rsp = spm_port_rsp[SPM_PORT_RELOAD_SECOND];
    spm_array_drain_second_ready = spm_port_ready[SPM_PORT_DRAIN_SECOND];
    spm_array_drain_second_rsp = spm_port_rsp[SPM_PORT_DRAIN_SECOND];
    for (int v = 0; v < VQ_RD_PORTS; v++) begin
      spm_vq_rd_ready[v] = spm_port_ready[SPM_PORT_VQ_RD0+v];
      spm_vq_rd_rsp[v]   = spm_port_rsp[SPM_PORT_VQ_RD0+v];
    end
    for (int v = 0; v < VQ_WR_PORTS; v++) begin
      spm_vq_wr_ready[v] = spm_port_ready[SPM_PORT_VQ_WR0+v];
      spm_vq_wr_rsp[v]   = spm_port_rsp[SPM_PORT_VQ_WR0+v];
    end
    for (int d = 0; d < DMA_PORTS; d++) begin
      spm_dma_rd_req_ready[d] = spm_port_ready[SPM_PORT_DMA_RD0+d];
      spm_dma_rd_rsp[d] = spm_port_rsp[SPM_PORT_DMA_RD0+d];
      spm_dma_wr_req_ready[d] = spm_port_ready[SPM_PORT_DMA_WR0+d];
      spm_dma_wr_rsp[d] = spm_port_rsp[SPM_PORT_DMA_WR0+d];
    end
  end


  // Flatten the AXI4 master port
  assign m_axi_awid = mux_axi_aw.id;
  assign m_axi_awaddr = mux_axi_aw.addr;
  assign m_axi_awlen = mux_axi_aw.len;
  assign m_axi_awsize = mux_axi_aw.size;
  assign m_axi_awburst = mux_axi_aw.burst;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_awvalid = mux_axi_aw_valid;
  assign m_axi_wdata = mux_axi_w.data;
  assign m_axi_wstrb = mux_axi_w.strb;
  assign m_axi_wlast = mux_axi_w.last;
  assign m_axi_wvalid = mux_axi_w_valid;
  assign axi_mux_b.id = m_axi_bid;
  assign axi_mux_b.resp = m_axi_bresp;
  assign m_axi_bready = mux_axi_b_ready;
  assign m_axi_arid = mux_axi_ar.id;
  assign m_axi_araddr = mux_axi_ar.addr;
  assign m_axi_arlen = mux_axi_ar.len;
  assign m_axi_arsize = mux_axi_ar.size;
  assign m_axi_arburst = mux_axi_ar.burst;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_arvalid = mux_axi_ar_valid;
  assign axi_mux_r.id = m_axi_rid;
  assign axi_mux_r.data = m_axi_rdata;
  assign axi_mux_r.resp = m_axi_rresp;
  assign axi_mux_r.last = m_axi_rlast;
  assign m_axi_rready = mux_axi_r_ready;

endmodule

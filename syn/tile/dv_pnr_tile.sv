// Reduced array and scratchpad tile for layout

module dv_pnr_tile
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_A0;
  import dv_pkg::SPM_PORT_A_SECOND0;
  import dv_pkg::SPM_PORT_B0;
  import dv_pkg::SPM_PORT_RELOAD;
  import dv_pkg::SPM_PORT_RELOAD_SECOND;
  import dv_pkg::SPM_PORT_DRAIN;
  import dv_pkg::SPM_PORT_DRAIN_SECOND;
  import dv_pkg::SPM_PORT_DMA_RD0;
  import dv_pkg::SPM_PORT_DMA_WR0;
  import dv_pkg::dv_eng_cmd_t;
  import dv_pkg::dv_eng_done_t;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::dv_spm_rsp_t;
  import dv_pkg::dv_axi_ax_t;
  import dv_pkg::dv_axi_w_t;
  import dv_pkg::dv_axi_b_t;
#(
    parameter int unsigned ROWS       = 4,
    parameter int unsigned COLS       = 2,
    parameter int unsigned BANKS      = 4,
    parameter int unsigned BANK_WORDS = 256,
    parameter bit          TRAINING   = 1'b1
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cmd_array_cmd_valid,
    output logic         array_cmd_cmd_ready,
    input  dv_eng_cmd_t  cmd_array_cmd,
    output logic         array_cmd_done_valid,
    output dv_eng_done_t array_cmd_done,
    input  logic         cmd_array_abort,
    output logic         array_cmd_idle,
    input  logic         dma_spm_rd_valid,
    output logic         spm_dma_rd_ready,
    input  dv_spm_req_t  dma_spm_rd_req,
    output dv_spm_rsp_t  spm_dma_rd_rsp,
    input  logic         dma_spm_wr_valid,
    output logic         spm_dma_wr_ready,
    input  dv_spm_req_t  dma_spm_wr_req,
    output dv_spm_rsp_t  spm_dma_wr_rsp,
    // Result stores leave the tile, so no array input is left undriven
    output logic         array_mux_aw_valid,
    input  logic         mux_array_aw_ready,
    output dv_axi_ax_t   array_mux_aw,
    output logic         array_mux_w_valid,
    input  logic         mux_array_w_ready,
    output dv_axi_w_t    array_mux_w,
    input  logic         mux_array_b_valid,
    output logic         array_mux_b_ready,
    input  dv_axi_b_t    mux_array_b,
    output logic         array_regs_step
);

  logic        [     ROWS-1:0] array_spm_a_valid;
  logic        [     ROWS-1:0] spm_array_a_ready;
  dv_spm_req_t                 array_spm_a_req               [     ROWS];
  dv_spm_rsp_t                 spm_array_a_rsp               [     ROWS];
  logic        [     ROWS-1:0] array_spm_a_second_valid;
  logic        [     ROWS-1:0] spm_array_a_second_ready;
  dv_spm_req_t                 array_spm_a_second_req        [     ROWS];
  dv_spm_rsp_t                 spm_array_a_second_rsp        [     ROWS];
  logic        [     COLS-1:0] array_spm_b_valid;
  logic        [     COLS-1:0] spm_array_b_ready;
  dv_spm_req_t                 array_spm_b_req               [     COLS];
  dv_spm_rsp_t                 spm_array_b_rsp               [     COLS];
  logic                        array_spm_reload_valid;
  dv_spm_req_t                 array_spm_reload_req;
  logic                        array_spm_reload_second_valid;
  dv_spm_req_t                 array_spm_reload_second_req;
  logic                        array_spm_drain_valid;
  dv_spm_req_t                 array_spm_drain_req;
  logic                        array_spm_drain_second_valid;
  dv_spm_req_t                 array_spm_drain_second_req;
  logic        [SPM_PORTS-1:0] port_spm_valid;
  logic        [SPM_PORTS-1:0] spm_port_ready;
  dv_spm_req_t                 port_spm_req                  [SPM_PORTS];
  dv_spm_rsp_t                 spm_port_rsp                  [SPM_PORTS];

  // Array
  dv_array #(
      .ROWS    (ROWS),
      .COLS    (COLS),
      .TRAINING(TRAINING)
  ) u_array (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cmd_array_cmd_valid          (cmd_array_cmd_valid),
      .array_cmd_cmd_ready          (array_cmd_cmd_ready),
      .cmd_array_cmd                (cmd_array_cmd),
      .array_cmd_done_valid         (array_cmd_done_valid),
      .array_cmd_done               (array_cmd_done),
      .cmd_array_abort              (cmd_array_abort),
      .array_cmd_idle               (array_cmd_idle),
      .array_spm_a_valid            (array_spm_a_valid),
      .spm_array_a_ready            (spm_array_a_ready),
      .array_spm_a_req              (array_spm_a_req),
      .spm_array_a_rsp              (spm_array_a_rsp),
      .array_spm_a_second_valid     (array_spm_a_second_valid),
      .spm_array_a_second_ready     (spm_array_a_second_ready),
      .array_spm_a_second_req       (array_spm_a_second_req),
      .spm_array_a_second_rsp       (spm_array_a_second_rsp),
      .array_spm_b_valid            (array_spm_b_valid),
      .spm_array_b_ready            (spm_array_b_ready),
      .array_spm_b_req              (array_spm_b_req),
      .spm_array_b_rsp              (spm_array_b_rsp),
      .array_spm_reload_valid       (array_spm_reload_valid),
      .spm_array_reload_ready       (spm_port_ready[SPM_PORT_RELOAD]),
      .array_spm_reload_req         (array_spm_reload_req),
      .spm_array_reload_rsp         (spm_port_rsp[SPM_PORT_RELOAD]),
      .array_spm_reload_second_valid(array_spm_reload_second_valid),
      .spm_array_reload_second_ready(spm_port_ready[SPM_PORT_RELOAD_SECOND]),
      .array_spm_reload_second_req  (array_spm_reload_second_req),
      .spm_array_reload_second_rsp  (spm_port_rsp[SPM_PORT_RELOAD_SECOND]),
      .array_spm_drain_valid        (array_spm_drain_valid),
      .spm_array_drain_ready        (spm_port_ready[SPM_PORT_DRAIN]),
      .array_spm_drain_req          (array_spm_drain_req),
      .spm_array_drain_rsp          (spm_port_rsp[SPM_PORT_DRAIN]),
      .array_spm_drain_second_valid (array_spm_drain_second_valid),
      .spm_array_drain_second_ready (spm_port_ready[SPM_PORT_DRAIN_SECOND]),
      .array_spm_drain_second_req   (array_spm_drain_second_req),
      .spm_array_drain_second_rsp   (spm_port_rsp[SPM_PORT_DRAIN_SECOND]),
      .array_mux_aw_valid           (array_mux_aw_valid),
      .mux_array_aw_ready           (mux_array_aw_ready),
      .array_mux_aw                 (array_mux_aw),
      .array_mux_w_valid            (array_mux_w_valid),
      .mux_array_w_ready            (mux_array_w_ready),
      .array_mux_w                  (array_mux_w),
      .mux_array_b_valid            (mux_array_b_valid),
      .array_mux_b_ready            (array_mux_b_ready),
      .mux_array_b                  (mux_array_b),
      .array_regs_step              (array_regs_step)
  );

  // Scratchpad
  dv_spm #(
      .BANKS     (BANKS),
      .BANK_WORDS(BANK_WORDS)
  ) u_spm (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_spm_valid(port_spm_valid),
      .spm_port_ready(spm_port_ready),
      .port_spm_req  (port_spm_req),
      .spm_port_rsp  (spm_port_rsp)
  );

  // Route the array and one DMA read and write port; idle the rest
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
    port_spm_valid[SPM_PORT_RELOAD]        = array_spm_reload_valid;
    port_spm_req[SPM_PORT_RELOAD]          = array_spm_reload_req;
    port_spm_valid[SPM_PORT_DRAIN]         = array_spm_drain_valid;
    port_spm_req[SPM_PORT_DRAIN]           = array_spm_drain_req;
    port_spm_valid[SPM_PORT_RELOAD_SECOND] = array_spm_reload_second_valid;
    port_spm_req[SPM_PORT_RELOAD_SECOND]   = array_spm_reload_second_req;
    port_spm_valid[SPM_PORT_DRAIN_SECOND]  = array_spm_drain_second_valid;
    port_spm_req[SPM_PORT_DRAIN_SECOND]    = array_spm_drain_second_req;
    port_spm_valid[SPM_PORT_DMA_RD0]       = dma_spm_rd_valid;
    port_spm_req[SPM_PORT_DMA_RD0]         = dma_spm_rd_req;
    port_spm_valid[SPM_PORT_DMA_WR0]       = dma_spm_wr_valid;
    port_spm_req[SPM_PORT_DMA_WR0]         = dma_spm_wr_req;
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
  end

  assign spm_dma_rd_ready = spm_port_ready[SPM_PORT_DMA_RD0];
  assign spm_dma_rd_rsp   = spm_port_rsp[SPM_PORT_DMA_RD0];
  assign spm_dma_wr_ready = spm_port_ready[SPM_PORT_DMA_WR0];
  assign spm_dma_wr_rsp   = spm_port_rsp[SPM_PORT_DMA_WR0];

endmodule

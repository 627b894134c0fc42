// Array engine testbench wrapper

module dv_array_tb
  import dv_pkg::*;
#(
    parameter int unsigned ROWS     = 16,
    parameter int unsigned COLS     = 8,
    parameter bit          TRAINING = 1'b0
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        cmd_valid,
    output logic                        cmd_ready,
    input  logic [    DESC_INDEX_W-1:0] cmd_index,
    input  logic [          DESC_W-1:0] cmd_desc,
    output logic                        done_valid,
    output logic [    DESC_INDEX_W-1:0] done_index,
    output logic                        done_error,
    output logic [                 7:0] done_code,
    output logic [      AXI_ADDR_W-1:0] done_fault,
    input  logic                        abort,
    output logic                        idle,
    output logic [            ROWS-1:0] a_valid,
    input  logic [            ROWS-1:0] a_ready,
    output logic [ROWS*SPM_WADDR_W-1:0] a_addr,
    input  logic [            ROWS-1:0] a_rvalid,
    input  logic [ ROWS*SPM_WORD_W-1:0] a_rdata,
    output logic [            ROWS-1:0] a_second_valid,
    input  logic [            ROWS-1:0] a_second_ready,
    output logic [ROWS*SPM_WADDR_W-1:0] a_second_addr,
    input  logic [            ROWS-1:0] a_second_rvalid,
    input  logic [ ROWS*SPM_WORD_W-1:0] a_second_rdata,
    output logic [            COLS-1:0] b_valid,
    input  logic [            COLS-1:0] b_ready,
    output logic [COLS*SPM_WADDR_W-1:0] b_addr,
    input  logic [            COLS-1:0] b_rvalid,
    input  logic [ COLS*SPM_WORD_W-1:0] b_rdata,
    output logic                        reload_valid,
    input  logic                        reload_ready,
    output logic [     SPM_WADDR_W-1:0] reload_addr,
    input  logic                        reload_rvalid,
    input  logic [      SPM_WORD_W-1:0] reload_rdata,
    output logic                        reload_second_valid,
    input  logic                        reload_second_ready,
    output logic [     SPM_WADDR_W-1:0] reload_second_addr,
    input  logic                        reload_second_rvalid,
    input  logic [      SPM_WORD_W-1:0] reload_second_rdata,
    output logic                        drain_valid,
    input  logic                        drain_ready,
    output logic [     SPM_WADDR_W-1:0] drain_addr,
    output logic                        drain_write,
    output logic [  SPM_WORD_BYTES-1:0] drain_mask,
    output logic [      SPM_WORD_W-1:0] drain_data,
    input  logic [                 1:0] drain_wdone,
    output logic                        drain_second_valid,
    input  logic                        drain_second_ready,
    output logic [     SPM_WADDR_W-1:0] drain_second_addr,
    output logic                        drain_second_write,
    output logic [  SPM_WORD_BYTES-1:0] drain_second_mask,
    output logic [      SPM_WORD_W-1:0] drain_second_data,
    input  logic [                 1:0] drain_second_wdone,
    output logic                        axi_aw_valid,
    input  logic                        axi_aw_ready,
    output logic [      AXI_ADDR_W-1:0] axi_aw_addr,
    output logic [        AXI_ID_W-1:0] axi_aw_id,
    output logic [       AXI_LEN_W-1:0] axi_aw_len,
    output logic [                 2:0] axi_aw_size,
    output logic [                 1:0] axi_aw_burst,
    output logic                        axi_w_valid,
    input  logic                        axi_w_ready,
    output logic [      AXI_DATA_W-1:0] axi_w_data,
    output logic [      AXI_STRB_W-1:0] axi_w_strb,
    output logic                        axi_w_last,
    input  logic                        axi_b_valid,
    output logic                        axi_b_ready,
    input  logic [                 1:0] axi_b_resp,
    output logic                        row0_valid,
    output logic                        row0_tile_last
);

  dv_eng_cmd_t cmd;
  dv_eng_done_t done;
  dv_spm_req_t a_req[ROWS];
  dv_spm_rsp_t a_rsp[ROWS];
  dv_spm_req_t a_second_req[ROWS];
  dv_spm_rsp_t a_second_rsp[ROWS];
  dv_spm_req_t b_req[COLS];
  dv_spm_rsp_t b_rsp[COLS];
  dv_spm_req_t reload_req;
  dv_spm_rsp_t reload_rsp;
  dv_spm_req_t reload_second_req;
  dv_spm_rsp_t reload_second_rsp;
  dv_spm_req_t drain_req;
  dv_spm_rsp_t drain_rsp;
  dv_spm_req_t drain_second_req;
  dv_spm_rsp_t drain_second_rsp;
  dv_axi_ax_t   aw;
  dv_axi_w_t    w;
  dv_axi_b_t    b;

  // Pack the command and unpack the done
  always_comb begin
    cmd       = '0;
    cmd.index = cmd_index;
    cmd.desc  = cmd_desc;
  end
  assign done_index = done.index;
  assign done_error = done.error;
  assign done_code  = done.code;
  assign done_fault = done.fault_addr;

  // Flatten the result store channels
  assign axi_aw_addr  = aw.addr;
  assign axi_aw_id    = aw.id;
  assign axi_aw_len   = aw.len;
  assign axi_aw_size  = aw.size;
  assign axi_aw_burst = aw.burst;
  assign axi_w_data   = w.data;
  assign axi_w_strb   = w.strb;
  assign axi_w_last   = w.last;
  always_comb begin
    b      = '0;
    b.id   = ID_DRAIN_WR;
    b.resp = axi_b_resp;
  end

  // Flatten the lane ports
  for (genvar i = 0; i < ROWS; i++) begin : g_a
    assign a_addr[i*SPM_WADDR_W+:SPM_WADDR_W] = a_req[i].addr;
    always_comb begin
      a_rsp[i]        = '0;
      a_rsp[i].rvalid = a_rvalid[i];
      a_rsp[i].rdata  = a_rdata[i*SPM_WORD_W+:SPM_WORD_W];
    end
  end

  for (genvar i = 0; i < ROWS; i++) begin : g_a_second
    assign a_second_addr[i*SPM_WADDR_W+:SPM_WADDR_W] = a_second_req[i].addr;
    always_comb begin
      a_second_rsp[i]        = '0;
      a_second_rsp[i].rvalid = a_second_rvalid[i];
      a_second_rsp[i].rdata  = a_second_rdata[i*SPM_WORD_W+:SPM_WORD_W];
    end
  end

  for (genvar j = 0; j < COLS; j++) begin : g_b
    assign b_addr[j*SPM_WADDR_W+:SPM_WADDR_W] = b_req[j].addr;
    always_comb begin
      b_rsp[j]        = '0;
      b_rsp[j].rvalid = b_rvalid[j];
      b_rsp[j].rdata  = b_rdata[j*SPM_WORD_W+:SPM_WORD_W];
    end
  end

  assign reload_addr = reload_req.addr;
  always_comb begin
    reload_rsp        = '0;
    reload_rsp.rvalid = reload_rvalid;
    reload_rsp.rdata  = reload_rdata;
    drain_rsp         = '0;
    drain_rsp.wdone   = drain_wdone;
  end
  assign drain_addr = drain_req.addr;
  assign drain_write = drain_req.write;
  assign drain_mask = drain_req.mask;
  assign drain_data = drain_req.data;

  assign reload_second_addr = reload_second_req.addr;
  always_comb begin
    reload_second_rsp        = '0;
    reload_second_rsp.rvalid = reload_second_rvalid;
    reload_second_rsp.rdata  = reload_second_rdata;
    drain_second_rsp         = '0;
    drain_second_rsp.wdone   = drain_second_wdone;
  end
  assign drain_second_addr  = drain_second_req.addr;
  assign drain_second_write = drain_second_req.write;
  assign drain_second_mask  = drain_second_req.mask;
  assign drain_second_data  = drain_second_req.data;

  // Row 0 markers for rate measurements
  assign row0_valid         = u_dut.skew_ctl[0][0].valid;
  assign row0_tile_last     = u_dut.skew_ctl[0][0].tile_last;

  logic array_step;

  dv_array #(
      .ROWS    (ROWS),
      .COLS    (COLS),
      .TRAINING(TRAINING)
  ) u_dut (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .cmd_array_cmd_valid          (cmd_valid),
      .array_cmd_cmd_ready          (cmd_ready),
      .cmd_array_cmd                (cmd),
      .array_cmd_done_valid         (done_valid),
      .array_cmd_done               (done),
      .cmd_array_abort              (abort),
      .array_cmd_idle               (idle),
      .array_spm_a_valid            (a_valid),
      .spm_array_a_ready            (a_ready),
      .array_spm_a_req              (a_req),
      .spm_array_a_rsp              (a_rsp),
      .array_spm_a_second_valid     (a_second_valid),
      .spm_array_a_second_ready     (a_second_ready),
      .array_spm_a_second_req       (a_second_req),
      .spm_array_a_second_rsp       (a_second_rsp),
      .array_spm_b_valid            (b_valid),
      .spm_array_b_ready            (b_ready),
      .array_spm_b_req              (b_req),
      .spm_array_b_rsp              (b_rsp),
      .array_spm_reload_valid       (reload_valid),
      .spm_array_reload_ready       (reload_ready),
      .array_spm_reload_req         (reload_req),
      .spm_array_reload_rsp         (reload_rsp),
      .array_spm_reload_second_valid(reload_second_valid),
      .spm_array_reload_second_ready(reload_second_ready),
      .array_spm_reload_second_req  (reload_second_req),
      .spm_array_reload_second_rsp  (reload_second_rsp),
      .array_spm_drain_valid        (drain_valid),
      .spm_array_drain_ready        (drain_ready),
      .array_spm_drain_req          (drain_req),
      .spm_array_drain_rsp          (drain_rsp),
      .array_spm_drain_second_valid (drain_second_valid),
      .spm_array_drain_second_ready (drain_second_ready),
      .array_spm_drain_second_req   (drain_second_req),
      .spm_array_drain_second_rsp   (drain_second_rsp),
      .array_mux_aw_valid           (axi_aw_valid),
      .mux_array_aw_ready           (axi_aw_ready),
      .array_mux_aw                 (aw),
      .array_mux_w_valid            (axi_w_valid),
      .mux_array_w_ready            (axi_w_ready),
      .array_mux_w                  (w),
      .mux_array_b_valid            (axi_b_valid),
      .array_mux_b_ready            (axi_b_ready),
      .mux_array_b                  (b),
      .array_regs_step              (array_step)
  );

endmodule

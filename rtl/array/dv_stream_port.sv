// Streamer lane read port

module dv_stream_port
  import dv_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 8,
    parameter int unsigned SCALE_DEPTH = 4,
    parameter bit SCALES = 1'b1,
    parameter bit INDICES = 1'b0,
    parameter int unsigned INDEX_DEPTH = 4,
    parameter bit SHARED = 1'b0,
    parameter int unsigned SHARED_DEPTH = 4,
    // Reservations hold the tags in flight to the sum of the depths. A power
    // of two keeps every read of the tag FIFO inside it.
    localparam int unsigned TAG_DEPTH = 2 ** $clog2(
        DATA_DEPTH + (SCALES ? SCALE_DEPTH : 0) + (INDICES ? INDEX_DEPTH : 0) + (SHARED ? SHARED_DEPTH : 0)
    ),
    localparam int unsigned TAG_W = (SHARED || INDICES) ? 2 : 1,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1),
    localparam int unsigned SCALE_COUNT_W = $clog2(SCALE_DEPTH + 1),
    localparam int unsigned INDEX_COUNT_W = $clog2(INDEX_DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           data_want,
    input  logic        [ SPM_WADDR_W-1:0] data_addr,
    output logic                           data_take,
    output logic                           data_credit,
    // Ports without scales or indices leave those sides unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                           scale_want,
    input  logic        [ SPM_WADDR_W-1:0] scale_addr,
    input  logic                           scale_defer,
    input  logic                           scale_pop,
    input  logic                           index_want,
    input  logic        [ SPM_WADDR_W-1:0] index_addr,
    input  logic                           index_defer,
    input  logic                           index_pop,
    // Only shared ports lend themselves to the transpose stage
    input  logic                           shared_valid,
    input  logic        [ SPM_WADDR_W-1:0] shared_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           scale_grant,
    output logic                           scale_take,
    output logic                           index_take,
    output logic                           shared_ready,
    output logic                           shared_rsp_valid,
    output logic                           port_spm_req_valid,
    input  logic                           spm_port_req_ready,
    output dv_spm_req_t                    port_spm_req,
    // A read port gets no write commits
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_spm_rsp_t                    spm_port_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           data_valid,
    output logic        [  SPM_WORD_W-1:0] data_word,
    input  logic                           data_pop,
    output logic        [DATA_COUNT_W-1:0] data_count,
    output logic        [DATA_COUNT_W-1:0] data_resv,
    output logic                           scale_valid,
    output logic        [  SPM_WORD_W-1:0] scale_word,
    output logic                           index_valid,
    output logic        [  SPM_WORD_W-1:0] index_word,
    output logic                           port_idle
);

  localparam logic [TAG_W-1:0] TAG_DATA = TAG_W'(0);
  localparam logic [TAG_W-1:0] TAG_SCALE = TAG_W'(1);
  localparam logic [TAG_W-1:0] TAG_SHARED = TAG_W'(2);
  localparam logic [TAG_W-1:0] TAG_INDEX = TAG_W'(3);

  logic                     req_valid_q;
  logic [  SPM_WADDR_W-1:0] req_addr_q;
  logic                     req_load;
  logic                     scale_credit;
  logic                     index_credit;
  logic                     shared_take;
  logic [ DATA_COUNT_W-1:0] data_resv_q;
  logic [SCALE_COUNT_W-1:0] scale_resv_q;
  logic [INDEX_COUNT_W-1:0] index_resv_q;

  logic                     tag_push;
  logic                     tag_out_valid;
  logic [        TAG_W-1:0] tag_out;
  logic [        TAG_W-1:0] tag_in;
  // Room is reserved before the read, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     tag_in_ready;
  logic                     data_fifo_in_ready;
  logic                     scale_fifo_in_ready;
  logic                     index_fifo_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     data_push;
  // Ports without scales or indices push none
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     scale_push;
  logic                     index_push;
  /* verilator lint_on UNUSEDSIGNAL */

  // Pick one request: scales, then indices, then data. Scales and indices of
  // a later tile wait for cycles without a data read.
  assign data_credit = (data_resv_q != DATA_COUNT_W'(DATA_DEPTH));
  assign scale_credit = SCALES && (scale_resv_q != SCALE_COUNT_W'(SCALE_DEPTH));
  assign index_credit = INDICES && (index_resv_q != INDEX_COUNT_W'(INDEX_DEPTH));
  assign req_load = !req_valid_q || spm_port_req_ready;
  // The grant leaves out the want, so that the lane can take its step from
  // it without waiting for the port's take
  assign scale_grant = SCALES && req_load && scale_credit && !(scale_defer && data_want && data_credit);
  assign scale_take = scale_grant && scale_want;
  assign index_take = INDICES && req_load && !scale_take && index_want && index_credit &&
      !(index_defer && data_want && data_credit);
  assign data_take = req_load && !scale_take && !index_take && data_want && data_credit;

  // Lend the port to the transpose stage when the lane has no read of its own
  assign shared_ready = SHARED && req_load && !(scale_want && scale_credit) && !(index_want && index_credit) &&
      !(data_want && data_credit);
  assign shared_take = shared_ready && shared_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= scale_take || index_take || data_take || shared_take;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_take) begin
      req_addr_q <= scale_addr;
    end else if (index_take) begin
      req_addr_q <= index_addr;
    end else if (data_take) begin
      req_addr_q <= data_addr;
    end else if (shared_take) begin
      req_addr_q <= shared_addr;
    end
  end

  assign port_spm_req_valid = req_valid_q;
  always_comb begin
    port_spm_req       = '0;
    port_spm_req.addr  = req_addr_q;
    port_spm_req.write = 1'b0;
  end

  // Reserve FIFO room for every read in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_resv_q  <= '0;
      scale_resv_q <= '0;
      index_resv_q <= '0;
    end else begin
      if (data_take != (data_pop && data_valid)) begin
        data_resv_q <= data_take ? data_resv_q + 1'b1 : data_resv_q - 1'b1;
      end
      if (scale_take != (scale_pop && scale_valid)) begin
        scale_resv_q <= scale_take ? scale_resv_q + 1'b1 : scale_resv_q - 1'b1;
      end
      if (index_take != (index_pop && index_valid)) begin
        index_resv_q <= index_take ? index_resv_q + 1'b1 : index_resv_q - 1'b1;
      end
    end
  end
  assign data_resv = data_resv_q;

  // Remember the kind of every read in flight
  always_comb begin
    if (scale_take) begin
      tag_in = TAG_SCALE;
    end else if (index_take) begin
      tag_in = TAG_INDEX;
    end else if (data_take) begin
      tag_in = TAG_DATA;
    end else begin
      tag_in = TAG_SHARED;
    end
  end
  assign tag_push = scale_take || index_take || data_take || shared_take;

  dv_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_push),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_out_valid),
      .out_ready(spm_port_rsp.rvalid),
      .out_data (tag_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Hand the transpose stage its words
  assign shared_rsp_valid = SHARED && spm_port_rsp.rvalid && (tag_out == TAG_SHARED);

  // Returned words
  assign data_push = spm_port_rsp.rvalid && (tag_out == TAG_DATA);
  assign scale_push = SCALES && spm_port_rsp.rvalid && (tag_out == TAG_SCALE);
  assign index_push = INDICES && spm_port_rsp.rvalid && (tag_out == TAG_INDEX);

  dv_fifo #(
      .WIDTH(SPM_WORD_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (data_push),
      .in_ready (data_fifo_in_ready),
      .in_data  (spm_port_rsp.rdata),
      .out_valid(data_valid),
      .out_ready(data_pop),
      .out_data (data_word),
      .count    (data_count)
  );

  if (SCALES) begin : g_scale
    dv_fifo #(
        .WIDTH(SPM_WORD_W),
        .DEPTH(SCALE_DEPTH)
    ) u_scale_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (scale_push),
        .in_ready (scale_fifo_in_ready),
        .in_data  (spm_port_rsp.rdata),
        .out_valid(scale_valid),
        .out_ready(scale_pop),
        .out_data (scale_word),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end else begin : g_no_scale
    assign scale_fifo_in_ready = 1'b1;
    assign scale_valid         = 1'b0;
    assign scale_word          = '0;
  end

  if (INDICES) begin : g_index
    dv_fifo #(
        .WIDTH(SPM_WORD_W),
        .DEPTH(INDEX_DEPTH)
    ) u_index_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (index_push),
        .in_ready (index_fifo_in_ready),
        .in_data  (spm_port_rsp.rdata),
        .out_valid(index_valid),
        .out_ready(index_pop),
        .out_data (index_word),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end else begin : g_no_index
    assign index_fifo_in_ready = 1'b1;
    assign index_valid         = 1'b0;
    assign index_word          = '0;
  end

  assign port_idle = !req_valid_q && !tag_out_valid && (data_resv_q == '0) && (scale_resv_q == '0) &&
      (index_resv_q == '0);

endmodule

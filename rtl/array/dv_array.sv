// Array engine

module dv_array
  import dv_pkg::dv_axi_ax_t, dv_pkg::dv_axi_w_t, dv_pkg::dv_axi_b_t, dv_pkg::dv_eng_cmd_t, dv_pkg::dv_eng_done_t,
      dv_pkg::dv_spm_req_t, dv_pkg::dv_spm_rsp_t, dv_pkg::dv_step_ctl_t, dv_pkg::dv_lane_step_t, dv_pkg::dv_a_ext_t,
      dv_pkg::SPM_WADDR_W, dv_pkg::SPM_WORD_W;
  import dv_array_pkg::*;
#(
    parameter int unsigned ROWS     = dv_pkg::ROWS,
    parameter int unsigned COLS     = dv_pkg::COLS,
    parameter bit          TRAINING = 1'b0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    cmd_array_cmd_valid,
    output logic                    array_cmd_cmd_ready,
    input  dv_eng_cmd_t             cmd_array_cmd,
    output logic                    array_cmd_done_valid,
    output dv_eng_done_t            array_cmd_done,
    input  logic                    cmd_array_abort,
    output logic                    array_cmd_idle,
    output logic         [ROWS-1:0] array_spm_a_valid,
    input  logic         [ROWS-1:0] spm_array_a_ready,
    output dv_spm_req_t             array_spm_a_req              [ROWS],
    input  dv_spm_rsp_t             spm_array_a_rsp              [ROWS],
    output logic         [ROWS-1:0] array_spm_a_second_valid,
    input  logic         [ROWS-1:0] spm_array_a_second_ready,
    output dv_spm_req_t             array_spm_a_second_req       [ROWS],
    input  dv_spm_rsp_t             spm_array_a_second_rsp       [ROWS],
    output logic         [COLS-1:0] array_spm_b_valid,
    input  logic         [COLS-1:0] spm_array_b_ready,
    output dv_spm_req_t             array_spm_b_req              [COLS],
    input  dv_spm_rsp_t             spm_array_b_rsp              [COLS],
    output logic                    array_spm_reload_valid,
    input  logic                    spm_array_reload_ready,
    output dv_spm_req_t             array_spm_reload_req,
    input  dv_spm_rsp_t             spm_array_reload_rsp,
    output logic                    array_spm_reload_second_valid,
    input  logic                    spm_array_reload_second_ready,
    output dv_spm_req_t             array_spm_reload_second_req,
    input  dv_spm_rsp_t             spm_array_reload_second_rsp,
    output logic                    array_spm_drain_valid,
    input  logic                    spm_array_drain_ready,
    output dv_spm_req_t             array_spm_drain_req,
    input  dv_spm_rsp_t             spm_array_drain_rsp,
    output logic                    array_spm_drain_second_valid,
    input  logic                    spm_array_drain_second_ready,
    output dv_spm_req_t             array_spm_drain_second_req,
    input  dv_spm_rsp_t             spm_array_drain_second_rsp,
    output logic                    array_mux_aw_valid,
    input  logic                    mux_array_aw_ready,
    output dv_axi_ax_t              array_mux_aw,
    output logic                    array_mux_w_valid,
    input  logic                    mux_array_w_ready,
    output dv_axi_w_t               array_mux_w,
    input  logic                    mux_array_b_valid,
    output logic                    array_mux_b_ready,
    input  dv_axi_b_t               mux_array_b,
    output logic                    array_regs_step
);

  localparam int unsigned TILE_DEPTH = 4;
  localparam int unsigned SEGMENT_DEPTH = 8;
  localparam int unsigned ROW_DEPTH = 8;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned RELOAD_START_DELAY = 3;
  // Give each transpose reader 32 cycles of stored rows, the read-ahead of an
  // untransposed BF16 lane, to ride out runs of scratchpad stalls. Reduced
  // builds below 8 lanes keep 64 stored rows per side.
  localparam int unsigned A_TRANS_DEPTH = (ROWS >= 8) ? 128 / ROWS : 64 / ROWS;
  localparam int unsigned B_TRANS_DEPTH = (COLS >= 8) ? 128 / COLS : 64 / COLS;
  // Words held per lane port. A sparse MXFP8 step takes a word from every A
  // lane and half a word of values plus indices and scales from every B
  // lane, and these depths keep the sparse rate when lanes meet in the banks.
  localparam int unsigned A_DATA_DEPTH = 8;
  localparam int unsigned B_DATA_DEPTH = 12;

  logic                                                     flush;
  logic           [        ROWS-1:0]                        drain_grid_read;

  logic                                                     walk_a_tile_valid;
  logic                                                     walk_b_tile_valid;
  logic                                                     walk_issue_tile_valid;
  logic                                                     walk_out_tile_valid;
  dv_lane_tile_t                                            walk_a_tile;
  dv_lane_row_t   [        ROWS-1:0]                        walk_a_rows;
  dv_lane_tile_t                                            walk_b_tile;
  dv_issue_tile_t                                           walk_issue_tile;
  dv_out_tile_t                                             walk_out_tile;
  logic           [        ROWS-1:0]                        a_walk_tile_ready;
  logic           [        COLS-1:0]                        b_walk_tile_ready;
  logic                                                     issue_walk_tile_ready;
  logic                                                     reload_walk_tile_ready;
  logic                                                     walk_idle;

  // Only the training build has transpose stages
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                     walk_ta_seg_valid;
  logic                                                     walk_tb_seg_valid;
  dv_trans_seg_t                                            walk_ta_seg;
  dv_trans_seg_t                                            walk_tb_seg;
  logic                                                     ta_walk_seg_ready;
  logic                                                     tb_walk_seg_ready;
  logic           [        ROWS-1:0]                        ta_lane_req_valid;
  logic           [        ROWS-1:0][SPM_WADDR_W-1:0]       ta_lane_req_addr;
  logic           [        ROWS-1:0]                        a_trans_req_ready;
  logic           [        ROWS-1:0]                        a_trans_rsp_valid;
  logic           [        COLS-1:0]                        tb_lane_req_valid;
  logic           [        COLS-1:0][SPM_WADDR_W-1:0]       tb_lane_req_addr;
  logic           [        COLS-1:0]                        b_trans_req_ready;
  logic           [        COLS-1:0]                        b_trans_rsp_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                     ta_issue_block_valid;
  logic           [        ROWS-1:0][           63:0]       ta_issue_block_data;
  logic                                                     tb_issue_block_valid;
  logic           [        COLS-1:0][           63:0]       tb_issue_block_data;
  logic                                                     ta_idle;
  logic                                                     tb_idle;
  logic           [        ROWS-1:0]                        a_block_valid;
  logic           [        ROWS-1:0][    BLOCK_W-1:0]       a_block_data;
  logic           [        COLS-1:0]                        b_block_valid;
  logic           [        COLS-1:0][    BLOCK_W-1:0]       b_block_data;

  logic           [        ROWS-1:0]                        a_issue_block_valid;
  logic           [        ROWS-1:0][    BLOCK_W-1:0]       a_issue_block_data;
  logic           [        ROWS-1:0][            7:0]       a_issue_block_scale;
  logic           [        COLS-1:0]                        b_issue_block_valid;
  logic           [        COLS-1:0][    BLOCK_W-1:0]       b_issue_block_data;
  logic           [        COLS-1:0][            7:0]       b_issue_block_scale;
  logic           [        COLS-1:0][           31:0]       b_issue_block_index;
  logic                                                     issue_a_block_ready;
  logic                                                     issue_b_block_ready;
  logic           [        ROWS-1:0]                        a_issue_fill;
  logic           [        COLS-1:0]                        b_issue_fill;
  logic           [        ROWS-1:0]                        a_lane_idle;
  logic           [        COLS-1:0]                        b_lane_idle;

  // Second A ports, one per lane
  logic           [        ROWS-1:0]                        a_second_req_valid;
  dv_spm_req_t                                              a_second_req            [ROWS];
  logic           [        ROWS-1:0]                        a_second_req_ready;
  dv_spm_rsp_t                                              a_second_rsp            [ROWS];

  logic                                                     issue_tile_start;
  dv_step_ctl_t                                             issue_ctl;
  dv_step_ctl_t   [        COLS-1:0]                        issue_pe_ctl;
  dv_lane_step_t  [        ROWS-1:0]                        issue_a;
  dv_lane_step_t  [        COLS-1:0]                        issue_b;
  dv_a_ext_t      [        ROWS-1:0]                        issue_a_ext;
  logic           [        COLS-1:0][           31:0]       issue_b_index;
  logic                                                     issue_idle;

  dv_step_ctl_t   [        ROWS-1:0][       COLS-1:0]       skew_ctl;
  dv_lane_step_t  [        ROWS-1:0]                        skew_a;
  dv_a_ext_t      [        ROWS-1:0]                        skew_a_ext;

  logic           [        ROWS-1:0]                        reload_grid_valid;
  logic           [        COLS-1:0][           31:0]       reload_grid_data;
  logic                                                     reload_issue_grant;
  logic                                                     reload_drain_tile_valid;
  dv_out_tile_t                                             reload_drain_tile;
  logic                                                     drain_reload_tile_ready;
  logic                                                     reload_idle;
  logic           [             1:0]                        reload_spm_valid;
  logic           [             1:0]                        spm_reload_ready;
  dv_spm_req_t    [             1:0]                        reload_spm_req;
  dv_spm_rsp_t    [             1:0]                        spm_reload_rsp;

  logic           [        ROWS-1:0]                        grid_drain_done;
  logic           [        ROWS-1:0][       COLS-1:0][31:0] grid_drain_phase0;
  logic           [        ROWS-1:0][       COLS-1:0][31:0] grid_drain_phase1;

  logic                                                     drain_tile_drained;
  logic           [$clog2(ROWS)-1:0]                        drain_row;
  logic                                                     drain_writer_row_valid;
  dv_out_row_t                                              drain_writer_row;
  logic                                                     writer_drain_row_ready;
  logic           [ ROW_COUNT_W-1:0]                        writer_drain_row_count;
  logic                                                     drain_idle;


  logic                                                     writer_idle;
  logic           [             1:0]                        writer_spm_valid;
  logic           [             1:0]                        spm_writer_ready;
  dv_spm_req_t    [             1:0]                        writer_spm_req;
  dv_spm_rsp_t    [             1:0]                        spm_writer_rsp;

  // Abort flushes every stage until the engine is idle
  assign flush = cmd_array_abort;

  // Tile walk
  dv_stream_walk #(
      .ROWS    (ROWS),
      .COLS    (COLS),
      .TRAINING(TRAINING)
  ) u_walk (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .cmd_walk_valid       (cmd_array_cmd_valid),
      .walk_cmd_ready       (array_cmd_cmd_ready),
      .cmd_walk_cmd         (cmd_array_cmd),
      .walk_a_tile_valid    (walk_a_tile_valid),
      .a_walk_tile_ready    (&a_walk_tile_ready),
      .walk_a_tile          (walk_a_tile),
      .walk_a_rows          (walk_a_rows),
      .walk_b_tile_valid    (walk_b_tile_valid),
      .b_walk_tile_ready    (&b_walk_tile_ready),
      .walk_b_tile          (walk_b_tile),
      .walk_ta_seg_valid    (walk_ta_seg_valid),
      .ta_walk_seg_ready    (ta_walk_seg_ready),
      .walk_ta_seg          (walk_ta_seg),
      .walk_tb_seg_valid    (walk_tb_seg_valid),
      .tb_walk_seg_ready    (tb_walk_seg_ready),
      .walk_tb_seg          (walk_tb_seg),
      .walk_issue_tile_valid(walk_issue_tile_valid),
      .issue_walk_tile_ready(issue_walk_tile_ready),
      .walk_issue_tile      (walk_issue_tile),
      .walk_out_tile_valid  (walk_out_tile_valid),
      .out_walk_tile_ready  (reload_walk_tile_ready),
      .walk_out_tile        (walk_out_tile),
      .walk_idle            (walk_idle)
  );

  // Operand lanes
  for (genvar i = 0; i < ROWS; i++) begin : g_a_lane
    dv_stream_lane #(
        .LANE        (i),
        .DATA_DEPTH  (A_DATA_DEPTH),
        .TILE_DEPTH  (SEGMENT_DEPTH),
        .SHARED      (TRAINING),
        .SHARED_DEPTH(A_TRANS_DEPTH),
        .SECOND      (1'b1)
    ) u_lane (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .flush                    (flush),
        .walk_lane_tile_valid     (walk_a_tile_valid),
        .lane_walk_tile_ready     (a_walk_tile_ready[i]),
        .walk_lane_tile           (walk_a_tile),
        .walk_lane_row            (walk_a_rows[i]),
        .lane_spm_req_valid       (array_spm_a_valid[i]),
        .spm_lane_req_ready       (spm_array_a_ready[i]),
        .lane_spm_req             (array_spm_a_req[i]),
        .spm_lane_rsp             (spm_array_a_rsp[i]),
        .lane_spm_second_req_valid(a_second_req_valid[i]),
        .spm_lane_second_req_ready(a_second_req_ready[i]),
        .lane_spm_second_req      (a_second_req[i]),
        .spm_lane_second_rsp      (a_second_rsp[i]),
        .trans_lane_req_valid     (ta_lane_req_valid[i]),
        .trans_lane_req_addr      (ta_lane_req_addr[i]),
        .lane_trans_req_ready     (a_trans_req_ready[i]),
        .lane_trans_rsp_valid     (a_trans_rsp_valid[i]),
        .lane_issue_block_valid   (a_issue_block_valid[i]),
        .issue_lane_block_ready   (issue_a_block_ready),
        .lane_issue_block_data    (a_issue_block_data[i]),
        .lane_issue_block_scale   (a_issue_block_scale[i]),
        /* verilator lint_off PINCONNECTEMPTY */
        .lane_issue_block_index   (),
        /* verilator lint_on PINCONNECTEMPTY */
        .lane_issue_fill          (a_issue_fill[i]),
        .lane_idle                (a_lane_idle[i])
    );
  end

  for (genvar j = 0; j < COLS; j++) begin : g_b_lane
    dv_stream_lane #(
        .LANE        (j),
        .TILE_DEPTH  (SEGMENT_DEPTH),
        .SHARED      (TRAINING),
        .DATA_DEPTH  (B_DATA_DEPTH),
        .SHARED_DEPTH(B_TRANS_DEPTH),
        .INDICES     (1'b1)
    ) u_lane (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .flush                    (flush),
        .walk_lane_tile_valid     (walk_b_tile_valid),
        .lane_walk_tile_ready     (b_walk_tile_ready[j]),
        .walk_lane_tile           (walk_b_tile),
        .walk_lane_row            ('0),
        .lane_spm_req_valid       (array_spm_b_valid[j]),
        .spm_lane_req_ready       (spm_array_b_ready[j]),
        .lane_spm_req             (array_spm_b_req[j]),
        .spm_lane_rsp             (spm_array_b_rsp[j]),
        /* verilator lint_off PINCONNECTEMPTY */
        .lane_spm_second_req_valid(),
        .spm_lane_second_req_ready(1'b0),
        .lane_spm_second_req      (),
        /* verilator lint_on PINCONNECTEMPTY */
        .spm_lane_second_rsp      ('0),
        .trans_lane_req_valid     (tb_lane_req_valid[j]),
        .trans_lane_req_addr      (tb_lane_req_addr[j]),
        .lane_trans_req_ready     (b_trans_req_ready[j]),
        .lane_trans_rsp_valid     (b_trans_rsp_valid[j]),
        .lane_issue_block_valid   (b_issue_block_valid[j]),
        .issue_lane_block_ready   (issue_b_block_ready),
        .lane_issue_block_data    (b_issue_block_data[j]),
        .lane_issue_block_scale   (b_issue_block_scale[j]),
        .lane_issue_block_index   (b_issue_block_index[j]),
        .lane_issue_fill          (b_issue_fill[j]),
        .lane_idle                (b_lane_idle[j])
    );
  end

  // Reload and drain port pairs
  assign array_spm_reload_valid        = reload_spm_valid[0];
  assign array_spm_reload_req          = reload_spm_req[0];
  assign array_spm_reload_second_valid = reload_spm_valid[1];
  assign array_spm_reload_second_req   = reload_spm_req[1];
  assign spm_reload_ready              = {spm_array_reload_second_ready, spm_array_reload_ready};
  assign spm_reload_rsp                = {spm_array_reload_second_rsp, spm_array_reload_rsp};

  assign array_spm_drain_valid         = writer_spm_valid[0];
  assign array_spm_drain_req           = writer_spm_req[0];
  assign array_spm_drain_second_valid  = writer_spm_valid[1];
  assign array_spm_drain_second_req    = writer_spm_req[1];
  assign spm_writer_ready              = {spm_array_drain_second_ready, spm_array_drain_ready};
  assign spm_writer_rsp                = {spm_array_drain_second_rsp, spm_array_drain_rsp};

  for (genvar i = 0; i < ROWS; i++) begin : g_a_second_port
    assign array_spm_a_second_valid[i] = a_second_req_valid[i];
    assign array_spm_a_second_req[i]   = a_second_req[i];
    assign a_second_req_ready[i]       = spm_array_a_second_ready[i];
    assign a_second_rsp[i]             = spm_array_a_second_rsp[i];
  end

  // Transpose stages of the training build, one per side, on the ports of
  // that side's lanes
  if (TRAINING) begin : g_transpose
    logic [ROWS-1:0][SPM_WORD_W-1:0] a_rdata;
    logic [COLS-1:0][SPM_WORD_W-1:0] b_rdata;

    for (genvar i = 0; i < ROWS; i++) begin : g_a_port
      assign a_rdata[i] = spm_array_a_rsp[i].rdata;
    end
    for (genvar j = 0; j < COLS; j++) begin : g_b_port
      assign b_rdata[j] = spm_array_b_rsp[j].rdata;
    end

    dv_stream_transpose #(
        .LANES    (ROWS),
        .DEPTH    (A_TRANS_DEPTH),
        .SEG_DEPTH(SEGMENT_DEPTH)
    ) u_a_transpose (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .flush                  (flush),
        .walk_trans_seg_valid   (walk_ta_seg_valid),
        .trans_walk_seg_ready   (ta_walk_seg_ready),
        .walk_trans_seg         (walk_ta_seg),
        .trans_lane_req_valid   (ta_lane_req_valid),
        .lane_trans_req_ready   (a_trans_req_ready),
        .trans_lane_req_addr    (ta_lane_req_addr),
        .lane_trans_rsp_valid   (a_trans_rsp_valid),
        .lane_trans_rsp_data    (a_rdata),
        .trans_issue_block_valid(ta_issue_block_valid),
        .issue_trans_block_ready(issue_a_block_ready),
        .trans_issue_block_data (ta_issue_block_data),
        .trans_idle             (ta_idle)
    );

    dv_stream_transpose #(
        .LANES    (COLS),
        .DEPTH    (B_TRANS_DEPTH),
        .SEG_DEPTH(SEGMENT_DEPTH)
    ) u_b_transpose (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .flush                  (flush),
        .walk_trans_seg_valid   (walk_tb_seg_valid),
        .trans_walk_seg_ready   (tb_walk_seg_ready),
        .walk_trans_seg         (walk_tb_seg),
        .trans_lane_req_valid   (tb_lane_req_valid),
        .lane_trans_req_ready   (b_trans_req_ready),
        .trans_lane_req_addr    (tb_lane_req_addr),
        .lane_trans_rsp_valid   (b_trans_rsp_valid),
        .lane_trans_rsp_data    (b_rdata),
        .trans_issue_block_valid(tb_issue_block_valid),
        .issue_trans_block_ready(issue_b_block_ready),
        .trans_issue_block_data (tb_issue_block_data),
        .trans_idle             (tb_idle)
    );
  end else begin : g_no_transpose
    assign ta_walk_seg_ready    = 1'b1;
    assign tb_walk_seg_ready    = 1'b1;
    assign ta_lane_req_valid    = '0;
    assign ta_lane_req_addr     = '0;
    assign tb_lane_req_valid    = '0;
    assign tb_lane_req_addr     = '0;
    assign ta_issue_block_valid = 1'b1;
    assign ta_issue_block_data  = '0;
    assign tb_issue_block_valid = 1'b1;
    assign tb_issue_block_data  = '0;
    assign ta_idle              = 1'b1;
    assign tb_idle              = 1'b1;
  end

  // Merge lane and transpose blocks. The side that does not own a segment
  // gives zero blocks for it, so an OR selects the other.
  for (genvar i = 0; i < ROWS; i++) begin : g_a_merge
    assign a_block_valid[i] = a_issue_block_valid[i] && ta_issue_block_valid;
    assign a_block_data[i]  = a_issue_block_data[i] | BLOCK_W'(ta_issue_block_data[i]);
  end
  for (genvar j = 0; j < COLS; j++) begin : g_b_merge
    assign b_block_valid[j] = b_issue_block_valid[j] && tb_issue_block_valid;
    assign b_block_data[j]  = b_issue_block_data[j] | BLOCK_W'(tb_issue_block_data[j]);
  end

  // Block issue
  dv_stream_issue #(
      .ROWS      (ROWS),
      .COLS      (COLS),
      .TILE_DEPTH(TILE_DEPTH)
  ) u_issue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .flush                   (flush),
      .walk_issue_tile_valid   (walk_issue_tile_valid),
      .issue_walk_tile_ready   (issue_walk_tile_ready),
      .walk_issue_tile         (walk_issue_tile),
      .a_issue_block_valid     (a_block_valid),
      .issue_a_block_ready     (issue_a_block_ready),
      .a_issue_block_data      (a_block_data),
      .a_issue_block_scale     (a_issue_block_scale),
      .b_issue_block_valid     (b_block_valid),
      .issue_b_block_ready     (issue_b_block_ready),
      .b_issue_block_data      (b_block_data),
      .b_issue_block_scale     (b_issue_block_scale),
      .b_issue_block_index     (b_issue_block_index),
      .a_issue_fill            (a_issue_fill),
      .b_issue_fill            (b_issue_fill),
      .reload_issue_grant      (reload_issue_grant),
      .drain_issue_tile_drained(drain_tile_drained),
      .issue_tile_start        (issue_tile_start),
      .issue_array_ctl         (issue_ctl),
      .issue_array_pe_ctl      (issue_pe_ctl),
      .issue_array_a           (issue_a),
      .issue_array_b           (issue_b),
      .issue_array_a_ext       (issue_a_ext),
      .issue_array_b_index     (issue_b_index),
      .issue_idle              (issue_idle)
  );

  // Count K-steps entering row 0
  assign array_regs_step = skew_ctl[0][0].valid;

  // Row skew
  dv_array_skew #(
      .ROWS(ROWS),
      .COLS(COLS)
  ) u_skew (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue_skew_ctl   (issue_ctl),
      .issue_skew_pe_ctl(issue_pe_ctl),
      .issue_skew_a     (issue_a),
      .issue_skew_a_ext (issue_a_ext),
      .skew_pe_ctl      (skew_ctl),
      .skew_row_a       (skew_a),
      .skew_row_a_ext   (skew_a_ext)
  );

  // PE grid
  dv_array_grid #(
      .ROWS    (ROWS),
      .COLS    (COLS),
      .TRAINING(TRAINING)
  ) u_grid (
      .clk               (clk),
      .rst_n             (rst_n),
      .skew_grid_ctl     (skew_ctl),
      .skew_grid_a       (skew_a),
      .issue_grid_b      (issue_b),
      .skew_grid_a_ext   (skew_a_ext),
      .issue_grid_b_index(issue_b_index),
      .reload_grid_valid (reload_grid_valid),
      .drain_grid_read   (drain_grid_read),
      .reload_grid_data  (reload_grid_data),
      .grid_drain_done   (grid_drain_done),
      .grid_drain_phase0 (grid_drain_phase0),
      .grid_drain_phase1 (grid_drain_phase1)
  );

  // Partial-sum reload
  dv_array_reload #(
      .ROWS       (ROWS),
      .COLS       (COLS),
      .TILE_DEPTH (TILE_DEPTH),
      .START_DELAY(RELOAD_START_DELAY)
  ) u_reload (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .flush                    (flush),
      .walk_reload_tile_valid   (walk_out_tile_valid),
      .reload_walk_tile_ready   (reload_walk_tile_ready),
      .walk_reload_tile         (walk_out_tile),
      .reload_spm_req_valid     (reload_spm_valid),
      .spm_reload_req_ready     (spm_reload_ready),
      .reload_spm_req           (reload_spm_req),
      .spm_reload_rsp           (spm_reload_rsp),
      .issue_reload_tile_start  (issue_tile_start),
      .drain_reload_tile_drained(drain_tile_drained),
      .drain_reload_row         (drain_row),
      .reload_array_valid       (reload_grid_valid),
      .reload_array_data        (reload_grid_data),
      .reload_issue_grant       (reload_issue_grant),
      .reload_drain_tile_valid  (reload_drain_tile_valid),
      .drain_reload_tile_ready  (drain_reload_tile_ready),
      .reload_drain_tile        (reload_drain_tile),
      .reload_idle              (reload_idle)
  );

  // Drain network
  dv_array_drain #(
      .ROWS      (ROWS),
      .COLS      (COLS),
      .TILE_DEPTH(TILE_DEPTH),
      .ROW_DEPTH (ROW_DEPTH)
  ) u_drain (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .flush                  (flush),
      .reload_drain_tile_valid(reload_drain_tile_valid),
      .drain_reload_tile_ready(drain_reload_tile_ready),
      .reload_drain_tile      (reload_drain_tile),
      .array_drain_done       (grid_drain_done),
      .drain_grid_read        (drain_grid_read),
      .array_drain_phase0     (grid_drain_phase0),
      .array_drain_phase1     (grid_drain_phase1),
      .drain_tile_drained     (drain_tile_drained),
      .drain_row              (drain_row),
      .drain_writer_row_valid (drain_writer_row_valid),
      .writer_drain_row_ready (writer_drain_row_ready),
      .drain_writer_row       (drain_writer_row),
      .writer_drain_row_count (writer_drain_row_count),
      .drain_idle             (drain_idle)
  );

  // Drain writer
  dv_array_writer #(
      .TRAINING (TRAINING),
      .ROW_DEPTH(ROW_DEPTH)
  ) u_writer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .flush                 (flush),
      .drain_writer_row_valid(drain_writer_row_valid),
      .writer_drain_row_ready(writer_drain_row_ready),
      .drain_writer_row      (drain_writer_row),
      .writer_drain_row_count(writer_drain_row_count),
      .writer_spm_req_valid  (writer_spm_valid),
      .spm_writer_req_ready  (spm_writer_ready),
      .writer_spm_req        (writer_spm_req),
      .spm_writer_rsp        (spm_writer_rsp),
      .writer_mux_aw_valid   (array_mux_aw_valid),
      .mux_writer_aw_ready   (mux_array_aw_ready),
      .writer_mux_aw         (array_mux_aw),
      .writer_mux_w_valid    (array_mux_w_valid),
      .mux_writer_w_ready    (mux_array_w_ready),
      .writer_mux_w          (array_mux_w),
      .mux_writer_b_valid    (mux_array_b_valid),
      .writer_mux_b_ready    (array_mux_b_ready),
      .mux_writer_b          (mux_array_b),
      .writer_cmd_done_valid (array_cmd_done_valid),
      .writer_cmd_done       (array_cmd_done),
      .writer_idle           (writer_idle)
  );

  assign array_cmd_idle = walk_idle && (&a_lane_idle) && (&b_lane_idle) && ta_idle && tb_idle && issue_idle &&
      reload_idle && drain_idle && writer_idle;

endmodule

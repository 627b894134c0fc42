// Davit-NPU shared definitions

package dv_pkg;

  // Build sizes
  localparam int unsigned ROWS = 16;
  localparam int unsigned COLS = 8;
  localparam int unsigned BANKS = 32;
  localparam int unsigned BANK_WORDS = 1024;
  localparam int unsigned SEMS = 8;

  // AXI4 master
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 6;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_MAX_BEATS = 32;

  // AXI IDs per master
  localparam int unsigned DMA_RD_IDS = 32;
  localparam int unsigned DMA_WR_IDS = 16;
  localparam logic [AXI_ID_W-1:0] ID_CMD_RD = 6'd32;
  localparam logic [AXI_ID_W-1:0] ID_CMD_WR = 6'd32;
  localparam logic [AXI_ID_W-1:0] ID_DRAIN_WR = 6'd33;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // AXI4-Lite slave
  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_DATA_W = 32;

  // Scratchpad
  localparam int unsigned SPM_BYTES = BANKS * BANK_WORDS * 32;
  localparam int unsigned SPM_ADDR_W = 20;
  localparam int unsigned SPM_WORD_W = 256;
  localparam int unsigned SPM_WORD_BYTES = SPM_WORD_W / 8;
  localparam int unsigned SPM_WADDR_W = SPM_ADDR_W - 5;

  // Scratchpad port numbering. Operand ports come first, then engine
  // ports, then DMA ports, because the bank arbiter takes each class as one
  // range of port numbers.
  localparam int unsigned SPM_PORT_A0 = 0;
  localparam int unsigned SPM_PORT_A_SECOND0 = 16;
  localparam int unsigned SPM_PORT_B0 = 32;
  localparam int unsigned SPM_PORT_RELOAD = 40;
  localparam int unsigned SPM_PORT_RELOAD_SECOND = 41;
  localparam int unsigned SPM_PORT_DRAIN = 42;
  localparam int unsigned SPM_PORT_DRAIN_SECOND = 43;
  localparam int unsigned SPM_PORT_VQ_RD0 = 44;
  localparam int unsigned SPM_PORT_VQ_WR0 = 48;
  localparam int unsigned SPM_PORT_DMA_RD0 = 50;
  localparam int unsigned SPM_PORT_DMA_WR0 = 52;
  localparam int unsigned SPM_PORTS = 54;

  // Scratchpad arbitration classes
  typedef enum logic [1:0] {
    SPM_CLASS_OPERAND = 2'd0,
    SPM_CLASS_ENGINE  = 2'd1,
    SPM_CLASS_DMA     = 2'd2
  } dv_spm_class_e;

  // Scratchpad port request, one 256-bit word
  typedef struct packed {
    logic [SPM_WADDR_W-1:0]    addr;
    logic                      write;
    logic [SPM_WORD_BYTES-1:0] mask;
    logic [SPM_WORD_W-1:0]     data;
  } dv_spm_req_t;

  // Scratchpad port response: read data in request order, write commits counted
  typedef struct packed {
    logic                  rvalid;
    logic [SPM_WORD_W-1:0] rdata;
    logic [1:0]            wdone;
  } dv_spm_rsp_t;

  // Bank of a word address at bank_width bank bits. The second XOR term
  // moves every other 1 KiB row to the other half of the banks, so that
  // lanes reading rows 1 KiB apart at one offset meet in both halves.
  function automatic logic [SPM_WADDR_W-1:0] spm_bank_of(logic [SPM_WADDR_W-1:0] addr,
                                                         int unsigned bank_width);
    logic [SPM_WADDR_W-1:0] low_mask;
    logic [SPM_WADDR_W-1:0] high;
    low_mask = (SPM_WADDR_W'(1) << bank_width) - 1'b1;
    high = (addr >> bank_width) & low_mask;
    return (addr & low_mask) ^ high ^ (SPM_WADDR_W'(high[0]) << (bank_width - 1));
  endfunction

  // Element and result formats
  typedef enum logic [3:0] {
    FMT_MXINT8 = 4'd0,
    FMT_E5M2   = 4'd1,
    FMT_E4M3   = 4'd2,
    FMT_E3M2   = 4'd3,
    FMT_E2M3   = 4'd4,
    FMT_E2M1   = 4'd5,
    FMT_BF16   = 4'd6,
    FMT_FP32   = 4'd7
  } dv_fmt_e;

  localparam int unsigned MX_BLOCK = 32;

  // Descriptor opcodes
  typedef enum logic [7:0] {
    OP_JOB    = 8'h01,
    OP_SIGNAL = 8'h02,
    OP_WAIT   = 8'h03,
    OP_DMA_LD = 8'h10,
    OP_DMA_ST = 8'h11,
    OP_GEMM   = 8'h20,
    OP_CONV   = 8'h21,
    OP_DWCONV = 8'h22,
    OP_VEC    = 8'h30,
    OP_QUANT  = 8'h31,
    OP_SOFTMAX = 8'h32
  } dv_opcode_e;

  // Queues
  typedef enum logic [1:0] {
    QUEUE_DMA   = 2'd0,
    QUEUE_ARRAY = 2'd1,
    QUEUE_VQ    = 2'd2
  } dv_queue_e;

  // Error codes, as written to the completion record and the error log
  typedef enum logic [7:0] {
    ERR_NONE          = 8'h00,
    ERR_OPCODE        = 8'h01,
    ERR_RESERVED      = 8'h02,
    ERR_FORMAT        = 8'h03,
    ERR_FIELD         = 8'h04,
    ERR_ALIGN         = 8'h05,
    ERR_TRAINING      = 8'h06,
    ERR_PLACEMENT     = 8'h07,
    ERR_DMA_RD_SLVERR = 8'h10,
    ERR_DMA_RD_DECERR = 8'h11,
    ERR_DMA_WR_SLVERR = 8'h12,
    ERR_DMA_WR_DECERR = 8'h13,
    ERR_OUT_WR_SLVERR = 8'h14,
    ERR_OUT_WR_DECERR = 8'h15,
    ERR_FETCH_SLVERR  = 8'h20,
    ERR_FETCH_DECERR  = 8'h21,
    ERR_RECORD_SLVERR = 8'h22,
    ERR_RECORD_DECERR = 8'h23,
    ERR_SEM_OVERFLOW  = 8'h30,
    ERR_WATCHDOG      = 8'h31,
    ERR_FP_TRAP       = 8'h32,
    ERR_JOB_LENGTH    = 8'h40,
    ERR_JOB_NO_SIGNAL = 8'h41
  } dv_err_e;

  // Completion status
  typedef enum logic [7:0] {
    STATUS_OK          = 8'h00,
    STATUS_ABORTED     = 8'h01,
    STATUS_FETCH_ERROR = 8'h02
  } dv_status_e;

  // Sticky exception flags
  typedef struct packed {
    logic saturate;
    logic underflow;
    logic overflow;
    logic invalid;
  } dv_flags_t;

  localparam int unsigned DESC_W = 512;
  localparam int unsigned DESC_INDEX_W = 16;
  localparam int unsigned SEM_COUNT_W = 8;

  // Common descriptor header, bits [31:0] of every descriptor
  typedef struct packed {
    logic [15:0]    reserved;
    logic [2:0]     reserved_sem;
    logic           irq;
    logic [2:0]     signal_sem;
    logic           signal_en;
    dv_opcode_e     opcode;
  } dv_desc_hdr_t;

  // JOB
  typedef struct packed {
    logic [319:0]   reserved;
    logic [31:0]    seed;
    logic [63:0]    record_addr;
    logic [31:0]    length;
    logic [31:0]    job_id;
    dv_desc_hdr_t   hdr;
  } dv_desc_job_t;

  // SIGNAL (header only; hdr.irq requests the interrupt)
  typedef struct packed {
    logic [479:0]   reserved;
    dv_desc_hdr_t   hdr;
  } dv_desc_signal_t;

  // WAIT
  typedef struct packed {
    logic [415:0]   reserved;
    logic [23:0]    reserved_count;
    logic [SEM_COUNT_W-1:0] count;
    logic [26:0]    reserved_sel;
    logic [2:0]     sem;
    dv_queue_e      target_queue;
    dv_desc_hdr_t   hdr;
  } dv_desc_wait_t;

  // DMA.LD3D and DMA.ST3D
  typedef struct packed {
    logic [159:0]   reserved;
    logic [11:0]    reserved_spm_plane;
    logic [SPM_ADDR_W-1:0] spm_plane_stride;
    logic [11:0]    reserved_spm_row;
    logic [SPM_ADDR_W-1:0] spm_row_stride;
    logic [31:0]    mem_plane_stride;
    logic [31:0]    mem_row_stride;
    logic [15:0]    planes;
    logic [15:0]    rows;
    logic [11:0]    reserved_bytes;
    logic [SPM_ADDR_W-1:0] bytes;
    logic [11:0]    reserved_spm;
    logic [SPM_ADDR_W-1:0] spm_addr;
    logic [63:0]    mem_addr;
    logic [31:0]    reserved_w1;
    dv_desc_hdr_t   hdr;
  } dv_desc_dma_t;

  // Accumulator initial value
  typedef enum logic {
    ACC_ZERO = 1'b0,
    ACC_LOAD = 1'b1
  } dv_acc_e;

  // Result destination (memory only in the training build)
  typedef enum logic {
    OUT_SPM = 1'b0,
    OUT_MEM = 1'b1
  } dv_out_e;

  // GEMM
  typedef struct packed {
    logic [31:0]    reserved;
    logic [63:0]    out_mem_addr;
    logic [15:0]    b_scale_pitch;
    logic [15:0]    a_scale_pitch;
    logic [11:0]    reserved_out_pitch;
    logic [SPM_ADDR_W-1:0] out_pitch;
    logic [11:0]    reserved_b_pitch;
    logic [SPM_ADDR_W-1:0] b_pitch;
    logic [3:0]     reserved_idx_pitch;
    logic [7:0]     idx_pitch_hi;
    logic [SPM_ADDR_W-1:0] a_pitch;
    logic [11:0]    idx_pitch_lo;
    logic [SPM_ADDR_W-1:0] out_addr;
    logic [3:0]     reserved_idx_addr;
    logic [7:0]     idx_addr_hi;
    logic [SPM_ADDR_W-1:0] b_scale_addr;
    logic [11:0]    idx_addr_lo;
    logic [SPM_ADDR_W-1:0] b_addr;
    logic [11:0]    reserved_a_scale;
    logic [SPM_ADDR_W-1:0] a_scale_addr;
    logic [11:0]    reserved_a;
    logic [SPM_ADDR_W-1:0] a_addr;
    logic [15:0]    reserved_k;
    logic [15:0]    k;
    logic [15:0]    n;
    logic [15:0]    m;
    logic [13:0]    reserved_mode;
    logic           trans_b;
    logic           trans_a;
    logic [3:0]     panel;
    logic           reserved_out_kind;
    logic           sparse;
    dv_out_e        out_kind;
    dv_acc_e        acc;
    dv_fmt_e        fmt_b;
    dv_fmt_e        fmt_a;
    dv_desc_hdr_t   hdr;
  } dv_desc_gemm_t;

  // CONV and DWCONV
  typedef struct packed {
    logic [63:0]    out_mem_addr;
    logic [11:0]    reserved_out_pitch;
    logic [SPM_ADDR_W-1:0] out_pitch;
    logic [11:0]    reserved_w_pitch;
    logic [SPM_ADDR_W-1:0] w_pitch;
    logic [11:0]    reserved_pixel_pitch;
    logic [SPM_ADDR_W-1:0] pixel_pitch;
    logic [11:0]    reserved_out;
    logic [SPM_ADDR_W-1:0] out_addr;
    logic [3:0]     reserved_idx_pitch;
    logic [7:0]     idx_pitch_hi;
    logic [SPM_ADDR_W-1:0] w_scale_addr;
    logic [11:0]    idx_pitch_lo;
    logic [SPM_ADDR_W-1:0] w_addr;
    logic [3:0]     reserved_idx_addr;
    logic [7:0]     idx_addr_hi;
    logic [SPM_ADDR_W-1:0] ifm_scale_addr;
    logic [11:0]    idx_addr_lo;
    logic [SPM_ADDR_W-1:0] ifm_addr;
    logic [15:0]    out_w;
    logic [15:0]    out_h;
    logic [15:0]    in_w;
    logic [15:0]    in_h;
    logic [15:0]    c_out;
    logic [15:0]    c_in;
    logic [15:0]    w_scale_pitch;
    logic           reserved_pad;
    logic [2:0]     pad;
    logic           reserved_stride;
    logic [2:0]     stride_m1;
    logic           reserved_kernel_w;
    logic [2:0]     kernel_w_m1;
    logic           reserved_kernel_h;
    logic [2:0]     kernel_h_m1;
    logic [15:0]    ifm_scale_pitch;
    logic [3:0]     reserved_panel;
    logic           reserved_out_kind;
    logic           sparse;
    dv_out_e        out_kind;
    dv_acc_e        acc;
    dv_fmt_e        fmt_b;
    dv_fmt_e        fmt_a;
    dv_desc_hdr_t   hdr;
  } dv_desc_conv_t;

  // VEC operation enables
  typedef struct packed {
    logic gelu;
    logic relu;
    logic residual;
    logic bias;
    logic scale;
  } dv_vec_ops_t;

  // VEC row scale from the softmax statistics
  typedef enum logic [1:0] {
    ROWSCALE_NONE  = 2'd0,
    ROWSCALE_ALPHA = 2'd1,
    ROWSCALE_RECIP = 2'd2
  } dv_rowscale_e;

  // VEC, QUANT and SOFTMAX flag modes
  typedef enum logic [1:0] {
    FLAGS_IGNORE = 2'd0,
    FLAGS_STICKY = 2'd1,
    FLAGS_TRAP   = 2'd2
  } dv_flag_mode_e;

  // VEC
  typedef struct packed {
    logic [127:0]   reserved;
    logic [11:0]    reserved_stats;
    logic [SPM_ADDR_W-1:0] stats_addr;
    logic [11:0]    reserved_res_pitch;
    logic [SPM_ADDR_W-1:0] res_pitch;
    logic [11:0]    reserved_dst_pitch;
    logic [SPM_ADDR_W-1:0] dst_pitch;
    logic [11:0]    reserved_src_pitch;
    logic [SPM_ADDR_W-1:0] src_pitch;
    logic [11:0]    reserved_bias;
    logic [SPM_ADDR_W-1:0] bias_addr;
    logic [11:0]    reserved_scale;
    logic [SPM_ADDR_W-1:0] scale_addr;
    logic [11:0]    reserved_res;
    logic [SPM_ADDR_W-1:0] res_addr;
    logic [11:0]    reserved_dst;
    logic [SPM_ADDR_W-1:0] dst_addr;
    logic [11:0]    reserved_src;
    logic [SPM_ADDR_W-1:0] src_addr;
    logic [15:0]    cols;
    logic [15:0]    rows;
    logic [20:0]    reserved_mode;
    dv_flag_mode_e  flag_mode;
    logic [1:0]     reserved_ops;
    dv_rowscale_e   rowscale;
    dv_vec_ops_t    ops;
    dv_desc_hdr_t   hdr;
  } dv_desc_vec_t;

  // Quantizer rounding
  typedef enum logic {
    ROUND_RNE = 1'b0,
    ROUND_SR  = 1'b1
  } dv_round_e;

  // Quantizer block axis
  typedef enum logic {
    AXIS_ROW = 1'b0,
    AXIS_COL = 1'b1
  } dv_axis_e;

  // QUANT
  typedef struct packed {
    logic [223:0]   reserved;
    logic [11:0]    reserved_scale_pitch;
    logic [SPM_ADDR_W-1:0] scale_pitch;
    logic [11:0]    reserved_dst_pitch;
    logic [SPM_ADDR_W-1:0] dst_pitch;
    logic [11:0]    reserved_src_pitch;
    logic [SPM_ADDR_W-1:0] src_pitch;
    logic [11:0]    reserved_scale;
    logic [SPM_ADDR_W-1:0] scale_addr;
    logic [11:0]    reserved_dst;
    logic [SPM_ADDR_W-1:0] dst_addr;
    logic [11:0]    reserved_src;
    logic [SPM_ADDR_W-1:0] src_addr;
    logic [15:0]    cols;
    logic [15:0]    rows;
    logic [21:0]    reserved_mode;
    dv_flag_mode_e  flag_mode;
    logic [1:0]     reserved_round;
    dv_round_e      round;
    dv_axis_e       axis;
    dv_fmt_e        fmt;
    dv_desc_hdr_t   hdr;
  } dv_desc_quant_t;

  // SOFTMAX
  typedef struct packed {
    logic [127:0]   reserved;
    logic [15:0]    k0;
    logic [15:0]    q0;
    logic [31:0]    scale;
    logic [11:0]    reserved_stats;
    logic [SPM_ADDR_W-1:0] stats_addr;
    logic [11:0]    reserved_scale_pitch;
    logic [SPM_ADDR_W-1:0] scale_pitch;
    logic [11:0]    reserved_dst_pitch;
    logic [SPM_ADDR_W-1:0] dst_pitch;
    logic [11:0]    reserved_src_pitch;
    logic [SPM_ADDR_W-1:0] src_pitch;
    logic [11:0]    reserved_scale;
    logic [SPM_ADDR_W-1:0] scale_addr;
    logic [11:0]    reserved_dst;
    logic [SPM_ADDR_W-1:0] dst_addr;
    logic [11:0]    reserved_src;
    logic [SPM_ADDR_W-1:0] src_addr;
    logic [15:0]    cols;
    logic [15:0]    rows;
    logic [16:0]    reserved_mode;
    logic           causal;
    logic           norm;
    logic           init;
    logic [1:0]     reserved_flags;
    dv_flag_mode_e  flag_mode;
    logic [1:0]     reserved_round;
    dv_round_e      round;
    logic           reserved_fmt;
    dv_fmt_e        fmt;
    dv_desc_hdr_t   hdr;
  } dv_desc_softmax_t;

  typedef logic [DESC_W-1:0] dv_desc_t;

  // Scratchpad and memory footprint of one descriptor, inclusive byte ranges
  typedef struct packed {
    logic                  spm_rd_en;
    logic [SPM_ADDR_W-1:0] spm_rd_lo;
    logic [SPM_ADDR_W-1:0] spm_rd_hi;
    logic                  spm_wr_en;
    logic [SPM_ADDR_W-1:0] spm_wr_lo;
    logic [SPM_ADDR_W-1:0] spm_wr_hi;
    logic                  mem_rd_en;
    logic [AXI_ADDR_W-1:0] mem_rd_lo;
    logic [AXI_ADDR_W-1:0] mem_rd_hi;
    logic                  mem_wr_en;
    logic [AXI_ADDR_W-1:0] mem_wr_lo;
    logic [AXI_ADDR_W-1:0] mem_wr_hi;
  } dv_footprint_t;

  // Command processor to engine: one decoded, legal descriptor
  typedef struct packed {
    logic [DESC_INDEX_W-1:0] index;
    logic [31:0]             seed;
    dv_desc_t                desc;
  } dv_eng_cmd_t;

  // Engine to command processor: one retired descriptor, in issue order
  typedef struct packed {
    logic [DESC_INDEX_W-1:0] index;
    logic                    error;
    dv_err_e                 code;
    logic [AXI_ADDR_W-1:0]   fault_addr;
    dv_flags_t               flags;
  } dv_eng_done_t;

  // AXI4 channels
  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
  } dv_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } dv_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_DATA_W-1:0] data;
    logic [1:0]            resp;
    logic                  last;
  } dv_axi_r_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [1:0]          resp;
  } dv_axi_b_t;

  // One K-step of one operand lane
  typedef struct packed {
    logic [127:0] elems;
    logic [7:0]   scale;
  } dv_lane_step_t;

  // A elements of a sparse K-step beyond those of its first dense step, and
  // a NaN or Inf flag per A position of the step
  typedef struct packed {
    logic [127:0] elems_hi;
    logic [31:0]  special;
  } dv_a_ext_t;

  // Step markers that travel with every K-step
  typedef struct packed {
    logic    valid;
    dv_fmt_e fmt_a;
    dv_fmt_e fmt_b;
    logic    depthwise;
    logic    acc_load;
    logic    block_first;
    logic    block_last;
    logic    tile_first;
    logic    tile_last;
    logic    sparse;
  } dv_step_ctl_t;

endpackage

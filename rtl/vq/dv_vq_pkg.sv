// VQ engine definitions

package dv_vq_pkg;

  import dv_pkg::*;

  // Engine sizes
  localparam int unsigned LANES = 16;
  localparam int unsigned RD_PORTS = 4;
  localparam int unsigned WR_PORTS = 2;
  localparam int unsigned SEQ_W = 2;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned RET_DEPTH = 16;
  localparam int unsigned GROUP_DEPTH = 16;
  localparam int unsigned WR_DEPTH = 4;
  localparam int unsigned WR_CNT_W = 10;

  // Advance cycles from entering a datapath to its first result: a VEC row comes out after
  // VEC_DEPTH, or ROWSCALE_DEPTH later through the row scale, a QUANT half-block after at
  // least QUANT_OUT_MIN
  localparam int unsigned VEC_DEPTH = 25;
  localparam int unsigned ROWSCALE_DEPTH = 4;
  localparam int unsigned QUANT_OUT_MIN = 9;

  // Row factor buffer: slots of one factor word, eight rows each
  localparam int unsigned FACTOR_SLOTS = 8;
  localparam int unsigned FACTOR_SLOT_W = $clog2(FACTOR_SLOTS);
  localparam int unsigned WORD_FACTORS = 8;
  localparam int unsigned FACTOR_LANE_W = $clog2(WORD_FACTORS);
  localparam int unsigned FACTOR_CNT_W = $clog2(FACTOR_SLOTS + 1);
  localparam int unsigned FACTOR_ISSUE_W = $clog2(RD_PORTS + 1);

  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [31:0] LFSR_TAPS = 32'h8020_0003;

  // Column-axis tiles of 32 source rows by one word, filled two rows a group
  localparam int unsigned TILE_ROWS = 32;
  localparam int unsigned TILE_COLS = 8;
  localparam int unsigned TILE_PAIRS = TILE_ROWS / 2;

  // Read group kinds
  typedef enum logic [1:0] {
    GROUP_QUANT     = 2'd0,
    GROUP_VEC_PARAM = 2'd1,
    GROUP_VEC_ROW   = 2'd2,
    GROUP_QUANT_COL = 2'd3
  } dv_vq_group_e;

  // QUANT half-block tags
  typedef struct packed {
    logic [SEQ_W-1:0]        seq;
    dv_fmt_e                 fmt;
    dv_round_e               round;
    dv_axis_e                axis;
    logic [3:0]              lane;
    logic [4:0]              start;
    logic                    half;
    logic                    row_first;
    logic                    row_last;
    logic                    desc_first;
    logic                    desc_last;
    logic [SPM_WADDR_W-1:0]  dst_row;
    logic [SPM_ADDR_W-1:0]   scale_addr;
    logic [31:0]             seed;
    logic [DESC_INDEX_W-1:0] index;
  } dv_vq_qtag_t;

  // Column-axis tile tags, the same on every group of a tile
  typedef struct packed {
    logic [3:0]             pair;
    logic [2:0]             cols_m1;
    logic                   lane_hi;
    logic [SPM_WADDR_W-1:0] dst_pitch;
    logic [SPM_ADDR_W-1:0]  scale_pitch;
  } dv_vq_ctag_t;

  // VEC row tags. A row takes its row factor from lane factor_lane of buffer slot
  // factor_slot, and the row with factor_last frees the slot.
  typedef struct packed {
    logic                     rowscale;
    logic [FACTOR_SLOT_W-1:0] factor_slot;
    logic [FACTOR_LANE_W-1:0] factor_lane;
    logic                     factor_last;
    logic [SEQ_W-1:0]         seq;
    dv_vec_ops_t              ops;
    logic                     desc_last;
    logic [SPM_WADDR_W-1:0]   dst_word;
  } dv_vq_vtag_t;

  // One read group: the words of one cycle of work
  typedef struct packed {
    dv_vq_group_e        kind;
    logic [RD_PORTS-1:0] rd_en;
    logic [LANES-1:0]    lane_valid;
    dv_vq_qtag_t         qtag;
    dv_vq_ctag_t         ctag;
    dv_vq_vtag_t         vtag;
  } dv_vq_group_t;

  // Owner of one read in flight: a group word, or a row factor word for a buffer slot
  typedef struct packed {
    logic                     factor;
    logic [FACTOR_SLOT_W-1:0] slot;
  } dv_vq_rtag_t;

  // One scratchpad write with its descriptor slot
  typedef struct packed {
    logic [SEQ_W-1:0]          seq;
    logic [SPM_WADDR_W-1:0]    addr;
    logic [SPM_WORD_BYTES-1:0] mask;
    logic [SPM_WORD_W-1:0]     data;
  } dv_vq_wr_t;

  // Datapath outputs towards the write path, one cycle
  typedef struct packed {
    logic             wr0_valid;
    dv_vq_wr_t        wr0;
    logic             wr1_valid;
    dv_vq_wr_t        wr1;
    logic             end_valid;
    logic [SEQ_W-1:0] end_seq;
    logic             flag_valid;
    logic [SEQ_W-1:0] flag_seq;
    dv_flags_t        flags;
  } dv_vq_out_t;

  // Element format parameters
  typedef struct packed {
    logic [2:0]        mbits;
    logic signed [9:0] bias;
    logic signed [9:0] emin;
    logic signed [9:0] emax;
    logic [7:0]        max_code;
    logic [3:0]        width;
    logic              is_int;
  } dv_vq_fmt_par_t;

  function automatic dv_vq_fmt_par_t fmt_params(dv_fmt_e fmt);
    dv_vq_fmt_par_t par;
    case (fmt)
      FMT_E5M2: par = '{3'd2, 10'sd15, -10'sd14, 10'sd15, 8'h7B, 4'd8, 1'b0};
      FMT_E4M3: par = '{3'd3, 10'sd7, -10'sd6, 10'sd8, 8'h7E, 4'd8, 1'b0};
      FMT_E3M2: par = '{3'd2, 10'sd3, -10'sd2, 10'sd4, 8'h1F, 4'd6, 1'b0};
      FMT_E2M3: par = '{3'd3, 10'sd1, 10'sd0, 10'sd2, 8'h1F, 4'd6, 1'b0};
      FMT_E2M1: par = '{3'd1, 10'sd1, 10'sd0, 10'sd2, 8'h07, 4'd4, 1'b0};
      default:  par = '{3'd6, 10'sd1, 10'sd0, 10'sd0, 8'h7F, 4'd8, 1'b1};
    endcase
    return par;
  endfunction

  // One step of the stochastic-rounding LFSR
  function automatic logic [31:0] lfsr_next(logic [31:0] value);
    return (value >> 1) ^ (value[0] ? LFSR_TAPS : 32'h0);
  endfunction

  // Bytes of one 32-element block
  function automatic logic [5:0] block_bytes(dv_fmt_e fmt);
    case (fmt)
      FMT_E3M2, FMT_E2M3: return 6'd24;
      FMT_E2M1:           return 6'd16;
      default:            return 6'd32;
    endcase
  endfunction

endpackage

// Softmax stage definitions

package dv_smx_pkg;

  // Each softmax block uses part of these constants, so a block linted alone
  // leaves some unused
  /* verilator lint_off UNUSEDPARAM */

  // Datapath sizes
  localparam int unsigned SMX_LANES = 16;
  localparam int unsigned Y_W = 48;
  localparam int unsigned Y_FRAC = 24;
  localparam int unsigned M_W = 25;
  localparam int unsigned POW_W = 24;
  localparam int unsigned POW_EXP_W = 10;
  localparam int unsigned SUM_W = 45;
  localparam int unsigned PARTIALS = 4;

  // Power-of-two input T = t * 2^24, with a 26-bit integer part
  localparam int unsigned T_W = Y_W + 2;

  // Powers with an exponent n below this are taken as zero
  localparam int signed POW_N_MIN = -512;

  // Latencies in enabled cycles
  localparam int unsigned CONST_LAT = 5;
  localparam int unsigned SCORE_LAT = 4;
  localparam int unsigned POW2_LAT = 4;
  localparam int unsigned PATH_LAT = 15;

  // Row path latencies in enabled cycles
  localparam int unsigned FADD_LAT = 3;
  localparam int unsigned MERGE_LAT = FADD_LAT + 1;
  localparam int unsigned PARTIALS_LAT = MERGE_LAT + 1;
  localparam int unsigned RECIP_LAT = 8;
  localparam int unsigned ROWEND_LAT = 3 * MERGE_LAT + RECIP_LAT;

  // Bounds of a maximum taken from an old FP32 statistic, +-2^23
  localparam int signed M_LIMIT = 1 << 23;

  // Canonical NaN of every statistic
  localparam logic [31:0] SMX_QNAN = 32'h7FC0_0000;

  // Largest fixed-point score magnitude, 2^47 - 1 units of 2^-24
  localparam logic [Y_W-2:0] Y_MAX = '1;

  // log2(e) in units of 2^-31
  localparam logic [31:0] LOG2E = 32'hB8AA_3B29;

  // Score and maximum classes
  typedef enum logic [1:0] {
    SMX_FINITE  = 2'd0,
    SMX_NEG_INF = 2'd1,
    SMX_POS_INF = 2'd2,
    SMX_NAN     = 2'd3
  } dv_smx_class_e;

  // Fixed-point score y in units of 2^-24
  typedef struct packed {
    dv_smx_class_e         cls;
    logic signed [Y_W-1:0] y;
  } dv_smx_score_t;

  // Running maximum: an integer in the log2 domain, or a special class
  typedef struct packed {
    dv_smx_class_e         cls;
    logic signed [M_W-1:0] value;
  } dv_smx_max_t;

  // Statistics pair (M, d)
  typedef struct packed {
    dv_smx_max_t m;
    logic [31:0] d;
  } dv_smx_pair_t;

  // Scale constant c = scale * log2(e): sig * 2^exp, sig with its top bit set
  typedef struct packed {
    logic              zero;
    logic              sign;
    logic [31:0]       sig;
    logic signed [9:0] exp;
  } dv_smx_const_t;

  // Power of two P * 2^(n - 23); zero when the power is 0
  typedef struct packed {
    logic                        zero;
    logic [POW_W-1:0]            sig;
    logic signed [POW_EXP_W-1:0] exp;
  } dv_smx_pow_t;

  // Empty pair (-Inf, +0), the identity of a merge
  localparam dv_smx_pair_t SMX_PAIR_EMPTY = '{m: '{cls: SMX_NEG_INF, value: '0}, d: '0};

  // Row statistics that the output pass and the writes need
  typedef struct packed {
    dv_smx_max_t m;
    logic [31:0] m_fp;
    logic [31:0] d;
    logic [31:0] alpha;
    logic [31:0] recip;
    logic        invalid;
  } dv_smx_row_t;

  // Engine: rows per group and the row statistics kept for two groups
  localparam int unsigned SMX_GROUP_ROWS = 16;
  localparam int unsigned SMX_ENTRIES = 2 * SMX_GROUP_ROWS;
  localparam int unsigned SMX_ENTRY_W = $clog2(SMX_ENTRIES);
  localparam int unsigned SMX_STATS = 4;
  localparam int unsigned SMX_ROW_W = 16;
  localparam int unsigned SMX_CHUNK_W = 12;

  // Pass of a chunk
  typedef enum logic {
    SMX_PASS_STATS = 1'b0,
    SMX_PASS_OUT   = 1'b1
  } dv_smx_pass_e;

  // Read group tag, kept beside the group until its words are back
  typedef struct packed {
    dv_smx_pass_e         pass;
    logic [SMX_ROW_W-1:0] row;
    logic                 row_first;
    logic                 row_last;
    logic                 old_load;
    logic                 desc_last;
    logic [SMX_LANES-1:0] lanes;
    logic [SMX_LANES-1:0] masked;
  } dv_smx_rtag_t;

  // Tag that travels through the datapath
  typedef struct packed {
    dv_smx_pass_e           pass;
    logic                   row_first;
    logic                   row_last;
    logic                   desc_last;
    logic [SMX_ENTRY_W-1:0] entry;
    logic [SMX_LANES-1:0]   lanes;
  } dv_smx_ptag_t;

endpackage

// Array engine local types

package dv_array_pkg;

  import dv_pkg::*;

  localparam int unsigned BLOCK_W = 256;
  localparam int unsigned BLOCKS_W = 16;
  localparam int unsigned TAIL_W = 6;
  localparam int unsigned WORDS_W = 16;
  localparam int unsigned SCALE_PITCH_W = 16;

  // One segment of a tile (a GEMM row or one kernel tap) walked by every
  // lane of one side. Only segments after the first of a descriptor set
  // scale_keep, which lets a lane reuse the scale word it read last.
  typedef struct packed {
    logic                     own_rows;
    logic [SPM_ADDR_W-1:0]    base;
    logic [SPM_ADDR_W-1:0]    pitch;
    logic [SPM_ADDR_W-1:0]    scale_base;
    logic [SCALE_PITCH_W-1:0] scale_pitch;
    dv_fmt_e                  fmt;
    logic [BLOCKS_W-1:0]      blocks;
    logic [TAIL_W-1:0]        tail;
    logic [2:0]               dead;
    logic                     wide;
    logic [WORDS_W-1:0]       row_words;
    logic [4:0]               lanes;
    logic                     scale_keep;
    logic                     sparse;
    logic [BLOCKS_W-1:0]      tap_blocks;
    logic [SPM_ADDR_W-1:0]    index_base;
    logic [SPM_ADDR_W-1:0]    index_pitch;
    logic [WORDS_W-1:0]       index_words;
  } dv_lane_tile_t;

  // Row of one A lane in a convolution tap
  typedef struct packed {
    logic                   valid;
    logic [SPM_WADDR_W-1:0] word;
    logic [SPM_ADDR_W-1:0]  scale;
  } dv_lane_row_t;

  // Segment as seen by a transpose stage. Every segment is sent, and only
  // those with trans set are read; the others give zero blocks.
  typedef struct packed {
    logic                  trans;
    logic [SPM_ADDR_W-1:0] base;
    logic [SPM_ADDR_W-1:0] pitch;
    logic [15:0]           rows;
    logic [BLOCKS_W-1:0]   blocks;
    logic [4:0]            lanes;
  } dv_trans_seg_t;

  // Tile as seen by the block issue
  typedef struct packed {
    dv_fmt_e             fmt_a;
    dv_fmt_e             fmt_b;
    logic [3:0]          steps;
    logic [BLOCKS_W-1:0] blocks;
    logic                acc_load;
    logic                depthwise;
    logic                sparse;
    logic [4:0]          channel;
  } dv_issue_tile_t;

  // Tile as seen by the drain, reload and writer
  typedef struct packed {
    logic [DESC_INDEX_W-1:0] index;
    logic                    desc_last;
    logic                    acc_load;
    logic [SPM_ADDR_W-1:0]   out_base;
    logic [SPM_ADDR_W-1:0]   out_pitch;
    logic                    mem;
    logic [AXI_ADDR_W-1:0]   mem_base;
    logic [4:0]              rows;
    logic [3:0]              cols;
  } dv_out_tile_t;

  // One drained row on its way to the scratchpad or system memory
  typedef struct packed {
    logic [DESC_INDEX_W-1:0] index;
    logic                    desc_last;
    logic                    write;
    logic [SPM_ADDR_W-1:0]   addr;
    logic                    mem;
    logic [AXI_ADDR_W-1:0]   mem_addr;
    logic [3:0]              cols;
    logic [SPM_WORD_W-1:0]   data;
  } dv_out_row_t;

  // Bytes of one block, in 8-byte units
  function automatic logic [2:0] block_units(dv_fmt_e fmt);
    case (fmt)
      FMT_E3M2, FMT_E2M3: block_units = 3'd3;
      FMT_E2M1:           block_units = 3'd2;
      FMT_BF16:           block_units = 3'd1;
      default:            block_units = 3'd4;
    endcase
  endfunction

  // Bytes of one block, in 4-byte units, as stored dense or as the 16
  // values of a compressed block
  function automatic logic [3:0] block_quads(dv_fmt_e fmt, logic compressed);
    logic [3:0] dense;
    dense = {block_units(fmt), 1'b0};
    block_quads = compressed ? (dense >> 1) : dense;
  endfunction

  // Element width in bits
  function automatic logic [4:0] elem_bits(dv_fmt_e fmt);
    case (fmt)
      FMT_E3M2, FMT_E2M3: elem_bits = 5'd6;
      FMT_E2M1:           elem_bits = 5'd4;
      FMT_BF16:           elem_bits = 5'd16;
      default:            elem_bits = 5'd8;
    endcase
  endfunction

  // K-steps per block of a format pair
  function automatic logic [3:0] pair_steps(dv_fmt_e fmt_a, dv_fmt_e fmt_b);
    if (fmt_a == FMT_MXINT8) begin
      pair_steps = 4'd8;
    end else if (fmt_a == FMT_BF16) begin
      pair_steps = 4'd1;
    end else if ((fmt_a == FMT_E2M1) && (fmt_b == FMT_E2M1)) begin
      pair_steps = 4'd1;
    end else begin
      pair_steps = 4'd2;
    end
  endfunction

  // K-steps per block of a sparse format pair
  function automatic logic [3:0] sparse_steps(dv_fmt_e fmt_a);
    sparse_steps = (fmt_a == FMT_MXINT8) ? 4'd4 : 4'd1;
  endfunction

  // Bits of one lane's K-step, in 32-bit units
  function automatic logic [2:0] step_units(dv_fmt_e fmt, logic [3:0] steps);
    case (steps)
      4'd8:    step_units = 3'd1;
      4'd1:    step_units = (fmt == FMT_BF16) ? 3'd2 : 3'd4;
      default: step_units = 3'(elem_bits(fmt) >> 1);
    endcase
  endfunction

endpackage

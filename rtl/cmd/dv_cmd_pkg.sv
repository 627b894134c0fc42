// Command processor definitions

// Every module takes its own part of these constants
/* verilator lint_off UNUSEDPARAM */
package dv_cmd_pkg;

  import dv_pkg::*;

  // Ring and buffer sizes
  localparam int unsigned RING_IDX_W = 15;
  localparam int unsigned RING_LOG2_W = 4;
  localparam int unsigned RING_SPAN_W = RING_IDX_W + 6;
  localparam int unsigned FETCH_BURST = 8;
  localparam int unsigned FETCH_DEPTH = 16;
  localparam int unsigned FETCH_CNT_W = $clog2(FETCH_DEPTH + 1);
  localparam int unsigned BURST_W = $clog2(FETCH_BURST + 1);
  localparam int unsigned PAGE_BEATS = 64;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned INFLIGHT = 8;
  localparam int unsigned QUEUES = 3;
  localparam int unsigned SEM_ID_W = $clog2(SEMS);
  localparam int unsigned RETIRE_W = RING_IDX_W;
  localparam int unsigned JOB_LENGTH_W = 32;

  // Footprint slots per descriptor
  localparam int unsigned SLOTS = 7;
  localparam int unsigned SLOT_COUNT_W = 16;
  localparam int unsigned SLOT_STRIDE_W = 32;
  localparam int unsigned SLOT_TAIL_W = 24;
  localparam int unsigned SLOT_PROD_W = SLOT_COUNT_W + SLOT_STRIDE_W;
  localparam int unsigned SLOT_HI_W = AXI_ADDR_W + 2;
  localparam int unsigned SLOT_SPAN_W = 53;
  localparam int unsigned PIXEL_SLOT = 4;
  localparam int unsigned PARTIAL_SLOT = 5;
  localparam int unsigned LAST_ROW_SLOT = 5;
  localparam int unsigned STATS_SLOT = 3;
  localparam int unsigned INDEX_SLOT = 6;
  localparam int unsigned INDEX_PAIR_SLOT = 3;
  localparam int unsigned INPUT_RANGES = 2;

  // Limit a fetch burst to FETCH_BURST entries
  function automatic logic [BURST_W-1:0] dv_cmd_burst_clamp(input logic [RING_IDX_W:0] value);
    return (value > (RING_IDX_W + 1)'(FETCH_BURST)) ? BURST_W'(FETCH_BURST) : BURST_W'(value);
  endfunction

  function automatic logic [BURST_W-1:0] dv_cmd_burst_min(input logic [BURST_W-1:0] a,
                                                          input logic [BURST_W-1:0] b);
    return (a < b) ? a : b;
  endfunction

  // Burst length from a ring entry: never past TAIL, the ring end or a 4 KiB page
  function automatic logic [BURST_W-1:0] dv_cmd_ring_limit(
      input logic [RING_IDX_W-1:0] ptr, input logic [RING_IDX_W-1:0] tail,
      input logic [RING_IDX_W-1:0] mask, input logic [RING_IDX_W:0] entries,
      input logic [5:0] base_beat);
    logic [RING_IDX_W-1:0] avail;
    logic [RING_IDX_W:0] to_end;
    logic [5:0] page_beat;
    logic [6:0] to_page;
    avail = (tail - ptr) & mask;
    to_end = entries - {1'b0, ptr};
    page_beat = base_beat + ptr[5:0];
    to_page = 7'(PAGE_BEATS) - {1'b0, page_beat};
    return dv_cmd_burst_min(
        dv_cmd_burst_min(
            dv_cmd_burst_clamp({1'b0, avail}), dv_cmd_burst_clamp(to_end)
        ),
        dv_cmd_burst_clamp(
            (RING_IDX_W + 1)'(to_page))
    );
  endfunction

  // Bytes of one convolution pixel or tap as read, in whole 32-byte words
  function automatic logic [SLOT_TAIL_W-1:0] dv_cmd_tap_bytes(input logic [11:0] blocks,
                                                              input dv_fmt_e fmt);
    case (fmt)
      FMT_E3M2, FMT_E2M3:
      return ((SLOT_TAIL_W'(blocks) * SLOT_TAIL_W'(3) + SLOT_TAIL_W'(3)) >> 2) << 5;
      FMT_E2M1: return ((SLOT_TAIL_W'(blocks) + SLOT_TAIL_W'(1)) >> 1) << 5;
      FMT_BF16: return SLOT_TAIL_W'(blocks) << 6;
      default: return SLOT_TAIL_W'(blocks) << 5;
    endcase
  endfunction

  // Descriptor class at dispatch
  typedef enum logic [2:0] {
    CLASS_JOB    = 3'd0,
    CLASS_SIGNAL = 3'd1,
    CLASS_WAIT   = 3'd2,
    CLASS_ENGINE = 3'd3,
    CLASS_BAD    = 3'd4
  } dv_cmd_class_e;

  // One footprint slot: base + count * stride + tail - 1, from base or, with last_row, from
  // the start of the last row
  typedef struct packed {
    logic                     rd;
    logic                     wr;
    logic                     mem;
    logic                     pair;
    logic                     last_row;
    logic [AXI_ADDR_W-1:0]    base;
    logic [SLOT_COUNT_W-1:0]  count;
    logic [SLOT_STRIDE_W-1:0] stride;
    logic [SLOT_TAIL_W-1:0]   tail;
  } dv_cmd_slot_t;

  // Early check results of one descriptor
  typedef struct packed {
    logic opcode;
    logic reserved;
    logic training;
    logic format;
    logic field;
    logic align;
    logic length;
  } dv_cmd_chk_t;

  // Extent of one row against its pitch: a DMA destination plane, or a sparse CONV weight row
  typedef struct packed {
    logic                     en;
    logic                     mem;
    logic                     taps;
    logic [SLOT_STRIDE_W-1:0] stride;
    logic [SPM_ADDR_W-1:0]    bytes;
  } dv_cmd_plane_chk_t;

  // Decode fields that travel beside the range arithmetic
  typedef struct packed {
    dv_desc_t              desc;
    logic [RING_IDX_W-1:0] ring_index;
    logic [1:0]            resp;
    dv_cmd_class_e         desc_class;
    dv_queue_e             target;
    dv_cmd_chk_t           chk;
    logic                  pixels;
    logic                  stats;
    dv_cmd_plane_chk_t     plane;
  } dv_cmd_info_t;

  // One footprint range: first byte and last byte
  typedef struct packed {
    logic                  rd;
    logic                  wr;
    logic                  mem;
    logic [AXI_ADDR_W-1:0] base;
    logic [SLOT_HI_W-1:0]  hi;
  } dv_cmd_range_t;

  // Decoded descriptor at the dispatch point
  typedef struct packed {
    dv_desc_t              desc;
    logic [RING_IDX_W-1:0] ring_index;
    logic [1:0]            resp;
    dv_cmd_class_e         desc_class;
    dv_queue_e             target;
    dv_err_e               code;
    dv_footprint_t         footprint;
  } dv_cmd_dec_t;

  // Queue entry beside the raw descriptor
  typedef struct packed {
    logic [DESC_INDEX_W-1:0] index;
    logic                    is_wait;
    logic [SEM_ID_W-1:0]     wait_sem;
    logic [SEM_COUNT_W-1:0]  wait_count;
    logic                    signal_en;
    logic [SEM_ID_W-1:0]     signal_sem;
    logic                    collect_flags;
    dv_footprint_t           footprint;
  } dv_cmd_qmeta_t;

  // Error as logged and recorded
  typedef struct packed {
    dv_status_e              status;
    dv_err_e                 code;
    logic [DESC_INDEX_W-1:0] index;
    logic [AXI_ADDR_W-1:0]   addr;
  } dv_cmd_err_t;

  // Interrupt status bits
  typedef struct packed {
    logic record_error;
    logic ring_halt;
    logic job_error;
    logic job_done;
  } dv_cmd_irq_t;

endpackage
/* verilator lint_on UNUSEDPARAM */

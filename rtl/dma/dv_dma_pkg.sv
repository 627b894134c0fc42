// DMA internal types

// The mux shares the file list but uses none of these, so lint of the mux
// alone sees them unused
/* verilator lint_off UNUSEDPARAM */
package dv_dma_pkg;

  import dv_pkg::*;

  // Descriptors in flight and their tags
  localparam int unsigned DMA_SLOTS = 8;
  localparam int unsigned DMA_SLOT_W = $clog2(DMA_SLOTS);
  localparam int unsigned DMA_SLOT_CNT_W = 7;

  // Segment and burst lengths in bytes
  localparam int unsigned DMA_SEG_W = SPM_ADDR_W + 1;
  localparam int unsigned DMA_BURST_W = 12;
  localparam int unsigned DMA_BEATS_W = 5;
  localparam int unsigned DMA_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned DMA_OFS_W = $clog2(DMA_BEAT_BYTES);
  localparam int unsigned DMA_WORD_OFS_W = $clog2(SPM_WORD_BYTES);

  // Read beats in flight: the most, the room kept above the measured round trip, and the
  // round trips that make up one measurement
  localparam int unsigned DMA_RD_BEATS = 512;
  localparam int unsigned DMA_RD_MARGIN = 64;
  localparam int unsigned DMA_RD_SAMPLES = 8;

  // Words one burst touches, and the word index within a burst
  localparam int unsigned DMA_WORDS_W = 7;
  localparam int unsigned DMA_WIDX_W = 8;

  // Bytes carried between beats of a load burst
  localparam int unsigned DMA_CARRY_BYTES = SPM_WORD_BYTES - 1;

  localparam logic [2:0] AXI_SIZE_BEAT = 3'd6;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  // One contiguous range on both sides
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] mem_addr;
    logic [SPM_ADDR_W-1:0] spm_addr;
    logic [DMA_SEG_W-1:0]  len;
    logic [DMA_SLOT_W-1:0] slot;
    logic                  store;
    logic                  desc_last;
  } dv_dma_seg_t;

  // One AXI burst of a segment
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  mem_addr;
    logic [SPM_ADDR_W-1:0]  spm_addr;
    logic [DMA_BURST_W-1:0] len;
    logic [DMA_BEATS_W-1:0] beats_m1;
    logic                   seg_first;
    logic [DMA_SLOT_W-1:0]  slot;
    logic                   store;
  } dv_dma_burst_t;

  // Load burst placed against the scratchpad words, registered with the burst
  typedef struct packed {
    logic [DMA_WIDX_W-1:0]     widx;
    logic [SPM_WADDR_W-1:0]    word;
    logic [DMA_WORDS_W-1:0]    wlast;
    logic [DMA_WORD_OFS_W-1:0] first_ofs;
    logic [DMA_WORD_OFS_W-1:0] last_ofs;
    logic [DMA_WORD_OFS_W-1:0] rot;
  } dv_dma_ld_place_t;

  // Store burst after AW issue, as the read and beat stages see it
  typedef struct packed {
    logic [SPM_WADDR_W-1:0]  word_addr;
    logic [DMA_WORDS_W-1:0]  words;
    logic [DMA_BEATS_W-1:0]  beats_m1;
    logic [DMA_OFS_W-1:0]    first_ofs;
    logic [DMA_OFS_W-1:0]    last_ofs;
    logic [DMA_WORD_OFS_W:0] shift;
    logic                    prime;
    logic                    lo_virtual;
    logic                    seg_first;
  } dv_dma_st_burst_t;

  // Event that a slot's burst left the DMA, or was dropped
  typedef struct packed {
    logic                  valid;
    logic [DMA_SLOT_W-1:0] slot;
  } dv_dma_slot_evt_t;

  // First AXI error of a burst
  typedef struct packed {
    logic                  valid;
    logic [DMA_SLOT_W-1:0] slot;
    dv_err_e               code;
    logic [AXI_ADDR_W-1:0] addr;
  } dv_dma_err_evt_t;

endpackage
/* verilator lint_on UNUSEDPARAM */

// Range bounds, footprint union and error code

module dv_cmd_decode_result
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    // The parameters give reduced builds their own sizes over the package defaults
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BANKS      = dv_pkg::BANKS,
    parameter int unsigned BANK_WORDS = dv_pkg::BANK_WORDS
    /* verilator lint_on VARHIDDEN */
) (
    // The pixel flag has done its work in the range stages
    /* verilator lint_off UNUSEDSIGNAL */
    input dv_cmd_info_t                     info_s8,
    /* verilator lint_on UNUSEDSIGNAL */
    input dv_cmd_range_t [       SLOTS-1:0] range_s8,
    input dv_cmd_range_t [INPUT_RANGES-1:0] input_range_s8,
    input logic          [   SLOT_PROD_W:0] row_ext_s8,

    output dv_cmd_dec_t entry_next_s9
);

  localparam logic [SLOT_HI_W-1:0] SPM_SIZE = SLOT_HI_W'(BANKS * BANK_WORDS * SPM_WORD_BYTES);
  localparam logic [SPM_ADDR_W-1:0] SPM_TOP = SPM_ADDR_W'(BANKS * BANK_WORDS * SPM_WORD_BYTES - 1);
  localparam int unsigned RANGES = SLOTS + INPUT_RANGES;

  // Smallest and largest of the range addresses. Every pair is compared at once and the
  // values that no other one beats are ORed together, since such values are all equal;
  // this keeps one compare deep where a tree of pairs would be three.
  function automatic logic [SPM_ADDR_W-1:0] dv_cmd_min(
      input logic [RANGES-1:0][SPM_ADDR_W-1:0] value);
    logic [RANGES-1:0] least;
    logic [SPM_ADDR_W-1:0] result;
    least  = '1;
    result = '0;
    for (int i = 0; i < RANGES; i++) begin
      for (int j = 0; j < RANGES; j++) begin
        if ((j != i) && (value[j] < value[i])) least[i] = 1'b0;
      end
    end
    for (int i = 0; i < RANGES; i++) begin
      if (least[i]) result = result | value[i];
    end
    return result;
  endfunction

  function automatic logic [SPM_ADDR_W-1:0] dv_cmd_max(
      input logic [RANGES-1:0][SPM_ADDR_W-1:0] value);
    logic [RANGES-1:0] most;
    logic [SPM_ADDR_W-1:0] result;
    most   = '1;
    result = '0;
    for (int i = 0; i < RANGES; i++) begin
      for (int j = 0; j < RANGES; j++) begin
        if ((j != i) && (value[j] > value[i])) most[i] = 1'b0;
      end
    end
    for (int i = 0; i < RANGES; i++) begin
      if (most[i]) result = result | value[i];
    end
    return result;
  endfunction

  // Two scratchpad ranges share a byte
  function automatic logic dv_cmd_overlap(
      input logic [SPM_ADDR_W-1:0] a_lo, input logic [SPM_ADDR_W-1:0] a_hi,
      input logic [SPM_ADDR_W-1:0] b_lo, input logic [SPM_ADDR_W-1:0] b_hi);
    return (a_lo <= b_hi) && (b_lo <= a_hi);
  endfunction

  // Slot ranges first, then the convolution input ranges
  dv_cmd_range_t [RANGES-1:0] ranges;
  dv_cmd_range_t [RANGES-1:0] fp_ranges;

  assign ranges = {input_range_s8, range_s8};

  // The softmax statistics range runs to the end of the word that holds the last byte written
  always_comb begin
    fp_ranges = ranges;
    if (info_s8.stats) begin
      fp_ranges[STATS_SLOT].hi[4:0] = 5'h1F;
    end
  end

  always_comb begin
    logic bound_bad;
    logic [RANGES-1:0][SPM_ADDR_W-1:0] rd_lo;
    logic [RANGES-1:0][SPM_ADDR_W-1:0] rd_hi;
    logic [RANGES-1:0][SPM_ADDR_W-1:0] wr_lo;
    logic [RANGES-1:0][SPM_ADDR_W-1:0] wr_hi;
    logic plane_bad;
    logic stats_bad;
    dv_cmd_chk_t chk;
    dv_footprint_t fp;

    // Check every range against its space
    bound_bad = 1'b0;
    for (int k = 0; k < RANGES; k++) begin
      if (ranges[k].rd || ranges[k].wr) begin
        if (ranges[k].mem) begin
          bound_bad = bound_bad || (ranges[k].hi[SLOT_HI_W-1:AXI_ADDR_W] != '0);
        end else begin
          bound_bad = bound_bad || (ranges[k].hi >= SPM_SIZE);
        end
      end
    end
    plane_bad = info_s8.plane.en && ((SLOT_PROD_W + 1)'(info_s8.plane.stride) < row_ext_s8);

    // Softmax statistics against the scores, elements and scales; a range past the top has
    // already failed its bound, so the low bits suffice
    stats_bad = 1'b0;
    for (int k = 0; k < STATS_SLOT; k++) begin
      if (range_s8[k].rd || range_s8[k].wr) begin
        stats_bad = stats_bad || dv_cmd_overlap(
          fp_ranges[STATS_SLOT].base[SPM_ADDR_W-1:0],
          fp_ranges[STATS_SLOT].hi[SPM_ADDR_W-1:0],
          range_s8[k].base[SPM_ADDR_W-1:0],
          range_s8[k].hi[SPM_ADDR_W-1:0]
        );
      end
    end
    stats_bad = stats_bad && info_s8.stats;

    // Union of the scratchpad ranges on each side
    fp = '0;
    for (int k = 0; k < RANGES; k++) begin
      rd_lo[k] = SPM_TOP;
      rd_hi[k] = '0;
      wr_lo[k] = SPM_TOP;
      wr_hi[k] = '0;
      if (fp_ranges[k].rd && !fp_ranges[k].mem) begin
        fp.spm_rd_en = 1'b1;
        rd_lo[k] = fp_ranges[k].base[SPM_ADDR_W-1:0];
        rd_hi[k] = fp_ranges[k].hi[SPM_ADDR_W-1:0];
      end
      if (fp_ranges[k].wr && !fp_ranges[k].mem) begin
        fp.spm_wr_en = 1'b1;
        wr_lo[k] = fp_ranges[k].base[SPM_ADDR_W-1:0];
        wr_hi[k] = fp_ranges[k].hi[SPM_ADDR_W-1:0];
      end
    end
    fp.spm_rd_lo = dv_cmd_min(rd_lo);
    fp.spm_rd_hi = dv_cmd_max(rd_hi);
    fp.spm_wr_lo = dv_cmd_min(wr_lo);
    fp.spm_wr_hi = dv_cmd_max(wr_hi);

    // System memory ranges come from slot 0 (DMA) or slot 4 (array results)
    if (range_s8[0].mem && range_s8[0].rd) begin
      fp.mem_rd_en = 1'b1;
      fp.mem_rd_lo = range_s8[0].base;
      fp.mem_rd_hi = range_s8[0].hi[AXI_ADDR_W-1:0];
    end
    if (range_s8[0].mem && range_s8[0].wr) begin
      fp.mem_wr_en = 1'b1;
      fp.mem_wr_lo = range_s8[0].base;
      fp.mem_wr_hi = range_s8[0].hi[AXI_ADDR_W-1:0];
    end else if (range_s8[4].mem && range_s8[4].wr) begin
      fp.mem_wr_en = 1'b1;
      fp.mem_wr_lo = range_s8[4].base;
      fp.mem_wr_hi = range_s8[4].hi[AXI_ADDR_W-1:0];
    end

    chk = info_s8.chk;
    chk.field = chk.field || bound_bad || plane_bad || stats_bad;

    entry_next_s9.desc = info_s8.desc;
    entry_next_s9.ring_index = info_s8.ring_index;
    entry_next_s9.resp = info_s8.resp;
    entry_next_s9.desc_class = info_s8.desc_class;
    entry_next_s9.target = info_s8.target;
    entry_next_s9.footprint = fp;
    if (chk.opcode) entry_next_s9.code = ERR_OPCODE;
    else if (chk.reserved) entry_next_s9.code = ERR_RESERVED;
    else if (chk.training) entry_next_s9.code = ERR_TRAINING;
    else if (chk.format) entry_next_s9.code = ERR_FORMAT;
    else if (chk.field) entry_next_s9.code = ERR_FIELD;
    else if (chk.align) entry_next_s9.code = ERR_ALIGN;
    else if (chk.length) entry_next_s9.code = ERR_JOB_LENGTH;
    else entry_next_s9.code = ERR_NONE;
  end

endmodule

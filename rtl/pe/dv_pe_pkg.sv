// PE local definitions

package dv_pe_pkg;

  import dv_pkg::*;

  // Each PE module uses part of these constants, so a module linted alone
  // leaves some unused
  /* verilator lint_off UNUSEDPARAM */

  // E8M0 scale codes
  localparam logic [7:0] E8M0_NAN = 8'hFF;
  localparam int unsigned E8M0_BIAS = 127;

  // Datapath sizes
  localparam int unsigned PE_SUBMULS = 16;
  localparam int unsigned PE_GROUPS = 4;
  localparam int unsigned PE_SLOTS = 32;
  localparam int unsigned PE_WIDE_ELEMS = 4;

  // Product exponent code: exponent plus PE_EXP_OFFSET; code 0 marks no product
  localparam int unsigned PE_EXP_W = 10;
  localparam int signed PE_EXP_OFFSET = 512;

  // Aligned product field, window and normalized block significand
  localparam int unsigned PE_ALIGN_W = 22;
  localparam int unsigned PE_WIN_W = 28;
  localparam int unsigned PE_SIG_W = 27;
  localparam int unsigned PE_SHIFT_W = 5;
  localparam int unsigned PE_NEG_W = 6;

  // Exponent field of a 4x4 element, raised to 1 for subnormals and zero,
  // so that the element exponent is the field plus the format's smallest
  // exponent less one; 0 marks an element that takes no part in the block
  // maximum
  localparam int unsigned PE_NARROW_W = 5;

  // Window fraction bits by multiplier mode
  localparam int unsigned PE_FRAC_4X4 = 14;
  localparam int unsigned PE_FRAC_2X2 = 18;
  localparam int unsigned PE_FRAC_8X8 = 6;

  // Biased block exponent: a value is sig * 2^(exp - PE_EXP_BIAS_SIG)
  localparam int unsigned PE_BEXP_W = 12;
  localparam int signed PE_EXP_BIAS_SIG = 153;

  // FP32 fields
  localparam int unsigned FP32_EXP_W = 8;
  localparam logic [31:0] FP32_QNAN = 32'h7FC0_0000;
  localparam logic [31:0] FP32_POS_ZERO = 32'h0000_0000;

  // Multiplier mode of a step
  typedef enum logic [1:0] {
    PE_MODE_4X4 = 2'd0,
    PE_MODE_2X2 = 2'd1,
    PE_MODE_8X8 = 2'd2
  } dv_pe_mode_e;

  // Step markers carried down the PE pipeline
  typedef struct packed {
    logic valid;
    logic block_first;
    logic block_last;
    logic tile_first;
    logic tile_last;
    logic acc_load;
    logic buffer;
  } dv_pe_ctl_t;

  // Special-value summary of a step or block
  typedef struct packed {
    logic nan;
    logic pos_inf;
    logic neg_inf;
  } dv_pe_spec_t;

  // Operand with a 27-bit significand, as the adder takes it
  typedef struct packed {
    logic                        sign;
    logic signed [PE_BEXP_W-1:0] exp;
    logic [PE_SIG_W-1:0]         sig;
    logic                        nan;
    logic infinite;
  } dv_pe_fop_t;

  // One decoded element: value is (-1)^sign * sig * 2^exp
  typedef struct packed {
    logic              sign;
    logic [7:0]        sig;
    logic signed [9:0] exp;
    logic              zero;
    logic infinite;
    logic              nan;
  } dv_pe_elem_t;

  // Exponent of a wide element and whether its products join the maximum
  typedef struct packed {
    logic                counts;
    logic [PE_EXP_W-1:0] exp;
  } dv_pe_wide_exp_t;

  // Formats of an operand as one-hot selects
  typedef struct packed {
    logic mxint8;
    logic e5m2;
    logic e4m3;
    logic e3m2;
    logic e2m3;
    logic e2m1;
    logic bf16;
  } dv_pe_fmt_sel_t;

  function automatic dv_pe_fmt_sel_t fmt_select(dv_fmt_e fmt);
    dv_pe_fmt_sel_t sel;
    sel.mxint8 = (fmt == FMT_MXINT8);
    sel.e5m2   = (fmt == FMT_E5M2);
    sel.e4m3   = (fmt == FMT_E4M3);
    sel.e3m2   = (fmt == FMT_E3M2);
    sel.e2m3   = (fmt == FMT_E2M3);
    sel.e2m1   = (fmt == FMT_E2M1);
    sel.bf16   = (fmt == FMT_BF16);
    return sel;
  endfunction

  // Smallest element exponent of a 4x4 format, as float_elem takes it
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic signed [PE_BEXP_W-1:0] narrow_exp_min(dv_pe_fmt_sel_t sel);
    return ({PE_BEXP_W{sel.e5m2}} & PE_BEXP_W'(-17))
         | ({PE_BEXP_W{sel.e4m3}} & PE_BEXP_W'(-9))
         | ({PE_BEXP_W{sel.e3m2}} & PE_BEXP_W'(-5))
         | ({PE_BEXP_W{sel.e2m3 || sel.e2m1}} & PE_BEXP_W'(-3));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Element with significand bits (hidden bit first) and the exponent that
  // the smallest exponent field gives
  function automatic dv_pe_elem_t float_elem(logic sign, logic [4:0] exp_field,
                                             logic [2:0] man_field, logic signed [9:0] exp_min,
                                             logic infinite, logic nan);
    dv_pe_elem_t elem;
    elem.sign = sign;
    elem.sig = {4'b0, exp_field != 5'd0, man_field};
    elem.exp = (exp_field == 5'd0) ? exp_min : exp_min + signed'(10'(exp_field)) - 10'sd1;
    elem.infinite = infinite;
    elem.nan = nan;
    elem.zero = (elem.sig == 8'd0) && !infinite && !nan;
    return elem;
  endfunction

  // Decoders of single formats; FP significands are left-justified in four
  // bits, with three fraction bits
  function automatic dv_pe_elem_t decode_e5m2(logic [7:0] code);
    return float_elem(
        code[7],
        code[6:2],
        {
          code[1:0], 1'b0
        },
        -10'sd17,
        (code[6:2] == 5'd31) && (code[1:0] == 2'd0),
        (code[6:2] == 5'd31) && (code[1:0] != 2'd0)
    );
  endfunction

  function automatic dv_pe_elem_t decode_e4m3(logic [7:0] code);
    return float_elem(code[7], {1'b0, code[6:3]}, code[2:0], -10'sd9, 1'b0, code[6:0] == 7'h7F);
  endfunction

  function automatic dv_pe_elem_t decode_e3m2(logic [5:0] code);
    return float_elem(code[5], {2'b0, code[4:2]}, {code[1:0], 1'b0}, -10'sd5, 1'b0, 1'b0);
  endfunction

  function automatic dv_pe_elem_t decode_e2m3(logic [5:0] code);
    return float_elem(code[5], {3'b0, code[4:3]}, code[2:0], -10'sd3, 1'b0, 1'b0);
  endfunction

  function automatic dv_pe_elem_t decode_e2m1(logic [3:0] code);
    return float_elem(code[3], {3'b0, code[2:1]}, {code[0], 2'b0}, -10'sd3, 1'b0, 1'b0);
  endfunction

  // MXINT8 element, magnitude in eight bits
  function automatic dv_pe_elem_t decode_int8(logic [7:0] code);
    dv_pe_elem_t elem;
    elem.sign = code[7];
    elem.sig = code[7] ? -code : code;
    elem.exp = -10'sd6;
    elem.infinite = 1'b0;
    elem.nan = 1'b0;
    elem.zero = (code == 8'd0);
    return elem;
  endfunction

  // Any MX element, chosen by one-hot selects; BF16 is decoded apart
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dv_pe_elem_t decode_mx(dv_pe_fmt_sel_t sel, logic [7:0] code);
    return ({$bits(dv_pe_elem_t) {sel.mxint8}} & decode_int8(code)) |
        ({$bits(dv_pe_elem_t) {sel.e5m2}} & decode_e5m2(code)) |
        ({$bits(dv_pe_elem_t) {sel.e4m3}} & decode_e4m3(code)) |
        ({$bits(dv_pe_elem_t) {sel.e3m2}} & decode_e3m2(code[5:0])) |
        ({$bits(dv_pe_elem_t) {sel.e2m3}} & decode_e2m3(code[5:0])) |
        ({$bits(dv_pe_elem_t) {sel.e2m1}} & decode_e2m1(code[3:0]));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Element field of an MX operand for the 4x4 decoders
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] element_code(dv_pe_fmt_sel_t sel, logic [127:0] elems, int index);
    return ({8{sel.mxint8 || sel.e5m2 || sel.e4m3}} & elems[8*index+:8])
         | ({8{sel.e3m2 || sel.e2m3}} & {2'b0, elems[6*index+:6]})
         | ({8{sel.e2m1}} & {4'b0, elems[4*index+:4]});
  endfunction

  // Depthwise element field of a column
  function automatic logic [7:0] dw_field(dv_pe_fmt_sel_t sel, logic [127:0] elems,
                                          logic [2:0] column);
    return ({8{sel.mxint8 || sel.e5m2 || sel.e4m3}} & elems[8*column+:8])
         | ({8{sel.e3m2 || sel.e2m3}} & {2'b0, elems[6*column+:6]})
         | ({8{sel.e2m1}} & {4'b0, elems[4*column+:4]});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Decode one BF16 element, significand in eight bits
  function automatic dv_pe_elem_t decode_bf16(logic [15:0] code);
    dv_pe_elem_t elem;
    logic [7:0] exp_field;

    exp_field = code[14:7];
    elem.sign = code[15];
    elem.infinite = (exp_field == 8'hFF) && (code[6:0] == 7'd0);
    elem.nan = (exp_field == 8'hFF) && (code[6:0] != 7'd0);
    elem.sig = (exp_field == 8'hFF) ? 8'd0 : {exp_field != 8'd0, code[6:0]};
    elem.exp = (exp_field == 8'd0) ? -10'sd133 : signed'(10'(exp_field)) - 10'sd134;
    elem.zero = (elem.sig == 8'd0) && !elem.infinite && !elem.nan;
    return elem;
  endfunction

  // Depthwise element of any format, significand left-justified in eight bits
  function automatic dv_pe_elem_t decode_dw(dv_pe_fmt_sel_t sel, logic [7:0] field,
                                            dv_pe_elem_t bf16);
    dv_pe_elem_t elem;
    if (sel.bf16) begin
      elem = bf16;
    end else begin
      elem = decode_mx(sel, field);
      if (!sel.mxint8) begin
        elem.sig = {elem.sig[3:0], 4'b0};
        elem.exp = elem.exp - 10'sd4;
      end
    end
    return elem;
  endfunction

  // Unpack an FP32 bit pattern for the adder
  function automatic dv_pe_fop_t fp32_unpack(logic [31:0] value);
    dv_pe_fop_t op;
    logic [FP32_EXP_W-1:0] exp_field;

    exp_field = value[30:23];
    op.sign = value[31];
    op.exp = (exp_field == '0) ? PE_BEXP_W'(1) : PE_BEXP_W'(exp_field);
    op.sig = {exp_field != '0, value[22:0], 3'b000};
    op.nan = (exp_field == '1) && (value[22:0] != '0);
    op.infinite = (exp_field == '1) && (value[22:0] == '0);
    return op;
  endfunction

  // Alignment of two adder operands, from their exponents alone: which one
  // has the larger exponent, whether the other lies 32 or more below it, and
  // the low five bits of both differences
  localparam int unsigned PE_ALIGN_SHIFT_W = 5;

  typedef struct packed {
    logic                        a_larger;
    logic                        a_far;
    logic                        b_far;
    logic [PE_ALIGN_SHIFT_W-1:0] shift_a;
    logic [PE_ALIGN_SHIFT_W-1:0] shift_b;
  } dv_pe_falign_t;

  // Only the bits above the shift field of the differences are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic dv_pe_falign_t fadd_align(logic signed [PE_BEXP_W-1:0] exp_a,
                                               logic signed [PE_BEXP_W-1:0] exp_b);
    dv_pe_falign_t align;
    logic signed [PE_BEXP_W:0] a_minus_b;
    logic signed [PE_BEXP_W:0] b_minus_a;
    a_minus_b = (PE_BEXP_W + 1)'(exp_a) - (PE_BEXP_W + 1)'(exp_b);
    b_minus_a = (PE_BEXP_W + 1)'(exp_b) - (PE_BEXP_W + 1)'(exp_a);
    align.a_larger = !a_minus_b[PE_BEXP_W];
    align.a_far = |b_minus_a[PE_BEXP_W-1:PE_ALIGN_SHIFT_W];
    align.b_far = |a_minus_b[PE_BEXP_W-1:PE_ALIGN_SHIFT_W];
    // The shift amounts are written with inverted words, so that synthesis
    // builds them apart from the long carry chain of the compare
    align.shift_a = ~(~exp_b[PE_ALIGN_SHIFT_W-1:0] + exp_a[PE_ALIGN_SHIFT_W-1:0]);
    align.shift_b = ~(~exp_a[PE_ALIGN_SHIFT_W-1:0] + exp_b[PE_ALIGN_SHIFT_W-1:0]);
    return align;
  endfunction

  // The same alignment from both exponent differences
  function automatic dv_pe_falign_t fadd_align_diff(logic signed [PE_BEXP_W:0] a_minus_b,
                                                    logic signed [PE_BEXP_W:0] b_minus_a);
    dv_pe_falign_t align;
    align.a_larger = !a_minus_b[PE_BEXP_W];
    align.a_far = |b_minus_a[PE_BEXP_W-1:PE_ALIGN_SHIFT_W];
    align.b_far = |a_minus_b[PE_BEXP_W-1:PE_ALIGN_SHIFT_W];
    align.shift_a = b_minus_a[PE_ALIGN_SHIFT_W-1:0];
    align.shift_b = a_minus_b[PE_ALIGN_SHIFT_W-1:0];
    return align;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_on UNUSEDPARAM */

endpackage

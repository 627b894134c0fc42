// PE element exponents ahead of the operand registers

module dv_pe_exp
  import dv_pe_pkg::*;
(
    input  logic                                                 pe_exp_depthwise,
    input  logic            [              2:0]                  pe_exp_col,
    input  dv_pe_fmt_sel_t                                       pe_exp_sel,
    input  logic            [            127:0]                  pe_exp_elems,
    output logic            [   PE_SUBMULS-1:0][PE_NARROW_W-1:0] exp_pe_narrow,
    output dv_pe_wide_exp_t [PE_WIDE_ELEMS-1:0]                  exp_pe_wide
);

  // Every format is decoded from its own fields and the select comes last,
  // so that the select's fan-out settles while the fields are decoded

  // Exponents of the sixteen 4x4 elements; MXINT8 and BF16 never take 4x4
  // products
  for (genvar k = 0; k < PE_SUBMULS; k++) begin : g_narrow
    always_comb begin
      logic [7:0] field8;
      logic [5:0] field6;
      logic [3:0] field4;
      field8 = pe_exp_elems[8*k+:8];
      field6 = pe_exp_elems[6*k+:6];
      field4 = pe_exp_elems[4*k+:4];
      exp_pe_narrow[k] = {PE_NARROW_W{pe_exp_sel.e5m2}} &
          narrow_of(decode_e5m2(field8), field8[6:2]);
      exp_pe_narrow[k] |= {PE_NARROW_W{pe_exp_sel.e4m3}} & narrow_of(
          decode_e4m3(field8), PE_NARROW_W'(field8[6:3])
      );
      exp_pe_narrow[k] |= {PE_NARROW_W{pe_exp_sel.e3m2}} & narrow_of(
          decode_e3m2(field6), PE_NARROW_W'(field6[4:2])
      );
      exp_pe_narrow[k] |= {PE_NARROW_W{pe_exp_sel.e2m3}} & narrow_of(
          decode_e2m3(field6), PE_NARROW_W'(field6[4:3])
      );
      exp_pe_narrow[k] |= {PE_NARROW_W{pe_exp_sel.e2m1}} & narrow_of(
          decode_e2m1(field4), PE_NARROW_W'(field4[2:1])
      );
    end
  end

  // Exponents of the wide elements. Every MXINT8 product of a block counts,
  // zero or not, and its exponent is fixed.
  localparam int unsigned WIDE_W = $bits(dv_pe_wide_exp_t);

  dv_pe_wide_exp_t dw_exp;

  always_comb begin
    logic [7:0] field8;
    logic [5:0] field6;
    logic [3:0] field4;
    field8 = pe_exp_elems[8*pe_exp_col+:8];
    field6 = pe_exp_elems[6*pe_exp_col+:6];
    field4 = pe_exp_elems[4*pe_exp_col+:4];
    dw_exp = {WIDE_W{pe_exp_sel.mxint8}} & wide_of(decode_int8(field8));
    dw_exp |= {WIDE_W{pe_exp_sel.bf16}} & wide_of(decode_bf16(pe_exp_elems[16*pe_exp_col+:16]));
    dw_exp |= {WIDE_W{pe_exp_sel.e5m2}} & wide_of_dw(decode_e5m2(field8));
    dw_exp |= {WIDE_W{pe_exp_sel.e4m3}} & wide_of_dw(decode_e4m3(field8));
    dw_exp |= {WIDE_W{pe_exp_sel.e3m2}} & wide_of_dw(decode_e3m2(field6));
    dw_exp |= {WIDE_W{pe_exp_sel.e2m3}} & wide_of_dw(decode_e2m3(field6));
    dw_exp |= {WIDE_W{pe_exp_sel.e2m1}} & wide_of_dw(decode_e2m1(field4));
  end

  for (genvar g = 0; g < PE_WIDE_ELEMS; g++) begin : g_wide
    dv_pe_wide_exp_t lane_exp;

    always_comb begin
      if (pe_exp_sel.bf16) begin
        lane_exp = wide_of(decode_bf16(pe_exp_elems[16*g+:16]));
      end else begin
        lane_exp.counts = pe_exp_sel.mxint8;
        lane_exp.exp = PE_EXP_W'(-10'sd6);
      end

      if (!pe_exp_depthwise) begin
        exp_pe_wide[g] = lane_exp;
      end else if (g == 0) begin
        exp_pe_wide[g] = dw_exp;
      end else begin
        exp_pe_wide[g] = '0;
      end
    end
  end

  // These helpers read only the class and exponent fields of an element
  /* verilator lint_off UNUSEDSIGNAL */

  // Narrow exponent of a 4x4 element from its exponent field, 0 if it
  // takes no part in the maximum
  function automatic logic [PE_NARROW_W-1:0] narrow_of(dv_pe_elem_t elem,
                                                       logic [PE_NARROW_W-1:0] exp_field);
    if (elem.zero || elem.infinite || elem.nan) begin
      narrow_of = '0;
    end else if (exp_field == '0) begin
      narrow_of = PE_NARROW_W'(1);
    end else begin
      narrow_of = exp_field;
    end
  endfunction

  function automatic dv_pe_wide_exp_t wide_of(dv_pe_elem_t elem);
    wide_of.counts = !elem.zero && !elem.infinite && !elem.nan;
    wide_of.exp = PE_EXP_W'(elem.exp);
  endfunction

  // A depthwise MX floating-point significand is left-justified in eight
  // bits, four places above its 4x4 position
  function automatic dv_pe_wide_exp_t wide_of_dw(dv_pe_elem_t elem);
    wide_of_dw.counts = !elem.zero && !elem.infinite && !elem.nan;
    wide_of_dw.exp = PE_EXP_W'(elem.exp - 10'sd4);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

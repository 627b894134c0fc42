// MX element conversion, one lane

module dv_quant_conv
  import dv_pkg::*;
  import dv_vq_pkg::*;
(
    input  logic                  clk,
    input  logic                  advance,
    input  logic           [31:0] conv_elem_c1,
    input  logic signed    [ 8:0] conv_exp_c1,
    input  logic           [31:0] conv_rand_c1,
    input  logic                  conv_sr_c1,
    input  logic                  conv_nan_c1,
    input  dv_vq_fmt_par_t        conv_par_c1,
    output logic           [ 7:0] conv_code_c4,
    output logic                  conv_sat_c4
);

  // Element fields
  logic                  elem_sign;
  logic           [ 7:0] elem_exp;
  logic           [22:0] elem_frac;
  logic           [ 4:0] elem_msb;
  logic           [23:0] elem_sig;
  logic signed    [10:0] elem_log2;
  logic signed    [11:0] elem_eq;
  logic signed    [11:0] elem_under;
  logic signed    [11:0] elem_over;
  logic           [ 3:0] elem_short;
  logic signed    [11:0] elem_sr_room;
  logic                  elem_zero;

  logic                  sign_c2;
  logic           [23:0] sig_c2;
  logic           [ 3:0] shift_c2;
  logic           [ 4:0] rshift_c2;
  logic                  zero_c2;
  logic                  sr_c2;
  logic           [31:0] rand_c2;
  logic                  nan_c2;
  logic signed    [11:0] eff_c2;
  dv_vq_fmt_par_t        par_c2;

  logic           [38:0] shifted;
  logic           [ 6:0] kept;
  logic           [31:0] frac;
  logic                  sr_carry;
  logic                  round_up;

  logic                  sign_c3;
  logic           [ 7:0] mag_c3;
  logic                  nan_c3;
  logic signed    [11:0] eff_c3;
  // The last stage needs only the encoding fields
  /* verilator lint_off UNUSEDSIGNAL */
  dv_vq_fmt_par_t        par_c3;
  /* verilator lint_on UNUSEDSIGNAL */

  logic           [ 8:0] enc_base;
  logic           [ 9:0] enc;
  logic                  enc_sat;
  logic           [ 7:0] enc_mag;
  logic           [ 7:0] code;

  assign elem_sign = conv_elem_c1[31];
  assign elem_exp  = conv_elem_c1[30:23];
  assign elem_frac = conv_elem_c1[22:0];
  assign elem_zero = (elem_exp == '0) && (elem_frac == '0);

  // Normalize subnormal inputs
  always_comb begin
    elem_msb = '0;
    for (int i = 0; i < 23; i++) begin
      if (elem_frac[i]) begin
        elem_msb = 5'(i);
      end
    end
  end

  always_comb begin
    if (elem_exp != '0) begin
      elem_sig  = {1'b1, elem_frac};
      elem_log2 = signed'({3'b000, elem_exp}) - 11'sd127;
    end else begin
      elem_sig  = {1'b0, elem_frac} << (5'd23 - elem_msb);
      elem_log2 = signed'({6'b000000, elem_msb}) - 11'sd149;
    end
  end

  // Place the kept bits. The significand drops drop = 23 - mbits + max(0, under) bits, with
  // under = emin - eq, and keeps them left of bit 32 of the rounding frame. The shifts and
  // the test drop > 32 are taken from sums of the operands side by side, because a chain
  // of the eq, under, drop and compare steps misses the clock.
  assign elem_eq = 12'(elem_log2) - 12'(conv_exp_c1);
  assign elem_under = 12'(signed'(conv_par_c1.emin)) + 12'(conv_exp_c1) - 12'(elem_log2);

  // Find drop - 32 and 32 - drop, for under > 0
  assign elem_over = 12'(signed'(conv_par_c1.emin)) + 12'(conv_exp_c1) - 12'(elem_log2) -
      12'(signed'({1'b0, conv_par_c1.mbits})) - 12'sd9;
  assign elem_short = 4'(12'(elem_log2) - 12'(signed'(conv_par_c1.emin)) - 12'(conv_exp_c1) +
                        12'(signed'({1'b0, conv_par_c1.mbits})) + 12'sd9);

  // Count stochastic-rounding drops on the significand before normalization. For a
  // subnormal input, drop - (23 - msb) > 32 reduces to emin + exp + 117 - mbits > 0.
  assign elem_sr_room = 12'(signed'(conv_par_c1.emin)) + 12'(conv_exp_c1) + 12'sd117 -
      12'(signed'({1'b0, conv_par_c1.mbits}));

  always_ff @(posedge clk) begin
    if (advance) begin
      sign_c2 <= elem_sign;
      sig_c2  <= elem_sig;
      if (elem_over > 0) begin
        shift_c2 <= 4'd0;
      end else if (elem_under > 0) begin
        shift_c2 <= elem_short;
      end else begin
        shift_c2 <= 4'(5'd9 + 5'(conv_par_c1.mbits));
      end
      rshift_c2 <= (elem_over > 0) ? 5'(elem_over) : 5'd0;
      zero_c2  <= elem_zero || ((conv_sr_c1 && (elem_exp == '0)) ? (elem_sr_room > 0) :
          (elem_over > 0));
      sr_c2 <= conv_sr_c1;
      rand_c2 <= conv_rand_c1;
      nan_c2 <= conv_nan_c1;
      eff_c2 <= (elem_under < 0) ? elem_eq : 12'(signed'(conv_par_c1.emin));
      par_c2 <= conv_par_c1;
    end
  end

  // Round the magnitude
  // A subnormal input can drop more than 32 normalized bits and still round up stochastically,
  // because its low bits are the zeros that normalization shifted in
  assign shifted = (rshift_c2 != '0) ? ({15'd0, sig_c2} >> rshift_c2) : ({15'd0, sig_c2} << shift_c2);
  assign kept = shifted[38:32];
  assign frac = shifted[31:0];
  assign sr_carry = ({1'b0, frac} + {1'b0, rand_c2}) > 33'h0_FFFF_FFFF;
  assign round_up = sr_c2 ? sr_carry : (frac[31] && ((frac[30:0] != '0) || kept[0]));

  always_ff @(posedge clk) begin
    if (advance) begin
      sign_c3 <= sign_c2;
      mag_c3  <= zero_c2 ? 8'd0 : ({1'b0, kept} + 8'(round_up));
      nan_c3  <= nan_c2;
      eff_c3  <= zero_c2 ? 12'(signed'(par_c2.emin)) : eff_c2;
      par_c3  <= par_c2;
    end
  end

  // Encode and saturate
  assign enc_base = 9'(eff_c3 + 12'(signed'(par_c3.bias)) - 12'sd1);
  assign enc = ({1'b0, enc_base} << par_c3.mbits) + 10'(mag_c3);
  assign enc_sat = (enc > 10'(par_c3.max_code));
  assign enc_mag = enc_sat ? par_c3.max_code : enc[7:0];

  always_comb begin
    if (nan_c3) begin
      code = '0;
    end else if (par_c3.is_int) begin
      code = sign_c3 ? (8'd0 - enc_mag) : enc_mag;
    end else begin
      case (par_c3.width)
        4'd6:    code = {2'b00, sign_c3, enc_mag[4:0]};
        4'd4:    code = {4'b0000, sign_c3, enc_mag[2:0]};
        default: code = {sign_c3, enc_mag[6:0]};
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      conv_code_c4 <= code;
      conv_sat_c4  <= enc_sat && !nan_c3;
    end
  end

endmodule

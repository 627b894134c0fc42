// PE stages 2 and 3: precision-scalable multiplier and alignment

module dv_pe_mul
  import dv_pe_pkg::*;
(
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  dv_pe_ctl_t                                   dec_mul_ctl_s1,
    input  dv_pe_mode_e                                  dec_mul_mode_s1,
    input  logic        [PE_SUBMULS-1:0][           3:0] dec_mul_sub_a_s1,
    input  logic        [PE_SUBMULS-1:0][           3:0] dec_mul_sub_b_s1,
    input  logic        [  PE_SLOTS-1:0][  PE_EXP_W-1:0] dec_mul_code_s1,
    input  logic        [  PE_SLOTS-1:0]                 dec_mul_sign_s1,
    input  logic        [  PE_EXP_W-1:0]                 dec_mul_cmax_s1,
    input  logic        [  PE_EXP_W-1:0]                 dec_mul_cmax_pair,
    input  logic signed [ PE_BEXP_W-1:0]                 dec_mul_sigma_s1,
    input  logic                                         dec_mul_scale_nan_s1,
    input  dv_pe_spec_t                                  dec_mul_spec_s1,
    output dv_pe_ctl_t                                   mul_tree_ctl_s2,
    output dv_pe_mode_e                                  mul_tree_mode_s2,
    output logic signed [ PE_BEXP_W-1:0]                 mul_tree_sigma_s2,
    output logic                                         mul_tree_scale_nan_s2,
    output dv_pe_spec_t                                  mul_tree_spec_s2,
    output logic        [  PE_EXP_W-1:0]                 mul_tree_emax_s3,
    output logic        [  PE_SLOTS-1:0][PE_ALIGN_W-1:0] mul_tree_mag_s3,
    output logic        [  PE_SLOTS-1:0]                 mul_tree_neg_s3
);

  localparam int unsigned SUB_PER_GROUP = PE_SUBMULS / PE_GROUPS;
  localparam int unsigned SHIFT_MAX = (1 << PE_SHIFT_W) - 1;

  logic [PE_SUBMULS-1:0][         7:0] sub_product;
  logic [ PE_GROUPS-1:0][        15:0] group_product;
  logic [PE_SUBMULS-1:0][         7:0] product;

  logic [  PE_SLOTS-1:0][PE_EXP_W-1:0] code_s2;
  logic [  PE_SLOTS-1:0]               sign_s2;
  logic [PE_SUBMULS-1:0][         7:0] product_s2;

  logic [  PE_EXP_W-1:0]               emax_s2;
  logic [  PE_EXP_W-1:0]               emax;

  // Sixteen 4x4 sub-multipliers; 2x2 split for E2M1 x E2M1
  for (genvar k = 0; k < PE_SUBMULS; k++) begin : g_submul
    dv_pe_submul u_submul (
        .mul_sub_a      (dec_mul_sub_a_s1[k]),
        .mul_sub_b      (dec_mul_sub_b_s1[k]),
        .mul_sub_split  (dec_mul_mode_s1 == PE_MODE_2X2),
        .sub_mul_product(sub_product[k])
    );
  end

  // Combine each group of four into an 8x8 product
  for (genvar g = 0; g < PE_GROUPS; g++) begin : g_group
    always_comb begin
      group_product[g] = {8'b0, sub_product[SUB_PER_GROUP*g]}
                       + {4'b0, sub_product[SUB_PER_GROUP*g+1], 4'b0}
                       + {4'b0, sub_product[SUB_PER_GROUP*g+2], 4'b0}
                       + {sub_product[SUB_PER_GROUP*g+3], 8'b0};
    end
  end

  // Keep an 8x8 product in the first two product bytes of its group
  always_comb begin
    product = sub_product;
    if (dec_mul_mode_s1 == PE_MODE_8X8) begin
      for (int g = 0; g < PE_GROUPS; g++) begin
        product[SUB_PER_GROUP*g]   = group_product[g][7:0];
        product[SUB_PER_GROUP*g+1] = group_product[g][15:8];
      end
    end
  end

  // Stage 2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_tree_ctl_s2 <= '0;
    end else begin
      mul_tree_ctl_s2.valid <= dec_mul_ctl_s1.valid;
      if (dec_mul_ctl_s1.valid) begin
        mul_tree_ctl_s2 <= dec_mul_ctl_s1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dec_mul_ctl_s1.valid) begin
      mul_tree_mode_s2 <= dec_mul_mode_s1;
      mul_tree_sigma_s2 <= dec_mul_sigma_s1;
      mul_tree_scale_nan_s2 <= dec_mul_scale_nan_s1;
      mul_tree_spec_s2 <= dec_mul_spec_s1;
      code_s2 <= dec_mul_code_s1;
      sign_s2 <= dec_mul_sign_s1;
      product_s2 <= product;
    end
  end

  // Block maximum, chosen as the block's first step enters stage 2 and held
  // for its other steps. A longer block looks one step ahead, because its
  // steps arrive back to back and the next one is then in stage 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emax_s2 <= '0;
    end else if (dec_mul_ctl_s1.valid && dec_mul_ctl_s1.block_first) begin
      emax_s2 <= dec_mul_ctl_s1.block_last ? dec_mul_cmax_s1 : dec_mul_cmax_pair;
    end
  end

  assign emax = emax_s2;

  assign mul_tree_emax_s3 = emax;

  // Align each product to the block maximum and truncate at the window LSB;
  // the four pieces of an 8x8 product share their group's shifter
  for (genvar k = 0; k < PE_SUBMULS; k++) begin : g_align
    logic [PE_ALIGN_W-1:0] field_even;
    logic [PE_ALIGN_W-1:0] field_odd;
    logic [PE_SHIFT_W-1:0] shift_even;
    logic [PE_SHIFT_W-1:0] shift_odd;
    logic [PE_ALIGN_W-1:0] field_wide;

    if ((k % SUB_PER_GROUP) == 0) begin : g_wide
      assign field_wide = {product_s2[k+1], product_s2[k], PE_FRAC_8X8'(0)};
    end else begin : g_narrow
      assign field_wide = '0;
    end

    always_comb begin
      case (mul_tree_mode_s2)
        PE_MODE_2X2: begin
          field_even = {product_s2[k][3:0], PE_FRAC_2X2'(0)};
          field_odd  = {product_s2[k][7:4], PE_FRAC_2X2'(0)};
        end
        PE_MODE_8X8: begin
          field_even = field_wide;
          field_odd  = '0;
        end
        default: begin
          field_even = {product_s2[k], PE_FRAC_4X4'(0)};
          field_odd  = '0;
        end
      endcase
      shift_even = shift_amount(emax, code_s2[2*k]);
      shift_odd  = shift_amount(emax, code_s2[2*k+1]);
    end

    assign mul_tree_mag_s3[2*k]   = field_even >> shift_even;
    assign mul_tree_mag_s3[2*k+1] = field_odd >> shift_odd;
    assign mul_tree_neg_s3[2*k]   = sign_s2[2*k];
    assign mul_tree_neg_s3[2*k+1] = sign_s2[2*k+1];
  end

  // Distance below the block maximum, saturated past the window
  function automatic logic [PE_SHIFT_W-1:0] shift_amount(logic [PE_EXP_W-1:0] block_max,
                                                         logic [PE_EXP_W-1:0] code);
    logic [PE_EXP_W-1:0] distance;
    distance = block_max - code;
    shift_amount = (distance > PE_EXP_W'(SHIFT_MAX)) ? PE_SHIFT_W'(SHIFT_MAX) : distance[PE_SHIFT_W-1:0];
  endfunction

endmodule

// PE sparse A selection

module dv_pe_sparse
  import dv_pkg::*;
  import dv_pe_pkg::*;
(
    input  logic                  pe_sparse_sparse,
    // BF16 has no sparse form
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_pe_fmt_sel_t        pe_sparse_sel_a,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  pe_sparse_pair_2x2,
    input  dv_lane_step_t         pe_sparse_a,
    input  dv_a_ext_t             pe_sparse_a_ext,
    input  logic           [31:0] pe_sparse_index,
    output dv_lane_step_t         sparse_pe_a,
    output logic                  sparse_pe_nan
);

  localparam int unsigned POSITIONS = 32;
  localparam int unsigned GROUP = 4;
  localparam int unsigned GROUPS = POSITIONS / GROUP;
  localparam int unsigned VALUES = 16;
  localparam int unsigned INT8_VALUES = 4;

  logic [POSITIONS-1:0][7:0] position;
  logic [   VALUES-1:0][7:0] chosen;
  logic [   VALUES-1:0][1:0] index;
  logic [   GROUPS-1:0]      group_nan;

  // Unpack the step's A positions into byte fields. A sparse step holds the
  // positions of two dense steps, the first in elems and the second in
  // elems_hi, except for E2M1 against E2M1, whose one dense step already
  // holds all 32.
  always_comb begin
    for (int p = 0; p < POSITIONS; p++) begin
      logic [7:0] wide;
      logic [7:0] mid;
      logic [7:0] narrow;
      logic [7:0] int8_field;
      wide = (p < VALUES) ? pe_sparse_a.elems[8*p+:8] : pe_sparse_a_ext.elems_hi[8*(p-VALUES)+:8];
      mid = (p < VALUES) ? {2'b0, pe_sparse_a.elems[6*p+:6]}
          : {2'b0, pe_sparse_a_ext.elems_hi[6*(p-VALUES)+:6]};
      if (pe_sparse_pair_2x2 || (p < VALUES)) begin
        narrow = {4'b0, pe_sparse_a.elems[4*p+:4]};
      end else begin
        narrow = {4'b0, pe_sparse_a_ext.elems_hi[4*(p-VALUES)+:4]};
      end
      if (p < INT8_VALUES) begin
        int8_field = pe_sparse_a.elems[8*p+:8];
      end else if (p < 2 * INT8_VALUES) begin
        int8_field = pe_sparse_a_ext.elems_hi[8*(p-INT8_VALUES)+:8];
      end else begin
        int8_field = '0;
      end
      position[p] = ({8{pe_sparse_sel_a.e5m2 || pe_sparse_sel_a.e4m3}} & wide)
                  | ({8{pe_sparse_sel_a.e3m2 || pe_sparse_sel_a.e2m3}} & mid)
                  | ({8{pe_sparse_sel_a.e2m1}} & narrow)
                  | ({8{pe_sparse_sel_a.mxint8}} & int8_field);
    end
  end

  // Each stored value takes the A element of its group that its index names
  always_comb begin
    for (int k = 0; k < VALUES; k++) begin
      index[k]  = pe_sparse_index[2*k+:2];
      chosen[k] = position[GROUP*(k/2)+int'(index[k])];
    end
  end

  // Pack the chosen elements as a dense step of the pair packs them; an
  // MXINT8 step has four
  always_comb begin
    sparse_pe_a = pe_sparse_a;
    if (pe_sparse_sparse) begin
      sparse_pe_a.elems = '0;
      for (int k = 0; k < VALUES; k++) begin
        if (pe_sparse_sel_a.e5m2 || pe_sparse_sel_a.e4m3) begin
          sparse_pe_a.elems[8*k+:8] = chosen[k];
        end else if (pe_sparse_sel_a.e3m2 || pe_sparse_sel_a.e2m3) begin
          sparse_pe_a.elems[6*k+:6] = chosen[k][5:0];
        end else if (pe_sparse_sel_a.e2m1) begin
          sparse_pe_a.elems[4*k+:4] = chosen[k][3:0];
        end else if (k < INT8_VALUES) begin
          sparse_pe_a.elems[8*k+:8] = chosen[k];
        end
      end
    end
  end

  // A NaN or Inf at a position that no stored value of its group selects
  // meets a zero weight, so the block becomes NaN. MXINT8 has no such
  // elements.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_nan[g] = 1'b0;
      for (int i = 0; i < GROUP; i++) begin
        if ((index[2*g] != 2'(i)) && (index[2*g+1] != 2'(i))) begin
          group_nan[g] = group_nan[g] | pe_sparse_a_ext.special[GROUP*g+i];
        end
      end
    end
    sparse_pe_nan = pe_sparse_sparse && !pe_sparse_sel_a.mxint8 && |group_nan;
  end

endmodule

// Softmax row partial pairs

module dv_smx_partials
  import dv_smx_pkg::*;
#(
    parameter int unsigned TAG_W = 1
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        enable,
    input  logic                        chunk_valid_c0,
    input  logic                        chunk_first_c0,
    input  logic                        chunk_last_c0,
    input  dv_smx_pair_t                chunk_pair_c0,
    input  logic         [   TAG_W-1:0] chunk_tag_c0,
    output logic                        row_valid_c5,
    output dv_smx_pair_t [PARTIALS-1:0] row_partials_c5,
    output logic         [   TAG_W-1:0] row_tag_c5
);

  localparam int unsigned SLOT_W = $clog2(PARTIALS);

  typedef struct packed {
    logic [TAG_W-1:0]    tag;
    logic [SLOT_W-1:0]   slot;
    logic                last;
    logic [PARTIALS-1:0] seen;
  } dv_smx_slot_tag_t;

  logic             [  SLOT_W-1:0] slot_q;
  logic             [PARTIALS-1:0] seen_q;
  logic             [  SLOT_W-1:0] slot;
  logic             [PARTIALS-1:0] seen;
  dv_smx_pair_t                    partial;
  dv_smx_slot_tag_t                slot_tag_c0;

  logic                            merge_valid_c4;
  dv_smx_pair_t                    merge_sum_c4;
  dv_smx_slot_tag_t                slot_tag_c4;

  dv_smx_pair_t     [PARTIALS-1:0] partial_q;
  dv_smx_pair_t     [PARTIALS-1:0] emit;

  // Place the chunk in its partial
  assign slot = chunk_first_c0 ? '0 : slot_q;
  assign seen = chunk_first_c0 ? '0 : seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      seen_q <= '0;
    end else if (enable && chunk_valid_c0) begin
      slot_q <= slot + SLOT_W'(1);
      seen_q <= seen | (PARTIALS'(1) << slot);
    end
  end

  // Take the partial. A partial that this row has used before is either leaving the merge in
  // this cycle or already held, since its last chunk entered at least MERGE_LAT cycles ago.
  always_comb begin
    if (!seen[slot]) begin
      partial = SMX_PAIR_EMPTY;
    end else if (merge_valid_c4 && (slot_tag_c4.slot == slot)) begin
      partial = merge_sum_c4;
    end else begin
      partial = partial_q[slot];
    end
  end

  assign slot_tag_c0 = '{
          tag: chunk_tag_c0,
          slot: slot,
          last: chunk_last_c0,
          seen: seen | (PARTIALS'(1) << slot)
      };

  dv_smx_merge #(
      .TAG_W($bits(dv_smx_slot_tag_t))
  ) u_merge (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .merge_valid_m0(chunk_valid_c0),
      .merge_a_m0    (partial),
      .merge_b_m0    (chunk_pair_c0),
      .merge_tag_m0  (slot_tag_c0),
      .merge_valid_m4(merge_valid_c4),
      .merge_sum_m4  (merge_sum_c4),
      .merge_tag_m4  (slot_tag_c4)
  );

  // Hold the merged partials
  always_ff @(posedge clk) begin
    if (enable && merge_valid_c4) begin
      partial_q[slot_tag_c4.slot] <= merge_sum_c4;
    end
  end

  // Emit the row after its last merge, with the empty pair in partials it never reached
  always_comb begin
    for (int p = 0; p < PARTIALS; p++) begin
      if (SLOT_W'(p) == slot_tag_c4.slot) begin
        emit[p] = merge_sum_c4;
      end else if (slot_tag_c4.seen[p]) begin
        emit[p] = partial_q[p];
      end else begin
        emit[p] = SMX_PAIR_EMPTY;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_c5 <= 1'b0;
    end else if (enable) begin
      row_valid_c5 <= merge_valid_c4 && slot_tag_c4.last;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && merge_valid_c4 && slot_tag_c4.last) begin
      row_partials_c5 <= emit;
      row_tag_c5      <= slot_tag_c4.tag;
    end
  end

endmodule

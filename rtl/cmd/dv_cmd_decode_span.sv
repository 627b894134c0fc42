// Footprint range arithmetic

module dv_cmd_decode_span
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic clk,

    // Stage loads
    input logic load_s3,
    input logic load_s4,
    input logic load_s5,
    input logic load_s6,
    input logic load_s7,
    input logic load_s8,

    // Slots from the field checks
    input dv_cmd_slot_t [SLOTS-1:0] slot_s2,

    // Destination row of a DMA descriptor, or a sparse CONV weight row
    input logic                  plane_mem_s4,
    input logic                  plane_taps_s4,
    input logic [SPM_ADDR_W-1:0] plane_bytes_s4,

    // Convolution results in system memory
    input logic                   pixels_s6,
    input logic [SLOT_SPAN_W-1:0] pixels_span_s6,

    // Ranges, and the extent of one DMA destination plane
    output dv_cmd_range_t [SLOTS-1:0] range_s8,
    output logic [SLOT_PROD_W:0] row_ext_s8
);

  localparam int unsigned STRIDE_BYTES = SLOT_STRIDE_W / 8;
  localparam int unsigned PART_W = SLOT_COUNT_W + 8;
  localparam int unsigned HALF_W = SLOT_STRIDE_W / 2;
  localparam int unsigned HALF_SUM_W = PART_W + 9;
  localparam int unsigned UPPER_W = SLOT_PROD_W - HALF_W;
  localparam int unsigned WORD_W = AXI_ADDR_W / 2;
  localparam int unsigned TOP_W = SLOT_HI_W - WORD_W;
  localparam int unsigned PROD_HI_W = SLOT_PROD_W - WORD_W;
  localparam int unsigned SPAN_HI_W = SLOT_SPAN_W - WORD_W;
  localparam int unsigned EXT_HI_W = SLOT_PROD_W + 1 - WORD_W;

  // Slot flags and base, carried to the end
  typedef struct packed {
    logic                  rd;
    logic                  wr;
    logic                  mem;
    logic                  pair;
    logic                  last_row;
    logic [AXI_ADDR_W-1:0] base;
  } dv_cmd_slot_head_t;

  dv_cmd_slot_head_t [SLOTS-1:0] head_s3;
  dv_cmd_slot_head_t [SLOTS-1:0] head_s4;
  dv_cmd_slot_head_t [SLOTS-1:0] head_s5;
  dv_cmd_slot_head_t [SLOTS-1:0] head_s6;
  dv_cmd_slot_head_t [SLOTS-1:0] head_s7;
  dv_cmd_slot_head_t [SLOTS-1:0] head_s8;

  // Stage 3: count times each stride byte, and the tail less one
  logic [SLOTS-1:0][STRIDE_BYTES-1:0][PART_W-1:0] part_s3;
  logic [SLOTS-1:0][SLOT_TAIL_W-1:0] tail_m1_s3;

  // Stage 4: byte pairs summed, base plus tail low word
  logic [SLOTS-1:0][1:0][HALF_SUM_W-1:0] half_s4;
  logic [SLOTS-1:0][WORD_W:0] base_lo_s4;

  // Stage 5: slot products and the products their pairs add, base plus tail high word
  logic [SLOTS-1:0][SLOT_PROD_W-1:0] prod_next_s4;
  logic [SLOTS-1:0][SLOT_PROD_W-1:0] prod_s5;
  logic [SLOTS-1:0][SLOT_PROD_W-1:0] paired_s5;
  logic [SLOT_PROD_W-1:0] row_prod_s5;
  logic [SLOTS-1:0][WORD_W-1:0] base_lo_s5;
  logic [SLOTS-1:0][WORD_W:0] base_hi_s5;
  logic [SPM_ADDR_W-1:0] plane_bytes_s5;

  // Stage 6: low words of the spans and of the destination row extent
  logic [SLOTS-1:0][WORD_W:0] span_lo_s6;
  logic [SLOTS-1:0][PROD_HI_W-1:0] prod_hi_s6;
  logic [SLOTS-1:0][PROD_HI_W-1:0] paired_hi_s6;
  logic [SLOTS-1:0][WORD_W-1:0] base_lo_s6;
  logic [SLOTS-1:0][WORD_W:0] base_hi_s6;
  logic [WORD_W:0] row_ext_lo_s6;
  logic [PROD_HI_W-1:0] row_prod_hi_s6;

  // Stage 7: low word of the last byte, high words of the spans
  logic [SLOTS-1:0][WORD_W:0] end_lo_s7;
  logic [SLOTS-1:0][SPAN_HI_W-1:0] span_hi_s7;
  logic [SLOTS-1:0][WORD_W:0] base_hi_s7;
  logic [SLOT_PROD_W:0] row_ext_s7;

  // Stage 8: last byte
  logic [SLOTS-1:0][SLOT_HI_W-1:0] hi_s8;

  // Stages 6 to 8: start of the last row of a scratchpad slot
  logic [SPM_ADDR_W-1:0] last_start_s6;
  logic [SPM_ADDR_W-1:0] last_start_s7;
  logic [SPM_ADDR_W-1:0] last_start_s8;

  // Stage 3
  always_ff @(posedge clk) begin
    if (load_s3) begin
      for (int k = 0; k < SLOTS; k++) begin
        head_s3[k].rd <= slot_s2[k].rd;
        head_s3[k].wr <= slot_s2[k].wr;
        head_s3[k].mem <= slot_s2[k].mem;
        head_s3[k].pair <= slot_s2[k].pair;
        head_s3[k].last_row <= slot_s2[k].last_row;
        head_s3[k].base <= slot_s2[k].base;
        for (int b = 0; b < STRIDE_BYTES; b++) begin
          part_s3[k][b] <= PART_W'(slot_s2[k].count) * PART_W'(slot_s2[k].stride[8*b+:8]);
        end
        // An empty tail only comes with a field error or an unused slot
        tail_m1_s3[k] <= (slot_s2[k].tail == '0) ? '0 : slot_s2[k].tail - 1'b1;
      end
    end
  end

  // Stage 4
  always_ff @(posedge clk) begin
    if (load_s4) begin
      head_s4 <= head_s3;
      for (int k = 0; k < SLOTS; k++) begin
        for (int h = 0; h < 2; h++) begin
          half_s4[k][h] <= HALF_SUM_W'(part_s3[k][2*h]) + (HALF_SUM_W'(part_s3[k][2*h+1]) << 8);
        end
        base_lo_s4[k] <= (WORD_W + 1)'(head_s3[k].base[WORD_W-1:0]) + (WORD_W + 1)'(tail_m1_s3[k]);
      end
    end
  end

  // Slot products from their two halves
  always_comb begin
    for (int k = 0; k < SLOTS; k++) begin
      prod_next_s4[k] = {
        UPPER_W'(half_s4[k][0][HALF_SUM_W-1:HALF_W] + half_s4[k][1]), half_s4[k][0][HALF_W-1:0]
      };
    end
  end

  // Stage 5: a paired slot takes the next slot's product as well. The index slot of a sparse
  // CONV takes four times the weight scale slot's tap product instead, because every tap
  // holds 4 index bytes for each scale byte.
  always_ff @(posedge clk) begin
    if (load_s5) begin
      head_s5 <= head_s4;
      prod_s5 <= prod_next_s4;
      for (int k = 0; k < SLOTS; k++) begin
        if (k == INDEX_SLOT) begin
          paired_s5[k] <= head_s4[k].pair ? prod_next_s4[INDEX_PAIR_SLOT] << 2 : '0;
        end else begin
          paired_s5[k] <= (head_s4[k].pair && (k + 1 < SLOTS)) ? prod_next_s4[(k+1)%SLOTS] : '0;
        end
        base_lo_s5[k] <= base_lo_s4[k][WORD_W-1:0];
        base_hi_s5[k] <= (WORD_W + 1)'(head_s4[k].base[AXI_ADDR_W-1:WORD_W]) +
            (WORD_W + 1)'(base_lo_s4[k][WORD_W]);
      end
      if (plane_taps_s4) row_prod_s5 <= prod_next_s4[1];
      else row_prod_s5 <= plane_mem_s4 ? prod_next_s4[0] : prod_next_s4[2];
      plane_bytes_s5 <= plane_bytes_s4;
    end
  end

  // Stage 6
  always_ff @(posedge clk) begin
    if (load_s6) begin
      head_s6 <= head_s5;
      base_lo_s6 <= base_lo_s5;
      base_hi_s6 <= base_hi_s5;
      for (int k = 0; k < SLOTS; k++) begin
        span_lo_s6[k] <= (WORD_W + 1)'(prod_s5[k][WORD_W-1:0]) +
            (WORD_W + 1)'(paired_s5[k][WORD_W-1:0]);
        prod_hi_s6[k] <= prod_s5[k][SLOT_PROD_W-1:WORD_W];
        paired_hi_s6[k] <= paired_s5[k][SLOT_PROD_W-1:WORD_W];
      end
      row_ext_lo_s6 <= (WORD_W + 1)'(row_prod_s5[WORD_W-1:0]) + (WORD_W + 1)'(plane_bytes_s5);
      row_prod_hi_s6 <= row_prod_s5[SLOT_PROD_W-1:WORD_W];

      // A start past the scratchpad wraps here, but the last byte is then out of bounds
      last_start_s6 <= head_s5[LAST_ROW_SLOT].base[SPM_ADDR_W-1:0] +
          prod_s5[LAST_ROW_SLOT][SPM_ADDR_W-1:0];
    end
  end

  // Stage 7: the pixel span stands in for the slot's own span of convolution results
  always_ff @(posedge clk) begin
    if (load_s7) begin
      head_s7 <= head_s6;
      base_hi_s7 <= base_hi_s6;
      for (int k = 0; k < SLOTS; k++) begin
        if (((k == PIXEL_SLOT) || (k == PARTIAL_SLOT)) && pixels_s6) begin
          end_lo_s7[k]  <= (WORD_W + 1)'(base_lo_s6[k]) + (WORD_W + 1)'(pixels_span_s6[WORD_W-1:0]);
          span_hi_s7[k] <= pixels_span_s6[SLOT_SPAN_W-1:WORD_W];
        end else begin
          end_lo_s7[k] <= (WORD_W + 1)'(base_lo_s6[k]) + (WORD_W + 1)'(span_lo_s6[k][WORD_W-1:0]);
          span_hi_s7[k] <= SPAN_HI_W'(prod_hi_s6[k]) + SPAN_HI_W'(paired_hi_s6[k]) +
              SPAN_HI_W'(span_lo_s6[k][WORD_W]);
        end
      end
      row_ext_s7 <= {
        EXT_HI_W'(row_prod_hi_s6) + EXT_HI_W'(row_ext_lo_s6[WORD_W]), row_ext_lo_s6[WORD_W-1:0]
      };
      last_start_s7 <= last_start_s6;
    end
  end

  // Stage 8
  always_ff @(posedge clk) begin
    if (load_s8) begin
      head_s8 <= head_s7;
      row_ext_s8 <= row_ext_s7;
      last_start_s8 <= last_start_s7;
      for (int k = 0; k < SLOTS; k++) begin
        hi_s8[k] <= {
          TOP_W'(base_hi_s7[k]) + TOP_W'(span_hi_s7[k]) + TOP_W'(end_lo_s7[k][WORD_W]),
          end_lo_s7[k][WORD_W-1:0]
        };
      end
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_range
    assign range_s8[k].rd  = head_s8[k].rd;
    assign range_s8[k].wr  = head_s8[k].wr;
    assign range_s8[k].mem = head_s8[k].mem;
    if (k == LAST_ROW_SLOT) begin : g_last_row
      assign range_s8[k].base = head_s8[k].last_row ? AXI_ADDR_W'(last_start_s8) : head_s8[k].base;
    end else begin : g_base
      assign range_s8[k].base = head_s8[k].base;
    end
    assign range_s8[k].hi = hi_s8[k];
  end

endmodule

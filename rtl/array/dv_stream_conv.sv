// Streamer convolution pixel rows

module dv_stream_conv
  import dv_pkg::SPM_ADDR_W, dv_pkg::SPM_WADDR_W, dv_pkg::dv_desc_conv_t;
  import dv_array_pkg::*;
#(
    parameter int unsigned ROWS = dv_pkg::ROWS,
    localparam int unsigned COORD_W = 20,
    localparam int unsigned LANE_W = $clog2(ROWS + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     conv_start,
    // Only the input geometry is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_desc_conv_t            conv_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                     conv_ready,
    input  logic                     conv_stripe_step,
    input  logic                     conv_tap_reset,
    input  logic                     conv_tap_step,
    output logic                     conv_tap_last,
    output dv_lane_row_t  [ROWS-1:0] conv_rows
);

  localparam int unsigned STEP_W = 5;

  // A product is stored one step after its operands are chosen, so no step reads the product
  // of the step just before it.
  typedef enum logic [STEP_W-1:0] {
    SETUP_WS1,
    SETUP_ROW,
    SETUP_SROW,
    SETUP_SPITCH1,
    SETUP_SSPITCH1,
    SETUP_SROW1,
    SETUP_SSROW1,
    SETUP_WS1PITCH,
    SETUP_WS1SPITCH,
    SETUP_PADROW,
    SETUP_PADSROW,
    SETUP_DIVIDE,
    SETUP_QS,
    SETUP_RS,
    SETUP_QSROW,
    SETUP_QSSROW,
    SETUP_RSPITCH,
    SETUP_RSSPITCH,
    SETUP_PADPITCH,
    SETUP_PADSPITCH,
    SETUP_SUMS,
    SETUP_WRAPS,
    SETUP_FIRST,
    SETUP_LANES,
    SETUP_DONE
  } setup_e;

  // Output pixel of each lane and the input pixel under kernel tap (0, 0)
  typedef struct packed {
    logic [15:0]               ox;
    logic [15:0]               oy;
    logic signed [COORD_W-1:0] ix;
    logic signed [COORD_W-1:0] iy;
    logic [SPM_ADDR_W-1:0]     addr;
    logic [SPM_ADDR_W-1:0]     scale;
  } lane_pixel_t;

  setup_e                       setup_q;
  logic        [    LANE_W-1:0] lane_q;
  logic        [SPM_ADDR_W-1:0] mul_a;
  logic        [SPM_ADDR_W-1:0] mul_b;
  logic        [SPM_ADDR_W-1:0] mul_a_q;
  logic        [SPM_ADDR_W-1:0] mul_b_q;
  setup_e                       mul_step_q;
  logic        [SPM_ADDR_W-1:0] mul_p;

  // Descriptor fields and products
  logic        [           2:0] stride;
  logic        [           2:0] pad;
  logic        [SPM_ADDR_W-1:0] pitch;
  logic        [SPM_ADDR_W-1:0] spitch;
  logic        [SPM_ADDR_W-1:0] row_q;
  logic        [SPM_ADDR_W-1:0] srow_q;
  logic        [SPM_ADDR_W-1:0] spitch1_q;
  logic        [SPM_ADDR_W-1:0] sspitch1_q;
  logic        [SPM_ADDR_W-1:0] srow1_q;
  logic        [SPM_ADDR_W-1:0] ssrow1_q;
  logic        [SPM_ADDR_W-1:0] ws1_q;
  logic        [SPM_ADDR_W-1:0] ws1pitch_q;
  logic        [SPM_ADDR_W-1:0] ws1spitch_q;
  logic        [SPM_ADDR_W-1:0] padrow_q;
  logic        [SPM_ADDR_W-1:0] padsrow_q;
  logic        [SPM_ADDR_W-1:0] padpitch_q;
  logic        [SPM_ADDR_W-1:0] padspitch_q;
  logic        [          15:0] quotient_q;
  logic        [          15:0] remainder_q;
  logic        [          15:0] wrap_at_q;
  logic        [          15:0] wrap_dx_q;
  logic        [          15:0] last_x_q;
  logic        [SPM_ADDR_W-1:0] qs_q;
  logic        [SPM_ADDR_W-1:0] rs_q;
  logic        [SPM_ADDR_W-1:0] qsrow_q;
  logic        [SPM_ADDR_W-1:0] qssrow_q;
  logic        [SPM_ADDR_W-1:0] rspitch_q;
  logic        [SPM_ADDR_W-1:0] rsspitch_q;

  // Steps between pixels
  logic        [SPM_ADDR_W-1:0] base_addr_q;
  logic        [SPM_ADDR_W-1:0] base_scale_q;
  logic        [SPM_ADDR_W-1:0] one_wrap_addr_q;
  logic        [SPM_ADDR_W-1:0] one_wrap_scale_q;
  logic        [SPM_ADDR_W-1:0] stripe_addr_q;
  logic        [SPM_ADDR_W-1:0] stripe_scale_q;
  logic        [SPM_ADDR_W-1:0] stripe_wrap_addr_q;
  logic        [SPM_ADDR_W-1:0] stripe_wrap_scale_q;

  // Kernel tap
  logic        [           2:0] tap_y_q;
  logic        [           2:0] tap_x_q;
  logic        [SPM_ADDR_W-1:0] tap_addr_q;
  logic        [SPM_ADDR_W-1:0] tap_row_addr_q;
  logic        [SPM_ADDR_W-1:0] tap_scale_q;
  logic        [SPM_ADDR_W-1:0] tap_row_scale_q;

  lane_pixel_t [      ROWS-1:0] pixel_q;
  lane_pixel_t [      ROWS-1:0] pixel_stripe;
  logic        [      ROWS-1:0] wrap_q;
  logic        [      ROWS-1:0] wrap_next;
  lane_pixel_t                  pixel_one;
  lane_pixel_t                  pixel_last_q;

  assign stride = conv_desc.stride_m1 + 3'd1;
  assign pad    = conv_desc.pad;
  assign pitch  = conv_desc.pixel_pitch;
  assign spitch = SPM_ADDR_W'(conv_desc.ifm_scale_pitch);

  // One shared multiplier, one product per setup step
  always_comb begin
    mul_a = '0;
    mul_b = '0;
    case (setup_q)
      SETUP_ROW: begin
        mul_a = SPM_ADDR_W'(conv_desc.in_w);
        mul_b = pitch;
      end
      SETUP_SROW: begin
        mul_a = SPM_ADDR_W'(conv_desc.in_w);
        mul_b = spitch;
      end
      SETUP_SPITCH1: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = pitch;
      end
      SETUP_SSPITCH1: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = spitch;
      end
      SETUP_SROW1: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = row_q;
      end
      SETUP_SSROW1: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = srow_q;
      end
      SETUP_WS1: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = SPM_ADDR_W'(conv_desc.out_w - 16'd1);
      end
      SETUP_WS1PITCH: begin
        mul_a = ws1_q;
        mul_b = pitch;
      end
      SETUP_WS1SPITCH: begin
        mul_a = ws1_q;
        mul_b = spitch;
      end
      SETUP_PADROW: begin
        mul_a = SPM_ADDR_W'(pad);
        mul_b = row_q;
      end
      SETUP_PADSROW: begin
        mul_a = SPM_ADDR_W'(pad);
        mul_b = srow_q;
      end
      SETUP_PADPITCH: begin
        mul_a = SPM_ADDR_W'(pad);
        mul_b = pitch;
      end
      SETUP_PADSPITCH: begin
        mul_a = SPM_ADDR_W'(pad);
        mul_b = spitch;
      end
      SETUP_QS: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = SPM_ADDR_W'(quotient_q);
      end
      SETUP_RS: begin
        mul_a = SPM_ADDR_W'(stride);
        mul_b = SPM_ADDR_W'(remainder_q);
      end
      SETUP_QSROW: begin
        mul_a = qs_q;
        mul_b = row_q;
      end
      SETUP_QSSROW: begin
        mul_a = qs_q;
        mul_b = srow_q;
      end
      SETUP_RSPITCH: begin
        mul_a = rs_q;
        mul_b = pitch;
      end
      SETUP_RSSPITCH: begin
        mul_a = rs_q;
        mul_b = spitch;
      end
      default: begin
        mul_a = '0;
        mul_b = '0;
      end
    endcase
  end

  // Register the operands, then multiply in the next cycle
  always_ff @(posedge clk) begin
    if (setup_q != SETUP_DONE) begin
      mul_a_q <= mul_a;
      mul_b_q <= mul_b;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_step_q <= SETUP_DONE;
    end else begin
      mul_step_q <= conv_start ? SETUP_DONE : setup_q;
    end
  end

  assign mul_p = mul_a_q * mul_b_q;

  // Run the setup steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_q <= SETUP_DONE;
      lane_q  <= '0;
    end else if (conv_start) begin
      setup_q <= SETUP_WS1;
    end else begin
      case (setup_q)
        SETUP_DIVIDE: begin
          if (remainder_q < conv_desc.out_w) begin
            setup_q <= SETUP_QS;
          end
        end
        SETUP_FIRST: begin
          setup_q <= (ROWS > 1) ? SETUP_LANES : SETUP_DONE;
          lane_q  <= LANE_W'(1);
        end
        SETUP_LANES: begin
          lane_q <= lane_q + 1'b1;
          if (lane_q == LANE_W'(ROWS - 1)) begin
            setup_q <= SETUP_DONE;
          end
        end
        SETUP_DONE: begin
          setup_q <= SETUP_DONE;
        end
        default: begin
          setup_q <= setup_e'(setup_q + 1'b1);
        end
      endcase
    end
  end

  assign conv_ready = (setup_q == SETUP_DONE) && !conv_start;

  // Store each product a cycle after its step
  always_ff @(posedge clk) begin
    case (mul_step_q)
      SETUP_ROW:       row_q <= mul_p;
      SETUP_SROW:      srow_q <= mul_p;
      SETUP_SPITCH1:   spitch1_q <= mul_p;
      SETUP_SSPITCH1:  sspitch1_q <= mul_p;
      SETUP_SROW1:     srow1_q <= mul_p;
      SETUP_SSROW1:    ssrow1_q <= mul_p;
      SETUP_WS1:       ws1_q <= mul_p;
      SETUP_WS1PITCH:  ws1pitch_q <= mul_p;
      SETUP_WS1SPITCH: ws1spitch_q <= mul_p;
      SETUP_PADROW:    padrow_q <= mul_p;
      SETUP_PADSROW:   padsrow_q <= mul_p;
      SETUP_PADPITCH:  padpitch_q <= mul_p;
      SETUP_PADSPITCH: padspitch_q <= mul_p;
      SETUP_QS:        qs_q <= mul_p;
      SETUP_RS:        rs_q <= mul_p;
      SETUP_QSROW:     qsrow_q <= mul_p;
      SETUP_QSSROW:    qssrow_q <= mul_p;
      SETUP_RSPITCH:   rspitch_q <= mul_p;
      SETUP_RSSPITCH:  rsspitch_q <= mul_p;
      default: begin
      end
    endcase
  end

  // Store the sums made of the products
  always_ff @(posedge clk) begin
    case (setup_q)
      SETUP_QS: begin
        wrap_at_q <= conv_desc.out_w - remainder_q;
        wrap_dx_q <= remainder_q - conv_desc.out_w;
        last_x_q  <= conv_desc.out_w - 16'd1;
      end
      SETUP_SUMS: begin
        one_wrap_addr_q  <= srow1_q - ws1pitch_q;
        one_wrap_scale_q <= ssrow1_q - ws1spitch_q;
        stripe_addr_q    <= qsrow_q + rspitch_q;
        stripe_scale_q   <= qssrow_q + rsspitch_q;
      end
      SETUP_WRAPS: begin
        base_addr_q         <= conv_desc.ifm_addr - padrow_q - padpitch_q;
        base_scale_q        <= conv_desc.ifm_scale_addr - padsrow_q - padspitch_q;
        stripe_wrap_addr_q  <= stripe_addr_q + one_wrap_addr_q - spitch1_q;
        stripe_wrap_scale_q <= stripe_scale_q + one_wrap_scale_q - sspitch1_q;
      end
      default: begin
      end
    endcase
  end

  // Divide ROWS by the output width by subtraction
  always_ff @(posedge clk) begin
    if (conv_start) begin
      quotient_q  <= '0;
      remainder_q <= 16'(ROWS);
    end else if ((setup_q == SETUP_DIVIDE) && (remainder_q >= conv_desc.out_w)) begin
      quotient_q  <= quotient_q + 16'd1;
      remainder_q <= remainder_q - conv_desc.out_w;
    end
  end

  // Step a pixel to the next output pixel
  always_comb begin
    pixel_one = pixel_last_q;
    if (pixel_one.ox == last_x_q) begin
      pixel_one.ox    = '0;
      pixel_one.oy    = pixel_one.oy + 16'd1;
      pixel_one.ix    = -COORD_W'(pad);
      pixel_one.iy    = pixel_one.iy + COORD_W'(stride);
      pixel_one.addr  = pixel_one.addr + one_wrap_addr_q;
      pixel_one.scale = pixel_one.scale + one_wrap_scale_q;
    end else begin
      pixel_one.ox    = pixel_one.ox + 16'd1;
      pixel_one.ix    = pixel_one.ix + COORD_W'(stride);
      pixel_one.addr  = pixel_one.addr + spitch1_q;
      pixel_one.scale = pixel_one.scale + sspitch1_q;
    end
  end

  // Step every pixel by one stripe of ROWS output pixels
  always_comb begin
    for (int i = 0; i < ROWS; i++) begin
      pixel_stripe[i] = pixel_q[i];
      if (wrap_q[i]) begin
        pixel_stripe[i].ox    = pixel_q[i].ox + wrap_dx_q;
        pixel_stripe[i].oy    = pixel_q[i].oy + quotient_q + 16'd1;
        pixel_stripe[i].ix    = pixel_q[i].ix + rs_q - ws1_q - COORD_W'(stride);
        pixel_stripe[i].iy    = pixel_q[i].iy + qs_q + COORD_W'(stride);
        pixel_stripe[i].addr  = pixel_q[i].addr + stripe_wrap_addr_q;
        pixel_stripe[i].scale = pixel_q[i].scale + stripe_wrap_scale_q;
      end else begin
        pixel_stripe[i].ox    = pixel_q[i].ox + remainder_q;
        pixel_stripe[i].oy    = pixel_q[i].oy + quotient_q;
        pixel_stripe[i].ix    = pixel_q[i].ix + rs_q;
        pixel_stripe[i].iy    = pixel_q[i].iy + qs_q;
        pixel_stripe[i].addr  = pixel_q[i].addr + stripe_addr_q;
        pixel_stripe[i].scale = pixel_q[i].scale + stripe_scale_q;
      end
    end
  end

  // Decide each lane's next wrap a stripe ahead
  always_comb begin
    for (int i = 0; i < ROWS; i++) begin
      wrap_next[i] = wrap_q[i] ? (16'(pixel_q[i].ox + wrap_dx_q) >= wrap_at_q) :
          (16'(pixel_q[i].ox + remainder_q) >= wrap_at_q);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ROWS; i++) begin
      if ((setup_q == SETUP_FIRST) && (i == 0)) begin
        wrap_q[i] <= (wrap_at_q == '0);
      end else if ((setup_q == SETUP_LANES) && (lane_q == LANE_W'(i))) begin
        wrap_q[i] <= pixel_one.ox >= wrap_at_q;
      end else if (conv_stripe_step) begin
        wrap_q[i] <= wrap_next[i];
      end
    end
  end

  // Keep the pixel placed last, so the next lane steps from it
  always_ff @(posedge clk) begin
    if (setup_q == SETUP_FIRST) begin
      pixel_last_q.ox    <= '0;
      pixel_last_q.oy    <= '0;
      pixel_last_q.ix    <= -COORD_W'(pad);
      pixel_last_q.iy    <= -COORD_W'(pad);
      pixel_last_q.addr  <= base_addr_q;
      pixel_last_q.scale <= base_scale_q;
    end else if (setup_q == SETUP_LANES) begin
      pixel_last_q <= pixel_one;
    end
  end

  // Place lane 0, then each lane after the one before, then move by stripes
  always_ff @(posedge clk) begin
    for (int i = 0; i < ROWS; i++) begin
      if ((setup_q == SETUP_FIRST) && (i == 0)) begin
        pixel_q[i].ox    <= '0;
        pixel_q[i].oy    <= '0;
        pixel_q[i].ix    <= -COORD_W'(pad);
        pixel_q[i].iy    <= -COORD_W'(pad);
        pixel_q[i].addr  <= base_addr_q;
        pixel_q[i].scale <= base_scale_q;
      end else if ((setup_q == SETUP_LANES) && (lane_q == LANE_W'(i))) begin
        pixel_q[i] <= pixel_one;
      end else if (conv_stripe_step) begin
        pixel_q[i] <= pixel_stripe[i];
      end
    end
  end

  // Walk the kernel taps row by row
  assign conv_tap_last = (tap_y_q == conv_desc.kernel_h_m1) && (tap_x_q == conv_desc.kernel_w_m1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap_y_q <= '0;
      tap_x_q <= '0;
    end else if (conv_tap_reset) begin
      tap_y_q <= '0;
      tap_x_q <= '0;
    end else if (conv_tap_step) begin
      if (tap_x_q == conv_desc.kernel_w_m1) begin
        tap_x_q <= '0;
        tap_y_q <= tap_y_q + 3'd1;
      end else begin
        tap_x_q <= tap_x_q + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (conv_tap_reset) begin
      tap_addr_q      <= '0;
      tap_row_addr_q  <= '0;
      tap_scale_q     <= '0;
      tap_row_scale_q <= '0;
    end else if (conv_tap_step) begin
      if (tap_x_q == conv_desc.kernel_w_m1) begin
        tap_addr_q      <= tap_row_addr_q + row_q;
        tap_row_addr_q  <= tap_row_addr_q + row_q;
        tap_scale_q     <= tap_row_scale_q + srow_q;
        tap_row_scale_q <= tap_row_scale_q + srow_q;
      end else begin
        tap_addr_q  <= tap_addr_q + pitch;
        tap_scale_q <= tap_scale_q + spitch;
      end
    end
  end

  // Rows of every lane under the current tap, zero outside the input
  always_comb begin
    for (int i = 0; i < ROWS; i++) begin
      logic signed [   COORD_W-1:0] tap_iy;
      logic signed [   COORD_W-1:0] tap_ix;
      // Pixels start on a word
      /* verilator lint_off UNUSEDSIGNAL */
      logic        [SPM_ADDR_W-1:0] tap_addr;
      /* verilator lint_on UNUSEDSIGNAL */
      tap_iy = pixel_q[i].iy + COORD_W'(tap_y_q);
      tap_ix = pixel_q[i].ix + COORD_W'(tap_x_q);
      tap_addr = pixel_q[i].addr + tap_addr_q;
      conv_rows[i].valid = (tap_iy >= 0) && (tap_iy < $signed({4'd0, conv_desc.in_h})) &&
          (tap_ix >= 0) && (tap_ix < $signed({4'd0, conv_desc.in_w}));
      conv_rows[i].word = tap_addr[SPM_ADDR_W-1:5];
      conv_rows[i].scale = pixel_q[i].scale + tap_scale_q;
    end
  end

endmodule

// Reciprocal significand sweep

// Every 24-bit significand goes through the reciprocal once, one a cycle, with
// the exponent and sign stepping along. Each result is judged by the rounding
// condition itself: q is RNE(2^47 / M) exactly when |2^48 - 2 q M| < M, since
// no reciprocal of a significand is a tie.
module dv_smx_recip_sweep_tb;
  import dv_smx_pkg::*;

  localparam realtime HALF_PERIOD = 1.25ns;
  localparam int unsigned FRAC_COUNT = 1 << 23;
  localparam int unsigned PROGRESS_STEP = 1 << 20;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam int unsigned WATCHDOG_CYCLES = FRAC_COUNT + 100;

  logic               clk = 1'b0;
  logic               rst_n;
  logic               enable;
  logic               in_valid;
  logic        [31:0] in_d;
  logic               out_valid;
  logic        [31:0] out_value;
  logic        [31:0] out_d;

  int unsigned        sent;
  int unsigned        checked;
  int unsigned        errors;
  int unsigned        cycles;

  dv_smx_recip #(
      .TAG_W(32)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable        (enable),
      .recip_valid_r0(in_valid),
      .recip_d_r0    (in_d),
      .recip_tag_r0  (in_d),
      .recip_valid_r8(out_valid),
      .recip_value_r8(out_value),
      .recip_tag_r8  (out_d)
  );

  always #(HALF_PERIOD) clk = !clk;

  // Operand of step f: significand f, exponent field 1 to 252, alternating sign
  function automatic logic [31:0] operand(int unsigned frac);
    logic [7:0] field;
    field = 8'(1 + (frac % 252));
    return {frac[1], field, frac[22:0]};
  endfunction

  // Judge one result against its operand
  function automatic bit judge(logic [31:0] d, logic [31:0] r);
    longint signed m;
    longint signed q;
    longint signed miss;
    logic [7:0] field;
    field = d[30:23];
    if (r[31] != d[31]) return 1'b0;
    if (d[22:0] == '0) return r[30:0] == {8'(254 - field), 23'd0};
    if (r[30:23] != 8'(253 - field)) return 1'b0;
    m = longint'({1'b1, d[22:0]});
    q = longint'({1'b1, r[22:0]});
    miss = (longint'(1) <<< 48) - 2 * q * m;
    if (miss < 0) miss = -miss;
    return miss < m;
  endfunction

  // Drive the sweep
  initial begin
    rst_n    = 1'b0;
    enable   = 1'b0;
    in_valid = 1'b0;
    in_d     = '0;
    sent     = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    enable <= 1'b1;
    while (sent < FRAC_COUNT) begin
      in_valid <= 1'b1;
      in_d     <= operand(sent);
      sent++;
      @(posedge clk);
    end
    in_valid <= 1'b0;
  end

  // Check every result
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (!judge(out_d, out_value)) begin
        errors++;
        $error("1 / %08h gave %08h", out_d, out_value);
        if (errors >= ERROR_LIMIT) $fatal(1, "stopping after %0d errors", errors);
      end
      checked++;
      if (checked % PROGRESS_STEP == 0)
        $display("recip sweep: %0d of %0d checked", checked, FRAC_COUNT);
      if (checked == FRAC_COUNT) begin
        $display("recip sweep: %0d significands checked, %0d errors", checked, errors);
        if (errors != 0) $fatal(1, "recip sweep failed");
        $finish;
      end
    end
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d of %0d checked", checked, FRAC_COUNT);
  end

endmodule

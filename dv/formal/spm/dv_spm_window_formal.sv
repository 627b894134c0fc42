// Reorder window formal harness

module dv_spm_window_formal
  import dv_pkg::SPM_WORD_W;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::dv_spm_rsp_t;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned TAGS = 8,
    parameter int unsigned AGE_LIMIT = 4,
    parameter int unsigned TRAFFIC = 0,
    localparam int unsigned BANK_W = $clog2(BANKS)
) (
    input logic              clk,
    input logic              new_valid,
    input logic              new_write,
    input logic              new_partial,
    input logic [BANK_W-1:0] new_bank,
    input logic [ BANKS-1:0] bank_pick
);

  // Harness tags number reads and writes apart, more than any count in flight
  localparam int unsigned TAG_W = $clog2(TAGS + 6);
  localparam int unsigned HARNESS_TAGS = 1 << TAG_W;
  localparam int unsigned QUIET = 8;
  localparam logic [31:0] PARTIAL_MASK = 32'h0000_ffff;

  // The harness makes the window's asynchronous reset from a flop
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  logic req_valid_q;
  logic req_write_q;
  logic req_partial_q;
  logic [BANK_W-1:0] req_bank_q;
  dv_spm_req_t req;
  logic ready;
  logic accept;
  logic [BANKS-1:0] window_req;
  logic [BANKS-1:0] window_urgent;
  logic [BANKS-1:0] window_partial;
  logic [BANKS-1:0] grant;
  dv_spm_req_t window_entry[BANKS];
  logic ret_read;
  logic [BANK_W-1:0] ret_bank;
  logic [1:0] wdone;
  dv_spm_rsp_t ret_rsp;
  logic [SPM_WORD_W-1:0] bank_rdata_q[BANKS];

  logic [TAG_W-1:0] reads_in_q;
  logic [TAG_W-1:0] writes_in_q;
  logic [TAG_W-1:0] reads_out_q;
  logic [TAG_W-1:0] writes_out_q;
  logic [TAG_W:0] reads_open_q;
  logic [TAG_W:0] writes_open_q;
  logic [HARNESS_TAGS-1:0] committed_q;
  logic [HARNESS_TAGS-1:0] commit_now;
  logic [HARNESS_TAGS-1:0] commit_now_bank[BANKS];
  logic [HARNESS_TAGS-1:0] counted;
  logic [3:0] quiet_q;

  initial rst_n = 1'b0;

  always @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Offer requests at will, each held until accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_partial_q <= 1'b0;
      req_bank_q <= '0;
    end else if (!req_valid_q || ready) begin
      req_valid_q <= new_valid;
      req_write_q <= new_write;
      req_partial_q <= new_partial;
      req_bank_q <= new_bank;
    end
  end

  // Offer mixed traffic (0), writes only (1) or reads only (2)
  a_assume_traffic :
  assume property (@(posedge clk) (TRAFFIC == 0) || (new_write == (TRAFFIC == 1)));

  // Carry each request's tag in its data, for the bank model to echo
  always_comb begin
    req = '0;
    req.addr = 15'(req_bank_q);
    req.write = req_write_q;
    req.mask = (req_write_q && req_partial_q) ? PARTIAL_MASK : '1;
    req.data = SPM_WORD_W'(req_write_q ? writes_in_q : reads_in_q);
  end

  assign accept = req_valid_q && ready;

  dv_spm_window #(
      .BANKS    (BANKS),
      .SLOTS    (SLOTS),
      .TAGS     (TAGS),
      .AGE_LIMIT(AGE_LIMIT)
  ) u_window (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_spm_valid     (req_valid_q),
      .spm_port_ready     (ready),
      .port_spm_req       (req),
      .window_bank_req    (window_req),
      .window_bank_urgent (window_urgent),
      .window_bank_partial(window_partial),
      .bank_window_grant  (grant),
      .window_bank_entry  (window_entry),
      .window_ret_read    (ret_read),
      .window_ret_bank    (ret_bank),
      .window_port_wdone  (wdone)
  );

  dv_spm_ret #(
      .BANKS(BANKS)
  ) u_ret (
      .clk             (clk),
      .rst_n           (rst_n),
      .bank_ret_grant  (ret_read),
      .port_ret_write  (1'b0),
      .port_ret_partial(1'b0),
      .port_ret_bank   (ret_bank),
      .bank_port_rdata (bank_rdata_q),
      .spm_port_rsp    (ret_rsp)
  );

  // Model each bank with the timing of the real one: grant at will where
  // asked, hold two cycles after a merge, pull the request a cycle after
  // the grant, commit a full write two cycles after the grant and a merge
  // four, and register read data three cycles after the grant
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [1:0] lock_q;
    logic pull_q;
    logic read_q[2];
    logic full_q;
    logic partial_q[3];
    logic [TAG_W-1:0] tag_q[3];
    logic [TAG_W-1:0] full_tag_q;

    assign grant[b] = bank_pick[b] && window_req[b] && (lock_q == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lock_q <= '0;
        pull_q <= 1'b0;
        read_q[0] <= 1'b0;
        read_q[1] <= 1'b0;
        full_q <= 1'b0;
        for (int i = 0; i < 3; i++) begin
          partial_q[i] <= 1'b0;
        end
      end else begin
        if (grant[b] && window_partial[b]) begin
          lock_q <= 2'd2;
        end else if (lock_q != '0) begin
          lock_q <= lock_q - 1'b1;
        end
        pull_q <= grant[b];
        read_q[0] <= pull_q && !window_entry[b].write;
        read_q[1] <= read_q[0];
        full_q <= pull_q && window_entry[b].write && (window_entry[b].mask == '1);
        partial_q[0] <= pull_q && window_entry[b].write && (window_entry[b].mask != '1);
        partial_q[1] <= partial_q[0];
        partial_q[2] <= partial_q[1];
      end
    end

    always_ff @(posedge clk) begin
      if (pull_q) begin
        tag_q[0] <= window_entry[b].data[TAG_W-1:0];
        full_tag_q <= window_entry[b].data[TAG_W-1:0];
      end
      tag_q[1] <= tag_q[0];
      tag_q[2] <= tag_q[1];
      if (read_q[1]) begin
        bank_rdata_q[b] <= SPM_WORD_W'(tag_q[1]);
      end
    end

    // Mark writes committed in the cycle the SRAM would take them
    always_comb begin
      commit_now_bank[b] = '0;
      if (full_q) begin
        commit_now_bank[b][full_tag_q] = 1'b1;
      end
      if (partial_q[2]) begin
        commit_now_bank[b][tag_q[2]] = 1'b1;
      end
    end
  end

  always_comb begin
    commit_now = '0;
    for (int b = 0; b < BANKS; b++) begin
      commit_now = commit_now | commit_now_bank[b];
    end
  end

  // Count requests in and responses out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_q <= '0;
      writes_in_q <= '0;
      reads_out_q <= '0;
      writes_out_q <= '0;
      reads_open_q <= '0;
      writes_open_q <= '0;
      committed_q <= '0;
      quiet_q <= '0;
    end else begin
      reads_in_q <= reads_in_q + TAG_W'(accept && !req_write_q);
      writes_in_q <= writes_in_q + TAG_W'(accept && req_write_q);
      reads_out_q <= reads_out_q + TAG_W'(ret_rsp.rvalid);
      writes_out_q <= writes_out_q + TAG_W'(wdone);
      reads_open_q <= reads_open_q + (TAG_W + 1)'(accept && !req_write_q) -
          (TAG_W + 1)'(ret_rsp.rvalid);
      writes_open_q <= writes_open_q + (TAG_W + 1)'(accept && req_write_q) - (TAG_W + 1)'(wdone);
      committed_q <= (committed_q | commit_now) & ~counted;
      if (accept || (window_req != '0)) begin
        quiet_q <= '0;
      end else if (quiet_q != 4'(QUIET)) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // Writes counted in this cycle, oldest first
  always_comb begin
    counted = '0;
    for (int i = 0; i < 3; i++) begin
      if (i < int'(wdone)) begin
        counted[writes_out_q+TAG_W'(i)] = 1'b1;
      end
    end
  end

  // Harness bounds: the window never holds more than it has slots
  a_open_bound :
  assert property (@(posedge clk) !rst_n || (reads_open_q + writes_open_q <= (TAG_W + 1)'(TAGS + 5)));

  // Return reads in request order, each once
  a_read_order :
  assert property (@(posedge clk) !rst_n || !ret_rsp.rvalid ||
      (ret_rsp.rdata[TAG_W-1:0] == reads_out_q && reads_open_q != '0));

  // Commit each write once, and count it once, in order, never before its commit
  a_commit_once :
  assert property (@(posedge clk) !rst_n || (commit_now & committed_q) == '0);

  a_count_after_commit :
  assert property (@(posedge clk) !rst_n || (counted & ~(committed_q | commit_now)) == '0);

  a_count_bound :
  assert property (@(posedge clk) !rst_n || (TAG_W + 1)'(wdone) <= writes_open_q);

  // Lose nothing: once the window has been quiet, every request is answered
  a_nothing_lost :
  assert property (@(posedge clk) !rst_n || quiet_q != 4'(QUIET) ||
      (reads_open_q == '0 && writes_open_q == '0));

endmodule

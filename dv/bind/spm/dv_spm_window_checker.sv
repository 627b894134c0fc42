// Scratchpad reorder window checker

module dv_spm_window_checker
  import dv_pkg::dv_spm_req_t;
#(
    parameter int unsigned BANKS = 32,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned TAGS = 32,
    parameter int unsigned TAG_W = 5,
    parameter int unsigned COUNT_W = 6,
    parameter int unsigned SLOT_COUNT_W = 4,
    parameter int unsigned BANK_W = 5
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      port_spm_valid,
    input logic                      spm_port_ready,
    input dv_spm_req_t               port_spm_req,
    input logic        [  BANKS-1:0] window_bank_req,
    input logic        [  BANKS-1:0] bank_window_grant,
    input logic                      window_ret_read,
    input logic        [        1:0] window_port_wdone,
    input logic        [  SLOTS-1:0] slot_valid_q,
    input logic        [  SLOTS-1:0] slot_write_q,
    input logic        [  SLOTS-1:0] slot_eligible,
    input logic        [  SLOTS-1:0] slot_grant,
    input logic        [  SLOTS-1:0] slot_push,
    input logic        [   TAGS-1:0] slot_tag_q       [SLOTS],
    input logic        [ BANK_W-1:0] slot_bank_q      [SLOTS],
    input logic        [   TAGS-1:0] tag_retire,
    input logic        [   TAGS-1:0] retire_head_q,
    input logic        [COUNT_W-1:0] tag_count_q,
    input logic        [        1:0] retire_writes
);

  localparam int unsigned SEQ_W = 16;
  localparam int unsigned WAIT_LIMIT = 1024;

  logic push;
  logic [TAG_W-1:0] tag_retire_q;
  logic [SLOT_COUNT_W-1:0] slot_count;
  logic [TAG_W-1:0] slot_tag_index[SLOTS];
  logic [TAG_W-1:0] slot_rank[SLOTS];
  logic [SLOTS-1:0] eligible_by_tags;
  logic [SEQ_W-1:0] reads_in_q;
  logic [SEQ_W-1:0] reads_granted_q;
  logic [SEQ_W-1:0] writes_in_q;
  logic [SEQ_W-1:0] writes_counted_q;
  logic [SEQ_W-1:0] read_seq_q[SLOTS];
  logic [10:0] wait_q[SLOTS];

  assign push = port_spm_valid && spm_port_ready;

  // Number every read and write in request order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_in_q <= '0;
      writes_in_q <= '0;
      reads_granted_q <= '0;
      writes_counted_q <= '0;
    end else begin
      reads_in_q <= reads_in_q + SEQ_W'(push && !port_spm_req.write);
      writes_in_q <= writes_in_q + SEQ_W'(push && port_spm_req.write);
      reads_granted_q <= reads_granted_q + SEQ_W'(window_ret_read);
      writes_counted_q <= writes_counted_q + SEQ_W'(window_port_wdone);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk) begin
      if (slot_push[s]) begin
        read_seq_q[s] <= reads_in_q;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[s] <= '0;
      end else if (!slot_valid_q[s]) begin
        wait_q[s] <= '0;
      end else if (wait_q[s] != 11'(WAIT_LIMIT)) begin
        wait_q[s] <= wait_q[s] + 1'b1;
      end
    end

    // Fill a slot only when it is free, and grant a waiting slot once
    a_push_free :
    assert property (@(posedge clk) disable iff (!rst_n) slot_push[s] |-> !slot_valid_q[s]);

    a_grant_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) slot_grant[s] |-> slot_valid_q[s]);

    // Send reads to the banks in request order
    a_read_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_grant[s] && !slot_write_q[s] |-> read_seq_q[s] == reads_granted_q);

    // Grant every slot in bounded time, so nothing is lost
    a_slot_granted :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[s] != 11'(WAIT_LIMIT));
  end

  assign slot_count = SLOT_COUNT_W'($countones(slot_valid_q));

  // Number the oldest tag in flight, which the window keeps one-hot
  always_comb begin
    tag_retire_q = '0;
    for (int t = 0; t < TAGS; t++) begin
      if (retire_head_q[t]) begin
        tag_retire_q = TAG_W'(t);
      end
    end
  end

  a_retire_head_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(retire_head_q));

  // Number each slot's tag, which the window also keeps one-hot
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_tag_index[s] = '0;
      for (int t = 0; t < TAGS; t++) begin
        if (slot_tag_q[s][t]) begin
          slot_tag_index[s] = TAG_W'(t);
        end
      end
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_tag
    a_slot_tag_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) slot_valid_q[s] |-> $onehot(
        slot_tag_q[s]
    ));
  end

  // Rank each waiting slot by its tag, 0 for the oldest request in flight
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_rank[s] = slot_tag_index[s] - tag_retire_q;
    end
  end

  // Let a slot compete exactly when no older waiting slot shares its bank
  // and no older read waits, by the order of the tags
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      eligible_by_tags[s] = slot_valid_q[s];
      for (int t = 0; t < SLOTS; t++) begin
        if ((t != s) && slot_valid_q[t] && (slot_rank[t] < slot_rank[s]) &&
            ((slot_bank_q[t] == slot_bank_q[s]) || !slot_write_q[t] || !slot_write_q[s])) begin
          eligible_by_tags[s] = 1'b0;
        end
      end
    end
  end

  a_eligible_by_tags :
  assert property (@(posedge clk) disable iff (!rst_n) slot_eligible == eligible_by_tags);

  // Present one slot per bank, and take grants only where a slot asks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [SLOTS-1:0] at_bank;

    always_comb begin
      for (int s = 0; s < SLOTS; s++) begin
        at_bank[s] = slot_eligible[s] && (slot_bank_q[s] == BANK_W'(b));
      end
    end

    a_one_slot_per_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(at_bank));

    a_bank_request :
    assert property (@(posedge clk) disable iff (!rst_n) window_bank_req[b] == (at_bank != '0));
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_window_grant & ~window_bank_req) == '0);

  // Retire tags in request order, only tags in flight
  for (genvar t = 0; t < TAGS; t++) begin : g_tag
    a_retire_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_retire[t] |-> (TAG_W'(t) == tag_retire_q) || tag_retire[TAG_W'(t)-1'b1]);

    logic [TAG_W-1:0] offset;
    assign offset = TAG_W'(t) - tag_retire_q;

    a_retire_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        tag_retire[t] |-> COUNT_W'(offset) < tag_count_q);
  end

  // Count each write once, never ahead of the writes taken
  a_wdone_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      SEQ_W'(window_port_wdone) <= writes_in_q - writes_counted_q);

  a_wdone_follows_retire :
  assert property (@(posedge clk) disable iff (!rst_n) window_port_wdone == $past(retire_writes));

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag_count_q <= COUNT_W'(TAGS) && slot_count <= SLOT_COUNT_W'(SLOTS));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !spm_port_ready);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_spm_valid && !spm_port_ready |=> port_spm_valid && $stable(
      port_spm_req
  ));

  // See a write pass an older waiting request, and a full window, in simulation
  logic passed;
  always_comb begin
    passed = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int t = 0; t < SLOTS; t++) begin
        if (slot_grant[s] && slot_valid_q[t] && !slot_grant[t] && (slot_rank[t] < slot_rank[s])) begin
          passed = 1'b1;
        end
      end
    end
  end

  c_reorder :
  cover property (@(posedge clk) disable iff (!rst_n) passed);
  c_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) slot_count == SLOT_COUNT_W'(SLOTS));

endmodule

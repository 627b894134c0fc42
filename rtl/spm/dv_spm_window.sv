// Scratchpad port reorder window

module dv_spm_window
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::spm_bank_of;
#(
    parameter int unsigned BANKS = 32,
    parameter int unsigned SLOTS = 8,
    parameter int unsigned TAGS = 32,
    parameter int unsigned AGE_LIMIT = 16,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1),
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned TAG_W = $clog2(TAGS)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     port_spm_valid,
    output logic                     spm_port_ready,
    input  dv_spm_req_t              port_spm_req,
    output logic        [ BANKS-1:0] window_bank_req,
    output logic        [ BANKS-1:0] window_bank_urgent,
    output logic        [ BANKS-1:0] window_bank_partial,
    input  logic        [ BANKS-1:0] bank_window_grant,
    output dv_spm_req_t              window_bank_entry  [BANKS],
    output logic                     window_ret_read,
    output logic        [BANK_W-1:0] window_ret_bank,
    output logic        [       1:0] window_port_wdone
);

  localparam int unsigned COUNT_W = $clog2(TAGS + 1);
  localparam int unsigned RETIRE_MAX = 3;
  localparam int unsigned MERGE_STAGES = 3;

  dv_spm_req_t               slot_req_q     [         SLOTS];
  logic        [ BANK_W-1:0] slot_bank_q    [         SLOTS];
  logic        [   TAGS-1:0] slot_tag_q     [         SLOTS];
  logic        [  SLOTS-1:0] slot_blocked_q [         SLOTS];
  logic        [  SLOTS-1:0] push_blocked;
  logic        [ BANK_W-1:0] push_bank;
  logic        [  AGE_W-1:0] slot_age_q     [         SLOTS];
  logic        [  SLOTS-1:0] slot_valid_q;
  logic        [  SLOTS-1:0] slot_write_q;
  logic        [  SLOTS-1:0] slot_partial_q;
  logic        [  SLOTS-1:0] slot_eligible;
  logic        [  SLOTS-1:0] slot_grant;
  logic        [  SLOTS-1:0] slot_push;
  logic        [  SLOTS-1:0] select_q       [         BANKS];
  logic        [   TAGS-1:0] tag_write_q;
  logic        [   TAGS-1:0] tag_done_q;
  logic        [  SLOTS-1:0] slot_full_q;
  logic        [  SLOTS-1:0] slot_merge_q;
  logic        [   TAGS-1:0] tag_full;
  logic        [   TAGS-1:0] tag_merged;
  logic        [   TAGS-1:0] tag_merge_q    [MERGE_STAGES-1];
  logic        [   TAGS-1:0] tag_ready;
  logic        [   TAGS-1:0] tag_retire;
  logic        [  TAG_W-1:0] tag_alloc_q;
  logic        [   TAGS-1:0] retire_head_q;
  logic        [   TAGS-1:0] retire_at      [  RETIRE_MAX+1];
  logic        [COUNT_W-1:0] tag_count_q;
  logic                      open_q;
  logic                      push;
  logic        [ SLOT_W-1:0] free_slot;
  logic        [        1:0] retire_count;
  logic        [        1:0] retire_writes;

  // Accept out of reset, with a free slot and a free tag, all from flops
  assign spm_port_ready = open_q && (slot_valid_q != '1) && (tag_count_q != COUNT_W'(TAGS));
  assign push = port_spm_valid && spm_port_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
    end
  end

  // Fill the lowest free slot
  always_comb begin
    free_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (!slot_valid_q[s]) begin
        free_slot = SLOT_W'(s);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_push[s] = push && (free_slot == SLOT_W'(s));
    end
  end

  // Let a slot compete when no older waiting slot shares its bank and no
  // older read is waiting. A read competes only as the oldest waiting slot,
  // so reads return in request order and never pass a write. Every slot
  // that waits at a push is older than the new request, so the slots that
  // block it are known then and kept in flops, which keeps the tag
  // arithmetic off the path through the bank arbiters.
  assign push_bank = BANK_W'(spm_bank_of(port_spm_req.addr, BANK_W));

  always_comb begin
    for (int t = 0; t < SLOTS; t++) begin
      push_blocked[t] = slot_valid_q[t] &&
          ((slot_bank_q[t] == push_bank) || !slot_write_q[t] || !port_spm_req.write);
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_eligible[s] = slot_valid_q[s] && (slot_blocked_q[s] == '0);
    end
  end

  // Present every competing slot at its own bank
  always_comb begin
    window_bank_req = '0;
    window_bank_urgent = '0;
    window_bank_partial = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_eligible[s]) begin
        window_bank_req[slot_bank_q[s]] = 1'b1;
        window_bank_urgent[slot_bank_q[s]] = (slot_age_q[s] == AGE_W'(AGE_LIMIT));
        window_bank_partial[slot_bank_q[s]] = slot_partial_q[s];
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_grant[s] = slot_eligible[s] && bank_window_grant[slot_bank_q[s]];
    end
  end

  // Remember which slot each bank saw, for the bank to pull next cycle. A
  // granted slot is freed at the grant, and a new request cannot be written
  // into it before that pull, because the push needs the valid bit that the
  // grant has just cleared.
  for (genvar b = 0; b < BANKS; b++) begin : g_select
    always_ff @(posedge clk) begin
      for (int s = 0; s < SLOTS; s++) begin
        select_q[b][s] <= slot_eligible[s] && (slot_bank_q[s] == BANK_W'(b));
      end
    end

    always_comb begin
      window_bank_entry[b] = '0;
      for (int s = 0; s < SLOTS; s++) begin
        window_bank_entry[b] = window_bank_entry[b] |
            (slot_req_q[s] & {$bits(dv_spm_req_t) {select_q[b][s]}});
      end
    end
  end

  // Send the one granted read to the return pipeline
  always_comb begin
    window_ret_read = 1'b0;
    window_ret_bank = '0;
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_grant[s] && !slot_write_q[s]) begin
        window_ret_read = 1'b1;
        window_ret_bank = slot_bank_q[s];
      end
    end
  end

  // Mark the tags granted in the last cycle: reads and full writes are done
  // after one cycle, merges after three. The granted slots are registered
  // and their tags decoded a cycle later, which keeps the decode off the
  // path from the bank arbiters. A granted slot keeps its tag through that
  // cycle, because a push into it is written at the end of the cycle. Slot
  // tags are held one-hot, so that the retire path sees only an AND-OR.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q  <= '0;
      slot_merge_q <= '0;
    end else begin
      slot_full_q  <= slot_grant & ~slot_partial_q;
      slot_merge_q <= slot_grant & slot_partial_q;
    end
  end

  always_comb begin
    tag_full   = '0;
    tag_merged = '0;
    for (int s = 0; s < SLOTS; s++) begin
      tag_full   = tag_full | (slot_tag_q[s] & {TAGS{slot_full_q[s]}});
      tag_merged = tag_merged | (slot_tag_q[s] & {TAGS{slot_merge_q[s]}});
    end
  end

  // Retire tags in request order, up to three a cycle. A write is retired
  // in the cycle before its SRAM write, so that wdone counts it in the cycle
  // of the write at the earliest.
  assign tag_ready = tag_done_q | tag_full | tag_merge_q[MERGE_STAGES-2];

  // The oldest tag in flight is kept one-hot, so that the tags after it
  // are wires and no adder or wide select sits on the retire path
  always_comb begin
    for (int r = 0; r <= RETIRE_MAX; r++) begin
      retire_at[r] = (retire_head_q << r) | (retire_head_q >> (TAGS - r));
    end
  end

  always_comb begin
    logic run;
    run = 1'b1;
    tag_retire = '0;
    retire_count = '0;
    retire_writes = '0;
    for (int r = 0; r < RETIRE_MAX; r++) begin
      run = run && (tag_count_q > COUNT_W'(r)) && ((tag_ready & retire_at[r]) != '0);
      if (run) begin
        tag_retire = tag_retire | retire_at[r];
        retire_count = retire_count + 1'b1;
        retire_writes = retire_writes + 2'((tag_write_q & retire_at[r]) != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_done_q <= '0;
      for (int i = 0; i < MERGE_STAGES - 1; i++) begin
        tag_merge_q[i] <= '0;
      end
    end else begin
      tag_done_q <= tag_ready & ~tag_retire;
      tag_merge_q[0] <= tag_merged;
      for (int i = 1; i < MERGE_STAGES - 1; i++) begin
        tag_merge_q[i] <= tag_merge_q[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      tag_write_q[tag_alloc_q] <= port_spm_req.write;
    end
  end

  // Store requests
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_push[s]) begin
        slot_req_q[s] <= port_spm_req;
        slot_bank_q[s] <= push_bank;
        slot_tag_q[s] <= TAGS'(1) << tag_alloc_q;
        slot_write_q[s] <= port_spm_req.write;
        slot_partial_q[s] <= port_spm_req.write && (port_spm_req.mask != '1);
      end
    end
  end

  // Track slot state. A push sets the slots that block the new request, and
  // a grant unblocks every slot that waited for it. The matrix holds waiting
  // slots only, so that the valid bits, which every slot reads, stay off
  // the path through the bank arbiters.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_blocked_q[s] <= '0;
      end else begin
        for (int t = 0; t < SLOTS; t++) begin
          if (slot_push[s]) begin
            slot_blocked_q[s][t] <= push_blocked[t] && !slot_grant[t];
          end else if (slot_grant[t]) begin
            slot_blocked_q[s][t] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_valid_q[s] <= 1'b0;
        slot_age_q[s]   <= '0;
      end else begin
        if (slot_push[s]) begin
          slot_valid_q[s] <= 1'b1;
        end else if (slot_grant[s]) begin
          slot_valid_q[s] <= 1'b0;
        end

        if (!slot_eligible[s] || slot_grant[s]) begin
          slot_age_q[s] <= '0;
        end else if (slot_age_q[s] != AGE_W'(AGE_LIMIT)) begin
          slot_age_q[s] <= slot_age_q[s] + 1'b1;
        end
      end
    end
  end

  // Advance and count tags, and report commits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_alloc_q <= '0;
      retire_head_q <= TAGS'(1);
      tag_count_q <= '0;
      window_port_wdone <= '0;
    end else begin
      if (push) begin
        tag_alloc_q <= tag_alloc_q + 1'b1;
      end
      retire_head_q <= retire_at[retire_count];
      tag_count_q <= tag_count_q + COUNT_W'(push) - COUNT_W'(retire_count);
      window_port_wdone <= retire_writes;
    end
  end

endmodule

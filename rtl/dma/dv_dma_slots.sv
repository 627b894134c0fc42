// DMA descriptor slots and in-order done

module dv_dma_slots
  import dv_pkg::*;
  import dv_dma_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Descriptor accepted into the tail slot
    input  logic                                alloc_valid,
    input  logic             [DESC_INDEX_W-1:0] alloc_index,
    input  logic                                alloc_store,
    output logic             [  DMA_SLOT_W-1:0] slot_tail,
    output logic                                slot_free,
    // Burst accounting
    input  dv_dma_slot_evt_t                    split_slot_burst,
    input  dv_dma_slot_evt_t                    split_slot_walked,
    input  dv_dma_slot_evt_t                    ld_slot_drop,
    input  dv_dma_slot_evt_t                    ld_slot_retire,
    input  dv_dma_slot_evt_t                    st_slot_drop,
    input  dv_dma_slot_evt_t                    st_slot_retire,
    // AXI errors
    input  dv_dma_err_evt_t                     ld_slot_err,
    input  dv_dma_err_evt_t                     st_slot_err,
    // Load slots with scratchpad writes not yet committed
    input  logic             [   DMA_SLOTS-1:0] ld_slot_writing,
    // Abort and drain
    input  logic                                abort,
    input  logic                                paths_idle,
    output logic             [   DMA_SLOTS-1:0] slot_err_kill,
    output logic                                slot_halt,
    // Done
    output logic                                done_valid,
    output dv_eng_done_t                        done,
    output logic                                slots_idle
);

  logic    [ DMA_SLOTS-1:0]                     alloc_q;
  logic    [ DMA_SLOTS-1:0]                     store_q;
  logic    [ DMA_SLOTS-1:0]                     walked_q;
  logic    [ DMA_SLOTS-1:0]                     kill_q;
  logic    [ DMA_SLOTS-1:0]                     err_q;
  logic    [ DMA_SLOTS-1:0][  DESC_INDEX_W-1:0] index_q;
  logic    [ DMA_SLOTS-1:0][DMA_SLOT_CNT_W-1:0] count_q;
  dv_err_e [ DMA_SLOTS-1:0]                     code_q;
  logic    [ DMA_SLOTS-1:0][    AXI_ADDR_W-1:0] fault_q;
  logic    [DMA_SLOT_W-1:0]                     head_q;
  logic    [DMA_SLOT_W-1:0]                     tail_q;
  logic                                         halt_q;

  logic                                         head_ready;
  logic                                         retire_head;
  logic    [ DMA_SLOTS-1:0]                     slot_kill;
  logic                                         clear;
  logic    [ DMA_SLOTS-1:0]                     kill_set;
  logic    [DMA_SLOT_W-1:0]                     ld_err_age;
  logic    [DMA_SLOT_W-1:0]                     st_err_age;
  logic                                         ld_err_live;
  logic                                         st_err_live;
  logic                                         ld_err_take;
  logic                                         st_err_take;

  assign slot_tail = tail_q;
  assign slot_free = !alloc_q[tail_q];
  assign slot_kill = kill_q | {DMA_SLOTS{abort}};
  assign slot_err_kill = kill_q;
  assign slot_halt = halt_q;
  assign clear = abort && paths_idle;

  // Retire the head when all its bursts are back and its writes committed
  assign head_ready = alloc_q[head_q] && (walked_q[head_q] || kill_q[head_q]) &&
      (count_q[head_q] == '0) && (!kill_q[head_q] || err_q[head_q]) &&
      (store_q[head_q] || !ld_slot_writing[head_q]);
  assign retire_head = head_ready && !abort;

  assign done_valid = retire_head;
  assign done.index = index_q[head_q];
  assign done.error = err_q[head_q];
  assign done.code = err_q[head_q] ? code_q[head_q] : ERR_NONE;
  assign done.fault_addr = err_q[head_q] ? fault_q[head_q] : '0;
  assign done.flags = '0;

  // Take the older of two new errors; a killed slot's errors are ignored
  assign ld_err_age = ld_slot_err.slot - head_q;
  assign st_err_age = st_slot_err.slot - head_q;
  assign ld_err_live = ld_slot_err.valid && !slot_kill[ld_slot_err.slot];
  assign st_err_live = st_slot_err.valid && !slot_kill[st_slot_err.slot];
  assign ld_err_take = ld_err_live && !(st_err_live && (st_err_age < ld_err_age));
  assign st_err_take = st_err_live && !ld_err_take;

  // Kill the failing slot and every younger one
  always_comb begin
    kill_set = '0;
    for (int i = 0; i < DMA_SLOTS; i++) begin
      if (ld_err_take && (DMA_SLOT_W'(i - int'(head_q)) >= ld_err_age)) begin
        kill_set[i] = 1'b1;
      end
      if (st_err_take && (DMA_SLOT_W'(i - int'(head_q)) >= st_err_age)) begin
        kill_set[i] = 1'b1;
      end
    end
  end

  // Track each slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      walked_q <= '0;
      kill_q <= '0;
      err_q <= '0;
      count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      halt_q <= 1'b0;
    end else if (clear) begin
      alloc_q <= '0;
      walked_q <= '0;
      kill_q <= '0;
      err_q <= '0;
      count_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      halt_q <= 1'b0;
    end else begin
      if (alloc_valid) begin
        tail_q <= tail_q + 1'b1;
      end
      if (retire_head) begin
        head_q <= head_q + 1'b1;
      end
      if (ld_err_take || st_err_take || abort) begin
        halt_q <= 1'b1;
      end
      // Kill a descriptor taken in the cycle of an error too, since it is younger than the
      // failing one and halt_q only stops the next take
      kill_q <= (kill_q | (kill_set & (alloc_q | (alloc_valid ? (DMA_SLOTS'(1) << tail_q) : '0)))) &
          ~(retire_head ? (DMA_SLOTS'(1) << head_q) : '0);
      for (int i = 0; i < DMA_SLOTS; i++) begin
        if (alloc_valid && (tail_q == DMA_SLOT_W'(i))) begin
          alloc_q[i]  <= 1'b1;
          walked_q[i] <= 1'b0;
          err_q[i]    <= 1'b0;
        end else if (retire_head && (head_q == DMA_SLOT_W'(i))) begin
          alloc_q[i] <= 1'b0;
        end
        if (split_slot_walked.valid && (split_slot_walked.slot == DMA_SLOT_W'(i))) begin
          walked_q[i] <= 1'b1;
        end
        if (ld_err_take && (ld_slot_err.slot == DMA_SLOT_W'(i))) begin
          err_q[i] <= 1'b1;
        end
        if (st_err_take && (st_slot_err.slot == DMA_SLOT_W'(i))) begin
          err_q[i] <= 1'b1;
        end
        count_q[i] <= count_q[i]
            + DMA_SLOT_CNT_W'(split_slot_burst.valid && (split_slot_burst.slot == DMA_SLOT_W'(i)))
            - DMA_SLOT_CNT_W'(ld_slot_drop.valid && (ld_slot_drop.slot == DMA_SLOT_W'(i)))
            - DMA_SLOT_CNT_W'(ld_slot_retire.valid && (ld_slot_retire.slot == DMA_SLOT_W'(i)))
            - DMA_SLOT_CNT_W'(st_slot_drop.valid && (st_slot_drop.slot == DMA_SLOT_W'(i)))
            - DMA_SLOT_CNT_W'(st_slot_retire.valid && (st_slot_retire.slot == DMA_SLOT_W'(i)));
      end
    end
  end

  // Keep the first error of each slot
  always_ff @(posedge clk) begin
    for (int i = 0; i < DMA_SLOTS; i++) begin
      if (alloc_valid && (tail_q == DMA_SLOT_W'(i))) begin
        index_q[i] <= alloc_index;
        store_q[i] <= alloc_store;
      end
      // Load the code and address without the age compare, which is too slow for these wide
      // enables. A slot that loses the compare or is killed never sets err_q, so its fields
      // are never reported.
      if (!err_q[i]) begin
        if (ld_slot_err.valid && (ld_slot_err.slot == DMA_SLOT_W'(i))) begin
          code_q[i]  <= ld_slot_err.code;
          fault_q[i] <= ld_slot_err.addr;
        end else if (st_slot_err.valid && (st_slot_err.slot == DMA_SLOT_W'(i))) begin
          code_q[i]  <= st_slot_err.code;
          fault_q[i] <= st_slot_err.addr;
        end
      end
    end
  end

  assign slots_idle = (alloc_q == '0) && paths_idle;

endmodule

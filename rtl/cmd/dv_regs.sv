// AXI4-Lite register block

module dv_regs
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter bit          TRAINING = 1'b0,
    // The parameters give reduced builds their own sizes over the package defaults
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned ROWS     = dv_pkg::ROWS,
    parameter int unsigned COLS     = dv_pkg::COLS,
    parameter int unsigned BANKS    = dv_pkg::BANKS
    /* verilator lint_on VARHIDDEN */
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave; accesses are whole words and protection is not checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  REG_ADDR_W-1:0] s_axil_awaddr,
    input  logic [             2:0] s_axil_awprot,
    input  logic                    s_axil_awvalid,
    output logic                    s_axil_awready,
    input  logic [  REG_DATA_W-1:0] s_axil_wdata,
    input  logic [REG_DATA_W/8-1:0] s_axil_wstrb,
    input  logic                    s_axil_wvalid,
    output logic                    s_axil_wready,
    output logic [             1:0] s_axil_bresp,
    output logic                    s_axil_bvalid,
    input  logic                    s_axil_bready,
    input  logic [  REG_ADDR_W-1:0] s_axil_araddr,
    input  logic [             2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    s_axil_arvalid,
    output logic                    s_axil_arready,
    output logic [  REG_DATA_W-1:0] s_axil_rdata,
    output logic [             1:0] s_axil_rresp,
    output logic                    s_axil_rvalid,
    input  logic                    s_axil_rready,
    output logic                    irq,

    // Command processor
    output logic                          regs_cmd_enable,
    output logic        [ AXI_ADDR_W-1:6] regs_cmd_ring_base,
    output logic        [RING_LOG2_W-1:0] regs_cmd_ring_log2,
    output logic        [ RING_IDX_W-1:0] regs_cmd_tail,
    output logic        [ RING_IDX_W-1:0] regs_cmd_ring_mask,
    output logic        [   RING_IDX_W:0] regs_cmd_ring_entries,
    output logic        [ RING_IDX_W-1:0] regs_cmd_head_masked,
    output logic        [           31:0] regs_cmd_watchdog,
    input  logic                          cmd_regs_stopped,
    input  logic                          cmd_regs_job_active,
    input  logic                          cmd_regs_halt,
    input  logic                          cmd_regs_head_valid,
    input  logic        [ RING_IDX_W-1:0] cmd_regs_head,
    input  dv_cmd_irq_t                   cmd_regs_irq_set,
    input  logic                          cmd_regs_err_valid,
    // The log keeps no completion status
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_cmd_err_t                   cmd_regs_err,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [           31:0] cmd_regs_err_job,
    input  logic                          cmd_regs_job_ok,
    input  logic                          cmd_regs_job_aborted,
    input  logic        [   RETIRE_W-1:0] cmd_regs_retired,
    input  logic                          cmd_regs_cycles_valid,
    input  logic        [           63:0] cmd_regs_cycles,

    // Array step count
    input logic array_regs_step
);

  // Register offsets
  localparam logic [REG_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [REG_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [REG_ADDR_W-1:0] REG_CONTROL = 12'h008;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 12'h00C;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_LO = 12'h010;
  localparam logic [REG_ADDR_W-1:0] REG_RING_BASE_HI = 12'h014;
  localparam logic [REG_ADDR_W-1:0] REG_RING_LOG2 = 12'h018;
  localparam logic [REG_ADDR_W-1:0] REG_HEAD = 12'h020;
  localparam logic [REG_ADDR_W-1:0] REG_TAIL = 12'h024;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_STATUS = 12'h030;
  localparam logic [REG_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h034;
  localparam logic [REG_ADDR_W-1:0] REG_WATCHDOG = 12'h038;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_CODE = 12'h040;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_JOB = 12'h044;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_ADDR_LO = 12'h048;
  localparam logic [REG_ADDR_W-1:0] REG_ERR_ADDR_HI = 12'h04C;
  localparam logic [REG_ADDR_W-1:0] REG_JOBS_DONE = 12'h050;
  localparam logic [REG_ADDR_W-1:0] REG_JOBS_ABORTED = 12'h054;
  localparam logic [REG_ADDR_W-1:0] REG_DESC_RETIRED = 12'h058;
  localparam logic [REG_ADDR_W-1:0] REG_JOB_CYCLES_LO = 12'h060;
  localparam logic [REG_ADDR_W-1:0] REG_JOB_CYCLES_HI = 12'h064;
  localparam logic [REG_ADDR_W-1:0] REG_ARRAY_STEPS_LO = 12'h068;
  localparam logic [REG_ADDR_W-1:0] REG_ARRAY_STEPS_HI = 12'h06C;

  localparam logic [31:0] ID_VALUE = 32'h4456_0102;
  localparam bit SOFTMAX = 1'b1;
  localparam bit SPARSE = 1'b1;
  localparam logic [31:0] BUILD_VALUE = {
    8'(BANKS), 8'(COLS), 8'(ROWS), 5'd0, SPARSE, SOFTMAX, TRAINING
  };
  localparam int unsigned IRQ_W = $bits(dv_cmd_irq_t);

  // Channel holding registers
  logic aw_valid_q;
  logic [REG_ADDR_W-1:0] aw_addr_q;
  logic w_valid_q;
  logic [REG_DATA_W-1:0] w_data_q;
  logic [REG_DATA_W/8-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [REG_DATA_W-1:0] r_data_q;
  logic [1:0] r_resp_q;

  // Registers
  logic ctrl_enable_q;
  logic status_stopped_q;
  logic status_halted_q;
  logic [AXI_ADDR_W-1:6] ring_base_q;
  logic [RING_LOG2_W-1:0] ring_log2_q;
  logic [RING_IDX_W-1:0] head_q;
  logic [RING_IDX_W-1:0] tail_q;
  logic [RING_IDX_W-1:0] ring_mask_q;
  logic [RING_IDX_W:0] ring_entries_q;
  logic [RING_IDX_W-1:0] head_masked_q;
  dv_cmd_irq_t irq_status_q;
  dv_cmd_irq_t irq_enable_q;
  logic [31:0] watchdog_q;
  logic err_valid_q;
  dv_err_e err_code_q;
  logic [DESC_INDEX_W-1:0] err_index_q;
  logic [31:0] err_job_q;
  logic [AXI_ADDR_W-1:0] err_addr_q;
  logic [31:0] jobs_done_q;
  logic [31:0] jobs_aborted_q;
  logic [31:0] desc_retired_q;
  logic [63:0] job_cycles_q;
  logic [31:0] job_cycles_hi_q;
  logic [63:0] array_steps_q;
  logic [31:0] array_steps_hi_q;
  logic irq_q;

  // Access decode
  logic wr_fire;
  logic rd_fire;
  logic [REG_DATA_W-1:0] wr_mask;
  logic wr_known;
  logic wr_locked;
  logic wr_bad_value;
  logic wr_ok;
  logic rd_known;
  logic [REG_DATA_W-1:0] rd_data;
  logic [RING_LOG2_W-1:0] wr_log2;
  logic ring_log2_write;
  logic base_lo_write;
  logic tail_write;
  logic head_reg_write;
  logic head_write;
  logic [RING_LOG2_W-1:0] ring_log2_next;
  logic [RING_IDX_W-1:0] head_next;
  logic [RING_IDX_W:0] ring_entries_next;
  logic [RING_IDX_W-1:0] ring_mask_next;
  logic [31:6] ring_base_lo_next;
  logic [RING_IDX_W-1:0] tail_next;
  logic [RING_IDX_W-1:0] head_masked_next;
  logic [REG_ADDR_W-1:0] rd_addr;

  // Hold ready low in reset; the reset input is the synchronized one
  assign s_axil_awready = rst_n && !aw_valid_q;
  assign s_axil_wready  = rst_n && !w_valid_q;
  assign s_axil_arready = rst_n && !r_valid_q;
  assign s_axil_bvalid  = b_valid_q;
  assign s_axil_bresp   = b_resp_q;
  assign s_axil_rvalid  = r_valid_q;
  assign s_axil_rdata   = r_data_q;
  assign s_axil_rresp   = r_resp_q;

  // Take AW and W independently, write once both are held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      b_valid_q  <= 1'b0;
      b_resp_q   <= AXI_RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_valid_q <= 1'b1;
      end else if (wr_fire) begin
        aw_valid_q <= 1'b0;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_valid_q <= 1'b1;
      end else if (wr_fire) begin
        w_valid_q <= 1'b0;
      end
      if (wr_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= wr_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= {s_axil_awaddr[REG_ADDR_W-1:2], 2'b00};
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  assign wr_fire = aw_valid_q && w_valid_q && !b_valid_q;

  // Byte enables
  always_comb begin
    for (int b = 0; b < REG_DATA_W / 8; b++) begin
      wr_mask[b*8+:8] = {8{w_strb_q[b]}};
    end
  end

  // Classify the write
  always_comb begin
    wr_known = 1'b1;
    wr_locked = 1'b0;
    wr_bad_value = 1'b0;
    wr_log2 = (w_data_q[RING_LOG2_W-1:0] & wr_mask[RING_LOG2_W-1:0]) |
        (ring_log2_q & ~wr_mask[RING_LOG2_W-1:0]);
    case (aw_addr_q)
      REG_ID, REG_BUILD, REG_CONTROL, REG_STATUS, REG_TAIL, REG_IRQ_STATUS, REG_IRQ_ENABLE,
      REG_WATCHDOG, REG_ERR_CODE, REG_ERR_JOB, REG_ERR_ADDR_LO, REG_ERR_ADDR_HI, REG_JOBS_DONE,
      REG_JOBS_ABORTED, REG_DESC_RETIRED, REG_JOB_CYCLES_LO, REG_JOB_CYCLES_HI,
      REG_ARRAY_STEPS_LO, REG_ARRAY_STEPS_HI: begin
      end
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_HEAD: begin
        wr_locked = !status_stopped_q;
      end
      REG_RING_LOG2: begin
        wr_locked = !status_stopped_q;
        wr_bad_value = (wr_log2 == '0);
      end
      default: begin
        wr_known = 1'b0;
      end
    endcase
  end

  assign wr_ok = wr_known && !wr_locked && !wr_bad_value;

  // Check RWS writes against STOPPED delayed by one cycle. A write fires in the cycle after
  // its last handshake, so it sees the value that a STATUS read taken at that edge returns.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_stopped_q <= 1'b1;
    end else begin
      status_stopped_q <= cmd_regs_stopped;
    end
  end

  // Merge enabled bytes into a register value
  function automatic logic [31:0] dv_regs_merge(
      input logic [31:0] old_value, input logic [31:0] new_value, input logic [31:0] mask);
    return (new_value & mask) | (old_value & ~mask);
  endfunction

  // Next ring registers
  assign base_lo_write = wr_fire && wr_ok && (aw_addr_q == REG_RING_BASE_LO);
  assign tail_write = wr_fire && wr_ok && (aw_addr_q == REG_TAIL);
  assign ring_log2_write = wr_fire && wr_ok && (aw_addr_q == REG_RING_LOG2);
  assign head_reg_write = wr_fire && wr_ok && (aw_addr_q == REG_HEAD);
  assign head_write = cmd_regs_head_valid || head_reg_write;
  assign ring_log2_next = ring_log2_write ? wr_log2 : ring_log2_q;
  always_comb begin
    head_next = head_q;
    if (cmd_regs_head_valid) begin
      head_next = cmd_regs_head;
    end else if (head_reg_write) begin
      head_next = RING_IDX_W'(dv_regs_merge(32'(head_q), w_data_q, wr_mask));
    end
  end

  assign ring_base_lo_next = base_lo_write ? dv_regs_merge(
      {ring_base_q[31:6], 6'd0}, w_data_q, wr_mask
  ) [31:6] : ring_base_q[31:6];
  assign tail_next = tail_write ? RING_IDX_W'(dv_regs_merge(
      32'(tail_q), w_data_q, wr_mask
  )) : tail_q;

  // Decode the ring size as it is written. The fetcher's burst length starts from these
  // registers, because a shift by RING_LOG2 in front of it does not meet the clock.
  assign ring_entries_next = (RING_IDX_W + 1)'(1) << ring_log2_next;
  assign ring_mask_next = RING_IDX_W'(ring_entries_next - 1'b1);
  assign head_masked_next = head_next & ring_mask_next;

  // Control, ring and interrupt registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b0;
      status_halted_q <= 1'b0;
      ring_base_q <= '0;
      ring_log2_q <= '0;
      ring_entries_q <= (RING_IDX_W + 1)'(1);
      ring_mask_q <= '0;
      head_q <= '0;
      head_masked_q <= '0;
      tail_q <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      watchdog_q <= '0;
      irq_q <= 1'b0;
    end else begin
      // Enable and halt; a halt wins over a write in the same cycle
      if (cmd_regs_halt) begin
        ctrl_enable_q   <= 1'b0;
        status_halted_q <= 1'b1;
      end else if (wr_fire && wr_ok && (aw_addr_q == REG_CONTROL) && w_strb_q[0]) begin
        ctrl_enable_q <= w_data_q[0];
        if (w_data_q[0]) begin
          status_halted_q <= 1'b0;
        end
      end

      // Ring registers
      if (base_lo_write) begin
        ring_base_q[31:6] <= ring_base_lo_next;
      end
      if (wr_fire && wr_ok && (aw_addr_q == REG_RING_BASE_HI)) begin
        ring_base_q[63:32] <= dv_regs_merge(ring_base_q[63:32], w_data_q, wr_mask);
      end
      if (ring_log2_write) begin
        ring_log2_q <= ring_log2_next;
        ring_entries_q <= ring_entries_next;
        ring_mask_q <= ring_mask_next;
      end
      if (head_write) begin
        head_q <= head_next;
      end
      if (ring_log2_write || head_write) begin
        head_masked_q <= head_masked_next;
      end
      if (tail_write) begin
        tail_q <= tail_next;
      end
      if (wr_fire && wr_ok && (aw_addr_q == REG_WATCHDOG)) begin
        watchdog_q <= dv_regs_merge(watchdog_q, w_data_q, wr_mask);
      end

      // Interrupt status: a hardware set wins over a clear in the same cycle
      if (wr_fire && wr_ok && (aw_addr_q == REG_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~dv_cmd_irq_t'(w_data_q[IRQ_W-1:0] & wr_mask[IRQ_W-1:0])) |
            cmd_regs_irq_set;
      end else begin
        irq_status_q <= irq_status_q | cmd_regs_irq_set;
      end
      if (wr_fire && wr_ok && (aw_addr_q == REG_IRQ_ENABLE)) begin
        irq_enable_q <= dv_cmd_irq_t'((w_data_q[IRQ_W-1:0] & wr_mask[IRQ_W-1:0]) |
                                      (irq_enable_q & ~wr_mask[IRQ_W-1:0]));
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  // Error log: the first error after a clear; an error in the clearing cycle is kept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_valid_q <= 1'b0;
      err_code_q  <= ERR_NONE;
      err_index_q <= '0;
      err_job_q   <= '0;
      err_addr_q  <= '0;
    end else begin
      if (cmd_regs_err_valid && (!err_valid_q ||
          (wr_fire && wr_ok && (aw_addr_q == REG_ERR_CODE) && w_strb_q[3] && w_data_q[31]))) begin
        err_valid_q <= 1'b1;
        err_code_q  <= cmd_regs_err.code;
        err_index_q <= cmd_regs_err.index;
        err_job_q   <= cmd_regs_err_job;
        err_addr_q  <= cmd_regs_err.addr;
      end else if (wr_fire && wr_ok && (aw_addr_q == REG_ERR_CODE) && w_strb_q[3] &&
                   w_data_q[31]) begin
        err_valid_q <= 1'b0;
        err_code_q  <= ERR_NONE;
        err_index_q <= '0;
        err_job_q   <= '0;
        err_addr_q  <= '0;
      end
    end
  end

  // Counters: a write clears, and an event in the same cycle still counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_done_q <= '0;
      jobs_aborted_q <= '0;
      desc_retired_q <= '0;
      job_cycles_q <= '0;
      array_steps_q <= '0;
    end else begin
      if (wr_fire && (aw_addr_q == REG_JOBS_DONE)) begin
        jobs_done_q <= 32'(cmd_regs_job_ok);
      end else if (cmd_regs_job_ok) begin
        jobs_done_q <= jobs_done_q + 1'b1;
      end
      if (wr_fire && (aw_addr_q == REG_JOBS_ABORTED)) begin
        jobs_aborted_q <= 32'(cmd_regs_job_aborted);
      end else if (cmd_regs_job_aborted) begin
        jobs_aborted_q <= jobs_aborted_q + 1'b1;
      end
      if (wr_fire && (aw_addr_q == REG_DESC_RETIRED)) begin
        desc_retired_q <= 32'(cmd_regs_retired);
      end else if (cmd_regs_retired != '0) begin
        desc_retired_q <= desc_retired_q + 32'(cmd_regs_retired);
      end
      if (cmd_regs_cycles_valid) begin
        job_cycles_q <= cmd_regs_cycles;
      end
      if (wr_fire && ((aw_addr_q == REG_ARRAY_STEPS_LO) || (aw_addr_q == REG_ARRAY_STEPS_HI))) begin
        array_steps_q <= 64'(array_regs_step);
      end else if (array_regs_step) begin
        array_steps_q <= array_steps_q + 1'b1;
      end
    end
  end

  // Read decode
  always_comb begin
    rd_known = 1'b1;
    rd_data  = '0;
    case (rd_addr)
      REG_ID: rd_data = ID_VALUE;
      REG_BUILD: rd_data = BUILD_VALUE;
      REG_CONTROL: rd_data[0] = ctrl_enable_q;
      REG_STATUS: rd_data[2:0] = {cmd_regs_job_active, status_halted_q, cmd_regs_stopped};
      REG_RING_BASE_LO: rd_data[31:6] = ring_base_q[31:6];
      REG_RING_BASE_HI: rd_data = ring_base_q[63:32];
      REG_RING_LOG2: rd_data[RING_LOG2_W-1:0] = ring_log2_q;
      REG_HEAD: rd_data[RING_IDX_W-1:0] = head_q;
      REG_TAIL: rd_data[RING_IDX_W-1:0] = tail_q;
      REG_IRQ_STATUS: rd_data[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE: rd_data[IRQ_W-1:0] = irq_enable_q;
      REG_WATCHDOG: rd_data = watchdog_q;
      REG_ERR_CODE: rd_data = {err_valid_q, 7'd0, err_index_q, err_code_q};
      REG_ERR_JOB: rd_data = err_job_q;
      REG_ERR_ADDR_LO: rd_data = err_addr_q[31:0];
      REG_ERR_ADDR_HI: rd_data = err_addr_q[63:32];
      REG_JOBS_DONE: rd_data = jobs_done_q;
      REG_JOBS_ABORTED: rd_data = jobs_aborted_q;
      REG_DESC_RETIRED: rd_data = desc_retired_q;
      REG_JOB_CYCLES_LO: rd_data = job_cycles_q[31:0];
      REG_JOB_CYCLES_HI: rd_data = job_cycles_hi_q;
      REG_ARRAY_STEPS_LO: rd_data = array_steps_q[31:0];
      REG_ARRAY_STEPS_HI: rd_data = array_steps_hi_q;
      default: rd_known = 1'b0;
    endcase
  end

  assign rd_fire = s_axil_arvalid && s_axil_arready;
  assign rd_addr = {s_axil_araddr[REG_ADDR_W-1:2], 2'b00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_resp_q <= AXI_RESP_OKAY;
      job_cycles_hi_q <= '0;
      array_steps_hi_q <= '0;
    end else begin
      if (rd_fire) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= rd_known ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end

      // Reading a low half captures the high half
      if (rd_fire && (rd_addr == REG_JOB_CYCLES_LO)) begin
        job_cycles_hi_q <= job_cycles_q[63:32];
      end
      if (rd_fire && (rd_addr == REG_ARRAY_STEPS_LO)) begin
        array_steps_hi_q <= array_steps_q[63:32];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      r_data_q <= rd_data;
    end
  end

  assign regs_cmd_enable = ctrl_enable_q;
  assign regs_cmd_ring_base = ring_base_q;
  assign regs_cmd_ring_log2 = ring_log2_q;
  assign regs_cmd_tail = tail_q;
  assign regs_cmd_ring_mask = ring_mask_q;
  assign regs_cmd_ring_entries = ring_entries_q;
  assign regs_cmd_head_masked = head_masked_q;
  assign regs_cmd_watchdog = watchdog_q;

endmodule

// Array drain writer

module dv_array_writer
  import dv_pkg::*;
  import dv_array_pkg::*;
#(
    parameter  bit          TRAINING    = 1'b0,
    parameter  int unsigned ROW_DEPTH   = 4,
    parameter  int unsigned MEM_WRITES  = 512,
    parameter  int unsigned MEM_RUNS    = 32,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           drain_writer_row_valid,
    output logic                           writer_drain_row_ready,
    input  dv_out_row_t                    drain_writer_row,
    output logic         [ROW_COUNT_W-1:0] writer_drain_row_count,
    output logic         [      PORTS-1:0] writer_spm_req_valid,
    input  logic         [      PORTS-1:0] spm_writer_req_ready,
    output dv_spm_req_t  [      PORTS-1:0] writer_spm_req,
    // A write port returns no data
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_spm_rsp_t  [      PORTS-1:0] spm_writer_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    // Only the training build stores results to system memory
    /* verilator lint_off UNUSEDSIGNAL */
    output logic                           writer_mux_aw_valid,
    input  logic                           mux_writer_aw_ready,
    output dv_axi_ax_t                     writer_mux_aw,
    output logic                           writer_mux_w_valid,
    input  logic                           mux_writer_w_ready,
    output dv_axi_w_t                      writer_mux_w,
    input  logic                           mux_writer_b_valid,
    output logic                           writer_mux_b_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    // The drain master has a single ID
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_axi_b_t                      mux_writer_b,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           writer_cmd_done_valid,
    output dv_eng_done_t                   writer_cmd_done,
    output logic                           writer_idle
);

  localparam int unsigned OUTSTANDING_W = 6;
  localparam int unsigned MEM_COUNT_W = $clog2(MEM_WRITES + 1);
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned RETIRE_DEPTH = 4;

  // Writes stop while the oldest waiting descriptor's mark is SEQ_LIMIT writes
  // behind, and a held store error trails the stores by at most ERROR_LAG. Both
  // stay below half the sequence range, so the sign of a difference orders them.
  localparam logic [SEQ_W-1:0] SEQ_LIMIT = SEQ_W'(1024);
  localparam logic [SEQ_W-1:0] ERROR_LAG = SEQ_W'(1536);

  // Check the sizes that the sequence window relies on
  if ((MEM_WRITES > SEQ_LIMIT) || (MEM_RUNS & (MEM_RUNS - 1)) != 0 || (MEM_RUNS < 4)) begin : g_bad_size
    $error("dv_array_writer: MEM_WRITES above %0d or MEM_RUNS not a power of 2 from 4", SEQ_LIMIT);
  end

  typedef struct packed {
    logic [DESC_INDEX_W-1:0]     index;
    logic [PORTS-1:0][SEQ_W-1:0] spm_mark;
    logic [SEQ_W-1:0]            mem_mark;
  } dv_writer_retire_t;

  logic                                                      row_valid;
  // The inference build uses no memory address
  /* verilator lint_off UNUSEDSIGNAL */
  dv_out_row_t                                               row_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      row_pop;
  logic                                                      row_to_mem;
  logic                                                      row_to_spm;

  logic              [         PORTS-1:0]                    req_valid_q;
  dv_spm_req_t       [         PORTS-1:0]                    req_q;
  logic              [         PORTS-1:0]                    req_load;
  logic              [         PORTS-1:0]                    req_take;
  logic                                                      spm_free;
  logic                                                      spm_port;
  logic                                                      next_port_q;
  logic              [         PORTS-1:0][OUTSTANDING_W-1:0] outstanding;
  logic              [         PORTS-1:0][        SEQ_W-1:0] spm_issued_q;
  logic              [         PORTS-1:0][        SEQ_W-1:0] spm_acked_q;
  logic              [         PORTS-1:0][        SEQ_W-1:0] spm_ahead;
  logic              [         PORTS-1:0][        SEQ_W-1:0] spm_distance;
  logic              [           SEQ_W:0]                    spm_total_distance;
  logic              [         PORTS-1:0]                    spm_port_reached;
  logic                                                      spm_reached;
  logic                                                      spm_seq_room;

  logic                                                      mem_free;
  // The inference build uses no memory address
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      mem_take;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      mem_idle;
  logic                                                      mem_error;
  logic                                                      mem_fault_ready;
  dv_err_e                                                   mem_code;
  logic              [    AXI_ADDR_W-1:0]                    mem_fault;
  logic              [         SEQ_W-1:0]                    mem_error_seq;
  logic              [         SEQ_W-1:0]                    mem_issued;
  logic              [         SEQ_W-1:0]                    mem_acked;
  logic              [         SEQ_W-1:0]                    mem_ahead;
  logic              [         SEQ_W-1:0]                    mem_distance;
  logic              [         SEQ_W-1:0]                    error_behind;
  logic                                                      mem_reached;
  logic                                                      mem_seq_room;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      mem_track_miss;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      head_error;

  logic                                                      retire_push;
  logic                                                      retire_in_ready;
  logic                                                      retire_valid;
  dv_writer_retire_t                                         retire_in;
  dv_writer_retire_t                                         retire_head;
  logic                                                      retire_pop;
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                                      last_row_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                      stop_q;
  logic                                                      done_fire;

  logic              [               4:0]                    row_offset;
  logic              [SPM_WORD_BYTES-1:0]                    row_mask;
  logic              [SPM_WORD_BYTES-1:0]                    col_bytes;

  // Drained rows in order
  dv_fifo #(
      .WIDTH($bits(dv_out_row_t)),
      .DEPTH(ROW_DEPTH)
  ) u_row_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (drain_writer_row_valid),
      .in_ready (writer_drain_row_ready),
      .in_data  (drain_writer_row),
      .out_valid(row_valid),
      .out_ready(row_pop),
      .out_data (row_head),
      .count    (writer_drain_row_count)
  );

  // Pop rows in order. A descriptor's last row also needs room in the retire queue.
  assign row_to_mem = TRAINING && row_head.mem && row_head.write;
  assign row_to_spm = !row_head.mem && row_head.write;
  assign req_load   = ~req_valid_q | spm_writer_req_ready;
  assign spm_free   = |req_load;
  always_comb begin
    row_pop = 1'b0;
    if (row_valid) begin
      if (flush) begin
        row_pop = 1'b1;
      end else if (!row_head.desc_last || retire_in_ready) begin
        if (row_to_mem) begin
          row_pop = mem_free && mem_seq_room;
        end else if (row_to_spm) begin
          row_pop = spm_free && spm_seq_room;
        end else begin
          row_pop = 1'b1;
        end
      end
    end
  end

  // Send scratchpad rows to the two ports in turn, or to the one whose
  // register is free, so a row held by its bank does not hold back the rows
  // behind it
  assign spm_port = (req_load[next_port_q] || !req_load[!next_port_q]) ? next_port_q : !next_port_q;
  assign req_take[0] = row_pop && !flush && row_to_spm && (spm_port == 1'b0);
  assign req_take[1] = row_pop && !flush && row_to_spm && (spm_port == 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_port_q <= 1'b0;
    end else if (|req_take) begin
      next_port_q <= !spm_port;
    end
  end

  assign mem_take = row_pop && !flush && row_to_mem;
  assign last_row_held = row_valid && !flush && row_head.desc_last && !retire_in_ready;

  // Columns of the row as bytes
  always_comb begin
    for (int b = 0; b < SPM_WORD_BYTES; b++) begin
      col_bytes[b] = (6'(b) < {row_head.cols, 2'b00});
    end
  end

  // Place the row within its scratchpad word
  assign row_offset = row_head.addr[4:0];
  assign row_mask   = col_bytes << row_offset;

  for (genvar p = 0; p < PORTS; p++) begin : g_spm_port
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_valid_q[p] <= 1'b0;
      end else if (req_load[p]) begin
        req_valid_q[p] <= req_take[p];
      end
    end

    always_ff @(posedge clk) begin
      if (req_take[p]) begin
        req_q[p].addr  <= row_head.addr[SPM_ADDR_W-1:5];
        req_q[p].write <= 1'b1;
        req_q[p].mask  <= row_mask;
        req_q[p].data  <= row_head.data << {row_offset, 3'b000};
      end
    end

    // Number each port's writes as issued and as committed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        spm_issued_q[p] <= '0;
        spm_acked_q[p]  <= '0;
      end else begin
        spm_issued_q[p] <= spm_issued_q[p] + SEQ_W'(req_take[p]);
        spm_acked_q[p]  <= spm_acked_q[p] + SEQ_W'(spm_writer_rsp[p].wdone);
      end
    end

    assign outstanding[p] = OUTSTANDING_W'(spm_issued_q[p] - spm_acked_q[p]);
  end

  assign writer_spm_req_valid = req_valid_q;
  assign writer_spm_req = req_q;

  // Result stores to system memory
  if (TRAINING) begin : g_mem
    logic                         aw_valid_q;
    logic                         w_valid_q;
    dv_axi_ax_t                   aw_q;
    dv_axi_w_t                    w_q;
    logic       [MEM_COUNT_W-1:0] pending_q;
    logic                         error_q;
    dv_err_e                      code_q;
    logic       [      SEQ_W-1:0] error_seq_q;
    logic       [      SEQ_W-1:0] issued_q;
    logic       [      SEQ_W-1:0] acked_q;
    logic       [      SEQ_W-1:0] error_lead;
    logic       [            5:0] beat_offset;
    logic       [ BEAT_BYTES-1:0] beat_mask;
    logic                         b_error;
    logic                         error_clear;
    logic                         error_take;

    logic                         run_room;
    logic                         run_busy;
    logic                         fault_ready;
    logic       [ AXI_ADDR_W-1:0] fault_addr;

    // Send one single-beat burst per row, AW and W together
    assign mem_free = (!aw_valid_q || mux_writer_aw_ready) && (!w_valid_q || mux_writer_w_ready) &&
        (pending_q != MEM_COUNT_W'(MEM_WRITES)) && run_room;
    assign beat_offset = row_head.mem_addr[5:0];
    assign beat_mask = BEAT_BYTES'(col_bytes) << beat_offset;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        aw_valid_q <= 1'b0;
        w_valid_q  <= 1'b0;
      end else begin
        if (mem_take) begin
          aw_valid_q <= 1'b1;
        end else if (mux_writer_aw_ready) begin
          aw_valid_q <= 1'b0;
        end
        if (mem_take) begin
          w_valid_q <= 1'b1;
        end else if (mux_writer_w_ready) begin
          w_valid_q <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (mem_take) begin
        aw_q.id    <= ID_DRAIN_WR;
        aw_q.addr  <= row_head.mem_addr;
        aw_q.len   <= '0;
        aw_q.size  <= 3'd6;
        aw_q.burst <= 2'b01;
        w_q.data   <= AXI_DATA_W'(row_head.data) << {beat_offset, 3'b000};
        w_q.strb   <= beat_mask;
        w_q.last   <= 1'b1;
      end
    end

    assign writer_mux_aw_valid = aw_valid_q;
    assign writer_mux_aw = aw_q;
    assign writer_mux_w_valid = w_valid_q;
    assign writer_mux_w = w_q;
    assign writer_mux_b_ready = 1'b1;

    // Count bursts until their response
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q <= '0;
        issued_q  <= '0;
        acked_q   <= '0;
      end else begin
        pending_q <= pending_q + MEM_COUNT_W'(mem_take) - MEM_COUNT_W'(mux_writer_b_valid);
        issued_q  <= issued_q + SEQ_W'(mem_take);
        acked_q   <= acked_q + SEQ_W'(mux_writer_b_valid);
      end
    end

    // Keep the addresses of the stores in flight
    dv_array_writer_runs #(
        .MEM_RUNS   (MEM_RUNS),
        .RUN_COUNT_W(MEM_COUNT_W)
    ) u_runs (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .writer_runs_take       (mem_take),
        .writer_runs_addr       (row_head.mem_addr),
        .writer_runs_resp       (mux_writer_b_valid),
        .writer_runs_error      (error_take),
        .writer_runs_clear      (error_clear),
        .runs_writer_room       (run_room),
        .runs_writer_busy       (run_busy),
        .runs_writer_miss       (mem_track_miss),
        .runs_writer_fault_ready(fault_ready),
        .runs_writer_fault      (fault_addr)
    );

    // Keep the first failing burst in store order with its number. Responses
    // arrive in order on the one ID, so the number tells which descriptor owns it.
    assign b_error = mux_writer_b_valid && (mux_writer_b.resp[1] == 1'b1);
    assign error_clear = flush || (done_fire && head_error);
    assign error_take = b_error && !error_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_q <= 1'b0;
        code_q  <= ERR_NONE;
      end else if (error_clear) begin
        error_q <= 1'b0;
        code_q  <= ERR_NONE;
      end else if (error_take) begin
        error_q <= 1'b1;
        code_q  <= (mux_writer_b.resp == AXI_RESP_DECERR) ? ERR_OUT_WR_DECERR : ERR_OUT_WR_SLVERR;
      end
    end

    // Drag a held error's number along once it trails the stores by ERROR_LAG.
    // Every waiting mark is then newer than it, as it was newer than the true one.
    assign error_lead = issued_q - error_seq_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        error_seq_q <= '0;
      end else if (!error_clear && error_take) begin
        error_seq_q <= acked_q;
      end else if (error_q && mem_take && (error_lead == ERROR_LAG)) begin
        error_seq_q <= error_seq_q + 1'b1;
      end
    end

    assign mem_idle = !aw_valid_q && !w_valid_q && (pending_q == '0) && !run_busy;
    assign mem_error = error_q;
    assign mem_fault_ready = fault_ready;
    assign mem_code = code_q;
    assign mem_fault = fault_addr;
    assign mem_error_seq = error_seq_q;
    assign mem_issued = issued_q;
    assign mem_acked = acked_q;

  end else begin : g_no_mem
    assign mem_free = 1'b0;
    assign mem_idle = 1'b1;
    assign mem_error = 1'b0;
    assign mem_fault_ready = 1'b1;
    assign mem_code = ERR_NONE;
    assign mem_fault = '0;
    assign mem_error_seq = '0;
    assign mem_issued = '0;
    assign mem_acked = '0;
    assign mem_track_miss = 1'b0;
    assign writer_mux_aw_valid = 1'b0;
    assign writer_mux_aw = '0;
    assign writer_mux_w_valid = 1'b0;
    assign writer_mux_w = '0;
    assign writer_mux_b_ready = 1'b1;
  end

  // Queue each descriptor behind its last row with the numbers of its last writes,
  // so the next descriptor's rows go on while its responses are outstanding
  assign retire_push     = row_pop && !flush && row_head.desc_last;
  assign retire_in.index = row_head.index;
  for (genvar p = 0; p < PORTS; p++) begin : g_spm_mark
    assign retire_in.spm_mark[p] = spm_issued_q[p] + SEQ_W'(req_take[p]);
  end
  assign retire_in.mem_mark = mem_issued + SEQ_W'(mem_take);

  dv_fifo #(
      .WIDTH($bits(dv_writer_retire_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retire_push),
      .in_ready (retire_in_ready),
      .in_data  (retire_in),
      .out_valid(retire_valid),
      .out_ready(retire_pop),
      .out_data (retire_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Compare sequence numbers by the sign of their difference, because they
  // wrap. The two scratchpad ports commit independently, so each port's count
  // must reach its own mark.
  for (genvar p = 0; p < PORTS; p++) begin : g_spm_reach
    assign spm_ahead[p] = spm_acked_q[p] - retire_head.spm_mark[p];
    assign spm_port_reached[p] = !spm_ahead[p][SEQ_W-1];
    assign spm_distance[p] = spm_issued_q[p] - retire_head.spm_mark[p];
  end
  assign spm_reached = &spm_port_reached;
  assign mem_ahead = mem_acked - retire_head.mem_mark;
  assign error_behind = retire_head.mem_mark - mem_error_seq - SEQ_W'(1);
  assign mem_reached = !mem_ahead[SEQ_W-1];
  assign head_error = mem_error && !error_behind[SEQ_W-1];

  // Stop writes of a kind while the oldest waiting mark is SEQ_LIMIT behind
  assign mem_distance = mem_issued - retire_head.mem_mark;
  // Count the scratchpad writes of both ports against one limit, as one
  // port would, which also keeps each port's own distance below it
  assign spm_total_distance = (SEQ_W + 1)'(spm_distance[0]) + (SEQ_W + 1)'(spm_distance[1]);
  assign spm_seq_room = !retire_valid || (spm_total_distance < (SEQ_W + 1)'(SEQ_LIMIT));
  assign mem_seq_room = !retire_valid || (mem_distance < SEQ_LIMIT);

  // Retire the oldest descriptor once its writes have committed or been
  // answered, and after a store error once its address is known
  assign done_fire = retire_valid && !flush && !stop_q && spm_reached && mem_reached &&
      (!head_error || mem_fault_ready);
  assign retire_pop = done_fire || flush;

  // Report nothing after a store error until the abort, which drops the rest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else if (flush || writer_idle) begin
      stop_q <= 1'b0;
    end else if (done_fire && head_error) begin
      stop_q <= 1'b1;
    end
  end

  assign writer_cmd_done_valid = done_fire;
  always_comb begin
    writer_cmd_done            = '0;
    writer_cmd_done.index      = retire_head.index;
    writer_cmd_done.error      = head_error;
    writer_cmd_done.code       = head_error ? mem_code : ERR_NONE;
    writer_cmd_done.fault_addr = head_error ? mem_fault : '0;
  end
  assign writer_idle = !row_valid && (req_valid_q == '0) && (outstanding == '0) && !retire_valid && mem_idle;

endmodule

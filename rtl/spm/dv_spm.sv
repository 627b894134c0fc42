// Scratchpad

module dv_spm
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_A_SECOND0;
  import dv_pkg::SPM_PORT_B0;
  import dv_pkg::SPM_PORT_RELOAD;
  import dv_pkg::SPM_PORT_DMA_RD0;
  import dv_pkg::SPM_PORT_DMA_WR0;
  import dv_pkg::SPM_WORD_W;
  import dv_pkg::SPM_WADDR_W;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::dv_spm_rsp_t;
#(
    parameter int unsigned BANKS = dv_pkg::BANKS,
    parameter int unsigned BANK_WORDS = dv_pkg::BANK_WORDS
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic        [SPM_PORTS-1:0] port_spm_valid,
    output logic        [SPM_PORTS-1:0] spm_port_ready,
    input  dv_spm_req_t                 port_spm_req  [SPM_PORTS],
    output dv_spm_rsp_t                 spm_port_rsp  [SPM_PORTS]
);

  localparam int unsigned PORTS = SPM_PORTS;
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned AGE_LIMIT = 16;
  localparam int unsigned DMA_READ_AGE_LIMIT = 4;
  localparam int unsigned WINDOW_SLOTS = 8;
  localparam int unsigned WINDOW_TAGS = 32;
  localparam int unsigned JOIN_FIRST = SPM_PORT_A_SECOND0;
  localparam int unsigned JOIN_PORTS = SPM_PORT_B0 - SPM_PORT_A_SECOND0;

  logic [PORTS-1:0] port_bank_valid;
  logic [BANK_W-1:0] port_bank_index[PORTS];
  logic [SPM_WADDR_W-1:0] port_bank_addr[PORTS];
  logic [PORTS-1:0] port_bank_urgent;
  logic [PORTS-1:0] port_bank_write;
  logic [PORTS-1:0] port_bank_partial;
  dv_spm_req_t port_bank_entry[PORTS];
  logic [PORTS-1:0] bank_port_grant[BANKS];
  logic [PORTS-1:0] xbar_port_req[BANKS];
  logic [PORTS-1:0] xbar_port_grant;
  logic [SPM_PORT_DMA_WR0-1:0] queue_port_take;
  logic [JOIN_PORTS-1:0] join_head_read;
  logic [JOIN_PORTS-1:0] join_same_word[JOIN_PORTS];
  logic [JOIN_PORTS-1:0] join_port_take;
  logic [SPM_PORT_RELOAD-1:0] bank_port_operand_grant[BANKS];
  logic [BANKS-1:0] bank_port_operand_open;
  logic [JOIN_PORTS-1:0] join_operand_grant;
  logic [JOIN_PORTS-1:0] join_bank_open;
  logic [JOIN_PORTS-1:0] join_word_picked;
  logic [SPM_WORD_W-1:0] bank_port_rdata[BANKS];
  logic [PORTS-1:0] xbar_port_urgent[BANKS];
  logic [PORTS-1:0] xbar_port_partial[BANKS];
  dv_spm_req_t xbar_port_entry[BANKS][PORTS];
  logic [BANKS-1:0] window_bank_req[PORTS];
  logic [BANKS-1:0] window_bank_urgent[PORTS];
  logic [BANKS-1:0] window_bank_partial[PORTS];
  logic [BANKS-1:0] bank_window_grant[PORTS];
  dv_spm_req_t window_bank_entry[PORTS][BANKS];
  logic [PORTS-1:0] ret_grant;
  logic [BANK_W-1:0] ret_bank[PORTS];
  logic [1:0] window_port_wdone[PORTS];
  dv_spm_rsp_t ret_port_rsp[PORTS];

  // Refuse sizes the address map cannot serve
  localparam int unsigned ROW_W = $clog2(BANK_WORDS);
  localparam bit SIZE_OK = (BANKS >= 2) && (BANKS <= 128) && ((1 << BANK_W) == BANKS)
      && (BANK_WORDS >= 256) && ((1 << ROW_W) == BANK_WORDS) && (ROW_W >= BANK_W)
      && (BANK_W + ROW_W <= SPM_WADDR_W);

  if (!SIZE_OK) begin : g_bad_size
    $error("dv_spm: %0d banks of %0d words do not fit the address map", BANKS, BANK_WORDS);
  end

  // Port request queues. The DMA write ports get a reorder window instead,
  // so that a load's words can use whichever banks the operand lanes leave
  // free.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    if (p >= SPM_PORT_DMA_WR0) begin : g_window
      dv_spm_window #(
          .BANKS    (BANKS),
          .SLOTS    (WINDOW_SLOTS),
          .TAGS     (WINDOW_TAGS),
          .AGE_LIMIT(AGE_LIMIT)
      ) u_window (
          .clk                (clk),
          .rst_n              (rst_n),
          .port_spm_valid     (port_spm_valid[p]),
          .spm_port_ready     (spm_port_ready[p]),
          .port_spm_req       (port_spm_req[p]),
          .window_bank_req    (window_bank_req[p]),
          .window_bank_urgent (window_bank_urgent[p]),
          .window_bank_partial(window_bank_partial[p]),
          .bank_window_grant  (bank_window_grant[p]),
          .window_bank_entry  (window_bank_entry[p]),
          .window_ret_read    (ret_grant[p]),
          .window_ret_bank    (ret_bank[p]),
          .window_port_wdone  (window_port_wdone[p])
      );

      assign port_bank_valid[p]   = 1'b0;
      assign port_bank_index[p]   = '0;
      assign port_bank_addr[p]    = '0;
      assign port_bank_urgent[p]  = 1'b0;
      assign port_bank_write[p]   = 1'b0;
      assign port_bank_partial[p] = 1'b0;
      assign port_bank_entry[p]   = '0;
    end else begin : g_queue
      dv_spm_port #(
          .BANKS       (BANKS),
          .AGING       (p >= SPM_PORT_RELOAD),
          .AGE_LIMIT   ((p >= SPM_PORT_DMA_RD0) ? DMA_READ_AGE_LIMIT : AGE_LIMIT),
          .AGE_IN_QUEUE(p >= SPM_PORT_DMA_RD0)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .port_spm_valid   (port_spm_valid[p]),
          .spm_port_ready   (spm_port_ready[p]),
          .port_spm_req     (port_spm_req[p]),
          .port_bank_valid  (port_bank_valid[p]),
          .port_bank_index  (port_bank_index[p]),
          .port_bank_addr   (port_bank_addr[p]),
          .port_bank_urgent (port_bank_urgent[p]),
          .port_bank_write  (port_bank_write[p]),
          .port_bank_partial(port_bank_partial[p]),
          .bank_port_grant  (queue_port_take[p]),
          .port_bank_entry  (port_bank_entry[p])
      );

      assign ret_grant[p] = queue_port_take[p];
      assign ret_bank[p] = port_bank_index[p];
      assign window_bank_req[p] = '0;
      assign window_bank_urgent[p] = '0;
      assign window_bank_partial[p] = '0;
      assign window_port_wdone[p] = '0;
      for (genvar b = 0; b < BANKS; b++) begin : g_entry
        assign window_bank_entry[p][b] = '0;
      end
    end
  end

  // Route each head, or each competing window slot, to its bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (p >= SPM_PORT_DMA_WR0) begin
          xbar_port_req[b][p] = window_bank_req[p][b];
          xbar_port_urgent[b][p] = window_bank_urgent[p][b];
          xbar_port_partial[b][p] = window_bank_partial[p][b];
          xbar_port_entry[b][p] = window_bank_entry[p][b];
        end else begin
          xbar_port_req[b][p] = port_bank_valid[p] && (port_bank_index[p] == BANK_W'(b));
          xbar_port_urgent[b][p] = port_bank_urgent[p];
          xbar_port_partial[b][p] = port_bank_partial[p];
          xbar_port_entry[b][p] = port_bank_entry[p];
        end
      end
    end
  end

  // Give each window its grants bank by bank
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      for (int b = 0; b < BANKS; b++) begin
        bank_window_grant[p][b] = bank_port_grant[b][p];
      end
    end
  end

  // Collect the grants of every bank
  always_comb begin
    xbar_port_grant = '0;
    for (int b = 0; b < BANKS; b++) begin
      xbar_port_grant = xbar_port_grant | bank_port_grant[b];
    end
  end

  // Compare the read heads of the second A ports word by word. The
  // compare runs from the queue flops beside the arbitration, so a join
  // adds only an AND-OR after the grant.
  always_comb begin
    for (int j = 0; j < JOIN_PORTS; j++) begin
      join_head_read[j] = port_bank_valid[JOIN_FIRST+j] && !port_bank_write[JOIN_FIRST+j];
    end
    for (int i = 0; i < JOIN_PORTS; i++) begin
      for (int j = 0; j < JOIN_PORTS; j++) begin
        join_same_word[i][j] = (i != j) && join_head_read[i] && join_head_read[j]
            && (port_bank_addr[JOIN_FIRST+i] == port_bank_addr[JOIN_FIRST+j]);
      end
    end
  end

  // Collect the operand picks of the second A ports
  always_comb begin
    join_operand_grant = '0;
    for (int b = 0; b < BANKS; b++) begin
      join_operand_grant = join_operand_grant | bank_port_operand_grant[b][JOIN_FIRST+:JOIN_PORTS];
    end
  end

  // Find the heads whose word the bank picked for another second A port
  always_comb begin
    for (int j = 0; j < JOIN_PORTS; j++) begin
      join_word_picked[j] = 1'b0;
      for (int i = 0; i < JOIN_PORTS; i++) begin
        join_word_picked[j] = join_word_picked[j]
            || (join_operand_grant[i] && join_same_word[i][j]);
      end
    end
  end

  // Serve a waiting read of the granted word with the grant. A pick is a
  // grant when its bank is open to the operand tier, and every read of one
  // word sits in one bank, so each head looks up its own bank. That bit
  // arrives last and meets the pop in one AND.
  always_comb begin
    for (int j = 0; j < JOIN_PORTS; j++) begin
      join_bank_open[j] = bank_port_operand_open[port_bank_index[JOIN_FIRST+j]];
      join_port_take[j] = join_bank_open[j] && join_word_picked[j];
    end
  end

  // Pop granted and joined heads
  always_comb begin
    queue_port_take = xbar_port_grant[SPM_PORT_DMA_WR0-1:0];
    for (int j = 0; j < JOIN_PORTS; j++) begin
      queue_port_take[JOIN_FIRST+j] = (join_bank_open[j] && join_operand_grant[j])
          || join_port_take[j];
    end
  end

  // Banks
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    dv_spm_bank #(
        .BANKS     (BANKS),
        .BANK_WORDS(BANK_WORDS)
    ) u_bank (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .port_bank_req          (xbar_port_req[b]),
        .port_bank_urgent       (xbar_port_urgent[b]),
        .port_bank_partial      (xbar_port_partial[b]),
        .port_bank_entry        (xbar_port_entry[b]),
        .bank_port_grant        (bank_port_grant[b]),
        .bank_port_operand_grant(bank_port_operand_grant[b]),
        .bank_port_operand_open (bank_port_operand_open[b]),
        .bank_port_rdata        (bank_port_rdata[b])
    );
  end

  // Port responses
  for (genvar p = 0; p < PORTS; p++) begin : g_ret
    dv_spm_ret #(
        .BANKS(BANKS)
    ) u_ret (
        .clk             (clk),
        .rst_n           (rst_n),
        .bank_ret_grant  (ret_grant[p]),
        .port_ret_write  (port_bank_write[p]),
        .port_ret_partial(port_bank_partial[p]),
        .port_ret_bank   (ret_bank[p]),
        .bank_port_rdata (bank_port_rdata),
        .spm_port_rsp    (ret_port_rsp[p])
    );

    // Take a window's commit count from the window
    assign spm_port_rsp[p].rvalid = ret_port_rsp[p].rvalid;
    assign spm_port_rsp[p].rdata  = ret_port_rsp[p].rdata;
    assign spm_port_rsp[p].wdone  = ret_port_rsp[p].wdone | window_port_wdone[p];
  end

endmodule

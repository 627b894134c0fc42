// Scratchpad port response checker

module dv_spm_checker
  import dv_pkg::SPM_PORTS;
  import dv_pkg::SPM_PORT_A_SECOND0;
  import dv_pkg::SPM_PORT_DMA_WR0;
  import dv_pkg::SPM_PORT_RELOAD;
  import dv_pkg::SPM_WADDR_W;
  import dv_pkg::dv_spm_req_t;
  import dv_pkg::dv_spm_rsp_t;
#(
    parameter int unsigned JOIN_PORTS = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic        [       SPM_PORTS-1:0] port_spm_valid,
    input logic        [       SPM_PORTS-1:0] spm_port_ready,
    input dv_spm_req_t                        port_spm_req   [SPM_PORTS],
    input dv_spm_rsp_t                        spm_port_rsp   [SPM_PORTS],
    input logic        [       SPM_PORTS-1:0] port_bank_valid,
    input logic        [       SPM_PORTS-1:0] port_bank_write,
    input logic        [     SPM_WADDR_W-1:0] port_bank_addr [SPM_PORTS],
    input logic        [       SPM_PORTS-1:0] xbar_port_grant,
    input logic        [SPM_PORT_DMA_WR0-1:0] queue_port_take,
    input logic        [      JOIN_PORTS-1:0] join_port_take
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned RETURN_DELAY = 5;
  localparam int unsigned JOIN_W = $clog2(JOIN_PORTS);

  // Operand wait bound of the Arbitration section
  localparam int unsigned SLOT = 3;
  localparam int unsigned OPERAND_BOUND = (SLOT - 1) + SLOT * (2 * (SPM_PORT_RELOAD - 1) + 1);
  localparam int unsigned WAIT_W = $clog2(OPERAND_BOUND + 2);

  for (genvar p = 0; p < SPM_PORTS; p++) begin : g_port
    logic accept;
    logic [COUNT_W-1:0] reads_q;
    logic [COUNT_W-1:0] writes_q;

    assign accept = port_spm_valid[p] && spm_port_ready[p];

    // Count requests in flight
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reads_q  <= '0;
        writes_q <= '0;
      end else begin
        reads_q <= reads_q + COUNT_W'(accept && !port_spm_req[p].write)
            - COUNT_W'(spm_port_rsp[p].rvalid);
        writes_q <= writes_q + COUNT_W'(accept && port_spm_req[p].write)
            - COUNT_W'(spm_port_rsp[p].wdone);
      end
    end

    // Return only reads and count only writes that were accepted
    a_read_returned_once :
    assert property (@(posedge clk) disable iff (!rst_n) spm_port_rsp[p].rvalid |-> reads_q != '0);

    a_write_counted_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        COUNT_W'(spm_port_rsp[p].wdone) <= writes_q);

    a_quiet_in_reset :
    assert property (@(posedge clk)
        !rst_n |-> !spm_port_rsp[p].rvalid && spm_port_rsp[p].wdone == '0);

    a_known_response :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {spm_port_rsp[p].rvalid, spm_port_rsp[p].wdone}
    ));
  end

  // Pop a queue only by a grant, or by a join on a second A port
  for (genvar p = 0; p < SPM_PORT_DMA_WR0; p++) begin : g_take
    if (p >= SPM_PORT_A_SECOND0 && p < SPM_PORT_A_SECOND0 + JOIN_PORTS) begin : g_join
      a_take_is_grant_or_join :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_port_take[p] == (xbar_port_grant[p] || join_port_take[p-SPM_PORT_A_SECOND0]));
    end else begin : g_alone
      a_take_is_grant :
      assert property (@(posedge clk) disable iff (!rst_n)
          queue_port_take[p] == xbar_port_grant[p]);
    end
  end

  // Joined reads of the second A ports
  for (genvar j = 0; j < JOIN_PORTS; j++) begin : g_join
    localparam int unsigned PORT = SPM_PORT_A_SECOND0 + j;
    localparam int unsigned FIRST = SPM_PORT_A_SECOND0;

    logic head_read;
    logic [JOIN_PORTS-1:0] leader;
    logic [JOIN_W-1:0] leader_index;
    logic [RETURN_DELAY-1:0] joined_q;
    logic [JOIN_W-1:0] leader_q[RETURN_DELAY];
    logic [WAIT_W-1:0] wait_q;

    assign head_read = port_bank_valid[PORT] && !port_bank_write[PORT];

    // Find the second ports granted a read of this head's word
    always_comb begin
      leader_index = '0;
      for (int i = 0; i < JOIN_PORTS; i++) begin
        leader[i] = (i != j) && xbar_port_grant[FIRST+i] && port_bank_valid[FIRST+i]
            && !port_bank_write[FIRST+i] && (port_bank_addr[FIRST+i] == port_bank_addr[PORT]);
        if (leader[i]) leader_index = JOIN_W'(i);
      end
    end

    // Join exactly the waiting reads of a granted word
    a_join_only_with_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
        join_port_take[j] |-> head_read && (leader != '0));

    a_join_every_reader :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_read && (leader != '0) |-> join_port_take[j]);

    a_join_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n)
        join_port_take[j] |-> !xbar_port_grant[PORT]);

    // Take every head within the operand bound, by a grant or a join
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q <= '0;
      end else if (port_bank_valid[PORT] && !queue_port_take[PORT]) begin
        wait_q <= wait_q + 1'b1;
      end else begin
        wait_q <= '0;
      end
    end

    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_W'(OPERAND_BOUND));

    // Carry each join to its response
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        joined_q <= '0;
      end else begin
        joined_q <= {joined_q[RETURN_DELAY-2:0], join_port_take[j]};
      end
    end

    always_ff @(posedge clk) begin
      leader_q[0] <= leader_index;
      for (int s = 1; s < RETURN_DELAY; s++) begin
        leader_q[s] <= leader_q[s-1];
      end
    end

    // Return a joined read with the granted read, and with its word
    a_join_returns_with_leader :
    assert property (@(posedge clk) disable iff (!rst_n)
        joined_q[RETURN_DELAY-1] |-> spm_port_rsp[PORT].rvalid
        && spm_port_rsp[FIRST+leader_q[RETURN_DELAY-1]].rvalid
        && (spm_port_rsp[PORT].rdata == spm_port_rsp[FIRST+leader_q[RETURN_DELAY-1]].rdata));
  end

  // Join at least eight second ports to one grant
  c_join_eight :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(join_port_take) >= 8);

endmodule

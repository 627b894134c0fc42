// Array reload checker

module dv_array_reload_checker
  import dv_pkg::SPM_WADDR_W;
#(
    parameter  int unsigned ROWS       = 16,
    parameter  int unsigned DATA_DEPTH = 8,
    localparam int unsigned SLOT_W     = $clog2(DATA_DEPTH)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   flush,
    input logic [           1:0]                  req_take,
    input logic [           1:0]                  req_free,
    input logic [           1:0]                  req_valid,
    input logic [           1:0]                  req_ready,
    input logic [           1:0][SPM_WADDR_W-1:0] req_addr,
    input logic [           1:0]                  rsp_valid,
    input logic [           1:0]                  tag_valid,
    input logic [           1:0][     SLOT_W-1:0] tag_slot,
    input logic [DATA_DEPTH-1:0]                  slot_full,
    input logic [    SLOT_W-1:0]                  pop_slot,
    input logic [           4:0]                  fetch_row,
    input logic                                   fetch_done,
    input logic                                   fetch_load,
    input logic [           4:0]                  fetch_rows,
    input logic                                   data_pop,
    input logic                                   pass_tile,
    input logic                                   pass_load,
    input logic [           4:0]                  pass_rows
);

  logic [5:0] issued_q;
  logic [5:0] applied_q;

  // Count the rows issued and applied for the tile at the head of each step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q  <= '0;
      applied_q <= '0;
    end else if (flush) begin
      issued_q  <= '0;
      applied_q <= '0;
    end else begin
      if (fetch_done) begin
        issued_q <= '0;
      end else if (|req_take) begin
        issued_q <= issued_q + 1'b1;
      end
      if (pass_tile) begin
        applied_q <= '0;
      end else if (data_pop) begin
        applied_q <= applied_q + 1'b1;
      end
    end
  end

  // Send rows to the ports in turn, from the first port after reset, when both can take one
  logic next_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_port_q <= 1'b0;
    end else if (|req_take) begin
      next_port_q <= !req_take[1];
    end
  end

  a_ports_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|req_take) && (&req_free) |-> req_take[next_port_q]);

  // Issue a row to one port only
  a_one_port_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_take));

  // Issue the rows of a tile once each, in row order
  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || flush) (|req_take) |-> 6'(fetch_row) == issued_q);
  a_rows_issued :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      fetch_done |-> (fetch_load ? issued_q + 6'(|req_take) == 6'(fetch_rows) : issued_q == '0 && !(|req_take)));

  // Apply every row of an acc=load tile before the tile is passed on
  a_rows_applied :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      pass_tile |-> (pass_load ? applied_q + 6'(data_pop) == 6'(pass_rows) : applied_q == '0 && !data_pop));

  for (genvar p = 0; p < 2; p++) begin : g_port
    // Hold a read until the scratchpad takes it
    a_req_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[p] && !req_ready[p] |=> req_valid[p] && $stable(
        req_addr[p]
    ));

    // Fill only a reserved slot that is still empty
    a_rsp_tagged :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[p] |-> tag_valid[p]);
    a_rsp_slot_empty :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[p] |-> !slot_full[tag_slot[p]]);

    // Port in use
    c_port_issue :
    cover property (@(posedge clk) disable iff (!rst_n || flush) req_take[p]);

    // Row returned ahead of an older row still in flight
    c_row_ahead :
    cover property (@(posedge clk) disable iff (!rst_n || flush)
        rsp_valid[p] && (tag_slot[p] != pop_slot) && !slot_full[pop_slot] && !rsp_valid[1-p]);
  end

  // Keep the two ports' rows apart
  a_rsp_slots_differ :
  assert property (@(posedge clk) disable iff (!rst_n) &rsp_valid |-> tag_slot[0] != tag_slot[1]);

endmodule

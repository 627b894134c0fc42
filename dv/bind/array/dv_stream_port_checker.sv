// Streamer lane port checker

module dv_stream_port_checker
  import dv_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        port_spm_req_valid,
    input logic        spm_port_req_ready,
    input dv_spm_req_t port_spm_req,
    input logic        tag_in_ready,
    input logic        tag_push,
    input logic        data_fifo_in_ready,
    input logic        data_fifo_push,
    input logic        scale_fifo_in_ready,
    input logic        scale_fifo_push,
    input logic        index_fifo_in_ready,
    input logic        index_fifo_push,
    input logic        tag_out_valid,
    input logic        rsp_rvalid,
    input int unsigned data_resv,
    input int unsigned data_fifo_count
);

  // Hold a read until the scratchpad takes it
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_spm_req_valid && !spm_port_req_ready |=> port_spm_req_valid && $stable(
      port_spm_req
  ));

  // Only read
  a_req_read_only :
  assert property (@(posedge clk) disable iff (!rst_n) port_spm_req_valid |-> !port_spm_req.write);

  // Reserved room is always there
  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_in_ready);
  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n) data_fifo_push |-> data_fifo_in_ready);
  a_index_room :
  assert property (@(posedge clk) disable iff (!rst_n) index_fifo_push |-> index_fifo_in_ready);
  a_scale_room :
  assert property (@(posedge clk) disable iff (!rst_n) scale_fifo_push |-> scale_fifo_in_ready);

  // Reserve room for every word held, so that equal counts mean no data read in flight
  a_data_resv_covers_fifo :
  assert property (@(posedge clk) disable iff (!rst_n) data_resv >= data_fifo_count);

  // Return data only for reads in flight
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_rvalid |-> tag_out_valid);

endmodule

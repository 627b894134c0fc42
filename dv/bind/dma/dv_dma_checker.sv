// DMA port checker

module dv_dma_checker
  import dv_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               cmd_dma_cmd_valid,
    input logic               dma_cmd_cmd_ready,
    input dv_eng_cmd_t        cmd_dma_cmd,
    input logic               dma_cmd_done_valid,
    input dv_eng_done_t       dma_cmd_done,
    input logic               cmd_dma_abort,
    input logic               dma_cmd_idle,
    input dv_axi_ax_t         dma_mux_ar,
    input logic               dma_mux_ar_valid,
    input logic               mux_dma_ar_ready,
    input dv_axi_r_t          mux_dma_r,
    input logic               mux_dma_r_valid,
    input logic               dma_mux_r_ready,
    input dv_axi_ax_t         dma_mux_aw,
    input logic               dma_mux_aw_valid,
    input logic               mux_dma_aw_ready,
    input dv_axi_w_t          dma_mux_w,
    input logic               dma_mux_w_valid,
    input logic               mux_dma_w_ready,
    input dv_axi_b_t          mux_dma_b,
    input logic               mux_dma_b_valid,
    input logic               dma_mux_b_ready,
    input dv_spm_req_t  [1:0] dma_spm_wr_req,
    input logic         [1:0] dma_spm_wr_req_valid,
    input logic         [1:0] spm_dma_wr_req_ready,
    input dv_spm_req_t  [1:0] dma_spm_rd_req,
    input logic         [1:0] dma_spm_rd_req_valid,
    input logic         [1:0] spm_dma_rd_req_ready
);

  localparam int unsigned INDEX_DEPTH = 16;

  logic                    ar_fire;
  logic                    r_last_fire;
  logic                    aw_fire;
  logic                    b_fire;
  logic [             6:0] reads_q;
  logic [             5:0] writes_q;
  logic [             4:0] held_q;
  logic [DESC_INDEX_W-1:0] index_q     [INDEX_DEPTH];
  logic [             3:0] index_rd_q;
  logic [             3:0] index_wr_q;

  assign ar_fire = dma_mux_ar_valid && mux_dma_ar_ready;
  assign r_last_fire = mux_dma_r_valid && dma_mux_r_ready && mux_dma_r.last;
  assign aw_fire = dma_mux_aw_valid && mux_dma_aw_ready;
  assign b_fire = mux_dma_b_valid && dma_mux_b_ready;

  // Count bursts in flight and descriptors held
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_q <= '0;
      writes_q <= '0;
      held_q <= '0;
      index_rd_q <= '0;
      index_wr_q <= '0;
    end else begin
      reads_q  <= reads_q + 7'(ar_fire) - 7'(r_last_fire);
      writes_q <= writes_q + 6'(aw_fire) - 6'(b_fire);
      if (cmd_dma_abort && dma_cmd_idle) begin
        held_q <= '0;
        index_rd_q <= index_wr_q;
      end else begin
        held_q <= held_q + 5'(cmd_dma_cmd_valid && dma_cmd_cmd_ready) - 5'(dma_cmd_done_valid);
        index_rd_q <= index_rd_q + 4'(dma_cmd_done_valid);
      end
      index_wr_q <= index_wr_q + 4'(cmd_dma_cmd_valid && dma_cmd_cmd_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_dma_cmd_valid && dma_cmd_cmd_ready) begin
      index_q[index_wr_q] <= cmd_dma_cmd.index;
    end
  end

  // Track the IDs in flight, from AR to the last R beat and from AW to B
  logic [DMA_RD_IDS-1:0] read_ids_q;
  logic [DMA_WR_IDS-1:0] write_ids_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_ids_q  <= '0;
      write_ids_q <= '0;
    end else begin
      for (int i = 0; i < DMA_RD_IDS; i++) begin
        if (ar_fire && dma_mux_ar.id == AXI_ID_W'(i)) begin
          read_ids_q[i] <= 1'b1;
        end else if (r_last_fire && mux_dma_r.id == AXI_ID_W'(i)) begin
          read_ids_q[i] <= 1'b0;
        end
      end
      for (int i = 0; i < DMA_WR_IDS; i++) begin
        if (aw_fire && dma_mux_aw.id == AXI_ID_W'(i)) begin
          write_ids_q[i] <= 1'b1;
        end else if (b_fire && mux_dma_b.id == AXI_ID_W'(i)) begin
          write_ids_q[i] <= 1'b0;
        end
      end
    end
  end

  // Reuse no read or write ID while a burst on it is outstanding
  a_read_id_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !read_ids_q[dma_mux_ar.id[$clog2(
      DMA_RD_IDS
  )-1:0]]);
  a_write_id_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_fire |-> !write_ids_q[dma_mux_aw.id[$clog2(
      DMA_WR_IDS
  )-1:0]]);

  // Hold AXI requests until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_mux_ar_valid && !mux_dma_ar_ready |=> dma_mux_ar_valid && $stable(
      dma_mux_ar
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_mux_aw_valid && !mux_dma_aw_ready |=> dma_mux_aw_valid && $stable(
      dma_mux_aw
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_mux_w_valid && !mux_dma_w_ready |=> dma_mux_w_valid && $stable(
      dma_mux_w
  ));

  // Form legal bursts: INCR, 64-byte beats, 32 beats at most, inside one 4 KiB page
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_mux_ar_valid |-> (dma_mux_ar.size == 3'd6) && (dma_mux_ar.burst == 2'b01) &&
      (dma_mux_ar.len < 8'd32) && (7'(dma_mux_ar.addr[11:6]) + 7'(dma_mux_ar.len) < 7'd64) &&
      (dma_mux_ar.id < AXI_ID_W'(DMA_RD_IDS)));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_mux_aw_valid |-> (dma_mux_aw.size == 3'd6) && (dma_mux_aw.burst == 2'b01) &&
      (dma_mux_aw.len < 8'd32) && (7'(dma_mux_aw.addr[11:6]) + 7'(dma_mux_aw.len) < 7'd64) &&
      (dma_mux_aw.id < AXI_ID_W'(DMA_WR_IDS)));

  // Keep at most 32 reads and 16 writes in flight
  a_reads_bound :
  assert property (@(posedge clk) disable iff (!rst_n) reads_q <= 7'd32);
  a_writes_bound :
  assert property (@(posedge clk) disable iff (!rst_n) writes_q <= 6'd16);

  // Hold scratchpad requests until taken
  for (genvar p = 0; p < 2; p++) begin : g_port
    a_wr_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_spm_wr_req_valid[p] && !spm_dma_wr_req_ready[p] |=>
        dma_spm_wr_req_valid[p] && $stable(
        dma_spm_wr_req[p]
    ));
    a_rd_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_spm_rd_req_valid[p] && !spm_dma_rd_req_ready[p] |=>
        dma_spm_rd_req_valid[p] && $stable(
        dma_spm_rd_req[p]
    ));
    a_wr_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_spm_wr_req_valid[p] |-> dma_spm_wr_req[p].write && (dma_spm_wr_req[p].mask != '0));
    a_rd_kind :
    assert property (@(posedge clk) disable iff (!rst_n)
        dma_spm_rd_req_valid[p] |-> !dma_spm_rd_req[p].write);
  end

  // Give one done per descriptor, in issue order, never under abort
  a_done_held :
  assert property (@(posedge clk) disable iff (!rst_n) dma_cmd_done_valid |-> (held_q != '0));
  a_done_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_done_valid |-> (dma_cmd_done.index == index_q[index_rd_q]));
  a_done_not_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dma_abort |-> !dma_cmd_done_valid);
  a_error_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_done_valid && dma_cmd_done.error |->
      (dma_cmd_done.code inside {ERR_DMA_RD_SLVERR, ERR_DMA_RD_DECERR, ERR_DMA_WR_SLVERR,
                                 ERR_DMA_WR_DECERR}));
  a_no_take_under_abort :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_dma_abort |-> !dma_cmd_cmd_ready);

  // Report nothing after an error done until the abort
  logic error_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_done_q <= 1'b0;
    end else if (cmd_dma_abort) begin
      error_done_q <= 1'b0;
    end else if (dma_cmd_done_valid && dma_cmd_done.error) begin
      error_done_q <= 1'b1;
    end
  end

  a_no_done_after_error :
  assert property (@(posedge clk) disable iff (!rst_n) error_done_q |-> !dma_cmd_done_valid);

  // Report idle only with nothing held or in flight
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      dma_cmd_idle |-> (reads_q == '0) && (writes_q == '0) && !dma_mux_ar_valid &&
      !dma_mux_aw_valid && !dma_mux_w_valid && (dma_spm_wr_req_valid == '0) &&
      (dma_spm_rd_req_valid == '0));

  // Drive known controls
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        dma_cmd_cmd_ready,
        dma_cmd_done_valid,
        dma_cmd_idle,
        dma_mux_ar_valid,
        dma_mux_aw_valid,
        dma_mux_w_valid,
        dma_mux_r_ready,
        dma_mux_b_ready,
        dma_spm_wr_req_valid,
        dma_spm_rd_req_valid
      }
  ));

  // See errors, abort and merged rows in simulation
  c_error_done :
  cover property (@(posedge clk) disable iff (!rst_n) dma_cmd_done_valid && dma_cmd_done.error);
  c_abort_busy :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_dma_abort && (reads_q != '0));
  c_reads_full :
  cover property (@(posedge clk) disable iff (!rst_n) reads_q == 7'd32);
  c_writes_full :
  cover property (@(posedge clk) disable iff (!rst_n) writes_q == 6'd16);

endmodule

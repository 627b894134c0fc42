// Array drain network

module dv_array_drain
  import dv_pkg::SPM_ADDR_W, dv_pkg::SPM_WORD_W, dv_pkg::AXI_ADDR_W;
  import dv_array_pkg::*;
#(
    parameter int unsigned ROWS = dv_pkg::ROWS,
    parameter int unsigned COLS = dv_pkg::COLS,
    parameter int unsigned TILE_DEPTH = 4,
    parameter int unsigned ROW_DEPTH = 8,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH + 1)
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           flush,
    input  logic                                           reload_drain_tile_valid,
    output logic                                           drain_reload_tile_ready,
    input  dv_out_tile_t                                   reload_drain_tile,
    input  logic         [       ROWS-1:0]                 array_drain_done,
    output logic         [       ROWS-1:0]                 drain_grid_read,
    input  logic         [       ROWS-1:0][COLS-1:0][31:0] array_drain_phase0,
    input  logic         [       ROWS-1:0][COLS-1:0][31:0] array_drain_phase1,
    output logic                                           drain_tile_drained,
    output logic         [      ROW_W-1:0]                 drain_row,
    output logic                                           drain_writer_row_valid,
    // Rows are sent only against counted room, and the checker asserts it
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                           writer_drain_row_ready,
    /* verilator lint_on UNUSEDSIGNAL */
    output dv_out_row_t                                    drain_writer_row,
    input  logic         [ROW_COUNT_W-1:0]                 writer_drain_row_count,
    output logic                                           drain_idle
);

  localparam int unsigned SUM_DEPTH = 4;
  localparam int unsigned FLIGHT_W = 3;

  logic                                tile_valid;
  // Reload is done before the drain sees the tile
  /* verilator lint_off UNUSEDSIGNAL */
  dv_out_tile_t                        tile_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                tile_pop;

  logic         [      ROWS-1:0][ 1:0] pending_q;
  logic         [     ROW_W-1:0]       row_q;
  logic         [SPM_ADDR_W-1:0]       row_addr_q;
  logic         [AXI_ADDR_W-1:0]       row_mem_addr_q;
  logic         [AXI_ADDR_W-1:0]       row_mem_addr;
  logic         [  FLIGHT_W-1:0]       flight_q;
  logic                                credit;
  logic                                row_read;
  logic                                row_last;
  logic         [SPM_ADDR_W-1:0]       row_addr;

  logic                                read_valid_q;
  logic         [      COLS-1:0][31:0] read_phase0_q;
  logic         [      COLS-1:0][31:0] read_phase1_q;
  dv_out_row_t                         read_row_q;
  // Every column adds in step, so column 0 speaks for the row
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [      COLS-1:0]       sum_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [      COLS-1:0][31:0] sum_data;
  // The adders hold fewer rows than the FIFO
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                sum_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                sum_row_valid;
  dv_out_row_t                         sum_row;

  // Check that a row is read again only after its registered strobe
  if (ROWS < 2) begin : g_bad_rows
    $error("dv_array_drain: ROWS must be at least 2");
  end

  // Tiles in drain order
  dv_fifo #(
      .WIDTH($bits(dv_out_tile_t)),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (reload_drain_tile_valid),
      .in_ready (drain_reload_tile_ready),
      .in_data  (reload_drain_tile),
      .out_valid(tile_valid),
      .out_ready(tile_pop || flush),
      .out_data (tile_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Rows of up to two finished tiles wait in their PEs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        if (array_drain_done[r] && !(row_read && (row_q == ROW_W'(r)))) begin
          pending_q[r] <= pending_q[r] + 1'b1;
        end else if (!array_drain_done[r] && row_read && (row_q == ROW_W'(r))) begin
          pending_q[r] <= pending_q[r] - 1'b1;
        end
      end
    end
  end

  // Read the rows in order while the writer has room
  assign credit = (32'(writer_drain_row_count) + 32'(flight_q)) < ROW_DEPTH;
  assign row_read = (pending_q[row_q] != '0) && (flush || (tile_valid && credit));
  assign row_last = (row_q == ROW_W'(ROWS - 1));
  assign tile_pop = row_read && row_last && !flush;
  assign drain_tile_drained = row_read && row_last;
  assign drain_row = row_q;
  assign row_addr = (row_q == '0) ? tile_head.out_base : row_addr_q;
  assign row_mem_addr = (row_q == '0) ? tile_head.mem_base : row_mem_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q <= '0;
    end else if (row_read) begin
      row_q <= row_last ? '0 : row_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (row_read) begin
      row_addr_q     <= row_addr + tile_head.out_pitch;
      row_mem_addr_q <= row_mem_addr + AXI_ADDR_W'(tile_head.out_pitch);
    end
  end

  // Tell each PE row that its shown tile was read. The strobe is registered,
  // so the row switches to a waiting tile one cycle after the read, and the
  // next read of that row comes ROWS cycles after the first.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_grid_read <= '0;
    end else begin
      for (int r = 0; r < ROWS; r++) begin
        drain_grid_read[r] <= row_read && (row_q == ROW_W'(r));
      end
    end
  end

  // Capture the row's phases
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= row_read && !flush;
    end
  end

  // Mark a descriptor's last stored row, not the last PE row of its last
  // tile. The writer holds that row for room in the retire queue.
  always_ff @(posedge clk) begin
    if (row_read) begin
      read_phase0_q        <= array_drain_phase0[row_q];
      read_phase1_q        <= array_drain_phase1[row_q];
      read_row_q.index     <= tile_head.index;
      read_row_q.desc_last <= tile_head.desc_last && (5'(row_q) == tile_head.rows - 5'd1);
      read_row_q.write     <= (5'(row_q) < tile_head.rows);
      read_row_q.addr      <= row_addr;
      read_row_q.mem       <= tile_head.mem;
      read_row_q.mem_addr  <= row_mem_addr;
      read_row_q.cols      <= tile_head.cols;
      read_row_q.data      <= '0;
    end
  end

  // Add the two phases of every column
  for (genvar c = 0; c < COLS; c++) begin : g_fadd
    dv_pe_fadd u_fadd (
        .clk             (clk),
        .rst_n           (rst_n),
        .drain_fadd_valid(read_valid_q),
        .drain_fadd_a    (read_phase0_q[c]),
        .drain_fadd_b    (read_phase1_q[c]),
        .fadd_drain_valid(sum_valid[c]),
        .fadd_drain_sum  (sum_data[c])
    );
  end

  // Carry the row fields alongside the adders
  dv_fifo #(
      .WIDTH($bits(dv_out_row_t)),
      .DEPTH(SUM_DEPTH)
  ) u_sum_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_valid_q),
      .in_ready (sum_in_ready),
      .in_data  (read_row_q),
      .out_valid(sum_row_valid),
      .out_ready(sum_valid[0]),
      .out_data (sum_row),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Rows in the adders count against the writer's room
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
    end else if (flush) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(row_read) - FLIGHT_W'(drain_writer_row_valid);
    end
  end

  always_comb begin
    drain_writer_row      = sum_row;
    drain_writer_row.data = SPM_WORD_W'(sum_data);
  end
  assign drain_writer_row_valid = sum_valid[0] && !flush;

  assign drain_idle = (pending_q == '0) && !read_valid_q && !sum_row_valid && !tile_valid;

endmodule

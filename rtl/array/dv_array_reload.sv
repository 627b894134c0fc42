// Array partial-sum reload

module dv_array_reload
  import dv_pkg::SPM_ADDR_W, dv_pkg::SPM_WADDR_W, dv_pkg::SPM_WORD_W, dv_pkg::dv_spm_req_t,
      dv_pkg::dv_spm_rsp_t;
  import dv_array_pkg::*;
#(
    parameter int unsigned ROWS = dv_pkg::ROWS,
    parameter int unsigned COLS = dv_pkg::COLS,
    parameter int unsigned TILE_DEPTH = 4,
    parameter int unsigned DATA_DEPTH = 8,
    parameter int unsigned START_DELAY = 2,
    localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1),
    localparam int unsigned PORTS = 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  walk_reload_tile_valid,
    output logic                                  reload_walk_tile_ready,
    input  dv_out_tile_t                          walk_reload_tile,
    output logic         [       PORTS-1:0]       reload_spm_req_valid,
    input  logic         [       PORTS-1:0]       spm_reload_req_ready,
    output dv_spm_req_t  [       PORTS-1:0]       reload_spm_req,
    // A read port gets no write commits
    /* verilator lint_off UNUSEDSIGNAL */
    input  dv_spm_rsp_t  [       PORTS-1:0]       spm_reload_rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  issue_reload_tile_start,
    input  logic                                  drain_reload_tile_drained,
    input  logic         [$clog2(ROWS)-1:0]       drain_reload_row,
    output logic         [        ROWS-1:0]       reload_array_valid,
    output logic         [        COLS-1:0][31:0] reload_array_data,
    output logic                                  reload_issue_grant,
    output logic                                  reload_drain_tile_valid,
    input  logic                                  drain_reload_tile_ready,
    output dv_out_tile_t                          reload_drain_tile,
    output logic                                  reload_idle
);

  localparam int unsigned COUNT_W = 3;
  localparam int unsigned ROW_W = 5;
  localparam int unsigned SLOT_W = $clog2(DATA_DEPTH);

  // Check that the slot numbers wrap with the slots
  if ((DATA_DEPTH & (DATA_DEPTH - 1)) != 0 || (DATA_DEPTH < 2)) begin : g_bad_depth
    $error("dv_array_reload: DATA_DEPTH must be a power of 2 from 2");
  end

  // Tiles waiting for their reads and their reload
  logic                                                 fetch_tile_valid;
  // The fetch needs only the row fields
  /* verilator lint_off UNUSEDSIGNAL */
  dv_out_tile_t                                         fetch_tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                                 tile_mem_ready;
  dv_out_tile_t                                         tile_mem_q         [TILE_DEPTH];
  logic         [$clog2(TILE_DEPTH):0]                  tile_wr_ptr_q;
  logic         [$clog2(TILE_DEPTH):0]                  tile_fetch_ptr_q;
  logic         [$clog2(TILE_DEPTH):0]                  tile_apply_ptr_q;
  logic                                                 apply_tile_valid;
  dv_out_tile_t                                         apply_tile;

  logic         [           ROW_W-1:0]                  fetch_row_q;
  logic         [      SPM_ADDR_W-1:0]                  fetch_addr_q;
  logic                                                 fetch_need;
  logic                                                 fetch_last;
  logic                                                 fetch_done;
  logic         [      SPM_ADDR_W-1:0]                  fetch_addr;

  logic         [           PORTS-1:0]                  req_valid_q;
  logic         [           PORTS-1:0][SPM_WADDR_W-1:0] req_addr_q;
  logic         [           PORTS-1:0]                  req_load;
  logic         [           PORTS-1:0]                  req_take;
  logic                                                 req_issue;
  logic                                                 req_port;
  logic                                                 next_port_q;
  logic         [    DATA_COUNT_W-1:0]                  data_resv_q;
  logic         [          SLOT_W-1:0]                  issue_slot_q;
  logic         [          SLOT_W-1:0]                  pop_slot_q;
  // Room is reserved before the read
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           PORTS-1:0]                  tag_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  // Watched by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [           PORTS-1:0]                  tag_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [           PORTS-1:0][     SLOT_W-1:0] tag_slot;
  logic         [      DATA_DEPTH-1:0]                  slot_full_q;
  logic         [      SPM_WORD_W-1:0]                  slot_data_q        [DATA_DEPTH];
  logic                                                 data_valid;
  logic         [      SPM_WORD_W-1:0]                  data_word;
  logic                                                 data_pop;

  logic         [           ROW_W-1:0]                  apply_row_q;
  logic                                                 apply_busy_q;
  logic         [         COUNT_W-1:0]                  tile_index_q;
  logic         [         COUNT_W-1:0]                  started_q;
  logic         [         COUNT_W-1:0]                  drained_q;
  logic         [     START_DELAY-1:0]                  start_delay_q;
  logic                                                 buffer_free;
  logic                                                 row_free;
  logic                                                 apply_begin;
  logic                                                 apply_row_has_data;
  logic                                                 apply_row_fire;
  logic                                                 apply_last_row;
  logic                                                 pass_tile;
  logic         [      SPM_WORD_W-1:0]                  row_word;

  // Queue tiles from the walk
  assign tile_mem_ready = ((tile_wr_ptr_q - tile_apply_ptr_q) != ($clog2(
      TILE_DEPTH
  ) + 1)'(TILE_DEPTH));
  assign reload_walk_tile_ready = !flush && tile_mem_ready;

  always_ff @(posedge clk) begin
    if (walk_reload_tile_valid && reload_walk_tile_ready) begin
      tile_mem_q[tile_wr_ptr_q[$clog2(TILE_DEPTH)-1:0]] <= walk_reload_tile;
    end
  end

  assign fetch_tile_valid = (tile_fetch_ptr_q != tile_wr_ptr_q);
  assign fetch_tile = tile_mem_q[tile_fetch_ptr_q[$clog2(TILE_DEPTH)-1:0]];
  assign apply_tile_valid = (tile_apply_ptr_q != tile_wr_ptr_q);
  assign apply_tile = tile_mem_q[tile_apply_ptr_q[$clog2(TILE_DEPTH)-1:0]];

  // Read the partial sums of every row in C
  assign fetch_need = !flush && fetch_tile_valid && fetch_tile.acc_load && (fetch_row_q < fetch_tile.rows);
  assign fetch_addr = (fetch_row_q == '0) ? fetch_tile.out_base : fetch_addr_q;
  assign req_load = ~req_valid_q | spm_reload_req_ready;
  assign req_issue = (|req_load) && fetch_need && (data_resv_q != DATA_COUNT_W'(DATA_DEPTH));
  assign fetch_last = (fetch_row_q == fetch_tile.rows - 1'b1);
  assign fetch_done = !flush && fetch_tile_valid && (!fetch_tile.acc_load || (req_issue && fetch_last));

  // Send rows to the two ports in turn, or to the one whose register is
  // free, so a read held by its bank does not hold back the rows behind it
  assign req_port = (req_load[next_port_q] || !req_load[!next_port_q]) ? next_port_q : !next_port_q;
  assign req_take[0] = req_issue && (req_port == 1'b0);
  assign req_take[1] = req_issue && (req_port == 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_port_q <= 1'b0;
    end else if (req_issue) begin
      next_port_q <= !req_port;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_wr_ptr_q    <= '0;
      tile_fetch_ptr_q <= '0;
      tile_apply_ptr_q <= '0;
      fetch_row_q      <= '0;
    end else if (flush) begin
      tile_wr_ptr_q    <= '0;
      tile_fetch_ptr_q <= '0;
      tile_apply_ptr_q <= '0;
      fetch_row_q      <= '0;
    end else begin
      if (walk_reload_tile_valid && reload_walk_tile_ready) begin
        tile_wr_ptr_q <= tile_wr_ptr_q + 1'b1;
      end
      if (fetch_done) begin
        tile_fetch_ptr_q <= tile_fetch_ptr_q + 1'b1;
        fetch_row_q      <= '0;
      end else if (req_issue) begin
        fetch_row_q <= fetch_row_q + 1'b1;
      end
      if (pass_tile) begin
        tile_apply_ptr_q <= tile_apply_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (req_issue) begin
      fetch_addr_q <= fetch_addr + fetch_tile.out_pitch;
    end
  end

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
        req_addr_q[p] <= fetch_addr[SPM_ADDR_W-1:5];
      end
    end

    always_comb begin
      reload_spm_req[p]       = '0;
      reload_spm_req[p].addr  = req_addr_q[p];
      reload_spm_req[p].write = 1'b0;
    end

    // Slots of the port's reads, in the order the port returns them
    dv_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(DATA_DEPTH)
    ) u_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (req_take[p]),
        .in_ready (tag_in_ready[p]),
        .in_data  (issue_slot_q),
        .out_valid(tag_valid[p]),
        .out_ready(spm_reload_rsp[p].rvalid),
        .out_data (tag_slot[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  assign reload_spm_req_valid = req_valid_q;

  // Reserve a slot for every read in flight, numbered in row order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_resv_q  <= '0;
      issue_slot_q <= '0;
      pop_slot_q   <= '0;
    end else begin
      if (req_issue != data_pop) begin
        data_resv_q <= req_issue ? data_resv_q + 1'b1 : data_resv_q - 1'b1;
      end
      if (req_issue) begin
        issue_slot_q <= issue_slot_q + 1'b1;
      end
      if (data_pop) begin
        pop_slot_q <= pop_slot_q + 1'b1;
      end
    end
  end

  // Put each returned row in its slot, whichever port brought it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= '0;
    end else begin
      for (int slot = 0; slot < DATA_DEPTH; slot++) begin
        if ((spm_reload_rsp[0].rvalid && (tag_slot[0] == SLOT_W'(slot))) ||
            (spm_reload_rsp[1].rvalid && (tag_slot[1] == SLOT_W'(slot)))) begin
          slot_full_q[slot] <= 1'b1;
        end else if (data_pop && (pop_slot_q == SLOT_W'(slot))) begin
          slot_full_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < DATA_DEPTH; slot++) begin
      if (spm_reload_rsp[0].rvalid && (tag_slot[0] == SLOT_W'(slot))) begin
        slot_data_q[slot] <= spm_reload_rsp[0].rdata;
      end else if (spm_reload_rsp[1].rvalid && (tag_slot[1] == SLOT_W'(slot))) begin
        slot_data_q[slot] <= spm_reload_rsp[1].rdata;
      end
    end
  end

  // Apply rows in order from the oldest slot
  assign data_valid = slot_full_q[pop_slot_q];
  assign data_word  = slot_data_q[pop_slot_q];

  // Track the tiles that hold accumulator buffers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_delay_q <= '0;
      started_q     <= '0;
      drained_q     <= '0;
      tile_index_q  <= '0;
    end else begin
      start_delay_q <= {start_delay_q[START_DELAY-2:0], issue_reload_tile_start};
      if (flush) begin
        started_q    <= '0;
        drained_q    <= '0;
        tile_index_q <= '0;
      end else begin
        if (start_delay_q[START_DELAY-1]) begin
          started_q <= started_q + 1'b1;
        end
        if (drain_reload_tile_drained) begin
          drained_q <= drained_q + 1'b1;
        end
        if (pass_tile) begin
          tile_index_q <= tile_index_q + 1'b1;
        end
      end
    end
  end

  // The buffer for this tile frees once the tile before it has reached
  // every row, and each of its rows once the drain has read that row of the
  // tile two back
  assign buffer_free = (started_q == tile_index_q) && ((tile_index_q - drained_q) <= COUNT_W'(2));
  assign row_free = ((tile_index_q - drained_q) <= COUNT_W'(1)) || (ROW_W'(drain_reload_row) > apply_row_q);

  // Write one row of partial sums per cycle into the free buffer
  assign apply_begin = !flush && apply_tile_valid && apply_tile.acc_load && !apply_busy_q && buffer_free;
  assign apply_row_has_data = (apply_row_q < apply_tile.rows);
  assign apply_last_row = (apply_row_q == ROW_W'(ROWS - 1));
  assign apply_row_fire = apply_busy_q && !flush && row_free && (!apply_row_has_data || data_valid) &&
      (!apply_last_row || drain_reload_tile_ready);
  assign data_pop = flush ? data_valid : (apply_row_fire && apply_row_has_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_busy_q <= 1'b0;
      apply_row_q  <= '0;
    end else if (flush) begin
      apply_busy_q <= 1'b0;
      apply_row_q  <= '0;
    end else if (apply_begin) begin
      apply_busy_q <= 1'b1;
      apply_row_q  <= '0;
    end else if (apply_row_fire) begin
      apply_row_q <= apply_row_q + 1'b1;
      if (apply_last_row) begin
        apply_busy_q <= 1'b0;
      end
    end
  end

  assign row_word = data_word >> {apply_tile.out_base[4:0], 3'b000};
  always_comb begin
    reload_array_valid = '0;
    reload_array_data  = '0;
    for (int r = 0; r < ROWS; r++) begin
      reload_array_valid[r] = apply_row_fire && (apply_row_q == ROW_W'(r));
    end
    for (int c = 0; c < COLS; c++) begin
      if (apply_row_has_data && (4'(c) < apply_tile.cols)) begin
        reload_array_data[c] = row_word[32*c+:32];
      end
    end
  end

  // Grant the tile once its buffer is ready
  assign pass_tile = !flush && apply_tile_valid && drain_reload_tile_ready &&
      (apply_tile.acc_load ? (apply_row_fire && apply_last_row) : !apply_busy_q);
  assign reload_issue_grant = pass_tile;
  assign reload_drain_tile_valid = pass_tile;
  assign reload_drain_tile = apply_tile;

  assign reload_idle = (req_valid_q == '0) && (data_resv_q == '0) && !apply_busy_q &&
      (tile_wr_ptr_q == tile_apply_ptr_q);

endmodule

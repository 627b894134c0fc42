// Streamer block issue

module dv_stream_issue
  import dv_pkg::dv_step_ctl_t, dv_pkg::dv_lane_step_t, dv_pkg::dv_a_ext_t, dv_pkg::dv_fmt_e, dv_pkg::FMT_MXINT8,
      dv_pkg::FMT_E5M2, dv_pkg::FMT_E4M3;
  import dv_array_pkg::*;
#(
    parameter int unsigned ROWS = dv_pkg::ROWS,
    parameter int unsigned COLS = dv_pkg::COLS,
    parameter int unsigned TILE_DEPTH = 4
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   flush,
    input  logic                                   walk_issue_tile_valid,
    output logic                                   issue_walk_tile_ready,
    input  dv_issue_tile_t                         walk_issue_tile,
    input  logic           [ROWS-1:0]              a_issue_block_valid,
    output logic                                   issue_a_block_ready,
    input  logic           [ROWS-1:0][BLOCK_W-1:0] a_issue_block_data,
    input  logic           [ROWS-1:0][        7:0] a_issue_block_scale,
    input  logic           [COLS-1:0]              b_issue_block_valid,
    output logic                                   issue_b_block_ready,
    input  logic           [COLS-1:0][BLOCK_W-1:0] b_issue_block_data,
    input  logic           [COLS-1:0][        7:0] b_issue_block_scale,
    input  logic           [COLS-1:0][       31:0] b_issue_block_index,
    input  logic           [ROWS-1:0]              a_issue_fill,
    input  logic           [COLS-1:0]              b_issue_fill,
    input  logic                                   reload_issue_grant,
    input  logic                                   drain_issue_tile_drained,
    output logic                                   issue_tile_start,
    output dv_step_ctl_t                           issue_array_ctl,
    output dv_step_ctl_t   [COLS-1:0]              issue_array_pe_ctl,
    output dv_lane_step_t  [ROWS-1:0]              issue_array_a,
    output dv_lane_step_t  [COLS-1:0]              issue_array_b,
    output dv_a_ext_t      [ROWS-1:0]              issue_array_a_ext,
    output logic           [COLS-1:0][       31:0] issue_array_b_index,
    output logic                                   issue_idle
);

  localparam int unsigned STEP_W = 128;

  // Tile fields of the step markers
  typedef struct packed {
    dv_fmt_e fmt_a;
    dv_fmt_e fmt_b;
    logic    depthwise;
    logic    acc_load;
    logic    sparse;
  } dv_issue_mode_t;

  logic                                       tile_valid;
  dv_issue_tile_t                             tile_head;
  logic                                       tile_pop;

  logic                                       busy_q;
  logic                                       slot_free_q;
  logic                                       in_tile_q;
  dv_issue_tile_t                             cur_tile_q;
  // Keep the copies apart, because synthesis joins registers that are equal
  // from reset
  (* keep *)
  dv_issue_mode_t [    COLS-1:0]              pe_mode_q;
  (* keep *)
  logic           [    COLS-1:0]              pe_busy_q;
  (* keep *)
  logic           [    COLS-1:0]              pe_sparse_q;
  logic           [BLOCKS_W-1:0]              blocks_left_q;
  logic           [         3:0]              step_q;
  logic                                       first_block_q;
  logic                                       last_block_q;
  logic           [         2:0]              grant_count_q;
  logic           [         1:0]              held_tiles_q;
  logic                                       fill_wait_q;
  logic                                       fill_done;

  logic           [    ROWS-1:0][BLOCK_W-1:0] a_block_q;
  logic           [    ROWS-1:0][        7:0] a_scale_q;
  logic           [    COLS-1:0][BLOCK_W-1:0] b_block_q;
  logic           [    COLS-1:0][        7:0] b_scale_q;
  logic           [    COLS-1:0][       31:0] b_index_q;

  logic                                       last_step;
  logic                                       lanes_ready;
  logic                                       new_tile;
  logic                                       start_block;
  logic                                       close_block;
  logic                                       next_last_block;
  dv_issue_tile_t                             next_tile;
  logic           [BLOCKS_W-1:0]              next_blocks_left;
  logic           [         3:0]              a_units;
  logic           [         3:0]              b_units;
  logic           [         2:0]              dense_units;
  logic                                       a_pair;
  logic           [  STEP_W-1:0]              a_mask;
  logic           [  STEP_W-1:0]              b_mask;

  // Move the tile's first channel to element 0 of a depthwise step. The
  // channel is a multiple of COLS, so only 32 / COLS shifts exist per width.
  function automatic logic [BLOCK_W-1:0] channel_pick(logic [BLOCK_W-1:0] block, dv_fmt_e fmt, logic [4:0] channel);
    channel_pick = block;
    for (int p = 0; p < 32 / COLS; p++) begin
      if (channel == 5'(p * COLS)) begin
        case (elem_bits(
            fmt
        ))
          5'd6:    channel_pick = block >> (p * COLS * 6);
          5'd4:    channel_pick = block >> (p * COLS * 4);
          5'd16:   channel_pick = block >> (p * COLS * 16);
          default: channel_pick = block >> (p * COLS * 8);
        endcase
      end
    end
  endfunction

  // Tiles from the walk
  dv_fifo #(
      .WIDTH($bits(dv_issue_tile_t)),
      .DEPTH(TILE_DEPTH)
  ) u_tile_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_issue_tile_valid),
      .in_ready (issue_walk_tile_ready),
      .in_data  (walk_issue_tile),
      .out_valid(tile_valid),
      .out_ready(tile_pop || flush),
      .out_data (tile_head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Start a block only when every lane holds one. The start takes the free
  // slot from its own register, because busy_q drives every K-step shift and
  // its fan-out is too slow for the start path into the transpose stages.
  assign last_step = busy_q && (step_q == cur_tile_q.steps - 1'b1);
  assign lanes_ready = (&a_issue_block_valid) && (&b_issue_block_valid);

  // Start a tile only while a PE buffer is free. The drain frees the buffer
  // of the tile two back when it reads that tile's last row.
  assign new_tile = !in_tile_q && tile_valid && (grant_count_q != '0) && (held_tiles_q != 2'd2);
  assign start_block = !flush && slot_free_q && lanes_ready && (in_tile_q || new_tile) && fill_done;

  // Start from an idle array only once every lane reports its read-ahead
  // filled. The lanes of a new job contend for the same banks while they
  // fill, and a lane that starts with a single block can fall behind in the
  // first tens of K-steps.
  assign fill_done = !fill_wait_q || ((&a_issue_fill) && (&b_issue_fill));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_wait_q <= 1'b1;
    end else if (start_block) begin
      fill_wait_q <= 1'b0;
    end else if (!busy_q && !in_tile_q && !tile_valid) begin
      fill_wait_q <= 1'b1;
    end
  end

  assign tile_pop = start_block && !in_tile_q;

  // Close an open tile with one zero block on abort
  assign close_block = flush && slot_free_q && in_tile_q && !(busy_q && last_block_q);

  assign next_tile = in_tile_q ? cur_tile_q : tile_head;
  assign next_blocks_left = in_tile_q ? blocks_left_q : tile_head.blocks;
  assign next_last_block = (next_blocks_left == BLOCKS_W'(1));

  assign issue_a_block_ready = start_block;
  assign issue_b_block_ready = start_block;
  assign issue_tile_start = start_block && !in_tile_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      slot_free_q   <= 1'b1;
      in_tile_q     <= 1'b0;
      cur_tile_q    <= '0;
      blocks_left_q <= '0;
      step_q        <= '0;
      first_block_q <= 1'b0;
      last_block_q  <= 1'b0;
    end else if (start_block || close_block) begin
      busy_q        <= 1'b1;
      slot_free_q   <= (next_tile.steps == 4'd1);
      step_q        <= '0;
      cur_tile_q    <= next_tile;
      first_block_q <= !in_tile_q;
      last_block_q  <= close_block || next_last_block;
      in_tile_q     <= !(close_block || next_last_block);
      blocks_left_q <= next_blocks_left - 1'b1;
    end else if (busy_q) begin
      if (last_step) begin
        busy_q <= 1'b0;
      end else begin
        step_q <= step_q + 1'b1;
      end
      slot_free_q <= last_step || (4'(step_q + 1'b1) == cur_tile_q.steps - 1'b1);
      if (flush) begin
        last_block_q <= 1'b1;
        in_tile_q    <= 1'b0;
      end
    end else if (flush) begin
      in_tile_q <= 1'b0;
    end
  end

  // Copy the tile fields of the markers once per row 0 PE, so that each copy
  // drives the select and decode logic of one PE only
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_mode_q <= '0;
    end else if (start_block || close_block) begin
      for (int c = 0; c < COLS; c++) begin
        pe_mode_q[c].fmt_a     <= next_tile.fmt_a;
        pe_mode_q[c].fmt_b     <= next_tile.fmt_b;
        pe_mode_q[c].depthwise <= next_tile.depthwise;
        pe_mode_q[c].acc_load  <= next_tile.acc_load;
        pe_mode_q[c].sparse    <= next_tile.sparse;
      end
    end
  end

  // Copy busy_q once per row 0 PE, for the markers that it gates, and the
  // sparse marker as busy_q and the tile's sparse field give it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_busy_q   <= '0;
      pe_sparse_q <= '0;
    end else if (start_block || close_block) begin
      pe_busy_q   <= '1;
      pe_sparse_q <= {COLS{next_tile.sparse}};
    end else if (last_step) begin
      pe_busy_q   <= '0;
      pe_sparse_q <= '0;
    end
  end

  // Count granted tiles and tiles that hold a buffer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_count_q <= '0;
      held_tiles_q  <= '0;
    end else begin
      if (flush) begin
        grant_count_q <= '0;
      end else if (reload_issue_grant != issue_tile_start) begin
        grant_count_q <= reload_issue_grant ? grant_count_q + 1'b1 : grant_count_q - 1'b1;
      end
      if (issue_tile_start != drain_issue_tile_drained) begin
        held_tiles_q <= issue_tile_start ? held_tiles_q + 1'b1 : held_tiles_q - 1'b1;
      end
    end
  end

  // Load blocks and shift one K-step out per cycle. A sparse step takes the A
  // elements of the two dense steps it replaces (one for E2M1 against E2M1)
  // and 16 stored B values, or 8 A elements and 4 values for MXINT8.
  assign dense_units = step_units(cur_tile_q.fmt_a, pair_steps(cur_tile_q.fmt_a, cur_tile_q.fmt_b));
  assign a_pair = cur_tile_q.sparse && (pair_steps(cur_tile_q.fmt_a, cur_tile_q.fmt_b) != 4'd1);
  assign a_units = a_pair ? {dense_units, 1'b0} : {1'b0, step_units(cur_tile_q.fmt_a, cur_tile_q.steps)};
  assign b_units = !cur_tile_q.sparse ? {1'b0, step_units(
      cur_tile_q.fmt_b, cur_tile_q.steps
  )} : ((cur_tile_q.fmt_a == FMT_MXINT8) ? 4'd1 : {1'b0, step_units(
      cur_tile_q.fmt_b, 4'd2
  )});

  always_ff @(posedge clk) begin
    if (start_block) begin
      for (int i = 0; i < ROWS; i++) begin
        a_block_q[i] <= next_tile.depthwise ? channel_pick(a_issue_block_data[i], next_tile.fmt_a, next_tile.channel) :
            a_issue_block_data[i];
      end
      a_scale_q <= a_issue_block_scale;
      for (int j = 0; j < COLS; j++) begin
        b_block_q[j] <= next_tile.depthwise ? channel_pick(
            b_issue_block_data[0], next_tile.fmt_b, next_tile.channel
        ) : b_issue_block_data[j];
        b_scale_q[j] <= next_tile.depthwise ? b_issue_block_scale[0] : b_issue_block_scale[j];
        b_index_q[j] <= b_issue_block_index[j];
      end
    end else if (close_block) begin
      a_block_q <= '0;
      b_block_q <= '0;
      b_index_q <= '0;
    end else if (busy_q && !last_step) begin
      for (int i = 0; i < ROWS; i++) begin
        a_block_q[i] <= a_block_q[i] >> {a_units, 5'd0};
      end
      for (int j = 0; j < COLS; j++) begin
        b_block_q[j] <= b_block_q[j] >> {b_units, 5'd0};
        b_index_q[j] <= b_index_q[j] >> 8;
      end
    end
  end

  // Markers of the K-step on the output
  always_comb begin
    issue_array_ctl             = '0;
    issue_array_ctl.valid       = busy_q;
    issue_array_ctl.fmt_a       = cur_tile_q.fmt_a;
    issue_array_ctl.fmt_b       = cur_tile_q.fmt_b;
    issue_array_ctl.depthwise   = cur_tile_q.depthwise;
    issue_array_ctl.acc_load    = cur_tile_q.acc_load;
    issue_array_ctl.block_first = busy_q && (step_q == '0);
    issue_array_ctl.block_last  = last_step;
    issue_array_ctl.tile_first  = busy_q && (step_q == '0) && first_block_q;
    issue_array_ctl.tile_last   = last_step && last_block_q;
    issue_array_ctl.sparse      = busy_q && cur_tile_q.sparse;
  end

  // The same markers for each PE of row 0, from its own copy of the fields
  always_comb begin
    for (int c = 0; c < COLS; c++) begin
      issue_array_pe_ctl[c]             = issue_array_ctl;
      issue_array_pe_ctl[c].valid       = pe_busy_q[c];
      issue_array_pe_ctl[c].block_first = pe_busy_q[c] && (step_q == '0);
      issue_array_pe_ctl[c].tile_first  = pe_busy_q[c] && (step_q == '0) && first_block_q;
      issue_array_pe_ctl[c].fmt_a       = pe_mode_q[c].fmt_a;
      issue_array_pe_ctl[c].fmt_b       = pe_mode_q[c].fmt_b;
      issue_array_pe_ctl[c].depthwise   = pe_mode_q[c].depthwise;
      issue_array_pe_ctl[c].acc_load    = pe_mode_q[c].acc_load;
      issue_array_pe_ctl[c].sparse      = pe_sparse_q[c];
    end
  end

  // Only the K-step's own elements leave the lane
  always_comb begin
    for (int i = 0; i < STEP_W; i++) begin
      a_mask[i] = (9'(i) < (cur_tile_q.depthwise ? {1'b0, elem_bits(cur_tile_q.fmt_a), 3'd0} :
                            (a_pair ? {1'b0, dense_units, 5'd0} : {a_units, 5'd0})));
      b_mask[i] = (9'(i) < (cur_tile_q.depthwise ? {1'b0, elem_bits(cur_tile_q.fmt_b), 3'd0} : {b_units, 5'd0}));
    end
    for (int i = 0; i < ROWS; i++) begin
      issue_array_a[i].elems = a_block_q[i][STEP_W-1:0] & a_mask;
      issue_array_a[i].scale = a_scale_q[i];
    end
    for (int j = 0; j < COLS; j++) begin
      issue_array_b[j].elems = b_block_q[j][STEP_W-1:0] & b_mask;
      issue_array_b[j].scale = b_scale_q[j];
      issue_array_b_index[j] = !pe_mode_q[j].sparse ? 32'd0 :
          ((pe_mode_q[j].fmt_a == FMT_MXINT8) ? {24'd0, b_index_q[j][7:0]} : b_index_q[j]);
    end
  end

  // Second dense step of a sparse step, and the NaN or Inf flag of every A
  // position. Only the FP8 formats hold such elements, and their sparse step
  // is a whole block of 32 bytes.
  always_comb begin
    for (int i = 0; i < ROWS; i++) begin
      issue_array_a_ext[i] = '0;
      if (a_pair) begin
        issue_array_a_ext[i].elems_hi = 128'(a_block_q[i] >> {dense_units, 5'd0}) & a_mask;
      end
      for (int p = 0; p < 32; p++) begin
        if (cur_tile_q.sparse && (cur_tile_q.fmt_a == FMT_E5M2)) begin
          issue_array_a_ext[i].special[p] = (a_block_q[i][8*p+2+:5] == 5'h1f);
        end else if (cur_tile_q.sparse && (cur_tile_q.fmt_a == FMT_E4M3)) begin
          issue_array_a_ext[i].special[p] = (a_block_q[i][8*p+:7] == 7'h7f);
        end
      end
    end
  end

  assign issue_idle = !busy_q && !in_tile_q && !tile_valid && (held_tiles_q == '0);

endmodule

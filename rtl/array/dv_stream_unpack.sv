// Streamer block unpacker

module dv_stream_unpack
  import dv_pkg::*;
  import dv_array_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     flush,
    input  logic                     tile_valid,
    input  logic                     tile_active,
    input  dv_fmt_e                  tile_fmt,
    input  logic    [  BLOCKS_W-1:0] tile_blocks,
    input  logic    [    TAIL_W-1:0] tile_tail,
    input  logic    [           2:0] tile_dead,
    input  logic    [           3:0] tile_quads,
    input  logic                     tile_scaled,
    input  logic    [           2:0] tile_start,
    input  logic    [           4:0] tile_scale_offset,
    input  logic                     tile_sparse,
    input  logic    [  BLOCKS_W-1:0] tile_tap_blocks,
    output logic                     tile_done,
    input  logic                     data_valid,
    input  logic    [SPM_WORD_W-1:0] data_word,
    output logic                     data_pop,
    input  logic                     scale_valid,
    input  logic    [SPM_WORD_W-1:0] scale_word,
    output logic                     scale_pop,
    input  logic                     index_valid,
    input  logic    [SPM_WORD_W-1:0] index_word,
    output logic                     index_pop,
    output logic                     block_valid,
    input  logic                     block_ready,
    output logic    [   BLOCK_W-1:0] block_data,
    output logic    [           7:0] block_scale,
    output logic    [          31:0] block_index,
    output logic                     unpack_idle
);

  localparam int unsigned ENTRY_W = BLOCK_W + 8 + 32;
  localparam int unsigned VALUES = 16;

  logic [  SPM_WORD_W-1:0] cur_word_q;
  logic                    cur_valid_q;
  logic [             2:0] cur_offset_q;
  logic [    BLOCKS_W-1:0] blocks_left_q;
  logic                    first_block_q;
  logic [    BLOCKS_W-1:0] blocks_left;
  logic [             4:0] scale_offset_q;
  logic [             2:0] index_offset_q;
  logic [    BLOCKS_W-1:0] tap_left_q;

  logic [             3:0] size_quads;
  logic                    has_scale;
  logic                    has_index;
  logic                    need_next;
  logic [             3:0] offset_sum;
  // A block fits in the low word of the window
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*SPM_WORD_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     BLOCK_W-1:0] raw_block;
  logic [     BLOCK_W-1:0] keep_mask;
  logic [     BLOCK_W-1:0] dense_mask;
  logic [     BLOCK_W-1:0] sparse_mask;
  logic [             8:0] keep_bits;
  logic                    last_block;
  logic                    dead_block;
  logic                    tail_block;
  logic [    BLOCKS_W-1:0] tap_left;
  logic                    tap_tail;
  logic [      VALUES-1:0] value_keep;
  logic [             4:0] scale_offset;
  logic [             7:0] scale_byte;
  logic [             2:0] index_offset;
  logic [            31:0] index_bits;
  logic                    block_fire;
  logic                    skip;
  logic                    scale_ok;
  logic                    index_ok;
  logic                    data_ok;
  logic                    fifo_in_ready;
  logic                    fifo_out_valid;
  logic [     ENTRY_W-1:0] fifo_in_data;
  logic [     ENTRY_W-1:0] fifo_out_data;

  assign size_quads   = tile_quads;
  assign has_scale    = tile_active && tile_scaled;
  assign has_index    = tile_active && tile_sparse;
  assign blocks_left  = first_block_q ? tile_blocks : blocks_left_q;
  assign last_block   = (blocks_left == BLOCKS_W'(1));
  assign scale_offset = first_block_q ? tile_scale_offset : scale_offset_q;
  assign index_offset = first_block_q ? 3'd0 : index_offset_q;
  assign tap_left     = first_block_q ? tile_tap_blocks : tap_left_q;

  // Bytes of the block come from the held word and the next one
  assign offset_sum   = {1'b0, cur_offset_q} + size_quads;
  assign need_next    = !cur_valid_q || (offset_sum > 4'd8);
  always_comb begin
    if (cur_valid_q) begin
      window = {data_word, cur_word_q} >> (cur_offset_q * 32);
    end else begin
      window = {{SPM_WORD_W{1'b0}}, data_word};
    end
  end

  // Zero elements past K and bytes past the block. A BF16 convolution tap
  // ends with up to 7 dead groups of channels past C, which stay zero.
  assign dead_block = (blocks_left <= BLOCKS_W'(tile_dead));
  assign tail_block = (blocks_left == BLOCKS_W'(tile_dead) + 1'b1);
  always_comb begin
    if (dead_block) begin
      keep_bits = '0;
    end else if (tail_block) begin
      keep_bits = 9'(tile_tail) * 9'(elem_bits(tile_fmt));
    end else begin
      keep_bits = {size_quads, 5'd0};
    end
    for (int i = 0; i < BLOCK_W; i++) begin
      dense_mask[i] = (9'(i) < keep_bits);
    end
  end

  // Zero the stored values of a compressed block whose position is at or past
  // K, or past C in the last block of a convolution tap. Value k sits in
  // group k / 2 at the position its index gives.
  assign index_bits = index_word[index_offset*32+:32];
  assign tap_tail   = (tap_left == BLOCKS_W'(1));

  always_comb begin
    for (int k = 0; k < VALUES; k++) begin
      value_keep[k] = !tap_tail || ({1'b0, 3'(k / 2), index_bits[2*k+:2]} < TAIL_W'(tile_tail));
    end
    sparse_mask = '0;
    for (int i = 0; i < BLOCK_W; i++) begin
      case (elem_bits(
          tile_fmt
      ))
        5'd6:    sparse_mask[i] = (i < VALUES * 6) && value_keep[(i/6)%VALUES];
        5'd4:    sparse_mask[i] = (i < VALUES * 4) && value_keep[(i/4)%VALUES];
        default: sparse_mask[i] = (i < VALUES * 8) && value_keep[(i/8)%VALUES];
      endcase
    end
  end

  assign keep_mask = tile_sparse ? sparse_mask : dense_mask;
  assign raw_block = window[BLOCK_W-1:0] & keep_mask;
  assign scale_byte = has_scale ? scale_word[scale_offset*8+:8] : 8'd0;

  // Produce one block when its bytes, scale and indices are present
  assign scale_ok = !has_scale || scale_valid;
  assign index_ok = !has_index || index_valid;
  assign data_ok = !tile_active || !need_next || data_valid;
  // Load a row that starts inside its first word before its first block
  assign skip = tile_valid && tile_active && first_block_q && !cur_valid_q && (tile_start != 3'd0);
  assign block_fire = tile_valid && !skip && scale_ok && index_ok && data_ok && fifo_in_ready;
  assign tile_done = block_fire && last_block;

  assign fifo_in_data = tile_active ? {(has_index ? index_bits : 32'd0), scale_byte, raw_block} : '0;

  always_comb begin
    data_pop  = 1'b0;
    scale_pop = 1'b0;
    index_pop = 1'b0;
    if (flush) begin
      data_pop  = data_valid;
      scale_pop = scale_valid;
      index_pop = index_valid;
    end else if (skip) begin
      data_pop = data_valid;
    end else if (block_fire && tile_active) begin
      data_pop  = need_next;
      scale_pop = has_scale && (last_block || (scale_offset == 5'd31));
      index_pop = has_index && (last_block || (index_offset == 3'd7));
    end
  end

  // Track the held word and block position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q    <= 1'b0;
      cur_offset_q   <= '0;
      blocks_left_q  <= '0;
      first_block_q  <= 1'b1;
      scale_offset_q <= '0;
      index_offset_q <= '0;
      tap_left_q     <= '0;
    end else if (flush) begin
      cur_valid_q   <= 1'b0;
      cur_offset_q  <= '0;
      first_block_q <= 1'b1;
    end else if (skip) begin
      if (data_valid) begin
        cur_valid_q  <= 1'b1;
        cur_offset_q <= tile_start;
      end
    end else if (block_fire) begin
      scale_offset_q <= scale_offset + 1'b1;
      index_offset_q <= index_offset + 1'b1;
      tap_left_q     <= tap_tail ? tile_tap_blocks : tap_left - 1'b1;
      blocks_left_q  <= blocks_left - 1'b1;
      first_block_q  <= last_block;
      if (last_block) begin
        cur_valid_q  <= 1'b0;
        cur_offset_q <= '0;
      end else begin
        if (tile_active) begin
          if (!cur_valid_q) begin
            cur_valid_q  <= (size_quads != 4'd8);
            cur_offset_q <= size_quads[2:0];
          end else if (offset_sum > 4'd8) begin
            cur_offset_q <= 3'(offset_sum - 4'd8);
          end else begin
            cur_valid_q  <= (offset_sum != 4'd8);
            cur_offset_q <= offset_sum[2:0];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if ((block_fire && tile_active && need_next) || (skip && data_valid)) begin
      cur_word_q <= data_word;
    end
  end

  // Whole blocks wait here for the issue
  dv_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(2)
  ) u_block_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (block_fire),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(block_ready || flush),
      .out_data (fifo_out_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign block_valid = fifo_out_valid && !flush;
  assign block_data  = fifo_out_data[BLOCK_W-1:0];
  assign block_scale = fifo_out_data[BLOCK_W+:8];
  assign block_index = fifo_out_data[ENTRY_W-1-:32];
  assign unpack_idle = !fifo_out_valid && !cur_valid_q;

endmodule

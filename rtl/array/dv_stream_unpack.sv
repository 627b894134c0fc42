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
    input  logic                     tile_wide,
    input  logic    [           1:0] tile_start,
    input  logic    [           4:0] tile_scale_offset,
    output logic                     tile_done,
    input  logic                     data_valid,
    input  logic    [SPM_WORD_W-1:0] data_word,
    output logic                     data_pop,
    input  logic                     scale_valid,
    input  logic    [SPM_WORD_W-1:0] scale_word,
    output logic                     scale_pop,
    output logic                     block_valid,
    input  logic                     block_ready,
    output logic    [   BLOCK_W-1:0] block_data,
    output logic    [           7:0] block_scale,
    output logic                     unpack_idle
);

  localparam int unsigned ENTRY_W = BLOCK_W + 8;

  logic [  SPM_WORD_W-1:0] cur_word_q;
  logic                    cur_valid_q;
  logic [             1:0] cur_offset_q;
  logic [    BLOCKS_W-1:0] blocks_left_q;
  logic                    first_block_q;
  logic [    BLOCKS_W-1:0] blocks_left;
  logic [             4:0] scale_offset_q;

  logic [             2:0] size_units;
  logic                    has_scale;
  logic                    need_next;
  logic [             2:0] offset_sum;
  // A block fits in the low word of the window
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*SPM_WORD_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [     BLOCK_W-1:0] raw_block;
  logic [     BLOCK_W-1:0] keep_mask;
  logic [             8:0] keep_bits;
  logic                    last_block;
  logic                    dead_block;
  logic                    tail_block;
  logic [             4:0] scale_offset;
  logic [             7:0] scale_byte;
  logic                    block_fire;
  logic                    skip;
  logic                    scale_ok;
  logic                    data_ok;
  logic                    fifo_in_ready;
  logic                    fifo_out_valid;
  logic [     ENTRY_W-1:0] fifo_in_data;
  logic [     ENTRY_W-1:0] fifo_out_data;

  // A BF16 depthwise step takes 8 channels, two BF16 groups
  assign size_units = tile_wide ? 3'd2 : block_units(tile_fmt);
  assign has_scale    = tile_active && (tile_fmt != FMT_BF16);
  assign blocks_left  = first_block_q ? tile_blocks : blocks_left_q;
  assign last_block   = (blocks_left == BLOCKS_W'(1));
  assign scale_offset = first_block_q ? tile_scale_offset : scale_offset_q;

  // Bytes of the block come from the held word and the next one
  assign offset_sum   = {1'b0, cur_offset_q} + size_units;
  assign need_next    = !cur_valid_q || (offset_sum > 3'd4);
  always_comb begin
    if (cur_valid_q) begin
      window = {data_word, cur_word_q} >> (cur_offset_q * 64);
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
      keep_bits = {size_units, 6'd0};
    end
    for (int i = 0; i < BLOCK_W; i++) begin
      keep_mask[i] = (9'(i) < keep_bits);
    end
  end
  assign raw_block = window[BLOCK_W-1:0] & keep_mask;
  assign scale_byte = has_scale ? scale_word[scale_offset*8+:8] : 8'd0;

  // Produce one block when its bytes and scale are present
  assign scale_ok = !has_scale || scale_valid;
  assign data_ok = !tile_active || !need_next || data_valid;
  // Load a row that starts inside its first word before its first block
  assign skip = tile_valid && tile_active && first_block_q && !cur_valid_q && (tile_start != 2'd0);
  assign block_fire = tile_valid && !skip && scale_ok && data_ok && fifo_in_ready;
  assign tile_done = block_fire && last_block;

  assign fifo_in_data = tile_active ? {scale_byte, raw_block} : '0;

  always_comb begin
    data_pop  = 1'b0;
    scale_pop = 1'b0;
    if (flush) begin
      data_pop  = data_valid;
      scale_pop = scale_valid;
    end else if (skip) begin
      data_pop = data_valid;
    end else if (block_fire && tile_active) begin
      data_pop  = need_next;
      scale_pop = has_scale && (last_block || (scale_offset == 5'd31));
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
      blocks_left_q  <= blocks_left - 1'b1;
      first_block_q  <= last_block;
      if (last_block) begin
        cur_valid_q  <= 1'b0;
        cur_offset_q <= '0;
      end else begin
        if (tile_active) begin
          if (!cur_valid_q) begin
            cur_valid_q  <= (size_units != 3'd4);
            cur_offset_q <= size_units[1:0];
          end else if (offset_sum > 3'd4) begin
            cur_offset_q <= 2'(offset_sum - 3'd4);
          end else begin
            cur_valid_q  <= (offset_sum != 3'd4);
            cur_offset_q <= offset_sum[1:0];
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
  assign block_scale = fifo_out_data[ENTRY_W-1-:8];
  assign unpack_idle = !fifo_out_valid && !cur_valid_q;

endmodule

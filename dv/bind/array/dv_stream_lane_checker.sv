// Streamer lane checker

module dv_stream_lane_checker
  import dv_pkg::SPM_WADDR_W;
  import dv_array_pkg::WORDS_W;
#(
    parameter int unsigned PORTS  = 1,
    parameter int unsigned PTR_W  = 2,
    parameter int unsigned GROUPS = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   unpack_tile_valid,
    input logic                   unpack_tile_active,
    input logic                   unpack_tile_sparse,
    input logic [    WORDS_W-1:0] unpack_tile_words,
    input logic [    WORDS_W-1:0] unpack_tile_index_words,
    input logic                   unpack_tile_done,
    input logic                   data_pop,
    input logic                   data_valid,
    input logic                   index_pop,
    input logic                   index_valid,
    input logic                   scale_tile_valid,
    input logic                   scale_tile_keep,
    input logic                   scale_started,
    input logic [SPM_WADDR_W-1:0] scale_word_now,
    input logic                   scale_take,
    input logic                   scale_repeat,
    input logic                   scale_step,
    input logic                   token_ready,
    input logic                   token_valid,
    input logic                   token_repeat,
    input logic                   scale_pop,
    input logic                   scale_valid,
    input logic                   port_scale_pop,
    input logic                   port_scale_valid,
    input logic                   lane_idle,
    input logic [        PTR_W:0] tile_data_ptr          [PORTS],
    input logic [      PTR_W-1:0] data_addr_ptr          [PORTS],
    input logic [        PTR_W:0] tile_scale_ptr,
    input logic [      PTR_W-1:0] scale_word_ptr,
    input logic [      PTR_W-1:0] scale_left_ptr,
    input logic [     GROUPS-1:0] scale_started_copy,
    input logic [     GROUPS-1:0] scale_step_copy
);

  localparam int unsigned SHADOW_DEPTH = 32;

  int unsigned                    pops_q;
  int unsigned                    index_pops_q;

  // Address of every queued scale token, and of the word the lane holds
  logic        [ SPM_WADDR_W-1:0] shadow_word_q   [SHADOW_DEPTH];
  logic        [SHADOW_DEPTH-1:0] shadow_repeat_q;
  int unsigned                    shadow_wr_q;
  int unsigned                    shadow_rd_q;
  logic                           held_known_q;
  logic        [ SPM_WADDR_W-1:0] held_word_q;
  logic                           boundary_q;
  logic                           token_pop;

  // Count the words popped for the row being unpacked
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops_q       <= 0;
      index_pops_q <= 0;
    end else if (flush || unpack_tile_done) begin
      pops_q       <= 0;
      index_pops_q <= 0;
    end else begin
      if (data_pop) begin
        pops_q <= pops_q + 1;
      end
      if (index_pop) begin
        index_pops_q <= index_pops_q + 1;
      end
    end
  end

  // Pop only words that are there
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) data_pop |-> data_valid);
  a_index_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n || flush) index_pop |-> index_valid);

  // A row takes exactly the words its walk reads, which keeps the two ports'
  // words in step
  a_row_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_done && unpack_tile_active |-> (pops_q + 32'(data_pop)) == 32'(unpack_tile_words));

  // A compressed row takes every index word its walk reads, and a dense row
  // none
  a_row_index_words :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_done && unpack_tile_active |->
      (index_pops_q + 32'(index_pop)) == (unpack_tile_sparse ? 32'(unpack_tile_index_words) : 0));

  // An inactive row takes no word
  a_idle_row :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      unpack_tile_valid && !unpack_tile_active |-> !data_pop && !index_pop);

  // Follow the scale tokens by address. The token queue drains on abort
  // like the port, so the shadow is not flushed.
  assign token_pop = scale_pop && token_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_wr_q  <= 0;
      shadow_rd_q  <= 0;
      held_known_q <= 1'b0;
      held_word_q  <= '0;
    end else begin
      if (scale_step) begin
        shadow_word_q[shadow_wr_q%SHADOW_DEPTH]   <= scale_word_now;
        shadow_repeat_q[shadow_wr_q%SHADOW_DEPTH] <= scale_repeat;
        shadow_wr_q                               <= shadow_wr_q + 1;
      end
      if (token_pop) begin
        shadow_rd_q <= shadow_rd_q + 1;
        if (!shadow_repeat_q[shadow_rd_q%SHADOW_DEPTH]) begin
          held_known_q <= 1'b1;
          held_word_q  <= shadow_word_q[shadow_rd_q%SHADOW_DEPTH];
        end
      end
    end
  end

  // Mark a descriptor start or an abort between the last read and a repeat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_q <= 1'b1;
    end else if (flush) begin
      boundary_q <= 1'b1;
    end else if (scale_take) begin
      boundary_q <= 1'b0;
    end else if (scale_tile_valid && !scale_tile_keep && !scale_started) begin
      boundary_q <= 1'b1;
    end
  end

  // Queue a token for every scale word and never past the queue's room
  a_token_room :
  assert property (@(posedge clk) disable iff (!rst_n) scale_step |-> token_ready);
  a_token_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (shadow_wr_q - shadow_rd_q) <= SHADOW_DEPTH && (token_valid == (shadow_wr_q != shadow_rd_q)));
  a_token_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_valid |-> token_repeat == shadow_repeat_q[shadow_rd_q%SHADOW_DEPTH]);

  // Repeat only the word that was read last, within one descriptor
  a_repeat_held_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      token_pop && token_repeat |-> held_known_q && (held_word_q == shadow_word_q[shadow_rd_q%SHADOW_DEPTH]));
  a_repeat_no_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      scale_repeat |-> !boundary_q && (scale_started || scale_tile_keep) && !scale_take);

  // Keep the port's scale words in step with the read tokens
  a_scale_pop_word :
  assert property (@(posedge clk) disable iff (!rst_n) port_scale_pop |-> port_scale_valid);
  a_scale_word_token :
  assert property (@(posedge clk) disable iff (!rst_n) port_scale_valid |-> token_valid);
  a_scale_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) scale_pop |-> scale_valid);

  // Keep every copy of a walk register equal to its register
  for (genvar p = 0; p < PORTS; p++) begin : g_data_copy
    a_data_ptr_copy :
    assert property (@(posedge clk) disable iff (!rst_n) data_addr_ptr[p] == tile_data_ptr[p][PTR_W-1:0]);
  end
  a_scale_ptr_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      scale_word_ptr == tile_scale_ptr[PTR_W-1:0] && scale_left_ptr == tile_scale_ptr[PTR_W-1:0]);
  a_started_copies :
  assert property (@(posedge clk) disable iff (!rst_n) scale_started_copy == {GROUPS{scale_started}});
  a_step_copies :
  assert property (@(posedge clk) disable iff (!rst_n) scale_step_copy == {GROUPS{scale_step}});

  // Report idle only with every token taken
  a_idle_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) lane_idle |-> !token_valid && !port_scale_valid);

endmodule

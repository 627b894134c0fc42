// Descriptor decode, legality checks and footprints

module dv_cmd_decode
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter bit          TRAINING   = 1'b0,
    // The parameters give reduced builds their own sizes over the package defaults
    /* verilator lint_off VARHIDDEN */
    parameter int unsigned BANKS      = dv_pkg::BANKS,
    parameter int unsigned BANK_WORDS = dv_pkg::BANK_WORDS
    /* verilator lint_on VARHIDDEN */
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [RING_LOG2_W-1:0] regs_dec_ring_log2,

    // Descriptors from the buffer
    input  logic                      fetch_dec_valid,
    output logic                      dec_fetch_ready,
    input  dv_desc_t                  fetch_dec_desc,
    input  logic     [RING_IDX_W-1:0] fetch_dec_index,
    input  logic     [           1:0] fetch_dec_resp,

    // Decoded descriptors to the sequencer
    output logic        dec_job_valid,
    input  logic        job_dec_ready,
    output dv_cmd_dec_t dec_job_entry,
    output logic        dec_job_busy
);

  localparam logic [SLOT_HI_W-1:0] SPM_SIZE = SLOT_HI_W'(BANKS * BANK_WORDS * SPM_WORD_BYTES);
  localparam logic [SPM_ADDR_W-1:0] SPM_TOP = SPM_ADDR_W'(BANKS * BANK_WORDS * SPM_WORD_BYTES - 1);
  localparam int unsigned HALF_STRIDE_W = SLOT_STRIDE_W / 2;
  localparam int unsigned PART_W = SLOT_COUNT_W + HALF_STRIDE_W;
  localparam int unsigned SPAN_W = SLOT_PROD_W + 1;

  // Early check results
  typedef struct packed {
    logic opcode;
    logic reserved;
    logic training;
    logic format;
    logic field;
    logic align;
    logic length;
  } dv_cmd_chk_t;

  // Destination overlap check of a DMA descriptor
  typedef struct packed {
    logic                     en;
    logic                     mem;
    logic [SLOT_STRIDE_W-1:0] stride;
    logic [SPM_ADDR_W-1:0]    bytes;
  } dv_cmd_plane_chk_t;

  // Fields common to stages 2 to 6
  typedef struct packed {
    dv_desc_t              desc;
    logic [RING_IDX_W-1:0] ring_index;
    logic [1:0]            resp;
    dv_cmd_class_e         desc_class;
    dv_queue_e             target;
    dv_cmd_chk_t           chk;
    logic                  whole;
    logic                  whole_mem;
    dv_cmd_plane_chk_t     plane;
  } dv_cmd_stage_t;

  // Stage valid and ready
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic ready_s1;
  logic ready_s2;
  logic ready_s3;
  logic ready_s4;
  logic ready_s5;
  logic ready_s6;

  // Stage 1: raw descriptor
  dv_desc_t desc_s1;
  logic [RING_IDX_W-1:0] ring_index_s1;
  logic [1:0] resp_s1;

  // Stage 2: checks and slot operands
  dv_cmd_stage_t info_s2;
  dv_cmd_slot_t [SLOTS-1:0] slot_s2;
  dv_cmd_stage_t info_next_s2;
  dv_cmd_slot_t [SLOTS-1:0] slot_next_s2;

  // Stage 3: partial products on the two stride halves, base plus tail
  dv_cmd_stage_t info_s3;
  dv_cmd_slot_t [SLOTS-1:0] slot_s3;
  logic [SLOTS-1:0][PART_W-1:0] part_lo_s3;
  logic [SLOTS-1:0][PART_W-1:0] part_hi_s3;
  logic [SLOTS-1:0][SLOT_HI_W-1:0] base_tail_s3;

  // Stage 4: slot spans and the destination row extent
  dv_cmd_stage_t info_s4;
  dv_cmd_slot_t [SLOTS-1:0] slot_s4;
  logic [SLOTS-1:0][SPAN_W-1:0] span_s4;
  logic [SLOTS-1:0][SLOT_HI_W-1:0] base_tail_s4;
  logic [SLOT_PROD_W:0] row_ext_s4;

  // Stage 5: range ends
  dv_cmd_stage_t info_s5;
  dv_cmd_slot_t [SLOTS-1:0] slot_s5;
  logic [SLOTS-1:0][SLOT_HI_W-1:0] hi_s5;
  logic [SLOT_PROD_W:0] row_ext_s5;

  // Stage 6: result
  dv_cmd_dec_t entry_s6;
  dv_cmd_dec_t entry_next_s6;

  // Pipeline handshake
  assign ready_s6 = !valid_s6 || job_dec_ready;
  assign ready_s5 = !valid_s5 || ready_s6;
  assign ready_s4 = !valid_s4 || ready_s5;
  assign ready_s3 = !valid_s3 || ready_s4;
  assign ready_s2 = !valid_s2 || ready_s3;
  assign ready_s1 = !valid_s1 || ready_s2;
  assign dec_fetch_ready = ready_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else begin
      if (ready_s1) valid_s1 <= fetch_dec_valid;
      if (ready_s2) valid_s2 <= valid_s1;
      if (ready_s3) valid_s3 <= valid_s2;
      if (ready_s4) valid_s4 <= valid_s3;
      if (ready_s5) valid_s5 <= valid_s4;
      if (ready_s6) valid_s6 <= valid_s5;
    end
  end

  assign dec_job_valid = valid_s6;
  assign dec_job_entry = entry_s6;
  assign dec_job_busy  = valid_s1 || valid_s2 || valid_s3 || valid_s4 || valid_s5 || valid_s6;

  // Stage 1 registers
  always_ff @(posedge clk) begin
    if (ready_s1 && fetch_dec_valid) begin
      desc_s1 <= fetch_dec_desc;
      ring_index_s1 <= fetch_dec_index;
      resp_s1 <= fetch_dec_resp;
    end
  end

  // Bytes of one operand row as the array reads it, in whole 32-byte words
  function automatic logic [SLOT_TAIL_W-1:0] dv_cmd_row_bytes(input logic [15:0] elems,
                                                              input dv_fmt_e fmt);
    logic [SLOT_TAIL_W-1:0] blocks;
    logic [SLOT_TAIL_W-1:0] bytes;
    blocks = (SLOT_TAIL_W'(elems) + SLOT_TAIL_W'(31)) >> 5;
    case (fmt)
      FMT_E3M2, FMT_E2M3: bytes = (blocks << 4) + (blocks << 3);
      FMT_E2M1: bytes = blocks << 4;
      FMT_BF16: bytes = ((SLOT_TAIL_W'(elems) + SLOT_TAIL_W'(3)) >> 2) << 3;
      default: bytes = blocks << 5;
    endcase
    return (bytes + SLOT_TAIL_W'(31)) & ~SLOT_TAIL_W'(31);
  endfunction

  // Bytes of packed MX elements of one quantizer row
  function automatic logic [SLOT_TAIL_W-1:0] dv_cmd_pack_bytes(input logic [15:0] elems,
                                                               input dv_fmt_e fmt);
    logic [SLOT_TAIL_W-1:0] blocks;
    blocks = (SLOT_TAIL_W'(elems) + SLOT_TAIL_W'(31)) >> 5;
    case (fmt)
      FMT_E3M2, FMT_E2M3: return (blocks << 4) + (blocks << 3);
      FMT_E2M1: return blocks << 4;
      default: return blocks << 5;
    endcase
  endfunction

  // One footprint slot
  function automatic dv_cmd_slot_t dv_cmd_slot(
      input logic rd, input logic wr, input logic mem, input logic [AXI_ADDR_W-1:0] base,
      input logic [SLOT_COUNT_W-1:0] count, input logic [SLOT_STRIDE_W-1:0] stride,
      input logic [SLOT_TAIL_W-1:0] tail);
    dv_cmd_slot_t slot;
    slot.rd = rd;
    slot.wr = wr;
    slot.mem = mem;
    slot.pair = 1'b0;
    slot.base = base;
    slot.count = count;
    slot.stride = stride;
    slot.tail = tail;
    return slot;
  endfunction

  // Stage 2 decode
  // Each view of the descriptor reads only its own fields
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    dv_desc_hdr_t hdr;
    dv_desc_job_t job;
    dv_desc_signal_t sig;
    dv_desc_wait_t wait_desc;
    dv_desc_dma_t dma;
    dv_desc_gemm_t gemm;
    dv_desc_conv_t conv;
    dv_desc_vec_t vec;
    dv_desc_quant_t quant;
    logic hdr_reserved;
    logic hdr_signal;
    logic is_load;
    logic [15:0] quant_lines;
    logic [15:0] quant_elems;
    logic [SLOT_TAIL_W-1:0] vec_row_bytes;
    logic [SLOT_TAIL_W-1:0] quant_blocks;
    logic [JOB_LENGTH_W-1:0] ring_entries;

    hdr = dv_desc_hdr_t'(desc_s1[31:0]);
    job = dv_desc_job_t'(desc_s1);
    sig = dv_desc_signal_t'(desc_s1);
    wait_desc = dv_desc_wait_t'(desc_s1);
    dma = dv_desc_dma_t'(desc_s1);
    gemm = dv_desc_gemm_t'(desc_s1);
    conv = dv_desc_conv_t'(desc_s1);
    vec = dv_desc_vec_t'(desc_s1);
    quant = dv_desc_quant_t'(desc_s1);
    hdr_reserved = (hdr.reserved != '0) || (hdr.reserved_sem != '0);
    hdr_signal = hdr.signal_en || (hdr.signal_sem != '0);
    is_load = (hdr.opcode == OP_DMA_LD);
    quant_lines = quant.axis ? quant.cols : quant.rows;
    quant_elems = quant.axis ? quant.rows : quant.cols;
    vec_row_bytes = SLOT_TAIL_W'({vec.cols, 2'b00});
    quant_blocks = (SLOT_TAIL_W'(quant_elems) + SLOT_TAIL_W'(31)) >> 5;
    ring_entries = JOB_LENGTH_W'(1) << regs_dec_ring_log2;

    info_next_s2 = '0;
    slot_next_s2 = '0;
    info_next_s2.desc = desc_s1;
    info_next_s2.ring_index = ring_index_s1;
    info_next_s2.resp = resp_s1;
    info_next_s2.desc_class = CLASS_BAD;
    info_next_s2.target = QUEUE_DMA;

    case (hdr.opcode)
      OP_JOB: begin
        info_next_s2.desc_class = CLASS_JOB;
        info_next_s2.chk.reserved = hdr_reserved || hdr_signal || hdr.irq || (job.reserved != '0);
        info_next_s2.chk.align = (job.record_addr[5:0] != '0);
        info_next_s2.chk.length = (job.length < JOB_LENGTH_W'(2)) || (job.length >= ring_entries);
      end

      OP_SIGNAL: begin
        info_next_s2.desc_class   = CLASS_SIGNAL;
        info_next_s2.chk.reserved = hdr_reserved || hdr_signal || (sig.reserved != '0);
      end

      OP_WAIT: begin
        info_next_s2.desc_class = CLASS_WAIT;
        info_next_s2.target = wait_desc.target_queue;
        info_next_s2.chk.reserved = hdr_reserved || hdr_signal || hdr.irq ||
            (wait_desc.reserved != '0) || (wait_desc.reserved_count != '0) ||
            (wait_desc.reserved_sel != '0);
        info_next_s2.chk.field = (wait_desc.target_queue == dv_queue_e'(2'd3));
      end

      OP_DMA_LD, OP_DMA_ST: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_DMA;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq || (dma.reserved != '0) ||
            (dma.reserved_spm_plane != '0) || (dma.reserved_spm_row != '0) ||
            (dma.reserved_bytes != '0) || (dma.reserved_spm != '0) || (dma.reserved_w1 != '0);
        info_next_s2.chk.field = (dma.bytes == '0) || (dma.rows == '0) || (dma.planes == '0) ||
            ((dma.rows > 16'd1) && (is_load ? (dma.spm_row_stride < dma.bytes) :
                                              (dma.mem_row_stride < 32'(dma.bytes))));
        info_next_s2.plane.en = (dma.planes > 16'd1);
        info_next_s2.plane.mem = !is_load;
        info_next_s2.plane.stride = is_load ? 32'(dma.spm_plane_stride) : dma.mem_plane_stride;
        info_next_s2.plane.bytes = dma.bytes;
        slot_next_s2[0] = dv_cmd_slot(
          is_load,
          !is_load,
          1'b1,
          dma.mem_addr,
          dma.rows - 1'b1,
          dma.mem_row_stride,
          SLOT_TAIL_W'(dma.bytes)
        );
        slot_next_s2[0].pair = 1'b1;
        slot_next_s2[1] =
            dv_cmd_slot(1'b0, 1'b0, 1'b1, '0, dma.planes - 1'b1, dma.mem_plane_stride, '0);
        slot_next_s2[2] = dv_cmd_slot(
          !is_load,
          is_load,
          1'b0,
          64'(dma.spm_addr),
          dma.rows - 1'b1,
          32'(dma.spm_row_stride),
          SLOT_TAIL_W'(dma.bytes)
        );
        slot_next_s2[2].pair = 1'b1;
        slot_next_s2[3] =
            dv_cmd_slot(1'b0, 1'b0, 1'b0, '0, dma.planes - 1'b1, 32'(dma.spm_plane_stride), '0);
      end

      OP_GEMM: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_ARRAY;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq || (gemm.reserved != '0) ||
            (gemm.reserved_out_pitch != '0) || (gemm.reserved_b_pitch != '0) ||
            (gemm.reserved_a_pitch != '0) || (gemm.reserved_out != '0) ||
            (gemm.reserved_b_scale != '0) || (gemm.reserved_b != '0) ||
            (gemm.reserved_a_scale != '0) || (gemm.reserved_a != '0) ||
            (gemm.reserved_k != '0) || (gemm.reserved_mode != '0) ||
            (gemm.reserved_out_kind != '0);
        info_next_s2.chk.training = !TRAINING && ((gemm.out_kind == OUT_MEM) ||
            (gemm.fmt_a == FMT_BF16) || (gemm.fmt_b == FMT_BF16));
        info_next_s2.chk.format = dv_cmd_pair_bad(gemm.fmt_a, gemm.fmt_b);
        info_next_s2.chk.field = (gemm.m == '0) || (gemm.n == '0) || (gemm.k == '0) ||
            (gemm.panel == '0) ||
            ((gemm.m > 16'd1) && (22'(gemm.out_pitch) < {4'd0, gemm.n, 2'b00}));
        info_next_s2.chk.align = (gemm.a_addr[4:0] != '0) || (gemm.b_addr[4:0] != '0) ||
            (gemm.out_addr[4:0] != '0) || (gemm.a_pitch[4:0] != '0) ||
            (gemm.b_pitch[4:0] != '0) || (gemm.out_pitch[4:0] != '0);
        slot_next_s2[0] = dv_cmd_slot(
          1'b1,
          1'b0,
          1'b0,
          64'(gemm.a_addr),
          gemm.m - 1'b1,
          32'(gemm.a_pitch),
          dv_cmd_row_bytes(
            gemm.k, gemm.fmt_a)
        );
        slot_next_s2[1] = dv_cmd_slot(
          gemm.fmt_a != FMT_BF16,
          1'b0,
          1'b0,
          64'(gemm.a_scale_addr),
          gemm.m - 1'b1,
          32'(gemm.a_scale_pitch),
          (SLOT_TAIL_W'(gemm.k) + SLOT_TAIL_W'(31)) >> 5
        );
        slot_next_s2[2] = dv_cmd_slot(
          1'b1,
          1'b0,
          1'b0,
          64'(gemm.b_addr),
          gemm.n - 1'b1,
          32'(gemm.b_pitch),
          dv_cmd_row_bytes(
            gemm.k, gemm.fmt_b)
        );
        slot_next_s2[3] = dv_cmd_slot(
          gemm.fmt_b != FMT_BF16,
          1'b0,
          1'b0,
          64'(gemm.b_scale_addr),
          gemm.n - 1'b1,
          32'(gemm.b_scale_pitch),
          (SLOT_TAIL_W'(gemm.k) + SLOT_TAIL_W'(31)) >> 5
        );
        slot_next_s2[4] = dv_cmd_slot(
          1'b0,
          1'b1,
          gemm.out_kind == OUT_MEM,
          (gemm.out_kind == OUT_MEM) ? gemm.out_mem_addr : 64'(gemm.out_addr),
          gemm.m - 1'b1,
          32'(gemm.out_pitch),
          SLOT_TAIL_W'({
            gemm.n, 2'b00
          })
        );
        slot_next_s2[5] = dv_cmd_slot(
          gemm.acc == ACC_LOAD,
          1'b0,
          1'b0,
          64'(gemm.out_addr),
          gemm.m - 1'b1,
          32'(gemm.out_pitch),
          SLOT_TAIL_W'({
            gemm.n, 2'b00
          })
        );
      end

      OP_CONV, OP_DWCONV: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_ARRAY;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq ||
            (conv.reserved_out_pitch != '0) || (conv.reserved_w_pitch != '0) ||
            (conv.reserved_pixel_pitch != '0) || (conv.reserved_out != '0) ||
            (conv.reserved_w_scale != '0) || (conv.reserved_w != '0) ||
            (conv.reserved_ifm_scale != '0) || (conv.reserved_ifm != '0) ||
            conv.reserved_pad || conv.reserved_stride ||
            conv.reserved_kernel_w || conv.reserved_kernel_h ||
            (conv.reserved_panel != '0) || (conv.reserved_out_kind != '0);
        info_next_s2.chk.training = !TRAINING && ((conv.out_kind == OUT_MEM) ||
            (conv.fmt_a == FMT_BF16) || (conv.fmt_b == FMT_BF16));
        info_next_s2.chk.format = dv_cmd_pair_bad(conv.fmt_a, conv.fmt_b);
        info_next_s2.chk.field = (conv.out_kind == OUT_MEM) || (conv.c_in == '0) ||
            ((hdr.opcode == OP_CONV) && (conv.c_out == '0)) || (conv.in_h == '0) ||
            (conv.in_w == '0) || (conv.out_h == '0) || (conv.out_w == '0) ||
            (conv.stride_m1 > 3'd3) || (conv.kernel_h_m1 > 3'd6) || (conv.kernel_w_m1 > 3'd6);
        info_next_s2.chk.align = (conv.ifm_addr[4:0] != '0) || (conv.w_addr[4:0] != '0) ||
            (conv.out_addr[4:0] != '0) || (conv.pixel_pitch[4:0] != '0) ||
            (conv.w_pitch[4:0] != '0) || (conv.out_pitch[4:0] != '0);
        info_next_s2.whole = 1'b1;
        info_next_s2.whole_mem = (conv.out_kind == OUT_MEM);
      end

      OP_VEC: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_VQ;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq || (vec.reserved != '0) ||
            (vec.reserved_res_pitch != '0) || (vec.reserved_dst_pitch != '0) ||
            (vec.reserved_src_pitch != '0) || (vec.reserved_bias != '0) ||
            (vec.reserved_scale != '0) || (vec.reserved_res != '0) ||
            (vec.reserved_dst != '0) || (vec.reserved_src != '0) ||
            (vec.reserved_mode != '0) || (vec.reserved_ops != '0);
        info_next_s2.chk.field = (vec.rows == '0) || (vec.cols == '0) ||
            (vec.ops.relu && vec.ops.gelu) || (vec.flag_mode == dv_flag_mode_e'(2'd3)) ||
            ((vec.rows > 16'd1) && (22'(vec.dst_pitch) < {4'd0, vec.cols, 2'b00}));
        info_next_s2.chk.align = (vec.src_addr[4:0] != '0) || (vec.dst_addr[4:0] != '0) ||
            (vec.src_pitch[4:0] != '0) || (vec.dst_pitch[4:0] != '0) ||
            (vec.ops.scale && (vec.scale_addr[4:0] != '0)) ||
            (vec.ops.bias && (vec.bias_addr[4:0] != '0)) ||
            (vec.ops.residual && ((vec.res_addr[4:0] != '0) || (vec.res_pitch[4:0] != '0)));
        slot_next_s2[0] = dv_cmd_slot(1'b1, 1'b0, 1'b0, 64'(vec.src_addr), vec.rows - 1'b1,
                                      32'(vec.src_pitch), vec_row_bytes);
        slot_next_s2[1] = dv_cmd_slot(1'b0, 1'b1, 1'b0, 64'(vec.dst_addr), vec.rows - 1'b1,
                                      32'(vec.dst_pitch), vec_row_bytes);
        slot_next_s2[2] = dv_cmd_slot(
          vec.ops.residual,
          1'b0,
          1'b0,
          64'(vec.res_addr),
          vec.rows - 1'b1,
          32'(vec.res_pitch),
          vec_row_bytes
        );
        slot_next_s2[3] =
            dv_cmd_slot(vec.ops.scale, 1'b0, 1'b0, 64'(vec.scale_addr), '0, '0, vec_row_bytes);
        slot_next_s2[4] =
            dv_cmd_slot(vec.ops.bias, 1'b0, 1'b0, 64'(vec.bias_addr), '0, '0, vec_row_bytes);
      end

      OP_QUANT: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_VQ;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq || (quant.reserved != '0) ||
            (quant.reserved_scale_pitch != '0) || (quant.reserved_dst_pitch != '0) ||
            (quant.reserved_src_pitch != '0) || (quant.reserved_scale != '0) ||
            (quant.reserved_dst != '0) || (quant.reserved_src != '0) ||
            (quant.reserved_mode != '0) || (quant.reserved_round != '0);
        info_next_s2.chk.training = !TRAINING && ((quant.axis == AXIS_COL) ||
            (quant.round == ROUND_SR));
        info_next_s2.chk.format = (quant.fmt > FMT_E2M1);
        info_next_s2.chk.field = (quant.rows == '0) || (quant.cols == '0) ||
            (quant.flag_mode == dv_flag_mode_e'(2'd3)) ||
            ((quant_lines > 16'd1) &&
             ((SLOT_TAIL_W'(quant.dst_pitch) < dv_cmd_pack_bytes(quant_elems, quant.fmt)) ||
            (SLOT_TAIL_W'(quant.scale_pitch) < quant_blocks)));
        info_next_s2.chk.align = (quant.src_addr[4:0] != '0) || (quant.src_pitch[4:0] != '0) ||
            (quant.dst_addr[4:0] != '0) || (quant.dst_pitch[4:0] != '0);
        slot_next_s2[0] = dv_cmd_slot(
          1'b1,
          1'b0,
          1'b0,
          64'(quant.src_addr),
          quant.rows - 1'b1,
          32'(quant.src_pitch),
          SLOT_TAIL_W'({
            quant.cols, 2'b00
          })
        );
        slot_next_s2[1] = dv_cmd_slot(
          1'b0,
          1'b1,
          1'b0,
          64'(quant.dst_addr),
          quant_lines - 1'b1,
          32'(quant.dst_pitch),
          dv_cmd_pack_bytes(
            quant_elems, quant.fmt)
        );
        slot_next_s2[2] = dv_cmd_slot(
          1'b0,
          1'b1,
          1'b0,
          64'(quant.scale_addr),
          quant_lines - 1'b1,
          32'(quant.scale_pitch),
          quant_blocks
        );
      end

      default: begin
        info_next_s2.chk.opcode = 1'b1;
      end
    endcase
  end
  /* verilator lint_on UNUSEDSIGNAL */

  // Format pairs the array takes
  function automatic logic dv_cmd_pair_bad(input dv_fmt_e fmt_a, input dv_fmt_e fmt_b);
    logic a_int;
    logic b_int;
    logic a_bf16;
    logic b_bf16;
    a_int  = (fmt_a == FMT_MXINT8);
    b_int  = (fmt_b == FMT_MXINT8);
    a_bf16 = (fmt_a == FMT_BF16);
    b_bf16 = (fmt_b == FMT_BF16);
    return (fmt_a > FMT_BF16) || (fmt_b > FMT_BF16) || (a_int != b_int) || (a_bf16 != b_bf16);
  endfunction

  always_ff @(posedge clk) begin
    if (ready_s2 && valid_s1) begin
      info_s2 <= info_next_s2;
      slot_s2 <= slot_next_s2;
    end
  end

  // Stage 3: a 16 x 32 product is too slow for one stage, so each half of the stride gets
  // its own 16 x 16 product here and the halves are added in stage 4
  always_ff @(posedge clk) begin
    if (ready_s3 && valid_s2) begin
      info_s3 <= info_s2;
      slot_s3 <= slot_s2;
      for (int k = 0; k < SLOTS; k++) begin
        part_lo_s3[k] <= PART_W'(slot_s2[k].count) * PART_W'(slot_s2[k].stride[HALF_STRIDE_W-1:0]);
        part_hi_s3[k] <= PART_W'(slot_s2[k].count) *
            PART_W'(slot_s2[k].stride[SLOT_STRIDE_W-1:HALF_STRIDE_W]);
        base_tail_s3[k] <= SLOT_HI_W'(slot_s2[k].base) + SLOT_HI_W'(slot_s2[k].tail) -
            SLOT_HI_W'(1);
      end
    end
  end

  // Whole product of one slot from its two halves
  function automatic logic [SPAN_W-1:0] dv_cmd_prod(input logic [PART_W-1:0] part_lo,
                                                    input logic [PART_W-1:0] part_hi);
    return SPAN_W'(part_lo) + (SPAN_W'(part_hi) << HALF_STRIDE_W);
  endfunction

  // Stage 4: span of every slot, with its plane product added where the slot is paired
  always_ff @(posedge clk) begin
    if (ready_s4 && valid_s3) begin
      info_s4 <= info_s3;
      slot_s4 <= slot_s3;
      base_tail_s4 <= base_tail_s3;
      for (int k = 0; k < SLOTS; k++) begin
        span_s4[k] <= dv_cmd_prod(part_lo_s3[k], part_hi_s3[k]) +
            ((slot_s3[k].pair && (k + 1 < SLOTS)) ?
             dv_cmd_prod(part_lo_s3[(k+1)%SLOTS], part_hi_s3[(k+1)%SLOTS]) : '0);
      end
      row_ext_s4 <= (info_s3.plane.mem ? dv_cmd_prod(
          part_lo_s3[0], part_hi_s3[0]
      ) : dv_cmd_prod(
          part_lo_s3[2], part_hi_s3[2]
      )) + (SLOT_PROD_W + 1)'(info_s3.plane.bytes);
    end
  end

  // Stage 5: last byte of every range
  always_ff @(posedge clk) begin
    if (ready_s5 && valid_s4) begin
      info_s5 <= info_s4;
      slot_s5 <= slot_s4;
      row_ext_s5 <= row_ext_s4;
      for (int k = 0; k < SLOTS; k++) begin
        hi_s5[k] <= base_tail_s4[k] + SLOT_HI_W'(span_s4[k]);
      end
    end
  end

  // Smallest and largest of the six slot addresses. Every pair is compared at once and the
  // values that no other one beats are ORed together, since such values are all equal;
  // this keeps one compare deep where a tree of pairs would be three.
  function automatic logic [SPM_ADDR_W-1:0] dv_cmd_min6(
      input logic [SLOTS-1:0][SPM_ADDR_W-1:0] value);
    logic [SLOTS-1:0] least;
    logic [SPM_ADDR_W-1:0] result;
    least  = '1;
    result = '0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if ((j != i) && (value[j] < value[i])) least[i] = 1'b0;
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (least[i]) result = result | value[i];
    end
    return result;
  endfunction

  function automatic logic [SPM_ADDR_W-1:0] dv_cmd_max6(
      input logic [SLOTS-1:0][SPM_ADDR_W-1:0] value);
    logic [SLOTS-1:0] most;
    logic [SPM_ADDR_W-1:0] result;
    most   = '1;
    result = '0;
    for (int i = 0; i < SLOTS; i++) begin
      for (int j = 0; j < SLOTS; j++) begin
        if ((j != i) && (value[j] > value[i])) most[i] = 1'b0;
      end
    end
    for (int i = 0; i < SLOTS; i++) begin
      if (most[i]) result = result | value[i];
    end
    return result;
  endfunction

  // Stage 6: bounds, destination overlap, footprint union and error code
  always_comb begin
    logic bound_bad;
    logic [SLOTS-1:0][SPM_ADDR_W-1:0] rd_lo;
    logic [SLOTS-1:0][SPM_ADDR_W-1:0] rd_hi;
    logic [SLOTS-1:0][SPM_ADDR_W-1:0] wr_lo;
    logic [SLOTS-1:0][SPM_ADDR_W-1:0] wr_hi;
    logic plane_bad;
    dv_cmd_chk_t chk;
    dv_footprint_t fp;

    bound_bad = 1'b0;
    for (int k = 0; k < SLOTS; k++) begin
      if (slot_s5[k].rd || slot_s5[k].wr) begin
        if (slot_s5[k].mem) begin
          bound_bad = bound_bad || (hi_s5[k][SLOT_HI_W-1:AXI_ADDR_W] != '0);
        end else begin
          bound_bad = bound_bad || (hi_s5[k] >= SPM_SIZE);
        end
      end
    end
    plane_bad = info_s5.plane.en && ((SLOT_PROD_W + 1)'(info_s5.plane.stride) < row_ext_s5);

    // Union of the scratchpad ranges on each side
    fp = '0;
    for (int k = 0; k < SLOTS; k++) begin
      rd_lo[k] = SPM_TOP;
      rd_hi[k] = '0;
      wr_lo[k] = SPM_TOP;
      wr_hi[k] = '0;
      if (slot_s5[k].rd && !slot_s5[k].mem) begin
        fp.spm_rd_en = 1'b1;
        rd_lo[k] = slot_s5[k].base[SPM_ADDR_W-1:0];
        rd_hi[k] = hi_s5[k][SPM_ADDR_W-1:0];
      end
      if (slot_s5[k].wr && !slot_s5[k].mem) begin
        fp.spm_wr_en = 1'b1;
        wr_lo[k] = slot_s5[k].base[SPM_ADDR_W-1:0];
        wr_hi[k] = hi_s5[k][SPM_ADDR_W-1:0];
      end
    end
    fp.spm_rd_lo = dv_cmd_min6(rd_lo);
    fp.spm_rd_hi = dv_cmd_max6(rd_hi);
    fp.spm_wr_lo = dv_cmd_min6(wr_lo);
    fp.spm_wr_hi = dv_cmd_max6(wr_hi);

    // System memory ranges come from slot 0 (DMA) or slot 4 (array results)
    if (slot_s5[0].mem && slot_s5[0].rd) begin
      fp.mem_rd_en = 1'b1;
      fp.mem_rd_lo = slot_s5[0].base;
      fp.mem_rd_hi = hi_s5[0][AXI_ADDR_W-1:0];
    end
    if (slot_s5[0].mem && slot_s5[0].wr) begin
      fp.mem_wr_en = 1'b1;
      fp.mem_wr_lo = slot_s5[0].base;
      fp.mem_wr_hi = hi_s5[0][AXI_ADDR_W-1:0];
    end else if (slot_s5[4].mem && slot_s5[4].wr) begin
      fp.mem_wr_en = 1'b1;
      fp.mem_wr_lo = slot_s5[4].base;
      fp.mem_wr_hi = hi_s5[4][AXI_ADDR_W-1:0];
    end

    // Convolutions claim the whole scratchpad
    if (info_s5.whole) begin
      fp.spm_rd_en = 1'b1;
      fp.spm_rd_lo = '0;
      fp.spm_rd_hi = SPM_TOP;
      fp.spm_wr_en = 1'b1;
      fp.spm_wr_lo = '0;
      fp.spm_wr_hi = SPM_TOP;
      fp.mem_wr_en = info_s5.whole_mem;
      fp.mem_wr_lo = '0;
      fp.mem_wr_hi = '1;
    end

    chk = info_s5.chk;
    chk.field = chk.field || bound_bad || plane_bad;

    entry_next_s6.desc = info_s5.desc;
    entry_next_s6.ring_index = info_s5.ring_index;
    entry_next_s6.resp = info_s5.resp;
    entry_next_s6.desc_class = info_s5.desc_class;
    entry_next_s6.target = info_s5.target;
    entry_next_s6.footprint = fp;
    if (chk.opcode) entry_next_s6.code = ERR_OPCODE;
    else if (chk.reserved) entry_next_s6.code = ERR_RESERVED;
    else if (chk.training) entry_next_s6.code = ERR_TRAINING;
    else if (chk.format) entry_next_s6.code = ERR_FORMAT;
    else if (chk.field) entry_next_s6.code = ERR_FIELD;
    else if (chk.align) entry_next_s6.code = ERR_ALIGN;
    else if (chk.length) entry_next_s6.code = ERR_JOB_LENGTH;
    else entry_next_s6.code = ERR_NONE;
  end

  always_ff @(posedge clk) begin
    if (ready_s6 && valid_s5) begin
      entry_s6 <= entry_next_s6;
    end
  end

endmodule

// Descriptor field checks and footprint slots

module dv_cmd_decode_check
  import dv_pkg::*;
  import dv_cmd_pkg::*;
#(
    parameter bit TRAINING = 1'b0
) (
    input logic [RING_LOG2_W-1:0] regs_dec_ring_log2,

    // Stage 1 descriptor
    input dv_desc_t                  desc_s1,
    input logic     [RING_IDX_W-1:0] ring_index_s1,
    input logic     [           1:0] resp_s1,

    // Stage 2 fields and slots
    output dv_cmd_info_t             info_next_s2,
    output dv_cmd_slot_t [SLOTS-1:0] slot_next_s2
);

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

  // Bytes of one stored row of a transposed BF16 operand, in whole 32-byte words
  function automatic logic [SLOT_TAIL_W-1:0] dv_cmd_trans_bytes(input logic [15:0] elems);
    return ((SLOT_TAIL_W'({elems, 1'b0}) + SLOT_TAIL_W'(31)) >> 5) << 5;
  endfunction

  // Bytes of the given number of compressed blocks, 16 stored elements each
  function automatic logic [SLOT_TAIL_W-1:0] dv_cmd_sparse_bytes(input logic [11:0] blocks,
                                                                 input dv_fmt_e fmt);
    case (fmt)
      FMT_E3M2, FMT_E2M3: return (SLOT_TAIL_W'(blocks) << 3) + (SLOT_TAIL_W'(blocks) << 2);
      FMT_E2M1: return SLOT_TAIL_W'(blocks) << 3;
      default: return SLOT_TAIL_W'(blocks) << 4;
    endcase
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
    slot.last_row = 1'b0;
    slot.base = base;
    slot.count = count;
    slot.stride = stride;
    slot.tail = tail;
    return slot;
  endfunction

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
    dv_desc_softmax_t smx;
    logic hdr_reserved;
    logic hdr_signal;
    logic is_load;
    logic [15:0] conv_channels;
    logic depthwise;
    logic [5:0] taps_m1;
    logic [15:0] conv_rows_m1;
    logic [11:0] conv_blocks;
    logic [SLOT_TAIL_W-1:0] weight_bytes;
    logic [11:0] gemm_blocks;
    logic [SLOT_TAIL_W-1:0] sparse_row_bytes;
    logic [SLOT_TAIL_W-1:0] sparse_tap_bytes;
    logic [4:0] taps_low;
    logic [4:0] tap_blocks_low;
    logic [4:0] sparse_row_pad;
    logic [SLOT_TAIL_W-1:0] conv_row_bytes;
    logic [SLOT_TAIL_W-1:0] conv_tail_bytes;
    logic [SPM_ADDR_W-1:0] gemm_idx_addr;
    logic [SPM_ADDR_W-1:0] gemm_idx_pitch;
    logic [SPM_ADDR_W-1:0] conv_idx_addr;
    logic [SPM_ADDR_W-1:0] conv_idx_pitch;
    logic [15:0] quant_lines;
    logic [15:0] quant_elems;
    logic [SLOT_TAIL_W-1:0] vec_row_bytes;
    logic [SLOT_TAIL_W-1:0] quant_blocks;
    logic [SLOT_TAIL_W-1:0] stats_words;
    logic [SLOT_TAIL_W-1:0] smx_row_bytes;
    logic [SLOT_TAIL_W-1:0] smx_dst_bytes;
    logic [SLOT_TAIL_W-1:0] smx_blocks;
    logic smx_mx;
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
    smx = dv_desc_softmax_t'(desc_s1);
    hdr_reserved = (hdr.reserved != '0) || (hdr.reserved_sem != '0);
    hdr_signal = hdr.signal_en || (hdr.signal_sem != '0);
    is_load = (hdr.opcode == OP_DMA_LD);
    depthwise = (hdr.opcode == OP_DWCONV);
    conv_channels = depthwise ? conv.c_in : conv.c_out;
    taps_m1 = (6'(conv.kernel_h_m1) + 6'd1) * (6'(conv.kernel_w_m1) + 6'd1) - 6'd1;
    conv_rows_m1 = depthwise ? 16'(taps_m1) : conv.c_out - 16'd1;
    conv_blocks = 12'((17'(conv.c_in) + 17'd31) >> 5);
    weight_bytes = dv_cmd_tap_bytes(conv_blocks, conv.fmt_b);

    // Compressed B rows and their indices
    gemm_blocks = 12'((17'(gemm.k) + 17'd31) >> 5);
    sparse_row_bytes = dv_cmd_sparse_bytes(gemm_blocks, gemm.fmt_b);
    sparse_tap_bytes = dv_cmd_sparse_bytes(conv_blocks, conv.fmt_b);

    // Pad a sparse weight row to whole words through the tail of its last tap. Only the
    // low 5 bits of taps * blocks * block bytes decide the pad.
    taps_low = (5'(conv.kernel_h_m1) + 5'd1) * (5'(conv.kernel_w_m1) + 5'd1);
    tap_blocks_low = taps_low * conv_blocks[4:0];
    sparse_row_pad = 5'd0 - 5'(dv_cmd_sparse_bytes(12'(tap_blocks_low), conv.fmt_b));
    conv_row_bytes = conv.sparse ? sparse_tap_bytes : weight_bytes;
    conv_tail_bytes = conv.sparse ? sparse_tap_bytes + SLOT_TAIL_W'(sparse_row_pad) : weight_bytes;
    gemm_idx_addr = {gemm.idx_addr_hi, gemm.idx_addr_lo};
    gemm_idx_pitch = {gemm.idx_pitch_hi, gemm.idx_pitch_lo};
    conv_idx_addr = {conv.idx_addr_hi, conv.idx_addr_lo};
    conv_idx_pitch = {conv.idx_pitch_hi, conv.idx_pitch_lo};
    quant_lines = quant.axis ? quant.cols : quant.rows;
    quant_elems = quant.axis ? quant.rows : quant.cols;
    vec_row_bytes = SLOT_TAIL_W'({vec.cols, 2'b00});
    quant_blocks = (SLOT_TAIL_W'(quant_elems) + SLOT_TAIL_W'(31)) >> 5;

    // One statistics vector in 32-byte words; rows has the same place in VEC and SOFTMAX
    stats_words = (SLOT_TAIL_W'(smx.rows) + SLOT_TAIL_W'(7)) >> 3;
    smx_mx = (smx.fmt != FMT_FP32);
    smx_row_bytes = SLOT_TAIL_W'({smx.cols, 2'b00});
    smx_blocks = (SLOT_TAIL_W'(smx.cols) + SLOT_TAIL_W'(31)) >> 5;
    smx_dst_bytes = smx_mx ? dv_cmd_pack_bytes(smx.cols, smx.fmt) : smx_row_bytes;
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
            (gemm.reserved_idx_pitch != '0) || (gemm.reserved_idx_addr != '0) ||
            (gemm.reserved_a_scale != '0) || (gemm.reserved_a != '0) ||
            (gemm.reserved_k != '0) || (gemm.reserved_mode != '0) || gemm.reserved_out_kind;
        info_next_s2.chk.training = !TRAINING && ((gemm.out_kind == OUT_MEM) ||
            (gemm.fmt_a == FMT_BF16) || (gemm.fmt_b == FMT_BF16) || gemm.trans_a || gemm.trans_b);
        info_next_s2.chk.format = dv_cmd_pair_bad(gemm.fmt_a, gemm.fmt_b) || (
            gemm.trans_a && (gemm.fmt_a != FMT_BF16)) || (gemm.trans_b && (gemm.fmt_b != FMT_BF16));

        // A sparse B excludes BF16 and transposed reads
        info_next_s2.chk.format = info_next_s2.chk.format || (gemm.sparse &&
            ((gemm.fmt_a == FMT_BF16) || (gemm.fmt_b == FMT_BF16) || gemm.trans_a || gemm.trans_b));
        info_next_s2.chk.field = (gemm.m == '0) || (gemm.n == '0) || (gemm.k == '0) ||
            (gemm.panel == '0) ||
            ((gemm.m > 16'd1) && (22'(gemm.out_pitch) < {4'd0, gemm.n, 2'b00})) ||
            (gemm.sparse && (gemm.n > 16'd1) && (SLOT_TAIL_W'(gemm.b_pitch) < sparse_row_bytes));
        info_next_s2.chk.align = (gemm.a_addr[4:0] != '0) || (gemm.b_addr[4:0] != '0) ||
            (gemm.out_addr[4:0] != '0) || (gemm.a_pitch[4:0] != '0) ||
            (gemm.b_pitch[4:0] != '0) || (gemm.out_pitch[4:0] != '0) ||
            ((gemm.out_kind == OUT_MEM) && (gemm.out_mem_addr[4:0] != '0)) ||
            (gemm.sparse && ((gemm_idx_addr[4:0] != '0) || (gemm_idx_pitch[4:0] != '0)));

        // A transposed operand is read as K stored rows of M or N elements
        slot_next_s2[0] = dv_cmd_slot(
          1'b1,
          1'b0,
          1'b0,
          64'(gemm.a_addr),
          gemm.trans_a ? gemm.k - 1'b1 : gemm.m - 1'b1,
          32'(gemm.a_pitch),
          gemm.trans_a ? dv_cmd_trans_bytes(
            gemm.m
          ) : dv_cmd_row_bytes(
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
          gemm.trans_b ? gemm.k - 1'b1 : gemm.n - 1'b1,
          32'(gemm.b_pitch),
          gemm.sparse ? (sparse_row_bytes + SLOT_TAIL_W'(31)) & ~SLOT_TAIL_W'(31) :
          gemm.trans_b ? dv_cmd_trans_bytes(
            gemm.n
          ) : dv_cmd_row_bytes(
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
        slot_next_s2[INDEX_SLOT] = dv_cmd_slot(
          gemm.sparse,
          1'b0,
          1'b0,
          64'(gemm_idx_addr),
          gemm.n - 1'b1,
          32'(gemm_idx_pitch),
          SLOT_TAIL_W'({
            gemm_blocks, 2'b00
          })
        );
      end

      OP_CONV, OP_DWCONV: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_ARRAY;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq ||
            (conv.reserved_out_pitch != '0) || (conv.reserved_w_pitch != '0) ||
            (conv.reserved_pixel_pitch != '0) || (conv.reserved_out != '0) ||
            (conv.reserved_idx_pitch != '0) || (conv.reserved_idx_addr != '0) ||
            conv.reserved_pad || conv.reserved_stride ||
            conv.reserved_kernel_w || conv.reserved_kernel_h ||
            (conv.reserved_panel != '0) || conv.reserved_out_kind;
        info_next_s2.chk.training = !TRAINING && ((conv.out_kind == OUT_MEM) ||
            (conv.fmt_a == FMT_BF16) || (conv.fmt_b == FMT_BF16));
        info_next_s2.chk.format = dv_cmd_pair_bad(conv.fmt_a, conv.fmt_b) ||
            (conv.sparse && ((conv.fmt_a == FMT_BF16) || (conv.fmt_b == FMT_BF16)));
        info_next_s2.chk.field = (conv.sparse && depthwise) || (conv.c_in == '0) || (conv.c_out == '0) ||
            ((hdr.opcode == OP_DWCONV) && (conv.c_out != conv.c_in)) || (conv.in_h == '0) ||
            (conv.in_w == '0) || (conv.out_h == '0) || (conv.out_w == '0) ||
            (conv.stride_m1 > 3'd3) || (conv.kernel_h_m1 > 3'd6) || (conv.kernel_w_m1 > 3'd6) ||
            (((conv.out_h > 16'd1) || (conv.out_w > 16'd1)) &&
             (22'(conv.out_pitch) < {4'd0, conv_channels, 2'b00}));
        info_next_s2.chk.align = (conv.ifm_addr[4:0] != '0) || (conv.w_addr[4:0] != '0) ||
            (conv.out_addr[4:0] != '0) || (conv.pixel_pitch[4:0] != '0) ||
            (conv.w_pitch[4:0] != '0) || (conv.out_pitch[4:0] != '0) ||
            ((conv.out_kind == OUT_MEM) && (conv.out_mem_addr[4:0] != '0)) ||
            (conv.sparse && ((conv_idx_addr[4:0] != '0) || (conv_idx_pitch[4:0] != '0)));

        // A sparse weight row holds its taps' compressed blocks back to back, so its extent
        // against the pitch goes through the range stages
        info_next_s2.plane.en = conv.sparse && !depthwise && (conv.c_out > 16'd1);
        info_next_s2.plane.taps = 1'b1;
        info_next_s2.plane.stride = 32'(conv.w_pitch);
        info_next_s2.plane.bytes = SPM_ADDR_W'(sparse_tap_bytes);

        // Weights and scales; a CONV row adds the product of its taps through the paired slot
        slot_next_s2[0] = dv_cmd_slot(1'b1, 1'b0, 1'b0, 64'(conv.w_addr), conv_rows_m1,
                                      32'(conv.w_pitch), conv_tail_bytes);
        slot_next_s2[0].pair = !depthwise;
        slot_next_s2[1] = dv_cmd_slot(1'b0, 1'b0, 1'b0, '0, 16'(taps_m1), 32'(conv_row_bytes), '0);
        slot_next_s2[2] = dv_cmd_slot(
          conv.fmt_b != FMT_BF16,
          1'b0,
          1'b0,
          64'(conv.w_scale_addr),
          conv_rows_m1,
          32'(conv.w_scale_pitch),
          SLOT_TAIL_W'(conv_blocks)
        );
        slot_next_s2[2].pair = !depthwise;
        slot_next_s2[3] = dv_cmd_slot(1'b0, 1'b0, 1'b0, '0, 16'(taps_m1), 32'(conv_blocks), '0);

        // Indices of every weight row, 4 bytes per block, with the taps added from slot 3
        slot_next_s2[INDEX_SLOT] = dv_cmd_slot(
          conv.sparse,
          1'b0,
          1'b0,
          64'(conv_idx_addr),
          conv_rows_m1,
          32'(conv_idx_pitch),
          SLOT_TAIL_W'({
            conv_blocks, 2'b00
          })
        );
        slot_next_s2[INDEX_SLOT].pair = !depthwise;

        // Results and partial sums span every output pixel, which the pixel path counts
        info_next_s2.pixels = 1'b1;
        slot_next_s2[PIXEL_SLOT] = dv_cmd_slot(
          1'b0,
          1'b1,
          conv.out_kind == OUT_MEM,
          (conv.out_kind == OUT_MEM) ? conv.out_mem_addr : 64'(conv.out_addr),
          '0,
          '0,
          SLOT_TAIL_W'({
            conv_channels, 2'b00
          })
        );
        slot_next_s2[PARTIAL_SLOT] = dv_cmd_slot(
          conv.acc == ACC_LOAD,
          1'b0,
          1'b0,
          64'(conv.out_addr),
          '0,
          '0,
          SLOT_TAIL_W'({
            conv_channels, 2'b00
          })
        );
      end

      OP_VEC: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_VQ;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq || (vec.reserved != '0) ||
            (vec.reserved_dst_pitch != '0) || (vec.reserved_src_pitch != '0) ||
            (vec.reserved_dst != '0) || (vec.reserved_src != '0) ||
            (vec.reserved_mode != '0) || (vec.reserved_ops != '0) ||
            (vec.ops.scale && (vec.reserved_scale != '0)) ||
            (vec.ops.bias && (vec.reserved_bias != '0)) ||
            (vec.ops.residual && ((vec.reserved_res != '0) || (vec.reserved_res_pitch != '0))) ||
            ((vec.rowscale != ROWSCALE_NONE) && (vec.reserved_stats != '0));
        info_next_s2.chk.field = (vec.rows == '0) || (vec.cols == '0) ||
            (vec.ops.relu && vec.ops.gelu) || (vec.rowscale == dv_rowscale_e'(2'd3)) ||
            (vec.flag_mode == dv_flag_mode_e'(2'd3)) ||
            ((vec.rows > 16'd1) && (22'(vec.dst_pitch) < {4'd0, vec.cols, 2'b00}));
        info_next_s2.chk.align = (vec.src_addr[4:0] != '0) || (vec.dst_addr[4:0] != '0) ||
            (vec.src_pitch[4:0] != '0) || (vec.dst_pitch[4:0] != '0) ||
            (vec.ops.scale && (vec.scale_addr[4:0] != '0)) ||
            (vec.ops.bias && (vec.bias_addr[4:0] != '0)) ||
            (vec.ops.residual && ((vec.res_addr[4:0] != '0) || (vec.res_pitch[4:0] != '0))) ||
            ((vec.rowscale != ROWSCALE_NONE) && (vec.stats_addr[4:0] != '0));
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

        // The row factors are the last of two (alpha) or three (recip) vectors of the statistics
        slot_next_s2[LAST_ROW_SLOT] = dv_cmd_slot(
          vec.rowscale != ROWSCALE_NONE,
          1'b0,
          1'b0,
          64'(vec.stats_addr),
          (vec.rowscale == ROWSCALE_RECIP) ? 16'd3 : 16'd2,
          32'(stats_words << 5),
          SLOT_TAIL_W'({
            vec.rows, 2'b00
          })
        );
        slot_next_s2[LAST_ROW_SLOT].last_row = 1'b1;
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

      OP_SOFTMAX: begin
        info_next_s2.desc_class = CLASS_ENGINE;
        info_next_s2.target = QUEUE_VQ;
        info_next_s2.chk.reserved = hdr_reserved || hdr.irq || (smx.reserved != '0) ||
            (smx.reserved_stats != '0) || (smx.reserved_scale_pitch != '0) ||
            (smx.reserved_dst_pitch != '0) || (smx.reserved_src_pitch != '0) ||
            (smx.reserved_scale != '0) || (smx.reserved_dst != '0) ||
            (smx.reserved_src != '0) || (smx.reserved_mode != '0) ||
            (smx.reserved_flags != '0) || (smx.reserved_round != '0) || smx.reserved_fmt;
        info_next_s2.chk.training = !TRAINING && (smx.round == ROUND_SR);
        info_next_s2.chk.format = (smx.fmt == FMT_BF16) || (smx.fmt > FMT_FP32);
        info_next_s2.chk.field = (smx.rows == '0) || (smx.cols == '0) ||
            (smx.flag_mode == dv_flag_mode_e'(2'd3)) || (smx.scale[30:23] == 8'hFF) ||
            ((smx.rows > 16'd1) && ((SLOT_TAIL_W'(smx.dst_pitch) < smx_dst_bytes) ||
            (smx_mx && (SLOT_TAIL_W'(smx.scale_pitch) < smx_blocks))));
        info_next_s2.chk.align = (smx.src_addr[4:0] != '0) || (smx.src_pitch[4:0] != '0) ||
            (smx.dst_addr[4:0] != '0) || (smx.dst_pitch[4:0] != '0) ||
            (smx.stats_addr[4:0] != '0);
        info_next_s2.stats = 1'b1;
        slot_next_s2[0] = dv_cmd_slot(1'b1, 1'b0, 1'b0, 64'(smx.src_addr), smx.rows - 1'b1,
                                      32'(smx.src_pitch), smx_row_bytes);
        slot_next_s2[1] = dv_cmd_slot(1'b0, 1'b1, 1'b0, 64'(smx.dst_addr), smx.rows - 1'b1,
                                      32'(smx.dst_pitch), smx_dst_bytes);
        slot_next_s2[2] = dv_cmd_slot(1'b0, smx_mx, 1'b0, 64'(smx.scale_addr), smx.rows - 1'b1,
                                      32'(smx.scale_pitch), smx_blocks);

        // The statistics are read and written, also with init. The slot ends at the last byte
        // written, 4 * rows into the last vector, and the footprint at the end of that word.
        slot_next_s2[STATS_SLOT] = dv_cmd_slot(
          1'b1,
          1'b1,
          1'b0,
          64'(smx.stats_addr),
          16'd3,
          32'(stats_words << 5),
          SLOT_TAIL_W'({
            smx.rows, 2'b00
          })
        );
      end

      default: begin
        info_next_s2.chk.opcode = 1'b1;
      end
    endcase
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule

// Command processor cover points

module dv_cmd_cover
  import dv_pkg::*;
  import dv_cmd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     dec_job_valid,
    input logic                     job_dec_ready,
    input dv_cmd_dec_t              dec_job_entry,
    input logic        [QUEUES-1:0] queue_job_ready,
    input logic                     job_regs_err_valid,
    input dv_cmd_err_t              job_regs_err
);

  dv_desc_gemm_t gemm;
  dv_opcode_e opcode;
  logic [7:0] pair;
  logic taken;
  logic queue_full;
  logic sparse_taken;
  logic [3:0] sparse_point;

  assign gemm = dv_desc_gemm_t'(dec_job_entry.desc);
  assign opcode = gemm.hdr.opcode;
  assign pair = {gemm.fmt_a, gemm.fmt_b};
  assign taken = dec_job_valid && job_dec_ready;
  // Sparse GEMM, CONV or DWCONV by kind and outcome; the sparse bit has one place in all three
  assign sparse_taken = taken && gemm.sparse &&
      (opcode inside {OP_GEMM, OP_CONV, OP_DWCONV}) &&
      (dec_job_entry.code inside {ERR_NONE, ERR_FORMAT, ERR_FIELD, ERR_ALIGN});
  always_comb begin
    sparse_point[3:2] = (opcode == OP_GEMM) ? 2'd0 : (opcode == OP_CONV) ? 2'd1 : 2'd2;
    case (dec_job_entry.code)
      ERR_FORMAT: sparse_point[1:0] = 2'd1;
      ERR_FIELD: sparse_point[1:0] = 2'd2;
      ERR_ALIGN: sparse_point[1:0] = 2'd3;
      default: sparse_point[1:0] = 2'd0;
    endcase
  end

  assign queue_full = dec_job_valid && (dec_job_entry.desc_class inside {CLASS_WAIT, CLASS_ENGINE}) &&
      !queue_job_ready[dec_job_entry.target];

  // Descriptor kinds taken from the ring
  covergroup cg_cmd_kind;
    cp_opcode: coverpoint opcode {
      bins job = {OP_JOB};
      bins signal = {OP_SIGNAL};
      bins wait_sem = {OP_WAIT};
      bins dma_ld = {OP_DMA_LD};
      bins dma_st = {OP_DMA_ST};
      bins gemm = {OP_GEMM};
      bins conv = {OP_CONV};
      bins dwconv = {OP_DWCONV};
      bins vec = {OP_VEC};
      bins quant = {OP_QUANT};
      bins softmax = {OP_SOFTMAX};
    }
  endgroup

  // Error codes as logged
  covergroup cg_cmd_error;
    cp_code: coverpoint job_regs_err.code {
      bins opcode = {ERR_OPCODE};
      bins reserved = {ERR_RESERVED};
      bins format = {ERR_FORMAT};
      bins field = {ERR_FIELD};
      bins align = {ERR_ALIGN};
      bins training = {ERR_TRAINING};
      bins placement = {ERR_PLACEMENT};
      bins dma_rd_slverr = {ERR_DMA_RD_SLVERR};
      bins dma_rd_decerr = {ERR_DMA_RD_DECERR};
      bins dma_wr_slverr = {ERR_DMA_WR_SLVERR};
      bins dma_wr_decerr = {ERR_DMA_WR_DECERR};
      bins out_wr_slverr = {ERR_OUT_WR_SLVERR};
      bins out_wr_decerr = {ERR_OUT_WR_DECERR};
      bins fetch_slverr = {ERR_FETCH_SLVERR};
      bins fetch_decerr = {ERR_FETCH_DECERR};
      bins record_slverr = {ERR_RECORD_SLVERR};
      bins record_decerr = {ERR_RECORD_DECERR};
      bins sem_overflow = {ERR_SEM_OVERFLOW};
      bins watchdog = {ERR_WATCHDOG};
      bins fp_trap = {ERR_FP_TRAP};
      bins job_length = {ERR_JOB_LENGTH};
      bins job_no_signal = {ERR_JOB_NO_SIGNAL};
    }
  endgroup

  // Element format pairs of legal GEMMs, A format in the high nibble
  covergroup cg_cmd_format_pair;
    cp_pair: coverpoint pair {
      bins mxint8_mxint8 = {8'h00};
      bins e5m2_e5m2 = {8'h11};
      bins e5m2_e4m3 = {8'h12};
      bins e5m2_e3m2 = {8'h13};
      bins e5m2_e2m3 = {8'h14};
      bins e5m2_e2m1 = {8'h15};
      bins e4m3_e5m2 = {8'h21};
      bins e4m3_e4m3 = {8'h22};
      bins e4m3_e3m2 = {8'h23};
      bins e4m3_e2m3 = {8'h24};
      bins e4m3_e2m1 = {8'h25};
      bins e3m2_e5m2 = {8'h31};
      bins e3m2_e4m3 = {8'h32};
      bins e3m2_e3m2 = {8'h33};
      bins e3m2_e2m3 = {8'h34};
      bins e3m2_e2m1 = {8'h35};
      bins e2m3_e5m2 = {8'h41};
      bins e2m3_e4m3 = {8'h42};
      bins e2m3_e3m2 = {8'h43};
      bins e2m3_e2m3 = {8'h44};
      bins e2m3_e2m1 = {8'h45};
      bins e2m1_e5m2 = {8'h51};
      bins e2m1_e4m3 = {8'h52};
      bins e2m1_e3m2 = {8'h53};
      bins e2m1_e2m3 = {8'h54};
      bins e2m1_e2m1 = {8'h55};
      bins bf16_bf16 = {8'h66};
    }
  endgroup

  // Sparse descriptors, legal or refused by each of their rules
  covergroup cg_cmd_sparse;
    cp_point: coverpoint sparse_point {
      bins gemm_legal = {4'h0};
      bins gemm_format = {4'h1};
      bins gemm_field = {4'h2};
      bins gemm_align = {4'h3};
      bins conv_legal = {4'h4};
      bins conv_format = {4'h5};
      bins conv_field = {4'h6};
      bins conv_align = {4'h7};
      bins dwconv_field = {4'hA};
    }
  endgroup

  // Compressed block sizes of legal sparse descriptors
  covergroup cg_cmd_sparse_block;
    cp_block: coverpoint gemm.fmt_b {
      bins bytes16 = {FMT_MXINT8, FMT_E5M2, FMT_E4M3};
      bins bytes12 = {FMT_E3M2, FMT_E2M3};
      bins bytes8 = {FMT_E2M1};
    }
  endgroup

  // A full queue holding up dispatch
  covergroup cg_cmd_queue_full;
    cp_queue: coverpoint dec_job_entry.target {
      bins dma = {QUEUE_DMA}; bins array = {QUEUE_ARRAY}; bins vq = {QUEUE_VQ};
    }
  endgroup

  cg_cmd_kind kind_cover = new();
  cg_cmd_error error_cover = new();
  cg_cmd_format_pair pair_cover = new();
  cg_cmd_queue_full full_cover = new();
  cg_cmd_sparse sparse_cover = new();
  cg_cmd_sparse_block block_cover = new();

  // Sample on the events
  always @(posedge clk) begin
    if (rst_n) begin
      if (taken) kind_cover.sample();
      if (job_regs_err_valid) error_cover.sample();
      if (taken && (opcode == OP_GEMM) && (dec_job_entry.code == ERR_NONE)) pair_cover.sample();
      if (queue_full) full_cover.sample();
      if (sparse_taken) sparse_cover.sample();
      if (sparse_taken && (dec_job_entry.code == ERR_NONE)) block_cover.sample();
    end
  end

endmodule

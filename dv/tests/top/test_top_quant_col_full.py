"""Column quantizer tile buffers under bank contention"""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import encode as enc
from model import formats as fm
from model.errors import STATUS_OK
from tb.axi_memory import MemoryConfig
from tb.clocking import next_active
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from test_top import record_addr
from test_top_cover import operand_loads

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000

# Scratchpad layout, 32 KiB in the reduced build
SPM_A = 0x0000
SPM_B = 0x0C00
SPM_GEMM_OUT = 0x1D00
SPM_SOURCE = 0x2000
SPM_DEST = 0x3400
SPM_END = 0x7400

# Element rows start on 512-byte boundaries, which with 4 banks all map to
# bank 0, and the scale bytes 7 words further on map there too. Scale bytes
# and FP6 element rows are partial writes, so the writes of each column meet
# in one bank and the tiles drain slower than they fill. The GEMM reads the
# same banks meanwhile, which delays the tile fills as well.
DEST_PITCH = 512
SCALE_OFFSET = 0xE0
GEMM_K = 512
GEMM_N = 8

# Per job: source rows, cols and pitch, then QUANTs as (format, rows, first column, cols, round)
JOBS = (
    (64, 16, 64, ((fm.FMT_E4M3, 64, 0, 16, enc.ROUND_RNE), (fm.FMT_E2M1, 40, 0, 16, enc.ROUND_RNE))),
    (32, 40, 160, ((fm.FMT_E3M2, 32, 0, 24, enc.ROUND_RNE), (fm.FMT_MXINT8, 32, 24, 8, enc.ROUND_RNE))),
    (80, 12, 64, ((fm.FMT_E2M3, 80, 0, 12, enc.ROUND_RNE), (fm.FMT_E5M2, 80, 0, 8, enc.ROUND_SR))),
)

BLOCK_BYTES = {fm.FMT_MXINT8: 32, fm.FMT_E5M2: 32, fm.FMT_E4M3: 32, fm.FMT_E3M2: 24, fm.FMT_E2M3: 24, fm.FMT_E2M1: 16}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


class TileMonitor:
    """Cycles in which both column tiles of the quantizer are full."""

    def __init__(self, dut):
        self.checker = dut.u_vq.g_col.u_col.u_dv_quant_col_checker
        self.both_full = 0
        self.task = cocotb.start_soon(self.watch(dut.clk))

    async def watch(self, clock):
        tiles = self.checker.tile_full
        await FallingEdge(clock)
        while True:
            full = tiles.value
            if full.is_resolvable and int(full) == 0b11:
                self.both_full += 1
                await FallingEdge(clock)
            else:
                await next_active(clock, (tiles,))


def column_quants(specs, src_pitch):
    quants = []
    dest = SPM_DEST
    for fmt, rows, first, cols, rounding in specs:
        blocks = -(-rows // 32)
        expect(blocks * BLOCK_BYTES[fmt] <= SCALE_OFFSET, "element rows run into the scale bytes")
        quants.append(enc.Quant(fmt=fmt, axis=enc.AXIS_COL, round=rounding, flag_mode=enc.FLAGS_STICKY, rows=rows, cols=cols,
                                src_addr=SPM_SOURCE + 4 * first, dst_addr=dest, scale_addr=dest + SCALE_OFFSET, src_pitch=src_pitch,
                                dst_pitch=DEST_PITCH, scale_pitch=DEST_PITCH, **enc.signal_fields(3)))
        dest += cols * DEST_PITCH
    expect(dest <= SPM_END, "QUANT results overrun the scratchpad")
    return quants


@cocotb.test()
async def quant_col_full(dut):
    """Column-axis QUANTs beside a GEMM that streams its operands from the same banks, with no semaphore between them."""
    env = Env(dut, config=MemoryConfig.stalls(0.0, read_latency=20, write_latency=20, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    tiles = TileMonitor(dut)

    for job, (rows, cols, src_pitch, specs) in enumerate(JOBS, start=1):
        base = SOURCE + 0x100000 * job

        # Load GEMM operands and the FP32 source
        loads_a, scales_a = operand_loads(env, model, rng, base, SPM_A, GEMM_K, 4, sem=1)
        loads_b, scales_b = operand_loads(env, model, rng, base + 0x20000, SPM_B, GEMM_K, GEMM_N, sem=1)
        table = np.zeros((rows, src_pitch // 4), dtype=np.float32)
        table[:, :cols] = (rng.standard_normal((rows, cols)) * rng.choice([0.01, 1.0, 300.0], (1, cols))).astype(np.float32)
        source = table.tobytes()
        env.load(model, base + 0x40000, source)
        loads = loads_a + loads_b + [dma_load(base + 0x40000, SPM_SOURCE, len(source), sem=4)]

        # Run the GEMM and the QUANTs side by side, each after its own loads
        gemm = enc.Gemm(fmt_a=0, fmt_b=0, m=4, n=GEMM_N, k=GEMM_K, a_addr=SPM_A, a_pitch=GEMM_K, a_scale_addr=scales_a,
                        a_scale_pitch=GEMM_K // 32, b_addr=SPM_B, b_pitch=GEMM_K, b_scale_addr=scales_b, b_scale_pitch=GEMM_K // 32,
                        out_addr=SPM_GEMM_OUT, out_pitch=4 * GEMM_N, panel=1, **enc.signal_fields(2))
        quants = column_quants(specs, src_pitch)
        body = loads + [wait(enc.QUEUE_ARRAY, 1, len(loads) - 1), wait(enc.QUEUE_VQ, 4, 1), gemm] + quants

        # Store the GEMM result and every QUANT's elements and scales
        body += [
            wait(enc.QUEUE_DMA, 2, 1),
            dma_store(SPM_GEMM_OUT, DEST + 0x100000 * job, 4 * 4 * GEMM_N),
            wait(enc.QUEUE_DMA, 3, len(quants)),
            dma_store(SPM_DEST, DEST + 0x100000 * job + 0x1000, SPM_END - SPM_DEST),
        ]
        ring.add_job(job, body, record_addr(job), seed=int(rng.integers(1, 1 << 32)), irq=int(job == len(JOBS)))
        shapes = ", ".join(f"{rows_q}x{cols_q} fmt {fmt}" for fmt, rows_q, _, cols_q, _ in specs)
        dut._log.info("job %d: GEMM 4x%d K=%d beside column QUANTs %s", job, GEMM_N, GEMM_K, shapes)

    results = await env.run(ring, model, use_irq=True, max_cycles=200_000)
    tiles.task.cancel()
    expect(all(result.status == STATUS_OK for result in results), "a job does not finish OK in the model")
    dut._log.info("cycles with both column tiles full: %d", tiles.both_full)
    expect(tiles.both_full > 0, "both column tiles were never full at once")

"""Top-level tests of the training features"""

import time

import cocotb
import numpy as np

from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model.errors import (
    ERR_ALIGN,
    ERR_DMA_RD_SLVERR,
    ERR_FIELD,
    ERR_FORMAT,
    ERR_OUT_WR_DECERR,
    ERR_OUT_WR_SLVERR,
    ERR_TRAINING,
    STATUS_ABORTED,
    STATUS_OK,
)
from model.memory import RESP_DECERR, RESP_SLVERR
from model.npu import Npu
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, dma_load, wait
from test_top import check_abort_reported, record_addr
from test_top_ext import (
    ConvCase,
    QuantPlan,
    Stage,
    check_gemm_bound,
    check_quant,
    clean_job,
    dequantize,
    fp32_table,
    garbage,
    legal_conv,
    place_rows,
    read_fp32,
    refuse_each,
    words,
)

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
BF16_NAN = 0x7FC1

SETTINGS = {
    "transpose": MemoryConfig.stalls(0.2, read_latency=70, read_jitter=30, write_latency=40, in_order=False),
    "chain": (
        MemoryConfig.stalls(0.3, read_latency=120, read_jitter=60, write_latency=80, in_order=False),
        MemoryConfig.stalls(0.1, read_latency=20, read_jitter=5, write_latency=5),
    ),
    "conv": MemoryConfig.stalls(0.25, read_latency=90, read_jitter=40, write_latency=60, in_order=False),
    "errors": MemoryConfig.stalls(0.2, read_latency=50, read_jitter=20, write_latency=30, in_order=False),
    "rejects": MemoryConfig.stalls(0.2, read_latency=30, write_latency=10),
}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def new_model(env):
    """A model with the build's array size, which orders the result stores of out=mem tiles."""
    return Npu(training=bool(env.training), spm_bytes=env.spm_bytes, rows=env.rows, cols=env.cols)


async def start_training(dut, config):
    """The started testbench of the training build, a random generator on its seed and a model."""
    env = Env(dut, config=config)
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    return env, np.random.default_rng(env.seed), new_model(env)


def pad_to(values, multiple):
    """Zero columns up to a multiple, as the bound wants whole blocks."""
    values = np.asarray(values, dtype=np.float64)
    extra = -values.shape[1] % multiple
    return np.pad(values, ((0, 0), (0, extra)))


def drain_bursts(env, lo, hi):
    """(address, strobe) of every single-beat ID 33 burst in [lo, hi), checking the beat count."""
    seen = []
    for burst in env.mem.writes:
        if burst.ident != 33 or not lo <= burst.addr < hi:
            continue
        expect(burst.beats == 1 and len(burst.strobes) == 1, f"result burst at 0x{burst.addr:x} has {burst.beats} beats")
        seen.append((burst.addr, burst.strobes[0]))
    return sorted(seen)


def expected_drain(env, base, pitch, rows, cols, panel=1):
    """(address, strobe) of every tile row of a result of rows x cols stored at base."""
    out = []
    for row, first, count in model_gemm.tile_rows(rows, cols, panel, env.rows, env.cols):
        addr = base + row * pitch + 4 * first
        out.append((addr, ((1 << 4 * count) - 1) << addr % 64))
    return sorted(out)


def check_drain(env, label, base, pitch, rows, cols, panel=1):
    seen = drain_bursts(env, base, base + rows * pitch)
    want = expected_drain(env, base, pitch, rows, cols, panel)
    if seen != want:
        missing = [f"0x{a:x}/0x{s:x}" for a, s in want if (a, s) not in seen][:4]
        extra = [f"0x{a:x}/0x{s:x}" for a, s in seen if (a, s) not in want][:4]
        raise TestFailure(f"{label}: {len(seen)} result bursts on ID 33, expected {len(want)}; missing {missing}, unexpected {extra}")
    return len(seen)


# BF16 operands, stored row by row or transposed


class Bf16:
    """A BF16 operand of rows x K, and its image in either layout."""

    def __init__(self, values):
        values = np.asarray(values, dtype=np.float32)
        self.rows, self.k = values.shape
        self.codes = fm.encode_elements(fm.FMT_BF16, fm.round_to_format(fm.FMT_BF16, values)).reshape(values.shape).astype(np.int64)
        self.values = dequantize(fm.FMT_BF16, self.codes)

    @classmethod
    def random(cls, rng, rows, k, spread=1.0):
        return cls(rng.standard_normal((rows, k)) * spread)

    def transposed(self):
        return Bf16(self.values.T)

    def image(self, rng, transposed, pitch=None):
        """(bytes, pitch): row-major rows with NaN codes past K, or K stored rows with NaN past element rows - 1 and after row K - 1."""
        if not transposed:
            padded = 4 * -(-self.k // 4)
            codes = np.full((self.rows, padded), BF16_NAN, dtype=np.int64)
            codes[:, : self.k] = self.codes
            pitch = model_gemm.row_read_bytes(fm.FMT_BF16, self.k) + 32 * int(rng.integers(0, 2))
            return place_rows(rng, fm.FMT_BF16, codes, pitch, pitch), pitch
        read = model_gemm.transposed_read_bytes(self.rows)
        pitch = pitch or read + 32 * int(rng.integers(0, 2))
        extra = 2
        image = garbage(rng, (self.k + extra - 1) * pitch + read)
        for step in range(self.k + extra):
            column = self.codes[:, step] if step < self.k else np.full(self.rows, BF16_NAN)
            image[step * pitch : step * pitch + 2 * self.rows] = column.astype("<u2").tobytes()
            tail = step * pitch + 2 * self.rows
            if tail + 2 <= step * pitch + read:
                image[tail : tail + 2] = BF16_NAN.to_bytes(2, "little")
        return image, pitch

    def part(self, first, count):
        return pad_to(self.values[:, first : first + count], 4)


def bf16_gemm(a, b, m, n, k, out_addr, out_pitch, acc=0, out_mem=None, sem=None, panel=1):
    """GEMM of two placed BF16 operands, each (address, pitch, transposed)."""
    signal = enc.signal_fields(sem) if sem is not None else {}
    return enc.Gemm(fmt_a=fm.FMT_BF16, fmt_b=fm.FMT_BF16, acc=acc, out_kind=int(out_mem is not None), panel=panel, trans_a=int(a[2]),
                    trans_b=int(b[2]), m=m, n=n, k=k, a_addr=a[0], a_pitch=a[1], b_addr=b[0], b_pitch=b[1], out_addr=out_addr,
                    out_pitch=out_pitch, out_mem_addr=out_mem or 0, **signal)


def advance(placed, first):
    """The placed operand from element first of K on."""
    addr, pitch, transposed = placed
    return (addr + first * pitch, pitch, transposed) if transposed else (addr + 2 * first, pitch, transposed)


class TransposeCase:
    """One job: a transposed BF16 GEMM over all of K, as a K split with acc=load, and to system memory."""

    def __init__(self, env, model, rng, number, m, n, k, trans_a, trans_b, split=None, panel=1, pitch=None):
        self.m, self.n, self.k, self.split = m, n, k, split
        self.label = f"BF16 M={m} N={n} K={k}{' A transposed' if trans_a else ''}{' B transposed' if trans_b else ''}{f' split at {split}' if split else ''}"
        stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
        self.a = Bf16.random(rng, m, k, spread=2.0)
        self.b = Bf16.random(rng, n, k)
        placed = []
        for operand, transposed in ((self.a, trans_a), (self.b, trans_b)):
            image, stored_pitch = operand.image(rng, transposed, pitch if transposed else None)
            placed.append((stage.put(image), stored_pitch, transposed))
        a, b = placed
        if pitch:
            self.label += f", stored rows {pitch} bytes apart"
        self.out_pitch = words(4 * n) + 32 * int(rng.integers(0, 2))
        size = m * self.out_pitch
        c_full = stage.take(size)
        full_store, self.full_at = stage.store(c_full, size)
        self.mem_at = stage.dest.take(size, 64)
        self.panel = panel
        body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY)]
        body.append(bf16_gemm(a, b, m, n, k, c_full, self.out_pitch, sem=2, panel=panel))
        body.append(bf16_gemm(a, b, m, n, k, c_full, self.out_pitch, out_mem=self.mem_at, panel=panel))
        tail = [wait(enc.QUEUE_DMA, 2, 1), full_store]
        if split:
            c_split = stage.take(size)
            part_store, self.part_at = stage.store(c_split, size, sem=4)
            split_store, self.split_at = stage.store(c_split, size)
            body += [bf16_gemm(a, b, m, n, split, c_split, self.out_pitch, sem=3, panel=panel), wait(enc.QUEUE_DMA, 3, 1), part_store,
                     wait(enc.QUEUE_ARRAY, 4, 1),
                     bf16_gemm(advance(a, split), advance(b, split), m, n, k - split, c_split, self.out_pitch, acc=1, sem=5, panel=panel)]
            tail += [wait(enc.QUEUE_DMA, 5, 1), split_store]
        self.body = body + tail

    def check(self, env):
        read = lambda addr: read_fp32(env, addr, self.m, self.n, self.out_pitch)
        a, b = self.a.part(0, self.k), self.b.part(0, self.k)
        full = read(self.full_at)
        checked = check_gemm_bound(f"{self.label} full K", 6, 6, full, a, b)
        checked += check_gemm_bound(f"{self.label} out=mem", 6, 6, read(self.mem_at), a, b)
        expect(np.array_equal(full.view(np.uint32), read(self.mem_at).view(np.uint32)), f"{self.label}: out=mem result differs from the scratchpad result")
        check_drain(env, self.label, self.mem_at, self.out_pitch, self.m, self.n, self.panel)
        if self.split:
            part = read(self.part_at)
            checked += check_gemm_bound(f"{self.label} first part", 6, 6, part, self.a.part(0, self.split), self.b.part(0, self.split))
            checked += check_gemm_bound(f"{self.label} second part", 6, 6, read(self.split_at), self.a.part(self.split, self.k), self.b.part(self.split, self.k), init=part)
        results = 4 if self.split else 2
        expect(checked == results * self.m * self.n, f"{self.label}: {results * self.m * self.n - checked} outputs are not finite")
        return checked


TRANSPOSE_CASES = (
    dict(m=19, n=11, k=45, trans_a=1, trans_b=0, split=16),
    dict(m=6, n=13, k=70, trans_a=0, trans_b=1, split=32),
    dict(m=21, n=5, k=7, trans_a=1, trans_b=1),
    dict(m=10, n=9, k=37, trans_a=1, trans_b=1, split=16, panel=2),
    dict(m=3, n=17, k=130, trans_a=0, trans_b=1, panel=3),
    # A pitch of 992 bytes puts 16 consecutive stored rows in one bank
    dict(m=9, n=6, k=24, trans_a=1, trans_b=0, pitch=992),
    dict(m=5, n=7, k=20, trans_a=0, trans_b=1, split=16, pitch=1056),
)


def transposed_rejects(env):
    """(label, descriptor, error) of transposed GEMMs that the training build refuses."""
    spm = env.spm_bytes
    base = dict(m=4, n=4, k=40, a_addr=0, b_addr=0x1000, out_addr=0x2000, a_pitch=32, b_pitch=32, out_pitch=32)
    gemm = lambda **fields: enc.Gemm(**(dict(fmt_a=6, fmt_b=6, trans_a=1) | base | fields))
    return (
        ("A transposed in E4M3", gemm(fmt_a=2, fmt_b=2, a_scale_addr=0x3000, b_scale_addr=0x3100, a_scale_pitch=1, b_scale_pitch=1), ERR_FORMAT),
        ("B transposed in E2M1", gemm(fmt_a=5, fmt_b=5, trans_a=0, trans_b=1, a_scale_addr=0x3000, b_scale_addr=0x3100, a_scale_pitch=1,
                                      b_scale_pitch=1), ERR_FORMAT),
        # Read as 4 rows of A this would fit, but 40 stored rows of 32 bytes pass the end by 32 bytes
        ("A transposed past the scratchpad", gemm(a_addr=spm - 39 * 32), ERR_FIELD),
        ("B transposed with a pitch of 48", gemm(trans_a=0, trans_b=1, a_pitch=32, b_pitch=48), ERR_ALIGN),
        ("CONV out_mem_addr not 32-byte aligned", legal_conv(enc.Conv, out_kind=1, out_mem_addr=DEST + 0x50010), ERR_ALIGN),
    )


@cocotb.test()
async def transpose(dut):
    """BF16 GEMMs with A, B and both transposed, M, N and K off the tile and group sizes, then the transpose legality rules."""
    env, rng, model = await start_training(dut, SETTINGS["transpose"])
    started = time.monotonic()
    ring = enc.Ring(RING_BASE, 256)
    cases = []
    for number, spec in enumerate(TRANSPOSE_CASES):
        case = TransposeCase(env, model, rng, number, **spec)
        ring.add_job(100 + number, case.body, record_addr(100 + number), irq=1)
        cases.append(case)
        dut._log.info("job %d: %s", 100 + number, case.label)
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=60_000)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    total = 0
    for case in cases:
        checked = case.check(env)
        total += checked
        dut._log.info("%s: image matches the model, %d outputs within the bound", case.label, checked)

    # Refuse the illegal ones, each followed by a clean job
    rejects = transposed_rejects(env)
    await refuse_each(env, model, ring, rng, rejects, 120, max_cycles=20_000)
    await check_abort_reported(env, model, rejects[0][2])

    # Abort a job while its long transposed GEMM runs, then run the same shape in the next job
    abort = TransposeCase(env, model, rng, 8, m=19, n=11, k=120, trans_a=1, trans_b=1)
    source = SOURCE + 0x0F0000
    env.load(model, source, garbage(rng, 4096))
    env.add_error(model, source + 0x400, source + 0x440, RESP_SLVERR, on_write=False)
    # Start the failing load once the first GEMM has retired, so that the abort meets the second one
    body = abort.body[: len(abort.body) - 1] + [dma_load(source, env.spm_bytes - 0x1000, 0x800)]
    ring.add_job(140, body, record_addr(140))
    again = TransposeCase(env, model, rng, 9, m=19, n=11, k=120, trans_a=1, trans_b=1)
    ring.add_job(141, again.body, record_addr(141), irq=1)
    dut._log.info("job 140: %s with a load that meets SLVERR beside it, then job 141: the same GEMM", abort.label)
    await env.write("ARRAY_STEPS_LO", 0)
    results = await env.run_more(ring, model, use_irq=True, max_cycles=60_000)
    expect((results[0].status, results[0].error) == (STATUS_ABORTED, ERR_DMA_RD_SLVERR), f"model outcome of the aborted job {results[0].outcomes()}")
    expect(results[1].status == STATUS_OK, "the job after the abort does not finish OK in the model")
    checked = again.check(env)
    await check_abort_reported(env, model, ERR_DMA_RD_SLVERR)

    # Each GEMM takes 30 K-steps in each of its tiles, and job 141 runs two whole ones
    gemm_steps = -(-19 // env.rows) * -(-11 // env.cols) * 30
    aborted = await env.read64("ARRAY_STEPS_LO") - 2 * gemm_steps
    expect(gemm_steps < aborted < 2 * gemm_steps, f"job 140 took {aborted} K-steps, so its abort did not meet its second GEMM of {gemm_steps}")
    dut._log.info("job 140 aborted with SLVERR after %d K-steps, inside its second GEMM; job 141 matches the model, %d outputs within the bound",
                  aborted, checked)
    dut._log.info("%d transposed GEMMs, %d outputs within the bound, %d illegal descriptors refused, %.0f s", len(cases) + 1, total + checked, len(rejects),
                  time.monotonic() - started)


# Rate of a transposed GEMM at the shipped size


@cocotb.test()
async def transpose_rate(dut):
    """A long BF16 GEMM with both operands transposed takes at most 2 cycles more than the same GEMM stored row by row."""
    env = Env(dut, config=MemoryConfig())
    await env.start()
    expect((env.rows, env.cols, env.training) == (16, 8, 1), "this test needs the shipped 16x8 training build")
    started = time.monotonic()
    rng = np.random.default_rng(env.seed)
    model = new_model(env)
    ring = enc.Ring(RING_BASE, 64)
    m, n, k = 32, 16, 384
    a, b = Bf16.random(rng, m, k), Bf16.random(rng, n, k)

    # Load both layouts of both operands in a job of their own
    stage = Stage(env, model, rng, SOURCE, dest_base=DEST)
    placed = {}
    for label, operand, transposed in (("a", a, False), ("b", b, False), ("a_t", a, True), ("b_t", b, True)):
        image, pitch = operand.image(rng, transposed, 32 * -(-2 * operand.rows // 32) if transposed else None)
        placed[label] = (stage.put(image, align=1024), pitch, transposed)
    out_pitch = 4 * n
    c_rows, c_transposed = stage.take(m * out_pitch), stage.take(m * out_pitch)
    ring.add_job(180, stage.loads + [stage.wait_loads(enc.QUEUE_DMA)], record_addr(180))
    await env.run(ring, model, max_cycles=20_000)

    # Run each GEMM alone in a job and read its cycles
    cycles = {}
    for number, (label, a_side, b_side, out) in enumerate((("row by row", "a", "b", c_rows), ("transposed", "a_t", "b_t", c_transposed))):
        gemm = bf16_gemm(placed[a_side], placed[b_side], m, n, k, out, out_pitch, panel=2, sem=1)
        store, stored_at = stage.store(out, m * out_pitch)
        ring.add_job(181 + number, [gemm], record_addr(181 + number))
        await env.run_more(ring, model, max_cycles=20_000)
        cycles[label] = await env.read64("JOB_CYCLES_LO")
        ring.add_job(190 + number, [store], record_addr(190 + number))
        await env.run_more(ring, model, max_cycles=20_000)
        checked = check_gemm_bound(f"BF16 {label}", 6, 6, read_fp32(env, stored_at, m, n, out_pitch), pad_to(a.values, 4), pad_to(b.values, 4))
        ideal = m * n * k // (env.rows * env.cols * 4)
        dut._log.info("BF16 M=%d N=%d K=%d %s: %d cycles from JOB to record, %d K-step cycles at full rate, %d outputs within the bound",
                      m, n, k, label, cycles[label], ideal, checked)
    # Allow the start latency that the specification gives transposed reads
    start_cycles = 2
    dut._log.info("transposed %d cycles, row by row %d, limit %d, %.0f s", cycles["transposed"], cycles["row by row"],
                  cycles["row by row"] + start_cycles, time.monotonic() - started)
    expect(cycles["transposed"] <= cycles["row by row"] + start_cycles,
           f"the transposed GEMM took {cycles['transposed']} cycles, more than {start_cycles} over the same GEMM row by row ({cycles['row by row']})")


# Backward pass in one job


class BackwardJob:
    """Gradients of Y = X W^T in one job.

    dY and X arrive in FP32. QUANT with axis 1 and stochastic rounding turns
    them into dY^T in E4M3 and X^T in E5M2 with blocks along M, and an MX
    GEMM of the two gives dW. BF16 copies give dX = dY W, with W read
    transposed, and dW again with both operands read transposed. Every GEMM
    stores FP32 to system memory.
    """

    def __init__(self, env, model, rng, m, n, k):
        self.m, self.n, self.k = m, n, k
        stage = Stage(env, model, rng, SOURCE, dest_base=DEST)
        self.grad = (rng.standard_normal((m, n)) * np.exp2(rng.integers(-3, 4, n))).astype(np.float32)
        self.x = (rng.standard_normal((m, k)) * 2).astype(np.float32)
        grad_pitch, x_pitch = words(4 * n) + 32, words(4 * k)
        grad_addr = stage.put(fp32_table(rng, m, n, grad_pitch, self.grad))
        x_addr = stage.put(fp32_table(rng, m, k, x_pitch, self.x))
        self.grad_bf16 = Bf16(self.grad)
        self.x_bf16 = Bf16(self.x)
        self.w = Bf16.random(rng, n, k, spread=0.5)

        # Place dY row by row as A of dX. The transposed operands are the
        # transposes of matrices stored row by row: dY^T and X^T for dW read
        # dY [M][N] and X [M][K], and W^T for dX reads W [N][K].
        placed = []
        for operand, transposed in ((self.grad_bf16, False), (self.grad_bf16.transposed(), True), (self.x_bf16.transposed(), True),
                                    (self.w.transposed(), True)):
            image, pitch = operand.image(rng, transposed)
            placed.append((stage.put(image, sem=2), pitch, transposed))
        grad_rows, grad_t, x_t, w_t = placed
        operand_loads = len(placed)

        # Quantize along the columns with stochastic rounding
        self.grad_plan = QuantPlan(stage, fm.FMT_E4M3, m, n, axis=1)
        self.x_plan = QuantPlan(stage, fm.FMT_E5M2, m, k, axis=1)
        self.out_pitch = {"dw": words(4 * k), "dx": words(4 * k) + 32}
        self.dw_mx_at = stage.dest.take(n * self.out_pitch["dw"], 64)
        self.dw_bf16_at = stage.dest.take(n * self.out_pitch["dw"], 64)
        self.dx_at = stage.dest.take(m * self.out_pitch["dx"], 64)
        scratch = stage.take(m * self.out_pitch["dx"])
        gp, xp = self.grad_plan, self.x_plan
        body = stage.loads + [wait(enc.QUEUE_VQ, 1, len(stage.loads) - operand_loads)]
        body.append(gp.desc(grad_addr, grad_pitch, m, n, round_mode=1, sem=3))
        body.append(xp.desc(x_addr, x_pitch, m, k, round_mode=1, sem=3))
        body += [
            wait(enc.QUEUE_ARRAY, 2, operand_loads),
            bf16_gemm(grad_rows, w_t, m, k, n, scratch, self.out_pitch["dx"], out_mem=self.dx_at),
            wait(enc.QUEUE_ARRAY, 3, 2),
            enc.Gemm(fmt_a=gp.fmt, fmt_b=xp.fmt, out_kind=1, m=n, n=k, k=m, a_addr=gp.dst, a_scale_addr=gp.scales, b_addr=xp.dst,
                     b_scale_addr=xp.scales, out_addr=scratch, a_pitch=gp.dst_pitch, b_pitch=xp.dst_pitch, out_pitch=self.out_pitch["dw"],
                     a_scale_pitch=gp.scale_pitch, b_scale_pitch=xp.scale_pitch, out_mem_addr=self.dw_mx_at, panel=2),
            bf16_gemm(grad_t, x_t, n, k, m, scratch, self.out_pitch["dw"], out_mem=self.dw_bf16_at, sem=5),
            wait(enc.QUEUE_DMA, 5, 1),
        ]
        body += gp.stores + xp.stores
        self.body = body

    def check(self, env):
        m, n, k = self.m, self.n, self.k
        grad = self.grad_plan.read(env)
        x = self.x_plan.read(env)
        elements = check_quant(grad, self.grad, 1, True) + check_quant(x, self.x, 1, True)
        grad_t = dequantize(grad.fmt, grad.codes, grad.scales)
        x_t = dequantize(x.fmt, x.codes, x.scales)
        grad_t[:, m:] = 0
        x_t[:, m:] = 0
        checked = check_gemm_bound("dW in E4M3 x E5M2", grad.fmt, x.fmt, read_fp32(env, self.dw_mx_at, n, k, self.out_pitch["dw"]), grad_t, x_t)
        dw = read_fp32(env, self.dw_bf16_at, n, k, self.out_pitch["dw"])
        checked += check_gemm_bound("dW in BF16, both transposed", 6, 6, dw, pad_to(self.grad_bf16.values.T, 4), pad_to(self.x_bf16.values.T, 4))
        dx = read_fp32(env, self.dx_at, m, k, self.out_pitch["dx"])
        checked += check_gemm_bound("dX in BF16, W transposed", 6, 6, dx, pad_to(self.grad_bf16.values, 4), pad_to(self.w.values.T, 4))
        check_drain(env, "dW MX", self.dw_mx_at, self.out_pitch["dw"], n, k, panel=2)
        check_drain(env, "dW BF16", self.dw_bf16_at, self.out_pitch["dw"], n, k)
        check_drain(env, "dX BF16", self.dx_at, self.out_pitch["dx"], m, k)
        expect(checked == 2 * n * k + m * k, f"backward chain: {2 * n * k + m * k - checked} outputs are not finite")
        return elements, checked


@cocotb.test()
async def backward_chain(dut):
    """QUANT axis 1 with stochastic rounding feeding an MX GEMM, and transposed BF16 GEMMs, all storing FP32 to memory, in one job.

    The job runs under two memory timings, and the images must match each
    other and the model.
    """
    env = Env(dut, config=SETTINGS["chain"][0])
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    started = time.monotonic()
    images = []
    for number, config in enumerate(SETTINGS["chain"]):
        if number:
            await env.reset()
            env.mem.mem.clear()
            env.mem.writes.clear()
            env.irq_seen = 0
            env.configure(config)
        dut._log.info("setting %d: %s", number, config)
        rng = np.random.default_rng(env.seed)
        model = new_model(env)
        ring = enc.Ring(RING_BASE, 64)
        job = BackwardJob(env, model, rng, m=40, n=12, k=20)
        ring.add_job(130, job.body, record_addr(130), seed=0x5EED0000 + env.seed, irq=1)
        results = await env.run(ring, model, use_irq=True, max_cycles=30_000)
        expect(results[0].status == STATUS_OK, f"model outcome {results[0].outcomes()}")
        elements, checked = job.check(env)
        dut._log.info("setting %d: image matches the model; %d quantized elements are neighbours of their values; %d outputs within the bound",
                      number, elements, checked)
        images.append(env.defined_image(model, SOURCE))
    expect(images[0] == images[1], "the memory image depends on the memory timing")
    dut._log.info("backward chain: image identical under both timings, %.0f s", time.monotonic() - started)


# CONV and DWCONV results in system memory


def conv_to_memory(case):
    """Turn a ConvCase into one that stores its result to system memory."""
    size = case.pixels * case.out_pitch
    case.result_addr = case.stage.dest.take(size, 64)
    case.desc.out_kind = 1
    case.desc.out_mem_addr = case.result_addr
    case.desc.signal_en = 0
    case.desc.signal_sem = 0
    # Drop the trailing WAIT and store of the scratchpad result
    case.body = case.body[:-2]
    return case


class Bf16ConvCase:
    """A BF16 CONV or DWCONV to system memory, laid out like ConvCase.

    A block of 32 BF16 channels fills 64 bytes, so a pixel or tap reads
    64 bytes per block. Channels past C_in hold NaN codes, which the array
    must replace by zero.
    """

    def __init__(self, env, model, rng, number, c_in, c_out, size, kernel, stride, pad, out_size, depthwise=False, to_memory=True):
        height, width = size
        self.fmt_a = self.fmt_b = fm.FMT_BF16
        self.c_in, self.stride, self.pad, self.depthwise = c_in, stride, pad, depthwise
        self.out_h, self.out_w = out_size
        self.channels = c_in if depthwise else c_out
        self.pixels = self.out_h * self.out_w
        self.init = None
        taps = kernel * kernel
        read = 64 * -(-c_in // 32)
        stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
        self.stage = stage

        def rows_image(values, pitch):
            operand = Bf16(values)
            codes = np.full((operand.rows, read // 2), BF16_NAN, dtype=np.int64)
            codes[:, :c_in] = operand.codes
            return operand.values, place_rows(rng, fm.FMT_BF16, codes, pitch, read)

        pixel_pitch = read + 32 * int(rng.integers(0, 2))
        ifm, ifm_image = rows_image(rng.standard_normal((height * width, c_in)) * 2, pixel_pitch)
        self.ifm = ifm.reshape(height, width, c_in)
        weight_rows = taps if depthwise else c_out * taps
        weights, _ = rows_image(rng.standard_t(3, (weight_rows, c_in)), read)
        if depthwise:
            w_pitch = read + 32 * int(rng.integers(0, 2))
            _, w_image = rows_image(weights, w_pitch)
            self.weights = weights.reshape(kernel, kernel, c_in).transpose(2, 0, 1)
        else:
            w_pitch = taps * read + 32 * int(rng.integers(0, 2))
            w_image = garbage(rng, (c_out - 1) * w_pitch + taps * read)
            for channel in range(c_out):
                _, channel_image = rows_image(weights[channel * taps : (channel + 1) * taps], read)
                w_image[channel * w_pitch : channel * w_pitch + len(channel_image)] = channel_image
            self.weights = weights.reshape(c_out, kernel, kernel, c_in)
        ifm_addr = stage.put(ifm_image)
        w_addr = stage.put(w_image)
        self.out_pitch = words(4 * self.channels)
        size = self.pixels * self.out_pitch
        out_addr = stage.take(size)
        self.to_memory = to_memory
        if to_memory:
            self.result_addr = stage.dest.take(size, 64)
            store = []
        else:
            store, self.result_addr = stage.store(out_addr, size)
            store = [wait(enc.QUEUE_DMA, 2, 1), store]
        cls = enc.DwConv if depthwise else enc.Conv
        self.desc = cls(fmt_a=fm.FMT_BF16, fmt_b=fm.FMT_BF16, out_kind=int(to_memory), kernel_h_m1=kernel - 1, kernel_w_m1=kernel - 1,
                        stride_m1=stride - 1, pad=pad, c_in=c_in, c_out=self.channels, in_h=height, in_w=width, out_h=self.out_h,
                        out_w=self.out_w, ifm_addr=ifm_addr, w_addr=w_addr, out_addr=out_addr, pixel_pitch=pixel_pitch, w_pitch=w_pitch,
                        out_pitch=self.out_pitch, out_mem_addr=self.result_addr if to_memory else 0, **enc.signal_fields(2))
        self.body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY), self.desc] + store

    def label(self):
        kind = "DWCONV" if self.depthwise else "CONV"
        k = self.desc.kernel_h_m1 + 1
        place = "system memory" if self.to_memory else "the scratchpad"
        return (f"{kind} BF16 x BF16 C={self.c_in} {k}x{k} stride {self.stride} pad {self.pad} {self.desc.in_h}x{self.desc.in_w} -> "
                f"{self.out_h}x{self.out_w} to {place}")

    def check(self, env):
        # Import onnxruntime only where a convolution is checked, because loading it is slow
        from checks import conv as conv_check

        result = read_fp32(env, self.result_addr, self.pixels, self.channels, self.out_pitch).reshape(self.out_h, self.out_w, self.channels)
        failures, checked = conv_check.check(fm.FMT_BF16, fm.FMT_BF16, result, self.ifm, self.weights, self.stride, self.pad, self.depthwise)
        if failures:
            y, x, channel, error, bound = failures[0]
            raise TestFailure(f"{self.label()}: {len(failures)} outputs off onnxruntime, first ({y}, {x}) channel {channel} error {error:.3e} bound {bound:.3e}")
        expect(checked == result.size, f"{self.label()}: only {checked} of {result.size} outputs are finite")
        return checked


CONV_MEM_CASES = (
    dict(fmt_a=2, fmt_b=2, c_in=20, c_out=5, size=(7, 9), kernel=3, stride=2, pad=1, out_size=(4, 5)),
    dict(fmt_a=0, fmt_b=0, c_in=40, c_out=3, size=(8, 7), kernel=3, stride=2, pad=1, out_size=(4, 4), acc=True),
)
DWCONV_MEM_CASES = (
    dict(fmt_a=2, fmt_b=5, c_in=20, c_out=20, size=(6, 7), kernel=5, stride=1, pad=2, out_size=(6, 7)),
    dict(fmt_a=0, fmt_b=0, c_in=13, c_out=13, size=(7, 7), kernel=5, stride=2, pad=2, out_size=(4, 4), acc=True),
)

# BF16 CONV and DWCONV, to the scratchpad and to system memory
BF16_CONV_CASES = (
    (dict(c_in=20, c_out=4, size=(7, 7), kernel=3, stride=2, pad=1, out_size=(4, 4)), False, False),
    (dict(c_in=20, c_out=4, size=(7, 7), kernel=3, stride=2, pad=1, out_size=(4, 4)), False, True),
    (dict(c_in=20, c_out=20, size=(6, 7), kernel=5, stride=1, pad=2, out_size=(6, 7)), True, False),
    (dict(c_in=40, c_out=40, size=(5, 6), kernel=5, stride=1, pad=2, out_size=(5, 6)), True, True),
)


@cocotb.test()
async def conv_out_mem(dut):
    """CONV 3x3 stride 2 pad 1 with bottom and right padding and DWCONV 5x5 storing FP32 to system memory."""
    env, rng, model = await start_training(dut, SETTINGS["conv"])
    started = time.monotonic()
    ring = enc.Ring(RING_BASE, 128)
    cases = []
    specs = [(spec, False) for spec in CONV_MEM_CASES] + [(spec, True) for spec in DWCONV_MEM_CASES]
    for number, (spec, depthwise) in enumerate(specs):
        case = conv_to_memory(ConvCase(env, model, rng, number, depthwise=depthwise, **spec))
        ring.add_job(140 + number, case.body, record_addr(140 + number), irq=number == len(specs) - 1)
        cases.append(case)
        dut._log.info("job %d: %s to system memory at 0x%x", 140 + number, case.label(), case.result_addr)
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=100_000)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    for case in cases:
        checked = case.check(env)
        bursts = check_drain(env, case.label(), case.result_addr, case.out_pitch, case.pixels, case.channels)
        dut._log.info("%s: image matches the model, %d outputs within the onnxruntime bound, %d result bursts", case.label(), checked, bursts)
    dut._log.info("%d convolutions to memory, %.0f s", len(cases), time.monotonic() - started)


@cocotb.test()
async def bf16_conv(dut):
    """BF16 CONV 3x3 stride 2 and DWCONV 5x5, to the scratchpad and to system memory, with NaN codes past C_in."""
    env, rng, model = await start_training(dut, SETTINGS["conv"])
    ring = enc.Ring(RING_BASE, 64)
    cases = []
    for number, (spec, depthwise, to_memory) in enumerate(BF16_CONV_CASES):
        case = Bf16ConvCase(env, model, rng, number, depthwise=depthwise, to_memory=to_memory, **spec)
        ring.add_job(170 + number, case.body, record_addr(170 + number), irq=number == len(BF16_CONV_CASES) - 1)
        cases.append(case)
        dut._log.info("job %d: %s", 170 + number, case.label())
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=80_000)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    for case in cases:
        checked = case.check(env)
        if case.to_memory:
            check_drain(env, case.label(), case.result_addr, case.out_pitch, case.pixels, case.channels)
        dut._log.info("%s: image matches the model, %d outputs within the onnxruntime bound", case.label(), checked)


@cocotb.test()
async def conv_store_error(dut):
    """SLVERR and DECERR on result stores of a CONV and a DWCONV in mid-store, each followed by a clean job."""
    env, rng, model = await start_training(dut, SETTINGS["errors"])
    ring = enc.Ring(RING_BASE, 128)
    plans = (
        (CONV_MEM_CASES[0], False, RESP_SLVERR, ERR_OUT_WR_SLVERR),
        (DWCONV_MEM_CASES[0], True, RESP_DECERR, ERR_OUT_WR_DECERR),
    )
    faults = []
    for number, (spec, depthwise, resp, code) in enumerate(plans):
        case = ConvCase(env, model, rng, number, depthwise=depthwise, **spec)
        conv_to_memory(case)

        # Fail the beats of two result rows past the middle of the output
        middle = case.result_addr + (case.pixels // 2 + 1) * case.out_pitch
        middle -= middle % 64
        env.add_error(model, middle, middle + 64, resp, on_read=False)
        env.add_error(model, middle + 3 * case.out_pitch, middle + 3 * case.out_pitch + 64, resp, on_read=False)
        ring.add_job(150 + 2 * number, case.body, record_addr(150 + 2 * number))
        ring.add_job(151 + 2 * number, clean_job(env, model, rng, 10 + number), record_addr(151 + 2 * number), irq=1)
        faults.append((case, code))
        dut._log.info("job %d: %s with %s on the result beats at 0x%x, then clean job %d", 150 + 2 * number, case.label(),
                      "SLVERR" if resp == RESP_SLVERR else "DECERR", middle, 151 + 2 * number)
    results = await env.run(ring, model, use_irq=True, max_cycles=60_000)
    for number, (case, code) in enumerate(faults):
        bad, good = results[2 * number], results[2 * number + 1]
        expect((bad.status, bad.error) == (STATUS_ABORTED, code), f"{case.label()}: model outcome {bad.outcomes()}")
        expect(good.status == STATUS_OK, f"the job after {case.label()} does not finish OK in the model")
        dut._log.info("%s: record shows error 0x%02x at 0x%x, the next job finished OK", case.label(), bad.error, bad.fault_addr)
    await check_abort_reported(env, model, faults[0][1])


# Training features in the inference build


@cocotb.test()
async def training_rejects(dut):
    """The inference build rejects transposed GEMMs and CONV or DWCONV to memory with ERR_TRAINING, and the next job runs."""
    env = Env(dut, config=SETTINGS["rejects"])
    await env.start()
    expect(env.training == 0, "this test needs the inference build")
    rng = np.random.default_rng(env.seed)
    model = new_model(env)
    ring = enc.Ring(RING_BASE, 128)
    base = dict(m=8, n=4, k=32, a_addr=0, b_addr=0x1000, out_addr=0x2000, a_pitch=32, b_pitch=64, out_pitch=32, a_scale_addr=0x3000,
                b_scale_addr=0x3100, a_scale_pitch=1, b_scale_pitch=1)
    rejected = (
        ("GEMM BF16 with A transposed", enc.Gemm(**(base | dict(fmt_a=6, fmt_b=6, trans_a=1))), ERR_TRAINING),
        ("GEMM E4M3 with B transposed, ahead of the format error", enc.Gemm(**(base | dict(fmt_a=2, fmt_b=2, trans_b=1))), ERR_TRAINING),
        ("GEMM MXINT8 with both transposed", enc.Gemm(**(base | dict(fmt_a=0, fmt_b=0, trans_a=1, trans_b=1))), ERR_TRAINING),
        ("CONV to system memory", legal_conv(enc.Conv, out_kind=1, out_mem_addr=DEST + 0x40000), ERR_TRAINING),
        ("DWCONV to system memory", legal_conv(enc.DwConv, out_kind=1, out_mem_addr=DEST + 0x48000), ERR_TRAINING),
    )
    await refuse_each(env, model, ring, rng, rejected, 160, max_cycles=30_000, start=True, pieces=True)
    drain = [hex(burst.addr) for burst in env.mem.writes if burst.ident == 33]
    expect(not drain, f"result stores on write ID 33 in the inference build at {drain[:8]}")
    await check_abort_reported(env, model, ERR_TRAINING)
    dut._log.info("%d training descriptors rejected with ERR_TRAINING, each followed by a clean job", len(rejected))

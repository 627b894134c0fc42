"""Softmax test rings, shared by the top-level tests and the model-only run"""

import dataclasses
import math

import numpy as np

from model import encode as enc
from model.errors import ERR_ALIGN, ERR_DMA_RD_SLVERR, ERR_FIELD, ERR_FORMAT, ERR_FP_TRAP, ERR_RESERVED, ERR_TRAINING, STATUS_ABORTED
from model.memory import RESP_SLVERR
from tb.env import dma_load, dma_store, wait

from smx_jobs import (CANONICAL_NAN, FMT_E3M2, FMT_E4M3, FP32, FORMAT_NAMES, SEM_LOADS, SEM_VQ, AttentionJob, AttentionShape,
                      JobBuilder, Scenario, SoftmaxRun, as_fp32, ceil_div, fp32_bits, fp32_words, mx_operand, read_stats,
                      softmax_bytes, stats_vector_bytes, words)

FLAG_INVALID = 1 << 0
FLAG_SATURATE = 1 << 3

SHORT_LENGTHS = (1, 2, 15, 16, 17, 31, 32, 33, 64, 197, 256)
LONG_LENGTHS = (1000, 4096)
SCALE_HEAD_128 = 1.0 / math.sqrt(128.0)
UNDERFLOW_BAND = (88.0, 103.0)
MANY_ROW_SHAPES = ((200, 8), (90, 16), (64, 1), (40, 24), (33, 17))

# A read of these bytes fails, and the top-level test gives it a latency that ends in mid-SOFTMAX
ABORT_READ = 0xC000_0000
ABORTED_SHAPE = (8, 512)


# Score rows


def near_limit_rows(rng, length):
    """Rows near 1e4 under scale 1/sqrt(128): ascending, descending, random, and uniform over +/-1e4."""
    ramp = np.linspace(1e4 - 0.02 * length - 1.0, 1e4, length)
    return [ramp, ramp[::-1].copy(), 1e4 - np.abs(rng.normal(0, 30, length)), rng.uniform(-1e4, 1e4, length)]


def spread_rows(rng, length, scale):
    """Ascending and descending ramps, a Gaussian row and a row whose outputs fall below 2^-126, for one scale."""
    reach = float(rng.uniform(5, 60)) / scale
    ramp = np.linspace(-reach, reach, length)
    gaussian = rng.normal(0, 4, length) / scale
    underflow = -rng.uniform(*UNDERFLOW_BAND, length) / scale
    underflow[int(rng.integers(0, length))] = 0.0
    return [ramp, ramp[::-1].copy(), gaussian, underflow]


def subnormal_pair_rows():
    """Two-score rows under scale 1 whose smaller output is subnormal or at the normal limit."""
    return [[0.0, -100.0], [-100.0, 0.0], [0.0, -87.3], [0.0, -103.2]]


def score_tables(rng, lengths):
    """(label, scores, scale, in place) per table: two tables of four rows per length."""
    tables = []
    for number, length in enumerate(lengths):
        tables.append((f"{length} scores near 1e4", np.array(near_limit_rows(rng, length), dtype=np.float32), SCALE_HEAD_128, number % 2 == 0))
        if length == 2:
            rows, scale = subnormal_pair_rows(), 1.0
        else:
            scale = float(rng.choice([1.0, 0.125, 0.3, SCALE_HEAD_128]))
            rows = spread_rows(rng, length, scale)
        tables.append((f"{length} spread scores", np.array(rows, dtype=np.float32), scale, number % 2 == 1))
    return tables


def add_tables(scenario, tables, label):
    """Pack score tables into jobs that fit the scratchpad, one SOFTMAX per table or part of one, and add the jobs."""
    rng = scenario.rng
    room = scenario.host.spm_bytes - 256
    pending = []
    for name, scores, scale, in_place in tables:
        parts = [scores]
        while softmax_bytes(*parts[0].shape, in_place=True) > room and parts[0].shape[0] > 1:
            half = ceil_div(parts[0].shape[0], 2)
            parts = [piece for block in parts for piece in (block[:half], block[half:]) if piece.shape[0]]
        for number, block in enumerate(parts):
            place = in_place or softmax_bytes(*block.shape) > room
            pads = (0, 0) if softmax_bytes(*block.shape, in_place=place) > room // 2 else (int(rng.integers(0, 2)), int(rng.integers(0, 2)))
            pending.append((f"{name}{f' part {number}' if len(parts) > 1 else ''}", block, scale, place, pads))
    builder, count = None, 0
    for name, scores, scale, in_place, pads in pending:
        need = softmax_bytes(*scores.shape, in_place=in_place, src_pad=pads[0], dst_pad=pads[1])
        if need > room:
            raise MemoryError(f"{name}: one row of {scores.shape[1]} scores does not fit the scratchpad")
        if builder is None or builder.room() < need:
            if builder is not None:
                scenario.add_builder(f"{label} {count}", builder)
                count += 1
            builder = scenario.builder()
        builder.softmax(name, scores, scale, in_place=in_place, src_pad=pads[0], dst_pad=pads[1])
    if builder is not None:
        scenario.add_builder(f"{label} {count}", builder)


def add_runs(scenario, label, runs, **job_fields):
    """Add SOFTMAX runs (keyword sets of JobBuilder.softmax) to as many jobs as the scratchpad needs."""
    builder, count = None, 0
    for run in runs:
        scores = run["scores"]
        need = softmax_bytes(*scores.shape, fmt=run.get("fmt", FP32), dst_pad=run.get("dst_pad", 0)) + scores.shape[0] * run.get("scale_pad", 0)
        if builder is None or builder.room() < need:
            if builder is not None:
                scenario.add_builder(f"{label} {count}", builder, **job_fields)
                count += 1
            builder = scenario.builder()
        builder.softmax(**run)
    scenario.add_builder(f"{label} {count}", builder, **job_fields)


def single_rows(host, rng, part):
    """Single init-and-norm SOFTMAX over rows of 1 to 4,096 scores, FP32 results."""
    scenario = Scenario(host, rng)
    if part == "short":
        lengths = SHORT_LENGTHS + tuple(int(n) for n in rng.integers(3, 400, 3))
    else:
        lengths = LONG_LENGTHS + (int(rng.integers(1001, 3000)),)
    add_tables(scenario, score_tables(rng, lengths), f"rows {part}")
    return scenario


def subnormal_band(host, rng):
    """Rows whose results fall just below 2^-126, all held to the absolute limit of 2^-142."""
    scenario = Scenario(host, rng)
    tables = []
    for length in (17, 100, 255, 1000):
        rows = []
        for _ in range(3):
            row = -rng.uniform(87.4, 90.1, length)
            row[int(rng.integers(0, length))] = 0.0
            rows.append(row)
        rows.append(np.linspace(-95.0, 0.0, length))
        tables.append((f"{length} scores below 2^-126", np.array(rows, dtype=np.float32), 1.0, length > 255))
    builder = scenario.builder()
    for name, scores, scale, in_place in tables:
        builder.softmax(name, scores, scale, in_place=in_place)
    scenario.add_builder("results below 2^-126", builder)
    return scenario


def many_rows(host, rng):
    """Tables of many short rows, whose statistics pass runs ahead of the output pass, to FP32 and E4M3."""
    scenario = Scenario(host, rng)
    runs = []
    for rows, cols in MANY_ROW_SHAPES:
        scale = float(rng.choice([1.0, 0.125, SCALE_HEAD_128]))
        scores = (rng.normal(0, 4, (rows, cols)) / scale).astype(np.float32)
        runs.append(dict(label=f"{rows} rows of {cols} scores", scores=scores, scale=scale))
    scores = rng.normal(0, 3, (120, 12)).astype(np.float32)
    runs.append(dict(label="120 rows of 12 scores to E4M3", scores=scores, scale=0.5, fmt=FMT_E4M3))
    add_runs(scenario, "many short rows", runs)
    return scenario


# Aborts


def aborted(host, rng):
    """A job whose extra load fails while its SOFTMAX runs, then two clean jobs.

    The failing load signals no semaphore, so the SOFTMAX starts once the
    other loads are in and the job aborts with the load's error.
    """
    scenario = Scenario(host, rng)
    host.fail_reads(ABORT_READ, ABORT_READ + 64, RESP_SLVERR)
    builder = scenario.builder()
    scores = rng.normal(0, 3, ABORTED_SHAPE).astype(np.float32)
    builder.softmax("SOFTMAX cut short by a read error", scores, 0.25, in_place=True)
    loads = len(builder.loads)
    body = builder.body()
    body.insert(loads, dma_load(ABORT_READ, builder.spm.take(64), 64))
    scenario.add("read error in mid-SOFTMAX", body, status=STATUS_ABORTED, error=ERR_DMA_RD_SLVERR, index=1 + loads)

    # Check that the next jobs run clean, one of them in place over the aborted rows
    for number in range(2):
        builder = scenario.builder()
        scores = rng.normal(0, 3, (6, 100)).astype(np.float32)
        builder.softmax(f"clean SOFTMAX {number} after the abort", scores, 0.5, in_place=number == 0)
        scenario.add_builder(f"clean job {number} after the abort", builder, flags=0)
    return scenario


# Attention


ATTENTION_SHAPES = {
    "open": [
        ("attention without mask", AttentionShape()),
        ("causal attention, diagonal on the second tile", AttentionShape(causal=1, q0=64, spread=2.0)),
    ],
    "masked": [
        ("causal attention, diagonal on the first tile (q0 = k0 = 0)", AttentionShape(causal=1, q0=0, spread=2.0)),
        ("causal attention, queries 0 to 7 fully masked", AttentionShape(causal=1, q0=0, k_first=8)),
    ],
}


def attention(host, rng, part):
    scenario = Scenario(host, rng)
    jobs = []
    for label, shape in ATTENTION_SHAPES[part]:
        job = AttentionJob(scenario.builder(), shape, label)
        scenario.add(label, job.body, [job.check])
        jobs.append(job)
    return scenario, jobs


# Special values, flags and traps


def special_scores(rng):
    """Rows of 40 scores with NaN, +Inf, -Inf, an all -Inf row, huge and subnormal values."""
    scores = rng.normal(0, 3, (8, 40)).astype(np.float32)
    scores[0, 7] = np.nan
    scores[1, 33] = np.inf
    scores[2, [0, 17, 39]] = -np.inf
    scores[3] = -np.inf
    scores[4, [3, 4, 5]] = [np.inf, np.nan, -np.inf]
    scores[5, 12] = np.float32(np.uint32(0xFFC00001).view(np.float32))
    scores[6, :4] = [3e38, -3e38, 1e38, 2e38]
    scores[7] = np.array(rng.choice([0.0, -0.0, 1e-45, -1e-40, 1e-39], 40), dtype=np.float32)
    return scores


def old_statistics():
    """Old M and d: non-integer, huge, infinite and NaN maxima, NaN, -0 and huge negative normalizers."""
    m = np.array([3.5, -2.25, 1e30, -1e30, -np.inf, np.inf, np.nan, 0.0, 2.0, 40.0, -np.inf], dtype=np.float32)
    d = np.array([1.5, 0.75, 1.0, 2.0, 0.0, 1.0, 1.0, np.nan, -0.0, -3e38, -0.0], dtype=np.float32)
    return m, d


def old_statistics_scores(rng):
    """Scores for the rows of old_statistics(), the last row all -Inf."""
    scores = rng.normal(0, 3, (11, 20)).astype(np.float32)
    scores[10] = -np.inf
    return scores


def specials(host, rng):
    """Special scores and statistics, C = 1 rows, flag modes and traps, MX results in every format."""
    scenario = Scenario(host, rng)

    # Special scores with sticky flags, with and without norm, and with flags ignored
    builder = scenario.builder()
    scores = special_scores(rng)
    builder.softmax("special scores, norm", scores, 0.5)
    builder.softmax("special scores, no norm", scores, 0.5, norm=0)
    builder.softmax("special scores, negative scale", scores, -0.5)
    scenario.add_builder("special scores, sticky", builder, flags=FLAG_INVALID)
    builder = scenario.builder()
    builder.softmax("special scores, flags ignored", scores, 0.5, flag_mode=enc.FLAGS_IGNORE)
    scenario.add_builder("special scores, flags ignored", builder, flags=0)

    # One score per row, with and without norm, and causal rows of one score
    builder = scenario.builder()
    single = np.array([[0.0], [1e4], [-1e4], [-np.inf], [0.7], [-3.3]], dtype=np.float32)
    builder.softmax("one score per row, norm", single, SCALE_HEAD_128)
    builder.softmax("one score per row, no norm", single, 1.0, norm=0)
    builder.softmax("one score per row, causal", single, 1.0, causal=1, q0=2, k0=4)
    scenario.add_builder("C = 1 rows", builder, flags=0)

    # Trap mode: rows that underflow do not trap, nor does a clamped MX element
    builder = scenario.builder()
    underflow = np.array(spread_rows(rng, 50, 1.0), dtype=np.float32)
    builder.softmax("underflowing rows in trap mode", underflow, 1.0, flag_mode=enc.FLAGS_TRAP)
    builder.softmax("clamped E4M3 elements in trap mode", clamping_scores(rng), 1.0, fmt=FMT_E4M3, norm=0, flag_mode=enc.FLAGS_TRAP)
    scenario.add_builder("trap mode without a trap", builder, flags=FLAG_SATURATE)

    # Trap mode: a NaN traps, and the next job runs clean
    builder = scenario.builder()
    trapping = rng.normal(0, 2, (4, 24)).astype(np.float32)
    trapping[2, 5] = np.nan
    builder.softmax("NaN in trap mode", trapping, 1.0, flag_mode=enc.FLAGS_TRAP)
    index = 1 + len(builder.loads) + 1
    scenario.add("NaN in trap mode", builder.body(), status=STATUS_ABORTED, error=ERR_FP_TRAP, index=index)
    builder = scenario.builder()
    builder.softmax("clean job after the trap", rng.normal(0, 2, (4, 24)).astype(np.float32), 1.0, flag_mode=enc.FLAGS_TRAP)
    scenario.add_builder("clean job after the trap", builder, flags=0)

    # Old statistics with special values, without init
    builder = scenario.builder()
    old = old_statistics()
    builder.softmax("special old statistics, norm", old_statistics_scores(rng), 1.0, init=0, old=old)
    builder.softmax("special old statistics, no norm", old_statistics_scores(rng), 1.0, init=0, norm=0, old=old)
    scenario.add_builder("special old statistics", builder, flags=FLAG_INVALID)

    # MX results in every element format, with norm and without, partial last blocks
    runs = []
    for fmt in range(6):
        scores = rng.normal(0, 3, (6, 45)).astype(np.float32)
        scores[1, 40:] = -np.inf
        scores[2] = -np.inf
        runs.append(dict(label=f"{FORMAT_NAMES[fmt]} results, norm", scores=scores, scale=0.5, fmt=fmt, dst_pad=fmt % 2, scale_pad=fmt % 3))
        runs.append(dict(label=f"{FORMAT_NAMES[fmt]} results, no norm", scores=scores, scale=0.5, fmt=fmt, norm=0))
    add_runs(scenario, "MX results", runs)
    return scenario


def clamping_scores(rng):
    """Rows whose largest power lies in (0.906, 1), which E4M3 clamps to 448 with the block scale it gets."""
    scores = np.minimum(rng.normal(-6, 1, (4, 40)), -1.0).astype(np.float32)
    scores[:, 0] = np.array([-0.1, -0.05, -0.02, -0.12], dtype=np.float32) / np.float32(math.log2(math.e))
    return scores


# Chains of SOFTMAX and VEC


def fp32_product(first, second):
    """FP32 product rounded once, canonical NaN."""
    with np.errstate(all="ignore"):
        out = (np.asarray(first, dtype=np.float64) * np.asarray(second, dtype=np.float64)).astype(np.float32)
    bits = out.view(np.uint32).copy()
    bits[np.isnan(out)] = CANONICAL_NAN
    return bits


def fp32_sum(first, second):
    with np.errstate(all="ignore"):
        out = np.asarray(first, dtype=np.float32) + np.asarray(second, dtype=np.float32)
    bits = out.view(np.uint32).copy()
    bits[np.isnan(out)] = CANONICAL_NAN
    return bits


class ChainJob:
    """SOFTMAX with init, a VEC with the row scale alpha behind it, a snapshot of the statistics, then SOFTMAX
    without init and VECs with alpha and with recip plus a residual, all on one statistics range.

    The VECs follow their SOFTMAX with no semaphore between them. With
    contention, a GEMM and DMA loads and stores run in the other queues at
    the same time.
    """

    def __init__(self, builder, label, contention=False):
        self.builder = builder
        self.label = label
        b = builder
        rng = b.rng
        rows = int(rng.integers(9, 21))
        self.rows = rows
        self.first = rng.normal(0, 3, (rows, int(rng.integers(17, 41)))).astype(np.float32)
        self.second = rng.normal(1, 3, (rows, int(rng.integers(20, 49)))).astype(np.float32)
        self.first[0] = -np.inf
        self.x = rng.normal(0, 2, (rows, 20)).astype(np.float32)
        self.x[1, 3] = np.inf
        self.res = rng.normal(0, 2, (rows, 20)).astype(np.float32)
        scale = float(rng.choice([0.25, SCALE_HEAD_128, 1.0]))
        self.scale = scale

        # Tables, statistics and the VEC operands
        first_pitch = words(4 * self.first.shape[1])
        second_pitch = words(4 * self.second.shape[1])
        x_pitch = words(4 * 20)
        first_addr = b.put(b.table(self.first, first_pitch))
        second_addr = b.put(b.table(self.second, second_pitch))
        x_addr = b.put(b.table(self.x, x_pitch))
        res_addr = b.put(b.table(self.res, x_pitch))
        vector = stats_vector_bytes(rows)
        stats = b.put(b.garbage(4 * vector))
        first_out = b.spm.take(rows * first_pitch)
        second_out = b.spm.take(rows * second_pitch)
        outs = [b.spm.take(rows * x_pitch) for _ in range(3)]
        self.x_pitch = x_pitch
        extra = self.contention_task(b) if contention else ([], [], [])

        softmax = lambda src, dst, pitch, cols, init, norm: enc.Softmax(
            fmt=FP32, flag_mode=enc.FLAGS_STICKY, init=init, norm=norm, rows=rows, cols=cols, src_addr=src, dst_addr=dst, src_pitch=pitch,
            dst_pitch=pitch, stats_addr=stats, scale=fp32_bits(scale), **enc.signal_fields(SEM_VQ))
        vec = lambda rowscale, dst, ops=0: enc.Vec(
            ops=ops, rowscale=rowscale, flag_mode=enc.FLAGS_STICKY, rows=rows, cols=20, src_addr=x_addr, dst_addr=dst, res_addr=res_addr,
            src_pitch=x_pitch, dst_pitch=x_pitch, res_pitch=x_pitch, stats_addr=stats, **enc.signal_fields(SEM_VQ))
        body = list(b.loads) + extra[0] + [wait(enc.QUEUE_VQ, SEM_LOADS, len(b.loads))]
        body += [softmax(first_addr, first_out, first_pitch, self.first.shape[1], 1, 0), vec(1, outs[0])]
        body += extra[1]
        body += [wait(enc.QUEUE_DMA, SEM_VQ, 1)]
        self.snapshot = b.store(stats, 4 * vector, sem=3)
        body += [b.stores[-1], wait(enc.QUEUE_VQ, 3, 1)]
        body += [softmax(second_addr, second_out, second_pitch, self.second.shape[1], 0, 1), vec(1, outs[1]),
                 vec(2, outs[2], enc.VEC_RESIDUAL)]
        body += [wait(enc.QUEUE_DMA, SEM_VQ, 4)]
        first_store = len(b.stores)
        self.first_mem = b.store(first_out, 4 * self.first.shape[1], rows, first_pitch)
        self.second_mem = b.store(second_out, 4 * self.second.shape[1], rows, second_pitch)
        self.stats_mem = b.store(stats, 4 * vector)
        self.out_mem = [b.store(out, 4 * 20, rows, x_pitch) for out in outs]
        body += b.stores[first_store:] + extra[2]
        self.first_pitch, self.second_pitch = first_pitch, second_pitch
        self.body = body

    def contention_task(self, b):
        """A GEMM and DMA traffic beside the chain, on semaphores 5 to 7: (loads, work, stores)."""
        rng = b.rng
        a = mx_operand(rng, FMT_E4M3, 12, 96)
        w = mx_operand(rng, FMT_E4M3, 6, 96)
        loads_before = len(b.loads)
        a_addr, a_scales = a.place(b)
        w_addr, w_scales = w.place(b)
        loads = b.loads[loads_before:]
        del b.loads[loads_before:]
        loads = [dataclasses.replace(load, signal_sem=5) for load in loads]
        out_pitch = words(4 * 6)
        out = b.spm.take(12 * out_pitch)
        # Move bytes through the scratchpad while the chain runs, ahead of the DMA queue's first WAIT
        traffic = []
        for _ in range(2):
            spare = b.spm.take(768)
            src = b.mem.take(1024, 64) + int(rng.integers(0, 64))
            b.host.load(src, bytes(b.garbage(768)))
            traffic += [dma_load(src, spare, 768), dma_store(spare, b.dest.take(832, 64) + int(rng.integers(0, 64)), 768)]
        work = [wait(enc.QUEUE_ARRAY, 5, len(loads)),
                enc.Gemm(fmt_a=FMT_E4M3, fmt_b=FMT_E4M3, m=12, n=6, k=96, a_addr=a_addr, a_scale_addr=a_scales, b_addr=w_addr,
                         b_scale_addr=w_scales, out_addr=out, a_pitch=a.pitch, b_pitch=w.pitch, out_pitch=out_pitch,
                         a_scale_pitch=a.scale_pitch, b_scale_pitch=w.scale_pitch, panel=1, **enc.signal_fields(6))]
        stores = [wait(enc.QUEUE_DMA, 6, 1), dma_store(out, b.dest.take(12 * out_pitch + 64, 64), 4 * 6, rows=12, spm_row=out_pitch,
                                                       mem_row=out_pitch)]
        return loads + traffic, work, stores

    def check(self, read):
        """Both SOFTMAXes against float64 and every VEC against FP32 products of the statistics read back."""
        failures = []
        rows = self.rows
        first = SoftmaxRun(f"{self.label} first SOFTMAX", self.first, self.scale, init=1, norm=0, result_addr=self.first_mem,
                           result_pitch=self.first_pitch, stats_result_addr=self.snapshot)
        failures += first.check(read)
        before = read_stats(read, self.snapshot, rows)
        second = SoftmaxRun(f"{self.label} second SOFTMAX", self.second, self.scale, init=0, norm=1, old_m=before.m, old_d=before.d,
                            result_addr=self.second_mem, result_pitch=self.second_pitch, stats_result_addr=self.stats_mem)
        failures += second.check(read)
        after = read_stats(read, self.stats_mem, rows)
        expected = [fp32_product(self.x, as_fp32(before.alpha)[:, None]), fp32_product(self.x, as_fp32(after.alpha)[:, None])]
        expected.append(fp32_sum(as_fp32(fp32_product(self.x, as_fp32(after.recip)[:, None])), self.res))
        for name, addr, want in zip(("alpha after init", "alpha", "recip with residual"), self.out_mem, expected):
            seen = fp32_words(read(addr, (rows - 1) * self.x_pitch + 80), rows, 20, self.x_pitch)
            bad = np.argwhere(seen != want)
            if bad.size:
                row, col = bad[0]
                failures.append(f"{self.label} VEC rowscale {name}: {len(bad)} results differ from the FP32 product, first ({row}, {col}) "
                                f"0x{seen[row, col]:08x} expected 0x{want[row, col]:08x}")
        return failures


def chain(host, rng, count=1, contention=True):
    scenario = Scenario(host, rng)
    for number in range(count):
        job = ChainJob(scenario.builder(), f"chain {number}", contention)
        scenario.add(f"chain {number}", job.body, [job.check])
    return scenario


# Stochastic rounding in the training build


def stochastic(host, rng):
    scenario = Scenario(host, rng)
    runs = []
    for fmt in range(6):
        scores = rng.normal(0, 3, (5, 70)).astype(np.float32)
        runs.append(dict(label=f"{FORMAT_NAMES[fmt]} stochastic, norm", scores=scores, scale=0.5, fmt=fmt, round_mode=1))
        runs.append(dict(label=f"{FORMAT_NAMES[fmt]} stochastic, no norm", scores=scores, scale=0.5, fmt=fmt, norm=0, round_mode=1))
    runs.append(dict(label="FP32 results with round 1", scores=rng.normal(0, 3, (5, 33)).astype(np.float32), scale=0.5, round_mode=1))
    add_runs(scenario, "stochastic rounding", runs, seed=int(rng.integers(1, 1 << 32)))
    builder = scenario.builder()
    for fmt in (FMT_E4M3, FMT_E3M2):
        builder.softmax(f"{FORMAT_NAMES[fmt]} stochastic, causal", rng.normal(0, 3, (6, 50)).astype(np.float32), 1.0, fmt=fmt, causal=1,
                        q0=10, k0=8, round_mode=1)
    scenario.add_builder("stochastic rounding, causal", builder, seed=0)
    return scenario


# Legality


LEGAL_FP32 = dict(fmt=FP32, rows=4, cols=40, src_addr=0x0000, src_pitch=160, dst_addr=0x0400, dst_pitch=160, stats_addr=0x0800,
                  scale=fp32_bits(0.125), init=1, norm=1)
LEGAL_MX = dict(LEGAL_FP32, fmt=FMT_E3M2, dst_addr=0x0400, dst_pitch=64, scale_addr=0x0600, scale_pitch=2)
LEGAL_VEC = dict(ops=0, rowscale=1, rows=4, cols=20, src_addr=0x0000, src_pitch=96, dst_addr=0x0400, dst_pitch=96, stats_addr=0x0800)


def softmax_desc(base=LEGAL_FP32, **fields):
    return enc.Softmax(**(base | fields))


def vec_desc(**fields):
    return enc.Vec(**(LEGAL_VEC | fields))


def with_bit(desc, word, bit):
    """A descriptor's bytes with one more bit set."""
    value = desc.to_int() | 1 << (32 * word + bit)
    return enc.raw(value)


def softmax_rejects(spm_bytes):
    """(label, descriptor, error) for every SOFTMAX legality rule, and orders between rules."""
    end = spm_bytes
    cases = []
    for word, bit in ((1, 4), (1, 6), (1, 7), (1, 10), (1, 11), (1, 15), (1, 31), (3, 20), (4, 31), (5, 20), (6, 20), (7, 25), (8, 20),
                      (9, 20), (12, 0), (13, 5), (14, 17), (15, 31), (0, 13), (0, 16), (0, 31)):
        cases.append((f"SOFTMAX reserved bit {bit} of word {word}", with_bit(softmax_desc(), word, bit), ERR_RESERVED))
    cases += [
        ("SOFTMAX irq in its header", softmax_desc(irq=1), ERR_RESERVED),
        ("SOFTMAX reserved bit ahead of round 1 in the inference build", with_bit(softmax_desc(LEGAL_MX, round=1), 1, 4), ERR_RESERVED),
        ("SOFTMAX round 1, MX", softmax_desc(LEGAL_MX, round=1), ERR_TRAINING),
        ("SOFTMAX round 1, FP32", softmax_desc(round=1), ERR_TRAINING),
        ("SOFTMAX round 1 ahead of fmt 6", softmax_desc(LEGAL_MX, round=1, fmt=6), ERR_TRAINING),
        ("SOFTMAX fmt 6", softmax_desc(LEGAL_MX, fmt=6), ERR_FORMAT),
        ("SOFTMAX fmt 8", softmax_desc(LEGAL_MX, fmt=8), ERR_FORMAT),
        ("SOFTMAX fmt 15", softmax_desc(LEGAL_MX, fmt=15), ERR_FORMAT),
        ("SOFTMAX fmt 6 ahead of rows 0", softmax_desc(LEGAL_MX, fmt=6, rows=0), ERR_FORMAT),
        ("SOFTMAX rows 0", softmax_desc(rows=0), ERR_FIELD),
        ("SOFTMAX cols 0", softmax_desc(cols=0), ERR_FIELD),
        ("SOFTMAX flag_mode 3", softmax_desc(flag_mode=3), ERR_FIELD),
        ("SOFTMAX scale +Inf", softmax_desc(scale=0x7F800000), ERR_FIELD),
        ("SOFTMAX scale -Inf", softmax_desc(scale=0xFF800000), ERR_FIELD),
        ("SOFTMAX scale NaN", softmax_desc(scale=CANONICAL_NAN), ERR_FIELD),
        ("SOFTMAX scale NaN with a payload", softmax_desc(scale=0xFF800001), ERR_FIELD),
        ("SOFTMAX FP32 dst_pitch below 4 * cols", softmax_desc(dst_pitch=128), ERR_FIELD),
        ("SOFTMAX FP32 dst_pitch below 4 * cols and not aligned", softmax_desc(dst_pitch=150), ERR_FIELD),
        ("SOFTMAX MX dst_pitch below nb * block_bytes", softmax_desc(LEGAL_MX, dst_pitch=32), ERR_FIELD),
        ("SOFTMAX MX scale_pitch below nb", softmax_desc(LEGAL_MX, scale_pitch=1), ERR_FIELD),
        ("SOFTMAX source past the scratchpad", softmax_desc(src_addr=end - 512), ERR_FIELD),
        ("SOFTMAX FP32 results past the scratchpad", softmax_desc(dst_addr=end - 480), ERR_FIELD),
        ("SOFTMAX MX elements past the scratchpad", softmax_desc(LEGAL_MX, dst_addr=end - 224), ERR_FIELD),
        ("SOFTMAX MX scales past the scratchpad", softmax_desc(LEGAL_MX, scale_addr=end - 7), ERR_FIELD),
        ("SOFTMAX statistics past the scratchpad", softmax_desc(stats_addr=end - 96), ERR_FIELD),
        ("SOFTMAX statistics at or above the scratchpad size", softmax_desc(stats_addr=end), ERR_FIELD),
        ("SOFTMAX statistics overlapping the source", softmax_desc(stats_addr=0x0200), ERR_FIELD),
        ("SOFTMAX statistics overlapping the FP32 results", softmax_desc(stats_addr=0x0660), ERR_FIELD),
        ("SOFTMAX statistics overlapping the MX elements", softmax_desc(LEGAL_MX, stats_addr=0x0480), ERR_FIELD),
        ("SOFTMAX statistics overlapping the MX scales", softmax_desc(LEGAL_MX, stats_addr=0x05E0), ERR_FIELD),
        ("SOFTMAX MX scales in the unwritten end of the M vector", softmax_desc(LEGAL_MX, stats_addr=0x0800, scale_addr=0x0810), ERR_FIELD),
        ("SOFTMAX MX scales in the unwritten end of the recip vector", softmax_desc(LEGAL_MX, stats_addr=0x0800, scale_addr=0x0878),
         ERR_FIELD),
        ("SOFTMAX rows 0 ahead of a misaligned source", softmax_desc(rows=0, src_addr=0x10), ERR_FIELD),
        ("SOFTMAX src_addr not aligned", softmax_desc(src_addr=0x10), ERR_ALIGN),
        ("SOFTMAX src_pitch not aligned", softmax_desc(src_pitch=176), ERR_ALIGN),
        ("SOFTMAX dst_addr not aligned", softmax_desc(dst_addr=0x410), ERR_ALIGN),
        ("SOFTMAX dst_pitch not aligned", softmax_desc(dst_pitch=176), ERR_ALIGN),
        ("SOFTMAX MX dst_addr not aligned", softmax_desc(LEGAL_MX, dst_addr=0x408), ERR_ALIGN),
        ("SOFTMAX stats_addr not aligned", softmax_desc(stats_addr=0x0810), ERR_ALIGN),
        ("SOFTMAX stats_addr off by 4", softmax_desc(stats_addr=0x0804), ERR_ALIGN),
    ]
    return cases


def vec_rejects(spm_bytes):
    end = spm_bytes
    return [
        ("VEC rowscale 3", vec_desc(rowscale=3), ERR_FIELD),
        ("VEC rowscale 1 with flag_mode 3", vec_desc(flag_mode=3), ERR_FIELD),
        ("VEC rowscale 1, alpha vector past the scratchpad", vec_desc(stats_addr=end - 64), ERR_FIELD),
        ("VEC rowscale 2, recip vector past the scratchpad", vec_desc(rowscale=2, stats_addr=end - 96), ERR_FIELD),
        ("VEC rowscale 1, stats_addr not aligned", vec_desc(stats_addr=0x0810), ERR_ALIGN),
        ("VEC rowscale 2, stats_addr off by 4", vec_desc(rowscale=2, stats_addr=0x0804), ERR_ALIGN),
        ("VEC reserved bit 7 of word 1", with_bit(vec_desc(), 1, 7), ERR_RESERVED),
        ("VEC reserved bit 8 of word 1", with_bit(vec_desc(), 1, 8), ERR_RESERVED),
        ("VEC rowscale 1, reserved bit 20 of word 11", with_bit(vec_desc(), 11, 20), ERR_RESERVED),
        ("VEC rowscale 2, reserved bit 31 of word 11", with_bit(vec_desc(rowscale=2), 11, 31), ERR_RESERVED),
    ]


def clean_body(builder):
    """A load and a store of random bytes, which must finish OK."""
    count = int(builder.rng.integers(64, 400))
    addr = builder.put(builder.garbage(count), align=1)
    builder.store(addr, count)
    return [builder.loads[-1], wait(enc.QUEUE_DMA, SEM_LOADS, 1), builder.stores[-1]]


def rejects(host, rng):
    """Every illegal SOFTMAX and VEC row scale field, each in a job of its own followed by a clean job."""
    scenario = Scenario(host, rng, ring_entries=1024)
    for label, desc, error in softmax_rejects(host.spm_bytes) + vec_rejects(host.spm_bytes):
        body = clean_body(scenario.builder(spm_base=0x1000, spm_limit=0x2000))
        scenario.add(label, body[:1] + [desc] + body[1:], status=STATUS_ABORTED, error=error, index=2)
        scenario.add(f"clean job after {label}", clean_body(scenario.builder(spm_base=0x1000, spm_limit=0x2000)), flags=0)
    add_legal_corners(scenario, rng)
    return scenario


def add_legal_corners(scenario, rng):
    """Descriptors at the edge of legality, which must run: unchecked fields, odd scales and a row scale vector at the end."""
    builder = scenario.builder()
    scores = lambda rows, cols: rng.normal(0, 3, (rows, cols)).astype(np.float32)
    builder.softmax("q0 and k0 with causal 0", scores(3, 20), 0.5)
    builder.work[-1] = dataclasses.replace(builder.work[-1], q0=0xFFFF, k0=0x1234)
    builder.softmax("FP32 results with scale fields past the scratchpad", scores(3, 20), 0.5)
    builder.work[-1] = dataclasses.replace(builder.work[-1], scale_addr=0xFFFFF, scale_pitch=0xFFFFF)
    builder.softmax("one row with zero pitches", scores(1, 37), 0.5)
    builder.work[-1] = dataclasses.replace(builder.work[-1], src_pitch=0, dst_pitch=0)
    builder.softmax("scale 0", scores(2, 19), 0.0)
    builder.softmax("negative scale", scores(2, 19), -0.125)
    builder.softmax("subnormal scale", scores(2, 19), 1e-40)
    scenario.add_builder("legal SOFTMAX corners", builder, flags=0)

    # VEC row scales whose unchecked statistics address lies anywhere, and an alpha vector that ends the scratchpad
    builder = JobBuilder(scenario.host, rng, scenario.jobs)
    scenario.jobs += 1
    rows, cols = 4, 20
    x = rng.normal(0, 2, (rows, cols)).astype(np.float32)
    pitch = 96
    src = builder.put(builder.table(x, pitch))
    dst = [builder.spm.take(rows * pitch) for _ in range(3)]
    end = scenario.host.spm_bytes
    alpha = rng.normal(0, 1, rows).astype(np.float32)
    builder.put(alpha.astype("<f4").tobytes() + bytes(16), spm_addr=end - 32)
    common = dict(rows=rows, cols=cols, src_addr=src, src_pitch=pitch, dst_pitch=pitch, flag_mode=enc.FLAGS_STICKY, **enc.signal_fields(SEM_VQ))
    builder.work += [enc.Vec(ops=enc.VEC_RELU, rowscale=0, stats_addr=0x811, dst_addr=dst[0], **common),
                     enc.Vec(ops=enc.VEC_RELU, rowscale=0, stats_addr=0xFFFFF, dst_addr=dst[1], **common),
                     enc.Vec(ops=0, rowscale=1, stats_addr=end - 32 - 2 * 32, dst_addr=dst[2], **common)]
    outs = [builder.store(addr, 4 * cols, rows, pitch) for addr in dst]

    def check(read):
        failures = []
        relu = np.where(x > 0, x, np.float32(0)).view(np.uint32)
        for name, addr, want in (("rowscale 0, stats_addr 0x811", outs[0], relu), ("rowscale 0, stats_addr 0xFFFFF", outs[1], relu),
                                 ("alpha vector ending the scratchpad", outs[2], fp32_product(x, alpha[:, None]))):
            seen = fp32_words(read(addr, (rows - 1) * pitch + 4 * cols), rows, cols, pitch)
            if not np.array_equal(seen, want):
                failures.append(f"legal VEC {name}: results differ from the FP32 reference")
        return failures

    scenario.add_builder("legal VEC row scale corners", builder, [check])

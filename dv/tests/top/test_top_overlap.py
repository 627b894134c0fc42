"""Array descriptors side by side in one queue"""

import time

import cocotb
import numpy as np

from model import conv as model_conv
from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model import quant
from model.errors import STATUS_OK
from model.npu import Context
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, wait
from tb.operands import check_bound, make_operand
from test_top import record_addr
from test_top_ext import (Stage, check_gemm_bound, dequantize, dirty_tail, fp32_table, garbage, place_bytes, place_rows, read_fp32,
                          words)
from test_top_training import Bf16, check_drain, expected_drain, pad_to

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000

I8, E5M2, E4M3, E3M2, E2M3, E2M1, BF16 = (fm.FMT_MXINT8, fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1, fm.FMT_BF16)

SETTINGS = {
    "inference": MemoryConfig.stalls(0.25, read_latency=80, read_jitter=40, write_latency=30, in_order=False),
    "conflicts": MemoryConfig.stalls(0.3, read_latency=60, read_jitter=30, write_latency=40, in_order=False),
    "training": MemoryConfig.stalls(0.25, read_latency=100, read_jitter=40, write_latency=50, in_order=False),
    "slow_writes": MemoryConfig.stalls(0.05, read_latency=40, read_jitter=10, write_latency=400),
}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def name(fmt):
    return fm.FORMAT_NAMES[fmt]


class Gemm:
    """A GEMM with its operands, and its result in the scratchpad or in system memory."""

    def __init__(self, stage, rng, fmt_a, fmt_b, m, n, k, acc=False, out_mem=False, out_at=None, panel=1, pitch=None, mem_at=None):
        self.stage, self.fmt_a, self.fmt_b, self.m, self.n, self.k = stage, fmt_a, fmt_b, m, n, k
        self.acc, self.out_mem, self.kind = acc, out_mem, "GEMM"
        fields = {}

        # Place the operands
        if fmt_a == BF16:
            self.a, self.b = Bf16.random(rng, m, k, spread=2.0), Bf16.random(rng, n, k)
            for side, operand in (("a", self.a), ("b", self.b)):
                image, row_pitch = operand.image(rng, False)
                fields[f"{side}_addr"] = stage.put(image)
                fields[f"{side}_pitch"] = row_pitch
        else:
            self.a, self.b = make_operand(rng, fmt_a, m, k), make_operand(rng, fmt_b, n, k, spread=0.5)
            for side, operand, extra in (("a", self.a, 1), ("b", self.b, 2)):
                fields[f"{side}_addr"] = stage.put(operand.element_bytes())
                fields[f"{side}_pitch"] = operand.pitch
                fields[f"{side}_scale_addr"] = stage.put(place_bytes(rng, operand.scales, operand.blocks + extra), align=1)
                fields[f"{side}_scale_pitch"] = operand.blocks + extra

        # Lay out C, with partial sums for acc=load or random bytes in every gap
        self.init = None
        if out_at is None:
            self.out_pitch = pitch or words(4 * n) + 32 * int(rng.integers(0, 2))
            if acc:
                self.init = (rng.standard_normal((m, n)) * 4).astype(np.float32)
                image = fp32_table(rng, m, n, self.out_pitch, self.init)
            else:
                image = garbage(rng, (m - 1) * self.out_pitch + words(4 * n))
            self.out_addr = stage.put(image)
        else:
            self.out_addr, self.out_pitch = out_at
        self.size = (m - 1) * self.out_pitch + words(4 * n)
        self.rows, self.cols = m, n
        self.mem_addr = (mem_at or stage.dest.take(self.size, 64)) if out_mem else 0
        self.desc = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, acc=int(acc), out_kind=int(out_mem), panel=panel, m=m, n=n, k=k,
                             out_addr=self.out_addr, out_pitch=self.out_pitch, out_mem_addr=self.mem_addr, **fields)

    def label(self):
        place = " to system memory" if self.out_mem else ""
        return f"GEMM {name(self.fmt_a)} x {name(self.fmt_b)} M={self.m} N={self.n} K={self.k}{' acc=load' if self.acc else ''}{place}"

    def result(self, env):
        return read_fp32(env, self.result_addr, self.m, self.n, self.out_pitch)

    def check(self, env):
        """The result against the Numerics bound; returns the outputs checked."""
        result = self.result(env)
        if self.fmt_a == BF16:
            checked = check_gemm_bound(self.label(), BF16, BF16, result, pad_to(self.a.values, 4), pad_to(self.b.values, 4), init=self.init)
        else:
            failures, checked = check_bound(self.a, self.b, result, init=self.init)
            if failures:
                row, error, bound = failures[0]
                raise TestFailure(f"{self.label()}: {len(failures)} outputs break the bound, first C[{row // self.n}][{row % self.n}] "
                                  f"error {error:.3e} bound {bound:.3e}")
        if self.out_mem:
            check_drain(env, self.label(), self.mem_addr, self.out_pitch, self.m, self.n)
        return checked


class Conv:
    """A CONV or DWCONV with random codes in every gap and past C_in, laid out as in the CONV tests."""

    def __init__(self, stage, rng, fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size, depthwise=False, acc=False,
                 out_mem=False, out_at=None, pitch=None, mem_at=None):
        self.stage, self.fmt_a, self.fmt_b, self.c_in, self.stride, self.pad = stage, fmt_a, fmt_b, c_in, stride, pad
        self.depthwise, self.acc, self.out_mem, self.kind = depthwise, acc, out_mem, "DWCONV" if depthwise else "CONV"
        height, width = size
        self.out_h, self.out_w = out_size
        self.channels = c_in if depthwise else c_out
        self.pixels = self.out_h * self.out_w
        nb = -(-c_in // 32)
        taps = kernel * kernel
        pixel_read = words(nb * model_gemm.block_bytes(fmt_a))
        tap_read = words(nb * model_gemm.block_bytes(fmt_b))

        # Quantize the input, one row of blocks per pixel
        ifm_codes, ifm_scales, _ = quant.quantize_matrix(fmt_a, rng.standard_normal((height * width, c_in)) * 2)
        self.ifm = dequantize(fmt_a, ifm_codes[:, :c_in], ifm_scales).reshape(height, width, c_in)
        ifm_codes = dirty_tail(rng, fmt_a, ifm_codes, c_in)
        pixel_pitch = pixel_read + 32 * int(rng.integers(0, 2))
        ifm_scale_pitch = nb + int(rng.integers(0, 3))
        ifm_image = place_rows(rng, fmt_a, ifm_codes, pixel_pitch, pixel_read)
        self.ifm_addr = stage.put(ifm_image)
        ifm_scale_addr = stage.put(place_bytes(rng, ifm_scales, ifm_scale_pitch), align=1)

        # Quantize the weights, one row of blocks per tap
        weight_rows = taps if depthwise else c_out * taps
        w_codes, w_scales, _ = quant.quantize_matrix(fmt_b, rng.standard_t(3, (weight_rows, c_in)))
        w_values = dequantize(fmt_b, w_codes[:, :c_in], w_scales)
        w_codes = dirty_tail(rng, fmt_b, w_codes, c_in)
        if depthwise:
            self.weights = w_values.reshape(kernel, kernel, c_in).transpose(2, 0, 1)
            w_pitch = tap_read + 32 * int(rng.integers(0, 2))
            w_scale_pitch = nb + int(rng.integers(0, 3))
            w_image = place_rows(rng, fmt_b, w_codes, w_pitch, tap_read)
            w_scale_image = place_bytes(rng, w_scales, w_scale_pitch)
        else:
            self.weights = w_values.reshape(c_out, kernel, kernel, c_in)
            w_pitch = taps * tap_read + 32 * int(rng.integers(0, 2))
            w_scale_pitch = taps * nb + int(rng.integers(0, 4))
            w_image = garbage(rng, (c_out - 1) * w_pitch + taps * tap_read)
            w_scale_image = garbage(rng, (c_out - 1) * w_scale_pitch + taps * nb)
            for channel in range(c_out):
                rows = slice(channel * taps, (channel + 1) * taps)
                channel_image = place_rows(rng, fmt_b, w_codes[rows], tap_read, tap_read)
                w_image[channel * w_pitch : channel * w_pitch + len(channel_image)] = channel_image
                scale_bytes = w_scales[rows].astype(np.uint8).tobytes()
                w_scale_image[channel * w_scale_pitch : channel * w_scale_pitch + len(scale_bytes)] = scale_bytes
        w_addr = stage.put(w_image)
        w_scale_addr = stage.put(w_scale_image, align=1)

        # Lay out the results, with partial sums for acc=load or random bytes in every gap
        self.init = None
        if out_at is None:
            self.out_pitch = pitch or words(4 * self.channels) + 32 * int(rng.integers(0, 2))
            if acc:
                self.init = (rng.standard_normal((self.pixels, self.channels)) * 4).astype(np.float32)
                out_image = fp32_table(rng, self.pixels, self.channels, self.out_pitch, self.init)
            else:
                out_image = garbage(rng, (self.pixels - 1) * self.out_pitch + words(4 * self.channels))
            self.out_addr = stage.put(out_image)
        else:
            self.out_addr, self.out_pitch = out_at
        self.size = (self.pixels - 1) * self.out_pitch + words(4 * self.channels)
        self.rows, self.cols = self.pixels, self.channels
        self.mem_addr = (mem_at or stage.dest.take(self.size, 64)) if out_mem else 0

        cls = enc.DwConv if depthwise else enc.Conv
        self.desc = cls(
            fmt_a=fmt_a, fmt_b=fmt_b, acc=int(acc), out_kind=int(out_mem), kernel_h_m1=kernel - 1, kernel_w_m1=kernel - 1,
            stride_m1=stride - 1, pad=pad, c_in=c_in, c_out=self.channels, in_h=height, in_w=width, out_h=self.out_h, out_w=self.out_w,
            ifm_addr=self.ifm_addr, ifm_scale_addr=ifm_scale_addr, w_addr=w_addr, w_scale_addr=w_scale_addr, out_addr=self.out_addr,
            pixel_pitch=pixel_pitch, w_pitch=w_pitch, out_pitch=self.out_pitch, ifm_scale_pitch=ifm_scale_pitch,
            w_scale_pitch=w_scale_pitch, out_mem_addr=self.mem_addr,
        )

    def label(self):
        place = " to system memory" if self.out_mem else ""
        return (f"{self.kind} {name(self.fmt_a)} x {name(self.fmt_b)} C={self.c_in} {self.desc.kernel_h_m1 + 1}x{self.desc.kernel_w_m1 + 1} "
                f"stride {self.stride} pad {self.pad} {self.desc.in_h}x{self.desc.in_w} -> {self.out_h}x{self.out_w}"
                f"{' acc=load' if self.acc else ''}{place}")

    def check(self, env):
        """The result against onnxruntime and the Numerics bound; returns the outputs checked."""
        # Import onnxruntime only where a convolution is checked, because loading it is slow
        from checks import conv as conv_check

        result = read_fp32(env, self.result_addr, self.pixels, self.channels, self.out_pitch)
        result = result.reshape(self.out_h, self.out_w, self.channels)
        init = None if self.init is None else self.init.reshape(self.out_h, self.out_w, self.channels)
        failures, checked = conv_check.check(self.fmt_a, self.fmt_b, result, self.ifm, self.weights, self.stride, self.pad, self.depthwise, init)
        if failures:
            y, x, channel, error, bound = failures[0]
            raise TestFailure(f"{self.label()}: {len(failures)} outputs off onnxruntime, first ({y}, {x}) channel {channel} error {error:.3e} bound {bound:.3e}")
        expect(checked == result.size, f"{self.label()}: only {checked} of {result.size} outputs are finite")
        if self.out_mem:
            check_drain(env, self.label(), self.mem_addr, self.out_pitch, self.pixels, self.channels)
        return checked


def bounding(env, op):
    """Bounding (read, write) ranges of a descriptor's footprint, from the model, with the write side tagged by memory."""
    context = Context(bool(env.training), None, None, env.spm_bytes, array_rows=env.rows, array_cols=env.cols)
    handler = model_gemm if op.kind == "GEMM" else model_conv
    footprint = handler.footprint(op.desc, context)
    span = lambda ranges: (min(lo for lo, _ in ranges), max(hi for _, hi in ranges)) if ranges else None
    writes = ("mem", span(footprint.mem_write)) if footprint.mem_write else ("spm", span(footprint.spm_write))
    return span(footprint.spm_read), writes


def conflicts(env, first, second):
    """True when the second descriptor must wait for the first, by the footprint rule."""
    read1, (where1, write1) = bounding(env, first)
    read2, (where2, write2) = bounding(env, second)
    meets = lambda x, y: x is not None and y is not None and x[0] < y[1] and y[0] < x[1]
    same = where1 == where2
    return (where1 == "spm" and meets(read2, write1)) or (where2 == "spm" and meets(write2, read1)) or (same and meets(write1, write2))


class Pair:
    """One job: the loads of two array descriptors, one WAIT, the two descriptors back to back, then the stores.

    The two descriptors get their own scratchpad halves unless a builder
    places the second against the first. Both stores wait for both
    descriptors, so that a conflicting pair stores the final bytes.
    """

    def __init__(self, env, model, rng, number, build_first, build_second, conflict=False):
        half = env.spm_bytes // 2
        stages = [Stage(env, model, rng, SOURCE + (2 * number + side) * 0x100000, spm_base=side * half, spm_limit=(side + 1) * half,
                        dest_base=DEST + (2 * number + side) * 0x10000) for side in (0, 1)]
        self.first = build_first(stages[0], rng)
        self.second = build_second(stages[1], rng, self.first)
        self.ops = (self.first, self.second)
        self.conflict = conflict
        expect(conflicts(env, self.first, self.second) == conflict,
               f"{self.label()}: the footprints {'do not ' if conflict else ''}conflict, against the intent of the case")

        loads = stages[0].loads + stages[1].loads
        body = loads + [wait(enc.QUEUE_ARRAY, 1, len(loads))]
        stores = []
        for sem, op in zip((2, 3), self.ops):
            if op.out_mem:
                op.result_addr = op.mem_addr
                body.append(op.desc)
                continue
            op.desc.signal_en, op.desc.signal_sem = 1, sem
            body.append(op.desc)
            store, op.result_addr = op.stage.store(op.out_addr, op.size)
            stores.append((sem, store))
        if conflict:
            body += [wait(enc.QUEUE_DMA, sem, 1) for sem, _ in stores] + [store for _, store in stores]
        else:
            for sem, store in stores:
                body += [wait(enc.QUEUE_DMA, sem, 1), store]
        self.body = body

    def label(self):
        return f"{self.first.label()}, then {self.second.label()}"


def gemm(fmt_a, fmt_b, m, n, k, **options):
    return lambda stage, rng, *_, **more: Gemm(stage, rng, fmt_a, fmt_b, m, n, k, **options, **more)


def conv(fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size, **options):
    return lambda stage, rng, *_, **more: Conv(stage, rng, fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size, **options, **more)


def dwconv(fmt_a, fmt_b, c_in, size, kernel, stride, pad, out_size, **options):
    return conv(fmt_a, fmt_b, c_in, c_in, size, kernel, stride, pad, out_size, depthwise=True, **options)


# Disjoint pairs in the inference build, with K and C_in off multiples of 32
INFERENCE_PAIRS = (
    (gemm(I8, I8, 6, 5, 45), conv(E4M3, E2M3, 40, 3, (8, 8), 3, 2, 1, (5, 5))),
    (conv(E2M1, E2M1, 17, 4, (7, 7), 3, 1, 1, (7, 7)), gemm(E4M3, E2M3, 7, 3, 70)),
    (conv(I8, I8, 24, 5, (6, 7), 3, 1, 1, (6, 7)), dwconv(E2M3, E4M3, 20, (5, 7), 5, 1, 2, (5, 7))),
    (dwconv(E2M1, E5M2, 13, (8, 8), 3, 2, 1, (4, 4)), conv(E4M3, E2M3, 40, 3, (6, 6), 3, 1, 1, (6, 6), acc=True)),
    (gemm(E2M3, E4M3, 5, 6, 77, acc=True), dwconv(I8, I8, 7, (8, 7), 3, 2, 1, (4, 4))),
    (gemm(E2M1, E2M1, 9, 2, 101), gemm(E3M2, E2M1, 4, 7, 33)),
    (conv(E5M2, E2M1, 9, 6, (5, 5), 1, 1, 0, (5, 5)), conv(E2M3, E3M2, 33, 2, (6, 5), 3, 2, 1, (3, 3))),
)


def raw_dwconv(fmt_a, fmt_b, c_in, size, kernel, stride, pad, out_size):
    """A DWCONV with acc=load whose partial sums are the first descriptor's result."""
    return lambda stage, rng, first: Conv(stage, rng, fmt_a, fmt_b, c_in, c_in, size, kernel, stride, pad, out_size, depthwise=True,
                                          acc=True, out_at=(first.out_addr, first.out_pitch))


def war_gemm(fmt_a, fmt_b, m, n, k):
    """A GEMM that writes over the first descriptor's input."""
    return lambda stage, rng, first: Gemm(stage, rng, fmt_a, fmt_b, m, n, k, out_at=(first.ifm_addr, words(4 * n)))


def waw_conv(fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size):
    """A CONV that writes over the first descriptor's result, from its second row on."""
    def build(stage, rng, first):
        return Conv(stage, rng, fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size,
                    out_at=(first.out_addr + first.out_pitch, first.out_pitch))
    return build


def beside(make):
    """Store the second result 32 bytes into the first one's rows in system memory, at the same pitch.

    The bytes never meet, but the bounding ranges do, so the second must wait.
    """
    return lambda stage, rng, first: make(stage, rng, pitch=first.out_pitch, mem_at=first.mem_addr + 32)


def over(make):
    """Store the second result over the first one's in system memory."""
    return lambda stage, rng, first: make(stage, rng, pitch=first.out_pitch, mem_at=first.mem_addr)


# Conflicting pairs: read after write, write after read and write after write
CONFLICT_PAIRS = (
    (gemm(E4M3, E2M1, 16, 20, 45), raw_dwconv(E2M3, E4M3, 20, (4, 4), 3, 1, 1, (4, 4))),
    (conv(I8, I8, 24, 5, (6, 6), 3, 1, 1, (6, 6)), war_gemm(E4M3, E4M3, 6, 8, 50)),
    (dwconv(E4M3, E5M2, 8, (5, 5), 3, 1, 1, (5, 5)), waw_conv(E2M1, E2M3, 8, 8, (4, 4), 3, 1, 1, (4, 4))),
    (conv(E2M3, E2M3, 40, 6, (6, 6), 3, 2, 1, (3, 3)), raw_dwconv(I8, I8, 6, (3, 3), 3, 1, 1, (3, 3))),
)

# Training build: BF16 GEMMs beside MX CONV and DWCONV, and results in system memory on both sides
TRAINING_PAIRS = (
    (gemm(BF16, BF16, 6, 5, 45), conv(E4M3, E2M3, 40, 3, (8, 8), 3, 2, 1, (5, 5))),
    (conv(E2M1, E4M3, 17, 4, (6, 6), 3, 1, 1, (6, 6)), gemm(BF16, BF16, 7, 3, 70, acc=True)),
    (dwconv(I8, I8, 20, (5, 6), 3, 1, 1, (5, 6)), gemm(BF16, BF16, 5, 6, 37)),
    (gemm(E2M3, E4M3, 5, 6, 77, acc=True), dwconv(E2M1, E2M1, 13, (8, 8), 3, 2, 1, (4, 4))),
    (conv(E4M3, E2M3, 40, 5, (6, 6), 3, 1, 1, (6, 6), out_mem=True), gemm(I8, I8, 9, 5, 45, out_mem=True)),
    (gemm(BF16, BF16, 9, 6, 45, out_mem=True), conv(E2M3, E4M3, 24, 3, (6, 7), 3, 2, 1, (3, 4), out_mem=True)),
    (gemm(E4M3, E2M1, 6, 4, 33, out_mem=True), dwconv(E5M2, E2M3, 11, (5, 5), 3, 1, 1, (5, 5), out_mem=True)),
)

# Training build, conflicting pairs: a BF16 GEMM over a CONV's input, and results in system memory whose ranges meet
TRAINING_CONFLICTS = (
    (conv(I8, I8, 24, 5, (6, 6), 3, 1, 1, (6, 6), out_mem=True), war_gemm(BF16, BF16, 6, 8, 50)),
    (gemm(E4M3, E2M3, 6, 5, 45, out_mem=True, pitch=64), beside(conv(E2M1, E4M3, 17, 3, (5, 5), 3, 2, 1, (3, 3), out_mem=True))),
    (dwconv(E2M3, E2M3, 7, (4, 4), 3, 1, 1, (4, 4), out_mem=True, pitch=64), beside(gemm(BF16, BF16, 9, 4, 37, out_mem=True))),
    (gemm(E2M1, E2M3, 9, 3, 40, out_mem=True), over(conv(E3M2, E5M2, 20, 3, (5, 5), 3, 2, 1, (3, 3), out_mem=True))),
)


def drain_times(env, op):
    """Cycles of the AW and of the B response of each result burst of a descriptor that stores to system memory."""
    want = set(expected_drain(env, op.mem_addr, op.out_pitch, op.rows, op.cols))
    mine = lambda burst: burst.ident == 33 and (burst.addr, burst.strobes[0]) in want
    return [burst.accept for burst in env.mem.writes if mine(burst)], [cycle for cycle, burst in env.mem.responses if mine(burst)]


def check_store_order(env, job_id, pair, overlap=False):
    """A conflicting second descriptor stores nothing before the first has retired; returns the problem or None.

    With overlap, a disjoint second descriptor must store some of its
    results before the first one's last B response, which is 400 cycles
    after its last store, because tiles of consecutive descriptors follow
    each other without a gap.
    """
    bursts = lambda op: set(expected_drain(env, op.mem_addr, op.out_pitch, op.rows, op.cols))
    if bursts(pair.first) & bursts(pair.second):
        env.log.info("job %d: both results store to the same places, so the image alone shows their order", job_id)
        return None
    first_aw, first_b = drain_times(env, pair.first)
    second_aw, _ = drain_times(env, pair.second)
    if not (first_aw and first_b and second_aw):
        return f"job {job_id}: result bursts missing on ID 33"
    early = sum(cycle < max(first_b) for cycle in second_aw)
    env.log.info("job %d: %d of %d result bursts of the %s start before the last B response of the %s", job_id, early, len(second_aw),
                 pair.second.kind, pair.first.kind)
    if pair.conflict and early:
        return (f"job {job_id}: {early} result bursts of the {pair.second.kind} start before the last B response of the "
                f"{pair.first.kind} at cycle {max(first_b)}, though their footprints conflict")
    if overlap and not early:
        return (f"job {job_id}: the {pair.second.kind} stores its first result at cycle {min(second_aw)}, after the last B response "
                f"of the {pair.first.kind} at cycle {max(first_b)}, so it did not start beside it")
    return None


# Disjoint pairs that both store to system memory, with two GEMMs last
STORE_PAIRS = TRAINING_PAIRS[4:] + ((gemm(E4M3, E2M3, 6, 5, 45, out_mem=True), gemm(I8, I8, 9, 5, 45, out_mem=True)),)


async def run_pairs(dut, setting, pairs, training, conflict=False, overlap=False, max_cycles=400_000):
    env = Env(dut, config=SETTINGS[setting])
    await env.start()
    expect(env.training == training, f"this test needs TRAINING={training}")
    expect(env.spm_bytes == 32 * 1024, "this test needs the reduced build with a 32 KiB scratchpad")
    started = time.monotonic()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    jobs = []
    for number, (first, second) in enumerate(pairs):
        pair = Pair(env, model, rng, number, first, second, conflict=conflict)
        ring.add_job(400 + number, pair.body, record_addr(400 + number), irq=1)
        jobs.append(pair)
        dut._log.info("job %d: %s%s", 400 + number, pair.label(), ", footprints conflict" if conflict else "")
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=max_cycles)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    dut._log.info("%d jobs: records and the whole memory image match the model", len(jobs))

    # Check the order of the result stores where both go to system memory
    problems = [check_store_order(env, 400 + number, pair, overlap) for number, pair in enumerate(jobs) if pair.first.out_mem and pair.second.out_mem]
    problems = [problem for problem in problems if problem]
    expect(not problems, "; ".join(problems))

    # Check the results of the disjoint pairs against an independent reference as well
    total = 0
    if not conflict:
        for pair in jobs:
            for op in pair.ops:
                total += op.check(env)
        dut._log.info("%d outputs within the Numerics bound", total)
    dut._log.info("%.0f s", time.monotonic() - started)


@cocotb.test()
async def overlap_inference(dut):
    """Disjoint GEMM, CONV and DWCONV pairs back to back in the array queue, in mixed MX formats."""
    await run_pairs(dut, "inference", INFERENCE_PAIRS, training=0)


@cocotb.test()
async def overlap_conflicts(dut):
    """Pairs whose footprints conflict: the second waits, and the image still matches the model."""
    await run_pairs(dut, "conflicts", CONFLICT_PAIRS, training=0, conflict=True)


@cocotb.test()
async def overlap_training(dut):
    """Training build: BF16 GEMMs beside MX CONV and DWCONV, and results to system memory on both sides."""
    await run_pairs(dut, "training", TRAINING_PAIRS, training=1)


@cocotb.test()
async def overlap_training_conflicts(dut):
    """Training build: a BF16 GEMM over the input of a CONV, and GEMM and CONV results whose system memory ranges meet."""
    await run_pairs(dut, "training", TRAINING_CONFLICTS, training=1, conflict=True)


@cocotb.test()
async def overlap_store_latency(dut):
    """Training build: disjoint pairs that both store to system memory, with B responses 400 cycles late, must overlap."""
    await run_pairs(dut, "slow_writes", STORE_PAIRS, training=1, overlap=True, max_cycles=60_000)

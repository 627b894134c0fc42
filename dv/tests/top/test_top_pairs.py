"""Every GEMM format pair at the top level"""

import time

import cocotb
import numpy as np

from model import encode as enc
from model import formats as fm
from model.errors import STATUS_OK
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, wait
from tb.operands import check_bound, make_operand
from test_top import record_addr
from test_top_ext import ConvCase, Stage, check_gemm_bound, place_bytes, read_fp32, words
from test_top_training import Bf16, TransposeCase, check_drain, conv_to_memory, new_model, pad_to

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000

MX_FLOAT = (fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1)

# Pairs of each registered test, and the memory timing it runs under
GROUPS = {
    "pairs_fp8": ([(a, b) for a in (fm.FMT_E5M2, fm.FMT_E4M3) for b in MX_FLOAT],
                  MemoryConfig.stalls(0.2, read_latency=60, read_jitter=30, write_latency=30, in_order=False)),
    "pairs_fp6": ([(a, b) for a in (fm.FMT_E3M2, fm.FMT_E2M3) for b in MX_FLOAT],
                  MemoryConfig.stalls(0.3, read_latency=100, read_jitter=50, write_latency=50, in_order=False)),
    "pairs_fp4_int8_bf16": ([(fm.FMT_E2M1, b) for b in MX_FLOAT] + [(fm.FMT_MXINT8, fm.FMT_MXINT8), (fm.FMT_BF16, fm.FMT_BF16)],
                            MemoryConfig.stalls(0.15, read_latency=40, read_jitter=10, write_latency=20)),
}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def split_blocks(fmt_a, fmt_b):
    """Blocks before the K split that keep both operands' second halves 32-byte aligned."""
    widths = {fm.element_bits(fmt_a), fm.element_bits(fmt_b)}
    if 6 in widths:
        return 4
    if 4 in widths:
        return 2
    return 1


class PairCase:
    """One job: a GEMM over all of K and the same GEMM split in K with acc=load.

    K is never a multiple of 32, and the stored codes past K are random. On
    odd jobs the full-K GEMM stores to system memory.
    """

    def __init__(self, env, model, rng, number, fmt_a, fmt_b, shape=None):
        self.fmt_a, self.fmt_b = fmt_a, fmt_b
        bf16 = fmt_a == fm.FMT_BF16
        self.split = 32 if bf16 else 32 * split_blocks(fmt_a, fmt_b)
        self.k = int(rng.integers(self.split + 1, self.split + 100))
        if self.k % 32 == 0:
            self.k += 1 + int(rng.integers(0, 30))
        self.m, self.n = int(rng.integers(3, 10)), int(rng.integers(2, 8))
        if shape is not None:
            self.m, self.n, self.k = shape
        self.panel = 1 + number % 3
        self.out_mem = number % 2 == 1
        m, n, k = self.m, self.n, self.k
        self.label = f"{fm.FORMAT_NAMES[fmt_a]} x {fm.FORMAT_NAMES[fmt_b]} M={m} N={n} K={k} split at {self.split}"
        stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)

        # Place the operands
        fields = {}
        if bf16:
            self.a, self.b = Bf16.random(rng, m, k, spread=2.0), Bf16.random(rng, n, k)
            for side, operand in (("a", self.a), ("b", self.b)):
                image, pitch = operand.image(rng, False)
                fields[f"{side}_addr"] = stage.put(image)
                fields[f"{side}_pitch"] = pitch
            step = {"a": 2 * self.split, "b": 2 * self.split}
            scale_step = 0
        else:
            self.a, self.b = make_operand(rng, fmt_a, m, k), make_operand(rng, fmt_b, n, k, spread=0.5)
            for side, operand, extra in (("a", self.a, 1), ("b", self.b, 3)):
                fields[f"{side}_addr"] = stage.put(operand.element_bytes())
                fields[f"{side}_pitch"] = operand.pitch
                fields[f"{side}_scale_addr"] = stage.put(place_bytes(rng, operand.scales, operand.blocks + extra), align=1)
                fields[f"{side}_scale_pitch"] = operand.blocks + extra
            blocks = self.split // 32
            step = {"a": blocks * 32 * fm.element_bits(fmt_a) // 8, "b": blocks * 32 * fm.element_bits(fmt_b) // 8}
            scale_step = blocks

        # Lay out the results
        self.out_pitch = words(4 * n) + 32 * int(rng.integers(0, 2))
        size = m * self.out_pitch
        c_full, c_split = stage.take(size), stage.take(size)
        part_store, self.part_at = stage.store(c_split, size, sem=4)
        split_store, self.split_at = stage.store(c_split, size)
        common = dict(fmt_a=fmt_a, fmt_b=fmt_b, m=m, n=n, panel=self.panel, out_pitch=self.out_pitch)
        second = dict(fields)
        for side in "ab":
            second[f"{side}_addr"] += step[side]
            if not bf16:
                second[f"{side}_scale_addr"] += scale_step

        body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY)]
        if self.out_mem:
            self.full_at = stage.dest.take(size, 64)
            body.append(enc.Gemm(k=k, out_addr=c_full, out_kind=1, out_mem_addr=self.full_at, **common, **fields))
            full_stores = []
        else:
            full_store, self.full_at = stage.store(c_full, size)
            body.append(enc.Gemm(k=k, out_addr=c_full, **common, **fields, **enc.signal_fields(2)))
            full_stores = [wait(enc.QUEUE_DMA, 2, 1), full_store]
        body += [
            enc.Gemm(k=self.split, out_addr=c_split, **common, **fields, **enc.signal_fields(3)),
            wait(enc.QUEUE_DMA, 3, 1),
            part_store,
            wait(enc.QUEUE_ARRAY, 4, 1),
            enc.Gemm(k=k - self.split, acc=1, out_addr=c_split, **common, **second, **enc.signal_fields(5)),
        ]
        self.body = body + full_stores + [wait(enc.QUEUE_DMA, 5, 1), split_store]

    def check(self, env):
        read = lambda addr: read_fp32(env, addr, self.m, self.n, self.out_pitch)
        full, part, split = read(self.full_at), read(self.part_at), read(self.split_at)
        if self.fmt_a == fm.FMT_BF16:
            a, b, s = self.a.values, self.b.values, self.split
            checked = check_gemm_bound(f"{self.label} full K", 6, 6, full, pad_to(a, 4), pad_to(b, 4))
            checked += check_gemm_bound(f"{self.label} first part", 6, 6, part, pad_to(a[:, :s], 4), pad_to(b[:, :s], 4))
            checked += check_gemm_bound(f"{self.label} second part", 6, 6, split, pad_to(a[:, s:], 4), pad_to(b[:, s:], 4), init=part)
        else:
            blocks = self.split // 32
            checked = 0
            for label, result, first, count, init in (("full K", full, 0, None, None), ("first part", part, 0, blocks, None),
                                                       ("second part", split, blocks, None, part)):
                failures, number = check_bound(self.a, self.b, result, first, count, init)
                if failures:
                    row, error, bound = failures[0]
                    raise TestFailure(f"{self.label} {label}: {len(failures)} outputs break the bound, first C[{row // self.n}][{row % self.n}] "
                                      f"error {error:.3e} bound {bound:.3e}")
                checked += number
        if self.out_mem:
            check_drain(env, self.label, self.full_at, self.out_pitch, self.m, self.n, self.panel)
        expect(checked == 3 * self.m * self.n, f"{self.label}: {3 * self.m * self.n - checked} outputs are not finite")
        return checked


async def run_pairs(dut, group):
    pairs, config = GROUPS[group]
    env = Env(dut, config=config)
    await env.start()
    expect(env.training == 1, "the format pairs need the training build, for BF16")
    started = time.monotonic()
    rng = np.random.default_rng(env.seed)
    model = new_model(env)
    ring = enc.Ring(RING_BASE, 256)
    cases = []
    for number, (fmt_a, fmt_b) in enumerate(pairs):
        case = PairCase(env, model, rng, number, fmt_a, fmt_b)
        ring.add_job(200 + number, case.body, record_addr(200 + number), irq=1)
        cases.append(case)
        dut._log.info("job %d: %s, panel %d%s", 200 + number, case.label, case.panel, ", full K to system memory" if case.out_mem else "")
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=40_000)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    total = 0
    for case in cases:
        checked = case.check(env)
        total += checked
        dut._log.info("%s: image matches the model, %d outputs within the bound", case.label, checked)
    dut._log.info("%d format pairs, %d outputs within the bound, %.0f s", len(cases), total, time.monotonic() - started)


@cocotb.test()
async def pairs_fp8(dut):
    """E5M2 and E4M3 against every MX floating-point format, K not a multiple of 32, with an acc=load split."""
    await run_pairs(dut, "pairs_fp8")


@cocotb.test()
async def pairs_fp6(dut):
    """E3M2 and E2M3 against every MX floating-point format, K not a multiple of 32, with an acc=load split."""
    await run_pairs(dut, "pairs_fp6")


@cocotb.test()
async def pairs_fp4_int8_bf16(dut):
    """E2M1 against every MX floating-point format, MXINT8 x MXINT8 and BF16 x BF16, K not a multiple of 32, with an acc=load split."""
    await run_pairs(dut, "pairs_fp4_int8_bf16")


# Shipped size, one job each


SHIPPED = {
    "shipped_8bit": (fm.FMT_E4M3, fm.FMT_E5M2, (37, 19, 301)),
    "shipped_6bit": (fm.FMT_E2M3, fm.FMT_E3M2, (21, 17, 203)),
    "shipped_4bit": (fm.FMT_E2M1, fm.FMT_E2M1, (33, 10, 150)),
    "shipped_bf16": (fm.FMT_BF16, fm.FMT_BF16, (18, 25, 90)),
}
SHIPPED_CONV_MEM = (
    (False, dict(fmt_a=fm.FMT_E5M2, fmt_b=fm.FMT_E4M3, c_in=24, c_out=11, size=(7, 9), kernel=3, stride=2, pad=1, out_size=(4, 5), acc=True)),
    (True, dict(fmt_a=fm.FMT_MXINT8, fmt_b=fm.FMT_MXINT8, c_in=21, c_out=21, size=(6, 7), kernel=5, stride=1, pad=2, out_size=(6, 7))),
)
SHIPPED_CONFIG = MemoryConfig.stalls(0.2, read_latency=100, read_jitter=40, write_latency=40, in_order=False)


async def run_shipped(dut, name):
    env = Env(dut, config=SHIPPED_CONFIG)
    await env.start()
    expect((env.rows, env.cols, env.banks, env.training) == (16, 8, 32, 1), "this test needs the shipped 16x8 training build with 32 banks")
    started = time.monotonic()
    rng = np.random.default_rng(env.seed)
    model = new_model(env)
    ring = enc.Ring(RING_BASE, 64)
    if name == "shipped_conv":
        case = ConvCase(env, model, rng, 0, fmt_a=fm.FMT_E4M3, fmt_b=fm.FMT_E2M3, c_in=40, c_out=11, size=(9, 10), kernel=3, stride=2, pad=1,
                        out_size=(5, 5), acc=True)
        label = case.label()
    else:
        fmt_a, fmt_b, shape = SHIPPED[name]
        case = PairCase(env, model, rng, 1, fmt_a, fmt_b, shape)
        label = case.label
    cases = [(case, label)]

    # Store a CONV and a DWCONV to memory as well, so that result bursts carry all 8 columns
    if name == "shipped_conv":
        for number, (depthwise, spec) in enumerate(SHIPPED_CONV_MEM, 1):
            stored = conv_to_memory(ConvCase(env, model, rng, number, depthwise=depthwise, **spec))
            cases.append((stored, stored.label() + " to memory"))

    # Read both BF16 operands transposed as well, through every reader of the transpose stages, then each side alone
    if name == "shipped_bf16":
        transposed = TransposeCase(env, model, rng, 2, m=37, n=19, k=75, trans_a=1, trans_b=1, split=32, panel=2)
        cases.append((transposed, transposed.label))
        for number, (trans_a, trans_b, m, n, k) in enumerate(((1, 0, 21, 11, 45), (0, 1, 13, 21, 38)), 3):
            alone = TransposeCase(env, model, rng, number, m=m, n=n, k=k, trans_a=trans_a, trans_b=trans_b, split=16)
            cases.append((alone, alone.label))
    for number, (case, label) in enumerate(cases):
        ring.add_job(250 + number, case.body, record_addr(250 + number), irq=1)
        dut._log.info("job %d: %s", 250 + number, label)
    results = await env.run(ring, model, use_irq=True, max_cycles=20_000)
    expect(all(result.status == STATUS_OK for result in results), f"model outcomes {[result.outcomes() for result in results]}")
    for case, label in cases:
        checked = case.check(env)
        if isinstance(case, ConvCase) and case.desc.out_kind:
            check_drain(env, label, case.result_addr, case.out_pitch, case.pixels, case.channels)
        dut._log.info("%s: image matches the model, %d outputs within the bound", label, checked)
    dut._log.info("%.0f s", time.monotonic() - started)


@cocotb.test()
async def shipped_8bit(dut):
    """E4M3 x E5M2 at the shipped size, with a K split and its full-K result in system memory."""
    await run_shipped(dut, "shipped_8bit")


@cocotb.test()
async def shipped_6bit(dut):
    """E2M3 x E3M2 at the shipped size."""
    await run_shipped(dut, "shipped_6bit")


@cocotb.test()
async def shipped_4bit(dut):
    """E2M1 x E2M1 at the shipped size."""
    await run_shipped(dut, "shipped_4bit")


@cocotb.test()
async def shipped_bf16(dut):
    """BF16 x BF16 at the shipped size, stored row by row and with both operands transposed."""
    await run_shipped(dut, "shipped_bf16")


@cocotb.test()
async def shipped_conv(dut):
    """CONV E4M3 x E2M3, 3x3 stride 2 with bottom and right padding and acc=load, at the shipped size, then a CONV and a DWCONV to memory."""
    await run_shipped(dut, "shipped_conv")

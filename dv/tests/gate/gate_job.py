#!/usr/bin/env python3
"""Netlist job: stimulus files and the check against the model"""

import argparse
import asyncio
import logging
import os
import sys
import warnings
from dataclasses import dataclass
from pathlib import Path

import numpy as np

# The job sets reuse the cases of the top-level tests
sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "top"))

from checks import softmax as softmax_check
from model import encode as enc
from model import formats as fm
from model.errors import (
    ERR_DMA_RD_DECERR,
    ERR_DMA_RD_SLVERR,
    ERR_DMA_WR_DECERR,
    ERR_FORMAT,
    ERR_OUT_WR_DECERR,
    ERR_OUT_WR_SLVERR,
    STATUS_ABORTED,
    STATUS_OK,
)
from model.memory import RESP_DECERR, RESP_SLVERR
from model.npu import Npu
from tb.env import COMPARED_REGS, ERR_VALID, REGS, Env, TestFailure, dma_load, dma_store, wait
from tb.operands import block_bytes, make_operand, result_values
from test_top import record_addr
from test_top_ext import (
    GemmJob,
    Stage,
    VecJob,
    check_gelu,
    check_gemm_bound,
    check_quant,
    clean_job,
    ConvCase,
    dequantize,
    element_grid,
    fp32_table,
    garbage,
    mx_operand,
    operand,
    read_bits,
    read_fp32,
    signallers,
    special_fp32,
    sr_job,
)
from test_top_training import TransposeCase, conv_to_memory
from tests.softmax.smx_jobs import Host
from tests.sparse import sparse_cases as sparse_jobs

RING_BASE = 0x0001_0000
RING_ENTRIES = 64
RECORD = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
LINE_BYTES = 64
PAGE_BYTES = 4096
MAX_CYCLES = 100_000

# Registers the testbench reads back at the end, in this order
DUMPED_REGS = COMPARED_REGS

log = logging.getLogger("gate_job")


def words(nbytes):
    return -(-nbytes // 32) * 32


def fp32_rows(values, pitch):
    rows, cols = values.shape
    data = bytearray(pitch * (rows - 1) + 4 * cols)
    for row in range(rows):
        data[row * pitch : row * pitch + 4 * cols] = np.asarray(values[row], dtype="<f4").tobytes()
    return data


class Image:
    """System memory as the testbench starts it: 64-byte lines by address."""

    def __init__(self):
        self.lines = {}

    def write(self, addr, data):
        for offset, byte in enumerate(bytes(data)):
            line, index = divmod(addr + offset, LINE_BYTES)
            self.lines.setdefault(line, bytearray(LINE_BYTES))[index] = byte


class Place:
    """Sources at unaligned system addresses, loaded into consecutive scratchpad words."""

    def __init__(self, image, model, rng, spm_bytes):
        self.image = image
        self.model = model
        self.rng = rng
        self.spm_bytes = spm_bytes
        self.mem_next = SOURCE
        self.spm_next = 0
        self.dest_next = DEST
        self.loads = []

    def take(self, nbytes):
        addr = self.spm_next
        self.spm_next += words(nbytes)
        if self.spm_next > self.spm_bytes:
            raise ValueError(f"scratchpad full at 0x{self.spm_next:x}")
        return addr

    def put(self, data, sem):
        src = self.mem_next + int(self.rng.integers(1, 64))
        self.mem_next = -(-(src + len(data)) // 64) * 64 + 64
        self.image.write(src, data)
        self.model.mem.write(src, bytes(data))
        dst = self.take(len(data))
        self.loads.append(dma_load(src, dst, len(data), sem=sem))
        return dst

    def store(self, spm_addr, nbytes):
        dst = self.dest_next + int(self.rng.integers(0, 64))
        self.dest_next = -(-(dst + nbytes) // 64) * 64 + 64
        return dma_store(spm_addr, dst, nbytes), dst


class Chain:
    """Load by DMA, MXFP8 GEMM onto loaded partial sums, VEC bias and ReLU, QUANT to MXFP8, store."""

    def __init__(self, image, model, rng, rows, cols, spm_bytes):
        place = Place(image, model, rng, spm_bytes)
        m, n, k = rows, cols * 2, 64
        fmt = fm.FMT_E4M3
        self.shape = (m, n, k)

        # Place operands, partial sums and bias
        a = make_operand(rng, fmt, m, k)
        b = make_operand(rng, fmt, n, k)
        a_addr = place.put(a.element_bytes(), sem=1)
        a_scale = place.put(a.scale_bytes(), sem=1)
        b_addr = place.put(b.element_bytes(), sem=1)
        b_scale = place.put(b.scale_bytes(), sem=1)
        out_pitch = words(4 * n)
        self.partial = (rng.standard_normal((m, n)) * 4).astype(np.float32)
        c_addr = place.put(fp32_rows(self.partial, out_pitch), sem=1)
        bias = (rng.standard_normal(n) * 2).astype(np.float32)
        bias_addr = place.put(np.asarray(bias, dtype="<f4").tobytes(), sem=2)
        array_loads = len(place.loads) - 1

        # Place the VEC and QUANT results
        d_addr = place.take(out_pitch * m)
        blocks = -(-n // fm.MX_BLOCK)
        q_pitch = words(blocks * block_bytes(fmt))
        q_addr = place.take(q_pitch * m)
        q_scale = place.take(blocks * m)

        # Build the job
        body = list(place.loads)
        body.append(wait(enc.QUEUE_ARRAY, 1, array_loads))
        body.append(
            enc.Gemm(
                fmt_a=fmt, fmt_b=fmt, acc=enc.ACC_LOAD, panel=1, m=m, n=n, k=k,
                a_addr=a_addr, a_scale_addr=a_scale, b_addr=b_addr, b_scale_addr=b_scale,
                out_addr=c_addr, a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=out_pitch,
                a_scale_pitch=a.blocks, b_scale_pitch=b.blocks, **enc.signal_fields(3),
            )
        )
        body.append(wait(enc.QUEUE_VQ, 2, 1))
        body.append(wait(enc.QUEUE_VQ, 3, 1))
        body.append(
            enc.Vec(
                ops=enc.VEC_BIAS | enc.VEC_RELU, flag_mode=enc.FLAGS_STICKY, rows=m, cols=n,
                src_addr=c_addr, dst_addr=d_addr, bias_addr=bias_addr,
                src_pitch=out_pitch, dst_pitch=out_pitch, **enc.signal_fields(4),
            )
        )
        body.append(wait(enc.QUEUE_VQ, 4, 1))
        body.append(
            enc.Quant(
                fmt=fmt, flag_mode=enc.FLAGS_STICKY, rows=m, cols=n, src_addr=d_addr, dst_addr=q_addr,
                scale_addr=q_scale, src_pitch=out_pitch, dst_pitch=q_pitch, scale_pitch=blocks,
                **enc.signal_fields(5),
            )
        )
        body.append(wait(enc.QUEUE_DMA, 5, 1))
        self.stores = {}
        for name, addr, nbytes in (
            ("GEMM", c_addr, out_pitch * m),
            ("VEC", d_addr, out_pitch * m),
            ("QUANT", q_addr, q_pitch * m + blocks * m),
        ):
            store, self.stores[name] = place.store(addr, nbytes)
            body.append(store)
        self.out_pitch = out_pitch
        self.body = body

    def check(self, dump):
        """The stored results are not trivially the inputs or zero."""
        m, n, _ = self.shape
        pitch = self.out_pitch
        gemm = result_values(dump.mem.read(self.stores["GEMM"], pitch * m), m, n, pitch)
        vec = result_values(dump.mem.read(self.stores["VEC"], pitch * m), m, n, pitch)
        if not np.any(gemm != self.partial):
            raise TestFailure("the GEMM left the partial sums unchanged")
        if not (np.all(vec >= 0) and np.any(vec > 0)):
            raise TestFailure("the ReLU output is not a nonnegative, nonzero tensor")
        return "GEMM changed the partial sums, ReLU output nonnegative"


class Job:
    """The chain job alone, in a ring of its own."""

    def __init__(self, seed, training, rows, cols, banks, bank_words):
        self.spm_bytes = banks * bank_words * 32
        self.model = Npu(training=bool(training), spm_bytes=self.spm_bytes, strict=True, rows=rows, cols=cols)
        self.image = Image()
        rng = np.random.default_rng(seed)
        chain = Chain(self.image, self.model, rng, rows, cols, self.spm_bytes)
        self.chain = chain
        self.shape = chain.shape
        self.stores = chain.stores
        self.partial = chain.partial
        self.out_pitch = chain.out_pitch
        self.descriptors = len(chain.body) + 2

        # Put the ring in memory and run the model
        self.ring = enc.Ring(RING_BASE, RING_ENTRIES)
        self.ring.add_job(1, chain.body, RECORD, irq=1)
        self.ring.write_to(self.image)
        self.model.load_ring(self.ring)
        self.results = self.model.run()

    def program(self):
        """Register writes that start the ring, as (offset, value)."""
        ring = self.ring
        return [
            (REGS["RING_BASE_LO"], ring.base & 0xFFFFFFFF),
            (REGS["RING_BASE_HI"], ring.base >> 32),
            (REGS["RING_LOG2"], ring.entries.bit_length() - 1),
            (REGS["HEAD"], ring.head % ring.entries),
            (REGS["TAIL"], ring.head % ring.entries),
            (REGS["IRQ_ENABLE"], 0xF),
            (REGS["WATCHDOG"], 0),
            (REGS["CONTROL"], 1),
            (REGS["TAIL"], ring.tail % ring.entries),
        ]


def job_from_env(seed):
    get = lambda name, default: int(os.environ.get(f"NPU_{name}", default))
    return Job(seed, get("TRAINING", 1), get("ROWS", 4), get("COLS", 2), get("BANKS", 4), get("BANK_WORDS", 256))


def write_image(image, path):
    with open(path, "w") as handle:
        for line, data in sorted(image.lines.items()):
            handle.write(f"{line * LINE_BYTES:016x} {int.from_bytes(data, 'little'):0128x}\n")


def prepare(job, out):
    """Write the start image, the register program and the registers to read back."""
    write_image(job.image, out / "mem.hex")
    with open(out / "regs.txt", "w") as handle:
        for offset, value in job.program():
            handle.write(f"W {offset:03x} {value:08x}\n")
        for name in DUMPED_REGS:
            handle.write(f"R {REGS[name]:03x}\n")
        handle.write(f"E {job.model.head:x} {MAX_CYCLES:x}\n")
    log.info("%d memory lines, %d register writes, job of %d descriptors, M=%d N=%d K=%d E4M3 x E4M3, acc=load",
             len(job.image.lines), len(job.program()), job.descriptors, *job.shape)


class DumpedMemory:
    """System memory as the testbench left it, with a mask of unknown bytes."""

    def __init__(self):
        self.lines = {}
        self.unknown = {}

    @property
    def mem(self):
        return self

    @property
    def segs(self):
        return {line * LINE_BYTES // PAGE_BYTES * PAGE_BYTES for line in self.lines}

    def read(self, addr, length, unknown=False):
        source = self.unknown if unknown else self.lines
        out = bytearray(length)
        for offset in range(length):
            line, index = divmod(addr + offset, LINE_BYTES)
            if line in source:
                out[offset] = source[line][index]
        return bytes(out)


class Dump(Env):
    """The testbench's final memory and registers, in the place of a running simulation."""

    def __init__(self, path):
        self.log = log
        self.mem = DumpedMemory()
        self.registers = {}
        self.irq_seen = 0
        self.cycles = None
        self.window = None
        self.violations = []
        finished = False
        names = {offset: name for name, offset in REGS.items()}
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            fields = text.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "M" and len(fields) == 3:
                line = int(fields[1], 16) // LINE_BYTES
                self.mem.lines[line], self.mem.unknown[line] = parse_line(fields[2])
            elif kind == "R" and len(fields) == 3:
                self.registers[names[int(fields[1], 16)]] = int(fields[2], 16)
            elif kind == "I" and len(fields) == 2:
                self.irq_seen = int(fields[1], 16)
            elif kind == "C" and len(fields) == 2:
                self.cycles = int(fields[1])
            elif kind == "W" and len(fields) == 3:
                self.window = (int(fields[1]), int(fields[2]))
            elif kind == "V":
                self.violations.append(" ".join(fields[1:]))
            elif kind == "END":
                finished = True
            else:
                raise TestFailure(f"{path}:{number}: unparsed line '{text}'")
        if not finished:
            raise TestFailure(f"{path} has no END line: the testbench did not finish its dump")

    async def read(self, name, expect_resp=None):
        return self.registers[name]

    def check_protocol(self):
        if self.violations:
            raise TestFailure("AXI rule broken: " + "; ".join(self.violations[:8]))

    def compare_memory(self, model, skip=()):
        """Compare every defined byte of every page either side has touched; unknown bytes fail."""
        pages = {addr for addr, _, _ in model.mem.ranges()} | self.mem.segs
        mismatches = []
        compared = 0
        for page in sorted(pages):
            expected = np.frombuffer(model.mem.read(page, PAGE_BYTES), dtype=np.uint8)
            defined = model.mem.defined_mask(page, PAGE_BYTES)
            for lo, hi in skip:
                if lo < page + PAGE_BYTES and page < hi:
                    defined[max(lo, page) - page : min(hi, page + PAGE_BYTES) - page] = False
            seen = np.frombuffer(self.mem.read(page, PAGE_BYTES), dtype=np.uint8)
            unknown = np.frombuffer(self.mem.read(page, PAGE_BYTES, unknown=True), dtype=np.uint8) != 0
            bad = np.nonzero(defined & ((expected != seen) | unknown))[0]
            compared += int(defined.sum())
            for offset in bad[: 8 - len(mismatches)]:
                shown = "X" if unknown[offset] else f"0x{seen[offset]:02x}"
                mismatches.append(f"0x{page + offset:x}: expected 0x{expected[offset]:02x} seen {shown}")
        if mismatches:
            raise TestFailure("memory image differs from the model: " + "; ".join(mismatches))
        log.info("memory image matches the model (%d defined bytes in %d pages)", compared, len(pages))


def parse_line(text):
    """Bytes of one dumped line, least significant byte first, and a mask of unknown bytes."""
    if len(text) != 2 * LINE_BYTES:
        raise TestFailure(f"memory line of {len(text)} digits: {text}")
    data = bytearray(LINE_BYTES)
    unknown = bytearray(LINE_BYTES)
    for index in range(LINE_BYTES):
        pair = text[len(text) - 2 * index - 2 : len(text) - 2 * index]
        try:
            data[index] = int(pair, 16)
        except ValueError:
            unknown[index] = 1
    return data, unknown


def check(job, out):
    """Compare the dump with the model: protocol, records, every defined byte, registers."""
    dump = Dump(out / "dump.txt")
    missing = [name for name in DUMPED_REGS if name not in dump.registers]
    if missing:
        raise TestFailure(f"registers missing from the dump: {', '.join(missing)}")
    if job.results[0].status != 0:
        raise TestFailure(f"the model finished the job with status {job.results[0].status}")

    # Compare as the top-level tests do, with registers read from the dump
    asyncio.run(dump.compare(job.model, job.results))

    # Check the stored results are not trivially zero
    m, n, _ = job.shape
    pitch = job.out_pitch
    gemm = result_values(dump.mem.read(job.stores["GEMM"], pitch * m), m, n, pitch)
    vec = result_values(dump.mem.read(job.stores["VEC"], pitch * m), m, n, pitch)
    if not np.any(gemm != job.partial):
        raise TestFailure("the GEMM left the partial sums unchanged")
    if not (np.all(vec >= 0) and np.any(vec > 0)):
        raise TestFailure("the ReLU output is not a nonnegative, nonzero tensor")
    if dump.registers["ERR_CODE"] & ERR_VALID:
        raise TestFailure(f"error log holds 0x{dump.registers['ERR_CODE']:x}")
    log.info("GEMM, VEC and QUANT results, the record and the registers match the model, %s cycles", dump.cycles)


# Job sets: many jobs in one ring, for one netlist run each


class Bench:
    """The memory image, its error regions and the build's sizes, where the top-level cases expect a running testbench."""

    def __init__(self, image, training, rows, cols, banks, bank_words):
        self.image = image
        self.training = training
        self.rows = rows
        self.cols = cols
        self.banks = banks
        self.bank_words = bank_words
        self.spm_bytes = banks * bank_words * 32
        self.errors = []

    def load(self, model, addr, data):
        self.image.write(addr, data)
        model.mem.write(addr, bytes(data))

    def add_error(self, model, lo, hi, resp, on_read=True, on_write=True):
        self.errors.append((lo, hi, resp, on_read, on_write))
        model.mem.add_error(lo, hi, resp, on_read, on_write)


@dataclass
class Case:
    """One job of a set: its descriptors, the outcome it must have in the model and an independent check."""

    name: str
    label: str
    body: list
    seed: int = 0
    status: int = STATUS_OK
    error: int = 0
    check: object = None
    fault: int = None
    job_id: int = 0
    record: int = 0
    steps: int = None


def mx_pair(rng, fmt_a, fmt_b, m, n, k):
    """A and B operands with random codes, NaN and Inf among them, past K."""
    a_codes, a_scales = mx_operand(rng, fmt_a, m, k)
    b_codes, b_scales = mx_operand(rng, fmt_b, n, k)
    return operand(rng, fmt_a, a_codes, a_scales, k), operand(rng, fmt_b, b_codes, b_scales, k)


def gemm_case(bench, model, rng, number, name, fmt_a, fmt_b, m, n, k):
    label = f"GEMM {fm.FORMAT_NAMES[fmt_a]} x {fm.FORMAT_NAMES[fmt_b]} M={m} N={n} K={k}"
    job = GemmJob(bench, model, rng, number, label, *mx_pair(rng, fmt_a, fmt_b, m, n, k))
    label += f" panel {1 + number % 3}"
    return Case(name, label, job.body, check=lambda dump: "%d outputs within the bound" % job.check(dump)[0])


def transpose_case(bench, model, rng, number):
    """BF16 with A stored transposed, over all of K, as a K split with acc=load, and to system memory."""
    case = TransposeCase(bench, model, rng, number, m=6, n=5, k=40, trans_a=1, trans_b=0, split=16)

    def check(dump):
        read = lambda addr: read_fp32(dump, addr, case.m, case.n, case.out_pitch)
        a, b = case.a.part(0, case.k), case.b.part(0, case.k)
        checked = check_gemm_bound("full K", 6, 6, read(case.full_at), a, b)
        checked += check_gemm_bound("out=mem", 6, 6, read(case.mem_at), a, b)
        part = read(case.part_at)
        checked += check_gemm_bound("first part", 6, 6, part, case.a.part(0, case.split), case.b.part(0, case.split))
        checked += check_gemm_bound("second part", 6, 6, read(case.split_at), case.a.part(case.split, case.k),
                                    case.b.part(case.split, case.k), init=part)
        if not np.array_equal(read(case.full_at).view(np.uint32), read(case.mem_at).view(np.uint32)):
            raise TestFailure("the out=mem result differs from the scratchpad result")
        return f"{checked} outputs within the bound"

    return Case("bf16_transposed", case.label + ", acc=load on the second part, out=mem", case.body, check=check)


def conv_case(bench, model, rng, number, name, to_memory, **spec):
    case = ConvCase(bench, model, rng, number, **spec)
    if to_memory:
        conv_to_memory(case)
    place = "system memory (out_kind 1)" if to_memory else "the scratchpad"
    return Case(name, f"{case.label()} to {place}", case.body,
                check=lambda dump: f"{case.check(dump)} outputs within the onnxruntime bound")


def vec_case(bench, model, rng, number):
    rows, cols = 4, 20
    src = special_fp32(rng, (rows, cols))
    res = (rng.standard_normal((rows, cols)) * 2).astype(np.float32)
    scale = (rng.standard_normal(cols) + 1).astype(np.float32)
    bias = rng.standard_normal(cols).astype(np.float32)
    ops = [enc.VEC_GELU, enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_RESIDUAL | enc.VEC_GELU]
    job = VecJob(bench, model, rng, number, src, scale, bias, res, ops, enc.FLAGS_STICKY)

    def check(dump):
        checked, error = check_gelu(job, dump, 0)
        return f"{checked} GELU outputs within 2^-12 of the erf form (largest error {error:.1e})"

    return Case("vec_gelu", f"VEC GELU, and scale, bias, residual and GELU, {rows}x{cols} with NaN, Inf and subnormal inputs",
                job.body, check=check)


def quant_case(bench, model, rng, number):
    source = (rng.standard_normal((20, 40)) * 3).astype(np.float32)
    source[16:] *= np.float32(1e-40)
    spec = ((fm.FMT_E4M3, enc.AXIS_ROW), (fm.FMT_E2M1, enc.AXIS_COL), (fm.FMT_MXINT8, enc.AXIS_COL))
    body, plans = sr_job(bench, model, rng, number, source, spec)

    def check(dump):
        elements = sum(check_quant(plan.read(dump), source, plan.axis, True) for plan in plans)
        return f"{elements} elements are neighbours of their values"

    return Case("quant_sr", "QUANT 20x40 with stochastic rounding: E4M3 row axis, E2M1 and MXINT8 column axis", body,
                seed=0x1234ABCD, check=check)


def dma_case(bench, model, rng, number):
    """3D and 1D loads from unaligned addresses, and stores to unaligned addresses, checked against the strides."""
    stage = Stage(bench, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
    source = bytes(garbage(rng, 1200))
    src = stage.mem.take(len(source) + 64, 64) + 13
    bench.load(model, src, source)
    line = bytes(garbage(rng, 301))
    line_src = stage.mem.take(len(line) + 64, 64) + 51
    bench.load(model, line_src, line)
    shape = dict(rows=3, planes=2)
    cube = dict(nbytes=45, mem_row=77, mem_plane=400, spm_row=50, spm_plane=160)
    spm_cube, spm_line = 0x105, 0x403
    out_row, out_plane = 61, 250
    cube_dst = stage.dest.take(1024, 64) + 7
    line_dst = stage.dest.take(512, 64) + 37
    body = [
        dma_load(src, spm_cube, cube["nbytes"], mem_row=cube["mem_row"], mem_plane=cube["mem_plane"], spm_row=cube["spm_row"],
                 spm_plane=cube["spm_plane"], sem=1, **shape),
        dma_load(line_src, spm_line, len(line), sem=1),
        wait(enc.QUEUE_DMA, 1, 2),
        dma_store(spm_cube, cube_dst, cube["nbytes"], mem_row=out_row, mem_plane=out_plane, spm_row=cube["spm_row"],
                  spm_plane=cube["spm_plane"], **shape),
        dma_store(spm_line, line_dst, len(line)),
    ]

    def check(dump):
        moved = 0
        for plane in range(shape["planes"]):
            for row in range(shape["rows"]):
                want = source[plane * cube["mem_plane"] + row * cube["mem_row"]:][: cube["nbytes"]]
                seen = dump.mem.read(cube_dst + plane * out_plane + row * out_row, cube["nbytes"])
                if seen != want:
                    raise TestFailure(f"plane {plane} row {row} of the 3D copy differs from its source")
                moved += len(want)
        if dump.mem.read(line_dst, len(line)) != line:
            raise TestFailure("the 1D copy differs from its source")
        return f"{moved + len(line)} bytes equal their sources by the strides"

    return Case("dma_unaligned", "DMA 3D load 45 bytes x 3 rows x 2 planes and 301-byte load from unaligned addresses, "
                "stores to unaligned addresses", body, check=check)


def semaphore_case(bench, model, rng, number, count=12):
    stage = Stage(bench, model, rng, SOURCE + number * 0x100000, spm_limit=0x4000, dest_base=DEST + number * 0x10000)
    body = signallers(bench, model, rng, stage, count, sem=6)
    first_out = stage.spm.next - 32 * count
    store, _ = stage.store(first_out, 32 * count)
    body = stage.loads[:2] + body + [wait(enc.QUEUE_DMA, 6, count), store]
    return Case("semaphores", f"{count} increments of one semaphore from the DMA, array and VQ queues, one WAIT for all", body)


class SoftmaxCase:
    """Two key tiles of attention rows: a SOFTMAX with init to MXFP8, the next tile without init
    and causal to FP32, and VECs that scale a value tile by alpha and by recip.

    The first tile's statistics are stored before the second SOFTMAX continues from them, so
    that alpha can be checked against both maxima.
    """

    FMT = fm.FMT_E4M3
    SCALE = 0.125

    def __init__(self, bench, model, rng, number, rows=20, first_cols=40, second_cols=33, value_cols=18):
        stage = Stage(bench, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
        self.rows, self.first_cols, self.second_cols, self.value_cols = rows, first_cols, second_cols, value_cols

        # Draw scores with row offsets, the second tile higher on every other row
        offset = rng.standard_normal((rows, 1)) * 30.0
        self.first = (rng.standard_normal((rows, first_cols)) * 8.0 + offset).astype(np.float32)
        lift = np.where(np.arange(rows)[:, None] % 2 == 0, 25.0, -5.0)
        self.second = (rng.standard_normal((rows, second_cols)) * 8.0 + offset + lift).astype(np.float32)
        self.values = (rng.standard_normal((rows, value_cols)) * 4.0).astype(np.float32)

        # Mask the second tile causally: rows 0 to 2 see none of it, row r sees columns up to r - 3
        self.k0 = first_cols
        self.q0 = first_cols - 3
        column = np.arange(second_cols)[None, :]
        self.masked = self.k0 + column > self.q0 + np.arange(rows)[:, None]

        # Place the scores, the values and every destination, the destinations filled with garbage
        first_pitch, self.second_pitch, self.value_pitch = words(4 * first_cols), words(4 * second_cols) + 32, words(4 * value_cols)
        first_addr = stage.put(fp32_table(rng, rows, first_cols, first_pitch, self.first))
        second_addr = stage.put(fp32_table(rng, rows, second_cols, self.second_pitch, self.second))
        value_addr = stage.put(fp32_table(rng, rows, value_cols, self.value_pitch, self.values))
        self.blocks = -(-first_cols // fm.MX_BLOCK)
        self.element_pitch = words(self.blocks * block_bytes(self.FMT))
        element_bytes = rows * self.element_pitch
        mx_addr = stage.put(garbage(rng, element_bytes + words(rows * self.blocks)))
        scale_addr = mx_addr + element_bytes
        power_bytes = (rows - 1) * self.second_pitch + 4 * second_cols
        power_addr = stage.put(garbage(rng, power_bytes))
        self.vector = enc.stats_vector_bytes(rows)
        stats_addr = stage.put(garbage(rng, 4 * self.vector))
        value_bytes = (rows - 1) * self.value_pitch + 4 * value_cols
        alpha_addr = stage.put(garbage(rng, value_bytes))
        recip_addr = stage.put(garbage(rng, value_bytes))

        # Build the job: loads, first SOFTMAX, store of its statistics, second SOFTMAX, the two VECs, stores
        first = enc.softmax_descriptor(rows, first_cols, first_addr, mx_addr, stats_addr, scale=self.SCALE, fmt=self.FMT,
                                       init=1, norm=1, flag_mode=enc.FLAGS_STICKY, src_pitch=first_pitch,
                                       dst_pitch=self.element_pitch, scale_addr=scale_addr, scale_pitch=self.blocks,
                                       **enc.signal_fields(2))
        second = enc.softmax_descriptor(rows, second_cols, second_addr, power_addr, stats_addr, scale=self.SCALE, init=0, norm=0,
                                        causal=1, q0=self.q0, k0=self.k0, flag_mode=enc.FLAGS_STICKY,
                                        src_pitch=self.second_pitch, dst_pitch=self.second_pitch, **enc.signal_fields(4))
        vecs = [
            enc.rowscale_descriptor(rowscale, rows, value_cols, value_addr, dst, stats_addr, ops=0, flag_mode=enc.FLAGS_STICKY,
                                    src_pitch=self.value_pitch, dst_pitch=self.value_pitch, **enc.signal_fields(4))
            for rowscale, dst in ((enc.ROWSCALE_ALPHA, alpha_addr), (enc.ROWSCALE_RECIP, recip_addr))
        ]
        first_stats, self.first_stats_at = stage.store(stats_addr, 4 * self.vector, sem=3)
        body = stage.loads + [stage.wait_loads(enc.QUEUE_VQ), first, wait(enc.QUEUE_DMA, 2, 1), first_stats,
                              wait(enc.QUEUE_VQ, 3, 1), second] + vecs + [wait(enc.QUEUE_DMA, 4, 3)]
        stores = {}
        for name, addr, size in (("mx", mx_addr, element_bytes + rows * self.blocks), ("power", power_addr, power_bytes),
                                 ("stats", stats_addr, 4 * self.vector), ("alpha", alpha_addr, value_bytes),
                                 ("recip", recip_addr, value_bytes)):
            store, stores[name] = stage.store(addr, size)
            body.append(store)
        self.stores = stores
        self.element_bytes = element_bytes
        self.body = body

    def label(self):
        return (f"SOFTMAX {self.rows}x{self.first_cols} init norm to {fm.FORMAT_NAMES[self.FMT]}, statistics stored, "
                f"SOFTMAX {self.rows}x{self.second_cols} causal without init to FP32, VEC rowscale alpha and recip "
                f"{self.rows}x{self.value_cols}")

    def stats(self, dump, at):
        """M, d, alpha and recip of every row, float64."""
        return [read_fp32(dump, at + k * self.vector, 1, self.rows, self.vector)[0].astype(np.float64) for k in range(4)]

    def check(self, dump):
        rows = self.rows
        y_first = self.first.astype(np.float64) * np.float64(np.float32(self.SCALE)) / np.log(2.0)
        y_second = np.where(self.masked, -np.inf, self.second.astype(np.float64) * np.float64(np.float32(self.SCALE)) / np.log(2.0))
        checked = self.check_mx(dump)

        # Check the first statistics: M the ceiling of the row maximum, d the sum below it
        m1, d1, alpha1, recip1 = self.stats(dump, self.first_stats_at)
        check_maximum("first tile", m1, y_first.max(axis=1))
        check_sum("first tile", m1, d1, y_first)
        if not np.all(alpha1 == 0.0):
            raise TestFailure("alpha of a first SOFTMAX with init is not 0 on every row")
        check_recip("first tile", d1, recip1)

        # Check the statistics of both tiles, and alpha against the two maxima
        m2, d2, alpha2, recip2 = self.stats(dump, self.stores["stats"])
        both = np.concatenate([y_first, y_second], axis=1)
        check_maximum("both tiles", m2, both.max(axis=1))
        check_sum("both tiles", m2, d2, both)
        want_alpha = np.exp2(m1 - m2)
        if not np.array_equal(alpha2, want_alpha):
            raise TestFailure(f"alpha differs from 2^(M_old - M) on rows {np.nonzero(alpha2 != want_alpha)[0].tolist()}")
        check_recip("both tiles", d2, recip2)
        lifted = int(np.sum(m2 > m1))
        if lifted == 0 or lifted == rows:
            raise TestFailure(f"the second tile raised the maximum of {lifted} of {rows} rows, so alpha is not exercised")

        # Check the unnormalized powers of the second tile against float64
        powers = read_fp32(dump, self.stores["power"], rows, self.second_cols, self.second_pitch).astype(np.float64)
        if np.any(powers[self.masked] != 0.0) or np.any(np.signbit(powers[self.masked])):
            raise TestFailure("a masked score of the second tile does not give +0")
        errors = softmax_check.compare(powers[~self.masked], np.exp2(y_second - m2[:, None])[~self.masked],
                                       softmax_check.POWER_LIMIT)
        if errors.failures:
            raise TestFailure(f"powers of the second tile outside 2^-20 of float64: {errors}")
        checked += errors.checked

        # Check the row-scaled values as FP32 products of the statistics that were stored
        for name, factor in (("alpha", alpha2), ("recip", recip2)):
            seen = read_bits(dump, self.stores[name], rows, self.value_cols, self.value_pitch)
            want = (self.values * factor.astype(np.float32)[:, None]).view(np.uint32)
            if not np.array_equal(seen, want):
                raise TestFailure(f"VEC rowscale {name} differs from the FP32 product in {int(np.sum(seen != want))} elements")
            checked += seen.size
        return (f"{checked} outputs checked: MXFP8 softmax within 2^-16 before rounding, powers within 2^-20, "
                f"alpha exact on {rows} rows ({lifted} raised), row scales bit-exact")

    def check_mx(self, dump):
        """The MXFP8 elements are a rounding of the float64 softmax, moved by at most the output limit."""
        rows, blocks, fmt = self.rows, self.blocks, self.FMT
        want = np.zeros((rows, blocks * fm.MX_BLOCK))
        want[:, : self.first_cols] = softmax_check.reference(self.first, self.SCALE)
        base = self.stores["mx"]
        grid = element_grid(fmt)
        limit = softmax_check.OUTPUT_LIMIT
        for row in range(rows):
            data = dump.mem.read(base + row * self.element_pitch, blocks * block_bytes(fmt))
            codes = fm.unpack_elements(fmt, data, blocks * fm.MX_BLOCK)
            scales = np.frombuffer(dump.mem.read(base + self.element_bytes + row * blocks, blocks), dtype=np.uint8)
            for block in range(blocks):
                exact = want[row, block * fm.MX_BLOCK : (block + 1) * fm.MX_BLOCK]
                scale = int(scales[block]) - 127
                top = exact.max()
                allowed = {int(np.floor(np.log2(top * (1 + sign * limit)))) - ELEMENT_EMAX_E4M3 for sign in (-1, 1)}
                if scale not in allowed:
                    raise TestFailure(f"row {row} block {block}: scale 2^{scale}, the float64 softmax allows {sorted(allowed)}")
                scaled = np.ldexp(exact, -scale)
                low = grid[np.clip(np.searchsorted(grid, scaled * (1 - limit), side="right") - 1, 0, grid.size - 1)]
                high = grid[np.clip(np.searchsorted(grid, scaled * (1 + limit), side="left"), 0, grid.size - 1)]
                got = dequantize(fmt, codes[block * fm.MX_BLOCK : (block + 1) * fm.MX_BLOCK])
                bad = np.nonzero(~((got >= low) & (got <= high)))[0]
                if bad.size:
                    column = block * fm.MX_BLOCK + int(bad[0])
                    raise TestFailure(f"row {row} column {column}: element {got[bad[0]]} at scale 2^{scale} is not a rounding of "
                                      f"{exact[bad[0]]:.6e}")
        return rows * self.first_cols


# Largest normal exponent of E4M3
ELEMENT_EMAX_E4M3 = 8


def check_maximum(label, m, top):
    """M is an integer, the ceiling of the row maximum in the log2 domain."""
    if not np.all(m == np.round(m)):
        raise TestFailure(f"{label}: a stored M is not an integer")
    slack = 2.0**-20
    bad = np.nonzero(~((m - 1 - slack < top) & (top <= m + slack)))[0]
    if bad.size:
        raise TestFailure(f"{label}: M {m[bad[0]]} on row {bad[0]} is not the ceiling of the row maximum {top[bad[0]]:.6f}")


def check_sum(label, m, d, y):
    """d * 2^M is the float64 sum of the row's powers, within the output limit."""
    want = np.exp2(y - m[:, None]).sum(axis=1)
    errors = softmax_check.compare(d, want, softmax_check.OUTPUT_LIMIT)
    if errors.failures:
        raise TestFailure(f"{label}: d outside 2^-16 of the float64 row sum: {errors}")


def check_recip(label, d, recip):
    errors = softmax_check.compare(recip, 1.0 / d, 2.0**-23)
    if errors.failures:
        raise TestFailure(f"{label}: recip is not 1 / d within one FP32 step: {errors}")


def softmax_case(bench, model, rng, number):
    case = SoftmaxCase(bench, model, rng, number)
    return Case("softmax_attention", case.label(), case.body, check=case.check)


def error_cases(bench, model, rng):
    """An illegal descriptor and a DMA read that meets SLVERR, each followed by a clean job."""
    cases = []
    illegal = enc.Gemm(fmt_a=2, fmt_b=2, trans_a=1, m=4, n=4, k=40, a_addr=0, b_addr=0x1000, out_addr=0x2000, a_pitch=32,
                       b_pitch=32, out_pitch=32, a_scale_addr=0x3000, b_scale_addr=0x3100, a_scale_pitch=1, b_scale_pitch=1)
    body = clean_job(bench, model, rng, 1)
    cases.append(Case("illegal", "GEMM E4M3 with A transposed (ERR_FORMAT) between a load and a store", body[:1] + [illegal] + body[1:],
                      status=STATUS_ABORTED, error=ERR_FORMAT))
    cases.append(Case("after_illegal", "clean load and store after the illegal descriptor", clean_job(bench, model, rng, 2)))
    body = clean_job(bench, model, rng, 3)
    fault = (body[0].mem_addr // 64 + 1) * 64
    bench.add_error(model, fault, fault + 64, RESP_SLVERR, on_write=False)
    cases.append(Case("read_slverr", f"load whose second line (0x{fault:x}) answers SLVERR", body, status=STATUS_ABORTED,
                      error=ERR_DMA_RD_SLVERR))
    cases.append(Case("after_slverr", "clean load and store after the SLVERR", clean_job(bench, model, rng, 4)))

    # Fail the second line of a store with DECERR
    body = clean_job(bench, model, rng, 5)
    fault = (body[-1].mem_addr // 64 + 1) * 64
    bench.add_error(model, fault, fault + 64, RESP_DECERR, on_read=False)
    cases.append(Case("write_decerr", f"store whose second line (0x{fault:x}) answers DECERR", body, status=STATUS_ABORTED,
                      error=ERR_DMA_WR_DECERR))
    cases.append(Case("after_decerr", "clean load and store after the DECERR", clean_job(bench, model, rng, 6)))

    # Fail the last line of a load with DECERR, which reports the first byte of its only burst
    body = clean_job(bench, model, rng, 8)
    load = body[0]
    fault = (load.mem_addr + load.bytes - 1) // 64 * 64
    bench.add_error(model, fault, fault + 64, RESP_DECERR, on_write=False)
    cases.append(Case("read_decerr", f"load of {load.bytes} bytes whose last line (0x{fault:x}) answers DECERR", body,
                      status=STATUS_ABORTED, error=ERR_DMA_RD_DECERR, fault=load.mem_addr))
    cases.append(Case("after_read_decerr", "clean load and store after the read DECERR", clean_job(bench, model, rng, 9)))
    return cases


def conv_store_error(bench, model, rng, number):
    """A CONV to system memory whose result rows past the middle answer SLVERR, and a clean job behind it."""
    case = conv_to_memory(ConvCase(bench, model, rng, number, fmt_a=fm.FMT_E4M3, fmt_b=fm.FMT_E2M1, c_in=20, c_out=5, size=(7, 9),
                                   kernel=3, stride=2, pad=1, out_size=(4, 5)))
    middle = case.result_addr + (case.pixels // 2 + 1) * case.out_pitch
    middle -= middle % 64
    bench.add_error(model, middle, middle + 64, RESP_SLVERR, on_read=False)
    return [
        Case("conv_out_slverr", f"{case.label()} to system memory, result line 0x{middle:x} answers SLVERR", case.body,
             status=STATUS_ABORTED, error=ERR_OUT_WR_SLVERR),
        Case("after_conv_slverr", "clean load and store after the result store error", clean_job(bench, model, rng, 7)),
    ]


def gemm_store_error(bench, model, rng, number, failing_row=4):
    """A GEMM to system memory, one result row per line, with DECERR on one row, and a clean job behind it."""
    m, n, k = 6, bench.cols, 64
    job = GemmJob(bench, model, rng, number, "", *mx_pair(rng, fm.FMT_E3M2, fm.FMT_E2M3, m, n, k))
    gemm = job.body[-3]
    out_mem = DEST + number * 0x10000 + 0x8000
    gemm.out_kind, gemm.out_mem_addr, gemm.out_pitch = 1, out_mem, LINE_BYTES
    gemm.signal_en = gemm.signal_sem = 0
    fault = out_mem + failing_row * LINE_BYTES
    bench.add_error(model, fault, fault + LINE_BYTES, RESP_DECERR, on_read=False)
    label = f"GEMM E3M2 x E2M3 M={m} N={n} K={k} panel {gemm.panel} to system memory, row {failing_row} (0x{fault:x}) answers DECERR"
    return [
        Case("gemm_out_decerr", label, job.body[:-2], status=STATUS_ABORTED, error=ERR_OUT_WR_DECERR, fault=fault),
        Case("after_gemm_decerr", "clean load and store after the result store DECERR", clean_job(bench, model, rng, 10)),
    ]


# K-steps per block of a format pair: (dense, sparse), from the sparsity specification's rate table
BLOCK_STEPS = {"MXINT8": (8, 4), "E2M1": (1, 1), "float": (2, 1)}


def block_steps(fmt_a, fmt_b, sparse):
    if fmt_a not in fm.MX_FORMATS or fmt_b not in fm.MX_FORMATS:
        raise ValueError("K-steps per block are counted here for the MX formats only")
    if fmt_a == fm.FMT_MXINT8:
        kind = "MXINT8"
    elif fmt_a == fmt_b == fm.FMT_E2M1:
        kind = "E2M1"
    else:
        kind = "float"
    return BLOCK_STEPS[kind][int(sparse)]


def ceil_div(value, divisor):
    return -(-value // divisor)


class SparsePlace:
    """The scenario that the sparse job builders take: the host, the generator, the memory window and the jobs they add."""

    def __init__(self, bench, model, rng, number):
        self.host = Host(model, lambda addr, data: bench.load(model, addr, data), None, bench.spm_bytes, bench.training)
        self.rng = rng
        self.jobs = number
        self.added = []

    def add(self, label, body, checks=(), **outcome):
        self.added.append((label, body, list(checks)))


def sparse_checks(checks, runs):
    """A case check from float64 checks of the sparse tests, which read memory and return failure texts."""

    def check(dump):
        failures = [text for each in checks for text in each(dump.mem.read)]
        if failures:
            raise TestFailure("; ".join(failures[:4]))
        return f"{sum(run.checked for run in runs)} outputs within the bound"

    return check


def sparse_gemm_case(bench, model, rng, number, fmt_a=fm.FMT_E4M3, fmt_b=fm.FMT_E2M3, m=6, n=3, k=301, split=256):
    """A sparse GEMM over two stripes and two column tiles, split in K: the first part stored, the rest with acc=load.

    The split must be a multiple of 256, so that the second part's index
    address stays 32-byte aligned, as its A and B addresses then are for every format.
    """
    builder = sparse_jobs.SparseBuilder(SparsePlace(bench, model, rng, number))
    a = sparse_jobs.make_matrix(rng, fmt_a, m, k)
    b = sparse_jobs.make_matrix(rng, fmt_b, n, k, pruned=True)
    a_fields = builder.place_matrix(a, 1)
    b_fields = builder.place_sparse(sparse_jobs.compress_rows(rng, b), 1)
    out, pitch = builder.result_range(m, n)

    # Run the first part, store it, then add the rest onto it
    blocks = split // fm.MX_BLOCK
    first = sparse_jobs.gemm_descriptor(fmt_a, fmt_b, m, n, split, a_fields, b_fields, out, pitch, sem=sparse_jobs.SEM_PART, panel=2)
    store, part_addr = builder.mid_store(out, 4 * n, m, pitch, sparse_jobs.SEM_PART_STORED)
    a_addr, a_pitch, a_scale, a_scale_pitch = a_fields
    second_a = (a_addr + blocks * block_bytes(fmt_a), a_pitch, a_scale + blocks, a_scale_pitch)
    second_b = dict(b_fields, b_addr=b_fields["b_addr"] + blocks * sparse_jobs.compressed_block(fmt_b),
                    b_scale_addr=b_fields["b_scale_addr"] + blocks, idx_addr=b_fields["idx_addr"] + 4 * blocks)
    second = sparse_jobs.gemm_descriptor(fmt_a, fmt_b, m, n, k - split, second_a, second_b, out, pitch, acc=enc.ACC_LOAD)
    builder.work += [first, wait(enc.QUEUE_DMA, sparse_jobs.SEM_PART, 1), store, wait(enc.QUEUE_ARRAY, sparse_jobs.SEM_PART_STORED, 1),
                     second]
    builder.done += 1
    final = builder.store(out, 4 * n, m, pitch)

    # Hold both parts to float64, the second from the stored first part
    a_values, b_values = a.values(), b.values()
    part = sparse_jobs.GemmRun("first part", fmt_a, fmt_b, a_values[:, :split], b_values[:, :split], part_addr, pitch)
    rest = sparse_jobs.GemmRun("acc=load part", fmt_a, fmt_b, a_values[:, split:], b_values[:, split:], final, pitch,
                               init=lambda read: part.read(read).astype(np.float64))
    label = (f"sparse GEMM {fm.FORMAT_NAMES[fmt_a]} x 2:4 {fm.FORMAT_NAMES[fmt_b]} M={m} N={n} K={k}, K={split} stored, "
             f"then K={k - split} with acc=load")
    tiles = ceil_div(m, bench.rows) * ceil_div(n, bench.cols)
    steps = tiles * (ceil_div(split, fm.MX_BLOCK) + ceil_div(k - split, fm.MX_BLOCK)) * block_steps(fmt_a, fmt_b, True)
    return Case("sparse_gemm", label, builder.body(), check=sparse_checks([part.check, rest.check], [part, rest]), steps=steps)


def sparse_conv_case(bench, model, rng, number):
    """A CONV with compressed MXFP8 weights and the dense CONV on the same weights, in one job."""
    place = SparsePlace(bench, model, rng, number)
    conv = sparse_jobs.ConvCase("C=40 3x3 stride 2 pad 1", fm.FMT_E5M2, fm.FMT_E4M3, 40, 3, (5, 5), 3, 2, 1)
    runs = sparse_jobs.add_conv_job(place, conv)
    _, body, checks = place.added[0]
    label = (f"sparse CONV {fm.FORMAT_NAMES[conv.fmt_a]} x 2:4 {fm.FORMAT_NAMES[conv.fmt_b]} C={conv.c_in} c_out={conv.c_out} "
             f"5x5 3x3 stride 2 pad 1, and the dense CONV on the same weights")
    tiles = ceil_div(conv.out_size[0] * conv.out_size[1], bench.rows) * ceil_div(conv.c_out, bench.cols)
    blocks = conv.kernel * conv.kernel * ceil_div(conv.c_in, fm.MX_BLOCK)
    steps = tiles * blocks * (block_steps(conv.fmt_a, conv.fmt_b, True) + block_steps(conv.fmt_a, conv.fmt_b, False))
    return Case("sparse_conv", label, body, check=sparse_checks(checks, runs), steps=steps)


def sparse_set(bench, model, rng, base=0):
    return [sparse_gemm_case(bench, model, rng, base + 1), sparse_conv_case(bench, model, rng, base + 2)]


def compute_set(bench, model, rng):
    cases = [
        gemm_case(bench, model, rng, 1, "gemm_mxint8", fm.FMT_MXINT8, fm.FMT_MXINT8, 5, 3, 64),
        gemm_case(bench, model, rng, 2, "gemm_mxfp8", fm.FMT_E4M3, fm.FMT_E5M2, 6, 4, 96),
        gemm_case(bench, model, rng, 3, "gemm_mxfp4", fm.FMT_E2M1, fm.FMT_E2M1, 4, 5, 80),
        transpose_case(bench, model, rng, 4),
        conv_case(bench, model, rng, 5, "conv_out_mem", True, fmt_a=fm.FMT_E4M3, fmt_b=fm.FMT_E4M3, c_in=20, c_out=5, size=(5, 6),
                  kernel=3, stride=2, pad=1, out_size=(3, 3)),
        conv_case(bench, model, rng, 6, "dwconv_acc", False, fmt_a=fm.FMT_MXINT8, fmt_b=fm.FMT_MXINT8, c_in=13, c_out=13,
                  size=(6, 6), kernel=3, stride=1, pad=1, out_size=(6, 6), depthwise=True, acc=True),
    ]
    return cases + conv_store_error(bench, model, rng, 7) + gemm_store_error(bench, model, rng, 8)


def flow_set(bench, model, rng, base=0):
    chain = Chain(bench.image, model, rng, bench.rows, bench.cols, bench.spm_bytes)
    m, n, k = chain.shape
    cases = [Case("chain", f"DMA loads, GEMM E4M3 M={m} N={n} K={k} acc=load, VEC bias and ReLU, QUANT, stores, "
                  "semaphores across the three queues", chain.body, check=chain.check)]
    cases += [vec_case(bench, model, rng, base + 2), quant_case(bench, model, rng, base + 3), dma_case(bench, model, rng, base + 4),
              semaphore_case(bench, model, rng, base + 5)]
    return cases + error_cases(bench, model, rng) + [softmax_case(bench, model, rng, 20)]


def all_set(bench, model, rng):
    return compute_set(bench, model, rng) + flow_set(bench, model, rng, base=10) + sparse_set(bench, model, rng, base=20)


JOB_SETS = {"compute": compute_set, "flow": flow_set, "sparse": sparse_set, "all": all_set}
SET_MAX_CYCLES = 400_000
EXTRA_REGS = ("CONTROL", "TAIL")
STEP_REGS = ("ARRAY_STEPS_LO", "ARRAY_STEPS_HI")


class JobSet:
    """Every job of a set in one ring, run on the model."""

    def __init__(self, name, seed, training, rows, cols, banks, bank_words):
        self.name = name
        self.image = Image()
        self.bench = Bench(self.image, training, rows, cols, banks, bank_words)
        self.model = Npu(training=bool(training), spm_bytes=self.bench.spm_bytes, strict=True, rows=rows, cols=cols)
        rng = np.random.default_rng(seed)
        self.cases = JOB_SETS[name](self.bench, self.model, rng)
        self.ring = enc.Ring(RING_BASE, 512)
        for number, case in enumerate(self.cases):
            case.job_id = 10 + number
            case.record = record_addr(case.job_id)
            self.ring.add_job(case.job_id, case.body, case.record, seed=case.seed, irq=int(number == len(self.cases) - 1))
        self.ring.write_to(self.image)
        self.model.load_ring(self.ring)
        self.results = self.model.run()
        self.descriptors = self.ring.tail

    def program(self):
        return Job.program(self)


def job_set_from_env(name, seed):
    get = lambda key, default: int(os.environ.get(f"NPU_{key}", default))
    return JobSet(name, seed, get("TRAINING", 1), get("ROWS", 4), get("COLS", 2), get("BANKS", 4), get("BANK_WORDS", 256))


def prepare_set(job, out):
    """Write the start image, the error regions, the register program and the registers to read back."""
    write_image(job.image, out / "mem.hex")
    with open(out / "errors.txt", "w") as handle:
        for lo, hi, resp, on_read, on_write in job.bench.errors:
            handle.write(f"{lo:x} {hi:x} {resp:x} {int(on_read):x} {int(on_write):x}\n")
    with open(out / "regs.txt", "w") as handle:
        for offset, value in job.program():
            handle.write(f"W {offset:03x} {value:08x}\n")
        for name in DUMPED_REGS + EXTRA_REGS + STEP_REGS:
            handle.write(f"R {REGS[name]:03x}\n")
        handle.write(f"E {job.model.head:x} {SET_MAX_CYCLES:x}\n")
    log.info("set %s: %d jobs, %d descriptors, %d memory lines, %d error regions", job.name, len(job.cases), job.descriptors,
             len(job.image.lines), len(job.bench.errors))
    for case in job.cases:
        log.info("job %d %s: %s", case.job_id, case.name, case.label)


def written_ranges(case):
    """System bytes a job's descriptors write: its record, its stores and its results to memory."""
    ranges = [(case.record, case.record + 64)]
    for desc in case.body:
        if isinstance(desc, enc.DmaStore):
            extent = (desc.planes - 1) * desc.mem_plane_stride + (desc.rows - 1) * desc.mem_row_stride + desc.bytes
            ranges.append((desc.mem_addr, desc.mem_addr + extent))
        elif isinstance(desc, enc.Gemm) and desc.out_kind:
            ranges.append((desc.out_mem_addr, desc.out_mem_addr + desc.m * desc.out_pitch))
        elif isinstance(desc, (enc.Conv, enc.DwConv)) and desc.out_kind:
            ranges.append((desc.out_mem_addr, desc.out_mem_addr + desc.out_h * desc.out_w * desc.out_pitch))
    return ranges


def memory_mismatches(dump, model, skip):
    """(address, expected, seen) of every defined byte that differs, and the number of bytes compared."""
    pages = {addr for addr, _, _ in model.mem.ranges()} | dump.mem.segs
    found = []
    compared = 0
    for page in sorted(pages):
        expected = np.frombuffer(model.mem.read(page, PAGE_BYTES), dtype=np.uint8)
        defined = model.mem.defined_mask(page, PAGE_BYTES)
        for lo, hi in skip:
            if lo < page + PAGE_BYTES and page < hi:
                defined[max(lo, page) - page : min(hi, page + PAGE_BYTES) - page] = False
        seen = np.frombuffer(dump.mem.read(page, PAGE_BYTES), dtype=np.uint8)
        unknown = np.frombuffer(dump.mem.read(page, PAGE_BYTES, unknown=True), dtype=np.uint8) != 0
        compared += int(defined.sum())
        for offset in np.nonzero(defined & ((expected != seen) | unknown))[0]:
            found.append((page + int(offset), int(expected[offset]), "X" if unknown[offset] else f"0x{seen[offset]:02x}"))
    return found, compared


def check_set(job, out, known):
    """Compare the dump with the model job by job: records, written bytes and the independent checks, then registers."""
    dump = Dump(out / "dump.txt")
    failures = {}
    fail = lambda key, text: failures.setdefault(key, []).append(text)
    if dump.violations:
        fail("axi", "AXI rule broken: " + "; ".join(dump.violations[:8]))
    missing = [name for name in DUMPED_REGS + EXTRA_REGS + STEP_REGS if name not in dump.registers]
    if missing:
        raise TestFailure(f"registers missing from the dump: {', '.join(missing)}")

    # Check the model gives every job the outcome it was built for
    for case, result in zip(job.cases, job.results):
        if (result.status, result.error) != (case.status, case.error):
            fail(case.name, f"the model finished it with status {result.status} error 0x{result.error:02x}, "
                 f"expected {case.status} 0x{case.error:02x}")
        elif case.fault is not None and result.fault_addr != case.fault:
            fail(case.name, f"the model reports fault address 0x{result.fault_addr:x}, expected 0x{case.fault:x}")

    # Compare each record
    for case, result in zip(job.cases, job.results):
        data = dump.mem.read(result.record_addr, 64)
        if dump.mem.read(result.record_addr, 64, unknown=True).count(0) != 64:
            fail(case.name, "record holds unknown bytes")
        elif not result.record_matches(data):
            values = [int.from_bytes(data[4 * n : 4 * n + 4], "little") for n in range(6)]
            allowed = [(o.status, o.error, o.index, hex(o.fault_addr)) for o in result.outcomes()]
            fail(case.name, f"record {[hex(v) for v in values]} is none of {allowed}")

    # Compare every defined byte, each difference charged to the job that writes it
    records = [(result.record_addr, result.record_addr + 64) for result in job.results if result.record_written]
    found, compared = memory_mismatches(dump, job.model, records)
    owners = [(case.name, written_ranges(case)) for case in job.cases]
    for addr, expected, seen in found:
        owner = next((name for name, ranges in owners if any(lo <= addr < hi for lo, hi in ranges)), "memory")
        if len(failures.get(owner, [])) < 4:
            fail(owner, f"byte 0x{addr:x}: expected 0x{expected:02x} seen {seen}")
    log.info("memory: %d defined bytes compared, %d differ", compared, len(found))

    # Run the independent checks of each job
    notes = {}
    for case in job.cases:
        if case.check is None or case.name in failures:
            continue
        try:
            notes[case.name] = case.check(dump)
        except TestFailure as failure:
            fail(case.name, f"independent check: {failure}")

    # Compare the registers
    try:
        asyncio.run(dump.compare_registers(job.model, job.results))
    except TestFailure as failure:
        fail("registers", str(failure))
    expected = job.model.registers()
    for name in EXTRA_REGS:
        if dump.registers[name] != expected[name]:
            fail("registers", f"{name} 0x{dump.registers[name]:x} expected 0x{expected[name]:x}")

    # Compare ARRAY_STEPS where every job gives its count, which an aborted array job does not
    steps = dump.registers["ARRAY_STEPS_LO"] | dump.registers["ARRAY_STEPS_HI"] << 32
    uncounted = [case.name for case in job.cases if case.steps is None]
    if uncounted:
        log.info("ARRAY_STEPS %d not compared: no K-step count for %s", steps, ", ".join(uncounted))
    elif steps != sum(case.steps for case in job.cases):
        fail("registers", f"ARRAY_STEPS {steps} expected {sum(case.steps for case in job.cases)} "
             f"({', '.join(f'{case.name} {case.steps}' for case in job.cases)})")
    else:
        log.info("ARRAY_STEPS %d as the tiles and K-steps of the jobs give", steps)

    # Report each job, then the verdict
    for case, result in zip(job.cases, job.results):
        outcome = "OK" if result.status == STATUS_OK else f"aborted with 0x{result.error:02x}"
        if case.name in failures:
            log.info("FAIL job %d %s: %s", case.job_id, case.name, "; ".join(failures[case.name]))
        else:
            log.info("PASS job %d %s (%s): %s%s", case.job_id, case.name, outcome, case.label,
                     f"; {notes[case.name]}" if case.name in notes else "")
    for key in ("memory", "registers", "axi"):
        if key in failures:
            log.info("FAIL %s: %s", key, "; ".join(failures[key]))
    log.info("set %s: %d jobs, %s cycles from the ring start to the last completion", job.name, len(job.cases), dump.cycles)
    unexpected = []
    for key in failures:
        listed = known.get(f"gate_{job.name}_{key}")
        if listed:
            log.info("KNOWN gate_%s_%s: %s", job.name, key, listed)
        else:
            unexpected.append(key)
    for key in sorted(known):
        if key.startswith(f"gate_{job.name}_") and key[len(f"gate_{job.name}_"):] not in failures:
            log.info("gate %s passes but is listed as a known issue", key)
    if unexpected:
        raise TestFailure(f"{len(unexpected)} of {len(job.cases)} jobs or checks failed: {', '.join(unexpected)}")


def read_known(path):
    """Known failures of the job sets, gate_<set>_<job> and a reason on each line of the list."""
    known = {}
    if path and Path(path).exists():
        for text in Path(path).read_text().splitlines():
            parts = text.split(None, 1)
            if len(parts) == 2 and parts[0].startswith("gate_"):
                known[parts[0]] = parts[1]
    return known


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("prepare", "check"))
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--set", choices=sorted(JOB_SETS), help="run a set of jobs in one ring instead of the chain job")
    parser.add_argument("--known", default="", help="known-issues list")
    args = parser.parse_args()
    logging.basicConfig(level=logging.INFO, format="%(name)s: %(message)s")
    # Keep NaN and Inf casts of the model and the checks out of the log
    warnings.filterwarnings("ignore", category=RuntimeWarning)
    args.out.mkdir(parents=True, exist_ok=True)
    log.info("%s: building the %s and running the model, seed %d", args.step, f"set {args.set}" if args.set else "job", args.seed)
    job = job_set_from_env(args.set, args.seed) if args.set else job_from_env(args.seed)
    try:
        if args.set and args.step == "prepare":
            prepare_set(job, args.out)
        elif args.set:
            check_set(job, args.out, read_known(args.known))
        elif args.step == "prepare":
            prepare(job, args.out)
        else:
            check(job, args.out)
    except TestFailure as failure:
        log.error("FAIL: %s", failure)
        return 1
    log.info("%s: PASS", args.step)
    return 0


if __name__ == "__main__":
    sys.exit(main())

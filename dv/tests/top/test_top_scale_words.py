"""Scale words shared by taps, rows and descriptors"""

from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import encode as enc
from model.errors import ERR_DMA_RD_SLVERR, STATUS_OK
from model.memory import RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.spm_ports import PORTS
from tests.softmax.smx_jobs import ELEMENT_BITS, Allocator, ceil_div, pack_codes, words
from test_top import DEST, RING_BASE, SOURCE, check_abort_reported, record_addr

FMT_MXINT8, FMT_E4M3, FMT_E2M1 = 0, 2, 5
NAMES = {FMT_MXINT8: "MXINT8", FMT_E4M3: "E4M3", FMT_E2M1: "E2M1"}
MX_BLOCK = 32

# K-steps of one block of each format pair
BLOCK_STEPS = {FMT_MXINT8: 8, FMT_E4M3: 2, FMT_E2M1: 1}

# E8M0 scales drawn from 2^-15 to 2^15, so that a wrong byte changes the result and nothing overflows
SCALE_RANGE = (112, 143)

SEM_LOADS = 1
SEM_DONE = 2
SEM_REWRITE = 3
SEM_TRAFFIC = 4

# Each job stages its inputs and receives its results in windows of its own
JOB_WINDOW = 0x0010_0000

MEMORY = MemoryConfig.stalls(0.1, read_latency=40, read_jitter=10, write_latency=20, in_order=False)


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def scales(rng, count):
    return bytearray(rng.integers(*SCALE_RANGE, count, dtype=np.uint8).tobytes())


def element_codes(rng, fmt, rows, k):
    """Codes of whole blocks with no NaN or Inf, so that every scale shows in the result."""
    codes = rng.integers(0, 1 << ELEMENT_BITS[fmt], (rows, ceil_div(k, MX_BLOCK) * MX_BLOCK), dtype=np.int64)
    if fmt == FMT_E4M3:
        codes[(codes & 0x7F) == 0x7F] ^= 1
    return codes.astype(np.uint8)


def packed_rows(rng, fmt, rows, k, pitch):
    """Rows of elements at a pitch, the gaps between them random."""
    codes = element_codes(rng, fmt, rows, k)
    image = bytearray(rng.integers(0, 256, (rows - 1) * pitch + words(len(pack_codes(fmt, codes[0]))), dtype=np.uint8).tobytes())
    for row in range(rows):
        packed = pack_codes(fmt, codes[row])
        image[row * pitch : row * pitch + len(packed)] = packed
    return image


def read_length(fmt, k):
    return words(ceil_div(k, MX_BLOCK) * MX_BLOCK * ELEMENT_BITS[fmt] // 8)


class Job:
    """A job's descriptors, with its inputs staged in system memory and a scratchpad of its own."""

    def __init__(self, env, model, rng, number):
        self.env, self.model, self.rng = env, model, rng
        self.source = SOURCE + number * JOB_WINDOW
        self.dest = DEST + number * JOB_WINDOW
        self.spm = Allocator(0, env.spm_bytes)
        self.body = []
        self.outputs = []

    def take(self, size, offset=0):
        return self.spm.take(size + offset) + offset

    def stage(self, data):
        source = self.source + int(self.rng.integers(0, 64))
        self.source = words(source + len(data)) + 64
        self.env.load(self.model, source, bytes(data))
        return source

    def load(self, spm_addr, data, sem=SEM_LOADS):
        self.body.append(dma_load(self.stage(data), spm_addr, len(data), sem=sem))

    def destination(self, span):
        dest = self.dest + int(self.rng.integers(0, 32))
        self.dest = words(dest + span) + 64
        return dest

    def output(self, label, spm_addr, nbytes, rows, pitch):
        """Reserve system memory for a result that a store will copy there."""
        dest = self.destination((rows - 1) * pitch + nbytes)
        self.outputs.append(Output(label, spm_addr, dest, nbytes, rows, pitch))
        return self.outputs[-1]

    def stores(self):
        return [dma_store(out.spm_addr, out.addr, out.nbytes, rows=out.rows, spm_row=out.pitch, mem_row=out.pitch)
                for out in self.outputs]


@dataclass
class Output:
    label: str
    spm_addr: int
    addr: int
    nbytes: int
    rows: int
    pitch: int

    def words(self, read):
        """The FP32 words of the result, row by row."""
        data = read(self.addr, (self.rows - 1) * self.pitch + self.nbytes)
        return np.concatenate([np.frombuffer(data[row * self.pitch : row * self.pitch + self.nbytes], dtype="<u4")
                               for row in range(self.rows)])


def check_outputs(model, outputs, changed):
    """Every result of the model is finite, and each (earlier, later) pair differs in most words."""
    read = model.mem.read
    for out in outputs:
        values = out.words(read).view(np.float32)
        expect(np.isfinite(values).all(), f"{out.label}: {int((~np.isfinite(values)).sum())} model results are not finite")
    for earlier, later in changed:
        differ = np.mean(earlier.words(read) != later.words(read))
        expect(differ > 0.5, f"{later.label}: only {100 * differ:.0f}% of its results differ from {earlier.label} in the model, "
                             "so the rewritten scales would not show a stale one")


# Operand layouts


@dataclass
class ConvShape:
    label: str
    fmt_a: int
    fmt_b: int
    c_in: int
    c_out: int
    size: tuple
    kernel: int
    stride: int
    pad: int
    depthwise: bool = False

    @property
    def out_size(self):
        return tuple((side + 2 * self.pad - self.kernel) // self.stride + 1 for side in self.size)

    @property
    def blocks(self):
        return ceil_div(self.c_in, MX_BLOCK)

    @property
    def taps(self):
        return self.kernel * self.kernel

    @property
    def channels(self):
        return self.c_in if self.depthwise else self.c_out


@dataclass
class ConvLayout:
    """Scratchpad addresses and pitches of a CONV or DWCONV."""

    ifm_addr: int
    pixel_pitch: int
    ifm_scale_addr: int
    ifm_scale_pitch: int
    w_addr: int
    w_pitch: int
    w_scale_addr: int
    w_scale_pitch: int
    ifm_scale_bytes: int
    w_scale_bytes: int


def conv_scale_spans(shape, ifm_scale_pitch, w_scale_pitch):
    """Bytes from the first input and weight scale to the last."""
    height, width = shape.size
    ifm = (height * width - 1) * ifm_scale_pitch + shape.blocks
    rows = shape.taps if shape.depthwise else shape.c_out
    last = shape.blocks if shape.depthwise else shape.taps * shape.blocks
    return ifm, (rows - 1) * w_scale_pitch + last


def place_conv(job, shape, ifm_scale_pitch, w_scale_pitch, ifm_scale_offset=0, w_scale_offset=0):
    """Load the input, the weights and both scale tables of a CONV or DWCONV; returns its ConvLayout."""
    rng = job.rng
    height, width = shape.size
    pixel_pitch = read_length(shape.fmt_a, shape.c_in)
    tap_bytes = read_length(shape.fmt_b, shape.c_in)
    ifm_addr = job.take(height * width * pixel_pitch)
    job.load(ifm_addr, packed_rows(rng, shape.fmt_a, height * width, shape.c_in, pixel_pitch))
    if shape.depthwise:
        w_pitch = tap_bytes
        w_addr = job.take(shape.taps * w_pitch)
        job.load(w_addr, packed_rows(rng, shape.fmt_b, shape.taps, shape.c_in, w_pitch))
    else:
        w_pitch = shape.taps * tap_bytes
        w_addr = job.take(shape.c_out * w_pitch)
        job.load(w_addr, packed_rows(rng, shape.fmt_b, shape.c_out * shape.taps, shape.c_in, tap_bytes))
    ifm_bytes, w_bytes = conv_scale_spans(shape, ifm_scale_pitch, w_scale_pitch)
    ifm_scale_addr = job.take(ifm_bytes, ifm_scale_offset)
    job.load(ifm_scale_addr, scales(rng, ifm_bytes))
    w_scale_addr = job.take(w_bytes, w_scale_offset)
    job.load(w_scale_addr, scales(rng, w_bytes))
    return ConvLayout(ifm_addr, pixel_pitch, ifm_scale_addr, ifm_scale_pitch, w_addr, w_pitch, w_scale_addr, w_scale_pitch, ifm_bytes,
                      w_bytes)


def conv_descriptor(shape, layout, out_addr, out_pitch, acc=enc.ACC_ZERO, sem=SEM_DONE):
    out_h, out_w = shape.out_size
    height, width = shape.size
    kind = enc.DwConv if shape.depthwise else enc.Conv
    return kind(fmt_a=shape.fmt_a, fmt_b=shape.fmt_b, acc=acc, kernel_h_m1=shape.kernel - 1, kernel_w_m1=shape.kernel - 1,
                stride_m1=shape.stride - 1, pad=shape.pad, c_in=shape.c_in, c_out=shape.channels, in_h=height, in_w=width, out_h=out_h,
                out_w=out_w, ifm_addr=layout.ifm_addr, pixel_pitch=layout.pixel_pitch, ifm_scale_addr=layout.ifm_scale_addr,
                ifm_scale_pitch=layout.ifm_scale_pitch, w_addr=layout.w_addr, w_pitch=layout.w_pitch, w_scale_addr=layout.w_scale_addr,
                w_scale_pitch=layout.w_scale_pitch, out_addr=out_addr, out_pitch=out_pitch, **enc.signal_fields(sem))


def add_conv(job, shape, layout, label, acc=enc.ACC_ZERO, out_addr=None):
    """Add a CONV or DWCONV whose result a store copies out; returns its Output."""
    out_h, out_w = shape.out_size
    pixels = out_h * out_w
    pitch = words(4 * shape.channels)
    if out_addr is None:
        out_addr = job.take(pixels * pitch)
    job.body.append(conv_descriptor(shape, layout, out_addr, pitch, acc=acc))
    return job.output(label, out_addr, 4 * shape.channels, pixels, pitch)


def conv_steps(shape, rows, cols):
    """K-steps that array row 0 takes for a CONV or DWCONV."""
    out_h, out_w = shape.out_size
    stripes = ceil_div(out_h * out_w, rows)
    if shape.depthwise:
        return stripes * ceil_div(shape.c_in, cols) * shape.taps
    return stripes * ceil_div(shape.c_out, cols) * shape.taps * shape.blocks * BLOCK_STEPS[shape.fmt_a]


@dataclass
class GemmLayout:
    a_addr: int
    a_pitch: int
    a_scale_addr: int
    a_scale_pitch: int
    b_addr: int
    b_pitch: int
    b_scale_addr: int
    b_scale_pitch: int
    a_scale_bytes: int
    b_scale_bytes: int


def place_gemm(job, fmt, m, n, k, a_scale_pitch=None, b_scale_pitch=None, a_scale_offset=0, b_scale_offset=0):
    """Load A, B and their scales, packed unless a pitch is given; returns the GemmLayout."""
    rng = job.rng
    blocks = ceil_div(k, MX_BLOCK)
    pitch = read_length(fmt, k)
    a_scale_pitch = blocks if a_scale_pitch is None else a_scale_pitch
    b_scale_pitch = blocks if b_scale_pitch is None else b_scale_pitch
    a_addr = job.take(m * pitch)
    job.load(a_addr, packed_rows(rng, fmt, m, k, pitch))
    b_addr = job.take(n * pitch)
    job.load(b_addr, packed_rows(rng, fmt, n, k, pitch))
    a_bytes = (m - 1) * a_scale_pitch + blocks
    b_bytes = (n - 1) * b_scale_pitch + blocks
    a_scale_addr = job.take(a_bytes, a_scale_offset)
    job.load(a_scale_addr, scales(rng, a_bytes))
    b_scale_addr = job.take(b_bytes, b_scale_offset)
    job.load(b_scale_addr, scales(rng, b_bytes))
    return GemmLayout(a_addr, pitch, a_scale_addr, a_scale_pitch, b_addr, pitch, b_scale_addr, b_scale_pitch, a_bytes, b_bytes)


def add_gemm(job, fmt, m, n, k, layout, label, acc=enc.ACC_ZERO, out_addr=None, sem=SEM_DONE):
    """Add a GEMM whose result a store copies out; returns its Output."""
    pitch = words(4 * n)
    if out_addr is None:
        out_addr = job.take(m * pitch)
    job.body.append(enc.Gemm(fmt_a=fmt, fmt_b=fmt, acc=acc, m=m, n=n, k=k, panel=1, a_addr=layout.a_addr, a_pitch=layout.a_pitch,
                             a_scale_addr=layout.a_scale_addr, a_scale_pitch=layout.a_scale_pitch, b_addr=layout.b_addr,
                             b_pitch=layout.b_pitch, b_scale_addr=layout.b_scale_addr, b_scale_pitch=layout.b_scale_pitch,
                             out_addr=out_addr, out_pitch=pitch, **enc.signal_fields(sem)))
    return job.output(label, out_addr, 4 * n, m, pitch)


def finish(job, ring, job_id, array_work, irq=1):
    """Close the body with a WAIT for the array work and the stores, and add the job to the ring."""
    job.body += [wait(enc.QUEUE_DMA, SEM_DONE, array_work)] + job.stores()
    ring.add_job(job_id, job.body, record_addr(job_id), irq=irq)


async def run_ring(env, model, ring, max_cycles):
    started = env.cycle()
    results = await env.run(ring, model, use_irq=True, max_cycles=max_cycles)
    expect(all(result.status == STATUS_OK for result in results), "a job did not finish OK in the model")
    env.log.info("%d jobs in %d cycles: memory image, records and registers match the model", len(results), env.cycle() - started)
    return results


# Scale rewrites between descriptors


def one_word(spm_addr, nbytes):
    return spm_addr // 32 == (spm_addr + nbytes - 1) // 32


def rewrite(job, spm_addr, nbytes, label):
    """Rewrite a scale table once the array work before it has retired, and hold the array until it lands."""
    job.body.append(wait(enc.QUEUE_DMA, SEM_DONE, 1))
    job.load(spm_addr, scales(job.rng, nbytes), sem=SEM_REWRITE)
    job.body.append(wait(enc.QUEUE_ARRAY, SEM_REWRITE, 1))
    job.env.log.info("%s rewritten at 0x%05x, %d bytes%s", label, spm_addr, nbytes, " in one word" if one_word(spm_addr, nbytes) else "")
    return one_word(spm_addr, nbytes)


def rewrite_job(env, model, ring, rng, job_id, label, place, add, a_side, b_side):
    """Three runs of one descriptor on the same scale addresses, with A's and then B's scales rewritten between them."""
    job = Job(env, model, rng, job_id)
    layout = place(job)
    loads = len(job.body)
    job.body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, loads))
    first = add(job, layout, f"{label}, first scales")
    a_word = rewrite(job, *a_side(layout), f"{label}: A scales")
    second = add(job, layout, f"{label}, A scales rewritten")
    b_word = rewrite(job, *b_side(layout), f"{label}: B scales")
    third = add(job, layout, f"{label}, B scales rewritten")

    # The rewrites took the first two retirements, so the stores wait for the third
    finish(job, ring, job_id, 1)
    return [first, second, third], [(first, second), (second, third)], a_word and b_word


def conv_rewrite(shape, ifm_pitch, w_pitch, ifm_offset, w_offset):
    """Placement, descriptor and both scale tables of a CONV or DWCONV for rewrite_job."""
    return (shape.label, lambda job: place_conv(job, shape, ifm_pitch, w_pitch, ifm_offset, w_offset),
            lambda job, layout, label: add_conv(job, shape, layout, label),
            lambda layout: (layout.ifm_scale_addr, layout.ifm_scale_bytes), lambda layout: (layout.w_scale_addr, layout.w_scale_bytes))


def gemm_rewrite(fmt, m, n, k, a_pitch, b_pitch, a_offset, b_offset):
    """Placement, descriptor and both scale tables of a GEMM for rewrite_job."""
    return (f"GEMM {NAMES[fmt]} M={m} N={n} K={k}", lambda job: place_gemm(job, fmt, m, n, k, a_pitch, b_pitch, a_offset, b_offset),
            lambda job, layout, label: add_gemm(job, fmt, m, n, k, layout, label),
            lambda layout: (layout.a_scale_addr, layout.a_scale_bytes), lambda layout: (layout.b_scale_addr, layout.b_scale_bytes))


# Each scale table of the first three lies in one word, so that the last word a lane reads in one run is the first it reads in the next
ONE_WORD_CASES = 3
REWRITE_CASES = (
    conv_rewrite(ConvShape("CONV 3x3 E4M3 C=32 c_out=2 4x4", FMT_E4M3, FMT_E4M3, 32, 2, (4, 4), 3, 1, 1), 1, 9, 3, 11),
    conv_rewrite(ConvShape("DWCONV 3x3 E4M3 C=24 4x4", FMT_E4M3, FMT_E4M3, 24, 24, (4, 4), 3, 1, 1, depthwise=True), 1, 1, 5, 20),
    gemm_rewrite(FMT_E4M3, 8, 4, 64, 2, 2, 7, 20),
    conv_rewrite(ConvShape("CONV 3x3 E4M3 C=64 c_out=4 5x5", FMT_E4M3, FMT_E4M3, 64, 4, (5, 5), 3, 1, 1), 2, 19, 3, 0),
    conv_rewrite(ConvShape("DWCONV 3x3 E4M3 C=24 5x5", FMT_E4M3, FMT_E4M3, 24, 24, (5, 5), 3, 1, 1, depthwise=True), 32, 1, 0, 5),
    gemm_rewrite(FMT_MXINT8, 8, 4, 256, 9, 8, 7, 0),
)


@cocotb.test()
async def scale_rewrite(dut):
    """CONVs, DWCONVs and GEMMs each run three times on the same scale addresses, with DMA loads rewriting the scales between."""
    env = Env(dut, config=MEMORY)
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    outputs, changed = [], []
    for job_id, (label, place, add, a_side, b_side) in enumerate(REWRITE_CASES, 1):
        added, pairs, in_one_word = rewrite_job(env, model, ring, rng, job_id, label, place, add, a_side, b_side)
        expect(in_one_word or job_id > ONE_WORD_CASES, f"{label}: a scale table spans more than one word")
        outputs += added
        changed += pairs
    await run_ring(env, model, ring, max_cycles=300_000)
    check_outputs(model, outputs, changed)
    dut._log.info("%d results differ from the run before wherever the scales were rewritten", len(changed))


# Scale words shared by taps and rows


CONV_LAYOUTS = (
    # shape, ifm_scale_pitch, w_scale_pitch, ifm_scale_offset, w_scale_offset
    (ConvShape("CONV 3x3 stride 2 pad 1 E4M3 C=40 c_out=4 11x11", FMT_E4M3, FMT_E4M3, 40, 4, (11, 11), 3, 2, 1), 3, 19, 29, 3),
    (ConvShape("CONV 5x5 stride 3 pad 2 E4M3 C=96 c_out=2 10x10", FMT_E4M3, FMT_E4M3, 96, 2, (10, 10), 5, 3, 2), 5, 77, 11, 31),
    (ConvShape("CONV 3x3 stride 1 pad 1 MXINT8 C=64 c_out=3 6x6", FMT_MXINT8, FMT_MXINT8, 64, 3, (6, 6), 3, 1, 1), 2, 21, 1, 17),
    (ConvShape("CONV 3x3 stride 3 pad 2 E2M1 C=40 c_out=2 9x9", FMT_E2M1, FMT_E2M1, 40, 2, (9, 9), 3, 3, 2), 2, 18, 15, 0),
    (ConvShape("DWCONV 7x7 pad 3 E4M3 C=40 4x4", FMT_E4M3, FMT_E4M3, 40, 40, (4, 4), 7, 1, 3, depthwise=True), 3, 32, 13, 1),
    (ConvShape("DWCONV 7x7 pad 3 E4M3 C=40 4x4", FMT_E4M3, FMT_E4M3, 40, 40, (4, 4), 7, 1, 3, depthwise=True), 2, 1, 0, 23),
    (ConvShape("DWCONV 7x7 stride 2 pad 3 E4M3 C=24 5x5", FMT_E4M3, FMT_E4M3, 24, 24, (5, 5), 7, 2, 3, depthwise=True), 1, 1, 5, 9),
)

GEMM_LAYOUTS = (
    # format, M, N, K, a_scale_pitch, b_scale_pitch, a_scale_offset, b_scale_offset
    (FMT_E4M3, 8, 4, 1088, 35, 34, 7, 30),
    (FMT_MXINT8, 8, 4, 1280, 40, 41, 1, 0),
    (FMT_E4M3, 8, 4, 1056, 33, 64, 31, 2),
)


@cocotb.test()
async def scale_layouts(dut):
    """CONVs, DWCONVs and GEMMs whose scales share words between taps and rows and cross word boundaries."""
    env = Env(dut, config=MEMORY)
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    outputs = []
    job_id = 1
    for shape, ifm_pitch, w_pitch, ifm_offset, w_offset in CONV_LAYOUTS:
        job = Job(env, model, rng, job_id)
        layout = place_conv(job, shape, ifm_pitch, w_pitch, ifm_offset, w_offset)
        job.body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, len(job.body)))
        label = f"{shape.label}, ifm scales at 0x{layout.ifm_scale_addr:05x} pitch {ifm_pitch}, weight scales at " \
                f"0x{layout.w_scale_addr:05x} pitch {w_pitch}"
        outputs.append(add_conv(job, shape, layout, label))
        finish(job, ring, job_id, 1)
        dut._log.info("job %d: %s, %d K-steps", job_id, label, conv_steps(shape, env.rows, env.cols))
        job_id += 1
    for fmt, m, n, k, a_pitch, b_pitch, a_offset, b_offset in GEMM_LAYOUTS:
        job = Job(env, model, rng, job_id)
        layout = place_gemm(job, fmt, m, n, k, a_pitch, b_pitch, a_offset, b_offset)
        job.body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, len(job.body)))
        label = f"GEMM {NAMES[fmt]} M={m} N={n} K={k}, A scales at 0x{layout.a_scale_addr:05x} pitch {a_pitch}, B scales at " \
                f"0x{layout.b_scale_addr:05x} pitch {b_pitch}"
        outputs.append(add_gemm(job, fmt, m, n, k, layout, label))
        finish(job, ring, job_id, 1)
        dut._log.info("job %d: %s", job_id, label)
        job_id += 1
    await run_ring(env, model, ring, max_cycles=400_000)
    check_outputs(model, outputs, [])


# Abort in mid-CONV


# Shapes, scale layouts and read latencies of the failing load, spread over the CONV. Both scale tables of the
# second shape lie in one word, which a lane holds when the abort comes and reads first in the clean CONV.
ABORT_WIDE = ConvShape("CONV 3x3 E4M3 C=64 c_out=4 8x8", FMT_E4M3, FMT_E4M3, 64, 4, (8, 8), 3, 1, 1)
ABORT_ONE_WORD = ConvShape("CONV 3x3 E4M3 C=32 c_out=16 4x4", FMT_E4M3, FMT_E4M3, 32, 16, (4, 4), 3, 1, 1)
ABORT_ROUNDS = (
    # shape, ifm_scale_pitch, w_scale_pitch, ifm_scale_offset, w_scale_offset, latency
    (ABORT_WIDE, 32, 21, 1, 5, 400),
    (ABORT_WIDE, 32, 21, 1, 5, 900),
    (ABORT_WIDE, 32, 21, 1, 5, 1600),
    (ABORT_ONE_WORD, 1, 1, 3, 4, 300),
    (ABORT_ONE_WORD, 1, 1, 3, 4, 550),
)


@cocotb.test()
async def scale_abort(dut):
    """CONVs aborted by a failing DMA load of their job, each followed by a clean CONV on different scales at the same addresses."""
    env = Env(dut, config=MemoryConfig(read_latency=40, write_latency=20))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 128)
    await env.write("ARRAY_STEPS_LO", 0)
    counted = 0
    middle = {}
    for round_index, (shape, ifm_pitch, w_pitch, ifm_offset, w_offset, latency) in enumerate(ABORT_ROUNDS):
        job_id = 2 * round_index + 1
        full = conv_steps(shape, env.rows, env.cols)

        # Abort the CONV with a load whose data returns late with SLVERR
        job = Job(env, model, rng, job_id)
        layout = place_conv(job, shape, ifm_pitch, w_pitch, ifm_offset, w_offset)
        job.body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, len(job.body)))
        add_conv(job, shape, layout, f"round {round_index}: aborted CONV")
        bad = job.stage(bytes(256))
        env.add_error(model, bad, bad + 256, RESP_SLVERR, on_write=False)
        env.mem.add_latency(bad, bad + 256, read=latency)
        job.body.append(dma_load(bad, job.take(256), 256))
        ring.add_job(job_id, job.body, record_addr(job_id), irq=1)

        if round_index == 0:
            results = await env.run(ring, model, use_irq=True, max_cycles=100_000)
        else:
            results = await env.run_more(ring, model, use_irq=True, max_cycles=100_000)
        expect(results[-1].error == ERR_DMA_RD_SLVERR, f"model outcome of job {job_id} is not SLVERR")
        await check_abort_reported(env, model, ERR_DMA_RD_SLVERR)
        steps = await env.read64("ARRAY_STEPS_LO")
        aborted = steps - counted
        counted = steps
        dut._log.info("round %d: %s, failing load of %d cycles stopped the CONV after %d of %d K-steps", round_index, shape.label,
                      latency, aborted, full)
        middle[shape.label] = middle.get(shape.label, 0) + (0 < aborted < full)

        # Run the CONV clean with new scales at the same addresses, and the same descriptor
        job = Job(env, model, rng, job_id + 1)
        clean = place_conv(job, shape, ifm_pitch, w_pitch, ifm_offset, w_offset)
        expect(clean == layout, "the clean CONV is not placed where the aborted one was")
        job.body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, len(job.body)))
        output = add_conv(job, shape, clean, f"round {round_index}: clean CONV")
        finish(job, ring, job_id + 1, 1)
        results = await env.run_more(ring, model, use_irq=True, max_cycles=100_000)
        expect(results[-1].status == STATUS_OK, f"model outcome of job {job_id + 1} is not OK")
        check_outputs(model, [output], [])
        steps = await env.read64("ARRAY_STEPS_LO")
        expect(steps - counted == full, f"round {round_index}: the clean CONV took {steps - counted} K-steps, expected {full}")
        counted = steps
        dut._log.info("round %d: clean CONV matches the model", round_index)
    for label, count in middle.items():
        expect(count, f"{label}: no failing load stopped the CONV between its first and last K-step")


# Short tiles beside DMA traffic


SHORT_GEMMS = tuple((fmt, k) for fmt in (FMT_E4M3, FMT_MXINT8) for k in (32, 64, 96))

# DMA traffic beside the array: stores of regions loaded with the operands, half of them once a few GEMMs have retired
TRAFFIC_BYTES = 3072
TRAFFIC_ROUNDS = 24
TRAFFIC_GEMMS = 2


def initial_values(rng, rows, nbytes, pitch):
    image = bytearray((rows - 1) * pitch + nbytes)
    for row in range(rows):
        image[row * pitch : row * pitch + nbytes] = rng.standard_normal(nbytes // 4).astype("<f4").tobytes()
    return image


def traffic(job, regions, rounds):
    """Stores of the regions in turn to fresh system memory."""
    return [dma_store(regions[number % len(regions)], job.destination(TRAFFIC_BYTES), TRAFFIC_BYTES) for number in range(rounds)]


class PortWaits:
    """Cycles in which the drain or the DMA holds a scratchpad write that its port has not taken."""

    def __init__(self, dut):
        self.valid = dut.u_spm.port_spm_valid
        self.ready = dut.u_spm.spm_port_ready
        self.drain = 0
        self.drain_requests = 0
        self.dma = 0
        self.running = True
        self.task = cocotb.start_soon(self.watch(dut.clk))

    async def watch(self, clock):
        drain = 0b11 << PORTS["SPM_PORT_DRAIN"]
        dma = 0b11 << PORTS["SPM_PORT_DMA_WR0"]
        while self.running:
            await RisingEdge(clock)
            valid, ready = self.valid.value, self.ready.value
            if not (valid.is_resolvable and ready.is_resolvable):
                continue
            held = int(valid) & ~int(ready)
            self.drain_requests += bool(int(valid) & drain)
            self.drain += bool(held & drain)
            self.dma += bool(held & dma)


@cocotb.test()
async def short_tiles(dut):
    """GEMMs of K = 32 to 96 and a 3x3 DWCONV, with acc=zero and acc=load, back to back beside DMA loads and stores."""
    env = Env(dut, config=MemoryConfig(read_latency=20, write_latency=20))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    job = Job(env, model, rng, 1)
    m, n = 2 * env.rows, 4 * env.cols
    pitch = words(4 * n)

    # Load the operands of each GEMM pair and the initial values of its acc=load result
    placed = []
    for fmt, k in SHORT_GEMMS:
        layout = place_gemm(job, fmt, m, n, k, a_scale_offset=int(rng.integers(0, 32)), b_scale_offset=int(rng.integers(0, 32)))
        zero_out = job.take(m * pitch)
        load_out = job.take(m * pitch)
        job.load(load_out, initial_values(rng, m, 4 * n, pitch))
        placed += [(fmt, k, enc.ACC_ZERO, layout, zero_out), (fmt, k, enc.ACC_LOAD, layout, load_out)]
    dwconv = ConvShape("DWCONV 3x3 E4M3 C=16 6x6", FMT_E4M3, FMT_E4M3, 16, 16, (6, 6), 3, 1, 1, depthwise=True)
    dw_layout = place_conv(job, dwconv, 1, 1, 3, 7)
    dw_pixels = dwconv.out_size[0] * dwconv.out_size[1]
    dw_pitch = words(4 * dwconv.channels)
    dw_out = job.take(dw_pixels * dw_pitch)
    job.load(dw_out, initial_values(rng, dw_pixels, 4 * dwconv.channels, dw_pitch))
    regions = [job.take(TRAFFIC_BYTES) for _ in range(4)]
    for region in regions:
        job.load(region, rng.integers(0, 256, TRAFFIC_BYTES, dtype=np.uint8).tobytes())
    job.body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, len(job.body)))
    dut._log.info("scratchpad bytes in use: %d of %d", job.spm.next, env.spm_bytes)

    # Run the array work back to back, with DMA traffic from the start and again once a few GEMMs have retired
    job.body += traffic(job, regions, TRAFFIC_ROUNDS // 2)
    outputs = []
    for index, (fmt, k, acc, layout, out_addr) in enumerate(placed):
        label = f"GEMM {NAMES[fmt]} M={m} N={n} K={k} acc={'load' if acc else 'zero'}"
        sem = SEM_TRAFFIC if index == TRAFFIC_GEMMS - 1 else SEM_DONE
        outputs.append(add_gemm(job, fmt, m, n, k, layout, label, acc=acc, out_addr=out_addr, sem=sem))
        if index == TRAFFIC_GEMMS - 1:
            job.body.append(wait(enc.QUEUE_DMA, SEM_TRAFFIC, 1))
            job.body += traffic(job, regions, TRAFFIC_ROUNDS - TRAFFIC_ROUNDS // 2)
    outputs.append(add_conv(job, dwconv, dw_layout, f"{dwconv.label} acc=load", acc=enc.ACC_LOAD, out_addr=dw_out))
    finish(job, ring, 1, len(outputs) - 1)
    dut._log.info("%d GEMMs of M=%d N=%d and a %s, beside %d stores of %d bytes", len(placed), m, n, dwconv.label,
                  TRAFFIC_ROUNDS, TRAFFIC_BYTES)
    waits = PortWaits(dut)
    await run_ring(env, model, ring, max_cycles=300_000)
    waits.running = False
    check_outputs(model, outputs, [])
    dut._log.info("a drain write waited on its scratchpad port %d of %d cycles with a request, and a DMA write %d cycles", waits.drain,
                  waits.drain_requests, waits.dma)

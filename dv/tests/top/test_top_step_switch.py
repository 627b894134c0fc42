"""Step fields that change at every descriptor and tile"""

import dataclasses
import itertools
import os
import pathlib
import time
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge, ValueChange
from cocotb.utils import get_sim_time

from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model import sparse
from model.errors import STATUS_OK
from model.memory import Scratchpad, SystemMemory
from model.npu import Context
from tb.axi_memory import MemoryConfig
from tb.env import CLOCK_PS, Env, TestFailure, dma_load, dma_store, wait
from test_top import Allocator, record_addr

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
JOB_WINDOW = 0x0010_0000

MXINT8, E5M2, E4M3, E3M2, E2M3, E2M1, BF16 = (fm.FMT_MXINT8, fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1,
                                               fm.FMT_BF16)
MX_FLOAT = (E5M2, E4M3, E3M2, E2M3, E2M1)
MX_PAIRS = tuple(itertools.product(MX_FLOAT, MX_FLOAT))
NAMES = fm.FORMAT_NAMES

SEM_LOADS = 1
SEM_DONE = 2

# E8M0 scales from 2^-6 to 2^6, so that every block shows and nothing overflows
SCALE_RANGE = (121, 134)

# A part that continues a K split waits this many array descriptors, so that
# the part it reloads has retired and the footprint check does not hold it
SPLIT_DELAY = 6

TIMINGS = {
    "quick": MemoryConfig(read_latency=16, write_latency=8),
    "slow": MemoryConfig.stalls(0.25, read_latency=160, read_jitter=60, write_latency=60, in_order=False),
}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def ceil_div(value, divisor):
    return -(-value // divisor)


def words(nbytes):
    return 32 * ceil_div(nbytes, 32)


def element_bytes():
    """Bytes that decode to a nonzero finite element in every format, at every element offset a row can start.

    Each nibble has a nonzero magnitude, which covers E2M1 and every FP6
    field that starts at an even bit, and so every FP6 element of a row that
    starts on a 32-byte word. The E5M2 exponent field stays within 6 to 24,
    which keeps the FP8 and MXINT8 values within a few decades and rules out
    the E5M2 and E4M3 special codes.
    """
    return np.array([value for value in range(256) if value & 7 and value >> 4 & 7 and 6 <= (value >> 2 & 31) <= 24], dtype=np.uint8)


ELEMENT_BYTES = element_bytes()


def channel_block_bytes(fmt):
    """Bytes of 32 channels of a pixel or tap."""
    return fm.MX_BLOCK * fm.element_bits(fmt) // 8


def block_steps(fmt_a, fmt_b, is_sparse=False):
    """K-steps of one 32-element block (one group of four for BF16)."""
    if fmt_a == MXINT8:
        return 4 if is_sparse else 8
    if fmt_a == BF16 or is_sparse or fmt_a == fmt_b == E2M1:
        return 1
    return 2


@dataclass(frozen=True)
class Tile:
    steps: int
    rows: int
    cols: int
    kind: str
    fmt_a: int
    fmt_b: int
    is_sparse: bool
    acc: int
    work: tuple

    def changes(self, other):
        """Names of the step fields and shapes that differ from the tile before."""
        names = []
        if (self.kind == "DWCONV") != (other.kind == "DWCONV"):
            names.append("depthwise")
        if (self.fmt_a, self.fmt_b) != (other.fmt_a, other.fmt_b):
            names.append("formats")
        if self.is_sparse != other.is_sparse:
            names.append("sparse")
        if self.acc != other.acc:
            names.append("acc")
        if self.rows != other.rows:
            names.append("rows")
        if self.cols != other.cols:
            names.append("columns")
        if self.work != other.work:
            names.append("descriptor")
        return names or ["markers only"]


@dataclass
class Work:
    label: str
    desc: object
    out_addr: int
    rows: int
    cols: int
    out_pitch: int
    tiles: list


class Sizes:
    """Shapes that suit one array size.

    Every choice list reaches beyond one tile and leaves rows or columns of
    the array unused in some tiles. A DWCONV has at least two channels in its
    first tile, because one channel alone gives the same product with the
    depthwise flag set or clear. A long tile holds enough K-steps that
    the next tile can start without a gap: 16 on the 4x2 array, whose four
    banks limit the lanes, and 30 at the shipped size, where the drain of 16
    rows per tile does.
    """

    def __init__(self, rows, cols):
        if rows >= 16:
            self.m_choices, self.n_choices = (1, 13, 16, 20), (1, 5, 8, 11)
            self.lead_shapes = ((16, 8), (20, 5), (9, 8), (16, 11), (32, 8))
            self.long_steps = 30
            self.pixels, self.channels = (20, 30), (3, 8, 13)
        else:
            self.m_choices = (1, rows - 1, rows, rows + 2, 2 * rows - 3, 2 * rows)
            self.n_choices = (1, cols - 1, cols, cols + 1, 2 * cols - 1, 2 * cols)
            self.lead_shapes = tuple(itertools.product(self.m_choices, self.n_choices))
            self.long_steps = 16
            self.pixels, self.channels = (rows + 2, 2 * rows - 1), (cols, cols + 1, 2 * cols)


class SwitchJob:
    """One job: its operand pools, the array descriptors that switch between them and the store of every result.

    The operands of most descriptors come from shared pools that every
    format decodes to nonzero finite elements. A reload target lies in a
    region of its own beside private operands, so that its footprint only
    meets the K split part that writes it.
    """

    def __init__(self, env, model, rng, number, read_bytes, pool_bytes):
        self.env, self.model, self.rng = env, model, rng
        self.number = number
        self.sizes = Sizes(env.rows, env.cols)
        self.source = SOURCE + number * JOB_WINDOW
        self.dest = DEST + number * JOB_WINDOW
        self.read_limit = read_bytes
        self.reads = Allocator(0, read_bytes)
        self.writes = Allocator(read_bytes, env.spm_bytes)
        self.image = Scratchpad(env.spm_bytes)
        self.preview = Context(training=bool(env.training), spm=self.image, mem=SystemMemory(), spm_bytes=env.spm_bytes,
                               array_rows=env.rows, array_cols=env.cols)
        self.loads = []
        self.work = []
        self.later = []
        self.twins = []

        # Fill the shared pools
        self.data = self.pool(pool_bytes["data"], self.element_image)
        self.scales = self.pool(pool_bytes["scales"], self.scale_image, align=1)
        self.index = self.pool(pool_bytes["index"], self.index_image)
        self.bf16 = self.pool(pool_bytes["bf16"], self.bf16_image) if env.training else None

    # Images

    def element_image(self, count):
        return self.rng.choice(ELEMENT_BYTES, count).tobytes()

    def scale_image(self, count):
        return self.rng.integers(*SCALE_RANGE, count, dtype=np.uint8, endpoint=True).tobytes()

    def index_image(self, count):
        """Index words whose two indices of every group differ, so that a sparse B has a dense form."""
        groups = count // sparse.INDEX_BYTES_PER_BLOCK * (sparse.STORED_PER_BLOCK // 2)
        order = np.argsort(self.rng.random((groups, sparse.GROUP)), axis=1)[:, :2]
        indices = order.reshape(-1, sparse.STORED_PER_BLOCK)
        return sparse.index_bytes(sparse.pack_indices(indices))

    def bf16_image(self, count):
        """BF16 codes of Gaussian values with no zero."""
        values = self.rng.standard_normal(count // 2) * 2
        values = np.where(np.abs(values) < 0.05, 0.5, values)
        codes = fm.encode_elements(BF16, fm.round_to_format(BF16, values))
        return np.asarray(codes, dtype="<u2").tobytes()

    # Placement

    def load(self, spm_addr, data):
        data = bytes(data)
        source = self.source + int(self.rng.integers(0, 64))
        self.source = words(source + len(data)) + 64
        self.env.load(self.model, source, data)
        self.image.write(spm_addr, data)
        self.loads.append(dma_load(source, spm_addr, len(data), sem=SEM_LOADS))

    def pool(self, size, fill, align=32):
        addr = self.reads.take(size, align)
        self.load(addr, fill(size))
        return (addr, addr + size)

    def place(self, pool, rows, pitch, length, align=32):
        """A random address in a pool that holds rows of length bytes, pitch apart."""
        lo, hi = pool
        span = (rows - 1) * pitch + length
        slots = (hi - lo - span) // align
        expect(slots >= 0, f"a pool of {hi - lo} bytes cannot hold {rows} rows of {length} bytes {pitch} apart")
        return lo + align * int(self.rng.integers(0, slots + 1))

    def scale_rows(self, rows, blocks):
        pitch = blocks + int(self.rng.integers(0, 4))
        return self.place(self.scales, rows, pitch, blocks, align=1), pitch

    def out(self, rows, cols):
        pitch = words(4 * cols)
        return self.writes.take(rows * pitch), pitch

    def pool_bytes(self, addr, count):
        return self.image.read(addr, count)

    # Tiles

    def gemm_tiles(self, desc, steps, mode):
        rows, cols = self.env.rows, self.env.cols
        stripes = ceil_div(desc.m, rows)
        tiles = []
        for first in range(0, stripes, desc.panel):
            for column in range(0, desc.n, cols):
                for stripe in range(first, min(stripes, first + desc.panel)):
                    used = (min(rows, desc.m - stripe * rows), min(cols, desc.n - column))
                    tiles.append(Tile(steps, *used, *mode, (self.number, len(self.work))))
        return tiles

    def conv_tiles(self, pixels, channels, steps, mode):
        rows, cols = self.env.rows, self.env.cols
        return [Tile(steps, min(rows, pixels - first), min(cols, channels - column), *mode, (self.number, len(self.work)))
                for first in range(0, pixels, rows) for column in range(0, channels, cols)]

    def add(self, label, desc, out_addr, rows, cols, out_pitch, tiles):
        self.work.append(Work(label, desc, out_addr, rows, cols, out_pitch, tiles))
        self.flush(due_only=True)

    def flush(self, due_only=False):
        """Add the split parts that have waited long enough, or all of them."""
        while self.later and (not due_only or self.later[0][0] <= len(self.work)):
            _, add = self.later.pop(0)
            add()

    # GEMM

    def gemm(self, fmt_a, fmt_b, m, n, k, panel=1):
        """A GEMM on the shared pools."""
        pool = self.bf16 if fmt_a == BF16 else self.data
        fields = {}
        for side, fmt, rows in (("a", fmt_a, m), ("b", fmt_b, n)):
            length = model_gemm.row_read_bytes(fmt, k)
            pitch = length + 32 * int(self.rng.integers(0, 2))
            fields[f"{side}_addr"] = self.place(pool, rows, pitch, length)
            fields[f"{side}_pitch"] = pitch
            if fmt != BF16:
                fields[f"{side}_scale_addr"], fields[f"{side}_scale_pitch"] = self.scale_rows(rows, ceil_div(k, 32))
        out_addr, out_pitch = self.out(m, n)
        desc = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, m=m, n=n, k=k, panel=panel, out_addr=out_addr, out_pitch=out_pitch, **fields,
                        **enc.signal_fields(SEM_DONE))
        steps = ceil_div(k, 4) if fmt_a == BF16 else ceil_div(k, 32) * block_steps(fmt_a, fmt_b)
        label = f"GEMM {NAMES[fmt_a]} x {NAMES[fmt_b]} M={m} N={n} K={k} panel {panel}"
        self.add(label, desc, out_addr, m, n, out_pitch, self.gemm_tiles(desc, steps, ("GEMM", fmt_a, fmt_b, False, 0)))

    def sparse_twins(self, fmt_a, fmt_b, m, n, blocks, panel=1, sparse_first=False):
        """A sparse GEMM and the dense GEMM on its decompressed B, one after the other."""
        k = 32 * blocks
        length = model_gemm.row_read_bytes(fmt_a, k)
        a_pitch = length + 32 * int(self.rng.integers(0, 2))
        a_addr = self.place(self.data, m, a_pitch, length)
        a_scale_addr, a_scale_pitch = self.scale_rows(m, blocks)
        b_scale_addr, b_scale_pitch = self.scale_rows(n, blocks)

        # Take the stored values from the element pool and the indices from the index pool
        b_pitch = sparse.row_read_bytes(fmt_b, blocks)
        b_addr = self.place(self.data, n, b_pitch, b_pitch)
        idx_pitch = 32 * int(self.rng.integers(0, 2))
        idx_addr = self.place(self.index, n, idx_pitch, sparse.index_row_bytes(blocks))
        values = np.stack([fm.unpack_elements(fmt_b, self.pool_bytes(b_addr + row * b_pitch, sparse.row_bytes(fmt_b, blocks)),
                                              blocks * sparse.STORED_PER_BLOCK) for row in range(n)])
        index_words = np.stack([sparse.read_index_words(self.pool_bytes(idx_addr + row * idx_pitch, sparse.index_row_bytes(blocks)), blocks)
                                for row in range(n)])
        dense_pitch = model_gemm.row_read_bytes(fmt_b, k)
        dense = model_gemm.pack_operand(fmt_b, sparse.decompress(values, index_words), dense_pitch)
        dense_addr = self.reads.take(len(dense))
        self.load(dense_addr, dense)

        common = dict(fmt_a=fmt_a, fmt_b=fmt_b, m=m, n=n, k=k, panel=panel, a_addr=a_addr, a_pitch=a_pitch, a_scale_addr=a_scale_addr,
                      a_scale_pitch=a_scale_pitch, b_scale_addr=b_scale_addr, b_scale_pitch=b_scale_pitch, **enc.signal_fields(SEM_DONE))
        pair = f"{NAMES[fmt_a]} x {NAMES[fmt_b]} M={m} N={n} K={k} panel {panel}"
        outs = {}
        for is_sparse in (True, False) if sparse_first else (False, True):
            out_addr, out_pitch = self.out(m, n)
            if is_sparse:
                desc = enc.Gemm(sparse=1, b_addr=b_addr, b_pitch=b_pitch, out_addr=out_addr, out_pitch=out_pitch,
                                **enc.index_fields(idx_addr, idx_pitch), **common)
            else:
                desc = enc.Gemm(b_addr=dense_addr, b_pitch=dense_pitch, out_addr=out_addr, out_pitch=out_pitch, **common)
            steps = blocks * block_steps(fmt_a, fmt_b, is_sparse)
            label = f"GEMM {'sparse' if is_sparse else 'dense twin'} {pair}"
            outs[is_sparse] = len(self.work)
            self.add(label, desc, out_addr, m, n, out_pitch, self.gemm_tiles(desc, steps, ("GEMM", fmt_a, fmt_b, is_sparse, 0)))
        self.twins.append((outs[False], outs[True]))

    def chunk(self, fmt_a, fmt_b, m, n, k):
        """Private A, B and scales followed by the C rows, in one region; returns the GEMM fields and the C address."""
        a_length = model_gemm.row_read_bytes(fmt_a, k)
        b_length = model_gemm.row_read_bytes(fmt_b, k)
        blocks = ceil_div(k, 32)
        out_pitch = words(4 * n)
        scale_bytes = words((m + n) * blocks)
        size = m * a_length + n * b_length + scale_bytes + m * out_pitch
        base = self.writes.take(size)
        fill = self.bf16_image if fmt_a == BF16 else self.element_image
        image = bytearray(fill(m * a_length) + fill(n * b_length) + self.scale_image(scale_bytes))
        image += bytes(m * out_pitch)
        fields = dict(a_addr=base, a_pitch=a_length, b_addr=base + m * a_length, b_pitch=b_length)
        if fmt_a != BF16:
            scale_addr = base + m * a_length + n * b_length
            fields.update(a_scale_addr=scale_addr, a_scale_pitch=blocks, b_scale_addr=scale_addr + m * blocks, b_scale_pitch=blocks)
        out_addr = base + size - m * out_pitch
        return base, image, fields, out_addr, out_pitch

    def reload_gemm(self, fmt_a, fmt_b, m, n, k, panel=1):
        """A GEMM with acc=load whose partial sums are about as large as its own dot products."""
        base, image, fields, out_addr, out_pitch = self.chunk(fmt_a, fmt_b, m, n, k)
        self.image.write(base, image)
        desc = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, acc=enc.ACC_LOAD, m=m, n=n, k=k, panel=panel, out_addr=out_addr, out_pitch=out_pitch,
                        **fields, **enc.signal_fields(SEM_DONE))

        # Preview the acc=zero sums in the model, and scale each by a random factor of either sign
        model_gemm.execute(dataclasses.replace(desc, acc=enc.ACC_ZERO), self.preview)
        sums = np.stack([np.frombuffer(self.image.read(out_addr + row * out_pitch, 4 * n), dtype="<f4") for row in range(m)])
        expect(np.isfinite(sums).all(), f"a preview of GEMM {NAMES[fmt_a]} x {NAMES[fmt_b]} gave an infinity or a NaN")
        factors = self.rng.uniform(0.5, 2.0, sums.shape) * self.rng.choice((-1.0, 1.0), sums.shape)
        initial = np.where(sums == 0, factors, sums * factors).astype("<f4")
        for row in range(m):
            start = out_addr - base + row * out_pitch
            image[start : start + 4 * n] = initial[row].tobytes()
        self.load(base, image)

        steps = ceil_div(k, 4) if fmt_a == BF16 else ceil_div(k, 32) * block_steps(fmt_a, fmt_b)
        label = f"GEMM acc=load {NAMES[fmt_a]} x {NAMES[fmt_b]} M={m} N={n} K={k} panel {panel}"
        self.add(label, desc, out_addr, m, n, out_pitch, self.gemm_tiles(desc, steps, ("GEMM", fmt_a, fmt_b, False, 1)))

    def split_gemm(self, fmt_a, fmt_b, m, n, first, second, panel=1):
        """A GEMM over first groups or blocks with acc=zero, continued over second ones with acc=load a few descriptors later."""
        per = 4 if fmt_a == BF16 else 32
        k = per * (first + second)
        base, image, fields, out_addr, out_pitch = self.chunk(fmt_a, fmt_b, m, n, k)
        self.load(base, image)
        unit = lambda fmt: model_gemm.block_bytes(fmt)
        label = f"{NAMES[fmt_a]} x {NAMES[fmt_b]} M={m} N={n} K={per * first}+{per * second} panel {panel}"

        def part(acc, count, offset):
            moved = dict(fields, a_addr=fields["a_addr"] + offset * unit(fmt_a), b_addr=fields["b_addr"] + offset * unit(fmt_b))
            if fmt_a != BF16:
                moved.update(a_scale_addr=fields["a_scale_addr"] + offset, b_scale_addr=fields["b_scale_addr"] + offset)
            desc = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, acc=acc, m=m, n=n, k=per * count, panel=panel, out_addr=out_addr, out_pitch=out_pitch,
                            **moved, **enc.signal_fields(SEM_DONE))
            expect(desc.a_addr % 32 == 0 and desc.b_addr % 32 == 0, f"split {label} leaves an operand off a word")
            steps = count * block_steps(fmt_a, fmt_b)
            name = "second part acc=load" if acc else "first part acc=zero"
            tiles = self.gemm_tiles(desc, steps, ("GEMM", fmt_a, fmt_b, False, acc))
            self.add(f"GEMM {name} {label}", desc, out_addr, m, n, out_pitch, tiles)

        part(enc.ACC_ZERO, first, 0)
        self.later.append((len(self.work) + SPLIT_DELAY, lambda: part(enc.ACC_LOAD, second, first)))

    # Convolution

    def conv(self, fmt_a, fmt_b, c_in, c_out, size, kernel, is_sparse=False):
        """A CONV of stride 1 without padding on the shared pools, so that every tap holds data."""
        height, width = size
        kernel_h, kernel_w = kernel
        taps = kernel_h * kernel_w
        blocks = ceil_div(c_in, 32)
        pixel_read = words(blocks * channel_block_bytes(fmt_a))
        pixel_pitch = pixel_read + 32 * int(self.rng.integers(0, 2))
        pool = self.bf16 if fmt_a == BF16 else self.data
        ifm_addr = self.place(pool, height * width, pixel_pitch, pixel_read)
        fields = {}
        if fmt_a != BF16:
            fields["ifm_scale_addr"], fields["ifm_scale_pitch"] = self.scale_rows(height * width, blocks)
        if is_sparse:
            w_pitch = sparse.row_read_bytes(fmt_b, taps * blocks)
            w_addr = self.place(self.data, c_out, w_pitch, w_pitch)
            idx_pitch = 32 * ceil_div(sparse.index_row_bytes(taps * blocks), 32)
            fields.update(enc.index_fields(self.place(self.index, c_out, idx_pitch, sparse.index_row_bytes(taps * blocks)), idx_pitch))
        else:
            tap_read = words(blocks * channel_block_bytes(fmt_b))
            w_pitch = taps * tap_read + 32 * int(self.rng.integers(0, 2))
            w_addr = self.place(pool, c_out, w_pitch, taps * tap_read)
        if fmt_b != BF16:
            fields["w_scale_addr"], fields["w_scale_pitch"] = self.scale_rows(c_out, taps * blocks)
        out_h, out_w = height - kernel_h + 1, width - kernel_w + 1
        pixels = out_h * out_w
        out_addr, out_pitch = self.out(pixels, c_out)
        desc = enc.Conv(fmt_a=fmt_a, fmt_b=fmt_b, sparse=int(is_sparse), kernel_h_m1=kernel_h - 1, kernel_w_m1=kernel_w - 1, c_in=c_in,
                        c_out=c_out, in_h=height, in_w=width, out_h=out_h, out_w=out_w, ifm_addr=ifm_addr, pixel_pitch=pixel_pitch,
                        w_addr=w_addr, w_pitch=w_pitch, out_addr=out_addr, out_pitch=out_pitch, **fields, **enc.signal_fields(SEM_DONE))
        per_block = 8 if fmt_a == BF16 else block_steps(fmt_a, fmt_b, is_sparse)
        label = (f"CONV{' sparse' if is_sparse else ''} {NAMES[fmt_a]} x {NAMES[fmt_b]} C={c_in} c_out={c_out} {kernel_h}x{kernel_w} "
                 f"{height}x{width}")
        tiles = self.conv_tiles(pixels, c_out, taps * blocks * per_block, ("CONV", fmt_a, fmt_b, is_sparse, 0))
        self.add(label, desc, out_addr, pixels, c_out, out_pitch, tiles)

    def dwconv(self, fmt_a, fmt_b, channels, size, kernel):
        """A DWCONV of stride 1 without padding on the shared pools."""
        height, width = size
        kernel_h, kernel_w = kernel
        taps = kernel_h * kernel_w
        blocks = ceil_div(channels, 32)
        pool = self.bf16 if fmt_a == BF16 else self.data
        pixel_read = words(blocks * channel_block_bytes(fmt_a))
        tap_read = words(blocks * channel_block_bytes(fmt_b))
        pixel_pitch = pixel_read + 32 * int(self.rng.integers(0, 2))
        w_pitch = tap_read + 32 * int(self.rng.integers(0, 2))
        fields = dict(ifm_addr=self.place(pool, height * width, pixel_pitch, pixel_read), w_addr=self.place(pool, taps, w_pitch, tap_read))
        if fmt_a != BF16:
            fields["ifm_scale_addr"], fields["ifm_scale_pitch"] = self.scale_rows(height * width, blocks)
            fields["w_scale_addr"], fields["w_scale_pitch"] = self.scale_rows(taps, blocks)
        out_h, out_w = height - kernel_h + 1, width - kernel_w + 1
        pixels = out_h * out_w
        out_addr, out_pitch = self.out(pixels, channels)
        desc = enc.DwConv(fmt_a=fmt_a, fmt_b=fmt_b, kernel_h_m1=kernel_h - 1, kernel_w_m1=kernel_w - 1, c_in=channels, c_out=channels,
                          in_h=height, in_w=width, out_h=out_h, out_w=out_w, pixel_pitch=pixel_pitch, w_pitch=w_pitch, out_addr=out_addr,
                          out_pitch=out_pitch, **fields, **enc.signal_fields(SEM_DONE))
        label = f"DWCONV {NAMES[fmt_a]} x {NAMES[fmt_b]} C={channels} {kernel_h}x{kernel_w} {height}x{width}"
        tiles = self.conv_tiles(pixels, channels, taps, ("DWCONV", fmt_a, fmt_b, False, 0))
        self.add(label, desc, out_addr, pixels, channels, out_pitch, tiles)

    # Job

    def body(self):
        self.flush()
        lo = self.read_limit
        size = self.writes.next - lo
        self.store_addr = self.dest + int(self.rng.integers(0, 64))
        array = [work.desc for work in self.work]
        expect(len(array) < 256 and len(self.loads) < 256, "a WAIT count holds at most 255")
        return (self.loads + [wait(enc.QUEUE_ARRAY, SEM_LOADS, len(self.loads))] + array
                + [wait(enc.QUEUE_DMA, SEM_DONE, len(array)), dma_store(lo, self.store_addr, size)])

    def result_bits(self, read, work):
        """FP32 bits of a descriptor's results, read through the job's store."""
        base = self.store_addr + work.out_addr - self.read_limit
        data = read(base, (work.rows - 1) * work.out_pitch + 4 * work.cols)
        return np.stack([np.frombuffer(data[row * work.out_pitch : row * work.out_pitch + 4 * work.cols], dtype="<u4")
                         for row in range(work.rows)])

    def tiles(self):
        return [tile for work in self.work for tile in work.tiles]


# Sequences


def split_unit(fmt):
    """Blocks before a K split that keep the second part's operand rows on a word."""
    return {6: 4, 4: 2}.get(fm.element_bits(fmt), 1)


class Composer:
    """Lays out the array work of one job: the format pairs in turn, with descriptors of other kinds between them.

    A long MXINT8 or BF16 GEMM, whose lanes need few words per K-step, goes
    before each pair and each other kind, so that their first tiles follow
    it without a gap. A GEMM of a pair has long tiles on most turns and one
    to three blocks on the others.
    """

    def __init__(self, job, rng):
        self.job, self.rng = job, rng
        self.sizes = job.sizes
        self.turn = 0
        self.leads = 0
        self.training = bool(job.env.training)
        self.extras = [self.twins, self.dwconv, self.reload, self.conv, self.split, self.mxint8_twins, self.sparse_conv]
        if self.training:
            self.extras[2:2] = [self.bf16]
            self.extras[6:6] = [self.bf16_dwconv]
        self.dw_pairs = list(MX_PAIRS) + [(MXINT8, MXINT8)] + ([(BF16, BF16)] if self.training else [])

    def pick(self, choices):
        return choices[int(self.rng.integers(0, len(choices)))]

    def shape(self):
        return int(self.pick(self.sizes.m_choices)), int(self.pick(self.sizes.n_choices))

    def panel(self):
        return int(self.rng.integers(1, 3))

    def other_pair(self):
        """The next pair of a stride through the 25, skipping the pair of the descriptor before."""
        last = self.job.work[-1].tiles[-1] if self.job.work else None
        while True:
            self.turn += 1
            pair = MX_PAIRS[(7 * self.turn) % len(MX_PAIRS)]
            if last is None or pair != (last.fmt_a, last.fmt_b):
                return pair

    def run(self, pairs, offset=0):
        for index, (fmt_a, fmt_b) in enumerate(pairs, offset):
            extra = self.extras[index % len(self.extras)]
            self.lead()
            m, n = self.shape()
            per = block_steps(fmt_a, fmt_b)
            if index % 3 == 1:
                blocks = int(self.rng.integers(1, 3))
            else:
                blocks = ceil_div(self.sizes.long_steps, per) + int(self.rng.integers(0, 2))
            k = 32 * blocks - int(self.rng.integers(0, 2)) * int(self.rng.integers(1, 20))
            self.job.gemm(fmt_a, fmt_b, m, n, k, panel=self.panel())

            # Let another kind follow the pair straight away on every fourth turn
            if index % 4 != 3:
                self.lead(bf16=extra != self.bf16)
            extra()
        self.job.flush()

        # Check that every descriptor changes a step field against the one before
        firsts = [work.tiles[0] for work in self.job.work]
        modes = [(tile.kind == "DWCONV", tile.fmt_a, tile.fmt_b, tile.is_sparse, tile.acc) for tile in firsts]
        same = [self.job.work[number].label for number in range(1, len(modes)) if modes[number] == modes[number - 1]]
        expect(not same, f"{len(same)} descriptors keep the step fields of the one before, first {same[:1]}")

    def lead(self, bf16=True):
        """A long GEMM: MXINT8, or on every other turn of the training build BF16, and MXINT8 with acc=load behind a plain MXINT8 GEMM."""
        m, n = self.pick(self.sizes.lead_shapes)
        last = self.job.work[-1].tiles[0] if self.job.work else None
        plain = lambda fmt: last is not None and (last.kind, last.fmt_a, last.is_sparse, last.acc) == ("GEMM", fmt, False, 0)
        mxint8_k = 32 * ceil_div(self.sizes.long_steps, block_steps(MXINT8, MXINT8)) - int(self.rng.integers(0, 9))
        if self.training and bf16 and self.leads % 2 and not plain(BF16):
            self.job.gemm(BF16, BF16, m, n, 4 * self.sizes.long_steps - int(self.rng.integers(0, 4)), panel=self.panel())
        elif plain(MXINT8):
            self.job.reload_gemm(MXINT8, MXINT8, m, n, mxint8_k, panel=self.panel())
        else:
            self.job.gemm(MXINT8, MXINT8, m, n, mxint8_k, panel=self.panel())
        self.leads += 1

    def twins(self):
        m, n = self.shape()
        fmt_a, fmt_b = self.other_pair()
        self.job.sparse_twins(fmt_a, fmt_b, m, n, int(self.rng.integers(1, 4)), panel=self.panel(),
                              sparse_first=bool(self.turn % 2))

    def mxint8_twins(self):
        m, n = self.shape()
        self.job.sparse_twins(MXINT8, MXINT8, m, n, 1, sparse_first=True)

    def reload(self):
        m, n = self.shape()
        fmt_a, fmt_b = self.other_pair()
        per = block_steps(fmt_a, fmt_b)
        self.job.reload_gemm(fmt_a, fmt_b, m, n, 32 * int(self.rng.integers(1, 1 + ceil_div(3, per))) - int(self.rng.integers(0, 5)),
                             panel=self.panel())

    def split(self):
        m, n = self.shape()
        fmt_a, fmt_b = self.other_pair()
        first = max(split_unit(fmt_a), split_unit(fmt_b))
        self.job.split_gemm(fmt_a, fmt_b, m, n, first, int(self.rng.integers(1, 3)), panel=self.panel())

    def bf16(self):
        m, n = self.shape()
        if self.turn % 2:
            self.job.split_gemm(BF16, BF16, m, n, 4, int(self.rng.integers(1, 4)))
        else:
            self.job.gemm(BF16, BF16, m, n, int(self.rng.integers(1, 13)), panel=self.panel())
        self.turn += 1

    def conv_size(self, kernel):
        """Input size whose output has one of the pixel counts of this array size."""
        pixels = int(self.pick(self.sizes.pixels))
        out_w = int(self.pick([w for w in range(2, 8) if pixels % w == 0] or [pixels]))
        return (pixels // out_w + kernel[0] - 1, out_w + kernel[1] - 1)

    def conv(self, fmt_a=None, fmt_b=None, is_sparse=False):
        if fmt_a is None:
            fmt_a, fmt_b = self.other_pair()
        kernel = self.pick(((1, 1), (1, 2), (2, 1), (1, 3)))
        c_in = int(self.pick((8, 20, 32, 40) if fmt_a == fmt_b == E2M1 else (8, 20, 32)))
        c_out = int(self.pick(self.sizes.n_choices))
        self.job.conv(fmt_a, fmt_b, c_in, c_out, self.conv_size(kernel), kernel, is_sparse=is_sparse)

    def sparse_conv(self):
        fmt_a, fmt_b = self.other_pair()
        self.conv(fmt_a, fmt_b, is_sparse=True)

    def dwconv(self, pair=None):
        if pair is None:
            pair = self.dw_pairs[self.turn % len(self.dw_pairs)]
            self.turn += 1
        kernel = self.pick(((1, 1), (1, 2), (1, 3), (2, 1), (3, 1)))
        self.job.dwconv(*pair, int(self.pick(self.sizes.channels)), self.conv_size(kernel), kernel)

    def bf16_dwconv(self):
        self.dwconv((BF16, BF16))


# K-steps of array row 0


class StepMonitor:
    """Runs of consecutive cycles in which array row 0 takes a K-step."""

    def __init__(self, env):
        self.env = env
        self.signal = env.dut.u_array.array_regs_step
        self.runs = []
        self.origin = None
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        await RisingEdge(self.env.clock)
        self.origin = get_sim_time("ps")
        start = None
        while True:
            await ValueChange(self.signal)
            await ReadOnly()
            value = self.signal.value
            now = int(get_sim_time("ps") - self.origin) // CLOCK_PS
            high = value.is_resolvable and int(value) == 1
            if high and start is None:
                start = now
            elif not high and start is not None:
                self.runs.append((start, now))
                start = None

    def cycles(self, first_run):
        runs = self.runs[first_run:]
        return np.concatenate([np.arange(lo, hi) for lo, hi in runs]) if runs else np.zeros(0, dtype=np.int64)


def mode_name(tile):
    return f"{tile.kind}{' sparse' if tile.is_sparse else ''}{' acc=load' if tile.acc else ''} {NAMES[tile.fmt_a]} x {NAMES[tile.fmt_b]}"


class Switches:
    """Gaps between the last K-step of a tile and the first of the next, by what changed between them."""

    FIELDS = ("formats", "sparse", "depthwise", "acc", "rows", "columns", "descriptor", "markers only")

    def __init__(self):
        self.counts = {name: [0, 0] for name in self.FIELDS}
        self.pairs = set()
        self.lines = ["cycle,gap,steps_before,steps_after,mode_before,mode_after,rows,cols,changes"]

    def add(self, tiles, cycles):
        steps = np.array([tile.steps for tile in tiles])
        expect(len(cycles) == steps.sum(), f"array row 0 took {len(cycles)} K-steps, the descriptors have {steps.sum()}")
        ends = np.cumsum(steps)
        for number in range(1, len(tiles)):
            gap = int(cycles[ends[number - 1]] - cycles[ends[number - 1] - 1] - 1)
            before, after = tiles[number - 1], tiles[number]
            for name in after.changes(before):
                self.counts[name][0] += 1
                self.counts[name][1] += gap == 0
            self.lines.append(f"{cycles[ends[number - 1]]},{gap},{before.steps},{after.steps},{mode_name(before)},{mode_name(after)},"
                              f"{after.rows},{after.cols},{' '.join(after.changes(before))}")
            if gap == 0:
                self.pairs.add((mode_name(before), mode_name(after)))

    def report(self, log):
        for name in self.FIELDS:
            total, tight = self.counts[name]
            log.info("  %-13s %4d switches, %4d with no cycle between the tiles", name, total, tight)
        log.info("  %d ordered pairs of modes met with no cycle between them", len(self.pairs))

    def write(self, log):
        """Write every switch to switches.csv beside the results file."""
        results = os.environ.get("COCOTB_RESULTS_FILE")
        if results:
            path = pathlib.Path(results).parent / "switches.csv"
            path.write_text("\n".join(self.lines) + "\n")
            log.info("wrote %d switches to %s", len(self.lines) - 1, path)

    def missing(self, fields):
        return [name for name in fields if self.counts[name][1] == 0]


# Test


def check_results(job, model_read, seen_read):
    """Every model result is finite and few are zero, and each sparse GEMM equals its dense twin in the block.

    The few products of a short DWCONV or sparse CONV can cancel exactly, so a zero result is allowed now and then.
    """
    for work in job.work:
        bits = job.result_bits(model_read, work)
        expect(((bits & 0x7F800000) != 0x7F800000).all(), f"{work.label}: the model gives an infinity or a NaN, which would hide a slip")
        zeros = int((bits & 0x7FFFFFFF == 0).sum())
        expect(zeros <= max(1, bits.size // 8), f"{work.label}: {zeros} of {bits.size} model results are zero")
    for dense, compressed in job.twins:
        same = job.result_bits(seen_read, job.work[dense]) == job.result_bits(seen_read, job.work[compressed])
        expect(same.all(), f"{job.work[compressed].label}: {int((~same).sum())} results differ from the dense GEMM on the decompressed B")


async def run_switch(dut, plan):
    env = Env(dut, config=TIMINGS[plan["timings"][0][0]])
    await env.start()
    started = time.monotonic()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 512)
    monitor = StepMonitor(env)
    switches = Switches()
    await env.write("ARRAY_STEPS_LO", 0)
    steps_total = 0
    every_tile = []
    job_id = 1
    started_ring = False
    shuffled = [MX_PAIRS[index] for index in rng.permutation(len(MX_PAIRS))]
    for timing, order, parts, pair_slice in plan["timings"]:
        env.configure(TIMINGS[timing])
        pairs = (shuffled if order == "shuffled" else list(MX_PAIRS))[slice(*pair_slice)]
        jobs = []
        for part in range(parts):
            job = SwitchJob(env, model, rng, job_id, plan["read_bytes"], plan["pools"])
            first, last = part * len(pairs) // parts, (part + 1) * len(pairs) // parts
            Composer(job, rng).run(pairs[first:last], first)
            ring.add_job(job_id, job.body(), record_addr(job_id), irq=1)
            kinds = {}
            for work in job.work:
                kind = work.label.split(" ")[0] + (" sparse" if work.desc.sparse else "") + (" acc=load" if work.desc.acc else "")
                kinds[kind] = kinds.get(kind, 0) + 1
            dut._log.info("job %d (%s memory, pairs %d to %d): %d array descriptors in %d tiles, %s; %d of %d scratchpad bytes", job_id,
                          timing, pair_slice[0] + first, pair_slice[0] + last - 1, len(job.work), len(job.tiles()),
                          ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())), job.writes.next, env.spm_bytes)
            jobs.append(job)
            job_id += 1

        # Run the jobs, then compare the image, records and registers with the model
        first_run = len(monitor.runs)
        if not started_ring:
            results = await env.run(ring, model, use_irq=True, max_cycles=plan["max_cycles"])
            started_ring = True
        else:
            results = await env.run_more(ring, model, use_irq=True, max_cycles=plan["max_cycles"])
        expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
        for job in jobs:
            check_results(job, model.mem.read, env.mem.read)

        # Count the K-steps of row 0 against the tiles, and the gaps where step fields change
        tiles = [tile for job in jobs for tile in job.tiles()]
        every_tile += tiles
        steps_total += sum(tile.steps for tile in tiles)
        counted = await env.read64("ARRAY_STEPS_LO")
        expect(counted == steps_total, f"ARRAY_STEPS {counted}, the tiles so far have {steps_total} K-steps")
        switches.add(tiles, monitor.cycles(first_run))
        dut._log.info("%s memory: %d jobs match the model, %d tiles, ARRAY_STEPS %d", timing, len(jobs), len(tiles), counted)

    # Check that full and partial tiles both came, so that every row and column of the array took part
    rows = {tile.rows for tile in every_tile}
    cols = {tile.cols for tile in every_tile}
    expect(max(rows) == env.rows and min(rows) < env.rows and max(cols) == env.cols and min(cols) < env.cols,
           f"tiles used {sorted(rows)} rows and {sorted(cols)} columns of the {env.rows}x{env.cols} array")
    dut._log.info("tiles used %s of %d rows and %s of %d columns", sorted(rows), env.rows, sorted(cols), env.cols)
    dut._log.info("switches of the step fields between consecutive tiles:")
    switches.report(dut._log)
    switches.write(dut._log)
    missing = switches.missing(plan["tight"])
    expect(not missing, f"no switch of {', '.join(missing)} came without a cycle between the tiles, so a late copy would not show")
    dut._log.info("done in %.0f s", time.monotonic() - started)


REDUCED_POOLS = dict(data=4096, scales=256, index=256, bf16=2048)
TIGHT = ("formats", "sparse", "depthwise", "acc", "rows", "columns", "markers only")


@cocotb.test()
async def step_switch(dut):
    """Every MX pair in turn between MXINT8, BF16, sparse, CONV, DWCONV and acc=load descriptors, under two memory timings."""
    await run_switch(dut, dict(timings=(("quick", "forward", 2, (0, 25)), ("slow", "shuffled", 2, (0, 25))), read_bytes=10 * 1024,
                               pools=REDUCED_POOLS, max_cycles=200_000, tight=TIGHT))


@cocotb.test()
async def step_switch_shipped(dut):
    """The same switches at the shipped size, over all 16 rows and 8 columns."""
    await run_switch(dut, dict(timings=(("quick", "shuffled", 1, (0, 8)), ("slow", "shuffled", 1, (8, 16))), read_bytes=64 * 1024,
                               pools=dict(data=16 * 1024, scales=2048, index=512, bf16=12 * 1024), max_cycles=200_000, tight=TIGHT))

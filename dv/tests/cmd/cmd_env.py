"""Command processor testbench: memory, engine models and checkers"""

import os
import random
import sys

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", ".."))
from model import encode as enc  # noqa: E402
from model import conv as model_conv  # noqa: E402
from model import gemm as model_gemm  # noqa: E402
from model import quant as model_quant  # noqa: E402
from model import softmax as model_softmax  # noqa: E402
from model import vec as model_vec  # noqa: E402
from model.errors import DescriptorError  # noqa: E402
from model.npu import Context, Npu  # noqa: E402

QUEUE_NAMES = ("dma", "array", "vq")
DESC_BYTES = 64
RESP_OKAY = 0
RESP_SLVERR = 2
RESP_DECERR = 3

# Register offsets, from the register table of the specification
REG = {
    "ID": 0x000,
    "BUILD": 0x004,
    "CONTROL": 0x008,
    "STATUS": 0x00C,
    "RING_BASE_LO": 0x010,
    "RING_BASE_HI": 0x014,
    "RING_LOG2": 0x018,
    "HEAD": 0x020,
    "TAIL": 0x024,
    "IRQ_STATUS": 0x030,
    "IRQ_ENABLE": 0x034,
    "WATCHDOG": 0x038,
    "ERR_CODE": 0x040,
    "ERR_JOB": 0x044,
    "ERR_ADDR_LO": 0x048,
    "ERR_ADDR_HI": 0x04C,
    "JOBS_DONE": 0x050,
    "JOBS_ABORTED": 0x054,
    "DESC_RETIRED": 0x058,
    "JOB_CYCLES_LO": 0x060,
    "JOB_CYCLES_HI": 0x064,
    "ARRAY_STEPS_LO": 0x068,
    "ARRAY_STEPS_HI": 0x06C,
}

IRQ_JOB_DONE = 1
IRQ_JOB_ERROR = 2
IRQ_RING_HALT = 4
IRQ_RECORD_ERROR = 8

# Error codes of the specification
ERR = {
    "OPCODE": 0x01,
    "RESERVED": 0x02,
    "FORMAT": 0x03,
    "FIELD": 0x04,
    "ALIGN": 0x05,
    "TRAINING": 0x06,
    "PLACEMENT": 0x07,
    "DMA_RD_SLVERR": 0x10,
    "DMA_WR_DECERR": 0x13,
    "FETCH_SLVERR": 0x20,
    "FETCH_DECERR": 0x21,
    "RECORD_SLVERR": 0x22,
    "RECORD_DECERR": 0x23,
    "SEM_OVERFLOW": 0x30,
    "WATCHDOG": 0x31,
    "FP_TRAP": 0x32,
    "JOB_LENGTH": 0x40,
    "JOB_NO_SIGNAL": 0x41,
}


def bits(signal):
    """Signal value as an int with unknown bits read as 0."""
    text = str(signal.value).lower().replace("x", "0").replace("z", "0")
    return int(text, 2)


def desc_int(desc):
    return int.from_bytes(desc.pack(), "little")


def queue_of(desc):
    """Queue index of an engine descriptor or WAIT, None for JOB and SIGNAL."""
    op = desc.opcode
    if op == enc.OP_WAIT:
        return desc.target_queue
    if op in (enc.OP_DMA_LD, enc.OP_DMA_ST):
        return 0
    if op in (enc.OP_GEMM, enc.OP_CONV, enc.OP_DWCONV):
        return 1
    if op in (enc.OP_VEC, enc.OP_QUANT, enc.OP_SOFTMAX):
        return 2
    return None


def ceil_div(a, b):
    return -(-a // b)


SPM_BYTES = 1 << 20


def gemm_row_read(fmt, k):
    """Bytes the array reads from one stored operand row, in whole 32-byte words."""
    block_bytes = {0: 32, 1: 32, 2: 32, 3: 24, 4: 24, 5: 16}
    if fmt == 6:
        return 32 * ceil_div(8 * ceil_div(k, 4), 32)
    return 32 * ceil_div(ceil_div(k, 32) * block_bytes[fmt], 32)


# Bytes of one compressed block of 16 stored values, for sparse B rows and weight rows
SPARSE_BLOCK_BYTES = {0: 16, 1: 16, 2: 16, 3: 12, 4: 12, 5: 8}
INDEX_LOW_BITS = 12


def index_fields(idx_addr, idx_pitch):
    """Descriptor fields that hold a 20-bit index address and pitch in their two parts."""
    low = (1 << INDEX_LOW_BITS) - 1
    return dict(idx_addr_lo=idx_addr & low, idx_addr_hi=idx_addr >> INDEX_LOW_BITS,
                idx_pitch_lo=idx_pitch & low, idx_pitch_hi=idx_pitch >> INDEX_LOW_BITS)


def index_addr(desc):
    return desc.idx_addr_lo | desc.idx_addr_hi << INDEX_LOW_BITS


def index_pitch(desc):
    return desc.idx_pitch_lo | desc.idx_pitch_hi << INDEX_LOW_BITS


def compressed(desc):
    """B is read compressed: sparse is set and B has an MX format. A sparse BF16 descriptor is
    illegal, and its ranges are taken as dense ones."""
    return desc.sparse and desc.fmt_b in SPARSE_BLOCK_BYTES


def sparse_row_read(fmt, blocks):
    """Bytes the array reads from one compressed row of the given blocks, in whole 32-byte words."""
    return 32 * ceil_div(blocks * SPARSE_BLOCK_BYTES[fmt], 32)


def conv_tap_bytes(fmt, blocks):
    """Bytes the array reads from one input pixel or weight tap, in whole 32-byte words."""
    block_bytes = {0: 32, 1: 32, 2: 32, 3: 24, 4: 24, 5: 16, 6: 64}
    return 32 * ceil_div(blocks * block_bytes[fmt], 32)


def conv_ranges(desc):
    """Scratchpad (lo, hi) of every CONV or DWCONV range, from its base address to the last byte
    of its highest row read; None for a range that is not read."""
    depthwise = desc.opcode == enc.OP_DWCONV
    blocks = ceil_div(desc.c_in, 32)
    taps = (desc.kernel_h_m1 + 1) * (desc.kernel_w_m1 + 1)
    pixel_bytes = conv_tap_bytes(desc.fmt_a, blocks)
    tap_bytes = conv_tap_bytes(desc.fmt_b, blocks)
    ranges = dict.fromkeys(("ifm", "ifm_scale", "w", "w_scale", "idx", "out"))
    source = model_conv.source_pixels(desc)
    if (source >= 0).any():
        top = int(source.max())
        ranges["ifm"] = (desc.ifm_addr, desc.ifm_addr + top * desc.pixel_pitch + pixel_bytes - 1)
        if desc.fmt_a != 6:
            ranges["ifm_scale"] = (desc.ifm_scale_addr, desc.ifm_scale_addr + top * desc.ifm_scale_pitch + blocks - 1)
    if depthwise:
        w_last = (taps - 1) * desc.w_pitch + tap_bytes - 1
        s_last = (taps - 1) * desc.w_scale_pitch + blocks - 1
    elif compressed(desc):
        w_last = (desc.c_out - 1) * desc.w_pitch + sparse_row_read(desc.fmt_b, taps * blocks) - 1
        s_last = (desc.c_out - 1) * desc.w_scale_pitch + taps * blocks - 1
        idx_last = (desc.c_out - 1) * index_pitch(desc) + 4 * taps * blocks - 1
        ranges["idx"] = (index_addr(desc), index_addr(desc) + idx_last)
    else:
        w_last = (desc.c_out - 1) * desc.w_pitch + taps * tap_bytes - 1
        s_last = (desc.c_out - 1) * desc.w_scale_pitch + taps * blocks - 1
    ranges["w"] = (desc.w_addr, desc.w_addr + w_last)
    if desc.fmt_b != 6:
        ranges["w_scale"] = (desc.w_scale_addr, desc.w_scale_addr + s_last)
    channels = desc.c_in if depthwise else desc.c_out
    ranges["out"] = (desc.out_addr, desc.out_addr + (desc.out_h * desc.out_w - 1) * desc.out_pitch + 4 * channels - 1)
    return ranges


MX_BLOCK_BYTES = {0: 32, 1: 32, 2: 32, 3: 24, 4: 24, 5: 16}
FMT_FP32 = 7


def stats_vector_bytes(rows):
    """One softmax statistics vector: 4 * rows bytes rounded up to 32."""
    return 32 * ceil_div(4 * rows, 32)


def softmax_ranges(desc):
    """Scratchpad (lo, hi) of the ranges of a SOFTMAX, each from its first byte to its last: the
    scores, the elements, the MX scales (None for FP32 results) and the statistics."""
    nb = ceil_div(desc.cols, 32)
    mx = desc.fmt != FMT_FP32
    element_bytes = nb * MX_BLOCK_BYTES[desc.fmt] if mx else 4 * desc.cols
    last = desc.rows - 1
    return {
        "source": (desc.src_addr, desc.src_addr + last * desc.src_pitch + 4 * desc.cols - 1),
        "elements": (desc.dst_addr, desc.dst_addr + last * desc.dst_pitch + element_bytes - 1),
        "scales": (desc.scale_addr, desc.scale_addr + last * desc.scale_pitch + nb - 1) if mx else None,
        "stats": (desc.stats_addr, desc.stats_addr + 4 * stats_vector_bytes(desc.rows) - 1),
    }


def rowscale_range(desc):
    """The 4 * rows bytes of the alpha (2) or recip (3) vector that a VEC scales its rows by."""
    if desc.rowscale not in (1, 2):
        return None
    start = desc.stats_addr + (desc.rowscale + 1) * stats_vector_bytes(desc.rows)
    return start, start + 4 * desc.rows - 1


def footprint(desc):
    """Read and write ranges (space, lo, hi) of a descriptor, from the specification."""
    reads = []
    writes = []
    op = desc.opcode
    if op in (enc.OP_DMA_LD, enc.OP_DMA_ST):
        mem_hi = desc.mem_addr + (desc.planes - 1) * desc.mem_plane_stride + \
            (desc.rows - 1) * desc.mem_row_stride + desc.bytes - 1
        spm_hi = desc.spm_addr + (desc.planes - 1) * desc.spm_plane_stride + \
            (desc.rows - 1) * desc.spm_row_stride + desc.bytes - 1
        mem = ("mem", desc.mem_addr, mem_hi)
        spm = ("spm", desc.spm_addr, spm_hi)
        if op == enc.OP_DMA_LD:
            reads.append(mem)
            writes.append(spm)
        else:
            reads.append(spm)
            writes.append(mem)
    elif op == enc.OP_GEMM:
        blocks = ceil_div(desc.k, 32)
        if desc.trans_a:
            reads.append(("spm", desc.a_addr, desc.a_addr + (desc.k - 1) * desc.a_pitch +
                          32 * ceil_div(2 * desc.m, 32) - 1))
        else:
            reads.append(("spm", desc.a_addr,
                          desc.a_addr + (desc.m - 1) * desc.a_pitch + gemm_row_read(desc.fmt_a, desc.k) - 1))
        if compressed(desc):
            reads.append(("spm", desc.b_addr,
                          desc.b_addr + (desc.n - 1) * desc.b_pitch + sparse_row_read(desc.fmt_b, blocks) - 1))
            reads.append(("spm", index_addr(desc),
                          index_addr(desc) + (desc.n - 1) * index_pitch(desc) + 4 * blocks - 1))
        elif desc.trans_b:
            reads.append(("spm", desc.b_addr, desc.b_addr + (desc.k - 1) * desc.b_pitch +
                          32 * ceil_div(2 * desc.n, 32) - 1))
        else:
            reads.append(("spm", desc.b_addr,
                          desc.b_addr + (desc.n - 1) * desc.b_pitch + gemm_row_read(desc.fmt_b, desc.k) - 1))
        if desc.fmt_a != 6:
            reads.append(("spm", desc.a_scale_addr,
                          desc.a_scale_addr + (desc.m - 1) * desc.a_scale_pitch + blocks - 1))
            reads.append(("spm", desc.b_scale_addr,
                          desc.b_scale_addr + (desc.n - 1) * desc.b_scale_pitch + blocks - 1))
        c_last = (desc.m - 1) * desc.out_pitch + 4 * desc.n - 1
        if desc.acc:
            reads.append(("spm", desc.out_addr, desc.out_addr + c_last))
        if desc.out_kind:
            writes.append(("mem", desc.out_mem_addr, desc.out_mem_addr + c_last))
        else:
            writes.append(("spm", desc.out_addr, desc.out_addr + c_last))
    elif op in (enc.OP_CONV, enc.OP_DWCONV):
        ranges = conv_ranges(desc)
        for name in ("ifm", "ifm_scale", "w", "w_scale", "idx"):
            if ranges[name] is not None:
                reads.append(("spm",) + ranges[name])
        if desc.acc:
            reads.append(("spm",) + ranges["out"])
        if desc.out_kind:
            lo, hi = ranges["out"]
            writes.append(("mem", desc.out_mem_addr, desc.out_mem_addr + hi - lo))
        else:
            writes.append(("spm",) + ranges["out"])
    elif op == enc.OP_VEC:
        row = 4 * desc.cols
        reads.append(("spm", desc.src_addr, desc.src_addr + (desc.rows - 1) * desc.src_pitch + row - 1))
        if desc.ops & enc.VEC_RESIDUAL:
            reads.append(("spm", desc.res_addr, desc.res_addr + (desc.rows - 1) * desc.res_pitch + row - 1))
        if desc.ops & enc.VEC_SCALE:
            reads.append(("spm", desc.scale_addr, desc.scale_addr + row - 1))
        if desc.ops & enc.VEC_BIAS:
            reads.append(("spm", desc.bias_addr, desc.bias_addr + row - 1))
        if rowscale_range(desc):
            reads.append(("spm",) + rowscale_range(desc))
        writes.append(("spm", desc.dst_addr, desc.dst_addr + (desc.rows - 1) * desc.dst_pitch + row - 1))
    elif op == enc.OP_SOFTMAX:
        ranges = softmax_ranges(desc)
        reads += [("spm",) + ranges["source"], ("spm",) + ranges["stats"]]
        writes += [("spm",) + ranges[name] for name in ("elements", "scales", "stats") if ranges[name]]
    return reads, writes


def bounding(ranges, space):
    """Bounding (lo, hi) of the ranges in one space, None when there are none."""
    picked = [(lo, hi) for s, lo, hi in ranges if s == space]
    if not picked:
        return None
    return min(lo for lo, _ in picked), max(hi for _, hi in picked)


# Bit fields of a decoded entry, least significant first: footprint, then the fields above it
ENTRY_FIELDS = (("mem_wr_hi", 64), ("mem_wr_lo", 64), ("mem_wr_en", 1), ("mem_rd_hi", 64),
                ("mem_rd_lo", 64), ("mem_rd_en", 1), ("spm_wr_hi", 20), ("spm_wr_lo", 20),
                ("spm_wr_en", 1), ("spm_rd_hi", 20), ("spm_rd_lo", 20), ("spm_rd_en", 1),
                ("code", 8), ("target", 2), ("desc_class", 3), ("resp", 2), ("ring_index", 15),
                ("desc", 512))


def decoded_entry(value):
    """Fields of one decoded descriptor as the sequencer takes it."""
    fields = {}
    for name, width in ENTRY_FIELDS:
        fields[name] = value & ((1 << width) - 1)
        value >>= width
    return fields


def entry_footprint(entry):
    """Footprint of a decoded entry as {side: (lo, hi) or None}."""
    out = {}
    for side in ("spm_rd", "spm_wr", "mem_rd", "mem_wr"):
        out[side] = (entry[side + "_lo"], entry[side + "_hi"]) if entry[side + "_en"] else None
    return out


def spec_footprint(desc):
    """Footprint of the specification in the form of entry_footprint."""
    reads, writes = footprint(desc)
    return {"spm_rd": bounding(reads, "spm"), "spm_wr": bounding(writes, "spm"),
            "mem_rd": bounding(reads, "mem"), "mem_wr": bounding(writes, "mem")}


def overlaps(a, b):
    return a[0] == b[0] and a[1] <= b[2] and b[1] <= a[2]


def conflicts(later, earlier):
    later_rd, later_wr = footprint(later)
    earlier_rd, earlier_wr = footprint(earlier)
    for r in later_rd:
        if any(overlaps(r, w) for w in earlier_wr):
            return True
    for w in later_wr:
        if any(overlaps(w, x) for x in earlier_rd + earlier_wr):
            return True
    return False


# Descriptor builders
def dma_ld(mem, spm, nbytes, rows=1, planes=1, mem_row=0, spm_row=0, mem_plane=0, spm_plane=0, sem=None):
    d = enc.DmaLoad(mem_addr=mem, spm_addr=spm, bytes=nbytes, rows=rows, planes=planes,
                    mem_row_stride=mem_row, spm_row_stride=spm_row,
                    mem_plane_stride=mem_plane, spm_plane_stride=spm_plane)
    if sem is not None:
        d.signal_en, d.signal_sem = 1, sem
    return d


def dma_st(spm, mem, nbytes, rows=1, planes=1, mem_row=0, spm_row=0, mem_plane=0, spm_plane=0, sem=None):
    d = enc.DmaStore(mem_addr=mem, spm_addr=spm, bytes=nbytes, rows=rows, planes=planes,
                     mem_row_stride=mem_row, spm_row_stride=spm_row,
                     mem_plane_stride=mem_plane, spm_plane_stride=spm_plane)
    if sem is not None:
        d.signal_en, d.signal_sem = 1, sem
    return d


def gemm(a, b, out, m=16, n=8, k=64, fmt_a=2, fmt_b=2, acc=0, sem=None, a_scale=0xF0000, b_scale=0xF8000):
    d = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, acc=acc, panel=1, m=m, n=n, k=k, a_addr=a, b_addr=b,
                 a_scale_addr=a_scale, b_scale_addr=b_scale, out_addr=out,
                 a_pitch=32 * ceil_div(k, 32), b_pitch=32 * ceil_div(k, 32), out_pitch=32 * ceil_div(4 * n, 32),
                 a_scale_pitch=ceil_div(k, 32), b_scale_pitch=ceil_div(k, 32))
    if sem is not None:
        d.signal_en, d.signal_sem = 1, sem
    return d


def vec(src, dst, rows=4, cols=16, flag_mode=0, sem=None):
    pitch = 32 * ceil_div(4 * cols, 32)
    d = enc.Vec(ops=enc.VEC_RELU, flag_mode=flag_mode, rows=rows, cols=cols, src_addr=src, dst_addr=dst,
                src_pitch=pitch, dst_pitch=pitch)
    if sem is not None:
        d.signal_en, d.signal_sem = 1, sem
    return d


def float_bits(value):
    return int(np.array([value], dtype=np.float32).view(np.uint32)[0])


def softmax(src, dst, stats, rows=4, cols=48, fmt=FMT_FP32, scale_addr=0, sem=None, **fields):
    """A SOFTMAX with the smallest legal pitches; scale 1/8."""
    nb = ceil_div(cols, 32)
    mx = fmt in MX_BLOCK_BYTES
    element_bytes = nb * MX_BLOCK_BYTES[fmt] if mx else 4 * cols
    d = enc.Softmax(fmt=fmt, rows=rows, cols=cols, src_addr=src, dst_addr=dst, scale_addr=scale_addr,
                    src_pitch=32 * ceil_div(4 * cols, 32), dst_pitch=32 * ceil_div(element_bytes, 32),
                    scale_pitch=nb if mx else 0, stats_addr=stats, scale=float_bits(0.125), init=1)
    for name, value in fields.items():
        setattr(d, name, value)
    if sem is not None:
        d.signal_en, d.signal_sem = 1, sem
    return d


def vec_rowscale(src, dst, stats, rowscale=1, rows=4, cols=16, ops=0, sem=None, **fields):
    """A VEC that scales its rows by the alpha (1) or recip (2) vector of the statistics."""
    pitch = 32 * ceil_div(4 * cols, 32)
    d = enc.Vec(ops=ops, rowscale=rowscale, rows=rows, cols=cols, src_addr=src, dst_addr=dst,
                src_pitch=pitch, dst_pitch=pitch, stats_addr=stats)
    for name, value in fields.items():
        setattr(d, name, value)
    if sem is not None:
        d.signal_en, d.signal_sem = 1, sem
    return d


def wait(queue, sem, count):
    return enc.Wait(target_queue=queue, sem=sem, count=count)


class Memory:
    """Sparse byte memory with per-address error injection."""

    def __init__(self):
        self.data = {}
        self.read_errors = {}
        self.write_errors = {}

    def write(self, addr, data):
        for i, b in enumerate(data):
            self.data[addr + i] = b

    def read(self, addr, length):
        return bytes(self.data.get(addr + i, 0) for i in range(length))


class Engine:
    """Engine model on one queue: random accept and done delays, errors, abort."""

    def __init__(self, harness, q):
        self.h = harness
        self.q = q
        self.held = []
        self.issued = []
        self.done = []
        self.ready = 0
        self.done_drive = None
        self.abort_seen = None
        self.accept_prob = 0.7
        self.done_delay = (1, 30)
        self.capacity = 4
        self.error_fn = None
        self.flags_fn = None
        self.stalled = False

    def sample(self, cycle):
        dut = self.h.dut
        valid = (int(dut.eng_cmd_valid.value) >> self.q) & 1
        abort = (int(dut.eng_abort.value) >> self.q) & 1
        if valid and self.ready:
            raw = bits(dut.eng_cmd_desc) >> (512 * self.q) & ((1 << 512) - 1)
            index = bits(dut.eng_cmd_index) >> (16 * self.q) & 0xFFFF
            seed = bits(dut.eng_cmd_seed) >> (32 * self.q) & 0xFFFFFFFF
            desc = enc.decode(raw.to_bytes(64, "little"))
            entry = dict(index=index, seed=seed, desc=desc, raw=raw, issue=cycle,
                         due=cycle + self.h.rng.randint(*self.done_delay), done=None)
            self.held.append(entry)
            self.issued.append(entry)
        if self.done_drive is not None:
            self.done_drive["done"] = cycle
            self.done.append(self.done_drive)
            self.done_drive = None
        if abort:
            if self.abort_seen is None:
                self.abort_seen = cycle + self.h.rng.randint(0, 12)
            if cycle >= self.abort_seen:
                self.held.clear()
        else:
            self.abort_seen = None

    def drive(self, cycle):
        dut = self.h.dut
        abort = (int(dut.eng_abort.value) >> self.q) & 1
        self.ready = int(len(self.held) < self.capacity and not abort and
                         self.h.rng.random() < self.accept_prob)
        fields = dict(valid=0, index=0, error=0, code=0, addr=0, flags=0)
        if self.held and not abort and not self.stalled and self.held[0]["due"] <= cycle:
            entry = self.held.pop(0)
            fields.update(valid=1, index=entry["index"])
            err = self.error_fn(self.q, entry) if self.error_fn else None
            if err:
                fields.update(error=1, code=err[0], addr=err[1])
                entry["error"] = err
                self.stalled = True
            elif self.flags_fn:
                fields["flags"] = self.flags_fn(self.q, entry)
            entry["flags"] = fields["flags"]
            self.done_drive = entry
        if abort:
            self.stalled = False
        return fields


class Harness:
    """Clock, reset, register master, ring memory and engine models."""

    def __init__(self, dut, seed=1, budget=2000):
        self.dut = dut
        self.budget = budget
        self.rng = random.Random(seed)
        self.mem = Memory()
        self.engines = [Engine(self, q) for q in range(3)]
        self.cycle = 0
        self.ar_queue = []
        self.r_pending = []
        self.aw_queue = []
        self.w_queue = []
        self.b_pending = []
        self.ar_ready = 0
        self.aw_ready = 0
        self.w_ready = 0
        self.r_drive = None
        self.b_drive = None
        self.read_latency = (2, 40)
        self.write_latency = (2, 30)
        self.r_gap = 0.2
        self.records = []
        self.fetches = []
        self.errors = []
        self.rready_low = 0
        self.sem_log = []
        self.array_step = 0
        self.regs = None
        self.ring_base = 0
        self.ring_entries = 0
        self.tail = 0
        self.irq_seen = 0
        self.hold_busy = 0
        self.decoded = []

    async def start(self):
        # Clock low before the first evaluation, else a random start state can give some modules a
        # rising edge at time 0 that others do not see; a plain write lands after that evaluation
        self.dut.clk.value = Immediate(0)
        # Give reset an edge first, since a random initial state may already hold it low
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk, 2.5, unit="ns").start())
        self.regs = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.dut.clk,
                                  self.dut.rst_n, reset_active_level=False)
        self.regs.write_if.log.setLevel("WARNING")
        self.regs.read_if.log.setLevel("WARNING")
        cocotb.start_soon(self._loop())
        cocotb.start_soon(self._watchdog())
        await self.reset()

    async def _watchdog(self):
        """End a hung test once it has used its cycle budget."""
        await ClockCycles(self.dut.clk, self.budget)
        raise AssertionError(f"watchdog: the test ran past its budget of {self.budget} cycles")

    async def reset(self, cycles=4):
        self.dut.rst_n.value = 0
        self._idle_drive()
        await ClockCycles(self.dut.clk, cycles)
        self._clear_traffic()
        self.dut.rst_n.value = 1
        await ClockCycles(self.dut.clk, 2)

    def _clear_traffic(self):
        self.ar_queue.clear()
        self.r_pending.clear()
        self.aw_queue.clear()
        self.w_queue.clear()
        self.b_pending.clear()
        self.r_drive = None
        self.b_drive = None
        for e in self.engines:
            e.held.clear()
            e.done_drive = None
            e.stalled = False

    def _idle_drive(self):
        dut = self.dut
        dut.ar_ready.value = 0
        dut.aw_ready.value = 0
        dut.w_ready.value = 0
        dut.r_valid.value = 0
        dut.r_id.value = 0
        dut.r_data.value = 0
        dut.r_resp.value = 0
        dut.r_last.value = 0
        dut.b_valid.value = 0
        dut.b_id.value = 0
        dut.b_resp.value = 0
        dut.eng_cmd_ready.value = 0
        dut.eng_done_valid.value = 0
        dut.eng_done_index.value = 0
        dut.eng_done_error.value = 0
        dut.eng_done_code.value = 0
        dut.eng_done_addr.value = 0
        dut.eng_done_flags.value = 0
        dut.eng_idle.value = 7
        dut.array_step.value = 0

    async def _loop(self):
        dut = self.dut
        self._idle_drive()
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            if not int(dut.rst_n.value):
                self._clear_traffic()
                self._idle_drive()
                for e in self.engines:
                    e.ready = 0
                self.ar_ready = self.aw_ready = self.w_ready = 0
                continue
            self._sample()
            self._drive()

    def _sample(self):
        dut = self.dut
        c = self.cycle
        if int(dut.ar_valid.value) and self.ar_ready:
            addr = bits(dut.ar_addr)
            beats = int(dut.ar_len.value) + 1
            assert int(dut.ar_id.value) == 32, "ring fetch must use read ID 32"
            assert int(dut.ar_size.value) == 6 and int(dut.ar_burst.value) == 1
            assert (addr & 0xFFF) + 64 * beats <= 0x1000, "ring fetch crosses a 4 KiB page"
            assert beats <= 8, "ring fetch longer than 8 beats"
            self.fetches.append((c, addr, beats))
            due = c + self.rng.randint(*self.read_latency)
            for i in range(beats):
                self.r_pending.append((due, addr + 64 * i, i == beats - 1))
        if self.r_drive is not None:
            if not int(dut.r_ready.value):
                self.rready_low += 1
            else:
                self.r_drive = None
        if int(dut.aw_valid.value) and self.aw_ready:
            assert int(dut.aw_id.value) == 32 and int(dut.aw_len.value) == 0
            assert int(dut.aw_size.value) == 6 and int(dut.aw_burst.value) == 1
            self.aw_queue.append(bits(dut.aw_addr))
        if int(dut.w_valid.value) and self.w_ready:
            assert int(dut.w_last.value) == 1 and int(dut.w_strb.value) == (1 << 64) - 1
            self.w_queue.append(bits(dut.w_data))
        while self.aw_queue and self.w_queue:
            addr = self.aw_queue.pop(0)
            data = self.w_queue.pop(0).to_bytes(64, "little")
            resp = self.mem.write_errors.pop(addr, RESP_OKAY)
            if resp == RESP_OKAY:
                self.mem.write(addr, data)
            self.records.append(dict(cycle=c, addr=addr, data=data, resp=resp))
            self.b_pending.append((c + self.rng.randint(*self.write_latency), resp))
        if self.b_drive is not None and int(dut.b_ready.value):
            self.b_drive = None
        for e in self.engines:
            e.sample(c)
        decode = self.dut.u_cmd.u_decode
        if int(decode.dec_job_valid.value) and int(decode.job_dec_ready.value):
            self.decoded.append(decoded_entry(bits(decode.dec_job_entry)))
        self.sem_log.append([int(dut.sem_count.value) >> (8 * s) & 0xFF for s in range(8)])
        if int(dut.irq.value):
            self.irq_seen += 1

    def _drive(self):
        dut = self.dut
        c = self.cycle
        self.ar_ready = int(self.rng.random() < 0.7)
        self.aw_ready = int(self.rng.random() < 0.7)
        self.w_ready = int(self.rng.random() < 0.7)
        dut.ar_ready.value = self.ar_ready
        dut.aw_ready.value = self.aw_ready
        dut.w_ready.value = self.w_ready
        if self.r_drive is None and self.r_pending and self.r_pending[0][0] <= c and \
                self.rng.random() >= self.r_gap:
            due, addr, last = self.r_pending.pop(0)
            resp = self.mem.read_errors.get(addr, RESP_OKAY)
            self.r_drive = (addr, resp, last)
        if self.r_drive is not None:
            addr, resp, last = self.r_drive
            dut.r_valid.value = 1
            dut.r_id.value = 32
            dut.r_data.value = int.from_bytes(self.mem.read(addr, 64), "little") if resp == RESP_OKAY else 0
            dut.r_resp.value = resp
            dut.r_last.value = int(last)
        else:
            dut.r_valid.value = 0
        if self.b_drive is None and self.b_pending and self.b_pending[0][0] <= c:
            self.b_drive = self.b_pending.pop(0)
        if self.b_drive is not None:
            dut.b_valid.value = 1
            dut.b_id.value = 32
            dut.b_resp.value = self.b_drive[1]
        else:
            dut.b_valid.value = 0
        ready = 0
        valid = 0
        index = 0
        error = 0
        code = 0
        addr = 0
        flags = 0
        idle = 0
        for e in self.engines:
            f = e.drive(c)
            ready |= e.ready << e.q
            valid |= f["valid"] << e.q
            index |= f["index"] << (16 * e.q)
            error |= f["error"] << e.q
            code |= f["code"] << (8 * e.q)
            addr |= f["addr"] << (64 * e.q)
            flags |= f["flags"] << (4 * e.q)
            idle |= int(not e.held and e.done_drive is None) << e.q
        idle &= ~self.hold_busy
        dut.eng_cmd_ready.value = ready
        dut.eng_done_valid.value = valid
        dut.eng_done_index.value = index
        dut.eng_done_error.value = error
        dut.eng_done_code.value = code
        dut.eng_done_addr.value = addr
        dut.eng_done_flags.value = flags
        dut.eng_idle.value = idle
        dut.array_step.value = self.array_step

    # Register access
    async def wr(self, name, value):
        resp = await self.regs.write_dword(REG[name], value)
        return resp

    async def rd(self, name):
        return await self.regs.read_dword(REG[name])

    async def wr_resp(self, offset, value):
        data = value.to_bytes(4, "little")
        result = await self.regs.write(offset, data)
        return int(result.resp)

    async def rd_resp(self, offset):
        result = await self.regs.read(offset, 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    # Ring handling
    async def setup_ring(self, base, log2, head=0):
        self.ring_base = base
        self.ring_entries = 1 << log2
        self.tail = head
        await self.wr("RING_BASE_LO", base & 0xFFFFFFFF)
        await self.wr("RING_BASE_HI", base >> 32)
        await self.wr("RING_LOG2", log2)
        await self.wr("HEAD", head)
        await self.wr("TAIL", head)
        await self.wr("IRQ_ENABLE", 0xF)

    def put(self, index, desc):
        slot = index % self.ring_entries
        data = desc.pack() if hasattr(desc, "pack") else bytes(desc)
        self.mem.write(self.ring_base + 64 * slot, data)

    def write_descs(self, descs):
        """Write descriptors at the software tail; returns their ring indices."""
        indices = []
        for d in descs:
            self.put(self.tail, d)
            indices.append(self.tail)
            self.tail = (self.tail + 1) % self.ring_entries
        return indices

    async def doorbell(self):
        await self.wr("TAIL", self.tail)

    async def wait_for(self, predicate, limit=20000, what="condition"):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"timed out waiting for {what}")

    async def wait_head(self, head, limit=40000):
        for _ in range(limit // 16):
            if await self.rd("HEAD") == head:
                return
            await ClockCycles(self.dut.clk, 16)
        raise AssertionError(f"HEAD did not reach {head}")

    async def wait_stopped(self, limit=20000):
        await self.wait_for(lambda: int(self.dut.stopped.value) == 1, limit, "STOPPED")

    def record_at(self, addr):
        """Latest record written to addr as a dict of its fields."""
        for r in reversed(self.records):
            if r["addr"] == addr:
                d = r["data"]
                w = [int.from_bytes(d[4 * i:4 * i + 4], "little") for i in range(16)]
                return dict(job_id=w[0], status=w[1] & 0xFF, error=(w[1] >> 8) & 0xFF, index=w[2] & 0xFFFF,
                            fault_addr=w[3] | (w[4] << 32), flags=w[5] & 0xF, words=w, resp=r["resp"])
        return None

    def issued(self, q):
        return self.engines[q].issued


def check_semaphores(h, jobs):
    """A descriptor behind a WAIT issues only after enough signalling dones."""
    for job in jobs:
        seq = job["descs"]
        per_queue = {0: [], 1: [], 2: []}
        for pos, d in enumerate(seq):
            q = queue_of(d)
            if q is not None:
                per_queue[q].append((pos, d))
        issue_at = {}
        done_at = {}
        for q in range(3):
            for e in h.engines[q].issued:
                if e["seed"] == job["seed"]:
                    issue_at[e["index"]] = e["issue"]
                    if e["done"] is not None and "error" not in e:
                        done_at[e["index"]] = e["done"]
        waits = []
        for q in range(3):
            items = per_queue[q]
            for i, (pos, d) in enumerate(items):
                if d.opcode != enc.OP_WAIT:
                    continue
                nxt = next((p for p, x in items[i + 1:] if x.opcode != enc.OP_WAIT), None)
                if nxt is not None and nxt in issue_at:
                    waits.append((issue_at[nxt], d.sem, d.count, pos, nxt))
        for t, sem, count, pos, nxt in waits:
            needed = sum(c for t2, s2, c, _, _ in waits if s2 == sem and t2 <= t)
            incs = sum(1 for p, d in enumerate(seq) if p in done_at and done_at[p] < t and
                       getattr(d, "signal_en", 0) and d.signal_sem == sem)
            assert incs >= needed, (f"job {job['id']}: descriptor {nxt} behind WAIT {pos} on sem {sem} issued at "
                                    f"{t} with {incs} increments for {needed} needed")


def check_hazards(h):
    """Descriptors of one queue with conflicting footprints never overlap in time."""
    for q in range(3):
        issued = h.engines[q].issued
        for i, later in enumerate(issued):
            for earlier in issued[:i]:
                if earlier["done"] is None or earlier["done"] < later["issue"]:
                    continue
                if conflicts(later["desc"], earlier["desc"]):
                    raise AssertionError(f"queue {q}: descriptor {later['index']} issued at {later['issue']} "
                                         f"while conflicting {earlier['index']} was in flight until {earlier['done']}")


class Jobs:
    """Builds jobs into the ring and checks their outcome against the specification."""

    def __init__(self, h, record_base=0x2000_0000):
        self.h = h
        self.next_record = record_base
        self.next_seed = 0x1000
        self.jobs = []

    def make(self, body, job_id=None, irq=1, length=None, signal=True):
        record = self.next_record
        self.next_record += 64
        seed = self.next_seed
        self.next_seed += 1
        job_id = seed if job_id is None else job_id
        descs = list(body)
        count = len(descs) + (2 if signal is True else 1 if signal is False else 2)
        job = enc.Job(job_id=job_id, length=count if length is None else length, record_addr=record, seed=seed)
        tail = []
        if signal is True:
            tail = [enc.Signal(irq=irq)]
        elif signal is not False:
            tail = [signal]
        entry = dict(id=job_id, seed=seed, record=record, irq=irq, descs=[job] + descs + tail, start=None)
        self.jobs.append(entry)
        return entry

    def write(self, job, upto=None):
        descs = job["descs"] if upto is None else job["descs"][:upto]
        idx = self.h.write_descs(descs)
        if job["start"] is None and idx:
            job["start"] = idx[0]
        return idx

    def issued_of(self, job, q):
        return [e for e in self.h.engines[q].issued if e["seed"] == job["seed"]]

    def check_ok(self, job, flags=0):
        rec = self.h.record_at(job["record"])
        assert rec is not None, f"job {job['id']}: no completion record"
        assert rec["job_id"] == job["id"], f"job {job['id']}: record job_id {rec['job_id']:#x}"
        assert (rec["status"], rec["error"], rec["index"], rec["fault_addr"]) == (0, 0, 0, 0), \
            f"job {job['id']}: record {rec}"
        assert rec["flags"] == flags, f"job {job['id']}: flags {rec['flags']:#x}, expected {flags:#x}"
        assert all(w == 0 for w in rec["words"][6:]) and rec["words"][1] >> 16 == 0
        for q in range(3):
            expect = [(pos, desc_int(d)) for pos, d in enumerate(job["descs"])
                      if queue_of(d) == q and d.opcode != enc.OP_WAIT]
            got = [(e["index"], e["raw"]) for e in self.issued_of(job, q)]
            assert got == expect, f"job {job['id']}: queue {QUEUE_NAMES[q]} received {[g[0] for g in got]}, " \
                                  f"expected {[x[0] for x in expect]}"
            for e in self.issued_of(job, q):
                assert e["done"] is not None, f"job {job['id']}: descriptor {e['index']} never retired"

    def check_aborted(self, job, status, error, index=None, fault_addr=None, none_after=False):
        rec = self.h.record_at(job["record"])
        assert rec is not None, f"job {job['id']}: no completion record"
        assert rec["job_id"] == job["id"]
        assert rec["status"] == status and rec["error"] == error, \
            f"job {job['id']}: record status {rec['status']} error {rec['error']:#x}, " \
            f"expected {status} {error:#x}"
        if index is not None:
            assert rec["index"] == index, f"job {job['id']}: record index {rec['index']}, expected {index}"
        if fault_addr is not None:
            assert rec["fault_addr"] == fault_addr, f"job {job['id']}: fault {rec['fault_addr']:#x}"
        if none_after:
            for q in range(3):
                for e in self.issued_of(job, q):
                    assert e["index"] < index, f"job {job['id']}: descriptor {e['index']} ran after the failing one"

    def end(self, job):
        return (job["start"] + job["descs"][0].length) % self.h.ring_entries


MODEL_HANDLERS = {enc.OP_GEMM: model_gemm, enc.OP_CONV: model_conv, enc.OP_DWCONV: model_conv,
                  enc.OP_VEC: model_vec, enc.OP_QUANT: model_quant, enc.OP_SOFTMAX: model_softmax}


def model_check(desc, training):
    """Error code that the reference model's legality check gives a compute descriptor."""
    context = Context(training=bool(training), spm=None, mem=None, spm_bytes=SPM_BYTES)
    handler = MODEL_HANDLERS[desc.opcode]
    header = desc.reserved_hdr or desc.reserved_hdr_sem or desc.irq
    if header or (desc.reserved_nonzero() and not getattr(handler, "CHECKS_OWN_RESERVED", False)):
        return ERR["RESERVED"]
    try:
        handler.check(desc, context)
    except DescriptorError as error:
        return error.code
    return 0


def check_with_model(h, job_list, log=None, read_errors=(), write_errors=(), training=False):
    """Run the same jobs through the reference model and compare records and registers."""
    npu = Npu(training=training)
    for addr, resp in read_errors:
        npu.mem.add_error(addr, addr + 64, resp, on_read=True, on_write=False)
    for addr, resp in write_errors:
        npu.mem.add_error(addr, addr + 64, resp, on_read=False, on_write=True)
    ring = enc.Ring(h.ring_base, h.ring_entries)
    ring.head = ring.tail = job_list[0]["start"]
    for job in job_list:
        for d in job["descs"]:
            ring.push(d)
    npu.load_ring(ring)
    results = npu.run()
    assert len(results) == len(job_list), f"model ran {len(results)} of {len(job_list)} jobs"
    for job, result in zip(job_list, results):
        rec = h.record_at(job["record"])
        if not result.record_written:
            assert rec is None, f"job {job['id']}: record written where the model writes none"
            continue
        assert rec is not None, f"job {job['id']}: no record"
        data = b"".join(w.to_bytes(4, "little") for w in rec["words"])
        assert result.record_matches(data), \
            f"job {job['id']}: record {rec['status']}/{rec['error']:#x}/{rec['index']} against model " \
            f"{result.status}/{result.error:#x}/{result.index}"
    if log:
        log.info("%d records match the reference model", len(results))
    return npu

"""Array engine test environment: command driver, system memory model, GEMM cases."""

import os
import random
from collections import deque
from dataclasses import dataclass, field

import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model import pe
from model.memory import SPM_BYTES, Scratchpad
from tb.spm_ports import PORTS, PortGroup, SpmPorts

CLOCK_PS = 2500

# Quiet cycles before a busy engine counts as hung. Every array test stays
# under 50 cycles without a handshake, K-step or done, even at 60% scratchpad
# stalls, so this bound leaves a wide margin and still stops a hang in seconds
# instead of at the wait_done limits.
QUIET_LIMIT = 2000


def run_part():
    """Return the part of a split test that this run takes and the number of
    parts, from PART and PARTS; a run without them takes the whole test."""
    part = int(os.environ.get("PART", "1"))
    parts = int(os.environ.get("PARTS", "1"))
    assert 1 <= part <= parts, f"PART={part} is not one of {parts} parts"
    return part, parts


def share_parts(weights, parts):
    """Give each item a part from 1 to parts, heaviest first to the lightest
    part, so that every item lands in exactly one part."""
    loads = [0.0] * parts
    assigned = [0] * len(weights)
    for index in sorted(range(len(weights)), key=lambda i: (-weights[i], i)):
        lightest = min(range(parts), key=lambda p: (loads[p], p))
        loads[lightest] += weights[index]
        assigned[index] = lightest + 1
    return assigned


FP_FORMATS = (fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1)
BLOCK_BYTES = {
    fm.FMT_MXINT8: 32,
    fm.FMT_E5M2: 32,
    fm.FMT_E4M3: 32,
    fm.FMT_E3M2: 24,
    fm.FMT_E2M3: 24,
    fm.FMT_E2M1: 16,
    fm.FMT_BF16: 8,
}


def steps_per_block(fmt_a, fmt_b):
    if fmt_a == fm.FMT_BF16:
        return 1
    if fmt_a == fm.FMT_MXINT8:
        return 8
    if fmt_a == fmt_b == fm.FMT_E2M1:
        return 1
    return 2


def macs_per_cycle(fmt_a, fmt_b, rows, cols):
    if fmt_a == fm.FMT_BF16:
        return rows * cols * 4
    return rows * cols * 32 // steps_per_block(fmt_a, fmt_b)


def spm_joins():
    """Joined reads of the bank model, on unless SPM_JOINS is 0."""
    return os.environ.get("SPM_JOINS", "1") != "0"


def array_ports(dut, rng, rows, cols, stall, jitter):
    """The A lanes with their second ports, the B lanes and both reload and drain ports, on a
    scratchpad image of random bytes."""
    image = Scratchpad(defined=True)
    image.data[:] = np.random.default_rng(rng.getrandbits(32)).integers(0, 256, SPM_BYTES, dtype=np.uint8)
    groups = [
        PortGroup.from_prefix(dut, "a", "read", rows, operand=True, first=PORTS["SPM_PORT_A0"]),
        PortGroup.from_prefix(dut, "a_second", "read", rows, operand=True, first=PORTS["SPM_PORT_A_SECOND0"]),
        PortGroup.from_prefix(dut, "b", "read", cols, operand=True, first=PORTS["SPM_PORT_B0"]),
        PortGroup.from_prefix(dut, "reload", "read", engine=True, first=PORTS["SPM_PORT_RELOAD"]),
        PortGroup.from_prefix(dut, "reload_second", "read", engine=True, first=PORTS["SPM_PORT_RELOAD_SECOND"]),
        PortGroup.from_prefix(dut, "drain", "write", engine=True, first=PORTS["SPM_PORT_DRAIN"]),
        PortGroup.from_prefix(dut, "drain_second", "write", engine=True, first=PORTS["SPM_PORT_DRAIN_SECOND"]),
    ]
    return SpmPorts(dut, groups, rng, image=image, stall=stall, read_jitter=jitter, write_jitter=jitter,
                    joins=spm_joins())


def bank_wait_figures(spm):
    """Grants, joined reads and mean and longest head wait of each banked port group."""
    out = []
    for group in spm.groups:
        if not group.banked:
            continue
        grants = sum(port.bank_grants for port in group.ports)
        wait = sum(port.bank_wait for port in group.ports)
        joined = sum(port.joined for port in group.ports)
        longest = max(port.longest_wait for port in group.ports)
        mean = wait / grants if grants else 0.0
        out.append(f"{group.name} {grants} grants {joined} joined, wait {mean:.2f} mean {longest} most")
    return "; ".join(out)


def reset_bank_figures(spm):
    for group in spm.groups:
        for port in group.ports:
            port.bank_grants = port.bank_wait = port.longest_wait = port.aged_grants = port.joined = 0


def drain_accepted(engine):
    """Writes that the scratchpad took on both drain ports."""
    return engine.spm.port("drain").accepted + engine.spm.port("drain_second").accepted


class AxiWriteModel:
    """System memory behind the drain's AXI write channels.

    AW and W are taken with random ready. Every burst is answered in order
    after a random delay, with SLVERR or DECERR where one of its strobed bytes
    lies in an error region, in which case its data is not written.
    """

    def __init__(self, dut, rng, stall=0.2, delay=(2, 12)):
        self.dut = dut
        self.rng = rng
        self.stall = stall
        self.delay = delay
        self.mem = {}
        self.errors = []
        self.aws = deque()
        self.ws = deque()
        self.responses = deque()
        self.answered = []
        self.taken = []
        self.cycle = 0
        self.bursts = 0
        self.driven = {}

    def put(self, name, value):
        """Drive a channel input, skipping the write when it already holds the value."""
        if self.driven.get(name) != value:
            getattr(self.dut, name).value = value
            self.driven[name] = value

    def add_error(self, lo, hi, resp):
        self.errors.append((lo, hi, resp))

    def read(self, addr, length):
        return bytes(self.mem.get(addr + i, 0) for i in range(length))

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1
            due = self.responses and self.responses[0][0] <= self.cycle
            self.put("axi_b_valid", int(bool(due)))
            if due:
                _, resp, addr = self.responses.popleft()
                self.answered.append((self.cycle, addr, resp))
                self.put("axi_b_resp", resp)
            else:
                self.put("axi_b_resp", 0)
            aw_ready = int(self.rng.random() >= self.stall)
            w_ready = int(self.rng.random() >= self.stall)
            self.put("axi_aw_ready", aw_ready)
            self.put("axi_w_ready", w_ready)
            await ReadOnly()
            if not int(dut.rst_n.value):
                self.aws.clear()
                self.ws.clear()
                self.responses.clear()
                continue
            if due:
                assert int(dut.axi_b_ready.value) == 1, "drain master dropped bready"
            if int(dut.axi_aw_valid.value) and aw_ready:
                assert int(dut.axi_aw_len.value) == 0 and int(dut.axi_aw_size.value) == 6
                assert int(dut.axi_aw_burst.value) == 1 and int(dut.axi_aw_id.value) == 33
                self.aws.append(int(dut.axi_aw_addr.value))
                self.taken.append((self.cycle, int(dut.axi_aw_addr.value)))
            if int(dut.axi_w_valid.value) and w_ready:
                assert int(dut.axi_w_last.value) == 1
                self.ws.append((int(dut.axi_w_data.value), int(dut.axi_w_strb.value)))
            while self.aws and self.ws:
                addr = self.aws.popleft()
                data, strb = self.ws.popleft()
                # A burst fails when one of its strobed bytes is in an error region
                resp = 0
                strobed = [(addr & ~63) + b for b in range(64) if (strb >> b) & 1]
                for lo, hi, code in self.errors:
                    if any(lo <= byte < hi for byte in strobed):
                        resp = code
                if resp == 0:
                    raw = data.to_bytes(64, "little")
                    base = addr & ~63
                    for b in range(64):
                        if (strb >> b) & 1:
                            assert base + b >= addr, "strobe below the burst address"
                            self.mem[base + b] = raw[b]
                last = self.responses[-1][0] if self.responses else 0
                self.responses.append((max(last + 1, self.cycle + self.rng.randint(*self.delay)), resp, addr))
                self.bursts += 1


@dataclass
class GemmCase:
    fmt_a: int
    fmt_b: int
    m: int
    n: int
    k: int
    acc: int = 0
    panel: int = 1
    a_addr: int = 0
    b_addr: int = 0
    a_scale_addr: int = 0
    b_scale_addr: int = 0
    out_addr: int = 0
    out_kind: int = 0
    out_mem_addr: int = 0
    a_pitch: int = 0
    b_pitch: int = 0
    out_pitch: int = 0
    a_scale_pitch: int = 0
    b_scale_pitch: int = 0
    trans_a: int = 0
    trans_b: int = 0
    a_codes: np.ndarray = field(default=None, repr=False)
    b_codes: np.ndarray = field(default=None, repr=False)
    a_scales: np.ndarray = field(default=None, repr=False)
    b_scales: np.ndarray = field(default=None, repr=False)

    @property
    def blocks(self):
        if self.fmt_a == fm.FMT_BF16:
            return -(-self.k // 4)
        return -(-self.k // 32)

    def descriptor(self):
        return enc.Gemm(
            fmt_a=self.fmt_a,
            fmt_b=self.fmt_b,
            acc=self.acc,
            out_kind=self.out_kind,
            out_mem_addr=self.out_mem_addr,
            panel=self.panel,
            m=self.m,
            n=self.n,
            k=self.k,
            a_addr=self.a_addr,
            a_scale_addr=self.a_scale_addr,
            b_addr=self.b_addr,
            b_scale_addr=self.b_scale_addr,
            out_addr=self.out_addr,
            a_pitch=self.a_pitch,
            b_pitch=self.b_pitch,
            out_pitch=self.out_pitch,
            a_scale_pitch=self.a_scale_pitch,
            b_scale_pitch=self.b_scale_pitch,
            trans_a=self.trans_a,
            trans_b=self.trans_b,
        )

    def macs(self):
        return self.m * self.n * self.k


def row_read_bytes(fmt, k):
    blocks = -(-k // 4) if fmt == fm.FMT_BF16 else -(-k // 32)
    return 32 * (-(-blocks * BLOCK_BYTES[fmt] // 32))


def transposed_read_bytes(rows):
    return 32 * (-(-2 * rows // 32))


def random_codes(rng, fmt, shape):
    """Finite element codes, with the top codes of each format included."""
    if fmt == fm.FMT_BF16:
        sign = rng.integers(0, 2, size=shape, dtype=np.uint32) << 15
        exponent = rng.integers(112, 142, size=shape, dtype=np.uint32) << 7
        return sign | exponent | rng.integers(0, 128, size=shape, dtype=np.uint32)
    width = fm.element_bits(fmt)
    codes = rng.integers(0, 1 << width, size=shape, dtype=np.uint32)
    if fmt != fm.FMT_MXINT8:
        values = fm.decode_elements(fmt, codes)
        bad = ~np.isfinite(values)
        while bad.any():
            codes[bad] = rng.integers(0, 1 << width, size=int(bad.sum()), dtype=np.uint32)
            values = fm.decode_elements(fmt, codes)
            bad = ~np.isfinite(values)
    return codes


class Allocator:
    """Hands out non-overlapping scratchpad regions."""

    def __init__(self, start=0):
        self.next = start

    def take(self, size, align=32):
        self.next = -(-self.next // align) * align
        base = self.next
        self.next += size
        assert self.next <= SPM_BYTES, "test ran out of scratchpad"
        return base


def place_gemm(spm, case, alloc, rng, scale_lo=118, scale_hi=136, pitch_slack=0):
    """Fill a GEMM's operands into the scratchpad model with the layouts of the
    specification, leaving junk in every byte that the array must ignore."""
    blocks = case.blocks
    k_pad = blocks * (4 if case.fmt_a == fm.FMT_BF16 else 32)
    case.a_codes = random_codes(rng, case.fmt_a, (case.m, k_pad))
    case.b_codes = random_codes(rng, case.fmt_b, (case.n, k_pad))
    case.a_scales = rng.integers(scale_lo, scale_hi, size=(case.m, blocks), dtype=np.uint32)
    case.b_scales = rng.integers(scale_lo, scale_hi, size=(case.n, blocks), dtype=np.uint32)

    if case.trans_a:
        case.a_pitch = case.a_pitch or transposed_read_bytes(case.m) + 32 * pitch_slack
    if case.trans_b:
        case.b_pitch = case.b_pitch or transposed_read_bytes(case.n) + 32 * pitch_slack
    case.a_pitch = case.a_pitch or row_read_bytes(case.fmt_a, case.k) + 32 * pitch_slack
    case.b_pitch = case.b_pitch or row_read_bytes(case.fmt_b, case.k) + 32 * pitch_slack
    case.a_scale_pitch = case.a_scale_pitch or blocks + pitch_slack
    case.b_scale_pitch = case.b_scale_pitch or blocks + pitch_slack
    case.out_pitch = case.out_pitch or 32 * (-(-case.n // 8)) + 32 * pitch_slack

    case.a_addr = alloc.take(case.a_pitch * (case.k if case.trans_a else case.m))
    case.b_addr = alloc.take(case.b_pitch * (case.k if case.trans_b else case.n))
    case.a_scale_addr = alloc.take(case.a_scale_pitch * case.m, align=1) + (rng.integers(0, 32) if pitch_slack else 0)
    alloc.next += 32
    case.b_scale_addr = alloc.take(case.b_scale_pitch * case.n, align=1) + (rng.integers(0, 32) if pitch_slack else 0)
    alloc.next += 32
    case.out_addr = case.out_addr or alloc.take(case.out_pitch * case.m)

    # A transposed operand is stored [K][rows], one stored row per k
    if case.trans_a:
        write_transposed(spm, case.a_addr, case.a_pitch, case.a_codes, case.k)
    if case.trans_b:
        write_transposed(spm, case.b_addr, case.b_pitch, case.b_codes, case.k)
    for m in range(case.m):
        if not case.trans_a:
            data = fm.pack_elements(case.fmt_a, case.a_codes[m])
            base = case.a_addr + m * case.a_pitch
            spm.image.write(base, data)
        sbase = case.a_scale_addr + m * case.a_scale_pitch
        spm.image.write(sbase, bytes(int(s) for s in case.a_scales[m]))
    for n in range(case.n):
        if not case.trans_b:
            data = fm.pack_elements(case.fmt_b, case.b_codes[n])
            base = case.b_addr + n * case.b_pitch
            spm.image.write(base, data)
        sbase = case.b_scale_addr + n * case.b_scale_pitch
        spm.image.write(sbase, bytes(int(s) for s in case.b_scales[n]))


def write_transposed(spm, addr, pitch, codes, k):
    """Store BF16 codes (rows, K) as K stored rows of 2-byte elements."""
    for step in range(k):
        data = np.asarray(codes[:, step], dtype="<u2").tobytes()
        base = addr + step * pitch
        spm.image.write(base, data)


def read_c(spm, case):
    """C as FP32 bits, from the scratchpad model."""
    out = np.zeros((case.m, case.n), dtype=np.uint32)
    for m in range(case.m):
        base = case.out_addr + m * case.out_pitch
        out[m] = np.frombuffer(spm.image.read(base, 4 * case.n), dtype="<u4")
    return out


def expected_c(spm, case, init=None):
    """Reference result of a GEMM: the model reads the operands from the
    scratchpad image as the specification lays them out and computes C."""
    image = spm.image.copy()
    if case.trans_a:
        a_codes, a_scales, _ = model_gemm.read_transposed(image, case.a_addr, case.a_pitch, case.m, case.k)
    else:
        a_codes, a_scales, _ = model_gemm.read_operand(
            image, case.fmt_a, case.a_addr, case.a_pitch, case.a_scale_addr, case.a_scale_pitch, case.m, case.k)
    if case.trans_b:
        b_codes, b_scales, _ = model_gemm.read_transposed(image, case.b_addr, case.b_pitch, case.n, case.k)
    else:
        b_codes, b_scales, _ = model_gemm.read_operand(
            image, case.fmt_b, case.b_addr, case.b_pitch, case.b_scale_addr, case.b_scale_pitch, case.n, case.k)
    return model_gemm.compute(case.fmt_a, case.fmt_b, a_codes, b_codes, a_scales, b_scales, init)


def expected_from_codes(case, init=None):
    """Reference result from the element codes of an im2col operand pair."""
    a = case.a_codes.copy()
    b = case.b_codes.copy()
    a[:, case.k :] = 0
    b[:, case.k :] = 0
    if case.fmt_a == fm.FMT_BF16:
        return model_gemm.compute(case.fmt_a, case.fmt_b, a, b, None, None, init)
    return model_gemm.compute(case.fmt_a, case.fmt_b, a, b, case.a_scales, case.b_scales, init)


# Signals that the monitor reads every cycle
WATCHED = ("rst_n", "abort", "idle", "cmd_valid", "cmd_ready", "done_valid", "row0_valid", "row0_tile_last",
           "a_valid", "a_ready", "a_second_valid", "a_second_ready", "b_valid", "b_ready", "reload_valid",
           "reload_ready", "reload_second_valid", "reload_second_ready", "drain_valid", "drain_ready",
           "drain_wdone", "drain_second_valid", "drain_second_ready", "drain_second_wdone", "axi_aw_valid", "axi_aw_ready", "axi_w_valid", "axi_w_ready",
           "axi_b_valid", "axi_b_ready")


class WatchedPorts:
    """Handles of the watched signals, looked up once instead of every cycle."""

    def __init__(self, dut):
        for name in WATCHED:
            setattr(self, name, getattr(dut, name))


class Engine:
    """Drives the issue channel and collects the done channel."""

    def __init__(self, dut, rows, cols):
        self.dut = dut
        self.rows = rows
        self.cols = cols
        self.done = []
        self.issued = []
        self.cycle = 0
        self.steps = 0
        self.first_step = None
        self.last_step = None
        self.tile_ends = []
        self.quiet = 0
        self.longest_quiet = 0
        self.open = 0
        self.handles = WatchedPorts(dut)

    async def start(self, spm_stall=0.2, spm_jitter=4, seed=1):
        dut = self.dut
        self.rng = random.Random(seed)
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        dut.cmd_index.value = 0
        dut.cmd_desc.value = 0
        dut.abort.value = 0
        for name in ("axi_aw_ready", "axi_w_ready", "axi_b_valid", "axi_b_resp"):
            getattr(dut, name).value = 0
        self.axi = AxiWriteModel(dut, self.rng)
        self.spm = array_ports(dut, self.rng, self.rows, self.cols, spm_stall, spm_jitter)
        if not self.spm.joins:
            dut._log.info("bank model without joined reads (SPM_JOINS=0)")
        self.spm.drive_idle()
        import cocotb

        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.spm.run())
        cocotb.start_soon(self.axi.run())
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        port = self.handles
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(port.done_valid.value):
                self.done.append((int(dut.done_index.value), int(dut.done_error.value), self.cycle,
                                  int(dut.done_code.value), int(dut.done_fault.value),
                                  len(self.axi.responses) + len(self.axi.aws) + len(self.axi.ws)))
            self._watch()
            if int(port.row0_valid.value):
                self.steps += 1
                if self.first_step is None:
                    self.first_step = self.cycle
                self.last_step = self.cycle
                if int(port.row0_tile_last.value):
                    self.tile_ends.append(self.cycle)

    def _watch(self):
        """Fail when the engine makes no progress for QUIET_LIMIT cycles while
        it is busy or owes a done for a command it took."""
        port = self.handles
        if not int(port.rst_n.value) or int(port.abort.value):
            self.open = 0
        else:
            self.open += (int(port.cmd_valid.value) & int(port.cmd_ready.value)) - int(port.done_valid.value)
        moved = (
            not int(port.rst_n.value)
            or int(port.idle.value) and self.open == 0
            or int(port.done_valid.value)
            or int(port.row0_valid.value)
            or int(port.cmd_valid.value) & int(port.cmd_ready.value)
            or int(port.a_valid.value) & int(port.a_ready.value)
            or int(port.a_second_valid.value) & int(port.a_second_ready.value)
            or int(port.b_valid.value) & int(port.b_ready.value)
            or int(port.reload_valid.value) & int(port.reload_ready.value)
            or int(port.drain_valid.value) & int(port.drain_ready.value)
            or int(port.reload_second_valid.value) & int(port.reload_second_ready.value)
            or int(port.drain_second_valid.value) & int(port.drain_second_ready.value)
            or int(port.drain_wdone.value)
            or int(port.drain_second_wdone.value)
            or int(port.axi_aw_valid.value) & int(port.axi_aw_ready.value)
            or int(port.axi_w_valid.value) & int(port.axi_w_ready.value)
            or int(port.axi_b_valid.value) & int(port.axi_b_ready.value)
        )
        if moved:
            self.quiet = 0
            return
        self.quiet += 1
        self.longest_quiet = max(self.longest_quiet, self.quiet)
        if self.quiet >= QUIET_LIMIT:
            raise AssertionError(
                f"engine busy without progress for {QUIET_LIMIT} cycles at cycle {self.cycle}: "
                f"{len(self.done)} done, {self.open} commands open, {self.steps} K-steps")

    async def issue(self, index, descriptor):
        dut = self.dut
        await RisingEdge(dut.clk)
        dut.cmd_valid.value = 1
        dut.cmd_index.value = index
        dut.cmd_desc.value = int.from_bytes(descriptor.pack(), "little")
        while True:
            await ReadOnly()
            taken = int(dut.cmd_ready.value) == 1
            await RisingEdge(dut.clk)
            if taken:
                break
        dut.cmd_valid.value = 0
        self.issued.append((index, self.cycle))

    async def wait_done(self, count, limit):
        dut = self.dut
        for _ in range(limit):
            if len(self.done) >= count:
                dut._log.info("%d descriptors done at cycle %d, longest quiet gap %d cycles",
                              len(self.done), self.cycle, self.longest_quiet)
                return
            await RisingEdge(dut.clk)
        raise AssertionError(f"only {len(self.done)} of {count} descriptors done after {limit} cycles")

    async def wait_idle(self, limit):
        dut = self.dut
        for _ in range(limit):
            await ReadOnly()
            if int(dut.idle.value):
                return
            await RisingEdge(dut.clk)
        raise AssertionError(f"engine not idle after {limit} cycles")


@dataclass
class ConvCase:
    fmt_a: int
    fmt_b: int
    c_in: int
    in_h: int
    in_w: int
    c_out: int
    kernel_h: int
    kernel_w: int
    stride: int
    pad: int
    out_h: int = 0
    out_w: int = 0
    acc: int = 0
    ifm_addr: int = 0
    ifm_scale_addr: int = 0
    w_addr: int = 0
    w_scale_addr: int = 0
    out_addr: int = 0
    pixel_pitch: int = 0
    w_pitch: int = 0
    out_pitch: int = 0
    ifm_scale_pitch: int = 0
    w_scale_pitch: int = 0
    out_kind: int = 0
    out_mem_addr: int = 0

    def __post_init__(self):
        self.out_h = self.out_h or (self.in_h + 2 * self.pad - self.kernel_h) // self.stride + 1
        self.out_w = self.out_w or (self.in_w + 2 * self.pad - self.kernel_w) // self.stride + 1

    @property
    def cblocks(self):
        return -(-self.c_in // 32)

    @property
    def taps(self):
        return self.kernel_h * self.kernel_w

    @property
    def m(self):
        return self.out_h * self.out_w

    @property
    def n(self):
        return self.c_out

    def descriptor(self, depthwise=False):
        kind = enc.DwConv if depthwise else enc.Conv
        return kind(
            fmt_a=self.fmt_a,
            fmt_b=self.fmt_b,
            acc=self.acc,
            kernel_h_m1=self.kernel_h - 1,
            kernel_w_m1=self.kernel_w - 1,
            stride_m1=self.stride - 1,
            pad=self.pad,
            c_in=self.c_in,
            c_out=self.c_out,
            in_h=self.in_h,
            in_w=self.in_w,
            out_h=self.out_h,
            out_w=self.out_w,
            ifm_addr=self.ifm_addr,
            ifm_scale_addr=self.ifm_scale_addr,
            w_addr=self.w_addr,
            w_scale_addr=self.w_scale_addr,
            out_addr=self.out_addr,
            pixel_pitch=self.pixel_pitch,
            w_pitch=self.w_pitch,
            out_pitch=self.out_pitch,
            ifm_scale_pitch=self.ifm_scale_pitch,
            w_scale_pitch=self.w_scale_pitch,
            out_kind=self.out_kind,
            out_mem_addr=self.out_mem_addr,
        )


def conv_block_bytes(fmt):
    """Bytes of 32 channels of one pixel or tap."""
    return 64 if fmt == fm.FMT_BF16 else BLOCK_BYTES[fmt]


def place_conv(spm, case, alloc, rng, scale_lo=118, scale_hi=136, slack=0):
    """Fill a convolution's input and weights with the layouts of the
    specification and return the equivalent GEMM operands for the model."""
    cb = case.cblocks
    cpad = cb * 32
    pixels = case.in_h * case.in_w
    ifm = random_codes(rng, case.fmt_a, (pixels, cpad))
    ifm_scales = rng.integers(scale_lo, scale_hi, size=(pixels, cb), dtype=np.uint32)
    weights = random_codes(rng, case.fmt_b, (case.c_out, case.taps, cpad))
    w_scales = rng.integers(scale_lo, scale_hi, size=(case.c_out, case.taps, cb), dtype=np.uint32)

    pixel_bytes = 32 * (-(-cb * conv_block_bytes(case.fmt_a) // 32))
    tap_bytes = 32 * (-(-cb * conv_block_bytes(case.fmt_b) // 32))
    case.pixel_pitch = pixel_bytes + 32 * slack
    case.w_pitch = case.taps * tap_bytes + 32 * slack
    case.ifm_scale_pitch = cb + slack
    case.w_scale_pitch = case.taps * cb + slack
    case.out_pitch = 32 * (-(-case.c_out // 8)) + 32 * slack

    case.ifm_addr = alloc.take(case.pixel_pitch * pixels)
    case.w_addr = alloc.take(case.w_pitch * case.c_out)
    case.ifm_scale_addr = alloc.take(case.ifm_scale_pitch * pixels, align=1)
    alloc.next += 1
    case.w_scale_addr = alloc.take(case.w_scale_pitch * case.c_out, align=1)
    alloc.next += 3
    case.out_addr = alloc.take(case.out_pitch * case.m)

    for p in range(pixels):
        data = fm.pack_elements(case.fmt_a, ifm[p])
        base = case.ifm_addr + p * case.pixel_pitch
        spm.image.write(base, data)
        sbase = case.ifm_scale_addr + p * case.ifm_scale_pitch
        spm.image.write(sbase, bytes(int(s) for s in ifm_scales[p]))
    for n in range(case.c_out):
        for t in range(case.taps):
            data = fm.pack_elements(case.fmt_b, weights[n, t])
            base = case.w_addr + n * case.w_pitch + t * tap_bytes
            spm.image.write(base, data)
        sbase = case.w_scale_addr + n * case.w_scale_pitch
        spm.image.write(sbase, bytes(int(s) for s in w_scales[n].ravel()))

    # Im2col with zero padding and zeroed channels past C
    ifm_zeroed = ifm.copy()
    ifm_zeroed[:, case.c_in :] = 0
    w_zeroed = weights.copy()
    w_zeroed[:, :, case.c_in :] = 0
    gemm = GemmCase(case.fmt_a, case.fmt_b, case.m, case.n, case.taps * cpad)
    gemm.a_codes = np.zeros((case.m, case.taps * cpad), dtype=np.uint32)
    gemm.a_scales = np.full((case.m, case.taps * cb), 127, dtype=np.uint32)
    for oy in range(case.out_h):
        for ox in range(case.out_w):
            row = oy * case.out_w + ox
            for ky in range(case.kernel_h):
                for kx in range(case.kernel_w):
                    iy = oy * case.stride - case.pad + ky
                    ix = ox * case.stride - case.pad + kx
                    t = ky * case.kernel_w + kx
                    if 0 <= iy < case.in_h and 0 <= ix < case.in_w:
                        p = iy * case.in_w + ix
                        gemm.a_codes[row, t * cpad : (t + 1) * cpad] = ifm_zeroed[p]
                        gemm.a_scales[row, t * cb : (t + 1) * cb] = ifm_scales[p]
    gemm.b_codes = w_zeroed.reshape(case.c_out, case.taps * cpad)
    gemm.b_scales = w_scales.reshape(case.c_out, case.taps * cb)
    gemm.out_addr = case.out_addr
    gemm.out_pitch = case.out_pitch
    return gemm


def place_dwconv(spm, case, alloc, rng, scale_lo=118, scale_hi=136, slack=0):
    """Fill a depthwise convolution's input and tap-major weights with the
    layouts of the specification and return the expected output bits."""
    cb = case.cblocks
    cpad = cb * 32
    pixels = case.in_h * case.in_w
    ifm = random_codes(rng, case.fmt_a, (pixels, cpad))
    ifm_scales = rng.integers(scale_lo, scale_hi, size=(pixels, cb), dtype=np.uint32)
    weights = random_codes(rng, case.fmt_b, (case.taps, cpad))
    w_scales = rng.integers(scale_lo, scale_hi, size=(case.taps, cb), dtype=np.uint32)

    case.c_out = case.c_in
    case.pixel_pitch = 32 * (-(-cb * conv_block_bytes(case.fmt_a) // 32)) + 32 * slack
    case.w_pitch = 32 * (-(-cb * conv_block_bytes(case.fmt_b) // 32)) + 32 * slack
    case.ifm_scale_pitch = cb + slack
    case.w_scale_pitch = cb + 2 * slack
    case.out_pitch = 32 * (-(-case.c_in // 8)) + 32 * slack

    case.ifm_addr = alloc.take(case.pixel_pitch * pixels)
    case.w_addr = alloc.take(case.w_pitch * case.taps)
    case.ifm_scale_addr = alloc.take(case.ifm_scale_pitch * pixels, align=1)
    alloc.next += 5
    case.w_scale_addr = alloc.take(case.w_scale_pitch * case.taps, align=1)
    alloc.next += 7
    case.out_addr = alloc.take(case.out_pitch * case.m)

    for p in range(pixels):
        data = fm.pack_elements(case.fmt_a, ifm[p])
        base = case.ifm_addr + p * case.pixel_pitch
        spm.image.write(base, data)
        sbase = case.ifm_scale_addr + p * case.ifm_scale_pitch
        spm.image.write(sbase, bytes(int(s) for s in ifm_scales[p]))
    for t in range(case.taps):
        data = fm.pack_elements(case.fmt_b, weights[t])
        base = case.w_addr + t * case.w_pitch
        spm.image.write(base, data)
        sbase = case.w_scale_addr + t * case.w_scale_pitch
        spm.image.write(sbase, bytes(int(s) for s in w_scales[t]))

    # Per output pixel, channel and tap: one product block, zero when padded
    a = np.zeros((case.m, case.c_in, case.taps), dtype=np.uint32)
    a_s = np.full((case.m, case.c_in, case.taps), 127, dtype=np.uint32)
    channel_block = np.arange(case.c_in) // 32
    for oy in range(case.out_h):
        for ox in range(case.out_w):
            row = oy * case.out_w + ox
            for ky in range(case.kernel_h):
                for kx in range(case.kernel_w):
                    iy = oy * case.stride - case.pad + ky
                    ix = ox * case.stride - case.pad + kx
                    t = ky * case.kernel_w + kx
                    if 0 <= iy < case.in_h and 0 <= ix < case.in_w:
                        p = iy * case.in_w + ix
                        a[row, :, t] = ifm[p, : case.c_in]
                        a_s[row, :, t] = ifm_scales[p, channel_block]
    b = np.broadcast_to(weights[:, : case.c_in].T[None], a.shape).copy()
    b_s = np.broadcast_to(w_scales[:, channel_block].T[None], a.shape).copy()
    blocks = pe.depthwise_values(case.fmt_a, case.fmt_b, a, b, a_s, b_s)
    bits, _ = pe.accumulate(blocks)
    gemm = GemmCase(case.fmt_a, case.fmt_b, case.m, case.c_in, 32)
    gemm.out_addr = case.out_addr
    gemm.out_pitch = case.out_pitch
    return gemm, np.asarray(bits, dtype=np.uint32).reshape(case.m, case.c_in)

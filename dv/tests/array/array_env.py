"""Array engine test environment: scratchpad model, command driver, GEMM cases."""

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
from model.memory import Scratchpad

SPM_BYTES = 1 << 20
WORD_BYTES = 32
WADDR_W = 15
WORD_W = 256
CLOCK_PS = 2500
READ_LATENCY = 6
WRITE_LATENCY = 3

# Quiet cycles before a busy engine counts as hung. Every array test stays
# under 50 cycles without a handshake, K-step or done, even at 60% scratchpad
# stalls, so this bound leaves a wide margin and still stops a hang in seconds
# instead of at the wait_done limits.
QUIET_LIMIT = 2000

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


def lanes_of(value, width, count):
    """Split a flat bus into lane words, None for a lane with unknown bits."""
    bits = str(value)
    out = []
    for lane in range(count):
        field = bits[len(bits) - (lane + 1) * width : len(bits) - lane * width]
        out.append(int(field, 2) if set(field) <= {"0", "1"} else None)
    return out


class Port:
    """One scratchpad port: requests in order, responses in request order."""

    def __init__(self, name):
        self.name = name
        self.queue = deque()
        self.pending = deque()
        self.last_due = 0
        self.accepted = 0


class SpmModel:
    """Scratchpad seen through the array's ports.

    Every port is a valid/ready channel. Ready is dropped at random to stand
    for bank conflicts. A read accepted in cycle n returns in request order
    in cycle n+6 or later, and a write is committed and counted in wdone in
    cycle n+3 or later, in order, as the scratchpad section specifies.
    Reads return the word as it is when the data returns.

    With banks set, the operand ports follow the scratchpad's banks instead:
    each port queues two requests, the head of a queue competes for its bank
    from the cycle after it was taken, every bank grants one operand request
    per cycle in round robin, and the read returns 5 cycles after its grant.
    """

    BANKS = 32

    def __init__(self, dut, rng, rows, cols, stall=0.2, extra=4):
        self.dut = dut
        self.rng = rng
        self.rows = rows
        self.cols = cols
        self.stall = stall
        self.extra = extra
        self.mem = bytearray(np.random.default_rng(rng.getrandbits(32)).integers(0, 256, SPM_BYTES, dtype=np.uint8).tobytes())
        self.a_ports = [Port(f"a{i}") for i in range(rows)]
        self.b_ports = [Port(f"b{j}") for j in range(cols)]
        self.reload_port = Port("reload")
        self.drain_port = Port("drain")
        self.cycle = 0
        self.reads = []
        self.writes = []
        self.trace_reads = False
        self.first_read_cycle = None
        self.banks = False
        self.bank_next = [0] * self.BANKS
        self.bank_conflicts = 0

    def read_word(self, waddr):
        base = waddr * WORD_BYTES
        return int.from_bytes(self.mem[base : base + WORD_BYTES], "little")

    def write_word(self, waddr, mask, data):
        base = waddr * WORD_BYTES
        raw = data.to_bytes(WORD_BYTES, "little")
        for b in range(WORD_BYTES):
            if (mask >> b) & 1:
                self.mem[base + b] = raw[b]

    def _due(self, port, latency=READ_LATENCY):
        due = max(self.cycle + latency + self.rng.randint(0, self.extra), port.last_due + 1)
        port.last_due = due
        return due

    def _pop_due(self, port):
        if port.queue and port.queue[0][0] <= self.cycle:
            return port.queue.popleft()
        return None

    def _ready(self):
        return int(self.rng.random() >= self.stall)

    async def run(self):
        dut = self.dut
        rows, cols = self.rows, self.cols
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Return read data and commit writes that are due
            a_rvalid = 0
            a_rdata = 0
            for i, port in enumerate(self.a_ports):
                entry = self._pop_due(port)
                if entry is not None:
                    a_rvalid |= 1 << i
                    a_rdata |= self.read_word(entry[1]) << (WORD_W * i)
            b_rvalid = 0
            b_rdata = 0
            for j, port in enumerate(self.b_ports):
                entry = self._pop_due(port)
                if entry is not None:
                    b_rvalid |= 1 << j
                    b_rdata |= self.read_word(entry[1]) << (WORD_W * j)
            entry = self._pop_due(self.reload_port)
            dut.reload_rvalid.value = int(entry is not None)
            dut.reload_rdata.value = self.read_word(entry[1]) if entry is not None else 0
            entry = self._pop_due(self.drain_port)
            wdone = 0
            if entry is not None:
                _, waddr, mask, data = entry
                self.write_word(waddr, mask, data)
                self.writes.append((self.cycle, waddr, mask))
                wdone = 1
            dut.drain_wdone.value = wdone
            dut.a_rvalid.value = a_rvalid
            dut.a_rdata.value = a_rdata
            dut.b_rvalid.value = b_rvalid
            dut.b_rdata.value = b_rdata

            # Offer ready at random, or from the port queues of the banks
            if self.banks:
                self._grant()
                a_ready = sum(int(len(port.pending) < 2) << i for i, port in enumerate(self.a_ports))
                b_ready = sum(int(len(port.pending) < 2) << j for j, port in enumerate(self.b_ports))
            else:
                a_ready = sum(self._ready() << i for i in range(rows))
                b_ready = sum(self._ready() << j for j in range(cols))
            reload_ready = self._ready()
            drain_ready = self._ready()
            dut.a_ready.value = a_ready
            dut.b_ready.value = b_ready
            dut.reload_ready.value = reload_ready
            dut.drain_ready.value = drain_ready

            # Take the requests that meet ready, and forget every request
            # in reset, because the scratchpad is reset with the engine
            await ReadOnly()
            if not int(dut.rst_n.value):
                for port in self.a_ports + self.b_ports + [self.reload_port, self.drain_port]:
                    port.queue.clear()
                    port.pending.clear()
                    port.last_due = 0
                continue
            a_valid = int(dut.a_valid.value)
            if a_valid & a_ready:
                addrs = lanes_of(dut.a_addr.value, WADDR_W, rows)
                for i in range(rows):
                    if (a_valid & a_ready) >> i & 1:
                        assert addrs[i] is not None, f"lane a{i} read an unknown address"
                        self._take_read("a", i, self.a_ports[i], addrs[i])
            b_valid = int(dut.b_valid.value)
            if b_valid & b_ready:
                addrs = lanes_of(dut.b_addr.value, WADDR_W, cols)
                for j in range(cols):
                    if (b_valid & b_ready) >> j & 1:
                        assert addrs[j] is not None, f"lane b{j} read an unknown address"
                        self._take_read("b", j, self.b_ports[j], addrs[j])
            if int(dut.reload_valid.value) and reload_ready:
                self._take_read("reload", 0, self.reload_port, int(dut.reload_addr.value))
            if int(dut.drain_valid.value) and drain_ready:
                assert int(dut.drain_write.value) == 1, "drain port issued a read"
                port = self.drain_port
                port.queue.append(
                    (self._due(port, WRITE_LATENCY), int(dut.drain_addr.value), int(dut.drain_mask.value),
                     int(dut.drain_data.value))
                )
                port.accepted += 1

    def _grant(self):
        """Grant one queued operand read per bank, round robin over the ports."""
        ports = self.a_ports + self.b_ports
        contenders = {}
        for index, port in enumerate(ports):
            if port.pending and port.pending[0][0] < self.cycle:
                waddr = port.pending[0][1]
                bank = (waddr ^ (waddr >> 5)) & (self.BANKS - 1)
                contenders.setdefault(bank, []).append(index)
        for bank, indices in contenders.items():
            start = self.bank_next[bank]
            pick = min(indices, key=lambda i: (i - start) % len(ports))
            self.bank_next[bank] = (pick + 1) % len(ports)
            self.bank_conflicts += len(indices) - 1
            port = ports[pick]
            _, waddr = port.pending.popleft()
            due = max(self.cycle + READ_LATENCY - 1, port.last_due + 1)
            port.last_due = due
            port.queue.append((due, waddr))

    def _take_read(self, side, lane, port, waddr):
        if self.first_read_cycle is None:
            self.first_read_cycle = self.cycle
        if self.banks and side in ("a", "b"):
            port.pending.append((self.cycle, waddr))
            port.accepted += 1
            if self.trace_reads:
                self.reads.append((self.cycle, side, lane, waddr))
            return
        port.queue.append((self._due(port), waddr))
        port.accepted += 1
        if self.trace_reads:
            self.reads.append((self.cycle, side, lane, waddr))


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
        self.cycle = 0
        self.bursts = 0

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
            dut.axi_b_valid.value = int(bool(due))
            dut.axi_b_resp.value = self.responses.popleft()[1] if due else 0
            aw_ready = int(self.rng.random() >= self.stall)
            w_ready = int(self.rng.random() >= self.stall)
            dut.axi_aw_ready.value = aw_ready
            dut.axi_w_ready.value = w_ready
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
                self.responses.append((max(last + 1, self.cycle + self.rng.randint(*self.delay)), resp))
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
            spm.mem[base : base + len(data)] = data
        sbase = case.a_scale_addr + m * case.a_scale_pitch
        spm.mem[sbase : sbase + blocks] = bytes(int(s) for s in case.a_scales[m])
    for n in range(case.n):
        if not case.trans_b:
            data = fm.pack_elements(case.fmt_b, case.b_codes[n])
            base = case.b_addr + n * case.b_pitch
            spm.mem[base : base + len(data)] = data
        sbase = case.b_scale_addr + n * case.b_scale_pitch
        spm.mem[sbase : sbase + blocks] = bytes(int(s) for s in case.b_scales[n])


def write_transposed(spm, addr, pitch, codes, k):
    """Store BF16 codes (rows, K) as K stored rows of 2-byte elements."""
    for step in range(k):
        data = np.asarray(codes[:, step], dtype="<u2").tobytes()
        base = addr + step * pitch
        spm.mem[base : base + len(data)] = data


def read_c(spm, case):
    """C as FP32 bits, from the scratchpad model."""
    out = np.zeros((case.m, case.n), dtype=np.uint32)
    for m in range(case.m):
        base = case.out_addr + m * case.out_pitch
        out[m] = np.frombuffer(bytes(spm.mem[base : base + 4 * case.n]), dtype="<u4")
    return out


def expected_c(spm, case, init=None):
    """Reference result of a GEMM: the model reads the operands from the
    scratchpad image as the specification lays them out and computes C."""
    image = Scratchpad()
    image.data[:] = np.frombuffer(bytes(spm.mem), dtype=np.uint8)
    image.defined[:] = True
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

    async def start(self, spm_stall=0.2, spm_extra=4, seed=1):
        dut = self.dut
        self.rng = random.Random(seed)
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        dut.cmd_index.value = 0
        dut.cmd_desc.value = 0
        dut.abort.value = 0
        for name in ("a_ready", "b_ready", "a_rvalid", "b_rvalid", "a_rdata", "b_rdata"):
            getattr(dut, name).value = 0
        dut.reload_ready.value = 0
        dut.reload_rvalid.value = 0
        dut.reload_rdata.value = 0
        dut.drain_ready.value = 0
        dut.drain_wdone.value = 0
        for name in ("axi_aw_ready", "axi_w_ready", "axi_b_valid", "axi_b_resp"):
            getattr(dut, name).value = 0
        self.axi = AxiWriteModel(dut, self.rng)
        import cocotb

        cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
        self.spm = SpmModel(dut, self.rng, self.rows, self.cols, stall=spm_stall, extra=spm_extra)
        for _ in range(3):
            await RisingEdge(dut.clk)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)
        cocotb.start_soon(self.spm.run())
        cocotb.start_soon(self.axi.run())
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if int(dut.done_valid.value):
                self.done.append((int(dut.done_index.value), int(dut.done_error.value), self.cycle,
                                  int(dut.done_code.value), int(dut.done_fault.value),
                                  len(self.axi.responses) + len(self.axi.aws) + len(self.axi.ws)))
            self._watch()
            if int(dut.row0_valid.value):
                self.steps += 1
                if self.first_step is None:
                    self.first_step = self.cycle
                self.last_step = self.cycle
                if int(dut.row0_tile_last.value):
                    self.tile_ends.append(self.cycle)

    def _watch(self):
        """Fail when the engine makes no progress for QUIET_LIMIT cycles while
        it is busy or owes a done for a command it took."""
        dut = self.dut
        if not int(dut.rst_n.value) or int(dut.abort.value):
            self.open = 0
        else:
            self.open += (int(dut.cmd_valid.value) & int(dut.cmd_ready.value)) - int(dut.done_valid.value)
        moved = (
            not int(dut.rst_n.value)
            or int(dut.idle.value) and self.open == 0
            or int(dut.done_valid.value)
            or int(dut.row0_valid.value)
            or int(dut.cmd_valid.value) & int(dut.cmd_ready.value)
            or int(dut.a_valid.value) & int(dut.a_ready.value)
            or int(dut.b_valid.value) & int(dut.b_ready.value)
            or int(dut.reload_valid.value) & int(dut.reload_ready.value)
            or int(dut.drain_valid.value) & int(dut.drain_ready.value)
            or int(dut.drain_wdone.value)
            or int(dut.axi_aw_valid.value) & int(dut.axi_aw_ready.value)
            or int(dut.axi_w_valid.value) & int(dut.axi_w_ready.value)
            or int(dut.axi_b_valid.value) & int(dut.axi_b_ready.value)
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
        spm.mem[base : base + len(data)] = data
        sbase = case.ifm_scale_addr + p * case.ifm_scale_pitch
        spm.mem[sbase : sbase + cb] = bytes(int(s) for s in ifm_scales[p])
    for n in range(case.c_out):
        for t in range(case.taps):
            data = fm.pack_elements(case.fmt_b, weights[n, t])
            base = case.w_addr + n * case.w_pitch + t * tap_bytes
            spm.mem[base : base + len(data)] = data
        sbase = case.w_scale_addr + n * case.w_scale_pitch
        spm.mem[sbase : sbase + case.taps * cb] = bytes(int(s) for s in w_scales[n].ravel())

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
        spm.mem[base : base + len(data)] = data
        sbase = case.ifm_scale_addr + p * case.ifm_scale_pitch
        spm.mem[sbase : sbase + cb] = bytes(int(s) for s in ifm_scales[p])
    for t in range(case.taps):
        data = fm.pack_elements(case.fmt_b, weights[t])
        base = case.w_addr + t * case.w_pitch
        spm.mem[base : base + len(data)] = data
        sbase = case.w_scale_addr + t * case.w_scale_pitch
        spm.mem[sbase : sbase + cb] = bytes(int(s) for s in w_scales[t])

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

"""DMA testbench: AXI memory model, command driver and done monitor around the DMA and the AXI mux."""

import random
from collections import deque

from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model import dma as model_dma
from model import encode
from model.memory import RESP_OKAY, Scratchpad, SPM_BYTES, SystemMemory
from model.npu import Context
from tb.spm_ports import SpmPorts, lanes_value

BEAT = 64
PAGE = 4096
MAX_BEATS = 32
READ_IDS = 32
WRITE_IDS = 16
SPM_PORTS = (("spm_wr0", "write"), ("spm_rd0", "read"), ("spm_wr1", "write"), ("spm_rd1", "read"))


class AxiMemory:
    """AXI4 slave with fixed latency, reordering across IDs, stalls and error regions."""

    def __init__(self, dut, mem, rng, read_latency=400, write_latency=100,
                 ar_ready=1.0, r_stall=0.0, aw_ready=1.0, w_ready=1.0, b_stall=0.0,
                 interleave=True):
        self.dut = dut
        self.mem = mem
        self.rng = rng
        self.read_latency = read_latency
        self.write_latency = write_latency
        self.ar_ready = ar_ready
        self.r_stall = r_stall
        self.aw_ready = aw_ready
        self.w_ready = w_ready
        self.b_stall = b_stall
        self.interleave = interleave
        self.reads = []
        self.read_ids = set()
        self.r_beat = None
        self.writes = deque()
        self.write_ids = set()
        self.b_pending = []
        self.b_beat = None
        self.drive_ar_ready = 0
        self.drive_aw_ready = 0
        self.drive_w_ready = 0
        self.r_beats = 0
        self.w_beats = 0
        self.first_r = None
        self.last_r = None
        self.first_w = None
        self.last_w = None
        self.first_ar = None
        self.last_b = None
        self.max_reads = 0
        self.max_writes = 0
        self.ar_log = []
        self.aw_log = []

    def clear(self):
        """Forget every transfer, as an interconnect reset with the block would."""
        self.reads = []
        self.read_ids = set()
        self.r_beat = None
        self.writes = deque()
        self.write_ids = set()
        self.b_pending = []
        self.b_beat = None

    def _error(self, lo, hi, write):
        hit = self.mem.error_at(lo, hi, write)
        return RESP_OKAY if hit is None else hit[1]

    def idle(self):
        return not self.reads and not self.writes and not self.b_pending and self.b_beat is None

    def drive(self, cycle):
        dut = self.dut
        self.drive_ar_ready = int(self.rng.random() < self.ar_ready)
        dut.m_axi_arready.value = self.drive_ar_ready
        self.drive_aw_ready = int(self.rng.random() < self.aw_ready)
        dut.m_axi_awready.value = self.drive_aw_ready
        self.drive_w_ready = int(self.rng.random() < self.w_ready)
        dut.m_axi_wready.value = self.drive_w_ready

        # Present one due read beat and hold it until taken
        if self.r_beat is None and self.rng.random() >= self.r_stall:
            due = [burst for burst in self.reads if burst["due"] <= cycle]
            if due:
                burst = self.rng.choice(due) if self.interleave else due[0]
                beat_addr = burst["base"] + BEAT * burst["next"]
                lo = max(beat_addr, burst["addr"])
                resp = self._error(lo, beat_addr + BEAT, write=False)
                data = int.from_bytes(self.mem.read(beat_addr, BEAT), "little")
                last = burst["next"] == burst["len"]
                self.r_beat = (burst, data, resp, last)
        if self.r_beat is not None:
            burst, data, resp, last = self.r_beat
            dut.m_axi_rvalid.value = 1
            dut.m_axi_rid.value = burst["id"]
            dut.m_axi_rdata.value = data
            dut.m_axi_rresp.value = resp
            dut.m_axi_rlast.value = int(last)
        else:
            dut.m_axi_rvalid.value = 0

        # Present one due write response, in any order
        if self.b_beat is None and self.rng.random() >= self.b_stall:
            due = [entry for entry in self.b_pending if entry[0] <= cycle]
            if due:
                entry = self.rng.choice(due)
                self.b_pending.remove(entry)
                self.b_beat = entry
        if self.b_beat is not None:
            dut.m_axi_bvalid.value = 1
            dut.m_axi_bid.value = self.b_beat[1]
            dut.m_axi_bresp.value = self.b_beat[2]
        else:
            dut.m_axi_bvalid.value = 0

    def sample(self, cycle):
        dut = self.dut
        if self.drive_ar_ready and int(dut.m_axi_arvalid.value):
            self._take_ar(cycle)
        if self.r_beat is not None and int(dut.m_axi_rready.value):
            burst, _, _, last = self.r_beat
            self.r_beat = None
            burst["next"] += 1
            self.r_beats += 1
            self.first_r = cycle if self.first_r is None else self.first_r
            self.last_r = cycle
            if last:
                self.reads.remove(burst)
                self.read_ids.discard(burst["id"])
        if self.drive_aw_ready and int(dut.m_axi_awvalid.value):
            self._take_aw(cycle)
        if self.drive_w_ready and int(dut.m_axi_wvalid.value):
            self._take_w(cycle)
        if self.b_beat is not None and int(dut.m_axi_bready.value):
            self.write_ids.discard(self.b_beat[1])
            self.b_beat = None
            self.last_b = cycle

    def _check_ax(self, kind, ident, addr, length, size, burst):
        assert size == 6, f"{kind} size {size}, expected 6"
        assert burst == 1, f"{kind} burst type {burst}, expected INCR"
        assert length < MAX_BEATS, f"{kind} of {length + 1} beats"
        base = addr & ~(BEAT - 1)
        assert (base % PAGE) + BEAT * (length + 1) <= PAGE, f"{kind} at {addr:#x} crosses 4 KiB"

    def _take_ar(self, cycle):
        dut = self.dut
        ident = int(dut.m_axi_arid.value)
        addr = int(dut.m_axi_araddr.value)
        length = int(dut.m_axi_arlen.value)
        self._check_ax("AR", ident, addr, length, int(dut.m_axi_arsize.value), int(dut.m_axi_arburst.value))
        assert ident < READ_IDS, f"AR ID {ident} outside the DMA's read IDs"
        assert ident not in self.read_ids, f"AR ID {ident} reused while in flight"
        self.read_ids.add(ident)
        base = addr & ~(BEAT - 1)
        self.reads.append({"id": ident, "addr": addr, "base": base, "len": length, "next": 0,
                           "due": cycle + self.read_latency})
        self.max_reads = max(self.max_reads, len(self.reads))
        assert len(self.reads) <= READ_IDS, "more than 32 reads outstanding"
        self.first_ar = cycle if self.first_ar is None else self.first_ar
        self.ar_log.append((addr, length))

    def _take_aw(self, cycle):
        dut = self.dut
        ident = int(dut.m_axi_awid.value)
        addr = int(dut.m_axi_awaddr.value)
        length = int(dut.m_axi_awlen.value)
        self._check_ax("AW", ident, addr, length, int(dut.m_axi_awsize.value), int(dut.m_axi_awburst.value))
        assert ident < WRITE_IDS, f"AW ID {ident} outside the DMA's write IDs"
        assert ident not in self.write_ids, f"AW ID {ident} reused while in flight"
        self.write_ids.add(ident)
        assert len(self.write_ids) <= WRITE_IDS, "more than 16 writes outstanding"
        self.max_writes = max(self.max_writes, len(self.write_ids))
        self.writes.append({"id": ident, "addr": addr, "base": addr & ~(BEAT - 1), "len": length,
                            "next": 0, "resp": RESP_OKAY, "data": deque()})
        self.aw_log.append((addr, length))
        self._drain_w(cycle)

    def _take_w(self, cycle):
        dut = self.dut
        strb = int(dut.m_axi_wstrb.value)
        data = lanes_value(dut.m_axi_wdata, strb, 8, "WDATA")
        beat = (data, strb, int(dut.m_axi_wlast.value))
        self.w_beats += 1
        self.first_w = cycle if self.first_w is None else self.first_w
        self.last_w = cycle
        self.early_w = getattr(self, "early_w", deque())
        self.early_w.append(beat)
        self._drain_w(cycle)

    def _drain_w(self, cycle):
        """Apply W beats to the oldest open AW, in AW order."""
        early = getattr(self, "early_w", deque())
        while early and self.writes:
            burst = self.writes[0]
            data, strb, last = early.popleft()
            beat_addr = burst["base"] + BEAT * burst["next"]
            assert last == (burst["next"] == burst["len"]), f"WLAST wrong on beat {burst['next']}"
            lowest = burst["addr"] - beat_addr
            raw = data.to_bytes(BEAT, "little")
            for lane in range(BEAT):
                if strb >> lane & 1:
                    assert lane >= lowest, f"WSTRB lane {lane} below the burst address"
            resp = self._error(max(beat_addr, burst["addr"]), beat_addr + BEAT, write=True)
            if resp != RESP_OKAY:
                burst["resp"] = resp
            start = None
            for lane in range(BEAT + 1):
                on = lane < BEAT and strb >> lane & 1
                if on and start is None:
                    start = lane
                elif not on and start is not None:
                    self.mem.write(beat_addr + start, raw[start:lane])
                    start = None
            burst["next"] += 1
            if last:
                self.writes.popleft()
                self.b_pending.append((cycle + self.write_latency, burst["id"], burst["resp"]))


class Bench:
    """Clock, reset, command driver and done monitor around the models."""

    def __init__(self, dut, seed, axi=None, spm_stall=0.0, log=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.mem = SystemMemory()
        self.spm = Scratchpad(defined=True)
        self.axi = AxiMemory(dut, self.mem, self.rng, **(axi or {}))
        self.spm_model = SpmPorts.named(dut, SPM_PORTS, self.rng, image=self.spm, stall=spm_stall,
                                        read_jitter=3, write_jitter=4)
        self.cycle = 0
        self.commands = deque()
        self.issued = deque()
        self.dones = []
        self.abort = 0
        self.log = log

    async def start(self):
        dut = self.dut
        from cocotb import start_soon
        start_soon(Clock(dut.clk, 10, unit="ns").start())
        await self.reset(power_up=True)

    async def reset(self, cycles=3, power_up=False):
        """Assert reset for some cycles; outputs must be quiet from the first one.

        At power-up rst_n is low from time 0, so the simulator sees no falling
        edge and the flops only take their reset at the first clock edge; the
        check starts after that edge then.
        """
        dut = self.dut
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        dut.cmd_index.value = 0
        dut.cmd_desc.value = 0
        dut.abort.value = 0
        dut.m_axi_rvalid.value = 0
        dut.m_axi_bvalid.value = 0
        dut.m_axi_arready.value = 0
        dut.m_axi_awready.value = 0
        dut.m_axi_wready.value = 0
        self.spm_model.drive_idle()
        await Timer(1, unit="ns")
        for number in range(cycles):
            await ReadOnly()
            for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid", "spm_wr0_valid",
                         "spm_wr1_valid", "spm_rd0_valid", "spm_rd1_valid", "done_valid"):
                if not (power_up and number == 0):
                    assert str(getattr(dut, name).value) == "0", f"{name} not low in reset"
            self.spm_model.sample(self.cycle)
            await RisingEdge(dut.clk)
            self.cycle += 1
        self.axi.clear()
        self.commands.clear()
        self.issued.clear()
        dut.rst_n.value = 1

    def submit(self, desc, index):
        self.commands.append((desc, index))

    async def step(self):
        """Run one clock cycle of every model."""
        dut = self.dut
        self.axi.drive(self.cycle)
        self.spm_model.drive(self.cycle)
        offer = bool(self.commands)
        if offer:
            desc, index = self.commands[0]
            dut.cmd_valid.value = 1
            dut.cmd_desc.value = desc.to_int()
            dut.cmd_index.value = index
        else:
            dut.cmd_valid.value = 0
        dut.abort.value = self.abort

        await ReadOnly()
        self.axi.sample(self.cycle)
        self.spm_model.sample(self.cycle)
        if offer and int(dut.cmd_ready.value):
            self.issued.append(self.commands.popleft())
        if int(dut.done_valid.value):
            assert self.issued, "done with no descriptor issued"
            desc, index = self.issued.popleft()
            got = int(dut.done_index.value)
            assert got == index, f"done for index {got}, expected {index} (in issue order)"
            self.dones.append({"index": index, "desc": desc, "error": int(dut.done_error.value),
                               "code": int(dut.done_code.value), "fault": int(dut.done_fault.value),
                               "cycle": self.cycle})
            if is_load(desc) and not int(dut.done_error.value):
                self.check_landed(desc, index)
        idle = int(dut.idle.value)
        await RisingEdge(dut.clk)
        self.cycle += 1
        return idle

    def check_landed(self, desc, index):
        """At a load's done, its scratchpad bytes are committed and hold its source bytes."""
        lo, hi = spm_range(desc)
        late = self.spm_model.uncommitted(lo, hi)
        assert not late, (f"load {index} done with {len(late)} of its scratchpad bytes "
                          f"not yet committed, first 0x{late[0]:x}")
        for plane in range(desc.planes):
            for row in range(desc.rows):
                spm = desc.spm_addr + plane * desc.spm_plane_stride + row * desc.spm_row_stride
                mem = desc.mem_addr + plane * desc.mem_plane_stride + row * desc.mem_row_stride
                got = self.spm.read(spm, desc.bytes)
                want = bytes(self.mem.read(mem, desc.bytes))
                if got != want:
                    first = next(i for i in range(desc.bytes) if got[i] != want[i])
                    raise AssertionError(f"load {index} done before scratchpad byte "
                                         f"0x{spm + first:x} was written")

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=200000):
        """Run until every descriptor has reported done and the DMA is idle."""
        for _ in range(limit):
            idle = await self.step()
            if idle and not self.commands and not self.issued:
                return
        raise AssertionError(f"DMA did not finish within {limit} cycles "
                             f"({len(self.issued)} descriptors without done)")

    async def abort_and_wait(self, limit=20000):
        """Hold abort until the DMA reports idle, then release it."""
        self.abort = 1
        for _ in range(limit):
            idle = await self.step()
            if idle:
                break
        else:
            raise AssertionError("DMA did not go idle under abort")
        assert self.axi.idle(), "DMA went idle with AXI transfers outstanding"
        assert not self.spm_model.pending(), "DMA went idle with scratchpad requests outstanding"
        self.abort = 0
        self.commands.clear()
        self.issued.clear()
        await self.step()


def model_context(mem, spm):
    return Context(training=False, spm=spm, mem=mem, spm_bytes=SPM_BYTES)


def spec_bursts(desc):
    """AXI bursts as doc/dma.rst forms them: (first byte address, bytes)."""
    rows = []
    contiguous_rows = desc.rows == 1 or (desc.mem_row_stride == desc.bytes and
                                         desc.spm_row_stride == desc.bytes)
    if contiguous_rows:
        plane = desc.bytes * desc.rows
        starts = [(desc.mem_addr + p * desc.mem_plane_stride,
                   desc.spm_addr + p * desc.spm_plane_stride) for p in range(desc.planes)]
        contiguous_planes = desc.planes == 1 or (desc.mem_plane_stride == plane and
                                                 desc.spm_plane_stride == plane)
        if contiguous_planes:
            rows = [(desc.mem_addr, plane * desc.planes)]
        else:
            rows = [(mem, plane) for mem, _ in starts]
    else:
        for p in range(desc.planes):
            for r in range(desc.rows):
                rows.append((desc.mem_addr + p * desc.mem_plane_stride + r * desc.mem_row_stride,
                             desc.bytes))
    out = []
    for addr, length in rows:
        end = addr + length
        while addr < end:
            base = addr - addr % BEAT
            limit = min(base + MAX_BEATS * BEAT, (addr // PAGE + 1) * PAGE, end)
            out.append((addr, limit - addr))
            addr = limit
    return out


def is_load(desc):
    return desc.opcode == encode.OP_DMA_LD


def spm_range(desc):
    """Bounding scratchpad byte range [lo, hi) of a descriptor."""
    last = desc.spm_addr + (desc.planes - 1) * desc.spm_plane_stride
    last += (desc.rows - 1) * desc.spm_row_stride + desc.bytes
    return desc.spm_addr, last


def model_bursts(desc):
    """Bursts of the reference model as (first byte address, AXI len)."""
    return [(start, (end - 1) // BEAT - start // BEAT) for start, end in model_dma.burst_list(desc)]


def random_fill(mem, rng, lo, length):
    mem.write(lo, bytes(rng.getrandbits(8) for _ in range(length)))


def make_desc(load, **fields):
    cls = encode.DmaLoad if load else encode.DmaStore
    return cls(**fields)


def apply_model(desc, mem, spm):
    """Run one descriptor through the reference model on the given images."""
    ctx = model_context(mem, spm)
    model_dma.check(desc, ctx)
    model_dma.execute(desc, ctx)

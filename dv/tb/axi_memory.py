"""AXI4 system memory with latency, backpressure and error regions"""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, Event, First
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBus, AxiRam
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp

from .clocking import Cycles

BEAT_BYTES = 64
MAX_BEATS = 32
PAGE_BYTES = 4096

# Python's len() caps a sparse memory below 2^63, so tests keep addresses under 2^62
MEMORY_BYTES = 1 << 62
CACHE_MODIFIABLE_BUFFERABLE = 0b0011

# IDs the master may use on each side
READ_IDS = set(range(32)) | {32}
WRITE_IDS = set(range(16)) | {32, 33}


def lenient_int(value):
    """Integer of a sampled bus value, with X and Z bits read as 0.

    Stores of scratchpad bytes that were never written carry X in a
    four-state simulator, and the model marks those bytes undefined.
    """
    try:
        return int(value)
    except ValueError:
        return value.resolve("zeros").to_unsigned()


@dataclass(frozen=True)
class ErrorRegion:
    lo: int
    hi: int
    resp: int
    on_read: bool = True
    on_write: bool = True


@dataclass(frozen=True)
class LatencyRegion:
    lo: int
    hi: int
    read: int = None
    write: int = None


@dataclass
class MemoryConfig:
    """Timing of the memory model; every probability is per cycle."""

    read_latency: int = 0
    read_jitter: int = 0
    write_latency: int = 0
    in_order: bool = True
    ar_stall: float = 0.0
    r_stall: float = 0.0
    aw_stall: float = 0.0
    w_stall: float = 0.0
    b_stall: float = 0.0

    @classmethod
    def stalls(cls, probability, **kwargs):
        return cls(ar_stall=probability, r_stall=probability, aw_stall=probability, w_stall=probability, b_stall=probability, **kwargs)

    @classmethod
    def drawn_stalls(cls, stall, **kwargs):
        """A timing whose AR, R, AW, W and B stalls are drawn from stall() in that order, after the other fields."""
        return cls(ar_stall=stall(), r_stall=stall(), aw_stall=stall(), w_stall=stall(), b_stall=stall(), **kwargs)


@dataclass
class Burst:
    ident: int
    addr: int
    beats: int
    accept: int
    ready: int
    resp: int = AxiResp.OKAY
    strobes: list = field(default_factory=list)


def random_pause(rng, probability):
    while True:
        yield rng.random() < probability


class _ReadSide(AxiRamRead):
    """AR sink and R source with a latency queue in front of the RAM.

    Each burst becomes ready a fixed number of cycles (plus jitter) after its
    AR handshake, and its beats then go to the R source back to back, so
    many bursts overlap in flight. in_order keeps the AR order on R; with
    in_order off, any ready burst whose ID has no older burst waiting can go
    next.
    """

    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        self.pending = deque()
        self.wake = Event()
        self._respond_cr = None
        super().__init__(*args, **kwargs)
        self.ar_channel.queue_occupancy_limit = 4
        self.r_channel.queue_occupancy_limit = 2

    def _handle_reset(self, state):
        if state:
            if self._respond_cr is not None:
                self._respond_cr.cancel()
                self._respond_cr = None
            self.pending.clear()
        super()._handle_reset(state)
        if not state and self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    async def _process_read(self):
        owner = self.owner
        while True:
            ar = await self.ar_channel.recv()
            burst = owner.check_request(ar, "ar")
            config = owner.config
            latency = owner.latency(burst, write=False)
            delay = latency + (owner.rng.randint(0, config.read_jitter) if config.read_jitter else 0)
            burst.ready = burst.accept + delay
            self.pending.append(burst)
            owner.reads.append(burst)
            self.wake.set()

    def _next_burst(self, now):
        if self.owner.config.in_order:
            head = self.pending[0]
            return head if head.ready <= now else None
        blocked = set()
        ready = []
        for burst in self.pending:
            if burst.ident not in blocked and burst.ready <= now:
                ready.append(burst)
            blocked.add(burst.ident)
        return self.owner.rng.choice(ready) if ready else None

    async def _respond(self):
        owner = self.owner
        while True:
            if not self.pending:
                self.wake.clear()
                await self.wake.wait()
                continue
            now = owner.cycle()
            burst = self._next_burst(now)
            if burst is None:
                # Wake on a new burst too, which can be ready before the ones waiting. In any
                # order the pick among ready bursts depends on which wake comes first, so there
                # the wait keeps ClockCycles, whose edge order the choice was made with.
                soonest = min(item.ready for item in self.pending)
                self.wake.clear()
                count = max(1, soonest - now)
                timer = Cycles(self.clock, count, owner.period_ps) if owner.config.in_order else ClockCycles(self.clock, count)
                await First(timer, self.wake.wait())
                continue
            self.pending.remove(burst)
            for beat in range(burst.beats):
                r = self.r_channel._transaction_obj()
                r.rid = burst.ident
                r.rlast = beat == burst.beats - 1
                word = burst.addr - burst.addr % BEAT_BYTES + beat * BEAT_BYTES
                r.rresp = owner.error_resp(word, BEAT_BYTES, write=False)
                r.rdata = 0 if r.rresp != AxiResp.OKAY else int.from_bytes(self.read(word, BEAT_BYTES), "little")
                if r.rresp != AxiResp.OKAY:
                    burst.resp = r.rresp
                await self.r_channel.send(r)


class _WriteSide(AxiRamWrite):
    """AW and W sinks that commit bursts to the RAM, and a delayed B queue."""

    def __init__(self, owner, *args, **kwargs):
        self.owner = owner
        self.responses = deque()
        self.wake = Event()
        self._respond_cr = None
        super().__init__(*args, **kwargs)

    def _handle_reset(self, state):
        if state:
            if self._respond_cr is not None:
                self._respond_cr.cancel()
                self._respond_cr = None
            self.responses.clear()
        super()._handle_reset(state)
        if not state and self._respond_cr is None:
            self._respond_cr = cocotb.start_soon(self._respond())

    async def _process_write(self):
        owner = self.owner
        while True:
            aw = await self.aw_channel.recv()
            burst = owner.check_request(aw, "aw")
            base = burst.addr - burst.addr % BEAT_BYTES
            burst.resp = owner.error_resp(base, burst.beats * BEAT_BYTES, write=True)
            for beat in range(burst.beats):
                w = await self.w_channel.recv()
                last = int(w.wlast)
                if last != (beat == burst.beats - 1):
                    owner.violation(f"wlast {last} on beat {beat} of {burst.beats} at 0x{burst.addr:x}")
                data = lenient_int(w.wdata).to_bytes(BEAT_BYTES, "little")
                strobe = lenient_int(w.wstrb)
                burst.strobes.append(strobe)
                if burst.resp != AxiResp.OKAY:
                    continue
                offset = 0
                while offset < BEAT_BYTES:
                    if not strobe >> offset & 1:
                        offset += 1
                        continue
                    end = offset
                    while end < BEAT_BYTES and strobe >> end & 1:
                        end += 1
                    self.write(base + beat * BEAT_BYTES + offset, data[offset:end])
                    offset = end
            burst.ready = owner.cycle() + owner.latency(burst, write=True)
            owner.writes.append(burst)
            self.responses.append(burst)
            self.wake.set()

    def _next_burst(self, now):
        # Take the first ready response whose ID has no older one waiting.
        # With one write latency this keeps AW order.
        blocked = set()
        for burst in self.responses:
            if burst.ident not in blocked and burst.ready <= now:
                return burst
            blocked.add(burst.ident)
        return None

    async def _respond(self):
        owner = self.owner
        while True:
            if not self.responses:
                self.wake.clear()
                await self.wake.wait()
                continue
            now = owner.cycle()
            burst = self._next_burst(now)
            if burst is None:
                soonest = min(item.ready for item in self.responses)
                self.wake.clear()
                await First(Cycles(self.clock, max(1, soonest - now), owner.period_ps), self.wake.wait())
                continue
            self.responses.remove(burst)
            b = self.b_channel._transaction_obj()
            b.bid = burst.ident
            b.bresp = burst.resp
            await self.b_channel.send(b)
            owner.responses.append((owner.cycle(), burst))


class AxiMemory(AxiRam):
    """cocotbext-axi AxiRam on m_axi_* with the testbench's timing and errors.

    The RAM's own read and write processes are replaced by _ReadSide and
    _WriteSide, which add the latency queue and the error regions. Random
    backpressure comes from pause generators on all five channels. Every
    request is checked against the burst rules of the interface.
    """

    def __init__(self, dut, clock, reset, period_ps, config=None, seed=1):
        self.config = config or MemoryConfig()
        self.rng = random.Random(seed)
        self.period_ps = period_ps
        self.errors = []
        self.latencies = []
        self.reads = []
        self.writes = []
        self.responses = []
        self.violations = []
        bus = AxiBus.from_prefix(dut, "m_axi")
        self.write_if = None
        self.read_if = None
        super(AxiRam, self).__init__(MEMORY_BYTES, None)
        self.write_if = _WriteSide(self, bus.write, clock, reset, reset_active_level=False, mem=self.mem)
        self.read_if = _ReadSide(self, bus.read, clock, reset, reset_active_level=False, mem=self.mem)
        for logger in (self.write_if.log, self.read_if.log):
            logger.setLevel("WARNING")
        self.apply_stalls()

    def cycle(self):
        return int(get_sim_time("ps")) // self.period_ps

    def apply_stalls(self):
        config = self.config
        channels = (
            (self.read_if.ar_channel, config.ar_stall),
            (self.read_if.r_channel, config.r_stall),
            (self.write_if.aw_channel, config.aw_stall),
            (self.write_if.w_channel, config.w_stall),
            (self.write_if.b_channel, config.b_stall),
        )
        for channel, probability in channels:
            if probability > 0:
                channel.set_pause_generator(random_pause(random.Random(self.rng.random()), probability))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    def configure(self, config):
        self.config = config
        self.apply_stalls()

    def add_error(self, lo, hi, resp, on_read=True, on_write=True):
        """Answer accesses that touch bytes [lo, hi) with resp.

        A read gets resp on every beat that touches the region and a write
        burst gets it in its B response, and the burst writes nothing. Keep
        regions 64-byte aligned, so that a burst touches a region exactly when
        its transferred bytes do, which is how the reference model applies
        them.
        """
        self.errors.append(ErrorRegion(lo, hi, resp, on_read, on_write))

    def add_latency(self, lo, hi, read=None, write=None):
        """Give bursts whose first byte lies in [lo, hi) their own latency.

        read replaces read_latency and write replaces write_latency for
        those bursts; None keeps the configured value. The first matching
        region counts. B responses then return in ready order too, except
        that one ID keeps its order.
        """
        self.latencies.append(LatencyRegion(lo, hi, read, write))

    def latency(self, burst, write):
        for region in self.latencies:
            value = region.write if write else region.read
            if value is not None and region.lo <= burst.addr < region.hi:
                return value
        return self.config.write_latency if write else self.config.read_latency

    def error_resp(self, lo, length, write):
        hi = lo + length
        for region in self.errors:
            if (region.on_write if write else region.on_read) and lo < region.hi and region.lo < hi:
                return region.resp
        return AxiResp.OKAY

    def violation(self, text):
        self.violations.append(text)

    def check_request(self, request, side):
        """Burst of an AW or AR beat, with the interface rules checked."""
        field = lambda name: int(getattr(request, side + name))
        ident = field("id")
        addr = field("addr")
        beats = field("len") + 1
        size = field("size")
        where = f"{side} id {ident} addr 0x{addr:x} len {beats - 1}"
        if size != 6:
            self.violation(f"{where}: size {size}, not 6")
        if field("burst") != 1:
            self.violation(f"{where}: burst type {field('burst')}, not INCR")
        if beats > MAX_BEATS:
            self.violation(f"{where}: more than {MAX_BEATS} beats")
        base = addr - addr % BEAT_BYTES
        if base // PAGE_BYTES != (base + beats * BEAT_BYTES - 1) // PAGE_BYTES:
            self.violation(f"{where}: crosses a 4 KiB boundary")
        if field("lock") != 0 or field("cache") != CACHE_MODIFIABLE_BUFFERABLE or field("prot") != 0:
            self.violation(f"{where}: lock {field('lock')} cache {field('cache')} prot {field('prot')}")
        if ident not in (WRITE_IDS if side == "aw" else READ_IDS):
            self.violation(f"{where}: ID not allowed on this channel")
        now = self.cycle()
        return Burst(ident, addr, beats, now, now)

    def load(self, addr, data):
        self.write(addr, bytes(data))

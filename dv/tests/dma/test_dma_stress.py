"""DMA stress with several descriptors in flight, and aborts swept across the walk"""

import itertools
import os
import random
from collections import Counter, deque

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from dma_bench import AxiMemory, Bench, is_load, make_desc, model_context
from model import dma as model_dma
from model.memory import RESP_DECERR, RESP_SLVERR

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
MEM_BASE = 0x8000_0000
MEM_SPAN = 1 << 21
SPM_SIZE = 1 << 20
LINE = 64
IN_FLIGHT = 8
READ_CAP_MAX = 512

# Number descriptors across streams, so that a stale done of a dropped one shows as a wrong index
INDICES = itertools.count()

# Requests that may still reach the port after an abort: the DMA's own
# two-entry AR and AW queues and the two-entry channel queues of the mux
ABORT_LATE_AX = 4


def say(dut, text):
    dut._log.info(text)


class StressMemory(AxiMemory):
    """AXI memory with a random read latency per burst and a random write response latency."""

    def __init__(self, dut, mem, rng, read_max=400, write_max=200, **options):
        super().__init__(dut, mem, rng, **options)
        self.read_max = read_max
        self.write_max = write_max
        self.early_w = deque()
        self.max_read_beats = 0
        self.fixed = None
        self.ar_beats = []
        self.trips = []
        self.region = None

    def latency(self, limit):
        if self.fixed is not None:
            return self.fixed
        pick = self.rng.random()
        if pick < 0.3:
            return self.rng.randint(0, 8)
        if pick < 0.5:
            return limit
        return self.rng.randint(0, limit)

    def _take_ar(self, cycle):
        super()._take_ar(cycle)
        self.reads[-1]["due"] = cycle + self.latency(self.read_max)
        self.reads[-1]["accept"] = cycle

        # Check the read beats in flight against the largest read cap. The cap does not bind the
        # oldest descriptor with reads in flight, so the check needs a test that tells descriptors
        # apart by region.
        beats = sum(burst["len"] + 1 - burst["next"] for burst in self.reads)
        self.max_read_beats = max(self.max_read_beats, beats)
        alone = self.region is not None and len({self.region(burst["addr"]) for burst in self.reads}) == 1
        self.ar_beats.append((cycle, beats, alone))
        if self.region is not None:
            assert alone or beats <= READ_CAP_MAX, f"{beats} read beats in flight, above the read cap of {READ_CAP_MAX}"

    def sample(self, cycle):
        if self.r_beat is not None and self.r_beat[0]["next"] == 0 and int(self.dut.m_axi_rready.value):
            self.trips.append((cycle, cycle - self.r_beat[0]["accept"]))
        super().sample(cycle)

    def _drain_w(self, cycle):
        before = len(self.b_pending)
        super()._drain_w(cycle)
        for number in range(before, len(self.b_pending)):
            _, ident, resp = self.b_pending[number]
            self.b_pending[number] = (cycle + self.latency(self.write_max), ident, resp)


class AbortWatch:
    """Flags scratchpad writes, dones and descriptor takes that start while abort is held.

    The first cycle of an abort is exempt, because the DMA's outputs in that
    cycle come from flops set before it saw the abort. A write that was
    already waiting for ready then must be held, so it may complete.
    """

    PORTS = ("spm_wr0", "spm_wr1")

    def __init__(self, dut):
        self.dut = dut
        self.violations = []
        self.first_cycle_events = Counter()
        self.abort_prev = 0
        self.held = {port: False for port in self.PORTS}
        self.cycle = 0
        self.abort_cycles = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.cycle += 1
            if str(dut.rst_n.value) != "1":
                self.abort_prev = 0
                self.held = {port: False for port in self.PORTS}
                continue
            abort = int(dut.abort.value)
            events = []
            for port in self.PORTS:
                valid = int(getattr(dut, f"{port}_valid").value)
                ready = int(getattr(dut, f"{port}_ready").value)
                if abort and valid and not self.held[port]:
                    addr = int(getattr(dut, f"{port}_addr").value)
                    mask = int(getattr(dut, f"{port}_mask").value)
                    events.append(f"new write on {port} (word 0x{addr:x}, mask 0x{mask:08x})")
                self.held[port] = bool(valid and not ready)
            if abort and int(dut.done_valid.value):
                events.append("done")
            if abort and int(dut.cmd_valid.value) and int(dut.cmd_ready.value):
                events.append("descriptor taken")
            self.abort_cycles = self.abort_cycles + 1 if abort else 0
            if abort and self.abort_prev:
                for event in events:
                    self.violations.append(f"cycle {self.cycle}: {event} in cycle {self.abort_cycles} of an abort")
            elif abort:
                self.first_cycle_events.update(events)
            self.abort_prev = abort


# Descriptor shapes


def rows_of(desc, side):
    """Byte ranges (start, bytes) of every row on one side, 'spm' or 'mem'."""
    base = getattr(desc, f"{side}_addr")
    row = getattr(desc, f"{side}_row_stride")
    plane = getattr(desc, f"{side}_plane_stride")
    return [(base + p * plane + r * row, desc.bytes) for p in range(desc.planes) for r in range(desc.rows)]


def bounds(desc, side):
    starts = rows_of(desc, side)
    return min(s for s, _ in starts), max(s for s, _ in starts) + desc.bytes


def footprint(desc):
    """Bounding read and write ranges as ((side, lo, hi), ...), as the command processor keeps them."""
    spm = ("spm",) + bounds(desc, "spm")
    mem = ("mem",) + bounds(desc, "mem")
    return (mem, spm) if is_load(desc) else (spm, mem)


def conflicts(new, old):
    """True when new must wait for old: it reads what old writes, or writes what old reads or writes."""
    new_read, new_write = footprint(new)
    old_read, old_write = footprint(old)

    def meet(a, b):
        return a[0] == b[0] and a[1] < b[2] and b[1] < a[2]

    return meet(new_read, old_write) or meet(new_write, old_read) or meet(new_write, old_write)


def random_shape(rng):
    """bytes, rows, planes: tiny, medium, long or wide 3D, at a mix that keeps descriptors small on average."""
    pick = rng.random()
    if pick < 0.35:
        return rng.randint(1, 64), rng.randint(1, 3), rng.randint(1, 2)
    if pick < 0.7:
        return rng.randint(1, 700), rng.randint(1, 6), rng.randint(1, 3)
    if pick < 0.85:
        return rng.randint(4096, 40 << 10), 1, 1
    return rng.randint(200, 3000), rng.randint(2, 8), rng.randint(1, 3)


def random_stride(rng, nbytes, source):
    """A row stride: merged, gapped, or for a source overlapping."""
    pick = rng.random()
    if pick < 0.35:
        return nbytes
    if source and pick < 0.45:
        return rng.randint(0, nbytes)
    return nbytes + rng.choice([rng.randint(1, 64), rng.randint(1, 5000)])


def random_desc(rng, load):
    nbytes, rows, planes = random_shape(rng)
    merged = rng.random() < 0.3
    spm_row = nbytes if merged else random_stride(rng, nbytes, source=not load)
    mem_row = nbytes if merged else random_stride(rng, nbytes, source=load)
    if rows == 1 and rng.random() < 0.5:
        spm_row = mem_row = 0
    spm_plane_min = (rows - 1) * spm_row + nbytes
    mem_plane_min = (rows - 1) * mem_row + nbytes
    plane_merge = merged and rng.random() < 0.5
    spm_plane = spm_plane_min if plane_merge else spm_plane_min + rng.choice([0, rng.randint(1, 4000)])
    mem_plane = mem_plane_min if plane_merge else mem_plane_min + rng.choice([0, rng.randint(1, 4000)])
    if not load and not plane_merge and rng.random() < 0.2:
        spm_plane = rng.randint(0, spm_plane)
    if load and not plane_merge and rng.random() < 0.2:
        mem_plane = rng.randint(0, mem_plane)
    spm_span = (planes - 1) * spm_plane + (rows - 1) * spm_row + nbytes
    mem_span = (planes - 1) * mem_plane + (rows - 1) * mem_row + nbytes
    if spm_span > SPM_SIZE // 4 or mem_span > MEM_SPAN // 4:
        return random_desc(rng, load)
    return make_desc(load, mem_addr=MEM_BASE + rng.randint(0, MEM_SPAN - mem_span), spm_addr=rng.randint(0, SPM_SIZE - spm_span),
                     bytes=nbytes, rows=rows, planes=planes, mem_row_stride=mem_row, spm_row_stride=spm_row,
                     mem_plane_stride=mem_plane, spm_plane_stride=spm_plane)


def describe(desc):
    kind = "LD" if is_load(desc) else "ST"
    return (f"{kind} mem 0x{desc.mem_addr:x} spm 0x{desc.spm_addr:x} {desc.planes}x{desc.rows}x{desc.bytes} "
            f"strides mem {desc.mem_row_stride}/{desc.mem_plane_stride} spm {desc.spm_row_stride}/{desc.spm_plane_stride}")


# Expected images


class Expect:
    """The model's images of scratchpad and memory, with undefined bytes where aborts leave them."""

    def __init__(self, bench):
        self.bench = bench
        self.mem = bench.mem.copy()
        self.spm = bench.spm.copy()

    def retire(self, desc):
        ctx = model_context(self.mem, self.spm)
        model_dma.check(desc, ctx)
        model_dma.execute(desc, ctx)

    def faults(self, desc):
        return model_dma.faults(desc, model_context(self.mem, self.spm))

    def drop(self, desc):
        """Mark the destination of an aborted or failed descriptor undefined."""
        if is_load(desc):
            for start, length in rows_of(desc, "spm"):
                self.spm.undefine(start, length)
        else:
            for start, length in rows_of(desc, "mem"):
                self.mem.undefine(start, length)

    def compare(self, label):
        bench = self.bench
        defined = self.spm.defined
        diff = (defined & (bench.spm.data != self.spm.data)).nonzero()[0]
        assert diff.size == 0, (f"{label}: scratchpad differs from the model at {diff.size} bytes, first 0x{diff[0]:x} "
                                f"seen {bench.spm.data[diff[0]]:#x} expected {self.spm.data[diff[0]]:#x}")
        for number in sorted(set(bench.mem.pages) | set(self.mem.pages)):
            base = number * 4096
            seen = bench.mem.read(base, 4096)
            want = self.mem.read(base, 4096)
            if seen == want:
                continue
            mask = self.mem.defined_mask(base, 4096)
            bad = [i for i in range(4096) if mask[i] and seen[i] != want[i]]
            assert not bad, (f"{label}: memory differs from the model at {len(bad)} bytes, first 0x{base + bad[0]:x} "
                             f"seen {seen[bad[0]]:#x} expected {want[bad[0]]:#x}")
        return int(defined.sum())


# Stream driver


class Stream:
    """Offers descriptors as the command processor's queue would, and follows their dones."""

    def __init__(self, bench, expect, watch):
        self.bench = bench
        self.expect = expect
        self.watch = watch
        self.pending = []
        self.offered = []
        self.max_in_flight = 0
        self.error_done = None
        self.dones_seen = len(bench.dones)
        self.ar_want = Counter()
        self.ar_loads = []
        self.aw_want = []

    def add(self, descs):
        self.pending.extend(descs)

    def in_flight(self):
        return [desc for desc, _ in self.bench.issued] + [desc for desc, _ in self.bench.commands]

    def offer(self):
        """Hand the next descriptor to the bench when no earlier one in flight conflicts with it."""
        bench = self.bench
        if not self.pending or bench.commands or self.error_done is not None or bench.abort:
            return
        desc = self.pending[0]
        if any(conflicts(desc, old) for old in self.in_flight()):
            return
        self.pending.pop(0)
        index = next(INDICES) & 0xFFFF
        self.offered.append(index)
        bench.submit(desc, index)

    def follow(self):
        """Check each new done against the model, in issue order."""
        bench = self.bench
        self.max_in_flight = max(self.max_in_flight, len(bench.issued))
        assert len(bench.issued) <= IN_FLIGHT, f"{len(bench.issued)} descriptors taken without done"
        while self.dones_seen < len(bench.dones):
            done = bench.dones[self.dones_seen]
            self.dones_seen += 1
            desc = done["desc"]
            if self.error_done is not None:
                first = self.error_done
                raise AssertionError(f"done for index {done['index']} (error {done['error']}, code {done['code']:#x}, "
                                     f"model faults [{fmt_faults(self.expect.faults(desc))}], {describe(desc)}) in cycle "
                                     f"{done['cycle']}, after the error done of index {first['index']} (code {first['code']:#x} "
                                     f"at 0x{first['fault']:x}, cycle {first['cycle']}, {describe(first['desc'])})")
            allowed = self.expect.faults(desc)
            if allowed:
                seen = (done["code"], done["fault"])
                assert done["error"], f"index {done['index']} done without error; the model fails it with {fmt_faults(allowed)}"
                assert seen in allowed, (f"index {done['index']}: code {done['code']:#x} fault 0x{done['fault']:x}, "
                                         f"the model allows {fmt_faults(allowed)}")
                self.expect.drop(desc)
                self.error_done = done
                self.error_ax = (len(bench.axi.ar_log), len(bench.axi.aw_log))
            else:
                assert not done["error"], (f"index {done['index']} done with error {done['code']:#x} at 0x{done['fault']:x}, "
                                           f"the model has none ({describe(desc)})")
                self.expect.retire(desc)
                bursts = model_dma.burst_list(desc)
                if is_load(desc):
                    self.ar_loads.append([(start, (end - 1) // LINE - start // LINE) for start, end in bursts])
                    self.ar_want.update(self.ar_loads[-1])
                else:
                    self.aw_want.extend((start, (end - 1) // LINE - start // LINE) for start, end in bursts)

    async def step(self):
        self.offer()
        await self.bench.step()
        self.follow()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def finish(self, limit=100_000):
        bench = self.bench
        for _ in range(limit):
            await self.step()
            if not self.pending and not bench.commands and not bench.issued:
                for _ in range(4):
                    await self.step()
                return
            if self.error_done is not None:
                return
        raise AssertionError(f"stream did not finish within {limit} cycles: {len(bench.issued)} without done, "
                             f"{len(self.pending)} not offered")

    async def abort(self, label, limit=40_000):
        """Abort, wait for idle, and drop every descriptor that has not reported done."""
        bench = self.bench
        known = len(self.watch.violations)
        bench.abort = 1
        await bench.step()
        self.follow()
        ars, aws = len(bench.axi.ar_log), len(bench.axi.aw_log)
        for count in range(limit):
            idle = await bench.step()
            self.follow()
            if idle:
                break
        else:
            raise AssertionError(f"{label}: DMA not idle {limit} cycles into the abort")
        late_ar = len(bench.axi.ar_log) - ars
        late_aw = len(bench.axi.aw_log) - aws
        assert late_ar <= ABORT_LATE_AX and late_aw <= ABORT_LATE_AX, f"{label}: {late_ar} AR and {late_aw} AW issued under abort"
        assert bench.axi.idle(), f"{label}: DMA idle with AXI transfers outstanding"
        assert not bench.axi.early_w, f"{label}: {len(bench.axi.early_w)} W beats with no AW"
        assert not bench.spm_model.pending(), f"{label}: DMA idle with scratchpad requests outstanding"
        dropped = [desc for desc, _ in bench.issued]
        for desc in dropped:
            self.expect.drop(desc)
        for violation in self.watch.violations[known:]:
            say(bench.dut, f"{label}: {violation}; in flight {'; '.join(map(describe, dropped))}")
        bench.abort = 0
        bench.commands.clear()
        bench.issued.clear()
        self.pending.clear()
        self.error_done = None
        await bench.step()
        self.follow()
        return count, len(dropped), late_ar, late_aw


def fmt_faults(faults):
    return ", ".join(f"({code:#x}, 0x{addr:x})" for code, addr in faults)


def make_bench(dut, seed, axi, spm_stall, read_max, write_max):
    bench = Bench(dut, seed, axi=axi, spm_stall=spm_stall)
    bench.axi = StressMemory(dut, bench.mem, bench.rng, read_max=read_max, write_max=write_max, **axi)
    return bench


def fill(bench, rng):
    bench.mem.write(MEM_BASE - 8192, rng.randbytes(MEM_SPAN + 16384))
    bench.spm.data[:] = np.frombuffer(rng.randbytes(SPM_SIZE), dtype=np.uint8)


def check_bursts(stream, ar_from, aw_from, label):
    """Every clean load's bursts went out on AR in its walk order, and the stores' on AW in store order, as the model cuts them."""
    axi = stream.bench.axi
    ar_seen = Counter(axi.ar_log[ar_from:])
    assert ar_seen == stream.ar_want, (f"{label}: AR bursts differ from the model: extra {list((ar_seen - stream.ar_want).items())[:4]}, "
                                       f"missing {list((stream.ar_want - ar_seen).items())[:4]}")

    # Check each load's bursts went out in its own walk order
    ar_log = axi.ar_log[ar_from:]
    for number, bursts in enumerate(stream.ar_loads):
        position = 0
        for burst in bursts:
            while position < len(ar_log) and ar_log[position] != burst:
                position += 1
            assert position < len(ar_log), (f"{label}: the bursts of load {number} did not go out in walk order, "
                                            f"(0x{burst[0]:x}, len {burst[1]}) is out of place")
            position += 1

    aw_seen = axi.aw_log[aw_from:]
    for number, (seen, want) in enumerate(zip(aw_seen, stream.aw_want)):
        assert seen == want, (f"{label}: AW {number} is (0x{seen[0]:x}, len {seen[1]}), "
                              f"the model's store order has (0x{want[0]:x}, len {want[1]})")
    assert len(aw_seen) == len(stream.aw_want), f"{label}: {len(aw_seen)} AW bursts, the model has {len(stream.aw_want)}"


def place_error(bench, expect, rng, desc):
    """Make one beat line of a random burst of desc answer with SLVERR or DECERR."""
    start, end = rng.choice(model_dma.burst_list(desc))
    line = rng.randrange(start // LINE, (end - 1) // LINE + 1) * LINE
    resp = rng.choice([RESP_SLVERR, RESP_DECERR])
    load = is_load(desc)
    for mem in (bench.mem, expect.mem):
        mem.add_error(line, line + LINE, resp=resp, on_read=load, on_write=not load)
    return line, resp


ROUND_KINDS = ("clean", "clean", "error", "abort")


@cocotb.test()
async def stress(dut):
    """Random 3D loads and stores, up to 8 in flight, random latency and stalls, errors and aborts."""
    rng = random.Random(SEED)
    axi = {"read_latency": 0, "write_latency": 0, "ar_ready": 0.8, "r_stall": 0.25, "aw_ready": 0.8,
           "w_ready": 0.8, "b_stall": 0.3, "interleave": True}
    bench = make_bench(dut, SEED, axi, spm_stall=0.2, read_max=400, write_max=200)
    await bench.start()
    fill(bench, rng)
    watch = AbortWatch(dut)
    watch.start()
    expect = Expect(bench)
    rounds = int(os.environ.get("DMA_STRESS_ROUNDS", "24"))
    totals = Counter()
    for number in range(rounds):
        kind = ROUND_KINDS[number % len(ROUND_KINDS)] if number else "clean"
        stream = Stream(bench, expect, watch)
        load_share = rng.choice([0.2, 0.5, 0.8])
        descs = [random_desc(rng, rng.random() < load_share) for _ in range(rng.randint(12, 24))]
        stream.add(descs)
        ar_from, aw_from = len(bench.axi.ar_log), len(bench.axi.aw_log)
        start = bench.cycle
        label = f"round {number} ({kind})"
        say(dut, f"{label}: {len(descs)} descriptors, {sum(is_load(d) for d in descs)} loads, "
                 f"{sum(d.bytes * d.rows * d.planes for d in descs)} bytes")

        # Run the stream to its end, to its error done, or to an abort at a random cycle
        if kind == "clean":
            await stream.finish()
            check_bursts(stream, ar_from, aw_from, label)
            outcome = f"{len(descs)} done, AR and AW bursts match the model"
        elif kind == "error":
            victim = rng.randint(0, len(descs) - 1)
            line, resp = place_error(bench, expect, rng, descs[victim])
            await stream.finish()
            assert stream.error_done is not None, f"{label}: no done with an error (line 0x{line:x} of descriptor {victim})"
            done = stream.error_done
            failed = stream.offered.index(done["index"])

            # Hold a clean descriptor at the port, which the halted DMA must not take
            spare = make_desc(True, mem_addr=MEM_BASE, spm_addr=0, bytes=64)
            if not bench.commands:
                bench.submit(spare, 0xFFFF)
            waiting = len(bench.commands)
            await stream.run(rng.randint(8, 40))
            assert len(bench.commands) == waiting, f"{label}: descriptor taken after the error done"

            # Check that nothing issued after the error done, since every earlier descriptor has retired by then
            late = (len(bench.axi.ar_log) - stream.error_ax[0], len(bench.axi.aw_log) - stream.error_ax[1])
            assert late == (0, 0), f"{label}: {late[0]} AR and {late[1]} AW issued after the error done"
            cycles, dropped, late_ar, late_aw = await stream.abort(label)
            outcome = (f"{'SLVERR' if resp == RESP_SLVERR else 'DECERR'} on line 0x{line:x} of descriptor {victim}; "
                       f"descriptor {failed} failed with {done['code']:#x} at 0x{done['fault']:x}, "
                       f"{dropped} dropped, idle {cycles} cycles into the abort")
            for mem in (bench.mem, expect.mem):
                mem.errors.clear()
        else:
            await stream.run(rng.randint(20, 3000))
            dones = len(bench.dones)
            cycles, dropped, late_ar, late_aw = await stream.abort(label)
            outcome = (f"aborted after {dones} dones with {dropped} in flight, idle {cycles} cycles later, "
                       f"{late_ar} AR and {late_aw} AW after the abort")
        # Compare every defined byte of both images with the model
        used = expect.compare(label)
        totals[kind] += 1
        say(dut, f"{label}: {outcome}; {bench.cycle - start} cycles, up to {stream.max_in_flight} in flight, "
                 f"{used} defined scratchpad bytes match")
    assert not watch.violations, ("abort rules broken, although every image, done and burst matched the model: "
                                  + "; ".join(watch.violations[:6]))
    axi_state = bench.axi
    say(dut, f"{rounds} rounds {dict(totals)}, up to {axi_state.max_reads} reads ({axi_state.max_read_beats} beats) and "
             f"{axi_state.max_writes} writes outstanding, first-cycle abort events {dict(watch.first_cycle_events)}")


@cocotb.test()
async def abort_walk(dut):
    """Abort swept cycle by cycle across the start of a 3D strided descriptor, behind 0 to 2 others."""
    rng = random.Random(SEED)
    axi = {"read_latency": 0, "write_latency": 0, "r_stall": 0.1, "b_stall": 0.1, "interleave": True}
    bench = make_bench(dut, SEED, axi, spm_stall=0.1, read_max=30, write_max=20)
    await bench.start()
    fill(bench, rng)
    watch = AbortWatch(dut)
    watch.start()
    expect = Expect(bench)
    delays = int(os.environ.get("DMA_ABORT_DELAYS", "24"))
    trials = 0
    for ahead in range(3):
        for load in (True, False):
            for delay in range(delays):
                slot = trials % 16
                label = f"{ahead} ahead, {'load' if load else 'store'}, abort {delay} cycles after the offer"
                stream = Stream(bench, expect, watch)
                descs = [make_desc(rng.random() < 0.5, mem_addr=MEM_BASE + 0x40000 + slot * 0x8000 + 0x1000 * number + rng.randint(0, 63),
                                   spm_addr=0x40000 + slot * 0x8000 + 0x1000 * number + rng.randint(0, 63), bytes=rng.randint(1, 700))
                         for number in range(ahead)]
                descs.append(make_desc(load, mem_addr=MEM_BASE + slot * 0x4000 + rng.randint(0, 63), spm_addr=slot * 0x4000 + rng.randint(0, 63),
                                       bytes=rng.randint(20, 90), rows=3, planes=2, mem_row_stride=256 + rng.randint(0, 40),
                                       mem_plane_stride=2048 + rng.randint(0, 40), spm_row_stride=128 + rng.randint(0, 30),
                                       spm_plane_stride=1024 + rng.randint(0, 30)))
                # Abort a given number of cycles after the first offer
                stream.add(descs)
                await stream.step()
                await stream.run(delay)
                await stream.abort(label)
                expect.compare(label)

                # Run the next job: a load and a store on the same ranges, which must match the model
                stream = Stream(bench, expect, watch)
                target = descs[-1]
                stream.add([make_desc(True, mem_addr=MEM_BASE + 0x100000 + slot * 0x1000 + rng.randint(0, 63),
                                      spm_addr=target.spm_addr, bytes=rng.randint(1, 400)),
                            make_desc(False, mem_addr=target.mem_addr, spm_addr=0x80000 + slot * 0x1000 + rng.randint(0, 63),
                                      bytes=rng.randint(1, 400))])
                await stream.finish()
                expect.compare(f"{label}, next job")
                trials += 1
        say(dut, f"{ahead} descriptors ahead: aborts at {delays} delays for a load and a store, next jobs match the model")
    assert not watch.violations, ("abort rules broken, although every image and next job matched the model: "
                                  + "; ".join(watch.violations[:6]))
    say(dut, f"{trials} aborts, first-cycle abort events {dict(watch.first_cycle_events)}")


# The DMA times its trips from its own AR to its own first R beat, through the
# mux's channel queues, so a trip can exceed the memory's latency by a few cycles
TRIP_SLACK = 32

# The cap settles a margin above the mid-point of the shortest and longest trip
# of each group, and a backlog in the memory lengthens the longest trip, so at a
# fixed latency the beats in flight settle within twice the margin above it.
# Each group halves the distance from there.
READ_CAP_MARGIN = 64


@cocotb.test()
async def read_cap(dut):
    """Read beats in flight follow the memory's latency down and back up, with the data checked."""
    rng = random.Random(SEED)
    axi = {"read_latency": 0, "write_latency": 0, "interleave": True}
    bench = make_bench(dut, SEED, axi, spm_stall=0.0, read_max=0, write_max=0)
    await bench.start()
    fill(bench, rng)
    watch = AbortWatch(dut)
    watch.start()
    expect = Expect(bench)
    memory = bench.axi

    # Place each descriptor in its own 8 KiB region, so that the memory sees which bursts share one
    memory.region = lambda addr: addr >> 13
    count = 160
    for number, latency in enumerate((60, 400, 150, 400)):
        memory.fixed = latency
        stream = Stream(bench, expect, watch)
        stream.add([make_desc(True, mem_addr=MEM_BASE + (((number * count + index) << 13) % MEM_SPAN) + rng.randint(0, 63),
                              spm_addr=((index << 13) % SPM_SIZE) + rng.randint(0, 63), bytes=4096)
                    for index in range(count)])
        first = len(memory.ar_log)
        start = bench.cycle
        await stream.finish()
        expect.compare(f"latency {latency}")

        # Check the bursts of the last quarter that share the memory with an older descriptor
        ceiling = min(READ_CAP_MAX, latency + 2 * READ_CAP_MARGIN + TRIP_SLACK)
        entries = memory.ar_beats[first:]
        late = entries[len(entries) * 3 // 4:]
        settled = [beats for _, beats, alone in late if not alone]
        peak = max(beats for _, beats, _ in entries)
        late_peak = max(settled, default=0)
        trips = [trip for cycle, trip in memory.trips if cycle >= start]
        say(dut, f"latency {latency}: {len(entries)} bursts in {bench.cycle - start} cycles, up to {peak} "
                 f"read beats in flight, {late_peak} in the last quarter (ceiling {ceiling}), trips at the port "
                 f"{min(trips)} to {max(trips)} cycles")
        assert settled, f"latency {latency}: no burst behind an older descriptor in the last quarter"
        assert late_peak <= ceiling, (f"latency {latency}: {late_peak} read beats in flight, "
                                      f"above the latency plus twice the margin")

        # Check the cap has risen again when the latency has grown
        if latency == 400:
            assert late_peak >= 400, f"latency 400: at most {late_peak} read beats in flight in the last quarter"
    assert not watch.violations, "; ".join(watch.violations[:6])

"""Result store errors swept across the array queue, and the retirement they delay"""

import time
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model.errors import ERR_OUT_WR_DECERR, ERR_OUT_WR_SLVERR, STATUS_ABORTED, STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.clocking import next_active
from tb.env import Env, TestFailure, dma_load
from tb.operands import make_operand
from tb.sem_monitor import find_instance
from tb.timing import JobAreas, clear_error_report, find_all, known, raise_failures, retired, sweep_part

RING_BASE = 0x0100_0000
RING_ENTRIES = 1024
RECORDS = 0x0200_0000
SOURCE = 0x7000_0000
AREAS = 0x9000_0000
AREA_BYTES = 0x2000
DRAIN_ID = 33
RECORD_ID = 32

WRITE_LATENCY = 4
HOLD_LATENCY = 200
FMT = fm.FMT_E4M3

# Scratchpad places of the operands, loaded once
SPM_A = 0x0000
SPM_A_SCALES = 0x1800
SPM_B = 0x1900
SPM_B_SCALES = 0x1A00
SPM_IFM = 0x1C00
SPM_IFM_SCALES = 0x1E00
SPM_W = 0x2000
SPM_W_SCALES = 0x2500
SPM_DW_IFM = 0x2600
SPM_DW_IFM_SCALES = 0x2800
SPM_DW_W = 0x2900
SPM_DW_W_SCALES = 0x2A80
SPM_OUT = 0x3000
SCALES = {SPM_A: SPM_A_SCALES, SPM_B: SPM_B_SCALES, SPM_IFM: SPM_IFM_SCALES, SPM_W: SPM_W_SCALES, SPM_DW_IFM: SPM_DW_IFM_SCALES,
          SPM_DW_W: SPM_DW_W_SCALES}

A_ROWS = 48
B_ROWS = 2
K = 128
PIXELS = 16
CONV_IN = 32
CONV_OUT = 4
DW_CHANNELS = 4
TAPS = 9
BLOCKS = K // 32
PITCH = model_gemm.row_read_bytes(FMT, K)

# Windows of error offsets around each event, and the offsets that must be hit
SPAN = 9
NEEDED = 8
QUEUE_OFFSETS = range(-1, 15)
QUEUE_NEEDED = range(1, 13)

# Cycles from the B handshake of a store error until its address is known,
# and the most that the error can delay its descriptor's retirement
FAULT_KNOWN = 6
FAULT_DELAY = 4


@dataclass
class Store:
    """One array descriptor that stores to memory, with its result rows in store order."""

    desc: object
    rows: list
    label: str


@dataclass
class Trace:
    aw: list = field(default_factory=list)
    b: list = field(default_factory=list)
    takes: list = field(default_factory=list)
    aborts: list = field(default_factory=list)
    late: list = field(default_factory=list)


class Probe:
    """AW and B handshakes at the ports, and the array's command takes, abort and new stores at its own ports."""

    def __init__(self, env):
        self.env = env
        self.trace = Trace()
        self.checker = find_instance(env.dut, "u_dv_array_checker")
        if self.checker is None:
            raise TestFailure("array checker instance not found, so takes and the abort cannot be timed")
        cocotb.start_soon(self._watch())

    def begin(self):
        self.trace = Trace()
        return self.trace

    async def _watch(self):
        dut, checker = self.env.dut, self.checker
        aw_valid, aw_ready, aw_id, aw_addr = dut.m_axi_awvalid, dut.m_axi_awready, dut.m_axi_awid, dut.m_axi_awaddr
        b_valid, b_ready, b_id, b_resp = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid, dut.m_axi_bresp
        take_valid, take_ready = checker.cmd_array_cmd_valid, checker.array_cmd_cmd_ready
        abort_signal = checker.cmd_array_abort
        store_valid, store_ready = checker.array_mux_aw_valid, checker.mux_array_aw_ready
        watched = (aw_valid, b_valid, take_valid, abort_signal, store_valid)
        abort_before = False
        waiting = False
        await FallingEdge(dut.clk)
        while True:
            cycle = self.env.cycle()
            trace = self.trace

            # Log the port handshakes
            aw = known(aw_valid)
            if aw and known(aw_ready):
                trace.aw.append((cycle, known(aw_id), known(aw_addr)))
            b = known(b_valid)
            if b and known(b_ready):
                trace.b.append((cycle, known(b_id), known(b_resp)))

            # Log the engine's takes and abort
            take = known(take_valid)
            if take and known(take_ready):
                trace.takes.append(cycle)
            abort = known(abort_signal)
            if abort and not abort_before:
                trace.aborts.append(cycle)

            # A store request that was not waiting for ready is new, and none may follow a cycle of abort
            valid = known(store_valid)
            if valid and not waiting and abort_before:
                trace.late.append(cycle)
            waiting = valid and not known(store_ready)
            abort_before = bool(abort)

            # Sleep through idle cycles, in which no handshake, take, abort or store can be seen
            if aw or b or take or abort or valid:
                await FallingEdge(dut.clk)
            else:
                await next_active(dut.clk, watched)


def row_stores(base, pitch, rows, cols, env, panel=1):
    """(address, strobe) of every result row in store order."""
    out = []
    for row, first, count in model_gemm.tile_rows(rows, cols, panel, env.rows, env.cols):
        addr = base + row * pitch + 4 * first
        out.append((addr, ((1 << 4 * count) - 1) << addr % 64))
    return out


class Sweep(JobAreas):
    def __init__(self, env, model, ring, rng):
        super().__init__(env, model, ring, RECORDS, AREAS, AREA_BYTES, rng)

    def area(self):
        """A fresh 8 KiB of system memory filled with random bytes, so that any stray store shows."""
        base = super().area()
        self.env.load(self.model, base, self.rng.integers(0, 256, AREA_BYTES, dtype=np.uint8).tobytes())
        return base

    def setup_job(self):
        """Load every operand the array descriptors read."""
        env, rng = self.env, self.rng
        pieces = []
        for addr, rows, k in ((SPM_A, A_ROWS, K), (SPM_B, B_ROWS, K), (SPM_IFM, PIXELS, CONV_IN), (SPM_W, CONV_OUT * TAPS, CONV_IN),
                              (SPM_DW_IFM, PIXELS, DW_CHANNELS), (SPM_DW_W, TAPS, DW_CHANNELS)):
            operand = make_operand(rng, FMT, rows, k)
            pieces.append((addr, operand.element_bytes()))
            pieces.append((SCALES[addr], operand.scale_bytes()))
        body = []
        for number, (spm_addr, data) in enumerate(pieces):
            src = SOURCE + number * 0x2000 + 5
            env.load(self.model, src, data)
            body.append(dma_load(src, spm_addr, len(data)))
        job_id, record = self.next_job()
        self.ring.add_job(job_id, body, record)

    def gemm(self, base, m, first_row=0, pitch=64):
        env = self.env
        desc = enc.Gemm(fmt_a=FMT, fmt_b=FMT, out_kind=enc.OUT_MEM, m=m, n=B_ROWS, k=K, a_addr=SPM_A + first_row * PITCH,
                        a_scale_addr=SPM_A_SCALES + first_row * BLOCKS, b_addr=SPM_B, b_scale_addr=SPM_B_SCALES, out_addr=SPM_OUT,
                        a_pitch=PITCH, b_pitch=PITCH, out_pitch=pitch, a_scale_pitch=BLOCKS, b_scale_pitch=BLOCKS, out_mem_addr=base)
        return Store(desc, row_stores(base, pitch, m, B_ROWS, env), f"GEMM M={m}")

    def conv(self, base):
        desc = enc.Conv(fmt_a=FMT, fmt_b=FMT, out_kind=1, kernel_h_m1=2, kernel_w_m1=2, pad=1, c_in=CONV_IN, c_out=CONV_OUT, in_h=4, in_w=4,
                        out_h=4, out_w=4, ifm_addr=SPM_IFM, ifm_scale_addr=SPM_IFM_SCALES, w_addr=SPM_W, w_scale_addr=SPM_W_SCALES,
                        out_addr=SPM_OUT, pixel_pitch=32, w_pitch=TAPS * 32, out_pitch=32, ifm_scale_pitch=1, w_scale_pitch=TAPS,
                        out_mem_addr=base)
        return Store(desc, row_stores(base, 32, PIXELS, CONV_OUT, self.env), "CONV 3x3")

    def dwconv(self, base):
        desc = enc.DwConv(fmt_a=FMT, fmt_b=FMT, out_kind=1, kernel_h_m1=2, kernel_w_m1=2, pad=1, c_in=DW_CHANNELS, c_out=DW_CHANNELS, in_h=4,
                          in_w=4, out_h=4, out_w=4, ifm_addr=SPM_DW_IFM, ifm_scale_addr=SPM_DW_IFM_SCALES, w_addr=SPM_DW_W,
                          w_scale_addr=SPM_DW_W_SCALES, out_addr=SPM_OUT, pixel_pitch=32, w_pitch=32, out_pitch=32, ifm_scale_pitch=1,
                          w_scale_pitch=1, out_mem_addr=base)
        return Store(desc, row_stores(base, 32, PIXELS, DW_CHANNELS, self.env), "DWCONV 3x3")

    def take_shape(self, base):
        """A long GEMM, a CONV, a DWCONV, and a GEMM whose result overlaps the first GEMM's and the bytes after it.

        The last one conflicts with the first, so it may not start before
        the first retires, and the abort comes with that retirement. The
        model therefore keeps its bytes past the first GEMM's result.
        """
        first = self.gemm(base, A_ROWS)
        stores = [first, self.conv(base + 0x1000), self.dwconv(base + 0x1200)]
        blocked = self.gemm(base + (A_ROWS - 2) * 64, 4)
        blocked.label += " overlapping the first"
        return stores, [blocked]

    def queue_shape(self, base, last_rows):
        """Seven short GEMMs, the second holding its last B response, so that the retire queue fills behind it."""
        stores = [self.gemm(base + 0x100 * number, last_rows if number == 2 else 2, first_row=number) for number in range(7)]
        return stores, []

    def add_job(self, stores, blocked):
        job_id, record = self.next_job()
        self.ring.add_job(job_id, [store.desc for store in stores + blocked], record)
        return job_id, record

    def clean_job(self):
        base = self.area()
        stores = [self.gemm(base, 8, first_row=5), self.conv(base + 0x400)]
        job_id, record = self.next_job()
        self.ring.add_job(job_id, [store.desc for store in stores], record)
        return job_id, base, stores


def drain_writes(env, writes, lo, hi):
    """(address, strobe) of the result bursts in [lo, hi), in AW order."""
    seen = []
    for burst in writes:
        if burst.ident != DRAIN_ID or not lo <= burst.addr < hi:
            continue
        if burst.beats != 1 or len(burst.strobes) != 1:
            raise TestFailure(f"result burst at 0x{burst.addr:x} has {burst.beats} beats")
        seen.append((burst.addr, burst.strobes[0]))
    return seen


def pair_stores(trace):
    """(AW cycle, address, B cycle, resp) of every result store, pairing AW and B of the drain's ID in order."""
    aws = [(cycle, addr) for cycle, ident, addr in trace.aw if ident == DRAIN_ID]
    bs = [(cycle, resp) for cycle, ident, resp in trace.b if ident == DRAIN_ID]
    return [(aw[0], aw[1], b[0] if b else None, b[1] if b else None) for aw, b in zip(aws, bs + [None] * (len(aws) - len(bs)))]


def first_seen(pairs):
    """A dict of the first value of each key; the blocked GEMM stores to addresses of the first one."""
    out = {}
    for key, value in pairs:
        out.setdefault(key, value)
    return out


def check_failing_job(env, trace, writes, base, stores, blocked, failing, record):
    """Port and engine checks where the model leaves the aborted job's bytes undefined: (problems, event cycles)."""
    problems = []
    ordered = stores + blocked
    expected = [row for store in ordered for row in store.rows]
    owners = [number for number, store in enumerate(ordered) for _ in store.rows]
    seen = drain_writes(env, writes, base, base + AREA_BYTES)

    # Rows go out in walk order, and the failing descriptor and those before it store every row
    needed = sum(len(store.rows) for store in stores[: failing + 1])
    if seen != expected[: len(seen)]:
        wrong = next(n for n, row in enumerate(seen) if n >= len(expected) or row != expected[n])
        problems.append(f"store {wrong} at 0x{seen[wrong][0]:x}/0x{seen[wrong][1]:x} is not the next row in walk order")
    if len(seen) < needed:
        problems.append(f"{len(seen)} result rows stored, the failing descriptor and those before it have {needed}")

    # Every store of the job is answered before its record, and none follows it
    paired = [entry for entry in pair_stores(trace) if base <= entry[1] < base + AREA_BYTES]
    record_aw = [cycle for cycle, ident, addr in trace.aw if ident == RECORD_ID and addr == record]
    if not record_aw or not paired:
        problems.append(f"{len(record_aw)} record writes and {len(paired)} result stores seen")
        return problems, None
    record_at = record_aw[0]
    late_aw = [cycle for cycle, _, _, _ in paired if cycle > record_at]
    open_b = [addr for _, addr, b_cycle, _ in paired if b_cycle is None or b_cycle > record_at]
    if late_aw:
        problems.append(f"{len(late_aw)} result stores after the record write at cycle {record_at}")
    if open_b:
        problems.append(f"{len(open_b)} result stores answered after the record write, first 0x{open_b[0]:x}")

    # The abort follows the failing descriptor's last B, and the array raises no store after it
    aborts = [cycle for cycle in trace.aborts if cycle <= record_at]
    if not aborts:
        problems.append("the array saw no abort before the record")
        return problems, None
    abort_at = aborts[0]
    failing_b = [b_cycle for _, _, b_cycle, _ in paired[:needed]]
    if len(failing_b) == needed and None not in failing_b and abort_at <= max(failing_b):
        problems.append(f"abort at cycle {abort_at}, not after the failing descriptor's last B at {max(failing_b)}")
    late = [cycle for cycle in trace.late if cycle <= record_at]
    if late:
        problems.append(f"the array raised {len(late)} new stores after it saw the abort at {abort_at}, first at cycle {late[0]}")

    # Descriptors the engine had not taken when the abort began store nothing
    takes = [cycle for cycle in trace.takes if cycle <= record_at]
    taken = len([cycle for cycle in takes if cycle < abort_at])
    untaken = sorted({owners[n] for n in range(min(len(seen), len(owners))) if owners[n] >= taken})
    if untaken:
        problems.append(f"descriptors {[n + 1 for n in untaken]} stored rows, but only {taken} were taken before the abort")
    for store in blocked if failing == 0 else []:
        if any(row in seen[needed:] for row in store.rows):
            problems.append(f"{store.label} stored rows although it waits for the first GEMM to retire")

    events = {
        "abort": abort_at,
        "record": record_at,
        "takes": takes,
        "aw": first_seen((addr - base, cycle) for cycle, addr, _, _ in paired),
        "b": first_seen((addr - base, b_cycle) for _, addr, b_cycle, _ in paired),
        "origin": paired[0][0],
        "stored": len(seen),
    }
    return problems, events


@dataclass
class Run:
    label: str
    problems: list
    error_at: int = None
    events: dict = None
    jobs: tuple = ()


class Hunt:
    def __init__(self, env, model, ring, sweep, probe):
        self.env, self.model, self.ring, self.sweep, self.probe = env, model, ring, sweep, probe
        self.failures = []
        self.jobs = 0

    def place(self, shape, hold):
        """A fresh area with the shape's descriptors, and the held last B response if any."""
        base = self.sweep.area()
        stores, blocked = shape(base)
        if hold is not None:
            addr = stores[hold].rows[-1][0]
            self.env.mem.add_latency(addr, addr + 1, write=HOLD_LATENCY)
        return base, stores, blocked

    async def calibrate(self, name, shape, hold=None):
        """Run the shape without an error; returns its AW, B and take cycles relative to its first store."""
        env = self.env
        env.mem.latencies.clear()
        base, stores, blocked = self.place(shape, hold)
        job_id, _ = self.sweep.add_job(stores, blocked)
        trace = self.probe.begin()
        results = await env.run_more(self.ring, self.model, max_cycles=30_000)
        self.ring.retire(self.ring.tail - self.ring.head)
        if [result.status for result in results] != [STATUS_OK]:
            raise TestFailure(f"{name}: model outcome {[result.outcomes() for result in results]} without an error")
        paired = [entry for entry in pair_stores(trace) if base <= entry[1] < base + AREA_BYTES]
        expected = sum(len(store.rows) for store in stores + blocked)
        if len(paired) != expected or None in [entry[2] for entry in paired]:
            raise TestFailure(f"{name}: {len(paired)} answered result stores without an error, expected {expected}")
        origin = paired[0][0]
        timing = {
            "aw": first_seen((addr - base, cycle - origin) for cycle, addr, _, _ in paired),
            "b": first_seen((addr - base, b_cycle - origin) for _, addr, b_cycle, _ in paired),
            "takes": [cycle - origin for cycle in trace.takes],
            "delay": min(b_cycle - cycle - WRITE_LATENCY for cycle, _, b_cycle, _ in paired[:2]),
            "rows": [[addr - base for addr, _ in store.rows] for store in stores],
        }
        env.log.info("%s: job %d, %d stores over %d cycles, takes at %s from the first store, B %d cycles after AW at latency 0", name, job_id,
                     len(paired), paired[-1][0] - origin, timing["takes"], timing["delay"])
        ends = [(timing["aw"][rows[-1]], timing["b"][rows[-1]]) for rows in timing["rows"]]
        env.log.info("%s: last row of each descriptor stored and answered at %s", name, ", ".join(f"{aw}/{b}" for aw, b in ends))
        return timing

    async def run(self, label, shape, failing, row, latency, resp, hold=None):
        """One failing job with the error on one row, then a clean job, both compared with the model."""
        env, model, sweep = self.env, self.model, self.sweep
        env.mem.latencies.clear()
        base, stores, blocked = self.place(shape, hold)
        fault = stores[failing].rows[row][0]
        env.mem.add_latency(fault, fault + 1, write=latency)
        line = fault - fault % 64
        env.add_error(model, line, line + 64, resp, on_read=False)
        code = ERR_OUT_WR_SLVERR if resp == RESP_SLVERR else ERR_OUT_WR_DECERR
        failing_id, record = sweep.add_job(stores, blocked)
        clean_id, clean_base, clean_stores = sweep.clean_job()
        self.jobs += 2

        # Run both jobs and compare them with the model
        writes = len(env.mem.writes)
        trace = self.probe.begin()
        problems = []
        try:
            results = await env.run_more(self.ring, model, max_cycles=30_000)
            self.ring.retire(self.ring.tail - self.ring.head)
        except TestFailure as error:
            problems.append(str(error))
            results = []
        if len(results) == 2:
            bad, good = results
            want = (STATUS_ABORTED, code, failing + 1, fault)
            if (bad.status, bad.error, bad.index, bad.fault_addr) != want:
                problems.append(f"model outcome {bad.outcomes()}, planned {want}")
            if good.status != STATUS_OK:
                problems.append(f"model outcome {good.outcomes()} for the clean job")
        elif not problems:
            problems.append(f"the model finished {len(results)} of 2 jobs")
        if any("watchdog" in problem for problem in problems):
            return Run(label, problems)

        # Check the ports where the model leaves bytes undefined
        new_writes = env.mem.writes[writes:]
        found, events = check_failing_job(env, trace, new_writes, base, stores, blocked, failing, record)
        problems += found
        clean_seen = sorted(drain_writes(env, new_writes, clean_base, clean_base + AREA_BYTES))
        clean_want = sorted(row for store in clean_stores for row in store.rows)
        if clean_seen != clean_want:
            problems.append(f"the clean job stored {len(clean_seen)} rows, expected exactly its {len(clean_want)}")
        problems += await clear_error_report(env, model, code)
        errors = [cycle for cycle, ident, resp_seen in trace.b if ident == DRAIN_ID and resp_seen >= RESP_SLVERR]
        if not errors:
            problems.append("no error response seen")
        return Run(label, problems, errors[0] if errors else None, events, (failing_id, clean_id))

    async def window(self, name, shape, timing, failing, event, offsets, needed, hold=None, row=None, measure="error"):
        """Sweep the error of one row across an event, one job per offset; returns the offsets reached.

        event(events, timing) gives the event's cycle in a run, or with
        events None its cycle from the first store of the calibration. The
        offset is that of the error response, or with measure "abort" that
        of the array's abort.
        """
        env = self.env
        rows = timing["rows"][failing]
        delay = timing["delay"]
        planned = event(None, timing)

        # Take the latest row that opens its line and can still answer before the earliest offset
        if row is None:
            earliest = planned + offsets[0]
            opening = first_on_line(timing["rows"], failing)
            candidates = [n for n in opening if timing["aw"][rows[n]] + delay + WRITE_LATENCY + 2 <= earliest]
            if not candidates:
                raise TestFailure(f"{name}: no row of descriptor {failing + 1} is stored early enough to answer {-offsets[0]} cycles before the event")
            row = candidates[-1]
        stored = timing["aw"][rows[row]]
        correction = None
        reached = []
        for step, offset in enumerate(offsets):
            latency = max(0, planned + offset - stored - delay - (correction or 0))
            resp = RESP_SLVERR if step % 2 == 0 else RESP_DECERR
            label = f"{name}: row {row} of descriptor {failing + 1} answered after {latency} cycles"
            run = await self.run(label, shape, failing, row, latency, resp, hold)
            where = "not timed"
            if run.error_at is not None and run.events:
                at = run.events["abort"] if measure == "abort" else run.error_at
                seen = at - event(run.events, timing)
                reached.append(seen)

                # Learn the lag of the first run, which for an abort includes the retirement
                if correction is None and abs(seen - offset) <= 16:
                    correction = seen - offset
                where = (f"{measure} {seen:+d} cycles from the event (planned {offset:+d}), abort {run.events['abort'] - run.error_at:+d} "
                         f"from the error, {run.events['stored']} rows stored")
            if run.problems:
                self.failures.append(f"{label} ({where}): " + "; ".join(run.problems))
                env.log.error("%s, %s: FAILED: %s", label, where, "; ".join(run.problems))
            else:
                env.log.info("%s, %s: jobs %d and %d match the model", label, where, *run.jobs)
            if any("watchdog" in problem for problem in run.problems):
                raise TestFailure("; ".join(self.failures[:4]))
        missing = [offset for offset in needed if offset not in reached]
        env.log.info("%s: %d offsets reached, %s to %s", name, len(set(reached)), min(reached, default="?"), max(reached, default="?"))
        if missing:
            self.failures.append(f"{name}: offsets {missing} not reached")
        return reached


def first_on_line(rows, failing):
    """Rows of one descriptor whose 64-byte line no earlier store of the job touches, so that the error there is the first."""
    earlier = {addr // 64 for store in rows[:failing] for addr in store}
    opening = []
    for number, addr in enumerate(rows[failing]):
        if addr // 64 not in earlier:
            opening.append(number)
        earlier.add(addr // 64)
    return opening


def at_take(number):
    """The take of array descriptor number, seen or else from the calibration."""

    def event(events, timing):
        if events is None:
            return timing["takes"][number]
        takes = events["takes"]
        return takes[number] if len(takes) > number else events["origin"] + timing["takes"][number]

    return event


def at_store(store, row):
    """The AW of one result row, seen or else from the calibration."""

    def event(events, timing):
        addr = timing["rows"][store][row]
        if events is None:
            return timing["aw"][addr]
        return events["aw"].get(addr, events["origin"] + timing["aw"][addr])

    return event


def at_answer(store, row):
    """The B response of one result row."""

    def event(events, timing):
        addr = timing["rows"][store][row]
        if events is None:
            return timing["b"][addr]
        return events["b"].get(addr) or events["origin"] + timing["b"][addr]

    return event


@dataclass
class Window:
    """One sweep of an error across an event, on a shape whose calibration it shares with the other windows of that shape."""

    name: str
    shape: str
    failing: int
    event: object
    offsets: range
    needed: range
    row: int = None
    measure: str = "error"


@cocotb.test()
async def store_error_sweep(dut):
    """SLVERR and DECERR on a result store swept across the next take, its first row, the failing last row and the retire queue."""
    env = Env(dut, config=MemoryConfig(read_latency=8, write_latency=WRITE_LATENCY))
    await env.start()
    if env.training != 1:
        raise TestFailure("this test needs the training build")
    log = dut._log
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    sweep = Sweep(env, model, ring, rng)
    probe = Probe(env)
    hunt = Hunt(env, model, ring, sweep, probe)
    started = time.monotonic()

    # Load the operands once
    sweep.setup_job()
    await env.run(ring, model)
    ring.retire(ring.tail - ring.head)
    log.info("operands loaded")

    # Shapes by calibration name, as (shape, held descriptor)
    take = "GEMM, CONV, DWCONV and a blocked GEMM"
    queue = "retire queue, third of seven GEMMs with {} rows"
    queue_failing = "retire queue, second of seven GEMMs failing"
    shapes = {
        take: (sweep.take_shape, None),
        queue.format(2): (lambda base: sweep.queue_shape(base, 2), 1),
        queue.format(1): (lambda base: sweep.queue_shape(base, 1), 1),
        queue_failing: (lambda base: sweep.queue_shape(base, 2), None),
    }

    # Sweep an error on the long GEMM across the next take, the next first row and its own last row
    offsets = range(-SPAN, SPAN + 1)
    needed = range(-NEEDED, NEEDED + 1)
    last_row = lambda store: lambda timing: at_store(store, len(timing["rows"][store]) - 1)
    windows = [
        Window("GEMM error around the take of the CONV", take, 0, lambda timing: at_take(1), offsets, needed),
        Window("GEMM error around the first row of the CONV", take, 0, lambda timing: at_store(1, 0), offsets, needed),
        Window("GEMM error around the last row of the GEMM", take, 0, last_row(0), offsets, needed),
        Window("GEMM abort around the take of the DWCONV", take, 0, lambda timing: at_take(2), offsets, needed, measure="abort"),
        Window("GEMM abort around the first row of the DWCONV", take, 0, lambda timing: at_store(2, 0), offsets, needed, measure="abort"),
        Window("CONV error around the first row of the DWCONV", take, 1, lambda timing: at_store(2, 0), offsets, needed),
        Window("DWCONV error around the last row of the DWCONV", take, 2, last_row(2), offsets, needed),
    ]

    # Sweep an error on the first row of the third of seven GEMMs across the retirement of the second, while four wait
    for last_rows in (2, 1):
        windows.append(Window(f"{queue.format(last_rows)}, error after the last B of the second", queue.format(last_rows), 2,
                              lambda timing: at_answer(1, 1), QUEUE_OFFSETS, QUEUE_NEEDED, row=0))

    # Sweep an error on the second GEMM's last row, which holds the queue, across the last row of the seventh
    windows.append(Window(f"{queue_failing}, error around the last row of the seventh", queue_failing, 1, lambda timing: at_store(6, 1), offsets,
                          needed, row=1))

    # Run this part's windows, each on random bytes of its own, so that a window runs alike in every split
    part, parts = sweep_part()
    chosen = list(range(part, len(windows), parts))
    log.info("part %d of %d: windows %s of %d", part, parts, chosen, len(windows))
    timings = {}
    for number in chosen:
        window = windows[number]
        shape, hold = shapes[window.shape]
        if window.shape not in timings:
            sweep.rng = np.random.default_rng([env.seed, len(windows) + list(shapes).index(window.shape)])
            timings[window.shape] = await hunt.calibrate(window.shape, shape, hold=hold)
        timing = timings[window.shape]
        sweep.rng = np.random.default_rng([env.seed, number])
        await hunt.window(window.name, shape, timing, window.failing, window.event(timing), window.offsets, window.needed, hold=hold, row=window.row,
                          measure=window.measure)
        log.info("%s: %.0f s so far", window.name, time.monotonic() - started)
    log.info("%d jobs in %.0f s, %d failed", hunt.jobs, time.monotonic() - started, len(hunt.failures))
    raise_failures(hunt.failures)


class Retirements:
    """Drain B handshakes at the port and retirements at the command queues."""

    def __init__(self, env):
        self.env = env
        self.queues = find_all(env.dut.u_cmd, "u_dv_cmd_queue_checker")
        if len(self.queues) != 3:
            raise TestFailure(f"found {len(self.queues)} command queue checkers, expected 3")
        self.begin()
        cocotb.start_soon(self._watch())

    def begin(self):
        self.aw = []
        self.b = []
        self.done = []

    async def _watch(self):
        dut = self.env.dut
        aw_valid, aw_ready, aw_id = dut.m_axi_awvalid, dut.m_axi_awready, dut.m_axi_awid
        b_valid, b_ready, b_id, b_resp = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid, dut.m_axi_bresp
        await FallingEdge(dut.clk)
        while True:
            cycle = self.env.cycle()
            if known(aw_valid) and known(aw_ready) and known(aw_id) == DRAIN_ID:
                self.aw.append(cycle)
            if known(b_valid) and known(b_ready) and known(b_id) == DRAIN_ID:
                self.b.append((cycle, known(b_resp)))
            for queue in self.queues:
                done = retired(queue)
                if done is not None:
                    self.done.append((cycle,) + done)
            await FallingEdge(dut.clk)


@dataclass
class FaultCase:
    """A job of GEMMs to memory whose first GEMM gets an error back rows before its last row."""

    label: str
    rows: tuple
    back: int
    latency: int
    resp: int
    in_flight: bool = False


async def time_store_job(env, model, ring, sweep, watch, case, error):
    """Run one job of the case with or without its error: (retire cycle, error B cycle, last B cycle, retirement, fault, stores in flight)."""
    env.mem.latencies.clear()
    base = sweep.area()
    stores = [sweep.gemm(base + 0x800 * number, rows, first_row=number) for number, rows in enumerate(case.rows)]
    rows = stores[0].rows
    fault = rows[-1 - case.back][0]
    env.mem.add_latency(fault, fault + 1, write=case.latency)
    if error:
        env.add_error(model, fault, fault + 64, case.resp, on_read=False)
    job_id, _ = sweep.add_job(stores, [])
    watch.begin()
    results = await env.run_more(ring, model, max_cycles=30_000)
    ring.retire(ring.tail - ring.head)
    want = STATUS_ABORTED if error else STATUS_OK
    if [result.status for result in results] != [want]:
        raise TestFailure(f"{case.label}: model outcome {[result.outcomes() for result in results]}, expected status {want}")

    # Answers come in store order on the drain's one ID, so the first GEMM's come first
    if len(watch.b) < len(rows) or not watch.done:
        raise TestFailure(f"{case.label}: job {job_id} gave {len(watch.b)} drain B handshakes and {len(watch.done)} retirements")
    failing_b = watch.b[len(rows) - 1 - case.back]
    last_b = watch.b[len(rows) - 1][0]
    in_flight = sum(1 for cycle in watch.aw if cycle <= failing_b[0]) - sum(1 for cycle, _ in watch.b if cycle <= failing_b[0])
    if error and failing_b[1] != case.resp:
        raise TestFailure(f"{case.label}: B response {failing_b[1]} on the failing row, expected {case.resp}")
    return watch.done[0][0], failing_b[0], last_b, watch.done[0][1:], fault, in_flight


@cocotb.test()
async def store_fault_timing(dut):
    """Retirement of a GEMM whose result store fails, against the error's B handshake and against the same job without the error."""
    env = Env(dut, config=MemoryConfig(read_latency=8, write_latency=WRITE_LATENCY))
    await env.start()
    if env.training != 1:
        raise TestFailure("this test needs the training build")
    log = dut._log
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    sweep = Sweep(env, model, ring, np.random.default_rng(env.seed))
    sweep.setup_job()
    await env.run(ring, model)
    ring.retire(ring.tail - ring.head)
    watch = Retirements(env)
    log.info("operands loaded")

    # Fail the last row alone, late, and with the next GEMM's stores in flight, then earlier rows
    cases = [
        FaultCase("last row", (8,), 0, WRITE_LATENCY, RESP_SLVERR),
        FaultCase("last row answered 100 cycles late", (8,), 0, WRITE_LATENCY + 100, RESP_DECERR),
        FaultCase("last row answered 20 cycles late, next GEMM storing", (8, 16), 0, WRITE_LATENCY + 20, RESP_DECERR, in_flight=True),
        FaultCase("last row answered 60 cycles late, next GEMM storing", (8, 16), 0, WRITE_LATENCY + 60, RESP_SLVERR, in_flight=True),
        FaultCase("second to last row", (8,), 1, WRITE_LATENCY, RESP_SLVERR),
        FaultCase("third to last row answered 20 cycles late, next GEMM storing", (8, 16), 2, WRITE_LATENCY + 20, RESP_DECERR, in_flight=True),
    ]
    failures = []
    for case in cases:
        bad_at, error_b, bad_last, done, fault, in_flight = await time_store_job(env, model, ring, sweep, watch, case, error=True)
        code = ERR_OUT_WR_SLVERR if case.resp == RESP_SLVERR else ERR_OUT_WR_DECERR
        problems = await clear_error_report(env, model, code)
        good_at, _, good_last, _, _, _ = await time_store_job(env, model, ring, sweep, watch, case, error=False)
        known_after = bad_at - error_b
        delay = (bad_at - bad_last) - (good_at - good_last)

        # Check the retirement's error, then its distance from the error and from the job without it
        _, done_code, done_error, done_fault = done
        if (done_error, done_code, done_fault) != (1, code, fault):
            problems.append(f"retired with error {done_error}, code 0x{done_code:02x}, fault 0x{done_fault:x}, expected 0x{code:02x} at 0x{fault:x}")
        if case.in_flight and in_flight <= case.back:
            problems.append("no store of the next GEMM in flight at the error")
        if case.back == 0:
            if known_after != FAULT_KNOWN:
                problems.append(f"retired {known_after} cycles after the error's B handshake, expected {FAULT_KNOWN}")
            if delay != FAULT_DELAY:
                problems.append(f"retired {delay} cycles later than without the error, expected {FAULT_DELAY}")
        elif known_after < FAULT_KNOWN or not 0 <= delay <= FAULT_DELAY:
            problems.append(f"retired {known_after} cycles after the error's B handshake and {delay} later than without it, "
                            f"expected at least {FAULT_KNOWN} and 0 to {FAULT_DELAY}")
        line = (f"{case.label}: retired {known_after} cycles after the error's B handshake, {delay} later than without the error, "
                f"stores in flight at the error {in_flight}")
        if problems:
            failures.append(f"{case.label}: " + "; ".join(problems))
            log.error("%s: FAILED: %s", line, "; ".join(problems))
        else:
            log.info("%s", line)
    raise_failures(failures)

"""DMA descriptors taken around an AXI error"""

import time
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge

from model import encode as enc
from model.errors import ERR_DMA_RD_DECERR, ERR_DMA_RD_SLVERR, ERR_DMA_WR_DECERR, ERR_DMA_WR_SLVERR, STATUS_ABORTED, STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.clocking import idle, next_active
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.sem_monitor import find_instance
from tb.timing import JobAreas, clear_error_report, missing_offsets, raise_failures

RING_BASE = 0x0100_0000
RING_ENTRIES = 2048
RECORDS = 0x0200_0000
PREFILL = 0x7000_0000
AREA = 0x8000_0000
AREA_BYTES = 0x1_0000

# Scratchpad regions, reused by every job
SPM_STORE_SRC = 0x0000
SPM_LOAD_DST = 0x0800
SPM_LATER_SRC = 0x2C00
SPM_LATER_DST = 0x2E00
SPM_CLEAN = 0x3000
SPM_VEC_SRC = 0x4000
SPM_VEC_DST = 0x6000
VEC_COLS = 16
VEC_PITCH = 64
LATER_BYTES = 0x200
CLEAN_BYTES = 0x400

# Offsets in a job's area of system memory
HOLD_AT = 0x0000
FAIL_AT = 0x2000
LATER_DST_AT = 0x5000
LATER_SRC_AT = 0x6000
CLEAN_SRC_AT = 0x7000
CLEAN_DST_AT = 0x8000
CHECK_AT = 0x9000

ROW_BYTES = 64
ROW_PITCH = 128
READ_IDS = 32
WRITE_IDS = 16

HOLD_LATENCY = 150
DRAIN_LATENCY = 300
DRAIN_STEP = 4
# Store errors arrive about 25 cycles sooner against the offer of the next
# load than load errors against the next store, so their sweep starts later
LATENCIES = {True: range(41), False: range(25, 66)}
VEC_ROWS = {True: 47, False: 73}
VEC_SEM = 1
MIN_SIDE = 8


@dataclass
class Offer:
    start: int
    taken: int = None


@dataclass
class TakeProbe:
    """DMA descriptor offers at the command port, and the AXI error responses of the DMA."""

    env: Env
    offers: list = field(default_factory=list)
    errors: list = field(default_factory=list)

    def start(self):
        self.checker = find_instance(self.env.dut, "u_dv_dma_checker")
        if self.checker is None:
            raise TestFailure("DMA checker instance not found, so descriptor takes cannot be timed")
        self.task = cocotb.start_soon(self._watch())

    def begin(self):
        self.offers = []
        self.errors = []

    async def _watch(self):
        dut = self.env.dut
        clock = dut.clk
        offer_valid, offer_ready = self.checker.cmd_dma_cmd_valid, self.checker.dma_cmd_cmd_ready
        r_valid, r_ready, r_resp, r_id = dut.m_axi_rvalid, dut.m_axi_rready, dut.m_axi_rresp, dut.m_axi_rid
        b_valid, b_ready, b_resp, b_id = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bresp, dut.m_axi_bid
        quiet = (offer_valid, r_valid, b_valid)
        pending = None
        await FallingEdge(clock)
        while True:
            cycle = self.env.cycle()

            # Note when a descriptor is first offered and when it is taken
            if int(offer_valid.value):
                if pending is None:
                    pending = Offer(cycle)
                    self.offers.append(pending)
                if int(offer_ready.value):
                    pending.taken = cycle
                    pending = None
            else:
                pending = None

            # Note SLVERR and DECERR responses on the DMA's IDs
            if int(r_valid.value) and int(r_ready.value):
                if int(r_resp.value) >= RESP_SLVERR and int(r_id.value) < READ_IDS:
                    self.errors.append(("R", cycle))
            if int(b_valid.value) and int(b_ready.value):
                if int(b_resp.value) >= RESP_SLVERR and int(b_id.value) < WRITE_IDS:
                    self.errors.append(("B", cycle))

            # Sleep while nothing is offered and no response is on either port
            if not idle(quiet):
                await FallingEdge(clock)
            else:
                await next_active(clock, quiet)


def rows_load(mem_addr, spm_addr, rows):
    return dma_load(mem_addr, spm_addr, ROW_BYTES, rows=rows, mem_row=ROW_PITCH, spm_row=ROW_BYTES)


def rows_store(spm_addr, mem_addr, rows):
    return dma_store(spm_addr, mem_addr, ROW_BYTES, rows=rows, mem_row=ROW_PITCH, spm_row=ROW_BYTES)


class Sweep(JobAreas):
    def __init__(self, env, model, ring):
        super().__init__(env, model, ring, RECORDS, AREA, AREA_BYTES)
        self.prefill = {}

    def setup_job(self):
        """Load the scratchpad regions that the later descriptors read or must keep."""
        body = []
        regions = (
            (SPM_STORE_SRC, WRITE_IDS * 2 * ROW_BYTES),
            (SPM_LATER_SRC, LATER_BYTES),
            (SPM_LATER_DST, LATER_BYTES),
            (SPM_VEC_SRC, max(VEC_ROWS.values()) * VEC_PITCH),
        )
        for spm_addr, count in regions:
            addr = PREFILL + spm_addr
            self.prefill[spm_addr] = self.fill(addr, count)
            body.append(dma_load(addr, spm_addr, count))
        job_id, record = self.next_job()
        self.ring.add_job(job_id, body, record)

    def failing_job(self, failing_load, latency, resp):
        """One job whose failing descriptor meets the offer of the later store and load.

        The earlier descriptor of the other direction holds every AXI ID of
        that direction until after the error, and the failing descriptor
        holds every ID of its own. So neither later descriptor can issue a
        burst before the error, and none may issue after it.
        """
        env, model = self.env, self.model
        base = self.area()
        hold = base + HOLD_AT
        env.mem.latencies.clear()
        fail = base + FAIL_AT

        # Choose the directions of the holding and failing descriptors
        if failing_load:
            hold_desc = rows_store(SPM_STORE_SRC, hold, WRITE_IDS)
            fail_rows, fail_ids = READ_IDS + 2, READ_IDS
            fail_desc = rows_load(fail, SPM_LOAD_DST, fail_rows)
            self.fill(fail, fail_rows * ROW_PITCH)
            env.mem.add_latency(hold, hold + WRITE_IDS * ROW_PITCH, write=HOLD_LATENCY)
        else:
            hold_desc = rows_load(hold, SPM_LOAD_DST, READ_IDS)
            self.fill(hold, READ_IDS * ROW_PITCH)
            fail_rows, fail_ids = WRITE_IDS + 1, WRITE_IDS
            fail_desc = rows_store(SPM_STORE_SRC, fail, fail_rows)
            env.mem.add_latency(hold, hold + READ_IDS * ROW_PITCH, read=HOLD_LATENCY)

        # Stagger the other bursts of the failing descriptor, and fail the last one to take an ID.
        # Its rows outnumber the IDs, so the ID that the error frees goes to its own next row and
        # never to a later descriptor.
        for row in range(fail_rows):
            lo = fail + row * ROW_PITCH
            delay = latency if row == fail_ids - 1 else DRAIN_LATENCY + DRAIN_STEP * row
            env.mem.add_latency(lo, lo + ROW_PITCH, read=delay if failing_load else None, write=None if failing_load else delay)
        failing_line = fail + (fail_ids - 1) * ROW_PITCH
        env.add_error(model, failing_line, failing_line + ROW_BYTES, resp, on_read=failing_load, on_write=not failing_load)

        # Hold the later store and load behind a DMA WAIT on a VEC, whose rows set when they are offered
        later_dst = base + LATER_DST_AT
        later_src = base + LATER_SRC_AT
        old_dst = self.fill(later_dst, 2 * LATER_BYTES)
        self.fill(later_src, LATER_BYTES)
        later_store = dma_store(SPM_LATER_SRC, later_dst + 0x30, LATER_BYTES)
        later_load = dma_load(later_src, SPM_LATER_DST, LATER_BYTES)
        rows = VEC_ROWS[failing_load]
        vec = enc.Vec(ops=enc.VEC_RELU, rows=rows, cols=VEC_COLS, src_addr=SPM_VEC_SRC, dst_addr=SPM_VEC_DST,
                      src_pitch=VEC_PITCH, dst_pitch=VEC_PITCH, **enc.signal_fields(VEC_SEM))
        body = [hold_desc, fail_desc, vec, wait(enc.QUEUE_DMA, VEC_SEM, 1), later_store, later_load]
        job_id, record = self.next_job()
        self.ring.add_job(job_id, body, record)
        guard = {
            "store": (later_dst, later_dst + 2 * LATER_BYTES),
            "load": (later_src, later_src + LATER_BYTES),
            "old_dst": old_dst,
            "fault_addr": failing_line,
        }
        return job_id, guard

    def clean_job(self):
        """A load and store round trip, and stores of the scratchpad regions the failing job must leave.

        The destination of the later load is loaded again after its store, so
        that one failure does not carry into the next jobs.
        """
        base = self.area()
        source = base + CLEAN_SRC_AT
        self.fill(source, CLEAN_BYTES)
        check = base + CHECK_AT
        body = [
            dma_load(source, SPM_CLEAN, CLEAN_BYTES),
            dma_store(SPM_CLEAN, base + CLEAN_DST_AT, CLEAN_BYTES),
            dma_store(SPM_LATER_DST, check, LATER_BYTES),
            dma_load(PREFILL + SPM_LATER_DST, SPM_LATER_DST, LATER_BYTES),
            dma_store(SPM_STORE_SRC, check + 0x400, WRITE_IDS * 2 * ROW_BYTES),
            dma_store(SPM_LOAD_DST, check + 0x1000, (READ_IDS + 2) * ROW_BYTES),
        ]
        job_id, record = self.next_job()
        self.ring.add_job(job_id, body, record)
        return job_id, check


@cocotb.test()
async def dma_error_take(dut):
    """Errors of a DMA load and of a DMA store swept across the offer of the next store and load of the job."""
    env = Env(dut, config=MemoryConfig(read_latency=10, write_latency=10, in_order=False))
    await env.start()
    log = dut._log
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    sweep = Sweep(env, model, ring)
    probe = TakeProbe(env)
    probe.start()
    started = time.monotonic()

    # Fill the scratchpad regions that the later descriptors read and must keep
    sweep.setup_job()
    await env.run(ring, model)
    log.info("scratchpad regions loaded; latencies %d to %d cycles for loads and %d to %d for stores; VEC of %d rows ahead of the later "
             "descriptors after a load, %d after a store", LATENCIES[True][0], LATENCIES[True][-1], LATENCIES[False][0],
             LATENCIES[False][-1], VEC_ROWS[True], VEC_ROWS[False])

    failures = []
    for failing_load in (True, False):
        kind = "load" if failing_load else "store"
        offsets = []
        for latency in LATENCIES[failing_load]:
            resp = RESP_SLVERR if latency % 2 == 0 else RESP_DECERR
            if failing_load:
                code = ERR_DMA_RD_SLVERR if resp == RESP_SLVERR else ERR_DMA_RD_DECERR
            else:
                code = ERR_DMA_WR_SLVERR if resp == RESP_SLVERR else ERR_DMA_WR_DECERR
            label = f"{kind} error after {latency} cycles"

            # Post the failing job and a clean one, and compare both with the model
            reads, writes = len(env.mem.reads), len(env.mem.writes)
            failing_id, guard = sweep.failing_job(failing_load, latency, resp)
            clean_id, check = sweep.clean_job()
            probe.begin()
            problems = []
            try:
                results = await env.run_more(ring, model, max_cycles=20_000)
            except TestFailure as error:
                problems.append(str(error))
                results = []
            if len(results) == 2:
                failing, clean = results
                if failing.status != STATUS_ABORTED or failing.error != code or failing.fault_addr != guard["fault_addr"]:
                    problems.append(f"model outcome {failing.status}/0x{failing.error:02x} at 0x{failing.fault_addr:x}, not the planned error")
                if clean.status != STATUS_OK:
                    problems.append(f"model outcome {clean.status} for the clean job")
            elif not problems:
                problems.append(f"the model finished {len(results)} of 2 jobs")

            # Check the later descriptors issued nothing and left their destinations alone
            load_lo, load_hi = guard["load"]
            store_lo, store_hi = guard["store"]
            late_ar = [burst for burst in env.mem.reads[reads:] if load_lo <= burst.addr < load_hi]
            late_aw = [burst for burst in env.mem.writes[writes:] if store_lo <= burst.addr < store_hi]
            if late_ar or late_aw:
                problems.append(f"{len(late_ar)} AR of the later load and {len(late_aw)} AW of the later store")
            if env.mem.read(store_lo, store_hi - store_lo) != guard["old_dst"]:
                problems.append("the later store wrote system memory")
            if env.mem.read(check, LATER_BYTES) != sweep.prefill[SPM_LATER_DST]:
                problems.append("the later load wrote the scratchpad")
            problems += await clear_error_report(env, model, code)

            # Time the error against the offer of the next DMA descriptor
            offset = None
            taken = "not seen"
            if len(probe.offers) < 3 or not probe.errors:
                problems.append(f"probe saw {len(probe.offers)} DMA offers and {len(probe.errors)} errors")
            else:
                later, error_cycle = probe.offers[2], probe.errors[0][1]
                offset = error_cycle - later.start
                offsets.append(offset)
                taken = "not taken" if later.taken is None else f"taken {later.taken - error_cycle:+d} cycles from the error"
            where = "?" if offset is None else f"{offset:+d}"
            if problems:
                failures.append(f"{label} (error {where} cycles from the offer): " + "; ".join(problems))
                log.error("%s: error %s cycles from the offer of the next descriptor, which was %s, FAILED: %s", label, where, taken, "; ".join(problems))
            else:
                log.info("%s: error %s cycles from the offer of the next descriptor, which was %s; nothing issued by the later descriptors, jobs %d and %d match the model",
                         label, where, taken, failing_id, clean_id)
            if any("watchdog" in problem for problem in problems):
                raise TestFailure("; ".join(failures[:4]))

        # Check the sweep hit every cycle around the offer
        missing = missing_offsets(offsets, MIN_SIDE)
        log.info("%s errors: %d offsets from %s to %s cycles after the offer of the next descriptor; %.0f s so far",
                 kind, len(set(offsets)), min(offsets, default="?"), max(offsets, default="?"), time.monotonic() - started)
        if missing:
            failures.append(f"{kind} errors missed offsets {missing} from the offer of the next descriptor")

    raise_failures(failures)

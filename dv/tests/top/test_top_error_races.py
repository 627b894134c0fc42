"""Errors that meet each other, register writes and the end of a job"""

import time
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import encode as enc
from model.errors import ERR_DMA_RD_DECERR, ERR_DMA_RD_SLVERR, ERR_FIELD, ERR_FP_TRAP, ERR_OUT_WR_SLVERR, ERR_RECORD_SLVERR, ERR_WATCHDOG, STATUS_ABORTED, STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.clocking import idle, next_active
from tb.operands import make_operand
from tb.env import ERR_VALID, IRQ_ALL, Env, TestFailure, dma_load, dma_store, wait
from tb.timing import JobAreas, clear_reports, find_all, finish, forget_records, issued, missing_offsets, retired

RING_BASE = 0x0100_0000
RING_ENTRIES = 1024
RECORDS = 0x0200_0000
BAD_RECORDS = 0x0300_0000
SOURCE = 0x8000_0000
AREA_BYTES = 0x1_0000

SPM_VEC_SRC = 0x0000
SPM_VEC_DST = 0x2000
SPM_LOAD_DST = 0x3000
SPM_CLEAN = 0x3800
VEC_COLS = 16
VEC_PITCH = 64
VEC_ROWS = 40
CLEAN_BYTES = 0x100
SPM_GEMM = 0x4000
GEMM_M = 8
GEMM_N = 8
GEMM_K = 96
FAIL_ROW = GEMM_M - 1
STORE_LATENCY = 60
ILLEGAL_LOAD_LATENCY = 150
TRAP_HOLD = 200
DMA_REPORT_DELAY = 4

READ_IDS = 32
RECORD_ID = 32
IRQ_JOB_DONE = 1 << 0
IRQ_RECORD_ERROR = 1 << 3
IRQ_BOTH = IRQ_JOB_DONE | IRQ_RECORD_ERROR
CLEAR_AFTER = 20

# Counts of one job of three descriptors with status 0, when its B response is counted after a clear
COUNTS = {"JOBS_DONE": 1, "DESC_RETIRED": 3}
MIN_SIDE = 6


@dataclass
class Events:
    errors: list = field(default_factory=list)
    issues: list = field(default_factory=list)
    retires: list = field(default_factory=list)
    r_errors: list = field(default_factory=list)
    fetch_errors: list = field(default_factory=list)
    b_beats: list = field(default_factory=list)
    aw_record: list = field(default_factory=list)
    lite_writes: list = field(default_factory=list)
    irq: list = field(default_factory=list)
    aborts: list = field(default_factory=list)


class Probe:
    """Engine retirements and errors at the command queues, and the port events around them."""

    def __init__(self, env):
        self.env = env
        self.queues = find_all(env.dut.u_cmd, "u_dv_cmd_queue_checker")
        if len(self.queues) != 3:
            env.log.info("scopes of the command processor: %s", [child._name for child in env.dut.u_cmd if "Hierarchy" in type(child).__name__])
            raise TestFailure(f"found {len(self.queues)} command queue checkers, expected 3")
        self.cmd = env.dut.u_cmd.u_dv_cmd_checker
        self.events = Events()
        cocotb.start_soon(self._watch())

    def begin(self):
        self.events = Events()

    async def _watch(self):
        dut = self.env.dut
        clock = dut.clk
        r_valid, r_ready, r_resp, r_id = dut.m_axi_rvalid, dut.m_axi_rready, dut.m_axi_rresp, dut.m_axi_rid
        b_valid, b_ready, b_id, b_resp = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid, dut.m_axi_bresp
        aw_valid, aw_ready, aw_id, aw_addr = dut.m_axi_awvalid, dut.m_axi_awready, dut.m_axi_awid, dut.m_axi_awaddr
        lite_valid, lite_ready = dut.s_axil_wvalid, dut.s_axil_wready
        abort_signal, irq_signal = self.cmd.cmd_dma_abort, dut.irq
        quiet = (r_valid, b_valid, aw_valid, lite_valid, abort_signal)
        quiet += tuple(queue.cmd_eng_cmd_valid for queue in self.queues) + tuple(queue.eng_cmd_done_valid for queue in self.queues)
        last_irq = None
        last_abort = 0
        await FallingEdge(clock)
        while True:
            cycle = self.env.cycle()
            events = self.events

            # Note issues, retirements and errors of every queue
            for queue in self.queues:
                index = issued(queue)
                if index is not None:
                    events.issues.append((cycle, index))
                done = retired(queue)
                if done is not None:
                    index, code, error, fault = done
                    events.retires.append((cycle, index))
                    if error:
                        events.errors.append((cycle, index, code, fault))

            # Note port events
            if int(r_valid.value) and int(r_ready.value):
                if int(r_resp.value) >= RESP_SLVERR:
                    if int(r_id.value) < READ_IDS:
                        events.r_errors.append(cycle)
                    else:
                        events.fetch_errors.append(cycle)
            if int(b_valid.value) and int(b_ready.value):
                events.b_beats.append((cycle, int(b_id.value), int(b_resp.value)))
            if int(aw_valid.value) and int(aw_ready.value) and int(aw_id.value) == RECORD_ID:
                events.aw_record.append((cycle, int(aw_addr.value)))
            if int(lite_valid.value) and int(lite_ready.value):
                events.lite_writes.append(cycle)
            abort = int(abort_signal.value)
            if abort and not last_abort:
                events.aborts.append(cycle)
            last_abort = abort
            irq = int(irq_signal.value)
            if irq != last_irq:
                events.irq.append((cycle, irq))
                last_irq = irq

            # Sleep while the queues and ports are idle and irq holds its level
            if not idle(quiet):
                await FallingEdge(clock)
            else:
                await next_active(clock, quiet + (irq_signal,))


class Rig(JobAreas):
    """Ring, model and system memory areas shared by the sweeps."""

    def __init__(self, env, model, ring):
        super().__init__(env, model, ring, RECORDS, SOURCE, AREA_BYTES)

    def next_job(self, bad_record=False):
        return super().next_job(BAD_RECORDS if bad_record else None)

    def clean_job(self):
        base = self.area()
        self.fill(base, CLEAN_BYTES)
        body = [dma_load(base + 3, SPM_CLEAN, CLEAN_BYTES - 8), dma_store(SPM_CLEAN, base + 0x1005, CLEAN_BYTES - 8)]
        job_id, record = self.next_job()
        self.ring.add_job(job_id, body, record)
        return job_id

    async def load_vec_source(self, nrng):
        source = self.area()
        self.env.load(self.model, source, vec_source(nrng))
        job_id, record = self.next_job()
        self.ring.add_job(job_id, [dma_load(source, SPM_VEC_SRC, VEC_ROWS * VEC_PITCH)], record)
        await self.env.run(self.ring, self.model)

    async def post(self, max_cycles=40_000):
        """Post the new jobs and wait for them, with no comparison."""
        env, model, ring = self.env, self.model, self.ring
        forget_records(model)
        ring.write_to(model.mem)
        model.tail = ring.tail % ring.entries
        results = model.run()
        await env.driver.post(ring.tail)
        await env.wait_done(model.head, model.halted, max_cycles)
        return results


def record_words(env, addr):
    data = env.mem.read(addr, 64)
    return [int.from_bytes(data[4 * n : 4 * n + 4], "little") for n in range(6)]


def record_outcome(env, addr):
    words = record_words(env, addr)
    return words[1] & 0xFF, words[1] >> 8 & 0xFF, words[2] & 0xFFFF, words[3] | words[4] << 32


def vec_source(rng):
    """FP32 rows with one NaN in the last row, so that a trapping VEC fails as it ends."""
    values = rng.standard_normal((VEC_ROWS, VEC_COLS)).astype(np.float32)
    values[-1, VEC_COLS // 2] = np.float32(np.nan)
    return values.tobytes()


def check_offsets(label, offsets, failures, log):
    missing = missing_offsets(offsets, MIN_SIDE)
    log.info("%s: offsets %s", label, sorted(set(offsets)))
    if missing:
        failures.append(f"{label}: offsets {missing} not reached")


async def sweep_dma_against(env, model, rig, probe, rival, rival_codes, label):
    """Sweep a one-beat DMA load error cycle by cycle across the error of a rival descriptor placed before it.

    rival() returns the descriptor at position 1 and the fault address its
    error reports. Returns the failures.
    """
    log = env.log
    ring = rig.ring

    async def race(latency, resp):
        base = rig.area()
        fail = base + 0x2000
        rig.fill(fail, 64)
        env.mem.latencies.clear()
        desc, rival_fault = rival()
        env.mem.add_latency(fail, fail + 64, read=latency)
        env.add_error(model, fail, fail + 64, resp, on_write=False)
        failing_id, record = rig.next_job()
        ring.add_job(failing_id, [desc, dma_load(fail, SPM_LOAD_DST, 64)], record)
        rig.clean_job()
        probe.begin()
        forget_records(model)
        results = await env.run_more(ring, model, max_cycles=40_000)
        seen = record_outcome(env, record)
        allowed = [(o.status, o.error, o.index, o.fault_addr) for o in results[0].outcomes()]
        return probe.events, seen, allowed, fail, rival_fault

    def rival_at(events):
        return next((cycle for cycle, index, code, _ in events.errors if code in rival_codes and index == 1), None)

    # Calibrate the rival against its issue and the DMA report against its R beat
    events, seen, _, fail, _ = await race(3000, RESP_SLVERR)
    rival_cycle = rival_at(events)
    issue = [cycle for cycle, index in events.issues if index == 1]
    if rival_cycle is None or not issue or seen[1] not in rival_codes:
        raise TestFailure(f"{label}: calibration with a late DMA error: rival error {rival_cycle}, issue {issue}, record {seen}")
    rival_delay = rival_cycle - issue[0]
    load_ar = [burst.accept for burst in env.mem.reads if burst.addr == fail]
    ar_delay = load_ar[-1] - issue[0]
    await clear_reports(env, model)
    events, seen, _, fail, _ = await race(5, RESP_SLVERR)
    dma = [cycle for cycle, index, code, _ in events.errors if code in (ERR_DMA_RD_SLVERR, ERR_DMA_RD_DECERR)]
    if not dma or not events.r_errors or seen[1] != ERR_DMA_RD_SLVERR:
        raise TestFailure(f"{label}: calibration with an early DMA error: DMA reports {dma}, R errors {events.r_errors}, record {seen}")
    report_delay = dma[0] - events.r_errors[0]
    await clear_reports(env, model)
    centre = rival_delay - ar_delay - report_delay
    log.info("%s: rival error %d cycles after its issue, failing AR %d cycles after it, DMA report %d cycles after the R beat; latency %d meets it",
             label, rival_delay, ar_delay, report_delay, centre)

    # Sweep the DMA error across the rival's
    failures = []
    offsets = []

    async def attempt(latency, step):
        resp = RESP_SLVERR if step % 2 == 0 else RESP_DECERR
        dma_code = ERR_DMA_RD_SLVERR if resp == RESP_SLVERR else ERR_DMA_RD_DECERR
        problems = []
        try:
            events, seen, allowed, fail, rival_fault = await race(latency, resp)
        except TestFailure as error:
            failures.append(f"{label}, latency {latency}: {error}")
            log.error("%s, latency %d: %s", label, latency, error)
            await clear_reports(env, model)
            return

        # Time both errors, from the probe or from the calibration when one was not reported
        issue = next((cycle for cycle, index in events.issues if index == 1), None)
        rival_cycle = rival_at(events)
        dma_at = next((cycle for cycle, index, code, _ in events.errors if code == dma_code), None)
        if rival_cycle is not None and issue is not None:
            delays["rival"] = rival_cycle - issue
        if rival_cycle is None and issue is not None:
            rival_cycle = issue + delays["rival"]
        if dma_at is None and events.r_errors:
            dma_at = events.r_errors[0] + report_delay
        if rival_cycle is None or dma_at is None:
            problems.append(f"error times unknown: rival {rival_cycle}, DMA {dma_at}")
            offset = None
        else:
            offset = dma_at - rival_cycle
            offsets.append(offset)

            # Check the rule directly: the earlier error, and the DMA one in a tie
            if offset <= 0:
                if seen != (STATUS_ABORTED, dma_code, 2, fail):
                    problems.append(f"record {seen}, the rule gives the DMA error {(STATUS_ABORTED, dma_code, 2, fail)}")
            elif seen[:3] != (STATUS_ABORTED, seen[1], 1) or seen[1] not in rival_codes or seen[3] != rival_fault:
                problems.append(f"record {seen}, the rule gives the rival's error at index 1, fault 0x{rival_fault:x}")
        if seen not in allowed:
            problems.append(f"record {seen} is none of the model's {allowed}")
        where = "?" if offset is None else f"{offset:+d}"
        log.info("%s: issue %s, rival error %s, R error %s, DMA report %s", label, issue, rival_at(events), events.r_errors[:1],
                 [cycle for cycle, _, code, _ in events.errors if code == dma_code])
        if problems:
            failures.append(f"{label}: DMA error {where} cycles from the rival (latency {latency}): " + "; ".join(problems))
            log.error("%s: DMA error %s cycles from the rival (latency %d) FAILED: %s", label, where, latency, "; ".join(problems))
        else:
            log.info("%s: DMA error %s cycles from the rival (latency %d): record code 0x%02x index %d, registers and memory match",
                     label, where, latency, seen[1], seen[2])
        await clear_reports(env, model)

    # Go from late DMA errors to early ones, so that the rival's delay is measured in this job before it has to be estimated
    delays = {"rival": rival_delay}
    for step in range(16, -17, -1):
        await attempt(max(1, centre + step), step)

    # Retry the offsets next to the tie that response jitter skipped
    for offset in range(-MIN_SIDE, MIN_SIDE + 1):
        for step in (offset, offset - 1, offset + 1):
            if offset not in offsets:
                await attempt(max(1, centre + step), step)

    check_offsets(f"{label}, DMA error against the rival", offsets, failures, log)
    return failures


async def start_rig(dut, clean=False):
    """Start the block, with a clean job run first if asked, and return its environment, model, ring, rig and probe."""
    env = Env(dut, config=MemoryConfig(read_latency=10, write_latency=10, in_order=False))
    await env.start()
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    rig = Rig(env, model, ring)
    probe = Probe(env)
    if clean:
        rig.clean_job()
        await env.run(ring, model)
    return env, model, ring, rig, probe


@cocotb.test()
async def engine_races(dut):
    """A DMA read error swept cycle by cycle across a trapping VEC of the same job."""
    env, model, ring, rig, probe = await start_rig(dut)
    nrng = np.random.default_rng(env.seed)
    started = time.monotonic()

    await rig.load_vec_source(nrng)

    def trap():
        vec = enc.Vec(ops=enc.VEC_RELU, flag_mode=enc.FLAGS_TRAP, rows=VEC_ROWS, cols=VEC_COLS, src_addr=SPM_VEC_SRC, dst_addr=SPM_VEC_DST,
                      src_pitch=VEC_PITCH, dst_pitch=VEC_PITCH)
        return vec, 0

    failures = await sweep_dma_against(env, model, rig, probe, trap, (ERR_FP_TRAP,), "trapping VEC")
    finish(env.log, "engine races", started, failures)


@cocotb.test()
async def store_races(dut):
    """A DMA read error swept cycle by cycle across the SLVERR of a GEMM result store to system memory."""
    env, model, ring, rig, probe = await start_rig(dut)
    if not env.training:
        raise TestFailure("this test needs the training build")
    nrng = np.random.default_rng(env.seed)
    started = time.monotonic()

    # Load MXINT8 operands once
    a = make_operand(nrng, 0, GEMM_M, GEMM_K)
    b = make_operand(nrng, 0, GEMM_N, GEMM_K)
    body, addrs = [], []
    spm = SPM_GEMM
    for data in (a.element_bytes(), a.scale_bytes(), b.element_bytes(), b.scale_bytes()):
        source = rig.area()
        env.load(model, source, data)
        body.append(dma_load(source, spm, len(data)))
        addrs.append(spm)
        spm += (len(data) + 63) // 64 * 64
    job_id, record = rig.next_job()
    ring.add_job(job_id, body, record)
    await env.run(ring, model)

    def gemm(latency=STORE_LATENCY):
        out = rig.area()
        fault = out + FAIL_ROW * 64
        env.mem.add_latency(fault, fault + 64, write=latency)
        env.add_error(model, fault, fault + 64, RESP_SLVERR, on_read=False)
        desc = enc.Gemm(fmt_a=0, fmt_b=0, out_kind=enc.OUT_MEM, m=GEMM_M, n=GEMM_N, k=GEMM_K, a_addr=addrs[0], a_scale_addr=addrs[1],
                        b_addr=addrs[2], b_scale_addr=addrs[3], out_addr=spm, out_mem_addr=out, a_pitch=a.pitch, b_pitch=b.pitch,
                        out_pitch=64, a_scale_pitch=a.blocks, b_scale_pitch=b.blocks)
        return desc, fault

    failures = await sweep_dma_against(env, model, rig, probe, gemm, (ERR_OUT_WR_SLVERR,), "GEMM result store")

    # Load the VEC source
    source = rig.area()
    env.load(model, source, vec_source(nrng))
    job_id, record = rig.next_job()
    ring.add_job(job_id, [dma_load(source, SPM_VEC_SRC, VEC_ROWS * VEC_PITCH)], record)
    await rig.post()

    async def race(latency, dma_latency=None):
        """A trapping VEC, then a GEMM whose failing result row answers after latency, then a clean job.

        With dma_latency, a one-beat load that fails after that latency follows the GEMM.
        """
        vec = enc.Vec(ops=enc.VEC_RELU, flag_mode=enc.FLAGS_TRAP, rows=VEC_ROWS, cols=VEC_COLS, src_addr=SPM_VEC_SRC, dst_addr=SPM_VEC_DST,
                      src_pitch=VEC_PITCH, dst_pitch=VEC_PITCH)
        env.mem.latencies.clear()
        desc, fault = gemm(latency)
        hold = rig.area()
        rig.fill(hold, 64)
        env.mem.add_latency(hold, hold + 64, read=TRAP_HOLD)
        body = [dma_load(hold, SPM_CLEAN, 64, sem=1), wait(enc.QUEUE_VQ, 1, 1), vec, desc]
        fail = None
        if dma_latency is not None:
            fail = rig.area() + 0x2000
            rig.fill(fail, 64)
            env.mem.add_latency(fail, fail + 64, read=dma_latency)
            env.add_error(model, fail, fail + 64, RESP_SLVERR, on_write=False)
            body.append(dma_load(fail, SPM_LOAD_DST, 64))
        failing_id, record = rig.next_job()
        ring.add_job(failing_id, body, record)
        rig.clean_job()
        probe.begin()
        forget_records(model)
        results = await env.run_more(ring, model, max_cycles=40_000)
        events = probe.events
        trap = next((cycle for cycle, index, code, _ in events.errors if code == ERR_FP_TRAP), None)
        store = next((cycle for cycle, index, code, _ in events.errors if code == ERR_OUT_WR_SLVERR), None)
        store_b = next((cycle for cycle, ident, resp in events.b_beats if ident == 33 and resp == RESP_SLVERR), None)
        vec_issue = next((cycle for cycle, index in events.issues if index == 3), None)
        allowed = [(o.status, o.error, o.index, o.fault_addr) for o in results[0].outcomes()]
        await clear_reports(env, model)
        if dma_latency is not None:
            dma = next((cycle for cycle, index, code, _ in events.errors if code == ERR_DMA_RD_SLVERR), None)
            if dma is None and events.r_errors:
                dma = events.r_errors[-1] + DMA_REPORT_DELAY
            ar = next((burst.accept for burst in env.mem.reads if burst.addr == fail), None)
            return record_outcome(env, record), allowed, fault, trap, store, store_b, vec_issue, fail, dma, ar
        return record_outcome(env, record), allowed, fault, trap, store, store_b, vec_issue

    # Calibrate the trap against the VEC issue and the store report against its B response
    seen, _, _, trap, _, store_b, vec_issue = await race(2000)
    _, _, _, _, store, store_b_early, _ = await race(5)
    if None in (trap, store, store_b, store_b_early, vec_issue):
        raise TestFailure(f"calibration of the trap and the store error: trap {trap}, store report {store}, B {store_b} and {store_b_early}")
    trap_delay = trap - vec_issue
    store_delay = store - store_b_early
    centre = 2000 - (store_b + store_delay - trap)
    env.log.info("trap %d cycles after the VEC issue, store error reported %d cycles after its B; latency %d meets the trap", trap_delay, store_delay, centre)
    offsets = []
    ties = []
    for step in range(8, -9, -1):
        latency = max(1, centre + step)
        try:
            seen, allowed, fault, trap, store, store_b, vec_issue = await race(latency)
        except TestFailure as error:
            failures.append(f"trap against the store error at latency {latency}: {error}")
            env.log.error("trap against the store error at latency %d FAILED: %s", latency, error)
            await clear_reports(env, model)
            continue
        if trap is None and vec_issue is not None:
            trap = vec_issue + trap_delay
        if store is None and store_b is not None:
            store = store_b + store_delay
        offset = None if trap is None or store is None else store - trap
        problems = []
        if offset is None:
            problems.append("error times unknown")
        else:
            offsets.append(offset)
            expected = (STATUS_ABORTED, ERR_OUT_WR_SLVERR, 4, fault) if offset <= 0 else (STATUS_ABORTED, ERR_FP_TRAP, 3, 0)
            if seen != expected:
                problems.append(f"record {seen}, the rule gives {expected}")
        if seen not in allowed:
            problems.append(f"record {seen} is none of the model's {allowed}")
        if offset == 0 and trap is not None and store is not None:
            ties.append(latency)
        if problems:
            failures.append(f"store error {offset} cycles from the trap: " + "; ".join(problems))
            env.log.error("store error %s cycles from the trap (latency %d) FAILED: %s", offset, latency, "; ".join(problems))
        else:
            env.log.info("store error %s cycles from the trap (latency %d): record code 0x%02x index %d, registers and memory match",
                         offset, latency, seen[1], seen[2])
    check_offsets("store error against the trap", offsets, failures, env.log)

    # Sweep a DMA error across a store error and a trap that meet in one cycle
    if not ties:
        failures.append("no store latency put the store error in the trap's cycle")
    else:
        tie = ties[0]
        seen, allowed, fault, trap, store, store_b, vec_issue, fail, dma, ar = await race(tie, 2000)
        if None in (trap, store, ar) or trap != store:
            raise TestFailure(f"calibration of three errors: trap {trap}, store error {store}, failing AR {ar}")
        centre = trap - ar - DMA_REPORT_DELAY
        env.log.info("store error and trap meet at store latency %d; DMA latency %d meets both", tie, centre)
        offsets = []
        for step in range(6, -8, -1):
            latency = max(1, centre + step)
            seen, allowed, fault, trap, store, store_b, vec_issue, fail, dma, ar = await race(tie, latency)
            if trap is None and vec_issue is not None:
                trap = vec_issue + trap_delay

            # Take an unreported store error to the trap's cycle, where the calibration put it
            if store is None and trap is not None:
                store = trap
            times = {"dma": dma, "array": store, "vq": trap}
            expected_by = {
                "dma": (STATUS_ABORTED, ERR_DMA_RD_SLVERR, 5, fail),
                "array": (STATUS_ABORTED, ERR_OUT_WR_SLVERR, 4, fault),
                "vq": (STATUS_ABORTED, ERR_FP_TRAP, 3, 0),
            }
            problems = []
            if None in times.values():
                problems.append(f"error times unknown: {times}")
                offset = None
            else:
                offset = dma - min(store, trap)
                offsets.append(offset)
                first = min(times.values())
                winner = next(name for name in ("dma", "array", "vq") if times[name] == first)
                if seen != expected_by[winner]:
                    problems.append(f"record {seen}, the rule gives {expected_by[winner]} (times {times})")
            if seen not in allowed:
                problems.append(f"record {seen} is none of the model's {allowed}")
            if problems:
                failures.append(f"three errors, DMA {offset} cycles from the others: " + "; ".join(problems))
                env.log.error("three errors, DMA %s cycles from the others (latency %d) FAILED: %s", offset, latency, "; ".join(problems))
            else:
                env.log.info("three errors, DMA %s cycles from the array and VQ errors (latency %d; times %s): record code 0x%02x index %d",
                             offset, latency, times, seen[1], seen[2])
        check_offsets("DMA error against a store error and a trap in one cycle", offsets, failures, env.log)
    finish(env.log, "store races", started, failures)


@cocotb.test()
async def clear_races(dut):
    """W1C writes of IRQ_STATUS and ERR_CODE swept across the B response of a record that gets SLVERR, with irq on its SIGNAL."""
    env, model, ring, rig, probe = await start_rig(dut)
    log = dut._log
    env.add_error(model, BAD_RECORDS, BAD_RECORDS + 0x10_0000, RESP_SLVERR, on_read=False)
    rig.clean_job()
    await env.run(ring, model)
    started = time.monotonic()

    async def seed_reports():
        """A job whose record fails, left in the log and IRQ_STATUS."""
        job_id, record = rig.next_job(bad_record=True)
        ring.add_job(job_id, [dma_load(rig.area(), SPM_CLEAN, 64)], record, irq=1)
        env.mem.latencies.clear()
        await rig.post()
        env.compare_records(model.results[-1:])
        err = await env.read("ERR_CODE")
        irq = await env.read("IRQ_STATUS")
        if err & 0xFF != ERR_RECORD_SLVERR or irq & IRQ_BOTH != IRQ_BOTH:
            raise TestFailure(f"record error not reported: ERR_CODE 0x{err:x}, IRQ_STATUS 0x{irq:x}")
        return job_id

    async def race(register, bit, latency, clear_after):
        """Seed the reports, then clear one register near the B response of the next failing record."""
        await env.write("IRQ_ENABLE", bit)
        await env.write("ERR_CODE", ERR_VALID)
        await env.write("IRQ_STATUS", IRQ_ALL)
        model.err_log.valid = False
        model.irq_status = 0
        prior = await seed_reports()
        job_id, record = rig.next_job(bad_record=True)
        ring.add_job(job_id, [dma_load(rig.area(), SPM_CLEAN, 64)], record, irq=1)
        env.mem.latencies.clear()
        env.mem.add_latency(record, record + 64, write=latency)
        probe.begin()

        # Sample the record's AW handshake here too, since the probe may run after this task at the same edge
        async def clear():
            while not any(addr == record for _, addr in probe.events.aw_record):
                await FallingEdge(dut.clk)
                if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value) and int(dut.m_axi_awid.value) == RECORD_ID \
                        and int(dut.m_axi_awaddr.value) == record:
                    break
            for _ in range(clear_after):
                await FallingEdge(dut.clk)
            value = bit if register == "IRQ_STATUS" else ERR_VALID if register == "ERR_CODE" else 0
            await env.write(register, value)

        clearing = cocotb.start_soon(clear())
        results = await rig.post()
        await clearing
        await env.compare(model, results, registers=False)
        events = probe.events
        b_at = next((cycle for cycle, ident, resp in events.b_beats if ident == RECORD_ID and resp == RESP_SLVERR), None)
        w_at = events.lite_writes[-1] if events.lite_writes else None
        err = await env.read("ERR_CODE")
        err_job = await env.read("ERR_JOB")
        irq = await env.read("IRQ_STATUS")
        registers = model.registers()
        counters = {name: await env.read(name) for name in ("JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED")}
        return prior, job_id, record, b_at, w_at, err, err_job, irq, events, registers, counters

    async def calibrate(bit):
        """Cycles from the W handshake to the clear and from the B response to the set, seen on irq."""
        set_delay = clear_delay = None
        for latency in (2, 80):
            _, _, _, b_at, w_at, _, _, irq, events, _, _ = await race("IRQ_STATUS", bit, latency, CLEAR_AFTER)
            falls = [cycle for cycle, value in events.irq if value == 0]
            rises = [cycle for cycle, value in events.irq if value == 1]
            if falls and w_at is not None:
                clear_delay = falls[-1] - 1 - w_at
            if latency == 80 and rises and b_at is not None:
                set_delay = rises[-1] - 1 - b_at
        if set_delay is None or clear_delay is None:
            raise TestFailure(f"calibration of the clear and set of IRQ_STATUS bit 0x{bit:x} failed: clear {clear_delay}, set {set_delay}")
        log.info("IRQ_STATUS bit 0x%x: clear takes effect %d cycles after the W handshake, set %d cycles after the record's B", bit, clear_delay, set_delay)
        return clear_delay, set_delay

    # Sweep the B response across the write, for each register
    failures = []
    delays = {bit: await calibrate(bit) for bit in (IRQ_RECORD_ERROR, IRQ_JOB_DONE)}
    variants = (("IRQ_STATUS", IRQ_RECORD_ERROR), ("IRQ_STATUS", IRQ_JOB_DONE), ("ERR_CODE", IRQ_RECORD_ERROR), ("JOBS_DONE", IRQ_JOB_DONE),
                ("DESC_RETIRED", IRQ_JOB_DONE))
    for register, bit in variants:
        clear_delay, set_delay = delays[bit]
        name = f"{register} bit 0x{bit:x}" if register == "IRQ_STATUS" else register
        offsets = []
        _, _, _, b_at, w_at, *_ = await race(register, bit, 40, CLEAR_AFTER)
        base_latency = 40 - ((b_at + set_delay) - (w_at + clear_delay))
        for step in range(-8, 9):
            latency = max(1, base_latency + step)
            prior, job_id, record, b_at, w_at, err, err_job, irq, events, registers, counters = await race(register, bit, latency, CLEAR_AFTER)
            problems = []
            if b_at is None or w_at is None:
                problems.append(f"B response {b_at}, register write {w_at}")
                offset = None
            else:
                offset = (b_at + set_delay) - (w_at + clear_delay)
                offsets.append(offset)
                kept = offset >= 0
                if register == "IRQ_STATUS":
                    expected = (bit if kept else 0) | (IRQ_BOTH & ~bit)
                    if irq & IRQ_BOTH != expected:
                        problems.append(f"IRQ_STATUS 0x{irq:x}, expected 0x{expected:x}")
                    falls = [cycle for cycle, value in events.irq if value == 0]
                    if offset == 0 and falls:
                        problems.append(f"irq fell at {falls} although the set met the clear")
                elif register in COUNTS:
                    expected = COUNTS[register] if kept else 0
                    if counters[register] != expected:
                        problems.append(f"{register} {counters[register]}, expected {expected}")
                    registers[register] = counters[register]
                    model.jobs_done = counters["JOBS_DONE"]
                    model.desc_retired = counters["DESC_RETIRED"]
                else:
                    expected = (ERR_VALID | ERR_RECORD_SLVERR, job_id) if kept else (0, 0)
                    if (err, err_job) != expected:
                        problems.append(f"ERR_CODE 0x{err:x} job {err_job}, expected 0x{expected[0]:x} job {expected[1]} (prior job {prior})")
                    if irq & IRQ_BOTH != IRQ_BOTH:
                        problems.append(f"IRQ_STATUS 0x{irq:x}, expected JOB_DONE and RECORD_ERROR")
            for counter, value in counters.items():
                if value != registers[counter]:
                    problems.append(f"{counter} {value} expected {registers[counter]}")
            where = "?" if offset is None else f"{offset:+d}"
            if problems:
                failures.append(f"{name} clear, record B {where} cycles from it: " + "; ".join(problems))
                log.error("%s clear, record B %s cycles from it (latency %d) FAILED: %s", name, where, latency, "; ".join(problems))
            else:
                log.info("%s clear, record B %s cycles from it (latency %d): ERR_CODE 0x%x, IRQ_STATUS 0x%x as the rule gives",
                         name, where, latency, err, irq)
        check_offsets(f"{name} clear against the record's B response", offsets, failures, log)

    finish(log, "clear races", started, failures)


@cocotb.test()
async def watchdog_races(dut):
    """WATCHDOG swept across a DMA read error and across the last retirement of a clean job."""
    env, model, ring, rig, probe = await start_rig(dut, clean=True)
    log = dut._log
    started = time.monotonic()
    failures = []

    async def run_job(body, limit, store_range=None):
        """One job under a watchdog limit; returns the record, the dispatch cycle and the events."""
        await env.write("WATCHDOG", limit)
        job_id, record = rig.next_job()
        ring.add_job(job_id, body, record)
        probe.begin()
        results = await rig.post()
        seen = record_outcome(env, record)
        cycles = await env.read64("JOB_CYCLES_LO")
        b_at = next((cycle for cycle, ident, _ in probe.events.b_beats if ident == RECORD_ID), None)
        dispatch = None if b_at is None else b_at - cycles

        # Take a watchdog abort into the model, which cannot predict it
        result = results[0]
        if seen == (STATUS_ABORTED, ERR_WATCHDOG, 0, 0):
            if result.status == STATUS_OK:
                model.jobs_done -= 1
                model.desc_retired -= result.length
                model.jobs_aborted += 1
            model.err_log.valid = False
            model.err_log.capture(ERR_WATCHDOG, 0, job_id, 0)
            model.irq_status |= 0b10
            if store_range is not None:
                model.mem.undefine(*store_range)
                model.mem.undefine(record, 64)
            result.status, result.error, result.index, result.fault_addr = seen
            result.alternatives = []
        await env.compare(model, results)
        await env.write("WATCHDOG", 0)
        await clear_reports(env, model)
        return seen, dispatch, probe.events, record

    # Time the DMA error and the last retirement without a watchdog
    def failing_body():
        base = rig.area()
        rig.fill(base, 64)
        env.mem.latencies.clear()
        env.mem.add_latency(base, base + 64, read=200)
        env.add_error(model, base, base + 64, RESP_SLVERR, on_write=False)
        return [dma_load(base, SPM_LOAD_DST, 64)], base

    def clean_body():
        base = rig.area()
        rig.fill(base, 64)
        env.mem.latencies.clear()
        env.mem.add_latency(base + 0x1000, base + 0x1040, write=200)
        return [dma_load(base, SPM_CLEAN, 64), dma_store(SPM_CLEAN, base + 0x1000, 64)], (base + 0x1000, 64)

    body, fail = failing_body()
    seen, dispatch, events, _ = await run_job(body, 0)
    errors = [cycle for cycle, _, code, _ in events.errors if code == ERR_DMA_RD_SLVERR]
    if seen != (STATUS_ABORTED, ERR_DMA_RD_SLVERR, 1, fail) or not errors or dispatch is None:
        raise TestFailure(f"calibration of the DMA error: record {seen}, reports {errors}, dispatch {dispatch}")
    error_delay = errors[0] - dispatch
    body, store = clean_body()
    seen, dispatch, events, record = await run_job(body, 0)
    retire = [cycle for cycle, index in events.retires if index == 2]
    record_aw = [cycle for cycle, addr in events.aw_record if addr == record]
    if seen[0] != STATUS_OK or not retire or not record_aw or dispatch is None:
        raise TestFailure(f"calibration of the clean job: record {seen}, store retired {retire}, record AW {record_aw}")
    retire_delay = retire[0] - dispatch
    record_delay = record_aw[0] - dispatch
    log.info("dispatch to DMA error report %d cycles; to last retirement %d and to the record AW %d", error_delay, retire_delay, record_delay)

    # Sweep the limit across the DMA error
    outcomes = []
    for limit in range(error_delay - 6, error_delay + 7):
        body, fail = failing_body()
        try:
            seen, dispatch, events, _ = await run_job(body, limit)
        except TestFailure as error:
            failures.append(f"watchdog {limit} against the DMA error: {error}")
            log.error("watchdog %d against the DMA error FAILED: %s", limit, error)
            continue
        errors = [cycle for cycle, _, code, _ in events.errors if code == ERR_DMA_RD_SLVERR]
        at = None if not errors or dispatch is None else errors[0] - dispatch
        kind = "dma" if seen[1] == ERR_DMA_RD_SLVERR else "watchdog" if seen[1] == ERR_WATCHDOG else f"0x{seen[1]:02x}"
        outcomes.append((limit, kind, at))
        abort = None if not events.aborts or dispatch is None else events.aborts[0] - dispatch
        log.info("watchdog %d, DMA error reported %s cycles after dispatch: record %s, abort %s cycles after dispatch", limit, at, kind, abort)

    # Check the outcome changes once, from watchdog to DMA, and the DMA error wins a tie
    kinds = [kind for _, kind, _ in outcomes]
    if any(kind not in ("dma", "watchdog") for kind in kinds):
        failures.append(f"unexpected records against the DMA error: {outcomes}")
    switch = [n for n in range(1, len(kinds)) if kinds[n] != kinds[n - 1]]
    if len(switch) > 1 or (kinds and kinds[-1] != "dma") or (kinds and kinds[0] != "watchdog"):
        failures.append(f"records against the DMA error do not change once from watchdog to DMA: {outcomes}")
    ties = [(limit, kind) for limit, kind, at in outcomes if at == limit]
    log.info("watchdog against the DMA error: first DMA record at limit %s; limit equal to the report cycle %s",
             next((limit for limit, kind, _ in outcomes if kind == "dma"), None), ties)

    # Sweep the limit across the last retirement and the start of the record write
    outcomes = []
    for limit in range(retire_delay - 6, record_delay + 7):
        body, store = clean_body()
        try:
            seen, dispatch, events, record = await run_job(body, limit, store_range=store)
        except TestFailure as error:
            failures.append(f"watchdog {limit} against the end of the job: {error}")
            log.error("watchdog %d against the end of the job FAILED: %s", limit, error)
            continue
        retire = [cycle - dispatch for cycle, index in events.retires if index == 2] if dispatch is not None else []
        kind = "ok" if seen[0] == STATUS_OK else "watchdog" if seen[1] == ERR_WATCHDOG else f"0x{seen[1]:02x}"
        outcomes.append((limit, kind, retire[0] if retire else None))
        abort = None if not events.aborts or dispatch is None else events.aborts[0] - dispatch
        aw = [cycle - dispatch for cycle, addr in events.aw_record if addr == record] if dispatch is not None else []
        log.info("watchdog %d, store retired %s cycles after dispatch: record %s, abort at %s, record AW at %s", limit, retire, kind, abort, aw)
    kinds = [kind for _, kind, _ in outcomes]
    switch = [n for n in range(1, len(kinds)) if kinds[n] != kinds[n - 1]]
    if any(kind not in ("ok", "watchdog") for kind in kinds) or len(switch) > 1 or (kinds and kinds[-1] != "ok") or (kinds and kinds[0] != "watchdog"):
        failures.append(f"records against the end of the job do not change once from watchdog to OK: {outcomes}")
    late = [limit for limit, kind, _ in outcomes if kind == "watchdog" and limit > record_delay]
    if late:
        failures.append(f"watchdog abort after the record write began, at limits {late} (record AW {record_delay} cycles after dispatch)")
    log.info("watchdog against the end of the job: first OK record at limit %s", next((limit for limit, kind, _ in outcomes if kind == "ok"), None))

    finish(log, "watchdog races", started, failures)


@cocotb.test()
async def fetch_races(dut):
    """A ring fetch error in the next job swept across the record write of the running job, then a restart."""
    env, model, ring, rig, probe = await start_rig(dut, clean=True)
    log = dut._log
    started = time.monotonic()
    failures = []

    async def race(latency, on_job, record_latency=10):
        """A clean job, then a job whose JOB or first body descriptor fails to fetch, posted a little later."""
        env.mem.latencies.clear()
        clean_record = RECORDS + 64 * rig.clean_job()
        env.mem.add_latency(clean_record, clean_record + 64, write=record_latency)
        first_end = ring.tail
        base = rig.area()
        job_id, record = rig.next_job()
        ring.add_job(job_id, [dma_load(base, SPM_CLEAN, 64)], record)
        job_slot = ring.base + 64 * (first_end % ring.entries)
        bad = job_slot if on_job else job_slot + 64
        env.mem.add_latency(job_slot, job_slot + 3 * 64, read=latency)
        env.add_error(model, bad, bad + 64, RESP_SLVERR, on_write=False)

        # Post the clean job, then the failing one once the first is fetched, so that its fetch is a burst of its own
        forget_records(model)
        ring.write_to(model.mem)
        model.tail = ring.tail % ring.entries
        results = model.run()
        probe.begin()
        await env.driver.post(first_end)
        await env.cycles(40)
        await env.driver.post(ring.tail)
        await env.wait_done(model.head, model.halted, 40_000)
        await env.compare(model, results)
        events = probe.events
        record_b = [cycle for cycle, ident, _ in events.b_beats if ident == RECORD_ID]
        record_aw = [cycle for cycle, addr in events.aw_record]
        offset = None
        if events.fetch_errors and record_b:
            offset = events.fetch_errors[0] - record_b[0]
        statuses = [(r.status, r.error, r.index, r.record_written) for r in results]

        # Restart past the failing job
        status = await env.read("STATUS")
        if not status & 0b10:
            raise TestFailure(f"ring not halted after the fetch error (STATUS 0x{status:x})")
        await env.write("HEAD", ring.tail % ring.entries)
        model.head = ring.tail % ring.entries
        model.halted = False
        model.enable = True
        await clear_reports(env, model)
        await env.write("CONTROL", 1)
        return offset, statuses, record_aw, record_b

    # Calibrate the fetch against the record of the running job
    offset, *_ = await race(400, False)
    if offset is None:
        raise TestFailure("calibration: no fetch error or record B response seen")
    centre = 400 - offset
    log.info("fetch error %d cycles from the record B response at latency 400, so latency %d meets it", offset, centre)

    offsets = []
    # Step the fetch latency by one cycle, and the record's write latency by one, since one fetch cycle moves the record too
    for step in range(-60, 24):
        latency = max(1, centre + step // 4)
        on_job = step % 2 == 1
        record_latency = 10 + step // 2 % 2
        try:
            offset, statuses, record_aw, record_b = await race(latency, on_job, record_latency)
        except TestFailure as error:
            failures.append(f"latency {latency}: {error}")
            log.error("fetch error at latency %d FAILED: %s", latency, error)
            break
        if offset is not None:
            offsets.append(offset)
        where = "?" if offset is None else f"{offset:+d}"
        aw = "?" if not record_aw or not record_b else f"{record_aw[0] - record_b[0]:+d}"
        log.info("fetch error of the next %s %s cycles from the record B response (AW at %s): records %s match the model",
                 "JOB" if on_job else "body descriptor", where, aw, statuses)
    missing = [offset for offset in range(-14, 5) if offset not in offsets]
    log.info("fetch errors against the record: offsets %s", sorted(set(offsets)))
    if missing:
        failures.append(f"fetch error offsets {missing} from the record B response not reached")
    finish(log, "fetch races", started, failures)


def single_switch(kinds, first, last):
    """True when kinds runs from first to last with exactly one change."""
    changes = sum(1 for n in range(1, len(kinds)) if kinds[n] != kinds[n - 1])
    return bool(kinds) and kinds[0] == first and kinds[-1] == last and changes == 1


@cocotb.test()
async def retire_races(dut):
    """The last retirement of a DMA store swept across a VEC that traps, and a DMA error swept across an illegal descriptor."""
    env, model, ring, rig, probe = await start_rig(dut)
    log = dut._log
    nrng = np.random.default_rng(env.seed)
    started = time.monotonic()
    failures = []

    await rig.load_vec_source(nrng)

    async def trap_race(latency):
        base = rig.area()
        env.mem.latencies.clear()
        env.mem.add_latency(base, base + 64, write=latency)
        vec = enc.Vec(ops=enc.VEC_RELU, flag_mode=enc.FLAGS_TRAP, rows=VEC_ROWS, cols=VEC_COLS, src_addr=SPM_VEC_SRC, dst_addr=SPM_VEC_DST,
                      src_pitch=VEC_PITCH, dst_pitch=VEC_PITCH)
        failing_id, record = rig.next_job()
        ring.add_job(failing_id, [vec, dma_store(SPM_VEC_SRC, base, 64)], record)
        rig.clean_job()
        probe.begin()
        forget_records(model)
        await env.run_more(ring, model, max_cycles=40_000)
        events = probe.events
        trap = next((cycle for cycle, index, code, _ in events.errors if code == ERR_FP_TRAP), None)
        # Take the store of this job only, since the clean job's store has the same index
        ends = [cycle for cycle, addr in events.aw_record if addr == record]
        store = next((cycle for cycle, index in events.retires if index == 2 and ends and cycle < ends[0]), None)
        return record_outcome(env, record), trap, store

    # Calibrate the store's retirement against the trap
    seen, trap, store = await trap_race(40)
    if trap is None or store is None:
        raise TestFailure(f"calibration: trap {trap}, store retirement {store}")
    centre = 40 + trap - store
    await clear_reports(env, model)
    offsets = []
    for step in range(-8, 9):
        latency = max(1, centre + step)
        try:
            seen, trap, store = await trap_race(latency)
        except TestFailure as error:
            failures.append(f"store retirement at latency {latency}: {error}")
            log.error("store retirement at latency %d FAILED: %s", latency, error)
            await clear_reports(env, model)
            continue
        offset = None if trap is None or store is None else store - trap
        if offset is not None:
            offsets.append(offset)
        expected = (STATUS_ABORTED, ERR_FP_TRAP, 1, 0)
        if seen != expected:
            failures.append(f"store retired {offset} cycles from the trap: record {seen}, expected {expected}")
            log.error("store retired %s cycles from the trap: record %s, expected %s", offset, seen, expected)
        else:
            log.info("store retired %s cycles from the trap, which is the job's last event: trap recorded, registers and memory match", offset)
        await clear_reports(env, model)
    # A store that would retire after the trap is stopped by the abort, so only the offsets up to the tie exist
    missing = [offset for offset in range(-MIN_SIDE, 1) if offset not in offsets]
    log.info("store retirement against the trap: offsets %s", sorted(set(offsets)))
    if missing:
        failures.append(f"store retirement against the trap: offsets {missing} not reached")

    async def illegal_race(fetch_latency):
        """A failing load, then an illegal WAIT whose ring fetch is a late burst of its own."""
        base = rig.area()
        fail = base + 0x2000
        rig.fill(fail, 64)
        env.mem.latencies.clear()
        env.mem.add_latency(fail, fail + 64, read=ILLEGAL_LOAD_LATENCY)
        env.add_error(model, fail, fail + 64, RESP_SLVERR, on_write=False)
        failing_id, record = rig.next_job()
        start = ring.tail
        ring.add_job(failing_id, [dma_load(fail, SPM_LOAD_DST, 64), enc.Wait(target_queue=3, sem=0, count=0)], record)
        illegal = ring.base + 64 * ((start + 2) % ring.entries)
        env.mem.add_latency(illegal, illegal + 128, read=fetch_latency)
        forget_records(model)
        ring.write_to(model.mem)
        model.tail = ring.tail % ring.entries
        results = model.run()
        probe.begin()
        await env.driver.post(start + 2)
        await env.cycles(40)
        await env.driver.post(ring.tail)
        await env.wait_done(model.head, model.halted, 40_000)
        await env.compare(model, results)
        events = probe.events
        fetch = next((burst.ready for burst in env.mem.reads if burst.addr == illegal), None)
        dma = next((cycle for cycle, index, code, _ in events.errors if code == ERR_DMA_RD_SLVERR), None)
        if dma is None and events.r_errors:
            dma = events.r_errors[0] + delays["report"]
        elif dma is not None and events.r_errors:
            delays["report"] = dma - events.r_errors[0]
        abort = events.aborts[0] if events.aborts else None
        return record_outcome(env, record), fetch, dma, abort

    # Calibrate the abort against the DMA report and against the illegal descriptor's R beat
    delays = {"report": 0}
    rig.clean_job()
    await rig.post()
    seen, fetch, dma, abort = await illegal_race(600)
    if seen[1] != ERR_DMA_RD_SLVERR or dma is None or abort is None:
        raise TestFailure(f"calibration with a late fetch: record {seen}, DMA report {dma}, abort {abort}")
    dma_abort = abort - dma
    await clear_reports(env, model)
    seen, fetch, dma, abort = await illegal_race(5)
    if seen[1] != ERR_FIELD or fetch is None or abort is None:
        raise TestFailure(f"calibration with an early fetch: record {seen}, fetch {fetch}, abort {abort}")
    illegal_abort = abort - fetch
    await clear_reports(env, model)
    seen, fetch, dma, abort = await illegal_race(600)
    centre = 600 + (dma + dma_abort) - (fetch + illegal_abort)
    await clear_reports(env, model)
    log.info("abort %d cycles after the DMA report and %d after the illegal descriptor's R beat; fetch latency %d meets the DMA error",
             dma_abort, illegal_abort, centre)

    outcomes = []
    for step in range(-8, 9):
        latency = max(1, centre + step)
        try:
            seen, fetch, dma, abort = await illegal_race(latency)
        except TestFailure as error:
            failures.append(f"illegal descriptor at fetch latency {latency}: {error}")
            log.error("illegal descriptor at fetch latency %d FAILED: %s", latency, error)
            await clear_reports(env, model)
            continue
        kind = "dma" if seen[1] == ERR_DMA_RD_SLVERR else "illegal" if seen[1] == ERR_FIELD else f"0x{seen[1]:02x}"
        offset = None if fetch is None or dma is None else (fetch + illegal_abort) - (dma + dma_abort)
        outcomes.append((offset, kind))
        log.info("illegal descriptor %s cycles from the DMA error, counted at the abort each would begin: record %s, abort at %s",
                 offset, kind, abort)
        await clear_reports(env, model)

    # Check one change from the illegal descriptor to the DMA error, with the DMA error in a tie
    kinds = [kind for _, kind in outcomes]
    if not single_switch(kinds, "illegal", "dma"):
        failures.append(f"records against the illegal descriptor do not change once from it to the DMA error: {outcomes}")
    wrong = [(offset, kind) for offset, kind in outcomes if offset is not None and (kind == "dma") != (offset >= 0)]
    if wrong:
        failures.append(f"records against the illegal descriptor break the order, with the abort delays measured alone: {wrong}")
    finish(log, "retire races", started, failures)

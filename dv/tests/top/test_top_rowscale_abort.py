"""VEC row scale aborts with factor reads in flight"""

import time
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import encode as enc
from model.errors import ERR_DMA_RD_DECERR, ERR_DMA_RD_SLVERR, STATUS_ABORTED, STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.clocking import idle, next_active
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.sem_monitor import find_instance
from tb.timing import clear_reports, forget_records, known, missing_offsets, prefill_body, raise_failures

RING_BASE = 0x0100_0000
RING_ENTRIES = 8192
RECORDS = 0x0200_0000
PREFILL = 0x7000_0000
FAIL = 0x9000_0000
CHECK = 0xA000_0000

# Scratchpad map
ROWS = 40
COLS = 32
PITCH = 128
MATRIX_BYTES = ROWS * PITCH
SPM_SOURCE = 0x0000
SPM_CLEAN = 0x1400
SPM_RES = 0x2800
SPM_SCALE = 0x3C00
SPM_BIAS = 0x3C80
SPM_STATS = 0x3D00
SPM_CLEAN_STATS = 0x4000
SPM_SUBJECT_DST = 0x4400
SPM_CLEAN_DST = 0x5800
SPM_LOAD_DST = 0x7000
SPM_FIRST_DST = 0x7100
STATS_BYTES = 4 * enc.stats_vector_bytes(ROWS)

FIRST_ROWS = 32
CALIBRATION_LATENCY = 1500
WINDOW = 6
COARSE_STEP = 2

# A sweep fails with fewer aborts than these with factor slots held (the cover
# point of the VQ checker) or with factor reads not yet returned
MIN_HITS = 20
MIN_IN_FLIGHT = 10


@dataclass
class FactorEvents:
    takes: list = field(default_factory=list)
    dones: list = field(default_factory=list)
    fills: list = field(default_factory=list)
    loads: int = 0
    filled: int = 0
    abort: int = None
    abort_end: int = None
    used_at_abort: int = None
    reads_at_abort: int = None
    cover_cycles: int = 0
    fills_in_abort: int = 0
    engine_in_abort: list = field(default_factory=list)


class FactorProbe:
    """VQ takes and retirements, factor reads and slots, and the abort, from the ports of the bound VQ checker."""

    def __init__(self, env):
        self.env = env
        self.vq = find_instance(env.dut, "u_dv_vq_checker")
        if self.vq is None:
            raise TestFailure("VQ checker not found, so the factor reads cannot be timed")
        self.events = FactorEvents()
        cocotb.start_soon(self._watch())

    def begin(self):
        self.events = FactorEvents()

    async def _watch(self):
        vq = self.vq
        clock = self.env.dut.clk
        abort_signal, cmd_valid, cmd_ready, done_valid = vq.abort, vq.cmd_valid, vq.cmd_ready, vq.done_valid
        factor_load, factor_fill, factor_used = vq.factor_load, vq.factor_fill, vq.factor_used
        watched = (abort_signal, cmd_valid, done_valid, factor_load, factor_fill, factor_used)
        await FallingEdge(clock)
        while True:
            cycle = self.env.cycle()
            events = self.events
            abort = known(abort_signal)
            used = known(factor_used)
            loads = bin(known(factor_load)).count("1")
            fills = bin(known(factor_fill)).count("1")
            took = known(cmd_valid) and known(cmd_ready)
            done = known(done_valid)

            # Count the cycles of the cover condition and the factor words that land while aborting
            if abort and events.abort_end is None:
                if events.abort is None:
                    events.abort = cycle
                    events.used_at_abort = used
                    events.reads_at_abort = events.loads - events.filled
                if used:
                    events.cover_cycles += 1
                events.fills_in_abort += fills
                if took or done:
                    events.engine_in_abort.append((cycle, "take" if took else "done"))
            elif events.abort is not None and events.abort_end is None:
                events.abort_end = cycle

            # Note takes, factor reads and words, and retirements before the abort
            if events.abort is None:
                if took:
                    events.takes.append(cycle)
                if done:
                    events.dones.append(cycle)
                if fills:
                    events.fills.append(cycle)
                events.loads += loads
                events.filled += fills

            # Sleep through cycles in which the engine holds no factor and the abort is low
            if not idle(watched):
                await FallingEdge(clock)
            else:
                await next_active(clock, watched)


def fp32(values):
    return np.asarray(values, dtype=np.float32).tobytes()


# Subjects, each as a VEC on a given source, statistics and destination


def alpha_subject(source, stats, dst):
    return enc.rowscale_descriptor(enc.ROWSCALE_ALPHA, ROWS, COLS, source, dst, stats, ops=enc.VEC_SCALE | enc.VEC_BIAS,
                                   scale_addr=SPM_SCALE, bias_addr=SPM_BIAS, flag_mode=enc.FLAGS_STICKY, src_pitch=PITCH,
                                   dst_pitch=PITCH)


def recip_subject(source, stats, dst):
    return enc.rowscale_descriptor(enc.ROWSCALE_RECIP, ROWS, COLS, source, dst, stats, ops=enc.VEC_RESIDUAL | enc.VEC_RELU,
                                   res_addr=SPM_RES, res_pitch=PITCH, flag_mode=enc.FLAGS_STICKY, src_pitch=PITCH, dst_pitch=PITCH)


def first_vec():
    return enc.Vec(ops=0, rows=FIRST_ROWS, cols=16, src_addr=SPM_CLEAN, dst_addr=SPM_FIRST_DST, src_pitch=64, dst_pitch=64)


SUBJECTS = [
    ("VEC row scale alpha with scale and bias", alpha_subject),
    ("VEC row scale recip with residual and ReLU", recip_subject),
]


class Rig:
    def __init__(self, env, model, ring):
        self.env = env
        self.model = model
        self.ring = ring
        self.job_id = 1

    def add(self, body, seed=0):
        job_id = self.job_id
        self.job_id += 1
        self.ring.add_job(job_id, body, RECORDS + 64 * job_id, seed=seed)
        return job_id

    async def run(self, max_cycles=40_000):
        forget_records(self.model)
        return await self.env.run_more(self.ring, self.model, max_cycles=max_cycles)


async def rowscale_abort_body(dut):
    env = Env(dut, config=MemoryConfig(read_latency=10, write_latency=10, in_order=False))
    await env.start()
    log = dut._log
    started = time.monotonic()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    rig = Rig(env, model, ring)
    probe = FactorProbe(env)

    # Load the sources, vectors, two sets of statistics and old destinations
    images = {
        SPM_SOURCE: fp32(rng.standard_normal(MATRIX_BYTES // 4)),
        SPM_CLEAN: fp32(rng.standard_normal(MATRIX_BYTES // 4)),
        SPM_RES: fp32(rng.standard_normal(MATRIX_BYTES // 4)),
        SPM_SCALE: fp32(rng.uniform(0.5, 2.0, COLS)),
        SPM_BIAS: fp32(rng.standard_normal(COLS)),
        SPM_STATS: fp32(rng.uniform(0.01, 4.0, STATS_BYTES // 4)),
        SPM_CLEAN_STATS: fp32(rng.uniform(0.01, 4.0, STATS_BYTES // 4)),
        SPM_SUBJECT_DST: rng.integers(0, 256, MATRIX_BYTES, dtype=np.uint8).tobytes(),
        SPM_CLEAN_DST: rng.integers(0, 256, MATRIX_BYTES, dtype=np.uint8).tobytes(),
    }
    body = prefill_body(env, model, images, PREFILL)
    env.load(model, FAIL, bytes(64))
    env.add_error(model, FAIL, FAIL + 64, RESP_SLVERR, on_write=False)
    rig.add(body)
    await env.run(ring, model)
    log.info("prefill done: %d rows of %d columns, statistics of %d bytes", ROWS, COLS, STATS_BYTES)

    failures = []
    summary = {}
    seed = 0x5EED0000
    for subject_number, (name, make) in enumerate(SUBJECTS):
        # Give the clean job statistics of its own, so that a factor word left over from the aborted VEC shows in its results
        subject = make(SPM_SOURCE, SPM_STATS, SPM_SUBJECT_DST)
        clean = replace(make(SPM_CLEAN, SPM_CLEAN_STATS, SPM_CLEAN_DST), **enc.signal_fields(1))

        def add_jobs(latency, resp):
            env.mem.latencies.clear()
            env.mem.add_latency(FAIL, FAIL + 64, read=latency)
            env.mem.errors.clear()
            model.mem.errors.clear()
            env.add_error(model, FAIL, FAIL + 64, resp, on_write=False)
            rig.add([dma_load(FAIL, SPM_LOAD_DST, 64), first_vec(), subject], seed=seed)
            rig.add([clean, wait(enc.QUEUE_DMA, 1, 1), dma_store(SPM_CLEAN_DST, CHECK, MATRIX_BYTES)], seed=seed ^ 0x1234)

        async def attempt(latency, resp):
            code = ERR_DMA_RD_SLVERR if resp == RESP_SLVERR else ERR_DMA_RD_DECERR
            reads = len(env.mem.reads)
            add_jobs(latency, resp)
            probe.begin()
            problems = []
            try:
                results = await rig.run()
            except TestFailure as error:
                problems.append(str(error))
                results = []
            events = probe.events
            if len(results) == 2:
                if results[0].status != STATUS_ABORTED or results[0].error != code or results[1].status != STATUS_OK:
                    problems.append(f"model outcomes {results[0].status}/0x{results[0].error:02x} and {results[1].status}")
            elif not problems:
                problems.append(f"the model finished {len(results)} of 2 jobs")
            accept = next((burst.accept for burst in env.mem.reads[reads:] if burst.addr == FAIL), None)
            if accept is None or events.abort is None:
                problems.append(f"failing AR at {accept}, abort at {events.abort}")
            if events.engine_in_abort:
                problems.append(f"VQ takes or retirements while aborting: {events.engine_in_abort[:4]}")
            await clear_reports(env, model)
            return events, accept, problems

        # Calibrate the subject's take, factor words and retirement against a late error
        events, accept, problems = await attempt(CALIBRATION_LATENCY, RESP_SLVERR)
        if problems or len(events.takes) != 2 or len(events.dones) != 2 or not events.fills:
            raise TestFailure(f"{name}: calibration failed: {problems}, takes {events.takes}, dones {events.dones}, {len(events.fills)} factor fill cycles")
        delay = events.abort - accept - CALIBRATION_LATENCY
        marks = {
            "take": events.takes[1] - accept,
            "first factor": events.fills[0] - accept,
            "last factor": events.fills[-1] - accept,
            "done": events.dones[1] - accept,
        }
        log.info("%s: from the failing AR, abort after latency + %d; %s; %d factor fill cycles", name, delay,
                 ", ".join(f"{mark} at {at}" for mark, at in marks.items()), len(events.fills))

        # Sweep the abort from before the take to after the retirement, cycle by cycle near the marks and the
        # factor words and every other cycle between them
        near = [at - accept for at in events.fills] + list(marks.values())
        first, last = max(1, marks["take"] - WINDOW - delay), marks["done"] + WINDOW - delay
        latencies = [latency for latency in range(first, last + 1)
                     if (latency - first) % COARSE_STEP == 0 or any(abs(latency + delay - at) <= WINDOW for at in near)]
        log.info("%s: %d of the %d latencies from %d to %d", name, len(latencies), last - first + 1, first, last)
        seen_offsets = {mark: set() for mark in marks}
        hits = 0
        in_flight = 0
        for number, latency in enumerate(latencies):
            resp = RESP_SLVERR if (number + subject_number) % 2 == 0 else RESP_DECERR
            events, accept, problems = await attempt(latency, resp)
            at = None if accept is None or events.abort is None else events.abort - accept
            where = []
            if at is not None:
                for mark, mark_at in marks.items():
                    if abs(at - mark_at) <= WINDOW:
                        seen_offsets[mark].add(at - mark_at)
                        where.append(f"{at - mark_at:+d} from the {mark}")
            hits += events.cover_cycles > 0
            in_flight += bool(events.reads_at_abort)
            label = f"{name}, latency {latency}, abort {', '.join(where) or 'between marks'}"
            detail = (f"{events.reads_at_abort} factor reads in flight and {events.used_at_abort} slots held at the abort, "
                      f"{events.cover_cycles} cycles aborting with slots held, {events.fills_in_abort} factor words landed while aborting")
            if problems:
                failures.append(f"{label}: " + "; ".join(problems))
                log.error("%s FAILED (%s): %s", label, detail, "; ".join(problems))
            else:
                log.info("%s: %s; records, memory and registers match the model", label, detail)

        # Require the sweep to have reached every offset near the marks and to have landed inside the factor reads
        for mark, offsets in seen_offsets.items():
            missing = missing_offsets(offsets, WINDOW)
            if missing and not (mark == "take" and all(step < 0 for step in missing)):
                failures.append(f"{name}: abort offsets {missing} from the {mark} not reached")
        if hits < MIN_HITS or in_flight < MIN_IN_FLIGHT:
            failures.append(f"{name}: {hits} of {len(latencies)} aborts found factor slots held and {in_flight} found factor reads in flight, "
                            f"fewer than {MIN_HITS} and {MIN_IN_FLIGHT}")
        summary[name] = (len(latencies), hits, in_flight)
        log.info("%s: %d jobs swept, %d aborts with factor slots held, %d with factor reads in flight, %.0f s so far",
                 name, len(latencies), hits, in_flight, time.monotonic() - started)

    log.info("per subject (jobs, aborts with slots held, aborts with reads in flight): %s", summary)
    log.info("rowscale abort sweep done in %.0f s", time.monotonic() - started)
    raise_failures(failures)


@cocotb.test()
async def rowscale_abort_sweep(dut):
    """A DMA read error swept cycle by cycle across a VEC row scale's factor reads, each aborted job followed by a clean one."""
    await rowscale_abort_body(dut)

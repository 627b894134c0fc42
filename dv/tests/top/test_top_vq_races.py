"""VQ engine aborts, shape edges and traps"""

import time
from dataclasses import dataclass, field, replace

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from model import encode as enc
from model.errors import ERR_DMA_RD_DECERR, ERR_DMA_RD_SLVERR, ERR_FP_TRAP, STATUS_ABORTED, STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.clocking import idle, next_active
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.sem_monitor import find_instance
from tb.timing import clear_reports, find_all, forget_records, issued, prefill_body, raise_failures, retired, sweep_part

RING_BASE = 0x0100_0000
RING_ENTRIES = 8192
RECORDS = 0x0200_0000
PREFILL = 0x7000_0000
FAIL = 0x9000_0000
CHECK = 0xA000_0000
GOLDEN = 0xA100_0000

# Scratchpad map of the abort sweep
SPM_DIRTY = 0x0000
SPM_CLEAN = 0x0C00
SPM_SCALE = 0x1800
SPM_BIAS = 0x1900
SPM_RES = 0x1A00
SPM_FIRST_DST = 0x2000
SPM_SUBJECT_DST = 0x2800
SPM_SUBJECT_SCALES = 0x2A05
SPM_LATER_DST = 0x3000
SPM_LOAD_DST = 0x3800
SOURCE_BYTES = 0x0C00
SUBJECT_BYTES = 0x0400
LATER_BYTES = 0x80

FIRST_ROWS = 24
CALIBRATION_LATENCY = 1500
WINDOW = 6

# Positions in the failing job
SUBJECT_AT = 3
LATER_AT = 4


@dataclass
class VqEvents:
    takes: dict = field(default_factory=dict)
    dones: dict = field(default_factory=dict)
    writes: list = field(default_factory=list)
    abort: int = None
    after_abort: list = field(default_factory=list)
    errors: list = field(default_factory=list)


class VqProbe:
    """VQ takes, writes and retirements, with the cycle the abort reaches the engine."""

    def __init__(self, env):
        self.env = env
        self.vq = find_instance(env.dut, "u_dv_vq_checker")
        self.queues = find_all(env.dut.u_cmd, "u_dv_cmd_queue_checker")
        if self.vq is None or len(self.queues) != 3:
            raise TestFailure(f"VQ checker {'found' if self.vq is not None else 'not found'}, {len(self.queues)} queue checkers, so VQ events cannot be timed")
        self.events = VqEvents()
        cocotb.start_soon(self._watch())

    def begin(self):
        self.events = VqEvents()

    async def _watch(self):
        vq = self.vq
        clock = self.env.dut.clk
        abort_signal, cmd_valid, cmd_ready, done_valid = vq.abort, vq.cmd_valid, vq.cmd_ready, vq.done_valid
        wr_valid, wr_ready = vq.wr_valid, vq.wr_ready
        watched = (abort_signal, cmd_valid, done_valid, wr_valid) + tuple(queue.eng_cmd_done_valid for queue in self.queues)
        last_abort = 0
        await FallingEdge(clock)
        while True:
            cycle = self.env.cycle()
            events = self.events

            # Note the abort edge and anything the engine does while aborting
            abort = int(abort_signal.value)
            if abort and not last_abort and events.abort is None:
                events.abort = cycle
            last_abort = abort

            # Note takes and retirements by position up to the abort, since the next job reuses the positions
            took = int(cmd_valid.value) and int(cmd_ready.value)
            done = int(done_valid.value)
            if abort and (took or done):
                events.after_abort.append((cycle, "take" if took else "done"))
            if events.abort is not None:
                took = done = 0
            for queue in self.queues:
                index = issued(queue) if took else None
                if index is not None:
                    events.takes.setdefault(index, cycle)
                retirement = retired(queue) if events.abort is None else None
                if retirement is not None:
                    index, code, error, _ = retirement
                    if error:
                        events.errors.append((cycle, index, code))
                    if done:
                        events.dones.setdefault(index, cycle)

            # Count write handshakes on both ports up to the abort
            handshakes = bin(int(wr_valid.value) & int(wr_ready.value)).count("1")
            if events.abort is None:
                events.writes.extend([cycle] * handshakes)

            # Sleep through cycles in which the engine and the queues are idle
            if not idle(watched):
                await FallingEdge(clock)
            else:
                await next_active(clock, watched)


def fp32(values):
    return np.asarray(values, dtype=np.float32).tobytes()


def dirty_source(rng, count):
    """Gaussian FP32 with a NaN, an infinity and subnormals early on, so every flag can rise before an abort."""
    values = rng.standard_normal(count).astype(np.float32)
    values[3] = np.nan
    values[5] = np.float32(1e-39)
    values[6] = np.float32(-3e-40)
    values[40] = np.float32(3e38)
    values[41] = np.inf
    return values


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

    def spm(self, addr, count):
        spm = self.model.spm
        return spm.data[addr : addr + count].copy(), spm.defined[addr : addr + count].copy()

    def memory(self, addr, count):
        return np.frombuffer(self.env.mem.read(addr, count), dtype=np.uint8)


# Subjects of the abort sweep, each as (descriptor on the dirty source, descriptor on the clean one)


def vec_subject(source):
    return enc.Vec(ops=enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_RESIDUAL | enc.VEC_GELU, flag_mode=enc.FLAGS_STICKY, rows=6, cols=40,
                   src_addr=source, dst_addr=SPM_SUBJECT_DST, res_addr=SPM_RES, scale_addr=SPM_SCALE, bias_addr=SPM_BIAS,
                   src_pitch=192, dst_pitch=160, res_pitch=192)


def quant_row_subject(source, stochastic):
    return enc.Quant(fmt=3, axis=enc.AXIS_ROW, round=enc.ROUND_SR if stochastic else enc.ROUND_RNE, flag_mode=enc.FLAGS_STICKY, rows=3,
                     cols=80, src_addr=source, dst_addr=SPM_SUBJECT_DST, scale_addr=SPM_SUBJECT_SCALES, src_pitch=320, dst_pitch=96,
                     scale_pitch=3)


def quant_col_subject(source):
    return enc.Quant(fmt=5, axis=enc.AXIS_COL, round=enc.ROUND_SR, flag_mode=enc.FLAGS_STICKY, rows=40, cols=12, src_addr=source,
                     dst_addr=SPM_SUBJECT_DST, scale_addr=SPM_SUBJECT_SCALES, src_pitch=64, dst_pitch=32, scale_pitch=2)


def subjects(training):
    if training:
        return [
            ("QUANT E3M2 by rows, stochastic", lambda src: quant_row_subject(src, True)),
            ("QUANT E2M1 by columns, stochastic", quant_col_subject),
        ]
    return [
        ("VEC scale, bias, residual and GELU", vec_subject),
        ("QUANT E3M2 by rows", lambda src: quant_row_subject(src, False)),
    ]


def first_vec():
    return enc.Vec(ops=0, rows=FIRST_ROWS, cols=16, src_addr=SPM_CLEAN, dst_addr=SPM_FIRST_DST, src_pitch=64, dst_pitch=64)


def later_vec(source):
    return enc.Vec(ops=0, rows=2, cols=16, src_addr=source, dst_addr=SPM_LATER_DST, src_pitch=64, dst_pitch=64)


def bytes_outside(seen, old, new, defined):
    """Bytes of a read-back range that hold neither their old value nor the descriptor's result."""
    return int((defined & (seen != old) & (seen != new)).sum())


async def start_sweep(dut):
    """Start the block and return its environment, random source, model, ring, rig and probe."""
    env = Env(dut, config=MemoryConfig(read_latency=10, write_latency=10, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    return env, rng, model, ring, Rig(env, model, ring), VqProbe(env)


async def abort_sweep_body(dut):
    env, rng, model, ring, rig, probe = await start_sweep(dut)
    log = dut._log
    started = time.monotonic()

    # Load the sources, the VEC vectors and old contents of every destination
    images = {
        SPM_DIRTY: fp32(dirty_source(rng, SOURCE_BYTES // 4)),
        SPM_CLEAN: fp32(rng.standard_normal(SOURCE_BYTES // 4)),
        SPM_SCALE: fp32(rng.uniform(0.5, 2.0, 64)),
        SPM_BIAS: fp32(rng.standard_normal(64)),
        SPM_RES: fp32(rng.standard_normal(0x500 // 4)),
        SPM_SUBJECT_DST: rng.integers(0, 256, SUBJECT_BYTES, dtype=np.uint8).tobytes(),
        SPM_LATER_DST: rng.integers(0, 256, LATER_BYTES, dtype=np.uint8).tobytes(),
    }
    body = prefill_body(env, model, images, PREFILL)
    env.load(model, FAIL, bytes(64))
    env.add_error(model, FAIL, FAIL + 64, RESP_SLVERR, on_write=False)
    rig.add(body)
    await env.run(ring, model)

    # Count the writes of the first and the later VEC alone
    counts = {}
    for label, desc in (("first", first_vec()), ("later", later_vec(SPM_DIRTY))):
        probe.begin()
        rig.add([desc])
        await rig.run()
        counts[label] = len(probe.events.writes)
    log.info("the first VEC makes %d writes and the later one %d", counts["first"], counts["later"])

    # Sweep this part's subjects
    failures = []
    offsets_seen = {}
    seed = 0x5EED0000
    part, parts = sweep_part()
    chosen = subjects(env.training)[part::parts]
    log.info("part %d of %d: %s", part, parts, ", ".join(name for name, _ in chosen))
    for name, make in chosen:
        dirty, clean = make(SPM_DIRTY), make(SPM_CLEAN)

        # Take the subject's result on the dirty source from the model, at the subject's position in the failing job
        rig.add([wait(enc.QUEUE_VQ, 0, 0), wait(enc.QUEUE_VQ, 0, 0), replace(dirty, **enc.signal_fields(1)), wait(enc.QUEUE_DMA, 1, 1), dma_store(SPM_SUBJECT_DST, GOLDEN, SUBJECT_BYTES)], seed=seed)
        await rig.run()
        golden = (np.frombuffer(model.mem.read(GOLDEN, SUBJECT_BYTES), dtype=np.uint8).copy(), model.mem.defined_mask(GOLDEN, SUBJECT_BYTES).copy())
        later_golden = rig.spm(SPM_DIRTY, LATER_BYTES)

        def failing_job(latency, resp):
            env.mem.latencies.clear()
            env.mem.add_latency(FAIL, FAIL + 64, read=latency)
            env.mem.errors.clear()
            model.mem.errors.clear()
            env.add_error(model, FAIL, FAIL + 64, resp, on_write=False)
            return rig.add([dma_load(FAIL, SPM_LOAD_DST, 64), first_vec(), dirty, later_vec(SPM_DIRTY)], seed=seed)

        def clean_job():
            body = [
                dma_store(SPM_SUBJECT_DST, CHECK, SUBJECT_BYTES, sem=1),
                dma_store(SPM_LATER_DST, CHECK + 0x1000, LATER_BYTES, sem=1),
                wait(enc.QUEUE_VQ, 1, 2),
                replace(clean, **enc.signal_fields(2)),
                replace(later_vec(SPM_CLEAN), **enc.signal_fields(2)),
                wait(enc.QUEUE_DMA, 2, 2),
                dma_store(SPM_SUBJECT_DST, CHECK + 0x2000, SUBJECT_BYTES),
                dma_store(SPM_LATER_DST, CHECK + 0x3000, LATER_BYTES),
            ]
            return rig.add(body, seed=seed ^ 0x1234)

        async def attempt(latency, resp):
            code = ERR_DMA_RD_SLVERR if resp == RESP_SLVERR else ERR_DMA_RD_DECERR
            old = rig.spm(SPM_SUBJECT_DST, SUBJECT_BYTES)
            later_old = rig.spm(SPM_LATER_DST, LATER_BYTES)
            reads = len(env.mem.reads)
            failing_job(latency, resp)
            clean_job()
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
            if events.after_abort:
                problems.append(f"VQ events while aborting: {events.after_abort[:4]}")

            # Check what the subject and the later VEC left, by when each was taken and retired
            seen = rig.memory(CHECK, SUBJECT_BYTES)
            later_seen = rig.memory(CHECK + 0x1000, LATER_BYTES)
            abort = events.abort if events.abort is not None else 1 << 60
            state = {}
            for label, at, now, before, after, where in (("subject", SUBJECT_AT, seen, old, golden, SPM_SUBJECT_DST),
                                                         ("later", LATER_AT, later_seen, later_old, later_golden, SPM_LATER_DST)):
                taken = events.takes.get(at, 1 << 60) < abort
                retired = events.dones.get(at, 1 << 60) < abort
                state[label] = "retired" if retired else "stopped" if taken else "not taken"
                if not taken:
                    mask = before[1]
                    bad = np.nonzero(mask & (now != before[0]))[0]
                    if bad.size:
                        problems.append(f"{label} not taken before the abort but wrote 0x{where + bad[0]:x} and {bad.size - 1} more bytes")
                elif retired:
                    mask = after[1]
                    bad = np.nonzero(mask & (now != after[0]))[0]
                    if bad.size:
                        problems.append(f"{label} retired before the abort but 0x{where + bad[0]:x} and {bad.size - 1} more bytes differ from its result")
                else:
                    state[label] += f" ({bytes_outside(now, before[0], after[0], before[1] & after[1])} bytes neither old nor new)"
            return events, accept, problems, state

        # Calibrate the subject's take, first and last writes and retirement against a late error
        events, accept, problems, _ = await attempt(CALIBRATION_LATENCY, RESP_SLVERR)
        await clear_reports(env, model)
        writes = events.writes
        subject_writes = writes[counts["first"] : len(writes) - counts["later"]]
        if problems or SUBJECT_AT not in events.takes or SUBJECT_AT not in events.dones or not subject_writes:
            raise TestFailure(f"{name}: calibration failed: {problems}, takes {events.takes}, dones {events.dones}, {len(writes)} writes")
        delay = events.abort - accept - CALIBRATION_LATENCY
        marks = {
            "take": events.takes[SUBJECT_AT] - accept,
            "first write": subject_writes[0] - accept,
            "last write": subject_writes[-1] - accept,
            "done": events.dones[SUBJECT_AT] - accept,
            "later take": events.takes[LATER_AT] - accept,
        }
        log.info("%s: from the failing AR, abort after latency + %d; %s; %d subject writes", name, delay,
                 ", ".join(f"{mark} at {at}" for mark, at in marks.items()), len(subject_writes))

        # Sweep the abort cycle by cycle from before the take to after the retirement
        latencies = range(max(1, marks["take"] - WINDOW - delay), marks["done"] + WINDOW + 1 - delay)
        seen_offsets = {mark: set() for mark in marks}
        for number, latency in enumerate(latencies):
            resp = RESP_SLVERR if number % 2 == 0 else RESP_DECERR
            events, accept, problems, state = await attempt(latency, resp)
            await clear_reports(env, model)
            at = None if accept is None or events.abort is None else events.abort - accept
            where = []
            if at is not None:
                for mark, mark_at in marks.items():
                    if abs(at - mark_at) <= WINDOW:
                        seen_offsets[mark].add(at - mark_at)
                        where.append(f"{at - mark_at:+d} from the {mark}")
            label = f"{name}, latency {latency}, abort {', '.join(where) or 'between marks'}"
            if problems:
                failures.append(f"{label}: " + "; ".join(problems))
                log.error("%s FAILED: subject %s, later %s: %s", label, state.get("subject"), state.get("later"), "; ".join(problems))
            else:
                log.info("%s: subject %s, later %s; records, registers and clean job match the model", label, state["subject"], state["later"])
        for mark, offsets in seen_offsets.items():
            missing = [step for step in range(-WINDOW, WINDOW + 1) if step not in offsets]
            if missing and not (mark == "take" and all(step < 0 for step in missing)):
                failures.append(f"{name}: abort offsets {missing} from the {mark} not reached")
        offsets_seen[name] = {mark: len(offsets) for mark, offsets in seen_offsets.items()}
        log.info("%s: %d jobs swept, %.0f s so far", name, len(latencies), time.monotonic() - started)

    log.info("offsets reached per mark: %s", offsets_seen)
    raise_failures(failures)


@cocotb.test()
async def vq_abort_sweep(dut):
    """A DMA read error swept cycle by cycle across a VQ descriptor's take, first write, last write and retirement."""
    await abort_sweep_body(dut)


# Shapes at their edges, chains through the array and traps

EDGE_SOURCE = 0x0000
EDGE_VECTORS = 0x2000
EDGE_OUT = 0x3000
EDGE_OUT_BYTES = 0x2000
EDGE_CHECK = 0xB000_0000


class EdgeRig(Rig):
    """Jobs of VQ descriptors whose results the job stores back behind one DMA WAIT."""

    def __init__(self, env, model, ring):
        super().__init__(env, model, ring)
        self.checks = 0

    def vq_job(self, descs, out_lo=EDGE_OUT, out_bytes=EDGE_OUT_BYTES, head=(), seed=0):
        signalling = [replace(desc, **enc.signal_fields(7)) for desc in descs]
        check = EDGE_CHECK + self.checks * 0x1_0000
        self.checks += 1
        body = list(head) + signalling + [wait(enc.QUEUE_DMA, 7, len(descs)), dma_store(out_lo, check, out_bytes)]
        return self.add(body, seed=seed)


def quant(fmt, rows, cols, src, dst, scales, src_pitch, dst_pitch, scale_pitch, axis=enc.AXIS_ROW, stochastic=False, flag_mode=enc.FLAGS_STICKY):
    return enc.Quant(fmt=fmt, axis=axis, round=enc.ROUND_SR if stochastic else enc.ROUND_RNE, flag_mode=flag_mode, rows=rows, cols=cols,
                     src_addr=src, dst_addr=dst, scale_addr=scales, src_pitch=src_pitch, dst_pitch=dst_pitch, scale_pitch=scale_pitch)


def vec(ops, rows, cols, src, dst, src_pitch, dst_pitch, res=EDGE_VECTORS + 0x400, res_pitch=0, flag_mode=enc.FLAGS_STICKY):
    return enc.Vec(ops=ops, flag_mode=flag_mode, rows=rows, cols=cols, src_addr=src, dst_addr=dst, res_addr=res,
                   scale_addr=EDGE_VECTORS, bias_addr=EDGE_VECTORS + 0x200, src_pitch=src_pitch, dst_pitch=dst_pitch, res_pitch=res_pitch)


ALL_OPS = enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_RESIDUAL | enc.VEC_GELU


async def run_checked(rig, label, expect):
    """Run the posted jobs, compare with the model and check each job's status."""
    log = rig.env.log
    results = await rig.run(max_cycles=100_000)
    got = [(result.status, result.error) for result in results]
    if got != expect:
        raise TestFailure(f"{label}: model outcomes {got}, expected {expect}")
    flags = [result.flags for result in results]
    await clear_reports(rig.env, rig.model)
    log.info("%s: %d jobs match the model, records %s, flags %s", label, len(results), got, flags)
    return results


@cocotb.test()
async def vq_edges(dut):
    """VEC and QUANT shapes at their edges, a GEMM to VEC to QUANT chain through WAITs, traps in the last element and sticky flags."""
    env = Env(dut, config=MemoryConfig.stalls(0.1, read_latency=30, write_latency=20, in_order=False))
    await env.start()
    if not env.training:
        raise TestFailure("this test needs the training build")
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, RING_ENTRIES)
    rig = EdgeRig(env, model, ring)
    started = time.monotonic()
    ok = (STATUS_OK, 0)

    # Load a Gaussian source, vectors, a residual and old destination bytes
    source = (rng.standard_normal(0x2000 // 4) * 4).astype(np.float32)
    images = {
        EDGE_SOURCE: fp32(source),
        EDGE_VECTORS: fp32(rng.uniform(0.5, 2.0, 0x200 // 4)),
        EDGE_VECTORS + 0x200: fp32(rng.standard_normal(0x200 // 4)),
        EDGE_VECTORS + 0x400: fp32(rng.standard_normal(0xC00 // 4)),
        EDGE_OUT: rng.integers(0, 256, EDGE_OUT_BYTES, dtype=np.uint8).tobytes(),
    }
    scales = np.frombuffer(images[EDGE_VECTORS], dtype=np.float32).copy()
    scales[39] = 2.0
    images[EDGE_VECTORS] = fp32(scales)
    body = prefill_body(env, model, images, PREFILL)
    rig.add(body)
    await env.run(ring, model)

    # Run VECs of one row and column, partial stripes, a source pitch of 0 and in-place residuals
    out = EDGE_OUT
    rig.vq_job([
        vec(ALL_OPS, 1, 1, EDGE_SOURCE, out, 0, 0),
        vec(enc.VEC_RELU | enc.VEC_BIAS, 1, 17, EDGE_SOURCE + 0x20, out + 0x40, 0, 0),
        vec(enc.VEC_SCALE | enc.VEC_BIAS, 3, 33, EDGE_SOURCE + 0x100, out + 0x100, 160, 160),
        vec(ALL_OPS, 5, 31, EDGE_SOURCE + 0x300, out + 0x400, 0, 128, res=EDGE_VECTORS + 0x400, res_pitch=0),
        vec(enc.VEC_GELU, 1, 16, EDGE_SOURCE + 0x400, out + 0x700, 0, 0),
    ])
    await run_checked(rig, "VEC shapes of 1 row or column, 17, 31 and 33 columns, source and residual pitch 0", [ok])

    # Add a residual read from the destination itself, then run a VEC in place
    rig.vq_job([
        vec(enc.VEC_RESIDUAL | enc.VEC_BIAS, 4, 40, EDGE_SOURCE, out + 0x800, 192, 160, res=out + 0x800, res_pitch=160),
        vec(enc.VEC_SCALE | enc.VEC_RELU, 4, 40, out + 0x800, out + 0x800, 160, 160),
        vec(enc.VEC_RESIDUAL, 2, 20, out + 0x800, out + 0xC00, 160, 96, res=out + 0xC00, res_pitch=96),
    ])
    await run_checked(rig, "VEC with its residual in its destination, then in place", [ok])

    # Quantize single elements to every format, and rows of 31, 33 and 47 columns
    descs = [quant(fmt, 1, 1, EDGE_SOURCE + 32 * fmt, out + 0x20 * fmt, out + 0x200 + fmt, 0, 0, 0) for fmt in range(6)]
    descs += [
        quant(5, 2, 31, EDGE_SOURCE, out + 0x400, out + 0x500, 128, 32, 1),
        quant(5, 2, 33, EDGE_SOURCE, out + 0x440, out + 0x510, 160, 32, 2),
        quant(4, 3, 47, EDGE_SOURCE, out + 0x600, out + 0x520, 192, 64, 3, stochastic=True),
        quant(3, 1, 16, EDGE_SOURCE + 0x40, out + 0x700, out + 0x530, 0, 0, 0, stochastic=True),
    ]
    rig.vq_job(descs, seed=0x1357)
    await run_checked(rig, "QUANT of one element to every format, rows of 16, 31, 33 and 47 columns", [ok])

    # Quantize on the column axis with few rows, rows past one block and narrow tiles
    rig.vq_job([
        quant(2, 1, 1, EDGE_SOURCE, out, out + 0x1000, 0, 0, 0, axis=enc.AXIS_COL),
        quant(5, 2, 3, EDGE_SOURCE, out + 0x100, out + 0x1010, 32, 32, 1, axis=enc.AXIS_COL, stochastic=True),
        quant(3, 31, 9, EDGE_SOURCE, out + 0x200, out + 0x1020, 64, 32, 1, axis=enc.AXIS_COL),
        quant(1, 33, 17, EDGE_SOURCE, out + 0x400, out + 0x1040, 96, 64, 2, axis=enc.AXIS_COL, stochastic=True),
        quant(0, 64, 8, EDGE_SOURCE, out + 0x900, out + 0x1080, 32, 64, 2, axis=enc.AXIS_COL),
    ], seed=0x2468)
    await run_checked(rig, "column-axis QUANT of 1, 2, 31, 33 and 64 rows", [ok])

    # Alternate QUANTs by columns and VECs back to back, which hand the write ports over each time
    descs = []
    for step in range(4):
        descs.append(quant(5, 33, 9, EDGE_SOURCE, out + 0x200 * step, out + 0x1800 + 0x20 * step, 64, 32, 2, axis=enc.AXIS_COL,
                           stochastic=step % 2 == 1))
        descs.append(vec(enc.VEC_GELU, 3, 17, EDGE_SOURCE + 0x800, out + 0xA00 + 0x200 * step, 96, 96))
    rig.vq_job(descs, seed=0x3579)
    await run_checked(rig, "column-axis QUANTs and VECs in turn", [ok])

    # Chain a GEMM, a VEC on its output and a QUANT of the VEC through WAITs, twice
    a_codes = rng.integers(-100, 100, (8, 64), dtype=np.int8).view(np.uint8)
    b_codes = rng.integers(-100, 100, (4, 64), dtype=np.int8).view(np.uint8)
    gemm_in = 0x7000
    env.load(model, PREFILL + gemm_in, a_codes.tobytes() + b_codes.tobytes() + bytes(rng.integers(124, 131, 24, dtype=np.uint8)))
    body = [dma_load(PREFILL + gemm_in, gemm_in, 768 + 24, sem=1)]
    for step in range(2):
        gemm_out = out + 0x1000 + 0x400 * step
        body += [
            wait(enc.QUEUE_ARRAY, 1, 1) if step == 0 else wait(enc.QUEUE_ARRAY, 3, 1),
            enc.Gemm(fmt_a=0, fmt_b=0, m=8, n=4, k=64, a_addr=gemm_in, a_scale_addr=gemm_in + 768, b_addr=gemm_in + 512,
                     b_scale_addr=gemm_in + 784, out_addr=gemm_out, a_pitch=64, b_pitch=64, out_pitch=32, a_scale_pitch=2, b_scale_pitch=2,
                     **enc.signal_fields(2)),
            wait(enc.QUEUE_VQ, 2, 1),
            vec(enc.VEC_SCALE | enc.VEC_GELU, 8, 4, gemm_out, gemm_out + 0x100, 32, 32),
            replace(quant(2, 8, 4, gemm_out + 0x100, gemm_out + 0x200, gemm_out + 0x300, 32, 32, 1), **enc.signal_fields(3 + step)),
        ]
    body += [wait(enc.QUEUE_DMA, 4, 1), dma_store(out + 0x1000, EDGE_CHECK + 0x80_0000, 0x800)]
    rig.add(body)
    await run_checked(rig, "GEMM, VEC and QUANT chained by WAITs", [ok])

    # Trap on the last element of a VEC, with a NaN and with an overflow, each followed by a clean job
    traps = np.asarray(rng.standard_normal(0x1000 // 4), dtype=np.float32)
    trap_cases = []
    for label, index, value, trap in (
        ("VEC, NaN in the last element", 5 * 40 - 1, np.nan, vec(enc.VEC_RELU, 5, 40, 0x5000, out, 160, 160, flag_mode=enc.FLAGS_TRAP)),
        ("VEC, overflow in the last element", 5 * 40 - 1, 3e38, vec(enc.VEC_SCALE, 5, 40, 0x5000, out, 160, 160, flag_mode=enc.FLAGS_TRAP)),
        ("QUANT by rows, infinity in the last element", 3 * 40 - 1, np.inf,
         quant(4, 3, 40, 0x5000, out, out + 0x100, 160, 64, 2, flag_mode=enc.FLAGS_TRAP, stochastic=True)),
        ("QUANT by columns, NaN in the last element", 32 * 16 + 8, np.nan,
         quant(5, 33, 9, 0x5000, out, out + 0x200, 64, 32, 2, axis=enc.AXIS_COL, flag_mode=enc.FLAGS_TRAP)),
    ):
        values = traps.copy()
        values[index] = np.float32(value)
        trap_cases.append((label, values, trap))
    for label, values, trap in trap_cases:
        data = fp32(values)
        env.load(model, PREFILL + 0x5000, data)
        later = vec(enc.VEC_GELU, 2, 16, EDGE_SOURCE, out + 0x1800, 64, 64)
        rig.add([dma_load(PREFILL + 0x5000, 0x5000, len(data), sem=1), wait(enc.QUEUE_VQ, 1, 1), trap, later])
        rig.vq_job([vec(enc.VEC_RELU, 2, 16, EDGE_SOURCE, out + 0x1800, 64, 64)], out_lo=out, out_bytes=0x2000)
        results = await run_checked(rig, f"trap on {label}", [(STATUS_ABORTED, ERR_FP_TRAP), ok])
        if results[0].index != 3:
            raise TestFailure(f"trap on {label}: model gives index {results[0].index}")

    # Keep flags of sticky descriptors only, across descriptors and jobs
    flags_src = traps.copy()
    flags_src[0] = np.nan
    flags_src[65] = np.float32(470.0)
    env.load(model, PREFILL + 0x5000, fp32(flags_src))
    rig.add([dma_load(PREFILL + 0x5000, 0x5000, 0x400)])
    rig.vq_job([vec(enc.VEC_RELU, 2, 16, 0x5000, out, 64, 64)])
    rig.vq_job([vec(enc.VEC_RELU, 2, 16, 0x5000, out, 64, 64, flag_mode=enc.FLAGS_IGNORE), quant(2, 1, 32, 0x5100, out + 0x100, out + 0x200, 0, 0, 0)])
    rig.vq_job([quant(2, 1, 32, 0x5100, out + 0x100, out + 0x200, 0, 0, 0, flag_mode=enc.FLAGS_TRAP)])
    rig.vq_job([vec(enc.VEC_RELU, 2, 16, EDGE_SOURCE, out, 64, 64)])
    results = await run_checked(rig, "sticky flags across descriptors and jobs", [ok] * 5)
    got = [result.flags for result in results[1:]]
    if got[0] & 1 == 0 or got[1] != 8 or got[2] != 8 or got[3]:
        raise TestFailure(f"flags of the model's jobs {got} do not follow the planned mix")

    # Run the largest VEC that fits the scratchpad, in place over all of it
    whole = env.spm_bytes
    data = fp32(rng.standard_normal(whole // 4))
    env.load(model, PREFILL + 0x10_0000, data)
    rig.add([dma_load(PREFILL + 0x10_0000, 0, whole, sem=1), wait(enc.QUEUE_VQ, 1, 1),
             enc.Vec(ops=enc.VEC_GELU, flag_mode=enc.FLAGS_STICKY, rows=1, cols=whole // 4, src_addr=0, dst_addr=0, **enc.signal_fields(2)),
             wait(enc.QUEUE_DMA, 2, 1), dma_store(0, EDGE_CHECK + 0xA0_0000, whole)])
    await run_checked(rig, f"VEC of one row of {whole // 4} columns in place over the whole scratchpad", [ok])
    env.log.info("VQ edges done in %.0f s", time.monotonic() - started)


# A trap in the last element of a VQ descriptor against a DMA error of a later descriptor

SPM_TRAP = 0x4000
TRAP_AT = 2
TRAP_LOAD_AT = 3
TRAP_SWEEP = 8


def trap_subjects(training):
    by_rows = enc.Quant(fmt=2, round=enc.ROUND_SR if training else enc.ROUND_RNE, flag_mode=enc.FLAGS_TRAP, rows=3, cols=40, src_addr=SPM_TRAP,
                        dst_addr=SPM_SUBJECT_DST, scale_addr=SPM_SUBJECT_SCALES, src_pitch=160, dst_pitch=64, scale_pitch=2)
    if training:
        by_columns = enc.Quant(fmt=5, axis=enc.AXIS_COL, round=enc.ROUND_SR, flag_mode=enc.FLAGS_TRAP, rows=40, cols=12, src_addr=SPM_TRAP,
                               dst_addr=SPM_SUBJECT_DST, scale_addr=SPM_SUBJECT_SCALES, src_pitch=64, dst_pitch=32, scale_pitch=2)
        return [("QUANT E4M3 by rows, stochastic", by_rows, 2 * 40 + 39), ("QUANT E2M1 by columns, stochastic", by_columns, 39 * 16 + 11)]
    vec_trap = enc.Vec(ops=enc.VEC_SCALE | enc.VEC_GELU, flag_mode=enc.FLAGS_TRAP, rows=6, cols=40, src_addr=SPM_TRAP, dst_addr=SPM_SUBJECT_DST,
                       scale_addr=SPM_SCALE, src_pitch=160, dst_pitch=160)
    return [("VEC scale and GELU", vec_trap, 5 * 40 + 39), ("QUANT E4M3 by rows", by_rows, 2 * 40 + 39)]


@cocotb.test()
async def vq_trap_sweep(dut):
    """A trap on the last element of a VEC or QUANT, swept cycle by cycle against a DMA read error of a later descriptor."""
    env, rng, model, ring, rig, probe = await start_sweep(dut)
    log = dut._log
    started = time.monotonic()
    seed = 0x7AB0000

    # Load the clean source, the scales and old destination bytes
    images = {
        SPM_CLEAN: fp32(rng.standard_normal(SOURCE_BYTES // 4)),
        SPM_SCALE: fp32(rng.uniform(0.5, 2.0, 64)),
        SPM_SUBJECT_DST: rng.integers(0, 256, SUBJECT_BYTES, dtype=np.uint8).tobytes(),
        SPM_LATER_DST: rng.integers(0, 256, LATER_BYTES, dtype=np.uint8).tobytes(),
    }
    body = prefill_body(env, model, images, PREFILL)
    env.load(model, FAIL, bytes(64))
    rig.add(body)
    await env.run(ring, model)

    failures = []
    for number, (name, trap, last) in enumerate(trap_subjects(env.training)):
        clean = replace(trap, src_addr=SPM_CLEAN, flag_mode=enc.FLAGS_STICKY)

        # Load a source whose last element is NaN, and take the trapping result from the model
        values = rng.standard_normal(SOURCE_BYTES // 4).astype(np.float32)
        values[last] = np.nan
        image = PREFILL + 0x10_0000 * (number + 1)
        env.load(model, image, fp32(values))
        rig.add([dma_load(image, SPM_TRAP, SOURCE_BYTES)])
        rig.add([wait(enc.QUEUE_VQ, 0, 0), trap], seed=seed)
        results = await rig.run()
        await clear_reports(env, model)
        if results[-1].error != ERR_FP_TRAP:
            raise TestFailure(f"{name}: the model does not trap: {results[-1].status}/0x{results[-1].error:02x}")
        golden = rig.spm(SPM_SUBJECT_DST, SUBJECT_BYTES)

        async def attempt(latency, resp):
            env.mem.latencies.clear()
            env.mem.add_latency(FAIL, FAIL + 64, read=latency)
            env.mem.errors.clear()
            model.mem.errors.clear()
            env.add_error(model, FAIL, FAIL + 64, resp, on_write=False)
            failing = rig.add([first_vec(), trap, dma_load(FAIL, SPM_LOAD_DST, 64), later_vec(SPM_CLEAN)], seed=seed)
            rig.add([dma_store(SPM_SUBJECT_DST, CHECK, SUBJECT_BYTES, sem=1), wait(enc.QUEUE_VQ, 1, 1), replace(clean, **enc.signal_fields(2)),
                     wait(enc.QUEUE_DMA, 2, 1), dma_store(SPM_SUBJECT_DST, CHECK + 0x2000, SUBJECT_BYTES)], seed=seed ^ 0x55)
            reads = len(env.mem.reads)
            probe.begin()
            problems = []
            try:
                await rig.run()
            except TestFailure as error:
                problems.append(str(error))
            await clear_reports(env, model)
            data = env.mem.read(RECORDS + 64 * failing, 64)
            record = (data[4], data[5], int.from_bytes(data[8:10], "little"), int.from_bytes(data[12:20], "little"))
            accept = next((burst.accept for burst in env.mem.reads[reads:] if burst.addr == FAIL), None)
            events = probe.events
            trap_at = next((cycle for cycle, index, code in events.errors if index == TRAP_AT and code == ERR_FP_TRAP), None)
            dma_at = next((cycle for cycle, index, code in events.errors if index == TRAP_LOAD_AT), None)
            return record, accept, trap_at, dma_at, events, problems

        # Calibrate the trap with a late DMA error and the DMA report with an early one
        record, accept, trap_at, _, _, problems = await attempt(CALIBRATION_LATENCY, RESP_SLVERR)
        if problems or record[1] != ERR_FP_TRAP or accept is None or trap_at is None:
            raise TestFailure(f"{name}: calibration with a late DMA error: record {record}, trap at {trap_at}, AR at {accept}: {problems}")
        trap_mark = trap_at - accept
        record, accept, _, dma_at, _, problems = await attempt(1, RESP_SLVERR)
        if problems or record[1] != ERR_DMA_RD_SLVERR or accept is None or dma_at is None:
            raise TestFailure(f"{name}: calibration with an early DMA error: record {record}, DMA report at {dma_at}, AR at {accept}: {problems}")
        report = dma_at - accept - 1
        centre = trap_mark - report
        log.info("%s: trap %d cycles after the failing AR, DMA report latency + %d; latency %d meets the trap", name, trap_mark, report, centre)

        # Sweep the DMA error across the trap, where a tie goes to the DMA
        offsets = set()
        for step in range(-TRAP_SWEEP, TRAP_SWEEP + 1):
            latency = max(1, centre + step)
            resp = RESP_SLVERR if step % 2 == 0 else RESP_DECERR
            code = ERR_DMA_RD_SLVERR if resp == RESP_SLVERR else ERR_DMA_RD_DECERR
            record, accept, trap_at, dma_at, events, problems = await attempt(latency, resp)
            if accept is None:
                problems.append("failing AR not seen")
                offset = None
            else:
                trap_cycle = trap_at if trap_at is not None else accept + trap_mark
                dma_cycle = dma_at if dma_at is not None else accept + latency + report
                offset = dma_cycle - trap_cycle
                offsets.add(offset)
                expected = (STATUS_ABORTED, code, TRAP_LOAD_AT, FAIL) if offset <= 0 else (STATUS_ABORTED, ERR_FP_TRAP, TRAP_AT, 0)
                if record != expected:
                    problems.append(f"record {record}, expected {expected}")
                if record[1] == ERR_FP_TRAP:
                    seen = rig.memory(CHECK, SUBJECT_BYTES)
                    bad = np.nonzero(golden[1] & (seen != golden[0]))[0]
                    if bad.size:
                        problems.append(f"trapping descriptor left 0x{SPM_SUBJECT_DST + bad[0]:x} and {bad.size - 1} more bytes unwritten")
            label = f"{name}, DMA error {offset if offset is None else f'{offset:+d}'} cycles from the trap (latency {latency})"
            if problems:
                failures.append(f"{label}: " + "; ".join(problems))
                log.error("%s FAILED: %s", label, "; ".join(problems))
            else:
                log.info("%s: record code 0x%02x index %d, memory, registers and the clean job match the model", label, record[1], record[2])
        missing = [offset for offset in range(-4, 5) if offset not in offsets]
        if missing:
            failures.append(f"{name}: DMA error offsets {missing} from the trap not reached")
        log.info("%s: offsets %s, %.0f s so far", name, sorted(offsets), time.monotonic() - started)

    raise_failures(failures)


@cocotb.test()
async def vq_largest(dut):
    """A VEC of one row of 65,535 columns in place, and a column-axis QUANT of 65,535 rows from a source pitch of 0."""
    env = Env(dut, config=MemoryConfig(read_latency=20, write_latency=20, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    rig = Rig(env, model, ring)
    most = 0xFFFF
    if 4 * most > env.spm_bytes:
        raise TestFailure(f"a row of {most} FP32 columns does not fit a scratchpad of {env.spm_bytes} bytes")
    started = time.monotonic()

    # Quantize one element repeated down 65,535 rows into 2,048 blocks of one element row
    values = rng.standard_normal(most).astype(np.float32)
    values[0] = np.float32(-2.75)
    env.load(model, PREFILL, fp32(values))
    blocks = -(-most // 32)
    column = enc.Quant(fmt=5, axis=enc.AXIS_COL, round=enc.ROUND_SR, flag_mode=enc.FLAGS_STICKY, rows=most, cols=1, src_addr=0,
                       dst_addr=0x1_0000, scale_addr=0x2_0000, src_pitch=0, **enc.signal_fields(2))
    rig.add([dma_load(PREFILL, 0, 32, sem=1), wait(enc.QUEUE_VQ, 1, 1), column, wait(enc.QUEUE_DMA, 2, 1),
             dma_store(0x1_0000, CHECK, 16 * blocks), dma_store(0x2_0000, CHECK + 0x1_0000, blocks)], seed=0x600D)
    results = await env.run(ring, model, max_cycles=400_000)
    if results[-1].status != STATUS_OK:
        raise TestFailure(f"the model does not finish the column QUANT: {results[-1].status}/0x{results[-1].error:02x}")
    env.log.info("column-axis QUANT of %d rows into %d blocks matches the model, %.0f s", most, blocks, time.monotonic() - started)

    # Run GELU over one row of 65,535 columns in place
    env.load(model, PREFILL, fp32(values))
    rig.add([dma_load(PREFILL, 0, 4 * most, sem=1), wait(enc.QUEUE_VQ, 1, 1),
             enc.Vec(ops=enc.VEC_GELU, flag_mode=enc.FLAGS_STICKY, rows=1, cols=most, src_addr=0, dst_addr=0, **enc.signal_fields(2)),
             wait(enc.QUEUE_DMA, 2, 1), dma_store(0, CHECK + 0x10_0000, 4 * most)])
    results = await rig.run(max_cycles=400_000)
    if results[-1].status != STATUS_OK:
        raise TestFailure(f"the model does not finish the long VEC: {results[-1].status}/0x{results[-1].error:02x}")
    env.log.info("VEC of one row of %d columns in place matches the model, %.0f s", most, time.monotonic() - started)

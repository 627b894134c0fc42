"""Array writer tests: result stores to system memory at long write latencies."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

import array_env
from array_env import (
    Allocator,
    Engine,
    GemmCase,
    expected_c,
    place_gemm,
    read_c,
    run_part,
    share_parts,
    steps_per_block,
)
from model import formats as fm

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Write latency of the specification's system memory, in cycles
WRITE_LATENCY = 400

# Format, K and stripes of the rate GEMMs. 28 K-steps per tile is the shortest
# tile at full rate, so it stores fastest of those. With 4 K-steps the drain
# bounds both runs at one row per cycle, the most that the array can store.
RATE_GEMMS = ((fm.FMT_E4M3, 448, 8), (fm.FMT_E4M3, 1024, 4), (fm.FMT_E4M3, 64, 8))


def dims(dut):
    return int(dut.ROWS.value), int(dut.COLS.value)


def stored_c(engine, case):
    got = np.zeros((case.m, case.n), dtype=np.uint32)
    for m in range(case.m):
        raw = engine.axi.read(case.out_mem_addr + m * case.out_pitch, 4 * case.n)
        got[m] = np.frombuffer(raw, dtype="<u4")
    return got


def check_results(dut, engine, case, expected, label, skip_rows=()):
    """Compare C, in memory or in the scratchpad, with the model."""
    got = stored_c(engine, case) if case.out_kind else read_c(engine.spm, case)
    rows = [m for m in range(case.m) if m not in skip_rows]
    bad = np.argwhere(got[rows] != expected[rows])
    assert bad.size == 0, f"{label}: {len(bad)} results differ, first at {bad[0]}"
    dut._log.info("%s: %d results match the model", label, len(rows) * case.n)


def store_cycles(engine, case, cols):
    """Cycles at which the stores of one case were taken, in order."""
    lo, hi = case.out_mem_addr, case.out_mem_addr + case.m * case.out_pitch
    taken = [c for c, a in engine.axi.taken if lo <= a < hi]
    assert len(taken) == case.m * -(-case.n // cols), f"{len(taken)} stores, expected one per row of a tile"
    return taken


def last_answer(engine, case):
    lo, hi = case.out_mem_addr, case.out_mem_addr + case.m * case.out_pitch
    return max(c for c, a, _ in engine.axi.answered if lo <= a < hi)


class WriterProbe:
    """Counts cycles of writer states that the ports do not show."""

    def __init__(self, dut):
        self.writer = dut.u_dut.u_writer
        self.held = 0
        self.spm_stalled = 0
        self.most_pending = 0
        self.spm_writes = 0

    async def run(self, engine):
        dut = engine.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.rst_n.value):
                continue
            self.held += int(self.writer.last_row_held.value)
            self.spm_stalled += int(self.writer.spm_seq_room.value) == 0
            self.spm_writes += int(dut.drain_valid.value) & int(dut.drain_ready.value)
            self.spm_writes += int(dut.drain_second_valid.value) & int(dut.drain_second_ready.value)
            self.most_pending = max(self.most_pending, len(engine.axi.responses))


async def run_rate(dut, engine, probe, fmt, k, stripes, out_kind, label):
    """Run one GEMM of stripes by 8 tiles alone and return its busy fraction and cycles."""
    rows, cols = engine.rows, engine.cols
    await engine.wait_idle(4000)
    rng = np.random.default_rng(SEED + k + out_kind)
    case = GemmCase(fmt, fmt, stripes * rows, 8 * cols, k, out_kind=out_kind,
                    out_mem_addr=0x7_0000_0000 + (k << 20), out_pitch=0x400)
    place_gemm(engine.spm, case, Allocator(), rng)
    expected = expected_c(engine.spm, case)
    engine.steps = 0
    engine.first_step = None
    probe.most_pending = 0
    start = engine.cycle
    index = len(engine.done)
    await engine.issue(index, case.descriptor())
    await engine.wait_done(index + 1, 400000)
    assert engine.done[index][1] == 0, f"{label}: done reported an error"
    check_results(dut, engine, case, expected, label)
    steps_ideal = 8 * stripes * case.blocks * steps_per_block(fmt, fmt)
    assert engine.steps == steps_ideal, f"{label}: {engine.steps} K-steps, expected {steps_ideal}"
    span = engine.last_step - engine.first_step + 1
    busy = engine.steps / span
    total = engine.done[index][2] - start
    dut._log.info("RATE %s: %d K-steps in %d cycles, busy %.4f, %d cycles from issue to done, "
                  "at most %d stores outstanding", label, engine.steps, span, busy, total, probe.most_pending)
    return busy, span, total


@cocotb.test()
async def out_mem_rate(dut):
    """A long GEMM storing to memory at 400-cycle write latency keeps the array
    as busy as the same GEMM writing the scratchpad."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"

    # Take this part's GEMMs, weighed by their K-steps and drain cycles
    part, parts = run_part()
    weights = [stripes * 8 * max(k // 32 * steps_per_block(fmt, fmt), rows) for fmt, k, stripes in RATE_GEMMS]
    gemms = [gemm for gemm, owner in zip(RATE_GEMMS, share_parts(weights, parts)) if owner == part]
    assert gemms, f"part {part} of {parts} holds no GEMM"
    dut._log.info("part %d of %d: K=%s", part, parts, ", ".join(str(k) for _, k, _ in gemms))

    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 40)
    engine.axi.stall = 0.0
    engine.axi.delay = (WRITE_LATENCY, WRITE_LATENCY)
    probe = WriterProbe(dut)
    cocotb.start_soon(probe.run(engine))
    failures = []
    for fmt, k, stripes in gemms:
        name = f"{fm.FORMAT_NAMES[fmt]} K={k}, {8 * stripes} tiles"
        busy_spm, _, _ = await run_rate(dut, engine, probe, fmt, k, stripes, 0, f"{name} to the scratchpad")
        busy_mem, _, _ = await run_rate(dut, engine, probe, fmt, k, stripes, 1, f"{name} to memory")
        dut._log.info("RATE %s: busy %.4f to memory against %.4f to the scratchpad (%+.2f%%)",
                      name, busy_mem, busy_spm, 100 * (busy_mem - busy_spm) / busy_spm)
        if busy_mem < 0.99 * busy_spm:
            failures.append(f"{name}: busy {busy_mem:.4f} to memory, {busy_spm:.4f} to the scratchpad")
    assert not failures, "; ".join(failures)


@cocotb.test()
async def out_mem_retire_full(dut):
    """Short GEMMs behind a long write latency fill the retire queue, so the
    fifth descriptor's last row waits for the first to retire."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 41)
    engine.axi.delay = (WRITE_LATENCY, WRITE_LATENCY)
    probe = WriterProbe(dut)
    cocotb.start_soon(probe.run(engine))
    rng = np.random.default_rng(SEED + 41)
    alloc = Allocator()
    cases = []
    # One descriptor writes the scratchpad, so that a waiting slot holds a scratchpad mark.
    # Whole stripes make every descriptor's last row a store.
    for index, out_kind in enumerate((1, 1, 1, 0, 1, 1, 1, 1)):
        fmt_a, fmt_b = ((fm.FMT_E4M3, fm.FMT_E5M2), (fm.FMT_MXINT8, fm.FMT_MXINT8))[index % 2]
        case = GemmCase(fmt_a, fmt_b, rows * (1 + index % 2), cols + 1, 64, out_kind=out_kind,
                        out_mem_addr=0x8_0000_0000 + index * 0x1_0000, out_pitch=0x100)
        place_gemm(engine.spm, case, alloc, rng)
        cases.append((case, expected_c(engine.spm, case)))
    dut._log.info("issuing %d short GEMMs at %d-cycle write latency", len(cases), WRITE_LATENCY)
    for index, (case, _) in enumerate(cases):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(len(cases), 100000)
    await engine.wait_idle(2000)

    # Retire order and results
    order = [d[0] for d in engine.done]
    assert order == list(range(len(cases))), f"retired in order {order}"
    assert not any(d[1] for d in engine.done), "done reported an error"
    done_cycle = {d[0]: d[2] for d in engine.done}
    for index, (case, expected) in enumerate(cases):
        check_results(dut, engine, case, expected, f"descriptor {index}")
        if case.out_kind:
            taken = store_cycles(engine, case, cols)
            answered = last_answer(engine, case)
            dut._log.info("descriptor %d: stores taken at cycles %d to %d, last response %d, retired %d",
                          index, taken[0], taken[-1], answered, done_cycle[index])
            assert answered < done_cycle[index], f"descriptor {index} retired before its stores"

    # The fifth descriptor's last store waited for the first to retire
    assert probe.held > 0, "no last row waited for room in the retire queue"
    fifth_last = store_cycles(engine, cases[4][0], cols)[-1]
    assert fifth_last >= done_cycle[0], (
        f"the fifth descriptor's last store at cycle {fifth_last}, before the first retired at {done_cycle[0]}")
    dut._log.info("a last row waited %d cycles for the retire queue; the fifth descriptor's last store "
                  "went at cycle %d, after the first retired at %d", probe.held, fifth_last, done_cycle[0])


@cocotb.test()
async def out_mem_retire_partial(dut):
    """Short GEMMs whose last stripe has fewer rows than the array fill the
    retire queue, and each fifth descriptor's last store still waits for the
    descriptor four ahead to retire."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 43)
    engine.axi.delay = (WRITE_LATENCY, WRITE_LATENCY)
    probe = WriterProbe(dut)
    cocotb.start_soon(probe.run(engine))
    rng = np.random.default_rng(SEED + 43)
    alloc = Allocator()
    cases = []
    # Leave the last PE rows of every descriptor's last tile without a store
    for index in range(8):
        fmt_a, fmt_b = ((fm.FMT_E4M3, fm.FMT_E2M1), (fm.FMT_MXINT8, fm.FMT_MXINT8))[index % 2]
        m = (index % 2) * rows + 1 + index % (rows - 1)
        case = GemmCase(fmt_a, fmt_b, m, cols + 1, 64, panel=1 + index % 2, out_kind=1,
                        out_mem_addr=0x9_0000_0000 + index * 0x1_0000, out_pitch=0x100)
        place_gemm(engine.spm, case, alloc, rng)
        cases.append((case, expected_c(engine.spm, case)))
    dut._log.info("issuing %d GEMMs of M %s at %d-cycle write latency", len(cases),
                  ", ".join(str(case.m) for case, _ in cases), WRITE_LATENCY)
    for index, (case, _) in enumerate(cases):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(len(cases), 100000)
    await engine.wait_idle(2000)

    # Check retire order and results
    order = [d[0] for d in engine.done]
    assert order == list(range(len(cases))), f"retired in order {order}"
    assert not any(d[1] for d in engine.done), "done reported an error"
    done_cycle = {d[0]: d[2] for d in engine.done}
    for index, (case, expected) in enumerate(cases):
        check_results(dut, engine, case, expected, f"descriptor {index}")
        assert last_answer(engine, case) < done_cycle[index], f"descriptor {index} retired before its stores"

    # Check that no last store went while four descriptors waited
    assert probe.held > 0, "no last row waited for room in the retire queue"
    early = []
    for index in range(4, len(cases)):
        last = store_cycles(engine, cases[index][0], cols)[-1]
        dut._log.info("descriptor %d: last store at cycle %d, descriptor %d retired at %d", index, last, index - 4,
                      done_cycle[index - 4])
        if last < done_cycle[index - 4]:
            early.append(f"descriptor {index} at cycle {last}, before descriptor {index - 4} retired at "
                         f"{done_cycle[index - 4]}")
    assert not early, "last store while four waited: " + "; ".join(early)


@cocotb.test()
async def sequence_stall(dut):
    """A descriptor that waits 6,000 cycles for its stores holds back the
    scratchpad writes of the next once 1,024 of them have been issued."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    # The writer is quiet on purpose while it waits for the late responses
    quiet_limit = array_env.QUIET_LIMIT
    array_env.QUIET_LIMIT = 8000
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 42)
    engine.axi.stall = 0.0
    probe = WriterProbe(dut)
    cocotb.start_soon(probe.run(engine))
    rng = np.random.default_rng(SEED + 42)
    alloc = Allocator()
    late = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, rows, cols, 32, out_kind=1, out_mem_addr=0x9_0000_0000,
                    out_pitch=0x100)
    place_gemm(engine.spm, late, alloc, rng)
    late_expected = expected_c(engine.spm, late)
    # Enough rows for 2,048 scratchpad writes
    many = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 64 * rows, 8 * cols, 32)
    place_gemm(engine.spm, many, alloc, rng)
    many_expected = expected_c(engine.spm, many)
    writes = many.m * (many.n // cols)
    assert writes > 1024

    # Answer the first GEMM's stores late, then the rest quickly
    engine.axi.delay = (6000, 6000)
    await engine.issue(0, late.descriptor())
    while engine.axi.bursts < late.m:
        await RisingEdge(dut.clk)
    engine.axi.delay = (2, 12)
    first_writes = probe.spm_writes
    await engine.issue(1, many.descriptor())
    await engine.wait_done(1, 20000)
    during = probe.spm_writes - first_writes
    await engine.wait_done(2, 40000)
    await engine.wait_idle(2000)
    assert [d[0] for d in engine.done] == [0, 1] and not any(d[1] for d in engine.done)
    check_results(dut, engine, late, late_expected, "late GEMM")
    check_results(dut, engine, many, many_expected, "GEMM behind it")
    dut._log.info("%d of %d scratchpad writes went while the first descriptor waited; writes stopped "
                  "for %d cycles", during, writes, probe.spm_stalled)
    assert probe.spm_stalled > 0, "scratchpad writes never stopped"
    assert during <= 1024 + 2, f"{during} scratchpad writes while the first descriptor waited"
    array_env.QUIET_LIMIT = quiet_limit


@cocotb.test()
async def long_store_error(dut):
    """SLVERR on an early row of a GEMM that stores over 2,048 rows after it is
    still reported for that GEMM, with the row's address."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 43)
    engine.axi.stall = 0.0
    rng = np.random.default_rng(SEED + 43)
    alloc = Allocator()
    case = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 2200, cols, 32, out_kind=1, out_mem_addr=0xa_0000_0000,
                    out_pitch=0x40)
    place_gemm(engine.spm, case, alloc, rng)
    expected = expected_c(engine.spm, case)
    bad_row = 3
    bad_addr = case.out_mem_addr + bad_row * case.out_pitch
    engine.axi.add_error(bad_addr, bad_addr + 32, 2)
    await engine.issue(0, case.descriptor())
    await engine.wait_done(1, 100000)
    _, error, _, code, fault, pending = engine.done[0]
    assert error == 1 and code == 0x14, f"store error reported as {error}, {code:#x}"
    assert fault == bad_addr, f"fault address {fault:#x}, expected {bad_addr:#x}"
    assert pending == 0, "done before every store response"
    check_results(dut, engine, case, expected, "rows around the failing one", skip_rows=(bad_row,))
    dut._log.info("SLVERR on row %d of %d reported with fault address %#x", bad_row, case.m, fault)

    # Abort as the command processor does, then run a clean GEMM
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    await engine.wait_idle(4000)
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    nxt = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, rows + 1, cols, 64, out_kind=1, out_mem_addr=0xb_0000_0000,
                   out_pitch=0x80)
    place_gemm(engine.spm, nxt, alloc, rng)
    nxt_expected = expected_c(engine.spm, nxt)
    await engine.issue(1, nxt.descriptor())
    await engine.wait_done(2, 20000)
    assert engine.done[1][0] == 1 and engine.done[1][1] == 0, f"done {engine.done[1]} after the abort"
    check_results(dut, engine, nxt, nxt_expected, "GEMM after the abort")

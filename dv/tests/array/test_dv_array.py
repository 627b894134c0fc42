"""Array engine tests: GEMM results against the reference model, rates, abort."""

import itertools
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from array_env import (
    ConvCase,
    place_conv,
    place_dwconv,
    FP_FORMATS,
    Allocator,
    Engine,
    bank_wait_figures,
    drain_accepted,
    GemmCase,
    expected_c,
    expected_from_codes,
    macs_per_cycle,
    place_gemm,
    read_c,
    reset_bank_figures,
    run_part,
    share_parts,
    steps_per_block,
)
from model import formats as fm
from model import gemm as model_gemm

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Minimum K-steps per tile for full rate, as the specification states them
MIN_STEPS_ZERO = 28
MIN_STEPS_LOAD = 28

# Blocks of K of the tile sweep, each run with acc=zero and acc=load
SWEEP_BLOCKS = (4, 8, 12, 13, 14, 16, 24)

# Seeds of the scratchpad stall streams of transpose_rate
TRANSPOSE_STALL_SEEDS = (35, 61)


def dims(dut):
    return int(dut.ROWS.value), int(dut.COLS.value)


def check_c(dut, spm, case, expected, label):
    got = read_c(spm, case)
    bad = np.argwhere(got != expected)
    if bad.size:
        m, n = bad[0]
        raise AssertionError(
            f"{label}: {len(bad)} of {case.m * case.n} results differ, first C[{m}][{n}] "
            f"= {got[m, n]:#010x}, expected {expected[m, n]:#010x}"
        )
    dut._log.info("%s: %d results match the model", label, case.m * case.n)


def check_untouched(spm, before, cases):
    """Bytes outside every C range keep their value."""
    mask = np.ones(len(before), dtype=bool)
    for case in cases:
        for m in range(case.m):
            base = case.out_addr + m * case.out_pitch
            mask[base : base + 4 * case.n] = False
    changed = np.argwhere((spm.image.data != before) & mask)
    assert changed.size == 0, f"byte {int(changed[0][0]):#x} outside C was written"


async def run_cases(dut, engine, cases, label, limit):
    """Issue independent GEMMs back to back and check every result."""
    before = engine.spm.image.data.copy()
    expected = [expected_c(engine.spm, case) for case in cases]
    first = len(engine.done)
    for index, case in enumerate(cases):
        await engine.issue(first + index, case.descriptor())
    await engine.wait_done(first + len(cases), limit)
    done = engine.done[first:]
    assert [d[0] for d in done] == list(range(first, first + len(cases))), f"done out of order: {done}"
    assert not any(d[1] for d in done), "done reported an error"
    await engine.wait_idle(200)
    for index, case in enumerate(cases):
        name = f"{label} #{index} {fm.FORMAT_NAMES[case.fmt_a]}x{fm.FORMAT_NAMES[case.fmt_b]} M={case.m} N={case.n} K={case.k}"
        check_c(dut, engine.spm, case, expected[index], name)
    check_untouched(engine.spm, before, cases)


@cocotb.test()
async def gemm_mxint8(dut):
    """MXINT8 GEMMs of several shapes, panels and K tails, then a K split."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED)
    rng = np.random.default_rng(SEED)
    alloc = Allocator()
    shapes = [(rows, cols, 32, 1), (2 * rows + 3, 2 * cols + 3, 100, 1), (3 * rows + 5, cols + 1, 33, 2),
              (5, 3, 1, 1), (rows * 3, cols * 2, 64, 3)]
    cases = []
    for m, n, k, panel in shapes:
        case = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, m, n, k, panel=panel)
        place_gemm(engine.spm, case, alloc, rng, pitch_slack=1)
        cases.append(case)
    await run_cases(dut, engine, cases, "mxint8", 40000)

    # Split K over two descriptors, the second reloading the first's sums
    m, n = rows + 3, cols + 2
    first = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, m, n, 64)
    place_gemm(engine.spm, first, alloc, rng)
    second = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, m, n, 45, acc=1, out_addr=first.out_addr,
                      out_pitch=first.out_pitch)
    place_gemm(engine.spm, second, alloc, rng)
    partial = expected_c(engine.spm, first)
    total = expected_c(engine.spm, second, init=partial)
    base = len(engine.done)
    await engine.issue(base, first.descriptor())
    await engine.wait_done(base + 1, 20000)
    check_c(dut, engine.spm, first, partial, "K split first half")
    await engine.issue(base + 1, second.descriptor())
    await engine.wait_done(base + 2, 20000)
    check_c(dut, engine.spm, second, total, "K split with acc=load")


@cocotb.test()
async def gemm_formats(dut):
    """Every format pair back to back, so modes change between tiles."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 1)
    rng = np.random.default_rng(SEED + 1)
    alloc = Allocator()
    pairs = [(fm.FMT_MXINT8, fm.FMT_MXINT8)] + list(itertools.product(FP_FORMATS, FP_FORMATS))
    cases = []
    for index, (fmt_a, fmt_b) in enumerate(pairs):
        k = (37, 64, 100, 161)[index % 4]
        case = GemmCase(fmt_a, fmt_b, rows + 1 + index % 3, cols + index % 5, k, panel=1 + index % 2)
        place_gemm(engine.spm, case, alloc, rng, pitch_slack=index % 2)
        cases.append(case)
    await run_cases(dut, engine, cases, "formats", 200000)


@cocotb.test()
async def scale_rewrite(dut):
    """A GEMM and a CONV each issued twice on the same addresses, with new
    operands and scales written in place between the two runs. A lane must
    read its first scale word again at every descriptor start."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 30)
    rng = np.random.default_rng(SEED + 30)
    start = 0
    index = 0
    for kind in ("GEMM", "CONV"):
        # Draw the scales of the two runs from ranges that do not meet
        for run, (scale_lo, scale_hi) in enumerate(((118, 136), (100, 117))):
            alloc = Allocator(start)
            if kind == "GEMM":
                case = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, rows, cols, 64)
                place_gemm(engine.spm, case, alloc, rng, scale_lo=scale_lo, scale_hi=scale_hi)
                gemm = case
                expected = expected_c(engine.spm, case)
            else:
                case = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, 64, 4, 4, cols, 3, 3, 1, 1)
                gemm = place_conv(engine.spm, case, alloc, rng, scale_lo=scale_lo, scale_hi=scale_hi)
                expected = expected_from_codes(gemm)
            dut._log.info("scale_rewrite: %s run %d, scales %d to %d", kind, run + 1, scale_lo, scale_hi - 1)
            await engine.issue(index, case.descriptor())
            await engine.wait_done(index + 1, 40000)
            assert not engine.done[index][1], f"{kind} run {run + 1}: done reported an error"
            await engine.wait_idle(200)
            check_c(dut, engine.spm, gemm, expected, f"{kind} run {run + 1} after the scales were rewritten"
                    if run else f"{kind} run {run + 1}")
            index += 1
        start = alloc.next


@cocotb.test()
async def gemm_contention(dut):
    """E4M3 against E2M3 with ready dropped on 60% of cycles and late reads."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.6, spm_jitter=12, seed=SEED + 7)
    rng = np.random.default_rng(SEED + 7)
    alloc = Allocator()
    cases = []
    for k, panel in ((160, 1), (250, 2)):
        case = GemmCase(fm.FMT_E4M3, fm.FMT_E2M3, 2 * rows + 1, 2 * cols + 1, k, panel=panel)
        place_gemm(engine.spm, case, alloc, rng, pitch_slack=1)
        cases.append(case)
    await run_cases(dut, engine, cases, "contention", 100000)

    # Continue the first GEMM's sums with acc=load, so the reload reads under the same stalls
    first = cases[0]
    second = GemmCase(fm.FMT_E4M3, fm.FMT_E2M3, first.m, first.n, 90, acc=1, out_addr=first.out_addr,
                      out_pitch=first.out_pitch)
    place_gemm(engine.spm, second, alloc, rng)
    total = expected_c(engine.spm, second, init=read_c(engine.spm, first))
    base = len(engine.done)
    await engine.issue(base, second.descriptor())
    await engine.wait_done(base + 1, 100000)
    check_c(dut, engine.spm, second, total, "contention with acc=load")

    # Both ports of the reload and of the drain carry rows when one of them stalls
    taken = {name: engine.spm.port(name).accepted
             for name in ("reload", "reload_second", "drain", "drain_second")}
    dut._log.info("rows taken per port: %s", ", ".join(f"{name} {count}" for name, count in taken.items()))
    for name, count in taken.items():
        assert count > 0, f"no row went to the {name} port"


@cocotb.test()
async def start_fill(dut):
    """Jobs from an idle array under scratchpad stalls: at the first K-step
    every FP8 lane has received the block it unpacks and three more words of
    its operand rows."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.5, spm_jitter=8, seed=SEED + 11)
    engine.spm.read_log = []
    rng = np.random.default_rng(SEED + 11)
    alloc = Allocator()
    issue_ctl = dut.u_dut.issue_ctl
    valid_bit = len(issue_ctl.value) - 1
    lanes = [("a", rows), ("a_second", rows), ("b", cols)]
    returned = {f"{prefix}{lane}": 0 for prefix, count in lanes for lane in range(count)}
    armed = []

    # Count the reads each port returns, and note the counts at the first K-step of a job
    async def count_reads():
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for prefix, count in lanes:
                rvalid = int(getattr(dut, f"{prefix}_rvalid").value)
                for lane in range(count):
                    if rvalid >> lane & 1:
                        returned[f"{prefix}{lane}"] += 1
            if armed and armed[-1] is None and (int(issue_ctl.value) >> valid_bit) & 1:
                armed[-1] = dict(returned)

    cocotb.start_soon(count_reads())

    # One job at a time, each from an idle array
    for index, fmt in enumerate((fm.FMT_E4M3, fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E5M2)):
        case = GemmCase(fmt, fmt, rows, cols, 1024)
        place_gemm(engine.spm, case, alloc, rng)
        expected = expected_c(engine.spm, case)
        await engine.wait_idle(1000)
        await RisingEdge(dut.clk)
        before = dict(returned)
        armed.append(None)
        await engine.issue(index, case.descriptor())
        await engine.wait_done(index + 1, 100000)
        at_step = armed[-1]
        assert at_step is not None, f"job {index}: no K-step seen"

        # Match the returned reads to their requests in each port's order
        accepted = {}
        for name, addr in engine.spm.read_log:
            accepted.setdefault(name, []).append(addr)
        regions = {"a": (case.a_addr, case.m * case.a_pitch), "b": (case.b_addr, case.n * case.b_pitch)}
        row_words = {"a": case.a_pitch // 32, "b": case.b_pitch // 32}
        for side, count in (("a", rows), ("b", cols)):
            base, size = regions[side]
            for lane in range(count):
                words = 0
                for name in (f"{side}{lane}", f"{side}_second{lane}"):
                    if name in returned:
                        got = accepted.get(name, [])[before[name]:at_step[name]]
                        words += sum(1 for addr in got if base <= 32 * addr < base + size)
                need = min(4, row_words[side])
                assert words >= need, (f"job {index}: {side.upper()} lane {lane} had {words} words of its "
                                       f"rows at the first K-step, expected at least {need}")
        dut._log.info("job %d: every lane held the start fill at the first K-step", index)
        check_c(dut, engine.spm, case, expected, f"start fill job {index}")


@cocotb.test()
async def drain_port_order(dut):
    """Short GEMMs back to back on slow, uneven reload and drain ports: every
    descriptor's results are in the scratchpad in the cycle it retires."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.5, spm_jitter=40, seed=SEED + 8)
    rng = np.random.default_rng(SEED + 8)
    alloc = Allocator()
    cases = []
    for index in range(16):
        fmt = (fm.FMT_MXINT8, fm.FMT_E4M3)[index % 2]
        case = GemmCase(fmt, fmt, rows * (1 + index % 3), cols, 32 * (1 + index % 2), acc=(index // 2) % 2)
        place_gemm(engine.spm, case, alloc, rng)
        cases.append((case, expected_c(engine.spm, case, init=read_c(engine.spm, case) if case.acc else None)))

    # Check each descriptor's C in the cycle of its done
    async def check_at_done():
        seen = 0
        while seen < len(cases):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.done_valid.value):
                continue
            case, expected = cases[int(dut.done_index.value)]
            lo = case.out_addr
            hi = case.out_addr + (case.m - 1) * case.out_pitch + 4 * case.n
            late = engine.spm.uncommitted(lo, hi)
            assert not late, f"descriptor {seen} retired with {len(late)} bytes of C not committed"
            check_c(dut, engine.spm, case, expected, f"C at the done of descriptor {seen}")
            seen += 1

    checker = cocotb.start_soon(check_at_done())
    for index, (case, _) in enumerate(cases):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(len(cases), 200000)
    await checker
    taken = {name: engine.spm.port(name).accepted
             for name in ("reload", "reload_second", "drain", "drain_second")}
    dut._log.info("rows taken per port: %s", ", ".join(f"{name} {count}" for name, count in taken.items()))
    for name, count in taken.items():
        assert count > 0, f"no row went to the {name} port"


@cocotb.test()
async def gemm_k_tail_e2m1_e5m2(dut):
    """K not a multiple of 32 with E2M1 against E5M2, and the reverse."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 2)
    rng = np.random.default_rng(SEED + 2)
    alloc = Allocator()
    cases = []
    for k in (1, 17, 31, 33, 95):
        for fmt_a, fmt_b in ((fm.FMT_E2M1, fm.FMT_E5M2), (fm.FMT_E5M2, fm.FMT_E2M1)):
            case = GemmCase(fmt_a, fmt_b, rows, cols, k)
            place_gemm(engine.spm, case, alloc, rng)
            cases.append(case)
    await run_cases(dut, engine, cases, "k tail", 100000)


async def measure(dut, engine, fmt_a, fmt_b, k, stall, label, trans_a=0, trans_b=0, banks=False, stall_seed=None):
    """Run one long GEMM alone and log its rates.

    With ``stall_seed`` the scratchpad ports draw their ready and jitter from
    a stream of their own with that seed, so that the run does not depend on
    the runs before it.
    """
    rows, cols = engine.rows, engine.cols
    await engine.wait_idle(1000)
    engine.spm.rng = engine.rng if stall_seed is None else random.Random(stall_seed)
    engine.spm.stall = stall
    engine.spm.read_jitter = engine.spm.write_jitter = 2 if stall else 0
    engine.spm.banks = banks
    rng = np.random.default_rng(SEED + k)
    case = GemmCase(fmt_a, fmt_b, 2 * rows, 2 * cols, k, panel=2, trans_a=trans_a, trans_b=trans_b)
    place_gemm(engine.spm, case, Allocator(), rng)
    expected = expected_c(engine.spm, case)
    engine.steps = 0
    engine.first_step = None
    engine.tile_ends = []
    start = engine.cycle
    index = len(engine.done)
    await engine.issue(index, case.descriptor())
    await engine.wait_done(index + 1, 400000)
    check_c(dut, engine.spm, case, expected, label)
    total = engine.done[index][2] - start
    span = engine.last_step - engine.first_step + 1
    steps_ideal = 4 * case.blocks * steps_per_block(fmt_a, fmt_b)
    peak = macs_per_cycle(fmt_a, fmt_b, rows, cols)
    busy = engine.steps / span
    macs = case.macs() / total
    dut._log.info(
        "RATE %s: K=%d, %d K-steps (ideal %d) in %d cycles from first to last step, busy %.3f, "
        "%.0f MACs per cycle from issue to done (peak %d)",
        label, k, engine.steps, steps_ideal, span, busy, macs, peak)
    assert engine.steps == steps_ideal, "K-step count differs from the tile walk"
    return busy


@cocotb.test()
async def gemm_rate(dut):
    """Long GEMMs per mode reach full rate without scratchpad stalls."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 3)
    results = []
    for fmt_a, fmt_b, k, label in (
        (fm.FMT_MXINT8, fm.FMT_MXINT8, 512, "MXINT8"),
        (fm.FMT_E4M3, fm.FMT_E4M3, 1024, "E4M3xE4M3"),
        (fm.FMT_E4M3, fm.FMT_E2M3, 1024, "E4M3xE2M3"),
        (fm.FMT_E2M1, fm.FMT_E2M1, 2048, "E2M1xE2M1"),
    ):
        results.append((label, await measure(dut, engine, fmt_a, fmt_b, k, 0.0, label)))
    busy = await measure(dut, engine, fm.FMT_E4M3, fm.FMT_E5M2, 1024, 0.2, "E4M3xE5M2 with stalls")
    for label, value in results:
        assert value >= 0.97, f"{label}: array busy {value:.3f} of its K-step cycles"
    assert busy >= 0.9, f"array busy {busy:.3f} under scratchpad stalls"


def sweep_groups():
    """Cases of the tile sweep as groups that can run in separate parts.

    The tiles up to the full-rate bound stay in one group per acc mode, since
    the first of them at full rate must be found in order. Each longer tile
    must run at full rate and forms a group of its own.
    """
    groups = []
    for acc, bound in ((0, MIN_STEPS_ZERO), (1, MIN_STEPS_LOAD)):
        short = [(acc, blocks) for blocks in SWEEP_BLOCKS if 2 * blocks <= bound]
        if short:
            groups.append(short)
        groups += [[(acc, blocks)] for blocks in SWEEP_BLOCKS if 2 * blocks > bound]
    return groups


def sweep_case(rows, cols, acc, blocks):
    return GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 2 * rows, 4 * cols, 32 * blocks, acc=acc, panel=2)


@cocotb.test()
async def gemm_tile_sweep(dut):
    """Rate against K-steps per tile, with and without acc=load, and the drain interval."""
    rows, cols = dims(dut)

    # Take this part's groups, weighed by their blocks and a fixed cost per case
    part, parts = run_part()
    groups = sweep_groups()
    weights = [sum(blocks + 4 for _, blocks in group) for group in groups]
    owners = share_parts(weights, parts)
    mine = {case for group, owner in zip(groups, owners) if owner == part for case in group}
    assert mine, f"part {part} of {parts} holds no case"
    dut._log.info("part %d of %d: %s", part, parts,
                  ", ".join(f"acc={acc} K={32 * blocks}" for acc, blocks in sorted(mine)))

    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 5)
    rng = np.random.default_rng(SEED + 5)
    full_rate = {}
    for acc in (0, 1):
        for blocks in SWEEP_BLOCKS:
            alloc = Allocator()
            case = sweep_case(rows, cols, acc, blocks)
            place_gemm(engine.spm, case, alloc, rng)
            init = read_c(engine.spm, case) if acc else None
            expected = expected_c(engine.spm, case, init=init)

            # Leave a case of another part as it would have ended, so that the
            # operands and the C loaded by acc=load match those of a whole run
            if (acc, blocks) not in mine:
                for m in range(case.m):
                    engine.spm.image.write(case.out_addr + m * case.out_pitch, expected[m].astype("<u4").tobytes())
                continue

            engine.steps = 0
            engine.first_step = None
            first_write = len(engine.spm.commits)
            index = len(engine.done)
            await engine.issue(index, case.descriptor())
            await engine.wait_done(index + 1, 100000)
            check_c(dut, engine.spm, case, expected, f"sweep acc={acc} K={case.k}")
            span = engine.last_step - engine.first_step + 1
            busy = engine.steps / span
            write_cycles = [w[0] for w in engine.spm.commits[first_write:]]
            tile_writes = [write_cycles[i : i + rows] for i in range(0, len(write_cycles), rows)]
            drain = max(t[-1] - t[0] + 1 for t in tile_writes)
            steps = 2 * blocks
            dut._log.info("SWEEP acc=%d: %d K-steps per tile, busy %.3f, drain of one tile %d cycles",
                          acc, steps, busy, drain)
            assert drain == rows, f"a tile took {drain} cycles to drain without stalls"
            if busy >= 0.999 and acc not in full_rate:
                full_rate[acc] = steps

            # A tile past the bound runs at full rate, whichever part found the first
            if acc in full_rate or steps > (MIN_STEPS_LOAD if acc else MIN_STEPS_ZERO):
                assert busy >= 0.999, f"rate fell to {busy:.3f} at {steps} K-steps per tile"
            await engine.wait_idle(200)

    # The part that holds the tiles up to the bound finds the first at full rate
    for acc, bound, label in ((0, MIN_STEPS_ZERO, "acc=zero"), (1, MIN_STEPS_LOAD, "acc=load")):
        if (acc, SWEEP_BLOCKS[0]) in mine:
            dut._log.info("SWEEP full rate from %s K-steps per tile (%s)", full_rate.get(acc), label)
            assert full_rate.get(acc) is not None and full_rate.get(acc) <= bound, "full rate needs longer tiles"


@cocotb.test()
async def abort_mid_gemm(dut):
    """Abort in the middle of a GEMM, then run the next one cleanly."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 4)
    rng = np.random.default_rng(SEED + 4)
    alloc = Allocator()
    long_case = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 4 * rows, 4 * cols, 512)
    place_gemm(engine.spm, long_case, alloc, rng)
    await engine.issue(0, long_case.descriptor())
    await ClockCycles(dut.clk, 150)
    writes_before = len(engine.spm.commits)
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    accepted_at_abort = drain_accepted(engine)
    await engine.wait_idle(5000)
    await ClockCycles(dut.clk, 5)
    await ReadOnly()
    assert int(dut.idle.value) == 1, "idle dropped while abort is held"
    assert drain_accepted(engine) == accepted_at_abort, "drain write issued after abort"
    assert len(engine.done) == 0, "done reported for an aborted GEMM"
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    dut._log.info("aborted after %d committed writes", writes_before)

    case = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, rows + 2, cols + 1, 70)
    place_gemm(engine.spm, case, alloc, rng)
    expected = expected_c(engine.spm, case)
    await engine.issue(7, case.descriptor())
    await engine.wait_done(1, 20000)
    assert engine.done[0][0] == 7
    check_c(dut, engine.spm, case, expected, "GEMM after abort")


@cocotb.test()
async def reset_mid_gemm(dut):
    """Reset in the middle of a GEMM, with a command in the first cycle after it."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 6)
    rng = np.random.default_rng(SEED + 6)
    alloc = Allocator()
    long_case = GemmCase(fm.FMT_E3M2, fm.FMT_E4M3, 4 * rows, 4 * cols, 256)
    place_gemm(engine.spm, long_case, alloc, rng)
    await engine.issue(0, long_case.descriptor())
    await ClockCycles(dut.clk, 120)

    # Hold reset for three cycles while traffic is in flight
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.cmd_valid.value = 0
    await ClockCycles(dut.clk, 3)
    await ReadOnly()
    assert int(dut.cmd_ready.value) == 0, "command taken while in reset"
    for name in ("a_valid", "a_second_valid", "drain_valid", "drain_second_valid", "reload_valid",
                 "reload_second_valid"):
        assert int(getattr(dut, name).value) == 0, f"{name} high while in reset"
    done_before = len(engine.done)

    case = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, rows + 1, cols + 3, 96)
    place_gemm(engine.spm, case, alloc, rng)
    expected = expected_c(engine.spm, case)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    dut.cmd_valid.value = 1
    dut.cmd_index.value = 5
    dut.cmd_desc.value = int.from_bytes(case.descriptor().pack(), "little")
    for _ in range(4):
        await ReadOnly()
        taken = int(dut.cmd_ready.value) == 1
        await RisingEdge(dut.clk)
        if taken:
            break
    assert taken, "command after reset not taken within three cycles"
    dut.cmd_valid.value = 0
    await engine.wait_done(done_before + 1, 20000)
    assert engine.done[done_before][0] == 5, f"done {engine.done[done_before:]} after reset"
    assert all(d[0] != 0 for d in engine.done[done_before:]), "the GEMM cut by reset reported done"
    check_c(dut, engine.spm, case, expected, "GEMM after reset")


async def run_conv_shapes(dut, seed, shapes, wide=False):
    """Issue one CONV per shape back to back, then check every result against the model.

    With wide, a label names the output channels, and the channels that
    differ are logged before the results are checked.
    """
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=seed)
    rng = np.random.default_rng(seed)
    alloc = Allocator()
    cases = []
    for index, (fa, fb, c, h, w, cout, kh, kw, s, p) in enumerate(shapes):
        case = ConvCase(fa, fb, c, h, w, cout, kh, kw, s, p)
        gemm = place_conv(engine.spm, case, alloc, rng, slack=index % 2)
        cases.append((case, gemm, expected_from_codes(gemm)))
    before = engine.spm.image.data.copy()
    for index, (case, _, _) in enumerate(cases):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(len(cases), 300000)
    assert [d[0] for d in engine.done] == list(range(len(cases))), f"done out of order: {engine.done}"

    # Name each case, and with wide log the channels that differ first
    labels = []
    for case, gemm, expected in cases:
        formats = f"CONV {fm.FORMAT_NAMES[case.fmt_a]}x{fm.FORMAT_NAMES[case.fmt_b]} C={case.c_in} "
        if wide:
            label = formats + f"Cout={case.c_out} {case.in_h}x{case.in_w} kernel {case.kernel_h}x{case.kernel_w}"
            wrong = np.unique(np.argwhere(read_c(engine.spm, gemm) != expected)[:, 1])
            if wrong.size:
                dut._log.info("%s: output channels %s differ from the model", label, wrong.tolist())
        else:
            label = formats + (f"{case.in_h}x{case.in_w} kernel {case.kernel_h}x{case.kernel_w} stride {case.stride} "
                               f"pad {case.pad}")
        labels.append(label)
    for (case, gemm, expected), label in zip(cases, labels):
        check_c(dut, engine.spm, gemm, expected, label)
    check_untouched(engine.spm, before, [g for _, g, _ in cases])


@cocotb.test()
async def conv_im2col(dut):
    """Convolutions with padding, strides 1 to 4, kernels up to 7x7 and channel tails."""
    shapes = [
        # fmt_a, fmt_b, C, H, W, Cout, kh, kw, stride, pad
        (fm.FMT_MXINT8, fm.FMT_MXINT8, 3, 9, 9, 8, 7, 7, 2, 3),
        (fm.FMT_E4M3, fm.FMT_E4M3, 24, 7, 6, 10, 3, 3, 2, 1),
        (fm.FMT_E4M3, fm.FMT_E2M3, 64, 6, 5, 9, 3, 3, 1, 1),
        (fm.FMT_E3M2, fm.FMT_E2M1, 40, 8, 8, 5, 5, 5, 4, 2),
        (fm.FMT_E2M1, fm.FMT_E2M1, 33, 5, 7, 16, 1, 1, 1, 0),
        (fm.FMT_E5M2, fm.FMT_E2M1, 8, 6, 6, 3, 2, 3, 3, 0),
    ]
    await run_conv_shapes(dut, SEED + 8, shapes)


@cocotb.test()
async def conv_wide_cout(dut):
    """CONVs past 32 output channels: every column tile scales each input block by the pixel's own scale byte."""
    shapes = [
        # fmt_a, fmt_b, C, H, W, Cout, kh, kw, stride, pad
        (fm.FMT_E5M2, fm.FMT_E2M3, 32, 5, 5, 40, 3, 3, 2, 1),
        (fm.FMT_E4M3, fm.FMT_E4M3, 64, 4, 4, 48, 3, 3, 1, 1),
        (fm.FMT_MXINT8, fm.FMT_MXINT8, 128, 3, 5, 64, 1, 1, 1, 0),
    ]
    await run_conv_shapes(dut, SEED + 44, shapes, wide=True)


@cocotb.test()
async def dwconv(dut):
    """Depthwise convolutions: channel groups inside blocks, padding, strides."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 9)
    rng = np.random.default_rng(SEED + 9)
    alloc = Allocator()
    shapes = [
        # fmt_a, fmt_b, C, H, W, kh, kw, stride, pad
        (fm.FMT_MXINT8, fm.FMT_MXINT8, 16, 6, 6, 3, 3, 1, 1),
        (fm.FMT_E4M3, fm.FMT_E2M3, 40, 7, 5, 3, 3, 2, 1),
        (fm.FMT_E2M3, fm.FMT_E3M2, 72, 5, 5, 5, 5, 1, 2),
        (fm.FMT_E2M1, fm.FMT_E5M2, 24, 6, 7, 7, 7, 3, 3),
        (fm.FMT_E5M2, fm.FMT_E2M1, 12, 9, 4, 1, 2, 4, 0),
    ]
    cases = []
    for index, (fa, fb, c, h, w, kh, kw, s, p) in enumerate(shapes):
        case = ConvCase(fa, fb, c, h, w, c, kh, kw, s, p)
        gemm, expected = place_dwconv(engine.spm, case, alloc, rng, slack=index % 2)
        cases.append((case, gemm, expected))
    before = engine.spm.image.data.copy()
    for index, (case, _, _) in enumerate(cases):
        await engine.issue(index, case.descriptor(depthwise=True))
    await engine.wait_done(len(cases), 300000)
    assert [d[0] for d in engine.done] == list(range(len(cases))), f"done out of order: {engine.done}"
    for case, gemm, expected in cases:
        label = (f"DWCONV {fm.FORMAT_NAMES[case.fmt_a]}x{fm.FORMAT_NAMES[case.fmt_b]} C={case.c_in} "
                 f"{case.in_h}x{case.in_w} kernel {case.kernel_h}x{case.kernel_w} stride {case.stride} pad {case.pad}")
        check_c(dut, engine.spm, gemm, expected, label)
    check_untouched(engine.spm, before, [g for _, g, _ in cases])


async def measure_conv(dut, engine, label, depthwise, case, alloc, rng):
    """Run one CONV or DWCONV alone, check its results against the model and
    return its busy fraction."""
    await engine.wait_idle(1000)
    if depthwise:
        gemm, expected = place_dwconv(engine.spm, case, alloc, rng)
        macs = case.m * case.c_in * case.taps
    else:
        gemm = place_conv(engine.spm, case, alloc, rng)
        expected = expected_from_codes(gemm)
        macs = case.m * case.c_out * case.taps * case.c_in
    engine.steps = 0
    engine.first_step = None
    index = len(engine.done)
    start = engine.cycle
    await engine.issue(index, case.descriptor(depthwise=depthwise))
    await engine.wait_done(index + 1, 100000)
    assert not engine.done[index][1], f"{label}: done reported an error"
    check_c(dut, engine.spm, gemm, expected, label)
    span = engine.last_step - engine.first_step + 1
    total = engine.done[index][2] - start
    dut._log.info("RATE %s: %d K-steps in %d cycles, busy %.3f, %d cycles and %.0f MACs per cycle from issue "
                  "to done", label, engine.steps, span, engine.steps / span, total, macs / total)
    return engine.steps / span


@cocotb.test()
async def conv_rate(dut):
    """K-step rate of a 3x3 CONV and of 3x3 and 7x7 DWCONVs without scratchpad stalls."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 10)
    rng = np.random.default_rng(SEED + 10)
    alloc = Allocator()
    for label, depthwise, shape in (
        ("CONV 3x3 C=64 E4M3", False, (fm.FMT_E4M3, fm.FMT_E4M3, 64, 8, 8, 2 * cols, 3, 3, 1, 1)),
        ("DWCONV 3x3 C=16 E4M3", True, (fm.FMT_E4M3, fm.FMT_E4M3, 2 * cols, 8, 8, 2 * cols, 3, 3, 1, 1)),
        ("DWCONV 7x7 C=16 E4M3", True, (fm.FMT_E4M3, fm.FMT_E4M3, 2 * cols, 8, 8, 2 * cols, 7, 7, 1, 3)),
    ):
        busy = await measure_conv(dut, engine, label, depthwise, ConvCase(*shape), alloc, rng)
        if not depthwise:
            assert busy >= 0.97, f"{label}: 36 K-steps per tile did not reach full rate"


# CONV and DWCONV rates against the 32-bank model with packed input scales.
# The CONV has 36 K-steps per tile, so the 28-step rule asks for full rate,
# judged as the tile sweep judges it. The DWCONV figures are stated in whole
# percent and are judged at that precision.
CONV_BANK_RUNS = (
    # label, depthwise, (fmt_a, fmt_b, C, H, W, Cout, kh, kw, stride, pad), required busy, as stated
    ("CONV 3x3 C=64 E4M3", False, (fm.FMT_E4M3, fm.FMT_E4M3, 64, 8, 8, 16, 3, 3, 1, 1), 0.999, "100%"),
    ("DWCONV 3x3 C=64 E4M3", True, (fm.FMT_E4M3, fm.FMT_E4M3, 64, 8, 8, 64, 3, 3, 1, 1), 0.365, "37%"),
    ("DWCONV 7x7 C=64 E4M3", True, (fm.FMT_E4M3, fm.FMT_E4M3, 64, 8, 8, 64, 7, 7, 1, 3), 0.445, "45%"),
)


@cocotb.test()
async def conv_bank_rate(dut):
    """A 3x3 CONV and 3x3 and 7x7 DWCONVs with C = 64 and packed input
    scales against the 32-bank model, each checked against the model before
    any rate is judged."""
    rows, cols = dims(dut)
    assert (rows, cols) == (16, 8), "the CONV and DWCONV rates are stated at 16 by 8"
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 11)
    engine.spm.banks = True
    model = "banks with joined reads" if engine.spm.joins else "banks without joined reads"
    rng = np.random.default_rng(SEED + 11)
    alloc = Allocator()
    results = []
    for label, depthwise, shape, required, stated in CONV_BANK_RUNS:
        case = ConvCase(*shape)
        reset_bank_figures(engine.spm)
        busy = await measure_conv(dut, engine, f"{label} {model}", depthwise, case, alloc, rng)
        assert case.ifm_scale_pitch == case.cblocks, f"{label}: input scales not packed"
        dut._log.info("%s ports: %s", label, bank_wait_figures(engine.spm))
        results.append((label, busy, required, stated))
    engine.spm.banks = False

    # Judge the rates once every result has matched the model
    missed = []
    for label, busy, required, stated in results:
        figure = f"{label} {model} busy {busy:.3f}"
        if busy < required:
            missed.append(f"{figure} < {required:.3f} ({stated})")
        else:
            dut._log.info("RATE MET: %s >= %.3f (%s)", figure, required, stated)
    assert not missed, "RATE MISS: " + "; ".join(missed)


@cocotb.test()
async def gemm_bf16(dut):
    """BF16 GEMMs of the training build, K tails of whole and partial groups."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "BF16 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 11)
    rng = np.random.default_rng(SEED + 11)
    alloc = Allocator()
    cases = []
    for k, panel in ((4, 1), (37, 2), (64, 1), (130, 2)):
        case = GemmCase(fm.FMT_BF16, fm.FMT_BF16, rows + 3, cols + 2, k, panel=panel)
        place_gemm(engine.spm, case, alloc, rng, pitch_slack=k % 2)
        cases.append(case)
    await run_cases(dut, engine, cases, "bf16", 100000)


@cocotb.test()
async def gemm_out_mem(dut):
    """FP32 results stored to system memory, then SLVERR and DECERR on stores."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 12)
    rng = np.random.default_rng(SEED + 12)
    alloc = Allocator()
    cases = []
    for index, (fmt_a, fmt_b, k, acc) in enumerate(((fm.FMT_E4M3, fm.FMT_E5M2, 70, 0),
                                                    (fm.FMT_BF16, fm.FMT_BF16, 36, 1),
                                                    (fm.FMT_MXINT8, fm.FMT_MXINT8, 40, 0))):
        case = GemmCase(fmt_a, fmt_b, 2 * rows + 1, 2 * cols + 3, k, acc=acc, panel=2, out_kind=1,
                        out_mem_addr=0x1_2345_0000 + index * 0x10_0000, out_pitch=0x1000 + 32 * index)
        place_gemm(engine.spm, case, alloc, rng)
        init = read_c(engine.spm, case) if acc else None
        cases.append((case, expected_c(engine.spm, case, init=init)))
    spm_before = engine.spm.image.data.copy()
    for index, (case, _) in enumerate(cases):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(len(cases), 100000)
    assert [d[0] for d in engine.done] == [0, 1, 2] and not any(d[1] for d in engine.done)
    check_store_retire(engine, [(i, c) for i, (c, _) in enumerate(cases)], cols)
    bursts = sum(c.m * -(-c.n // cols) for c, _ in cases)
    assert engine.axi.bursts == bursts, f"{engine.axi.bursts} store bursts, expected one per row of a tile ({bursts})"
    assert np.array_equal(engine.spm.image.data, spm_before), "a store to memory wrote the scratchpad"
    for case, expected in cases:
        got = np.zeros((case.m, case.n), dtype=np.uint32)
        for m in range(case.m):
            raw = engine.axi.read(case.out_mem_addr + m * case.out_pitch, 4 * case.n)
            got[m] = np.frombuffer(raw, dtype="<u4")
        bad = np.argwhere(got != expected)
        assert bad.size == 0, f"{len(bad)} stored results differ, first at {bad[0]}"
        written = [a for a in engine.axi.mem if case.out_mem_addr <= a < case.out_mem_addr + case.m * case.out_pitch]
        assert len(written) == 4 * case.m * case.n, "bytes outside C were stored"
    dut._log.info("%d results stored to memory match the model", sum(c.m * c.n for c, _ in cases))

    # One row of the next GEMM answers SLVERR, one of the one after DECERR
    for index, resp, code in ((3, 2, 0x14), (4, 3, 0x15)):
        case = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, rows + 2, cols, 64, out_kind=1,
                        out_mem_addr=0x2_0000_0020 + index * 0x10_0000, out_pitch=96)
        place_gemm(engine.spm, case, alloc, rng)
        bad_row = 5
        bad_addr = case.out_mem_addr + bad_row * case.out_pitch
        engine.axi.add_error(bad_addr, bad_addr + 32, resp)
        await engine.issue(index, case.descriptor())
        await engine.wait_done(index + 1, 20000)
        _, error, _, got_code, fault, pending = engine.done[index]
        assert error == 1 and got_code == code, f"store error reported as {error}, {got_code:#x}"
        assert fault == bad_addr, f"fault address {fault:#x}, expected {bad_addr:#x}"
        assert pending == 0, "done before every store response"
        dut._log.info("store error %#x reported with fault address %#x after every response", code, fault)
        await engine.wait_idle(2000)


def store_range(case):
    return case.out_mem_addr, case.out_mem_addr + case.m * case.out_pitch


def check_store_retire(engine, indexed_cases, cols):
    """Each descriptor retires after the B responses of all of its own stores,
    which the write model tells apart by address."""
    done_cycle = {d[0]: d[2] for d in engine.done}
    for index, case in indexed_cases:
        lo, hi = store_range(case)
        answered = [c for c, a, _ in engine.axi.answered if lo <= a < hi]
        bursts = case.m * -(-case.n // cols)
        assert len(answered) == bursts, f"descriptor {index}: {len(answered)} store responses, expected {bursts}"
        assert max(answered) < done_cycle[index], (
            f"descriptor {index} retired at cycle {done_cycle[index]}, before its last B response at {max(answered)}")


@cocotb.test()
async def out_mem_overlap(dut):
    """Two GEMMs that store to memory, back to back with 400-cycle write
    responses: the second runs while the first waits. Then SLVERR on the
    first of another pair while the second runs, and an abort."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 17)
    engine.axi.delay = (400, 400)
    rng = np.random.default_rng(SEED + 17)
    alloc = Allocator()

    # Build two disjoint GEMMs of several tiles each
    def gemm_pair(base):
        pair = []
        for index in range(2):
            case = GemmCase(fm.FMT_E4M3, fm.FMT_E2M3, 2 * rows + 1, 2 * cols + 3, 64, out_kind=1,
                            out_mem_addr=base + index * 0x10_0000, out_pitch=0x200)
            place_gemm(engine.spm, case, alloc, rng)
            pair.append((case, expected_c(engine.spm, case)))
        return pair

    def stored_c(case):
        got = np.zeros((case.m, case.n), dtype=np.uint32)
        for m in range(case.m):
            got[m] = np.frombuffer(engine.axi.read(case.out_mem_addr + m * case.out_pitch, 4 * case.n), dtype="<u4")
        return got

    # Run the first pair to the end
    dut._log.info("issuing two GEMMs with out_kind 1 at 400-cycle write latency")
    pair = gemm_pair(0x4_0000_0000)
    for index, (case, _) in enumerate(pair):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(2, 100000)
    assert [d[0] for d in engine.done] == [0, 1] and not any(d[1] for d in engine.done)
    for case, expected in pair:
        bad = np.argwhere(stored_c(case) != expected)
        assert bad.size == 0, f"{len(bad)} stored results differ, first at {bad[0]}"
    check_store_retire(engine, [(0, pair[0][0]), (1, pair[1][0])], cols)

    # Check that the second stored while the first waited for its responses
    first_lo, first_hi = store_range(pair[0][0])
    second_lo, second_hi = store_range(pair[1][0])
    first_last_b = max(c for c, a, _ in engine.axi.answered if first_lo <= a < first_hi)
    second_first_aw = min(c for c, a in engine.axi.taken if second_lo <= a < second_hi)
    dut._log.info("second GEMM's first store at cycle %d, first GEMM's last B response at %d",
                  second_first_aw, first_last_b)
    assert second_first_aw < first_last_b, (
        f"the second GEMM stored first at cycle {second_first_aw}, not before the first's last B response "
        f"at {first_last_b}")
    await engine.wait_idle(2000)

    # SLVERR on a row of the first of the next pair, answered while the second runs
    pair = gemm_pair(0x5_0000_0000)
    bad_addr = pair[0][0].out_mem_addr + 5 * pair[0][0].out_pitch
    engine.axi.add_error(bad_addr, bad_addr + 32, 2)
    for index, (case, _) in enumerate(pair):
        await engine.issue(2 + index, case.descriptor())
    await engine.wait_done(3, 100000)
    _, error, _, code, fault, _ = engine.done[2]
    assert error == 1 and code == 0x14, f"store error reported as {error}, {code:#x}"
    assert fault == bad_addr, f"fault address {fault:#x}, expected {bad_addr:#x}"
    second_lo, second_hi = store_range(pair[1][0])
    assert any(second_lo <= a < second_hi for _, a in engine.axi.taken), "the second GEMM had not stored yet"
    dut._log.info("SLVERR reported with fault address %#x while the second GEMM stored", fault)

    # Abort as the command processor does, and check that no store starts after it
    await RisingEdge(dut.clk)
    dut.abort.value = 1
    abort_cycle = engine.axi.cycle
    await RisingEdge(dut.clk)
    await engine.wait_idle(4000)
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    late = [(c, a) for c, a in engine.axi.taken if c > abort_cycle + 1]
    assert len(late) <= 1, f"{len(late)} stores taken after the abort: {late[:4]}"
    assert len(engine.done) == 3, f"{len(engine.done) - 3} descriptors reported after the store error"
    assert not engine.axi.responses, "engine idle with store responses outstanding"
    dut._log.info("abort left %d store(s) that were already waiting for ready", len(late))

    # Run one more GEMM after the abort
    engine.axi.delay = (2, 12)
    case = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, rows + 3, cols + 1, 40, out_kind=1,
                    out_mem_addr=0x6_0000_0000, out_pitch=0x100)
    place_gemm(engine.spm, case, alloc, rng)
    expected = expected_c(engine.spm, case)
    await engine.issue(4, case.descriptor())
    await engine.wait_done(4, 100000)
    assert engine.done[3][0] == 4 and engine.done[3][1] == 0, f"done {engine.done[3]} after the abort"
    bad = np.argwhere(stored_c(case) != expected)
    assert bad.size == 0, f"{len(bad)} stored results differ after the abort, first at {bad[0]}"
    check_store_retire(engine, [(4, case)], cols)
    dut._log.info("GEMM after the abort stored %d results that match the model", case.m * case.n)


def transposed_name(case):
    return {(0, 0): "plain", (1, 0): "A^T", (0, 1): "B^T", (1, 1): "A^T B^T"}[(case.trans_a, case.trans_b)]


def independent_c(case):
    """C from the element codes that the test wrote, zero past K, without the
    model's reading of the scratchpad image."""
    a = case.a_codes.astype(np.int64).copy()
    b = case.b_codes.astype(np.int64).copy()
    a[:, case.k :] = 0
    b[:, case.k :] = 0
    return model_gemm.compute(case.fmt_a, case.fmt_b, a, b, None, None)


@cocotb.test()
async def gemm_transpose(dut):
    """Transposed BF16 A, B and both, with M, N and K off the tile and step sizes."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "transposed operands need the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 13)
    rng = np.random.default_rng(SEED + 13)
    alloc = Allocator()
    bf16 = fm.FMT_BF16
    shapes = [
        # fmt, trans_a, trans_b, M, N, K, panel, pitch slack
        (bf16, 1, 0, 2 * rows + 5, 2 * cols + 3, 37, 2, 0),
        (bf16, 0, 1, rows + 7, 3 * cols + 5, 70, 1, 1),
        (bf16, 1, 1, 3 * rows + 1, cols + 1, 130, 2, 0),
        (bf16, 1, 1, 5, 3, 1, 1, 1),
        (fm.FMT_E4M3, 0, 0, rows + 1, cols + 1, 64, 1, 0),
        (bf16, 1, 0, rows - 1, cols - 1, 3, 1, 0),
        (bf16, 0, 0, rows + 2, cols + 2, 22, 1, 0),
        (bf16, 0, 1, 2 * rows + 3, cols + 5, 2, 2, 0),
        (bf16, 1, 1, rows + 9, 2 * cols + 7, 67, 1, 2),
    ]
    cases = []
    for fmt, trans_a, trans_b, m, n, k, panel, slack in shapes:
        case = GemmCase(fmt, fmt, m, n, k, panel=panel, trans_a=trans_a, trans_b=trans_b)
        place_gemm(engine.spm, case, alloc, rng, pitch_slack=slack)
        cases.append(case)

    # Stored rows a whole number of KiB apart
    case = GemmCase(bf16, bf16, rows + 3, cols + 3, 41, trans_a=1, trans_b=1, a_pitch=1024, b_pitch=2048)
    place_gemm(engine.spm, case, alloc, rng)
    cases.append(case)

    for case in cases:
        if case.fmt_a != bf16:
            continue
        model = expected_c(engine.spm, case)
        own = independent_c(case)
        bad = np.argwhere(model != own)
        assert bad.size == 0, f"{transposed_name(case)} M={case.m} N={case.n} K={case.k}: model and test disagree at {bad[0]}"
    dut._log.info("model and test codes agree on %d BF16 cases", sum(c.fmt_a == bf16 for c in cases))
    for case in cases:
        dut._log.info("case %s %s M=%d N=%d K=%d a_pitch=%d b_pitch=%d", fm.FORMAT_NAMES[case.fmt_a],
                      transposed_name(case), case.m, case.n, case.k, case.a_pitch, case.b_pitch)
    await run_cases(dut, engine, cases, "transpose", 200000)


@cocotb.test()
async def transpose_rate(dut):
    """Array busy on a long transposed BF16 GEMM against the same GEMM untransposed."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "transposed operands need the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(spm_stall=0.0, spm_jitter=0, seed=SEED + 14)
    bf16 = fm.FMT_BF16
    busy = {}
    runs = [("ideal", 0, 0), ("ideal", 1, 0), ("ideal", 0, 1), ("ideal", 1, 1), ("stall", 0, 0), ("stall", 1, 1),
            ("banks", 0, 0), ("banks", 1, 1)]
    # Add stall streams of fixed seeds whose first cycles can empty a B reader
    for stall_seed in TRANSPOSE_STALL_SEEDS:
        runs += [(f"stall seed {stall_seed}", trans_a, trans_b) for trans_a, trans_b in ((0, 0), (1, 0), (0, 1), (1, 1))]
    for mode, trans_a, trans_b in runs:
        label = f"BF16 {transposed_name(GemmCase(bf16, bf16, 1, 1, 1, trans_a=trans_a, trans_b=trans_b))} {mode}"
        stall = 0.2 if mode.startswith("stall") else 0.0
        stall_seed = int(mode.split()[-1]) if mode.startswith("stall seed") else None
        busy[(mode, trans_a, trans_b)] = await measure(dut, engine, bf16, bf16, 1024, stall, label, trans_a, trans_b,
                                                       banks=mode == "banks", stall_seed=stall_seed)
    engine.spm.banks = False
    slower = []
    for mode, trans_a, trans_b in runs:
        plain = busy[(mode, 0, 0)]
        if (trans_a, trans_b) != (0, 0):
            value = busy[(mode, trans_a, trans_b)]
            name = transposed_name(GemmCase(bf16, bf16, 1, 1, 1, trans_a=trans_a, trans_b=trans_b))
            dut._log.info("TRANSPOSE RATE %s %s: busy %.4f against %.4f untransposed", mode, name, value, plain)
            if value < plain:
                slower.append(f"{mode} {name}: busy {value:.4f} below untransposed {plain:.4f}")
    assert not slower, "; ".join(slower)


async def store_conv(dut, engine, case, depthwise, gemm, expected, label):
    """Run one convolution to system memory and compare the stored results."""
    index = len(engine.done)
    await engine.issue(index, case.descriptor(depthwise=depthwise))
    await engine.wait_done(index + 1, 200000)
    _, error, _, code, _, pending = engine.done[index]
    assert error == 0, f"{label}: done reported error {code:#x}"
    assert pending == 0, f"{label}: done before every store response"
    got = np.zeros((case.m, gemm.n), dtype=np.uint32)
    for p in range(case.m):
        raw = engine.axi.read(case.out_mem_addr + p * case.out_pitch, 4 * gemm.n)
        got[p] = np.frombuffer(raw, dtype="<u4")
    bad = np.argwhere(got != expected)
    assert bad.size == 0, f"{label}: {len(bad)} stored results differ, first pixel {bad[0][0]} channel {bad[0][1]}"
    lo = case.out_mem_addr
    written = [a for a in engine.axi.mem if lo <= a < lo + case.m * case.out_pitch]
    assert len(written) == 4 * case.m * gemm.n, f"{label}: bytes outside the output were stored"
    dut._log.info("%s: %d results stored to memory match the model", label, case.m * gemm.n)


@cocotb.test()
async def conv_out_mem(dut):
    """CONV and DWCONV results stored to system memory, then SLVERR in mid-store."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "out_kind 1 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 15)
    rng = np.random.default_rng(SEED + 15)
    alloc = Allocator()
    spm_before = None

    # 3x3 stride 2 pad 1 on a 9x7 input, so the last output row and column
    # reach into the bottom and right padding
    case = ConvCase(fm.FMT_E4M3, fm.FMT_E2M3, 40, 9, 7, 2 * cols + 3, 3, 3, 2, 1, out_kind=1,
                    out_mem_addr=0x3_0000_0040)
    gemm = place_conv(engine.spm, case, alloc, rng, slack=1)
    case.out_pitch = 0xa0
    gemm.out_pitch = case.out_pitch
    assert (case.out_h - 1) * 2 - 1 + 2 >= case.in_h and (case.out_w - 1) * 2 - 1 + 2 >= case.in_w
    spm_before = engine.spm.image.data.copy()
    await store_conv(dut, engine, case, False, gemm, expected_from_codes(gemm), "CONV 3x3 stride 2 pad 1")

    # DWCONV 5x5
    dw = ConvCase(fm.FMT_MXINT8, fm.FMT_MXINT8, 3 * cols + 4, 7, 6, 0, 5, 5, 1, 2, out_kind=1,
                  out_mem_addr=0x3_0010_0000)
    dw_gemm, dw_expected = place_dwconv(engine.spm, dw, alloc, rng)
    dw.out_pitch = 0x200
    spm_before = engine.spm.image.data.copy()
    await store_conv(dut, engine, dw, True, dw_gemm, dw_expected, "DWCONV 5x5")
    assert np.array_equal(engine.spm.image.data, spm_before), "a store to memory wrote the scratchpad"

    # SLVERR on two rows: the one stored first is reported, whatever its pixel
    err = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, 32, 6, 6, 2 * cols, 3, 3, 1, 1, out_kind=1,
                   out_mem_addr=0x3_0020_0000)
    place_conv(engine.spm, err, alloc, rng)
    err.out_pitch = 0x100
    late = err.out_mem_addr + (rows + 4) * err.out_pitch
    first = err.out_mem_addr + 5 * err.out_pitch + 4 * cols
    engine.axi.add_error(late, late + 32, 2)
    engine.axi.add_error(first, first + 32, 2)
    index = len(engine.done)
    await engine.issue(index, err.descriptor())
    await engine.wait_done(index + 1, 200000)
    _, error, _, code, fault, pending = engine.done[index]
    assert error == 1 and code == 0x14, f"store error reported as {error}, {code:#x}"
    assert fault == first, f"fault address {fault:#x}, expected {first:#x}"
    assert pending == 0, "done before every store response"
    dut._log.info("CONV SLVERR reported with fault address %#x after every response", fault)

    # The next descriptor runs normally
    nxt = ConvCase(fm.FMT_E5M2, fm.FMT_E4M3, 16, 5, 5, 0, 3, 3, 2, 1, out_kind=1, out_mem_addr=0x3_0030_0000)
    nxt_gemm, nxt_expected = place_dwconv(engine.spm, nxt, alloc, rng)
    await store_conv(dut, engine, nxt, True, nxt_gemm, nxt_expected, "DWCONV after SLVERR")


@cocotb.test()
async def abort_mid_transpose(dut):
    """Abort a transposed BF16 GEMM with transposed reads in flight, then run another."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "transposed operands need the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 16)
    rng = np.random.default_rng(SEED + 16)
    alloc = Allocator()
    bf16 = fm.FMT_BF16
    long_case = GemmCase(bf16, bf16, 3 * rows, 3 * cols, 1000, trans_a=1, trans_b=1)
    place_gemm(engine.spm, long_case, alloc, rng)
    await engine.issue(0, long_case.descriptor())
    await ClockCycles(dut.clk, 300)
    assert engine.steps > 0, "no K-step before the abort"
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    await ClockCycles(dut.clk, 2)
    accepted_at_abort = drain_accepted(engine)
    await engine.wait_idle(5000)
    await ClockCycles(dut.clk, 5)
    await ReadOnly()
    assert int(dut.idle.value) == 1, "idle dropped while abort is held"
    assert drain_accepted(engine) == accepted_at_abort, "drain write issued after abort"
    assert len(engine.done) == 0, "done reported for an aborted GEMM"
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    dut._log.info("aborted after %d K-steps", engine.steps)

    cases = []
    for trans_a, trans_b in ((1, 1), (0, 1)):
        case = GemmCase(bf16, bf16, rows + 3, cols + 1, 45, trans_a=trans_a, trans_b=trans_b)
        place_gemm(engine.spm, case, alloc, rng)
        cases.append(case)
    await run_cases(dut, engine, cases, "after abort", 40000)


@cocotb.test()
async def bf16_im2col(dut):
    """BF16 CONV: groups of 4 channels, channels past C zero, padding and strides."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "BF16 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 17)
    rng = np.random.default_rng(SEED + 17)
    alloc = Allocator()
    bf16 = fm.FMT_BF16
    shapes = [
        # C, H, W, Cout, kh, kw, stride, pad
        (40, 7, 6, cols + 2, 3, 3, 2, 1),
        (3, 9, 9, cols, 7, 7, 2, 3),
        (64, 5, 5, 2 * cols + 1, 3, 3, 1, 1),
        (1, 6, 5, 3, 2, 3, 3, 0),
    ]
    cases = []
    for index, (c, h, w, cout, kh, kw, s, p) in enumerate(shapes):
        case = ConvCase(bf16, bf16, c, h, w, cout, kh, kw, s, p)
        gemm = place_conv(engine.spm, case, alloc, rng, slack=index % 2)
        cases.append((case, gemm, expected_from_codes(gemm)))
    before = engine.spm.image.data.copy()
    for index, (case, _, _) in enumerate(cases):
        await engine.issue(index, case.descriptor())
    await engine.wait_done(len(cases), 300000)
    assert [d[0] for d in engine.done] == list(range(len(cases))), f"done out of order: {engine.done}"
    for case, gemm, expected in cases:
        label = (f"CONV BF16 C={case.c_in} {case.in_h}x{case.in_w} kernel {case.kernel_h}x{case.kernel_w} "
                 f"stride {case.stride} pad {case.pad}")
        check_c(dut, engine.spm, gemm, expected, label)
    check_untouched(engine.spm, before, [g for _, g, _ in cases])


@cocotb.test()
async def bf16_depthwise(dut):
    """BF16 DWCONV: 8 channels of 2 bytes per step, channel groups past the first block."""
    rows, cols = dims(dut)
    assert int(dut.TRAINING.value) == 1, "BF16 needs the training build"
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 18)
    rng = np.random.default_rng(SEED + 18)
    alloc = Allocator()
    bf16 = fm.FMT_BF16
    shapes = [
        # C, H, W, kh, kw, stride, pad
        (24, 6, 6, 3, 3, 1, 1),
        (40, 7, 5, 5, 5, 2, 2),
        (8, 9, 4, 1, 2, 4, 0),
    ]
    cases = []
    for index, (c, h, w, kh, kw, s, p) in enumerate(shapes):
        case = ConvCase(bf16, bf16, c, h, w, c, kh, kw, s, p)
        gemm, expected = place_dwconv(engine.spm, case, alloc, rng, slack=index % 2)
        cases.append((case, gemm, expected))
    before = engine.spm.image.data.copy()
    for index, (case, _, _) in enumerate(cases):
        await engine.issue(index, case.descriptor(depthwise=True))
    await engine.wait_done(len(cases), 300000)
    assert [d[0] for d in engine.done] == list(range(len(cases))), f"done out of order: {engine.done}"
    for case, gemm, expected in cases:
        label = (f"DWCONV BF16 C={case.c_in} {case.in_h}x{case.in_w} kernel {case.kernel_h}x{case.kernel_w} "
                 f"stride {case.stride} pad {case.pad}")
        check_c(dut, engine.spm, gemm, expected, label)
    check_untouched(engine.spm, before, [g for _, g, _ in cases])

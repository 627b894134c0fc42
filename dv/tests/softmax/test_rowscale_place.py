"""Cost of the VEC row scale against the placement of the statistics"""

import os
from pathlib import Path

import cocotb
import numpy as np

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, dma_load

from smx_jobs import SEM_LOADS, SEM_VQ, Host, Scenario
from test_softmax_rate import VqTimes, vq_chain

# The VEC of the Rate section of the Vector unit and quantizer specification
ROWS = 256
COLS = 64
PITCH = 256
SOURCE = 0x10000
RESIDUAL = 0x20080
DESTINATION = 0x70100

# The bank map repeats every 32 KiB, so statistics at 32-byte steps through one
# such span take every placement that the banks tell apart
STATS_BASE = 0x40000
STATS_SPAN = 0x8000
STATS_STEP = 32
STATS_BYTES = 4 * 4 * ROWS

# Row-scale cost in cycles over every placement of the statistics, least and
# most, with a residual add and without one, as the Rate section gives them
COST_RESIDUAL = (68, 151)
COST_PLAIN = (-61, 32)

RESIDUAL_OPS = enc.VEC_RESIDUAL | enc.VEC_RELU
BASELINES = ("plain", "residual")
SCALED = (("plain recip", "plain"), ("residual alpha", "residual"), ("residual recip", "residual"))


def placements():
    """Statistics addresses of this run: ROWSCALE_PLACES holds offsets into the span, or first:count in steps."""
    text = os.environ.get("ROWSCALE_PLACES", "").strip()
    if not text:
        raise TestFailure("ROWSCALE_PLACES names no placement of the statistics")
    try:
        if ":" in text:
            first, count = (int(part, 0) for part in text.split(":"))
            offsets = [STATS_STEP * (first + number) for number in range(count)]
        else:
            offsets = [int(part, 0) for part in text.split(",")]
    except ValueError:
        raise TestFailure(f"cannot read ROWSCALE_PLACES={text!r}") from None
    if not offsets or len(set(offsets)) != len(offsets):
        raise TestFailure(f"ROWSCALE_PLACES={text!r} names no placement, or one twice")
    for offset in offsets:
        if offset % STATS_STEP or not 0 <= offset < STATS_SPAN:
            raise TestFailure(f"statistics offset 0x{offset:x} is not a multiple of {STATS_STEP} inside the 32 KiB span")
    return [STATS_BASE + offset for offset in offsets]


def build(host, rng, places):
    """Load the tensors, run the two VECs without the row scale, the three row-scaled VECs at each placement, then the first two again."""
    scenario = Scenario(host, rng)
    b = scenario.builder()

    # Load the source, the residual and a statistics area that holds every placement
    source = rng.normal(0, 3, (ROWS, COLS)).astype("<f4")
    residual = rng.normal(0, 3, (ROWS, COLS)).astype("<f4")
    for addr, values in ((SOURCE, source), (RESIDUAL, residual)):
        stage = b.mem.take(values.nbytes + 64, 64)
        host.load(stage, values.tobytes())
        b.loads.append(dma_load(stage, addr, 4 * COLS, rows=ROWS, mem_row=4 * COLS, spm_row=PITCH, sem=SEM_LOADS))
    stats = rng.uniform(0.01, 2.0, (STATS_SPAN + STATS_BYTES) // 4).astype("<f4")
    b.put(stats.tobytes(), spm_addr=STATS_BASE)

    def vec(ops, rowscale, stats_addr):
        return enc.Vec(ops=ops, rowscale=rowscale, flag_mode=enc.FLAGS_STICKY, rows=ROWS, cols=COLS, src_addr=SOURCE, dst_addr=DESTINATION,
                       res_addr=RESIDUAL, src_pitch=PITCH, dst_pitch=PITCH, res_pitch=PITCH, stats_addr=stats_addr,
                       **enc.signal_fields(SEM_VQ))

    # Run each VEC on an idle engine, behind a WAIT for the one before
    def baselines(when):
        return [(("plain", when), vec(enc.VEC_RELU, 0, 0)), (("residual", when), vec(RESIDUAL_OPS, 0, 0))]

    work = baselines("first")
    for place in places:
        work += [(("plain recip", place), vec(enc.VEC_RELU, 2, place)), (("residual alpha", place), vec(RESIDUAL_OPS, 1, place)),
                 (("residual recip", place), vec(RESIDUAL_OPS, 2, place))]
    work += baselines("last")
    body = vq_chain(b.loads, [desc for _, desc in work])
    b.store(DESTINATION, PITCH * ROWS)
    scenario.add("row-scale placements", body + b.stores)
    return scenario, [label for label, _ in work]


def judge(cost, limits, what):
    """Failure text when a cost lies outside the stated range, or when no range is stated."""
    least, most = limits
    if least is None or most is None:
        return f"{what}: no stated range to judge the row-scale cost of {cost} cycles against"
    if not least <= cost <= most:
        return f"RATE MISS: {what}: the row scale costs {cost} cycles, outside {least} to {most}"
    return None


@cocotb.test()
async def place(dut):
    """Row-scale cost of one VEC layout, with and without a residual add, at the named placements of the statistics."""
    places = placements()
    table = os.environ.get("ROWSCALE_TABLE")
    if table:
        Path(table).unlink(missing_ok=True)
    sweep = os.environ.get("ROWSCALE_SWEEP") == "1"
    if sweep and not table:
        raise TestFailure("a part of the sweep needs ROWSCALE_TABLE, where the sweep reads its cycles")
    env = Env(dut, config=MemoryConfig())
    await env.start()
    if env.spm_bytes < 1024 * 1024:
        raise TestFailure(f"the layout needs the shipped 1 MiB scratchpad, this build has {env.spm_bytes // 1024} KiB")
    model = env.new_model()
    scenario, labels = build(Host.for_env(env, model), np.random.default_rng(env.seed), places)
    env.log.info("running %d VECs, with the statistics at %d placements from 0x%05x to 0x%05x", len(labels), len(places), places[0],
                 places[-1])
    times = VqTimes(env)
    try:
        results = await env.run(scenario.ring, model, use_irq=True, max_cycles=2_000 * len(labels) + 20_000)
    finally:
        times.stop()

    # Check the data and the timing of every VEC before any cost
    failures = scenario.judge(results) + scenario.unjudged()
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + "; ".join(failures[:6]))
    if len(times.takes) != len(labels) or len(times.dones) != len(labels):
        raise TestFailure(f"{len(times.takes)} VQ takes and {len(times.dones)} retirements seen, expected {len(labels)} of each")
    cycles = {label: done - take for label, take, done in zip(labels, times.takes, times.dones)}

    # Check that the VECs without the row scale take the same time before and after the others
    for kind in BASELINES:
        if cycles[(kind, "first")] != cycles[(kind, "last")]:
            raise TestFailure(f"the {kind} VEC without the row scale took {cycles[(kind, 'first')]} cycles first and "
                              f"{cycles[(kind, 'last')]} last, so the row-scale cost has no single base")
    base = {kind: cycles[(kind, "first")] for kind in BASELINES}
    env.log.info("without the row scale: %d cycles with ReLU alone, %d with a residual add", base["plain"], base["residual"])

    # Write the cycles of each placement
    costs = {}
    rows = ["stats,plain,residual,plain_recip,residual_alpha,residual_recip"]
    for place in places:
        costs[place] = {kind: cycles[(kind, place)] - base[against] for kind, against in SCALED}
        env.log.info("statistics at 0x%05x: the row scale costs %+d (recip) without a residual, %+d (alpha) and %+d (recip) with one", place,
                     *costs[place].values())
        rows.append(",".join([f"0x{place:05x}", str(base["plain"]), str(base["residual"])] + [str(cycles[(kind, place)]) for kind, _ in SCALED]))
    if table:
        Path(table).write_text("\n".join(rows) + "\n")
        env.log.info("wrote %s", table)

    # Judge each cost against its range. A part of the sweep leaves that to
    # rowscale_sweep.py, which judges every placement at once and fails on a
    # range that is not stated.
    if sweep:
        env.log.info("part of the sweep: the costs are judged by rowscale_sweep.py")
        return
    for place in places:
        for kind, limits in (("plain recip", COST_PLAIN), ("residual alpha", COST_RESIDUAL), ("residual recip", COST_RESIDUAL)):
            failure = judge(costs[place][kind], limits, f"{kind} with the statistics at 0x{place:05x}")
            if failure:
                failures.append(failure)
    unstated = [failure for failure in failures if not failure.startswith("RATE MISS")]
    if unstated:
        raise TestFailure(f"{len(unstated)} costs not judged, because COST_PLAIN or COST_RESIDUAL is not stated: " + "; ".join(unstated[:3]))
    if failures:
        raise TestFailure("; ".join(failures))

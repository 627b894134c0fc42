"""Rates of SOFTMAX and the VEC row scale at the top level"""

import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, dma_load, wait
from tb.sem_monitor import find_instance

from smx_jobs import FMT_E4M3, SEM_LOADS, SEM_VQ, Host, Scenario, block_bytes, ceil_div, fp32_bits, stats_vector_bytes, words

ROWS = 256
COLS = 256
SHORT_COLS = 64
VEC_COLS = 64
STRIPE = 16
SEM_DONE = 3

# Limits of the Rate section of the Softmax specification: (ideal, limit)
SOFTMAX_LIMITS = {COLS: (8_192, 9_011), SHORT_COLS: (2_048, 2_457)}

# A row scale adds one multiply, four stages, to the 25 of a VEC row
ROWSCALE_STAGES = 4


class VqTimes:
    """Cycles of each VQ take and retirement, found on the edges of the VQ checker's valids."""

    def __init__(self, env):
        self.env = env
        self.vq = find_instance(env.dut, "u_dv_vq_checker")
        if self.vq is None:
            raise TestFailure("VQ checker not found, so VQ descriptors cannot be timed")
        self.takes = []
        self.dones = []
        self.tasks = [cocotb.start_soon(self._takes()), cocotb.start_soon(self._dones())]

    async def _takes(self):
        vq = self.vq
        while True:
            if not int(vq.cmd_valid.value):
                await RisingEdge(vq.cmd_valid)
            await FallingEdge(self.env.clock)
            while int(vq.cmd_valid.value):
                if int(vq.cmd_ready.value):
                    self.takes.append(self.env.cycle())
                await FallingEdge(self.env.clock)

    async def _dones(self):
        vq = self.vq
        while True:
            if not int(vq.done_valid.value):
                await RisingEdge(vq.done_valid)
            await FallingEdge(self.env.clock)
            while int(vq.done_valid.value):
                self.dones.append(self.env.cycle())
                await FallingEdge(self.env.clock)

    def stop(self):
        for task in self.tasks:
            task.cancel()


def vq_chain(loads, descs):
    """The loads, then each VQ descriptor behind a WAIT for the one before, and a WAIT of the DMA queue for the last.

    Only the VQ queue waits on SEM_VQ, and the stores that follow wait on
    the last descriptor's own semaphore.
    """
    descs = descs[:-1] + [dataclasses.replace(descs[-1], signal_sem=SEM_DONE)]
    body = list(loads) + [wait(enc.QUEUE_VQ, SEM_LOADS, len(loads))]
    for number, desc in enumerate(descs):
        if number:
            body.append(wait(enc.QUEUE_VQ, SEM_VQ, 1))
        body.append(desc)
    body.append(wait(enc.QUEUE_DMA, SEM_DONE, 1))
    return body


def rate_job(host, rng, part):
    """Scores loaded once, then SOFTMAX (and for the short part VEC) descriptors one at a time, each behind a WAIT for the one before.

    The init part runs 256 x 256 with init, and the continue part 256 x 256
    without init on loaded statistics. The short part runs 256 x 64 with
    init and without. The vec part runs VECs of 256 x 64 on loaded
    statistics, a first one and then each measured one behind another VEC,
    with and without the row scale, the residual taken from columns 64 to
    127.
    """
    scenario = Scenario(host, rng)
    b = scenario.builder()
    cols = COLS if part in ("init", "continue") else SHORT_COLS + VEC_COLS
    pitch = 4 * COLS
    scores = (rng.normal(0, 3, (ROWS, cols)) * 8).astype(np.float32)
    src = b.spm.take(ROWS * pitch)
    stage = b.mem.take(ROWS * 4 * cols + 64, 64)
    host.load(stage, scores.astype("<f4").tobytes())
    b.loads.append(dma_load(stage, src, 4 * cols, rows=ROWS, mem_row=4 * cols, spm_row=pitch, sem=SEM_LOADS))
    width = COLS if part in ("init", "continue") else SHORT_COLS
    nb = ceil_div(width, 32)
    dst_pitch = words(nb * block_bytes(FMT_E4M3))
    dst, scales = b.spm.take(ROWS * dst_pitch), b.spm.take(ROWS * nb)
    vector = stats_vector_bytes(ROWS)
    if part in ("continue", "vec"):
        old = np.concatenate([rng.integers(20, 60, ROWS), rng.uniform(1.0, 100.0, ROWS), rng.uniform(0.0, 1.0, ROWS),
                              rng.uniform(0.01, 1.0, ROWS)]).astype("<f4")
        stats = b.put(old.tobytes())
    else:
        stats = b.spm.take(4 * vector)
    scale = fp32_bits(0.125)

    def softmax(init):
        return enc.Softmax(fmt=FMT_E4M3, flag_mode=enc.FLAGS_STICKY, init=init, rows=ROWS, cols=width, src_addr=src, dst_addr=dst,
                           scale_addr=scales, src_pitch=pitch, dst_pitch=dst_pitch, scale_pitch=nb, stats_addr=stats, scale=scale,
                           **enc.signal_fields(SEM_VQ))

    if part == "init":
        work = [(f"SOFTMAX 256 x {width} with init", softmax(1))]
    elif part == "continue":
        work = [(f"SOFTMAX 256 x {width} without init", softmax(0))]
    elif part == "short":
        work = [(f"SOFTMAX 256 x {width} with init", softmax(1)), (f"SOFTMAX 256 x {width} without init", softmax(0))]
    else:
        out_pitch = 4 * VEC_COLS
        out = b.spm.take(ROWS * out_pitch)

        def vec(ops, rowscale):
            return enc.Vec(ops=ops, rowscale=rowscale, flag_mode=enc.FLAGS_STICKY, rows=ROWS, cols=VEC_COLS, src_addr=src, dst_addr=out,
                           res_addr=src + 4 * SHORT_COLS, src_pitch=pitch, dst_pitch=out_pitch, res_pitch=pitch, stats_addr=stats,
                           **enc.signal_fields(SEM_VQ))

        work = [("VEC ReLU, first", vec(enc.VEC_RELU, 0)), ("VEC ReLU", vec(enc.VEC_RELU, 0)),
                 ("VEC ReLU with rowscale recip", vec(enc.VEC_RELU, 2)), ("VEC residual", vec(enc.VEC_RESIDUAL, 0)),
                 ("VEC residual with rowscale alpha", vec(enc.VEC_RESIDUAL, 1))]

    body = vq_chain(b.loads, [desc for _, desc in work])
    if part == "vec":
        b.store(out, out_pitch * ROWS)
    else:
        b.store(dst, nb * block_bytes(FMT_E4M3), ROWS, dst_pitch)
        b.store(scales, ROWS * nb)
        b.store(stats, 4 * vector)
    scenario.add(f"{part} rates", body + b.stores)
    return scenario, [label for label, _ in work]


async def measure(dut, part):
    """Run one part's ring, compare it with the model and return each descriptor's cycles from take to retirement."""
    env = Env(dut, config=MemoryConfig())
    await env.start()
    if env.spm_bytes < 512 * 1024:
        raise TestFailure(f"the rate tables need a 512 KiB scratchpad, this build has {env.spm_bytes // 1024} KiB")
    model = env.new_model()
    scenario, labels = rate_job(Host.for_env(env, model), np.random.default_rng(env.seed), part)
    times = VqTimes(env)
    try:
        results = await env.run(scenario.ring, model, use_irq=True, max_cycles=100_000)
    finally:
        times.stop()
        for label, take, done in zip(labels, times.takes, times.dones + [None] * len(labels)):
            env.log.info("%-36s taken at cycle %d, retired %s", label, take, "at cycle %d" % done if done is not None else "not yet")
    failures = scenario.judge(results) + scenario.unjudged()
    if len(times.takes) != len(labels) or len(times.dones) != len(labels):
        raise TestFailure(f"{len(times.takes)} VQ takes and {len(times.dones)} retirements seen, expected {len(labels)} of each")
    cycles = dict(zip(labels, (done - take for take, done in zip(times.takes, times.dones))))
    for label, count in cycles.items():
        env.log.info("%-36s %6d cycles from issue to retirement", label, count)

    # Check SOFTMAX against the limits of the specification
    for label, count in cycles.items():
        if label.startswith("SOFTMAX"):
            ideal, limit = SOFTMAX_LIMITS[COLS if "x 256" in label else SHORT_COLS]
            env.log.info("%s: %.3f of the ideal %d, limit %d", label, count / ideal, ideal, limit)
            if count > limit:
                failures.append(f"{label}: {count} cycles, above the limit of {limit}")
    return env, cycles, failures


@cocotb.test()
async def rate_init(dut):
    """SOFTMAX of 256 rows of 256 scores to MXFP8 with init."""
    env, cycles, failures = await measure(dut, "init")
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def rate_continue(dut):
    """SOFTMAX of 256 rows of 256 scores to MXFP8 without init, on loaded statistics."""
    env, cycles, failures = await measure(dut, "continue")
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def rate_short(dut):
    """SOFTMAX of 256 rows of 64 scores to MXFP8, with init and without."""
    env, cycles, failures = await measure(dut, "short")
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + "; ".join(failures[:6]))


@cocotb.test()
async def rate_vec(dut):
    """VEC of 256 x 64 with and without the row scale, alone and with a residual add."""
    env, cycles, failures = await measure(dut, "vec")

    # Check the row scale costs no cycle without a residual and one per 32 rows of a stripe with one
    stripes = ceil_div(VEC_COLS, STRIPE)
    plain, scaled = cycles["VEC ReLU"], cycles["VEC ReLU with rowscale recip"]
    if scaled > plain + ROWSCALE_STAGES:
        failures.append(f"VEC rowscale without residual takes {scaled} cycles against {plain} without rowscale")
    allowance = stripes * ceil_div(ROWS, 32) + ROWSCALE_STAGES
    residual, both = cycles["VEC residual"], cycles["VEC residual with rowscale alpha"]
    if both > residual + allowance:
        failures.append(f"VEC rowscale with residual takes {both} cycles against {residual} without rowscale, more than {allowance} extra")
    env.log.info("VEC %d x %d: ideal %d cycles; rowscale adds %d cycles alone and %d with a residual (allowed %d and %d)", ROWS, VEC_COLS,
                 ROWS * stripes, scaled - plain, both - residual, ROWSCALE_STAGES, allowance)
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + "; ".join(failures[:6]))

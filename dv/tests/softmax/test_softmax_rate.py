"""Rates of SOFTMAX and the VEC row scale at the top level"""

import dataclasses

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, wait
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


def rate_job(host, rng):
    """Scores loaded once, then SOFTMAX and VEC descriptors one at a time, each behind a WAIT for the one before."""
    scenario = Scenario(host, rng)
    b = scenario.builder()
    scores = (rng.normal(0, 3, (ROWS, COLS)) * 8).astype(np.float32)
    pitch = 4 * COLS
    src = b.put(b.table(scores, pitch))
    nb_long, nb_short = ceil_div(COLS, 32), ceil_div(SHORT_COLS, 32)
    long_pitch, short_pitch = words(nb_long * block_bytes(FMT_E4M3)), words(nb_short * block_bytes(FMT_E4M3))
    long_dst, long_scales = b.spm.take(ROWS * long_pitch), b.spm.take(ROWS * nb_long)
    short_dst, short_scales = b.spm.take(ROWS * short_pitch), b.spm.take(ROWS * nb_short)
    vector = stats_vector_bytes(ROWS)
    long_stats, short_stats = b.spm.take(4 * vector), b.spm.take(4 * vector)
    out_pitch = 4 * VEC_COLS
    out = b.spm.take(ROWS * out_pitch)
    scale = fp32_bits(0.125)

    def softmax(cols, init, dst, dst_pitch, scale_addr, nb, stats):
        return enc.Softmax(fmt=FMT_E4M3, flag_mode=enc.FLAGS_STICKY, init=init, rows=ROWS, cols=cols, src_addr=src, dst_addr=dst,
                           scale_addr=scale_addr, src_pitch=pitch, dst_pitch=dst_pitch, scale_pitch=nb, stats_addr=stats, scale=scale,
                           **enc.signal_fields(SEM_VQ))

    def vec(ops, rowscale, stats):
        return enc.Vec(ops=ops, rowscale=rowscale, flag_mode=enc.FLAGS_STICKY, rows=ROWS, cols=VEC_COLS, src_addr=src, dst_addr=out,
                       res_addr=src + 4 * VEC_COLS, src_pitch=pitch, dst_pitch=out_pitch, res_pitch=pitch, stats_addr=stats,
                       **enc.signal_fields(SEM_VQ))

    work = [
        ("SOFTMAX 256 x 256 with init", softmax(COLS, 1, long_dst, long_pitch, long_scales, nb_long, long_stats)),
        ("SOFTMAX 256 x 256 without init", softmax(COLS, 0, long_dst, long_pitch, long_scales, nb_long, long_stats)),
        ("SOFTMAX 256 x 64 with init", softmax(SHORT_COLS, 1, short_dst, short_pitch, short_scales, nb_short, short_stats)),
        ("SOFTMAX 256 x 64 without init", softmax(SHORT_COLS, 0, short_dst, short_pitch, short_scales, nb_short, short_stats)),
        ("VEC ReLU", vec(enc.VEC_RELU, 0, 0)),
        ("VEC ReLU with rowscale recip", vec(enc.VEC_RELU, 2, long_stats)),
        ("VEC residual", vec(enc.VEC_RESIDUAL, 0, 0)),
        ("VEC residual with rowscale alpha", vec(enc.VEC_RESIDUAL, 1, short_stats)),
    ]
    # Let only the VQ queue wait on SEM_VQ, and the stores on the last VEC's own semaphore
    work[-1] = (work[-1][0], dataclasses.replace(work[-1][1], signal_sem=SEM_DONE))
    body = list(b.loads) + [wait(enc.QUEUE_VQ, SEM_LOADS, len(b.loads))]
    for number, (_, desc) in enumerate(work):
        if number:
            body.append(wait(enc.QUEUE_VQ, SEM_VQ, 1))
        body.append(desc)
    body.append(wait(enc.QUEUE_DMA, SEM_DONE, 1))
    b.store(long_dst, nb_long * block_bytes(FMT_E4M3), ROWS, long_pitch)
    b.store(long_scales, ROWS * nb_long)
    b.store(short_dst, nb_short * block_bytes(FMT_E4M3), ROWS, short_pitch)
    b.store(short_scales, ROWS * nb_short)
    b.store(long_stats, 4 * vector)
    b.store(short_stats, 4 * vector)
    b.store(out, out_pitch * ROWS)
    scenario.add("rates", body + b.stores)
    return scenario, [label for label, _ in work]


@cocotb.test()
async def rate(dut):
    """SOFTMAX of 256 rows of 256 and of 64 scores to MXFP8, with init and without, and VEC with and without the row scale."""
    env = Env(dut, config=MemoryConfig())
    await env.start()
    if env.spm_bytes < 512 * 1024:
        raise TestFailure(f"the rate tables need a 512 KiB scratchpad, this build has {env.spm_bytes // 1024} KiB")
    model = env.new_model()
    scenario, labels = rate_job(Host.for_env(env, model), np.random.default_rng(env.seed))
    times = VqTimes(env)
    try:
        results = await env.run(scenario.ring, model, max_cycles=150_000)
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

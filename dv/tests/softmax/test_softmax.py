"""Top-level tests of SOFTMAX and the VEC row scale"""

import time

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from tb.axi_memory import MemoryConfig
from tb.env import ERR_VALID, IRQ_ALL, Env, TestFailure
from tb.sem_monitor import find_instance

import smx_cases
from smx_jobs import Host

SETTINGS = {
    "rows": MemoryConfig.stalls(0.1, read_latency=40, read_jitter=20, write_latency=20, in_order=False),
    "attention": MemoryConfig.stalls(0.15, read_latency=80, read_jitter=30, write_latency=30, in_order=False),
    "specials": MemoryConfig.stalls(0.2, read_latency=60, read_jitter=20, write_latency=20, in_order=False),
    "rejects": MemoryConfig.stalls(0.1, read_latency=20, write_latency=10),
}

# Latency of the failing read, so that its error arrives while the SOFTMAX runs
ABORT_READ_LATENCY = 700

# Memory timings of the SOFTMAX and VEC chains beside a GEMM and DMA traffic
CHAIN_TIMINGS = (
    MemoryConfig(),
    MemoryConfig.stalls(0.3, read_latency=200, read_jitter=60, write_latency=80, in_order=False),
    MemoryConfig.stalls(0.5, read_latency=10, read_jitter=5, write_latency=5),
)


async def start(dut, setting):
    env = Env(dut, config=SETTINGS[setting])
    await env.start()
    model = env.new_model()
    return env, model, Host.for_env(env, model), np.random.default_rng(env.seed)


async def run_and_judge(env, scenario, label, run_more=False, pieces=False, max_cycles=400_000, last=True):
    """Run the scenario's posted jobs on the block and the model, compare memory, then the model outcomes and float64 checks."""
    started = time.monotonic()
    model = scenario.host.model
    run = env.run_more if run_more else env.run
    begin = env.cycle()
    results = await run(scenario.ring, model, pieces=pieces, use_irq=True, max_cycles=max_cycles)
    env.log.info("%s: %d jobs in %d cycles, memory image and records match the model", label, len(results), env.cycle() - begin)
    failures = scenario.judge(results) + (scenario.unjudged() if last else [])
    env.log.info("%s: outcomes and float64 checks done in %.0f s, %d failures", label, time.monotonic() - started, len(failures))
    if failures:
        raise TestFailure(f"{label}: {len(failures)} failures: " + "; ".join(failures[:6]))
    return results


async def clear_error_log(env, model):
    await env.write("ERR_CODE", ERR_VALID)
    await env.write("IRQ_STATUS", IRQ_ALL)
    model.err_log.valid = False
    model.irq_status = 0
    env.irq_seen = 0


def report_rows(log, scenario):
    runs = [check.__self__ for expectation in scenario.expectations for check in expectation.checks]
    log.info("%d SOFTMAX descriptors, %d rows, %d outputs within the limit, largest relative error %.2e", len(runs),
             sum(run.rows_checked for run in runs), sum(run.outputs_checked for run in runs), max(run.largest_error for run in runs))
    log.info("%d results below 2^-126, largest error %.3f x 2^-149 against the limit of 2^-142",
             sum(run.tiny_checked for run in runs), max(run.tiny_worst for run in runs) / 2.0**-149)


@cocotb.test()
async def single_rows_short(dut):
    """Init-and-norm SOFTMAX over rows of 1 to 256 scores and three random lengths, FP32 results."""
    env, model, host, rng = await start(dut, "rows")
    scenario = smx_cases.single_rows(host, rng, "short")
    await run_and_judge(env, scenario, "rows of 1 to 256 scores", pieces=True)
    report_rows(env.log, scenario)


@cocotb.test()
async def single_rows_long(dut):
    """Init-and-norm SOFTMAX over rows of 1,000, 4,096 and a random length above 1,000, FP32 results."""
    env, model, host, rng = await start(dut, "rows")
    scenario = smx_cases.single_rows(host, rng, "long")
    await run_and_judge(env, scenario, "rows of 1,000 to 4,096 scores")
    report_rows(env.log, scenario)


@cocotb.test()
async def rows_subnormal(dut):
    """Rows whose results fall from 2^-130 to 2^-126, held to the absolute limit of 2^-142 there."""
    env, model, host, rng = await start(dut, "rows")
    scenario = smx_cases.subnormal_band(host, rng)
    await run_and_judge(env, scenario, "results below 2^-126")
    report_rows(env.log, scenario)


@cocotb.test()
async def rows_many(dut):
    """Tables of up to 200 rows of 1 to 24 scores, whose statistics pass waits for free entries, FP32 and E4M3 results."""
    env, model, host, rng = await start(dut, "rows")
    scenario = smx_cases.many_rows(host, rng)
    await run_and_judge(env, scenario, "many short rows")
    report_rows(env.log, scenario)


class AbortWatch:
    """Cycles in which an abort reaches the softmax stage while it is busy."""

    def __init__(self, env):
        self.env = env
        self.checker = find_instance(env.dut, "u_dv_smx_checker")
        if self.checker is None:
            raise TestFailure("softmax checker not found, so the abort cannot be timed")
        self.cycles = []
        self.busy_from = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.env.dut.clk)
            busy = int(self.checker.busy.value)
            if busy and self.busy_from is None:
                self.busy_from = self.env.cycle()
            if int(self.checker.abort.value) and busy:
                self.cycles.append(self.env.cycle())


@cocotb.test()
async def abort(dut):
    """A read error aborts a job in mid-SOFTMAX, and the jobs after it match the model and float64."""
    env, model, host, rng = await start(dut, "rows")
    env.mem.add_latency(smx_cases.ABORT_READ, smx_cases.ABORT_READ + 64, read=ABORT_READ_LATENCY)
    watch = AbortWatch(env)
    scenario = smx_cases.aborted(host, rng)
    await run_and_judge(env, scenario, "read error in mid-SOFTMAX")
    watch.task.cancel()
    if not watch.cycles:
        raise TestFailure("the read error did not reach the softmax stage while it was busy")
    env.log.info("the abort reached the softmax stage %d cycles after it took the SOFTMAX, and the clean jobs after it match",
                 watch.cycles[0] - watch.busy_from)


async def attention(dut, part):
    env, model, host, rng = await start(dut, "attention")
    scenario, jobs = smx_cases.attention(host, rng, part)
    await run_and_judge(env, scenario, f"attention, {part}", max_cycles=600_000)
    for job in jobs:
        env.log.info("%s: O within the bound (largest error %.3f of it), %d fully masked rows end at O = 0", job.label, job.largest,
                     job.empty_rows)


@cocotb.test()
async def attention_open(dut):
    """Tiled attention over 197 keys in tiles of 64, without mask and causal with the diagonal on the second tile."""
    await attention(dut, "open")


@cocotb.test()
async def attention_masked(dut):
    """Causal tiled attention with the diagonal on the first tile (q0 = k0), and with query rows masked on every tile."""
    await attention(dut, "masked")


@cocotb.test()
async def specials(dut):
    """NaN, +Inf and -Inf scores, C = 1 rows, special old statistics, sticky, ignored and trap flags, MX results in six formats."""
    env, model, host, rng = await start(dut, "specials")
    await run_and_judge(env, smx_cases.specials(host, rng), "special values and flags", pieces=True)
    err = await env.read("ERR_CODE")
    if not err & ERR_VALID or err & 0xFF != 0x32:
        raise TestFailure(f"ERR_CODE 0x{err:x} after the trapping SOFTMAX, expected code 0x32")
    env.log.info("the NaN in trap mode aborted its job with ERR_FP_TRAP and the next job ran clean")


@cocotb.test()
async def chain_timing(dut):
    """SOFTMAX statistics read by VEC row scales behind them, beside a GEMM and DMA traffic, under three memory timings."""
    env, model, host, rng = await start(dut, "specials")
    scenario = smx_cases.Scenario(host, rng)
    for number, timing in enumerate(CHAIN_TIMINGS):
        env.configure(timing)
        for _ in range(2):
            job = smx_cases.ChainJob(scenario.builder(), f"chain {scenario.jobs} under timing {number}", contention=True)
            scenario.add(job.label, job.body, [job.check])
        await run_and_judge(env, scenario, f"chains under timing {number}", run_more=number > 0, pieces=number == 1,
                            last=number == len(CHAIN_TIMINGS) - 1)


@cocotb.test()
async def rejects(dut):
    """Every illegal SOFTMAX and VEC row scale field, each followed by a clean job, then legal corner cases."""
    env, model, host, rng = await start(dut, "rejects")
    if env.training:
        raise TestFailure("this test needs the inference build, where round 1 is illegal")
    scenario = smx_cases.rejects(host, rng)
    await run_and_judge(env, scenario, "illegal fields and legal corners", max_cycles=1_000_000)
    await clear_error_log(env, model)
    refused = sum(1 for expectation in scenario.expectations if expectation.status)
    env.log.info("%d illegal descriptors refused with their codes at index 2, each followed by a clean job", refused)


@cocotb.test()
async def stochastic(dut):
    """MX results with stochastic rounding in the training build, every element a neighbour of its float64 value."""
    env, model, host, rng = await start(dut, "specials")
    if not env.training:
        raise TestFailure("this test needs the training build")
    await run_and_judge(env, smx_cases.stochastic(host, rng), "stochastic rounding", pieces=True)

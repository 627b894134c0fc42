"""Top-level tests of sparse GEMM and CONV"""

import time

import cocotb
import numpy as np

from tb.axi_memory import MemoryConfig
from tb.env import ERR_VALID, IRQ_ALL, Env, TestFailure
from tests.softmax.smx_jobs import Host

import sparse_cases as cases

SETTINGS = {
    "pairs": MemoryConfig.stalls(0.1, read_latency=40, read_jitter=20, write_latency=20, in_order=False),
    "conv": MemoryConfig.stalls(0.15, read_latency=80, read_jitter=30, write_latency=30, in_order=False),
    "rejects": MemoryConfig.stalls(0.1, read_latency=20, write_latency=10),
}

# Memory timings of the jobs that change modes from tile to tile
MODE_TIMINGS = (
    MemoryConfig(),
    MemoryConfig.stalls(0.3, read_latency=200, read_jitter=60, write_latency=80, in_order=False),
    MemoryConfig.stalls(0.5, read_latency=10, read_jitter=5, write_latency=5),
    MemoryConfig.stalls(0.1, read_latency=400, read_jitter=100, write_latency=150, in_order=True),
)

# Latency of the failing read, so that its error arrives while the sparse GEMM runs
ABORT_READ_LATENCY = 200

# Latency of the index load, far above the time the GEMM's other operands take
INDEX_LOAD_LATENCY = 600


async def start(dut, setting):
    env = Env(dut, config=SETTINGS[setting])
    await env.start()
    model = env.new_model()
    return env, model, Host.for_env(env, model), np.random.default_rng(env.seed)


async def run_and_judge(env, scenario, label, run_more=False, pieces=False, max_cycles=1_000_000, last=True):
    """Run the scenario's posted jobs on the block and the model, compare memory and registers, then the outcomes and float64 checks."""
    started = time.monotonic()
    model = scenario.host.model
    run = env.run_more if run_more else env.run
    begin = env.cycle()
    results = await run(scenario.ring, model, pieces=pieces, use_irq=True, max_cycles=max_cycles)
    env.log.info("%s: %d jobs in %d cycles, memory image, records and registers match the model", label, len(results), env.cycle() - begin)
    failures = scenario.judge(results) + (scenario.unjudged() if last else [])
    env.log.info("%s: outcomes and float64 checks done in %.0f s, %d failures", label, time.monotonic() - started, len(failures))
    if failures:
        raise TestFailure(f"{label}: {len(failures)} failures: " + "; ".join(failures[:6]))
    return results


async def pairs(dut, part):
    env, model, host, rng = await start(dut, "pairs")
    pairs = [pair for pair in cases.PAIRS if (pair[0] in (cases.FMT_E5M2, cases.FMT_E4M3)) == (part == "fp8")]
    scenario, targets = cases.format_pairs(host, rng, pairs)
    await run_and_judge(env, scenario, f"format pairs, {part}", pieces=True)
    for target in targets:
        env.log.info("%s: RMS datapath error %.3g of the RMS quantization error", target.label, target.ratio)


@cocotb.test()
async def pairs_fp8(dut):
    """Sparse GEMMs with E5M2 or E4M3 A against every MX floating-point B, K = 70 and 1,000 with an acc=load split."""
    await pairs(dut, "fp8")


@cocotb.test()
async def pairs_rest(dut):
    """Sparse GEMMs with E3M2, E2M3 or E2M1 A against every MX floating-point B, and MXINT8."""
    await pairs(dut, "rest")


@cocotb.test()
async def dense_sparse(dut):
    """Sparse GEMMs and dense GEMMs on the decompressed B give the same bytes, with NaN and Inf A and NaN scales; equal indices."""
    env, model, host, rng = await start(dut, "pairs")
    scenario, specials, equal = cases.dense_against_sparse(host, rng)
    await run_and_judge(env, scenario, "sparse against dense")
    for run, nans, infs in specials:
        env.log.info("%s: %d NaN and %d infinite outputs where expected, dense and sparse bytes equal", run.label, int(nans.sum()),
                     int(infs.sum()))
    for run, count in equal:
        env.log.info("%s: matches the model bit for bit", run.label)


@cocotb.test()
async def conv(dut):
    """Sparse CONVs at C = 3, 32, 96 and 128 and a 7x7 stride-4 one, against onnxruntime and the dense CONV."""
    env, model, host, rng = await start(dut, "conv")
    scenario, runs = cases.sparse_conv(host, rng)
    await run_and_judge(env, scenario, "sparse CONV")
    for run in runs:
        env.log.info("%s: %d outputs within the bound around onnxruntime", run.label, run.checked)


@cocotb.test()
async def modes_timing(dut):
    """Dense GEMM, sparse GEMM, sparse CONV and DWCONV back to back on the array queue, under four memory timings."""
    env, model, host, rng = await start(dut, "conv")
    scenario = cases.Scenario(host, rng)
    for number, timing in enumerate(MODE_TIMINGS):
        env.configure(timing)
        cases.add_mixed_job(scenario, f"modes under timing {number}")
        await run_and_judge(env, scenario, f"modes under timing {number}", run_more=number > 0, pieces=number == 1,
                            last=number == len(MODE_TIMINGS) - 1)


async def clear_error_log(env, model):
    await env.write("ERR_CODE", ERR_VALID)
    await env.write("IRQ_STATUS", IRQ_ALL)
    model.err_log.valid = False
    model.irq_status = 0
    env.irq_seen = 0


@cocotb.test()
async def rejects(dut):
    """Every illegal sparse field refused with its code at index 2, each followed by a clean job, then the legal corners."""
    env, model, host, rng = await start(dut, "rejects")
    scenario, refused, corners = cases.rejects(host, rng)
    await run_and_judge(env, scenario, "illegal sparse fields and legal corners")
    await clear_error_log(env, model)
    env.log.info("%d illegal descriptors refused in the %s build, %d legal corners run", len(refused),
                 "training" if env.training else "inference", len(corners))


@cocotb.test()
async def abort(dut):
    """A read error of a load in the same job aborts a sparse GEMM, and the next jobs in the ring run clean."""
    env, model, host, rng = await start(dut, "pairs")
    env.mem.add_latency(cases.ABORT_READ, cases.ABORT_READ + 64, read=ABORT_READ_LATENCY)
    await run_and_judge(env, cases.aborted(host, rng), "read error beside a sparse GEMM")


@cocotb.test()
async def index_reload(dut):
    """A slow load into an index range, ordered by a semaphore before the sparse GEMM that reads it."""
    env, model, host, rng = await start(dut, "pairs")
    scenario, runs, idx_addr = cases.index_reload(host, rng)
    env.mem.add_latency(scenario.index_source, scenario.index_source + 4096, read=INDEX_LOAD_LATENCY)
    await run_and_judge(env, scenario, "index load behind a semaphore")
    env.log.info("the second GEMM used the indices loaded behind its WAIT at 0x%x", idx_addr)


@cocotb.test()
async def index_footprints(dut):
    """A GEMM writes a sparse GEMM's index range ahead of it and another overwrites it behind it, on the array queue alone."""
    env, model, host, rng = await start(dut, "conv")
    scenario, report = cases.index_footprints(host, rng)
    await run_and_judge(env, scenario, "index range between GEMMs")
    env.log.info("sparse GEMM on FP32 results as index words: %d outputs within the bound, %d groups with equal indices", report["checked"],
                 report["equal_groups"])

"""Constrained-random job streams at the top level"""

import os

import cocotb
import numpy as np

from tb.axi_memory import MemoryConfig
from tb.env import Env
from tb.random_jobs import Features, JobGenerator
from tb.rounds import run_rounds

RING_BASE = 0x0010_0000
RING_ENTRIES = 1024
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
WATCHDOG = 10_000


def switch(name, default=0):
    return int(os.environ.get(f"NPU_RANDOM_{name}", default))


def random_config(rng):
    """AXI latency and backpressure of one round."""
    return MemoryConfig.drawn_stalls(lambda: float(rng.choice([0.0, 0.0, 0.1, 0.25, 0.4])), read_latency=int(rng.choice([0, 20, 80, 200, 400])),
                                     read_jitter=int(rng.integers(0, 60)), write_latency=int(rng.choice([0, 10, 50, 150])),
                                     in_order=bool(rng.random() < 0.3))


@cocotb.test()
async def random_jobs(dut):
    """Rings of random jobs of every descriptor kind, with AXI errors, illegal descriptors, traps and watchdog expiry."""
    env = Env(dut)
    await env.start()
    rng = np.random.default_rng(env.seed)
    features = Features(training=bool(env.training), transpose=bool(switch("TRANSPOSE")), conv_out_mem=bool(switch("CONV_OUT_MEM")),
                        errors=switch("ERROR_PERCENT", 30) / 100, softmax=bool(switch("SOFTMAX", 1)), sparse=bool(switch("SPARSE")))
    rounds, jobs = switch("ROUNDS", 2), switch("JOBS", 8)
    dut._log.info("seed %d: %d rounds of %d jobs, %s", env.seed, rounds, jobs, features)
    make_generator = lambda env, model, rng, source, dest: JobGenerator(env, model, rng, features, source, dest)
    await run_rounds(env, rng, make_generator, random_config, rounds, jobs, RING_BASE, RING_ENTRIES, RECORDS, SOURCE, DEST,
                     max_cycles=60_000 * jobs, watchdog=WATCHDOG)

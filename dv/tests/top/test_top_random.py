"""Constrained-random job streams at the top level"""

import os
import time

import cocotb
import numpy as np

from model import encode as enc
from model.errors import STATUS_OK
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure
from tb.random_jobs import Features, JobGenerator
from tb.sem_monitor import SemMonitor

RING_BASE = 0x0010_0000
RING_ENTRIES = 1024
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
WATCHDOG = 10_000


def record_addr(job_id):
    return RECORDS + 64 * job_id


def switch(name, default=0):
    return int(os.environ.get(f"NPU_RANDOM_{name}", default))


def random_config(rng):
    """AXI latency and backpressure of one round."""
    stall = lambda: float(rng.choice([0.0, 0.0, 0.1, 0.25, 0.4]))
    return MemoryConfig(
        read_latency=int(rng.choice([0, 20, 80, 200, 400])),
        read_jitter=int(rng.integers(0, 60)),
        write_latency=int(rng.choice([0, 10, 50, 150])),
        in_order=bool(rng.random() < 0.3),
        ar_stall=stall(),
        r_stall=stall(),
        aw_stall=stall(),
        w_stall=stall(),
        b_stall=stall(),
    )


@cocotb.test()
async def random_jobs(dut):
    """Rings of random jobs of every descriptor kind, with AXI errors, illegal descriptors, traps and watchdog expiry."""
    env = Env(dut)
    await env.start()
    log = dut._log
    rng = np.random.default_rng(env.seed)
    features = Features(training=bool(env.training), transpose=bool(switch("TRANSPOSE")), conv_out_mem=bool(switch("CONV_OUT_MEM")),
                        errors=switch("ERROR_PERCENT", 30) / 100)
    rounds, jobs = switch("ROUNDS", 2), switch("JOBS", 8)
    log.info("seed %d: %d rounds of %d jobs, %s", env.seed, rounds, jobs, features)
    monitor = SemMonitor(env)
    monitor.start()
    started = time.monotonic()
    job_id = 1
    for number in range(rounds):
        config = random_config(rng)
        if number:
            await env.reset()
            env.mem.mem.clear()
            env.mem.errors.clear()
            env.irq_seen = 0
            env.driver = None
        env.configure(config)
        log.info("round %d: %s", number, config)

        # Build the ring, starting at a random slot so that it can wrap
        model = env.new_model(strict=False)
        model.watchdog = WATCHDOG
        generator = JobGenerator(env, model, rng, features, SOURCE + number * 0x1000_0000, DEST + number * 0x1000_0000)
        ring = enc.Ring(RING_BASE, RING_ENTRIES)
        ring.head = ring.tail = int(rng.integers(0, RING_ENTRIES))
        bodies = []
        for _ in range(jobs):
            body, notes, _ = generator.job(job_id, record_addr(job_id))
            ring.add_job(job_id, body, record_addr(job_id), seed=int(rng.integers(0, 1 << 32)), irq=int(rng.random() < 0.5))
            bodies.append((job_id, body))
            log.info("job %d (%d descriptors): %s", job_id, len(body) + 2, "; ".join(notes))
            job_id += 1
        monitor.begin(bodies, bool(env.training), env.spm_bytes, env.rows, env.cols)

        # Run it on the block and the model and compare records, memory and registers
        begin = env.cycle()
        results = await env.run(ring, model, pieces=bool(rng.random() < 0.5), use_irq=bool(rng.random() < 0.5),
                                max_cycles=60_000 * jobs, watchdog=WATCHDOG)
        outcomes = [(result.job_id, result.status, f"0x{result.error:02x}", result.index) for result in results]
        log.info("round %d: %d cycles, outcomes (job, status, error, index) %s", number, env.cycle() - begin, outcomes)
        if len(results) != jobs:
            raise TestFailure(f"the model finished {len(results)} of {jobs} jobs")
        if monitor.violations:
            raise TestFailure(f"semaphore invariant broken ({len(monitor.violations)} times): " + "; ".join(monitor.violations[:4]))
        log.info("round %d: %s", number, monitor.report())
        done = sum(1 for result in results if result.status == STATUS_OK)
        log.info("round %d: %d jobs OK, %d aborted; %.0f s so far", number, done, jobs - done, time.monotonic() - started)
    if not monitor.checked:
        raise TestFailure("the semaphore monitor saw no scratchpad request")
    monitor.stop()

"""Rounds of random jobs"""

import time

from model import encode as enc
from model.errors import STATUS_OK

from .env import TestFailure
from .sem_monitor import SemMonitor

ROUND_SPAN = 0x1000_0000


async def run_rounds(env, rng, make_generator, make_config, rounds, jobs, ring_base, ring_entries, records, source, dest, max_cycles,
                     watchdog=0, irq=True):
    """Run rounds of random jobs under the semaphore monitor; returns the notes of every job.

    Each round after the first starts with a reset and an empty memory, and
    gets its own memory timing (make_config(rng)), model, generator
    (make_generator(env, model, rng, source, dest) with this round's
    windows) and ring, which starts at a random slot so that it can wrap.
    With watchdog the model and the block run with that job watchdog, and
    with irq each round waits on the interrupt or polls at random.
    """
    log = env.log
    monitor = SemMonitor(env)
    monitor.start()
    started = time.monotonic()
    notes_seen = []
    job_id = 1
    for number in range(rounds):
        config = make_config(rng)
        if number:
            await env.reset()
            env.mem.mem.clear()
            env.mem.errors.clear()
            env.irq_seen = 0
            env.driver = None
        env.configure(config)
        log.info("round %d: %s", number, config)

        # Build the ring
        model = env.new_model(strict=False)
        if watchdog:
            model.watchdog = watchdog
        generator = make_generator(env, model, rng, source + number * ROUND_SPAN, dest + number * ROUND_SPAN)
        ring = enc.Ring(ring_base, ring_entries)
        ring.head = ring.tail = int(rng.integers(0, ring_entries))
        bodies = []
        for _ in range(jobs):
            record = records + 64 * job_id
            body, notes, _ = generator.job(job_id, record)
            ring.add_job(job_id, body, record, seed=int(rng.integers(0, 1 << 32)), irq=int(rng.random() < 0.5))
            bodies.append((job_id, body))
            notes_seen.append(notes)
            log.info("job %d (%d descriptors): %s", job_id, len(body) + 2, "; ".join(notes))
            job_id += 1
        monitor.begin(bodies, bool(env.training), env.spm_bytes, env.rows, env.cols)

        # Run it on the block and the model and compare records, memory and registers
        begin = env.cycle()
        pieces = bool(rng.random() < 0.5)
        use_irq = irq and bool(rng.random() < 0.5)
        results = await env.run(ring, model, pieces=pieces, use_irq=use_irq, max_cycles=max_cycles, watchdog=watchdog)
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
    return notes_seen

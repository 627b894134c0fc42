"""DMA-heavy job streams at the top level, ordered against the array and the VQ by semaphores"""

import os
import time

import cocotb
import numpy as np

from model import encode as enc
from model.errors import STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.random_jobs import GAP, Allocator, Features, JobGenerator, Task
from tb.sem_monitor import SemMonitor

RING_BASE = 0x0010_0000
RING_ENTRIES = 1024
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
WATCHDOG = 40_000


def switch(name, default):
    return int(os.environ.get(f"NPU_DMA2_{name}", default))


class DmaJobGenerator(JobGenerator):
    """Jobs of many DMA descriptors in flight, beside GEMM, VEC and QUANT tasks that wait on their loads."""

    def shape(self):
        pick = self.rng.random()
        if pick < 0.4:
            return self.randint(1, 64), self.randint(1, 3), self.randint(1, 2)
        if pick < 0.8:
            return self.randint(1, 600), self.randint(1, 4), self.randint(1, 3)
        return self.randint(600, 2500), 1, self.randint(1, 2)

    def stride(self, nbytes, merged):
        if merged:
            return nbytes
        return nbytes + self.pick([self.randint(1, 63), self.randint(64, 600)])

    def stream_task(self, sems):
        """Loads that signal one semaphore, a DMA WAIT on all of them, then stores of what they loaded."""
        task = Task("dma")
        loads = []
        for _ in range(self.randint(4, 11)):
            nbytes, rows, planes = self.shape()
            merged = self.coin(0.3)
            spm_row, mem_row = self.stride(nbytes, merged), self.stride(nbytes, merged)
            spm_plane = rows * spm_row + (0 if merged and self.coin(0.5) else self.randint(0, 300))
            mem_plane = rows * mem_row + (0 if merged and self.coin(0.5) else self.randint(0, 300))
            src_span = (planes - 1) * mem_plane + (rows - 1) * mem_row + nbytes
            spm_span = (planes - 1) * spm_plane + (rows - 1) * spm_row + nbytes
            if spm_span + GAP + 64 > self.spm.room() // 2:
                continue
            src = self.mem.take(src_span + 128, 64) + self.randint(0, 63)
            self.env.load(self.model, src, bytes(self.garbage(src_span)))
            spm_addr = self.spm.take(spm_span + GAP, 1) + self.randint(0, 63)
            self.spm.next += 64
            load = dma_load(src, spm_addr, nbytes, rows, planes, mem_row, spm_row, mem_plane, spm_plane, sem=sems[0])
            task.descs.append(load)
            task.loads.append(load)
            loads.append(load)
        if not loads:
            raise MemoryError("no room for a DMA stream")
        task.descs.append(wait(enc.QUEUE_DMA, sems[0], len(loads)))
        for load in self.rng.permutation(len(loads)):
            load = loads[int(load)]
            dst_row = load.bytes + self.randint(0, 100)
            dst_plane = load.rows * dst_row + self.randint(0, 200)
            span = (load.planes - 1) * dst_plane + (load.rows - 1) * dst_row + load.bytes
            dst = self.dest.take(span + 128, 64) + self.randint(0, 63)
            store = dma_store(load.spm_addr, dst, load.bytes, load.rows, load.planes, dst_row, load.spm_row_stride, dst_plane,
                              load.spm_plane_stride)
            task.descs.append(store)
            task.stores.append(store)
        task.label = f"DMA stream of {len(loads)} loads, {sum(d.bytes * d.rows * d.planes for d in loads)} bytes"
        return task

    def job(self, job_id, record_addr):
        self.mem = Allocator(self.source_base + self.jobs * 0x80000, self.source_base + (self.jobs + 1) * 0x80000)
        self.dest = Allocator(self.dest_base + self.jobs * 0x40000, self.dest_base + (self.jobs + 1) * 0x40000)
        self.spm = Allocator(self.randint(0, 8) * 32, self.spm_bytes)
        self.jobs += 1
        sems = [int(s) for s in self.rng.permutation(8)]
        makers = [
            (2, lambda s: self.gemm_task(s)),
            (2, lambda s: self.vec_task(s)),
            (2, lambda s: self.quant_task(s)),
        ]
        tasks = []
        try:
            tasks.append(self.stream_task(sems[:1]))
            sems = sems[1:]
            for _ in range(self.randint(1, 2)):
                need, make = self.pick(makers)
                taken, sems = sems[:need], sems[need:]
                tasks.append(make(taken))
            if self.coin(0.5):
                tasks.append(self.stream_task(sems[:1]))
        except MemoryError:
            pass
        body = self.merge(tasks)
        notes = [task.label for task in tasks]
        fault = self.pick(["read", "write"]) if self.coin(self.features.errors) else "none"
        resp = self.pick([RESP_SLVERR, RESP_DECERR])
        resp_name = "SLVERR" if resp == RESP_SLVERR else "DECERR"
        loads = [load for task in tasks for load in task.loads]
        stores = [store for task in tasks for store in task.stores]
        if fault == "read" and loads:
            load = self.pick(loads)
            self.add_error(load.mem_addr + self.randint(0, load.bytes - 1), 0, resp, True)
            notes.append(f"{resp_name} on the load from 0x{load.mem_addr:x}")
        elif fault == "write" and stores:
            store = self.pick(stores)
            self.add_error(store.mem_addr + self.randint(0, store.bytes - 1), 0, resp, False)
            notes.append(f"{resp_name} on the store to 0x{store.mem_addr:x}")
        return body, notes


def stress_config(rng):
    """Read latency spread over 0 to 400 cycles, ready bursts returned out of order, R and B stalls."""
    stall = lambda: float(rng.choice([0.0, 0.1, 0.25, 0.4]))
    return MemoryConfig(
        read_latency=int(rng.choice([0, 0, 50])),
        read_jitter=int(rng.choice([400, 350])),
        write_latency=int(rng.choice([0, 40, 150])),
        in_order=False,
        ar_stall=stall(),
        r_stall=stall(),
        aw_stall=stall(),
        w_stall=stall(),
        b_stall=stall(),
    )


@cocotb.test()
async def dma_jobs(dut):
    """Rings of DMA-heavy jobs with semaphores against the array and the VQ, AXI errors and random latency."""
    env = Env(dut)
    await env.start()
    log = dut._log
    rng = np.random.default_rng(env.seed)
    features = Features(training=bool(env.training), errors=switch("ERROR_PERCENT", 35) / 100, watchdog=False)
    rounds, jobs = switch("ROUNDS", 3), switch("JOBS", 6)
    log.info("seed %d: %d rounds of %d jobs", env.seed, rounds, jobs)
    monitor = SemMonitor(env)
    monitor.start()
    started = time.monotonic()
    job_id = 1
    for number in range(rounds):
        config = stress_config(rng)
        if number:
            await env.reset()
            env.mem.mem.clear()
            env.mem.errors.clear()
            env.irq_seen = 0
            env.driver = None
        env.configure(config)
        log.info("round %d: %s", number, config)
        model = env.new_model(strict=False)
        model.watchdog = WATCHDOG
        generator = DmaJobGenerator(env, model, rng, features, SOURCE + number * 0x1000_0000, DEST + number * 0x1000_0000)
        ring = enc.Ring(RING_BASE, RING_ENTRIES)
        ring.head = ring.tail = int(rng.integers(0, RING_ENTRIES))
        bodies = []
        for _ in range(jobs):
            body, notes = generator.job(job_id, RECORDS + 64 * job_id)
            ring.add_job(job_id, body, RECORDS + 64 * job_id, seed=int(rng.integers(0, 1 << 32)), irq=int(rng.random() < 0.5))
            bodies.append((job_id, body))
            log.info("job %d (%d descriptors): %s", job_id, len(body) + 2, "; ".join(notes))
            job_id += 1
        monitor.begin(bodies, bool(env.training), env.spm_bytes, env.rows, env.cols)
        begin = env.cycle()
        results = await env.run(ring, model, pieces=bool(rng.random() < 0.5), max_cycles=80_000 * jobs, watchdog=WATCHDOG)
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

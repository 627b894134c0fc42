"""DMA-heavy job streams at the top level, ordered against the array and the VQ by semaphores"""

import os

import cocotb
import numpy as np

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import Env, wait
from tb.random_jobs import GAP, Features, JobGenerator, Task
from tb.rounds import run_rounds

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
            spm_span = (planes - 1) * spm_plane + (rows - 1) * spm_row + nbytes
            if spm_span + GAP + 64 > self.spm.room() // 2:
                continue
            loads.append(self.load_3d(task, nbytes, rows, planes, mem_row, spm_row, mem_plane, spm_plane, sems[0], slack=64))
        if not loads:
            raise MemoryError("no room for a DMA stream")
        task.descs.append(wait(enc.QUEUE_DMA, sems[0], len(loads)))
        for load in self.rng.permutation(len(loads)):
            self.store_back(task, loads[int(load)])
        task.label = f"DMA stream of {len(loads)} loads, {sum(d.bytes * d.rows * d.planes for d in loads)} bytes"
        return task

    def job(self, job_id, record_addr):
        sems = self.open_job()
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
        self.place_fault(fault, tasks, body, notes, record_addr)
        return body, notes, False


def stress_config(rng):
    """Read latency spread over 0 to 400 cycles, ready bursts returned out of order, R and B stalls."""
    return MemoryConfig.drawn_stalls(lambda: float(rng.choice([0.0, 0.1, 0.25, 0.4])), read_latency=int(rng.choice([0, 0, 50])),
                                     read_jitter=int(rng.choice([400, 350])), write_latency=int(rng.choice([0, 40, 150])), in_order=False)


@cocotb.test()
async def dma_jobs(dut):
    """Rings of DMA-heavy jobs with semaphores against the array and the VQ, AXI errors and random latency."""
    env = Env(dut)
    await env.start()
    rng = np.random.default_rng(env.seed)
    features = Features(training=bool(env.training), errors=switch("ERROR_PERCENT", 35) / 100, watchdog=False)
    rounds, jobs = switch("ROUNDS", 3), switch("JOBS", 6)
    dut._log.info("seed %d: %d rounds of %d jobs", env.seed, rounds, jobs)
    make_generator = lambda env, model, rng, source, dest: DmaJobGenerator(env, model, rng, features, source, dest)
    await run_rounds(env, rng, make_generator, stress_config, rounds, jobs, RING_BASE, RING_ENTRIES, RECORDS, SOURCE, DEST,
                     max_cycles=80_000 * jobs, watchdog=WATCHDOG, irq=False)

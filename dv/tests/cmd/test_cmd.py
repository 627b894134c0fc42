"""Command processor tests: jobs, queues, semaphores, footprints, aborts and halts"""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cmd_env import (ERR, IRQ_JOB_DONE, IRQ_JOB_ERROR, IRQ_RECORD_ERROR, IRQ_RING_HALT, REG, RESP_DECERR,
                     RESP_OKAY, RESP_SLVERR, Harness, Jobs, check_hazards, check_semaphores, check_with_model, conv_ranges,
                     conv_tap_bytes, desc_int, dma_ld, dma_st, enc, entry_footprint, gemm, model_check, softmax,
                     spec_footprint, vec, vec_rowscale, wait)

RING_BASE = 0x1_0000_0F00
SPM_A = 0x00000
SPM_B = 0x20000
SPM_C = 0x40000

# Latencies of the specification, in cycles
FIRST_FETCH_CYCLES = 3
BEAT_TO_ISSUE_CYCLES = 11

# The specification counts the first fetch at the top's AR port, and the AXI mux holds
# each AR one cycle in its FIFO on the way there, so this testbench sees it a cycle sooner
MUX_AR_CYCLES = 1


async def start(dut, seed, log2=6, head=0, budget=2000):
    h = Harness(dut, seed, budget)
    await h.start()
    await h.setup_ring(RING_BASE, log2, head)
    await h.wr("CONTROL", 1)
    return h, Jobs(h)


def pipeline_job(jobs, k=64):
    """Load, wait, GEMM, wait, VEC, store: one semaphore between each stage."""
    return jobs.make([
        dma_ld(0x8000_0000, SPM_A, 512, sem=1),
        dma_ld(0x8001_0000, SPM_B, 256, sem=1),
        wait(1, 1, 2),
        gemm(SPM_A, SPM_B, SPM_C, k=k, sem=2),
        wait(2, 2, 1),
        vec(SPM_C, 0x60000, sem=3),
        wait(0, 3, 1),
        dma_st(0x60000, 0x9000_0000, 256),
    ])


async def finish(h, jobs, job_list, log=None):
    check_semaphores(h, job_list)
    check_hazards(h)
    assert h.rready_low == 0, "the ring fetch held R ready low"
    if log:
        log.info("checked %d jobs, %d fetch bursts, %d records", len(job_list), len(h.fetches), len(h.records))


@cocotb.test()
async def cmd_basic(dut):
    """Two pipelined jobs run with OK records, HEAD, interrupt and counters."""
    h, jobs = await start(dut, 11)
    first = pipeline_job(jobs)
    second = pipeline_job(jobs, k=96)
    jobs.write(first)
    jobs.write(second)
    await h.doorbell()
    await h.wait_head(jobs.end(second))
    jobs.check_ok(first)
    jobs.check_ok(second)
    check_with_model(h, [first, second], dut._log)
    assert await h.rd("IRQ_STATUS") == IRQ_JOB_DONE
    assert await h.rd("JOBS_DONE") == 2
    assert await h.rd("JOBS_ABORTED") == 0
    assert await h.rd("DESC_RETIRED") == len(first["descs"]) + len(second["descs"])
    assert await h.rd("ERR_CODE") == 0
    cycles = await h.rd("JOB_CYCLES_LO")
    assert cycles > 10 and await h.rd("JOB_CYCLES_HI") == 0
    assert int(dut.irq.value) == 1
    await h.wr("IRQ_STATUS", IRQ_JOB_DONE)
    await ClockCycles(dut.clk, 2)
    assert int(dut.irq.value) == 0
    await finish(h, jobs, [first, second], dut._log)


@cocotb.test()
async def cmd_fetch_random_tail(dut):
    """Random jobs over a 16-entry ring with TAIL advanced in random steps."""
    h, jobs = await start(dut, 23, log2=4, head=13, budget=8000)
    h.read_latency = (1, 60)
    done = []
    for n in range(14):
        body = []
        for _ in range(h.rng.randint(0, 5)):
            kind = h.rng.randrange(3)
            base = 0x1000 * h.rng.randrange(16)
            if kind == 0:
                body.append(dma_ld(0x8000_0000 + base, base, h.rng.randint(1, 300)))
            elif kind == 1:
                body.append(gemm(base, base + 0x20000, base + 0x40000, k=32 * h.rng.randint(1, 4)))
            else:
                body.append(vec(base + 0x40000, base + 0x60000))
        job = jobs.make(body, irq=n % 2)
        descs = job["descs"]
        pos = 0
        while pos < len(descs):
            step = h.rng.randint(1, 3)
            chunk = descs[pos:pos + step]
            idx = h.write_descs(chunk)
            if job["start"] is None:
                job["start"] = idx[0]
            pos += len(chunk)
            await h.doorbell()
            await ClockCycles(dut.clk, h.rng.randint(0, 40))
        await h.wait_head(jobs.end(job))
        done.append(job)
    for job in done:
        jobs.check_ok(job)
    assert await h.rd("JOBS_DONE") == len(done)
    await finish(h, jobs, done, dut._log)


@cocotb.test()
async def cmd_sem_multi(dut):
    """WAITs of all three queues on one semaphore, with three increments in one cycle."""
    h, jobs = await start(dut, 37)
    for e in h.engines:
        e.done_delay = (1, 1)
        e.accept_prob = 1.0
        e.stalled = True
    body = [
        dma_ld(0x8000_0000, 0x1000, 64, sem=0),
        gemm(0x2000, 0x3000, 0x4000, k=32, sem=0),
        vec(0x5000, 0x6000, sem=0),
        wait(0, 0, 1),
        wait(1, 0, 1),
        wait(2, 0, 1),
        dma_ld(0x8000_1000, 0x7000, 64, sem=5),
        gemm(0x8000, 0x9000, 0xA000, k=32, sem=5),
        vec(0xB000, 0xC000, sem=5),
        wait(0, 5, 3),
        dma_st(0x7000, 0x9000_0000, 64),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_for(lambda: all(len(e.held) >= 1 for e in h.engines), 2000, "one descriptor in each engine")
    await ClockCycles(dut.clk, 12)
    mark = len(h.sem_log)
    for e in h.engines:
        e.stalled = False
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    dones = [e.issued[0]["done"] for e in h.engines]
    assert len(set(dones)) == 1, f"first dones in cycles {dones}, not together"
    sem0 = [v[0] for v in h.sem_log[mark:]]
    assert max(sem0) == 3, f"semaphore 0 peaked at {max(sem0)}"
    steps = [b - a for a, b in zip(sem0, sem0[1:])]
    assert min(steps) == -1 and steps.count(-1) == 3, f"semaphore 0 steps {steps}"
    final = h.sem_log[-1]
    assert final[0] == 0 and final[5] == 0, f"semaphores left at {final}"
    check_with_model(h, [job], dut._log)
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_footprint(dut):
    """Store then load, load then store and a K-split GEMM pair wait; disjoint work overlaps."""
    h, jobs = await start(dut, 41)
    for e in h.engines:
        e.done_delay = (30, 60)
        e.accept_prob = 1.0
    body = [
        dma_st(0x1000, 0x9000_0000, 1024),
        dma_ld(0x8000_0000, 0x1000, 1024),
        dma_ld(0x8000_2000, 0x3000, 512),
        dma_st(0x3100, 0x9000_4000, 64),
        dma_ld(0x8000_4000, 0x10000, 256),
        dma_ld(0x8000_5000, 0x11000, 256),
        gemm(0x20000, 0x24000, 0x40000, k=64, acc=0),
        gemm(0x21000, 0x25000, 0x40000, k=64, acc=1),
        gemm(0x22000, 0x26000, 0x10000, k=64, acc=0, a_scale=0x27000, b_scale=0x27800),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    check_hazards(h)
    dma = jobs.issued_of(job, 0)
    assert dma[5]["issue"] < dma[4]["done"], "disjoint loads did not overlap"
    arr = jobs.issued_of(job, 1)
    assert arr[1]["issue"] > arr[0]["done"], "K-split GEMM did not wait for its first half"
    assert arr[2]["issue"] < arr[1]["done"], "disjoint GEMM did not overlap the one before"
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_mem_footprint(dut):
    """DMA system memory ranges: a store waits for a load of its bytes and a load for a store of its bytes."""
    h, jobs = await start(dut, 53)
    for e in h.engines:
        e.done_delay = (30, 60)
        e.accept_prob = 1.0
    load_mem = 0x8000_0000
    store_mem = 0x9000_0000
    body = [
        # Read [load_mem, load_mem + 0x10BF] over two planes of two rows
        dma_ld(load_mem, 0x1000, 64, rows=2, planes=2, mem_row=128, mem_plane=0x1000, spm_row=64, spm_plane=128),
        # Overwrite the last 64 bytes the load reads, then write the next 64
        dma_st(0x8000, load_mem + 0x1080, 64),
        dma_st(0x8100, load_mem + 0x10C0, 64),
        # Read the last byte a store writes, then the bytes after it
        dma_st(0x9000, store_mem, 256),
        dma_ld(store_mem + 255, 0xA000, 1),
        dma_ld(store_mem + 256, 0xA100, 64),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    dma = jobs.issued_of(job, 0)
    dut._log.info("issue and retire cycles: %s", [(e["index"], e["issue"], e["done"]) for e in dma])
    assert dma[1]["issue"] > dma[0]["done"], "store into bytes a load reads did not wait for the load"
    assert dma[2]["issue"] < dma[1]["done"], "store past the load's last byte did not overlap"
    assert dma[4]["issue"] > dma[3]["done"], "load of bytes a store writes did not wait for the store"
    assert dma[5]["issue"] < dma[4]["done"], "load past the store's last byte did not overlap"
    check_hazards(h)
    check_with_model(h, [job], dut._log)
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_dma_overlap(dut):
    """A DMA whose destination rows or planes overlap is illegal; source overlap is allowed."""
    h, jobs = await start(dut, 43)
    good = jobs.make([dma_ld(0x8000_0000, 0x1000, 64, rows=4, mem_row=16, spm_row=64)])
    bad_rows = jobs.make([dma_ld(0x8000_0000, 0x1000, 64, rows=4, mem_row=64, spm_row=32)])
    bad_planes = jobs.make([dma_st(0x1000, 0x9000_0000, 64, rows=2, planes=2, mem_row=64, spm_row=64,
                                   mem_plane=100, spm_plane=128)])
    edge = jobs.make([dma_st(0x1000, 0x9000_0000, 64, rows=2, planes=2, mem_row=64, spm_row=64,
                             mem_plane=128, spm_plane=0)])
    bounds = jobs.make([dma_ld(0x8000_0000, 0xFFFC0, 0x80)])
    for j in (good, bad_rows, bad_planes, edge, bounds):
        jobs.write(j)
    await h.doorbell()
    await h.wait_head(jobs.end(bounds))
    jobs.check_ok(good)
    jobs.check_aborted(bad_rows, 1, ERR["FIELD"], index=1, none_after=True)
    jobs.check_aborted(bad_planes, 1, ERR["FIELD"], index=1, none_after=True)
    jobs.check_ok(edge)
    jobs.check_aborted(bounds, 1, ERR["FIELD"], index=1, none_after=True)
    assert await h.rd("JOBS_ABORTED") == 3
    check_with_model(h, [good, bad_rows, bad_planes, edge, bounds], dut._log)
    await finish(h, jobs, [good, edge], dut._log)


@cocotb.test()
async def cmd_abort_illegal(dut):
    """Decode errors abort their job with the right code and index; the next job runs."""
    h, jobs = await start(dut, 47)
    cases = []
    raw = bytearray(enc.Signal().pack())
    raw[0] = 0x7F
    cases.append(([dma_ld(0x8000_0000, 0, 64), enc.raw(bytes(raw))], ERR["OPCODE"], 2))
    rsv = dma_ld(0x8000_0000, 0, 64)
    rsv.reserved_w1 = 1
    cases.append(([rsv], ERR["RESERVED"], 1))
    cases.append(([gemm(0, 0x1000, 0x2000, fmt_a=0, fmt_b=2)], ERR["FORMAT"], 1))
    cases.append(([gemm(0x10, 0x1000, 0x2000)], ERR["ALIGN"], 1))
    cases.append(([gemm(0, 0x1000, 0x2000, fmt_a=6, fmt_b=6)], ERR["TRAINING"], 1))
    cases.append(([gemm(0, 0x1000, 0x2000, m=0)], ERR["FIELD"], 1))
    cases.append(([wait(3, 0, 1)], ERR["FIELD"], 1))
    cases.append(([vec(0, 0x100), enc.Signal(), vec(0, 0x100)], ERR["PLACEMENT"], 2))
    both = vec(0, 0x100)
    both.ops = enc.VEC_RELU | enc.VEC_GELU
    cases.append(([both], ERR["FIELD"], 1))
    cases.append(([vec(0x10, 0x100)], ERR["ALIGN"], 1))
    quant = enc.Quant(fmt=2, rows=2, cols=64, src_addr=0, dst_addr=0x1000, scale_addr=0x2000,
                      src_pitch=256, dst_pitch=32, scale_pitch=2)
    cases.append(([quant], ERR["FIELD"], 1))
    quant_col = enc.Quant(fmt=2, axis=1, rows=32, cols=32, src_addr=0, dst_addr=0x1000, scale_addr=0x2000,
                          src_pitch=128, dst_pitch=32, scale_pitch=1)
    cases.append(([quant_col], ERR["TRAINING"], 1))
    built = []
    for body, code, index in cases:
        job = jobs.make(body)
        jobs.write(job)
        built.append((job, code, index))
    last = jobs.make([vec(0x1000, 0x2000)])
    jobs.write(last)
    await h.doorbell()
    await h.wait_head(jobs.end(last))
    for job, code, index in built:
        jobs.check_aborted(job, 1, code, index=index, none_after=True)
    jobs.check_ok(last)
    code = await h.rd("ERR_CODE")
    assert code == (1 << 31) | (2 << 8) | ERR["OPCODE"], f"ERR_CODE {code:#x}"
    assert await h.rd("ERR_JOB") == built[0][0]["id"]
    assert await h.rd("JOBS_ABORTED") == len(built)
    assert await h.rd("IRQ_STATUS") == IRQ_JOB_DONE | IRQ_JOB_ERROR
    npu = check_with_model(h, [b[0] for b in built] + [last], dut._log)
    regs = npu.registers()
    for name in ("ERR_CODE", "ERR_JOB", "ERR_ADDR_LO", "JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED", "IRQ_STATUS", "HEAD"):
        assert await h.rd(name) == regs[name], f"{name}: model {regs[name]:#x}"
    await h.wr("ERR_CODE", 1 << 31)
    assert await h.rd("ERR_CODE") == 0
    await finish(h, jobs, [last], dut._log)


@cocotb.test()
async def cmd_abort_engine_error(dut):
    """An engine error mid-job aborts it cleanly and the next job in the ring runs."""
    h, jobs = await start(dut, 53)
    bad = jobs.make([
        dma_ld(0x8000_0000, 0x1000, 4096, sem=0),
        dma_ld(0x8000_2000, 0x3000, 4096, sem=0),
        wait(1, 0, 2),
        gemm(0x1000, 0x3000, 0x40000, k=32),
        dma_ld(0x8000_4000, 0x5000, 64),
    ], irq=0)
    nxt = pipeline_job(jobs)

    def inject(q, entry):
        if q == 0 and entry["seed"] == bad["seed"] and entry["index"] == 2:
            return (ERR["DMA_RD_SLVERR"], 0x8000_2040)
        return None

    for e in h.engines:
        e.error_fn = inject
    jobs.write(bad)
    jobs.write(nxt)
    await h.doorbell()
    await h.wait_head(jobs.end(nxt))
    jobs.check_aborted(bad, 1, ERR["DMA_RD_SLVERR"], index=2, fault_addr=0x8000_2040)
    assert not jobs.issued_of(bad, 1), "GEMM behind the failed load's WAIT ran"
    jobs.check_ok(nxt)
    assert await h.rd("IRQ_STATUS") == IRQ_JOB_DONE | IRQ_JOB_ERROR
    assert await h.rd("ERR_CODE") == (1 << 31) | (2 << 8) | ERR["DMA_RD_SLVERR"]
    assert await h.rd("ERR_ADDR_LO") == 0x8000_2040
    assert await h.rd("DESC_RETIRED") == len(nxt["descs"])
    await finish(h, jobs, [nxt], dut._log)


@cocotb.test()
async def cmd_abort_tail_late(dut):
    """An abort in a job still being written discards up to its end, never passing TAIL."""
    h, jobs = await start(dut, 59)
    job = jobs.make([
        dma_ld(0x8000_0000, 0x1000, 64),
        gemm(0x10, 0, 0),
        vec(0, 0x100),
        vec(0, 0x200),
        vec(0, 0x300),
    ])
    nxt = jobs.make([vec(0x1000, 0x2000)])
    jobs.write(job, upto=3)
    await h.doorbell()
    await h.wait_for(lambda: h.record_at(job["record"]) is not None, 5000, "record of the aborted job")
    await ClockCycles(dut.clk, 200)
    assert await h.rd("HEAD") == job["start"], "HEAD moved before the job was fully written"
    assert await h.rd("STATUS") & 4, "JOB_ACTIVE dropped while discarding"
    assert await h.rd("DESC_RETIRED") == 0, "the aborted job counted in DESC_RETIRED"
    h.write_descs(job["descs"][3:])
    await h.doorbell()
    await ClockCycles(dut.clk, 100)
    assert await h.rd("HEAD") == jobs.end(job)
    jobs.write(nxt)
    await h.doorbell()
    await h.wait_head(jobs.end(nxt))
    jobs.check_aborted(job, 1, ERR["ALIGN"], index=2, none_after=True)
    jobs.check_ok(nxt)
    regs = check_with_model(h, [job, nxt], dut._log).registers()
    assert await h.rd("DESC_RETIRED") == regs["DESC_RETIRED"], f"DESC_RETIRED: model {regs['DESC_RETIRED']}"
    await finish(h, jobs, [nxt], dut._log)


@cocotb.test()
async def cmd_abort_length0(dut):
    """A JOB of length 0 halts the ring without a record; a fixed JOB restarts it."""
    h, jobs = await start(dut, 61)
    job = jobs.make([vec(0, 0x100)], length=0)
    jobs.write(job)
    await h.doorbell()
    await h.wait_stopped()
    assert h.record_at(job["record"]) is None, "a malformed JOB wrote a record"
    status = await h.rd("STATUS")
    assert status & 3 == 3, f"STATUS {status:#x}"
    assert await h.rd("CONTROL") == 0
    assert await h.rd("HEAD") == job["start"]
    assert await h.rd("IRQ_STATUS") == IRQ_RING_HALT
    assert await h.rd("ERR_CODE") == (1 << 31) | ERR["JOB_LENGTH"]
    assert await h.rd("ERR_JOB") == job["id"]
    assert await h.rd("JOBS_ABORTED") == 0
    regs = check_with_model(h, [job], dut._log).registers()
    for name in ("ERR_CODE", "ERR_JOB", "IRQ_STATUS", "HEAD", "CONTROL", "STATUS", "DESC_RETIRED"):
        assert await h.rd(name) == regs[name], f"{name}: model {regs[name]:#x}"
    job["descs"][0].length = len(job["descs"])
    h.put(job["start"], job["descs"][0])
    await h.wr("IRQ_STATUS", 0xF)
    await h.wr("CONTROL", 1)
    assert await h.rd("STATUS") & 2 == 0, "ENABLE did not clear HALTED"
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_abort_no_signal(dut):
    """A job whose last descriptor is not SIGNAL is aborted, recorded and then halts the ring."""
    h, jobs = await start(dut, 67)
    job = jobs.make([dma_ld(0x8000_0000, 0x1000, 64), vec(0, 0x100)], signal=False)
    jobs.write(job)
    await h.doorbell()
    await h.wait_stopped()
    jobs.check_aborted(job, 1, ERR["JOB_NO_SIGNAL"], index=2)
    assert await h.rd("HEAD") == job["start"]
    assert await h.rd("STATUS") & 3 == 3
    assert await h.rd("IRQ_STATUS") == IRQ_JOB_ERROR | IRQ_RING_HALT
    assert await h.rd("JOBS_ABORTED") == 1
    regs = check_with_model(h, [job], dut._log).registers()
    for name in ("ERR_CODE", "ERR_JOB", "IRQ_STATUS", "HEAD", "CONTROL", "STATUS", "JOBS_ABORTED", "DESC_RETIRED"):
        assert await h.rd(name) == regs[name], f"{name}: model {regs[name]:#x}"
    await finish(h, jobs, [], dut._log)


@cocotb.test()
async def cmd_fetch_error_restart(dut):
    """SLVERR on a job's second fetch burst with a WAIT pending, then a clean restart."""
    h, jobs = await start(dut, 71, log2=6, head=60)
    h.read_latency = (30, 40)
    body = [dma_ld(0x8000_0000, 0x1000, 64, sem=2)] + [wait(1, 2, 1)] + \
        [gemm(0x2000, 0x3000, 0x40000, k=32)] + [vec(0x1000 * i, 0x80000) for i in range(7)] + \
        [dma_ld(0x8000_2000, 0x6000, 64, sem=2)]
    for e in h.engines:
        e.done_delay = (200, 300)
    job = jobs.make(body)
    jobs.write(job)
    bad_index = (job["start"] + 9) % h.ring_entries
    bad_addr = RING_BASE + 64 * bad_index
    h.mem.read_errors[bad_addr] = RESP_SLVERR
    await h.doorbell()
    await h.wait_stopped(40000)
    jobs.check_aborted(job, 2, ERR["FETCH_SLVERR"], index=9, fault_addr=bad_addr)
    assert await h.rd("HEAD") == job["start"]
    assert await h.rd("STATUS") & 3 == 3
    assert await h.rd("IRQ_STATUS") == IRQ_JOB_ERROR | IRQ_RING_HALT
    assert await h.rd("ERR_ADDR_LO") == bad_addr & 0xFFFF_FFFF
    assert await h.rd("ERR_ADDR_HI") == bad_addr >> 32
    regs = check_with_model(h, [job], dut._log, read_errors=[(bad_addr, RESP_SLVERR)]).registers()
    for name in ("ERR_CODE", "ERR_JOB", "ERR_ADDR_LO", "ERR_ADDR_HI", "IRQ_STATUS", "HEAD", "STATUS", "DESC_RETIRED"):
        assert await h.rd(name) == regs[name], f"{name}: model {regs[name]:#x}"
    for e in h.engines:
        assert not e.held, "an engine still held work when STOPPED rose"
        e.done_delay = (1, 20)
        e.issued.clear()
    del h.mem.read_errors[bad_addr]
    await h.wr("ERR_CODE", 1 << 31)
    await h.wr("IRQ_STATUS", 0xF)
    await h.wr("CONTROL", 1)
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_record_error(dut):
    """A failed completion record write is logged and the ring continues."""
    h, jobs = await start(dut, 73)
    first = jobs.make([vec(0, 0x100)])
    second = jobs.make([vec(0x200, 0x300)])
    h.mem.write_errors[first["record"]] = RESP_DECERR
    jobs.write(first)
    jobs.write(second)
    await h.doorbell()
    await h.wait_head(jobs.end(second))
    jobs.check_ok(second)
    assert h.records[0]["resp"] == RESP_DECERR
    assert await h.rd("IRQ_STATUS") == IRQ_JOB_DONE | IRQ_RECORD_ERROR
    assert await h.rd("ERR_CODE") == (1 << 31) | ERR["RECORD_DECERR"]
    assert await h.rd("ERR_ADDR_LO") == first["record"]
    assert await h.rd("ERR_JOB") == first["id"]
    assert await h.rd("JOBS_DONE") == 2
    regs = check_with_model(h, [first, second], dut._log, write_errors=[(first["record"], RESP_DECERR)]).registers()
    for name in ("ERR_CODE", "ERR_JOB", "ERR_ADDR_LO", "IRQ_STATUS", "HEAD", "JOBS_DONE", "DESC_RETIRED"):
        assert await h.rd(name) == regs[name], f"{name}: model {regs[name]:#x}"
    await finish(h, jobs, [second], dut._log)


@cocotb.test()
async def cmd_watchdog(dut):
    """A WAIT that is never satisfied is aborted by the watchdog."""
    h, jobs = await start(dut, 79)
    await h.wr("WATCHDOG", 500)
    job = jobs.make([wait(1, 4, 1), gemm(0, 0x1000, 0x40000, k=32)])
    nxt = jobs.make([vec(0, 0x100)])
    jobs.write(job)
    jobs.write(nxt)
    await h.doorbell()
    await h.wait_head(jobs.end(nxt))
    jobs.check_aborted(job, 1, ERR["WATCHDOG"], index=0)
    assert not jobs.issued_of(job, 1)
    jobs.check_ok(nxt)
    assert await h.rd("DESC_RETIRED") == len(nxt["descs"])
    await finish(h, jobs, [nxt], dut._log)


@cocotb.test()
async def cmd_sem_overflow(dut):
    """An increment past 255 aborts the job."""
    h, jobs = await start(dut, 83, log2=9)
    for e in h.engines:
        e.done_delay = (1, 3)
        e.accept_prob = 1.0
    job = jobs.make([vec(0x100 * i, 0x80000 + 0x100 * i, rows=1, cols=1, sem=6) for i in range(256)])
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job), 20000)
    jobs.check_aborted(job, 1, ERR["SEM_OVERFLOW"], index=0)
    assert h.sem_log[-1][6] == 0, "semaphores not cleared after the abort"
    assert await h.rd("DESC_RETIRED") == 0, "the aborted job counted in DESC_RETIRED"


@cocotb.test()
async def cmd_reset_mid_traffic(dut):
    """Reset in mid-traffic empties everything; an access in the first cycle after reset works."""
    h, jobs = await start(dut, 89)
    job = pipeline_job(jobs)
    jobs.write(job)
    await h.doorbell()
    await h.wait_for(lambda: len(h.engines[0].issued) > 0, 5000, "traffic")
    await ClockCycles(dut.clk, 7)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 2)
    assert int(dut.s_axil_awready.value) == 0 and int(dut.s_axil_arready.value) == 0
    assert int(dut.ar_valid.value) == 0 and int(dut.aw_valid.value) == 0 and int(dut.irq.value) == 0
    h._clear_traffic()
    dut.rst_n.value = 1
    await RisingEdge(dut.clk)
    assert int(dut.s_axil_arready.value) == 0, "AXI4-Lite ready before reset ended"
    await RisingEdge(dut.clk)
    dut.s_axil_araddr.value = 0
    dut.s_axil_arvalid.value = 1
    dut.s_axil_rready.value = 1
    await RisingEdge(dut.clk)
    assert int(dut.s_axil_arready.value) == 1, "AXI4-Lite not ready in the first cycle after reset"
    dut.s_axil_arvalid.value = 0
    await RisingEdge(dut.clk)
    assert int(dut.s_axil_rvalid.value) == 1 and int(dut.s_axil_rdata.value) == 0x44560102
    await RisingEdge(dut.clk)
    h.regs.read_if.r_channel.clear()
    value = await h.rd("ID")
    assert value == 0x44560102
    assert await h.rd("CONTROL") == 0 and await h.rd("STATUS") == 1 and await h.rd("HEAD") == 0
    assert all(v == 0 for v in h.sem_log[-1])
    await h.setup_ring(RING_BASE + 0x10000, 6)
    again = pipeline_job(jobs)
    jobs.write(again)
    await h.wr("CONTROL", 1)
    await h.doorbell()
    await h.wait_head(jobs.end(again))
    jobs.check_ok(again)
    await finish(h, jobs, [again], dut._log)


@cocotb.test()
async def cmd_fetch_reserve(dut):
    """Slow engines fill every queue; the fetcher never holds R ready low nor overfills."""
    h, jobs = await start(dut, 97, log2=7, budget=12000)
    h.read_latency = (1, 3)
    h.r_gap = 0.0
    for e in h.engines:
        e.done_delay = (80, 120)
        e.capacity = 1
    body = [dma_ld(0x8000_0000 + 0x100 * i, 0x100 * i, 64, sem=0) for i in range(20)]
    body += [wait(1, 0, 20)] + [gemm(0x1000 * i, 0x40000, 0x80000 + 0x1000 * i, k=32) for i in range(12)]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job), 100000)
    jobs.check_ok(job)
    assert h.rready_low == 0
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_halt_cases(dut):
    """A JOB that cannot be read, a job that starts without a JOB and a bad final SIGNAL."""
    h, jobs = await start(dut, 101)
    unread = jobs.make([vec(0, 0x100)])
    jobs.write(unread)
    job_addr = RING_BASE + 64 * unread["start"]
    h.mem.read_errors[job_addr] = RESP_DECERR
    await h.doorbell()
    await h.wait_stopped()
    assert h.record_at(unread["record"]) is None, "a record was written for an unreadable JOB"
    regs = check_with_model(h, [unread], dut._log, read_errors=[(job_addr, RESP_DECERR)]).registers()
    for name in ("ERR_CODE", "ERR_JOB", "ERR_ADDR_LO", "ERR_ADDR_HI", "IRQ_STATUS", "HEAD", "STATUS", "CONTROL", "DESC_RETIRED"):
        assert await h.rd(name) == regs[name], f"{name}: model {regs[name]:#x}"
    assert await h.rd("ERR_CODE") == (1 << 31) | ERR["FETCH_DECERR"]
    dut._log.info("unreadable JOB halts the ring")

    # Replace the JOB by a VEC: the ring halts with ERR_OPCODE
    del h.mem.read_errors[job_addr]
    h.put(unread["start"], vec(0, 0x100))
    await h.wr("ERR_CODE", 1 << 31)
    await h.wr("IRQ_STATUS", 0xF)
    await h.wr("CONTROL", 1)
    await h.wait_for(lambda: int(dut.stopped.value) == 0, 200, "restart")
    await h.wait_stopped()
    assert await h.rd("ERR_CODE") == (1 << 31) | ERR["OPCODE"]
    assert await h.rd("ERR_JOB") == 0 and await h.rd("HEAD") == unread["start"]
    assert await h.rd("IRQ_STATUS") == IRQ_RING_HALT
    dut._log.info("a job without a JOB halts the ring")

    # A final SIGNAL with a reserved bit aborts its job without a halt
    h.put(unread["start"], unread["descs"][0])
    bad_signal = enc.Signal(irq=1)
    bad_signal.reserved = 1
    last = jobs.make([vec(0x200, 0x300)], signal=bad_signal)
    after = jobs.make([vec(0x400, 0x500)])
    jobs.write(last)
    jobs.write(after)
    await h.wr("ERR_CODE", 1 << 31)
    await h.wr("IRQ_STATUS", 0xF)
    await h.wr("CONTROL", 1)
    await h.doorbell()
    await h.wait_head(jobs.end(after))
    jobs.check_ok(unread)
    jobs.check_aborted(last, 1, ERR["RESERVED"], index=2)
    jobs.check_ok(after)
    assert await h.rd("STATUS") & 2 == 0
    assert await h.rd("DESC_RETIRED") == len(unread["descs"]) + len(after["descs"])
    await finish(h, jobs, [unread, after], dut._log)


@cocotb.test()
async def cmd_flags_and_formats(dut):
    """Sticky flags reach the record only from VEC and QUANT with a flag mode; legal
    FP6, FP4, QUANT and CONV descriptors pass decode."""
    h, jobs = await start(dut, 103)

    def flags(q, entry):
        return 0x3 if entry["desc"].opcode == enc.OP_VEC and entry["desc"].rows == 2 else 0x4

    h.engines[2].flags_fn = flags
    quant = enc.Quant(fmt=4, rows=3, cols=70, src_addr=0x10000, dst_addr=0x20000, scale_addr=0x30000,
                      src_pitch=288, dst_pitch=96, scale_pitch=3, flag_mode=1)
    conv = enc.Conv(fmt_a=2, fmt_b=2, kernel_h_m1=2, kernel_w_m1=2, stride_m1=1, pad=1, c_in=32, c_out=8,
                    in_h=8, in_w=8, out_h=4, out_w=4, ifm_addr=0x40000, ifm_scale_addr=0x48000,
                    w_addr=0x50000, w_scale_addr=0x58000, out_addr=0x60000, pixel_pitch=32, w_pitch=32,
                    out_pitch=32, ifm_scale_pitch=1, w_scale_pitch=1)
    body = [
        vec(0x1000, 0x2000, rows=2, flag_mode=1),
        vec(0x3000, 0x4000, rows=3, flag_mode=0),
        quant,
        gemm(0x70000, 0x74000, 0x78000, fmt_a=3, fmt_b=5, k=100),
        conv,
        gemm(0x70000, 0x74000, 0x7C000, fmt_a=4, fmt_b=1, k=33),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job, flags=0x7)
    await finish(h, jobs, [job], dut._log)


@cocotb.test()
async def cmd_ring_base_restart(dut):
    """RING_BASE written in the last stopped cycle, with ENABLE already set, is used by every
    fetch that follows; a write that finds the processor running is refused."""
    h, jobs = await start(dut, 107, budget=8000)
    bases = (RING_BASE, RING_BASE + (0x5 << 32))
    landed = 0
    for delay in range(-4, 8):
        old_base = h.ring_base
        new_base = bases[1] if old_base == bases[0] else bases[0]

        # Clear ENABLE while an engine looks busy, so the processor waits in the stopping
        # state, and set ENABLE again, which takes effect once it has stopped
        h.hold_busy = 1
        await h.wr("CONTROL", 0)
        await ClockCycles(dut.clk, 4)
        assert int(dut.stopped.value) == 0, "stopped with an engine busy"
        await h.wr("CONTROL", 1)

        # Put one job at HEAD in both ring images
        job = jobs.make([vec(0x1000, 0x2000)])
        start_index = h.tail
        jobs.write(job)
        for i in range(len(job["descs"])):
            slot = (start_index + i) % h.ring_entries
            h.mem.write(new_base + 64 * slot, h.mem.read(old_base + 64 * slot, 64))
        await h.doorbell()
        fetched = len(h.fetches)

        # Let the processor stop and write RING_BASE_HI, the write starting first for a
        # positive delay, so that one delay lands it in the last stopped cycle
        if delay < 0:
            h.hold_busy = 0
            await ClockCycles(dut.clk, -delay)
        write = cocotb.start_soon(h.wr_resp(REG["RING_BASE_HI"], new_base >> 32))
        if delay >= 0:
            await ClockCycles(dut.clk, delay)
            h.hold_busy = 0
        resp = await write
        if resp == RESP_OKAY:
            landed += 1
            h.ring_base = new_base
        else:
            assert resp == RESP_SLVERR, f"RING_BASE_HI write response {resp}"
        await h.wait_head(jobs.end(job))
        jobs.check_ok(job)
        after = h.fetches[fetched:]
        assert after, f"delay {delay}: no ring fetch"
        for cycle, addr, _ in after:
            assert h.ring_base <= addr < h.ring_base + 64 * h.ring_entries, \
                f"delay {delay}: fetch at {addr:#x} in cycle {cycle}, ring base {h.ring_base:#x} " \
                f"(write response {resp})"
        dut._log.info("delay %d: RING_BASE_HI write %s, %d fetches from %#x", delay,
                      "taken" if resp == RESP_OKAY else "refused", len(after), h.ring_base)
    assert landed == 1, f"{landed} of the RING_BASE_HI writes were taken, expected exactly one"
    await finish(h, jobs, [], dut._log)


def bf16_gemm(a, b, out, m, n, k, trans_a=0, trans_b=0, a_pitch=None, b_pitch=None, fmt=6):
    """A GEMM of BF16 operands (or of fmt), either one stored transposed."""
    row = 32 * -(-2 * k // 32)
    return enc.Gemm(fmt_a=fmt, fmt_b=fmt, panel=1, m=m, n=n, k=k, a_addr=a, b_addr=b, out_addr=out,
                    a_pitch=row if a_pitch is None else a_pitch, b_pitch=row if b_pitch is None else b_pitch,
                    out_pitch=32 * -(-4 * n // 32), a_scale_addr=0xF0000, b_scale_addr=0xF8000,
                    a_scale_pitch=-(-k // 32), b_scale_pitch=-(-k // 32), trans_a=trans_a, trans_b=trans_b)


def conv_store(cls, out_mem_addr, out_h=4, out_w=4, channels=8, out_pitch=32, in_size=8, pixel_pitch=32):
    """A CONV or DWCONV with its results in system memory."""
    c_in = 32 if cls is enc.Conv else channels
    return cls(fmt_a=2, fmt_b=2, out_kind=1, kernel_h_m1=0, kernel_w_m1=0, stride_m1=0, pad=0, c_in=c_in,
               c_out=channels, in_h=in_size, in_w=in_size, out_h=out_h, out_w=out_w, ifm_addr=0x40000,
               ifm_scale_addr=0x48000, w_addr=0x50000, w_scale_addr=0x58000, out_addr=0x60000,
               pixel_pitch=pixel_pitch, w_pitch=32, out_pitch=out_pitch, ifm_scale_pitch=1, w_scale_pitch=1,
               out_mem_addr=out_mem_addr)


@cocotb.test()
async def cmd_trans_conv_store(dut):
    """Transposed BF16 GEMM operands and CONV or DWCONV results in system memory: the error
    code of the legality tables in this build, and the footprint that goes to the array queue."""
    h, jobs = await start(dut, 109, budget=8000)
    training = (await h.rd("BUILD")) & 1
    dut._log.info("%s build", "training" if training else "inference")
    top = 1 << 64
    big = dict(out_h=1000, out_w=300, channels=32, out_pitch=0xFFFE0, in_size=1, pixel_pitch=0)
    big_last = (1000 * 300 - 1) * 0xFFFE0 + 4 * 32 - 1

    # Label, descriptor, code in the training build; the inference build gives ERR_TRAINING
    cases = [
        ("trans_a BF16", bf16_gemm(0x10000, 0x20000, 0x30000, m=40, n=8, k=48, trans_a=1, a_pitch=96), 0),
        ("trans_b BF16", bf16_gemm(0x10000, 0x20000, 0x30000, m=16, n=24, k=40, trans_b=1, b_pitch=64), 0),
        ("trans_a and trans_b BF16",
         bf16_gemm(0x10000, 0x20000, 0x30000, m=17, n=9, k=5, trans_a=1, trans_b=1, a_pitch=64, b_pitch=32), 0),
        ("trans_a E4M3", bf16_gemm(0x10000, 0x20000, 0x30000, m=16, n=8, k=64, trans_a=1, fmt=2), ERR["FORMAT"]),
        ("trans_b MXINT8", bf16_gemm(0x10000, 0x20000, 0x30000, m=16, n=8, k=64, trans_b=1, fmt=0), ERR["FORMAT"]),
        ("trans_a read past the scratchpad",
         bf16_gemm(0xF0000, 0x20000, 0x30000, m=40, n=8, k=1024, trans_a=1, a_pitch=96), ERR["FIELD"]),
        ("trans_a read ending at the last byte",
         bf16_gemm(0xFF800, 0x20000, 0x30000, m=16, n=8, k=64, trans_a=1, a_pitch=32), 0),
        ("trans_b read past the scratchpad",
         bf16_gemm(0x10000, 0xFF820, 0x30000, m=16, n=16, k=64, trans_b=1, b_pitch=32), ERR["FIELD"]),
        ("CONV store", conv_store(enc.Conv, 0x2_0000_0000), 0),
        ("CONV store misaligned", conv_store(enc.Conv, 0x2_0000_0010), ERR["ALIGN"]),
        ("CONV store past 2^64", conv_store(enc.Conv, top - 256), ERR["FIELD"]),
        ("CONV store ending at 2^64 - 1", conv_store(enc.Conv, top - 512), 0),
        ("DWCONV store of 300,000 pixels", conv_store(enc.DwConv, 0x1234_5600_0000, **big), 0),
        ("DWCONV store past 2^64", conv_store(enc.DwConv, top - big_last, **big), ERR["FIELD"]),
        ("DWCONV store ending at 2^64 - 1", conv_store(enc.DwConv, top - 1 - big_last, **big), 0),
    ]
    built = []
    for label, desc, code in cases:
        expected = code if training else ERR["TRAINING"]
        model_code = model_check(desc, training)
        assert model_code == expected, f"{label}: the legality table gives {expected:#x}, the model {model_code:#x}"
        job = jobs.make([desc])
        jobs.write(job)
        built.append((label, desc, expected, job))
    await h.doorbell()
    await h.wait_head(jobs.end(built[-1][3]))

    # Records, and the footprint of every legal descriptor as decoded
    for label, desc, expected, job in built:
        if expected:
            jobs.check_aborted(job, 1, expected, index=1, none_after=True)
        else:
            jobs.check_ok(job)
            entry = next(e for e in h.decoded if e["desc"] == desc_int(desc))
            seen = entry_footprint(entry)
            wanted = spec_footprint(desc)
            assert seen == wanted, f"{label}: footprint {seen}, expected {wanted}"
        dut._log.info("%s: %s", label, f"code {expected:#x}" if expected else "legal, footprint matches")
    await finish(h, jobs, [b[3] for b in built if not b[2]], dut._log)


@cocotb.test()
async def cmd_latency(dut):
    """Cycles from the fall of STOPPED to the first ring fetch, and from the R beat of a
    descriptor to its issue to an idle engine, against the figures of the specification."""
    h = Harness(dut, 113, budget=3000)
    await h.start()
    h.read_latency = (2, 2)
    h.r_gap = 0.0
    for e in h.engines:
        e.accept_prob = 1.0
    await h.setup_ring(RING_BASE, 6)
    jobs = Jobs(h)
    job = jobs.make([vec(0x1000, 0x2000)])
    jobs.write(job)
    await h.doorbell()

    # Watch the edges of the run while ENABLE is set
    events = {}

    async def watch():
        cycle = 0
        beats = 0
        while True:
            await RisingEdge(dut.clk)
            cycle += 1
            if "start" not in events and not int(dut.stopped.value):
                events["start"] = cycle
            if "ar" not in events and int(dut.ar_valid.value):
                events["ar"] = cycle
            if int(dut.r_valid.value) and int(dut.r_ready.value):
                if beats == 1:
                    events["beat"] = cycle
                beats += 1
            if "issue" not in events and (int(dut.eng_cmd_valid.value) >> 2) & 1:
                events["issue"] = cycle

    watcher = cocotb.start_soon(watch())
    await h.wr("CONTROL", 1)
    await h.wait_head(jobs.end(job))
    watcher.cancel()
    jobs.check_ok(job)
    fetch_wait = events["ar"] - events["start"]
    issue_wait = events["issue"] - events["beat"]
    dut._log.info("first fetch %d cycles after STOPPED falls, VEC issued %d cycles after its R beat",
                  fetch_wait, issue_wait)
    assert fetch_wait == FIRST_FETCH_CYCLES - MUX_AR_CYCLES, f"first fetch after {fetch_wait} cycles"
    assert issue_wait == BEAT_TO_ISSUE_CYCLES, f"issue after {issue_wait} cycles"


@cocotb.test()
async def cmd_head_restart(dut):
    """HEAD written in the last stopped cycle, with ENABLE already set, is where fetching
    restarts; a write that finds the processor running is refused."""
    h, jobs = await start(dut, 113, budget=8000)
    landed = 0
    for delay in range(-4, 8):
        h.hold_busy = 1
        await h.wr("CONTROL", 0)
        await ClockCycles(dut.clk, 4)
        assert int(dut.stopped.value) == 0, "stopped with an engine busy"
        await h.wr("CONTROL", 1)

        # Two jobs from HEAD; the write moves HEAD to the second one
        skipped = jobs.make([vec(0x1000, 0x2000)])
        kept = jobs.make([vec(0x3000, 0x4000)])
        jobs.write(skipped)
        jobs.write(kept)
        await h.doorbell()
        fetched = len(h.fetches)

        # Let the processor stop and write HEAD, as for RING_BASE
        if delay < 0:
            h.hold_busy = 0
            await ClockCycles(dut.clk, -delay)
        write = cocotb.start_soon(h.wr_resp(REG["HEAD"], kept["start"]))
        if delay >= 0:
            await ClockCycles(dut.clk, delay)
            h.hold_busy = 0
        resp = await write
        assert resp in (RESP_OKAY, RESP_SLVERR), f"HEAD write response {resp}"
        await h.wait_head(jobs.end(kept))
        first = skipped["start"] if resp == RESP_SLVERR else kept["start"]
        addr = h.fetches[fetched][1]
        assert addr == h.ring_base + 64 * first, \
            f"delay {delay}: first fetch at {addr:#x}, expected entry {first} (write response {resp})"
        jobs.check_ok(kept)
        if resp == RESP_OKAY:
            landed += 1
            assert h.record_at(skipped["record"]) is None, f"delay {delay}: the skipped job ran"
        else:
            jobs.check_ok(skipped)
        dut._log.info("delay %d: HEAD write %s, first fetch at entry %d", delay,
                      "taken" if resp == RESP_OKAY else "refused", first)
    assert landed == 1, f"{landed} of the HEAD writes were taken, expected exactly one"
    await finish(h, jobs, [], dut._log)


SPM_TOP = 1 << 20


def conv(cls=enc.Conv, **fields):
    """A 3x3 CONV or DWCONV over an 8x8 input of 32 E4M3 channels, with fields overridden."""
    desc = dict(fmt_a=2, fmt_b=2, out_kind=0, acc=0, kernel_h_m1=2, kernel_w_m1=2, stride_m1=0, pad=1, c_in=32,
                c_out=8, in_h=8, in_w=8, out_h=8, out_w=8, ifm_addr=0x10000, ifm_scale_addr=0x18000,
                w_addr=0x20000, w_scale_addr=0x28000, out_addr=0x30000, pixel_pitch=32, w_pitch=288,
                out_pitch=32, ifm_scale_pitch=1, w_scale_pitch=9, out_mem_addr=0x2_0000_0000)
    if cls is enc.DwConv:
        desc.update(c_out=32, w_pitch=32, w_scale_pitch=1, out_pitch=128)
    desc.update(fields)
    return cls(**desc)


def square(size, out, kernel, stride, pad, **fields):
    return dict(in_h=size, in_w=size, out_h=out, out_w=out, kernel_h_m1=kernel - 1, kernel_w_m1=kernel - 1,
                stride_m1=stride - 1, pad=pad, **fields)


def conv_bound_cases():
    """(label, descriptor, code in the training build, needs the training build)."""
    field = ERR["FIELD"]
    dw = enc.DwConv
    return [
        # Input pixels: pixel 63 is the highest read, whose last byte is at ifm_addr + 2047
        ("input pixels end at the last byte", conv(ifm_addr=SPM_TOP - 2048), 0, False),
        ("input pixels one word past", conv(ifm_addr=SPM_TOP - 2016), field, False),
        ("input scales end at the last byte", conv(ifm_scale_addr=SPM_TOP - 64), 0, False),
        ("input scales one byte past", conv(ifm_scale_addr=SPM_TOP - 63), field, False),
        # Weights: 8 rows of 288 bytes and 8 rows of 9 scales
        ("weights end at the last byte", conv(w_addr=SPM_TOP - 2304), 0, False),
        ("weights one word past", conv(w_addr=SPM_TOP - 2272), field, False),
        ("weight scales end at the last byte", conv(w_scale_addr=SPM_TOP - 72), 0, False),
        ("weight scales one byte past", conv(w_scale_addr=SPM_TOP - 71), field, False),
        ("DWCONV weights end at the last byte", conv(dw, w_addr=SPM_TOP - 288), 0, False),
        ("DWCONV weights one word past", conv(dw, w_addr=SPM_TOP - 256), field, False),
        ("DWCONV weight scales end at the last byte", conv(dw, w_scale_addr=SPM_TOP - 9), 0, False),
        ("DWCONV weight scales one byte past", conv(dw, w_scale_addr=SPM_TOP - 8), field, False),
        # Results and partial sums: 64 pixels of 32 bytes, or of 128 for DWCONV
        ("results end at the last byte", conv(out_addr=SPM_TOP - 2048), 0, False),
        ("results one word past", conv(out_addr=SPM_TOP - 2016), field, False),
        ("partial sums end at the last byte", conv(acc=1, out_addr=SPM_TOP - 2048), 0, False),
        ("partial sums one word past", conv(acc=1, out_addr=SPM_TOP - 2016), field, False),
        ("DWCONV results end at the last byte", conv(dw, out_addr=SPM_TOP - 8192), 0, False),
        ("DWCONV results one word past", conv(dw, out_addr=SPM_TOP - 8160), field, False),
        ("partial sums past with results in memory",
         conv(acc=1, out_kind=1, out_addr=SPM_TOP - 2016), field, True),
        ("no partial sums, results in memory", conv(acc=0, out_kind=1, out_addr=SPM_TOP - 2016), 0, True),
        ("partial sums end at the last byte, results in memory",
         conv(acc=1, out_kind=1, out_addr=SPM_TOP - 2048), 0, True),
        # Stride and padding: the highest pixel read is below the last pixel of the input
        ("4x4 of 16x16, 3x3, highest pixel 85", conv(**square(16, 4, 3, 1, 0), ifm_addr=SPM_TOP - 86 * 32),
         0, False),
        ("4x4 of 16x16, 3x3, one word past", conv(**square(16, 4, 3, 1, 0), ifm_addr=SPM_TOP - 85 * 32),
         field, False),
        ("stride 2 past the input, highest pixel 54", conv(**square(8, 5, 1, 2, 0), ifm_addr=SPM_TOP - 55 * 32),
         0, False),
        ("stride 2 past the input, one word past", conv(**square(8, 5, 1, 2, 0), ifm_addr=SPM_TOP - 54 * 32),
         field, False),
        ("stride 3 2x2 pad 1, highest pixel 54",
         conv(**square(8, 4, 2, 3, 1), ifm_addr=SPM_TOP - 55 * 32, ifm_scale_addr=SPM_TOP - 55), 0, False),
        ("stride 3 2x2 pad 1, scales one byte past",
         conv(**square(8, 4, 2, 3, 1), ifm_addr=SPM_TOP - 55 * 32, ifm_scale_addr=SPM_TOP - 54), field, False),
        ("stride 4 pad 2, highest pixel 14",
         conv(dw, **square(6, 3, 1, 4, 2), out_pitch=128, ifm_addr=SPM_TOP - 15 * 32), 0, False),
        ("stride 4 pad 2, one word past",
         conv(dw, **square(6, 3, 1, 4, 2), out_pitch=128, ifm_addr=SPM_TOP - 14 * 32), field, False),
        ("stride 3 7x7 pad 3 over 17x17, highest pixel 288",
         conv(**square(17, 6, 7, 3, 3), w_pitch=49 * 32, w_scale_pitch=49, ifm_addr=SPM_TOP - 289 * 32),
         0, False),
        ("stride 3 7x7 pad 3 over 17x17, one word past",
         conv(**square(17, 6, 7, 3, 3), w_pitch=49 * 32, w_scale_pitch=49, ifm_addr=SPM_TOP - 288 * 32),
         field, False),
        # Only padding is under the kernel, so no pixel or scale is read
        ("every tap in the padding", conv(**square(4, 1, 1, 4, 3), c_in=64, c_out=8, w_pitch=64, w_scale_pitch=2,
                                          ifm_addr=SPM_TOP - 32, ifm_scale_addr=SPM_TOP - 1), 0, False),
        ("pixel 0 read past the end", conv(**square(4, 1, 1, 4, 0), c_in=64, c_out=8, w_pitch=64, w_scale_pitch=2,
                                           ifm_addr=SPM_TOP - 32, ifm_scale_addr=SPM_TOP - 1), field, False),
        # Row pitch above the scratchpad with only row 0 read, then with row 1 read
        ("row 0 only, row pitch past 2^20",
         conv(in_h=1, in_w=4, out_h=1, out_w=1, kernel_h_m1=0, kernel_w_m1=0, pad=0, w_pitch=32, w_scale_pitch=1,
              pixel_pitch=0x80000, ifm_addr=0), 0, False),
        ("row 1 read, row pitch past 2^20",
         conv(in_h=2, in_w=4, out_h=2, out_w=1, kernel_h_m1=0, kernel_w_m1=0, pad=0, w_pitch=32, w_scale_pitch=1,
              pixel_pitch=0x80000, ifm_addr=0), field, False),
        ("row of scales past 2^20, row 0 only", conv(in_h=0xFFFF, in_w=0xFFFF, out_h=1, out_w=1, kernel_h_m1=0, kernel_w_m1=0,
                                          pad=0, stride_m1=0, w_pitch=32, w_scale_pitch=1,
                                          ifm_scale_pitch=0xFFFF, pixel_pitch=0, ifm_addr=0), 0, False),
        # Formats: E3M2 pixels of 96 channels read 96 bytes, E2M1 taps 64
        ("E3M2 input ends at the last byte",
         conv(fmt_a=3, fmt_b=5, c_in=96, pixel_pitch=96, w_pitch=9 * 64, w_scale_pitch=27,
              ifm_addr=SPM_TOP - 63 * 96 - 96), 0, False),
        ("E3M2 input one word past",
         conv(fmt_a=3, fmt_b=5, c_in=96, pixel_pitch=96, w_pitch=9 * 64, w_scale_pitch=27,
              ifm_addr=SPM_TOP - 63 * 96 - 64), field, False),
        ("E2M1 weights end at the last byte",
         conv(fmt_a=3, fmt_b=5, c_in=96, pixel_pitch=96, w_pitch=9 * 64, w_scale_pitch=27,
              w_addr=SPM_TOP - 8 * 576), 0, False),
        ("E2M1 weights one word past",
         conv(fmt_a=3, fmt_b=5, c_in=96, pixel_pitch=96, w_pitch=9 * 64, w_scale_pitch=27,
              w_addr=SPM_TOP - 8 * 576 + 32), field, False),
        # BF16 pixels of 32 channels read 64 bytes and have no scales
        ("BF16 input ends at the last byte",
         conv(fmt_a=6, fmt_b=6, pixel_pitch=64, w_pitch=9 * 64, ifm_addr=SPM_TOP - 64 * 64,
              ifm_scale_addr=SPM_TOP - 1, w_scale_addr=SPM_TOP - 1), 0, True),
        ("BF16 input one word past",
         conv(fmt_a=6, fmt_b=6, pixel_pitch=64, w_pitch=9 * 64, ifm_addr=SPM_TOP - 64 * 64 + 32,
              ifm_scale_addr=SPM_TOP - 1, w_scale_addr=SPM_TOP - 1), field, True),
    ]


@cocotb.test()
async def cmd_conv_bounds(dut):
    """Scratchpad bounds of every CONV and DWCONV range, just inside and just past the top,
    with stride and padding that put the highest pixel read below the last input pixel."""
    h, jobs = await start(dut, 131, log2=8, budget=4000)
    training = (await h.rd("BUILD")) & 1
    dut._log.info("%s build", "training" if training else "inference")
    built = []
    for label, desc, code, needs_training in conv_bound_cases():
        expected = ERR["TRAINING"] if needs_training and not training else code
        model_code = model_check(desc, training)
        assert model_code == expected, f"{label}: the legality table gives {expected:#x}, the model {model_code:#x}"
        job = jobs.make([desc])
        jobs.write(job)
        built.append((label, desc, expected, job))
    await h.doorbell()
    await h.wait_head(jobs.end(built[-1][3]))

    for label, desc, expected, job in built:
        if expected:
            jobs.check_aborted(job, 1, expected, index=1, none_after=True)
        else:
            jobs.check_ok(job)
            entry = next(e for e in h.decoded if e["desc"] == desc_int(desc))
            seen = entry_footprint(entry)
            wanted = spec_footprint(desc)
            assert seen == wanted, f"{label}: footprint {seen}, expected {wanted}"
        dut._log.info("%s: %s", label, f"code {expected:#x}" if expected else "legal, footprint matches")
    await finish(h, jobs, [b[3] for b in built if not b[2]], dut._log)


@cocotb.test()
async def cmd_conv_footprint(dut):
    """A CONV or DWCONV waits for array descriptors whose ranges conflict with its own and
    overlaps those whose ranges are disjoint."""
    h, jobs = await start(dut, 139)
    for e in h.engines:
        e.done_delay = (30, 60)
        e.accept_prob = 1.0
    body = [
        # Results at 0x40000 that the CONV then reads as its input
        gemm(0x10000, 0x14000, 0x40000, m=64, n=8, k=32),
        conv(ifm_addr=0x40000, ifm_scale_addr=0x48000, out_addr=0x60000),
        # Disjoint from the CONV, and every range it reads ends by 0x807FF, the end of its input
        conv(enc.DwConv, ifm_addr=0x80000, ifm_scale_addr=0x7C000, w_addr=0x78000, w_scale_addr=0x70000,
             out_addr=0xA0000),
        # Results from the byte after the DWCONV input, then over its last pixel
        conv(ifm_addr=0xD0000, ifm_scale_addr=0xD8000, w_addr=0xE0000, w_scale_addr=0xE8000, out_addr=0x80800),
        conv(out_h=1, out_w=1, ifm_addr=0xD0000, ifm_scale_addr=0xD8000, w_addr=0xE0000, w_scale_addr=0xE8000,
             out_addr=0x807E0),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    arr = jobs.issued_of(job, 1)
    dut._log.info("issue and retire cycles: %s", [(e["index"], e["issue"], e["done"]) for e in arr])
    assert arr[1]["issue"] > arr[0]["done"], "CONV read GEMM results before the GEMM retired"
    assert arr[2]["issue"] < arr[1]["done"], "disjoint DWCONV did not overlap the CONV"
    assert arr[3]["issue"] < arr[2]["done"], "CONV writing past the DWCONV input did not overlap it"
    assert arr[4]["issue"] > arr[2]["done"], "CONV wrote a pixel the DWCONV reads before it retired"
    check_hazards(h)
    check_with_model(h, [job], dut._log)
    await finish(h, jobs, [job], dut._log)


def random_conv(rng, training):
    """A random CONV or DWCONV with one of its ranges placed against the top of the scratchpad."""
    cls = rng.choice((enc.Conv, enc.DwConv))
    if training and rng.random() < 0.25:
        fmt_a = fmt_b = 6
    elif rng.random() < 0.2:
        fmt_a = fmt_b = 0
    else:
        fmt_a, fmt_b = rng.randint(1, 5), rng.randint(1, 5)
    c_in = rng.randint(1, 100)
    c_out = c_in if cls is enc.DwConv else rng.randint(1, 20)
    kernel_h, kernel_w, stride = rng.randint(1, 7), rng.randint(1, 7), rng.randint(1, 4)
    blocks = -(-c_in // 32)
    pixel_bytes = conv_tap_bytes(fmt_a, blocks)
    tap_bytes = conv_tap_bytes(fmt_b, blocks)
    taps = kernel_h * kernel_w
    channels = c_in if cls is enc.DwConv else c_out
    fields = dict(fmt_a=fmt_a, fmt_b=fmt_b, acc=rng.randint(0, 1), out_kind=0, kernel_h_m1=kernel_h - 1,
                  kernel_w_m1=kernel_w - 1, stride_m1=stride - 1, pad=rng.randint(0, 7), c_in=c_in, c_out=c_out,
                  in_h=rng.randint(1, 40), in_w=rng.randint(1, 40), out_h=rng.randint(1, 12),
                  out_w=rng.randint(1, 12), ifm_addr=0, ifm_scale_addr=0, w_addr=0, w_scale_addr=0, out_addr=0,
                  pixel_pitch=pixel_bytes + 32 * rng.randint(0, 2), ifm_scale_pitch=blocks + rng.randint(0, 3),
                  w_pitch=(tap_bytes if cls is enc.DwConv else taps * tap_bytes) + 32 * rng.randint(0, 2),
                  w_scale_pitch=(blocks if cls is enc.DwConv else taps * blocks) + rng.randint(0, 3),
                  out_pitch=32 * -(-4 * channels // 32) + 32 * rng.randint(0, 1), out_mem_addr=0)
    desc = cls(**fields)
    name = rng.choice(("ifm", "ifm_scale", "w", "w_scale", "out"))
    extent = conv_ranges(desc)[name]
    if extent is not None:
        top = SPM_TOP - (extent[1] + 1)
        if name in ("ifm", "w", "out"):
            top -= top % 32
        setattr(desc, name + "_addr", min(max(top + 32 * rng.randint(-1, 1), 0), SPM_TOP - 32))
    return desc


@cocotb.test()
async def cmd_conv_bounds_random(dut):
    """Random CONV and DWCONV geometries with one range at the top of the scratchpad, against
    the error code of the reference model and the footprint of the specification."""
    h, jobs = await start(dut, 137, log2=8, budget=6000)
    training = (await h.rd("BUILD")) & 1
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "137"))
    rng = random.Random(seed)
    dut._log.info("%s build, descriptor seed %d", "training" if training else "inference", seed)
    built = []
    for _ in range(70):
        desc = random_conv(rng, training)
        job = jobs.make([desc])
        jobs.write(job)
        built.append((desc, model_check(desc, training), job))
    await h.doorbell()
    await h.wait_head(jobs.end(built[-1][2]))

    codes = {}
    for desc, expected, job in built:
        if expected:
            jobs.check_aborted(job, 1, expected, index=1, none_after=True)
        else:
            jobs.check_ok(job)
            entry = next(e for e in h.decoded if e["desc"] == desc_int(desc))
            seen = entry_footprint(entry)
            wanted = spec_footprint(desc)
            assert seen == wanted, f"{desc}: footprint {seen}, expected {wanted}"
        codes[expected] = codes.get(expected, 0) + 1
    dut._log.info("%d descriptors, codes %s", len(built), {f"{c:#x}": n for c, n in sorted(codes.items())})
    assert codes.get(0, 0) >= 10 and codes.get(ERR["FIELD"], 0) >= 10, "too few legal or out-of-bounds cases"
    await finish(h, jobs, [b[2] for b in built if not b[1]], dut._log)


def softmax_decode_cases():
    """(label, descriptor, code in the inference build, code in the training build)."""
    reserved, training, fmt, field, align = (ERR["RESERVED"], ERR["TRAINING"], ERR["FORMAT"], ERR["FIELD"],
                                             ERR["ALIGN"])
    top = SPM_TOP

    def sm(**fields):
        # 4 rows of 48 scores: rows of 192 bytes, statistics of 4 vectors of 32 bytes
        return softmax(0x10000, 0x20000, 0x30000, **fields)

    def mx(**fields):
        # E4M3 results: 2 blocks of 32 bytes and 2 scales per row
        fields.setdefault("fmt", 2)
        fields.setdefault("scale_addr", 0x28000)
        return softmax(0x10000, 0x20000, 0x30000, **fields)

    def rs(**fields):
        return vec_rowscale(0x40000, 0x50000, 0x60000, **fields)

    return [
        # Reserved fields, checked whatever the format
        ("reserved word 12", sm(reserved=1), reserved, reserved),
        ("reserved bit beside fmt", sm(reserved_fmt=1), reserved, reserved),
        ("reserved bits of stats_addr", sm(reserved_stats=1), reserved, reserved),
        ("reserved bits of scale_addr with FP32 results", sm(reserved_scale=1), reserved, reserved),
        ("reserved mode bit", sm(reserved_mode=1), reserved, reserved),
        ("irq in the header", sm(irq=1), reserved, reserved),
        ("reserved round bit and format 6", sm(reserved_round=1, fmt=6), reserved, reserved),
        # Stochastic rounding and formats
        ("stochastic rounding to E4M3", mx(round=1), training, 0),
        ("stochastic rounding with FP32 results", sm(round=1), training, 0),
        ("stochastic rounding and format 6", sm(round=1, fmt=6), training, fmt),
        ("format 6", sm(fmt=6), fmt, fmt),
        ("format 8", sm(fmt=8), fmt, fmt),
        ("format 15", sm(fmt=15), fmt, fmt),
        ("format 6 and no rows", sm(fmt=6, rows=0), fmt, fmt),
        # Fields
        ("no rows", sm(rows=0), field, field),
        ("no columns", sm(cols=0), field, field),
        ("flag_mode 3", sm(flag_mode=3), field, field),
        ("scale +infinity", sm(scale=0x7F800000), field, field),
        ("scale -infinity", sm(scale=0xFF800000), field, field),
        ("scale NaN", sm(scale=0x7FC00001), field, field),
        ("scale -0 and subnormal are finite", sm(scale=0x80000001), 0, 0),
        ("FP32 result rows overlap", sm(rows=2, dst_pitch=160), field, field),
        ("one row needs no pitch", sm(rows=1, src_pitch=0, dst_pitch=0), 0, 0),
        ("MX element rows overlap", mx(rows=2, dst_pitch=32), field, field),
        ("MX scale rows overlap", mx(rows=2, scale_pitch=1), field, field),
        ("E2M1 rows of 40 scores fit 32 bytes", mx(fmt=5, cols=40, dst_pitch=32, scale_pitch=2), 0, 0),
        ("FP32 results leave the scale fields unchecked", sm(scale_addr=0xFFFFF, scale_pitch=0xFFFFF), 0, 0),
        ("causal 0 leaves q0 and k0 unchecked", sm(q0=0xFFFF, k0=0x1234), 0, 0),
        ("causal with any positions", sm(causal=1, q0=7, k0=0xFFFF, init=0), 0, 0),
        # Scratchpad bounds of every range
        ("scores end at the last byte", sm(src_addr=top - 768), 0, 0),
        ("scores one word past", sm(src_addr=top - 736), field, field),
        ("FP32 results end at the last byte", sm(dst_addr=top - 768), 0, 0),
        ("FP32 results one word past", sm(dst_addr=top - 736), field, field),
        ("MX elements end at the last byte", mx(dst_addr=top - 256), 0, 0),
        ("MX elements one word past", mx(dst_addr=top - 224), field, field),
        ("MX scales end at the last byte", mx(scale_addr=top - 8), 0, 0),
        ("MX scales one byte past", mx(scale_addr=top - 7), field, field),
        ("FP32 results leave the scale bounds unchecked", sm(scale_addr=top - 1, scale_pitch=64), 0, 0),
        ("statistics end at the last byte", sm(stats_addr=top - 128), 0, 0),
        ("statistics one word past", sm(stats_addr=top - 96), field, field),
        ("misaligned statistics written up to the last byte", sm(stats_addr=top - 112), align, align),
        ("misaligned statistics written one byte past", sm(stats_addr=top - 111), field, field),
        # Statistics against the other ranges
        ("statistics over the last scores", sm(stats_addr=0x10000 + 640), field, field),
        ("statistics right after the scores", sm(stats_addr=0x10000 + 768), 0, 0),
        ("statistics right below the scores", sm(stats_addr=0x10000 - 128), 0, 0),
        ("statistics over the FP32 results", sm(stats_addr=0x20000 + 0x200), field, field),
        ("MX scales in the unwritten end of the last vector", mx(scale_addr=0x30000 + 124), field, field),
        ("MX scales right after the statistics", mx(scale_addr=0x30000 + 128), 0, 0),
        ("MX elements over the statistics", mx(dst_addr=0x30000 - 128), field, field),
        ("FP32 results over the scores, in place", sm(dst_addr=0x10000), 0, 0),
        # Alignment, and fields ahead of it
        ("scores misaligned", sm(src_addr=0x10010), align, align),
        ("score pitch misaligned", sm(src_pitch=200), align, align),
        ("results misaligned", sm(dst_addr=0x20008), align, align),
        ("result pitch misaligned", sm(dst_pitch=200), align, align),
        ("statistics misaligned", sm(stats_addr=0x30004), align, align),
        ("MX scales at any alignment", mx(scale_addr=0x28003, scale_pitch=3), 0, 0),
        ("no rows ahead of misaligned scores", sm(rows=0, src_addr=0x10010), field, field),
        # VEC row scale
        ("row scale alpha", rs(rowscale=1), 0, 0),
        ("row scale recip with scale, bias and residual", rs(rowscale=2, ops=7, res_addr=0x44000, res_pitch=64,
                                                              scale_addr=0x48000, bias_addr=0x48100), 0, 0),
        ("rowscale 3", rs(rowscale=3), field, field),
        ("rowscale 3 ahead of misaligned statistics", rs(rowscale=3, stats_addr=0x60004), field, field),
        ("alpha with misaligned statistics", rs(rowscale=1, stats_addr=0x60010), align, align),
        ("recip with misaligned statistics", rs(rowscale=2, stats_addr=0x60001), align, align),
        ("no row scale leaves stats_addr unchecked", rs(rowscale=0, stats_addr=0x60004), 0, 0),
        ("no row scale leaves its reserved bits unchecked", rs(rowscale=0, reserved_stats=1), 0, 0),
        ("alpha with reserved bits of stats_addr", rs(rowscale=1, reserved_stats=1), reserved, reserved),
        ("reserved bit beside rowscale", rs(reserved_ops=1), reserved, reserved),
        ("scale disabled leaves its reserved bits unchecked", rs(ops=0, reserved_scale=1), 0, 0),
        ("scale enabled with reserved bits", rs(ops=1, scale_addr=0x48000, reserved_scale=1), reserved, reserved),
        ("alpha of 8 rows ends at the last byte", rs(rows=8, stats_addr=top - 96), 0, 0),
        ("alpha of 8 rows one word past", rs(rows=8, stats_addr=top - 64), field, field),
        ("recip of 4 rows ends 16 bytes below the top", rs(rowscale=2, rows=4, stats_addr=top - 128), 0, 0),
        ("recip of 4 rows one word past", rs(rowscale=2, rows=4, stats_addr=top - 96), field, field),
        ("alpha of 4 rows below the top where recip is past it", rs(rowscale=1, rows=4, stats_addr=top - 96), 0, 0),
    ]


@cocotb.test()
async def cmd_softmax_decode(dut):
    """Every SOFTMAX legality rule and the VEC row-scale rules in the order of the error codes,
    each illegal descriptor followed by a legal one, with the footprint of every legal one."""
    h, jobs = await start(dut, 151, log2=9, budget=60000)
    build = await h.rd("BUILD")
    training = build & 1
    assert build & 2, f"BUILD {build:#x} does not show SOFTMAX"
    dut._log.info("%s build", "training" if training else "inference")
    legal_after = softmax(0x10000, 0x20000, 0x30000, fmt=2, scale_addr=0x28000)
    built = []
    for label, desc, code_inference, code_training in softmax_decode_cases():
        expected = code_training if training else code_inference
        model_code = model_check(desc, training)
        assert model_code == expected, f"{label}: the legality table gives {expected:#x}, the model {model_code:#x}"
        job = jobs.make([desc])
        jobs.write(job)
        built.append((label, desc, expected, job))
        if expected:
            follow = jobs.make([legal_after])
            jobs.write(follow)
            built.append(("legal SOFTMAX after " + label, legal_after, 0, follow))
    assert 3 * len(built) <= h.ring_entries, "the jobs do not fit the ring"
    await h.doorbell()
    await h.wait_head(jobs.end(built[-1][3]), limit=60000)
    dut._log.info("%d jobs ran in %d cycles", len(built), h.cycle)

    for label, desc, expected, job in built:
        if expected:
            jobs.check_aborted(job, 1, expected, index=1, none_after=True)
        else:
            jobs.check_ok(job)
            entry = next(e for e in h.decoded if e["desc"] == desc_int(desc))
            seen = entry_footprint(entry)
            wanted = spec_footprint(desc)
            assert seen == wanted, f"{label}: footprint {seen}, expected {wanted}"
        dut._log.info("%s: %s", label, f"code {expected:#x}" if expected else "legal, footprint matches")
    check_with_model(h, [b[3] for b in built], dut._log, training=bool(training))
    await finish(h, jobs, [b[3] for b in built if not b[2]], dut._log)


@cocotb.test()
async def cmd_softmax_footprint(dut):
    """A VEC that scales by statistics waits for the SOFTMAX that writes them, a SOFTMAX waits for
    the VEC that reads its statistics and for writes into its whole statistics range, also with
    init, and disjoint work overlaps."""
    h, jobs = await start(dut, 157, budget=8000)
    for e in h.engines:
        e.done_delay = (30, 60)
        e.accept_prob = 1.0
    quant = dict(fmt=2, rows=1, cols=32, src_pitch=128, dst_pitch=32, scale_pitch=1)
    # Each footprint is one range from the lowest to the highest byte, so each descriptor keeps
    # its ranges close together
    body = [
        # 0: statistics of 8 rows at 0x14000 to 0x1407F
        softmax(0x10000, 0x12000, 0x14000, rows=8),
        # 1: alpha of those statistics, 2: recip of others, at 0x24060 to 0x2407F
        vec_rowscale(0x15000, 0x16000, 0x14000, rowscale=1, rows=8),
        vec_rowscale(0x25000, 0x26000, 0x24000, rowscale=2, rows=8),
        # 3: statistics of 4 rows at 0x24000 to 0x2407F, over the recip that 2 reads
        softmax(0x20000, 0x22000, 0x24000, rows=4),
        # 4: disjoint from 3, 5: a scale byte in the unwritten end of the last vector of 3
        enc.Quant(src_addr=0x2D000, dst_addr=0x2C020, scale_addr=0x2C000, **quant),
        enc.Quant(src_addr=0x2B000, dst_addr=0x24080, scale_addr=0x2407F, **quant),
        # 6: results at 0x32000, 7: statistics there, with init
        vec(0x30000, 0x32000, rows=1, cols=8),
        softmax(0x34000, 0x36000, 0x32000, rows=4, init=1),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    vq = jobs.issued_of(job, 2)
    dut._log.info("issue and retire cycles: %s", [(e["index"], e["issue"], e["done"]) for e in vq])
    assert vq[1]["issue"] > vq[0]["done"], "VEC scaled by alpha before the SOFTMAX that writes it retired"
    assert vq[2]["issue"] < vq[1]["done"], "VEC on other statistics did not overlap the one before"
    assert vq[3]["issue"] > vq[2]["done"], "SOFTMAX wrote statistics that a VEC still reads"
    assert vq[4]["issue"] < vq[3]["done"], "disjoint QUANT did not overlap the SOFTMAX"
    assert vq[5]["issue"] > vq[3]["done"], "QUANT wrote into the statistics range of a SOFTMAX in flight"
    assert vq[7]["issue"] > vq[6]["done"], "SOFTMAX with init did not wait for a write into its statistics"
    check_hazards(h)
    check_with_model(h, [job], dut._log)
    await finish(h, jobs, [job], dut._log)

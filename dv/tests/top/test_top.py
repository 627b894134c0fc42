"""Top-level tests of dv_npu_top"""

import dataclasses
import random
import time

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge
from cocotbext.axi.constants import AxiResp

from model import encode as enc
from model import sparse
from model.errors import (
    ERR_DMA_RD_DECERR,
    ERR_DMA_RD_SLVERR,
    ERR_DMA_WR_DECERR,
    ERR_DMA_WR_SLVERR,
    ERR_FETCH_SLVERR,
    ERR_JOB_LENGTH,
    ERR_JOB_NO_SIGNAL,
    ERR_OPCODE,
    ERR_OUT_WR_DECERR,
    ERR_RECORD_SLVERR,
)
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.operands import block_bytes, check_bound, make_operand, make_sparse_operand, result_values
from tb.env import (
    BUILD_SOFTMAX,
    BUILD_SPARSE,
    ERR_VALID,
    ID_VALUE,
    REGS,
    STATUS_HALTED,
    STATUS_STOPPED,
    Env,
    TestFailure,
    dma_load,
    dma_store,
    random_bytes,
    wait,
)

RING_BASE = 0x0001_0000
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000

LATENCY_SETTINGS = (
    MemoryConfig(),
    MemoryConfig.stalls(0.3, read_latency=50, read_jitter=20, write_latency=10, in_order=False),
    MemoryConfig.stalls(0.2, read_latency=200, write_latency=40),
    MemoryConfig.stalls(0.1, read_latency=400, read_jitter=50, write_latency=100, in_order=False),
)


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def record_addr(job_id):
    return RECORDS + 64 * job_id


def unmapped_offsets():
    mapped = set(REGS.values())
    return [offset for offset in (0x01C, 0x028, 0x02C, 0x03C, 0x05C, 0x070, 0x100, 0x800, 0xFFC) if offset not in mapped]


# Registers


@cocotb.test()
async def registers(dut):
    env = Env(dut)
    await env.start()
    log = dut._log

    # Check reset values
    build = env.training | BUILD_SOFTMAX | BUILD_SPARSE | env.rows << 8 | env.cols << 16 | env.banks << 24
    expected = {name: 0 for name in REGS}
    expected.update(ID=ID_VALUE, BUILD=build, STATUS=STATUS_STOPPED)
    for name in REGS:
        value = await env.read(name)
        expect(value == expected[name], f"{name} reset value 0x{value:x}, expected 0x{expected[name]:x}")
    log.info("reset values match")

    # Check SLVERR on unmapped offsets, for reads and writes
    for offset in unmapped_offsets():
        value, resp = await env.read_resp(offset)
        expect(resp == AxiResp.SLVERR, f"read of unmapped 0x{offset:03x} answered {resp!r}")
        await env.write(offset, 0xFFFFFFFF, expect_resp=AxiResp.SLVERR)
    log.info("unmapped offsets answer SLVERR")

    # Check read-only registers ignore writes
    for name in ("ID", "BUILD", "STATUS", "ERR_JOB", "ERR_ADDR_LO", "ERR_ADDR_HI", "JOB_CYCLES_LO", "JOB_CYCLES_HI"):
        await env.write(name, 0xFFFFFFFF, expect_resp=None)
        value = await env.read(name)
        expect(value == expected[name], f"write changed read-only {name} to 0x{value:x}")

    # Check writable fields and unlisted bits
    fields = {
        "RING_BASE_LO": 0xFFFFFFC0,
        "RING_BASE_HI": 0xFFFFFFFF,
        "RING_LOG2": 0xF,
        "HEAD": 0x7FFF,
        "TAIL": 0x7FFF,
        "IRQ_ENABLE": 0xF,
        "WATCHDOG": 0xFFFFFFFF,
    }
    for name, mask in fields.items():
        # RING_LOG2 holds 1 to 15, and the specification does not say what a write of 0 does
        last = 1 if name == "RING_LOG2" else 0
        for pattern in (0xFFFFFFFF, 0xA5A5A5A5, 0x5A5A5A5A, last):
            resp = await env.write(name, pattern, expect_resp=None)
            expect(resp == AxiResp.OKAY, f"write of 0x{pattern:x} to {name} answered {resp!r}")
            value = await env.read(name)
            expect(value == pattern & mask, f"{name} wrote 0x{pattern:x} read 0x{value:x}, field mask 0x{mask:x}")
    log.info("RW and RWS fields hold their bits")

    # Check a partial strobe updates only its bytes
    await env.write("WATCHDOG", 0x11223344)
    await env.write("WATCHDOG", 0xAABBCCDD, strobe=0b0100)
    value = await env.read("WATCHDOG")
    expect(value == 0x11BB3344, f"WATCHDOG after a one-byte write 0x{value:x}, expected 0x11bb3344")
    await env.write("WATCHDOG", 0)

    # Check RWS registers refuse writes while running
    await env.write("RING_BASE_LO", RING_BASE)
    await env.write("RING_LOG2", 4)
    await env.write("CONTROL", 1)
    await env.cycles(20)
    status = await env.read("STATUS")
    expect(not status & STATUS_STOPPED, f"STATUS 0x{status:x} still stopped with ENABLE set")
    for name in ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "HEAD"):
        before = await env.read(name)
        await env.write(name, 0x3C0 if name != "RING_LOG2" else 9, expect_resp=AxiResp.SLVERR)
        after = await env.read(name)
        expect(after == before, f"refused write changed {name} from 0x{before:x} to 0x{after:x}")
    await env.write("CONTROL", 0)
    await env.cycles(20)
    status = await env.read("STATUS")
    expect(status & STATUS_STOPPED, f"STATUS 0x{status:x} not stopped after ENABLE was cleared")
    await env.write("HEAD", 0)
    log.info("RWS registers refuse writes while running")

    # Run two good jobs and one illegal one to set the status bits and counters
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 16)
    env.load(model, SOURCE, random_bytes(env.rng, 256))
    ring.add_job(1, [dma_load(SOURCE, 0, 200)], record_addr(1), irq=1)
    ring.add_job(2, [dma_store(0, DEST, 200)], record_addr(2), irq=1)
    ring.add_job(3, [enc.raw(bytes([0x7F]) + bytes(63))], record_addr(3), irq=1)
    await env.write("IRQ_ENABLE", 0)
    model.load_ring(ring)
    results = model.run()
    driver = await env.program_ring(ring, irq_enable=0)
    await driver.post(ring.tail)
    await env.wait_done(model.head, False, 20_000)
    await env.compare(model, results)

    # Check the interrupt pin follows IRQ_STATUS and IRQ_ENABLE
    irq_status = await env.read("IRQ_STATUS")
    expect(irq_status == 0b11, f"IRQ_STATUS 0x{irq_status:x}, expected JOB_DONE and JOB_ERROR")
    await env.cycles(2)
    expect(int(dut.irq.value) == 0, "irq high with IRQ_ENABLE 0")
    await env.write("IRQ_ENABLE", 0b10)
    await env.cycles(2)
    expect(int(dut.irq.value) == 1, "irq low with JOB_ERROR set and enabled")

    # Check W1C: zeros change nothing, ones clear
    await env.write("IRQ_STATUS", 0)
    value = await env.read("IRQ_STATUS")
    expect(value == 0b11, f"IRQ_STATUS 0x{value:x} after writing 0")
    await env.write("IRQ_STATUS", 0b10)
    value = await env.read("IRQ_STATUS")
    expect(value == 0b01, f"IRQ_STATUS 0x{value:x} after clearing JOB_ERROR")
    await env.cycles(2)
    expect(int(dut.irq.value) == 0, "irq still high after JOB_ERROR was cleared")
    await env.write("IRQ_STATUS", 0xF)
    err = await env.read("ERR_CODE")
    expect(err & ERR_VALID and err & 0xFF == ERR_OPCODE and err >> 8 & 0xFFFF == 1, f"ERR_CODE 0x{err:x}")
    expect(await env.read("ERR_JOB") == 3, "ERR_JOB is not job 3")
    await env.write("ERR_CODE", 0x7FFFFFFF)
    expect(await env.read("ERR_CODE") == err, "ERR_CODE changed by a write without VALID")
    await env.write("ERR_CODE", ERR_VALID)
    err = await env.read("ERR_CODE")
    expect(err == 0, f"ERR_CODE 0x{err:x} after clearing VALID")
    log.info("IRQ_STATUS, irq and ERR_CODE behave")

    # Check counters count and clear on any write
    expect(await env.read("JOBS_DONE") == 2, "JOBS_DONE is not 2")
    expect(await env.read("JOBS_ABORTED") == 1, "JOBS_ABORTED is not 1")
    retired = await env.read("DESC_RETIRED")
    expected = model.registers()["DESC_RETIRED"]
    expect(retired == expected, f"DESC_RETIRED is {retired}, expected {expected}")
    cycles = await env.read64("JOB_CYCLES_LO")
    expect(cycles > 0, "JOB_CYCLES is 0 after three jobs")
    for name in ("JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED"):
        await env.write(name, 0x1234)
        value = await env.read(name)
        expect(value == 0, f"{name} reads {value} after a write")
    await env.write("ARRAY_STEPS_HI", 0xFFFF)
    expect(await env.read64("ARRAY_STEPS_LO") == 0, "ARRAY_STEPS not 0 after a write")
    log.info("counters: %d descriptors retired, last job %d cycles", retired, cycles)
    env.check_protocol()


# DMA round trips


def random_dma_job(env, rng, job_id, spm_limit, source_span):
    """One load of a random 3D shape and one store of it back, at odd addresses."""
    body = []
    nbytes = rng.randint(1, 700)
    rows = rng.randint(1, 4)
    planes = rng.randint(1, 3)
    spm_row = nbytes + rng.randint(0, 40)
    spm_plane = rows * spm_row + rng.randint(0, 70)
    mem_row = rng.choice([nbytes + rng.randint(0, 200), max(1, nbytes // 2)])
    mem_plane = rows * mem_row + rng.randint(0, 300)
    spm_span = (planes - 1) * spm_plane + (rows - 1) * spm_row + nbytes
    spm_addr = rng.randrange(0, spm_limit - spm_span)
    src_span = (planes - 1) * mem_plane + (rows - 1) * mem_row + nbytes
    src = SOURCE + rng.randrange(0, source_span - src_span)
    body.append(dma_load(src, spm_addr, nbytes, rows, planes, mem_row, spm_row, mem_plane, spm_plane))

    # Store back with a different but legal destination layout
    dst_row = nbytes + rng.randint(0, 100)
    dst_plane = rows * dst_row + rng.randint(0, 200)
    dst = DEST + job_id * 0x4000 + rng.randrange(0, 64)
    body.append(dma_store(spm_addr, dst, nbytes, rows, planes, dst_row, spm_row, dst_plane, spm_plane))
    return body


async def run_round_trips(env, config, seed, jobs=10):
    rng = random.Random(seed)
    env.configure(config)
    model = env.new_model()
    span = 0x8000
    env.load(model, SOURCE, random_bytes(rng, span))
    ring = enc.Ring(RING_BASE, 64)
    spm_limit = min(env.spm_bytes, 0x8000)
    for job_id in range(1, jobs + 1):
        ring.add_job(job_id, random_dma_job(env, rng, job_id, spm_limit, span), record_addr(job_id), irq=job_id == jobs)
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=400_000)
    expect(all(result.status == 0 for result in results), "a round-trip job did not finish OK")
    return env.defined_image(model, DEST)


@cocotb.test()
async def dma_round_trip(dut):
    env = Env(dut)
    await env.start()
    images = []
    for number, config in enumerate(LATENCY_SETTINGS):
        dut._log.info("setting %d: %s", number, config)
        if number:
            await env.reset()
            env.mem.mem.clear()
            env.irq_seen = 0
        start = env.cycle()
        images.append(await run_round_trips(env, config, seed=env.seed))
        dut._log.info("setting %d done in %d cycles", number, env.cycle() - start)
    for number, image in enumerate(images[1:], 1):
        expect(image == images[0], f"memory image of setting {number} differs from setting 0")
    dut._log.info("memory image identical across %d latency and backpressure settings", len(images))


# Semaphores


@cocotb.test()
async def semaphores(dut):
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=60, write_latency=20))
    await env.start()
    rng = env.rng
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    values = random_bytes(rng, 4096)
    env.load(model, SOURCE, values)

    # A DMA load signals a WAIT of the VQ queue, whose VEC signals a store
    vec = enc.Vec(ops=enc.VEC_RELU, rows=4, cols=16, src_addr=0x0000, dst_addr=0x0400, src_pitch=64, dst_pitch=64, **enc.signal_fields(2))
    body = [
        dma_load(SOURCE, 0x0000, 256, sem=1),
        wait(enc.QUEUE_VQ, 1, 1),
        vec,
        wait(enc.QUEUE_DMA, 2, 1),
        dma_store(0x0400, DEST, 256),
    ]
    ring.add_job(1, body, record_addr(1))

    # Two loads signal one semaphore that a VQ and a DMA WAIT each take once
    body = [
        dma_load(SOURCE + 0x100, 0x1000, 256, sem=5),
        dma_load(SOURCE + 0x200, 0x1400, 256, sem=5),
        wait(enc.QUEUE_VQ, 5, 1),
        enc.Vec(ops=enc.VEC_RELU, rows=4, cols=16, src_addr=0x1000, dst_addr=0x1800, src_pitch=64, dst_pitch=64, **enc.signal_fields(6)),
        wait(enc.QUEUE_DMA, 5, 1),
        dma_store(0x1400, DEST + 0x1000, 256),
        wait(enc.QUEUE_DMA, 6, 1),
        dma_store(0x1800, DEST + 0x2000, 256),
    ]
    ring.add_job(2, body, record_addr(2))

    # A WAIT of count 3 after three signalling loads, then one that needs all of a second semaphore
    body = [dma_load(SOURCE + 0x300 + 64 * n, 0x2000 + 64 * n, 64, sem=7) for n in range(3)]
    body += [wait(enc.QUEUE_VQ, 7, 3), enc.Vec(ops=enc.VEC_RELU, rows=1, cols=48, src_addr=0x2000, dst_addr=0x2400, src_pitch=192, dst_pitch=192, **enc.signal_fields(0))]
    body += [wait(enc.QUEUE_DMA, 0, 1), dma_store(0x2400, DEST + 0x3000, 192)]
    ring.add_job(3, body, record_addr(3), irq=1)
    await env.run(ring, model, use_irq=True, max_cycles=200_000)


# Errors and abort


@cocotb.test()
async def dma_errors(dut):
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=80, read_jitter=30, write_latency=20, in_order=False))
    await env.start()
    rng = env.rng
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    env.load(model, SOURCE, random_bytes(rng, 0x4000))

    # SLVERR in the middle of a long load, then a clean job
    env.add_error(model, SOURCE + 0x1400, SOURCE + 0x1440, RESP_SLVERR, on_write=False)
    ring.add_job(1, [dma_load(SOURCE + 0x3, 0x0, 0x100, rows=24, mem_row=0x100, spm_row=0x100), dma_store(0x0, DEST, 0x40)], record_addr(1))
    ring.add_job(2, [dma_load(SOURCE + 0x2000, 0x3000, 0x300), dma_store(0x3000, DEST + 0x1000, 0x300)], record_addr(2), irq=1)
    results = await env.run(ring, model, use_irq=True)
    expect(results[0].error == ERR_DMA_RD_SLVERR and results[1].status == 0, "model outcome is not SLVERR then OK")
    await check_abort_reported(env, model, ERR_DMA_RD_SLVERR)

    # DECERR on a store, then a clean job
    env.add_error(model, DEST + 0x8000, DEST + 0x8040, RESP_DECERR, on_read=False)
    ring.add_job(3, [dma_load(SOURCE, 0x0, 0x200), dma_store(0x0, DEST + 0x7F10, 0x200)], record_addr(3))
    ring.add_job(4, [dma_load(SOURCE + 0x800, 0x1000, 0x80), dma_store(0x1000, DEST + 0x9000, 0x80)], record_addr(4), irq=1)
    results = await env.run_more(ring, model, use_irq=True)
    expect(results[0].error == ERR_DMA_WR_DECERR and results[1].status == 0, "model outcome is not DECERR then OK")
    await check_abort_reported(env, model, ERR_DMA_WR_DECERR)

    # DECERR on a 3D load and SLVERR on a 3D store, each followed by a clean job
    env.add_error(model, SOURCE + 0x3000, SOURCE + 0x3040, RESP_DECERR, on_write=False)
    ring.add_job(5, [dma_load(SOURCE + 0x2F00, 0x0, 0x90, rows=3, planes=2, mem_row=0xA0, spm_row=0x100, mem_plane=0x200, spm_plane=0x400)], record_addr(5))
    ring.add_job(6, [dma_load(SOURCE + 0x100, 0x2000, 0x100), dma_store(0x2000, DEST + 0xA000, 0x100)], record_addr(6), irq=1)
    results = await env.run_more(ring, model, use_irq=True)
    expect(results[0].error == ERR_DMA_RD_DECERR and results[1].status == 0, "model outcome is not DECERR then OK")
    await check_abort_reported(env, model, ERR_DMA_RD_DECERR)
    env.add_error(model, DEST + 0xC0C0, DEST + 0xC100, RESP_SLVERR, on_read=False)
    ring.add_job(7, [dma_load(SOURCE, 0x0, 0x400), dma_store(0x0, DEST + 0xC000, 0x40, rows=8, planes=2, mem_row=0x60, spm_row=0x40, mem_plane=0x400, spm_plane=0x200)], record_addr(7))
    ring.add_job(8, [dma_load(SOURCE + 0x500, 0x800, 0x100), dma_store(0x800, DEST + 0xD000, 0x100)], record_addr(8), irq=1)
    results = await env.run_more(ring, model, use_irq=True)
    expect(results[0].error == ERR_DMA_WR_SLVERR and results[1].status == 0, "model outcome is not SLVERR then OK")
    await check_abort_reported(env, model, ERR_DMA_WR_SLVERR)

    # A record write that meets SLVERR is logged, and the ring goes on
    env.add_error(model, record_addr(9), record_addr(9) + 64, RESP_SLVERR, on_read=False)
    ring.add_job(9, [dma_load(SOURCE + 0x600, 0x900, 0x40)], record_addr(9))
    ring.add_job(10, [dma_store(0x900, DEST + 0xE000, 0x40)], record_addr(10), irq=1)
    results = await env.run_more(ring, model, use_irq=True)
    expect(results[0].record_error == ERR_RECORD_SLVERR and results[1].status == 0, "model outcome is not a record error then OK")
    expect(env.irq_seen & 0b1000, "no RECORD_ERROR interrupt after a failed record write")
    err = await env.read("ERR_CODE")
    expect(err & ERR_VALID and err & 0xFF == ERR_RECORD_SLVERR, f"ERR_CODE 0x{err:x} after a failed record write")


async def check_abort_reported(env, model, code):
    """Interrupt and error log after an abort, then clear both for the next one."""
    expect(env.irq_seen & 0b10, f"no JOB_ERROR interrupt after error 0x{code:02x}")
    err = await env.read("ERR_CODE")
    expect(err & ERR_VALID and err & 0xFF == code, f"ERR_CODE 0x{err:x} after error 0x{code:02x}")
    await env.write("ERR_CODE", ERR_VALID)
    model.err_log.valid = False
    env.irq_seen = 0
    model.irq_status = 0


# Ring faults


@cocotb.test()
async def ring_faults(dut):
    env = Env(dut, config=MemoryConfig.stalls(0.1, read_latency=40, write_latency=10))
    await env.start()
    rng = env.rng
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 32)
    env.load(model, SOURCE, random_bytes(rng, 0x2000))

    # Fail the fetch of a late descriptor of a job with a pending WAIT
    body = [dma_load(SOURCE, 0x0, 0x800, rows=4, mem_row=0x800, spm_row=0x800, sem=3), wait(enc.QUEUE_VQ, 3, 1)]
    body += [enc.Vec(ops=enc.VEC_RELU, rows=1, cols=8, src_addr=0, dst_addr=0x2000, src_pitch=32, dst_pitch=32)]
    body += [dma_store(0x40 * n, DEST + 0x100 * n, 0x40) for n in range(6)]
    first = ring.add_job(1, body, record_addr(1))
    bad_slot = (first + 8) % ring.entries
    lo = RING_BASE + 64 * bad_slot
    env.add_error(model, lo, lo + 64, RESP_SLVERR, on_write=False)
    results = await env.run(ring, model)
    expect(results[0].error == ERR_FETCH_SLVERR and model.halted, "model outcome is not a fetch error and halt")
    head = await env.read("HEAD")
    expect(head == first % ring.entries, f"HEAD {head} after the fetch error, expected the JOB at {first}")

    # Restart once the ring reads cleanly
    env.mem.errors.clear()
    model.mem.errors.clear()
    await restart(env, model, ring, first)
    await env.run_more(ring, model)
    expect(model.results[-1].status == 0, "the restarted job did not finish OK in the model")

    # A JOB of length 0 halts the ring without a record
    bad = ring.add_job(2, [dma_load(SOURCE, 0x100, 0x40)], record_addr(2), length=0)
    results = await env.run_more(ring, model)
    expect(results[0].error == ERR_JOB_LENGTH, "model outcome is not ERR_JOB_LENGTH")
    status = await env.read("STATUS")
    expect(status & STATUS_HALTED, f"STATUS 0x{status:x} after a JOB of length 0")
    rewrite_job(env, model, ring, bad, enc.Job(job_id=2, length=3, record_addr=record_addr(2)))
    await restart(env, model, ring, bad)
    await env.run_more(ring, model)

    # A job missing its SIGNAL is aborted with a record, then the ring halts
    bad = ring.add_job(3, [dma_load(SOURCE, 0x200, 0x40), dma_store(0x200, DEST + 0x1000, 0x40)], record_addr(3), signal=False)
    results = await env.run_more(ring, model)
    expect(results[0].error == ERR_JOB_NO_SIGNAL and model.halted, "model outcome is not ERR_JOB_NO_SIGNAL and a halt")
    await restart(env, model, ring, ring.tail)
    ring.add_job(4, [dma_load(SOURCE + 0x40, 0x300, 0x40), dma_store(0x300, DEST + 0x2000, 0x40)], record_addr(4), irq=1)
    await env.run_more(ring, model, use_irq=True)

    # An illegal descriptor aborts a job whose tail is still being written
    job = ring.add_job(5, [dma_load(SOURCE, 0x400, 0x40), enc.raw(bytes([0x55]) + bytes(63)), dma_store(0x400, DEST + 0x3000, 0x40)], record_addr(5))
    ring.add_job(6, [dma_load(SOURCE + 0x80, 0x500, 0x40), dma_store(0x500, DEST + 0x4000, 0x40)], record_addr(6), irq=1)
    ring.write_to(model.mem)
    model.tail = ring.tail % ring.entries
    results = model.run()
    driver = env.driver
    await driver.post(job + 3)
    await env.cycles(3000)
    head = await env.read("HEAD")
    expect(head == job % ring.entries, f"HEAD {head} moved past a job whose tail is not written (JOB at {job})")
    await driver.post(ring.tail)
    await env.wait_done(model.head, False, 100_000, use_irq=True)
    await env.compare(model, results)


def rewrite_job(env, model, ring, index, job):
    slot = index % ring.entries
    ring.slots[slot] = job.pack()
    env.mem.load(ring.base + 64 * slot, ring.slots[slot])
    model.mem.write(ring.base + 64 * slot, ring.slots[slot])


async def restart(env, model, ring, head):
    """Rewrite HEAD after a halt and set ENABLE again, in the block and the model."""
    await env.write("HEAD", head % ring.entries)
    await env.write("CONTROL", 1)
    model.head = head % ring.entries
    model.halted = False
    model.enable = True
    env.driver.posted = max(env.driver.posted, head)


# Reset in mid-traffic


@cocotb.test()
async def reset_midtraffic(dut):
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=100, write_latency=30, in_order=False))
    await env.start()
    rng = env.rng
    for attempt in range(3):
        model = env.new_model()
        env.load(model, SOURCE, random_bytes(rng, 0x4000))
        ring = enc.Ring(RING_BASE, 16)
        ring.add_job(1, [dma_load(SOURCE, 0, 0x1000, rows=4, mem_row=0x1000, spm_row=0x1000), dma_store(0, DEST, 0x1000, rows=4, mem_row=0x1000, spm_row=0x1000)], record_addr(1))
        driver = await env.program_ring(ring)
        await driver.post(ring.tail)
        await env.cycles(rng.randint(100, 900))
        for _ in range(2000):
            in_flight = len(env.mem.read_if.pending) + len(env.mem.write_if.responses)
            if in_flight:
                break
            await RisingEdge(dut.clk)
        expect(in_flight, "no AXI burst in flight to reset under")
        dut._log.info("reset %d at cycle %d with %d bursts in flight", attempt, env.cycle(), in_flight)
        await env.reset(rng.randint(1, 6))

        # Present a register read in the first cycle after reset ends
        dut.s_axil_araddr.value = REGS["ID"]
        dut.s_axil_arprot.value = 0
        dut.s_axil_arvalid.value = 1
        for _ in range(16):
            await RisingEdge(dut.clk)
            if int(dut.s_axil_arready.value):
                break
        else:
            raise TestFailure("a read presented in the first cycle after reset was not accepted")
        dut.s_axil_arvalid.value = 0
        for _ in range(16):
            if int(dut.s_axil_rvalid.value):
                break
            await RisingEdge(dut.clk)
        value = int(dut.s_axil_rdata.value)
        expect(value == ID_VALUE and int(dut.s_axil_rresp.value) == 0, f"first read after reset gave 0x{value:x}")
        await RisingEdge(dut.clk)

        # Drop the beat the AXI4-Lite master's own R sink took alongside
        env.axil.read_if.r_channel.clear()

        # Check the registers are back at reset and the block runs a new ring cleanly
        for name in ("STATUS", "HEAD", "TAIL", "CONTROL", "IRQ_STATUS", "ERR_CODE", "JOBS_DONE"):
            value = await env.read(name)
            expected = STATUS_STOPPED if name == "STATUS" else 0
            expect(value == expected, f"{name} 0x{value:x} after reset")
        model = env.new_model()
        for page in sorted(env.mem.mem.segs):
            model.mem.write(page, env.mem.read(page, 4096))
        model.mem.undefine(DEST, 0x4000)
        ring = enc.Ring(RING_BASE + 0x1000, 16)
        ring.add_job(7, [dma_load(SOURCE + 0x2000, 0x100, 0x333), dma_store(0x100, DEST + 0x8000 + attempt * 0x1000, 0x333)], record_addr(7), irq=1)
        env.driver = None
        await env.run(ring, model, use_irq=True)
        env.irq_seen = 0
        await env.stop()


# Same-queue hazards


@cocotb.test()
async def footprint_hazards(dut):
    env = Env(dut, config=MemoryConfig.stalls(0.3, read_latency=150, read_jitter=100, write_latency=60, in_order=False))
    await env.start()
    rng = env.rng
    model = env.new_model()
    env.load(model, SOURCE, random_bytes(rng, 0x4000))
    ring = enc.Ring(RING_BASE, 64)

    # Start near the end of the ring, so that the first job wraps
    ring.head = ring.tail = 56
    body = []
    for n in range(4):
        region = 0x800 * n
        # Load then store of the same bytes (read after write)
        body.append(dma_load(SOURCE + 0x400 * n + 5, region + 3, 0x300))
        body.append(dma_store(region + 3, DEST + 0x1000 * n, 0x300))
        # Store then load over the same bytes (write after read)
        body.append(dma_load(SOURCE + 0x2000 + 0x100 * n, region + 0x100, 0x200))
        body.append(dma_store(region + 0x10, DEST + 0x1000 * n + 0x800, 0x80))
        # Store then load into the same system bytes (write after write in memory)
        body.append(dma_store(region + 0x200, DEST + 0x8000 + 0x100 * n, 0x100))
        body.append(dma_load(SOURCE + 0x3000, region + 0x200, 0x100))
        body.append(dma_store(region + 0x200, DEST + 0x8000 + 0x100 * n + 0x40, 0x80))
    ring.add_job(1, body[:14], record_addr(1))
    ring.add_job(2, body[14:], record_addr(2), irq=1)
    await env.run(ring, model, pieces=True, use_irq=True, max_cycles=300_000)


# GEMM through the ring


class Allocator:
    """Bump allocator with 32-byte alignment."""

    def __init__(self, base, limit):
        self.next = base
        self.limit = limit

    def take(self, size, align=32):
        addr = -(-self.next // align) * align
        self.next = addr + size
        if self.next > self.limit:
            raise ValueError(f"allocation of {size} bytes passes 0x{self.limit:x}")
        return addr


class GemmCase:
    """One job: load operands, GEMM over all of K and as a K split with
    acc=load, quantize the result to each MX format, store everything.

    Semaphores: 1 operand loads, 2 full GEMM, 3 first split part, 4 its
    store, 5 second split part, 6 last QUANT. With chain the two parts run
    back to back in the array queue and the first part is not stored.
    """

    def __init__(self, env, model, rng, fmt_a, fmt_b, m, n, k, split_blocks, mem_base, spm_limit, quant_formats=range(6), chain=False):
        self.fmt_a, self.fmt_b, self.m, self.n, self.k = fmt_a, fmt_b, m, n, k
        self.a = make_operand(rng, fmt_a, m, k)
        self.b = make_operand(rng, fmt_b, n, k)
        self.split_blocks = split_blocks
        self.k1 = min(k, split_blocks * 32)
        self.mem_base = mem_base
        spm = Allocator(0, spm_limit)
        mem = Allocator(mem_base, mem_base + 0x100000)

        # Place operands in memory and the scratchpad
        loads = []
        for data in (self.a.element_bytes(), self.a.scale_bytes(), self.b.element_bytes(), self.b.scale_bytes()):
            src = mem.take(len(data), 64) + 7
            mem.next += 7
            env.load(model, src, data)
            dst = spm.take(len(data))
            loads.append((src, dst, len(data)))
        (_, self.a_addr, _), (_, self.a_scale, _), (_, self.b_addr, _), (_, self.b_scale, _) = loads
        self.out_pitch = -(-4 * n // 32) * 32
        self.c_full = spm.take(self.out_pitch * m)
        self.c_split = spm.take(self.out_pitch * m)
        self.quant = []
        for fmt in quant_formats:
            nb = -(-n // 32)
            dst_pitch = -(-nb * block_bytes(fmt) // 32) * 32
            self.quant.append((fmt, spm.take(dst_pitch * m), dst_pitch, spm.take(nb * m, 1), nb))
        self.quant_lo = self.quant[0][1] if self.quant else spm.next
        self.quant_hi = spm.next

        # Memory destinations of the stores
        self.mem_c_full = mem.take(self.out_pitch * m, 64)
        self.mem_c_part = mem.take(self.out_pitch * m, 64)
        self.mem_c_split = mem.take(self.out_pitch * m, 64)
        self.mem_quant = mem.take(self.quant_hi - self.quant_lo, 64)

        body = [dma_load(src, dst, size, sem=1) for src, dst, size in loads]
        body.append(wait(enc.QUEUE_ARRAY, 1, len(loads)))
        body.append(self.gemm(0, self.k, self.c_full, acc=0, sem=2))
        self.chain = chain and self.k > self.k1
        if self.chain:
            # Run the split back to back, so that only the footprint check keeps the reload behind the first part's drain
            body.append(self.gemm(0, self.k1, self.c_split, acc=0, sem=3))
            body.append(self.gemm(split_blocks, self.k - self.k1, self.c_split, acc=1, sem=5))
            body.append(wait(enc.QUEUE_DMA, 3, 1))
        else:
            body.append(self.gemm(0, self.k1, self.c_split, acc=0, sem=3))
            body.append(wait(enc.QUEUE_DMA, 3, 1))
            body.append(dma_store(self.c_split, self.mem_c_part, self.out_pitch * m, sem=4))
        if not self.chain:
            body.append(wait(enc.QUEUE_ARRAY, 4, 1))
            if self.k > self.k1:
                body.append(self.gemm(split_blocks, self.k - self.k1, self.c_split, acc=1, sem=5))
            else:
                body.append(self.gemm(0, self.k, self.c_split, acc=0, sem=5))
        body.append(wait(enc.QUEUE_VQ, 2, 1))
        for number, (fmt, dst, dst_pitch, scale, nb) in enumerate(self.quant):
            signal = enc.signal_fields(6) if number == len(self.quant) - 1 else {}
            body.append(
                enc.Quant(fmt=fmt, flag_mode=enc.FLAGS_STICKY, rows=m, cols=n, src_addr=self.c_full, dst_addr=dst, scale_addr=scale,
                          src_pitch=self.out_pitch, dst_pitch=dst_pitch, scale_pitch=nb, **signal)
            )
        body.append(wait(enc.QUEUE_DMA, 5, 1))
        body.append(dma_store(self.c_split, self.mem_c_split, self.out_pitch * m))
        if self.quant:
            body.append(wait(enc.QUEUE_DMA, 6, 1))
        body.append(dma_store(self.c_full, self.mem_c_full, self.out_pitch * m))
        if self.quant:
            body.append(dma_store(self.quant_lo, self.mem_quant, self.quant_hi - self.quant_lo))
        self.body = body

    def gemm(self, first_block, k, out, acc, sem):
        a_step = first_block * block_bytes(self.fmt_a)
        b_step = first_block * block_bytes(self.fmt_b)
        return enc.Gemm(
            fmt_a=self.fmt_a, fmt_b=self.fmt_b, acc=acc, panel=1, m=self.m, n=self.n, k=k,
            a_addr=self.a_addr + a_step, a_scale_addr=self.a_scale + first_block,
            b_addr=self.b_addr + b_step, b_scale_addr=self.b_scale + first_block,
            out_addr=out, a_pitch=self.a.pitch, b_pitch=self.b.pitch, out_pitch=self.out_pitch,
            a_scale_pitch=self.a.blocks, b_scale_pitch=self.b.blocks, **enc.signal_fields(sem),
        )

    def check_bounds(self, env):
        """Float64 bound on every FP32 output of the full and the split GEMM."""
        read = lambda addr: result_values(env.mem.read(addr, self.out_pitch * self.m), self.m, self.n, self.out_pitch)
        full = read(self.mem_c_full)
        part = read(self.mem_c_part)
        split = read(self.mem_c_split)
        checks = [("full K", check_bound(self.a, self.b, full))]
        if self.k > self.k1 and not self.chain:
            checks.append(("first part", check_bound(self.a, self.b, part, 0, self.split_blocks)))
            checks.append(("second part", check_bound(self.a, self.b, split, self.split_blocks, None, init=part)))
        total = 0
        for label, (failures, checked) in checks:
            if failures:
                row, error, bound = failures[0]
                raise TestFailure(f"{len(failures)} outputs of the {label} GEMM break the bound, first C[{row // self.n}][{row % self.n}] error {error:.3e} bound {bound:.3e}")
            total += checked
        return total


async def run_gemm_cases(env, cases_spec, seed, config=None, jobs_per_ring=None):
    rng = np.random.default_rng(seed)
    if config is not None:
        env.configure(config)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    cases = []
    spm_limit = env.spm_bytes
    for number, spec in enumerate(cases_spec):
        case = GemmCase(env, model, rng, mem_base=SOURCE + number * 0x200000, spm_limit=spm_limit, **spec)
        cases.append(case)
        ring.add_job(10 + number, case.body, record_addr(10 + number), irq=1)
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=1_500_000)
    for case, result in zip(cases, results):
        expect(result.status == 0, f"GEMM job {result.job_id} finished with status {result.status} in the model")
        checked = case.check_bounds(env)
        env.log.info("GEMM %s x %s M=%d N=%d K=%d: %d outputs within the bound", case.fmt_a, case.fmt_b, case.m, case.n, case.k, checked)
    return env.defined_image(model, SOURCE)


MXINT8_CASES = (
    dict(fmt_a=0, fmt_b=0, m=12, n=10, k=200, split_blocks=4),
    dict(fmt_a=0, fmt_b=0, m=5, n=3, k=32, split_blocks=1, quant_formats=(0, 2)),
    dict(fmt_a=0, fmt_b=0, m=9, n=17, k=77, split_blocks=1, quant_formats=(1, 5)),
    dict(fmt_a=0, fmt_b=0, m=8, n=6, k=160, split_blocks=2, quant_formats=(3,), chain=True),
)

# A split after 4 blocks keeps the second part's operand addresses 32-byte
# aligned for every element width, and after 2 blocks for 8 and 4 bits
FORMAT_PAIR_CASES = (
    dict(fmt_a=2, fmt_b=2, m=7, n=6, k=150, split_blocks=4, quant_formats=(2,)),
    dict(fmt_a=1, fmt_b=4, m=6, n=5, k=170, split_blocks=4, quant_formats=(4,)),
    dict(fmt_a=2, fmt_b=4, m=5, n=9, k=140, split_blocks=4, quant_formats=(3,)),
    dict(fmt_a=5, fmt_b=1, m=6, n=6, k=100, split_blocks=2, quant_formats=(5,)),
    dict(fmt_a=3, fmt_b=5, m=4, n=7, k=170, split_blocks=4, quant_formats=(1,)),
    dict(fmt_a=5, fmt_b=5, m=8, n=4, k=96, split_blocks=2, quant_formats=(0,)),
    dict(fmt_a=4, fmt_b=2, m=6, n=8, k=256, split_blocks=4, quant_formats=(2,), chain=True),
)


@cocotb.test()
async def gemm_mxint8(dut):
    env = Env(dut)
    await env.start()
    images = []
    for number, config in enumerate(LATENCY_SETTINGS[:3]):
        dut._log.info("setting %d: %s", number, config)
        if number:
            await env.reset()
            env.mem.mem.clear()
            env.irq_seen = 0
        images.append(await run_gemm_cases(env, MXINT8_CASES, seed=env.seed, config=config))
    for number, image in enumerate(images[1:], 1):
        expect(image == images[0], f"memory image of setting {number} differs from setting 0")
    dut._log.info("memory image identical across %d latency settings", len(images))


@cocotb.test()
async def gemm_formats(dut):
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=60, write_latency=20, in_order=False))
    await env.start()
    await run_gemm_cases(env, FORMAT_PAIR_CASES, seed=env.seed)


# Ring fetches behind a full array queue


@cocotb.test()
async def fetch_behind_wait(dut):
    """A full array queue behind a WAIT, a long signalling load, and ring fetches.

    The memory returns R beats in AR order, so a ring fetch issued between
    the load's bursts returns its beats ahead of the load's later ones. The
    fetcher must have room for them, or the load can never finish.
    """
    env = Env(dut, config=MemoryConfig(read_latency=200, r_stall=0.1, in_order=True))
    await env.start()
    rng = env.rng
    model = env.new_model()
    span = min(0x4000, env.spm_bytes // 2)
    env.load(model, SOURCE, random_bytes(rng, span))
    body = [dma_load(SOURCE, 0, span, sem=1), wait(enc.QUEUE_ARRAY, 1, 1)]
    gemms = 14
    for number in range(gemms):
        signal = enc.signal_fields(2) if number == gemms - 1 else {}
        body.append(
            enc.Gemm(fmt_a=0, fmt_b=0, m=4, n=2, k=32, a_addr=0x0, a_scale_addr=0x200, b_addr=0x400, b_scale_addr=0x600,
                     out_addr=span + 0x100 * number, a_pitch=32, b_pitch=32, out_pitch=32, a_scale_pitch=1, b_scale_pitch=1, **signal)
        )
    body += [dma_load(SOURCE + 0x40 * n, span + 0x1800 + 0x40 * n, 0x40) for n in range(6)]
    body += [wait(enc.QUEUE_DMA, 2, 1), dma_store(span, DEST, 0x100 * gemms)]
    ring = enc.Ring(RING_BASE, 64)
    ring.add_job(1, body, record_addr(1))
    ring.add_job(2, [dma_store(span + 0x1800, DEST + 0x2000, 0x180)], record_addr(2), irq=1)
    await env.run(ring, model, use_irq=True, max_cycles=100_000)


# MXINT8 rate


@cocotb.test()
async def gemm_rate(dut):
    """MACs per cycle of a long MXINT8 GEMM, from JOB_CYCLES of a job holding only the GEMM."""
    env = Env(dut, config=MemoryConfig(read_latency=50))
    await env.start()
    nrng = np.random.default_rng(env.seed)
    model = env.new_model()
    m, n, k = 4 * env.rows, 8 * env.cols, 512
    a = make_operand(nrng, 0, m, k)
    b = make_operand(nrng, 0, n, k)
    spm = Allocator(0, env.spm_bytes)
    pieces = [a.element_bytes(), a.scale_bytes(), b.element_bytes(), b.scale_bytes()]
    addrs = []
    loads = []
    for number, data in enumerate(pieces):
        src = SOURCE + number * 0x10000
        env.load(model, src, data)
        dst = spm.take(len(data))
        addrs.append(dst)
        loads.append(dma_load(src, dst, len(data)))
    out = spm.take(4 * n * m)
    gemm = enc.Gemm(fmt_a=0, fmt_b=0, m=m, n=n, k=k, panel=1, a_addr=addrs[0], a_scale_addr=addrs[1], b_addr=addrs[2], b_scale_addr=addrs[3],
                    out_addr=out, a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=4 * n, a_scale_pitch=a.blocks, b_scale_pitch=b.blocks)
    # The same work as one GEMM per tile, each to its own output block
    tile_out = spm.take(4 * n * m)
    tiles = []
    for row in range(0, m, env.rows):
        for col in range(0, n, env.cols):
            tiles.append(enc.Gemm(fmt_a=0, fmt_b=0, m=env.rows, n=env.cols, k=k, panel=1, a_addr=addrs[0] + row * a.pitch,
                                  a_scale_addr=addrs[1] + row * a.blocks, b_addr=addrs[2] + col * b.pitch, b_scale_addr=addrs[3] + col * b.blocks,
                                  out_addr=tile_out + len(tiles) * 32 * env.rows, a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=32,
                                  a_scale_pitch=a.blocks, b_scale_pitch=b.blocks))
    ring = enc.Ring(RING_BASE, 64)
    ring.add_job(1, loads, record_addr(1))
    ring.add_job(2, [gemm], record_addr(2))
    ring.add_job(3, tiles, record_addr(3))
    ring.add_job(4, [dma_store(out, DEST, 4 * n * m), dma_store(tile_out, DEST + 0x10000, 4 * n * m)], record_addr(4), irq=1)

    # Run one job at a time, so that the second job's cycle count is the GEMM alone
    model.load_ring(ring)
    ends = [ring.head + len(loads) + 2, ring.head + len(loads) + 5, ring.head + len(loads) + len(tiles) + 7, ring.tail]
    env.driver = await env.program_ring(ring)
    results = []
    for number, end in enumerate(ends):
        model.tail = end % ring.entries
        results += model.run()
        await env.driver.post(end)
        await env.wait_done(model.head, False, 400_000)
        if number == 0:
            await env.write("ARRAY_STEPS_LO", 0)
        if number == 1:
            cycles = await env.read64("JOB_CYCLES_LO")
            steps = await env.read64("ARRAY_STEPS_LO")
        if number == 2:
            tile_cycles = await env.read64("JOB_CYCLES_LO")
    await env.compare(model, results)
    expect(all(result.status == 0 for result in results), "a job of the rate test did not finish OK")
    failures, checked = check_bound(a, b, result_values(env.mem.read(DEST, 4 * n * m), m, n, 4 * n))
    expect(not failures, f"{len(failures)} outputs of the rate GEMM break the bound")
    macs = m * n * k
    peak = env.rows * env.cols * 4
    dut._log.info("MXINT8 GEMM M=%d N=%d K=%d: %d MACs in %d job cycles, %.1f MACs per cycle of a peak of %d (%.1f%%)",
                  m, n, k, macs, cycles, macs / cycles, peak, 100.0 * macs / cycles / peak)
    ideal = macs // peak

    # JOB_CYCLES ends at the record's B response and starts after the previous record's
    records = [cycle for cycle, burst in env.mem.responses if burst.ident == 32]
    expect(len(records) == 4, f"{len(records)} record writes on ID 32, expected 4")
    expect(ideal <= cycles <= records[1] - records[0], f"JOB_CYCLES {cycles} outside [{ideal}, {records[1] - records[0]}]")
    dut._log.info("the same work as %d one-tile GEMMs: %d job cycles, %d more than the single GEMM (%.1f per descriptor)",
                  len(tiles), tile_cycles, tile_cycles - cycles, (tile_cycles - cycles) / (len(tiles) - 1))

    # Tiles of back-to-back descriptors follow without a gap, so the split job
    # may cost only the one-off start of a job over the ideal count, as the single GEMM does
    expect(tile_cycles - ideal <= max(2 * (cycles - ideal), 64), f"{len(tiles)} one-tile GEMMs took {tile_cycles} cycles against {cycles} for one GEMM of the same work")
    tiles = -(-m // env.rows) * -(-n // env.cols)
    expected_steps = tiles * (k // 32) * 8
    expect(steps == expected_steps, f"ARRAY_STEPS {steps} after the GEMM, expected {expected_steps} ({tiles} tiles of {k // 32 * 8} K-steps)")
    dut._log.info("checked %d outputs within the bound; ARRAY_STEPS %d", checked, steps)


# Target 4

# First panel height in stripes, its growth steps ("A" adds one stripe, a
# number adds that many B tiles), the B tiles per load once the panel is
# complete, the A rows per load after it, loads placed ahead of the GEMM
# that waits for them, and the column pieces of the last stripe
PANEL_STRIPES = 8
PANEL_RAMP = ("A", 1, "A", 1, "A", 2, "A", 2, "A", 2, "A", 2, "A", 2, "A", 2)
B_GROUP_TILES = 4
LATER_A_ROWS = 32
LOAD_LEAD = 3
TAIL_PIECES = 4

# System memory offset of the index rows of a compressed B
SPARSE_INDEX_OFFSET = 0x400000


def compressed_b(rng, fmt, rows, k):
    """A random 2:4 B compressed by the model: (decompressed operand, compressed row bytes, index row bytes).

    The rows and index rows follow each other without gaps, as target4_job
    reads them.
    """
    dense, compressed = make_sparse_operand(rng, fmt, rows, k)
    decompressed = sparse.decompress(compressed.values, compressed.words)
    expect(np.array_equal(decompressed, dense.clean), "the decompressed B differs from the dense B it came from")
    rows_bytes = sparse.pack_rows(fmt, compressed.values, sparse.row_read_bytes(fmt, dense.blocks))
    index_bytes = sparse.pack_index_rows(compressed.words, sparse.index_row_bytes(dense.blocks))
    return dataclasses.replace(dense, codes=decompressed, clean=decompressed), rows_bytes, index_bytes


def target4_job(env, a, b, size, k, fmt, source, dest, sparse_b=False):
    """Body of the target-4 job, laid out as the array chapter advises.

    Rows 0 to 127 form the first panel, which grows as its operands
    arrive. Each load adds one A stripe or a group of B tiles, and one GEMM
    covers the tiles that the load makes computable, writing a C block of
    its own so that GEMMs never wait on each other's footprints. The later
    stripes run as full-width GEMMs into row-major C, and the last stripe is
    cut into column pieces so that the final store is short. Every load
    signals semaphore 1 and the array waits for a running count of loads,
    because loads complete in order. Every GEMM signals semaphore 3 for its
    store, and stores follow the last load in the DMA queue.

    With sparse_b, B is held compressed at source + 0x200000 and its index
    rows at source + SPARSE_INDEX_OFFSET, both row after row without gaps,
    and each B load brings the index rows of its tiles too.
    """
    stripe, tiles = env.rows, size // env.cols
    row, blocks = a.pitch, a.blocks
    b_row = sparse.row_read_bytes(fmt, blocks) if sparse_b else row
    idx_row = sparse.index_row_bytes(blocks)
    panel_rows = PANEL_STRIPES * stripe
    spm = Allocator(0, env.spm_bytes)
    a_addr, b_addr = spm.take(size * row), spm.take(size * b_row)
    a_scale, b_scale = spm.take(size * blocks), spm.take(size * blocks)
    idx_addr = spm.take(size * idx_row) if sparse_b else None
    c_rows = spm.take((size - panel_rows) * 4 * size, 1024)
    c_blocks = Allocator(spm.take(panel_rows * 4 * size, 1024), spm.next)
    c_tail = spm.take(stripe * 4 * size, 1024)
    mem = {"A": (source, a_addr, a_scale), "B": (source + 0x200000, b_addr, b_scale)}

    loads = []
    ready = {}
    gemms = []

    def add_load(operand, first, rows, unit):
        loads.append((operand, first, rows))
        for index in range(first // unit, (first + rows) // unit):
            ready[operand, index] = len(loads) - 1

    def add_gemm(first, rows, tile, count, out=None, pitch=None):
        if out is None:
            pitch = 4 * env.cols * count
            out = c_blocks.take(rows * pitch)
        need = max([ready["A", s] for s in range(first // stripe, (first + rows) // stripe)] +
                   [ready["B", t] for t in range(tile, tile + count)])
        gemms.append(dict(first=first, rows=rows, tile=tile, count=count, out=out, pitch=pitch, need=need))

    # Grow the first panel, then stream the rest of B through it
    stripes = cols = 0
    for step in PANEL_RAMP:
        if step == "A":
            add_load("A", stripes * stripe, stripe, stripe)
            if cols:
                add_gemm(stripes * stripe, stripe, 0, cols)
            stripes += 1
        else:
            add_load("B", cols * env.cols, step * env.cols, env.cols)
            add_gemm(0, stripes * stripe, cols, step)
            cols += step
    while cols < tiles:
        count = min(B_GROUP_TILES, tiles - cols)
        add_load("B", cols * env.cols, count * env.cols, env.cols)
        add_gemm(0, panel_rows, cols, count)
        cols += count

    # Later stripes across the whole width
    for first in range(panel_rows, size, LATER_A_ROWS):
        add_load("A", first, min(LATER_A_ROWS, size - first), stripe)
    for first in range(panel_rows, size, stripe):
        if first + stripe < size:
            add_gemm(first, stripe, 0, tiles, c_rows + (first - panel_rows) * 4 * size, 4 * size)
            continue
        width = tiles // TAIL_PIECES
        for piece in range(TAIL_PIECES):
            pitch = 4 * env.cols * width
            add_gemm(first, stripe, piece * width, width, c_tail + piece * stripe * pitch, pitch)

    def load(operand, first, rows):
        src, spm_rows, spm_scales = mem[operand]
        pitch = b_row if operand == "B" else row
        pieces = [dma_load(src + first * pitch, spm_rows + first * pitch, rows * pitch)]
        if sparse_b and operand == "B":
            pieces.append(dma_load(source + SPARSE_INDEX_OFFSET + first * idx_row, idx_addr + first * idx_row, rows * idx_row))
        pieces.append(dma_load(src + 0x100000 + first * blocks, spm_scales + first * blocks, rows * blocks, sem=1))
        return pieces

    def gemm(g):
        first_b = g["tile"] * env.cols
        index = dict(sparse=1, **enc.index_fields(idx_addr + first_b * idx_row, idx_row)) if sparse_b else {}
        return enc.Gemm(fmt_a=fmt, fmt_b=fmt, m=g["rows"], n=env.cols * g["count"], k=k, panel=g["rows"] // stripe,
                        a_addr=a_addr + g["first"] * row, a_scale_addr=a_scale + g["first"] * blocks,
                        b_addr=b_addr + first_b * b_row, b_scale_addr=b_scale + first_b * blocks,
                        out_addr=g["out"], a_pitch=row, b_pitch=b_row, out_pitch=g["pitch"],
                        a_scale_pitch=blocks, b_scale_pitch=blocks, **index, **enc.signal_fields(3))

    def store(g):
        return dma_store(g["out"], dest + g["first"] * 4 * size + 4 * env.cols * g["tile"], 4 * env.cols * g["count"],
                         rows=g["rows"], mem_row=4 * size, spm_row=g["pitch"])

    # Interleave the queues in ring order: loads a few ahead of the GEMMs
    # that wait for them, and stores trailing their GEMMs after the last load
    body = []
    emitted = dict(loads=0, stores=0, waited=0)

    def emit_loads(upto):
        while emitted["loads"] < len(loads) and emitted["loads"] <= upto:
            body.extend(load(*loads[emitted["loads"]]))
            emitted["loads"] += 1

    def emit_stores(upto, limit):
        while emitted["stores"] <= upto and limit:
            body.append(wait(enc.QUEUE_DMA, 3, 1))
            body.append(store(gemms[emitted["stores"]]))
            emitted["stores"] += 1
            limit -= 1

    for number, g in enumerate(gemms):
        emit_loads(g["need"] + LOAD_LEAD)
        if g["need"] >= emitted["waited"]:
            body.append(wait(enc.QUEUE_ARRAY, 1, g["need"] + 1 - emitted["waited"]))
            emitted["waited"] = g["need"] + 1
        body.append(gemm(g))
        if emitted["loads"] == len(loads):
            emit_stores(number - 1, 3)
    emit_stores(len(gemms) - 1, len(gemms))
    return body


@cocotb.test()
async def perf_mxfp8(dut):
    """MXFP8 GEMM M=N=256, K=1024 against 200-cycle reads with 10% R stalls.

    Utilization is the ideal 32,768 array cycles over the cycles from the
    first DMA read request to the B response of the last result store.
    """
    env = Env(dut, config=MemoryConfig(read_latency=200, r_stall=0.1, in_order=False))
    await env.start()
    nrng = np.random.default_rng(env.seed)
    model = env.new_model()
    size, k = 256, 1024
    fmt = 2
    a = make_operand(nrng, fmt, size, k)
    b = make_operand(nrng, fmt, size, k)
    env.load(model, SOURCE, a.element_bytes())
    env.load(model, SOURCE + 0x100000, a.scale_bytes())
    env.load(model, SOURCE + 0x200000, b.element_bytes())
    env.load(model, SOURCE + 0x300000, b.scale_bytes())
    body = target4_job(env, a, b, size, k, fmt, SOURCE, DEST)
    ring = enc.Ring(RING_BASE, 512)
    ring.add_job(1, body, record_addr(1), irq=1)
    dut._log.info("job of %d descriptors", len(body) + 2)
    started = time.monotonic()
    await env.run(ring, model, use_irq=True, max_cycles=400_000)

    # Measure from the first DMA read request to the last store's B response
    first_read = min(burst.accept for burst in env.mem.reads if burst.ident < 32)
    last_store = max(cycle for cycle, burst in env.mem.responses if burst.ident < 16)
    span = last_store - first_read
    ideal = size * size * k // (env.rows * env.cols * 16)
    utilization = ideal / span
    failures, checked = check_bound(a, b, result_values(env.mem.read(DEST, size * size * 4), size, size, 4 * size))
    expect(not failures, f"{len(failures)} outputs of the MXFP8 GEMM break the bound")
    dut._log.info("target 4: %d ideal cycles over %d measured cycles = %.1f%% (target 90%%), %d outputs within the bound, %.0f s",
                  ideal, span, 100 * utilization, checked, time.monotonic() - started)
    expect(utilization >= 0.90, f"MXFP8 utilization {100 * utilization:.1f}% is below the 90% of target 4")


@cocotb.test()
async def perf_sparse(dut):
    """The target-4 job with a 2:4 compressed E4M3 B, at most 19,275 cycles (the sparse ideal 16,384 over 0.85)."""
    env = Env(dut, config=MemoryConfig(read_latency=200, r_stall=0.1, in_order=False))
    await env.start()
    nrng = np.random.default_rng(env.seed)
    model = env.new_model()
    size, k = 256, 1024
    fmt = 2
    a = make_operand(nrng, fmt, size, k)
    b, b_bytes, index_bytes = compressed_b(nrng, fmt, size, k)
    env.load(model, SOURCE + SPARSE_INDEX_OFFSET, index_bytes)
    env.load(model, SOURCE, a.element_bytes())
    env.load(model, SOURCE + 0x100000, a.scale_bytes())
    env.load(model, SOURCE + 0x200000, b_bytes)
    env.load(model, SOURCE + 0x300000, b.scale_bytes())
    body = target4_job(env, a, b, size, k, fmt, SOURCE, DEST, sparse_b=True)
    ring = enc.Ring(RING_BASE, 512)
    ring.add_job(1, body, record_addr(1), irq=1)
    dut._log.info("job of %d descriptors", len(body) + 2)
    started = time.monotonic()
    await env.run(ring, model, use_irq=True, max_cycles=400_000)

    # Measure from the first DMA read request to the last store's B response
    first_read = min(burst.accept for burst in env.mem.reads if burst.ident < 32)
    last_store = max(cycle for cycle, burst in env.mem.responses if burst.ident < 16)
    span = last_store - first_read
    ideal = size * size * k // (env.rows * env.cols * 32)
    limit = 19_275
    failures, checked = check_bound(a, b, result_values(env.mem.read(DEST, size * size * 4), size, size, 4 * size), sparse=True)
    expect(not failures, f"{len(failures)} outputs of the sparse MXFP8 GEMM break the bound")
    dut._log.info("target 4 with 2:4 B: %d measured cycles for a sparse ideal of %d (limit %d), %d outputs within the bound, %.0f s",
                  span, ideal, limit, checked, time.monotonic() - started)
    expect(span <= limit, f"the sparse job took {span} cycles, {span - limit} over its limit of {limit}")


# Training build: results stored to system memory


@cocotb.test()
async def gemm_out_mem(dut):
    """GEMM with out=mem, then one whose result writes meet DECERR, then a clean one."""
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=80, write_latency=60, in_order=False))
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    build = await env.read("BUILD")
    expect(build == 1 | BUILD_SOFTMAX | BUILD_SPARSE | env.rows << 8 | env.cols << 16 | env.banks << 24, f"BUILD 0x{build:08x} in the training build")
    nrng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    m, n, k = 9, 11, 100
    jobs = []
    for number in range(3):
        fmt_a, fmt_b = ((2, 2), (1, 5), (0, 0))[number]
        a = make_operand(nrng, fmt_a, m, k)
        b = make_operand(nrng, fmt_b, n, k)
        spm = Allocator(0x2000 * number, 0x2000 * (number + 1))
        loads, addrs = [], []
        for piece, data in enumerate((a.element_bytes(), a.scale_bytes(), b.element_bytes(), b.scale_bytes())):
            src = SOURCE + number * 0x10000 + piece * 0x1000 + 3
            env.load(model, src, data)
            addrs.append(spm.take(len(data)))
            loads.append(dma_load(src, addrs[-1], len(data), sem=1))
        out_pitch = 64
        out_mem = DEST + number * 0x10000 + 0x40
        gemm = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, out_kind=enc.OUT_MEM, m=m, n=n, k=k, a_addr=addrs[0], a_scale_addr=addrs[1],
                        b_addr=addrs[2], b_scale_addr=addrs[3], out_addr=spm.take(out_pitch * m), out_mem_addr=out_mem,
                        a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=out_pitch, a_scale_pitch=a.blocks, b_scale_pitch=b.blocks,
                        **enc.signal_fields(2))
        body = loads + [wait(enc.QUEUE_ARRAY, 1, 4), gemm, wait(enc.QUEUE_DMA, 2, 1), dma_store(addrs[0], DEST + 0x8000 + number * 0x10000, 64)]
        ring.add_job(20 + number, body, record_addr(20 + number), irq=1)
        jobs.append((a, b, out_mem, out_pitch))
    env.add_error(model, DEST + 0x10000 + 0x40 + 4 * 64, DEST + 0x10000 + 0x40 + 5 * 64, RESP_DECERR, on_read=False)
    results = await env.run(ring, model, use_irq=True, max_cycles=300_000)
    expect([r.status for r in results] == [0, 1, 0], f"model statuses {[r.status for r in results]}, expected OK, aborted, OK")
    for number in (0, 2):
        a, b, out_mem, out_pitch = jobs[number]
        failures, checked = check_bound(a, b, result_values(env.mem.read(out_mem, out_pitch * m), m, n, out_pitch))
        expect(not failures, f"{len(failures)} out=mem outputs of job {20 + number} break the bound")
        env.log.info("job %d: %d out=mem outputs within the bound", 20 + number, checked)
    await check_abort_reported(env, model, ERR_OUT_WR_DECERR)

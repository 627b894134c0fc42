"""Top-level cover-point tests of dv_npu_top"""

import itertools

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from model import encode as enc
from model.errors import ERR_DMA_RD_SLVERR, ERR_FETCH_DECERR, ERR_OPCODE, STATUS_OK
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MemoryConfig
from tb.clocking import idle, next_active
from tb.env import STATUS_HALTED, Env, TestFailure, dma_load, dma_store, wait
from tb.spm_ports import PORTS
from test_top import check_abort_reported, record_addr, restart, unmapped_offsets
from test_top_ext import garbage, legal_gemm

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000

# WAITs that meet: all three queues twice, then DMA and array, DMA and VQ, array and VQ
QUEUE_SETS = (
    (enc.QUEUE_DMA, enc.QUEUE_ARRAY, enc.QUEUE_VQ),
    (enc.QUEUE_DMA, enc.QUEUE_ARRAY, enc.QUEUE_VQ),
    (enc.QUEUE_DMA, enc.QUEUE_ARRAY),
    (enc.QUEUE_DMA, enc.QUEUE_VQ),
    (enc.QUEUE_ARRAY, enc.QUEUE_VQ),
)


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def operand_loads(env, model, rng, source, spm, k, rows, sem):
    """MXINT8 rows of K elements with scales near 1, loaded to spm; returns (loads, scale address)."""
    codes = garbage(rng, rows * k)
    scales = bytes(int(value) for value in rng.integers(124, 131, rows * k // 32))
    env.load(model, source, codes)
    env.load(model, source + 0x10000, scales)
    scale_addr = spm + rows * k
    loads = [dma_load(source, spm, rows * k, sem=sem), dma_load(source + 0x10000, scale_addr, len(scales), sem=sem)]
    return loads, scale_addr


# Semaphore priority


class ContentionMonitor:
    """Counts cycles in which satisfied WAITs of several queues name one semaphore, by the set of queues."""

    def __init__(self, dut):
        self.sem = dut.u_cmd.u_sem
        self.cases = {}
        self.task = cocotb.start_soon(self.watch(dut.clk))

    async def watch(self, clock):
        reset, waiting = self.sem.rst_n, self.sem.queue_sem_wait_valid
        await FallingEdge(clock)
        while True:
            valid = waiting.value
            if not reset.value.is_resolvable or not int(reset.value) or not valid.is_resolvable or int(valid) == 0:
                await next_active(clock, (reset, waiting))
                continue
            ids = int(self.sem.queue_sem_wait_id.value)
            counts = int(self.sem.queue_sem_wait_count.value)
            values = int(self.sem.sem_count.value)
            met = {}
            for queue in range(3):
                if not (int(valid) >> queue) & 1:
                    continue
                sem = ids >> (3 * queue) & 0x7
                if (values >> (8 * sem) & 0xFF) >= (counts >> (8 * queue) & 0xFF):
                    met.setdefault(sem, []).append(queue)
            for queues in met.values():
                if len(queues) > 1:
                    self.cases[tuple(queues)] = self.cases.get(tuple(queues), 0) + 1
            await FallingEdge(clock)


def contention_job(env, model, rng, number, sem, queues, source, dest):
    """Loads signal sem, and a WAIT of count 1 in each of the given queues takes one increment.

    The WAITs reach the heads of their queues long before the first load
    retires, so its increment meets all of them, and each later one meets
    those still waiting. The GEMM and the VEC read only bytes of the first
    load, which has retired whichever increment their WAIT takes.
    """
    spm = 0x800 * (number % 8)
    env.load(model, source, garbage(rng, 0x100 * len(queues)))
    body = [dma_load(source + 0x100 * n, spm + 0x100 * n, 0x100, sem=sem) for n in range(len(queues))]
    body += [wait(queue, sem, 1) for queue in queues]
    tail = []
    if enc.QUEUE_DMA in queues:
        body.append(dma_store(spm, dest, 0x100 * len(queues)))
    if enc.QUEUE_ARRAY in queues:
        body.append(legal_gemm(fmt_a=0, fmt_b=0, m=4, n=2, a_addr=spm, a_scale_addr=spm + 0x80, b_addr=spm + 0xA0,
                               b_scale_addr=spm + 0xE0, out_addr=spm + 0x400, **enc.signal_fields(sem ^ 1)))
        tail += [wait(enc.QUEUE_DMA, sem ^ 1, 1), dma_store(spm + 0x400, dest + 0x300, 4 * 32)]
    if enc.QUEUE_VQ in queues:
        body.append(enc.Vec(ops=enc.VEC_RELU, rows=2, cols=16, src_addr=spm, dst_addr=spm + 0x600, src_pitch=64, dst_pitch=64,
                            **enc.signal_fields(sem ^ 2)))
        tail += [wait(enc.QUEUE_DMA, sem ^ 2, 1), dma_store(spm + 0x600, dest + 0x400, 2 * 64)]
    return body + tail


@cocotb.test()
async def sem_priority(dut):
    """WAITs of two and three queues met by one increment, under several memory timings."""
    settings = (
        MemoryConfig.stalls(0.0, read_latency=200, write_latency=20),
        MemoryConfig.stalls(0.2, read_latency=120, read_jitter=40, write_latency=30, in_order=False),
        MemoryConfig.stalls(0.1, read_latency=400, write_latency=100),
    )
    env = Env(dut, config=settings[0])
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    monitor = ContentionMonitor(dut)
    job = 1
    for number, config in enumerate(settings):
        env.configure(config)
        for sem, queues in zip((0, 4, 7, 2, 5), QUEUE_SETS):
            body = contention_job(env, model, rng, job, sem, queues, SOURCE + 0x1000 * job, DEST + 0x1000 * job)
            ring.add_job(job, body, record_addr(job), irq=int(queues == QUEUE_SETS[-1]))
            job += 1
        dut._log.info("memory setting %d: jobs whose WAITs of several queues meet on one semaphore", number)
        run = env.run if number == 0 else env.run_more
        results = await run(ring, model, use_irq=True, max_cycles=200_000)
        expect(all(result.status == STATUS_OK for result in results), "a three-queue WAIT job does not finish OK in the model")
    monitor.task.cancel()
    dut._log.info("cycles with met WAITs of several queues on one semaphore: %s", monitor.cases)
    for queues in ((0, 1, 2), (0, 1), (0, 2), (1, 2)):
        expect(monitor.cases.get(queues, 0) > 0, f"no cycle had only the WAITs of queues {queues} met on one semaphore")


# DMA requests in flight


class OutstandingMonitor:
    """Largest count of DMA read and write bursts in flight at the AXI port, by their IDs."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = 0
        self.writes = 0
        self.max_reads = 0
        self.max_writes = 0
        self.task = cocotb.start_soon(self.watch())

    def fired(self, channel):
        valid = getattr(self.dut, f"m_axi_{channel}valid").value
        ready = getattr(self.dut, f"m_axi_{channel}ready").value
        return valid.is_resolvable and ready.is_resolvable and int(valid) and int(ready)

    async def watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            if not dut.rst_n.value.is_resolvable or not int(dut.rst_n.value):
                self.reads = self.writes = 0
                continue
            if self.fired("ar") and int(dut.m_axi_arid.value) < 32:
                self.reads += 1
            if self.fired("r") and int(dut.m_axi_rlast.value) and int(dut.m_axi_rid.value) < 32:
                self.reads -= 1
            if self.fired("aw") and int(dut.m_axi_awid.value) < 16:
                self.writes += 1
            if self.fired("b") and int(dut.m_axi_bid.value) < 16:
                self.writes -= 1
            self.max_reads = max(self.max_reads, self.reads)
            self.max_writes = max(self.max_writes, self.writes)


@cocotb.test()
async def dma_outstanding(dut):
    """Loads and stores of one-burst rows against 400-cycle memory, which fill every read and write ID."""
    env = Env(dut, config=MemoryConfig.stalls(0.0, read_latency=400, write_latency=400))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    monitor = OutstandingMonitor(dut)
    rows = 64
    stride = 0x1000

    # Place each row in its own 4 KiB page, so that every row is a burst of its own
    for number, offset in enumerate((0x0, 0x10, 0x2C)):
        source = SOURCE + 0x100000 * number + offset
        dest = DEST + 0x100000 * number + (offset ^ 0x3C)
        for row in range(rows):
            env.load(model, source + row * stride, garbage(rng, 64))
        spm = 0x1000 * number
        body = [
            dma_load(source, spm, 64, rows=rows, mem_row=stride, spm_row=64, sem=1),
            wait(enc.QUEUE_DMA, 1, 1),
            dma_store(spm, dest, 64, rows=rows, mem_row=stride, spm_row=64),
        ]
        ring.add_job(number + 1, body, record_addr(number + 1), irq=int(number == 2))
        dut._log.info("job %d: %d rows of 64 bytes at source offset 0x%x, loaded and stored a page apart", number + 1, rows, offset)
    results = await env.run(ring, model, use_irq=True, max_cycles=200_000)
    expect(all(result.status == STATUS_OK for result in results), "a load and store job does not finish OK in the model")
    monitor.task.cancel()
    dut._log.info("most DMA bursts in flight: %d reads, %d writes", monitor.max_reads, monitor.max_writes)
    expect(monitor.max_reads == 32, f"at most {monitor.max_reads} DMA reads were in flight, not 32")
    expect(monitor.max_writes == 16, f"at most {monitor.max_writes} DMA writes were in flight, not 16")


# Abort with engines busy


class AbortMonitor:
    """Notes whether an abort reached the DMA with reads in flight and the VQ while it was busy."""

    def __init__(self, dut, outstanding):
        self.dut = dut
        self.outstanding = outstanding
        self.dma_busy = False
        self.vq_busy = False
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        dut = self.dut
        aborts = (dut.cmd_dma_abort, dut.cmd_vq_abort)
        await FallingEdge(dut.clk)
        while True:
            if dut.cmd_dma_abort.value.is_resolvable and int(dut.cmd_dma_abort.value) and self.outstanding.reads > 0:
                self.dma_busy = True
            if dut.cmd_vq_abort.value.is_resolvable and int(dut.cmd_vq_abort.value) and not int(dut.vq_cmd_idle.value):
                self.vq_busy = True
            if idle(aborts):
                await next_active(dut.clk, aborts)
            else:
                await FallingEdge(dut.clk)


@cocotb.test()
async def abort_in_flight(dut):
    """An illegal descriptor decoded while a load has reads in flight and a VEC and a QUANT run, then a clean job."""
    env = Env(dut, config=MemoryConfig.stalls(0.1, read_latency=400, write_latency=100))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    aborts = AbortMonitor(dut, OutstandingMonitor(dut))

    # Stage FP32 rows for the VQ in a first job
    values = rng.standard_normal(32 * 64).astype(np.float32).tobytes()
    env.load(model, SOURCE, values)
    ring.add_job(1, [dma_load(SOURCE, 0x0, len(values))], record_addr(1))

    # Start a long load and VECs that write one place, then abort on an unknown opcode. The
    # VECs run one after the other and fill the VQ queue, so dispatch reaches the bad
    # descriptor only once the first VEC retires, while the load still waits for its data.
    for row in range(64):
        env.load(model, SOURCE + 0x100000 + row * 0x1000, garbage(rng, 64))
    vec = enc.Vec(ops=enc.VEC_GELU, rows=32, cols=64, src_addr=0x0, dst_addr=0x2000, src_pitch=256, dst_pitch=256)
    quant = enc.Quant(fmt=2, rows=32, cols=64, src_addr=0x0, dst_addr=0x5000, scale_addr=0x5800, src_pitch=256, dst_pitch=64,
                      scale_pitch=2)
    body = [dma_load(SOURCE + 0x100000, 0x4000, 64, rows=64, mem_row=0x1000, spm_row=64)] + [vec] * 9 + [quant, enc.raw(0x7F)]
    ring.add_job(2, body, record_addr(2))
    dut._log.info("job 2: a 64-burst load, nine VECs and a QUANT of 32 rows, then opcode 0x7F")

    # Check the next job runs clean
    env.load(model, SOURCE + 0x200000, garbage(rng, 0x180))
    ring.add_job(3, [dma_load(SOURCE + 0x200000, 0x6000, 0x180, sem=1), wait(enc.QUEUE_DMA, 1, 1), dma_store(0x6000, DEST, 0x180)],
                 record_addr(3), irq=1)
    results = await env.run(ring, model, use_irq=True, max_cycles=200_000)
    expect(results[1].error == ERR_OPCODE and results[2].status == STATUS_OK, "model outcome is not ERR_OPCODE then OK")
    await check_abort_reported(env, model, ERR_OPCODE)
    aborts.task.cancel()
    aborts.outstanding.task.cancel()
    expect(aborts.dma_busy, "the abort did not reach the DMA while its reads were in flight")
    expect(aborts.vq_busy, "the abort did not reach the VQ while it was busy")


class FlushMonitor:
    """Counts aborts of the array that find result rows waiting in its writer."""

    def __init__(self, dut):
        self.dut = dut
        self.rows = dut.u_array.u_writer.writer_drain_row_count
        self.hits = 0
        self.task = cocotb.start_soon(self.watch())

    async def watch(self):
        clock, abort_signal = self.dut.clk, self.dut.cmd_array_abort
        await FallingEdge(clock)
        while True:
            abort = abort_signal.value
            if abort.is_resolvable and int(abort) and self.rows.value.is_resolvable and int(self.rows.value):
                self.hits += 1
            if idle((abort_signal,)):
                await next_active(clock, (abort_signal,))
            else:
                await FallingEdge(clock)


@cocotb.test()
async def abort_result_rows(dut):
    """DMA read errors abort GEMMs whose out=mem result rows wait behind 16 slow writes, each followed by a clean job."""
    env = Env(dut, config=MemoryConfig.stalls(0.0, read_latency=100, write_latency=400))
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    m, n, k = 32, 8, 32
    flush = FlushMonitor(dut)

    # Sweep the failing load's latency over a row period of the writer, so
    # that some abort meets rows waiting however the pipeline's timing moves
    hits = []
    for round_index, bad_latency in enumerate(range(40, 85, 5)):
        job = 2 * round_index + 1
        base = SOURCE + 0x100000 * round_index

        # Load the operands and the VEC rows, whose VEC releases the failing load once the GEMM runs
        loads_a, scales_a = operand_loads(env, model, rng, base, 0x0, k, m, sem=1)
        loads_b, scales_b = operand_loads(env, model, rng, base + 0x20000, 0x800, k, n, sem=1)
        values = rng.standard_normal(32 * 64).astype(np.float32).tobytes()
        env.load(model, base + 0x40000, values)
        bad = base + 0x60000
        env.load(model, bad, garbage(rng, 0x100))
        env.add_error(model, bad + 0x40, bad + 0x80, RESP_SLVERR, on_write=False)
        env.mem.add_latency(bad, bad + 0x100, read=bad_latency)
        gemm = enc.Gemm(fmt_a=0, fmt_b=0, out_kind=enc.OUT_MEM, m=m, n=n, k=k, a_addr=0x0, a_pitch=k, a_scale_addr=scales_a,
                        a_scale_pitch=1, b_addr=0x800, b_pitch=k, b_scale_addr=scales_b, b_scale_pitch=1, out_addr=0x1000,
                        out_mem_addr=DEST + 0x100000 * round_index, out_pitch=64, panel=1)
        vec = enc.Vec(ops=enc.VEC_GELU, rows=32, cols=64, src_addr=0x2000, dst_addr=0x4000, src_pitch=256, dst_pitch=256,
                      **enc.signal_fields(3))
        body = loads_a + loads_b + [
            dma_load(base + 0x40000, 0x2000, len(values), sem=2),
            wait(enc.QUEUE_ARRAY, 1, 4),
            gemm,
            wait(enc.QUEUE_VQ, 2, 1),
            vec,
            wait(enc.QUEUE_DMA, 3, 1),
            dma_load(bad, 0x6000, 0x100),
        ]
        ring.add_job(job, body, record_addr(job))
        env.load(model, base + 0x80000, garbage(rng, 0x200))
        ring.add_job(job + 1, [dma_load(base + 0x80000, 0x6000, 0x200, sem=1), wait(enc.QUEUE_DMA, 1, 1),
                               dma_store(0x6000, DEST + 0x100000 * round_index + 0x10000, 0x200)], record_addr(job + 1), irq=1)
        dut._log.info("job %d: GEMM %dx%d to memory with 400-cycle writes, aborted by SLVERR on a load of %d cycles; job %d clean",
                      job, m, n, bad_latency, job + 1)
        before = flush.hits
        if round_index == 0:
            results = await env.run(ring, model, use_irq=True, max_cycles=300_000)
        else:
            results = await env.run_more(ring, model, use_irq=True, max_cycles=300_000)
        expect(results[0].error == ERR_DMA_RD_SLVERR and results[1].status == STATUS_OK, "model outcome is not SLVERR then OK")
        await check_abort_reported(env, model, ERR_DMA_RD_SLVERR)
        hits.append(flush.hits - before)
        dut._log.info("failing load of %d cycles: %d abort cycles with result rows waiting in the array writer",
                      bad_latency, hits[-1])
    flush.task.cancel()
    dut._log.info("abort cycles with result rows waiting in the array writer, by round: %s", hits)
    expect(sum(hits) > 0, "no abort found a result row waiting in the array writer")


# DMA writes behind operand reads


class WindowMonitor:
    """Most entries held at once in each DMA write window of the scratchpad."""

    def __init__(self, dut, ports=(PORTS["SPM_PORT_DMA_WR0"], PORTS["SPM_PORT_DMA_WR0"] + 1)):
        self.windows = {port: dut.u_spm.g_port[port].g_window.u_window for port in ports}
        self.most = {port: 0 for port in ports}
        self.task = cocotb.start_soon(self.watch(dut.clk))

    async def watch(self, clock):
        slots = tuple(window.slot_valid_q for window in self.windows.values())
        last = None
        await FallingEdge(clock)
        while True:
            values = tuple(str(signal.value) for signal in slots)
            for port, window in self.windows.items():
                valid = window.slot_valid_q.value
                if valid.is_resolvable:
                    self.most[port] = max(self.most[port], bin(int(valid)).count("1"))

            # Sleep once the slots hold still, since the most only moves when they change
            if values == last:
                await next_active(clock, slots)
            else:
                await FallingEdge(clock)
            last = values


@cocotb.test()
async def dma_window_contention(dut):
    """Loads into the banks that a long GEMM streams its operands from, so that DMA writes wait in their windows."""
    env = Env(dut, config=MemoryConfig.stalls(0.0, read_latency=20, write_latency=20, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    windows = WindowMonitor(dut)
    k = 1024
    for job in range(1, 4):
        base = SOURCE + 0x100000 * job
        loads_a, scales_a = operand_loads(env, model, rng, base, 0x0, k, 4, sem=1)
        loads_b, scales_b = operand_loads(env, model, rng, base + 0x20000, 0x1400, k, 2, sem=1)
        gemm = enc.Gemm(fmt_a=0, fmt_b=0, m=4, n=2, k=k, a_addr=0x0, a_pitch=k, a_scale_addr=scales_a, a_scale_pitch=k // 32,
                        b_addr=0x1400, b_pitch=k, b_scale_addr=scales_b, b_scale_pitch=k // 32, out_addr=0x2000, out_pitch=32,
                        panel=1, **enc.signal_fields(2))
        bulk = garbage(rng, 0x2000)
        env.load(model, base + 0x40000, bulk)
        body = loads_a + loads_b + [
            wait(enc.QUEUE_ARRAY, 1, 4),
            gemm,
            dma_load(base + 0x40000, 0x3000, len(bulk), sem=3),
            dma_load(base + 0x40000, 0x3000 + len(bulk), len(bulk), sem=3),
            wait(enc.QUEUE_DMA, 2, 1),
            dma_store(0x2000, DEST + 0x1000 * job, 4 * 32),
            wait(enc.QUEUE_DMA, 3, 2),
            dma_store(0x3000, DEST + 0x100000 * job, 2 * len(bulk)),
        ]
        ring.add_job(job, body, record_addr(job), irq=int(job == 3))
    dut._log.info("three jobs: a GEMM with K of %d beside 16 KiB of loads into the same banks", k)
    results = await env.run(ring, model, use_irq=True, max_cycles=300_000)
    expect(all(result.status == STATUS_OK for result in results), "a GEMM and load job does not finish OK in the model")
    windows.task.cancel()
    dut._log.info("most entries waiting in the DMA write windows: %s", windows.most)
    expect(max(windows.most.values()) == 8, f"no DMA write window held all eight entries: {windows.most}")


# Quantizer row tails and stochastic-rounding seeds


def lane_key(lane):
    return (lane + 1) * 0x9E3779B9 & 0xFFFFFFFF


@cocotb.test()
async def quant_tails(dut):
    """FP6 rows of 3 and 7 blocks, whose last word is written after the word before it, and a lane seed of 0."""
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=60, read_jitter=20, write_latency=30, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    cols = 224
    pitch = 4 * cols
    values = (rng.standard_normal((4, cols)) * 3.0).astype(np.float32).tobytes()
    env.load(model, SOURCE, values)

    # Quantize to E3M2 and E2M3 by rows of 96 and 224 elements, then with stochastic rounding
    quants = [
        enc.Quant(fmt=3, rows=4, cols=96, src_addr=0x0, dst_addr=0x1000, scale_addr=0x1400, src_pitch=pitch, dst_pitch=96,
                  scale_pitch=4, **enc.signal_fields(2)),
        enc.Quant(fmt=4, rows=4, cols=cols, src_addr=0x0, dst_addr=0x1800, scale_addr=0x1C00, src_pitch=pitch, dst_pitch=192,
                  scale_pitch=8, **enc.signal_fields(2)),
        enc.Quant(fmt=4, rows=4, cols=cols, src_addr=0x0, dst_addr=0x2000, scale_addr=0x2400, src_pitch=pitch, dst_pitch=192,
                  scale_pitch=8, round=enc.ROUND_SR, **enc.signal_fields(2)),
    ]
    body = [dma_load(SOURCE, 0x0, len(values), sem=1), wait(enc.QUEUE_VQ, 1, 1)] + quants
    body += [wait(enc.QUEUE_DMA, 2, 3), dma_store(0x1000, DEST, 0x1800)]

    # Choose the seed so that lane 5 of the stochastic QUANT starts from 0
    index = 1 + body.index(quants[2])
    seed = lane_key(5) ^ (index * 0x00010001)
    ring.add_job(1, body, record_addr(1), seed=seed, irq=1)
    dut._log.info("QUANT to E3M2 with 3 blocks a row, to E2M3 with 7, and with stochastic rounding from seed 0x%08x", seed)
    results = await env.run(ring, model, use_irq=True)
    expect(results[0].status == STATUS_OK, "the QUANT job does not finish OK in the model")


# Ring fetch errors


@cocotb.test()
async def fetch_errors(dut):
    """DECERR on a descriptor inside a job, then DECERR and SLVERR on a JOB itself, each followed by a restart."""
    env = Env(dut, config=MemoryConfig.stalls(0.1, read_latency=40, write_latency=10))
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 32)
    env.load(model, SOURCE, garbage(rng, 0x1000))

    # Fail the fetch of the fourth descriptor of a job
    body = [dma_load(SOURCE, 0x0, 0x400, sem=1), wait(enc.QUEUE_DMA, 1, 1)] + [dma_store(0x40 * n, DEST + 0x100 * n, 0x40) for n in range(4)]
    first = ring.add_job(1, body, record_addr(1))
    lo = RING_BASE + 64 * ((first + 3) % ring.entries)
    env.add_error(model, lo, lo + 64, RESP_DECERR, on_write=False)
    results = await env.run(ring, model)
    expect(results[0].error == ERR_FETCH_DECERR and model.halted, "model outcome is not a fetch DECERR and a halt")
    dut._log.info("DECERR inside job 1: aborted and halted")
    env.mem.errors.clear()
    model.mem.errors.clear()
    await restart(env, model, ring, first)
    await env.run_more(ring, model)

    # Fail the fetch of a JOB, which halts the ring without a record, with each response
    for number, resp in ((2, RESP_DECERR), (3, RESP_SLVERR)):
        bad = ring.add_job(number, [dma_load(SOURCE + 0x400 * number, 0x400, 0x40), dma_store(0x400, DEST + 0x1000 * number, 0x40)],
                           record_addr(number))
        lo = RING_BASE + 64 * (bad % ring.entries)
        env.add_error(model, lo, lo + 64, resp, on_write=False)
        await env.run_more(ring, model)
        expect(model.halted, "the model did not halt on a JOB it could not read")
        status = await env.read("STATUS")
        expect(status & STATUS_HALTED, f"STATUS 0x{status:x} after a JOB fetch error {resp}")
        dut._log.info("response %d on the JOB of job %d: halted without a record", resp, number)
        env.mem.errors.clear()
        model.mem.errors.clear()
        await restart(env, model, ring, bad)
    ring.add_job(4, [dma_load(SOURCE + 0x1000, 0x800, 0x40), dma_store(0x800, DEST + 0x4000, 0x40)], record_addr(4), irq=1)
    await env.run_more(ring, model, use_irq=True)


# Register port backpressure


@cocotb.test()
async def register_backpressure(dut):
    """Register writes and reads with B and R held back at random, checked against what was written."""
    env = Env(dut)
    await env.start()
    rng = np.random.default_rng(env.seed)
    env.axil.write_if.b_channel.set_pause_generator(itertools.cycle([1, 1, 0, 1, 0, 0, 1]))
    env.axil.read_if.r_channel.set_pause_generator(itertools.cycle([1, 0, 1, 1, 0]))
    for round_number in range(8):
        watchdog = int(rng.integers(0, 1 << 32))
        base_lo = int(rng.integers(0, 1 << 32))
        base_hi = int(rng.integers(0, 1 << 32))
        enable = int(rng.integers(0, 16))
        await env.write("WATCHDOG", watchdog)
        await env.write("RING_BASE_LO", base_lo)
        await env.write("RING_BASE_HI", base_hi)
        await env.write("IRQ_ENABLE", enable)
        seen = [await env.read(name) for name in ("WATCHDOG", "RING_BASE_LO", "RING_BASE_HI", "IRQ_ENABLE")]
        expected = [watchdog, base_lo & ~0x3F, base_hi, enable]
        expect(seen == expected, f"round {round_number}: read {[hex(v) for v in seen]}, expected {[hex(v) for v in expected]}")
        for offset in unmapped_offsets()[:2]:
            _, resp = await env.read_resp(offset)
            expect(int(resp) == 2, f"read of unmapped offset 0x{offset:x} answered {resp!r}, not SLVERR")
    dut._log.info("8 rounds of register writes and reads under B and R backpressure match")

"""Top-level rate tests: DMA against a streaming GEMM, DMA descriptor streams, tiled target 4"""

import time

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.operands import check_bound, make_operand, result_values
from tb.env import Env, TestFailure, dma_load, dma_store, random_bytes, wait
from tb.spm_ports import PORTS
from test_top import RING_BASE, SOURCE, DEST, Allocator, record_addr

DMA_READ_IDS = 32
SPM_PORT_DMA_WR0 = PORTS["SPM_PORT_DMA_WR0"]
FMT_E4M3 = 2


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


class Activity:
    """Cycles of DMA R beats and of array K-step issue, sampled every clock.

    It also counts the cycles in which R data waits on the block and in
    which a DMA scratchpad write waits on its port.
    """

    def __init__(self, env):
        self.env = env
        self.beats = []
        self.steps = []
        self.r_waits = 0
        self.port_waits = 0
        self._task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        step = dut.u_array.array_regs_step
        spm_valid = dut.u_spm.port_spm_valid
        spm_ready = dut.u_spm.spm_port_ready
        while True:
            await RisingEdge(self.env.clock)
            now = self.env.cycle()
            if dut.m_axi_rvalid.value == 1:
                if dut.m_axi_rready.value == 0:
                    self.r_waits += 1
                elif int(dut.m_axi_rid.value) < DMA_READ_IDS:
                    self.beats.append(now)
            if step.value == 1:
                self.steps.append(now)
            waiting = int(spm_valid.value) & ~int(spm_ready.value)
            self.port_waits += (waiting >> SPM_PORT_DMA_WR0) & 3 != 0

    def stop(self):
        self._task.cancel()

    def mark(self):
        return len(self.beats), len(self.steps), self.r_waits, self.port_waits


def stream_rate(cycles):
    """Beats per cycle from the first to the last beat."""
    return len(cycles) / (cycles[-1] - cycles[0] + 1)


async def run_jobs(env, model, ring, ends, after_job):
    """Post a ring job by job, waiting for each; after_job(number) runs after each."""
    model.load_ring(ring)
    env.driver = await env.program_ring(ring)
    results = []
    for number, end in enumerate(ends):
        model.tail = end % ring.entries
        results += model.run()
        await env.driver.post(end)
        await env.wait_done(model.head, False, 400_000)
        await after_job(number)
    await env.compare(model, results)
    expect(all(result.status == 0 for result in results), "a job did not finish OK")
    return results


# DMA loads into a scratchpad that an MXFP8 GEMM streams from


UNDER_GEMM_PIECES = 16
UNDER_GEMM_PIECE_BYTES = 16 * 1024


def under_gemm_job(env, nrng, load):
    """Ring of four jobs: operand loads, the GEMM alone, the GEMM beside 256 KiB of loads, stores.

    load(addr, data) puts data into system memory. Returns the ring, the
    ring index at the end of each job, the operands and the GEMM size.
    """
    size, k = 8 * env.rows, 1024
    a = make_operand(nrng, FMT_E4M3, size, k)
    b = make_operand(nrng, FMT_E4M3, size, k)
    spm = Allocator(0, env.spm_bytes)
    operand_loads = []
    addrs = []
    for number, data in enumerate((a.element_bytes(), a.scale_bytes(), b.element_bytes(), b.scale_bytes())):
        src = SOURCE + number * 0x100000
        load(src, data)
        dst = spm.take(len(data), 1024)
        addrs.append(dst)
        operand_loads.append(dma_load(src, dst, len(data)))
    out = spm.take(4 * size * size, 1024)
    pieces, piece_bytes = UNDER_GEMM_PIECES, UNDER_GEMM_PIECE_BYTES
    fill = spm.take(pieces * piece_bytes, 1024)
    fill_source = SOURCE + 0x400000
    load(fill_source, random_bytes(env.rng, pieces * piece_bytes))

    def gemm(out):
        return enc.Gemm(fmt_a=FMT_E4M3, fmt_b=FMT_E4M3, m=size, n=size, k=k, panel=size // env.rows, a_addr=addrs[0], a_scale_addr=addrs[1],
                        b_addr=addrs[2], b_scale_addr=addrs[3], out_addr=out, a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=4 * size,
                        a_scale_pitch=a.blocks, b_scale_pitch=b.blocks)

    fills = [dma_load(fill_source + i * piece_bytes, fill + i * piece_bytes, piece_bytes) for i in range(pieces)]
    ring = enc.Ring(RING_BASE, 64)
    ring.add_job(1, operand_loads, record_addr(1))
    ring.add_job(2, [gemm(out)], record_addr(2))
    ring.add_job(3, [gemm(out)] + fills, record_addr(3))
    ring.add_job(4, [dma_store(out, DEST, 4 * size * size), dma_store(fill, DEST + 0x200000, piece_bytes),
                     dma_store(fill + (pieces - 1) * piece_bytes, DEST + 0x300000, piece_bytes)], record_addr(4), irq=1)
    ends = []
    count = ring.head
    for descriptors in (len(operand_loads), 1, 1 + pieces, 3):
        count += descriptors + 2
        ends.append(count)
    return ring, ends, a, b, size


@cocotb.test()
async def dma_under_gemm(dut):
    """DMA loads at 400-cycle latency while an MXFP8 GEMM streams its operands.

    The same GEMM, to the same output, runs once alone and once with 256 KiB
    of loads beside it. The
    load rate is R beats per cycle from the first to the last beat, which
    the DMA takes only as fast as the scratchpad takes its writes. The array
    figure is K-steps per cycle from the GEMM's first to its last K-step,
    and also within the span of the load beats.
    """
    env = Env(dut, config=MemoryConfig(read_latency=400))
    await env.start()
    nrng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring, ends, a, b, size = under_gemm_job(env, nrng, lambda addr, data: env.load(model, addr, data))
    pieces, piece_bytes = UNDER_GEMM_PIECES, UNDER_GEMM_PIECE_BYTES

    activity = Activity(env)
    marks = {}

    async def after_job(number):
        marks[number] = activity.mark()
        dut._log.info("job %d of 4 done at cycle %d", number + 1, env.cycle())

    started = time.monotonic()
    await run_jobs(env, model, ring, ends, after_job)
    activity.stop()

    alone_steps = activity.steps[marks[0][1]:marks[1][1]]
    shared_steps = activity.steps[marks[1][1]:marks[2][1]]
    beats = activity.beats[marks[1][0]:marks[2][0]]
    expect(len(alone_steps) == len(shared_steps) > 0, f"K-steps {len(alone_steps)} alone and {len(shared_steps)} with loads")
    expect(len(beats) == pieces * piece_bytes // 64, f"{len(beats)} load beats, expected {pieces * piece_bytes // 64}")
    alone_busy = stream_rate(alone_steps)
    shared_busy = stream_rate(shared_steps)
    window_steps = [c for c in shared_steps if beats[0] <= c <= beats[-1]]
    window_busy = len(window_steps) / (beats[-1] - beats[0] + 1)
    load_rate = stream_rate(beats)
    expect(beats[0] > shared_steps[0] and beats[-1] < shared_steps[-1], "the loads did not run inside the GEMM")

    failures, checked = check_bound(a, b, result_values(env.mem.read(DEST, 4 * size * size), size, size, 4 * size))
    expect(not failures, f"{len(failures)} outputs of the GEMM break the bound")
    dut._log.info("MXFP8 GEMM %dx%dx%d: %d K-steps, array busy %.4f alone and %.4f beside the loads (%.4f within the load span)",
                  size, size, a.k, len(shared_steps), alone_busy, shared_busy, window_busy)
    dut._log.info("DMA loads beside the GEMM: %d beats in %d cycles, %.3f beats per cycle (target 0.9), %.0f s",
                  len(beats), beats[-1] - beats[0] + 1, load_rate, time.monotonic() - started)
    dut._log.info("while the GEMM and loads ran: R data waited %d cycles, a DMA scratchpad write waited on its port %d cycles",
                  marks[2][2] - marks[1][2], marks[2][3] - marks[1][3])
    expect(load_rate >= 0.9, f"DMA loads beside the GEMM reach {load_rate:.3f} beats per cycle, below 0.9")
    expect(shared_busy >= alone_busy and window_busy >= alone_busy,
           f"array busy drops from {alone_busy:.4f} alone to {shared_busy:.4f} ({window_busy:.4f} within the loads)")


# A stream of small DMA descriptors through the command processor


@cocotb.test()
async def dma_stream(dut):
    """64 loads of 4 KiB through the DMA queue at 400-cycle read latency.

    The rate is R beats per cycle from the first to the last beat, so it
    shows whether the descriptors in flight cover the latency.
    """
    env = Env(dut, config=MemoryConfig(read_latency=400))
    await env.start()
    model = env.new_model()
    count, piece = 64, 4096
    span = min(env.spm_bytes, count * piece)
    env.load(model, SOURCE, random_bytes(env.rng, count * piece))
    loads = [dma_load(SOURCE + i * piece, (i * piece) % span, piece) for i in range(count)]
    stores = [dma_store(0, DEST, 8192), dma_store(span - 8192, DEST + 8192, 8192)]
    ring = enc.Ring(RING_BASE, 128)
    ring.add_job(1, loads, record_addr(1))
    ring.add_job(2, stores, record_addr(2), irq=1)
    ends = [ring.head + count + 2, ring.tail]
    activity = Activity(env)
    marks = {}

    async def after_job(number):
        marks[number] = activity.mark()

    await run_jobs(env, model, ring, ends, after_job)
    activity.stop()
    beats = activity.beats[: marks[0][0]]
    expect(len(beats) == count * piece // 64, f"{len(beats)} load beats, expected {count * piece // 64}")
    first_read = min(burst.accept for burst in env.mem.reads if burst.ident < DMA_READ_IDS)
    rate = stream_rate(beats)
    total = len(beats) / (beats[-1] - first_read + 1)
    dut._log.info("%d loads of %d bytes at 400-cycle latency: %d beats, %.3f beats per cycle from first to last beat (target 0.9), "
                  "%.3f from the first AR", count, piece, len(beats), rate, total)
    expect(rate >= 0.9, f"4 KiB loads reach {rate:.3f} beats per cycle, below 0.9")


# Target 4 with equal output tiles


TILE = 64


def tiled_job(env, a, b, size, k, fmt, source, dest):
    """Target-4 GEMM as equal TILE x TILE output tiles with double-buffered operands.

    Tiles are visited row by row in snake order, so each tile after the
    first needs one new A or B panel. A panel load goes into the buffer its
    operand is not using and signals semaphore 1. The array waits for it,
    runs the tile's GEMM into a C block of its own and signals semaphore 3.
    The DMA queue waits for GEMM t-1 before it stores that tile and loads
    the panel of tile t+1, whose buffer GEMM t-1 was the last to read.
    """
    row, blocks = a.pitch, a.blocks
    panel_bytes, scale_bytes = TILE * row, TILE * blocks
    spm = Allocator(0, env.spm_bytes)
    buffers = {operand: [(spm.take(panel_bytes, 1024), spm.take(scale_bytes, 1024)) for _ in range(2)] for operand in "AB"}
    per_side = size // TILE
    c_blocks = [spm.take(4 * TILE * TILE, 1024) for _ in range(per_side * per_side)]
    mem = {"A": source, "B": source + 0x200000}

    order = []
    for i in range(per_side):
        columns = range(per_side) if i % 2 == 0 else reversed(range(per_side))
        order.extend((i, j) for j in columns)

    # Panels each tile needs, with the buffers they land in
    current = {"A": None, "B": None}
    used = {"A": -1, "B": -1}
    tiles = []
    for i, j in order:
        loads = []
        for operand, index in (("A", i), ("B", j)):
            if current[operand] != index:
                used[operand] += 1
                current[operand] = index
                loads.append((operand, index, used[operand] % 2))
        place = {operand: used[operand] % 2 for operand in "AB"}
        tiles.append(dict(i=i, j=j, loads=loads, place=place))

    def panel_loads(operand, index, buffer):
        elements, scales = buffers[operand][buffer]
        src = mem[operand]
        return [
            dma_load(src + index * panel_bytes, elements, panel_bytes),
            dma_load(src + 0x100000 + index * scale_bytes, scales, scale_bytes, sem=1),
        ]

    def gemm(number, tile):
        a_elements, a_scales = buffers["A"][tile["place"]["A"]]
        b_elements, b_scales = buffers["B"][tile["place"]["B"]]
        return enc.Gemm(fmt_a=fmt, fmt_b=fmt, m=TILE, n=TILE, k=k, panel=TILE // env.rows, a_addr=a_elements, a_scale_addr=a_scales,
                        b_addr=b_elements, b_scale_addr=b_scales, out_addr=c_blocks[number], a_pitch=row, b_pitch=row,
                        out_pitch=4 * TILE, a_scale_pitch=blocks, b_scale_pitch=blocks, **enc.signal_fields(3))

    def store(number, tile):
        return dma_store(c_blocks[number], dest + tile["i"] * TILE * 4 * size + tile["j"] * 4 * TILE, 4 * TILE, rows=TILE,
                         mem_row=4 * size, spm_row=4 * TILE)

    # DMA queue: loads of tiles 0 and 1, then for each later tile the wait
    # for GEMM t-2, its store and the loads of tile t
    dma = []
    for number, tile in enumerate(tiles):
        if number >= 2:
            dma.append(wait(enc.QUEUE_DMA, 3, 1))
            dma.append(store(number - 2, tiles[number - 2]))
        for load in tile["loads"]:
            dma.extend(panel_loads(*load))
    for number in range(len(tiles) - 2, len(tiles)):
        dma.append(wait(enc.QUEUE_DMA, 3, 1))
        dma.append(store(number, tiles[number]))

    array = []
    for number, tile in enumerate(tiles):
        array.append(wait(enc.QUEUE_ARRAY, 1, len(tile["loads"])))
        array.append(gemm(number, tile))

    # Ring order: the array's descriptors of each tile right after the DMA
    # descriptors that feed it, so that neither queue waits on ring fetch
    body = []
    dma_index = 0
    for number, tile in enumerate(tiles):
        loads_needed = sum(2 for _ in tile["loads"]) + (2 if number >= 2 else 0)
        body.extend(dma[dma_index: dma_index + loads_needed])
        dma_index += loads_needed
        body.extend(array[2 * number: 2 * number + 2])
    body.extend(dma[dma_index:])
    panels = [[(operand, mem[operand] + index * panel_bytes, panel_bytes) for operand, index, _ in tile["loads"]] for tile in tiles]
    return body, panels


def report_tiles(env, steps, panels, first_read, last_store):
    """Log where the array idles, and each tile's start against its panel loads."""
    log = env.dut._log
    log.info("first read at %d, K-steps from %d to %d with %d idle cycles between, last store response at %d",
             first_read, steps[0], steps[-1], steps[-1] - steps[0] + 1 - len(steps), last_store)
    idle = sorted(((later - earlier - 1, earlier + 1) for earlier, later in zip(steps, steps[1:]) if later - earlier > 1), reverse=True)
    log.info("longest idle stretches of the array (cycles, from cycle): %s", idle[:8])

    # Time each tile's first K-step against the read requests of its new
    # panels. A panel can be loaded again later, so only the requests made
    # from the start of tile t-2 on count for tile t.
    per_tile = len(steps) // len(panels)
    starts = [steps[number * per_tile] for number in range(len(panels))]
    for number, loads in enumerate(panels):
        first = starts[number]
        before = first - steps[number * per_tile - 1] - 1 if number else first - first_read
        after = starts[number - 2] if number >= 2 else 0
        requests = []
        for operand, lo, length in loads:
            accepts = [burst.accept for burst in env.mem.reads
                       if burst.ident < DMA_READ_IDS and lo <= burst.addr < lo + length and after <= burst.accept <= first]
            requests.append(f"{operand} read requests {min(accepts)} to {max(accepts)}" if accepts else f"{operand} not found")
        log.info("tile %d: first K-step at %d after %d idle cycles; %s", number, first, before, ", ".join(requests))


@cocotb.test()
async def perf_tiled(dut):
    """Target 4 as 64x64 output tiles with double-buffered operand loads.

    MXFP8 GEMM M=N=256, K=1024 against 200-cycle reads with 10% R stalls.
    Utilization is the ideal 32,768 array cycles over the cycles from the
    first DMA read request to the B response of the last result store.
    """
    env = Env(dut, config=MemoryConfig(read_latency=200, r_stall=0.1, in_order=False))
    await env.start()
    nrng = np.random.default_rng(env.seed)
    model = env.new_model()
    size, k = 256, 1024
    a = make_operand(nrng, FMT_E4M3, size, k)
    b = make_operand(nrng, FMT_E4M3, size, k)
    env.load(model, SOURCE, a.element_bytes())
    env.load(model, SOURCE + 0x100000, a.scale_bytes())
    env.load(model, SOURCE + 0x200000, b.element_bytes())
    env.load(model, SOURCE + 0x300000, b.scale_bytes())
    body, panels = tiled_job(env, a, b, size, k, FMT_E4M3, SOURCE, DEST)
    ring = enc.Ring(RING_BASE, 256)
    ring.add_job(1, body, record_addr(1), irq=1)
    dut._log.info("job of %d descriptors, %dx%d output tiles", len(body) + 2, TILE, TILE)
    activity = Activity(env)
    started = time.monotonic()
    await env.run(ring, model, use_irq=True, max_cycles=400_000)
    activity.stop()

    first_read = min(burst.accept for burst in env.mem.reads if burst.ident < DMA_READ_IDS)
    last_store = max(cycle for cycle, burst in env.mem.responses if burst.ident < 16)
    span = last_store - first_read
    ideal = size * size * k // (env.rows * env.cols * 16)
    utilization = ideal / span
    failures, checked = check_bound(a, b, result_values(env.mem.read(DEST, size * size * 4), size, size, 4 * size))
    dut._log.info("target 4, %dx%d tiles: %d ideal cycles over %d measured cycles = %.1f%% (target 90%%), %d outputs within the bound, %.0f s",
                  TILE, TILE, ideal, span, 100 * utilization, checked, time.monotonic() - started)
    report_tiles(env, activity.steps, panels, first_read, last_store)
    expect(not failures, f"{len(failures)} outputs of the tiled MXFP8 GEMM break the bound")
    expect(len(activity.steps) == ideal, f"{len(activity.steps)} K-steps, expected {ideal}")
    expect(utilization >= 0.90, f"tiled MXFP8 utilization {100 * utilization:.1f}% is below the 90% of target 4")

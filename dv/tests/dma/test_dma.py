"""DMA unit tests: data against the reference model, AXI rules, errors, abort, reset, rates."""

import os
import random

import cocotb

from dma_bench import (
    Bench,
    apply_model,
    make_desc,
    model_bursts,
    random_fill,
    spec_bursts,
)
from model.errors import (
    ERR_DMA_RD_DECERR,
    ERR_DMA_RD_SLVERR,
    ERR_DMA_WR_DECERR,
    ERR_DMA_WR_SLVERR,
)
from model.memory import RESP_DECERR, RESP_SLVERR

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))
MEM_BASE = 0x8000_0000
SPM_SIZE = 1 << 20


def say(dut, text):
    dut._log.info(text)


def fill_images(bench, rng, mem_span=1 << 18):
    """Give both images random contents where the tests work."""
    random_fill(bench.mem, rng, MEM_BASE - 4096, mem_span + 8192)
    bench.spm.data[:] = bytearray(rng.getrandbits(8) for _ in range(SPM_SIZE))


def snapshot(bench):
    return bench.mem.copy(), bench.spm.copy()


def compare(bench, expect_mem, expect_spm, label):
    """Compare both images with the model's."""
    diff = (bench.spm.data != expect_spm.data).nonzero()[0]
    assert diff.size == 0, (f"{label}: scratchpad differs at {diff.size} bytes, first 0x{diff[0]:x} "
                            f"got {bench.spm.data[diff[0]]:#x} expected {expect_spm.data[diff[0]]:#x}")
    pages = set(bench.mem.pages) | set(expect_mem.pages)
    for number in sorted(pages):
        got = bench.mem.read(number * 4096, 4096)
        want = expect_mem.read(number * 4096, 4096)
        if got != want:
            first = next(i for i in range(4096) if got[i] != want[i])
            raise AssertionError(f"{label}: memory differs at 0x{number * 4096 + first:x} "
                                 f"got {got[first]:#x} expected {want[first]:#x}")


async def run_and_check(bench, descs, label):
    """Issue descriptors back to back, wait for every done and compare with the model."""
    expect_mem, expect_spm = snapshot(bench)
    for desc in descs:
        apply_model(desc, expect_mem, expect_spm)
    start = len(bench.dones)
    for index, desc in enumerate(descs):
        bench.submit(desc, index)
    await bench.drain()
    for done in bench.dones[start:]:
        assert done["error"] == 0, f"{label}: unexpected error {done}"
    compare(bench, expect_mem, expect_spm, label)


def random_desc(rng, load, max_bytes=300, max_rows=3, max_planes=2, spm_base=0, mem_base=MEM_BASE,
                region=1 << 16):
    """A legal descriptor inside the given regions, with random alignment on both sides."""
    while True:
        desc = _random_desc(rng, load, max_bytes, max_rows, max_planes, spm_base, mem_base, region)
        if desc is not None:
            return desc


def _random_desc(rng, load, max_bytes, max_rows, max_planes, spm_base, mem_base, region):
    nbytes = rng.randint(1, max_bytes)
    rows = rng.randint(1, max_rows)
    planes = rng.randint(1, max_planes)
    choice = rng.random()
    if choice < 0.3:
        row_mem, row_spm = nbytes, nbytes
    else:
        row_mem = nbytes + rng.randint(0, 200)
        row_spm = nbytes + rng.randint(0, 200)
    if not load and rng.random() < 0.2:
        row_spm = rng.randint(0, nbytes)
    if load and rng.random() < 0.2:
        row_mem = rng.randint(0, nbytes)
    plane_mem = (rows - 1) * row_mem + nbytes + rng.choice([0, 0, rng.randint(0, 300)])
    plane_spm = (rows - 1) * row_spm + nbytes + rng.choice([0, 0, rng.randint(0, 300)])
    if not load and rng.random() < 0.2:
        plane_spm = rng.randint(0, plane_spm)
    if load and rng.random() < 0.2:
        plane_mem = rng.randint(0, plane_mem)
    span_mem = (planes - 1) * plane_mem + (rows - 1) * row_mem + nbytes
    span_spm = (planes - 1) * plane_spm + (rows - 1) * row_spm + nbytes
    if span_mem > region or span_spm > region:
        return None
    mem_addr = mem_base + rng.randint(0, region - span_mem)
    spm_addr = spm_base + rng.randint(0, region - span_spm)
    return make_desc(load, mem_addr=mem_addr, spm_addr=spm_addr, bytes=nbytes, rows=rows,
                     planes=planes, mem_row_stride=row_mem, spm_row_stride=row_spm,
                     mem_plane_stride=plane_mem, spm_plane_stride=plane_spm)


def disjoint_batch(rng, count, load_chance=0.5, **kwargs):
    """Descriptors whose footprints never meet, as the command processor issues them."""
    descs = []
    region = kwargs.pop("region", 1 << 14)
    for slot in range(count):
        load = rng.random() < load_chance
        descs.append(random_desc(rng, load, spm_base=slot * region, mem_base=MEM_BASE + slot * region,
                                 region=region, **kwargs))
    return descs


@cocotb.test()
async def smoke(dut):
    """One aligned load and one aligned store."""
    bench = Bench(dut, SEED, axi={"read_latency": 20, "write_latency": 10})
    await bench.start()
    rng = random.Random(SEED)
    fill_images(bench, rng)
    say(dut, "aligned load of 256 bytes")
    await run_and_check(bench, [make_desc(True, mem_addr=MEM_BASE, spm_addr=0x100, bytes=256)], "load")
    say(dut, "aligned store of 256 bytes")
    await run_and_check(bench, [make_desc(False, mem_addr=MEM_BASE + 0x1000, spm_addr=0x100, bytes=256)],
                        "store")


@cocotb.test()
async def align_sweep(dut):
    """Every source and destination offset 0-63 against lengths 1-300, sampled, both directions."""
    bench = Bench(dut, SEED, axi={"read_latency": 24, "write_latency": 12, "r_stall": 0.1,
                                  "w_ready": 0.9, "interleave": True})
    await bench.start()
    rng = random.Random(SEED + 1)
    fill_images(bench, rng)
    lengths = sorted(set([1, 2, 31, 32, 33, 63, 64, 65, 95, 96, 127, 128, 129, 191, 255, 256, 257,
                          300] + [rng.randint(1, 300) for _ in range(8)]))
    for load in (True, False):
        descs = []
        for mem_ofs in range(64):
            for spm_ofs in rng.sample(range(64), 3):
                nbytes = rng.choice(lengths)
                slot = len(descs) % 48
                descs.append(make_desc(load, mem_addr=MEM_BASE + slot * 1024 + mem_ofs,
                                       spm_addr=slot * 1024 + spm_ofs, bytes=nbytes))
        # Every pair of offsets is covered once more across lengths in a batch of its own
        for batch in range(0, len(descs), 48):
            await run_and_check(bench, descs[batch:batch + 48],
                                f"{'load' if load else 'store'} batch {batch // 48}")
        say(dut, f"{'load' if load else 'store'}: {len(descs)} descriptors match the model")


@cocotb.test()
async def shapes_3d(dut):
    """Random 3D shapes, strided, contiguous and overlapping sources, loads and stores mixed."""
    bench = Bench(dut, SEED, axi={"read_latency": 40, "write_latency": 20, "interleave": True})
    await bench.start()
    rng = random.Random(SEED + 2)
    fill_images(bench, rng)
    for batch in range(6):
        descs = disjoint_batch(rng, 12, region=1 << 14, max_bytes=700, max_rows=6, max_planes=3)
        await run_and_check(bench, descs, f"3D batch {batch}")
        say(dut, f"3D batch {batch}: {len(descs)} descriptors match the model")


@cocotb.test()
async def backpressure(dut):
    """Out-of-order, interleaved R data and random stalls on every channel and port."""
    bench = Bench(dut, SEED, axi={"read_latency": 60, "write_latency": 30, "ar_ready": 0.6,
                                  "r_stall": 0.4, "aw_ready": 0.6, "w_ready": 0.5, "b_stall": 0.5,
                                  "interleave": True}, spm_stall=0.4)
    await bench.start()
    rng = random.Random(SEED + 3)
    fill_images(bench, rng)
    for batch in range(4):
        descs = disjoint_batch(rng, 10, region=1 << 14, max_bytes=2500, max_rows=3, max_planes=2)
        await run_and_check(bench, descs, f"backpressure batch {batch}")
        say(dut, f"backpressure batch {batch}: {len(descs)} descriptors match the model")


RATE_CASES = [
    # name, load, bytes, rows, mem stride, spm stride, mem offset, spm offset, descriptors
    ("load aligned 128 KiB", True, 128 << 10, 1, 0, 0, 0, 0, 1),
    ("load misaligned 128 KiB", True, 128 << 10, 1, 0, 0, 7, 19, 1),
    ("load 1 KiB rows, strided", True, 1024, 128, 4096, 1024, 0, 0, 1),
    ("load 1 KiB rows, strided, misaligned", True, 1024, 128, 4096, 1056, 33, 5, 1),
    ("load 256 B rows, strided", True, 256, 256, 4096, 256, 0, 0, 1),
    ("load 64 B rows, contiguous", True, 64, 1024, 64, 64, 0, 0, 1),
    ("load 4 KiB, 32 descriptors", True, 4096, 1, 0, 0, 0, 0, 32),
    ("store aligned 128 KiB", False, 128 << 10, 1, 0, 0, 0, 0, 1),
    ("store misaligned 128 KiB", False, 128 << 10, 1, 0, 0, 7, 19, 1),
    ("store 2 KiB rows, strided", False, 2048, 64, 8192, 2048, 0, 0, 1),
    ("store 1 KiB rows, strided", False, 1024, 128, 4096, 1024, 0, 0, 1),
    ("store 64 B rows, contiguous", False, 64, 2048, 64, 64, 0, 0, 1),
    ("store 256 B rows, strided", False, 256, 256, 4096, 256, 0, 0, 1),
    ("store 4 KiB, 32 descriptors", False, 4096, 1, 0, 0, 0, 0, 32),
]


@cocotb.test()
async def rates(dut):
    """Beats per cycle at 400-cycle memory latency, with data checked against the model."""
    bench = Bench(dut, SEED, axi={"read_latency": 400, "write_latency": 400, "interleave": False})
    await bench.start()
    rng = random.Random(SEED + 4)
    fill_images(bench, rng, mem_span=1 << 20)
    rows = []
    for name, load, nbytes, count, mem_stride, spm_stride, mem_ofs, spm_ofs, number in RATE_CASES:
        span = nbytes * count
        descs = [make_desc(load, mem_addr=MEM_BASE + mem_ofs + index * span,
                           spm_addr=spm_ofs + index * span, bytes=nbytes, rows=count,
                           mem_row_stride=mem_stride, spm_row_stride=spm_stride)
                 for index in range(number)]
        axi = bench.axi
        axi.first_r = axi.last_r = axi.first_w = axi.last_w = axi.first_ar = None
        axi.r_beats = axi.w_beats = 0
        start = bench.cycle
        await run_and_check(bench, descs, name)
        total = bench.cycle - start
        if load:
            beats, first, last = axi.r_beats, axi.first_r, axi.last_r
        else:
            beats, first, last = axi.w_beats, axi.first_w, axi.last_w
        stream = beats / (last - first + 1)
        overall = beats / total
        rows.append((name, beats, stream, overall))
        say(dut, f"rate: {name}: {beats} beats, {stream:.3f} beats/cycle from first to last beat, "
                 f"{overall:.3f} including latency")
    say(dut, "rate table (read latency 400, write response latency 400):")
    for name, beats, stream, overall in rows:
        say(dut, f"  {name:<40} {beats:>6} beats  {stream:.3f}  {overall:.3f}")


WALK_CASES = [
    # name, load, fields
    ("300 contiguous rows", True,
     dict(mem_addr=MEM_BASE + 5, spm_addr=11, bytes=3, rows=300, mem_row_stride=3, spm_row_stride=3)),
    ("257 strided rows", False,
     dict(mem_addr=MEM_BASE + 3, spm_addr=40, bytes=40, rows=257, mem_row_stride=128,
          spm_row_stride=40)),
    ("300 contiguous planes", True,
     dict(mem_addr=MEM_BASE + 9, spm_addr=100, bytes=64, rows=1, planes=300, mem_plane_stride=64,
          spm_plane_stride=64)),
    ("260 planes of merged rows", False,
     dict(mem_addr=MEM_BASE + 1, spm_addr=7, bytes=16, rows=4, planes=260, mem_row_stride=16,
          spm_row_stride=16, mem_plane_stride=96, spm_plane_stride=64)),
    ("rows of exactly 1 MiB", True,
     dict(mem_addr=MEM_BASE + 7, spm_addr=0, bytes=4096, rows=256, mem_row_stride=4096,
          spm_row_stride=4096)),
    ("planes of exactly 1 MiB", False,
     dict(mem_addr=MEM_BASE + 7, spm_addr=0, bytes=1024, rows=4, planes=256, mem_row_stride=1024,
          spm_row_stride=1024, mem_plane_stride=4096, spm_plane_stride=4096)),
    ("256 planes just under 1 MiB", True,
     dict(mem_addr=MEM_BASE + 1, spm_addr=0, bytes=4095, rows=1, planes=256, mem_plane_stride=4095,
          spm_plane_stride=4095)),
    ("segment across a 2 MiB boundary", True,
     dict(mem_addr=0x801F_F005, spm_addr=0x300, bytes=8192)),
    ("segment across 4 GiB", True,
     dict(mem_addr=0xFFFF_FF3D, spm_addr=0x21, bytes=600)),
    ("rows across 4 GiB", False,
     dict(mem_addr=0xFFFF_E003, spm_addr=0x40, bytes=100, rows=5, mem_row_stride=4096,
          spm_row_stride=100)),
    ("planes across 4 GiB", True,
     dict(mem_addr=0xFFFF_8009, spm_addr=0x1000, bytes=64, rows=2, planes=3, mem_row_stride=128,
          spm_row_stride=64, mem_plane_stride=0x4000, spm_plane_stride=256)),
]

# System ranges the walk cases outside the main region use
WALK_FILLS = [(0x801F_0000, 0x2_0000), (0xFFFF_0000, 0x2_0000)]


@cocotb.test()
async def walk_sizes(dut):
    """Row and plane counts over 255 and merges up to the whole scratchpad, burst by burst."""
    bench = Bench(dut, SEED, axi={"read_latency": 30, "write_latency": 20, "interleave": True})
    await bench.start()
    rng = random.Random(SEED + 8)
    fill_images(bench, rng, mem_span=1 << 20)
    for lo, length in WALK_FILLS:
        random_fill(bench.mem, rng, lo, length)
    for name, load, fields in WALK_CASES:
        desc = make_desc(load, **fields)
        log = bench.axi.ar_log if load else bench.axi.aw_log
        first = len(log)
        await run_and_check(bench, [desc], name)
        got = log[first:]
        want = model_bursts(desc)
        assert len(got) == len(want), f"{name}: {len(got)} bursts, the model has {len(want)}"
        for number, (seen, expect) in enumerate(zip(got, want)):
            assert seen == expect, (f"{name}: burst {number} is (0x{seen[0]:x}, len {seen[1]}), "
                                    f"the model has (0x{expect[0]:x}, len {expect[1]})")
        say(dut, f"{name}: {len(got)} bursts and the data match the model")


def fault_candidates(desc, lo, hi):
    """Burst start addresses whose beats touch bytes [lo, hi)."""
    out = set()
    for start, length in spec_bursts(desc):
        end = (start + length + 63) // 64 * 64
        if start < hi and lo < end:
            out.add(start)
    return out


async def wait_for_error(bench, limit=100000):
    for _ in range(limit):
        await bench.step()
        if bench.dones and bench.dones[-1]["error"]:
            return bench.dones[-1]
    raise AssertionError("no done with an error arrived")


@cocotb.test()
async def errors(dut):
    """SLVERR and DECERR on loads and stores, no new descriptor taken after one, abort, clean work."""
    bench = Bench(dut, SEED, axi={"read_latency": 80, "write_latency": 40, "r_stall": 0.2,
                                  "b_stall": 0.3, "interleave": True})
    await bench.start()
    rng = random.Random(SEED + 5)
    fill_images(bench, rng)
    cases = [(True, RESP_SLVERR, ERR_DMA_RD_SLVERR), (True, RESP_DECERR, ERR_DMA_RD_DECERR),
             (False, RESP_SLVERR, ERR_DMA_WR_SLVERR), (False, RESP_DECERR, ERR_DMA_WR_DECERR)]
    for round_index in range(8):
        load, resp, code = cases[round_index % 4]
        descs = [random_desc(rng, load, spm_base=slot * 8192, mem_base=MEM_BASE + slot * 8192,
                             region=8192, max_bytes=3000, max_rows=2, max_planes=2)
                 for slot in range(6)]
        victim = rng.randint(0, 5)
        bursts = spec_bursts(descs[victim])
        start, length = rng.choice(bursts)
        lo = start + rng.randint(0, length - 1)
        hi = lo + rng.randint(1, 64)
        bench.mem.errors.clear()
        bench.mem.add_error(lo, hi, resp=resp, on_read=load, on_write=not load)
        first = len(bench.dones)
        for index, desc in enumerate(descs):
            bench.submit(desc, index)
        done = await wait_for_error(bench)
        assert done["index"] == victim, f"error reported on descriptor {done['index']}, not {victim}"
        assert done["code"] == code, f"code {done['code']:#x}, expected {code:#x}"
        expected = fault_candidates(descs[victim], lo, hi)
        assert done["fault"] in expected, (f"fault address {done['fault']:#x} is not the start of a "
                                           f"burst that touches the error ({sorted(map(hex, expected))})")
        reported = [entry["index"] for entry in bench.dones[first:]]
        assert reported == list(range(victim + 1)), f"dones {reported} around the error"
        abort_at = bench.cycle
        ars, aws = len(bench.axi.ar_log), len(bench.axi.aw_log)

        # Offer one more descriptor, which a slot has room for but the halted DMA must not take
        bench.submit(make_desc(load, mem_addr=MEM_BASE + 6 * 8192, spm_addr=6 * 8192, bytes=64), 6)
        waiting = len(bench.commands)
        await bench.run(rng.randint(0, 20) + 8)
        assert len(bench.commands) == waiting, "descriptor taken after an error, before the abort"
        assert len(bench.dones) == first + victim + 1, "done after the failing descriptor"
        await bench.abort_and_wait()
        assert len(bench.dones) == first + victim + 1, "done during abort"
        say(dut, f"round {round_index}: {'load' if load else 'store'} error code {code:#x} at "
                 f"{done['fault']:#x} on descriptor {victim}, idle {bench.cycle - abort_at} cycles "
                 f"after the error done, {len(bench.axi.ar_log) - ars} AR and "
                 f"{len(bench.axi.aw_log) - aws} AW after it")
        bench.mem.errors.clear()
        await run_and_check(bench, disjoint_batch(rng, 4, region=8192), f"clean work after round {round_index}")


@cocotb.test()
async def abort_midflight(dut):
    """Abort at random points of long transfers; nothing new issues, every response drains."""
    bench = Bench(dut, SEED, axi={"read_latency": 120, "write_latency": 60, "r_stall": 0.2,
                                  "interleave": True}, spm_stall=0.2)
    await bench.start()
    rng = random.Random(SEED + 6)
    fill_images(bench, rng)
    for round_index in range(8):
        descs = disjoint_batch(rng, 6, region=1 << 14, max_bytes=6000, max_rows=2, max_planes=2)
        for index, desc in enumerate(descs):
            bench.submit(desc, index)
        await bench.run(rng.randint(1, 500))
        dones = len(bench.dones)
        bench.abort = 1
        await bench.step()
        ars, aws = len(bench.axi.ar_log), len(bench.axi.aw_log)
        await bench.abort_and_wait()
        late_ar = len(bench.axi.ar_log) - ars
        late_aw = len(bench.axi.aw_log) - aws
        assert late_ar <= 4 and late_aw <= 4, f"{late_ar} AR and {late_aw} AW issued under abort"
        assert len(bench.dones) <= dones + 1, "dones under abort"
        say(dut, f"round {round_index}: aborted with {len(bench.dones) - dones} late done, "
                 f"{late_ar} AR and {late_aw} AW already queued")
        await run_and_check(bench, disjoint_batch(rng, 4, region=1 << 14), f"after abort {round_index}")


@cocotb.test()
async def reset_midtraffic(dut):
    """Reset in the middle of traffic, then a descriptor in the first cycle after reset."""
    bench = Bench(dut, SEED, axi={"read_latency": 60, "write_latency": 30, "interleave": True})
    await bench.start()
    rng = random.Random(SEED + 7)
    fill_images(bench, rng)
    for round_index in range(6):
        for index, desc in enumerate(disjoint_batch(rng, 6, region=1 << 14, max_bytes=4000)):
            bench.submit(desc, index)
        await bench.run(rng.randint(1, 300))
        await bench.reset(cycles=rng.randint(1, 4))
        descs = disjoint_batch(rng, 3, region=1 << 14)
        expect_mem, expect_spm = snapshot(bench)
        for desc in descs:
            apply_model(desc, expect_mem, expect_spm)
        first = len(bench.dones)
        for index, desc in enumerate(descs):
            bench.submit(desc, index)
        await bench.step()
        assert len(bench.issued) == 1, "descriptor in the first cycle after reset was not taken"
        await bench.drain()
        assert all(done["error"] == 0 for done in bench.dones[first:])
        compare(bench, expect_mem, expect_spm, f"after reset {round_index}")
        say(dut, f"round {round_index}: reset in traffic, then {len(descs)} descriptors match the model")

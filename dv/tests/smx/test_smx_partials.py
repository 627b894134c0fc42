"""Row partials against the reference, rows of one to many chunks back to back."""

import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

import smx_rows_ref as ref
from smx_rows_bench import PAIR_W, PipeBench, decode_pair, encode_pair, random_pair, show_pair

PARTIALS_LAT = 5
PARTIALS = 4


def row_lengths(rng, count):
    lengths = []
    while len(lengths) < count:
        pick = rng.random()
        if pick < 0.25:
            lengths += [1] * rng.randint(1, 8)
        elif pick < 0.6:
            lengths.append(rng.randint(2, 9))
        elif pick < 0.9:
            lengths.append(rng.randint(10, 20))
        else:
            lengths.append(rng.choice((32, 64, 65)))
    return lengths[:count]


def make_rows(rng, count):
    rows = []
    for length in row_lengths(rng, count):
        # Rows mostly of chunk-like pairs near one maximum, some with special chunks
        spread = rng.choice((2, 6, 40, None))
        typical = rng.choice((0.9, 0.6))
        chunks = [random_pair(rng, spread, typical) for _ in range(length)]
        tags = [rng.getrandbits(8) for _ in range(length)]
        rows.append((chunks, tags))
    return rows


async def run_rows(dut, rows, stall, gap):
    bench = PipeBench(dut, PARTIALS_LAT, dut.chunk_valid_c0, dut.row_valid_c5, stall, gap)
    await bench.start()
    rng = bench.rng
    chunks = []
    for number, (pairs, tags) in enumerate(rows):
        for k, (pair, tag) in enumerate(zip(pairs, tags)):
            chunks.append((number, k == 0, k == len(pairs) - 1, pair, tag))

    expected = deque()
    failures = []
    cycle = 0
    sent = 0
    done = 0
    watchdog = 20 * len(chunks) + 200
    while done < len(rows):
        assert watchdog > 0, f"watchdog: {done} of {len(rows)} rows out"
        watchdog -= 1
        enable = rng.random() >= stall
        offer = sent < len(chunks) and rng.random() >= gap
        dut.enable.value = int(enable)
        if enable and offer:
            _, first, last, pair, tag = chunks[sent]
            dut.chunk_first_c0.value = int(first)
            dut.chunk_last_c0.value = int(last)
            dut.chunk_pair_c0.value = encode_pair(pair)
            dut.chunk_tag_c0.value = tag
            dut.chunk_valid_c0.value = 1
        else:
            dut.chunk_first_c0.value = rng.getrandbits(1)
            dut.chunk_last_c0.value = rng.getrandbits(1)
            dut.chunk_pair_c0.value = rng.getrandbits(PAIR_W)
            dut.chunk_tag_c0.value = rng.getrandbits(8)
            dut.chunk_valid_c0.value = int(not enable and rng.random() < 0.5)
        await ReadOnly()
        if enable:
            if int(dut.row_valid_c5.value):
                assert expected, "row out with no row in flight"
                number, start = expected.popleft()
                assert cycle - start == PARTIALS_LAT, (
                    f"row {number}: out {cycle - start} enabled cycles after its last chunk"
                )
                word = int(dut.row_partials_c5.value)
                got = [decode_pair(word >> (PAIR_W * p) & ((1 << PAIR_W) - 1)) for p in range(PARTIALS)]
                got_tag = int(dut.row_tag_c5.value)
                pairs, tags = rows[number]
                want = ref.partials(pairs)
                if got != want or got_tag != tags[-1]:
                    failures.append(
                        f"row {number} of {len(pairs)} chunks: got "
                        f"{' '.join(show_pair(p) for p in got)} tag {got_tag:#x}, expected "
                        f"{' '.join(show_pair(p) for p in want)} tag {tags[-1]:#x}"
                    )
                done += 1
            if offer:
                if chunks[sent][2]:
                    expected.append((chunks[sent][0], cycle))
                sent += 1
            cycle += 1
        await RisingEdge(dut.clk)

    dut.chunk_valid_c0.value = 0
    dut.enable.value = 1
    for _ in range(PARTIALS_LAT + 2):
        await ReadOnly()
        assert not int(dut.row_valid_c5.value), "row out after the last row"
        await RisingEdge(dut.clk)
    for line in failures[:10]:
        dut._log.error(line)
    assert not failures, f"{len(failures)} of {done} rows differ from the reference"
    dut._log.info("%d rows of %d chunks match the reference", done, len(chunks))


@cocotb.test()
async def partials_rows(dut):
    """Rows of 1 to 65 chunks with gaps and enable stalls."""
    rng = random.Random(random.getrandbits(32))
    await run_rows(dut, make_rows(rng, 600), stall=0.2, gap=0.15)


@cocotb.test()
async def partials_full_rate(dut):
    """One chunk every cycle: one-chunk rows back to back, then mixed rows, no stall."""
    rng = random.Random(random.getrandbits(32))
    single = [([random_pair(rng, 4, 0.8)], [rng.getrandbits(8)]) for _ in range(300)]
    await run_rows(dut, single + make_rows(rng, 400), stall=0.0, gap=0.0)

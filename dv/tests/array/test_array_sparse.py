"""Sparse operand streams: the K-steps that the issue hands the grid, against
the compressed layout of the specification."""

import dataclasses
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from array_env import (
    Allocator,
    ConvCase,
    Engine,
    GemmCase,
    bank_wait_figures,
    conv_block_bytes,
    expected_c,
    expected_from_codes,
    place_conv,
    place_gemm,
    random_codes,
    read_c,
    reset_bank_figures,
    steps_per_block,
)
from model import formats as fm

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

LANE_STEP_W = 136
A_EXT_W = 160

# Array size of the build under test, set when the engine starts
ROWS_COLS = (16, 8)


def dims(dut):
    return int(dut.ROWS.value), int(dut.COLS.value)


def compressed_bytes(fmt):
    """Bytes of the 16 stored values of one block."""
    return 16 * fm.element_bits(fmt) // 8


def compress(rng, fmt, rows, blocks, distinct):
    """Stored values and index words of 2:4-sparse rows with finite values.
    With distinct set, the two indices of a group differ, as a compressor
    makes them from a 2:4-sparse dense row; otherwise they are random, equal
    ones included."""
    values = random_codes(rng, fmt, (rows, blocks * 16))
    if not distinct:
        return values, rng.integers(0, 1 << 32, size=(rows, blocks), dtype=np.uint64)
    pairs = [(a, b) for a in range(4) for b in range(4) if a != b]
    picks = rng.integers(0, len(pairs), size=(rows, blocks, 8))
    index_words = np.zeros((rows, blocks), dtype=np.uint64)
    for group in range(8):
        for row in range(rows):
            for block in range(blocks):
                first, second = pairs[picks[row, block, group]]
                index_words[row, block] |= np.uint64((first | second << 2) << (4 * group))
    return values, index_words


def decompress(values, index_words, blocks):
    """Dense rows of element codes that the stored values and indices stand for."""
    dense = np.zeros((values.shape[0], 32 * blocks), dtype=values.dtype)
    for row in range(values.shape[0]):
        for block in range(blocks):
            for slot in range(16):
                dense[row, value_position(block, slot, int(index_words[row, block]))] = values[row, 16 * block + slot]
    return dense


def value_position(block, slot, index_word):
    """K position that stored value slot of a block multiplies."""
    return 32 * block + 4 * (slot // 2) + int((index_word >> (2 * slot)) & 3)


def pack_bits(fmt, codes):
    """Little-endian integer of element codes packed at the format's width."""
    return int.from_bytes(fm.pack_elements(fmt, codes) + bytes(1), "little")


def special_flags(fmt, codes):
    """NaN or Inf flag of each A element, one bit per position."""
    flags = 0
    for p, code in enumerate(codes):
        code = int(code)
        if fmt == fm.FMT_E5M2 and (code >> 2) & 0x1F == 0x1F:
            flags |= 1 << p
        if fmt == fm.FMT_E4M3 and code & 0x7F == 0x7F:
            flags |= 1 << p
    return flags


def a_step(fmt_a, fmt_b, block_codes, step):
    """Elements, second half and flags of one A row in one sparse step."""
    if fmt_a == fm.FMT_MXINT8:
        low = block_codes[8 * step : 8 * step + 4]
        high = block_codes[8 * step + 4 : 8 * step + 8]
        return pack_bits(fmt_a, low), pack_bits(fmt_a, high), 0
    flags = special_flags(fmt_a, block_codes)
    if fmt_a == fm.FMT_E2M1 and fmt_b == fm.FMT_E2M1:
        return pack_bits(fmt_a, block_codes), 0, flags
    return pack_bits(fmt_a, block_codes[:16]), pack_bits(fmt_a, block_codes[16:]), flags


def b_step(fmt_a, fmt_b, values, index_word, step):
    """Stored values and index bits of one B column in one sparse step."""
    if fmt_a == fm.FMT_MXINT8:
        return pack_bits(fmt_b, values[4 * step : 4 * step + 4]), (int(index_word) >> (8 * step)) & 0xFF
    return pack_bits(fmt_b, values), int(index_word)


def expected_steps(fmt_a, fmt_b, a_rows, b_cols, blocks):
    """Every K-step of one tile: per step, the A rows' (elems, elems_hi,
    special, scale) and the B columns' (elems, index, scale)."""
    steps = 4 if fmt_a == fm.FMT_MXINT8 else 1
    out = []
    for block in range(blocks):
        for step in range(steps):
            a_part = []
            for codes, scales, valid in a_rows:
                if not valid[block]:
                    a_part.append((0, 0, 0, 0))
                    continue
                low, high, flags = a_step(fmt_a, fmt_b, codes[32 * block : 32 * block + 32], step)
                a_part.append((low, high, flags, int(scales[block])))
            b_part = []
            for values, index_words, scales, valid in b_cols:
                if not valid:
                    b_part.append((0, 0, 0))
                    continue
                elems, index = b_step(fmt_a, fmt_b, values[block], index_words[block], step)
                b_part.append((elems, index, int(scales[block])))
            out.append((a_part, b_part))
    return out


class StepMonitor:
    """Records every K-step at the issue stage's outputs."""

    def __init__(self, dut, rows, cols):
        self.dut = dut
        self.rows = rows
        self.cols = cols
        self.tiles = []
        self.sparse_flags = set()
        inner = dut.u_dut
        self.ctl = inner.issue_ctl
        self.a = inner.issue_a
        self.a_ext = inner.issue_a_ext
        self.b = inner.issue_b
        self.b_index = inner.issue_b_index
        self.valid_bit = len(self.ctl.value) - 1

    def field(self, value, index, width):
        return (value >> (index * width)) & ((1 << width) - 1)

    async def run(self):
        current = None
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            ctl = int(self.ctl.value)
            if not (ctl >> self.valid_bit) & 1:
                continue
            # Control fields, most significant first: valid, fmt_a, fmt_b,
            # depthwise, acc_load, block_first, block_last, tile_first,
            # tile_last, sparse
            sparse = ctl & 1
            tile_first = (ctl >> 2) & 1
            self.sparse_flags.add(sparse)
            a_value = int(self.a.value)
            ext_value = int(self.a_ext.value)
            b_value = int(self.b.value)
            index_value = int(self.b_index.value)
            a_part = []
            for i in range(self.rows):
                step = self.field(a_value, i, LANE_STEP_W)
                ext = self.field(ext_value, i, A_EXT_W)
                a_part.append((step >> 8, ext >> 32, ext & 0xFFFFFFFF, step & 0xFF))
            b_part = []
            for j in range(self.cols):
                step = self.field(b_value, j, LANE_STEP_W)
                b_part.append((step >> 8, self.field(index_value, j, 32), step & 0xFF))
            if tile_first:
                current = []
                self.tiles.append((sparse, current))
            current.append((a_part, b_part))


def compare_tile(got, want, label):
    assert len(got) == len(want), f"{label}: {len(got)} K-steps, expected {len(want)}"
    for step, ((ga, gb), (wa, wb)) in enumerate(zip(got, want)):
        for i, (g, w) in enumerate(zip(ga, wa)):
            names = ("elems", "elems_hi", "special", "scale")
            for name, gv, wv in zip(names, g, w):
                assert gv == wv, f"{label}: step {step} A row {i} {name} {gv:#x}, expected {wv:#x}"
        for j, (g, w) in enumerate(zip(gb, wb)):
            names = ("values", "index", "scale")
            for name, gv, wv in zip(names, g, w):
                assert gv == wv, f"{label}: step {step} B column {j} {name} {gv:#x}, expected {wv:#x}"


def zero_past(values, index_words, blocks, fmt, limit_of):
    """Zero the stored values whose position the streamer must drop."""
    kept = values.copy()
    for row in range(kept.shape[0]):
        for block in range(blocks):
            for slot in range(16):
                if not limit_of(block, slot, int(index_words[row, block])):
                    kept[row, 16 * block + slot] = 0
    return kept


def sparse_gemm(spm, alloc, rng, fmt_a, fmt_b, m, n, k, slack=1, distinct=True, acc=0):
    """Place a GEMM with dense A and compressed B, and return its descriptor
    and the expected stream of every tile in walk order. Each pitch is the
    row's length plus slack words."""
    case = GemmCase(fmt_a, fmt_b, m, n, k, acc=acc)
    blocks = -(-k // 32)
    a_codes = random_codes(rng, fmt_a, (m, blocks * 32))
    if fmt_a in (fm.FMT_E5M2, fm.FMT_E4M3):
        # Put NaN and Inf codes at random positions of every third row, at
        # positions that the indices select and at others, and keep the other
        # rows finite
        picks = rng.random((m, blocks * 32)) < 0.03
        picks[np.arange(m) % 3 != 0] = False
        count = int(picks.sum())
        low = 0x7F if fmt_a == fm.FMT_E4M3 else 0x7C | rng.integers(0, 4, size=count)
        a_codes[picks] = low | (rng.integers(0, 2, size=count) << 7)
    a_scales = rng.integers(118, 136, size=(m, blocks), dtype=np.uint32)
    values, index_words = compress(rng, fmt_b, n, blocks, distinct)
    b_scales = rng.integers(118, 136, size=(n, blocks), dtype=np.uint32)

    row_bytes = 32 * (-(-blocks * fm.element_bits(fmt_a) * 4 // 32))
    b_row_bytes = 32 * (-(-blocks * compressed_bytes(fmt_b) // 32))
    case.a_pitch = row_bytes + 32 * slack
    case.b_pitch = b_row_bytes + 32 * slack
    case.a_scale_pitch = blocks + 3
    case.b_scale_pitch = blocks + 5
    case.out_pitch = 32 * (-(-n // 8))
    index_pitch = 32 * (-(-4 * blocks // 32)) + 32 * slack
    case.a_addr = alloc.take(case.a_pitch * m)
    case.b_addr = alloc.take(case.b_pitch * n)
    case.a_scale_addr = alloc.take(case.a_scale_pitch * m + 32, align=1) + 7
    case.b_scale_addr = alloc.take(case.b_scale_pitch * n + 32, align=1) + 11
    index_addr = alloc.take(index_pitch * n)
    case.out_addr = alloc.take(case.out_pitch * m)

    for row in range(m):
        spm.image.write(case.a_addr + row * case.a_pitch, fm.pack_elements(fmt_a, a_codes[row]))
        spm.image.write(case.a_scale_addr + row * case.a_scale_pitch, bytes(int(s) for s in a_scales[row]))
    for col in range(n):
        spm.image.write(case.b_addr + col * case.b_pitch, fm.pack_elements(fmt_b, values[col]))
        spm.image.write(case.b_scale_addr + col * case.b_scale_pitch, bytes(int(s) for s in b_scales[col]))
        words = b"".join(int(w).to_bytes(4, "little") for w in index_words[col])
        spm.image.write(index_addr + col * index_pitch, words)

    descriptor = case.descriptor()
    descriptor.sparse = 1
    descriptor.idx_addr_lo = index_addr & 0xFFF
    descriptor.idx_addr_hi = index_addr >> 12
    descriptor.idx_pitch_lo = index_pitch & 0xFFF
    descriptor.idx_pitch_hi = index_pitch >> 12

    # Elements of A past K and stored values at or past K are zero
    a_zeroed = a_codes.copy()
    a_zeroed[:, k:] = 0
    kept = zero_past(values, index_words, blocks, fmt_b,
                     lambda block, slot, word: value_position(block, slot, word) < k)

    rows, cols = ROWS_COLS
    tiles = []
    for stripe in range(-(-m // rows)):
        for col_tile in range(-(-n // cols)):
            a_rows = []
            for i in range(rows):
                row = stripe * rows + i
                valid = [row < m] * blocks
                a_rows.append((a_zeroed[min(row, m - 1)], a_scales[min(row, m - 1)], valid))
            b_cols = []
            for j in range(cols):
                col = col_tile * cols + j
                c = min(col, n - 1)
                b_cols.append((kept[c].reshape(blocks, 16), index_words[c], b_scales[c], col < n))
            tiles.append(expected_steps(fmt_a, fmt_b, a_rows, b_cols, blocks))

    # The dense GEMM on the decompressed B gives the results
    case.a_codes = a_codes
    case.a_scales = a_scales
    case.b_codes = decompress(kept, index_words, blocks) if distinct else None
    case.b_scales = b_scales
    return descriptor, tiles, case


def sparse_conv(spm, alloc, rng, case):
    """Place a CONV with compressed weights, every tap's blocks back to back,
    and return its descriptor and the expected stream of every tile."""
    gemm = place_conv(spm, case, alloc, rng)
    cb = case.cblocks
    blocks = case.taps * cb
    values, index_words = compress(rng, case.fmt_b, case.c_out, blocks, True)
    w_scales = rng.integers(118, 136, size=(case.c_out, blocks), dtype=np.uint32)
    row_bytes = 32 * (-(-blocks * compressed_bytes(case.fmt_b) // 32))
    case.w_pitch = row_bytes + 32
    case.w_scale_pitch = blocks + 2
    index_pitch = 32 * (-(-4 * blocks // 32))
    case.w_addr = alloc.take(case.w_pitch * case.c_out)
    case.w_scale_addr = alloc.take(case.w_scale_pitch * case.c_out + 32, align=1) + 5
    index_addr = alloc.take(index_pitch * case.c_out)
    for col in range(case.c_out):
        spm.image.write(case.w_addr + col * case.w_pitch, fm.pack_elements(case.fmt_b, values[col]))
        spm.image.write(case.w_scale_addr + col * case.w_scale_pitch, bytes(int(s) for s in w_scales[col]))
        words = b"".join(int(w).to_bytes(4, "little") for w in index_words[col])
        spm.image.write(index_addr + col * index_pitch, words)

    descriptor = case.descriptor()
    descriptor.sparse = 1
    descriptor.idx_addr_lo = index_addr & 0xFFF
    descriptor.idx_addr_hi = index_addr >> 12
    descriptor.idx_pitch_lo = index_pitch & 0xFFF
    descriptor.idx_pitch_hi = index_pitch >> 12

    # Stored values past C in a tap's last block are zero
    tail = case.c_in - 32 * (cb - 1)
    kept = zero_past(values, index_words, blocks, case.fmt_b,
                     lambda block, slot, word: block % cb != cb - 1 or value_position(0, slot, word) < tail)

    # A taps outside the input read nothing and give zero blocks and scales
    rows, cols = ROWS_COLS
    tiles = []
    for stripe in range(-(-case.m // rows)):
        for col_tile in range(-(-case.n // cols)):
            a_rows = []
            for i in range(rows):
                pixel = stripe * rows + i
                valid = []
                if pixel < case.m:
                    oy, ox = divmod(pixel, case.out_w)
                    for ky in range(case.kernel_h):
                        for kx in range(case.kernel_w):
                            iy = oy * case.stride - case.pad + ky
                            ix = ox * case.stride - case.pad + kx
                            inside = 0 <= iy < case.in_h and 0 <= ix < case.in_w
                            valid += [inside] * cb
                else:
                    valid = [False] * blocks
                p = min(pixel, case.m - 1)
                a_rows.append((gemm.a_codes[p], gemm.a_scales[p], valid))
            b_cols = []
            for j in range(cols):
                col = col_tile * cols + j
                c = min(col, case.n - 1)
                b_cols.append((kept[c].reshape(blocks, 16), index_words[c], w_scales[c], col < case.n))
            tiles.append(expected_steps(case.fmt_a, case.fmt_b, a_rows, b_cols, blocks))

    # The dense GEMM on the decompressed weights gives the results
    gemm.b_codes = decompress(kept, index_words, blocks)
    gemm.b_scales = w_scales
    return descriptor, tiles, gemm



async def run_streams(dut, engine, jobs, label):
    """Issue the jobs back to back and compare every tile's K-steps."""
    rows, cols = dims(dut)
    monitor = StepMonitor(dut, rows, cols)
    cocotb.start_soon(monitor.run())
    first = len(engine.done)
    dut._log.info("%s: issuing %d descriptors", label, len(jobs))
    for index, (descriptor, _, _) in enumerate(jobs):
        await engine.issue(first + index, descriptor)
    await engine.wait_done(first + len(jobs), 400000)
    await engine.wait_idle(400)
    want = [tile for _, tiles, _ in jobs for tile in tiles]
    assert len(monitor.tiles) == len(want), f"{label}: {len(monitor.tiles)} tiles, expected {len(want)}"
    for number, ((sparse, got), expected) in enumerate(zip(monitor.tiles, want)):
        if isinstance(expected, int):
            # A dense tile between sparse ones: its steps are checked by the
            # functional tests, here only its mode and length
            assert sparse == 0, f"{label}: dense tile {number} marked sparse"
            assert len(got) == expected, f"{label}: dense tile {number} has {len(got)} K-steps, expected {expected}"
            continue
        assert sparse == 1, f"{label}: tile {number} not marked sparse"
        compare_tile(got, expected, f"{label} tile {number}")
    dut._log.info("%s: %d tiles, %d K-steps match the compressed layout", label, len(want),
                  sum(len(tile) for tile in want if not isinstance(tile, int)))

    # Results against the model's dense GEMM on the decompressed B
    checked = 0
    for number, (_, _, case) in enumerate(jobs):
        if case is None or case.b_codes is None:
            continue
        expected = case.expected if hasattr(case, "expected") else expected_from_codes(case)
        got = read_c(engine.spm, case)
        bad = np.argwhere(got != expected)
        if bad.size:
            row, col = bad[0]
            raise AssertionError(f"{label} job {number}: {len(bad)} of {case.m * case.n} results differ, first "
                                 f"C[{row}][{col}] = {got[row, col]:#010x}, expected {expected[row, col]:#010x}")
        checked += case.m * case.n
    dut._log.info("%s: %d results match the model's dense result on the decompressed B", label, checked)


def dense_gemm(spm, alloc, rng, fmt_a, fmt_b, m, n, k):
    """Place a dense GEMM and return its descriptor and each tile's K-step count."""
    case = GemmCase(fmt_a, fmt_b, m, n, k)
    place_gemm(spm, case, alloc, rng)
    case.expected = expected_c(spm, case)
    rows, cols = ROWS_COLS
    tiles = -(-m // rows) * -(-n // cols)
    return case.descriptor(), [case.blocks * steps_per_block(fmt_a, fmt_b)] * tiles, case


async def start(dut, seed):
    global ROWS_COLS
    rows, cols = dims(dut)
    ROWS_COLS = (rows, cols)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=seed)
    return engine


@cocotb.test()
async def sparse_gemm_streams(dut):
    """Sparse GEMMs in every B format, MXINT8 and E2M1 against E2M1, with K
    tails and dense GEMMs between them, against the compressed layout at the
    grid boundary."""
    engine = await start(dut, SEED)
    rng = np.random.default_rng(SEED)
    alloc = Allocator()
    rows, cols = ROWS_COLS
    pairs = [(fm.FMT_E4M3, fm.FMT_E4M3), (fm.FMT_E5M2, fm.FMT_E3M2), (fm.FMT_E4M3, fm.FMT_E2M3),
             (fm.FMT_E2M3, fm.FMT_E2M1), (fm.FMT_E2M1, fm.FMT_E2M1), (fm.FMT_MXINT8, fm.FMT_MXINT8),
             (fm.FMT_E3M2, fm.FMT_E5M2)]
    jobs = []
    for index, (fmt_a, fmt_b) in enumerate(pairs):
        k = (70, 96, 33, 129, 64, 45, 250)[index]
        m = rows + 1 + index % 3
        n = cols + 1 + index % 4
        jobs.append(sparse_gemm(engine.spm, alloc, rng, fmt_a, fmt_b, m, n, k, distinct=index != 2))
        # Dense descriptors between sparse ones change the mode between tiles
        if index % 3 == 1:
            jobs.append(dense_gemm(engine.spm, alloc, rng, fmt_a, fmt_b, m, n, k))
    await run_streams(dut, engine, jobs, "sparse gemm")


@cocotb.test()
async def sparse_conv_streams(dut):
    """Sparse CONVs whose compressed taps straddle words, with C tails, MXFP6
    weights at C = 128 and MXFP8 weights at C = 32 and 96."""
    engine = await start(dut, SEED + 1)
    rng = np.random.default_rng(SEED + 1)
    alloc = Allocator()
    cases = [
        ConvCase(fm.FMT_E4M3, fm.FMT_E2M3, c_in=45, in_h=5, in_w=6, c_out=11, kernel_h=3, kernel_w=3,
                 stride=1, pad=1),
        ConvCase(fm.FMT_E2M1, fm.FMT_E2M1, c_in=70, in_h=6, in_w=5, c_out=9, kernel_h=2, kernel_w=3,
                 stride=2, pad=1),
        ConvCase(fm.FMT_MXINT8, fm.FMT_MXINT8, c_in=20, in_h=4, in_w=4, c_out=8, kernel_h=3, kernel_w=3,
                 stride=1, pad=1),
        ConvCase(fm.FMT_E4M3, fm.FMT_E3M2, c_in=128, in_h=4, in_w=5, c_out=9, kernel_h=3, kernel_w=3,
                 stride=1, pad=1),
        ConvCase(fm.FMT_E5M2, fm.FMT_E4M3, c_in=32, in_h=5, in_w=5, c_out=8, kernel_h=3, kernel_w=3,
                 stride=2, pad=1),
        ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, c_in=96, in_h=3, in_w=4, c_out=10, kernel_h=2, kernel_w=2,
                 stride=1, pad=0),
    ]
    jobs = [sparse_conv(engine.spm, alloc, rng, case) for case in cases]
    await run_streams(dut, engine, jobs, "sparse conv")


@cocotb.test()
async def sparse_conv_wide_cout(dut):
    """Sparse CONVs past 32 output channels, whose later column tiles read every
    input block with the pixel's own scales."""
    engine = await start(dut, SEED + 6)
    rng = np.random.default_rng(SEED + 6)
    alloc = Allocator()
    cases = [
        ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, c_in=32, in_h=4, in_w=4, c_out=40, kernel_h=3, kernel_w=3,
                 stride=1, pad=1),
        ConvCase(fm.FMT_E2M1, fm.FMT_E2M1, c_in=64, in_h=5, in_w=4, c_out=48, kernel_h=2, kernel_w=2,
                 stride=2, pad=0),
        ConvCase(fm.FMT_MXINT8, fm.FMT_MXINT8, c_in=128, in_h=3, in_w=3, c_out=64, kernel_h=1, kernel_w=1,
                 stride=1, pad=0),
    ]
    jobs = [sparse_conv(engine.spm, alloc, rng, case) for case in cases]
    await run_streams(dut, engine, jobs, "sparse conv past 32 channels")


# Busy fractions of the sparse peak that the specification's targets name
SPARSE_TARGETS = {fm.FMT_E4M3: 0.90, fm.FMT_MXINT8: 0.95}


async def measure_sparse(dut, engine, fmt, k, banks, label):
    """Run one long sparse GEMM of 2 by 2 tiles alone and log its rate."""
    rows, cols = engine.rows, engine.cols
    await engine.wait_idle(1000)
    engine.spm.stall = 0.0
    engine.spm.read_jitter = engine.spm.write_jitter = 0
    engine.spm.banks = banks
    rng = np.random.default_rng(SEED + k)
    descriptor, tiles, _ = sparse_gemm(engine.spm, Allocator(), rng, fmt, fmt, 2 * rows, 2 * cols, k, slack=0)
    engine.steps = 0
    engine.first_step = None
    start = engine.cycle
    index = len(engine.done)
    await engine.issue(index, descriptor)
    await engine.wait_done(index + 1, 400000)
    total = engine.done[index][2] - start
    span = engine.last_step - engine.first_step + 1
    steps_ideal = sum(len(tile) for tile in tiles)
    busy = engine.steps / span
    dense_macs = 4 * rows * cols * k / total
    dut._log.info("SPARSE RATE %s: K=%d, %d K-steps (ideal %d) in %d cycles from first to last step, busy %.3f, "
                  "%.0f dense MACs per cycle from issue to done", label, k, engine.steps, steps_ideal, span, busy,
                  dense_macs)
    assert engine.steps == steps_ideal, "K-step count differs from the tile walk"
    return busy


@cocotb.test()
async def sparse_rate(dut):
    """Long sparse GEMMs at the natural A pitch, with ideal ports and with
    the 32-bank model."""
    engine = await start(dut, SEED + 2)
    results = []
    for fmt, k, name in ((fm.FMT_E4M3, 1024, "E4M3"), (fm.FMT_MXINT8, 512, "MXINT8")):
        for banks in (False, True):
            label = f"{name} {'banks' if banks else 'ideal'}"
            results.append((fmt, label, await measure_sparse(dut, engine, fmt, k, banks, label)))
    for fmt, label, busy in results:
        assert busy >= SPARSE_TARGETS[fmt], f"{label}: busy {busy:.3f} of the sparse peak"


# Busy fractions that the specification requires of M = N = 64 at 16 by 8
# with the 32 banks, by format and K, in both acc modes. Other runs are logged.
SPARSE_BANK_TARGETS = {(fm.FMT_E4M3, 1024): 0.90, (fm.FMT_MXINT8, 1024): 0.95}

SPARSE_BANK_RUNS = (
    (fm.FMT_E4M3, 1024, True),
    (fm.FMT_E4M3, 512, True),
    (fm.FMT_E4M3, 512, False),
)
SPARSE_BANK_RUNS_MXINT8 = ((fm.FMT_MXINT8, 1024, True),)


def engine_port_figures(spm):
    """Grants, mean and longest bank wait and aged grants of each reload and drain port."""
    out = []
    for port in spm.engine_ports:
        mean = port.bank_wait / port.bank_grants if port.bank_grants else 0.0
        out.append(f"{port.name} {port.bank_grants} grants, wait {mean:.1f} mean {port.longest_wait} most, "
                   f"{port.aged_grants} aged")
    return "; ".join(out)


def joined_reads(spm):
    return sum(port.joined for port in spm.operand_ports)


async def measure_sparse_gemm(dut, engine, fmt, k, acc, banks, label):
    """Run one sparse GEMM of M = N = 64 alone, check C against the model's
    dense result on the decompressed B and return its busy fraction."""
    await engine.wait_idle(1000)
    spm = engine.spm
    spm.stall = 0.0
    spm.read_jitter = spm.write_jitter = 0
    spm.banks = banks
    reset_bank_figures(spm)
    rng = np.random.default_rng(SEED + k + acc)
    descriptor, tiles, case = sparse_gemm(spm, Allocator(), rng, fmt, fmt, 64, 64, k, slack=0, acc=acc)
    init = read_c(spm, case) if acc else None
    expected = expected_from_codes(case, init)
    dut._log.info("%s: %d tiles of %d K-steps, A pitch %d B, C pitch %d B", label, len(tiles), len(tiles[0]),
                  case.a_pitch, case.out_pitch)

    # Issue alone and count K-steps from the first to the last
    engine.steps = 0
    engine.first_step = None
    start = engine.cycle
    index = len(engine.done)
    await engine.issue(index, descriptor)
    await engine.wait_done(index + 1, 400000)
    total = engine.done[index][2] - start
    span = engine.last_step - engine.first_step + 1
    steps_ideal = sum(len(tile) for tile in tiles)
    busy = engine.steps / span
    dense_macs = case.macs() / total
    dut._log.info("SPARSE RATE %s: K=%d, %d K-steps (ideal %d) in %d cycles from first to last step, busy %.3f, "
                  "%d cycles and %.0f dense MACs per cycle from issue to done", label, k, engine.steps, steps_ideal,
                  span, busy, total, dense_macs)
    if banks:
        dut._log.info("%s engine ports: %s", label, engine_port_figures(spm))
        dut._log.info("%s: %d joined reads", label, joined_reads(spm))
    assert engine.steps == steps_ideal, f"{label}: K-step count differs from the tile walk"

    # Results against the model's dense GEMM on the decompressed B
    got = read_c(spm, case)
    bad = np.argwhere(got != expected)
    if bad.size:
        row, col = bad[0]
        raise AssertionError(f"{label}: {len(bad)} of {case.m * case.n} results differ, first C[{row}][{col}] = "
                             f"{got[row, col]:#010x}, expected {expected[row, col]:#010x}")
    dut._log.info("%s: %d results match the model's dense result on the decompressed B", label, case.m * case.n)
    return busy


async def bank_rate_runs(dut, runs):
    """Run sparse GEMMs of M = N = 64 in both acc modes, each checked against
    the model as it ends, then judge the rates that the specification names."""
    assert dims(dut) == (16, 8), "the sparse rate requirements are stated at 16 by 8"
    engine = await start(dut, SEED + 5)
    names = {fm.FMT_E4M3: "E4M3", fm.FMT_MXINT8: "MXINT8"}
    results = []
    for fmt, k, banks in runs:
        for acc in (0, 1):
            label = f"{names[fmt]} K={k} acc={'load' if acc else 'zero'} {'banks' if banks else 'ideal'}"
            busy = await measure_sparse_gemm(dut, engine, fmt, k, acc, banks, label)
            results.append((fmt, k, banks, label, busy))
    engine.spm.banks = False

    # Judge the rates once every result has matched the model
    missed = []
    for fmt, k, banks, label, busy in results:
        target = SPARSE_BANK_TARGETS.get((fmt, k)) if banks else None
        if not target:
            dut._log.info("SPARSE RATE SUMMARY %s: busy %.3f, no requirement", label, busy)
        elif busy < target:
            missed.append(f"{label} busy {busy:.3f} < {target:.2f}")
        else:
            dut._log.info("RATE MET: %s busy %.3f >= %.2f", label, busy, target)
    assert not missed, "RATE MISS: " + "; ".join(missed)


@cocotb.test()
async def sparse_bank_rate(dut):
    """Sparse E4M3 GEMMs of M = N = 64 with A rows at their natural pitch
    against the 32-bank model, whose reload and drain ports contend with the
    operand lanes, with acc=zero and acc=load."""
    await bank_rate_runs(dut, SPARSE_BANK_RUNS)


@cocotb.test()
async def mxint8_bank_rate(dut):
    """Sparse MXINT8 GEMMs of M = N = 64, K = 1,024, against the 32-bank
    model, with acc=zero and acc=load."""
    await bank_rate_runs(dut, SPARSE_BANK_RUNS_MXINT8)


@cocotb.test()
async def sparse_abort(dut):
    """Abort a sparse GEMM while its values, indices and scales are in
    flight, then run sparse GEMMs cleanly."""
    engine = await start(dut, SEED + 3)
    rng = np.random.default_rng(SEED + 3)
    alloc = Allocator()
    rows, cols = ROWS_COLS
    descriptor, _, _ = sparse_gemm(engine.spm, alloc, rng, fm.FMT_E4M3, fm.FMT_E3M2, 4 * rows, 4 * cols, 512)
    await engine.issue(0, descriptor)
    await ClockCycles(dut.clk, 120)
    assert engine.steps > 0, "abort came before the first K-step"
    dut.abort.value = 1
    await RisingEdge(dut.clk)
    await engine.wait_idle(5000)
    await ClockCycles(dut.clk, 5)
    await ReadOnly()
    assert int(dut.idle.value) == 1, "idle dropped while abort is held"
    assert len(engine.done) == 0, "done reported for an aborted GEMM"
    await RisingEdge(dut.clk)
    dut.abort.value = 0
    dut._log.info("sparse abort: engine idle with the abort held")

    jobs = [sparse_gemm(engine.spm, alloc, rng, fm.FMT_MXINT8, fm.FMT_MXINT8, rows + 3, cols + 2, 77),
            sparse_gemm(engine.spm, alloc, rng, fm.FMT_E2M3, fm.FMT_E2M1, rows, cols + 1, 100)]
    await run_streams(dut, engine, jobs, "after abort")


# Speedup of a sparse 3x3 MXFP8 CONV with C = 128 over the dense one, as the
# specification's target names it
CONV_SPEEDUP_TARGET = 1.6


async def time_job(engine, descriptor):
    """Cycles from issue to done of one descriptor run alone."""
    await engine.wait_idle(1000)
    engine.steps = 0
    engine.first_step = None
    start = engine.cycle
    index = len(engine.done)
    await engine.issue(index, descriptor)
    await engine.wait_done(index + 1, 400000)
    assert not engine.done[index][1], "done reported an error"
    return engine.done[index][2] - start


def dense_twin(spm, alloc, case, gemm):
    """The descriptor and result layout of a sparse CONV run dense: the same
    input, the decompressed weights stored dense and a C range of its own."""
    dense = dataclasses.replace(case)
    cb = case.cblocks
    tap_bytes = 32 * (-(-cb * conv_block_bytes(case.fmt_b) // 32))
    dense.w_pitch = case.taps * tap_bytes
    dense.w_scale_pitch = case.taps * cb
    dense.w_addr = alloc.take(dense.w_pitch * case.c_out)
    dense.w_scale_addr = alloc.take(dense.w_scale_pitch * case.c_out, align=1)
    dense.out_addr = alloc.take(case.out_pitch * case.m)
    for col in range(case.c_out):
        for tap in range(case.taps):
            codes = gemm.b_codes[col, 32 * cb * tap : 32 * cb * (tap + 1)]
            spm.image.write(dense.w_addr + col * dense.w_pitch + tap * tap_bytes, fm.pack_elements(case.fmt_b, codes))
        spm.image.write(dense.w_scale_addr + col * dense.w_scale_pitch, bytes(int(s) for s in gemm.b_scales[col]))
    results = dataclasses.replace(gemm)
    results.out_addr = dense.out_addr
    return dense.descriptor(), results


def check_results(dut, spm, gemm, expected, label):
    got = read_c(spm, gemm)
    bad = np.argwhere(got != expected)
    if bad.size:
        row, col = bad[0]
        raise AssertionError(f"{label}: {len(bad)} of {gemm.m * gemm.n} results differ, first C[{row}][{col}] = "
                             f"{got[row, col]:#010x}, expected {expected[row, col]:#010x}")
    dut._log.info("%s: %d results match the model", label, gemm.m * gemm.n)


@cocotb.test()
async def sparse_conv_speedup(dut):
    """A 3x3 E4M3 CONV with C = 128, 16 by 16 output pixels and 64 output
    channels, dense and sparse on the same input and decompressed weights,
    against the 32-bank model with packed input scales."""
    assert dims(dut) == (16, 8), "the sparse CONV speedup is stated at 16 by 8"
    engine = await start(dut, SEED + 4)
    spm = engine.spm
    spm.stall = 0.0
    spm.read_jitter = spm.write_jitter = 0
    spm.banks = True
    reset_bank_figures(spm)
    model = "banks with joined reads" if spm.joins else "banks without joined reads"
    rng = np.random.default_rng(SEED + 4)
    alloc = Allocator()
    case = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, c_in=128, in_h=16, in_w=16, c_out=64, kernel_h=3, kernel_w=3,
                    stride=1, pad=1)
    sparse_descriptor, tiles, gemm = sparse_conv(spm, alloc, rng, case)
    assert (case.out_h, case.out_w, case.ifm_scale_pitch) == (16, 16, 4), "not the stated CONV with packed scales"
    dense_descriptor, dense_gemm = dense_twin(spm, alloc, case, gemm)
    expected = expected_from_codes(gemm)
    label = f"SPARSE CONV 3x3 C=128 E4M3 16x16 c_out=64 {model}"

    # Run both, then check every result before the speedup is judged
    dense = await time_job(engine, dense_descriptor)
    dense_steps = engine.steps
    dut._log.info("%s: dense %d cycles from issue to done, %d K-steps, %s", label, dense, dense_steps,
                  bank_wait_figures(spm))
    reset_bank_figures(spm)
    sparse = await time_job(engine, sparse_descriptor)
    sparse_steps = engine.steps
    dut._log.info("%s: sparse %d cycles from issue to done, %d K-steps, %s", label, sparse, sparse_steps,
                  bank_wait_figures(spm))
    spm.banks = False
    check_results(dut, spm, dense_gemm, expected, f"{label} dense")
    check_results(dut, spm, gemm, expected, f"{label} sparse")
    assert dense_steps == 2 * sum(len(tile) for tile in tiles), f"{label}: dense K-step count differs from the walk"
    assert sparse_steps == sum(len(tile) for tile in tiles), f"{label}: sparse K-step count differs from the walk"

    # Judge the speedup
    figure = f"{label} speedup {dense / sparse:.3f} ({dense} dense, {sparse} sparse cycles)"
    assert dense / sparse >= CONV_SPEEDUP_TARGET, f"RATE MISS: {figure} < {CONV_SPEEDUP_TARGET}"
    dut._log.info("RATE MET: %s >= %s", figure, CONV_SPEEDUP_TARGET)

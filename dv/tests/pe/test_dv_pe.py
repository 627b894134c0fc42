"""PE results against the reference model, bit for bit, for every format pair."""

import os
import random
from collections import deque
from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from checks import accuracy
from model import formats as fm
from model import pe as pe_model

TRAINING = os.environ.get("PE_TRAINING", "1") == "1"

FP_FORMATS = (fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1)
DW_LANES = 8
DONE_LATENCY = 8
SUM_LATENCY = 3
NAMES = fm.FORMAT_NAMES


def legal_pairs():
    pairs = [(fa, fb) for fa in FP_FORMATS for fb in FP_FORMATS]
    pairs.append((fm.FMT_MXINT8, fm.FMT_MXINT8))
    if TRAINING:
        pairs.append((fm.FMT_BF16, fm.FMT_BF16))
    return pairs


def dw_formats():
    formats = list(FP_FORMATS) + [fm.FMT_MXINT8]
    if TRAINING:
        formats.append(fm.FMT_BF16)
    return formats


# Operand generation


def special_codes(fmt):
    """Codes that are NaN or Inf in a format."""
    if fmt == fm.FMT_E5M2:
        return [c for c in range(256) if (c & 0x7C) == 0x7C]
    if fmt == fm.FMT_E4M3:
        return [0x7F, 0xFF]
    if fmt == fm.FMT_BF16:
        return [0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x7F81]
    return []


def random_codes(rng, fmt, count, exp_spread=None):
    """Finite element codes; BF16 exponents stay near 1.0 unless spread is given."""
    if fmt == fm.FMT_BF16:
        spread = exp_spread if exp_spread is not None else 20
        sign = rng.integers(0, 2, count)
        exp = np.clip(127 + rng.integers(-spread, spread + 1, count), 0, 254)
        man = rng.integers(0, 128, count)
        return (sign << 15) | (exp << 7) | man
    bits = fm.element_bits(fmt)
    bad = set(special_codes(fmt))
    codes = rng.integers(0, 1 << bits, count)
    for index in np.nonzero([c in bad for c in codes])[0]:
        codes[index] = 0
    return codes


def random_scales(rng, count, low=117, high=137):
    return rng.integers(low, high + 1, count)


@dataclass
class Tile:
    """One output: operands, scales and the initial value of phase 0."""

    fmt_a: int
    fmt_b: int
    a_codes: np.ndarray
    b_codes: np.ndarray
    a_scales: np.ndarray
    b_scales: np.ndarray
    init: int = None
    depthwise: bool = False
    label: str = ""
    b_index: np.ndarray = None

    @property
    def sparse(self):
        return self.b_index is not None

    def steps_per_block(self):
        if self.sparse:
            return 4 if self.fmt_a == fm.FMT_MXINT8 else 1
        if self.depthwise or self.fmt_a == fm.FMT_BF16:
            return 1
        if self.fmt_a == fm.FMT_MXINT8:
            return 8
        if self.fmt_a == fm.FMT_E2M1 and self.fmt_b == fm.FMT_E2M1:
            return 1
        return 2

    def block_size(self):
        if self.depthwise:
            return DW_LANES
        return 4 if self.fmt_a == fm.FMT_BF16 else fm.MX_BLOCK

    def blocks(self):
        return len(self.a_codes) // self.block_size()


def make_tile(rng, fmt_a, fmt_b, blocks, init=None, scale_range=(117, 137), label=""):
    size = 4 if fmt_a == fm.FMT_BF16 else fm.MX_BLOCK
    k = blocks * size
    a_codes = random_codes(rng, fmt_a, k)
    b_codes = random_codes(rng, fmt_b, k)
    a_scales = random_scales(rng, blocks, *scale_range)
    b_scales = random_scales(rng, blocks, *scale_range)
    return Tile(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, init, label=label)


def make_dw_tile(rng, fmt, taps, init=None, scale_range=(117, 137), label=""):
    a_codes = random_codes(rng, fmt, taps * DW_LANES)
    b_codes = random_codes(rng, fmt, taps * DW_LANES)
    a_scales = random_scales(rng, taps, *scale_range)
    b_scales = random_scales(rng, taps, *scale_range)
    return Tile(fmt, fmt, a_codes, b_codes, a_scales, b_scales, init, depthwise=True, label=label)


# Expected values


def expected(tile, column):
    """(result bits, phase0 bits, phase1 bits) from the reference model."""
    if tile.sparse:
        return sparse_expected(tile)
    if tile.depthwise:
        a = tile.a_codes.reshape(-1, DW_LANES)[:, column]
        b = tile.b_codes.reshape(-1, DW_LANES)[:, column]
        values = pe_model.depthwise_values(tile.fmt_a, tile.fmt_b, a, b, tile.a_scales, tile.b_scales)
        bits, phases = pe_model.accumulate(values[None], tile.init)
        return int(bits[0]), int(phases[0][0]), int(phases[0][1])
    out = pe_model.dot(
        tile.fmt_a,
        tile.fmt_b,
        tile.a_codes[None],
        tile.b_codes[None],
        tile.a_scales[None],
        tile.b_scales[None],
        tile.init,
    )
    return int(out.bits[0]), int(out.phases[0][0]), int(out.phases[0][1])


def dequantized(tile, column):
    """Element values with their scales, as float64 rows for the bound check."""
    if tile.sparse:
        a_codes, b_codes = stored_products(tile)
        a = fm.decode_elements(tile.fmt_a, a_codes) * np.repeat(fm.decode_scales(tile.a_scales), fm.MX_BLOCK)
        b = fm.decode_elements(tile.fmt_b, b_codes) * np.repeat(fm.decode_scales(tile.b_scales), fm.MX_BLOCK)
        return a[None], b[None]
    if tile.depthwise:
        a = fm.decode_elements(tile.fmt_a, tile.a_codes.reshape(-1, DW_LANES)[:, column])
        b = fm.decode_elements(tile.fmt_b, tile.b_codes.reshape(-1, DW_LANES)[:, column])
        per_product = 1
    else:
        a = fm.decode_elements(tile.fmt_a, tile.a_codes)
        b = fm.decode_elements(tile.fmt_b, tile.b_codes)
        per_product = tile.block_size()
    if tile.fmt_a != fm.FMT_BF16:
        a = a * np.repeat(fm.decode_scales(tile.a_scales), per_product)
        b = b * np.repeat(fm.decode_scales(tile.b_scales), per_product)
    return a[None], b[None]


# Step streams


def pack(fmt, codes):
    width = fm.element_bits(fmt)
    word = 0
    for index, code in enumerate(codes):
        word |= (int(code) & ((1 << width) - 1)) << (index * width)
    return word


def random_bits(rng, width):
    value = 0
    for _ in range((width + 31) // 32):
        value = (value << 32) | int(rng.integers(0, 1 << 32))
    return value & ((1 << width) - 1)


def tile_steps(tile, rng):
    """Blocks of a tile, each a list of step dictionaries."""
    if tile.sparse:
        return sparse_tile_steps(tile, rng)
    blocks = []
    steps = tile.steps_per_block()
    size = tile.block_size()
    per_step = size // steps
    for block in range(tile.blocks()):
        block_steps = []
        for index in range(steps):
            start = block * size + index * per_step
            first = index == 0
            last = index == steps - 1
            tile_first = first and block == 0
            block_steps.append(
                dict(
                    step_valid=1,
                    step_fmt_a=tile.fmt_a,
                    step_fmt_b=tile.fmt_b,
                    step_depthwise=int(tile.depthwise),
                    step_acc_load=int(tile.init is not None) if tile_first else int(rng.random() < 0.5),
                    step_block_first=int(first),
                    step_block_last=int(last),
                    step_tile_first=int(tile_first),
                    step_tile_last=int(last and block == tile.blocks() - 1),
                    a_elems=pack(tile.fmt_a, tile.a_codes[start : start + per_step]),
                    b_elems=pack(tile.fmt_b, tile.b_codes[start : start + per_step]),
                    a_scale=int(tile.a_scales[block]),
                    b_scale=int(tile.b_scales[block]),
                    # A dense step must ignore these
                    step_sparse=0,
                    a_elems_hi=random_bits(rng, 128),
                    a_special=random_bits(rng, 32),
                    b_index=random_bits(rng, 32),
                )
            )
        blocks.append(block_steps)
    return blocks


# Sparse tiles: a_codes hold 32 positions per block, b_codes the 16 stored
# values per block and b_index the index of each stored value

SPARSE_VALUES = 16
GROUP = 4


def sparse_pairs():
    return [pair for pair in legal_pairs() if pair[0] != fm.FMT_BF16]


def sparse_indices(rng, groups, equal_chance):
    """Two indices per group, different unless drawn equal at equal_chance."""
    index = np.zeros(2 * groups, dtype=np.int64)
    for group in range(groups):
        if rng.random() < equal_chance:
            index[2 * group : 2 * group + 2] = rng.integers(0, GROUP)
        else:
            index[2 * group : 2 * group + 2] = rng.choice(GROUP, size=2, replace=False)
    return index


def make_sparse_tile(rng, fmt_a, fmt_b, blocks, init=None, equal_chance=0.0, label=""):
    a_codes = random_codes(rng, fmt_a, blocks * fm.MX_BLOCK)
    b_codes = random_codes(rng, fmt_b, blocks * SPARSE_VALUES)
    b_index = sparse_indices(rng, blocks * SPARSE_VALUES // 2, equal_chance)
    a_scales = random_scales(rng, blocks)
    b_scales = random_scales(rng, blocks)
    return Tile(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, init, label=label, b_index=b_index)


def selected_positions(tile):
    """A position of every stored value."""
    value = np.arange(len(tile.b_index))
    block = value // SPARSE_VALUES
    group = (value % SPARSE_VALUES) // 2
    return block * fm.MX_BLOCK + GROUP * group + tile.b_index


def distinct_indices(tile):
    return bool(np.all(tile.b_index[0::2] != tile.b_index[1::2]))


def decompressed(tile):
    """Dense B that holds every stored value at its position and +0 elsewhere."""
    dense = np.zeros(len(tile.a_codes), dtype=np.int64)
    dense[selected_positions(tile)] = tile.b_codes
    return dense


def stored_products(tile):
    """Operands of the stored products as dense blocks: 16 products, then 16 of +0 x +0."""
    blocks = tile.blocks()
    a_codes = np.zeros((blocks, fm.MX_BLOCK), dtype=np.int64)
    b_codes = np.zeros((blocks, fm.MX_BLOCK), dtype=np.int64)
    a_codes[:, :SPARSE_VALUES] = tile.a_codes[selected_positions(tile)].reshape(blocks, SPARSE_VALUES)
    b_codes[:, :SPARSE_VALUES] = tile.b_codes.reshape(blocks, SPARSE_VALUES)
    return a_codes.reshape(-1), b_codes.reshape(-1)


def unselected_special(tile):
    """Blocks with a NaN or Inf A element at a position that no stored value selects."""
    special = np.array([int(code) in set(special_codes(tile.fmt_a)) for code in tile.a_codes])
    unselected = np.ones(len(tile.a_codes), dtype=bool)
    unselected[selected_positions(tile)] = False
    return (special & unselected).reshape(tile.blocks(), fm.MX_BLOCK).any(axis=-1)


def sparse_expected(tile):
    """The block-sum rules over the stored products, from the model's dense block value of
    those products with zero products added, and NaN for a special element at an unselected
    position. With different indices in every group this must equal the model's dense result
    on the decompressed B, which is checked here as well."""
    a_codes, b_codes = stored_products(tile)
    values = pe_model.block_values(tile.fmt_a, tile.fmt_b, a_codes[None], b_codes[None],
                                   tile.a_scales[None], tile.b_scales[None])
    values = np.where(unselected_special(tile)[None], np.nan, values)
    bits, phases = pe_model.accumulate(values, tile.init)
    want = (int(bits[0]), int(phases[0][0]), int(phases[0][1]))
    if distinct_indices(tile):
        dense = pe_model.dot(tile.fmt_a, tile.fmt_b, tile.a_codes[None], decompressed(tile)[None],
                             tile.a_scales[None], tile.b_scales[None], tile.init)
        dense_want = (int(dense.bits[0]), int(dense.phases[0][0]), int(dense.phases[0][1]))
        assert want == dense_want, f"{tile.label}: stored products {want}, decompressed B {dense_want}"
    return want


def dense_twin(tile, label):
    """The dense tile of the decompressed B."""
    return Tile(tile.fmt_a, tile.fmt_b, tile.a_codes.copy(), decompressed(tile), tile.a_scales,
                tile.b_scales, tile.init, label=label)


def sparse_tile_steps(tile, rng):
    """One step per block for MX floating-point pairs, four for MXINT8."""
    blocks = []
    pair_2x2 = tile.fmt_a == fm.FMT_E2M1 and tile.fmt_b == fm.FMT_E2M1
    bad = set(special_codes(tile.fmt_a))
    steps = tile.steps_per_block()
    positions = fm.MX_BLOCK // steps
    values = SPARSE_VALUES // steps
    half = positions // 2
    for block in range(tile.blocks()):
        block_steps = []
        for index in range(steps):
            a = tile.a_codes[block * fm.MX_BLOCK + index * positions :][:positions]
            stored = tile.b_codes[block * SPARSE_VALUES + index * values :][:values]
            chosen = tile.b_index[block * SPARSE_VALUES + index * values :][:values]
            if pair_2x2:
                a_elems, a_elems_hi = pack(tile.fmt_a, a), random_bits(rng, 128)
            else:
                a_elems, a_elems_hi = pack(tile.fmt_a, a[:half]), pack(tile.fmt_a, a[half:])
            first = index == 0
            last = index == steps - 1
            tile_first = first and block == 0
            block_steps.append(
                dict(
                    step_valid=1,
                    step_fmt_a=tile.fmt_a,
                    step_fmt_b=tile.fmt_b,
                    step_depthwise=0,
                    step_acc_load=int(tile.init is not None) if tile_first else int(rng.random() < 0.5),
                    step_block_first=int(first),
                    step_block_last=int(last),
                    step_tile_first=int(tile_first),
                    step_tile_last=int(last and block == tile.blocks() - 1),
                    step_sparse=1,
                    a_elems=a_elems,
                    a_elems_hi=a_elems_hi,
                    a_special=sum(1 << p for p, code in enumerate(a) if int(code) in bad),
                    a_scale=int(tile.a_scales[block]),
                    b_elems=pack(tile.fmt_b, stored),
                    b_index=sum(int(i) << (2 * k) for k, i in enumerate(chosen)),
                    b_scale=int(tile.b_scales[block]),
                )
            )
        blocks.append(block_steps)
    return blocks

def bubble(rng):
    """An invalid step with random fields, which the PE must ignore."""
    return dict(
        step_valid=0,
        step_fmt_a=rng.getrandbits(3),
        step_fmt_b=rng.getrandbits(3),
        step_depthwise=rng.getrandbits(1),
        step_acc_load=rng.getrandbits(1),
        step_block_first=rng.getrandbits(1),
        step_block_last=rng.getrandbits(1),
        step_tile_first=rng.getrandbits(1),
        step_tile_last=rng.getrandbits(1),
        a_elems=rng.getrandbits(128),
        b_elems=rng.getrandbits(128),
        a_scale=rng.getrandbits(8),
        b_scale=rng.getrandbits(8),
        step_sparse=rng.getrandbits(1),
        a_elems_hi=rng.getrandbits(128),
        a_special=rng.getrandbits(32),
        b_index=rng.getrandbits(32),
    )


# Bench


class PeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.last_b = None
        self.late_reads = 0

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, 2.5, unit="ns").start())
        dut.rst_n.value = 0
        dut.pe_col.value = 0
        for name, value in bubble(self.rng).items():
            getattr(dut, name).value = value
        dut.step_valid.value = 0
        dut.reload_valid.value = 0
        dut.reload_data.value = 0
        dut.drain_read.value = 0
        dut.fadd_valid.value = 0
        dut.fadd_a.value = 0
        dut.fadd_b.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.last_b = None
        await RisingEdge(dut.clk)

    def drive(self, step):
        for name, value in step.items():
            getattr(self.dut, name).value = value

    async def run(self, tiles, column=0, gap_chance=0.2, max_gap=3, tight=True, at_falling_edge=False,
                  early_reload=0.3):
        """Stream tiles through the PE and compare every result with the model.

        The bench reads each finished tile as the drain does, in order and
        never in two cycles in a row, so a tile that finishes right after
        another waits in the PE for the read strobe. A tile starts once the
        tile two before it, which used the same buffer, can no longer be
        overwritten before it is read: two cycles after its last step
        without acc=load, counting any wait for the read, or at its read
        with acc=load, where the reload is written with the first step.
        If the tile in between waits for a read, the start is one cycle
        later, because the PE must not finish a tile while another waits.
        """
        dut = self.dut
        dut.pe_col.value = column
        want = [expected(tile, column) for tile in tiles]
        streams = [tile_steps(tile, self.np_rng) for tile in tiles]
        last_step_cycle = {}
        first_step_cycle = {}
        reloaded = set()
        done_cycle = {}
        read_cycle = {}
        read_due = {}
        read_last = False
        unread = deque()
        dones = deque()
        sums = deque()
        finished = 0
        summed = 0
        tile_index = 0
        block_index = 0
        pending = deque()
        errors = []
        cycle = 0
        idle = 0

        if not at_falling_edge:
            await FallingEdge(dut.clk)
        while summed < len(tiles):
            cycle += 1

            # Collect results of this cycle
            if int(dut.done_valid.value):
                index = finished
                done_cycle[index] = cycle
                late = cycle - last_step_cycle.get(index, -100)
                if late != DONE_LATENCY:
                    errors.append(f"tile {index}: done {late} cycles after its last step")
                unread.append(index)
                finished += 1

            # Read the oldest finished tile, never in two cycles in a row
            dut.drain_read.value = 0
            if unread and not read_last:
                index = unread.popleft()
                phase0 = int(dut.phase0.value)
                phase1 = int(dut.phase1.value)
                read_cycle[index] = cycle
                if cycle > done_cycle[index]:
                    self.late_reads += 1
                if cycle != read_due.get(index):
                    errors.append(f"tile {index}: read in cycle {cycle}, expected {read_due.get(index)}")
                if (phase0, phase1) != want[index][1:]:
                    errors.append(
                        f"tile {index} {tiles[index].label}: phases {phase0:#010x} {phase1:#010x}, "
                        f"model {want[index][1]:#010x} {want[index][2]:#010x}"
                    )
                dones.append(index)
                dut.drain_read.value = 1
                read_last = True
            else:
                read_last = False
            if int(dut.sum_valid.value):
                index = dones.popleft()
                got = int(dut.sum.value)
                sums.append((index, got))
                if got != want[index][0]:
                    errors.append(
                        f"tile {index} {tiles[index].label}: result {got:#010x}, model {want[index][0]:#010x}"
                    )
                summed += 1

            # Check that B reached the PE below through one register
            if self.last_b is not None:
                got_b = (int(dut.b_s0_elems.value), int(dut.b_s0_scale.value), int(dut.b_s0_index.value))
                if got_b != self.last_b:
                    errors.append(f"cycle {cycle}: B for the PE below is stale or wrong")

            # Reload the next tile early once its buffer is free
            dut.reload_valid.value = 0
            if tile_index < len(tiles) and block_index == 0 and tiles[tile_index].init is not None:
                previous_started = tile_index == 0 or first_step_cycle.get(tile_index - 1, cycle) < cycle
                earlier_done = tile_index < 2 or (tile_index - 2) in read_cycle
                if (tile_index not in reloaded and previous_started and earlier_done
                        and self.rng.random() < early_reload):
                    dut.reload_valid.value = 1
                    dut.reload_data.value = tiles[tile_index].init
                    reloaded.add(tile_index)

            # Choose this cycle's step
            step = None
            if not pending and tile_index < len(tiles):
                tile = tiles[tile_index]
                starting = block_index == 0
                ready = True
                if starting and tile_index >= 2:
                    earlier = tile_index - 2
                    if tile.init is not None or not tight:
                        ready = earlier in read_cycle
                    else:
                        between = tile_index - 1
                        held = read_due[between] > last_step_cycle[between] + DONE_LATENCY
                        margin = 3 if held else 2
                        ready = earlier in read_due and cycle >= read_due[earlier] - DONE_LATENCY + margin
                if ready and self.rng.random() >= gap_chance:
                    pending.extend(streams[tile_index][block_index])
                    if starting and tile.init is not None and tile_index not in reloaded:
                        dut.reload_valid.value = 1
                        dut.reload_data.value = tile.init
                        reloaded.add(tile_index)
                    block_index += 1
                    if block_index == tile.blocks():
                        tile_index += 1
                        block_index = 0
                elif not starting:
                    for _ in range(self.rng.randint(0, max_gap - 1)):
                        pending.append(bubble(self.rng))
            if pending:
                step = pending.popleft()
                current = tile_index - 1 if block_index == 0 else tile_index
                if step["step_valid"] and step["step_tile_first"]:
                    first_step_cycle[current] = cycle
                if step["step_valid"] and step["step_tile_last"]:
                    last_step_cycle[current] = cycle
                    read_due[current] = max(cycle + DONE_LATENCY, read_due.get(current - 1, -100) + 2)
                if step["step_valid"]:
                    self.last_b = (step["b_elems"], step["b_scale"], step["b_index"])
            self.drive(step if step is not None else bubble(self.rng))
            idle = 0 if step is not None else idle + 1
            assert idle < 200, "no result for 200 cycles"
            await FallingEdge(dut.clk)

        self.drive(bubble(self.rng))
        return errors, sums

    @property
    def np_rng(self):
        return np.random.default_rng(self.rng.getrandbits(32))


async def check_tiles(bench, tiles, column=0, **kwargs):
    """Run tiles, report progress, and fail on any mismatch or bound violation."""
    errors, sums = await bench.run(tiles, column=column, **kwargs)
    for index, got in sums:
        tile = tiles[index]
        a, b = dequantized(tile, column)
        init = None
        if tile.init is not None:
            init = np.array([fm.bits_to_fp32(np.uint32(tile.init))], dtype=np.float64)
        failures, checked = accuracy.check(
            tile.fmt_a,
            tile.fmt_b,
            np.array([got], dtype=np.uint32).view(np.float32),
            a,
            b,
            init,
            depthwise=tile.depthwise,
        )
        for _, error, bound in failures:
            errors.append(f"tile {index} {tile.label}: error {error:.3e} above the bound {bound:.3e}")
    for line in errors[:20]:
        bench.dut._log.error(line)
    bench.dut._log.info(f"{len(tiles)} tiles, {len(errors)} mismatches")
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


def pair_label(fmt_a, fmt_b):
    return f"{NAMES[fmt_a]}x{NAMES[fmt_b]}"


def random_init(rng):
    choice = rng.integers(0, 4)
    if choice == 0:
        return int(np.float32(rng.normal() * 8).view(np.uint32))
    if choice == 1:
        return 0x80000000
    if choice == 2:
        return int(rng.integers(1, 0x007FFFFF))
    return int(np.float32(rng.normal() * 1e6).view(np.uint32))


# Tests


async def check_fadd(dut, a, b):
    """Drive FP32 pairs into the free-standing adder back to back; compare with float32 addition."""
    count = a.size
    with np.errstate(all="ignore"):
        sums = (a.view(np.float32) + b.view(np.float32)).view(np.uint32).copy()
    sums[fm.fp32_is_nan(sums)] = fm.FP32_QNAN

    results = []
    for index in range(count + SUM_LATENCY):
        await FallingEdge(dut.clk)
        if int(dut.fadd_sum_valid.value):
            results.append(int(dut.fadd_sum.value))
        dut.fadd_valid.value = int(index < count)
        if index < count:
            dut.fadd_a.value = int(a[index])
            dut.fadd_b.value = int(b[index])
    await FallingEdge(dut.clk)
    if int(dut.fadd_sum_valid.value):
        results.append(int(dut.fadd_sum.value))
    assert len(results) == count, f"{len(results)} sums for {count} pairs"
    bad = [i for i in range(count) if results[i] != int(sums[i])]
    for i in bad[:10]:
        dut._log.error(f"{int(a[i]):#010x} + {int(b[i]):#010x}: got {results[i]:#010x}, want {int(sums[i]):#010x}")
    dut._log.info(f"{count} additions, {len(bad)} mismatches")
    assert not bad


@cocotb.test()
async def test_fadd_random(dut):
    """Drain adder against float32 addition on random, special and cancelling pairs."""
    bench = PeBench(dut, 11)
    await bench.start()
    rng = np.random.default_rng(11)
    count = 4000
    a = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    b = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    near = rng.integers(0, count, count // 4)
    b[near] = a[near] ^ np.uint32(0x80000000) ^ rng.integers(0, 4, near.size).astype(np.uint32)
    small = rng.integers(0, count, count // 4)
    a[small] &= np.uint32(0x80FFFFFF)
    b[small] &= np.uint32(0x80FFFFFF)
    close = rng.integers(0, count, count // 4)
    b[close] = (a[close] & np.uint32(0xFF800000)) | rng.integers(0, 1 << 23, close.size).astype(np.uint32)
    b[close] ^= np.uint32(0x80000000)
    specials = np.array([0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0, 0x80000000, 0x7F7FFFFF, 0x00000001],
                        dtype=np.uint32)
    large = rng.integers(64, count, count // 8)
    a[large] = (a[large] & np.uint32(0x80000000)) | np.uint32(0x7F000000) | rng.integers(0, 1 << 24, large.size).astype(np.uint32)
    b[large] = (a[large] & np.uint32(0x80000000)) | np.uint32(0x7F000000) | rng.integers(0, 1 << 24, large.size).astype(np.uint32)
    a[:64] = specials[rng.integers(0, specials.size, 64)]
    b[:64] = specials[rng.integers(0, specials.size, 64)]
    await check_fadd(dut, a, b)


@cocotb.test()
async def test_fadd_paths(dut):
    """Drain adder on every exponent distance to 40, deep cancellation, tiny sums and rounding carries."""
    bench = PeBench(dut, 12)
    await bench.start()
    rng = np.random.default_rng(12)
    a_parts = []
    b_parts = []

    # Every exponent distance either way, around the 32-bit alignment limit too
    for distance in range(41):
        exp_a = rng.integers(distance + 1, 255, 40).astype(np.uint32)
        exp_b = exp_a - np.uint32(distance)
        signs = rng.integers(0, 4, 40).astype(np.uint32)
        a_bits = ((signs & 1) << 31) | (exp_a << 23) | rng.integers(0, 1 << 23, 40).astype(np.uint32)
        b_bits = ((signs >> 1) << 31) | (exp_b << 23) | rng.integers(0, 1 << 23, 40).astype(np.uint32)
        a_parts += [a_bits, b_bits]
        b_parts += [b_bits, a_bits]

    # Differences that cancel from one to all 24 bits, also into subnormals
    for kept in range(25):
        exp_a = rng.integers(1, 255, 60).astype(np.uint32)
        exp_a[:10] = rng.integers(1, 8, 10).astype(np.uint32)
        man_a = rng.integers(0, 1 << 23, 60).astype(np.uint32)
        low = rng.integers(0, 1 << max(kept, 1), 60).astype(np.uint32) & np.uint32((1 << kept) - 1)
        man_b = (man_a & ~np.uint32((1 << kept) - 1) & np.uint32(0x7FFFFF)) | low
        sign = rng.integers(0, 2, 60).astype(np.uint32) << 31
        a_bits = sign | (exp_a << 23) | man_a
        b_bits = (sign ^ np.uint32(0x80000000)) | (exp_a << 23) | man_b
        step = np.arange(60) % 3 == 0
        b_bits[step] = (b_bits[step] & np.uint32(0x807FFFFF)) | ((exp_a[step] - np.uint32(1)) << 23)
        b_bits[step & (exp_a == 1)] &= np.uint32(0x807FFFFF)
        a_parts.append(a_bits)
        b_parts.append(b_bits)

    # Subnormal and tiny normal operands
    a_parts.append(rng.integers(0, 1 << 25, 400).astype(np.uint32) | (rng.integers(0, 2, 400).astype(np.uint32) << 31))
    b_parts.append(rng.integers(0, 1 << 25, 400).astype(np.uint32) | (rng.integers(0, 2, 400).astype(np.uint32) << 31))

    # Sums that round up into the next binade or to Inf
    exp_a = rng.integers(1, 255, 300).astype(np.uint32)
    a_bits = (exp_a << 23) | np.uint32(0x7FFFFF)
    b_bits = ((exp_a - np.minimum(exp_a - np.uint32(1), rng.integers(24, 27, 300).astype(np.uint32))) << 23) \
        | rng.integers(0, 1 << 23, 300).astype(np.uint32)
    a_parts.append(a_bits)
    b_parts.append(b_bits)

    await check_fadd(dut, np.concatenate(a_parts), np.concatenate(b_parts))


@cocotb.test()
async def test_pairs_random(dut):
    """Random blocks of every format pair, both acc modes, with bubbles."""
    bench = PeBench(dut, 1)
    await bench.start()
    rng = np.random.default_rng(1)
    for fmt_a, fmt_b in legal_pairs():
        tiles = []
        for index in range(4):
            blocks = int(rng.integers(1, 7))
            init = random_init(rng) if index % 2 else None
            tiles.append(make_tile(rng, fmt_a, fmt_b, blocks, init, label=pair_label(fmt_a, fmt_b)))
        dut._log.info(f"pair {pair_label(fmt_a, fmt_b)}")
        await check_tiles(bench, tiles)


@cocotb.test()
async def test_pairs_long(dut):
    """Long tiles, K up to 1024, with wide scale and exponent ranges."""
    bench = PeBench(dut, 2)
    await bench.start()
    rng = np.random.default_rng(2)
    for fmt_a, fmt_b in legal_pairs():
        blocks = 256 if fmt_a == fm.FMT_BF16 else 32
        tile = make_tile(rng, fmt_a, fmt_b, blocks, scale_range=(100, 154), label=pair_label(fmt_a, fmt_b))
        dut._log.info(f"pair {pair_label(fmt_a, fmt_b)}, {blocks} blocks")
        await check_tiles(bench, [tile], gap_chance=0.05)


@cocotb.test()
async def test_special_values(dut):
    """NaN and Inf elements, Inf times zero, opposite infinities and NaN scales."""
    bench = PeBench(dut, 3)
    await bench.start()
    rng = np.random.default_rng(3)
    tiles = []
    cases = [(fm.FMT_E5M2, fm.FMT_E5M2), (fm.FMT_E4M3, fm.FMT_E2M1), (fm.FMT_E5M2, fm.FMT_E3M2),
             (fm.FMT_MXINT8, fm.FMT_MXINT8), (fm.FMT_E2M1, fm.FMT_E2M1)]
    if TRAINING:
        cases.append((fm.FMT_BF16, fm.FMT_BF16))
    for fmt_a, fmt_b in cases:
        for kind in ("nan", "inf", "inf_zero", "opposite", "scale_nan", "inf_other_block"):
            tile = make_tile(rng, fmt_a, fmt_b, 3, label=f"{pair_label(fmt_a, fmt_b)} {kind}")
            size = tile.block_size()
            slot = int(rng.integers(0, size)) + size
            if kind == "scale_nan":
                if fmt_a == fm.FMT_BF16:
                    tile.a_scales[1] = 0xFF
                    tile.label += " (ignored)"
                else:
                    (tile.a_scales if rng.random() < 0.5 else tile.b_scales)[1] = 0xFF
            elif kind == "nan" and special_codes(fmt_a):
                nans = [c for c in special_codes(fmt_a) if np.isnan(fm.decode_elements(fmt_a, c))]
                tile.a_codes[slot] = nans[int(rng.integers(0, len(nans)))]
            elif kind in ("inf", "inf_zero", "opposite", "inf_other_block") and fmt_a in (fm.FMT_E5M2, fm.FMT_BF16):
                inf = 0x7C if fmt_a == fm.FMT_E5M2 else 0x7F80
                neg_inf = 0xFC if fmt_a == fm.FMT_E5M2 else 0xFF80
                tile.a_codes[slot] = inf
                if kind == "inf_zero":
                    tile.b_codes[slot] = 0
                elif kind == "opposite":
                    other = slot + 1 if (slot + 1) % size else slot - 1
                    tile.a_codes[other] = neg_inf
                    tile.b_codes[slot] = tile.b_codes[slot] or 1
                    tile.b_codes[other] = tile.b_codes[slot]
                elif kind == "inf_other_block":
                    tile.b_codes[slot] = tile.b_codes[slot] or 1
                    tile.a_codes[slot + size] = neg_inf
                    tile.b_codes[slot + size] = tile.b_codes[slot]
            tiles.append(tile)
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_scale_extremes(dut):
    """Scales near 2^-127 and 2^127 that drive the accumulators to subnormals and overflow."""
    bench = PeBench(dut, 4)
    await bench.start()
    rng = np.random.default_rng(4)
    tiles = []
    for fmt_a, fmt_b in legal_pairs():
        if fmt_a == fm.FMT_BF16:
            continue
        for low, high in ((0, 4), (20, 40), (250, 254), (200, 254)):
            tiles.append(make_tile(rng, fmt_a, fmt_b, 3, scale_range=(low, high),
                                   label=f"{pair_label(fmt_a, fmt_b)} scales {low}-{high}"))
        tiles.append(make_tile(rng, fmt_a, fmt_b, 2, init=0x7F7FFFFF, scale_range=(250, 254),
                               label=f"{pair_label(fmt_a, fmt_b)} near max"))
        tiles.append(make_tile(rng, fmt_a, fmt_b, 2, init=0x00000003, scale_range=(0, 2),
                               label=f"{pair_label(fmt_a, fmt_b)} subnormal start"))
    if TRAINING:
        for spread in (127, 60):
            tile = make_tile(rng, fm.FMT_BF16, fm.FMT_BF16, 8, label=f"BF16 spread {spread}")
            tile.a_codes = random_codes(rng, fm.FMT_BF16, tile.a_codes.size, spread)
            tile.b_codes = random_codes(rng, fm.FMT_BF16, tile.b_codes.size, spread)
            tiles.append(tile)
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_cancellation(dut):
    """Blocks whose largest products cancel, leaving the small ones."""
    bench = PeBench(dut, 5)
    await bench.start()
    rng = np.random.default_rng(5)
    tiles = []
    for fmt_a, fmt_b in legal_pairs():
        tile = make_tile(rng, fmt_a, fmt_b, 4, label=f"{pair_label(fmt_a, fmt_b)} cancel")
        size = tile.block_size()
        for block in range(tile.blocks()):
            base = block * size
            big = np.argsort(np.abs(fm.decode_elements(fmt_a, tile.a_codes[base:base + size])
                                    * fm.decode_elements(fmt_b, tile.b_codes[base:base + size])))[::-1]
            first, second = base + big[0], base + big[1]
            tile.a_codes[second] = tile.a_codes[first]
            if fmt_b == fm.FMT_MXINT8:
                value = int(tile.b_codes[first])
                value = max(value - 256 if value >= 128 else value, -127)
                tile.b_codes[first] = value & 0xFF
                tile.b_codes[second] = -value & 0xFF
            else:
                tile.b_codes[second] = tile.b_codes[first] ^ (1 << (fm.element_bits(fmt_b) - 1))
        tiles.append(tile)
    await check_tiles(bench, tiles)


def power_of_two_codes(rng, fmt, count):
    """Codes whose significand is a power of two, of either sign."""
    if fmt == fm.FMT_MXINT8:
        magnitudes = 1 << rng.integers(0, 8, count)
        signs = rng.integers(0, 2, count)
        values = np.where((magnitudes == 128) | (signs == 1), -magnitudes, magnitudes)
        return values & 0xFF
    man_bits = fm.FLOAT_FORMATS[fmt].man_bits
    codes = random_codes(rng, fmt, count)
    return codes & ~((1 << man_bits) - 1)


@cocotb.test()
async def test_power_of_two_blocks(dut):
    """Blocks of one or two products that sum to a power of two of either sign."""
    bench = PeBench(dut, 13)
    await bench.start()
    rng = np.random.default_rng(13)
    tiles = []
    for fmt_a, fmt_b in legal_pairs():
        tile = make_tile(rng, fmt_a, fmt_b, 8, label=f"{pair_label(fmt_a, fmt_b)} power of two")
        size = tile.block_size()
        for block in range(tile.blocks()):
            base = block * size
            tile.a_codes[base:base + size] = 0
            kept = rng.choice(size, size=1 + block % 2, replace=False) + base
            tile.a_codes[kept] = power_of_two_codes(rng, fmt_a, 1)[0]
            tile.b_codes[kept] = power_of_two_codes(rng, fmt_b, 1)[0]
        tiles.append(tile)
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_sparse_blocks(dut):
    """Zero runs: leading zero steps, zero halves and whole zero blocks."""
    bench = PeBench(dut, 12)
    await bench.start()
    rng = np.random.default_rng(12)
    tiles = []
    for fmt_a, fmt_b in legal_pairs():
        tile = make_tile(rng, fmt_a, fmt_b, 8, label=f"{pair_label(fmt_a, fmt_b)} sparse")
        size = tile.block_size()
        per_step = size // tile.steps_per_block()
        for block in range(tile.blocks()):
            base = block * size
            pattern = block % 4
            if pattern == 0:
                zero = slice(base, base + size - per_step)
            elif pattern == 1:
                zero = slice(base + per_step, base + size)
            elif pattern == 2:
                zero = slice(base, base + size)
            else:
                zero = slice(base, base + int(rng.integers(0, size)))
            (tile.a_codes if rng.random() < 0.5 else tile.b_codes)[zero] = 0
        tiles.append(tile)
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_k_tail(dut):
    """K not a multiple of 32 with E2M1 against E5M2: elements past K are zero."""
    bench = PeBench(dut, 6)
    await bench.start()
    rng = np.random.default_rng(6)
    tiles = []
    for fmt_a, fmt_b in ((fm.FMT_E2M1, fm.FMT_E5M2), (fm.FMT_E5M2, fm.FMT_E2M1)):
        for k in (1, 17, 31, 33, 50, 95, 100):
            blocks = -(-k // fm.MX_BLOCK)
            tile = make_tile(rng, fmt_a, fmt_b, blocks, label=f"{pair_label(fmt_a, fmt_b)} K={k}")
            tile.a_codes[k:] = 0
            tile.b_codes[k:] = 0
            tiles.append(tile)
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_reload_values(dut):
    """acc=load with -0, NaN with payload, Inf, subnormal and large initial values."""
    bench = PeBench(dut, 7)
    await bench.start()
    rng = np.random.default_rng(7)
    tiles = []
    for init in (0x80000000, 0x7FC12345, 0xFFA00001, 0x7F800000, 0xFF800000, 0x00000001, 0x807FFFFF,
                 0x7F7FFFFF, 0x3F800000, 0x00000000):
        for fmt_a, fmt_b in ((fm.FMT_E4M3, fm.FMT_E4M3), (fm.FMT_MXINT8, fm.FMT_MXINT8), (fm.FMT_E2M1, fm.FMT_E2M1)):
            blocks = int(rng.integers(1, 4))
            tile = make_tile(rng, fmt_a, fmt_b, blocks, init=init, label=f"{pair_label(fmt_a, fmt_b)} init {init:#x}")
            if init == 0x80000000 and blocks == 1:
                tile.a_codes[:] = 0
            tiles.append(tile)
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_subnormal_round_up(dut):
    """Merges that round the largest subnormal phase up to the smallest normal, and a tie that stays."""
    bench = PeBench(dut, 13)
    await bench.start()
    rng = np.random.default_rng(13)
    one, one_and_half = 0x38, 0x3C
    tiles = []
    # Scales of 2^-75 each put the single product at 2^-150, half an ulp of a subnormal
    for init, a_code in ((0x007FFFFF, one), (0x807FFFFF, one | 0x80), (0x007FFFFF, one_and_half),
                         (0x007FFFFE, one)):
        tile = make_tile(rng, fm.FMT_E4M3, fm.FMT_E4M3, 1, init=init,
                         label=f"E4M3 init {init:#x} product {a_code:#x}")
        tile.a_codes[:] = 0
        tile.b_codes[:] = 0
        tile.a_codes[0] = a_code
        tile.b_codes[0] = one
        tile.a_scales[:] = 52
        tile.b_scales[:] = 52
        tiles.append(tile)
    await check_tiles(bench, tiles)



@cocotb.test()
async def test_cancel_past_largest(dut):
    """A block just past the largest FP32 value cancels the largest phase of the other sign,
    and the next block of that phase merges with the result straight from the adder."""
    bench = PeBench(dut, 14)
    await bench.start()
    rng = np.random.default_rng(14)
    one, minus_one = 0x2, 0xA
    tiles = []
    for init, block_sign in ((0x7F7FFFFF, minus_one), (0xFF7FFFFF, one)):
        tile = make_tile(rng, fm.FMT_E2M1, fm.FMT_E2M1, 4, init=init, label=f"E2M1 init {init:#x} against 2^128")
        size = tile.block_size()
        tile.a_codes[:] = 0
        tile.b_codes[:] = 0
        # Block 0 is 2^128 from scales of 2^64, so the phase cancels to 2^104
        tile.a_codes[0] = one
        tile.b_codes[0] = block_sign
        tile.a_scales[0] = 191
        tile.b_scales[0] = 191
        # Block 2 adds 2^100 to that phase two cycles later
        tile.a_codes[2 * size] = one
        tile.b_codes[2 * size] = one
        tile.a_scales[2] = 177
        tile.b_scales[2] = 177
        tiles.append(tile)
    await check_tiles(bench, tiles, gap_chance=0.0)

@cocotb.test()
async def test_depthwise(dut):
    """Depthwise taps of every format in every column, scales in each product."""
    bench = PeBench(dut, 8)
    await bench.start()
    rng = np.random.default_rng(8)
    for column in range(DW_LANES):
        tiles = []
        for fmt in dw_formats():
            taps = int(rng.integers(1, 26))
            init = random_init(rng) if rng.random() < 0.5 else None
            tiles.append(make_dw_tile(rng, fmt, taps, init, scale_range=(90, 160),
                                      label=f"DW {NAMES[fmt]} column {column}"))
        tiles.append(make_dw_tile(rng, fm.FMT_E5M2, 9, scale_range=(250, 254), label="DW E5M2 overflow"))
        nan_tile = make_dw_tile(rng, fm.FMT_E4M3, 4, label="DW E4M3 NaN scale")
        nan_tile.b_scales[2] = 0xFF
        tiles.append(nan_tile)
        dut._log.info(f"column {column}")
        await check_tiles(bench, tiles, column=column)


@cocotb.test()
async def test_back_to_back(dut):
    """Short tiles of changing modes back to back at the tightest start times."""
    bench = PeBench(dut, 9)
    await bench.start()
    rng = np.random.default_rng(9)
    pairs = legal_pairs()
    tiles = []
    for index in range(240):
        if rng.random() < 0.2:
            fmt = dw_formats()[int(rng.integers(0, len(dw_formats())))]
            tiles.append(make_dw_tile(rng, fmt, int(rng.integers(1, 4)), label=f"DW {NAMES[fmt]}"))
            continue
        fmt_a, fmt_b = pairs[int(rng.integers(0, len(pairs)))]
        init = random_init(rng) if rng.random() < 0.3 else None
        tiles.append(make_tile(rng, fmt_a, fmt_b, int(rng.integers(1, 3)), init, label=pair_label(fmt_a, fmt_b)))
    await check_tiles(bench, tiles, column=3, gap_chance=0.0)


@cocotb.test()
async def test_hold_until_read(dut):
    """One-step tiles back to back finish a cycle apart, so each waits in the PE for the read of the one before."""
    bench = PeBench(dut, 15)
    await bench.start()
    rng = np.random.default_rng(15)
    tiles = []
    for index in range(120):
        fmt = dw_formats()[int(rng.integers(0, len(dw_formats())))]
        init = random_init(rng) if rng.random() < 0.2 else None
        tiles.append(make_dw_tile(rng, fmt, 1, init, label=f"DW {NAMES[fmt]} one tap"))
    await check_tiles(bench, tiles, column=2, gap_chance=0.0)
    dut._log.info(f"{bench.late_reads} tiles read after their done pulse")
    assert bench.late_reads > 0, "no tile waited for the read of the tile before it"


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of a tile, then a tile whose first step comes in the first cycle after reset."""
    bench = PeBench(dut, 10)
    await bench.start()
    rng = np.random.default_rng(10)
    for attempt in range(6):
        tiles = [make_tile(rng, fm.FMT_E4M3, fm.FMT_E5M2, 3, label="before reset") for _ in range(2)]
        await check_tiles(bench, tiles)

        # Start a long tile and reset part way through it
        long_tile = make_tile(rng, fm.FMT_MXINT8, fm.FMT_MXINT8, 6, init=random_init(rng))
        dut.reload_valid.value = 1
        dut.reload_data.value = long_tile.init
        steps = [step for block in tile_steps(long_tile, rng) for step in block]
        for step in steps[: 3 + 5 * attempt]:
            bench.drive(step)
            await FallingEdge(dut.clk)
            dut.reload_valid.value = 0
        dut.rst_n.value = 0
        for _ in range(2):
            bench.drive(bubble(bench.rng))
            await FallingEdge(dut.clk)
            assert int(dut.done_valid.value) == 0, "done pulse in reset"
        dut.rst_n.value = 1
        bench.last_b = None

        # The first step follows in the first cycle out of reset
        init = random_init(rng) if attempt % 2 else None
        tiles = [make_tile(rng, fm.FMT_E2M1, fm.FMT_E2M1, 2, init=init, label="after reset"),
                 make_tile(rng, fm.FMT_E3M2, fm.FMT_E2M3, 2, label="after reset")]
        await check_tiles(bench, tiles, at_falling_edge=True)


@cocotb.test()
async def test_sparse_pairs(dut):
    """Sparse steps with different indices in every group, in every sparse pair, equal the
    model's dense result on the decompressed B."""
    bench = PeBench(dut, 14)
    await bench.start()
    rng = np.random.default_rng(14)
    tiles = []
    for fmt_a, fmt_b in sparse_pairs():
        for _ in range(2):
            init = random_init(rng) if rng.random() < 0.3 else None
            tiles.append(make_sparse_tile(rng, fmt_a, fmt_b, int(rng.integers(1, 5)), init,
                                          label=f"sparse {pair_label(fmt_a, fmt_b)}"))
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_sparse_equal_indices(dut):
    """Sparse steps whose groups often name one position twice. No dense B gives these, so
    the expected value is the model's block value of the stored products."""
    bench = PeBench(dut, 15)
    await bench.start()
    rng = np.random.default_rng(15)
    tiles = []
    for fmt_a, fmt_b in sparse_pairs():
        tiles.append(make_sparse_tile(rng, fmt_a, fmt_b, 3, equal_chance=0.5,
                                      label=f"sparse equal {pair_label(fmt_a, fmt_b)}"))
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_sparse_special_values(dut):
    """NaN and Inf A elements at selected and unselected positions, Inf stored values,
    NaN scales, with different and with equal indices. A tile with different indices is
    followed by its dense twin on the decompressed B, so both paths meet the same values."""
    bench = PeBench(dut, 16)
    await bench.start()
    rng = np.random.default_rng(16)
    tiles = []
    kinds = ("unselected", "selected", "stored_inf", "scale_nan")
    for fmt_a in (fm.FMT_E5M2, fm.FMT_E4M3):
        for fmt_b in (fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1):
            for kind in kinds:
                for equal in (0.0, 0.5):
                    tile = make_sparse_tile(rng, fmt_a, fmt_b, 3, equal_chance=equal,
                                            label=f"sparse {pair_label(fmt_a, fmt_b)} {kind} equal {equal}")
                    block = int(rng.integers(0, 3))
                    chosen = selected_positions(tile)
                    free = sorted(set(range(block * fm.MX_BLOCK, (block + 1) * fm.MX_BLOCK)) - set(chosen))
                    codes = special_codes(fmt_a)
                    if kind == "unselected":
                        tile.a_codes[free[int(rng.integers(0, len(free)))]] = codes[int(rng.integers(0, len(codes)))]
                    elif kind == "selected":
                        value = block * SPARSE_VALUES + int(rng.integers(0, SPARSE_VALUES))
                        tile.a_codes[chosen[value]] = codes[int(rng.integers(0, len(codes)))]
                    elif kind == "stored_inf" and fmt_b == fm.FMT_E5M2:
                        value = block * SPARSE_VALUES + int(rng.integers(0, SPARSE_VALUES))
                        tile.b_codes[value] = 0x7C if rng.random() < 0.5 else 0xFC
                        if rng.random() < 0.5:
                            tile.a_codes[chosen[value]] = 0
                    elif kind == "scale_nan":
                        (tile.a_scales if rng.random() < 0.5 else tile.b_scales)[block] = 0xFF
                    tiles.append(tile)
                    if distinct_indices(tile):
                        tiles.append(dense_twin(tile, f"dense twin {tile.label}"))
    await check_tiles(bench, tiles)


@cocotb.test()
async def test_sparse_interleaved(dut):
    """Sparse tiles, their dense twins on the decompressed B, other dense tiles and depthwise
    tiles back to back with no gap."""
    bench = PeBench(dut, 17)
    await bench.start()
    rng = np.random.default_rng(17)
    pairs = sparse_pairs()
    tiles = []
    for index in range(60):
        fmt_a, fmt_b = pairs[int(rng.integers(0, len(pairs)))]
        init = random_init(rng) if rng.random() < 0.3 else None
        choice = rng.random()
        if choice < 0.2:
            fmt = dw_formats()[int(rng.integers(0, len(dw_formats())))]
            tiles.append(make_dw_tile(rng, fmt, int(rng.integers(1, 3)), label=f"DW {NAMES[fmt]}"))
        elif choice < 0.4:
            tiles.append(make_tile(rng, fmt_a, fmt_b, int(rng.integers(1, 3)), init, label=pair_label(fmt_a, fmt_b)))
        else:
            equal = 0.3 if rng.random() < 0.3 else 0.0
            tile = make_sparse_tile(rng, fmt_a, fmt_b, int(rng.integers(1, 4)), init, equal_chance=equal,
                                    label=f"sparse {pair_label(fmt_a, fmt_b)}")
            tiles.append(tile)
            if distinct_indices(tile):
                tiles.append(dense_twin(tile, f"dense twin {pair_label(fmt_a, fmt_b)}"))
    await check_tiles(bench, tiles, column=5, gap_chance=0.0)

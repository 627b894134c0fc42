"""Softmax element path tests: scale constants and chunks against the reference arithmetic."""

import math
import random
from collections import deque
from dataclasses import dataclass, field
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

import smx_ref as ref

LANES = 16
TAG_MASK = 0xFF
M_W = 25
M_LIMIT = 1 << 23
WATCHDOG = 400

SPECIALS = [
    0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x807FFFFF, 0x00800000,
    0x80800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00000,
    0x7F800001, 0xFFFFFFFF, 0x3F800000, 0xBF800000,
]
TYPICAL_SCALES = [0.25, 0.125, 1 / math.sqrt(32), 1 / math.sqrt(128), 0.0625, 1.0, 0.5, 2.0]


def f32(value):
    return ref.f32_bits(np.float32(value))


def as_float(bits):
    return float(np.array(bits, dtype=np.uint32).view(np.float32))


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


@dataclass
class Chunk:
    output: bool
    scores: list
    masked: list
    const: ref.Const
    max_cls: int = ref.NEG_INF
    max_value: int = 0
    recip: int = 0
    norm: bool = False
    row_nan: bool = False
    expected: object = field(default=None, repr=False)

    def lanes(self):
        return [ref.make_score(x, m, self.const) for x, m in zip(self.scores, self.masked)]

    def finish(self):
        scores = self.lanes()
        if self.output:
            self.expected = [ref.output(s, self.max_cls, self.max_value, self.recip, self.norm,
                                        self.row_nan) for s in scores]
        else:
            self.expected = ref.chunk_pair(scores)
        return self


def ceil_max(scores):
    finite = [s.y for s in scores if s.cls == ref.FINITE]
    return ref.ceil_div(max(finite), 1 << ref.FRAC_BITS) if finite else None


def output_chunk(scores_bits, masked, const, rng, extra=0, recip=None, norm=None, row_nan=False):
    """An output-pass chunk with a row maximum consistent with its scores."""
    chunk = Chunk(True, scores_bits, masked, const)
    lanes = chunk.lanes()
    classes = {s.cls for s in lanes}
    chunk.norm = rng.random() < 0.5 if norm is None else norm
    chunk.recip = recip if recip is not None else f32(1.0 / rng.uniform(0.5, 300.0))
    top = ceil_max(lanes)
    if row_nan or ref.NAN in classes or ref.POS_INF in classes:
        chunk.row_nan = True
        chunk.max_cls = rng.choice([ref.NAN, ref.POS_INF, ref.FINITE])
        chunk.max_value = rng.randrange(-M_LIMIT, M_LIMIT + 1)
    elif top is None:
        if rng.random() < 0.5:
            chunk.max_cls = ref.NEG_INF
        else:
            chunk.max_cls = ref.FINITE
            chunk.max_value = rng.randrange(-M_LIMIT, M_LIMIT + 1)
    else:
        chunk.max_cls = ref.FINITE
        chunk.max_value = min(top + extra, M_LIMIT)
    return chunk.finish()


def stats_chunk(scores_bits, masked, const):
    return Chunk(False, scores_bits, masked, const).finish()


def random_scale(rng):
    if rng.random() < 0.6:
        return f32(rng.choice(TYPICAL_SCALES))
    return f32(rng.choice([-1, 1]) * 2.0 ** rng.uniform(-12, 6))


def gaussian_scores(rng, sigma, count=LANES):
    return [f32(rng.gauss(0.0, sigma)) for _ in range(count)]


def random_mask(rng):
    roll = rng.random()
    if roll < 0.5:
        return [False] * LANES
    if roll < 0.6:
        return [True] * LANES
    rate = rng.random()
    return [rng.random() < rate for _ in range(LANES)]


class PathBench:
    """Drives chunks into the path with random stalls and bubbles and checks what leaves."""

    def __init__(self, dut, name, rng, stall=0.2, bubble=0.1):
        self.dut = dut
        self.name = name
        self.rng = rng
        self.stall = stall
        self.bubble = bubble
        self.cycle = 0
        self.checked = 0

    def log(self, text):
        self.dut._log.info(f"{self.name}: {text}")

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.dut.enable.value = 0
        self.dut.const_valid_in.value = 0
        self.dut.const_scale_in.value = 0
        self.dut.const_tag_in.value = 0
        self.drive_garbage(0)
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await RisingEdge(self.dut.clk)
            self.cycle += 1
        self.dut.rst_n.value = 1

    def drive_garbage(self, valid):
        """Random inputs that must have no effect."""
        dut, rng = self.dut, self.rng
        dut.valid_in.value = valid
        dut.pass_in.value = rng.getrandbits(1)
        dut.score_in.value = rng.getrandbits(32 * LANES)
        dut.masked_in.value = rng.getrandbits(LANES)
        dut.c_zero_in.value = rng.getrandbits(1)
        dut.c_sign_in.value = rng.getrandbits(1)
        dut.c_sig_in.value = rng.getrandbits(32)
        dut.c_exp_in.value = rng.getrandbits(10)
        dut.max_class_in.value = rng.getrandbits(2)
        dut.max_value_in.value = rng.getrandbits(M_W)
        dut.recip_in.value = rng.getrandbits(32)
        dut.norm_in.value = rng.getrandbits(1)
        dut.row_nan_in.value = rng.getrandbits(1)
        dut.tag_in.value = rng.getrandbits(8)

    def drive(self, chunk, tag):
        dut, rng = self.dut, self.rng
        dut.valid_in.value = 1
        dut.pass_in.value = int(chunk.output)
        dut.score_in.value = sum(x << (32 * lane) for lane, x in enumerate(chunk.scores))
        dut.masked_in.value = sum(int(m) << lane for lane, m in enumerate(chunk.masked))
        const = chunk.const
        dut.c_zero_in.value = int(const.zero)
        dut.c_sign_in.value = const.sign
        # A zero constant carries whatever significand and exponent
        dut.c_sig_in.value = rng.getrandbits(32) if const.zero else const.sig
        dut.c_exp_in.value = (rng.getrandbits(10) if const.zero else const.exp) & 0x3FF
        dut.max_class_in.value = chunk.max_cls
        dut.max_value_in.value = chunk.max_value & ((1 << M_W) - 1)
        dut.recip_in.value = chunk.recip if chunk.output else rng.getrandbits(32)
        dut.norm_in.value = int(chunk.norm)
        dut.row_nan_in.value = int(chunk.row_nan)
        dut.tag_in.value = tag

    def check(self, tag, chunk):
        dut = self.dut
        got_tag = int(dut.tag_out.value)
        assert got_tag == tag, f"chunk with tag {got_tag} left, expected {tag}"
        assert int(dut.pass_out.value) == int(chunk.output), f"tag {tag}: wrong pass"
        if chunk.output:
            words = int(dut.result_out.value)
            for lane in range(LANES):
                got = (words >> (32 * lane)) & 0xFFFFFFFF
                want = chunk.expected[lane]
                if got != want:
                    score = chunk.lanes()[lane]
                    raise AssertionError(
                        f"tag {tag} lane {lane}: result {got:#010x}, expected {want:#010x} "
                        f"(x {chunk.scores[lane]:#010x}, masked {chunk.masked[lane]}, "
                        f"{ref.CLASS_NAMES[score.cls]} Y {score.y}, M' "
                        f"{ref.CLASS_NAMES[chunk.max_cls]} {chunk.max_value}, recip "
                        f"{chunk.recip:#010x}, norm {chunk.norm}, row_nan {chunk.row_nan})")
        else:
            want = chunk.expected
            got_cls = int(dut.pair_class_out.value)
            got_value = signed(int(dut.pair_value_out.value), M_W)
            got_d = int(dut.pair_d_out.value)
            if got_cls != want.cls or (want.cls == ref.FINITE and got_value != want.value) or got_d != want.d:
                raise AssertionError(
                    f"tag {tag}: pair ({ref.CLASS_NAMES[got_cls]} {got_value}, {got_d:#010x}), expected "
                    f"({ref.CLASS_NAMES[want.cls]} {want.value}, {want.d:#010x}); scores "
                    f"{[hex(x) for x in chunk.scores]}, masked {chunk.masked}, c {chunk.const}")
        self.checked += 1
        if self.checked % 100 == 0:
            self.log(f"{self.checked} chunks checked at cycle {self.cycle}")

    async def run(self, chunks, reset_at=None, reset_cycles=2):
        """Send every chunk and check each one that leaves. With reset_at, reset the path in that
        cycle, drop what is in flight and send the next chunk in the first cycle after reset."""
        dut, rng = self.dut, self.rng
        pending = deque(chunks)
        inflight = deque()
        tag = rng.getrandbits(8)
        quiet = 0
        first_after_reset = False
        while pending or inflight:
            if reset_at is not None and self.cycle == reset_at:
                self.log(f"reset at cycle {self.cycle} with {len(inflight)} chunks in flight")
                dut.rst_n.value = 0
                for _ in range(reset_cycles):
                    dut.enable.value = rng.getrandbits(1)
                    self.drive_garbage(1)
                    await ReadOnly()
                    assert int(dut.valid_out.value) == 0, "valid output during reset"
                    await RisingEdge(dut.clk)
                    self.cycle += 1
                dut.rst_n.value = 1
                inflight.clear()
                first_after_reset = True
                reset_at = None
            enable = first_after_reset or rng.random() >= self.stall
            dut.enable.value = int(enable)
            sent = None
            if enable and pending and (first_after_reset or rng.random() >= self.bubble):
                chunk = pending.popleft()
                tag = (tag + 1) & TAG_MASK
                self.drive(chunk, tag)
                sent = (tag, chunk)
                first_after_reset = False
            else:
                self.drive_garbage(0 if enable else rng.getrandbits(1))
            await ReadOnly()
            if enable and int(dut.valid_out.value):
                assert inflight, f"output at cycle {self.cycle} with no chunk in flight"
                self.check(*inflight.popleft())
                quiet = 0
            elif inflight:
                quiet += 1
                assert quiet < WATCHDOG, f"no output for {WATCHDOG} cycles with {len(inflight)} in flight"
            if sent:
                inflight.append(sent)
            await RisingEdge(dut.clk)
            self.cycle += 1
        dut.enable.value = 1
        self.drive_garbage(0)


async def start(dut, name, stall=0.2, bubble=0.1):
    rng = random.Random(random.getrandbits(64))
    bench = PathBench(dut, name, rng, stall=stall, bubble=bubble)
    await bench.start()
    return bench, rng


async def run_chunks(bench, chunks, **kwargs):
    bench.log(f"{len(chunks)} chunks, {sum(c.output for c in chunks)} of them in the output pass")
    await bench.run(chunks, **kwargs)
    bench.log(f"done, {bench.checked} chunks checked in {bench.cycle} cycles")
    assert bench.checked > 0


@cocotb.test()
async def smx_path_const(dut):
    """Scale constants: every exponent, subnormals, zeros and signs."""
    bench, rng = await start(dut, "smx_path_const")
    scales = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000002, 0x007FFFFF, 0x00400000,
              0x3F800000, 0xBF800000, 0x7F7FFFFF, 0xFF7FFFFF, 0x00800000, 0x3F317218]
    for exp in range(255):
        for _ in range(3):
            scales.append((rng.getrandbits(1) << 31) | (exp << 23) | rng.getrandbits(23))
    for bits in range(24):
        scales.append(1 << bits)
    expected = deque()
    checked = 0
    tag = 0
    pending = deque(scales)
    cycles = 0
    while pending or expected:
        enable = rng.random() >= 0.3
        dut.enable.value = int(enable)
        sent = None
        if enable and pending and rng.random() >= 0.1:
            scale = pending.popleft()
            tag = (tag + 1) & TAG_MASK
            dut.const_valid_in.value = 1
            dut.const_scale_in.value = scale
            dut.const_tag_in.value = tag
            sent = (tag, scale)
        else:
            dut.const_valid_in.value = 0 if enable else rng.getrandbits(1)
            dut.const_scale_in.value = rng.getrandbits(32)
            dut.const_tag_in.value = rng.getrandbits(8)
        await ReadOnly()
        if enable and int(dut.const_valid_out.value):
            want_tag, scale = expected.popleft()
            want = ref.make_const(scale)
            assert int(dut.const_tag_out.value) == want_tag, "constant out of order"
            got_zero = int(dut.const_zero_out.value)
            got_sig = int(dut.const_sig_out.value)
            got_exp = signed(int(dut.const_exp_out.value), 10)
            got_sign = int(dut.const_sign_out.value)
            ok = got_zero == int(want.zero)
            if not want.zero:
                ok = ok and (got_sign, got_sig, got_exp) == (want.sign, want.sig, want.exp)
            assert ok, (f"scale {scale:#010x}: c zero {got_zero} sign {got_sign} sig {got_sig:#x} exp {got_exp},"
                        f" expected {want}")
            checked += 1
        if sent:
            expected.append(sent)
        await RisingEdge(dut.clk)
        cycles += 1
        assert cycles < 20 * len(scales), "constants did not drain"
    bench.log(f"{checked} scale constants checked")
    assert checked == len(scales)


@cocotb.test()
async def smx_path_random(dut):
    """Gaussian scores, random masks, scales and passes; powers within 2^-20 of float64."""
    bench, rng = await start(dut, "smx_path_random")
    chunks = []
    for _ in range(500):
        const = ref.make_const(random_scale(rng))
        scores = gaussian_scores(rng, rng.choice([0.1, 1.0, 4.0, 20.0, 100.0]))
        masked = random_mask(rng)
        if rng.random() < 0.5:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            extra = rng.choice([0, 0, 1, 2, rng.randrange(0, 40)])
            chunks.append(output_chunk(scores, masked, const, rng, extra=extra))
    await run_chunks(bench, chunks)

    # Each power against float64
    worst = 0.0
    for chunk in chunks:
        if not chunk.output or chunk.norm or chunk.max_cls != ref.FINITE or chunk.row_nan:
            continue
        for score, word in zip(chunk.lanes(), chunk.expected):
            if score.cls != ref.FINITE:
                continue
            exact = 2.0 ** (score.y / 2.0**24 - chunk.max_value)
            got = as_float(word)
            if exact >= 2.0**-126:
                error = abs(got - exact) / exact
                worst = max(worst, error)
                assert error <= 2.0**-20, f"power {got!r} against {exact!r}: relative error {error:.3e}"
            else:
                assert abs(got - exact) <= 2.0**-149, f"power {got!r} against {exact!r}"
    bench.log(f"largest relative error of a power against float64: 2^{math.log2(worst or 2.0**-60):.2f}")


@cocotb.test()
async def smx_path_range(dut):
    """Scores up to +/-1e4 and far beyond the saturation of Y."""
    bench, rng = await start(dut, "smx_path_range")
    chunks = []
    for index in range(300):
        if index % 3 == 0:
            const = ref.make_const(random_scale(rng))
            scores = [f32(rng.uniform(-1e4, 1e4)) for _ in range(LANES)]
        elif index % 3 == 1:
            const = ref.make_const(f32(rng.choice([1.0, 1e3, 1e6, 1e20, 3e38, -1e6])))
            scores = [f32(rng.choice([-1, 1]) * 10.0 ** rng.uniform(-3, 38)) for _ in range(LANES)]
        else:
            # Scale and scores near the limit 2^23 / |c|
            scale = rng.choice([1.0, 0.125, 4.0])
            const = ref.make_const(f32(scale))
            limit = 2.0**23 / float(const.value())
            scores = [f32(rng.choice([-1, 1]) * limit * rng.uniform(0.999, 1.001)) for _ in range(LANES)]
        masked = [rng.random() < 0.1 for _ in range(LANES)]
        if rng.random() < 0.5:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            chunks.append(output_chunk(scores, masked, const, rng, extra=rng.choice([0, 1, 5])))
    saturated = sum(1 for c in chunks for s in c.lanes() if s.cls == ref.FINITE and abs(s.y) == ref.Y_LIMIT)
    bench.log(f"{saturated} saturated scores")
    assert saturated > 100
    await run_chunks(bench, chunks)


@cocotb.test()
async def smx_path_specials(dut):
    """Zeros, subnormals, extremes, infinities and NaNs, masked or not, in both passes."""
    bench, rng = await start(dut, "smx_path_specials")
    chunks = []
    patterns = ["mixed", "no_nan", "neg_only", "masked_specials", "all_masked", "pos_inf_nan"]
    for index in range(360):
        pattern = patterns[index % len(patterns)]
        const = ref.make_const(random_scale(rng))
        scores = [rng.choice(SPECIALS) if rng.random() < 0.6 else f32(rng.gauss(0, 3)) for _ in range(LANES)]
        masked = [rng.random() < 0.2 for _ in range(LANES)]
        if pattern == "no_nan":
            scores = [x if ref.make_score(x, False, const).cls in (ref.FINITE, ref.NEG_INF)
                      else 0xFF800000 for x in scores]
        elif pattern == "neg_only":
            scores = [rng.choice([0xFF800000, 0x7FC00000, 0x7F800000]) for _ in range(LANES)]
            masked = [x != 0xFF800000 for x in scores]
        elif pattern == "masked_specials":
            masked = [x in (0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFFFFFFF, 0x7F800000) for x in scores]
        elif pattern == "all_masked":
            masked = [True] * LANES
        elif pattern == "pos_inf_nan":
            scores[rng.randrange(LANES)] = 0x7F800000
            masked = [False] * LANES
        if (index // len(patterns)) % 2:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            chunks.append(output_chunk(scores, masked, const, rng, extra=rng.choice([0, 3]),
                                       row_nan=rng.random() < 0.1))
    classes = {c.expected.cls for c in chunks if not c.output}
    assert classes == {ref.FINITE, ref.NEG_INF, ref.POS_INF, ref.NAN}, f"chunk classes {classes}"
    await run_chunks(bench, chunks)


@cocotb.test()
async def smx_path_scale(dut):
    """Zero, subnormal, negative and extreme scales."""
    bench, rng = await start(dut, "smx_path_scale")
    scales = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x00000002, 0x007FFFFF, 0x807FFFFF,
              0x00400000, 0x00800000, 0x7F7FFFFF, 0xFF7FFFFF, f32(-0.125), f32(-1 / math.sqrt(64)),
              f32(-1.0), f32(-1e-20), f32(1e-30)]
    chunks = []
    for index in range(320):
        scale = scales[index % len(scales)]
        const = ref.make_const(scale)
        if rng.random() < 0.3:
            scores = [rng.choice(SPECIALS) for _ in range(LANES)]
            scores = [0 if ref.make_score(x, False, const).cls in (ref.NAN, ref.POS_INF) else x for x in scores]
        else:
            scores = [f32(rng.choice([-1, 1]) * 10.0 ** rng.uniform(-6, 38)) for _ in range(LANES)]
        masked = [rng.random() < 0.1 for _ in range(LANES)]
        if index % 2:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            chunks.append(output_chunk(scores, masked, const, rng, extra=rng.choice([0, 2])))
    await run_chunks(bench, chunks)


def integer_max_scores(rng, const, k):
    """Scores whose largest Y is exactly k * 2^24, or None when no nearby float gives it."""
    value = float(const.value())
    target = k * (1 << ref.FRAC_BITS)
    centre = np.float32(k / value)
    up, down = [centre], []
    for _ in range(40):
        up.append(np.nextafter(up[-1], np.float32(np.inf), dtype=np.float32))
        down.append(np.nextafter((down or up)[-1] if down else centre, np.float32(-np.inf), dtype=np.float32))
    top = None
    for candidate in [v for pair in zip(up, [centre] + down) for v in pair]:
        bits = f32(candidate)
        if ref.make_score(bits, False, const).y == target:
            top = bits
            break
    if top is None:
        return None
    scores = [top] * rng.randint(1, 3)
    while len(scores) < LANES:
        x = f32(as_float(top) - rng.uniform(0, 30) / value)
        if ref.make_score(x, False, const).y <= target:
            scores.append(x)
    rng.shuffle(scores)
    return scores


@cocotb.test()
async def smx_path_integer_max(dut):
    """Chunks whose largest score is an integer in the log2 domain, so one power is exactly 1."""
    bench, rng = await start(dut, "smx_path_integer_max")
    chunks = []
    while len(chunks) < 200:
        const = ref.make_const(f32(rng.choice(TYPICAL_SCALES + [-0.125, -1.0])))
        k = rng.choice([0, 1, 2, 3, -1, -2, -7, 5, 20, -40, 100])
        if k == 0:
            scores = [f32(-abs(rng.gauss(0, 5))) if const.sign == 0 else f32(abs(rng.gauss(0, 5)))
                      for _ in range(LANES)]
            scores[rng.randrange(LANES)] = rng.choice([0x00000000, 0x80000000, 0x00000001])
        else:
            scores = integer_max_scores(rng, const, k)
            if scores is None:
                continue
        masked = [False] * LANES
        lanes = [ref.make_score(x, False, const) for x in scores]
        assert max(s.y for s in lanes) == k << ref.FRAC_BITS
        if len(chunks) % 2:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            chunks.append(output_chunk(scores, masked, const, rng, extra=0, norm=False))
            assert 0x3F800000 in chunks[-1].expected
    await run_chunks(bench, chunks)


@cocotb.test()
async def smx_path_underflow(dut):
    """Terms that shrink to zero and outputs that fall into subnormals and to zero."""
    bench, rng = await start(dut, "smx_path_underflow")
    chunks = []
    subnormal = zero = 0
    for index in range(300):
        const = ref.make_const(f32(rng.choice([1.0, 0.5, 0.125])))
        value = float(const.value())
        top = rng.uniform(-20, 20)
        gaps = [0.0] + [rng.uniform(0, 70) for _ in range(LANES - 1)]
        scores = [f32((top - gap) / value) for gap in gaps]
        masked = [False] * LANES
        if index % 2:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            extra = rng.randrange(90, 165)
            recip = f32(2.0 ** rng.uniform(-4, 4))
            chunk = output_chunk(scores, masked, const, rng, extra=extra, recip=recip)
            subnormal += sum(1 for w in chunk.expected if 0 < (w & 0x7FFFFFFF) < 0x00800000)
            zero += sum(1 for w in chunk.expected if (w & 0x7FFFFFFF) == 0)
            chunks.append(chunk)
    bench.log(f"{subnormal} subnormal and {zero} zero outputs expected")
    assert subnormal > 200 and zero > 200
    await run_chunks(bench, chunks)


@cocotb.test()
async def smx_path_recip(dut):
    """Normalized outputs with reciprocals over the whole finite FP32 range."""
    bench, rng = await start(dut, "smx_path_recip")
    chunks = []
    edges = [0x00000000, 0x80000000, 0x00000001, 0x80000001, 0x007FFFFF, 0x00800000, 0x7F7FFFFF,
             0xFF7FFFFF, 0x7E800000, 0x3F800000, 0x00400000]
    for index in range(400):
        if index < 3 * len(edges):
            recip = edges[index % len(edges)]
        else:
            recip = (rng.getrandbits(1) << 31) | (rng.randrange(255) << 23) | rng.getrandbits(23)
        const = ref.make_const(random_scale(rng))
        scores = gaussian_scores(rng, rng.choice([1.0, 10.0]))
        masked = [rng.random() < 0.1 for _ in range(LANES)]
        chunks.append(output_chunk(scores, masked, const, rng, extra=rng.choice([0, 1, 3, 10]),
                                   recip=recip, norm=True))
    words = [w for c in chunks for w in c.expected]
    huge = sum(1 for w in words if ((w >> 23) & 0xFF) >= 250)
    tiny = sum(1 for w in words if 0 < (w & 0x7FFFFFFF) < 0x00800000)
    negative = sum(1 for w in words if w >> 31)
    bench.log(f"{huge} outputs above 2^122, {tiny} subnormal and {negative} negative expected")
    assert huge > 0 and tiny > 0 and negative > 0
    await run_chunks(bench, chunks)


def score_tie(x, const):
    """True when |x * c| * 2^24 lies exactly half way between two integers."""
    exp = (x >> 23) & 0xFF
    if exp == 0xFF or const.zero:
        return False
    product = abs(ref.bits_value(x) * const.value()) * (1 << ref.FRAC_BITS)
    return product.denominator == 2 and product < ref.Y_LIMIT


@cocotb.test()
async def smx_path_ties(dut):
    """Ties in the rounding of Y, of d and of the outputs, normal and subnormal."""
    bench, rng = await start(dut, "smx_path_ties")
    chunks = []
    counts = {"score": 0, "sum": 0, "output": 0}

    # Scores x = m * 2^j with m odd, where x * c * 2^24 is an odd multiple of 1/2
    for _ in range(40):
        const = ref.make_const(f32(rng.choice(TYPICAL_SCALES + [-0.25, -1.0])))
        trailing = (const.sig & -const.sig).bit_length() - 1
        j = -25 - trailing - const.exp
        scores = []
        for _ in range(LANES):
            m = rng.choice([1, 3, 5, 7, 9, 11, 13, 15, 17, 33])
            x = f32(rng.choice([-1, 1]) * m * 2.0**j)
            scores.append(x)
            counts["score"] += score_tie(x, const)
        masked = [False] * LANES
        if len(chunks) % 2:
            chunks.append(stats_chunk(scores, masked, const))
        else:
            chunks.append(output_chunk(scores, masked, const, rng, extra=rng.choice([0, 1]), norm=False))

    # Sums of the form 2^40 + P * 2^16 with P odd, alone and with one more term of exactly 1
    # (n = -40) or 0 (n = -41) that breaks or keeps the tie
    found = broken = 0
    while found < 40:
        const = ref.make_const(f32(rng.choice(TYPICAL_SCALES)))
        value = float(const.value())
        pair = [0x00000000, f32(-rng.uniform(0.0, 1.0) / value)]
        fill = [0xFF800000] * (LANES - 3)
        lanes = [ref.make_score(x, False, const) for x in pair]
        if not ref.chunk_tie(lanes):
            continue
        last = [f32(-rng.uniform(39.01, 39.99) / value), f32(-rng.uniform(40.01, 40.99) / value)]
        assert [ref.make_score(x, False, const).y >> ref.FRAC_BITS for x in last] == [-40, -41]
        tie = stats_chunk(pair + [0xFF800000] + fill, [False] * LANES, const)
        one = stats_chunk(pair + [last[0]] + fill, [False] * LANES, const)
        zero = stats_chunk(pair + [last[1]] + fill, [False] * LANES, const)
        assert zero.expected.d == tie.expected.d
        broken += one.expected.d != tie.expected.d
        chunks += [tie, one, zero]
        found += 1
        counts["sum"] += 1
    while found < 60:
        const = ref.make_const(f32(rng.choice(TYPICAL_SCALES)))
        value = float(const.value())
        scores = [0x00000000] + [f32(-rng.uniform(0.0, 1.0) / value)]
        scores += [f32(-rng.uniform(30, 60) / value) for _ in range(rng.randrange(1, 6))]
        scores += [0xFF800000] * (LANES - len(scores))
        if ref.chunk_tie([ref.make_score(x, False, const) for x in scores]):
            chunks.append(stats_chunk(scores, [False] * LANES, const))
            found += 1
            counts["sum"] += 1
    bench.log(f"a term of 1 broke {broken} of 40 sum ties")
    assert broken >= 5

    # Subnormal outputs just above a tie, where only the bits shifted out below the rounding
    # frame decide: P * R = 2^(k + 23) + 1 modulo 2^(k + 24), shifted right by k
    found = 0
    while found < 30:
        const = ref.make_const(f32(rng.choice(TYPICAL_SCALES)))
        scores = gaussian_scores(rng, 2.0)
        lanes = [ref.make_score(x, False, const) for x in scores]
        row_max = ceil_max(lanes) + rng.randrange(0, 6)
        k = rng.choice([1, 2, 3, 5])
        for s in lanes:
            p, n = ref.pow2(s.y - row_max * (1 << ref.FRAC_BITS))
            modulus = 1 << (k + 24)
            r = ((1 << (k + 23)) + 1) * pow(p, -1, modulus) % modulus if p & 1 else 0
            if n <= -k - 1 and -k - n <= 254 and (1 << 23) <= r < (1 << 24):
                recip = ((-k - n) << 23) | (r & 0x7FFFFF)
                chunk = output_chunk(scores, [False] * LANES, const, rng, extra=row_max - ceil_max(lanes),
                                     recip=recip, norm=True)
                assert chunk.max_value == row_max
                chunks.append(chunk)
                found += 1
                break
    bench.log(f"{found} outputs decided below the rounding frame")

    # Outputs half way between subnormals, or between normals with a short reciprocal
    found = 0
    while found < 60:
        const = ref.make_const(f32(rng.choice(TYPICAL_SCALES)))
        scores = gaussian_scores(rng, 2.0)
        lanes = [ref.make_score(x, False, const) for x in scores]
        top = ceil_max(lanes)
        if found % 2:
            norm, recip, extra = False, 0x3F800000, rng.randrange(126, 130)
        else:
            norm, recip = True, f32((1 + rng.randrange(8) / 8) * 2.0 ** rng.randrange(-20, 20))
            extra = rng.choice([0, 1, 2, 127, 128])
        row_max = min(top + extra, M_LIMIT)
        ties = sum(ref.output_tie(s, row_max, recip, norm) for s in lanes)
        if ties:
            chunks.append(output_chunk(scores, [False] * LANES, const, rng, extra=extra, recip=recip,
                                       norm=norm))
            found += 1
            counts["output"] += ties
    bench.log(f"ties: {counts['score']} scores, {counts['sum']} sums, {counts['output']} outputs")
    assert counts["score"] >= 200 and counts["sum"] >= 40 and counts["output"] >= 60
    await run_chunks(bench, chunks)


@cocotb.test()
async def smx_path_stall(dut):
    """The same chunks under no stalls, light, heavy and bursty enable; results must not change."""
    bench, rng = await start(dut, "smx_path_stall")
    for stall, bubble in ((0.0, 0.0), (0.3, 0.2), (0.9, 0.0), (0.6, 0.7)):
        bench.stall, bench.bubble = stall, bubble
        chunks = []
        for _ in range(120):
            const = ref.make_const(random_scale(rng))
            scores = gaussian_scores(rng, 5.0)
            masked = random_mask(rng)
            if rng.random() < 0.5:
                chunks.append(stats_chunk(scores, masked, const))
            else:
                chunks.append(output_chunk(scores, masked, const, rng, extra=rng.randrange(0, 4)))
        bench.log(f"enable low {stall:.0%} of cycles, {bubble:.0%} bubbles")
        await run_chunks(bench, chunks)


@cocotb.test()
async def smx_path_reset(dut):
    """Reset in mid-traffic drops the chunks in flight; a chunk in the first cycle after it is kept."""
    bench, rng = await start(dut, "smx_path_reset")
    for round_index in range(4):
        chunks = []
        for _ in range(60):
            const = ref.make_const(random_scale(rng))
            scores = gaussian_scores(rng, 3.0)
            masked = random_mask(rng)
            if rng.random() < 0.5:
                chunks.append(stats_chunk(scores, masked, const))
            else:
                chunks.append(output_chunk(scores, masked, const, rng, extra=rng.randrange(0, 3)))
        reset_at = bench.cycle + rng.randrange(20, 60)
        await run_chunks(bench, chunks, reset_at=reset_at, reset_cycles=1 + round_index % 3)

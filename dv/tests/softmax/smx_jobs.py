"""Softmax jobs and their float64 checks"""

import math
from dataclasses import dataclass, field

import numpy as np

from checks import accuracy
from model import encode as enc
from model.errors import STATUS_OK
from tb.env import dma_load, dma_store, wait

RING_BASE = 0x0001_0000
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
JOB_SOURCE_BYTES = 0x0010_0000
JOB_DEST_BYTES = 0x0004_0000

LOG2E = 1.0 / math.log(2.0)
REL_LIMIT = 2.0**-16
NORMAL_MIN = 2.0**-126
ABS_LIMIT = REL_LIMIT * NORMAL_MIN
CANONICAL_NAN = 0x7FC00000
FP32 = 7
MX_BLOCK = 32

FMT_MXINT8, FMT_E5M2, FMT_E4M3, FMT_E3M2, FMT_E2M3, FMT_E2M1 = range(6)
FORMAT_NAMES = {0: "MXINT8", 1: "E5M2", 2: "E4M3", 3: "E3M2", 4: "E2M3", 5: "E2M1", 7: "FP32"}
ELEMENT_BITS = {0: 8, 1: 8, 2: 8, 3: 6, 4: 6, 5: 4}
ELEMENT_EMAX = {0: 0, 1: 15, 2: 8, 3: 4, 4: 2, 5: 2}
ML_DTYPE_NAMES = {1: "float8_e5m2", 2: "float8_e4m3fn", 3: "float6_e3m2fn", 4: "float6_e2m3fn", 5: "float4_e2m1fn"}

# Semaphores of the jobs built here
SEM_LOADS = 1
SEM_VQ = 2


def ceil_div(value, divisor):
    return -(-value // divisor)


def words(nbytes):
    return 32 * ceil_div(nbytes, 32)


def fp32_bits(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def block_bytes(fmt):
    return MX_BLOCK * ELEMENT_BITS[fmt] // 8


def stats_vector_bytes(rows):
    """Bytes V between the statistics vectors of a descriptor with rows rows."""
    return words(4 * rows)


def softmax_bytes(rows, cols, fmt=FP32, in_place=False, src_pad=0, dst_pad=0):
    """Scratchpad bytes that JobBuilder.softmax takes, with room for alignment."""
    src = rows * (words(4 * cols) + 32 * src_pad)
    if fmt == FP32:
        dst = 0 if in_place else rows * (words(4 * cols) + 32 * dst_pad)
    else:
        nb = ceil_div(cols, MX_BLOCK)
        dst = rows * (words(nb * block_bytes(fmt)) + 32 * dst_pad) + rows * (nb + 3)
    return src + dst + 4 * stats_vector_bytes(rows) + 96


def record_addr(job_id):
    return RECORDS + 64 * job_id


# Element codes as ml-dtypes reads them


def ml_dtype(name):
    """An ml-dtypes type by name.

    ml-dtypes is imported on first use, because loading it takes about a
    second of CPU time and FP32 jobs never need it.
    """
    import ml_dtypes

    return getattr(ml_dtypes, name)


def element_values(fmt, codes):
    """Values of element codes, from ml-dtypes (MXINT8 as two's complement times 2^-6)."""
    codes = np.asarray(codes, dtype=np.uint8)
    if fmt == FMT_MXINT8:
        return codes.view(np.int8).astype(np.float64) * 2.0**-6
    with np.errstate(invalid="ignore"):
        return codes.view(ml_dtype(ML_DTYPE_NAMES[fmt])).astype(np.float64)


def element_grid(fmt):
    """Sorted non-negative finite values of an element format."""
    bits = ELEMENT_BITS[fmt]
    values = element_values(fmt, np.arange(1 << bits).astype(np.uint8))
    values = values[np.isfinite(values) & (values >= 0)]
    return np.unique(values)


def unpack_codes(fmt, data, count):
    """count element codes from packed bytes, element e at bits [e * w + w - 1 : e * w]."""
    width = ELEMENT_BITS[fmt]
    bits = np.unpackbits(np.frombuffer(bytes(data), dtype=np.uint8), bitorder="little")
    bits = bits[: count * width].reshape(count, width).astype(np.uint16)
    return (bits << np.arange(width, dtype=np.uint16)).sum(axis=1).astype(np.uint8)


def scale_values(codes):
    return np.asarray(codes, dtype=np.uint8).view(ml_dtype("float8_e8m0fnu")).astype(np.float64)


# Float64 references


def scaled_log2(scores, scale, causal=False, q0=0, k0=0):
    """y = x * scale * log2(e) in float64, with masked scores at -Inf; NaN stays NaN."""
    scores = np.asarray(scores, dtype=np.float32)
    rows, cols = scores.shape
    with np.errstate(invalid="ignore", over="ignore"):
        y = scores.astype(np.float64) * float(np.float32(scale)) * LOG2E
    masked = np.zeros((rows, cols), dtype=bool)
    if causal:
        masked = (k0 + np.arange(cols))[None, :] > (q0 + np.arange(rows))[:, None]
    # Scores past 2^23 / |c| saturate in the fixed point
    y = np.where(np.isfinite(y), np.clip(y, -(2.0**23), 2.0**23), y)
    y[masked] = -np.inf
    return y, masked


def row_specials(scores, masked):
    """Per row: whether an unmasked score is NaN, and whether one is +Inf."""
    scores = np.asarray(scores, dtype=np.float32)
    live = ~masked
    return (np.isnan(scores) & live).any(axis=1), ((scores == np.inf) & live).any(axis=1)


def within_limit(seen, reference):
    """Mask of results inside the output limit: 2^-16 relative from 2^-126 up, 2^-142 absolute below."""
    seen = np.asarray(seen, dtype=np.float64)
    reference = np.asarray(reference, dtype=np.float64)
    error = np.abs(seen - reference)
    big = np.abs(reference) >= NORMAL_MIN
    return np.where(big, error <= REL_LIMIT * np.abs(reference), error <= ABS_LIMIT)


def fp32_words(data, rows, cols, pitch):
    out = np.zeros((rows, cols), dtype=np.uint32)
    for row in range(rows):
        out[row] = np.frombuffer(bytes(data[row * pitch : row * pitch + 4 * cols]), dtype="<u4")
    return out


def as_fp32(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32)


# Checks of one SOFTMAX


@dataclass
class Stats:
    m: np.ndarray
    d: np.ndarray
    alpha: np.ndarray
    recip: np.ndarray


def read_stats(read, addr, rows):
    vector = stats_vector_bytes(rows)
    data = read(addr, 4 * vector)
    bits = [np.frombuffer(bytes(data[k * vector : k * vector + 4 * rows]), dtype="<u4").copy() for k in range(4)]
    return Stats(*bits)


def old_maximum(m_old):
    """The old M as a merge takes it: ceil, limited to +/-2^23, when finite."""
    m_old = np.asarray(m_old, dtype=np.float64)
    with np.errstate(invalid="ignore"):
        return np.where(np.isfinite(m_old), np.clip(np.ceil(m_old), -(2.0**23), 2.0**23), m_old)


def expected_recip(d):
    """RNE(1 / d) with the special cases of the Row statistics rules, as FP32 bits."""
    d = np.asarray(as_fp32(d), dtype=np.float64)
    out = np.zeros(d.shape, dtype=np.uint32)
    for index, value in enumerate(d):
        if np.isnan(value):
            out[index] = CANONICAL_NAN
        elif abs(value) < NORMAL_MIN:
            out[index] = 0
        elif abs(value) >= 2.0**126:
            out[index] = 0x80000000 if value < 0 else 0
        else:
            out[index] = fp32_bits(np.float32(1.0 / value))
    return out


@dataclass
class SoftmaxRun:
    """One SOFTMAX descriptor as a test built it, with where its results end up in system memory."""

    label: str
    scores: np.ndarray
    scale: float
    fmt: int = FP32
    init: int = 1
    norm: int = 1
    causal: int = 0
    q0: int = 0
    k0: int = 0
    round: int = 0
    old_m: np.ndarray = None
    old_d: np.ndarray = None
    result_addr: int = 0
    result_pitch: int = 0
    scale_result_addr: int = 0
    scale_result_pitch: int = 0
    stats_result_addr: int = 0
    rows_checked: int = 0
    outputs_checked: int = 0
    largest_error: float = 0.0
    tiny_checked: int = 0
    tiny_worst: float = 0.0

    @property
    def rows(self):
        return self.scores.shape[0]

    @property
    def cols(self):
        return self.scores.shape[1]

    def read_results(self, read):
        """FP32 result bits (fmt 7), or (element codes, scale codes) for an MX format."""
        rows, cols = self.rows, self.cols
        if self.fmt == FP32:
            data = read(self.result_addr, (rows - 1) * self.result_pitch + 4 * cols)
            return fp32_words(data, rows, cols, self.result_pitch)
        nb = ceil_div(cols, MX_BLOCK)
        row_bytes = nb * block_bytes(self.fmt)
        data = read(self.result_addr, (rows - 1) * self.result_pitch + row_bytes)
        codes = np.stack([unpack_codes(self.fmt, data[r * self.result_pitch : r * self.result_pitch + row_bytes], nb * MX_BLOCK)
                          for r in range(rows)])
        scale_data = read(self.scale_result_addr, (rows - 1) * self.scale_result_pitch + nb)
        scales = np.stack([np.frombuffer(bytes(scale_data[r * self.scale_result_pitch : r * self.scale_result_pitch + nb]), dtype=np.uint8)
                           for r in range(rows)])
        return codes, scales

    def check(self, read):
        """Every check of the specification's rules and limits that float64 can make; returns failure texts."""
        failures = []
        stats = read_stats(read, self.stats_result_addr, self.rows)
        y, masked = scaled_log2(self.scores, self.scale, self.causal, self.q0, self.k0)
        nan_score, pos_inf = row_specials(self.scores, masked)
        old_m = np.full(self.rows, -np.inf) if self.init else old_maximum(as_fp32(self.old_m))
        old_d = np.zeros(self.rows) if self.init else as_fp32(self.old_d).astype(np.float64)
        m_nan = nan_score | np.isnan(old_m)
        m_inf = ~m_nan & (pos_inf | (old_m == np.inf))
        d_nan = m_nan | m_inf | np.isnan(old_d)
        m_seen = as_fp32(stats.m).astype(np.float64)
        d_seen = as_fp32(stats.d).astype(np.float64)
        expected = np.zeros((self.rows, self.cols))
        nan_rows = d_nan.copy()

        # Check the statistics row by row
        for row in range(self.rows):
            where = f"{self.label} row {row}"
            if m_nan[row] or m_inf[row]:
                want = (CANONICAL_NAN if m_nan[row] else 0x7F800000, CANONICAL_NAN, CANONICAL_NAN, CANONICAL_NAN)
                got = (stats.m[row], stats.d[row], stats.alpha[row], stats.recip[row])
                if got != want:
                    failures.append(f"{where}: statistics {[hex(value) for value in got]}, expected {[hex(value) for value in want]}")
                continue
            live = np.isfinite(y[row])
            if not live.any() and old_m[row] == -np.inf and old_d[row] == 0:
                if stats.m[row] != 0xFF800000 or stats.d[row] != 0 or stats.alpha[row] != 0x3F800000 or stats.recip[row] != 0:
                    failures.append(f"{where}: empty row gives M 0x{stats.m[row]:08x} d 0x{stats.d[row]:08x} alpha 0x{stats.alpha[row]:08x} "
                                    f"recip 0x{stats.recip[row]:08x}, expected -Inf, +0, 1, +0")
                continue

            # Check M' is the ceiling of the largest y, up to the fixed point's own error
            top = np.max(y[row][live]) if live.any() else -np.inf
            slack = 2.0**-24 + abs(top) * 2.0**-30 if np.isfinite(top) else 0.0
            choices = {math.ceil(top - slack), math.ceil(top + slack)} if np.isfinite(top) else {-np.inf}
            choices = {max(choice, old_m[row]) for choice in choices}
            m_new = m_seen[row]
            if m_new not in choices:
                failures.append(f"{where}: M {m_new} is not one of {sorted(choices)}")
                continue

            # Check d', alpha and recip
            with np.errstate(over="ignore"):
                terms = np.exp2(y[row][live] - m_new)
            carried = 0.0
            if old_m[row] == m_new:
                carried = old_d[row]
            elif np.isfinite(old_m[row]):
                carried = old_d[row] * 2.0 ** (old_m[row] - m_new)
                if abs(carried) < NORMAL_MIN:
                    carried = 0.0
            d_ref = math.fsum(terms) + carried
            if d_nan[row]:
                if stats.d[row] != CANONICAL_NAN:
                    failures.append(f"{where}: d 0x{stats.d[row]:08x} from a NaN old d, expected 0x7fc00000")
            elif not abs(d_seen[row] - d_ref) <= REL_LIMIT * abs(d_ref) + ABS_LIMIT:
                failures.append(f"{where}: d {d_seen[row]!r} against float64 {d_ref!r}")
            if old_m[row] == m_new:
                alpha = 1.0
            elif old_m[row] == -np.inf:
                alpha = 0.0
            else:
                alpha = 2.0 ** (old_m[row] - m_new)
                alpha = alpha if alpha >= 2.0**-149 else 0.0
            if stats.alpha[row] != fp32_bits(alpha):
                failures.append(f"{where}: alpha 0x{stats.alpha[row]:08x}, expected {alpha!r}")
            recip = expected_recip(stats.d[row : row + 1])[0]
            if stats.recip[row] != recip:
                failures.append(f"{where}: recip 0x{stats.recip[row]:08x}, expected 0x{recip:08x} from d 0x{stats.d[row]:08x}")
            if d_nan[row]:
                continue
            with np.errstate(over="ignore", under="ignore"):
                expected[row] = np.where(np.isfinite(y[row]), np.exp2(y[row] - m_new), 0.0)
            if self.norm:
                # A recip flushed to zero gives zeros of its sign
                expected[row] = expected[row] / d_ref if recip & 0x7FFFFFFF else (-0.0 if recip else 0.0)
            self.rows_checked += 1

        # Check the results against float64
        results = self.read_results(read)
        if self.fmt == FP32:
            failures += self.check_fp32(results, expected, nan_rows)
        else:
            failures += check_mx(self.label, self.fmt, results[0], results[1], expected, nan_rows, bool(self.round))
            self.outputs_checked += int((~nan_rows).sum()) * self.cols
        return failures

    def check_fp32(self, bits, expected, nan_rows):
        failures = []
        for row in np.nonzero(nan_rows)[0]:
            odd = np.nonzero(bits[row] != CANONICAL_NAN)[0]
            if odd.size:
                failures.append(f"{self.label} row {row}: {odd.size} results of a NaN row are not 0x7FC00000 (column {odd[0]}: 0x{bits[row][odd[0]]:08x})")
        scope = ~nan_rows
        seen = as_fp32(bits).astype(np.float64)
        good = within_limit(seen, expected)
        small = np.abs(expected) < NORMAL_MIN
        bad = np.argwhere(scope[:, None] & ~good & ~small)
        if bad.size:
            row, col = bad[0]
            failures.append(f"{self.label}: {len(bad)} results outside the 2^-16 limit, first ({row}, {col}) {seen[row, col]!r} against "
                            f"{expected[row, col]!r}")

        # Report results below 2^-126 apart, with their error in units of 2^-149
        below = scope[:, None] & small
        if below.any():
            self.tiny_checked += int(below.sum())
            self.tiny_worst = max(self.tiny_worst, float(np.abs(seen - expected)[below].max()))
        tiny = np.argwhere(below & ~good)
        if tiny.size:
            errors = np.abs(seen - expected)[tuple(tiny.T)] / 2.0**-149
            row, col = tiny[int(np.argmax(errors))]
            failures.append(f"{self.label}: {len(tiny)} results below 2^-126 outside the 2^-142 limit, largest error {errors.max():.1f} x 2^-149 "
                            f"at ({row}, {col}), {seen[row, col]!r} against {expected[row, col]!r}")
        zero_bits = np.where(np.signbit(expected), 0x80000000, 0)
        zeros = scope[:, None] & (expected == 0) & (bits != zero_bits)
        if zeros.any():
            row, col = np.argwhere(zeros)[0]
            failures.append(f"{self.label}: ({row}, {col}) gives 0x{bits[row, col]:08x}, expected the zero 0x{zero_bits[row, col]:08x}")
        big = scope[:, None] & (np.abs(expected) >= NORMAL_MIN)
        if big.any():
            relative = np.abs(seen - expected)[big] / np.abs(expected[big])
            self.largest_error = max(self.largest_error, float(relative.max()))
        self.outputs_checked += int(scope.sum()) * self.cols
        return failures


def check_mx(label, fmt, codes, scales, expected, nan_rows, stochastic):
    """MX results against float64 values known to 2^-16: the scale choice and each element's rounding.

    An element must be the nearest grid value (or, with stochastic rounding,
    one of the two neighbours) of some value within the limit of the
    expected one. Blocks of NaN rows must hold scale 0xFF and zero elements.
    """
    failures = []
    rows, cols = expected.shape
    nb = ceil_div(cols, MX_BLOCK)
    grid = element_grid(fmt)
    largest = grid[-1]
    emax = ELEMENT_EMAX[fmt]
    padded = np.zeros((rows, nb * MX_BLOCK))
    padded[:, :cols] = expected
    for row in range(rows):
        for block in range(nb):
            where = f"{label} row {row} block {block}"
            scale = int(scales[row, block])
            chunk = codes[row, block * MX_BLOCK : (block + 1) * MX_BLOCK]
            if nan_rows[row]:
                if scale != 0xFF or chunk.any():
                    failures.append(f"{where}: NaN row gives scale 0x{scale:02x} and elements {chunk[:4]}")
                continue
            values = padded[row, block * MX_BLOCK : (block + 1) * MX_BLOCK]
            low = np.maximum(values * (1 - REL_LIMIT) - ABS_LIMIT, 0.0)
            high = values * (1 + REL_LIMIT) + ABS_LIMIT
            top_low, top_high = low.max(), high.max()

            # Check the scale byte
            allowed = {0} if top_low == 0 else set()
            exponents = [min(max(math.floor(math.log2(top)) - emax, -127), 127) + 127 for top in (top_low, top_high) if top > 0]
            if exponents:
                allowed |= set(range(min(exponents), max(exponents) + 1))
            if scale not in allowed:
                failures.append(f"{where}: scale 0x{scale:02x}, expected one of {sorted(allowed)} for a largest value of {values.max()!r}")
                continue
            if scale == 0 and values.max() == 0:
                if chunk.any():
                    failures.append(f"{where}: a zero block holds elements {chunk[np.nonzero(chunk)[0][:4]]}")
                continue

            # Check each element against the grid around its value
            unit = 2.0 ** (scale - 127)
            got = element_values(fmt, chunk)
            q_low = np.minimum(low / unit, largest)
            q_high = np.minimum(high / unit, largest)
            if stochastic:
                first = grid[np.maximum(np.searchsorted(grid, q_low, side="right") - 1, 0)]
                last = grid[np.minimum(np.searchsorted(grid, q_high, side="left"), grid.size - 1)]
            else:
                first = nearest(grid, q_low)
                last = nearest(grid, q_high)
            bad = np.nonzero(~((got >= first) & (got <= last)))[0]
            if bad.size:
                e = bad[0]
                failures.append(f"{where}: {bad.size} elements off, element {e} is {got[e]!r} x 2^{scale - 127} for {values[e]!r} "
                                f"(allowed {first[e]!r} to {last[e]!r})")
    return failures


def nearest(grid, values):
    """Nearest grid value, ties to either neighbour's lower one (the range check covers ties)."""
    index = np.clip(np.searchsorted(grid, values), 1, grid.size - 1)
    below, above = grid[index - 1], grid[index]
    return np.where(values - below <= above - values, below, above)


# Building jobs


class Allocator:
    def __init__(self, base, limit):
        self.next = base
        self.limit = limit

    def take(self, size, align=32):
        addr = ceil_div(self.next, align) * align
        if addr + size > self.limit:
            raise MemoryError(f"{size} bytes do not fit below 0x{self.limit:x}")
        self.next = addr + size
        return addr


class Host:
    """Where a test's inputs are placed and its results read: the block's AXI memory, or the model's alone."""

    def __init__(self, model, load, read, spm_bytes, training, fail_reads=None):
        self.model = model
        self.load = load
        self.read = read
        self.spm_bytes = spm_bytes
        self.training = training
        self.fail_reads = fail_reads

    @classmethod
    def for_env(cls, env, model):
        return cls(model, lambda addr, data: env.load(model, addr, data), lambda addr, count: env.mem.read(addr, count), env.spm_bytes,
                   bool(env.training), lambda lo, hi, resp: env.add_error(model, lo, hi, resp, on_write=False))

    @classmethod
    def for_model(cls, model):
        return cls(model, lambda addr, data: model.mem.write(addr, bytes(data)), lambda addr, count: model.mem.read(addr, count),
                   model.spm_bytes, model.training, lambda lo, hi, resp: model.mem.add_error(lo, hi, resp, True, False))


class JobBuilder:
    """The descriptors of one job, with its own windows of system memory and the whole scratchpad.

    Loads signal SEM_LOADS, and every VQ descriptor signals SEM_VQ. body()
    puts the loads first, one WAIT in front of the VQ work and one in front
    of the stores.
    """

    def __init__(self, host, rng, number, spm_base=0, spm_limit=None):
        self.host = host
        self.rng = rng
        self.mem = Allocator(SOURCE + number * JOB_SOURCE_BYTES, SOURCE + (number + 1) * JOB_SOURCE_BYTES)
        self.dest = Allocator(DEST + number * JOB_DEST_BYTES, DEST + (number + 1) * JOB_DEST_BYTES)
        self.spm = Allocator(spm_base, host.spm_bytes if spm_limit is None else spm_limit)
        self.loads = []
        self.work = []
        self.stores = []
        self.runs = []

    def garbage(self, count):
        return bytearray(self.rng.integers(0, 256, count, dtype=np.uint8).tobytes())

    def put(self, data, align=32, spm_addr=None):
        """Stage bytes in system memory at a random offset and load them; returns the scratchpad address."""
        src = self.mem.take(len(data) + 64, 64) + int(self.rng.integers(0, 64))
        self.host.load(src, bytes(data))
        dst = self.spm.take(len(data), align) if spm_addr is None else spm_addr
        self.loads.append(dma_load(src, dst, len(data), sem=SEM_LOADS))
        return dst

    def store(self, spm_addr, nbytes, rows=1, spm_row=0, sem=None):
        """A store of scratchpad rows to fresh system memory, at the same pitch; returns the system address."""
        span = (rows - 1) * spm_row + nbytes
        dst = self.dest.take(span + 64, 64) + int(self.rng.integers(0, 32))
        self.stores.append(dma_store(spm_addr, dst, nbytes, rows=rows, spm_row=spm_row, mem_row=spm_row, sem=sem))
        return dst

    def room(self):
        return self.spm.limit - self.spm.next

    def table(self, values, pitch):
        rows, cols = values.shape
        image = self.garbage((rows - 1) * pitch + 4 * cols)
        for row in range(rows):
            image[row * pitch : row * pitch + 4 * cols] = np.asarray(values[row], dtype="<f4").tobytes()
        return image

    def softmax(self, label, scores, scale, fmt=FP32, init=1, norm=1, causal=0, q0=0, k0=0, round_mode=0, flag_mode=enc.FLAGS_STICKY,
                in_place=False, old=None, src_pad=0, dst_pad=0, scale_pad=0, signal=True):
        """Load a score table (and old statistics), add one SOFTMAX and the stores of its results; returns its SoftmaxRun."""
        scores = np.asarray(scores, dtype=np.float32)
        rows, cols = scores.shape
        src_pitch = words(4 * cols) + 32 * src_pad
        src = self.put(self.table(scores, src_pitch))
        run = SoftmaxRun(label, scores, float(np.float32(scale)), fmt, init, norm, causal, q0, k0, round_mode)
        vector = stats_vector_bytes(rows)
        stats_image = self.garbage(4 * vector)
        if old is not None:
            run.old_m = np.asarray(old[0], dtype=np.float32).view(np.uint32)
            run.old_d = np.asarray(old[1], dtype=np.float32).view(np.uint32)
            stats_image[: 4 * rows] = run.old_m.astype("<u4").tobytes()
            stats_image[vector : vector + 4 * rows] = run.old_d.astype("<u4").tobytes()
        stats = self.put(stats_image)
        scale_addr = scale_pitch = 0
        if fmt == FP32:
            if in_place:
                dst, dst_pitch = src, src_pitch
            else:
                dst_pitch = words(4 * cols) + 32 * dst_pad
                dst = self.spm.take((rows - 1) * dst_pitch + 4 * cols)
            result_bytes = 4 * cols
        else:
            nb = ceil_div(cols, MX_BLOCK)
            result_bytes = nb * block_bytes(fmt)
            dst_pitch = words(result_bytes) + 32 * dst_pad
            dst = self.spm.take((rows - 1) * dst_pitch + result_bytes)
            scale_pitch = nb + scale_pad
            scale_addr = self.spm.take((rows - 1) * scale_pitch + nb, 1)
        self.work.append(enc.Softmax(
            fmt=fmt, round=round_mode, flag_mode=flag_mode, init=init, norm=norm, causal=causal, rows=rows, cols=cols, src_addr=src,
            dst_addr=dst, scale_addr=scale_addr, src_pitch=src_pitch, dst_pitch=dst_pitch, scale_pitch=scale_pitch, stats_addr=stats,
            scale=fp32_bits(scale), q0=q0, k0=k0, **(enc.signal_fields(SEM_VQ) if signal else {}),
        ))
        run.result_addr = self.store(dst, result_bytes, rows, dst_pitch)
        run.result_pitch = dst_pitch
        if fmt != FP32:
            run.scale_result_addr = self.store(scale_addr, nb, rows, scale_pitch)
            run.scale_result_pitch = scale_pitch
        run.stats_result_addr = self.store(stats, 4 * vector)
        self.runs.append(run)
        return run

    def body(self):
        signals = sum(1 for desc in self.work if getattr(desc, "signal_en", 0))
        body = list(self.loads)
        if self.work:
            body.append(wait(enc.QUEUE_VQ, SEM_LOADS, len(self.loads)))
            body += self.work
        if self.stores:
            body.append(wait(enc.QUEUE_DMA, SEM_VQ, signals))
            body += self.stores
        return body


@dataclass
class Expectation:
    """The outcome the model must give a job, and the checks of its results."""

    job_id: int
    label: str
    status: int = STATUS_OK
    error: int = 0
    index: int = None
    flags: int = None
    checks: list = field(default_factory=list)


class Scenario:
    """A ring of jobs with what each must give; runs on the block or on the model alone."""

    def __init__(self, host, rng, ring_entries=512, first_job=1):
        self.host = host
        self.rng = rng
        self.ring = enc.Ring(RING_BASE, ring_entries)
        self.expectations = []
        self.job_id = first_job
        self.jobs = 0
        self.judged = set()

    def builder(self, **kwargs):
        builder = JobBuilder(self.host, self.rng, self.jobs, **kwargs)
        self.jobs += 1
        return builder

    def add(self, label, body, checks=(), status=STATUS_OK, error=0, index=None, flags=None, seed=0):
        job_id = self.job_id
        self.job_id += 1
        self.ring.add_job(job_id, body, record_addr(job_id), seed=seed, irq=1)
        self.expectations.append(Expectation(job_id, label, status, error, index, flags, list(checks)))
        return job_id

    def add_builder(self, label, builder, extra_checks=(), **kwargs):
        return self.add(label, builder.body(), [run.check for run in builder.runs] + list(extra_checks), **kwargs)

    def judge(self, results):
        """Check the model's outcome of every job in results and run its float64 checks on memory; returns failure texts."""
        failures = []
        by_job = {result.job_id: result for result in results}
        for expectation in self.expectations:
            result = by_job.get(expectation.job_id)
            if result is None or expectation.job_id in self.judged:
                continue
            self.judged.add(expectation.job_id)
            outcome = (result.status, result.error)
            if outcome != (expectation.status, expectation.error):
                failures.append(f"job {expectation.job_id} ({expectation.label}): model outcome status {result.status} error 0x{result.error:02x} "
                                f"index {result.index}, expected status {expectation.status} error 0x{expectation.error:02x}")
                continue
            if expectation.index is not None and result.index != expectation.index:
                failures.append(f"job {expectation.job_id} ({expectation.label}): failing index {result.index}, expected {expectation.index}")
            if expectation.flags is not None and result.status == STATUS_OK and result.flags != expectation.flags:
                failures.append(f"job {expectation.job_id} ({expectation.label}): flags 0x{result.flags:x}, expected 0x{expectation.flags:x}")
            for check in expectation.checks:
                failures += check(self.host.read)
        return failures

    def unjudged(self):
        """Failure texts for jobs that no judged run held."""
        return [f"job {expectation.job_id} ({expectation.label}): the model did not run it" for expectation in self.expectations
                if expectation.job_id not in self.judged]


def run_on_model(scenario):
    """Run a scenario's ring on the model alone; returns its results."""
    model = scenario.host.model
    model.load_ring(scenario.ring)
    return model.run()


# Attention


@dataclass
class AttentionShape:
    queries: int = 16
    head: int = 32
    values: int = 16
    keys: int = 197
    tile: int = 64
    causal: int = 0
    q0: int = 0
    k_first: int = 0
    spread: float = 1.0


class AttentionJob:
    """Tiled attention as the runtime runs it, with the float64 check of O.

    Per key tile: GEMM S = Q K^T, SOFTMAX into MXFP8 E4M3 P (init on the
    first tile), VEC rowscale alpha on O (not on the first tile) and GEMM
    O = P V (acc=load after the first tile), then VEC rowscale recip.
    Semaphores: 1 loads, 2 S ready, 3 P and O ready for the array, 4 P V
    done, 5 O final.
    """

    def __init__(self, builder, shape, label):
        self.builder = builder
        self.shape = shape
        self.label = label
        rng = builder.rng
        fmt = FMT_E4M3
        self.scale = float(np.float32(1.0 / math.sqrt(shape.head)))
        self.q = mx_operand(rng, fmt, shape.queries, shape.head, shape.spread)
        self.k = mx_operand(rng, fmt, shape.keys, shape.head, shape.spread)
        self.vt = mx_operand(rng, fmt, shape.values, shape.keys, 1.0)
        self.descs = []
        self.build()

    def build(self):
        b = self.builder
        shape = self.shape
        q_addr, q_scales = self.q.place(b)
        k_addr, k_scales = self.k.place(b)
        vt_addr, vt_scales = self.vt.place(b)
        s_pitch = words(4 * shape.tile)
        s_addr = b.spm.take((shape.queries - 1) * s_pitch + 4 * shape.tile)
        p_blocks = ceil_div(shape.tile, MX_BLOCK)
        p_pitch = words(p_blocks * block_bytes(FMT_E4M3))
        p_addr = b.spm.take(shape.queries * p_pitch)
        p_scales = b.spm.take(shape.queries * p_blocks, 1)
        o_pitch = words(4 * shape.values)
        o_addr = b.spm.take(shape.queries * o_pitch)
        vector = stats_vector_bytes(shape.queries)
        stats = b.spm.take(4 * vector)
        loads = list(b.loads)
        body = loads + [wait(enc.QUEUE_ARRAY, 1, len(loads))]
        tiles = ceil_div(shape.keys, shape.tile)
        self.tile_cols = []
        for tile in range(tiles):
            first = tile * shape.tile
            count = min(shape.tile, shape.keys - first)
            self.tile_cols.append(count)
            body.append(enc.Gemm(
                fmt_a=FMT_E4M3, fmt_b=FMT_E4M3, m=shape.queries, n=count, k=shape.head, a_addr=q_addr, a_scale_addr=q_scales,
                b_addr=k_addr + first * self.k.pitch, b_scale_addr=k_scales + first * self.k.scale_pitch, out_addr=s_addr,
                a_pitch=self.q.pitch, b_pitch=self.k.pitch, out_pitch=s_pitch, a_scale_pitch=self.q.scale_pitch,
                b_scale_pitch=self.k.scale_pitch, panel=1, **enc.signal_fields(2)))
            body.append(wait(enc.QUEUE_VQ, 2, 1))
            if tile:
                body.append(wait(enc.QUEUE_VQ, 4, 1))
            body.append(enc.Softmax(
                fmt=FMT_E4M3, flag_mode=enc.FLAGS_STICKY, init=int(tile == 0), norm=0, causal=shape.causal, rows=shape.queries,
                cols=count, src_addr=s_addr, dst_addr=p_addr, scale_addr=p_scales, src_pitch=s_pitch, dst_pitch=p_pitch,
                scale_pitch=p_blocks, stats_addr=stats, scale=fp32_bits(self.scale), q0=shape.q0 if shape.causal else 0,
                k0=shape.k_first + first if shape.causal else 0, **enc.signal_fields(3)))
            if tile:
                body.append(enc.Vec(ops=0, rowscale=1, flag_mode=enc.FLAGS_STICKY, rows=shape.queries, cols=shape.values, src_addr=o_addr,
                                    dst_addr=o_addr, src_pitch=o_pitch, dst_pitch=o_pitch, stats_addr=stats, **enc.signal_fields(3)))
            body.append(wait(enc.QUEUE_ARRAY, 3, 2 if tile else 1))
            block = first // MX_BLOCK
            body.append(enc.Gemm(
                fmt_a=FMT_E4M3, fmt_b=FMT_E4M3, acc=int(tile > 0), m=shape.queries, n=shape.values, k=count, a_addr=p_addr,
                a_scale_addr=p_scales, b_addr=vt_addr + block * block_bytes(FMT_E4M3), b_scale_addr=vt_scales + block, out_addr=o_addr,
                a_pitch=p_pitch, b_pitch=self.vt.pitch, out_pitch=o_pitch, a_scale_pitch=p_blocks, b_scale_pitch=self.vt.scale_pitch,
                panel=1, **enc.signal_fields(4)))
        body.append(wait(enc.QUEUE_VQ, 4, 1))
        body.append(enc.Vec(ops=0, rowscale=2, flag_mode=enc.FLAGS_STICKY, rows=shape.queries, cols=shape.values, src_addr=o_addr,
                            dst_addr=o_addr, src_pitch=o_pitch, dst_pitch=o_pitch, stats_addr=stats, **enc.signal_fields(5)))
        body.append(wait(enc.QUEUE_DMA, 5, 1))
        self.o_mem = b.store(o_addr, 4 * shape.values, shape.queries, o_pitch)
        self.o_pitch = o_pitch
        self.stats_mem = b.store(stats, 4 * vector)
        last = self.tile_cols[-1]
        self.s_mem = b.store(s_addr, 4 * last, shape.queries, s_pitch)
        self.s_pitch = s_pitch
        last_blocks = ceil_div(last, MX_BLOCK)
        self.p_mem = b.store(p_addr, last_blocks * block_bytes(FMT_E4M3), shape.queries, p_pitch)
        self.p_pitch = p_pitch
        self.p_scale_mem = b.store(p_scales, last_blocks, shape.queries, p_blocks)
        self.p_scale_pitch = p_blocks
        body += b.stores
        self.body = body

    def reference(self):
        """Float64 attention on the dequantized operands: (O, weights, d, delta_S per row, fully masked rows, y)."""
        shape = self.shape
        q, k, v = self.q.values(), self.k.values(), self.vt.values().T
        scores = q @ k.T
        y = scores * self.scale * LOG2E
        if shape.causal:
            positions = shape.k_first + np.arange(shape.keys)
            masked = positions[None, :] > (shape.q0 + np.arange(shape.queries))[:, None]
        else:
            masked = np.zeros(y.shape, dtype=bool)
        y = np.where(masked, -np.inf, y)
        empty = masked.all(axis=1)
        top = np.where(empty, 0.0, np.max(np.where(masked, -np.inf, y), axis=1))
        top = np.ceil(top)
        powers = np.where(masked, 0.0, np.exp2(y - top[:, None]))
        d = powers.sum(axis=1)
        weights = np.where(empty[:, None], 0.0, powers / np.where(empty, 1.0, d)[:, None])
        out = weights @ v

        # Bound the score GEMM per query and key with the GEMM accuracy bound
        pairs_q = np.repeat(q, shape.keys, axis=0)
        pairs_k = np.tile(k, (shape.queries, 1))
        delta, _ = accuracy.bounds(FMT_E4M3, FMT_E4M3, pairs_q, pairs_k)
        delta = np.where(masked, 0.0, delta.reshape(shape.queries, shape.keys)).max(axis=1)
        return out, weights, d, delta, empty, y, v

    def check(self, read):
        shape = self.shape
        failures = []
        data = read(self.o_mem, (shape.queries - 1) * self.o_pitch + 4 * shape.values)
        seen = as_fp32(fp32_words(data, shape.queries, shape.values, self.o_pitch)).astype(np.float64)
        out, weights, d, delta, empty, _, v = self.reference()
        c = abs(self.scale * LOG2E)
        safe_d = np.where(empty, 1.0, d)
        bound = (2.0**-3 * weights + 2.0**-18 / safe_d[:, None]) @ np.abs(v)
        bound += (2.0**-14 + 2 * c * math.log(2.0) * delta)[:, None] * (weights @ np.abs(v))
        bound[empty] = 0.0
        error = np.abs(seen - out)
        bad = np.argwhere(~(error <= bound))
        if bad.size:
            row, col = bad[0]
            failures.append(f"{self.label}: {len(bad)} outputs of O outside the bound, first ({row}, {col}) {seen[row, col]!r} against "
                            f"{out[row, col]!r} (bound {bound[row, col]:.3e})")
        live = ~empty
        self.largest = float((error[live] / np.maximum(bound[live], 1e-300)).max()) if live.any() else 0.0
        self.empty_rows = int(empty.sum())

        # Check the statistics of fully masked rows
        stats = read_stats(read, self.stats_mem, shape.queries)
        for row in np.nonzero(empty)[0]:
            got = (stats.m[row], stats.d[row], stats.alpha[row], stats.recip[row])
            if got != (0xFF800000, 0, 0x3F800000, 0):
                failures.append(f"{self.label}: fully masked row {row} ends with statistics {[hex(value) for value in got]}, expected -Inf, +0, 1, +0")
        return failures


@dataclass
class MxOperand:
    fmt: int
    rows: int
    k: int
    codes: np.ndarray
    scales: np.ndarray
    pitch: int
    scale_pitch: int

    def values(self):
        """Dequantized elements, zero past K, from ml-dtypes."""
        elements = element_values(self.fmt, self.codes[:, : self.k])
        return elements * np.repeat(scale_values(self.scales), MX_BLOCK, axis=1)[:, : self.k]

    def place(self, builder):
        nb = self.scales.shape[1]
        image = builder.garbage((self.rows - 1) * self.pitch + nb * block_bytes(self.fmt))
        for row in range(self.rows):
            packed = pack_codes(self.fmt, self.codes[row])
            image[row * self.pitch : row * self.pitch + len(packed)] = packed
        addr = builder.put(image)
        scale_image = builder.garbage((self.rows - 1) * self.scale_pitch + nb)
        for row in range(self.rows):
            scale_image[row * self.scale_pitch : row * self.scale_pitch + nb] = self.scales[row].astype(np.uint8).tobytes()
        return addr, builder.put(scale_image, align=1)


def pack_codes(fmt, codes):
    width = ELEMENT_BITS[fmt]
    bits = ((np.asarray(codes, dtype=np.uint16)[:, None] >> np.arange(width, dtype=np.uint16)) & 1).astype(np.uint8)
    return np.packbits(bits.reshape(-1), bitorder="little").tobytes()


def mx_operand(rng, fmt, rows, k, spread=1.0):
    """Random element codes with block scales around 2^0, random codes past K.

    Codes are drawn uniformly among the format's finite codes, so the
    values spread over the whole element range.
    """
    nb = ceil_div(k, MX_BLOCK)
    bits = ELEMENT_BITS[fmt]
    all_codes = np.arange(1 << bits)
    finite = np.isfinite(element_values(fmt, all_codes.astype(np.uint8)))
    choices = all_codes[finite]
    codes = rng.choice(choices, size=(rows, nb * MX_BLOCK)).astype(np.uint8)
    emax = ELEMENT_EMAX[fmt]
    exponent = int(round(math.log2(spread))) - emax
    scales = (127 + exponent + rng.integers(-1, 2, size=(rows, nb))).astype(np.uint8)
    codes[:, k:] = rng.integers(0, 1 << bits, size=codes[:, k:].shape)
    pitch = words(nb * block_bytes(fmt))
    return MxOperand(fmt, rows, k, codes, scales, pitch, nb)

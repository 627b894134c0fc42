"""Sparse GEMM and CONV jobs and their float64 checks"""

import math
from dataclasses import dataclass, replace

import numpy as np

from checks import accuracy
from checks import conv as conv_check
from model import encode as enc
from model import quant, sparse
from model.errors import ERR_ALIGN, ERR_DMA_RD_SLVERR, ERR_FIELD, ERR_FORMAT, ERR_RESERVED, ERR_TRAINING, STATUS_ABORTED
from model.memory import RESP_SLVERR
from tb.env import dma_load, dma_store, wait
from tests.softmax.smx_jobs import (ELEMENT_BITS, JobBuilder, Scenario, as_fp32, ceil_div, element_values, fp32_words, pack_codes,
                                    scale_values, words)

MX_BLOCK = 32
FMT_MXINT8, FMT_E5M2, FMT_E4M3, FMT_E3M2, FMT_E2M3, FMT_E2M1 = range(6)
FMT_BF16 = 6
FLOAT_MX = (FMT_E5M2, FMT_E4M3, FMT_E3M2, FMT_E2M3, FMT_E2M1)
PAIRS = [(FMT_MXINT8, FMT_MXINT8)] + [(a, b) for a in FLOAT_MX for b in FLOAT_MX]
NAMES = {0: "MXINT8", 1: "E5M2", 2: "E4M3", 3: "E3M2", 4: "E2M3", 5: "E2M1", 6: "BF16"}

# Semaphores of the jobs built here
SEM_LOADS = 1
SEM_DONE = 2
SEM_PART = 3
SEM_PART_STORED = 4
SEM_INDEX = 5

# A failing system address far from every job window
ABORT_READ = 0xA000_0000
TARGET_2_RATIO = 0.25


def pair_name(pair):
    return f"{NAMES[pair[0]]} x {NAMES[pair[1]]}"


def compressed_block(fmt):
    return 16 * ELEMENT_BITS[fmt] // 8


def compressed_read(fmt, blocks):
    return words(blocks * compressed_block(fmt))


def dense_read(fmt, k):
    return words(ceil_div(k, MX_BLOCK) * MX_BLOCK * ELEMENT_BITS[fmt] // 8)


# Operands


def prune(values):
    """Keep the two largest magnitudes of every group of four along the last axis (zero-padded to whole groups)."""
    width = values.shape[-1]
    padded = np.zeros(values.shape[:-1] + (ceil_div(width, 4) * 4,))
    padded[..., :width] = values
    groups = padded.reshape(padded.shape[:-1] + (-1, 4))
    order = np.argsort(-np.abs(groups), axis=-1, kind="stable")
    keep = np.zeros(groups.shape, dtype=bool)
    np.put_along_axis(keep, order[..., :2], True, axis=-1)
    return np.where(keep, groups, 0.0).reshape(padded.shape)[..., :width]


def originals(rng, rows, cols, distribution):
    if distribution == "student":
        return rng.standard_t(3, (rows, cols)).astype(np.float32)
    return rng.standard_normal((rows, cols)).astype(np.float32)


@dataclass
class Matrix:
    """Rows of MX codes: as placed (random codes past K), clean (zero past K), scales and the FP32 originals."""

    fmt: int
    k: int
    codes: np.ndarray
    clean: np.ndarray
    scales: np.ndarray
    originals: np.ndarray

    @property
    def rows(self):
        return self.codes.shape[0]

    @property
    def blocks(self):
        return self.scales.shape[1]

    def values(self):
        """Dequantized elements from ml-dtypes, zero past K, NaN under a NaN scale."""
        with np.errstate(invalid="ignore"):
            return element_values(self.fmt, self.clean) * np.repeat(scale_values(self.scales), MX_BLOCK, axis=1)


def make_matrix(rng, fmt, rows, k, distribution="gauss", pruned=False):
    source = originals(rng, rows, k, distribution)
    if pruned:
        source = prune(source.astype(np.float64)).astype(np.float32)
    codes, scales, _ = quant.quantize_matrix(fmt, source)
    clean = codes.astype(np.int64)
    codes = clean.copy()
    codes[:, k:] = rng.integers(0, 1 << ELEMENT_BITS[fmt], codes[:, k:].shape)
    return Matrix(fmt, k, codes, clean, scales.astype(np.int64), source)


@dataclass
class SparseRows:
    """A compressed B: stored values as placed (random codes past K), index words, scales and the dense codes it came from."""

    fmt: int
    k: int
    values: np.ndarray
    words: np.ndarray
    dense: Matrix

    @property
    def blocks(self):
        return self.words.shape[1]


def compress_rows(rng, matrix, segment=None, limit=None):
    """Compress a 2:4 matrix and put random codes in every stored value at or past K (or past C within a segment)."""
    values, index_words = sparse.compress(matrix.fmt, matrix.clean)
    limit = matrix.k if limit is None else limit
    past = ~sparse.keep_below(index_words, limit, segment)
    values = np.where(past, rng.integers(0, 1 << ELEMENT_BITS[matrix.fmt], values.shape), values)
    return SparseRows(matrix.fmt, matrix.k, values, index_words, matrix)


def expand_stored(a_codes, values, index_words, k):
    """A elements that the stored values select and the stored values, each block's 16 followed by 16 zeros.

    The float64 references of equal-index groups use this form, since it
    keeps every product in its block and has no dense B.
    """
    positions = sparse.positions(index_words)
    keep = positions < k
    blocks = index_words.shape[-1]
    rows_b = values.shape[0]
    rows_a = a_codes.shape[0]
    a_out = np.zeros((rows_a, rows_b, blocks, MX_BLOCK), dtype=np.int64)
    b_out = np.zeros((rows_b, blocks, MX_BLOCK), dtype=np.int64)
    stored = np.where(keep, values, 0).reshape(rows_b, blocks, 16)
    b_out[:, :, :16] = stored
    for column in range(rows_b):
        picked = np.where(keep[column], a_codes[:, positions[column]], 0)
        a_out[:, column, :, :16] = picked.reshape(rows_a, blocks, 16)
    return a_out.reshape(rows_a, rows_b, blocks * MX_BLOCK), b_out.reshape(rows_b, blocks * MX_BLOCK)


# Jobs


class SparseBuilder(JobBuilder):
    """The descriptors of one job of array work: loads, one WAIT, the array descriptors, one WAIT and the stores.

    Loads signal SEM_LOADS and every array descriptor SEM_DONE, unless a
    piece of work orders itself with the other semaphores.
    """

    def __init__(self, scenario, spm_base=0, spm_limit=None):
        super().__init__(scenario.host, scenario.rng, scenario.jobs, spm_base, spm_limit)
        scenario.jobs += 1
        self.done = 0
        self.checks = []

    def place_rows(self, fmt, codes, pitch, read):
        image = self.garbage((codes.shape[0] - 1) * pitch + read)
        for row in range(codes.shape[0]):
            packed = pack_codes(fmt, codes[row].astype(np.uint8))
            image[row * pitch : row * pitch + len(packed)] = packed
        return self.put(image)

    def place_scales(self, scales, extra=0):
        pitch = scales.shape[1] + extra
        image = self.garbage((scales.shape[0] - 1) * pitch + scales.shape[1])
        for row in range(scales.shape[0]):
            image[row * pitch : row * pitch + scales.shape[1]] = scales[row].astype(np.uint8).tobytes()
        return self.put(image, align=1), pitch

    def place_matrix(self, matrix, extra_words=0):
        """Dense rows and scales; returns (address, pitch, scale address, scale pitch)."""
        read = dense_read(matrix.fmt, matrix.k)
        pitch = read + 32 * extra_words
        addr = self.place_rows(matrix.fmt, matrix.codes, pitch, read)
        scale_addr, scale_pitch = self.place_scales(matrix.scales, int(self.rng.integers(0, 3)))
        return addr, pitch, scale_addr, scale_pitch

    def place_sparse(self, rows, extra_words=0, idx_pitch=None):
        """Compressed rows, index rows and scales; returns the descriptor fields of B."""
        read = compressed_read(rows.fmt, rows.blocks)
        pitch = read + 32 * extra_words
        addr = self.place_rows(rows.fmt, rows.values, pitch, read)
        index_bytes = 4 * rows.blocks
        if idx_pitch is None:
            idx_pitch = words(index_bytes) + 32 * int(self.rng.integers(0, 2))
        count = 1 if idx_pitch == 0 else rows.values.shape[0]
        image = self.garbage((count - 1) * idx_pitch + index_bytes)
        for row in range(count):
            image[row * idx_pitch : row * idx_pitch + index_bytes] = np.asarray(rows.words[row], dtype="<u4").tobytes()
        idx_addr = self.put(image)
        scale_addr, scale_pitch = self.place_scales(rows.dense.scales, int(self.rng.integers(0, 3)))
        return dict(b_addr=addr, b_pitch=pitch, b_scale_addr=scale_addr, b_scale_pitch=scale_pitch, idx_addr=idx_addr, idx_pitch=idx_pitch)

    def result_range(self, rows, cols):
        pitch = words(4 * cols) + 32 * int(self.rng.integers(0, 2))
        return self.spm.take((rows - 1) * pitch + 4 * cols), pitch

    def mid_store(self, spm_addr, nbytes, rows, pitch, sem):
        """A store of scratchpad rows placed among the array work; returns (descriptor, system address)."""
        span = (rows - 1) * pitch + nbytes
        dst = self.dest.take(span + 64, 64) + int(self.rng.integers(0, 32))
        return dma_store(spm_addr, dst, nbytes, rows=rows, spm_row=pitch, mem_row=pitch, sem=sem), dst

    def body(self):
        body = list(self.loads)
        body.append(wait(enc.QUEUE_ARRAY, SEM_LOADS, len(self.loads)))
        body += self.work
        if self.stores:
            body.append(wait(enc.QUEUE_DMA, SEM_DONE, self.done))
            body += self.stores
        return body


def gemm_descriptor(fmt_a, fmt_b, m, n, k, a_fields, b_fields, out_addr, out_pitch, sem=SEM_DONE, panel=1, **extra):
    """A GEMM with A and B placed by SparseBuilder; sparse when b_fields hold index fields."""
    fields = dict(b_fields)
    sparse_b = "idx_addr" in fields
    index = enc.index_fields(fields.pop("idx_addr"), fields.pop("idx_pitch")) if sparse_b else {}
    a_addr, a_pitch, a_scale, a_scale_pitch = a_fields
    return enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, sparse=int(sparse_b), m=m, n=n, k=k, panel=panel, a_addr=a_addr, a_pitch=a_pitch,
                    a_scale_addr=a_scale, a_scale_pitch=a_scale_pitch, out_addr=out_addr, out_pitch=out_pitch,
                    **fields, **index, **enc.signal_fields(sem), **extra)


@dataclass
class GemmRun:
    """One GEMM result in system memory and the float64 operands it is held to."""

    label: str
    fmt_a: int
    fmt_b: int
    a_values: np.ndarray
    b_values: np.ndarray
    addr: int
    pitch: int
    init: object = None
    pairwise: bool = False
    originals: tuple = None
    nan_outputs: np.ndarray = None
    inf_outputs: np.ndarray = None
    checked: int = 0
    largest: float = 0.0
    datapath: np.ndarray = None
    quantization: np.ndarray = None

    @property
    def shape(self):
        return (self.a_values.shape[0], self.b_values.shape[0])

    def read(self, read):
        m, n = self.shape
        return as_fp32(fp32_words(read(self.addr, (m - 1) * self.pitch + 4 * n), m, n, self.pitch))

    def pairs(self):
        m, n = self.shape
        if self.pairwise:
            return self.a_values.reshape(m * n, -1), np.tile(self.b_values, (m, 1))
        return np.repeat(self.a_values, n, axis=0), np.tile(self.b_values, (m, 1))

    def check(self, read):
        failures = []
        result = self.read(read)
        init = self.init(read) if callable(self.init) else self.init
        init_flat = None if init is None else np.asarray(init, dtype=np.float64).reshape(-1)
        pairs_a, pairs_b = self.pairs()
        with np.errstate(over="ignore", invalid="ignore"):
            bad, checked = accuracy.check(self.fmt_a, self.fmt_b, result.reshape(-1), pairs_a, pairs_b, init_flat, sparse=True)
            bound, reference = accuracy.bounds(self.fmt_a, self.fmt_b, np.nan_to_num(pairs_a), np.nan_to_num(pairs_b),
                                               None if init_flat is None else np.nan_to_num(init_flat), sparse=True)
        self.checked = checked
        if bad:
            row, error, limit = bad[0]
            failures.append(f"{self.label}: {len(bad)} of {checked} outputs outside the bound, first output {row} error {error:.3e} "
                            f"bound {limit:.3e}")
        scope = np.isfinite(pairs_a).all(axis=1) & np.isfinite(pairs_b).all(axis=1) & np.isfinite(result.reshape(-1))
        if scope.any():
            with np.errstate(invalid="ignore"):
                ratio = np.abs(result.reshape(-1).astype(np.float64) - reference)[scope] / np.maximum(bound[scope], 1e-300)
            self.largest = float(np.nanmax(ratio, initial=0.0))
        if self.nan_outputs is not None:
            miss = self.nan_outputs & ~np.isnan(result)
            if miss.any():
                row, col = np.argwhere(miss)[0]
                failures.append(f"{self.label}: {int(miss.sum())} outputs that must be NaN are not, first ({row}, {col}) {result[row, col]!r}")
        if self.inf_outputs is not None:
            miss = self.inf_outputs & ~np.isinf(result)
            if miss.any():
                row, col = np.argwhere(miss)[0]
                failures.append(f"{self.label}: {int(miss.sum())} outputs that must be infinite are not, first ({row}, {col}) {result[row, col]!r}")
        if self.originals is not None:
            a_orig, b_orig = self.originals
            exact = np.array([math.fsum(row) for row in pairs_a * pairs_b]).reshape(self.shape)
            original = a_orig.astype(np.float64) @ b_orig.astype(np.float64).T
            self.datapath = (result.astype(np.float64) - exact).reshape(-1)
            self.quantization = (original - exact).reshape(-1)
        return failures


def rms(values):
    return float(np.sqrt(np.mean(np.square(values))))


class TargetCheck:
    """Target 2 over the whole-K runs of one format pair: RMS datapath error at most a quarter of the RMS quantization error."""

    def __init__(self, label, runs):
        self.label = label
        self.runs = runs
        self.ratio = None

    def check(self, read):
        datapath = np.concatenate([run.datapath for run in self.runs])
        quantization = np.concatenate([run.quantization for run in self.runs])
        self.ratio = rms(datapath) / rms(quantization)
        if not self.ratio <= TARGET_2_RATIO:
            return [f"{self.label}: RMS datapath error {rms(datapath):.3e} is {self.ratio:.3g} of the RMS quantization error "
                    f"{rms(quantization):.3e}, above {TARGET_2_RATIO}"]
        return []


def same_bytes(label, first, second, nbytes, rows, pitch):
    """A check that two result tensors in system memory hold the same bytes."""

    def check(read):
        left = [bytes(read(first + row * pitch, nbytes)) for row in range(rows)]
        right = [bytes(read(second + row * pitch, nbytes)) for row in range(rows)]
        differ = [row for row in range(rows) if left[row] != right[row]]
        if differ:
            return [f"{label}: sparse and dense results differ in {len(differ)} of {rows} rows, first row {differ[0]}"]
        return []

    return check


# Format pairs


PAIR_K = (70, 1000)
# K split for acc=load, where the second part's B, index and scale addresses stay 32-byte aligned for every format
SPLIT_K = 512


def add_pair_job(scenario, pair, m=6, n=5, distribution="gauss", split=True):
    """GEMMs of one format pair with 2:4 B: K = 70, and K = 1,000 whole and split in two with acc=load."""
    fmt_a, fmt_b = pair
    rng = scenario.rng
    builder = SparseBuilder(scenario)
    whole_runs = []
    for k in PAIR_K:
        a = make_matrix(rng, fmt_a, m, k, distribution)
        b = make_matrix(rng, fmt_b, n, k, distribution, pruned=True)
        rows = compress_rows(rng, b)
        a_fields = builder.place_matrix(a, int(rng.integers(0, 2)))
        b_fields = builder.place_sparse(rows, int(rng.integers(0, 2)))
        out, pitch = builder.result_range(m, n)
        builder.work.append(gemm_descriptor(fmt_a, fmt_b, m, n, k, a_fields, b_fields, out, pitch, panel=int(rng.integers(1, 4))))
        builder.done += 1
        addr = builder.store(out, 4 * n, m, pitch)
        run = GemmRun(f"{pair_name(pair)} K={k}", fmt_a, fmt_b, a.values(), b.values(), addr, pitch, originals=(a.originals, b.originals))
        whole_runs.append(run)
        builder.checks.append(run.check)
        if k > SPLIT_K and split:
            builder.checks += split_gemm(builder, pair, a, b, a_fields, b_fields, m, n, k)
    target = TargetCheck(f"{pair_name(pair)} target 2", whole_runs)
    scenario.add(f"pair {pair_name(pair)}", builder.body(), builder.checks + [target.check], flags=None)
    return whole_runs, target


def split_gemm(builder, pair, a, b, a_fields, b_fields, m, n, k):
    """The first SPLIT_K positions into C, C stored, then the rest with acc=load; returns both checks."""
    fmt_a, fmt_b = pair
    blocks = SPLIT_K // MX_BLOCK
    out, pitch = builder.result_range(m, n)
    first = gemm_descriptor(fmt_a, fmt_b, m, n, SPLIT_K, a_fields, b_fields, out, pitch, sem=SEM_PART)
    store, part_addr = builder.mid_store(out, 4 * n, m, pitch, SEM_PART_STORED)
    a_addr, a_pitch, a_scale, a_scale_pitch = a_fields
    second_a = (a_addr + blocks * MX_BLOCK * ELEMENT_BITS[fmt_a] // 8, a_pitch, a_scale + blocks, a_scale_pitch)
    second_b = dict(b_fields, b_addr=b_fields["b_addr"] + blocks * compressed_block(fmt_b), b_scale_addr=b_fields["b_scale_addr"] + blocks,
                    idx_addr=b_fields["idx_addr"] + 4 * blocks)
    second = gemm_descriptor(fmt_a, fmt_b, m, n, k - SPLIT_K, second_a, second_b, out, pitch, acc=1)
    builder.work += [first, wait(enc.QUEUE_DMA, SEM_PART, 1), store, wait(enc.QUEUE_ARRAY, SEM_PART_STORED, 1), second]
    builder.done += 1
    final = builder.store(out, 4 * n, m, pitch)
    a_values, b_values = a.values(), b.values()
    part = GemmRun(f"{pair_name(pair)} K={SPLIT_K} first part", fmt_a, fmt_b, a_values[:, :SPLIT_K], b_values[:, :SPLIT_K], part_addr, pitch)
    rest = GemmRun(f"{pair_name(pair)} K={k} acc=load from K={SPLIT_K}", fmt_a, fmt_b, a_values[:, SPLIT_K:], b_values[:, SPLIT_K:], final,
                   pitch, init=lambda read: part.read(read).astype(np.float64))
    return [part.check, rest.check]


def format_pairs(host, rng, pairs=PAIRS):
    """One job per format pair; returns the scenario and the target checks."""
    scenario = Scenario(host, rng)
    targets = []
    for number, pair in enumerate(pairs):
        _, target = add_pair_job(scenario, pair, distribution="student" if number % 2 else "gauss")
        targets.append(target)
    return scenario, targets


# Sparse against dense on the decompressed B, and equal indices


def code_of(fmt, kind):
    """An element code of a format that ml-dtypes reads as NaN or +Inf, or None when the format has none."""
    values = element_values(fmt, np.arange(1 << ELEMENT_BITS[fmt]).astype(np.uint8))
    where = np.nonzero(np.isnan(values) if kind == "nan" else values == np.inf)[0]
    return int(where[0]) if where.size else None


@dataclass
class SpecialCase:
    label: str
    pair: tuple
    k: int
    m: int = 6
    n: int = 5
    a_specials: bool = True
    b_specials: bool = False
    nan_scales: bool = True


SPECIAL_CASES = [
    SpecialCase("E5M2 NaN and Inf A against E4M3", (FMT_E5M2, FMT_E4M3), 70),
    SpecialCase("E5M2 NaN and Inf A against E2M1, K = 1,000", (FMT_E5M2, FMT_E2M1), 1000),
    SpecialCase("E4M3 NaN A against E3M2", (FMT_E4M3, FMT_E3M2), 100),
    SpecialCase("E2M3 A against E5M2 B with NaN and Inf stored values", (FMT_E2M3, FMT_E5M2), 70, a_specials=False, b_specials=True),
    SpecialCase("MXINT8 with NaN scales", (FMT_MXINT8, FMT_MXINT8), 70, a_specials=False),
]


def add_special_job(scenario, case):
    """A sparse GEMM and the dense GEMM on the decompressed B in one job, stored side by side; returns a check of its specials."""
    fmt_a, fmt_b = case.pair
    rng = scenario.rng
    builder = SparseBuilder(scenario)
    m, n, k = case.m, case.n, case.k
    a = make_matrix(rng, fmt_a, m, k)
    b = make_matrix(rng, fmt_b, n, k, pruned=True)
    rows = compress_rows(rng, b)
    positions = sparse.positions(rows.words)
    stored_nonzero = np.where(positions < k, rows.values, 0) != 0
    nan_outputs = np.zeros((m, n), dtype=bool)
    inf_outputs = np.zeros((m, n), dtype=bool)
    notes = []

    # Put NaN and Inf into A rows 0 and 1 where column 0 selects a nonzero weight, and NaN into row 2 where it selects none
    if case.a_specials:
        nan_code, inf_code = code_of(fmt_a, "nan"), code_of(fmt_a, "inf")
        chosen = [p for p in positions[0][stored_nonzero[0]] if p < k]
        unchosen = sorted(set(range(k)) - set(positions[0][positions[0] < k].tolist()))
        for row, code, place in ((0, nan_code, chosen), (1, inf_code, chosen), (2, nan_code, unchosen)):
            if code is None or not place:
                continue
            where = int(rng.choice(place))
            a.codes[row, where] = a.clean[row, where] = code
            for column in range(n):
                selected = where in positions[column][positions[column] < k].tolist()
                weight = selected and (np.where(positions[column] == where, rows.values[column], 0) != 0).any()
                if code == inf_code and weight and not nan_outputs[row, column]:
                    inf_outputs[row, column] = True
                else:
                    nan_outputs[row, column] = True
            notes.append(f"row {row} {'Inf' if code == inf_code else 'NaN'} at position {where}")

    # Put a NaN and an Inf stored value into B row 3
    if case.b_specials:
        slots = rng.choice(np.nonzero(positions[3] < k)[0], 2, replace=False)
        for code, slot in zip((code_of(fmt_b, "nan"), code_of(fmt_b, "inf")), slots):
            rows.values[3, slot] = code
            b.clean[3, positions[3, slot]] = code
            b.codes[3, positions[3, slot]] = code
        nan_outputs[:, 3] = True
        inf_outputs[:, 3] = False
        notes.append("B row 3 holds NaN and Inf")

    # Give row 4 of A and row 1 of B a NaN scale in their last block
    if case.nan_scales:
        a.scales[4, -1] = 0xFF
        b.scales[1, -1] = 0xFF
        nan_outputs[4, :] = True
        nan_outputs[:, 1] = True
        inf_outputs[4, :] = inf_outputs[:, 1] = False
        notes.append("NaN scales on A row 4 and B row 1")

    rows.dense = b
    a_fields = builder.place_matrix(a)
    b_sparse = builder.place_sparse(rows)
    b_dense_addr, b_dense_pitch, b_scale, b_scale_pitch = builder.place_matrix(b)
    b_dense = dict(b_addr=b_dense_addr, b_pitch=b_dense_pitch, b_scale_addr=b_scale, b_scale_pitch=b_scale_pitch)
    pitch = words(4 * n)
    out_sparse = builder.spm.take(m * pitch)
    out_dense = builder.spm.take(m * pitch)
    builder.work += [gemm_descriptor(fmt_a, fmt_b, m, n, k, a_fields, b_sparse, out_sparse, pitch),
                     gemm_descriptor(fmt_a, fmt_b, m, n, k, a_fields, b_dense, out_dense, pitch)]
    builder.done += 2
    sparse_mem = builder.store(out_sparse, 4 * n, m, pitch)
    dense_mem = builder.store(out_dense, 4 * n, m, pitch)
    run = GemmRun(case.label, fmt_a, fmt_b, a.values(), b.values(), sparse_mem, pitch, nan_outputs=nan_outputs, inf_outputs=inf_outputs)
    checks = [same_bytes(case.label, sparse_mem, dense_mem, 4 * n, m, pitch), run.check]
    scenario.add(f"{case.label}: {', '.join(notes)}", builder.body(), checks)
    return run, nan_outputs, inf_outputs


EQUAL_PAIRS = [((FMT_MXINT8, FMT_MXINT8), 70), ((FMT_E4M3, FMT_E4M3), 100), ((FMT_E5M2, FMT_E2M1), 70), ((FMT_E2M1, FMT_E2M1), 1000),
               ((FMT_E3M2, FMT_E2M3), 70)]


def add_equal_index_job(scenario, pair, k, m=5, n=4, share=0.4):
    """A sparse GEMM whose groups have equal indices at random, held to float64 over its stored products."""
    fmt_a, fmt_b = pair
    rng = scenario.rng
    builder = SparseBuilder(scenario)
    a = make_matrix(rng, fmt_a, m, k)
    b = make_matrix(rng, fmt_b, n, k, pruned=True)
    rows = compress_rows(rng, b)

    # Make the second index of some groups equal to the first, and give those groups two nonzero stored values
    indices = sparse.unpack_indices(rows.words)
    groups = indices.shape[-1] // 2
    equal = rng.random(indices.shape[:-1] + (groups,)) < share
    first, second = indices[..., 0::2], indices[..., 1::2]
    second[...] = np.where(equal, first, second)
    indices[..., 1::2] = second
    rows.words = sparse.pack_indices(indices)
    positions = sparse.positions(rows.words)
    finite = np.nonzero(np.isfinite(element_values(fmt_b, np.arange(1 << ELEMENT_BITS[fmt_b]).astype(np.uint8))))[0]
    equal_slots = np.repeat(equal.reshape(n, -1), 2, axis=1) & (positions < k)
    rows.values = np.where(equal_slots, rng.choice(finite, rows.values.shape), rows.values)
    count = int(equal_slots[:, 1::2].sum())

    a_fields = builder.place_matrix(a)
    b_fields = builder.place_sparse(rows)
    out, pitch = builder.result_range(m, n)
    builder.work.append(gemm_descriptor(fmt_a, fmt_b, m, n, k, a_fields, b_fields, out, pitch))
    builder.done += 1
    addr = builder.store(out, 4 * n, m, pitch)

    # Build the float64 operands from the stored products, the selected A elements with their A scales
    a_codes, b_codes = expand_stored(a.clean, rows.values, rows.words, k)
    a_scale = np.repeat(scale_values(a.scales), MX_BLOCK, axis=1)
    b_scale = np.repeat(scale_values(b.scales), MX_BLOCK, axis=1)
    with np.errstate(invalid="ignore"):
        a_values = element_values(fmt_a, a_codes) * a_scale[:, None, :]
        b_values = element_values(fmt_b, b_codes) * b_scale
    label = f"{pair_name(pair)} K={k} with {count} equal-index groups"
    run = GemmRun(label, fmt_a, fmt_b, a_values, b_values, addr, pitch, pairwise=True)
    scenario.add(label, builder.body(), [run.check])
    return run, count


def dense_against_sparse(host, rng):
    """Sparse and dense GEMMs on the decompressed B with NaN and Inf elements and NaN scales, then groups with equal indices."""
    scenario = Scenario(host, rng)
    specials = [add_special_job(scenario, case) for case in SPECIAL_CASES]
    equal = [add_equal_index_job(scenario, pair, k) for pair, k in EQUAL_PAIRS]
    return scenario, specials, equal


# Sparse CONV


@dataclass
class ConvCase:
    label: str
    fmt_a: int
    fmt_b: int
    c_in: int
    c_out: int
    size: tuple
    kernel: int
    stride: int
    pad: int

    @property
    def out_size(self):
        return tuple((side + 2 * self.pad - self.kernel) // self.stride + 1 for side in self.size)


CONV_CASES = [
    ConvCase("C=3 3x3 stride 2", FMT_E4M3, FMT_E4M3, 3, 3, (9, 9), 3, 2, 1),
    ConvCase("C=32 3x3 stride 2, MXFP8", FMT_E5M2, FMT_E4M3, 32, 5, (7, 7), 3, 2, 1),
    ConvCase("C=96 3x3 stride 2, MXFP8", FMT_E4M3, FMT_E5M2, 96, 3, (7, 7), 3, 2, 1),
    ConvCase("C=128 3x3 stride 2, MXFP6 weights", FMT_E4M3, FMT_E2M3, 128, 3, (5, 5), 3, 2, 1),
    ConvCase("C=32 3x3 stride 2, MXINT8", FMT_MXINT8, FMT_MXINT8, 32, 3, (7, 7), 3, 2, 1),
    ConvCase("C=40 7x7 stride 4", FMT_E2M1, FMT_E3M2, 40, 3, (13, 13), 7, 4, 3),
]


class ConvRun:
    """One CONV or DWCONV result in system memory, held to onnxruntime on the dequantized tensors."""

    def __init__(self, label, case, ifm, weights, addr, pitch, depthwise=False):
        self.label, self.case, self.ifm, self.weights = label, case, ifm, weights
        self.addr, self.pitch, self.depthwise = addr, pitch, depthwise
        self.checked = 0

    def read(self, read):
        out_h, out_w = self.case.out_size
        channels = self.case.c_in if self.depthwise else self.case.c_out
        pixels = out_h * out_w
        bits = fp32_words(read(self.addr, (pixels - 1) * self.pitch + 4 * channels), pixels, channels, self.pitch)
        return as_fp32(bits).reshape(out_h, out_w, channels)

    def check(self, read):
        result = self.read(read)
        bad, checked = conv_check.check(self.case.fmt_a, self.case.fmt_b, result, self.ifm, self.weights, self.case.stride, self.case.pad,
                                        depthwise=self.depthwise)
        self.checked = checked
        failures = []
        if checked != result.size:
            failures.append(f"{self.label}: {result.size - checked} of {result.size} outputs are not finite")
        if bad:
            y, x, c, error, bound = bad[0]
            failures.append(f"{self.label}: {len(bad)} outputs outside the bound around onnxruntime, first ({y}, {x}, {c}) error {error:.3e} "
                            f"bound {bound:.3e}")
        return failures


def conv_operands(rng, case, depthwise=False):
    """Input pixels and weights (2:4 along C for CONV) as Matrix rows: pixels x C and c_out * taps x C (taps x C for DWCONV)."""
    height, width = case.size
    taps = case.kernel * case.kernel
    ifm = make_matrix(rng, case.fmt_a, height * width, case.c_in)
    rows = taps if depthwise else case.c_out * taps
    weights = make_matrix(rng, case.fmt_b, rows, case.c_in, "student", pruned=not depthwise)
    return ifm, weights


def place_conv(builder, case, ifm, weights, sparse_weights, sem=SEM_DONE):
    """Stage a CONV's input and weights and add the sparse CONV and the dense one on the same weights; returns both results."""
    rng = builder.rng
    taps = case.kernel * case.kernel
    nb = ceil_div(case.c_in, MX_BLOCK)
    ifm_addr, pixel_pitch, ifm_scale, ifm_scale_pitch = builder.place_matrix(ifm, int(rng.integers(0, 2)))

    # Dense weights, taps of each output channel one after the other
    tap_read = dense_read(case.fmt_b, case.c_in)
    dense_pitch = taps * tap_read + 32 * int(rng.integers(0, 2))
    image = builder.garbage((case.c_out - 1) * dense_pitch + taps * tap_read)
    for row in range(case.c_out * taps):
        channel, tap = divmod(row, taps)
        packed = pack_codes(case.fmt_b, weights.codes[row].astype(np.uint8))
        image[channel * dense_pitch + tap * tap_read : channel * dense_pitch + tap * tap_read + len(packed)] = packed
    dense_addr = builder.put(image)
    w_scales = weights.scales.reshape(case.c_out, taps * nb)
    w_scale, w_scale_pitch = builder.place_scales(w_scales, int(rng.integers(0, 3)))

    # Sparse weights, every tap's blocks back to back
    read = compressed_read(case.fmt_b, taps * nb)
    w_pitch = read + 32 * int(rng.integers(0, 2))
    w_addr = builder.place_rows(case.fmt_b, sparse_weights.values, w_pitch, read)
    idx_bytes = 4 * taps * nb
    idx_pitch = words(idx_bytes)
    idx_image = builder.garbage((case.c_out - 1) * idx_pitch + idx_bytes)
    for row in range(case.c_out):
        idx_image[row * idx_pitch : row * idx_pitch + idx_bytes] = np.asarray(sparse_weights.words[row], dtype="<u4").tobytes()
    idx_addr = builder.put(idx_image)

    out_h, out_w = case.out_size
    pixels = out_h * out_w
    pitch = words(4 * case.c_out)
    common = dict(fmt_a=case.fmt_a, fmt_b=case.fmt_b, kernel_h_m1=case.kernel - 1, kernel_w_m1=case.kernel - 1, stride_m1=case.stride - 1,
                  pad=case.pad, c_in=case.c_in, c_out=case.c_out, in_h=case.size[0], in_w=case.size[1], out_h=out_h, out_w=out_w,
                  ifm_addr=ifm_addr, ifm_scale_addr=ifm_scale, ifm_scale_pitch=ifm_scale_pitch, pixel_pitch=pixel_pitch, w_scale_addr=w_scale,
                  w_scale_pitch=w_scale_pitch, out_pitch=pitch, **enc.signal_fields(sem))
    out_sparse = builder.spm.take(pixels * pitch)
    out_dense = builder.spm.take(pixels * pitch)
    builder.work += [enc.Conv(sparse=1, w_addr=w_addr, w_pitch=w_pitch, out_addr=out_sparse, **enc.index_fields(idx_addr, idx_pitch), **common),
                     enc.Conv(w_addr=dense_addr, w_pitch=dense_pitch, out_addr=out_dense, **common)]
    builder.done += 2
    return (out_sparse, out_dense), pitch, pixels


def conv_values(case, ifm, weights):
    height, width = case.size
    kernel = case.kernel
    ifm_values = ifm.values()[:, : case.c_in].reshape(height, width, case.c_in)
    weight_values = weights.values()[:, : case.c_in].reshape(case.c_out, kernel, kernel, case.c_in)
    return ifm_values, weight_values


def add_conv_job(scenario, case):
    rng = scenario.rng
    builder = SparseBuilder(scenario)
    ifm, weights = conv_operands(rng, case)
    taps = case.kernel * case.kernel
    nb = ceil_div(case.c_in, MX_BLOCK)
    operand = sparse.compress_conv_weights(case.fmt_b, weights.clean.reshape(case.c_out, taps, nb * MX_BLOCK)[:, :, : case.c_in],
                                           weights.scales.reshape(case.c_out, taps, nb))
    stored = SparseRows(case.fmt_b, case.c_in, operand.values, operand.words, weights)
    past = ~sparse.keep_below(operand.words, case.c_in, nb * MX_BLOCK)
    stored.values = np.where(past, rng.integers(0, 1 << ELEMENT_BITS[case.fmt_b], past.shape), operand.values)
    (out_sparse, out_dense), pitch, pixels = place_conv(builder, case, ifm, weights, stored)
    sparse_mem = builder.store(out_sparse, 4 * case.c_out, pixels, pitch)
    dense_mem = builder.store(out_dense, 4 * case.c_out, pixels, pitch)
    ifm_values, weight_values = conv_values(case, ifm, weights)
    runs = [ConvRun(f"sparse CONV {case.label}", case, ifm_values, weight_values, sparse_mem, pitch),
            ConvRun(f"dense CONV {case.label}", case, ifm_values, weight_values, dense_mem, pitch)]
    checks = [run.check for run in runs] + [same_bytes(f"CONV {case.label}", sparse_mem, dense_mem, 4 * case.c_out, pixels, pitch)]
    scenario.add(f"CONV {case.label}", builder.body(), checks)
    return runs


def sparse_conv(host, rng, cases=CONV_CASES):
    scenario = Scenario(host, rng)
    runs = [run for case in cases for run in add_conv_job(scenario, case)]
    return scenario, runs


# Modes back to back


def add_mixed_job(scenario, label):
    """Dense GEMM, sparse GEMM, sparse CONV, DWCONV and a sparse GEMM with shared indices on the array queue with no WAIT between them."""
    rng = scenario.rng
    builder = SparseBuilder(scenario)
    runs = []
    fmt = lambda: int(rng.choice(FLOAT_MX))

    # Dense and sparse GEMM with random formats
    for number in range(2):
        pair = (FMT_MXINT8, FMT_MXINT8) if rng.random() < 0.25 else (fmt(), fmt())
        m, n, k = int(rng.integers(3, 10)), int(rng.integers(2, 6)), int(rng.integers(20, 200))
        a = make_matrix(rng, pair[0], m, k)
        b = make_matrix(rng, pair[1], n, k, pruned=number == 1)
        a_fields = builder.place_matrix(a)
        if number == 1:
            b_fields = builder.place_sparse(compress_rows(rng, b))
        else:
            addr, pitch, scale, scale_pitch = builder.place_matrix(b)
            b_fields = dict(b_addr=addr, b_pitch=pitch, b_scale_addr=scale, b_scale_pitch=scale_pitch)
        out, pitch = builder.result_range(m, n)
        builder.work.append(gemm_descriptor(*pair, m, n, k, a_fields, b_fields, out, pitch))
        builder.done += 1
        kind = "sparse" if number else "dense"
        run = GemmRun(f"{label}: {kind} GEMM {pair_name(pair)} M={m} N={n} K={k}", *pair, a.values(), b.values(), builder.store(out, 4 * n, m, pitch),
                      pitch)
        runs.append(run)

    # Sparse CONV and its dense twin
    case = ConvCase("3x3 stride 2", fmt(), fmt(), int(rng.integers(3, 48)), int(rng.integers(2, 5)), (6, 5), 3, 2, 1)
    ifm, weights = conv_operands(rng, case)
    taps, nb = 9, ceil_div(case.c_in, MX_BLOCK)
    operand = sparse.compress_conv_weights(case.fmt_b, weights.clean.reshape(case.c_out, taps, nb * MX_BLOCK)[:, :, : case.c_in],
                                           weights.scales.reshape(case.c_out, taps, nb))
    (out_sparse, out_dense), pitch, pixels = place_conv(builder, case, ifm, weights, SparseRows(case.fmt_b, case.c_in, operand.values,
                                                                                              operand.words, weights))
    ifm_values, weight_values = conv_values(case, ifm, weights)
    sparse_mem = builder.store(out_sparse, 4 * case.c_out, pixels, pitch)
    dense_mem = builder.store(out_dense, 4 * case.c_out, pixels, pitch)
    runs.append(ConvRun(f"{label}: sparse CONV {NAMES[case.fmt_a]} x {NAMES[case.fmt_b]} C={case.c_in}", case, ifm_values, weight_values,
                        sparse_mem, pitch))
    builder.checks.append(same_bytes(f"{label}: CONV", sparse_mem, dense_mem, 4 * case.c_out, pixels, pitch))

    # DWCONV
    dw = ConvCase("3x3 stride 1", fmt(), fmt(), int(rng.integers(2, 40)), 0, (5, 4), 3, 1, 1)
    dw = replace(dw, c_out=dw.c_in)
    ifm, weights = conv_operands(rng, dw, depthwise=True)
    ifm_addr, pixel_pitch, ifm_scale, ifm_scale_pitch = builder.place_matrix(ifm)
    w_addr, w_pitch, w_scale, w_scale_pitch = builder.place_matrix(weights)
    out_h, out_w = dw.out_size
    pitch = words(4 * dw.c_in)
    out = builder.spm.take(out_h * out_w * pitch)
    builder.work.append(enc.DwConv(fmt_a=dw.fmt_a, fmt_b=dw.fmt_b, kernel_h_m1=2, kernel_w_m1=2, stride_m1=0, pad=1, c_in=dw.c_in, c_out=dw.c_in,
                                   in_h=dw.size[0], in_w=dw.size[1], out_h=out_h, out_w=out_w, ifm_addr=ifm_addr, ifm_scale_addr=ifm_scale,
                                   ifm_scale_pitch=ifm_scale_pitch, pixel_pitch=pixel_pitch, w_addr=w_addr, w_pitch=w_pitch, w_scale_addr=w_scale,
                                   w_scale_pitch=w_scale_pitch, out_addr=out, out_pitch=pitch, **enc.signal_fields(SEM_DONE)))
    builder.done += 1
    dw_ifm = ifm.values()[:, : dw.c_in].reshape(dw.size[0], dw.size[1], dw.c_in)
    dw_weights = weights.values()[:, : dw.c_in].T.reshape(dw.c_in, 3, 3)
    runs.append(ConvRun(f"{label}: DWCONV {NAMES[dw.fmt_a]} x {NAMES[dw.fmt_b]} C={dw.c_in}", dw, dw_ifm, dw_weights,
                        builder.store(out, 4 * dw.c_in, out_h * out_w, pitch), pitch, depthwise=True))

    # Sparse GEMM whose B rows share one index row (idx_pitch 0)
    pair = (fmt(), fmt())
    m, n, k = int(rng.integers(3, 9)), int(rng.integers(2, 6)), int(rng.integers(33, 150))
    a = make_matrix(rng, pair[0], m, k)
    b = make_matrix(rng, pair[1], n, k, pruned=True)
    rows = compress_rows(rng, b)
    rows.words = np.repeat(rows.words[:1], n, axis=0)
    b.clean = sparse.decompress(np.where(sparse.keep_below(rows.words, k), rows.values, 0), rows.words)
    a_fields = builder.place_matrix(a)
    b_fields = builder.place_sparse(rows, idx_pitch=0)
    out, pitch = builder.result_range(m, n)
    builder.work.append(gemm_descriptor(*pair, m, n, k, a_fields, b_fields, out, pitch))
    builder.done += 1
    runs.append(GemmRun(f"{label}: sparse GEMM {pair_name(pair)} K={k} with idx_pitch 0", *pair, a.values(), b.values(),
                        builder.store(out, 4 * n, m, pitch), pitch))
    builder.checks += [run.check for run in runs]
    scenario.add(label, builder.body(), builder.checks)
    return runs


def mixed_modes(host, rng, jobs=2, label="modes"):
    scenario = Scenario(host, rng)
    runs = [run for number in range(jobs) for run in add_mixed_job(scenario, f"{label} job {number}")]
    return scenario, runs


# Illegal fields, aborts and index loads


def legal_gemm(**fields):
    """A legal sparse E4M3 GEMM of 4 x 2 outputs and K = 64, inside the lowest 8 KiB of the scratchpad."""
    base = dict(fmt_a=FMT_E4M3, fmt_b=FMT_E4M3, sparse=1, m=4, n=2, k=64, panel=1, a_addr=0x0000, a_scale_addr=0x0400, b_addr=0x0800,
                b_scale_addr=0x0C00, out_addr=0x1000, a_pitch=64, b_pitch=32, out_pitch=32, a_scale_pitch=2, b_scale_pitch=2)
    index = dict(idx_addr=0x1400, idx_pitch=32)
    for name in ("idx_addr", "idx_pitch"):
        if name in fields:
            index[name] = fields.pop(name)
    base.update(enc.index_fields(index["idx_addr"], index["idx_pitch"]))
    base.update(fields)
    return enc.Gemm(**base)


def legal_conv(cls=enc.Conv, **fields):
    """A legal sparse 3x3 E4M3 CONV of 40 channels: 2 blocks per tap, 18 compressed blocks of 16 bytes per weight row."""
    base = dict(fmt_a=FMT_E4M3, fmt_b=FMT_E4M3, sparse=1, kernel_h_m1=2, kernel_w_m1=2, stride_m1=0, pad=1, c_in=40, c_out=2, in_h=3, in_w=3,
                out_h=3, out_w=3, ifm_addr=0x0000, ifm_scale_addr=0x0400, w_addr=0x0800, w_scale_addr=0x0E00, out_addr=0x1000,
                pixel_pitch=64, w_pitch=288, out_pitch=32, ifm_scale_pitch=2, w_scale_pitch=18)
    index = dict(idx_addr=0x1400, idx_pitch=96)
    for name in ("idx_addr", "idx_pitch"):
        if name in fields:
            index[name] = fields.pop(name)
    base.update(enc.index_fields(index["idx_addr"], index["idx_pitch"]))
    base.update(fields)
    return cls(**base)


def reject_cases(spm_bytes, training):
    """(label, descriptor, error) for every illegal sparse field, with the code the legality tables give it in this build."""
    bf16 = ERR_FORMAT if training else ERR_TRAINING
    top = spm_bytes
    return [
        ("sparse GEMM with BF16 A and B", legal_gemm(fmt_a=FMT_BF16, fmt_b=FMT_BF16, a_scale_pitch=0, b_scale_pitch=0), bf16),
        ("sparse GEMM with BF16 B", legal_gemm(fmt_b=FMT_BF16), bf16),
        ("sparse GEMM with trans_a on BF16", legal_gemm(fmt_a=FMT_BF16, fmt_b=FMT_BF16, trans_a=1), bf16),
        ("sparse GEMM with trans_b on BF16", legal_gemm(fmt_a=FMT_BF16, fmt_b=FMT_BF16, trans_b=1), bf16),
        ("sparse GEMM with trans_b on E4M3", legal_gemm(trans_b=1), bf16),
        ("sparse GEMM with trans_a on E4M3", legal_gemm(trans_a=1), bf16),
        ("sparse GEMM pairing MXINT8 with E4M3", legal_gemm(fmt_a=FMT_MXINT8), ERR_FORMAT),
        ("sparse GEMM with idx_addr 16 bytes off", legal_gemm(idx_addr=0x1410), ERR_ALIGN),
        ("sparse GEMM with idx_addr 4 bytes off", legal_gemm(idx_addr=0x1404), ERR_ALIGN),
        ("sparse GEMM with idx_pitch 48", legal_gemm(idx_pitch=48), ERR_ALIGN),
        ("sparse GEMM with idx_pitch 4", legal_gemm(idx_pitch=4), ERR_ALIGN),
        ("sparse GEMM with index rows past the scratchpad", legal_gemm(idx_addr=top - 32, idx_pitch=32), ERR_FIELD),
        ("sparse GEMM whose index row ends one byte past the scratchpad", legal_gemm(n=1, k=288, idx_addr=top - 32), ERR_FIELD),
        ("sparse GEMM with b_pitch below the compressed row", legal_gemm(k=96, b_pitch=32), ERR_FIELD),
        ("sparse E2M3 GEMM with b_pitch below the compressed row", legal_gemm(fmt_b=FMT_E2M3, k=96, b_pitch=32), ERR_FIELD),
        ("sparse GEMM with b_pitch 0 and two B rows", legal_gemm(b_pitch=0), ERR_FIELD),
        ("sparse GEMM with a compressed B row past the scratchpad", legal_gemm(b_addr=top - 32, n=2, b_pitch=32), ERR_FIELD),
        ("sparse GEMM with misaligned index fields and m 0", legal_gemm(idx_addr=0x1410, m=0), ERR_FIELD),
        ("sparse GEMM with reserved bits of word 7", legal_gemm(reserved_idx_addr=1), ERR_RESERVED),
        ("sparse GEMM with reserved bits of word 9", legal_gemm(reserved_idx_pitch=8), ERR_RESERVED),
        ("dense GEMM with reserved bits of word 9", legal_gemm(sparse=0, reserved_idx_pitch=1), ERR_RESERVED),
        ("sparse CONV with BF16", legal_conv(fmt_a=FMT_BF16, fmt_b=FMT_BF16, ifm_scale_pitch=0, w_scale_pitch=0), bf16),
        ("sparse DWCONV", legal_conv(cls=enc.DwConv, c_out=40, out_pitch=160, w_pitch=64, w_scale_pitch=2), ERR_FIELD),
        ("sparse DWCONV with BF16", legal_conv(cls=enc.DwConv, c_out=40, out_pitch=160, w_pitch=128, fmt_a=FMT_BF16, fmt_b=FMT_BF16), bf16),
        ("sparse CONV with w_pitch below the compressed row", legal_conv(w_pitch=256), ERR_FIELD),
        ("sparse MXFP6 CONV with w_pitch below the compressed row", legal_conv(fmt_b=FMT_E3M2, w_pitch=192), ERR_FIELD),
        ("sparse CONV with index rows past the scratchpad", legal_conv(idx_addr=top - 96), ERR_FIELD),
        ("sparse CONV with idx_addr 4 bytes off", legal_conv(idx_addr=0x1404), ERR_ALIGN),
        ("sparse CONV with idx_pitch 80", legal_conv(idx_pitch=80), ERR_ALIGN),
        ("sparse CONV with reserved bits of word 7", legal_conv(reserved_idx_addr=2), ERR_RESERVED),
    ]


def legal_corners(spm_bytes):
    """Descriptors at the edge of the new rules, which must run: (label, descriptor)."""
    top = spm_bytes
    return [
        ("sparse GEMM whose index row ends at the last byte", legal_gemm(n=1, k=256, b_pitch=128, idx_addr=top - 32)),
        ("sparse GEMM with idx_pitch 0", legal_gemm(idx_pitch=0)),
        ("sparse GEMM with one B row and b_pitch 0", legal_gemm(n=1, b_pitch=0)),
        ("dense GEMM with misaligned index fields past the scratchpad", legal_gemm(sparse=0, b_pitch=64, idx_addr=0xFFFFF, idx_pitch=0xFFFFF)),
        ("sparse MXFP6 GEMM with b_pitch equal to the compressed read", legal_gemm(fmt_b=FMT_E2M3, k=96, b_pitch=64)),
        ("sparse CONV with one output channel and w_pitch 0", legal_conv(c_out=1, w_pitch=0)),
        ("sparse CONV with index rows ending below the top", legal_conv(idx_addr=top - 192)),
        ("dense CONV with misaligned index fields", legal_conv(sparse=0, w_pitch=9 * 64, idx_addr=0x1404, idx_pitch=8)),
    ]


def clean_job(scenario):
    """A small sparse GEMM job with its float64 check."""
    builder = SparseBuilder(scenario, spm_base=0x2000)
    rng = scenario.rng
    pair = (int(rng.choice(FLOAT_MX)), int(rng.choice(FLOAT_MX)))
    m, n, k = 4, 3, int(rng.integers(33, 100))
    a = make_matrix(rng, pair[0], m, k)
    b = make_matrix(rng, pair[1], n, k, pruned=True)
    a_fields = builder.place_matrix(a)
    b_fields = builder.place_sparse(compress_rows(rng, b))
    out, pitch = builder.result_range(m, n)
    builder.work.append(gemm_descriptor(*pair, m, n, k, a_fields, b_fields, out, pitch))
    builder.done += 1
    run = GemmRun(f"clean GEMM {pair_name(pair)} K={k}", *pair, a.values(), b.values(), builder.store(out, 4 * n, m, pitch), pitch)
    return builder.body(), run


CORNER_OUT = 0x1800
CORNER_OUT_BYTES = 0x140


def scratch_fill(builder, nbytes=0x1800):
    """A load of random bytes over the operands of the fixed descriptors, so that the legal corners read defined bytes."""
    src = builder.mem.take(nbytes + 64, 64)
    builder.host.load(src, bytes(builder.garbage(nbytes)))
    return dma_load(src, 0, nbytes, sem=SEM_LOADS)


def rejects(host, rng):
    """Every illegal sparse field, each in a job of its own followed by a clean job, then the legal corners."""
    scenario = Scenario(host, rng, ring_entries=1024)
    cases = reject_cases(host.spm_bytes, host.training)
    for label, desc, error in cases:
        body, run = clean_job(scenario)
        scenario.add(label, body[:1] + [desc] + body[1:], status=STATUS_ABORTED, error=error, index=2)
        body, run = clean_job(scenario)
        scenario.add(f"clean job after {label}", body, [run.check], flags=None)

    # Run the legal corners on scratchpad bytes a load has defined, each into a result range of its own
    builder = SparseBuilder(scenario)
    load = scratch_fill(builder)
    top_fill = dma_load(builder.mem.take(512, 64), host.spm_bytes - 256, 256, sem=SEM_LOADS)
    builder.host.load(top_fill.mem_addr, bytes(builder.garbage(256)))
    corners = legal_corners(host.spm_bytes)
    body = [load, top_fill, wait(enc.QUEUE_ARRAY, SEM_LOADS, 2)]
    outs = [CORNER_OUT + CORNER_OUT_BYTES * number for number in range(len(corners))]
    for (label, desc), out in zip(corners, outs):
        body.append(replace(desc, out_addr=out, **enc.signal_fields(SEM_DONE)))
    body.append(wait(enc.QUEUE_DMA, SEM_DONE, len(corners)))
    body += [dma_store(out, builder.dest.take(CORNER_OUT_BYTES + 64, 64), CORNER_OUT_BYTES) for out in outs]
    scenario.add("legal corners of the sparse rules", body)
    return scenario, cases, corners


def aborted(host, rng):
    """A sparse GEMM job cut short by a DMA read error in the same job, then a clean job."""
    scenario = Scenario(host, rng)
    host.fail_reads(ABORT_READ, ABORT_READ + 64, RESP_SLVERR)
    builder = SparseBuilder(scenario)
    pair = (FMT_E4M3, FMT_E2M1)
    m, n, k = 16, 8, 1000
    a = make_matrix(rng, pair[0], m, k)
    b = make_matrix(rng, pair[1], n, k, pruned=True)
    a_fields = builder.place_matrix(a)
    b_fields = builder.place_sparse(compress_rows(rng, b))
    out, pitch = builder.result_range(m, n)
    builder.work.append(gemm_descriptor(*pair, m, n, k, a_fields, b_fields, out, pitch))
    builder.done += 1
    builder.store(out, 4 * n, m, pitch)
    body = builder.body()

    # Put a load that fails behind the array WAIT, so that it goes out while the GEMM runs
    loads = len(builder.loads)
    body.insert(loads + 1, dma_load(ABORT_READ, builder.spm.take(64), 64))
    scenario.add("sparse GEMM with a failing load in the same job", body, status=STATUS_ABORTED, error=ERR_DMA_RD_SLVERR, index=loads + 2)
    for number in range(2):
        body, run = clean_job(scenario)
        scenario.add(f"clean job {number} after the abort", body, [run.check], flags=None)
    return scenario


def index_reload(host, rng):
    """Two sparse GEMMs on one index range: the second job loads new indices there, ordered by a semaphore before its GEMM.

    The index load of the second job signals its own semaphore and takes a
    long read latency on the block, so a GEMM that read the indices before
    the WAIT would see the first job's indices and give other results.
    """
    scenario = Scenario(host, rng)
    pair = (FMT_E5M2, FMT_E4M3)
    m, n, k = 5, 4, 200
    a = make_matrix(rng, pair[0], m, k)
    idx_addr = None
    runs = []
    for number in range(2):
        builder = SparseBuilder(scenario, spm_base=0x2000 if number else 0x0)
        b = make_matrix(rng, pair[1], n, k, pruned=True)
        rows = compress_rows(rng, b)
        a_fields = builder.place_matrix(a)
        read = compressed_read(pair[1], rows.blocks)
        b_addr = builder.place_rows(pair[1], rows.values, read, read)
        b_scale, b_scale_pitch = builder.place_scales(b.scales)
        index_bytes = 4 * rows.blocks
        image = bytearray(b"".join(np.asarray(rows.words[row], dtype="<u4").tobytes().ljust(words(index_bytes), b"\0") for row in range(n)))
        if idx_addr is None:
            idx_addr = builder.put(image)
            index_load = builder.loads[-1]
        else:
            src = builder.mem.take(len(image) + 64, 64)
            host.load(src, bytes(image))
            scenario.index_source = src
            index_load = dma_load(src, idx_addr, len(image), sem=SEM_INDEX)
        b_fields = dict(b_addr=b_addr, b_pitch=read, b_scale_addr=b_scale, b_scale_pitch=b_scale_pitch, idx_addr=idx_addr,
                        idx_pitch=words(index_bytes))
        out, pitch = builder.result_range(m, n)
        gemm = gemm_descriptor(*pair, m, n, k, a_fields, b_fields, out, pitch)
        builder.done += 1
        run = GemmRun(f"job {number} sparse GEMM on the index range", *pair, a.values(), b.values(), builder.store(out, 4 * n, m, pitch), pitch)
        runs.append(run)
        body = builder.body()
        if number:
            at = body.index(next(desc for desc in body if isinstance(desc, enc.Wait)))
            body[at + 1 : at + 1] = [index_load, wait(enc.QUEUE_ARRAY, SEM_INDEX, 1), gemm]
        else:
            body.insert(body.index(next(desc for desc in body if isinstance(desc, enc.Wait))) + 1, gemm)
        scenario.add(run.label, body, [run.check], flags=None)
    return scenario, runs, idx_addr


def index_footprints(host, rng):
    """An index range that the GEMM ahead of a sparse GEMM writes, and that the GEMM behind it overwrites.

    The first GEMM's FP32 results are the sparse GEMM's index words, so the
    sparse GEMM must wait for it to retire (its index range is in its read
    footprint). The third GEMM writes the same range, so it must wait for the
    sparse GEMM to retire. The range first holds loaded random bytes, and the
    first GEMM's results are stored on their own to give the check its
    indices.
    """
    scenario = Scenario(host, rng)
    builder = SparseBuilder(scenario)
    fmt = FMT_E4M3
    n_sparse, k_sparse, m_sparse = 4, 256, 5
    blocks = k_sparse // MX_BLOCK
    idx_pitch = words(4 * blocks)

    # Stage the operands of the three GEMMs and random bytes over the index range
    a0, b0 = make_matrix(rng, fmt, n_sparse, 1000), make_matrix(rng, fmt, blocks, 1000)
    a1, b1 = make_matrix(rng, fmt, m_sparse, k_sparse), make_matrix(rng, fmt, n_sparse, k_sparse, pruned=True)
    a2, b2 = make_matrix(rng, FMT_E2M1, n_sparse, 200), make_matrix(rng, FMT_E5M2, blocks, 200)
    fields = []
    for a, b in ((a0, b0), (a2, b2)):
        addr, pitch, scale, scale_pitch = builder.place_matrix(b)
        fields.append((builder.place_matrix(a), dict(b_addr=addr, b_pitch=pitch, b_scale_addr=scale, b_scale_pitch=scale_pitch)))
    idx_addr = builder.put(builder.garbage(n_sparse * idx_pitch))
    rows = compress_rows(rng, b1)
    read = compressed_read(fmt, blocks)
    b_addr = builder.place_rows(fmt, rows.values, read, read)
    b_scale, b_scale_pitch = builder.place_scales(b1.scales)
    a1_fields = builder.place_matrix(a1)
    out, out_pitch = builder.result_range(m_sparse, n_sparse)

    # Write the index range, read it, store it, then overwrite it
    sparse_fields = dict(b_addr=b_addr, b_pitch=read, b_scale_addr=b_scale, b_scale_pitch=b_scale_pitch, idx_addr=idx_addr, idx_pitch=idx_pitch)
    store, index_mem = builder.mid_store(idx_addr, 4 * blocks, n_sparse, idx_pitch, SEM_PART_STORED)
    builder.work += [
        gemm_descriptor(fmt, fmt, n_sparse, blocks, 1000, *fields[0], idx_addr, idx_pitch, sem=SEM_PART),
        gemm_descriptor(fmt, fmt, m_sparse, n_sparse, k_sparse, a1_fields, sparse_fields, out, out_pitch),
        wait(enc.QUEUE_DMA, SEM_PART, 1),
        store,
        wait(enc.QUEUE_ARRAY, SEM_PART_STORED, 1),
        gemm_descriptor(FMT_E2M1, FMT_E5M2, n_sparse, blocks, 200, *fields[1], idx_addr, idx_pitch),
    ]
    builder.done += 2
    out_mem = builder.store(out, 4 * n_sparse, m_sparse, out_pitch)
    final_mem = builder.store(idx_addr, 4 * blocks, n_sparse, idx_pitch)
    first = GemmRun("GEMM that writes the index range", fmt, fmt, a0.values(), b0.values(), index_mem, idx_pitch)
    last = GemmRun("GEMM that overwrites the index range", FMT_E2M1, FMT_E5M2, a2.values(), b2.values(), final_mem, idx_pitch)
    report = {}

    def check_sparse(read):
        """The sparse GEMM against float64 over its stored products, with the index words the first GEMM stored."""
        bits = fp32_words(read(index_mem, (n_sparse - 1) * idx_pitch + 4 * blocks), n_sparse, blocks, idx_pitch).astype(np.int64)
        a_codes, b_codes = expand_stored(a1.clean, rows.values, bits, k_sparse)
        a_scale = np.repeat(scale_values(a1.scales), MX_BLOCK, axis=1)
        b_scale = np.repeat(scale_values(b1.scales), MX_BLOCK, axis=1)
        run = GemmRun("sparse GEMM on the written index range", fmt, fmt, element_values(fmt, a_codes) * a_scale[:, None, :],
                      element_values(fmt, b_codes) * b_scale, out_mem, out_pitch, pairwise=True)
        failures = run.check(read)
        report.update(checked=run.checked, equal_groups=int(sparse.equal_indices(bits).sum()))
        if run.checked != m_sparse * n_sparse:
            failures.append(f"{run.label}: {m_sparse * n_sparse - run.checked} outputs are not finite")
        return failures

    scenario.add("index range written ahead of a sparse GEMM and overwritten behind it", builder.body(), [first.check, check_sparse, last.check])
    return scenario, report

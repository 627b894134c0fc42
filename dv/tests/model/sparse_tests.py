"""Sparse GEMM and CONV of the model: layouts, arithmetic, legality and the accuracy targets"""

import math
from types import SimpleNamespace

import numpy as np
import pytest

import numerics_reference as reference
import targets
from checks import accuracy, codecs
from checks import conv as conv_check
from model import conv, gemm, quant, sparse
from model import encode as enc
from model import errors as er
from model import formats as fm
from model.npu import Npu

FLOAT_MX = [fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1]
PAIRS = [(fm.FMT_MXINT8, fm.FMT_MXINT8)] + [(a, b) for a in FLOAT_MX for b in FLOAT_MX]
A_ADDR, A_SCALE, B_ADDR, B_SCALE, IDX_ADDR, DENSE_ADDR, C_ADDR, D_ADDR = 0x00000, 0x20000, 0x28000, 0x38000, 0x3C000, 0x40000, 0x80000, 0xC0000
SPM_BYTES = 1 << 20

# Group of each stored value of a block
SLOT_GROUP = np.arange(16) // 2


def pair_id(pair):
    return f"{fm.FORMAT_NAMES[pair[0]]}x{fm.FORMAT_NAMES[pair[1]]}"


def blocks_of(k):
    return -(-k // 32)


# Independent codecs


def value_table(fmt):
    """Value of every code of a format according to ml-dtypes."""
    codes, values = codecs.reference_values(fmt)
    return dict(zip(codes.tolist(), values.tolist()))


def code_classes(fmt):
    """(finite nonzero codes, NaN codes, Inf codes) of a format, from ml-dtypes."""
    codes, values = codecs.reference_values(fmt)
    finite = codes[np.isfinite(values) & (values != 0)].astype(np.int64)
    return finite, codes[np.isnan(values)].astype(np.int64), codes[np.isinf(values)].astype(np.int64)


def word_of(indices):
    """Index word of 16 indices: index k in bits [2k+1:2k]."""
    word = 0
    for slot, index in enumerate(indices):
        word |= int(index) << (2 * slot)
    return word


def parse_elements(fmt, data, count):
    """Element codes of a little-endian bit string, parsed bit by bit."""
    width = fm.element_bits(fmt)
    bits = int.from_bytes(bytes(data), "little")
    return [(bits >> (width * element)) & ((1 << width) - 1) for element in range(count)]


# Operands built on the test side


class Operand:
    """A 2:4 B operand: stored values, indices, their dense form and scales, all chosen here."""

    def __init__(self, fmt, rows, k, rng, keep=(0.1, 0.2, 0.7), equal=0.0, specials=(), scale_range=(118, 136)):
        blocks = blocks_of(k)
        finite, _, _ = code_classes(fmt)
        self.fmt, self.k = fmt, k
        self.values = np.zeros((rows, blocks * 16), dtype=np.int64)
        self.indices = np.zeros((rows, blocks * 16), dtype=np.int64)
        self.dense = np.zeros((rows, blocks * 32), dtype=np.int64)
        for row in range(rows):
            for group in range(blocks * 8):
                first = rng.choice(4, 2, replace=False)
                if rng.random() < equal:
                    first[1] = first[0]
                kept = rng.choice(3, p=keep)
                stored = [int(rng.choice(finite)) if slot < kept else 0 for slot in range(2)]
                self.indices[row, 2 * group : 2 * group + 2] = first
                self.values[row, 2 * group : 2 * group + 2] = stored
                if first[0] != first[1]:
                    for slot in range(2):
                        self.dense[row, 4 * group + first[slot]] = stored[slot]
        for row, slot, code in specials:
            self.values[row, slot] = code
            group = slot // 2
            if self.indices[row, 2 * group] != self.indices[row, 2 * group + 1]:
                self.dense[row, 4 * group + self.indices[row, slot]] = code
        self.words = np.array([[word_of(self.indices[row, 16 * b : 16 * b + 16]) for b in range(blocks)] for row in range(rows)], dtype=np.int64)
        self.scales = rng.integers(*scale_range, (rows, blocks))

    @property
    def positions(self):
        blocks = self.values.shape[1] // 16
        return (32 * np.repeat(np.arange(blocks), 16) + 4 * np.tile(SLOT_GROUP, blocks))[None, :] + self.indices

    def set_indices(self, row, slot, indices):
        """Change the indices of one group and rebuild the row's index words and dense form."""
        self.indices[row, slot : slot + 2] = indices
        blocks = self.words.shape[1]
        self.words[row] = [word_of(self.indices[row, 16 * b : 16 * b + 16]) for b in range(blocks)]
        self.dense[row] = 0
        where = self.positions[row]
        for group in range(blocks * 8):
            if self.indices[row, 2 * group] != self.indices[row, 2 * group + 1]:
                self.dense[row, where[2 * group : 2 * group + 2]] = self.values[row, 2 * group : 2 * group + 2]


def random_a(fmt, rows, k, rng):
    finite, _, _ = code_classes(fmt)
    codes = rng.choice(np.concatenate([finite, [0]]), (rows, blocks_of(k) * 32))
    codes[:, k:] = 0
    return codes


# A job of GEMMs on operands written straight into the scratchpad


class GemmBench:
    def __init__(self, fmt_a, fmt_b, a_codes, a_scales, operand, k, training=False):
        self.npu = Npu(training=training)
        self.fmt_a, self.fmt_b, self.k = fmt_a, fmt_b, k
        self.m, self.n = a_codes.shape[0], operand.values.shape[0]
        blocks = blocks_of(k)
        spm = self.npu.spm
        self.a_pitch = gemm.row_read_bytes(fmt_a, k) + 32
        spm.write(A_ADDR, gemm.pack_operand(fmt_a, a_codes, self.a_pitch))
        spm.write(A_SCALE, gemm.pack_scales(a_scales, blocks + 3))
        self.b_pitch = sparse.row_read_bytes(fmt_b, blocks)
        spm.write(B_ADDR, sparse.pack_rows(fmt_b, operand.values, self.b_pitch))
        self.idx_pitch = 32 * -(-4 * blocks // 32) + 32
        spm.write(IDX_ADDR, sparse.pack_index_rows(operand.words, self.idx_pitch))
        spm.write(B_SCALE, gemm.pack_scales(operand.scales, blocks + 1))
        self.dense_pitch = gemm.row_read_bytes(fmt_b, k)
        spm.write(DENSE_ADDR, gemm.pack_operand(fmt_b, operand.dense, self.dense_pitch))
        self.out_pitch = 32 * -(-4 * self.n // 32)

    def descriptor(self, sparse_b=True, out_addr=C_ADDR, **fields):
        common = dict(fmt_a=self.fmt_a, fmt_b=self.fmt_b, m=self.m, n=self.n, k=self.k, panel=1, a_addr=A_ADDR, a_scale_addr=A_SCALE,
                      b_scale_addr=B_SCALE, a_pitch=self.a_pitch, a_scale_pitch=blocks_of(self.k) + 3, b_scale_pitch=blocks_of(self.k) + 1,
                      out_addr=out_addr, out_pitch=self.out_pitch)
        if sparse_b:
            common.update(sparse=1, b_addr=B_ADDR, b_pitch=self.b_pitch, **enc.index_fields(IDX_ADDR, self.idx_pitch))
        else:
            common.update(b_addr=DENSE_ADDR, b_pitch=self.dense_pitch)
        common.update(fields)
        return enc.Gemm(**common)

    def run(self, *descriptors):
        ring = enc.Ring(0x1000, 16)
        ring.add_job(1, list(descriptors), record_addr=0x3000)
        self.npu.load_ring(ring)
        (result,) = self.npu.run()
        return result

    def output(self, addr):
        rows = [self.npu.spm.read(addr + row * self.out_pitch, 4 * self.n) for row in range(self.m)]
        for row in range(self.m):
            assert self.npu.spm.defined_mask(addr + row * self.out_pitch, 4 * self.n).all()
        return np.frombuffer(b"".join(rows), dtype=np.uint32).reshape(self.m, self.n)

    def sparse_and_dense(self):
        result = self.run(self.descriptor(), self.descriptor(sparse_b=False, out_addr=D_ADDR))
        assert result.status == er.STATUS_OK, result
        return self.output(C_ADDR), self.output(D_ADDR)


# Sparse against dense on the decompressed B


def special_a_rows(fmt_a, a_codes, k, rng):
    """Put one NaN or Inf code below K in each of the first rows of A; returns (row, position, code)."""
    _, nans, infs = code_classes(fmt_a)
    placed = []
    for row, code in enumerate(list(nans[:1]) + list(infs[:1]) + list(nans[-1:])):
        position = int(rng.integers(0, k))
        a_codes[row, position] = code
        placed.append((row, position, int(code)))
    return placed


@pytest.mark.parametrize("k", [32, 70, 1000])
@pytest.mark.parametrize("pair", PAIRS, ids=pair_id)
def test_sparse_equals_dense_on_decompressed_b(pair, k):
    """Random data with NaN and Inf at selected and unselected positions, NaN and extreme scales."""
    fmt_a, fmt_b = pair
    rng = np.random.default_rng([k, fmt_a, fmt_b])
    m, n = 9, 11
    a_codes = random_a(fmt_a, m, k, rng)
    placed = special_a_rows(fmt_a, a_codes, k, rng)
    _, b_nans, b_infs = code_classes(fmt_b)
    specials = [(7, int(rng.integers(0, 16)), int(code)) for code in list(b_nans[:1]) + list(b_infs[:1])]
    operand = Operand(fmt_b, n, k, rng, specials=specials)
    a_scales = rng.integers(118, 136, (m, blocks_of(k)))
    a_scales[5, -1] = 0xFF
    a_scales[6, 0] = 254
    a_scales[8, 0] = 1
    operand.scales[9, -1] = 0xFF
    operand.scales[10, 0] = 250
    bench = GemmBench(fmt_a, fmt_b, a_codes, a_scales, operand, k)
    sparse_c, dense_c = bench.sparse_and_dense()
    assert np.array_equal(sparse_c, dense_c)

    # Check that the specials reach both paths and that an unselected one gives NaN
    selected = unselected = 0
    values = sparse_c.view(np.float32)
    for row, position, _ in placed:
        for column in range(n):
            chosen = operand.positions[column][operand.positions[column] < k]
            if position in chosen:
                selected += 1
            else:
                unselected += 1
                assert np.isnan(values[row, column])
    assert not placed or (selected and unselected)
    assert np.isnan(values[5]).all() and np.isnan(values[:, 9]).all()
    finite = np.isfinite(values[max(3, len(placed)) :5]).mean()
    print(f"{pair_id(pair)} K={k}: {len(placed)} special A rows, {selected} selected and {unselected} unselected, {finite:.0%} finite in clean rows")
    assert finite > 0.5


def test_inf_at_unselected_position_gives_nan():
    """An E5M2 Inf that column 0 leaves out gives NaN there, and Inf in column 1, which selects it."""
    fmt_a, fmt_b = fm.FMT_E5M2, fm.FMT_E4M3
    rng = np.random.default_rng(3)
    k = 64
    operand = Operand(fmt_b, 2, k, rng, keep=(0, 0, 1))
    operand.set_indices(0, 0, [0, 1])
    operand.set_indices(1, 0, [2, 3])
    a_codes = random_a(fmt_a, 1, k, rng)
    a_codes[0, 2] = 0x7C
    bench = GemmBench(fmt_a, fmt_b, a_codes, np.full((1, 2), 127), operand, k)
    sparse_c, dense_c = bench.sparse_and_dense()
    assert np.array_equal(sparse_c, dense_c)
    values = sparse_c.view(np.float32)
    assert np.isnan(values[0, 0]) and np.isinf(values[0, 1])

    # Replace the Inf with a finite element
    a_codes[0, 2] = 0x3C
    bench = GemmBench(fmt_a, fmt_b, a_codes, np.full((1, 2), 127), operand, k)
    assert np.isfinite(bench.sparse_and_dense()[0].view(np.float32)).all()


# Equal indices against a direct evaluation of the rule


def rule_block(fmt_a, fmt_b, a_block, values, indices, scale_a, scale_b, k, first):
    """Block value of the Sparsity section, evaluated product by product.

    a_block holds the 32 A codes of the block (zero past K), values and
    indices its 16 stored values, first its first position.
    """
    table = value_table(fmt_a)
    stored_a, stored_b = [], []
    chosen = set()
    for slot in range(16):
        position = 4 * (slot // 2) + int(indices[slot])
        chosen.add(position)
        stored_a.append(int(a_block[position]))
        stored_b.append(int(values[slot]) if first + position < k else 0)
    block = reference.block(fmt_a, fmt_b, stored_a, stored_b, scale_a, scale_b)
    unselected = [position for position in range(32) if position not in chosen]
    if any(not math.isfinite(table[int(a_block[position])]) for position in unselected):
        return ("nan",)
    return block


def rule_dot(fmt_a, fmt_b, a_row, a_scales, values, indices, b_scales, k):
    phases = [0, 0]
    for block in range(len(a_row) // 32):
        term = rule_block(fmt_a, fmt_b, a_row[32 * block : 32 * block + 32], values[16 * block : 16 * block + 16],
                          indices[16 * block : 16 * block + 16], int(a_scales[block]), int(b_scales[block]), k, 32 * block)
        phases[block % 2] = reference.add(phases[block % 2], term)
    return reference.add(phases[0], reference.fp32_value(phases[1]))


EQUAL_PAIRS = [(fm.FMT_MXINT8, fm.FMT_MXINT8), (fm.FMT_E4M3, fm.FMT_E4M3), (fm.FMT_E5M2, fm.FMT_E2M1), (fm.FMT_E2M1, fm.FMT_E2M1), (fm.FMT_E3M2, fm.FMT_E2M3)]


@pytest.mark.parametrize("k", [70, 100])
@pytest.mark.parametrize("pair", EQUAL_PAIRS, ids=pair_id)
def test_equal_indices_follow_the_rule(pair, k):
    """Groups with equal indices, through a sparse GEMM, against the rule evaluated product by product."""
    fmt_a, fmt_b = pair
    rng = np.random.default_rng([7, k, fmt_a, fmt_b])
    m, n = 4, 5
    a_codes = random_a(fmt_a, m, k, rng)
    placed = special_a_rows(fmt_a, a_codes, k, rng)
    operand = Operand(fmt_b, n, k, rng, keep=(0.05, 0.15, 0.8), equal=0.4)
    a_scales = rng.integers(120, 134, (m, blocks_of(k)))
    bench = GemmBench(fmt_a, fmt_b, a_codes, a_scales, operand, k)
    result = bench.run(bench.descriptor())
    assert result.status == er.STATUS_OK, result
    got = bench.output(C_ADDR)
    want = np.array([[rule_dot(fmt_a, fmt_b, a_codes[row], a_scales[row], operand.values[column], operand.indices[column], operand.scales[column], k)
                      for column in range(n)] for row in range(m)], dtype=np.uint32)
    equal_groups = int((operand.indices[:, 0::2] == operand.indices[:, 1::2]).sum())
    print(f"{pair_id(pair)} K={k}: {equal_groups} groups with equal indices, {len(placed)} special A rows")
    assert equal_groups > 0
    assert np.array_equal(got, want)


# Stored values past K


def tail_operand(fmt, n, k, rng):
    """An operand whose group that holds K has one stored value below K and one past it."""
    operand = Operand(fmt, n, k, rng, keep=(0, 0, 1))
    block, offset = divmod(k, 32)
    if offset % 4:
        slot = 16 * block + 2 * (offset // 4)
        for row in range(n):
            operand.set_indices(row, slot, [offset % 4 - 1, 3])
    operand.dense[:, k:] = 0
    return operand


@pytest.mark.parametrize("k", [70, 1000])
@pytest.mark.parametrize("pair", [(fm.FMT_E4M3, fm.FMT_E5M2), (fm.FMT_MXINT8, fm.FMT_MXINT8), (fm.FMT_E2M3, fm.FMT_E2M1)], ids=pair_id)
def test_stored_values_past_k_are_zeroed(pair, k):
    """Garbage stored values and A elements past K leave the result of the clean operands."""
    fmt_a, fmt_b = pair
    rng = np.random.default_rng([11, k, fmt_b])
    m, n = 3, 6
    operand = tail_operand(fmt_b, n, k, rng)
    a_codes = random_a(fmt_a, m, k, rng)
    a_scales = rng.integers(120, 134, (m, blocks_of(k)))
    clean = GemmBench(fmt_a, fmt_b, a_codes, a_scales, operand, k).sparse_and_dense()

    # Fill everything past K with NaN codes, or the largest code where there is none
    _, a_nans, _ = code_classes(fmt_a)
    finite_b, b_nans, _ = code_classes(fmt_b)
    garbage_b = int(b_nans[0]) if b_nans.size else int(finite_b.max())
    past = operand.positions >= k
    assert past.any() and (past.sum(axis=1) < operand.values.shape[1]).all()
    operand.values = np.where(past, garbage_b, operand.values)
    dirty_a = a_codes.copy()
    dirty_a[:, k:] = int(a_nans[0]) if a_nans.size else 0x7F
    dirty = GemmBench(fmt_a, fmt_b, dirty_a, a_scales, operand, k).sparse_and_dense()
    assert np.array_equal(dirty[0], clean[0])
    assert np.array_equal(clean[0], clean[1])
    assert np.isfinite(clean[0].view(np.float32)).all()


def test_acc_load_and_results_in_system_memory():
    """A sparse GEMM continues a partial sum and stores to system memory as the dense one does (training build)."""
    fmt = fm.FMT_E4M3
    rng = np.random.default_rng(9)
    k = 96
    operand = Operand(fmt, 10, k, rng)
    bench = GemmBench(fmt, fmt, random_a(fmt, 7, k, rng), rng.integers(120, 134, (7, blocks_of(k))), operand, k, training=True)
    start = rng.standard_normal((7, bench.out_pitch // 4)).astype(np.float32).tobytes()
    for addr in (C_ADDR, D_ADDR):
        bench.npu.spm.write(addr, start)
    out_mem = 0x2_0000_0000
    result = bench.run(bench.descriptor(acc=1), bench.descriptor(sparse_b=False, out_addr=D_ADDR, acc=1),
                       bench.descriptor(out_kind=1, out_mem_addr=out_mem), bench.descriptor(sparse_b=False, out_kind=1, out_mem_addr=out_mem + 0x1000))
    assert result.status == er.STATUS_OK, result
    assert np.array_equal(bench.output(C_ADDR), bench.output(D_ADDR))
    stored = [bench.npu.mem.read(out_mem + base + row * bench.out_pitch, 4 * bench.n) for base in (0, 0x1000) for row in range(bench.m)]
    assert all(bench.npu.mem.defined_mask(out_mem + row * bench.out_pitch, 4 * bench.n).all() for row in range(bench.m))
    assert stored[: bench.m] == stored[bench.m :]
    assert any(any(word) for word in stored)


def test_index_fields_ignored_without_sparse():
    """With sparse 0, misaligned index fields that point past the scratchpad change nothing."""
    rng = np.random.default_rng(5)
    operand = Operand(fm.FMT_E4M3, 4, 64, rng)
    bench = GemmBench(fm.FMT_E4M3, fm.FMT_E4M3, random_a(fm.FMT_E4M3, 3, 64, rng), rng.integers(120, 134, (3, 2)), operand, 64)
    odd = bench.descriptor(sparse_b=False, out_addr=D_ADDR, **enc.index_fields(SPM_BYTES - 4, 0xFFFFF))
    result = bench.run(bench.descriptor(sparse_b=False), odd)
    assert result.status == er.STATUS_OK, result
    assert np.array_equal(bench.output(C_ADDR), bench.output(D_ADDR))


# Sparse CONV against onnxruntime and against the dense CONV


def prune(values):
    """Keep the two largest magnitudes of every group of four along the last axis."""
    width = values.shape[-1]
    padded = np.zeros(values.shape[:-1] + (-(-width // 4) * 4,))
    padded[..., :width] = values
    groups = padded.reshape(padded.shape[:-1] + (-1, 4))
    order = np.argsort(-np.abs(groups), axis=-1, kind="stable")
    mask = np.zeros(groups.shape, dtype=bool)
    np.put_along_axis(mask, order[..., :2], True, axis=-1)
    return np.where(mask, groups, 0).reshape(padded.shape)[..., :width]


def dequantize(fmt, codes, scales):
    table = value_table(fmt)
    values = np.vectorize(table.get, otypes=[np.float64])(np.asarray(codes))
    _, scale_values = codecs.reference_scales()
    return values * scale_values[np.asarray(scales)][..., np.arange(codes.shape[-1]) // 32]


class ConvBench:
    """A CONV staged twice in the scratchpad: sparse weights and their dense form."""

    IFM, IFM_SCALE, W, W_SCALE, IDX, DENSE_W, OUT, DENSE_OUT = 0x00000, 0x30000, 0x38000, 0x58000, 0x5C000, 0x60000, 0x80000, 0xC0000

    def __init__(self, fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size, seed, garbage=False):
        rng = np.random.default_rng(seed)
        self.npu = Npu()
        spm = self.npu.spm
        spm.write(0, rng.integers(0, 256, SPM_BYTES, dtype=np.uint8).tobytes())
        height, width = size
        self.out_h, self.out_w = out_size
        self.stride, self.pad, self.fmt_a, self.fmt_b = stride, pad, fmt_a, fmt_b
        self.c_out = c_out
        nb = blocks_of(c_in)
        taps = kernel * kernel

        # Quantize the input and the pruned weights
        ifm_codes, ifm_scales, _ = quant.quantize_matrix(fmt_a, (rng.standard_normal((height * width, c_in)) * 2).astype(np.float32))
        pruned = prune(rng.standard_t(3, (c_out, taps, c_in))).astype(np.float32)
        w_codes, w_scales, _ = quant.quantize_matrix(fmt_b, pruned.reshape(c_out * taps, c_in))
        self.ifm = dequantize(fmt_a, ifm_codes[:, :c_in], ifm_scales).reshape(height, width, c_in)
        self.weights = dequantize(fmt_b, w_codes[:, :c_in], w_scales).reshape(c_out, kernel, kernel, c_in)
        dense = w_codes.reshape(c_out, taps, nb * 32)
        operand = sparse.compress_conv_weights(fmt_b, dense[:, :, :c_in], w_scales.reshape(c_out, taps, nb))
        if garbage:
            _, nans, _ = code_classes(fmt_b)
            code = int(nans[0]) if nans.size else int(code_classes(fmt_b)[0].max())
            segment = nb * 32
            operand.values = np.where(sparse.keep_below(operand.words, c_in, segment), operand.values, code)
            assert (operand.values == code).any()

        # Stage the input, the sparse weights and the dense weights
        pixel_pitch = gemm.row_read_bytes(fmt_a, nb * 32) + 32
        for index in range(height * width):
            spm.write(self.IFM + index * pixel_pitch, fm.pack_elements(fmt_a, ifm_codes[index]))
            spm.write(self.IFM_SCALE + index * (nb + 1), ifm_scales[index].astype(np.uint8).tobytes())
        w_pitch = sparse.row_read_bytes(fmt_b, taps * nb) + 32
        idx_pitch = 32 * -(-4 * taps * nb // 32)
        spm.write(self.W, sparse.pack_rows(fmt_b, operand.values, w_pitch))
        spm.write(self.IDX, sparse.pack_index_rows(operand.words, idx_pitch))
        spm.write(self.W_SCALE, gemm.pack_scales(operand.scales, taps * nb))
        tap_bytes = gemm.row_read_bytes(fmt_b, nb * 32)
        dense_pitch = taps * tap_bytes
        for channel in range(c_out):
            for tap in range(taps):
                spm.write(self.DENSE_W + channel * dense_pitch + tap * tap_bytes, fm.pack_elements(fmt_b, dense[channel, tap]))
        self.out_pitch = 32 * -(-4 * c_out // 32)
        common = dict(fmt_a=fmt_a, fmt_b=fmt_b, kernel_h_m1=kernel - 1, kernel_w_m1=kernel - 1, stride_m1=stride - 1, pad=pad, c_in=c_in, c_out=c_out,
                      in_h=height, in_w=width, out_h=self.out_h, out_w=self.out_w, ifm_addr=self.IFM, ifm_scale_addr=self.IFM_SCALE,
                      w_scale_addr=self.W_SCALE, pixel_pitch=pixel_pitch, out_pitch=self.out_pitch, ifm_scale_pitch=nb + 1, w_scale_pitch=taps * nb)
        self.sparse_desc = enc.Conv(sparse=1, w_addr=self.W, w_pitch=w_pitch, out_addr=self.OUT, **enc.index_fields(self.IDX, idx_pitch), **common)
        self.dense_desc = enc.Conv(w_addr=self.DENSE_W, w_pitch=dense_pitch, out_addr=self.DENSE_OUT, **common)

    def output(self, addr):
        pixels = self.out_h * self.out_w
        rows = [self.npu.spm.read(addr + p * self.out_pitch, 4 * self.c_out) for p in range(pixels)]
        assert all(self.npu.spm.defined_mask(addr + p * self.out_pitch, 4 * self.c_out).all() for p in range(pixels))
        return np.frombuffer(b"".join(rows), dtype=np.uint32).reshape(self.out_h, self.out_w, self.c_out)

    def run(self):
        ring = enc.Ring(0x100000, 8)
        ring.add_job(1, [self.sparse_desc, self.dense_desc], record_addr=0x200000)
        self.npu.load_ring(ring)
        (result,) = self.npu.run()
        assert result.status == er.STATUS_OK, result
        return self.output(self.OUT), self.output(self.DENSE_OUT)


# fmt_a, fmt_b, c_in, c_out, (in_h, in_w), kernel, stride, pad, (out_h, out_w)
CONV_CASES = {
    "c3_3x3_stride2": (fm.FMT_E4M3, fm.FMT_E4M3, 3, 6, (9, 9), 3, 2, 1, (5, 5)),
    "c32_3x3_stride2_fp8": (fm.FMT_E5M2, fm.FMT_E4M3, 32, 9, (9, 9), 3, 2, 1, (5, 5)),
    "c32_3x3_stride2_mxint8": (fm.FMT_MXINT8, fm.FMT_MXINT8, 32, 8, (8, 9), 3, 2, 1, (4, 5)),
    "c96_3x3_stride2_fp8": (fm.FMT_E4M3, fm.FMT_E4M3, 96, 5, (7, 7), 3, 2, 1, (4, 4)),
    "c128_3x3_stride2_fp6_weights": (fm.FMT_E4M3, fm.FMT_E3M2, 128, 4, (7, 6), 3, 2, 1, (4, 3)),
    "c40_7x7_stride4": (fm.FMT_E2M1, fm.FMT_E2M1, 40, 5, (21, 19), 7, 4, 3, (6, 5)),
}


@pytest.mark.parametrize("name", sorted(CONV_CASES))
def test_sparse_conv_against_onnxruntime(name):
    bench = ConvBench(*CONV_CASES[name], seed=len(name))
    sparse_out, dense_out = bench.run()
    assert np.array_equal(sparse_out, dense_out)
    failures, checked = conv_check.check(bench.fmt_a, bench.fmt_b, sparse_out.view(np.float32), bench.ifm, bench.weights, bench.stride, bench.pad)
    print(f"{name}: {checked} outputs within the bound around onnxruntime")
    assert checked == sparse_out.size
    assert failures == []


def test_sparse_conv_acc_load():
    bench = ConvBench(*CONV_CASES["c32_3x3_stride2_fp8"], seed=4)
    start = np.random.default_rng(4).standard_normal((bench.out_h * bench.out_w, bench.out_pitch // 4)).astype(np.float32).tobytes()
    for addr in (bench.OUT, bench.DENSE_OUT):
        bench.npu.spm.write(addr, start)
    bench.sparse_desc.acc = bench.dense_desc.acc = 1
    sparse_out, dense_out = bench.run()
    assert np.array_equal(sparse_out, dense_out)


@pytest.mark.parametrize("name", ["c3_3x3_stride2", "c40_7x7_stride4"])
def test_sparse_conv_zeroes_stored_values_past_c(name):
    clean = ConvBench(*CONV_CASES[name], seed=1).run()[0]
    dirty = ConvBench(*CONV_CASES[name], seed=1, garbage=True).run()[0]
    assert np.array_equal(clean, dirty)


# Targets 1 and 2 on sparse descriptors


def measure_sparse(pair, k, distribution):
    """Target 2 and target 1 of a sparse GEMM on 16 x 16 outputs, as targets.measure does for dense ones.

    B is pruned to 2:4 in FP32 before it is quantized, and the float64
    references use the decompressed operands.
    """
    fmt_a, fmt_b = pair
    rng = np.random.default_rng([21, fmt_a, fmt_b, k, targets.DISTRIBUTIONS.index(distribution)])
    a = targets.originals(distribution, targets.ROWS, k, rng)
    b = prune(targets.originals(distribution, targets.COLS, k, rng).astype(np.float64)).astype(np.float32)
    a_codes, a_scales, a_values = targets.quantize(fmt_a, a)
    b_codes, b_scales, b_values = targets.quantize(fmt_b, b)
    operand = sparse.compress_operand(fmt_b, b_codes, b_scales)
    result = gemm.compute_sparse(fmt_a, fmt_b, a_codes, operand.values, operand.words, a_scales, operand.scales).view(np.float32)
    result = result.astype(np.float64).ravel()

    a_pairs = np.repeat(a_values, targets.COLS, axis=0)
    b_pairs = np.tile(b_values, (targets.ROWS, 1))
    dequantized_dot = np.array([math.fsum(row) for row in a_pairs * b_pairs])
    a_original = np.repeat(a.astype(np.float64), targets.COLS, axis=0)
    b_original = np.tile(b.astype(np.float64), (targets.ROWS, 1))
    original_dot = np.array([math.fsum(row) for row in a_original * b_original])
    quant_rms = float(np.sqrt(np.mean((original_dot - dequantized_dot) ** 2)))
    datapath_rms = float(np.sqrt(np.mean((result - dequantized_dot) ** 2)))
    failures, checked = accuracy.check(fmt_a, fmt_b, result, a_pairs, b_pairs, sparse=True)
    return targets.Measurement(pair, k, distribution, quant_rms, datapath_rms, len(failures), checked)


@pytest.mark.parametrize("pair", PAIRS, ids=pair_id)
def test_sparse_targets_1_and_2(pair):
    for k in targets.K_VALUES:
        for distribution in targets.DISTRIBUTIONS:
            result = measure_sparse(pair, k, distribution)
            print(f"{pair_id(pair):<12} K={k:<5} {distribution:<10} quant {result.quant_rms:.4g} datapath {result.datapath_rms:.4g}")
            assert result.outputs == targets.ROWS * targets.COLS
            assert result.bound_failures == 0, f"K={k} {distribution}: {result.bound_failures} outputs outside the bound"
            assert result.passed, f"K={k} {distribution}: ratio {result.ratio:.3g}"


# Encodings against ml-dtypes and the descriptor words


@pytest.mark.parametrize("fmt", fm.MX_FORMATS, ids=lambda f: fm.FORMAT_NAMES[f])
def test_compressed_rows_and_indices_decode_with_ml_dtypes(fmt):
    """Stored value k of block b is element 16b + k of the row; its index is bits [2k+1:2k] of the block's word."""
    rng = np.random.default_rng(fmt)
    k = 200
    operand = Operand(fmt, 3, k, rng)
    blocks = blocks_of(k)
    pitch = sparse.row_read_bytes(fmt, blocks) + 32
    data = sparse.pack_rows(fmt, operand.values, pitch)
    index_data = sparse.pack_index_rows(operand.words, 64)
    table = value_table(fmt)
    block_bytes = 16 * fm.element_bits(fmt) // 8
    assert sparse.block_bytes(fmt) == block_bytes
    for row in range(3):
        stored = parse_elements(fmt, data[row * pitch : row * pitch + blocks * block_bytes], blocks * 16)
        dense_values = [table[int(code)] for code in operand.dense[row]]
        for block in range(blocks):
            word = int.from_bytes(index_data[row * 64 + 4 * block : row * 64 + 4 * block + 4], "little")
            for slot in range(16):
                index = (word >> (2 * slot)) & 3
                assert index == operand.indices[row, 16 * block + slot]
                value = table[stored[16 * block + slot]]
                assert value == table[int(operand.values[row, 16 * block + slot])]
                assert value == dense_values[32 * block + 4 * (slot // 2) + index] or value == 0


@pytest.mark.parametrize("fmt", fm.MX_FORMATS, ids=lambda f: fm.FORMAT_NAMES[f])
def test_compress_and_decompress(fmt):
    """The helpers give back the dense values and keep the two indices of a group apart."""
    rng = np.random.default_rng(30 + fmt)
    operand = Operand(fmt, 4, 96, rng)
    values, words = sparse.compress(fmt, operand.dense)
    table = value_table(fmt)
    assert not sparse.equal_indices(words).any()
    back = sparse.decompress(values, words)
    got = np.vectorize(table.get, otypes=[np.float64])(back)
    want = np.vectorize(table.get, otypes=[np.float64])(operand.dense)
    assert codecs.same_values(np.abs(got), np.abs(want)).all()
    assert np.array_equal(sparse.decompress(operand.values, operand.words) != 0, operand.dense != 0)
    crowded = operand.dense.copy()
    crowded[0, :3] = code_classes(fmt)[0][:3]
    with pytest.raises(ValueError):
        sparse.compress(fmt, crowded)
    same = operand.words.copy()
    same[0, 0] = 0
    with pytest.raises(ValueError):
        sparse.decompress(operand.values, same)


def test_conv_weight_rows_are_taps_back_to_back():
    """Block j of tap t is compressed block t * nb + j of the weight row."""
    fmt = fm.FMT_E2M3
    rng = np.random.default_rng(2)
    c_out, taps, channels = 2, 9, 40
    nb = blocks_of(channels)
    operand = Operand(fmt, c_out * taps, nb * 32, rng)
    dense = operand.dense.reshape(c_out, taps, nb * 32)
    dense[:, :, channels:] = 0
    packed = sparse.compress_conv_weights(fmt, dense[:, :, :channels], np.full((c_out, taps, nb), 127))
    table = value_table(fmt)
    for out in range(c_out):
        for tap in range(taps):
            for block in range(nb):
                word = int(packed.words[out, tap * nb + block])
                for slot in range(16):
                    channel = 32 * block + 4 * (slot // 2) + ((word >> (2 * slot)) & 3)
                    value = table[int(packed.values[out, (tap * nb + block) * 16 + slot])]
                    assert value == table[int(dense[out, tap, channel])] or value == 0
    assert packed.values.shape == (c_out, taps * nb * 16)
    assert len(sparse.pack_rows(fmt, packed.values[:1], 0)) == taps * nb * 12


@pytest.mark.parametrize("cls", [enc.Gemm, enc.Conv, enc.DwConv], ids=lambda c: c.__name__)
def test_descriptor_words(cls):
    """sparse is word 1 bit 10; idx_addr and idx_pitch are split over words 6 to 9."""
    idx_addr, idx_pitch = 0xABCE0, 0x5A5A0
    data = cls(sparse=1, **enc.index_fields(idx_addr, idx_pitch)).pack()
    words = [int.from_bytes(data[4 * i : 4 * i + 4], "little") for i in range(16)]
    assert words[1] & 0xFFF == 1 << 10
    assert words[6] >> 20 == idx_addr & 0xFFF and words[6] & 0xFFFFF == 0
    assert words[7] >> 20 == idx_addr >> 12 and words[7] >> 28 == 0
    assert words[8] >> 20 == idx_pitch & 0xFFF
    assert words[9] >> 20 == idx_pitch >> 12
    assert sum(words[i] for i in (2, 3, 4, 5, 10, 11, 12, 13, 14, 15)) == 0
    decoded = enc.decode(data)
    assert (decoded.sparse, decoded.idx_addr, decoded.idx_pitch) == (1, idx_addr, idx_pitch)
    assert decoded.reserved_nonzero() == []
    for word, bit in ((1, 11), (7, 28), (9, 31)):
        value = int.from_bytes(data, "little") | 1 << (32 * word + bit)
        assert enc.decode(value.to_bytes(64, "little")).reserved_nonzero(), (word, bit)
    with pytest.raises(ValueError):
        enc.index_fields(1 << 20, 0)


# Legality


def gemm_fields(**fields):
    """A legal sparse E4M3 GEMM of 16 x 8 outputs and K = 64."""
    base = dict(fmt_a=2, fmt_b=2, m=16, n=8, k=64, sparse=1, a_addr=0, b_addr=0x1000, a_scale_addr=0x2000, b_scale_addr=0x3000,
                out_addr=0x4000, a_pitch=64, b_pitch=32, out_pitch=32, a_scale_pitch=2, b_scale_pitch=2)
    index = dict(idx_addr=0x5000, idx_pitch=32)
    for name in ("idx_addr", "idx_pitch"):
        if name in fields:
            index[name] = fields.pop(name)
    base.update(enc.index_fields(index["idx_addr"], index["idx_pitch"]))
    base.update(fields)
    return base


def conv_fields(**fields):
    """A legal sparse 3x3 E4M3 CONV of 40 channels (2 blocks per tap, 18 blocks per weight row)."""
    base = dict(fmt_a=2, fmt_b=2, kernel_h_m1=2, kernel_w_m1=2, stride_m1=0, pad=1, c_in=40, c_out=8, in_h=4, in_w=4, out_h=4, out_w=4,
                sparse=1, ifm_addr=0, ifm_scale_addr=0x2000, w_addr=0x3000, w_scale_addr=0x6000, out_addr=0x7000, pixel_pitch=64,
                w_pitch=288, out_pitch=32, ifm_scale_pitch=2, w_scale_pitch=18)
    index = dict(idx_addr=0x8000, idx_pitch=96)
    for name in ("idx_addr", "idx_pitch"):
        if name in fields:
            index[name] = fields.pop(name)
    base.update(enc.index_fields(index["idx_addr"], index["idx_pitch"]))
    base.update(fields)
    return base


def outcome(desc, training):
    npu = Npu(training=training)
    ring = enc.Ring(0x100000, 8)
    ring.add_job(1, [desc], record_addr=0x200000)
    npu.load_ring(ring)
    (result,) = npu.run()
    return result.error if result.status else 0


GEMM_CASES = [
    ("legal", {}, 0, 0),
    ("legal with one B row and b_pitch 0", dict(n=1, b_pitch=0), 0, 0),
    ("legal with idx_pitch 0", dict(idx_pitch=0), 0, 0),
    ("BF16 on A and B", dict(fmt_a=6, fmt_b=6), er.ERR_TRAINING, er.ERR_FORMAT),
    ("trans_a on BF16", dict(fmt_a=6, fmt_b=6, trans_a=1, a_pitch=32), er.ERR_TRAINING, er.ERR_FORMAT),
    ("trans_b on BF16", dict(fmt_a=6, fmt_b=6, trans_b=1, b_pitch=32), er.ERR_TRAINING, er.ERR_FORMAT),
    ("trans_b on E4M3", dict(trans_b=1), er.ERR_TRAINING, er.ERR_FORMAT),
    ("MXINT8 against E4M3", dict(fmt_a=0), er.ERR_FORMAT, er.ERR_FORMAT),
    ("b_pitch below the compressed row", dict(k=96, b_pitch=32), er.ERR_FIELD, er.ERR_FIELD),
    ("index rows past the scratchpad", dict(idx_addr=SPM_BYTES - 32, n=2), er.ERR_FIELD, er.ERR_FIELD),
    ("index rows end at the last byte", dict(idx_addr=SPM_BYTES - 32, n=1, k=256), 0, 0),
    ("index rows one byte past", dict(idx_addr=SPM_BYTES - 32, n=1, k=288), er.ERR_FIELD, er.ERR_FIELD),
    ("idx_addr not a multiple of 32", dict(idx_addr=0x5010), er.ERR_ALIGN, er.ERR_ALIGN),
    ("idx_pitch not a multiple of 32", dict(idx_pitch=48), er.ERR_ALIGN, er.ERR_ALIGN),
    ("field ahead of align", dict(idx_addr=0x5010, m=0), er.ERR_FIELD, er.ERR_FIELD),
    ("reserved bit 11 of word 1", dict(reserved_out_kind=1), er.ERR_RESERVED, er.ERR_RESERVED),
    ("reserved bits of word 7", dict(reserved_idx_addr=8), er.ERR_RESERVED, er.ERR_RESERVED),
    ("reserved bits of word 9", dict(reserved_idx_pitch=1), er.ERR_RESERVED, er.ERR_RESERVED),
    ("reserved bits of word 9 without sparse", dict(sparse=0, reserved_idx_pitch=1), er.ERR_RESERVED, er.ERR_RESERVED),
    ("misaligned index fields without sparse", dict(sparse=0, b_pitch=64, idx_addr=0x5010, idx_pitch=8), 0, 0),
]


@pytest.mark.parametrize("label, fields, inference, training", GEMM_CASES, ids=[case[0] for case in GEMM_CASES])
def test_gemm_legality(label, fields, inference, training):
    desc = enc.Gemm(**gemm_fields(**fields))
    assert (outcome(desc, False), outcome(desc, True)) == (inference, training)


CONV_LEGALITY = [
    ("legal", enc.Conv, {}, 0, 0),
    ("legal with one output channel and w_pitch 0", enc.Conv, dict(c_out=1, w_pitch=0), 0, 0),
    ("BF16 weights", enc.Conv, dict(fmt_a=6, fmt_b=6), er.ERR_TRAINING, er.ERR_FORMAT),
    ("DWCONV", enc.DwConv, dict(c_out=40, out_pitch=160), er.ERR_FIELD, er.ERR_FIELD),
    ("DWCONV with BF16", enc.DwConv, dict(c_out=40, out_pitch=160, fmt_a=6, fmt_b=6), er.ERR_TRAINING, er.ERR_FORMAT),
    ("w_pitch below the compressed row", enc.Conv, dict(w_pitch=256), er.ERR_FIELD, er.ERR_FIELD),
    ("index rows past the scratchpad", enc.Conv, dict(idx_addr=SPM_BYTES - 96 * 7 - 64), er.ERR_FIELD, er.ERR_FIELD),
    ("index rows below the top", enc.Conv, dict(idx_addr=SPM_BYTES - 96 * 7 - 96), 0, 0),
    ("idx_addr not a multiple of 32", enc.Conv, dict(idx_addr=0x8004), er.ERR_ALIGN, er.ERR_ALIGN),
    ("idx_pitch not a multiple of 32", enc.Conv, dict(idx_pitch=80), er.ERR_ALIGN, er.ERR_ALIGN),
    ("reserved bits of word 7", enc.Conv, dict(reserved_idx_addr=1), er.ERR_RESERVED, er.ERR_RESERVED),
    ("dense with misaligned index fields", enc.Conv, dict(sparse=0, w_pitch=9 * 64, idx_addr=0x8004, idx_pitch=8), 0, 0),
]


@pytest.mark.parametrize("label, cls, fields, inference, training", CONV_LEGALITY, ids=[case[0] for case in CONV_LEGALITY])
def test_conv_legality(label, cls, fields, inference, training):
    desc = cls(**conv_fields(**fields))
    assert (outcome(desc, False), outcome(desc, True)) == (inference, training)


# Footprints


def covers(intervals, lo, hi):
    return any(start <= lo and hi <= end for start, end in intervals)


def test_gemm_footprint_holds_the_index_rows():
    desc = enc.Gemm(**gemm_fields(k=100, n=3, b_pitch=96, idx_pitch=64))
    reads = gemm.footprint(desc, None).spm_read
    for row in range(3):
        assert covers(reads, 0x5000 + 64 * row, 0x5000 + 64 * row + 16)
        assert covers(reads, 0x1000 + 96 * row, 0x1000 + 96 * row + 64)
    assert not covers(reads, 0x5000 + 16, 0x5000 + 17)
    assert not covers(reads, 0x1000 + 64, 0x1000 + 65)
    dense = enc.Gemm(**gemm_fields(k=100, n=3, b_pitch=128, idx_pitch=64, sparse=0))
    assert not covers(gemm.footprint(dense, None).spm_read, 0x5000, 0x5001)


def test_conv_footprint_holds_the_index_rows():
    ctx = SimpleNamespace(opcodes=enc)
    desc = enc.Conv(**conv_fields())
    reads = conv.footprint(desc, ctx).spm_read
    for channel in range(8):
        assert covers(reads, 0x8000 + 96 * channel, 0x8000 + 96 * channel + 72)
        assert covers(reads, 0x3000 + 288 * channel, 0x3000 + 288 * channel + 288)
    assert not covers(reads, 0x8000 + 72, 0x8000 + 73)

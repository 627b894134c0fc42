"""Transposed BF16 operands and CONV results in system memory"""

import ml_dtypes
import numpy as np
import pytest

from checks import accuracy
from checks import conv as conv_check
from model import encode as enc
from model import errors as er
from model import formats as fm
from model import gemm
from model.npu import Npu
from test_conv import CASES, Case

A_ADDR, B_ADDR, C_ADDR = 0x00000, 0x20000, 0x40000
OUT_MEM = 0x9000_0000

# 24 channels in and out, so that a result row spans two beats
WIDE = (0, 0, 24, 24, (6, 7), 3, 1, 1, (6, 7))
BF16_NAN = 0x7FC1


def bf16_codes(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.int64)


def stored_rows(rng, codes, pitch, extra_rows):
    """An operand stored [K][rows]: row k holds element k of every row, NaN codes and random bytes around it."""
    rows, k = codes.shape
    image = bytearray(rng.integers(0, 256, (k + extra_rows) * pitch, dtype=np.uint8).tobytes())
    for step in range(k):
        image[step * pitch : step * pitch + 2 * rows] = codes[:, step].astype("<u2").tobytes()
        tail = step * pitch + 2 * rows
        if tail + 2 <= (step + 1) * pitch:
            image[tail : tail + 2] = BF16_NAN.to_bytes(2, "little")
    for step in range(k, k + extra_rows):
        image[step * pitch : step * pitch + 2 * rows] = np.full(rows, BF16_NAN, dtype="<u2").tobytes()
    return bytes(image)


def row_major(rng, codes, pitch):
    """An operand stored row by row, with NaN codes past K in its last group."""
    rows, k = codes.shape
    padded = gemm.padded_k(fm.FMT_BF16, k)
    full = np.full((rows, padded), BF16_NAN, dtype=np.int64)
    full[:, :k] = codes
    return gemm.pack_operand(fm.FMT_BF16, full, pitch)


def values_from_image(image, addr, pitch, rows, k, transposed):
    """Element [r][k] read from a byte image by the interface's indexing, through ml-dtypes."""
    out = np.zeros((rows, k))
    for row in range(rows):
        for step in range(k):
            offset = addr + (step * pitch + 2 * row if transposed else row * pitch + 2 * step)
            out[row, step] = float(np.frombuffer(image[offset : offset + 2], dtype=ml_dtypes.bfloat16)[0])
    return out


def run_one(npu, desc):
    ring = enc.Ring(0x10_0000, 8)
    ring.add_job(1, [desc], record_addr=0x20_0000)
    npu.load_ring(ring)
    (result,) = npu.run()
    return result


class TransposedCase:
    """A BF16 GEMM whose A, B or both are stored transposed, in a scratchpad image."""

    def __init__(self, m, n, k, trans_a, trans_b, seed):
        rng = np.random.default_rng(seed)
        self.m, self.n, self.k = m, n, k
        self.a_codes = bf16_codes(rng.standard_normal((m, k)) * 2)
        self.b_codes = bf16_codes(rng.standard_t(3, (n, k)))
        self.spm = bytearray(rng.integers(0, 256, 0x60000, dtype=np.uint8).tobytes())
        self.trans_a, self.trans_b = trans_a, trans_b
        self.a_pitch = self._place(rng, A_ADDR, self.a_codes, trans_a)
        self.b_pitch = self._place(rng, B_ADDR, self.b_codes, trans_b)
        self.out_pitch = 32 * -(-4 * n // 32)

    def _place(self, rng, addr, codes, transposed):
        rows = codes.shape[0]
        if transposed:
            pitch = gemm.transposed_read_bytes(rows) + 32 * int(rng.integers(0, 2))
            data = stored_rows(rng, codes, pitch, extra_rows=3)
        else:
            pitch = gemm.row_read_bytes(fm.FMT_BF16, self.k) + 32
            data = row_major(rng, codes, pitch)
        self.spm[addr : addr + len(data)] = data
        return pitch

    def desc(self, **fields):
        base = dict(fmt_a=fm.FMT_BF16, fmt_b=fm.FMT_BF16, trans_a=int(self.trans_a), trans_b=int(self.trans_b), m=self.m, n=self.n,
                    k=self.k, a_addr=A_ADDR, b_addr=B_ADDR, out_addr=C_ADDR, a_pitch=self.a_pitch, b_pitch=self.b_pitch,
                    out_pitch=self.out_pitch, panel=2)
        return enc.Gemm(**(base | fields))

    def run(self, **fields):
        npu = Npu(training=True)
        npu.spm.write(0, bytes(self.spm))
        result = run_one(npu, self.desc(**fields))
        assert result.status == er.STATUS_OK, result
        rows = [npu.spm.read(C_ADDR + row * self.out_pitch, 4 * self.n) for row in range(self.m)]
        assert all(npu.spm.defined_mask(C_ADDR + row * self.out_pitch, 4 * self.n).all() for row in range(self.m))
        return np.frombuffer(b"".join(rows), dtype=np.float32).reshape(self.m, self.n)

    def values(self):
        image = bytes(self.spm)
        a = values_from_image(image, A_ADDR, self.a_pitch, self.m, self.k, self.trans_a)
        b = values_from_image(image, B_ADDR, self.b_pitch, self.n, self.k, self.trans_b)
        return a, b


SHAPES = [(19, 11, 45), (5, 13, 70), (33, 3, 7), (17, 9, 130)]


@pytest.mark.parametrize("trans", [(1, 0), (0, 1), (1, 1)], ids=["a", "b", "ab"])
@pytest.mark.parametrize("shape", SHAPES, ids=lambda s: "x".join(map(str, s)))
def test_transposed_gemm_against_float64(shape, trans):
    case = TransposedCase(*shape, *trans, seed=sum(shape) + 3 * trans[0] + trans[1])
    c = case.run()
    a, b = case.values()
    m, n, k = shape
    padded = 4 * -(-k // 4)
    a_rows = np.zeros((m * n, padded))
    b_rows = np.zeros((m * n, padded))
    a_rows[:, :k] = np.repeat(a, n, axis=0)
    b_rows[:, :k] = np.tile(b, (m, 1))
    failures, checked = accuracy.check(fm.FMT_BF16, fm.FMT_BF16, c.ravel(), a_rows, b_rows)
    assert checked == m * n
    assert failures == []


@pytest.mark.parametrize("trans", [(1, 0), (0, 1), (1, 1)], ids=["a", "b", "ab"])
def test_transposed_gemm_equals_the_row_major_one(trans):
    m, n, k = 21, 10, 53
    transposed = TransposedCase(m, n, k, *trans, seed=8).run()
    plain = TransposedCase(m, n, k, 0, 0, seed=8).run()
    assert np.array_equal(transposed.view(np.uint32), plain.view(np.uint32))


def test_transposed_reads_no_row_at_or_past_k():
    case = TransposedCase(6, 5, 9, 1, 1, seed=4)
    npu = Npu(training=True)
    npu.spm.write(0, bytes(case.spm))
    for addr, pitch, rows in ((A_ADDR, case.a_pitch, 6), (B_ADDR, case.b_pitch, 5)):
        npu.spm.undefine(addr + case.k * pitch, 3 * pitch)
        # bytes past element rows - 1 of every stored row are read but hold no element
        for step in range(case.k):
            npu.spm.undefine(addr + step * pitch + 2 * rows, pitch - 2 * rows)
    assert run_one(npu, case.desc()).status == er.STATUS_OK
    assert npu.spm.defined_mask(C_ADDR, case.out_pitch * 6).reshape(6, -1)[:, :20].all()


def test_undefined_element_spoils_its_row_only():
    case = TransposedCase(6, 5, 9, 1, 0, seed=5)
    npu = Npu(training=True)
    npu.spm.write(0, bytes(case.spm))
    npu.spm.undefine(A_ADDR + 7 * case.a_pitch + 2 * 3, 1)
    assert run_one(npu, case.desc()).status == er.STATUS_OK
    defined = npu.spm.defined_mask(C_ADDR, case.out_pitch * 6).reshape(6, -1)[:, :20].all(axis=1)
    assert defined.tolist() == [True, True, True, False, True, True]


def test_transposed_footprint_covers_the_stored_rows():
    case = TransposedCase(20, 5, 9, 1, 0, seed=6)
    desc = case.desc()
    footprint = gemm.footprint(desc, None)
    last = A_ADDR + (case.k - 1) * case.a_pitch + 64
    covered = [(lo, hi) for lo, hi in footprint.spm_read if lo < last and A_ADDR < hi]
    assert min(lo for lo, _ in covered) == A_ADDR and max(hi for _, hi in covered) == last


def legality(training=True, **fields):
    spm = 1 << 20
    base = dict(fmt_a=6, fmt_b=6, trans_a=1, m=20, n=8, k=10, a_addr=0, b_addr=0x1000, out_addr=0x4000, a_pitch=64, b_pitch=32,
                out_pitch=32)
    npu = Npu(training=training, spm_bytes=spm)
    result = run_one(npu, enc.Gemm(**(base | fields)))
    return result.status, result.error


# A transposed A of M=20 and K=10 reads 10 stored rows of 64 bytes, 64 bytes apart
@pytest.mark.parametrize(
    "training, fields, error",
    [
        (False, dict(), er.ERR_TRAINING),
        (False, dict(trans_a=0, trans_b=1, fmt_a=2, fmt_b=2), er.ERR_TRAINING),
        (True, dict(fmt_a=2, fmt_b=2), er.ERR_FORMAT),
        (True, dict(trans_a=0, trans_b=1, fmt_a=2, fmt_b=2), er.ERR_FORMAT),
        (True, dict(a_addr=(1 << 20) - 9 * 64 - 64), er.ERR_NONE),
        (True, dict(a_addr=(1 << 20) - 9 * 64 - 32), er.ERR_FIELD),
        (True, dict(trans_a=0, trans_b=1, n=40, out_pitch=160, b_pitch=96, b_addr=(1 << 20) - 960), er.ERR_NONE),
        (True, dict(trans_a=0, trans_b=1, n=40, out_pitch=160, b_pitch=96, b_addr=(1 << 20) - 928), er.ERR_FIELD),
        (True, dict(a_pitch=48), er.ERR_ALIGN),
        (True, dict(a_pitch=16, a_addr=(1 << 20) - 32), er.ERR_FIELD),
        (True, dict(reserved_mode=1), er.ERR_RESERVED),
    ],
)
def test_transposed_legality(training, fields, error):
    assert legality(training, **fields)[1] == error


# CONV and DWCONV to system memory


def conv_to_memory(name, depthwise, seed, rows=16, cols=8, errors=(), second_job=False):
    case = Case(*CASES.get(name, WIDE), depthwise=depthwise, seed=seed)
    npu = Npu(training=True, rows=rows, cols=cols)
    npu.spm.write(0, case.npu.spm.read(0, 1 << 20))
    case.desc.out_kind = 1
    case.desc.out_mem_addr = OUT_MEM + 0x40
    for lo, hi, resp in errors:
        npu.mem.add_error(lo, hi, resp, on_read=False)
    ring = enc.Ring(0x10_0000, 16)
    ring.add_job(1, [case.desc], record_addr=0x20_0000)
    if second_job:
        ring.add_job(2, [enc.DmaLoad(mem_addr=0x8000_0000, spm_addr=0xF0000, bytes=64)], record_addr=0x20_0040)
    npu.load_ring(ring)
    return case, npu, npu.run()


def memory_result(case, npu):
    pixels = case.out_h * case.out_w
    data = [npu.mem.read(OUT_MEM + 0x40 + p * case.out_pitch, 4 * case.channels_out) for p in range(pixels)]
    assert all(npu.mem.defined_mask(OUT_MEM + 0x40 + p * case.out_pitch, 4 * case.channels_out).all() for p in range(pixels))
    return np.frombuffer(b"".join(data), dtype=np.float32).reshape(case.out_h, case.out_w, case.channels_out)


@pytest.mark.parametrize("depthwise", [False, True], ids=["conv", "dwconv"])
@pytest.mark.parametrize("name", ["stride2_bottom_right_pad", "c24_5x5_stride4_wide", "bf16_c20_stride2"])
def test_conv_to_memory_against_onnxruntime(name, depthwise):
    case, npu, (result,) = conv_to_memory(name, depthwise, seed=len(name) + 1)
    assert result.status == er.STATUS_OK, result
    got = memory_result(case, npu)
    failures, checked = conv_check.check(case.desc.fmt_a, case.desc.fmt_b, got, case.ifm, case.weights, case.stride, case.pad, depthwise)
    assert checked == got.size and failures == []

    # The same descriptor to the scratchpad gives the same bits and leaves memory alone
    case.npu.training = True
    case.desc.out_kind = 0
    spm_result = case.run()
    assert np.array_equal(got.view(np.uint32), spm_result.view(np.uint32))


def test_conv_to_memory_leaves_the_scratchpad_result_alone():
    case, npu, (result,) = conv_to_memory("c24_3x3", False, seed=3)
    assert result.status == er.STATUS_OK
    before = case.npu.spm.read(case.desc.out_addr, case.out_pitch * case.out_h * case.out_w)
    assert npu.spm.read(case.desc.out_addr, len(before)) == before


def first_failing_burst(case, rows, cols, regions):
    """Address of the first single-beat result burst in store order whose beat meets a region."""
    pixels, channels = case.out_h * case.out_w, case.channels_out
    for stripe in range(0, pixels, rows):
        for first in range(0, channels, cols):
            for pixel in range(stripe, min(pixels, stripe + rows)):
                addr = OUT_MEM + 0x40 + pixel * case.out_pitch + 4 * first
                beat = addr - addr % 64
                if any(lo < beat + 64 and beat < hi for lo, hi in regions):
                    return addr
    return None


@pytest.mark.parametrize("rows, cols", [(16, 8), (4, 2)])
@pytest.mark.parametrize("depthwise", [False, True], ids=["conv", "dwconv"])
def test_store_error_reports_the_first_burst_in_store_order(depthwise, rows, cols):
    probe = Case(*WIDE, depthwise=depthwise, seed=1)
    pitch = probe.out_pitch
    base = OUT_MEM + 0x40
    regions = [(base + 64, base + 128), (base + 6 * pitch, base + 6 * pitch + 64)]
    case, npu, results = conv_to_memory("wide", depthwise, seed=1, rows=rows, cols=cols,
                                        errors=[(lo, hi, 2) for lo, hi in regions], second_job=True)
    expected = first_failing_burst(case, rows, cols, regions)

    # Pixel 0's second beat goes out before pixel 6 only when a stripe holds fewer than 7 pixels
    assert expected == (base + 6 * pitch if rows == 16 else base + 64)
    assert (results[0].status, results[0].error, results[0].index, results[0].fault_addr) == (er.STATUS_ABORTED, er.ERR_OUT_WR_SLVERR, 1, expected)
    assert results[0].alternatives == []
    assert results[1].status == er.STATUS_OK
    assert not npu.mem.defined_mask(base, 4 * case.channels_out).any()


def test_decerr_store_error_code():
    probe = Case(*CASES["c24_3x3"], seed=1)
    base = OUT_MEM + 0x40
    case, npu, (result,) = conv_to_memory("c24_3x3", False, seed=1, errors=[(base + 3 * probe.out_pitch, base + 3 * probe.out_pitch + 64, 3)])
    assert (result.error, result.fault_addr) == (er.ERR_OUT_WR_DECERR, base + 3 * probe.out_pitch)


def test_gemm_store_error_follows_the_panel_walk():
    # M=8 in stripes of 4 and a panel of 2: every row of the first column tile goes out before any of the second
    npu = Npu(training=True, rows=4, cols=2)
    npu.spm.write(0, bytes(0x8000))
    base = OUT_MEM
    desc = enc.Gemm(fmt_a=2, fmt_b=2, out_kind=1, panel=2, m=8, n=20, k=32, a_addr=0, b_addr=0x1000, a_scale_addr=0x2000,
                    b_scale_addr=0x2100, a_pitch=32, b_pitch=32, out_pitch=128, a_scale_pitch=1, b_scale_pitch=1, out_mem_addr=base)
    npu.mem.add_error(base + 64, base + 128, 2, on_read=False)
    npu.mem.add_error(base + 5 * 128, base + 5 * 128 + 64, 2, on_read=False)
    (result,) = run_one_ring(npu, desc)
    assert (result.error, result.fault_addr, result.alternatives) == (er.ERR_OUT_WR_SLVERR, base + 5 * 128, [])

    # With one stripe per panel, row 0's second beat fails before row 5 is stored
    npu = Npu(training=True, rows=4, cols=2)
    npu.spm.write(0, bytes(0x8000))
    npu.mem.add_error(base + 64, base + 128, 2, on_read=False)
    npu.mem.add_error(base + 5 * 128, base + 5 * 128 + 64, 2, on_read=False)
    desc.panel = 1
    (result,) = run_one_ring(npu, desc)
    assert (result.error, result.fault_addr) == (er.ERR_OUT_WR_SLVERR, base + 64)


def run_one_ring(npu, desc):
    ring = enc.Ring(0x10_0000, 8)
    ring.add_job(1, [desc], record_addr=0x20_0000)
    npu.load_ring(ring)
    return npu.run()


def conv_legality(training=True, **fields):
    case = Case(*CASES["stride2_bottom_right_pad"])
    case.npu.training = training
    for name, value in (dict(out_kind=1, out_mem_addr=OUT_MEM) | fields).items():
        setattr(case.desc, name, value)
    ring = enc.Ring(0x100000, 8)
    ring.add_job(1, [case.desc], record_addr=0x200000)
    case.npu.load_ring(ring)
    (result,) = case.npu.run()
    return result.error


@pytest.mark.parametrize(
    "training, fields, error",
    [
        (False, dict(), er.ERR_TRAINING),
        (True, dict(), er.ERR_NONE),
        (True, dict(out_mem_addr=OUT_MEM + 16), er.ERR_ALIGN),
        (True, dict(out_mem_addr=(1 << 64) - 24 * 64), er.ERR_FIELD),
        (True, dict(out_mem_addr=(1 << 64) - 24 * 64 - 32), er.ERR_NONE),
        (True, dict(out_mem_addr=(1 << 64) - 32, stride_m1=4), er.ERR_FIELD),
        (True, dict(out_addr=(1 << 20) - 32), er.ERR_NONE),
        (True, dict(out_addr=(1 << 20) - 32, acc=1), er.ERR_FIELD),
        (True, dict(out_mem_addr=OUT_MEM + 16, out_addr=8), er.ERR_ALIGN),
    ],
)
def test_conv_to_memory_legality(training, fields, error):
    assert conv_legality(training, **fields) == error

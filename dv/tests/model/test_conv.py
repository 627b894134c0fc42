"""CONV and DWCONV of the model against onnxruntime and an explicit im2col"""

import numpy as np
import pytest

from checks import codecs
from checks import conv as conv_check
from model import conv, gemm, pe, quant
from model import encode as enc
from model import errors as er
from model import formats as fm
from model.npu import Npu

IFM, IFM_SCALE, WEIGHTS, W_SCALE, OUT = 0x00000, 0x40000, 0x60000, 0x70000, 0x80000
NAN_CODE = {fm.FMT_E4M3: 0x7F, fm.FMT_E5M2: 0x7F, fm.FMT_MXINT8: 0x7F, fm.FMT_E2M3: 0x1F, fm.FMT_E3M2: 0x1F, fm.FMT_E2M1: 0x7}


def quantize(fmt, values):
    """Codes of a row per pixel or tap, padded to blocks of 32, and their scales (none for BF16)."""
    if fmt != fm.FMT_BF16:
        codes, scales, _ = quant.quantize_matrix(fmt, values)
        return codes, scales
    padded = np.zeros((values.shape[0], -(-values.shape[1] // 32) * 32), dtype=np.float32)
    padded[:, : values.shape[1]] = values
    codes = fm.encode_elements(fm.FMT_BF16, fm.round_to_format(fm.FMT_BF16, padded)).reshape(padded.shape)
    return codes, np.full((values.shape[0], padded.shape[1] // 32), 127)


def dequantize(fmt, codes, scales):
    """Element values times block scales through the ml-dtypes tables."""
    table_codes, table_values = codecs.reference_values(fmt)
    lookup = dict(zip(table_codes.tolist(), table_values.tolist()))
    values = np.vectorize(lookup.get, otypes=[np.float64])(np.asarray(codes))
    if fmt == fm.FMT_BF16:
        return values
    _, scale_values = codecs.reference_scales()
    return values * scale_values[np.asarray(scales)][:, np.arange(codes.shape[1]) // 32]


class Case:
    """One convolution staged in the scratchpad, with its dequantized tensors."""

    def __init__(self, fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size, depthwise=False, seed=0, garbage=False):
        rng = np.random.default_rng(seed)
        height, width = size
        self.out_h, self.out_w = out_size
        self.depthwise, self.stride, self.pad = depthwise, stride, pad
        nb = -(-c_in // 32)
        taps = kernel * kernel
        pixel_bytes = 32 * -(-(nb * 32 * fm.element_bits(fmt_a) // 8) // 32)
        tap_bytes = 32 * -(-(nb * 32 * fm.element_bits(fmt_b) // 8) // 32)
        channels_out = c_in if depthwise else c_out
        self.npu = Npu(training=fm.FMT_BF16 in (fmt_a, fmt_b))
        self.npu.spm.write(0, rng.integers(0, 256, 1 << 20, dtype=np.uint8).tobytes())

        # Quantize one row per pixel, and one per weight tap
        pixels = rng.standard_normal((height * width, c_in)) * 2
        ifm_codes, ifm_scales = quantize(fmt_a, pixels)
        weight_rows = (taps if depthwise else c_out * taps, c_in)
        w_codes, w_scales = quantize(fmt_b, rng.standard_t(3, weight_rows))
        self.ifm = dequantize(fmt_a, ifm_codes[:, :c_in], ifm_scales).reshape(height, width, c_in)
        w_values = dequantize(fmt_b, w_codes[:, :c_in], w_scales)
        if depthwise:
            self.weights = w_values.reshape(kernel, kernel, c_in).transpose(2, 0, 1)
        else:
            self.weights = w_values.reshape(c_out, kernel, kernel, c_in)
        if garbage:
            # NaN codes past c_in must be replaced by zero in both operands
            ifm_codes[:, c_in:] = NAN_CODE[fmt_a]
            w_codes[:, c_in:] = NAN_CODE[fmt_b]

        # Stage the tensors
        spm = self.npu.spm
        pixel_pitch = pixel_bytes + 32
        for index in range(height * width):
            spm.write(IFM + index * pixel_pitch, fm.pack_elements(fmt_a, ifm_codes[index]))
            spm.write(IFM_SCALE + index * (nb + 1), ifm_scales[index].astype(np.uint8).tobytes())
        if depthwise:
            w_pitch, w_scale_pitch = tap_bytes + 32, nb + 2
            for tap in range(taps):
                spm.write(WEIGHTS + tap * w_pitch, fm.pack_elements(fmt_b, w_codes[tap]))
                spm.write(W_SCALE + tap * w_scale_pitch, w_scales[tap].astype(np.uint8).tobytes())
        else:
            w_pitch, w_scale_pitch = taps * tap_bytes + 64, taps * nb + 5
            for channel in range(c_out):
                for tap in range(taps):
                    row = channel * taps + tap
                    spm.write(WEIGHTS + channel * w_pitch + tap * tap_bytes, fm.pack_elements(fmt_b, w_codes[row]))
                    spm.write(W_SCALE + channel * w_scale_pitch + tap * nb, w_scales[row].astype(np.uint8).tobytes())
        self.out_pitch = 32 * -(-4 * channels_out // 32) + 32
        cls = enc.DwConv if depthwise else enc.Conv
        self.desc = cls(fmt_a=fmt_a, fmt_b=fmt_b, kernel_h_m1=kernel - 1, kernel_w_m1=kernel - 1, stride_m1=stride - 1, pad=pad,
                        c_in=c_in, c_out=channels_out, in_h=height, in_w=width, out_h=self.out_h, out_w=self.out_w,
                        ifm_addr=IFM, ifm_scale_addr=IFM_SCALE, w_addr=WEIGHTS, w_scale_addr=W_SCALE, out_addr=OUT,
                        pixel_pitch=pixel_pitch, w_pitch=w_pitch, out_pitch=self.out_pitch, ifm_scale_pitch=nb + 1,
                        w_scale_pitch=w_scale_pitch)
        self.channels_out = channels_out
        self.codes = (ifm_codes, ifm_scales, w_codes, w_scales)

    def run(self):
        ring = enc.Ring(0x100000, 8)
        ring.add_job(1, [self.desc], record_addr=0x200000)
        self.npu.load_ring(ring)
        (result,) = self.npu.run()
        assert result.status == er.STATUS_OK, result
        rows = [self.npu.spm.read(OUT + p * self.out_pitch, 4 * self.channels_out) for p in range(self.out_h * self.out_w)]
        defined = all(self.npu.spm.defined_mask(OUT + p * self.out_pitch, 4 * self.channels_out).all() for p in range(self.out_h * self.out_w))
        assert defined
        return np.frombuffer(b"".join(rows), dtype=np.float32).reshape(self.out_h, self.out_w, self.channels_out)

    def check(self, result):
        failures, checked = conv_check.check(self.desc.fmt_a, self.desc.fmt_b, result, self.ifm, self.weights, self.stride, self.pad,
                                             self.depthwise)
        assert checked == result.size
        assert failures == []


# fmt_a, fmt_b, c_in, c_out, (in_h, in_w), kernel, stride, pad, (out_h, out_w)
CASES = {
    "stride2_bottom_right_pad": (2, 2, 8, 5, (8, 8), 3, 2, 1, (5, 5)),
    "c3_7x7_stride2": (2, 5, 3, 4, (17, 17), 7, 2, 3, (9, 9)),
    "c24_3x3": (0, 0, 24, 6, (6, 7), 3, 1, 1, (6, 7)),
    "c40_fp6_stride3": (4, 1, 40, 3, (9, 8), 3, 3, 0, (4, 3)),
    "c24_5x5_stride4_wide": (5, 5, 24, 9, (11, 10), 5, 4, 2, (4, 3)),
    "bf16_c20_stride2": (6, 6, 20, 5, (7, 7), 3, 2, 1, (4, 4)),
}


@pytest.mark.parametrize("depthwise", [False, True], ids=["conv", "dwconv"])
@pytest.mark.parametrize("name", sorted(CASES))
def test_against_onnxruntime(name, depthwise):
    case = Case(*CASES[name], depthwise=depthwise, seed=len(name))
    case.check(case.run())


@pytest.mark.parametrize("depthwise", [False, True], ids=["conv", "dwconv"])
def test_channels_past_c_in_are_zero(depthwise):
    case = Case(*CASES["stride2_bottom_right_pad"], depthwise=depthwise, seed=5, garbage=True)
    case.check(case.run())


def explicit_im2col(case):
    """A rows built tap by tap from the layout rules, with zero blocks outside the input."""
    desc = case.desc
    ifm_codes, ifm_scales, _, _ = case.codes
    kernel = desc.kernel_h_m1 + 1
    nb = -(-desc.c_in // 32)
    rows, scales = [], []
    for oy in range(desc.out_h):
        for ox in range(desc.out_w):
            row, row_scales = [], []
            for ky in range(kernel):
                for kx in range(kernel):
                    y, x = oy * case.stride - case.pad + ky, ox * case.stride - case.pad + kx
                    if 0 <= y < desc.in_h and 0 <= x < desc.in_w:
                        codes = ifm_codes[y * desc.in_w + x].copy()
                        codes[desc.c_in :] = 0
                        row.append(codes)
                        row_scales.append(ifm_scales[y * desc.in_w + x])
                    else:
                        row.append(np.zeros(32 * nb, dtype=np.int64))
                        row_scales.append(np.full(nb, 127))
            rows.append(np.concatenate(row))
            scales.append(np.concatenate(row_scales))
    return np.array(rows), np.array(scales)


def test_conv_is_the_gemm_of_its_im2col():
    case = Case(*CASES["c40_fp6_stride3"], seed=9)
    got = case.run().reshape(-1, case.channels_out).view(np.uint32)
    a_codes, a_scales = explicit_im2col(case)
    _, _, w_codes, w_scales = case.codes
    taps = (case.desc.kernel_h_m1 + 1) ** 2
    w_codes = w_codes.copy()
    w_codes[:, case.desc.c_in :] = 0
    b_codes = w_codes.reshape(case.channels_out, -1)
    b_scales = w_scales.reshape(case.channels_out, taps * w_scales.shape[1])
    want = gemm.compute(case.desc.fmt_a, case.desc.fmt_b, a_codes, b_codes, a_scales, b_scales)
    assert np.array_equal(got, want)


def test_dwconv_merges_taps_in_order():
    case = Case(*CASES["c3_7x7_stride2"], depthwise=True, seed=3)
    got = case.run().reshape(-1, case.channels_out).view(np.uint32)
    a_codes, a_scales = explicit_im2col(case)
    _, _, w_codes, w_scales = case.codes
    channels, taps = case.channels_out, 49
    want = np.zeros_like(got)
    for channel in range(channels):
        a = a_codes.reshape(a_codes.shape[0], taps, -1)[:, :, channel]
        sa = a_scales.reshape(a_scales.shape[0], taps, -1)[:, :, channel // 32]
        b = np.broadcast_to(w_codes[:, channel], a.shape)
        sb = np.broadcast_to(w_scales[:, channel // 32], a.shape)
        blocks = [pe.depthwise_values(case.desc.fmt_a, case.desc.fmt_b, a[:, t], b[:, t], sa[:, t], sb[:, t]) for t in range(taps)]
        # block t merges into phase t mod 2
        phases = [np.zeros(a.shape[0], dtype=np.float32), np.zeros(a.shape[0], dtype=np.float32)]
        for tap, value in enumerate(blocks):
            phases[tap % 2] = pe.fp32_add_exact(phases[tap % 2], value)
        want[:, channel] = pe.fp32_add_exact(phases[0], phases[1].astype(np.float64)).view(np.uint32)
    assert np.array_equal(got, want)


@pytest.mark.parametrize(
    "fields, error",
    [
        (dict(reserved_kernel_w=1), er.ERR_RESERVED),
        (dict(reserved_panel=2), er.ERR_RESERVED),
        (dict(fmt_a=6, fmt_b=6), er.ERR_TRAINING),
        (dict(fmt_a=0), er.ERR_FORMAT),
        (dict(stride_m1=4), er.ERR_FIELD),
        (dict(in_w=0), er.ERR_FIELD),
        (dict(out_pitch=0), er.ERR_FIELD),
        (dict(out_addr=(1 << 20) - 64), er.ERR_FIELD),
        (dict(w_pitch=16), er.ERR_ALIGN),
        (dict(ifm_addr=8), er.ERR_ALIGN),
        (dict(stride_m1=4, ifm_addr=8), er.ERR_FIELD),
    ],
)
def test_legality(fields, error):
    case = Case(*CASES["stride2_bottom_right_pad"])
    for name, value in fields.items():
        setattr(case.desc, name, value)
    ring = enc.Ring(0x100000, 8)
    ring.add_job(1, [case.desc], record_addr=0x200000)
    case.npu.load_ring(ring)
    (result,) = case.npu.run()
    assert (result.status, result.error, result.index) == (er.STATUS_ABORTED, error, 1)


def test_depthwise_needs_equal_channels():
    case = Case(*CASES["c24_3x3"], depthwise=True)
    case.desc.c_out = 8
    ring = enc.Ring(0x100000, 8)
    ring.add_job(1, [case.desc], record_addr=0x200000)
    case.npu.load_ring(ring)
    (result,) = case.npu.run()
    assert result.error == er.ERR_FIELD


def test_unused_input_pixels_are_not_read():
    # two output rows at stride 3 use input rows 0 to 5, so row 8 may be undefined
    case = Case(*CASES["c40_fp6_stride3"], seed=2)
    desc = case.desc
    desc.out_h = case.out_h = 2
    for x in range(desc.in_w):
        case.npu.spm.undefine(IFM + ((desc.in_h - 1) * desc.in_w + x) * desc.pixel_pitch, desc.pixel_pitch)
    case.check(case.run())
    assert conv.source_pixels(desc).max() < (desc.in_h - 1) * desc.in_w


def test_acc_load_continues_from_the_output():
    case = Case(*CASES["c24_3x3"], seed=4)
    first = case.run().reshape(-1, case.channels_out).view(np.uint32).copy()
    case.desc.acc = 1
    second = case.run().reshape(-1, case.channels_out).view(np.uint32)
    a_codes, a_scales = explicit_im2col(case)
    _, _, w_codes, w_scales = case.codes
    b_codes = w_codes.copy()
    b_codes[:, case.desc.c_in :] = 0
    b_codes = b_codes.reshape(case.channels_out, -1)
    b_scales = w_scales.reshape(case.channels_out, -1)
    want = gemm.compute(case.desc.fmt_a, case.desc.fmt_b, a_codes, b_codes, a_scales, b_scales, init=first)
    assert np.array_equal(second, want) and not np.array_equal(second, first)

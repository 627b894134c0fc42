"""More top-level tests of dv_npu_top"""

import math

import cocotb
import numpy as np

from checks import accuracy
from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model import quant
from model.errors import ERR_FIELD, ERR_FP_TRAP, ERR_SEM_OVERFLOW, ERR_TRAINING, ERR_WATCHDOG, STATUS_ABORTED, STATUS_OK
from model.vec import FLAG_INVALID, FLAG_OVERFLOW, FLAG_SATURATE, FLAG_UNDERFLOW
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.operands import Operand, check_bound, result_values
from test_top import Allocator, check_abort_reported, record_addr

# ml-dtypes, SciPy and onnxruntime are imported in the checks that use them.
# Loading them takes over a second of CPU time, which most tests of this
# module and of those that import it would pay for nothing.

RING_BASE = 0x0001_0000
LONG_RING_BASE = 0x0010_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
CANONICAL_NAN = 0x7FC00000

# Codes that must never reach a PE when they sit past K or past C_in
NAN_CODES = {fm.FMT_E5M2: (0x7F, 0x7C, 0xFC), fm.FMT_E4M3: (0x7F, 0xFF), fm.FMT_BF16: (0x7FC1, 0xFF80)}

SETTINGS = {
    "conv": MemoryConfig.stalls(0.2, read_latency=60, read_jitter=30, write_latency=20, in_order=False),
    "dwconv": MemoryConfig.stalls(0.3, read_latency=120, read_jitter=40, write_latency=40, in_order=False),
    "vec": MemoryConfig.stalls(0.25, read_latency=40, read_jitter=20, write_latency=30, in_order=False),
    "training": MemoryConfig.stalls(0.2, read_latency=80, read_jitter=20, write_latency=50, in_order=False),
    "rejects": MemoryConfig.stalls(0.2, read_latency=30, write_latency=10),
    "semaphores": MemoryConfig.stalls(0.1, read_latency=40, read_jitter=10, write_latency=10, in_order=False),
    "corners": MemoryConfig.stalls(0.2, read_latency=100, read_jitter=50, write_latency=30, in_order=False),
}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def ceil_div(value, divisor):
    return -(-value // divisor)


def words(nbytes):
    """nbytes rounded up to whole 32-byte words."""
    return 32 * ceil_div(nbytes, 32)


# Staging of tensors through the DMA


class Stage:
    """The tensors of one job: system memory sources, scratchpad places and the loads that move them.

    Every source starts at a random offset in a 64-byte line, so most loads are unaligned.
    """

    def __init__(self, env, model, rng, mem_base, spm_base=0, spm_limit=None, dest_base=None):
        self.env = env
        self.model = model
        self.rng = rng
        self.mem = Allocator(mem_base, mem_base + 0x100000)
        self.spm = Allocator(spm_base, env.spm_bytes if spm_limit is None else spm_limit)
        dest_base = DEST if dest_base is None else dest_base
        self.dest = Allocator(dest_base, dest_base + 0x10000)
        self.loads = []

    def put(self, data, align=32, sem=1):
        """Place bytes in system memory and load them into the scratchpad; returns the scratchpad address."""
        src = self.mem.take(len(data) + 64, 64) + int(self.rng.integers(1, 64))
        self.env.load(self.model, src, bytes(data))
        dst = self.spm.take(len(data), align)
        self.loads.append(dma_load(src, dst, len(data), sem=sem))
        return dst

    def take(self, size, align=32):
        return self.spm.take(size, align)

    def store(self, spm_addr, size, sem=None):
        """A store of scratchpad bytes to a fresh system address; returns (descriptor, address)."""
        dst = self.dest.take(size + 64, 64) + int(self.rng.integers(0, 64))
        return dma_store(spm_addr, dst, size, sem=sem), dst

    def wait_loads(self, queue, sem=1):
        return wait(queue, sem, len(self.loads))


def garbage(rng, nbytes):
    return bytearray(rng.integers(0, 256, nbytes, dtype=np.uint8).tobytes())


def place_rows(rng, fmt, codes, pitch, read_length):
    """Rows of element codes at a pitch, with random bytes in every gap."""
    rows = codes.shape[0]
    image = garbage(rng, (rows - 1) * pitch + read_length)
    for row in range(rows):
        packed = fm.pack_elements(fmt, codes[row])
        image[row * pitch : row * pitch + len(packed)] = packed
    return image


def place_bytes(rng, table, pitch):
    """Rows of bytes at a pitch, with random bytes in every gap."""
    table = np.asarray(table, dtype=np.uint8)
    rows, width = table.shape
    image = garbage(rng, (rows - 1) * pitch + width)
    for row in range(rows):
        image[row * pitch : row * pitch + width] = table[row].tobytes()
    return image


def dirty_tail(rng, fmt, codes, first):
    """Random codes at and past column first, with the format's NaN and Inf codes among them."""
    codes = codes.copy()
    tail = codes[:, first:]
    if tail.size == 0:
        return codes
    tail[:] = rng.integers(0, 1 << fm.element_bits(fmt), size=tail.shape)
    for number, special in enumerate(NAN_CODES.get(fmt, ())):
        tail[number % tail.shape[0], number % tail.shape[1]] = special
    return codes


def dequantize(fmt, codes, scales=None):
    """Element values times block scales, through the ml-dtypes tables."""
    from checks import codecs

    _, table_values = codecs.reference_values(fmt)
    values = table_values[np.asarray(codes, dtype=np.int64)]
    if scales is None:
        return values
    _, scale_values = codecs.reference_scales()
    scales = np.asarray(scales, dtype=np.int64)
    return values * scale_values[scales][..., np.arange(values.shape[-1]) // 32]


def fp32_table(rng, rows, cols, pitch, values):
    """FP32 rows at a pitch, with random bytes past each row."""
    image = garbage(rng, (rows - 1) * pitch + 4 * cols)
    for row in range(rows):
        image[row * pitch : row * pitch + 4 * cols] = np.asarray(values[row], dtype="<f4").tobytes()
    return image


def read_fp32(env, addr, rows, cols, pitch):
    return result_values(env.mem.read(addr, (rows - 1) * pitch + 4 * cols), rows, cols, pitch)


def read_bits(env, addr, rows, cols, pitch):
    return read_fp32(env, addr, rows, cols, pitch).view(np.uint32)


# CONV and DWCONV


class ConvCase:
    """One CONV or DWCONV job: load the input, weights and partial sums, run, store the result.

    The gaps between pixels and taps, and the channels past C_in in the last
    block, hold random codes, which the array must ignore or zero.
    """

    def __init__(self, env, model, rng, number, fmt_a, fmt_b, c_in, c_out, size, kernel, stride, pad, out_size, depthwise=False, acc=False):
        kernel_h, kernel_w = (kernel, kernel) if isinstance(kernel, int) else kernel
        self.fmt_a, self.fmt_b, self.c_in, self.stride, self.pad, self.depthwise = fmt_a, fmt_b, c_in, stride, pad, depthwise
        height, width = size
        self.out_h, self.out_w = out_size
        self.channels = c_in if depthwise else c_out
        self.pixels = self.out_h * self.out_w
        nb = ceil_div(c_in, 32)
        taps = kernel_h * kernel_w
        pixel_read = words(nb * model_gemm.block_bytes(fmt_a))
        tap_read = words(nb * model_gemm.block_bytes(fmt_b))
        stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
        self.stage = stage

        # Quantize the input, one row of blocks per pixel
        ifm_codes, ifm_scales, _ = quant.quantize_matrix(fmt_a, rng.standard_normal((height * width, c_in)) * 2)
        self.ifm = dequantize(fmt_a, ifm_codes[:, :c_in], ifm_scales).reshape(height, width, c_in)
        ifm_codes = dirty_tail(rng, fmt_a, ifm_codes, c_in)
        pixel_pitch = pixel_read + 32 * int(rng.integers(0, 2))
        ifm_scale_pitch = nb + int(rng.integers(0, 3))
        ifm_addr = stage.put(place_rows(rng, fmt_a, ifm_codes, pixel_pitch, pixel_read))
        ifm_scale_addr = stage.put(place_bytes(rng, ifm_scales, ifm_scale_pitch), align=1)

        # Quantize the weights, one row of blocks per tap
        weight_rows = taps if depthwise else c_out * taps
        w_codes, w_scales, _ = quant.quantize_matrix(fmt_b, rng.standard_t(3, (weight_rows, c_in)))
        w_values = dequantize(fmt_b, w_codes[:, :c_in], w_scales)
        w_codes = dirty_tail(rng, fmt_b, w_codes, c_in)
        if depthwise:
            self.weights = w_values.reshape(kernel_h, kernel_w, c_in).transpose(2, 0, 1)
            w_pitch = tap_read + 32 * int(rng.integers(0, 2))
            w_scale_pitch = nb + int(rng.integers(0, 3))
            w_image = place_rows(rng, fmt_b, w_codes, w_pitch, tap_read)
            w_scale_image = place_bytes(rng, w_scales, w_scale_pitch)
        else:
            self.weights = w_values.reshape(c_out, kernel_h, kernel_w, c_in)
            w_pitch = taps * tap_read + 32 * int(rng.integers(0, 2))
            w_scale_pitch = taps * nb + int(rng.integers(0, 4))
            w_image = garbage(rng, (c_out - 1) * w_pitch + taps * tap_read)
            w_scale_image = garbage(rng, (c_out - 1) * w_scale_pitch + taps * nb)
            for channel in range(c_out):
                rows = slice(channel * taps, (channel + 1) * taps)
                channel_image = place_rows(rng, fmt_b, w_codes[rows], tap_read, tap_read)
                w_image[channel * w_pitch : channel * w_pitch + len(channel_image)] = channel_image
                scale_bytes = w_scales[rows].astype(np.uint8).tobytes()
                w_scale_image[channel * w_scale_pitch : channel * w_scale_pitch + len(scale_bytes)] = scale_bytes
        w_addr = stage.put(w_image)
        w_scale_addr = stage.put(w_scale_image, align=1)

        # Load partial sums, or random bytes that must survive past the last channel
        self.out_pitch = words(4 * self.channels) + 32 * int(rng.integers(0, 2))
        self.init = None
        if acc:
            self.init = (rng.standard_normal((self.pixels, self.channels)) * 4).astype(np.float32)
            out_image = fp32_table(rng, self.pixels, self.channels, self.out_pitch, self.init)
        else:
            out_image = garbage(rng, (self.pixels - 1) * self.out_pitch + words(4 * self.channels))
        out_addr = stage.put(out_image)

        cls = enc.DwConv if depthwise else enc.Conv
        self.desc = cls(
            fmt_a=fmt_a, fmt_b=fmt_b, acc=int(acc), kernel_h_m1=kernel_h - 1, kernel_w_m1=kernel_w - 1, stride_m1=stride - 1, pad=pad,
            c_in=c_in, c_out=self.channels, in_h=height, in_w=width, out_h=self.out_h, out_w=self.out_w,
            ifm_addr=ifm_addr, ifm_scale_addr=ifm_scale_addr, w_addr=w_addr, w_scale_addr=w_scale_addr, out_addr=out_addr,
            pixel_pitch=pixel_pitch, w_pitch=w_pitch, out_pitch=self.out_pitch, ifm_scale_pitch=ifm_scale_pitch,
            w_scale_pitch=w_scale_pitch, **enc.signal_fields(2),
        )
        store, self.result_addr = stage.store(out_addr, len(out_image))
        self.body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY), self.desc, wait(enc.QUEUE_DMA, 2, 1), store]

    def label(self):
        kind = "DWCONV" if self.depthwise else "CONV"
        return (f"{kind} {fm.FORMAT_NAMES[self.fmt_a]} x {fm.FORMAT_NAMES[self.fmt_b]} C={self.c_in} {self.desc.kernel_h_m1 + 1}x{self.desc.kernel_w_m1 + 1} "
                f"stride {self.stride} pad {self.pad} {self.desc.in_h}x{self.desc.in_w} -> {self.out_h}x{self.out_w}"
                f"{' acc=load' if self.init is not None else ''}")

    def check(self, env):
        """The stored result against onnxruntime and the Numerics bound; returns the outputs checked."""
        from checks import conv as conv_check

        result = read_fp32(env, self.result_addr, self.pixels, self.channels, self.out_pitch)
        result = result.reshape(self.out_h, self.out_w, self.channels)
        init = None if self.init is None else self.init.reshape(self.out_h, self.out_w, self.channels)
        failures, checked = conv_check.check(self.fmt_a, self.fmt_b, result, self.ifm, self.weights, self.stride, self.pad, self.depthwise, init)
        if failures:
            y, x, channel, error, bound = failures[0]
            raise TestFailure(f"{self.label()}: {len(failures)} outputs off onnxruntime, first ({y}, {x}) channel {channel} error {error:.3e} bound {bound:.3e}")
        expect(checked == result.size, f"{self.label()}: only {checked} of {result.size} outputs are finite")
        return checked


async def run_conv_cases(dut, specs, setting, depthwise):
    env = Env(dut, config=SETTINGS[setting])
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 128)
    cases = []
    for number, spec in enumerate(specs):
        case = ConvCase(env, model, rng, number, depthwise=depthwise, **spec)
        ring.add_job(30 + number, case.body, record_addr(30 + number), irq=number == len(specs) - 1)
        cases.append(case)
        dut._log.info("job %d: %s", 30 + number, case.label())
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=400_000)
    expect([result.status for result in results] == [STATUS_OK] * len(cases), f"model statuses {[result.status for result in results]}")
    for case in cases:
        checked = case.check(env)
        dut._log.info("%s: image matches the model, %d outputs within the onnxruntime bound", case.label(), checked)


# fmt_a, fmt_b, c_in, c_out, (in_h, in_w), kernel, stride, pad, (out_h, out_w)
CONV_CASES = (
    dict(fmt_a=2, fmt_b=5, c_in=3, c_out=4, size=(13, 13), kernel=7, stride=2, pad=3, out_size=(7, 7)),
    dict(fmt_a=0, fmt_b=0, c_in=24, c_out=5, size=(6, 7), kernel=3, stride=1, pad=1, out_size=(6, 7)),
    dict(fmt_a=3, fmt_b=2, c_in=24, c_out=3, size=(7, 6), kernel=3, stride=2, pad=1, out_size=(4, 3)),
    dict(fmt_a=4, fmt_b=1, c_in=40, c_out=3, size=(8, 8), kernel=3, stride=2, pad=1, out_size=(5, 5), acc=True),
    dict(fmt_a=1, fmt_b=4, c_in=8, c_out=6, size=(9, 9), kernel=5, stride=2, pad=2, out_size=(5, 5)),
    dict(fmt_a=5, fmt_b=5, c_in=24, c_out=3, size=(11, 10), kernel=5, stride=4, pad=2, out_size=(3, 3)),
    dict(fmt_a=2, fmt_b=2, c_in=64, c_out=7, size=(5, 6), kernel=1, stride=1, pad=0, out_size=(5, 6)),
    dict(fmt_a=4, fmt_b=3, c_in=17, c_out=4, size=(7, 9), kernel=(3, 1), stride=3, pad=1, out_size=(3, 4)),
)


@cocotb.test()
async def conv(dut):
    """CONV in MX formats: C=3 with a 7x7 stride-2 kernel, C=24, stride 2 with bottom and right padding."""
    await run_conv_cases(dut, CONV_CASES, "conv", depthwise=False)


DWCONV_CASES = (
    dict(fmt_a=0, fmt_b=0, c_in=24, c_out=24, size=(6, 6), kernel=5, stride=1, pad=2, out_size=(6, 6)),
    dict(fmt_a=2, fmt_b=2, c_in=40, c_out=40, size=(9, 9), kernel=3, stride=2, pad=1, out_size=(5, 5)),
    dict(fmt_a=1, fmt_b=2, c_in=20, c_out=20, size=(5, 7), kernel=5, stride=1, pad=2, out_size=(5, 7), acc=True),
    dict(fmt_a=0, fmt_b=0, c_in=7, c_out=7, size=(8, 7), kernel=3, stride=2, pad=1, out_size=(4, 4)),
    dict(fmt_a=5, fmt_b=1, c_in=13, c_out=13, size=(8, 8), kernel=7, stride=2, pad=3, out_size=(4, 4)),
)


@cocotb.test()
async def dwconv(dut):
    """DWCONV in MXINT8 and FP8: 5x5 stride 1 pad 2 and 3x3 stride 2, against onnxruntime with groups=C."""
    await run_conv_cases(dut, DWCONV_CASES, "dwconv", depthwise=True)


# VEC


VEC_OPS = (
    0,
    enc.VEC_SCALE,
    enc.VEC_BIAS,
    enc.VEC_RESIDUAL,
    enc.VEC_RELU,
    enc.VEC_GELU,
    enc.VEC_SCALE | enc.VEC_BIAS,
    enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_RESIDUAL | enc.VEC_RELU,
    enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_RESIDUAL | enc.VEC_GELU,
    enc.VEC_BIAS | enc.VEC_GELU,
    enc.VEC_RESIDUAL | enc.VEC_RELU,
    enc.VEC_SCALE | enc.VEC_GELU,
)
VEC_ROWS = 6
VEC_COLS = 20
GELU_LIMIT = 2.0**-12


def fp32_from_bits(values):
    return np.array(values, dtype=np.uint32).view(np.float32)


def special_fp32(rng, shape):
    """Gaussian values with NaNs, infinities, zeros, subnormals and values around the GELU range edges."""
    values = (rng.standard_normal(shape) * 3).astype(np.float32)
    specials = fp32_from_bits([0x7FC00000, 0xFFC00001, 0x7F800001, 0x7F800000, 0xFF800000, 0x80000000, 0x00000000, 0x00000001, 0x80012345])
    specials = np.concatenate([specials, np.array([3.0e38, -2.5e38, 8.0, -8.0, 7.99, -7.99, 9.5, -9.5, 1e-40], dtype=np.float32)])
    flat = values.reshape(-1)
    places = rng.choice(flat.size, specials.size, replace=False)
    flat[places] = specials
    return values


class VecJob:
    """Loads of a source, residual, scales and biases, one VEC per entry of ops, and a store of every destination."""

    def __init__(self, env, model, rng, number, src, scale, bias, res, ops_list, flag_mode, in_place=False):
        rows, cols = src.shape
        stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
        self.src = src
        src_pitch = words(4 * cols) + 32
        res_pitch = words(4 * cols)
        src_addr = stage.put(fp32_table(rng, rows, cols, src_pitch, src))
        res_addr = stage.put(fp32_table(rng, rows, cols, res_pitch, res))
        scale_addr = stage.put(np.asarray(scale, dtype="<f4").tobytes())
        bias_addr = stage.put(np.asarray(bias, dtype="<f4").tobytes())
        self.dst_pitch = words(4 * cols)
        size = (rows - 1) * self.dst_pitch + 4 * cols
        dst_base = stage.put(garbage(rng, len(ops_list) * words(size)))
        self.vecs = []
        for index, ops in enumerate(ops_list):
            dst = dst_base + index * words(size)
            self.vecs.append((ops, dst))
        body = stage.loads + [stage.wait_loads(enc.QUEUE_VQ)]
        for ops, dst in self.vecs:
            body.append(
                enc.Vec(ops=ops, flag_mode=flag_mode, rows=rows, cols=cols, src_addr=src_addr, dst_addr=dst, res_addr=res_addr,
                        scale_addr=scale_addr, bias_addr=bias_addr, src_pitch=src_pitch, dst_pitch=self.dst_pitch, res_pitch=res_pitch,
                        **enc.signal_fields(2))
            )
        signals = len(self.vecs)
        if in_place:
            # Run ReLU over the source in place, behind the VECs that read it
            body.append(enc.Vec(ops=enc.VEC_RELU, flag_mode=flag_mode, rows=rows, cols=cols, src_addr=src_addr, dst_addr=src_addr,
                                src_pitch=src_pitch, dst_pitch=src_pitch, **enc.signal_fields(2)))
            signals += 1
        self.dst_base = dst_base
        self.dst_size = len(ops_list) * words(size)
        store, self.result_addr = stage.store(dst_base, self.dst_size)
        body += [wait(enc.QUEUE_DMA, 2, signals), store]
        if in_place:
            in_place_store, self.in_place_addr = stage.store(src_addr, (rows - 1) * src_pitch + 4 * cols)
            body.append(in_place_store)
        self.body = body
        self.stage = stage
        self.rows, self.cols, self.src_pitch = rows, cols, src_pitch

    def result(self, env, index):
        """FP32 result bits of the VEC at index, read from its store."""
        offset = self.vecs[index][1] - self.dst_base
        return read_bits(env, self.result_addr + offset, self.rows, self.cols, self.dst_pitch)


def gelu_reference(values):
    from scipy.special import erf

    values = np.asarray(values, dtype=np.float64)
    return values * 0.5 * (1.0 + erf(values / math.sqrt(2.0)))


def check_gelu(job, env, index):
    """GELU outputs for inputs in [-8, 8] against the erf form; returns (outputs checked, largest error)."""
    got = fp32_from_bits(job.result(env, index)).astype(np.float64)
    x = job.src.astype(np.float64)
    scope = np.isfinite(x) & (np.abs(x) <= 8)
    error = np.abs(got - gelu_reference(x))[scope]
    bad = np.nonzero(~(error <= GELU_LIMIT))[0]
    expect(bad.size == 0, f"{bad.size} GELU outputs are more than 2^-12 off the erf form, largest error {np.nanmax(error):.3e}")
    return int(scope.sum()), float(error.max())


@cocotb.test()
async def vec(dut):
    """VEC with every operation and combinations, NaN and Inf inputs, sticky flags and traps, and QUANT flags and traps."""
    env = Env(dut, config=SETTINGS["vec"])
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 256)
    shape = (VEC_ROWS, VEC_COLS)
    jobs = {}

    def add(name, job_id, src, scale, bias, res, ops_list, flag_mode, in_place=False):
        job = VecJob(env, model, rng, len(jobs), src, scale, bias, res, ops_list, flag_mode, in_place)
        ring.add_job(job_id, job.body, record_addr(job_id), irq=1)
        jobs[name] = job
        return job

    normal = lambda: (rng.standard_normal(shape) * 3).astype(np.float32)
    vector = lambda: (rng.standard_normal(VEC_COLS) * 2).astype(np.float32)

    # Run special values through every combination, with sticky flags
    scale = vector()
    scale[:6] = [1e30, 1e-30, 0.0, -0.0, np.inf, 3.0]
    bias = vector()
    bias[6:9] = [np.inf, 3.0e38, -np.inf]
    res = normal()
    res[2, 3] = -np.inf
    src = special_fp32(rng, shape)
    src[0, 0] = 2.0e38
    src[1, 7] = 3.0e38
    add("specials", 40, src, scale, bias, res, VEC_OPS, enc.FLAGS_STICKY)

    # Run finite values in the GELU range, whose sticky flags stay clear, and an in-place VEC
    src = (rng.uniform(-8, 8, shape)).astype(np.float32)
    add("finite", 41, src, vector(), vector(), normal(), VEC_OPS, enc.FLAGS_STICKY, in_place=True)

    # Raise overflow alone, sticky
    big = normal() * np.float32(1e37)
    add("overflow", 42, big, np.full(VEC_COLS, 1e10, dtype=np.float32), vector(), normal(), (enc.VEC_SCALE, enc.VEC_SCALE | enc.VEC_RELU), enc.FLAGS_STICKY)

    # Raise underflow alone, which does not trap
    tiny = normal() * np.float32(1e-20)
    add("underflow", 43, tiny, np.full(VEC_COLS, 1.3e-20, dtype=np.float32), vector(), normal(), (enc.VEC_SCALE, enc.VEC_SCALE | enc.VEC_BIAS), enc.FLAGS_TRAP)

    # Ignore the flags of NaN inputs
    add("ignored", 44, special_fp32(rng, shape), scale, bias, res, (enc.VEC_SCALE | enc.VEC_BIAS, enc.VEC_GELU), enc.FLAGS_IGNORE)

    # Trap on a NaN input, then store what the trapping VEC wrote in the next job
    trap_src = normal()
    trap_src[4, 11] = np.nan
    trap = add("trap_invalid", 45, trap_src, vector(), vector(), normal(), (enc.VEC_BIAS | enc.VEC_RELU,), enc.FLAGS_TRAP)
    trap_store, trap_copy = trap.stage.store(trap.dst_base, trap.dst_size)
    ring.add_job(46, [trap_store], record_addr(46), irq=1)

    # Trap on an overflow, then run a clean job
    add("trap_overflow", 47, big, np.full(VEC_COLS, 1e10, dtype=np.float32), vector(), normal(), (enc.VEC_SCALE,), enc.FLAGS_TRAP)
    add("clean", 48, normal(), vector(), vector(), normal(), (enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_GELU,), enc.FLAGS_TRAP)

    # Run one row of 37 columns, and 9 rows of exactly one stripe at the tightest pitch
    for job_id, (rows, cols) in ((49, (1, 37)), (50, (9, 16))):
        wide = lambda: (rng.standard_normal(cols) * 2).astype(np.float32)
        add(f"shape {rows}x{cols}", job_id, (rng.standard_normal((rows, cols)) * 3).astype(np.float32), wide(), wide(),
            (rng.standard_normal((rows, cols)) * 3).astype(np.float32), VEC_OPS, enc.FLAGS_STICKY)

    # Saturate and underflow a QUANT, trap one on an Inf block, then saturate one in trap mode, which does not trap
    quants = []
    for job_id, fmt, flag_mode, tiny_row, inf in ((51, fm.FMT_E2M1, enc.FLAGS_STICKY, True, False), (52, fm.FMT_E4M3, enc.FLAGS_TRAP, False, True),
                                                  (53, fm.FMT_E2M1, enc.FLAGS_TRAP, False, False)):
        stage = Stage(env, model, rng, SOURCE + (job_id - 20) * 0x100000, dest_base=DEST + (job_id - 20) * 0x10000)
        source = (rng.standard_normal((8, 40)) * 5).astype(np.float32)
        if tiny_row:
            source[3] *= np.float32(1e-40)
        if inf:
            source[6, 33] = -np.inf
        pitch = words(4 * 40)
        source_addr = stage.put(fp32_table(rng, 8, 40, pitch, source))
        plan = QuantPlan(stage, fmt, 8, 40, axis=0)
        body = stage.loads + [stage.wait_loads(enc.QUEUE_VQ), quant_desc(fmt, source_addr, pitch, 8, 40, plan.dst, plan.dst_pitch, plan.scales,
                                                                         plan.scale_pitch, flag_mode=flag_mode, sem=2)]
        ring.add_job(job_id, body + [wait(enc.QUEUE_DMA, 2, 1)] + plan.stores, record_addr(job_id), irq=1)
        quants.append((job_id, plan, source))

    # Chain VECs through one buffer (read after write, write after read, write after write), and add a residual in place
    stage = Stage(env, model, rng, SOURCE + 0x4000000, dest_base=DEST + 0x400000)
    pitch = words(4 * VEC_COLS)
    size = (VEC_ROWS - 1) * pitch + 4 * VEC_COLS
    source_addr = stage.put(fp32_table(rng, VEC_ROWS, VEC_COLS, pitch, normal()))
    res_addr = stage.put(fp32_table(rng, VEC_ROWS, VEC_COLS, pitch, normal()))
    bias_addr = stage.put(vector().astype("<f4").tobytes())
    first, second = stage.put(garbage(rng, size)), stage.put(garbage(rng, size))
    chain = lambda ops, src, dst, res=0: enc.Vec(ops=ops, flag_mode=enc.FLAGS_STICKY, rows=VEC_ROWS, cols=VEC_COLS, src_addr=src, dst_addr=dst,
                                                  res_addr=res, bias_addr=bias_addr, src_pitch=pitch, dst_pitch=pitch, res_pitch=pitch,
                                                  **enc.signal_fields(2))
    body = stage.loads + [stage.wait_loads(enc.QUEUE_VQ)]
    body += [chain(enc.VEC_BIAS, source_addr, first), chain(enc.VEC_GELU, first, second), chain(enc.VEC_RELU, second, first),
             chain(enc.VEC_RESIDUAL | enc.VEC_BIAS, second, res_addr, res_addr), wait(enc.QUEUE_DMA, 2, 4)]
    chain_stores = [stage.store(addr, size) for addr in (first, second, res_addr)]
    body += [store for store, _ in chain_stores]
    ring.add_job(54, body, record_addr(54), irq=1)

    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=200_000)
    summary = [(result.job_id, result.status, result.error, result.flags) for result in results]
    dut._log.info("model outcomes (job, status, error, flags): %s", summary)

    # Check the model gives the outcomes the jobs are built for
    by_job = {result.job_id: result for result in results}
    expect(by_job[40].status == STATUS_OK and by_job[40].flags & FLAG_INVALID and by_job[40].flags & FLAG_OVERFLOW, f"special values job: {summary[0]}")
    expect(by_job[41].status == STATUS_OK and by_job[41].flags == 0, f"finite job: {summary[1]}")
    expect(by_job[42].status == STATUS_OK and by_job[42].flags == FLAG_OVERFLOW, f"overflow job: {summary[2]}")
    expect(by_job[43].status == STATUS_OK and by_job[43].flags == FLAG_UNDERFLOW, f"underflow job: {summary[3]}")
    expect(by_job[44].status == STATUS_OK and by_job[44].flags == 0, f"ignored job: {summary[4]}")
    for job_id in (45, 47):
        expect(by_job[job_id].status == STATUS_ABORTED and by_job[job_id].error == ERR_FP_TRAP, f"trap job {job_id}: {by_job[job_id]}")
    expect(all(by_job[job_id].status == STATUS_OK for job_id in (46, 48, 49, 50, 54)), "the jobs after the traps do not finish OK in the model")
    expect(by_job[51].status == STATUS_OK and by_job[51].flags == FLAG_SATURATE | FLAG_UNDERFLOW, f"QUANT sticky job: {by_job[51]}")
    expect(by_job[52].status == STATUS_ABORTED and by_job[52].error == ERR_FP_TRAP, f"QUANT trap job: {by_job[52]}")
    expect(by_job[53].status == STATUS_OK and by_job[53].flags == FLAG_SATURATE, f"QUANT saturating in trap mode: {by_job[53]}")
    await check_abort_reported(env, model, ERR_FP_TRAP)

    # Check copies bit for bit and GELU against the erf form
    for name in ("specials", "finite"):
        job = jobs[name]
        copy = job.result(env, VEC_OPS.index(0))
        expect(np.array_equal(copy, job.src.view(np.uint32)), f"{name}: VEC with no operation is not a bit copy")
        checked, largest = check_gelu(job, env, VEC_OPS.index(enc.VEC_GELU))
        dut._log.info("%s: GELU of %d inputs in [-8, 8] within 2^-12 of the erf form, largest error %.2e", name, checked, largest)
        nan_bits = [job.result(env, index)[np.isnan(fp32_from_bits(job.result(env, index)))] for index in range(len(VEC_OPS))]
        odd = [hex(int(bits)) for group in nan_bits[1:] for bits in group if bits != CANONICAL_NAN]
        expect(not odd, f"{name}: NaN results that are not the canonical NaN: {odd[:4]}")
    for job_id, plan, source in quants:
        if job_id != 52:
            checked = check_quant(plan.read(env), source, 0, False)
            dut._log.info("QUANT of job %d: %d elements match ml-dtypes RNE", job_id, checked)
    expect(model.mem.defined_mask(trap_copy, trap.dst_size).all(), "the model leaves the trapping VEC's results undefined")
    expect(all(model.mem.defined_mask(at, size).all() for _, at in chain_stores), "the model leaves results of the VEC chain undefined")
    dut._log.info("the trapping VEC wrote its results (%d bytes stored by the next job match the model)", trap.dst_size)


# Training build


# Largest normal exponent of each element format (emax of OCP MX)
ELEMENT_EMAX = {0: 0, 1: 15, 2: 8, 3: 4, 4: 2, 5: 2}


def element_grid(fmt):
    """Sorted finite values of an element format as ml-dtypes decodes them; MXINT8 without -128."""
    from checks import codecs

    _, values = codecs.reference_values(fmt)
    values = np.unique(values[np.isfinite(values)])
    return values[values > -2.0] if fmt == 0 else values


def mx_reference(fmt, blocks):
    """Scale exponent and scaled, saturated elements of finite FP32 blocks (..., 32), by the OCP MX rule."""
    blocks = np.asarray(blocks, dtype=np.float64)
    largest = np.abs(blocks).max(axis=-1)
    _, exponent = np.frexp(np.where(largest > 0, largest, 1.0))
    scale = np.where(largest > 0, np.clip(exponent - 1 - ELEMENT_EMAX[fmt], -127, 127), -127)
    grid = element_grid(fmt)
    scaled = np.clip(np.ldexp(blocks, -scale[..., None]), grid[0], grid[-1])
    return scale, scaled


def rne_reference(fmt, scaled):
    from checks import codecs

    if fmt == 0:
        return np.clip(np.round(scaled * 64), -127, 127) / 64
    return scaled.astype(codecs.ML_DTYPES[fmt]).astype(np.float64)


class QuantResult:
    """One QUANT result read back from its store: element values and scale codes per element row."""

    def __init__(self, env, fmt, element_rows, nb, elements_addr, dst_pitch, scales_addr, scale_pitch):
        block = model_gemm.block_bytes(fmt)
        self.codes = np.zeros((element_rows, nb * 32), dtype=np.int64)
        self.scales = np.zeros((element_rows, nb), dtype=np.int64)
        for row in range(element_rows):
            self.codes[row] = fm.unpack_elements(fmt, env.mem.read(elements_addr + row * dst_pitch, nb * block), nb * 32)
            self.scales[row] = np.frombuffer(env.mem.read(scales_addr + row * scale_pitch, nb), dtype=np.uint8)
        self.fmt = fmt
        self.values = dequantize(fmt, self.codes)


def quant_blocks(source, axis):
    """Source blocks (element rows, nb, 32) with +0 padding, for either axis."""
    source = np.asarray(source, dtype=np.float64)
    work = source if axis == 0 else source.T
    rows, cols = work.shape
    nb = ceil_div(cols, 32)
    padded = np.zeros((rows, nb * 32))
    padded[:, :cols] = work
    return padded.reshape(rows, nb, 32)


def check_quant(result, source, axis, stochastic):
    """A QUANT result against an independent RNE, or against the two neighbours of each value for stochastic rounding.

    A block with NaN or Inf must have scale 0xFF and zero elements. Returns
    the number of elements checked.
    """
    from checks import codecs

    name = f"{fm.FORMAT_NAMES[result.fmt]} axis {axis}"
    blocks = quant_blocks(source, axis)
    finite = np.isfinite(blocks).all(axis=-1)
    codes = result.codes.reshape(blocks.shape)
    expect(np.all(result.scales[~finite] == fm.E8M0_NAN) and np.all(codes[~finite] == 0), f"{name}: a block with NaN or Inf is not scale 0xFF with zero elements")
    scale, scaled = mx_reference(result.fmt, np.where(finite[..., None], blocks, 0))
    expect(np.array_equal(result.scales[finite], scale[finite] + 127), f"{name}: scales differ from the OCP MX rule")
    got = result.values.reshape(blocks.shape)[finite]
    scaled = scaled[finite]
    if not stochastic:
        want = rne_reference(result.fmt, scaled)
        bad = ~(codecs.same_values(got, want) | ((got == 0) & (want == 0)))
        expect(not bad.any(), f"{name}: {int(bad.sum())} elements differ from ml-dtypes RNE")
        return got.size
    grid = element_grid(result.fmt)
    index = np.clip(np.searchsorted(grid, scaled, side="right"), 1, grid.size - 1)
    low = grid[index - 1]
    high = np.where(low == scaled, low, grid[index])
    bad = ~((got == low) | (got == high))
    expect(not bad.any(), f"{name} stochastic: {int(bad.sum())} elements outside the two neighbours of their value")
    return got.size


def bf16_operand(rng, rows, k, spread=1.0):
    """BF16 rows with random codes, NaN among them, past K in the last group of four."""
    import ml_dtypes

    values = (rng.standard_normal((rows, k)) * spread).astype(np.float32)
    padded = 4 * ceil_div(k, 4)
    clean = np.zeros((rows, padded), dtype=np.int64)
    clean[:, :k] = values.astype(ml_dtypes.bfloat16).view(np.uint16)
    codes = clean.copy()
    if padded > k:
        codes = dirty_tail(rng, fm.FMT_BF16, clean, k)
    pitch = model_gemm.row_read_bytes(fm.FMT_BF16, k)
    return codes, dequantize(fm.FMT_BF16, clean), pitch


def bf16_gemm(a_addr, b_addr, out_addr, m, n, k, a_pitch, b_pitch, out_pitch, acc=0, sem=None, out_mem=None):
    signal = enc.signal_fields(sem) if sem is not None else {}
    return enc.Gemm(fmt_a=fm.FMT_BF16, fmt_b=fm.FMT_BF16, acc=acc, out_kind=int(out_mem is not None), m=m, n=n, k=k, a_addr=a_addr,
                    b_addr=b_addr, out_addr=out_addr, a_pitch=a_pitch, b_pitch=b_pitch, out_pitch=out_pitch,
                    out_mem_addr=out_mem or 0, **signal)


def check_gemm_bound(label, fmt_a, fmt_b, result, a_values, b_values, init=None):
    m, n = result.shape
    pairs_a = np.repeat(a_values, n, axis=0)
    pairs_b = np.tile(b_values, (m, 1))
    init_flat = None if init is None else np.asarray(init, dtype=np.float64).reshape(-1)
    failures, checked = accuracy.check(fmt_a, fmt_b, result.reshape(-1), pairs_a, pairs_b, init_flat)
    if failures:
        row, error, bound = failures[0]
        raise TestFailure(f"{label}: {len(failures)} outputs break the bound, first C[{row // n}][{row % n}] error {error:.3e} bound {bound:.3e}")
    return checked


def quant_desc(fmt, source_addr, source_pitch, rows, cols, dst, dst_pitch, scales, scale_pitch, axis=0, round_mode=0, flag_mode=1, sem=None):
    signal = enc.signal_fields(sem) if sem is not None else {}
    return enc.Quant(fmt=fmt, axis=axis, round=round_mode, flag_mode=flag_mode, rows=rows, cols=cols, src_addr=source_addr,
                     dst_addr=dst, scale_addr=scales, src_pitch=source_pitch, dst_pitch=dst_pitch, scale_pitch=scale_pitch, **signal)


class QuantPlan:
    """Scratchpad places and stores of one QUANT result."""

    def __init__(self, stage, fmt, rows, cols, axis):
        self.fmt, self.axis = fmt, axis
        self.element_rows, self.nb = (rows, ceil_div(cols, 32)) if axis == 0 else (cols, ceil_div(rows, 32))
        self.dst_pitch = words(self.nb * model_gemm.block_bytes(fmt))
        self.scale_pitch = self.nb + 3
        self.dst = stage.take(self.element_rows * self.dst_pitch)
        self.scales = stage.take(self.element_rows * self.scale_pitch, 1)
        element_store, self.elements_at = stage.store(self.dst, self.element_rows * self.dst_pitch)
        scale_store, self.scales_at = stage.store(self.scales, self.element_rows * self.scale_pitch)
        self.stores = [element_store, scale_store]

    def desc(self, source_addr, source_pitch, rows, cols, round_mode=0, sem=None):
        return quant_desc(self.fmt, source_addr, source_pitch, rows, cols, self.dst, self.dst_pitch, self.scales, self.scale_pitch,
                          self.axis, round_mode, enc.FLAGS_STICKY, sem)

    def read(self, env):
        return QuantResult(env, self.fmt, self.element_rows, self.nb, self.elements_at, self.dst_pitch, self.scales_at, self.scale_pitch)


def sr_job(env, model, rng, number, source, plans_spec):
    """Loads of one source and stochastic-rounding QUANTs of it, each result stored."""
    stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
    rows, cols = source.shape
    pitch = words(4 * cols)
    source_addr = stage.put(fp32_table(rng, rows, cols, pitch, source))
    plans = [QuantPlan(stage, fmt, rows, cols, axis) for fmt, axis in plans_spec]
    body = stage.loads + [stage.wait_loads(enc.QUEUE_VQ)]
    body += [plan.desc(source_addr, pitch, rows, cols, round_mode=1, sem=2) for plan in plans]
    body.append(wait(enc.QUEUE_DMA, 2, len(plans)))
    body += [store for plan in plans for store in plan.stores]
    return body, plans


@cocotb.test()
async def training(dut):
    """Training build: BF16 GEMM, column-axis QUANT feeding a GEMM, stochastic rounding with the job seed."""
    env = Env(dut, config=SETTINGS["training"])
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 128)

    # Run a BF16 GEMM over all of K, as a K split with acc=load, and to system memory
    m, n, k, k1 = 7, 5, 70, 64
    stage = Stage(env, model, rng, SOURCE, dest_base=DEST)
    a_codes, a_values, a_pitch = bf16_operand(rng, m, k)
    b_codes, b_values, b_pitch = bf16_operand(rng, n, k, spread=4.0)
    a_addr = stage.put(place_rows(rng, fm.FMT_BF16, a_codes, a_pitch, a_pitch))
    b_addr = stage.put(place_rows(rng, fm.FMT_BF16, b_codes, b_pitch, b_pitch))
    out_pitch = words(4 * n)
    c_full = stage.take(m * out_pitch)
    c_split = stage.take(m * out_pitch)
    full_store, full_at = stage.store(c_full, m * out_pitch)
    part_store, part_at = stage.store(c_split, m * out_pitch, sem=4)
    split_store, split_at = stage.store(c_split, m * out_pitch)
    out_mem = stage.dest.take(m * out_pitch, 64)
    step = k1 // 4 * 8
    body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY)]
    body += [
        bf16_gemm(a_addr, b_addr, c_full, m, n, k, a_pitch, b_pitch, out_pitch, sem=2),
        bf16_gemm(a_addr, b_addr, c_split, m, n, k1, a_pitch, b_pitch, out_pitch, sem=3),
        wait(enc.QUEUE_DMA, 3, 1),
        part_store,
        wait(enc.QUEUE_ARRAY, 4, 1),
        bf16_gemm(a_addr + step, b_addr + step, c_split, m, n, k - k1, a_pitch, b_pitch, out_pitch, acc=1, sem=5),
        bf16_gemm(a_addr, b_addr, c_full, m, n, k, a_pitch, b_pitch, out_pitch, out_mem=out_mem),
        wait(enc.QUEUE_DMA, 2, 1),
        full_store,
        wait(enc.QUEUE_DMA, 5, 1),
        split_store,
    ]
    ring.add_job(50, body, record_addr(50))
    dut._log.info("job 50: BF16 GEMM M=%d N=%d K=%d, a split at K=%d with acc=load, and out=mem", m, n, k, k1)

    # Quantize a K x N source along its columns into B of a GEMM, and another with special values to four formats
    stage = Stage(env, model, rng, SOURCE + 0x100000, dest_base=DEST + 0x10000)
    k_rows, n_cols, m_rows = 45, 20, 6
    source = (rng.standard_normal((k_rows, n_cols)) * np.exp2(rng.integers(-6, 7, n_cols))).astype(np.float32)
    source_pitch = words(4 * n_cols) + 32
    source_addr = stage.put(fp32_table(rng, k_rows, n_cols, source_pitch, source))
    special = (rng.standard_normal((40, 24)) * 8).astype(np.float32)
    special[33, 5] = np.inf
    special[7, 11] = np.nan
    special[:, 20] *= np.float32(1e-40)
    special_pitch = words(4 * 24)
    special_addr = stage.put(fp32_table(rng, 40, 24, special_pitch, special))
    a_fmt = fm.FMT_E2M3
    a_codes, a_scales, _ = quant.quantize_matrix(a_fmt, rng.standard_normal((m_rows, k_rows)))
    a_pitch = model_gemm.row_read_bytes(a_fmt, k_rows)
    a_quant_values = dequantize(a_fmt, a_codes, a_scales)
    a_codes = dirty_tail(rng, a_fmt, a_codes, k_rows)
    a_addr = stage.put(place_rows(rng, a_fmt, a_codes, a_pitch, a_pitch))
    a_scale_addr = stage.put(a_scales.astype(np.uint8).tobytes(), align=1)
    feed = QuantPlan(stage, fm.FMT_E4M3, k_rows, n_cols, axis=1)
    column_plans = [QuantPlan(stage, fmt, 40, 24, axis=1) for fmt in (fm.FMT_MXINT8, fm.FMT_E2M1, fm.FMT_E3M2)]
    row_plan = QuantPlan(stage, fm.FMT_E5M2, 40, 24, axis=0)
    c_pitch = words(4 * n_cols)
    c_addr = stage.take(m_rows * c_pitch)
    c_store, c_at = stage.store(c_addr, m_rows * c_pitch)
    body = stage.loads + [stage.wait_loads(enc.QUEUE_VQ, 1)]
    body.append(feed.desc(source_addr, source_pitch, k_rows, n_cols, sem=3))
    body += [plan.desc(special_addr, special_pitch, 40, 24, sem=6) for plan in column_plans + [row_plan]]
    body += [
        wait(enc.QUEUE_ARRAY, 3, 1),
        enc.Gemm(fmt_a=a_fmt, fmt_b=feed.fmt, m=m_rows, n=n_cols, k=k_rows, a_addr=a_addr, a_scale_addr=a_scale_addr, b_addr=feed.dst,
                 b_scale_addr=feed.scales, out_addr=c_addr, a_pitch=a_pitch, b_pitch=feed.dst_pitch, out_pitch=c_pitch,
                 a_scale_pitch=a_scales.shape[1], b_scale_pitch=feed.scale_pitch, **enc.signal_fields(4)),
        wait(enc.QUEUE_DMA, 4, 1),
        c_store,
        wait(enc.QUEUE_DMA, 6, len(column_plans) + 1),
    ]
    body += feed.stores + [store for plan in column_plans + [row_plan] for store in plan.stores]
    ring.add_job(51, body, record_addr(51))
    dut._log.info("job 51: column-axis QUANT of a %d x %d source feeding an E2M3 x E4M3 GEMM, and to MXINT8, E2M1 and E3M2", k_rows, n_cols)

    # Make the last source rows subnormal, so that their blocks along either axis get the clamped scale and keep fewer than 17 bits
    sr_source = (rng.standard_normal((37, 40)) * 3).astype(np.float32)
    sr_source[32:] *= np.float32(1e-40)

    # Run one stochastic-rounding job with one seed twice and with another seed once
    sr_spec = ((fm.FMT_E2M1, 0), (fm.FMT_MXINT8, 0), (fm.FMT_E5M2, 0), (fm.FMT_E4M3, 1), (fm.FMT_E3M2, 1))
    seeds = (0x1234ABCD, 0x1234ABCD, 0x0BADF00D)
    sr_plans = []
    for number, seed in enumerate(seeds):
        body, plans = sr_job(env, model, rng, 2 + number, sr_source, sr_spec)
        ring.add_job(52 + number, body, record_addr(52 + number), seed=seed, irq=number == len(seeds) - 1)
        sr_plans.append(plans)
    dut._log.info("jobs 52 to 54: stochastic-rounding QUANTs with seeds %s", ", ".join(f"0x{seed:08x}" for seed in seeds))

    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=300_000)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    wanted = FLAG_INVALID | FLAG_UNDERFLOW | FLAG_SATURATE
    expect(results[1].flags == wanted, f"column-axis job flags 0x{results[1].flags:x} in the model, expected 0x{wanted:x}")

    # Check the BF16 results against the bound
    read = lambda addr: read_fp32(env, addr, m, n, out_pitch)
    part = read(part_at)
    checked = check_gemm_bound("BF16 full K", 6, 6, read(full_at), a_values, b_values)
    checked += check_gemm_bound("BF16 out=mem", 6, 6, read(out_mem), a_values, b_values)
    checked += check_gemm_bound("BF16 first part", 6, 6, part, a_values[:, :k1], b_values[:, :k1])
    checked += check_gemm_bound("BF16 second part", 6, 6, read(split_at), a_values[:, k1:], b_values[:, k1:], init=part)
    expect(np.array_equal(read(full_at).view(np.uint32), read(out_mem).view(np.uint32)), "BF16 out=mem result differs from the scratchpad result")
    dut._log.info("BF16: %d outputs within the bound", checked)

    # Check the column-axis QUANTs against ml-dtypes and the GEMM that reads one of them
    fed = feed.read(env)
    elements = check_quant(fed, source, 1, False)
    for plan in column_plans + [row_plan]:
        elements += check_quant(plan.read(env), special, plan.axis, False)
    b_values = dequantize(feed.fmt, fed.codes, fed.scales)[:, :k_rows]
    a_gemm = a_quant_values[:, :k_rows]
    padding = ((0, 0), (0, 32 * ceil_div(k_rows, 32) - k_rows))
    result = read_fp32(env, c_at, m_rows, n_cols, c_pitch)
    checked = check_gemm_bound("E2M3 x column-quantized E4M3", a_fmt, feed.fmt, result, np.pad(a_gemm, padding), np.pad(b_values, padding))
    dut._log.info("column-axis QUANT: %d elements match ml-dtypes RNE; the GEMM on its result has %d outputs within the bound", elements, checked)

    # Check stochastic rounding repeats with the seed and changes with another
    images = []
    for plans in sr_plans:
        images.append([env.mem.read(plan.elements_at, plan.element_rows * plan.dst_pitch) for plan in plans])
        for plan in plans:
            check_quant(plan.read(env), sr_source, plan.axis, True)
    expect(images[0] == images[1], "stochastic rounding with the same seed gave different elements")
    for number, plan in enumerate(sr_plans[0]):
        expect(images[0][number] != images[2][number], f"{fm.FORMAT_NAMES[plan.fmt]} axis {plan.axis}: another seed gave the same elements")
    dut._log.info("stochastic rounding: same seed, same image; another seed changes every result; every element is a neighbour of its value")


# Training features in the inference build


def clean_job(env, model, rng, number):
    """A load and a store of random bytes, which must finish OK."""
    stage = Stage(env, model, rng, SOURCE + number * 0x10000, spm_base=0x4000, spm_limit=0x6000, dest_base=DEST + number * 0x1000)
    addr = stage.put(garbage(rng, int(rng.integers(100, 600))), align=1)
    store, _ = stage.store(addr, stage.loads[0].bytes)
    return stage.loads + [wait(enc.QUEUE_DMA, 1, 1), store]


async def refuse_each(env, model, ring, rng, rejects, first_job, max_cycles, start=False, pieces=False):
    """Run each (label, descriptor, error) inside a clean job, then a clean job of its own; returns the model's results.

    The descriptor goes between the clean job's load and store, so the job
    must abort at index 2 with the error, and the job after it must finish
    OK. With start the ring is started, otherwise the jobs are posted to the
    running ring.
    """
    job_id = first_job
    for number, (label, desc, _) in enumerate(rejects):
        body = clean_job(env, model, rng, 2 * number)
        ring.add_job(job_id, body[:1] + [desc] + body[1:], record_addr(job_id))
        ring.add_job(job_id + 1, clean_job(env, model, rng, 2 * number + 1), record_addr(job_id + 1), irq=1)
        env.log.info("job %d: %s, then clean job %d", job_id, label, job_id + 1)
        job_id += 2
    run = env.run if start else env.run_more
    results = await run(ring, model, pieces=pieces, use_irq=True, max_cycles=max_cycles)

    # Check each refusal and the clean job behind it
    for number, (label, _, error) in enumerate(rejects):
        bad, good = results[2 * number], results[2 * number + 1]
        expect((bad.status, bad.error, bad.index) == (STATUS_ABORTED, error, 2), f"{label}: model outcome {bad.outcomes()}")
        expect(good.status == STATUS_OK, f"the job after {label} does not finish OK in the model")
    return results


def legal_gemm(**fields):
    base = dict(fmt_a=2, fmt_b=2, m=4, n=2, k=32, a_addr=0x0, a_scale_addr=0x100, b_addr=0x200, b_scale_addr=0x300, out_addr=0x400,
                a_pitch=32, b_pitch=32, out_pitch=32, a_scale_pitch=1, b_scale_pitch=1)
    return enc.Gemm(**(base | fields))


def legal_conv(cls, **fields):
    base = dict(fmt_a=2, fmt_b=2, kernel_h_m1=2, kernel_w_m1=2, stride_m1=0, pad=1, c_in=8, c_out=8, in_h=4, in_w=4, out_h=4, out_w=4,
                ifm_addr=0x0, ifm_scale_addr=0x800, w_addr=0x1000, w_scale_addr=0x1800, out_addr=0x2000, pixel_pitch=32,
                w_pitch=9 * 32, out_pitch=32, ifm_scale_pitch=1, w_scale_pitch=9)
    return cls(**(base | fields))


def legal_quant(**fields):
    base = dict(fmt=2, rows=8, cols=40, src_addr=0x0, dst_addr=0x800, scale_addr=0xC00, src_pitch=160, dst_pitch=64, scale_pitch=2)
    return enc.Quant(**(base | fields))


REJECTED = (
    ("GEMM BF16 x BF16", legal_gemm(fmt_a=6, fmt_b=6, a_pitch=32, b_pitch=32)),
    ("GEMM out_kind 1", legal_gemm(out_kind=1, out_mem_addr=DEST + 0x80000)),
    ("GEMM BF16 x E4M3, ahead of the format error", legal_gemm(fmt_a=6)),
    ("CONV BF16 x BF16", legal_conv(enc.Conv, fmt_a=6, fmt_b=6, pixel_pitch=64, w_pitch=9 * 64)),
    ("CONV out_kind 1", legal_conv(enc.Conv, out_kind=1)),
    ("DWCONV E4M3 x BF16", legal_conv(enc.DwConv, fmt_b=6)),
    ("QUANT axis 1", legal_quant(axis=1, dst_pitch=32, scale_pitch=1)),
    ("QUANT round 1", legal_quant(round=1)),
    ("QUANT axis 1 and format 9, ahead of the format error", legal_quant(axis=1, fmt=9, dst_pitch=32, scale_pitch=1)),
)


@cocotb.test()
async def inference_rejects(dut):
    """The inference build rejects BF16, out_kind 1, axis 1 and round 1 with ERR_TRAINING, and the next job runs."""
    env = Env(dut, config=SETTINGS["rejects"])
    await env.start()
    expect(env.training == 0, "this test needs the inference build")
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 128)
    rejects = [(label, desc, ERR_TRAINING) for label, desc in REJECTED]
    await refuse_each(env, model, ring, rng, rejects, 60, max_cycles=200_000, start=True, pieces=True)
    await check_abort_reported(env, model, ERR_TRAINING)
    dut._log.info("%d training features rejected with ERR_TRAINING, each followed by a clean job", len(REJECTED))


# Watchdog and semaphore overflow


def signallers(env, model, rng, stage, count, sem):
    """Loads of VEC and GEMM inputs, then count descriptors spread over the three queues, each incrementing sem when it retires.

    Loads write 32 bytes each, VECs copy one row and GEMMs compute one row
    of two outputs, all to their own bytes, so no footprint holds them back.
    The VEC and GEMM inputs signal semaphores 1 and 2, one each, so that
    neither queue can start on the other's load.
    """
    source = stage.put(garbage(rng, 0x400), sem=1)
    operands = stage.put(garbage(rng, 0x200), sem=2)
    body = [wait(enc.QUEUE_VQ, 1, 1), wait(enc.QUEUE_ARRAY, 2, 1)]
    for number in range(count):
        kind = number % 3
        out = stage.take(32)
        if kind == 0:
            src = stage.mem.take(64, 64) + int(rng.integers(0, 64))
            env.load(model, src, garbage(rng, 64))
            body.append(dma_load(src, out, 32, sem=sem))
        elif kind == 1:
            body.append(enc.Vec(ops=0, rows=1, cols=8, src_addr=source + 32 * (number % 32), dst_addr=out, src_pitch=32, dst_pitch=32, **enc.signal_fields(sem)))
        else:
            body.append(legal_gemm(fmt_a=0, fmt_b=0, m=1, n=2, a_addr=operands, a_scale_addr=operands + 0x100, b_addr=operands + 0x40,
                                   b_scale_addr=operands + 0x110, out_addr=out, **enc.signal_fields(sem)))
    return body


@cocotb.test()
async def watchdog_semaphores(dut):
    """255 increments that a WAIT takes whole, 256 that overflow, a WAIT that never passes, then a clean job."""
    env = Env(dut, config=SETTINGS["semaphores"])
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model(strict=False)
    ring = enc.Ring(LONG_RING_BASE, 1024)

    # Fill a semaphore to 255 from all three queues, then take it whole with one WAIT
    stage = Stage(env, model, rng, SOURCE, spm_limit=0x4000)
    body = signallers(env, model, rng, stage, 255, sem=6)
    store, _ = stage.store(0x400, 0x2000)
    body = stage.loads[:2] + body + [wait(enc.QUEUE_DMA, 6, 255), store]
    ring.add_job(80, body, record_addr(80))
    dut._log.info("job 80: 255 increments of semaphore 6 from three queues, then WAIT count 255 (%d descriptors)", len(body) + 2)

    # Overflow it with one increment more
    stage = Stage(env, model, rng, SOURCE + 0x100000, spm_limit=0x4000)
    body = signallers(env, model, rng, stage, 256, sem=3)
    body = stage.loads[:2] + body
    ring.add_job(81, body, record_addr(81))
    ring.add_job(82, clean_job(env, model, rng, 40), record_addr(82), irq=1)
    dut._log.info("job 81: 256 increments of semaphore 3 (%d descriptors), then clean job 82", len(body) + 2)
    results = await env.run(ring, model, use_irq=True, max_cycles=300_000)
    expect(results[0].status == STATUS_OK, f"the 255 increments do not finish OK in the model: {results[0].outcomes()}")
    expect((results[1].error, results[1].index) == (ERR_SEM_OVERFLOW, 0), f"model outcome of 256 increments: {results[1].outcomes()}")
    expect(results[2].status == STATUS_OK, "the job after the overflow does not finish OK in the model")
    await check_abort_reported(env, model, ERR_SEM_OVERFLOW)

    # Hang a WAIT that nothing signals, with the watchdog set
    limit = 6000
    await env.write("WATCHDOG", limit)
    model.watchdog = limit
    stage = Stage(env, model, rng, SOURCE + 0x200000, spm_limit=0x4000, dest_base=DEST + 0x20000)
    source = stage.put(garbage(rng, 0x300), sem=2)
    store, _ = stage.store(0x1000, 0x100)
    body = stage.loads + [
        wait(enc.QUEUE_VQ, 2, 1),
        enc.Vec(ops=enc.VEC_RELU, rows=4, cols=16, src_addr=source, dst_addr=0x1000, src_pitch=64, dst_pitch=64, **enc.signal_fields(5)),
        wait(enc.QUEUE_ARRAY, 4, 1),
        legal_gemm(fmt_a=0, fmt_b=0, out_addr=0x2000),
        wait(enc.QUEUE_DMA, 5, 1),
        store,
    ]
    ring.add_job(83, body, record_addr(83))
    ring.add_job(84, clean_job(env, model, rng, 41), record_addr(84), irq=1)
    dut._log.info("job 83: array WAIT on semaphore 4 that nothing signals, WATCHDOG %d, then clean job 84", limit)
    start = env.cycle()
    results = await env.run_more(ring, model, use_irq=True, max_cycles=200_000)
    expect((results[0].error, results[0].index) == (ERR_WATCHDOG, 0), f"model outcome of the hung WAIT: {results[0].outcomes()}")
    expect(results[1].status == STATUS_OK, "the job after the watchdog abort does not finish OK in the model")
    record = [cycle for cycle, burst in env.mem.responses if burst.ident == 32 and burst.addr == record_addr(83)]
    expect(len(record) == 1 and record[0] - start >= limit, f"record of the hung job at cycle {record} of the run, which began at {start}, before the watchdog of {limit} cycles")
    await check_abort_reported(env, model, ERR_WATCHDOG)
    dut._log.info("watchdog abort recorded %d cycles after the job was posted", record[0] - start)


# Corner cases of the requirements


def mx_operand(rng, fmt, rows, k, spread=1.0):
    """Quantized Gaussian rows; returns (codes padded to whole blocks with zeros past K, scales)."""
    codes, scales, _ = quant.quantize_matrix(fmt, rng.standard_normal((rows, k)) * spread)
    return codes.astype(np.int64), scales.astype(np.int64)


def operand(rng, fmt, codes, scales, k):
    """An Operand whose stored codes hold random codes, NaN and Inf among them, past K."""
    clean = np.asarray(codes, dtype=np.int64).copy()
    clean[:, k:] = 0
    return Operand(fmt, clean.shape[0], k, dirty_tail(rng, fmt, clean, k), clean, np.asarray(scales, dtype=np.int64), model_gemm.row_read_bytes(fmt, k))


def code(fmt, value):
    return int(fm.encode_elements(fmt, np.array([value]))[0])


class GemmJob:
    """Loads of A, B and their scales, one GEMM and a store of C."""

    def __init__(self, env, model, rng, number, label, a, b):
        self.label, self.a, self.b = label, a, b
        stage = Stage(env, model, rng, SOURCE + number * 0x100000, dest_base=DEST + number * 0x10000)
        a_addr = stage.put(place_rows(rng, a.fmt, a.codes, a.pitch, a.pitch))
        a_scale = stage.put(place_bytes(rng, a.scales, a.blocks + 1), align=1)
        b_addr = stage.put(place_rows(rng, b.fmt, b.codes, b.pitch, b.pitch))
        b_scale = stage.put(place_bytes(rng, b.scales, b.blocks + 2), align=1)
        self.m, self.n = a.rows, b.rows
        self.out_pitch = words(4 * self.n)
        out = stage.put(garbage(rng, self.m * self.out_pitch))
        gemm = enc.Gemm(fmt_a=a.fmt, fmt_b=b.fmt, panel=1 + number % 3, m=self.m, n=self.n, k=a.k, a_addr=a_addr, a_scale_addr=a_scale, b_addr=b_addr,
                        b_scale_addr=b_scale, out_addr=out, a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=self.out_pitch,
                        a_scale_pitch=a.blocks + 1, b_scale_pitch=b.blocks + 2, **enc.signal_fields(2))
        store, self.result_addr = stage.store(out, self.m * self.out_pitch)
        self.body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY), gemm, wait(enc.QUEUE_DMA, 2, 1), store]

    def result(self, env):
        return read_fp32(env, self.result_addr, self.m, self.n, self.out_pitch)

    def check(self, env):
        """Bound on finite outputs, canonical NaN, NaN and Inf where a float64 dot product has them, overflow.

        Returns (outputs in the bound, NaN outputs, Inf outputs, subnormal outputs).
        """
        result = self.result(env)
        bits = result.view(np.uint32)
        failures, checked = check_bound(self.a, self.b, result)
        if failures:
            row, error, bound = failures[0]
            raise TestFailure(f"{self.label}: {len(failures)} outputs break the bound, first C[{row // self.n}][{row % self.n}] error {error:.3e} bound {bound:.3e}")
        odd = [hex(int(value)) for value in bits[np.isnan(result)] if value != CANONICAL_NAN]
        expect(not odd, f"{self.label}: NaN outputs that are not the canonical NaN: {odd[:4]}")
        with np.errstate(all="ignore"):
            dot = self.a.values() @ self.b.values().T
        expect(np.all(np.isnan(result[np.isnan(dot)])), f"{self.label}: an output with a NaN input, Inf times 0 or Inf minus Inf is not NaN")
        infinite = np.isinf(dot)
        expect(np.array_equal(result[infinite], dot[infinite]), f"{self.label}: an output with an Inf product is not that Inf")
        # A phase overflows on the way to such a sum, and opposite overflows in the two phases give NaN
        far = np.isfinite(dot) & (np.abs(dot) >= 2.0**129)
        expect(not np.isfinite(result[far]).any(), f"{self.label}: an output whose exact value is 2^129 or more in magnitude is finite")
        subnormal = np.isfinite(result) & (result != 0) & (np.abs(result) < np.float32(2.0**-126))
        return checked, int(np.isnan(result).sum()), int(np.isinf(result).sum()), int(subnormal.sum())


def corner_jobs(rng):
    """(label, A, B) of every corner case."""
    jobs = []
    e4m3, e5m2, e2m1 = fm.FMT_E4M3, fm.FMT_E5M2, fm.FMT_E2M1

    # Set an E8M0 NaN scale on one block of A and one of B
    a_codes, a_scales = mx_operand(rng, e4m3, 5, 96)
    b_codes, b_scales = mx_operand(rng, e4m3, 3, 96)
    a_scales[2, 1] = fm.E8M0_NAN
    b_scales[1, 0] = fm.E8M0_NAN
    jobs.append(("E4M3 NaN scale", operand(rng, e4m3, a_codes, a_scales, 96), operand(rng, e4m3, b_codes, b_scales, 96)))
    a_codes, a_scales = mx_operand(rng, fm.FMT_MXINT8, 3, 64)
    b_codes, b_scales = mx_operand(rng, fm.FMT_MXINT8, 2, 64)
    a_scales[0, 0] = fm.E8M0_NAN
    jobs.append(("MXINT8 NaN scale", operand(rng, 0, a_codes, a_scales, 64), operand(rng, 0, b_codes, b_scales, 64)))

    # Push scales near 2^127 and 2^-127 to get Inf from one block, from a phase merge and from the final add, and subnormals
    a_codes, _ = mx_operand(rng, e5m2, 6, 64)
    b_codes, _ = mx_operand(rng, e4m3, 5, 64)
    a_scales = np.array([[254, 254], [254, 200], [1, 1], [0, 0], [60, 3], [127, 127]])
    b_scales = np.array([[254, 254], [127, 127], [90, 90], [1, 254], [140, 112]])
    jobs.append(("E5M2 x E4M3 extreme scales", operand(rng, e5m2, a_codes, a_scales, 64), operand(rng, e4m3, b_codes, b_scales, 64)))
    a_codes = np.zeros((4, 128), dtype=np.int64)
    b_codes = np.zeros((3, 128), dtype=np.int64)
    for block in range(4):
        a_codes[:, 32 * block] = code(e4m3, 1.5)
        a_codes[1, 32 * block + 1] = code(e4m3, -448.0)
        a_codes[2, 32 * block] = code(e4m3, -1.5 if block % 2 else 1.5)
        a_codes[3, 32 * block + 2] = code(e4m3, 2.0 ** -9)
        b_codes[:, 32 * block] = code(e4m3, 1.0)
        b_codes[:, 32 * block + 1] = code(e4m3, 1.0)
        b_codes[:, 32 * block + 2] = code(e4m3, 0.5)
    a_scales = np.full((4, 4), 254)
    a_scales[3] = 1
    b_scales = np.array([[127, 127, 127, 127], [127, 127, 0, 0], [2, 2, 2, 2]])
    jobs.append(("E4M3 blocks near the FP32 limit", operand(rng, e4m3, a_codes, a_scales, 128), operand(rng, e4m3, b_codes, b_scales, 128)))

    # Cancel the largest products of a block, leaving products far below the window or near it
    a_codes, a_scales = mx_operand(rng, e5m2, 4, 64, spread=0.01)
    b_codes, b_scales = mx_operand(rng, e5m2, 3, 64, spread=0.01)
    a_scales[:] = 127
    b_scales[:] = 127
    a_codes[:, 0] = code(e5m2, 57344.0)
    a_codes[:, 1] = code(e5m2, -57344.0)
    a_codes[:, 33] = code(e5m2, 1024.0)
    a_codes[:, 34] = code(e5m2, -1024.0)
    b_codes[:, [0, 1]] = code(e5m2, 3.0)
    b_codes[:, [33, 34]] = code(e5m2, 0.75)
    a_codes[1, 1] = code(e5m2, -49152.0)
    jobs.append(("E5M2 cancelling block maxima", operand(rng, e5m2, a_codes, a_scales, 64), operand(rng, e5m2, b_codes, b_scales, 64)))
    a_codes, a_scales = mx_operand(rng, e4m3, 3, 64)
    b_codes, b_scales = mx_operand(rng, e4m3, 4, 64)
    a_codes[:, 32:] = a_codes[:, :32] ^ 0x80
    a_scales[:, 1] = a_scales[:, 0]
    b_codes[:, 32:] = b_codes[:, :32]
    b_scales[:, 1] = b_scales[:, 0]
    jobs.append(("E4M3 blocks that cancel each other", operand(rng, e4m3, a_codes, a_scales, 64), operand(rng, e4m3, b_codes, b_scales, 64)))

    # Put Inf elements in range: Inf times nonzero, Inf times zero, +Inf and -Inf in one block and across blocks
    a_codes, a_scales = mx_operand(rng, e5m2, 4, 64)
    b_codes, b_scales = mx_operand(rng, e2m1, 3, 64)
    a_codes[0, 3] = 0x7C
    a_codes[1, 4] = 0xFC
    a_codes[2, 5], a_codes[2, 6] = 0x7C, 0xFC
    a_codes[3, 7], a_codes[3, 40] = 0x7C, 0xFC
    b_codes[:, 4] = 0
    b_codes[:, [3, 5, 6, 7, 40]] = code(e2m1, 1.0)
    jobs.append(("E5M2 Inf elements x E2M1", operand(rng, e5m2, a_codes, a_scales, 64), operand(rng, e2m1, b_codes, b_scales, 64)))

    # Run E2M1 against E5M2 in both orders with K not a multiple of 32
    for fmt_a, fmt_b, m, n, k in ((e2m1, e5m2, 5, 7, 45), (e5m2, e2m1, 6, 5, 77), (e2m1, e5m2, 7, 3, 100)):
        a_codes, a_scales = mx_operand(rng, fmt_a, m, k)
        b_codes, b_scales = mx_operand(rng, fmt_b, n, k)
        label = f"{fm.FORMAT_NAMES[fmt_a]} x {fm.FORMAT_NAMES[fmt_b]} K={k}"
        jobs.append((label, operand(rng, fmt_a, a_codes, a_scales, k), operand(rng, fmt_b, b_codes, b_scales, k)))
    return jobs


@cocotb.test()
async def corners(dut):
    """NaN scales, scales near 2^-127 and 2^127, cancelling block maxima, Inf elements, E2M1 against E5M2 with K not a multiple of 32."""
    env = Env(dut, config=SETTINGS["corners"])
    await env.start()
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 128)
    jobs = []
    for number, (label, a, b) in enumerate(corner_jobs(rng)):
        job = GemmJob(env, model, rng, number, label, a, b)
        ring.add_job(90 + number, job.body, record_addr(90 + number), irq=1)
        jobs.append(job)
        dut._log.info("job %d: %s, M=%d N=%d K=%d", 90 + number, label, job.m, job.n, a.k)
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=300_000)
    expect(all(result.status == STATUS_OK for result in results), f"model statuses {[result.status for result in results]}")
    totals = np.zeros(4, dtype=np.int64)
    for job in jobs:
        counts = job.check(env)
        totals += counts
        dut._log.info("%s: %d outputs within the bound, %d NaN, %d Inf, %d subnormal", job.label, *counts)
    expect(totals[1] and totals[2] and totals[3], f"the corner jobs gave {totals[1]} NaN, {totals[2]} Inf and {totals[3]} subnormal outputs; each kind is needed")


@cocotb.test()
async def conv_out_kind(dut):
    """Training build: a CONV and a DWCONV with out_kind 1 store their results to system memory, and the next job runs.

    The records are first checked against the CONV legality table, and then
    the whole image against the model.
    """
    env = Env(dut, config=SETTINGS["rejects"])
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 64)
    cases = ((enc.Conv, "CONV"), (enc.DwConv, "DWCONV"))
    for number, (cls, label) in enumerate(cases):
        body = clean_job(env, model, rng, 2 * number)
        ring.add_job(57 + 2 * number, body[:1] + [legal_conv(cls, out_kind=1)] + body[1:], record_addr(57 + 2 * number))
        ring.add_job(58 + 2 * number, clean_job(env, model, rng, 2 * number + 1), record_addr(58 + 2 * number), irq=1)
        dut._log.info("job %d: %s with out_kind 1, then clean job %d", 57 + 2 * number, label, 58 + 2 * number)

    # Run the ring and check the records against the legality table
    env.driver = await env.program_ring(ring)
    await env.driver.post(ring.tail)
    await env.wait_done(ring.tail % ring.entries, False, 50_000)
    drain = [hex(burst.addr) for burst in env.mem.writes if burst.ident == 33]
    expect(drain, "no result stores on write ID 33 from the CONV and DWCONV with out_kind 1")
    problems = []
    for number, (_, label) in enumerate(cases):
        for job_id, expected in ((57 + 2 * number, (STATUS_OK, 0, 0)), (58 + 2 * number, (STATUS_OK, 0, 0))):
            record = env.mem.read(record_addr(job_id), 16)
            seen = (record[4], record[5], int.from_bytes(record[8:10], "little"))
            if int.from_bytes(record[0:4], "little") != job_id or seen != expected:
                problems.append(f"job {job_id} ({label}): record {record.hex()} gives status, error, index {seen}, expected {expected}")
    expect(not problems, "; ".join(problems))
    dut._log.info("records match the legality table: both jobs complete")

    # Compare everything with the model
    model.load_ring(ring)
    try:
        results = model.run()
    except NotImplementedError as error:
        raise TestFailure(f"the model cannot run a CONV with out_kind 1: {error}") from error
    await env.compare(model, results)


"""VEC: row scale, per-channel scale, bias, residual, ReLU and GELU in FP32"""

import numpy as np

from .errors import ERR_ALIGN, ERR_FIELD, ERR_FP_TRAP, ERR_RESERVED, DescriptorError, TrapError
from .footprint import Footprint
from .formats import FP32_QNAN

# Reserved fields of disabled operations are not checked, so check() owns them
CHECKS_OWN_RESERVED = True

FLAG_INVALID = 1 << 0
FLAG_OVERFLOW = 1 << 1
FLAG_UNDERFLOW = 1 << 2
FLAG_SATURATE = 1 << 3

FLAGS_IGNORE = 0
FLAGS_STICKY = 1
FLAGS_TRAP = 2

OP_SCALE = 1 << 0
OP_BIAS = 1 << 1
OP_RESIDUAL = 1 << 2
OP_RELU = 1 << 3
OP_GELU = 1 << 4

ROWSCALE_NONE = 0
ROWSCALE_ALPHA = 1
ROWSCALE_RECIP = 2
ROWSCALE_ILLEGAL = 3

FP32_MIN_NORMAL = 2.0**-126

# GELU segment coefficients in units of 2^-23 (C0, C1, C2)
GELU_TABLE = np.array(
    [
        (4194038, 3365798, -206528),
        (5022094, 3259669, -582163),
        (5800270, 2963700, -856611),
        (6487475, 2529830, -994832),
        (7057750, 2027497, -996950),
        (7502448, 1525679, -892368),
        (7828308, 1077988, -725710),
        (8052686, 715199, -541408),
        (8197867, 445571, -372769),
        (8286137, 260673, -237819),
        (8336569, 143211, -140980),
        (8363644, 73887, -77814),
        (8377303, 35800, -40050),
        (8383777, 16290, -19244),
        (8386661, 6962, -8641),
        (8387868, 2794, -3628),
        (8388343, 1053, -1425),
        (8388519, 373, -524),
        (8388580, 124, -181),
        (8388600, 39, -58),
        (8388606, 11, -18),
        (8388607, 3, -5),
        (8388608, 1, -1),
    ]
    + [(8388608, 0, 0)] * 9,
    dtype=np.int64,
)


def apply_flag_mode(flags, flag_mode):
    """Flags a descriptor reports; raises TrapError for trap mode with invalid or overflow."""
    if flag_mode == FLAGS_IGNORE:
        return 0
    if flag_mode == FLAGS_TRAP and flags & (FLAG_INVALID | FLAG_OVERFLOW):
        raise TrapError(ERR_FP_TRAP, flags)
    return flags


# FP32 operations with canonical NaN and flags


def _canonical(values):
    bits = values.view(np.uint32).copy()
    bits[np.isnan(values)] = FP32_QNAN
    return bits.view(np.float32)


def fp32_mul(first, second):
    """FP32 product, its flags (invalid, overflow, underflow) as an int array."""
    first = np.asarray(first, dtype=np.float32)
    second = np.asarray(second, dtype=np.float32)
    exact = first.astype(np.float64) * second.astype(np.float64)
    with np.errstate(all="ignore"):
        result = first * second
    flags = np.zeros(result.shape, dtype=np.int64)
    flags |= np.where(np.isnan(first) | np.isnan(second) | np.isnan(result), FLAG_INVALID, 0)
    finite = np.isfinite(first) & np.isfinite(second)
    flags |= np.where(finite & np.isinf(result), FLAG_OVERFLOW, 0)
    tiny = finite & (exact != 0) & (np.abs(exact) < FP32_MIN_NORMAL) & (result.astype(np.float64) != exact)
    flags |= np.where(tiny, FLAG_UNDERFLOW, 0)
    return _canonical(result), flags


def fp32_add(first, second):
    """FP32 sum and its flags (invalid, overflow)."""
    first = np.asarray(first, dtype=np.float32)
    second = np.asarray(second, dtype=np.float32)
    with np.errstate(all="ignore"):
        result = first + second
    flags = np.zeros(result.shape, dtype=np.int64)
    flags |= np.where(np.isnan(first) | np.isnan(second) | np.isnan(result), FLAG_INVALID, 0)
    finite = np.isfinite(first) & np.isfinite(second)
    flags |= np.where(finite & np.isinf(result), FLAG_OVERFLOW, 0)
    return _canonical(result), flags


def relu(values):
    values = np.asarray(values, dtype=np.float32)
    flags = np.where(np.isnan(values), FLAG_INVALID, 0).astype(np.int64)
    out = np.where(values > 0, values, np.float32(0.0)).astype(np.float32)
    return _canonical(np.where(np.isnan(values), np.float32(np.nan), out).astype(np.float32)), flags


def gelu_phi(values):
    """Fixed-point Phi as the integer P (units of 2^-23) for |x| < 8."""
    values = np.asarray(values, dtype=np.float32)
    magnitude = np.abs(values).astype(np.float64)
    u = np.floor(np.ldexp(magnitude, 23)).astype(np.int64)
    segment = u >> 21
    t = u & ((1 << 21) - 1)
    c0 = GELU_TABLE[segment, 0]
    c1 = GELU_TABLE[segment, 1]
    c2 = GELU_TABLE[segment, 2]
    p1 = c1 + ((c2 * t) >> 23)
    p0 = c0 + ((p1 * t) >> 23)
    p0 = np.clip(p0, 0, 1 << 23)
    return np.where(np.signbit(values), (1 << 23) - p0, p0)


def gelu(values):
    """GELU as the specification computes it, with its flags."""
    values = np.asarray(values, dtype=np.float32)
    nan = np.isnan(values)
    large = ~nan & (np.abs(values) >= 8)
    inside = ~nan & ~large
    safe = np.where(inside, values, np.float32(0.0)).astype(np.float32)
    phi = (gelu_phi(safe).astype(np.float64) * 2.0**-23).astype(np.float32)
    product, product_flags = fp32_mul(safe, phi)
    out = np.where(inside, product, np.float32(0.0))
    out = np.where(large & ~np.signbit(values), values, out)
    out = np.where(large & np.signbit(values), np.float32(-0.0), out)
    out = np.where(nan, np.float32(np.nan), out).astype(np.float32)
    flags = np.where(inside, product_flags, 0) | np.where(nan, FLAG_INVALID, 0)
    return _canonical(out), flags.astype(np.int64)


# Descriptor handling


def _enabled(desc):
    return desc.ops


def _rows_intervals(addr, pitch, rows, nbytes):
    return [(addr + r * pitch, addr + r * pitch + nbytes) for r in range(rows)]


def rowscale_range(desc):
    """The 4 * rows bytes of the alpha or recip vector, or None without a row scale."""
    if desc.rowscale not in (ROWSCALE_ALPHA, ROWSCALE_RECIP):
        return None
    vector = -(-4 * desc.rows // 32) * 32
    start = desc.stats_addr + (desc.rowscale + 1) * vector
    return start, start + 4 * desc.rows


def check(desc, ctx):
    ops = _enabled(desc)
    reserved = ["reserved", "reserved_dst_pitch", "reserved_src_pitch", "reserved_dst", "reserved_src", "reserved_mode", "reserved_ops"]
    if ops & OP_RESIDUAL:
        reserved += ["reserved_res", "reserved_res_pitch"]
    if ops & OP_SCALE:
        reserved.append("reserved_scale")
    if ops & OP_BIAS:
        reserved.append("reserved_bias")
    if desc.rowscale:
        reserved.append("reserved_stats")
    if any(getattr(desc, name) for name in reserved):
        raise DescriptorError(ERR_RESERVED, "reserved field")

    if desc.rows == 0 or desc.cols == 0:
        raise DescriptorError(ERR_FIELD, "empty matrix")
    if ops & OP_RELU and ops & OP_GELU:
        raise DescriptorError(ERR_FIELD, "ReLU and GELU both enabled")
    if desc.rowscale == ROWSCALE_ILLEGAL:
        raise DescriptorError(ERR_FIELD, "rowscale 3")
    if desc.flag_mode == 3:
        raise DescriptorError(ERR_FIELD, "flag_mode 3")
    if desc.rows > 1 and desc.dst_pitch < 4 * desc.cols:
        raise DescriptorError(ERR_FIELD, "destination rows overlap")
    for lo, hi in footprint(desc, ctx).all_intervals():
        if hi > ctx.spm_bytes:
            raise DescriptorError(ERR_FIELD, "range past the scratchpad")

    aligned = [desc.src_addr, desc.dst_addr, desc.src_pitch, desc.dst_pitch]
    if ops & OP_SCALE:
        aligned.append(desc.scale_addr)
    if ops & OP_BIAS:
        aligned.append(desc.bias_addr)
    if ops & OP_RESIDUAL:
        aligned += [desc.res_addr, desc.res_pitch]
    if desc.rowscale:
        aligned.append(desc.stats_addr)
    if any(value % 32 for value in aligned):
        raise DescriptorError(ERR_ALIGN, "address or pitch not a multiple of 32")


def footprint(desc, ctx):
    ops = _enabled(desc)
    row_bytes = 4 * desc.cols
    reads = _rows_intervals(desc.src_addr, desc.src_pitch, desc.rows, row_bytes)
    if ops & OP_RESIDUAL:
        reads += _rows_intervals(desc.res_addr, desc.res_pitch, desc.rows, row_bytes)
    if ops & OP_SCALE:
        reads.append((desc.scale_addr, desc.scale_addr + row_bytes))
    if ops & OP_BIAS:
        reads.append((desc.bias_addr, desc.bias_addr + row_bytes))
    if rowscale_range(desc):
        reads.append(rowscale_range(desc))
    writes = _rows_intervals(desc.dst_addr, desc.dst_pitch, desc.rows, row_bytes)
    return Footprint(spm_read=reads, spm_write=writes)


def bounding(addr, pitch, rows, nbytes):
    """Range from the first byte of the first row to the last byte of the last row."""
    return addr, addr + (rows - 1) * pitch + nbytes


def overlapping(first, second):
    return first[0] < second[1] and second[0] < first[1]


def _same_elements(desc, addr, pitch):
    # One row has no pitch to compare, so its address alone decides
    return addr == desc.dst_addr and (desc.rows == 1 or pitch == desc.dst_pitch)


def undefined_result(desc):
    """True when the destination overlaps a read range other than an exact source or residual."""
    ops = _enabled(desc)
    row_bytes = 4 * desc.cols
    reads = []
    if not _same_elements(desc, desc.src_addr, desc.src_pitch):
        reads.append(bounding(desc.src_addr, desc.src_pitch, desc.rows, row_bytes))
    if ops & OP_RESIDUAL and not _same_elements(desc, desc.res_addr, desc.res_pitch):
        reads.append(bounding(desc.res_addr, desc.res_pitch, desc.rows, row_bytes))
    if ops & OP_SCALE:
        reads.append((desc.scale_addr, desc.scale_addr + row_bytes))
    if ops & OP_BIAS:
        reads.append((desc.bias_addr, desc.bias_addr + row_bytes))
    if rowscale_range(desc):
        reads.append(rowscale_range(desc))
    destination = bounding(desc.dst_addr, desc.dst_pitch, desc.rows, row_bytes)
    return any(overlapping(destination, other) for other in reads)


def read_matrix(spm, addr, pitch, rows, cols):
    """FP32 matrix and its per-element defined mask from the scratchpad."""
    values = np.zeros((rows, cols), dtype=np.float32)
    defined = np.zeros((rows, cols), dtype=bool)
    for r in range(rows):
        start = addr + r * pitch
        values[r] = np.frombuffer(spm.read(start, 4 * cols), dtype=np.float32)
        defined[r] = spm.defined_mask(start, 4 * cols).reshape(cols, 4).all(axis=1)
    return values, defined


def write_matrix(spm, addr, pitch, values, defined):
    rows, cols = values.shape
    for r in range(rows):
        byte_mask = np.repeat(defined[r], 4)
        spm.write(addr + r * pitch, values[r].astype(np.float32).tobytes(), byte_mask)


def compute(ops, src, scale=None, bias=None, res=None, rowscale=None):
    """Apply the enabled operations to an FP32 matrix; returns (result, flags).

    rowscale is the vector of row factors, or None without a row scale.
    """
    y = np.asarray(src, dtype=np.float32)
    flags = np.zeros(y.shape, dtype=np.int64)
    if ops == 0 and rowscale is None:
        return y.copy(), 0
    if rowscale is not None:
        factors = np.asarray(rowscale, dtype=np.float32).reshape(-1, 1)
        y, step = fp32_mul(y, np.broadcast_to(factors, y.shape))
        flags |= step
    if ops & OP_SCALE:
        y, step = fp32_mul(y, np.broadcast_to(scale, y.shape))
        flags |= step
    if ops & OP_BIAS:
        y, step = fp32_add(y, np.broadcast_to(bias, y.shape))
        flags |= step
    if ops & OP_RESIDUAL:
        y, step = fp32_add(y, res)
        flags |= step
    if ops & OP_RELU:
        y, step = relu(y)
        flags |= step
    if ops & OP_GELU:
        y, step = gelu(y)
        flags |= step
    return y, int(np.bitwise_or.reduce(flags.ravel())) if flags.size else 0


def execute(desc, ctx):
    ops = _enabled(desc)
    src, defined = read_matrix(ctx.spm, desc.src_addr, desc.src_pitch, desc.rows, desc.cols)
    scale = bias = res = None
    if ops & OP_SCALE:
        scale, scale_defined = read_matrix(ctx.spm, desc.scale_addr, 0, 1, desc.cols)
        defined &= scale_defined
    if ops & OP_BIAS:
        bias, bias_defined = read_matrix(ctx.spm, desc.bias_addr, 0, 1, desc.cols)
        defined &= bias_defined
    if ops & OP_RESIDUAL:
        res, res_defined = read_matrix(ctx.spm, desc.res_addr, desc.res_pitch, desc.rows, desc.cols)
        defined &= res_defined
    factors = None
    if rowscale_range(desc):
        start, _ = rowscale_range(desc)
        factors, factors_defined = read_matrix(ctx.spm, start, 0, 1, desc.rows)
        factors = factors[0]
        defined &= factors_defined[0][:, None]
    result, flags = compute(ops, src, scale, bias, res, factors)
    if undefined_result(desc):
        defined[:] = False
    write_matrix(ctx.spm, desc.dst_addr, desc.dst_pitch, result, defined)
    return apply_flag_mode(flags, desc.flag_mode)

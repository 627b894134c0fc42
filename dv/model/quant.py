"""QUANT: FP32 to MX blocks with RNE or stochastic rounding"""

import numpy as np

from . import formats as fm
from .errors import ERR_ALIGN, ERR_FIELD, ERR_FORMAT, ERR_RESERVED, ERR_TRAINING, DescriptorError
from .footprint import Footprint
from .vec import FLAG_INVALID, FLAG_SATURATE, FLAG_UNDERFLOW, apply_flag_mode, bounding, overlapping, read_matrix

LANES = 16
LFSR_TAPS = 0x80200003
GOLDEN = 0x9E3779B9
MASK32 = 0xFFFFFFFF


def block_bytes(fmt):
    return fm.MX_BLOCK * fm.element_bits(fmt) // 8


def result_shape(desc):
    """(element rows, blocks per row) of the result."""
    if desc.axis == 0:
        return desc.rows, -(-desc.cols // fm.MX_BLOCK)
    return desc.cols, -(-desc.rows // fm.MX_BLOCK)


# Stochastic rounding source


def lfsr_seed(seed, index, lane):
    value = (seed ^ (((lane + 1) * GOLDEN) & MASK32) ^ ((index * 0x00010001) & MASK32)) & MASK32
    return value or MASK32


def lfsr_step(value):
    out = value & 1
    value >>= 1
    return value ^ LFSR_TAPS if out else value


def lfsr_sequence(start, count):
    """count successive LFSR values, the first being start."""
    out = np.zeros(count, dtype=np.uint64)
    value = start
    for i in range(count):
        out[i] = value
        value = lfsr_step(value)
    return out


def row_random_words(seed, index, rows, padded_cols):
    """R for every element of rows blocked along the row, padding included."""
    words = np.zeros((rows, padded_cols), dtype=np.uint64)
    for lane in range(LANES):
        columns = np.arange(lane, padded_cols, LANES)
        values = lfsr_sequence(lfsr_seed(seed, index, lane), rows * columns.size)
        words[:, columns] = values.reshape(rows, columns.size)
    return words


def random_words(desc, seed, index, padded_rows, padded_cols):
    """R for every element of the padded source, shape (padded_rows, padded_cols)."""
    if desc.axis == 0:
        return row_random_words(seed, index, padded_rows, padded_cols)
    words = np.zeros((padded_rows, padded_cols), dtype=np.uint64)
    for lane in range(LANES):
        columns = np.arange(lane, desc.cols, LANES)
        values = lfsr_sequence(lfsr_seed(seed, index, lane), padded_rows * columns.size)
        words[:, columns] = values.reshape(columns.size, padded_rows).T
    return words


# Conversion


def choose_scales(blocks):
    """E8M0 scale exponent X per block, with NaN and zero blocks marked.

    blocks is float64 of shape (..., 32). Returns (X, special, zero, clamped)
    where special marks NaN or infinity and clamped marks a nonzero block
    whose scale hit -127.
    """
    special = ~np.isfinite(blocks).all(axis=-1)
    magnitude = np.where(np.isfinite(blocks), np.abs(blocks), 0.0).max(axis=-1)
    zero = ~special & (magnitude == 0)
    _, exp2 = np.frexp(np.where(magnitude > 0, magnitude, 1.0))
    return exp2 - 1, special, zero, magnitude


def quantize_blocks(fmt, blocks, stochastic=False, random=None):
    """Quantize FP32 blocks (float64 values, shape (..., 32)).

    Returns (element codes, scale codes, flags per block). random holds the
    LFSR word of every element when stochastic is set.
    """
    blocks = np.asarray(blocks, dtype=np.float64)
    floor_log2, special, zero, magnitude = choose_scales(blocks)
    unclamped = floor_log2 - fm.element_emax(fmt)
    scale_exp = np.clip(unclamped, -127, 127)
    scale_exp = np.where(zero | special, -127, scale_exp)
    scale_codes = np.where(special, fm.E8M0_NAN, scale_exp + 127).astype(np.uint32)
    clamped = ~special & ~zero & (unclamped < -127)

    q = np.ldexp(np.where(np.isfinite(blocks), blocks, 0.0), -scale_exp[..., None])
    if stochastic:
        # Round zeros in place of NaN and infinity blocks, whose elements are
        # written as 0 anyway, because their scale of 2^-127 would push the
        # finite elements far out of range
        finite_blocks = np.where(special[..., None], 0.0, blocks)
        rounded = _round_stochastic(fmt, finite_blocks, scale_exp[..., None], random)
    else:
        rounded = fm.round_unbounded(fmt, q)
    limit = fm.element_max(fmt)
    saturated = np.abs(rounded) > limit
    rounded = np.where(saturated, np.copysign(limit, q), rounded)
    if fmt == fm.FMT_MXINT8:
        rounded = np.where(rounded == 0, 0.0, rounded)
    else:
        rounded = np.copysign(rounded, q)
    rounded = np.where(special[..., None], 0.0, rounded)
    codes = fm.encode_elements(fmt, rounded)

    flags = np.where(special, FLAG_INVALID, 0)
    flags |= np.where(clamped, FLAG_UNDERFLOW, 0)
    flags |= np.where((saturated & ~special[..., None]).any(axis=-1), FLAG_SATURATE, 0)
    return codes, scale_codes, flags


def _round_stochastic(fmt, blocks, scale_exp, random):
    """Stochastic rounding of x * 2^-X on the magnitude, before saturation."""
    bits = blocks.astype(np.float32).view(np.uint32).astype(np.int64)
    exp_field = (bits >> 23) & 0xFF
    mantissa = bits & 0x7FFFFF
    significand = np.where(exp_field > 0, mantissa | (1 << 23), mantissa)
    exponent = np.where(exp_field > 0, exp_field, 1) - 127
    # |q| = significand * 2^(q_exp - 23)
    q_exp = exponent - scale_exp
    if fmt == fm.FMT_MXINT8:
        ulp = np.full(q_exp.shape, fm.MXINT8_SCALE_EXP)
    else:
        spec = fm.FLOAT_FORMATS[fmt]
        top = np.where(significand > 0, np.floor(np.log2(np.maximum(significand, 1))).astype(np.int64), 0)
        ulp = np.maximum(top + q_exp - 23, spec.emin) - spec.man_bits
    dropped = ulp - (q_exp - 23)
    random = np.asarray(random, dtype=np.uint64).astype(object)
    flat_sig = significand.ravel()
    flat_drop = dropped.ravel()
    flat_random = np.broadcast_to(random, significand.shape).ravel()
    units = np.zeros(flat_sig.size, dtype=np.int64)
    for i in range(flat_sig.size):
        k = int(flat_drop[i])
        s = int(flat_sig[i])
        if k <= 0:
            units[i] = s << -k
        elif k > 32:
            units[i] = 0
        else:
            base = s >> k
            carry = (s & ((1 << k) - 1)) + (int(flat_random[i]) >> (32 - k)) >= (1 << k)
            units[i] = base + int(carry)
    magnitude = np.ldexp(units.reshape(significand.shape).astype(np.float64), ulp)
    return np.where(bits >> 31 == 1, -magnitude, magnitude)


# Descriptor handling


def check(desc, ctx):
    if desc.reserved_nonzero():
        raise DescriptorError(ERR_RESERVED, "reserved field")
    if not ctx.training and (desc.axis or desc.round):
        raise DescriptorError(ERR_TRAINING, "column axis or stochastic rounding")
    if desc.fmt >= 6:
        raise DescriptorError(ERR_FORMAT, "element format")
    if desc.rows == 0 or desc.cols == 0 or desc.flag_mode == 3:
        raise DescriptorError(ERR_FIELD, "empty matrix or flag_mode 3")
    element_rows, nb = result_shape(desc)
    if element_rows > 1 and (desc.dst_pitch < nb * block_bytes(desc.fmt) or desc.scale_pitch < nb):
        raise DescriptorError(ERR_FIELD, "result rows overlap")
    for _, hi in footprint(desc, ctx).all_intervals():
        if hi > ctx.spm_bytes:
            raise DescriptorError(ERR_FIELD, "range past the scratchpad")
    if any(value % 32 for value in (desc.src_addr, desc.src_pitch, desc.dst_addr, desc.dst_pitch)):
        raise DescriptorError(ERR_ALIGN, "address or pitch not a multiple of 32")


def footprint(desc, ctx):
    element_rows, nb = result_shape(desc)
    row_bytes = nb * block_bytes(desc.fmt) if desc.fmt < 6 else 0
    reads = [(desc.src_addr + r * desc.src_pitch, desc.src_addr + r * desc.src_pitch + 4 * desc.cols) for r in range(desc.rows)]
    writes = [(desc.dst_addr + r * desc.dst_pitch, desc.dst_addr + r * desc.dst_pitch + row_bytes) for r in range(element_rows)]
    writes += [(desc.scale_addr + r * desc.scale_pitch, desc.scale_addr + r * desc.scale_pitch + nb) for r in range(element_rows)]
    return Footprint(spm_read=reads, spm_write=writes)


def undefined_result(desc):
    """True when the source, element and scale ranges are not disjoint."""
    element_rows, nb = result_shape(desc)
    ranges = [
        bounding(desc.src_addr, desc.src_pitch, desc.rows, 4 * desc.cols),
        bounding(desc.dst_addr, desc.dst_pitch, element_rows, nb * block_bytes(desc.fmt)),
        bounding(desc.scale_addr, desc.scale_pitch, element_rows, nb),
    ]
    return any(overlapping(ranges[i], ranges[j]) for i in range(3) for j in range(i + 1, 3))


def quantize_matrix(fmt, source, axis=0, stochastic=False, random=None):
    """Quantize an FP32 matrix as QUANT does.

    Returns (codes, scales, flags): codes of shape (element rows, nb * 32),
    scales of shape (element rows, nb) and the ORed flags. For axis 1 the
    result is already transposed. random is the LFSR word of every element of
    the padded source, as random_words() gives it.
    """
    source = np.asarray(source, dtype=np.float32)
    rows, cols = source.shape
    if axis == 0:
        nb = -(-cols // fm.MX_BLOCK)
        padded = np.zeros((rows, nb * fm.MX_BLOCK), dtype=np.float64)
        padded[:, :cols] = source
        work = padded
        words = random
    else:
        nb = -(-rows // fm.MX_BLOCK)
        padded = np.zeros((nb * fm.MX_BLOCK, cols), dtype=np.float64)
        padded[:rows] = source
        work = padded.T
        words = None if random is None else random.T
    element_rows = work.shape[0]
    blocks = work.reshape(element_rows, nb, fm.MX_BLOCK)
    block_random = None if words is None else words.reshape(element_rows, nb, fm.MX_BLOCK)
    codes, scales, flags = quantize_blocks(fmt, blocks, stochastic, block_random)
    return codes.reshape(element_rows, nb * fm.MX_BLOCK), scales, int(np.bitwise_or.reduce(flags.ravel()))


def execute(desc, ctx):
    source, defined = read_matrix(ctx.spm, desc.src_addr, desc.src_pitch, desc.rows, desc.cols)
    element_rows, nb = result_shape(desc)
    random = None
    if desc.round:
        if desc.axis == 0:
            random = random_words(desc, ctx.seed, ctx.position, desc.rows, nb * fm.MX_BLOCK)
        else:
            random = random_words(desc, ctx.seed, ctx.position, nb * fm.MX_BLOCK, desc.cols)
    codes, scales, flags = quantize_matrix(desc.fmt, source, desc.axis, bool(desc.round), random)

    # a block is defined only when all of its source elements are
    if desc.axis == 0:
        padded = np.ones((desc.rows, nb * fm.MX_BLOCK), dtype=bool)
        padded[:, : desc.cols] = defined
    else:
        padded = np.ones((nb * fm.MX_BLOCK, desc.cols), dtype=bool)
        padded[: desc.rows] = defined
        padded = padded.T
    block_defined = padded.reshape(element_rows, nb, fm.MX_BLOCK).all(axis=-1)
    if undefined_result(desc):
        block_defined[:] = False

    row_bytes = nb * block_bytes(desc.fmt)
    for r in range(element_rows):
        data = fm.pack_elements(desc.fmt, codes[r])
        byte_defined = np.repeat(block_defined[r], block_bytes(desc.fmt))
        ctx.spm.write(desc.dst_addr + r * desc.dst_pitch, data[:row_bytes], byte_defined)
        ctx.spm.write(desc.scale_addr + r * desc.scale_pitch, scales[r].astype(np.uint8).tobytes(), block_defined[r])
    return apply_flag_mode(flags, desc.flag_mode)

"""CONV and DWCONV: implicit im2col over an NHWC input"""

import numpy as np

from . import formats as fm
from . import gemm, pe, sparse
from .errors import ERR_ALIGN, ERR_FIELD, ERR_FORMAT, ERR_RESERVED, ERR_TRAINING, DescriptorError, ExecutionError
from .footprint import Footprint

# Scale given to the zero blocks of taps outside the input, which are never read
PAD_SCALE = 0x00


def _depthwise(desc, ctx):
    return desc.opcode == ctx.opcodes.OP_DWCONV


def channel_blocks(desc):
    """Blocks of 32 channels that one pixel or tap holds."""
    return -(-desc.c_in // fm.MX_BLOCK)


def read_bytes(fmt, desc):
    """Bytes a lane reads for one pixel or tap: whole words up to the last block."""
    return 32 * -(-(channel_blocks(desc) * fm.MX_BLOCK * fm.element_bits(fmt) // 8) // 32)


def taps(desc):
    return (desc.kernel_h_m1 + 1) * (desc.kernel_w_m1 + 1)


def output_channels(desc, ctx):
    return desc.c_in if _depthwise(desc, ctx) else desc.c_out


def source_pixels(desc):
    """Input pixel index of every (output pixel, tap), -1 outside the input."""
    stride = desc.stride_m1 + 1
    kernel_h, kernel_w = desc.kernel_h_m1 + 1, desc.kernel_w_m1 + 1
    oy, ox = np.divmod(np.arange(desc.out_h * desc.out_w), desc.out_w)
    ky, kx = np.divmod(np.arange(kernel_h * kernel_w), kernel_w)
    y = oy[:, None] * stride - desc.pad + ky[None, :]
    x = ox[:, None] * stride - desc.pad + kx[None, :]
    inside = (y >= 0) & (y < desc.in_h) & (x >= 0) & (x < desc.in_w)
    return np.where(inside, y * desc.in_w + x, -1)


def _rows(addr, pitch, indices, nbytes):
    return [(addr + int(i) * pitch, addr + int(i) * pitch + nbytes) for i in indices]


def sparse_blocks(desc):
    """Compressed blocks of a sparse weight row: every tap's channel blocks."""
    return taps(desc) * channel_blocks(desc)


def read_ranges(desc, ctx):
    """Scratchpad ranges read: the pixels some output uses, the weights and their scales."""
    used = np.unique(source_pixels(desc))
    used = used[used >= 0]
    nb = channel_blocks(desc)
    reads = _rows(desc.ifm_addr, desc.pixel_pitch, used, read_bytes(desc.fmt_a, desc))
    if desc.fmt_a != fm.FMT_BF16:
        reads += _rows(desc.ifm_scale_addr, desc.ifm_scale_pitch, used, nb)
    weight_bytes = read_bytes(desc.fmt_b, desc)
    if _depthwise(desc, ctx):
        reads += _rows(desc.w_addr, desc.w_pitch, range(taps(desc)), weight_bytes)
        if desc.fmt_b != fm.FMT_BF16:
            reads += _rows(desc.w_scale_addr, desc.w_scale_pitch, range(taps(desc)), nb)
    elif desc.sparse:
        blocks = sparse_blocks(desc)
        reads += _rows(desc.w_addr, desc.w_pitch, range(desc.c_out), sparse.row_read_bytes(desc.fmt_b, blocks))
        reads += _rows(desc.w_scale_addr, desc.w_scale_pitch, range(desc.c_out), blocks)
        reads += _rows(desc.idx_addr, desc.idx_pitch, range(desc.c_out), sparse.index_row_bytes(blocks))
    else:
        reads += _rows(desc.w_addr, desc.w_pitch, range(desc.c_out), taps(desc) * weight_bytes)
        if desc.fmt_b != fm.FMT_BF16:
            reads += _rows(desc.w_scale_addr, desc.w_scale_pitch, range(desc.c_out), taps(desc) * nb)
    return reads


def result_ranges(desc, ctx, base=None):
    base = desc.out_addr if base is None else base
    return _rows(base, desc.out_pitch, range(desc.out_h * desc.out_w), 4 * output_channels(desc, ctx))


def check(desc, ctx):
    if desc.reserved_nonzero():
        raise DescriptorError(ERR_RESERVED, "reserved field")
    if not ctx.training and (desc.out_kind or fm.FMT_BF16 in (desc.fmt_a, desc.fmt_b)):
        raise DescriptorError(ERR_TRAINING, "out=mem or BF16")
    if desc.fmt_a >= fm.FMT_FP32 or desc.fmt_b >= fm.FMT_FP32 or not pe.legal_pair(desc.fmt_a, desc.fmt_b):
        raise DescriptorError(ERR_FORMAT, "format pair")
    if desc.sparse and fm.FMT_BF16 in (desc.fmt_a, desc.fmt_b):
        raise DescriptorError(ERR_FORMAT, "sparse with BF16")
    if desc.sparse and _depthwise(desc, ctx):
        raise DescriptorError(ERR_FIELD, "sparse DWCONV")
    if desc.stride_m1 > 3:
        raise DescriptorError(ERR_FIELD, "stride above 4")
    if desc.kernel_h_m1 > 6 or desc.kernel_w_m1 > 6:
        raise DescriptorError(ERR_FIELD, "kernel above 7x7")
    if 0 in (desc.c_in, desc.c_out, desc.in_h, desc.in_w, desc.out_h, desc.out_w):
        raise DescriptorError(ERR_FIELD, "empty dimension")
    if _depthwise(desc, ctx) and desc.c_out != desc.c_in:
        raise DescriptorError(ERR_FIELD, "depthwise c_out differs from c_in")
    if desc.out_h * desc.out_w > 1 and desc.out_pitch < 4 * output_channels(desc, ctx):
        raise DescriptorError(ERR_FIELD, "result rows overlap")
    if desc.sparse and desc.c_out > 1 and desc.w_pitch < sparse.row_bytes(desc.fmt_b, sparse_blocks(desc)):
        raise DescriptorError(ERR_FIELD, "w_pitch below the compressed row")
    ranges = read_ranges(desc, ctx)
    if desc.out_kind == 0 or desc.acc:
        ranges += result_ranges(desc, ctx)
    if any(hi > ctx.spm_bytes for _, hi in ranges):
        raise DescriptorError(ERR_FIELD, "range past the scratchpad")
    if desc.out_kind and result_ranges(desc, ctx, desc.out_mem_addr)[-1][1] > gemm.MEM_LIMIT:
        raise DescriptorError(ERR_FIELD, "result past 2^64")
    for value in (desc.ifm_addr, desc.w_addr, desc.out_addr, desc.pixel_pitch, desc.w_pitch, desc.out_pitch):
        if value % 32:
            raise DescriptorError(ERR_ALIGN, "address or pitch not a multiple of 32")
    if desc.out_kind and desc.out_mem_addr % 32:
        raise DescriptorError(ERR_ALIGN, "out_mem_addr not a multiple of 32")
    if desc.sparse and (desc.idx_addr % 32 or desc.idx_pitch % 32):
        raise DescriptorError(ERR_ALIGN, "idx_addr or idx_pitch not a multiple of 32")


def footprint(desc, ctx):
    reads = read_ranges(desc, ctx)
    if desc.acc:
        reads += result_ranges(desc, ctx)
    if desc.out_kind:
        return Footprint(spm_read=reads, mem_write=result_ranges(desc, ctx, desc.out_mem_addr))
    return Footprint(spm_read=reads, spm_write=result_ranges(desc, ctx))


def faults(desc, ctx):
    """(error code, fault address) of the first failing result burst in store order.

    Every channel tile of a stripe of output pixels is stored before the
    next stripe, as a GEMM with a panel of one stripe.
    """
    if not desc.out_kind:
        return []
    order = gemm.tile_rows(desc.out_h * desc.out_w, output_channels(desc, ctx), 1, ctx.array_rows, ctx.array_cols)
    return gemm.store_faults(ctx, desc.out_mem_addr, desc.out_pitch, order)


def undefined_result(desc, ctx):
    """True when the result overlaps a range the descriptor reads, as for GEMM."""
    if desc.out_kind:
        return False
    result = result_ranges(desc, ctx)
    low, high = min(lo for lo, _ in result), max(hi for _, hi in result)
    return any(lo < high and low < hi for lo, hi in read_ranges(desc, ctx))


def _read_blocks(spm, fmt, addr, pitch, scale_addr, scale_pitch, rows, desc, element_defined):
    """Codes (rows, blocks * 32) with channels past c_in zeroed, scales and defined flags.

    rows lists the row numbers to read. element_defined gives one flag per
    channel instead of one per row.
    """
    count = len(rows)
    nb = channel_blocks(desc)
    channels = nb * fm.MX_BLOCK
    nbytes = channels * fm.element_bits(fmt) // 8
    codes = np.zeros((count, channels), dtype=np.int64)
    scales = np.full((count, nb), PAD_SCALE, dtype=np.int64)
    defined = np.ones((count, channels), dtype=bool)
    bits = fm.element_bits(fmt)
    first_byte = np.arange(channels) * bits // 8
    last_byte = (np.arange(channels) * bits + bits - 1) // 8
    for row, number in enumerate(rows):
        start = addr + int(number) * pitch
        codes[row] = fm.unpack_elements(fmt, spm.read(start, nbytes), channels)
        byte_defined = spm.defined_mask(start, nbytes)
        defined[row] = byte_defined[first_byte] & byte_defined[last_byte]
        if fmt != fm.FMT_BF16:
            scale_start = scale_addr + int(number) * scale_pitch
            scales[row] = np.frombuffer(spm.read(scale_start, nb), dtype=np.uint8)
            defined[row] &= np.repeat(spm.defined_mask(scale_start, nb), fm.MX_BLOCK)
    codes[:, desc.c_in :] = 0
    defined[:, desc.c_in :] = True
    if not element_defined:
        defined = np.repeat(defined.all(axis=1, keepdims=True), channels, axis=1)
    return codes, scales, defined


def _initial(desc, ctx, channels):
    pixels = desc.out_h * desc.out_w
    init = np.zeros((pixels, channels), dtype=np.uint32)
    defined = np.ones((pixels, channels), dtype=bool)
    for row in range(pixels):
        start = desc.out_addr + row * desc.out_pitch
        init[row] = np.frombuffer(ctx.spm.read(start, 4 * channels), dtype=np.uint32)
        defined[row] = ctx.spm.defined_mask(start, 4 * channels).reshape(channels, 4).all(axis=1)
    return init, defined


def execute(desc, ctx):
    depthwise = _depthwise(desc, ctx)
    nb = channel_blocks(desc)
    source = source_pixels(desc)
    used = np.unique(source[source >= 0])
    a_codes, a_scales, a_defined = _read_blocks(
        ctx.spm, desc.fmt_a, desc.ifm_addr, desc.pixel_pitch, desc.ifm_scale_addr, desc.ifm_scale_pitch, used, desc, depthwise
    )

    # Add a zero pixel for taps outside the input
    a_codes = np.vstack([a_codes, np.zeros((1, a_codes.shape[1]), dtype=np.int64)])
    a_scales = np.vstack([a_scales, np.full((1, nb), PAD_SCALE, dtype=np.int64)])
    a_defined = np.vstack([a_defined, np.ones((1, a_defined.shape[1]), dtype=bool)])
    lookup = np.full(desc.in_h * desc.in_w + 1, used.size)
    lookup[used] = np.arange(used.size)
    gather = lookup[source]

    if depthwise:
        result, defined = _depthwise_result(desc, ctx, a_codes, a_scales, a_defined, gather)
    else:
        result, defined = _conv_result(desc, ctx, a_codes, a_scales, a_defined, gather)
    if undefined_result(desc, ctx):
        defined[:] = False

    found = faults(desc, ctx)
    if found:
        raise ExecutionError(found)
    for row in range(result.shape[0]):
        data = result[row].astype("<u4").tobytes()
        mask = np.repeat(defined[row], 4)
        if desc.out_kind:
            ctx.mem.write(desc.out_mem_addr + row * desc.out_pitch, data, mask)
        else:
            ctx.spm.write(desc.out_addr + row * desc.out_pitch, data, mask)
    return 0


def _read_weights(desc, ctx):
    """Weight codes (c_out, taps * blocks * 32), scales and a defined flag per output channel."""
    count = taps(desc)
    tap_bytes = read_bytes(desc.fmt_b, desc)
    nb = channel_blocks(desc)
    codes, scales, defined = [], [], []
    for channel in range(desc.c_out):
        addr = desc.w_addr + channel * desc.w_pitch
        scale_addr = desc.w_scale_addr + channel * desc.w_scale_pitch
        row = _read_blocks(ctx.spm, desc.fmt_b, addr, tap_bytes, scale_addr, nb, range(count), desc, False)
        codes.append(row[0].ravel())
        scales.append(row[1].ravel())
        defined.append(row[2].all())
    return np.array(codes), np.array(scales), np.array(defined)


def _read_sparse_weights(desc, ctx):
    """Stored values (c_out, blocks * 16) with channels past c_in zeroed, index words, scales and a defined flag per row.

    A row is defined when every stored value of a group that starts below
    c_in is defined, with its index word and scale.
    """
    blocks = sparse_blocks(desc)
    values, words, scales, defined = gemm.read_sparse_rows(
        ctx.spm, desc.fmt_b, desc.w_addr, desc.w_pitch, desc.w_scale_addr, desc.w_scale_pitch, desc.idx_addr, desc.idx_pitch, desc.c_out, blocks
    )
    segment = channel_blocks(desc) * fm.MX_BLOCK
    values = np.where(sparse.keep_below(words, desc.c_in, segment), values, 0)
    slot = np.arange(values.shape[1])
    group_start = (fm.MX_BLOCK * (slot // sparse.STORED_PER_BLOCK) + sparse.GROUP * (slot % sparse.STORED_PER_BLOCK // 2)) % segment
    needed = group_start < desc.c_in
    return values, words, scales, (defined | ~needed).all(axis=1)


def _conv_result(desc, ctx, a_codes, a_scales, a_defined, gather):
    if desc.sparse:
        return _sparse_conv_result(desc, ctx, a_codes, a_scales, a_defined, gather)
    w_codes, w_scales, w_defined = _read_weights(desc, ctx)

    # Lay out K as taps, then the channel blocks of each tap
    a_rows = a_codes[gather].reshape(gather.shape[0], -1)
    a_row_defined = a_defined[gather].all(axis=(1, 2))
    a_row_scales = w_row_scales = None
    if desc.fmt_a != fm.FMT_BF16:
        a_row_scales = a_scales[gather].reshape(gather.shape[0], -1)
        w_row_scales = w_scales
    init, init_defined = _initial(desc, ctx, desc.c_out) if desc.acc else (None, True)
    result = gemm.compute(desc.fmt_a, desc.fmt_b, a_rows, w_codes, a_row_scales, w_row_scales, init)
    defined = a_row_defined[:, None] & w_defined[None, :] & init_defined
    return result, defined


def _sparse_conv_result(desc, ctx, a_codes, a_scales, a_defined, gather):
    w_values, w_words, w_scales, w_defined = _read_sparse_weights(desc, ctx)
    a_rows = a_codes[gather].reshape(gather.shape[0], -1)
    a_row_defined = a_defined[gather].all(axis=(1, 2))
    a_row_scales = a_scales[gather].reshape(gather.shape[0], -1)
    init, init_defined = _initial(desc, ctx, desc.c_out) if desc.acc else (None, True)
    result = gemm.compute_sparse(desc.fmt_a, desc.fmt_b, a_rows, w_values, w_words, a_row_scales, w_scales, init)
    defined = a_row_defined[:, None] & w_defined[None, :] & init_defined
    return result, defined


def _depthwise_result(desc, ctx, a_codes, a_scales, a_defined, gather):
    channels = desc.c_in
    count = taps(desc)
    w_codes, w_scales, w_defined = _read_blocks(
        ctx.spm, desc.fmt_b, desc.w_addr, desc.w_pitch, desc.w_scale_addr, desc.w_scale_pitch, range(count), desc, True
    )
    block = np.arange(channels) // fm.MX_BLOCK

    # Pair channel c of every tap's pixel with channel c of the tap's weights
    a = a_codes[gather][:, :, :channels].transpose(0, 2, 1)
    b = np.broadcast_to(w_codes[:, :channels].T, a.shape)
    a_block_scales = b_block_scales = None
    if desc.fmt_a != fm.FMT_BF16:
        a_block_scales = a_scales[gather][:, :, block].transpose(0, 2, 1)
        b_block_scales = np.broadcast_to(w_scales[:, block].T, a.shape)
    values = pe.depthwise_values(desc.fmt_a, desc.fmt_b, a, b, a_block_scales, b_block_scales)

    pixels = gather.shape[0]
    init, init_defined = _initial(desc, ctx, channels) if desc.acc else (None, True)
    start = None if init is None else init.reshape(-1)
    bits, _ = pe.accumulate(values.reshape(pixels * channels, count), start)
    defined = a_defined[gather][:, :, :channels].all(axis=1) & w_defined[:, :channels].all(axis=0)[None, :] & init_defined
    return bits.reshape(pixels, channels), defined

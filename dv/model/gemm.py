"""GEMM: operand layouts, K tail, acc=load and the result store"""

import numpy as np

from . import formats as fm
from . import pe
from . import sparse
from .errors import (
    ERR_ALIGN,
    ERR_FIELD,
    ERR_FORMAT,
    ERR_OUT_WR_DECERR,
    ERR_OUT_WR_SLVERR,
    ERR_RESERVED,
    ERR_TRAINING,
    DescriptorError,
    ExecutionError,
)
from .footprint import Footprint
from .memory import RESP_DECERR

# Largest number of element products evaluated in one pe.dot call
CHUNK_PRODUCTS = 1 << 21

MEM_LIMIT = 1 << 64


def block_bytes(fmt):
    """Bytes of one 32-element block, or of one 4-element group for BF16."""
    if fmt == fm.FMT_BF16:
        return 8
    return fm.MX_BLOCK * fm.element_bits(fmt) // 8


def blocks_per_row(fmt, k):
    if fmt == fm.FMT_BF16:
        return -(-k // 4)
    return -(-k // fm.MX_BLOCK)


def row_read_bytes(fmt, k):
    """Bytes a lane reads per operand row: whole 32-byte words up to the last block."""
    return 32 * -(-(blocks_per_row(fmt, k) * block_bytes(fmt)) // 32)


def padded_k(fmt, k):
    return blocks_per_row(fmt, k) * (4 if fmt == fm.FMT_BF16 else fm.MX_BLOCK)


def _rows(addr, pitch, count, nbytes):
    return [(addr + r * pitch, addr + r * pitch + nbytes) for r in range(count)]


def transposed_read_bytes(rows):
    """Bytes a lane reads per stored row of a transposed BF16 operand of rows elements."""
    return 32 * -(-2 * rows // 32)


def _operand(desc, side):
    """(format, address, pitch, scale address, scale pitch, rows, transposed) of A or B."""
    if side == "a":
        return desc.fmt_a, desc.a_addr, desc.a_pitch, desc.a_scale_addr, desc.a_scale_pitch, desc.m, bool(desc.trans_a)
    return desc.fmt_b, desc.b_addr, desc.b_pitch, desc.b_scale_addr, desc.b_scale_pitch, desc.n, bool(desc.trans_b)


def element_ranges(desc, side):
    """Scratchpad ranges read for the elements of A or B.

    A transposed operand is read as K stored rows of whole words up to the
    word that holds element M - 1 (N - 1 for B).
    """
    fmt, addr, pitch, _, _, rows, transposed = _operand(desc, side)
    if transposed:
        return _rows(addr, pitch, desc.k, transposed_read_bytes(rows))
    if side == "b" and desc.sparse:
        return _rows(addr, pitch, rows, sparse.row_read_bytes(fmt, blocks_per_row(fmt, desc.k)))
    return _rows(addr, pitch, rows, row_read_bytes(fmt, desc.k))


def scale_ranges(desc, side):
    fmt, _, _, scale_addr, scale_pitch, rows, _ = _operand(desc, side)
    if fmt == fm.FMT_BF16:
        return []
    return _rows(scale_addr, scale_pitch, rows, blocks_per_row(fmt, desc.k))


def index_ranges(desc):
    """Index rows of a sparse B, none when sparse is 0."""
    if not desc.sparse:
        return []
    return _rows(desc.idx_addr, desc.idx_pitch, desc.n, sparse.index_row_bytes(blocks_per_row(desc.fmt_b, desc.k)))


def operand_ranges(desc):
    """Scratchpad ranges read for A, B, their scales and the indices of a sparse B."""
    return element_ranges(desc, "a") + element_ranges(desc, "b") + scale_ranges(desc, "a") + scale_ranges(desc, "b") + index_ranges(desc)


def result_ranges(desc, base):
    return _rows(base, desc.out_pitch, desc.m, 4 * desc.n)


def check(desc, ctx):
    if desc.reserved_nonzero():
        raise DescriptorError(ERR_RESERVED, "reserved field")
    if not ctx.training and (desc.out_kind or desc.trans_a or desc.trans_b or fm.FMT_BF16 in (desc.fmt_a, desc.fmt_b)):
        raise DescriptorError(ERR_TRAINING, "out=mem, transpose or BF16")
    if desc.fmt_a >= fm.FMT_FP32 or desc.fmt_b >= fm.FMT_FP32 or not pe.legal_pair(desc.fmt_a, desc.fmt_b):
        raise DescriptorError(ERR_FORMAT, "format pair")
    if (desc.trans_a and desc.fmt_a != fm.FMT_BF16) or (desc.trans_b and desc.fmt_b != fm.FMT_BF16):
        raise DescriptorError(ERR_FORMAT, "transposed operand not BF16")
    if desc.sparse and (fm.FMT_BF16 in (desc.fmt_a, desc.fmt_b) or desc.trans_a or desc.trans_b):
        raise DescriptorError(ERR_FORMAT, "sparse with BF16 or a transposed operand")
    if desc.m == 0 or desc.n == 0 or desc.k == 0 or desc.panel == 0:
        raise DescriptorError(ERR_FIELD, "empty dimension or panel")
    if desc.m > 1 and desc.out_pitch < 4 * desc.n:
        raise DescriptorError(ERR_FIELD, "result rows overlap")
    if desc.sparse and desc.n > 1 and desc.b_pitch < sparse.row_bytes(desc.fmt_b, blocks_per_row(desc.fmt_b, desc.k)):
        raise DescriptorError(ERR_FIELD, "b_pitch below the compressed row")
    ranges = operand_ranges(desc)
    if desc.out_kind == 0 or desc.acc:
        ranges += result_ranges(desc, desc.out_addr)
    if any(hi > ctx.spm_bytes for _, hi in ranges):
        raise DescriptorError(ERR_FIELD, "range past the scratchpad")
    if desc.out_kind and result_ranges(desc, desc.out_mem_addr)[-1][1] > MEM_LIMIT:
        raise DescriptorError(ERR_FIELD, "result past 2^64")
    for value in (desc.a_addr, desc.b_addr, desc.out_addr, desc.a_pitch, desc.b_pitch, desc.out_pitch):
        if value % 32:
            raise DescriptorError(ERR_ALIGN, "address or pitch not a multiple of 32")
    if desc.out_kind and desc.out_mem_addr % 32:
        raise DescriptorError(ERR_ALIGN, "out_mem_addr not a multiple of 32")
    if desc.sparse and (desc.idx_addr % 32 or desc.idx_pitch % 32):
        raise DescriptorError(ERR_ALIGN, "idx_addr or idx_pitch not a multiple of 32")


def footprint(desc, ctx):
    reads = operand_ranges(desc)
    if desc.acc:
        reads += result_ranges(desc, desc.out_addr)
    if desc.out_kind:
        return Footprint(spm_read=reads, mem_write=result_ranges(desc, desc.out_mem_addr))
    return Footprint(spm_read=reads, spm_write=result_ranges(desc, desc.out_addr))


def undefined_result(desc):
    """True when C in the scratchpad overlaps an operand or scale range.

    The Array section does not order the reads of one GEMM against its own
    result writes, so the model leaves such a result undefined.
    """
    if desc.out_kind:
        return False
    bounds = lambda ranges: (min(lo for lo, _ in ranges), max(hi for _, hi in ranges))
    result = bounds(result_ranges(desc, desc.out_addr))
    reads = [element_ranges(desc, "a"), element_ranges(desc, "b"), scale_ranges(desc, "a"), scale_ranges(desc, "b"), index_ranges(desc)]
    return any(lo < result[1] and result[0] < hi for lo, hi in map(bounds, filter(None, reads)))


def read_operand(spm, fmt, addr, pitch, scale_addr, scale_pitch, rows, k):
    """Element codes (rows, padded K) with the K tail zeroed, scales and defined flags."""
    count = padded_k(fmt, k)
    nbytes = blocks_per_row(fmt, k) * block_bytes(fmt)
    used_bytes = -(-k * fm.element_bits(fmt) // 8)
    nb = blocks_per_row(fmt, k)
    codes = np.zeros((rows, count), dtype=np.int64)
    defined = np.ones(rows, dtype=bool)
    scales = None
    if fmt != fm.FMT_BF16:
        scales = np.zeros((rows, nb), dtype=np.int64)
    for row in range(rows):
        start = addr + row * pitch
        codes[row] = fm.unpack_elements(fmt, spm.read(start, nbytes), count)
        defined[row] = spm.defined_mask(start, used_bytes).all()
        if scales is not None:
            scale_start = scale_addr + row * scale_pitch
            scales[row] = np.frombuffer(spm.read(scale_start, nb), dtype=np.uint8)
            defined[row] &= spm.defined_mask(scale_start, nb).all()
    codes[:, k:] = 0
    return codes, scales, defined


def read_transposed(spm, addr, pitch, rows, k):
    """BF16 codes (rows, padded K) of an operand stored [K][rows], zero past K, and defined flags."""
    codes = np.zeros((rows, padded_k(fm.FMT_BF16, k)), dtype=np.int64)
    defined = np.ones(rows, dtype=bool)
    for step in range(k):
        start = addr + step * pitch
        codes[:, step] = np.frombuffer(spm.read(start, 2 * rows), dtype="<u2")
        defined &= spm.defined_mask(start, 2 * rows).reshape(rows, 2).all(axis=1)
    return codes, None, defined


def read_sparse_rows(spm, fmt, addr, pitch, scale_addr, scale_pitch, idx_addr, idx_pitch, rows, blocks):
    """Stored values (rows, blocks * 16), index words, scales and a defined flag per stored value.

    Nothing is zeroed here; the caller zeroes the stored values past K.
    """
    count = blocks * sparse.STORED_PER_BLOCK
    nbytes = sparse.row_bytes(fmt, blocks)
    bits = fm.element_bits(fmt)
    first_byte = np.arange(count) * bits // 8
    last_byte = (np.arange(count) * bits + bits - 1) // 8
    values = np.zeros((rows, count), dtype=np.int64)
    words = np.zeros((rows, blocks), dtype=np.int64)
    scales = np.zeros((rows, blocks), dtype=np.int64)
    defined = np.ones((rows, count), dtype=bool)
    index_bytes = sparse.index_row_bytes(blocks)
    for row in range(rows):
        start = addr + row * pitch
        values[row] = fm.unpack_elements(fmt, spm.read(start, nbytes), count)
        byte_defined = spm.defined_mask(start, nbytes)
        defined[row] = byte_defined[first_byte] & byte_defined[last_byte]
        index_start = idx_addr + row * idx_pitch
        words[row] = sparse.read_index_words(spm.read(index_start, index_bytes), blocks)
        defined[row] &= np.repeat(spm.defined_mask(index_start, index_bytes).reshape(blocks, -1).all(axis=1), sparse.STORED_PER_BLOCK)
        scale_start = scale_addr + row * scale_pitch
        scales[row] = np.frombuffer(spm.read(scale_start, blocks), dtype=np.uint8)
        defined[row] &= np.repeat(spm.defined_mask(scale_start, blocks), sparse.STORED_PER_BLOCK)
    return values, words, scales, defined


def read_sparse_b(spm, desc):
    """Stored values of a sparse B with those at or past K zeroed, index words, scales and defined flags.

    A row is defined when every stored value of a group that starts below K
    is defined, with its index word and scale.
    """
    blocks = blocks_per_row(desc.fmt_b, desc.k)
    values, words, scales, defined = read_sparse_rows(
        spm, desc.fmt_b, desc.b_addr, desc.b_pitch, desc.b_scale_addr, desc.b_scale_pitch, desc.idx_addr, desc.idx_pitch, desc.n, blocks
    )
    values = np.where(sparse.keep_below(words, desc.k), values, 0)
    slot = np.arange(values.shape[1])
    group_start = fm.MX_BLOCK * (slot // sparse.STORED_PER_BLOCK) + sparse.GROUP * (slot % sparse.STORED_PER_BLOCK // 2)
    needed = group_start < desc.k
    return values, words, scales, (defined | ~needed).all(axis=1)


def compute_sparse(fmt_a, fmt_b, a_codes, b_values, b_words, a_scales, b_scales, init=None):
    """C[m][n] FP32 bits of dense A rows against sparse B rows, in chunks of rows of A."""
    rows_a, k = a_codes.shape
    rows_b = b_values.shape[0]
    out = np.zeros((rows_a, rows_b), dtype=np.uint32)
    step = max(1, CHUNK_PRODUCTS // max(1, rows_b * k))
    for first in range(0, rows_a, step):
        last = min(rows_a, first + step)
        a = a_codes[first:last, None, :]
        sa = a_scales[first:last, None, :]
        start = None if init is None else init[first:last]
        out[first:last] = sparse.dot(fmt_a, fmt_b, a, b_values[None], b_words[None], sa, b_scales[None], start).bits
    return out


def read_side(spm, desc, side):
    """Codes, scales and defined flags of A or B, as the array feeds them."""
    fmt, addr, pitch, scale_addr, scale_pitch, rows, transposed = _operand(desc, side)
    if transposed:
        return read_transposed(spm, addr, pitch, rows, desc.k)
    return read_operand(spm, fmt, addr, pitch, scale_addr, scale_pitch, rows, desc.k)


def compute(fmt_a, fmt_b, a_codes, b_codes, a_scales, b_scales, init=None):
    """C[m][n] FP32 bits for every pair of A and B rows, in chunks of rows of A."""
    rows_a, k = a_codes.shape
    rows_b = b_codes.shape[0]
    out = np.zeros((rows_a, rows_b), dtype=np.uint32)
    step = max(1, CHUNK_PRODUCTS // max(1, rows_b * k))
    for first in range(0, rows_a, step):
        last = min(rows_a, first + step)
        a = np.broadcast_to(a_codes[first:last, None, :], (last - first, rows_b, k))
        b = np.broadcast_to(b_codes[None, :, :], (last - first, rows_b, k))
        sa = sb = None
        if a_scales is not None:
            sa = np.broadcast_to(a_scales[first:last, None, :], (last - first, rows_b, a_scales.shape[1]))
            sb = np.broadcast_to(b_scales[None, :, :], (last - first, rows_b, b_scales.shape[1]))
        start = None if init is None else init[first:last]
        out[first:last] = pe.dot(fmt_a, fmt_b, a, b, sa, sb, start).bits
    return out


def tile_rows(rows, cols, panel, array_rows, array_cols):
    """(row, first column, columns) of every row of every tile, in store order.

    The walk takes panels of stripes top to bottom, the column tiles of a
    panel left to right and the stripes of a panel top to bottom, and a tile
    stores its rows in order.
    """
    stripes = -(-rows // array_rows)
    order = []
    for first_stripe in range(0, stripes, panel):
        for first_col in range(0, cols, array_cols):
            count = min(array_cols, cols - first_col)
            for stripe in range(first_stripe, min(stripes, first_stripe + panel)):
                for row in range(stripe * array_rows, min(rows, (stripe + 1) * array_rows)):
                    order.append((row, first_col, count))
    return order


def store_faults(ctx, base, pitch, order):
    """(error code, burst address) of the first failing result burst in store order, [] if none.

    Each tile row is one single-beat burst whose address is its first byte.
    Where SLVERR and DECERR regions meet one beat, either response can come.
    """
    for row, first_col, count in order:
        lo = base + row * pitch + 4 * first_col
        resps = ctx.mem.burst_resps(lo, lo + 4 * count, write=True)
        if resps:
            return [(ERR_OUT_WR_DECERR if resp == RESP_DECERR else ERR_OUT_WR_SLVERR, lo) for resp in resps]
    return []


def faults(desc, ctx):
    """Every (error code, fault address) the out=mem result writes can report."""
    if not desc.out_kind:
        return []
    order = tile_rows(desc.m, desc.n, max(1, desc.panel), ctx.array_rows, ctx.array_cols)
    return store_faults(ctx, desc.out_mem_addr, desc.out_pitch, order)


def execute(desc, ctx):
    a_codes, a_scales, a_defined = read_side(ctx.spm, desc, "a")
    if desc.sparse:
        b_values, b_words, b_scales, b_defined = read_sparse_b(ctx.spm, desc)
    else:
        b_codes, b_scales, b_defined = read_side(ctx.spm, desc, "b")
    defined = a_defined[:, None] & b_defined[None, :]

    init = None
    if desc.acc:
        init = np.zeros((desc.m, desc.n), dtype=np.uint32)
        for row in range(desc.m):
            start = desc.out_addr + row * desc.out_pitch
            init[row] = np.frombuffer(ctx.spm.read(start, 4 * desc.n), dtype=np.uint32)
            defined[row] &= ctx.spm.defined_mask(start, 4 * desc.n).reshape(desc.n, 4).all(axis=1)

    if desc.sparse:
        result = compute_sparse(desc.fmt_a, desc.fmt_b, a_codes, b_values, b_words, a_scales, b_scales, init)
    else:
        result = compute(desc.fmt_a, desc.fmt_b, a_codes, b_codes, a_scales, b_scales, init)
    if undefined_result(desc):
        defined[:] = False

    found = faults(desc, ctx)
    if found:
        raise ExecutionError(found)
    for row in range(desc.m):
        data = result[row].astype("<u4").tobytes()
        mask = np.repeat(defined[row], 4)
        if desc.out_kind:
            ctx.mem.write(desc.out_mem_addr + row * desc.out_pitch, data, mask)
        else:
            ctx.spm.write(desc.out_addr + row * desc.out_pitch, data, mask)
    return 0


def pack_operand(fmt, codes, pitch):
    """Bytes of an operand tensor: rows of packed blocks, pitch bytes apart.

    codes has shape (rows, padded K). The gap between rows is zero.
    """
    codes = np.asarray(codes)
    rows, count = codes.shape
    row_bytes = fm.packed_bytes(fmt, count)
    if rows > 1 and pitch < row_bytes:
        raise ValueError("pitch below the row size")
    out = bytearray(pitch * (rows - 1) + row_bytes)
    for row in range(rows):
        out[row * pitch : row * pitch + row_bytes] = fm.pack_elements(fmt, codes[row])
    return bytes(out)


def pack_scales(scales, pitch):
    """Bytes of a scale tensor of shape (rows, blocks), pitch bytes apart."""
    scales = np.asarray(scales, dtype=np.uint8)
    rows, blocks = scales.shape
    out = bytearray(pitch * (rows - 1) + blocks)
    for row in range(rows):
        out[row * pitch : row * pitch + blocks] = scales[row].tobytes()
    return bytes(out)

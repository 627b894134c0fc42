"""2:4 sparse B operands: compressed rows, indices and sparse blocks"""

from dataclasses import dataclass

import numpy as np

from . import formats as fm
from . import pe

GROUP = 4
STORED_PER_BLOCK = 16
INDEX_BYTES_PER_BLOCK = 4
INDEX_BITS = 2


def block_bytes(fmt):
    """Bytes of one compressed block: 16 stored values packed as dense elements."""
    return STORED_PER_BLOCK * fm.element_bits(fmt) // 8


def row_bytes(fmt, blocks):
    return blocks * block_bytes(fmt)


def row_read_bytes(fmt, blocks):
    """Bytes a lane reads per compressed row: whole 32-byte words up to the last block."""
    return 32 * -(-row_bytes(fmt, blocks) // 32)


def index_row_bytes(blocks):
    return INDEX_BYTES_PER_BLOCK * blocks


# Indices


def unpack_indices(words):
    """Index of every stored value, shape (..., blocks, 16), from index words of shape (..., blocks)."""
    words = np.asarray(words, dtype=np.int64)
    return (words[..., None] >> (INDEX_BITS * np.arange(STORED_PER_BLOCK))) & (GROUP - 1)


def pack_indices(indices):
    """Index words (..., blocks) from indices of shape (..., blocks, 16)."""
    indices = np.asarray(indices, dtype=np.int64)
    return (indices << (INDEX_BITS * np.arange(STORED_PER_BLOCK))).sum(axis=-1)


def positions(words):
    """Position within the row that every stored value multiplies, shape (..., blocks * 16)."""
    indices = unpack_indices(words)
    blocks = indices.shape[-2]
    base = fm.MX_BLOCK * np.arange(blocks)[:, None] + GROUP * (np.arange(STORED_PER_BLOCK) // 2)
    return (base + indices).reshape(indices.shape[:-2] + (blocks * STORED_PER_BLOCK,))


def unselected(words):
    """True at every position of (..., blocks * 32) that no stored value of its group selects."""
    words = np.asarray(words, dtype=np.int64)
    where = positions(words)
    selected = np.zeros(where.shape[:-1] + (words.shape[-1] * fm.MX_BLOCK,), dtype=bool)
    np.put_along_axis(selected, where, True, axis=-1)
    return ~selected


def equal_indices(words):
    """True for every group whose two indices are equal, shape (..., blocks, 8)."""
    indices = unpack_indices(words)
    return indices[..., 0::2] == indices[..., 1::2]


def index_bytes(words):
    """Little-endian bytes of index rows of shape (..., blocks)."""
    return np.asarray(words, dtype="<u4").tobytes()


def read_index_words(data, blocks):
    return np.frombuffer(bytes(data), dtype="<u4", count=blocks).astype(np.int64)


# Compression


def is_zero(fmt, codes):
    """True for +0 and -0 element codes."""
    _, significand, _, nan, inf = fm.decompose(fmt, codes)
    return (significand == 0) & ~nan & ~inf


@dataclass
class SparseOperand:
    """A compressed B: stored value codes (rows, blocks * 16), index words (rows, blocks) and scales (rows, blocks)."""

    values: np.ndarray
    words: np.ndarray
    scales: np.ndarray


def compress(fmt, dense):
    """Stored values and index words of dense element codes of shape (..., blocks * 32).

    The nonzero elements of a group are stored in position order. A group with
    fewer than two fills its other slots with +0 at its lowest free positions,
    so the two indices of a group always differ. A group with more than two
    nonzero elements (NaN and Inf count as nonzero) raises ValueError.
    """
    dense = np.asarray(dense, dtype=np.int64)
    if dense.shape[-1] % fm.MX_BLOCK:
        raise ValueError("rows must hold whole blocks")
    groups = dense.reshape(dense.shape[:-1] + (-1, GROUP))
    nonzero = ~is_zero(fmt, groups)
    if (nonzero.sum(axis=-1) > 2).any():
        raise ValueError("a group holds more than two nonzero elements")

    # Take the nonzero positions first, then the lowest zero positions
    order = np.argsort(~nonzero, axis=-1, kind="stable")[..., :2]
    values = np.where(np.take_along_axis(nonzero, order, axis=-1), np.take_along_axis(groups, order, axis=-1), 0)
    blocks = dense.shape[-1] // fm.MX_BLOCK
    words = pack_indices(order.reshape(dense.shape[:-1] + (blocks, STORED_PER_BLOCK)))
    return values.reshape(dense.shape[:-1] + (blocks * STORED_PER_BLOCK,)), words


def compress_operand(fmt, dense, scales):
    """SparseOperand of dense codes (rows, blocks * 32) with their scales (rows, blocks)."""
    values, words = compress(fmt, dense)
    return SparseOperand(values=values, words=words, scales=np.asarray(scales, dtype=np.int64))


def compress_conv_weights(fmt, dense, scales):
    """SparseOperand of sparse CONV weight rows.

    dense has shape (c_out, taps, C) and scales (c_out, taps, ceil(C / 32)).
    Channels are padded with zeros to whole blocks, and every tap's
    compressed blocks follow each other in tap order.
    """
    dense = np.asarray(dense, dtype=np.int64)
    c_out, taps, channels = dense.shape
    blocks = -(-channels // fm.MX_BLOCK)
    padded = np.zeros((c_out, taps, blocks * fm.MX_BLOCK), dtype=np.int64)
    padded[:, :, :channels] = dense
    values, words = compress(fmt, padded.reshape(c_out, -1))
    return SparseOperand(values=values, words=words, scales=np.asarray(scales, dtype=np.int64).reshape(c_out, -1))


def decompress(values, words):
    """Dense codes (..., blocks * 32) of stored values: each at its position, +0 elsewhere.

    Equal indices in a group have no dense form and raise ValueError.
    """
    words = np.asarray(words, dtype=np.int64)
    if equal_indices(words).any():
        raise ValueError("a group has two equal indices")
    dense = np.zeros(words.shape[:-1] + (words.shape[-1] * fm.MX_BLOCK,), dtype=np.int64)
    np.put_along_axis(dense, positions(words), np.asarray(values, dtype=np.int64), axis=-1)
    return dense


def pack_rows(fmt, values, pitch):
    """Bytes of compressed rows of stored value codes (rows, blocks * 16), pitch bytes apart."""
    values = np.asarray(values)
    rows, count = values.shape
    size = fm.packed_bytes(fmt, count)
    if rows > 1 and pitch < size:
        raise ValueError("pitch below the compressed row")
    out = bytearray(pitch * (rows - 1) + size)
    for row in range(rows):
        out[row * pitch : row * pitch + size] = fm.pack_elements(fmt, values[row])
    return bytes(out)


def pack_index_rows(words, pitch):
    """Bytes of index rows (rows, blocks), pitch bytes apart."""
    words = np.asarray(words)
    rows, blocks = words.shape
    size = index_row_bytes(blocks)
    if rows > 1 and 0 < pitch < size:
        raise ValueError("pitch below the index row")
    out = bytearray(pitch * (rows - 1) + size)
    for row in range(rows):
        out[row * pitch : row * pitch + size] = index_bytes(words[row])
    return bytes(out)


# Arithmetic


def keep_below(words, limit, segment=None):
    """True for every stored value whose position is below limit.

    With segment, the position is taken modulo segment, as a CONV compares
    the channel within its tap with C.
    """
    where = positions(words)
    if segment is not None:
        where = where % segment
    return where < limit


def block_values(fmt_a, fmt_b, a_codes, values, words, a_scales, b_scales):
    """Exact value of every sparse block, as float64 (NaN and infinities included).

    a_codes has shape (..., blocks * 32) with the elements past K already
    zero, values (..., blocks * 16) the stored values with those past K
    already zero, words and the scales (..., blocks). The leading dimensions
    broadcast against each other.
    """
    a_codes = np.asarray(a_codes, dtype=np.int64)
    values = np.asarray(values, dtype=np.int64)
    words = np.asarray(words, dtype=np.int64)
    lead = np.broadcast_shapes(a_codes.shape[:-1], values.shape[:-1], words.shape[:-1])
    a_codes = np.broadcast_to(a_codes, lead + a_codes.shape[-1:])
    words = np.broadcast_to(words, lead + words.shape[-1:])
    where = positions(words)
    selected = np.take_along_axis(a_codes, where, axis=-1)
    selected, values = np.broadcast_arrays(selected, values)
    blocks = pe.block_values(fmt_a, fmt_b, selected, values, a_scales, b_scales, size=STORED_PER_BLOCK)

    # Treat an unselected NaN or Inf A element as NaN or Inf times a zero weight
    _, _, _, nan, inf = fm.decompose(fmt_a, a_codes)
    special = (nan | inf) & unselected(words)
    special = special.reshape(special.shape[:-1] + (-1, fm.MX_BLOCK)).any(axis=-1)
    return np.where(special, np.nan, blocks)


def dot(fmt_a, fmt_b, a_codes, values, words, a_scales, b_scales, init=None):
    """FP32 result of sparse dot products, bit-exact, as pe.dot gives dense ones."""
    blocks = block_values(fmt_a, fmt_b, a_codes, values, words, a_scales, b_scales)
    bits, phases = pe.accumulate(blocks, init)
    return pe.DotResult(bits=bits, phases=phases, blocks=blocks)

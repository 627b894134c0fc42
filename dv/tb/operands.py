"""GEMM operands and result checks"""

from dataclasses import dataclass

import numpy as np

from checks import accuracy
from model import formats as fm
from model import gemm as model_gemm
from model import quant
from model import sparse as model_sparse


def block_bytes(fmt):
    return model_gemm.block_bytes(fmt)


def row_bytes(fmt, k):
    """Bytes the array reads per operand row, a multiple of 32."""
    return model_gemm.row_read_bytes(fmt, k)


@dataclass
class Operand:
    """One MX operand: codes with garbage past K, clean codes, scales and values."""

    fmt: int
    rows: int
    k: int
    codes: np.ndarray
    clean: np.ndarray
    scales: np.ndarray
    pitch: int

    @property
    def blocks(self):
        return self.scales.shape[1]

    def element_bytes(self):
        return model_gemm.pack_operand(self.fmt, self.codes, self.pitch)

    def scale_bytes(self):
        return model_gemm.pack_scales(self.scales, self.blocks)

    def values(self, first_block=0, blocks=None):
        """Dequantized elements, zero past K, for a range of blocks."""
        blocks = self.blocks - first_block if blocks is None else blocks
        lo, hi = first_block * fm.MX_BLOCK, (first_block + blocks) * fm.MX_BLOCK
        elements = fm.decode_elements(self.fmt, self.clean[:, lo:hi])
        scales = fm.decode_scales(self.scales[:, first_block : first_block + blocks])
        return elements * np.repeat(scales, fm.MX_BLOCK, axis=1)


def make_operand(rng, fmt, rows, k, spread=1.0, scale_bias=0):
    """Quantize Gaussian values to fmt, then fill the K tail with random codes.

    The array must replace elements at and past K by zero whatever the
    scratchpad holds, so the tail carries random codes.
    """
    values = rng.standard_normal((rows, k)).astype(np.float32) * np.float32(spread)
    codes, scales, _ = quant.quantize_matrix(fmt, values)
    scales = np.clip(scales.astype(np.int64) + scale_bias, 0, 254)
    clean = codes.copy()
    bits = fm.element_bits(fmt)
    tail = rng.integers(0, 1 << bits, size=codes[:, k:].shape)
    codes[:, k:] = tail
    pitch = row_bytes(fmt, k)
    return Operand(fmt, rows, k, codes, clean, scales, pitch)


def make_sparse_operand(rng, fmt, rows, k):
    """A 2:4 B: Gaussian values with two random positions of every group of four kept, quantized to fmt.

    Returns the dense operand and its compression by the model. K must be a
    multiple of 32, and a kept value that quantizes to zero leaves its group
    with one nonzero element.
    """
    if k % fm.MX_BLOCK:
        raise ValueError("a 2:4 operand here holds whole blocks")
    values = rng.standard_normal((rows, k)).astype(np.float32)
    order = np.argsort(rng.random((rows, k // model_sparse.GROUP, model_sparse.GROUP)), axis=-1)
    kept = np.zeros(order.shape, dtype=bool)
    np.put_along_axis(kept, order[..., :2], True, axis=-1)
    values = np.where(kept.reshape(rows, k), values, np.float32(0))
    codes, scales, _ = quant.quantize_matrix(fmt, values)

    # Write every zero as +0, because compression stores a zero of a group as +0
    codes = np.where(model_sparse.is_zero(fmt, codes), 0, codes).astype(np.int64)
    dense = Operand(fmt, rows, k, codes, codes.copy(), scales.astype(np.int64), row_bytes(fmt, k))
    return dense, model_sparse.compress_operand(fmt, dense.clean, dense.scales)


def result_values(data, rows, cols, pitch):
    """FP32 results of a C tensor read back from memory, as float32."""
    out = np.zeros((rows, cols), dtype=np.float32)
    for row in range(rows):
        words = np.frombuffer(data[row * pitch : row * pitch + 4 * cols], dtype="<u4")
        out[row] = words.view(np.float32)
    return out


def check_bound(a, b, result, first_block=0, blocks=None, init=None, sparse=False):
    """Every output against the float64 bound, with the sparse block term when B was compressed; returns (failures, checked)."""
    a_values = a.values(first_block, blocks)
    b_values = b.values(first_block, blocks)
    m, n = result.shape
    pairs_a = np.repeat(a_values, n, axis=0)
    pairs_b = np.tile(b_values, (m, 1))
    init_flat = None if init is None else np.asarray(init, dtype=np.float64).reshape(-1)
    return accuracy.check(a.fmt, b.fmt, result.reshape(-1), pairs_a, pairs_b, init_flat, sparse=sparse)

"""VQ engine unit tests: QUANT and VEC against the reference model, ml-dtypes and SciPy."""

import os

import cocotb
import ml_dtypes
from cocotb.triggers import ReadOnly, RisingEdge
import numpy as np

from checks import gelu as gelu_check
from checks import softmax as softmax_check
from model import encode as enc
from model import vec as model_vec
from model.errors import ERR_FP_TRAP, TrapError
from vq_bench import Bench, apply_model, fill_fp32, written_bytes

TRAINING = int(os.environ.get("VQ_TRAINING", "0"))

FORMATS = {0: "MXINT8", 1: "E5M2", 2: "E4M3", 3: "E3M2", 4: "E2M3", 5: "E2M1"}
BLOCK_BYTES = {0: 32, 1: 32, 2: 32, 3: 24, 4: 24, 5: 16}
ELEM_BITS = {0: 8, 1: 8, 2: 8, 3: 6, 4: 6, 5: 4}
EMAX = {0: 0, 1: 15, 2: 8, 3: 4, 4: 2, 5: 2}
ML_TYPES = {1: ml_dtypes.float8_e5m2, 2: ml_dtypes.float8_e4m3fn, 3: ml_dtypes.float6_e3m2fn,
            4: ml_dtypes.float6_e2m3fn, 5: ml_dtypes.float4_e2m1fn}


def log(dut, text):
    dut._log.info(text)


# Source data


def quant_source(rng, rows, cols, specials=True):
    """FP32 matrix whose blocks cover the corner cases of the scale choice and conversion."""
    nb = -(-cols // 32)
    data = np.zeros((rows, nb * 32), dtype=np.float32)
    for r in range(rows):
        for b in range(nb):
            kind = rng.integers(0, 12)
            if not specials and kind in (3, 4):
                kind = 11
            block = rng.standard_normal(32)
            if kind == 0:
                block[:] = 0.0
                block[rng.integers(0, 32, 4)] = -0.0
            elif kind == 1:
                block = block * 2.0**-140
            elif kind == 2:
                block = block * 2.0**126 * 1.5
                block[rng.integers(0, 32)] = np.float32(3.4e38)
            elif kind == 3:
                block[rng.integers(0, 32)] = np.nan
            elif kind == 4:
                block[rng.integers(0, 32)] = np.inf * rng.choice([-1, 1])
            elif kind == 5:
                # values just under the next power of two, which saturate
                block = np.ldexp(1.0 - 2.0**-rng.integers(4, 12, 32), rng.integers(-4, 4))
                block *= rng.choice([-1, 1], 32)
            elif kind == 6:
                block = block * 2.0**-120
            elif kind == 7:
                block = np.ldexp(rng.choice([1.0, 1.5, 1.25, 1.75], 32), rng.integers(-20, 2, 32))
            else:
                block = block * 2.0 ** rng.integers(-30, 30)
            data[r, b * 32:(b + 1) * 32] = block.astype(np.float32)
    return data[:, :cols]


def special_values(rng, shape):
    """FP32 values with zeros, subnormals, infinities, NaNs of any payload and huge values."""
    values = (rng.standard_normal(shape) * 2.0 ** rng.integers(-8, 8, shape)).astype(np.float32)
    bits = values.view(np.uint32)
    pick = rng.random(shape)
    bits[pick < 0.03] = 0x7F800000
    bits[(pick >= 0.03) & (pick < 0.06)] = 0xFF800000
    nan = (pick >= 0.06) & (pick < 0.09)
    bits[nan] = 0x7F800001 | rng.integers(0, 1 << 22, nan.sum()).astype(np.uint32) | \
        (rng.integers(0, 2, nan.sum()).astype(np.uint32) << 31)
    zero = (pick >= 0.09) & (pick < 0.12)
    bits[zero] = rng.integers(0, 2, zero.sum()).astype(np.uint32) << 31
    sub = (pick >= 0.12) & (pick < 0.18)
    bits[sub] = rng.integers(1, 1 << 23, sub.sum()).astype(np.uint32) | \
        (rng.integers(0, 2, sub.sum()).astype(np.uint32) << 31)
    big = (pick >= 0.18) & (pick < 0.22)
    bits[big] = rng.integers(0x7E000000, 0x7F7FFFFF, big.sum()).astype(np.uint32) | \
        (rng.integers(0, 2, big.sum()).astype(np.uint32) << 31)
    tiny = (pick >= 0.22) & (pick < 0.26)
    bits[tiny] = rng.integers(0x00800000, 0x0A000000, tiny.sum()).astype(np.uint32)
    return bits.view(np.float32)


# Independent QUANT checks with ml-dtypes


def unpack_codes(data, width, count):
    value = int.from_bytes(bytes(data), "little")
    mask = (1 << width) - 1
    return [(value >> (i * width)) & mask for i in range(count)]


def check_quant_independent(spm, desc, source):
    """Check scales and elements of a QUANT from its definition, with ml-dtypes.

    For the column axis the source is transposed first, so that column c
    becomes element row c.
    """
    fmt = desc.fmt
    work = np.asarray(source).T if desc.axis == 1 else np.asarray(source)
    element_rows, count = work.shape
    nb = -(-count // 32)
    padded = np.zeros((element_rows, nb * 32), dtype=np.float64)
    padded[:, :count] = work
    failures = 0
    for r in range(element_rows):
        row = spm.read(desc.dst_addr + r * desc.dst_pitch, nb * BLOCK_BYTES[fmt])
        scales = spm.read(desc.scale_addr + r * desc.scale_pitch, nb)
        for b in range(nb):
            block = padded[r, b * 32:(b + 1) * 32]
            codes = unpack_codes(row[b * BLOCK_BYTES[fmt]:(b + 1) * BLOCK_BYTES[fmt]],
                                 ELEM_BITS[fmt], 32)
            if not np.isfinite(block).all():
                want_scale, want = 0xFF, [0] * 32
            else:
                top = np.abs(block).max()
                exp = -127 if top == 0 else int(np.clip(np.frexp(top)[1] - 1 - EMAX[fmt], -127, 127))
                want_scale = exp + 127
                q = np.ldexp(block, -exp)
                if fmt == 0:
                    want = [int(v) & 0xFF for v in np.clip(np.rint(q * 64), -127, 127)]
                else:
                    limit = float(ml_dtypes.finfo(ML_TYPES[fmt]).max)
                    cast = np.clip(q, -limit, limit).astype(ML_TYPES[fmt])
                    want = [int(v) for v in cast.view(np.uint8)]
            if scales[b] != want_scale or codes != want:
                failures += 1
                if failures < 4:
                    raise AssertionError(
                        f"{FORMATS[fmt]} row {r} block {b}: scale {scales[b]:#x} want "
                        f"{want_scale:#x}, codes {codes} want {want}")
    return failures


# Running descriptors


async def run_and_compare(dut, bench, descs, training=False, seed=0):
    """Submit descriptors, run the model on a copy of the image, and compare after the drain."""
    model_spm = bench.spm.copy()
    expected = []
    for index, desc in enumerate(descs):
        flags, code = apply_model(desc, model_spm, training, seed, index + 1)
        expected.append((flags, code))
    # Each done must find its descriptor's results already in the scratchpad
    for index, desc in enumerate(descs):
        bench.expect_written(desc, written_bytes(desc, model_spm, training))
        bench.submit(desc, index + 1, seed)
    await bench.drain()
    assert len(bench.dones) >= len(descs)
    for done, (flags, code) in zip(bench.dones[-len(descs):], expected):
        assert done["error"] == int(code != 0), f"done {done} expected error code {code:#x}"
        assert done["code"] == code, f"done code {done['code']:#x}, expected {code:#x}"
        assert done["flags"] == flags, f"done flags {done['flags']:#x}, expected {flags:#x}"
    diff = np.nonzero(bench.spm.data != model_spm.data)[0]
    if diff.size:
        listing = ", ".join(f"{a:#x}: {bench.spm.data[a]:#04x}/{model_spm.data[a]:#04x}"
                            for a in diff[:24])
        raise AssertionError(f"{diff.size} scratchpad bytes differ from the model "
                             f"(address: got/want): {listing}")


def quant_desc(fmt, rows, cols, src, dst, scale, flag_mode=1, axis=0, dst_extra=0,
               scale_extra=0, **extra):
    """QUANT with the smallest legal pitches, plus dst_extra words and scale_extra bytes."""
    nb = -(-(rows if axis else cols) // 32)
    dst_pitch = -(-(nb * BLOCK_BYTES[fmt]) // 32) * 32 + 32 * dst_extra
    return enc.Quant(fmt=fmt, axis=axis, rows=rows, cols=cols, src_addr=src,
                     src_pitch=-(-cols * 4 // 32) * 32, dst_addr=dst, dst_pitch=dst_pitch,
                     scale_addr=scale, scale_pitch=nb + scale_extra, flag_mode=flag_mode, **extra)


def column_case(rng, fmt, rows, cols, base, stochastic=False, specials=True):
    """A column-axis QUANT in the 64 KiB region at base, with random extra pitch."""
    desc = quant_desc(fmt, rows, cols, base, base + 0x8000, base + 0xC000 + int(rng.integers(0, 32)),
                      axis=1, dst_extra=int(rng.integers(0, 2)),
                      scale_extra=int(rng.integers(0, 40)), flag_mode=int(rng.integers(0, 2)),
                      round=int(stochastic))
    # Draw the corner-case blocks down the columns, where this axis forms its blocks
    source = np.ascontiguousarray(quant_source(rng, cols, rows, specials=specials).T)
    return desc, source


@cocotb.test()
async def quant_formats(dut):
    """QUANT to every MX format: corner-case blocks, K tails, ml-dtypes cross-check."""
    bench = Bench(dut, seed=11)
    await bench.start()
    rng = np.random.default_rng(11)
    for fmt in FORMATS:
        for cols in rng.choice([32, 40, 77, 96, 129, 250, 7], 3, replace=False):
            rows, cols = int(rng.integers(1, 7)), int(cols)
            source = quant_source(rng, rows, cols)
            desc = quant_desc(fmt, rows, cols, src=0x10000, dst=0x40000, scale=0x50003)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
            await run_and_compare(dut, bench, [desc])
            check_quant_independent(bench.spm, desc, source)
            log(dut, f"QUANT {FORMATS[fmt]} {rows}x{cols}: matches the model and ml-dtypes")


@cocotb.test()
async def quant_stream(dut):
    """Back-to-back QUANTs of random shapes under port backpressure and random latency."""
    bench = Bench(dut, seed=12, stall=0.3, read_jitter=11, write_jitter=11)
    await bench.start()
    rng = np.random.default_rng(12)
    descs = []
    base = 0
    for i in range(14):
        fmt = int(rng.integers(0, 6))
        if TRAINING and i % 2:
            # Column axis, with both roundings, in the training build
            desc, source = column_case(rng, fmt, int(rng.integers(1, 80)),
                                       int(rng.integers(1, 40)), base,
                                       stochastic=bool(rng.integers(0, 2)))
        else:
            rows, cols = int(rng.integers(1, 9)), int(rng.integers(1, 200))
            source = quant_source(rng, rows, cols)
            src, dst, scale = base, base + 0x8000, base + 0xC000 + int(rng.integers(0, 64))
            desc = quant_desc(fmt, rows, cols, src, dst, scale,
                              flag_mode=int(rng.integers(0, 2)))
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
        descs.append(desc)
        base += 0x10000
    await run_and_compare(dut, bench, descs, training=bool(TRAINING), seed=0x5EED0012)
    axes = "row and column" if TRAINING else "row"
    log(dut, f"{len(descs)} {axes}-axis QUANTs back to back: match the model in "
             f"{bench.cycle} cycles")


def vec_desc(ops, rows, cols, base, flag_mode=1, region=0x4000):
    pitch = -(-cols * 4 // 32) * 32 + 32
    assert rows * pitch <= region, "VEC test regions overlap"
    return enc.Vec(ops=ops, rows=rows, cols=cols, src_addr=base, dst_addr=base + region,
                   res_addr=base + 2 * region, scale_addr=base + 3 * region,
                   bias_addr=base + 3 * region + 0x1000, src_pitch=pitch, dst_pitch=pitch,
                   res_pitch=pitch, flag_mode=flag_mode)


def vec_fill(bench, rng, desc, special=True):
    rows, cols = desc.rows, desc.cols
    make = special_values if special else (
        lambda g, s: (g.standard_normal(s) * 3).astype(np.float32))
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, make(rng, (rows, cols)))
    fill_fp32(bench.spm, desc.res_addr, desc.res_pitch, make(rng, (rows, cols)))
    fill_fp32(bench.spm, desc.scale_addr, 0, make(rng, (1, cols)))
    fill_fp32(bench.spm, desc.bias_addr, 0, make(rng, (1, cols)))


@cocotb.test()
async def vec_ops(dut):
    """Every VEC operation alone and in combinations, with NaN, infinity and subnormals."""
    bench = Bench(dut, seed=21)
    await bench.start()
    rng = np.random.default_rng(21)
    op_sets = [0, 1, 2, 4, 8, 16, 3, 7, 15, 23, 1 | 16, 2 | 8, 4 | 16]
    for ops in op_sets:
        rows, cols = int(rng.integers(1, 6)), int(rng.integers(1, 50))
        desc = vec_desc(ops, rows, cols, 0x20000)
        vec_fill(bench, rng, desc)
        await run_and_compare(dut, bench, [desc])
        log(dut, f"VEC ops {ops:#04x} {rows}x{cols}: matches the model, flags "
                 f"{bench.dones[-1]['flags']:#x}")


@cocotb.test()
async def vec_stream(dut):
    """Larger VECs back to back under backpressure, one of them in place."""
    bench = Bench(dut, seed=24, stall=0.4, read_jitter=11, write_jitter=11)
    await bench.start()
    rng = np.random.default_rng(24)
    descs = []
    for i in range(6):
        ops = int(rng.choice([3, 7, 15, 23, 19, 5]))
        rows, cols = int(rng.integers(5, 24)), int(rng.integers(17, 100))
        desc = vec_desc(ops, rows, cols, i * 0x28000, region=0x8000)
        if i == 2:
            desc.dst_addr = desc.src_addr
        vec_fill(bench, rng, desc, special=bool(i % 2))
        descs.append(desc)
    await run_and_compare(dut, bench, descs)
    log(dut, f"{len(descs)} VECs back to back: match the model in {bench.cycle} cycles")


@cocotb.test()
async def vec_trap(dut):
    """flag_mode trap retires with ERR_FP_TRAP on invalid; sticky and ignore do not."""
    bench = Bench(dut, seed=22)
    await bench.start()
    rng = np.random.default_rng(22)
    for mode in (0, 1, 2):
        desc = vec_desc(1 | 2, 3, 20, 0x30000, flag_mode=mode)
        vec_fill(bench, rng, desc)
        bench.spm.write(desc.src_addr, np.array([np.inf], dtype=np.float32).tobytes())
        bench.spm.write(desc.scale_addr, np.array([0.0], dtype=np.float32).tobytes())
        await run_and_compare(dut, bench, [desc])
        done = bench.dones[-1]
        assert done["code"] == (ERR_FP_TRAP if mode == 2 else 0)
        log(dut, f"VEC flag_mode {mode}: error {done['error']} code {done['code']:#x} "
                 f"flags {done['flags']:#x}")


@cocotb.test()
async def vec_gelu_accuracy(dut):
    """GELU through the engine stays within 2^-12 of the erf form from SciPy."""
    bench = Bench(dut, seed=23)
    await bench.start()
    grid = gelu_check.grid(1 << 12)
    cols = 64
    rows = -(-grid.size // cols)
    values = np.zeros(rows * cols, dtype=np.float32)
    values[:grid.size] = grid
    desc = vec_desc(16, rows, cols, 0x40000, flag_mode=0, region=0x8000)
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, values.reshape(rows, cols))
    await run_and_compare(dut, bench, [desc])
    out = np.zeros(rows * cols, dtype=np.float32)
    for r in range(rows):
        out[r * cols:(r + 1) * cols] = np.frombuffer(
            bench.spm.read(desc.dst_addr + r * desc.dst_pitch, 4 * cols), dtype=np.float32)
    error = gelu_check.max_error(grid, out[:grid.size])
    log(dut, f"GELU over {grid.size} inputs on [-8, 8]: largest error {error:.3e}")
    assert error <= gelu_check.LIMIT, f"GELU error {error} above 2^-12"


@cocotb.test()
async def mixed_stream(dut):
    """VEC and QUANT interleaved back to back, with backpressure, over random bytes past every row."""
    bench = Bench(dut, seed=31, stall=0.4, read_jitter=9, write_jitter=9)
    await bench.start()
    rng = np.random.default_rng(31)
    noise = np.random.default_rng(310)
    descs = []
    for i in range(15):
        base = i * 0x10000
        # Fill the region with random bytes, so that a lane past the last column changes a result
        bench.spm.write(base, noise.integers(0, 256, 0x10000, dtype=np.uint8).tobytes())
        if TRAINING and i % 3 == 1:
            desc, source = column_case(rng, int(rng.integers(0, 6)), int(rng.integers(1, 70)),
                                       int(rng.integers(1, 30)), base,
                                       stochastic=bool(rng.integers(0, 2)))
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
        elif rng.random() < 0.5:
            fmt = int(rng.integers(0, 6))
            rows, cols = int(rng.integers(1, 6)), int(rng.integers(1, 130))
            desc = quant_desc(fmt, rows, cols, base, base + 0x8000, base + 0xC000)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, rows, cols))
        else:
            ops = int(rng.choice([1, 2, 3, 7, 15, 23, 4, 16]))
            desc = vec_desc(ops, int(rng.integers(1, 6)), int(rng.integers(1, 60)), base)
            vec_fill(bench, rng, desc, special=bool(rng.integers(0, 2)))
        descs.append(desc)
    await run_and_compare(dut, bench, descs, training=bool(TRAINING), seed=0x0BADCAFE)
    log(dut, f"{len(descs)} mixed descriptors: match the model in {bench.cycle} cycles")

    # Rows that end 8 elements into a group, and groups with a few valid lanes
    edges = [
        vec_desc(enc.VEC_SCALE | enc.VEC_BIAS | enc.VEC_RESIDUAL | enc.VEC_RELU, 3, 24, 0x00000),
        vec_desc(enc.VEC_GELU, 3, 5, 0x10000),
        quant_desc(2, 3, 40, 0x20000, 0x28000, 0x2C000),
        quant_desc(5, 2, 37, 0x30000, 0x38000, 0x3C000),
    ]
    for desc in edges:
        base = desc.src_addr
        bench.spm.write(base, noise.integers(0, 256, 0x10000, dtype=np.uint8).tobytes())
        if desc.opcode == enc.OP_VEC:
            vec_fill(bench, rng, desc, special=False)
        else:
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, desc.rows, desc.cols))
    await run_and_compare(dut, bench, edges, training=bool(TRAINING), seed=0x0BADCAFE)
    log(dut, f"{len(edges)} row-end cases match the model, {bench.reads_checked} word reads inside "
             f"the read footprints")


@cocotb.test()
async def abort_and_reset(dut):
    """Abort in mid-descriptor, reset in mid-traffic, and run cleanly after each."""
    bench = Bench(dut, seed=41, stall=0.2)
    await bench.start()
    rng = np.random.default_rng(41)
    desc = vec_desc(7, 40, 48, 0xA0000)
    vec_fill(bench, rng, desc, special=False)
    bench.submit(desc, 1)
    await bench.run(60)
    await bench.abort_and_wait()
    log(dut, f"abort: idle at cycle {bench.cycle}")

    desc = quant_desc(2, 4, 64, 0x70000, 0x78000, 0x7C000)
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, 4, 64))
    bench.dones.clear()
    await run_and_compare(dut, bench, [desc])
    log(dut, "QUANT after abort matches the model")

    if TRAINING:
        # Abort a column-axis QUANT while its tiles fill and drain, then run one cleanly
        for wait in (30, 75):
            desc, source = column_case(rng, 3, 96, 40, 0x00000, stochastic=True)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
            bench.submit(desc, 1)
            await bench.run(wait)
            await bench.abort_and_wait()
            log(dut, f"column-axis abort after {wait} cycles: idle at cycle {bench.cycle}")
        desc, source = column_case(rng, 4, 50, 21, 0x20000, stochastic=True)
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
        bench.dones.clear()
        await run_and_compare(dut, bench, [desc], training=True, seed=0x41)
        log(dut, "column-axis QUANT after abort matches the model")

    desc = vec_desc(3, 30, 40, 0xC0000)
    vec_fill(bench, rng, desc, special=False)
    bench.submit(desc, 1)
    await bench.run(40)
    await bench.reset()
    bench.dones.clear()
    idle = await bench.step()
    assert idle, "engine not idle in the first cycle after reset"
    desc = quant_desc(5, 3, 100, 0x90000, 0x98000, 0x9C000)
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, 3, 100))
    await run_and_compare(dut, bench, [desc])
    log(dut, "QUANT after a reset in mid-traffic matches the model")

    if TRAINING:
        # Reset in the middle of a column-axis QUANT
        desc, source = column_case(rng, 1, 64, 33, 0x40000)
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
        bench.submit(desc, 1)
        await bench.run(50)
        await bench.reset()
        bench.dones.clear()
        idle = await bench.step()
        assert idle, "engine not idle in the first cycle after reset"
        desc, source = column_case(rng, 0, 33, 17, 0x60000)
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
        await run_and_compare(dut, bench, [desc], training=True)
        log(dut, "column-axis QUANT after a reset in mid-traffic matches the model")


@cocotb.test()
async def quant_stochastic(dut):
    """Training build: stochastic rounding to every format against the model's LFSR streams."""
    assert TRAINING, "stochastic rounding needs the training build (TRAINING=1)"
    bench = Bench(dut, seed=51, stall=0.2, read_jitter=7)
    await bench.start()
    rng = np.random.default_rng(51)
    descs = []
    for i, fmt in enumerate(list(FORMATS) * 2):
        rows, cols = int(rng.integers(1, 5)), int(rng.integers(1, 100))
        base = i * 0x10000
        desc = quant_desc(fmt, rows, cols, base, base + 0x8000, base + 0xC001, round=1)
        # NaN and infinity blocks are left out: the model's stochastic path overflows on them
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch,
                  quant_source(rng, rows, cols, specials=False))
        descs.append(desc)
    await run_and_compare(dut, bench, descs, training=True, seed=0x1234ABCD)
    log(dut, f"{len(descs)} stochastic QUANTs match the model")


@cocotb.test()
async def quant_column_axis(dut):
    """Training build: column-axis QUANT to every format, written transposed.

    Shapes cover row counts that leave a partial last block, column counts
    that leave a partial tile of 8 or group of 16, and enough blocks per
    column that 6-bit blocks start at every byte offset of a word. Results
    are compared with the model and checked with ml-dtypes.
    """
    assert TRAINING, "the column axis needs the training build (TRAINING=1)"
    bench = Bench(dut, seed=52)
    await bench.start()
    rng = np.random.default_rng(52)
    shapes = [(40, 20), (1, 1), (32, 8), (7, 3), (64, 16), (130, 9), (33, 47), (100, 33)]
    for fmt in FORMATS:
        for rows, cols in [shapes[i] for i in rng.choice(len(shapes), 3, replace=False)]:
            desc, source = column_case(rng, fmt, rows, cols, 0x10000)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
            await run_and_compare(dut, bench, [desc], training=True)
            check_quant_independent(bench.spm, desc, source)
            log(dut, f"column-axis QUANT {FORMATS[fmt]} {rows}x{cols}: matches the model "
                     f"and ml-dtypes")
    for rows, cols in [(130, 20), (161, 3)]:
        for fmt in (3, 4):
            desc, source = column_case(rng, fmt, rows, cols, 0x30000)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
            await run_and_compare(dut, bench, [desc], training=True)
            check_quant_independent(bench.spm, desc, source)
            log(dut, f"column-axis QUANT {FORMATS[fmt]} {rows}x{cols}: matches the model "
                     f"and ml-dtypes")


@cocotb.test()
async def quant_column_stochastic(dut):
    """Training build: column-axis stochastic rounding against the model's LFSR streams."""
    assert TRAINING, "the column axis needs the training build (TRAINING=1)"
    bench = Bench(dut, seed=53, stall=0.2, read_jitter=7)
    await bench.start()
    rng = np.random.default_rng(53)
    descs = []
    for i, fmt in enumerate(list(FORMATS) * 2):
        rows, cols = int(rng.integers(1, 100)), int(rng.integers(1, 40))
        desc, source = column_case(rng, fmt, rows, cols, i * 0x10000, stochastic=True,
                                   specials=bool(i % 2))
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, source)
        descs.append(desc)
    await run_and_compare(dut, bench, descs, training=True, seed=0x7E57C01)
    log(dut, f"{len(descs)} column-axis stochastic QUANTs match the model")


@cocotb.test()
async def tiny_stochastic(dut):
    """Training build: stochastic rounding of subnormal FP32 inputs on both axes.

    Every element is a subnormal far below half the element format's smallest
    step, so round to nearest would give zero and each nonzero result is a
    stochastic round-up counted on the significand before normalization.
    """
    assert TRAINING, "stochastic rounding needs the training build (TRAINING=1)"
    bench = Bench(dut, seed=54, stall=0.1)
    await bench.start()
    rng = np.random.default_rng(54)
    # Bits that a subnormal source drops for each format when the block scale is 2^-127
    dropped = {0: 16, 2: 13, 3: 18, 4: 19, 5: 21}
    rows, cols = 64, 96
    for fmt, k in dropped.items():
        for axis in (0, 1):
            bits = rng.integers(1, 1 << (k - 9), (rows, cols)).astype(np.uint32)
            bits |= rng.integers(0, 2, (rows, cols)).astype(np.uint32) << 31
            desc = quant_desc(fmt, rows, cols, 0x10000, 0x20000, 0x30000, axis=axis, round=1)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, bits.view(np.float32))
            check = bench.spm.copy()
            apply_model(desc, check, True, 0x5AB, 1)
            element_rows = cols if axis else rows
            row_bytes = -(-(rows if axis else cols) // 32) * BLOCK_BYTES[fmt]
            codes = [unpack_codes(check.read(desc.dst_addr + r * desc.dst_pitch, row_bytes),
                                  ELEM_BITS[fmt], row_bytes * 8 // ELEM_BITS[fmt])
                     for r in range(element_rows)]
            sign = 1 << (ELEM_BITS[fmt] - 1)
            ups = sum(1 for row in codes for code in row
                      if (code if fmt == 0 else code & (sign - 1)))
            assert ups > 0, "no stochastic round-up among the subnormal inputs"
            await run_and_compare(dut, bench, [desc], training=True, seed=0x5AB)
            log(dut, f"subnormal stochastic QUANT {FORMATS[fmt]} axis {axis}: matches the model "
                     f"with {ups} round-ups")


@cocotb.test()
async def column_throughput(dut):
    """Training build: a column-axis QUANT keeps 16 elements per cycle while every port is ready."""
    assert TRAINING, "the column axis needs the training build (TRAINING=1)"
    bench = Bench(dut, seed=62, read_jitter=4, write_jitter=4)
    await bench.start()
    rng = np.random.default_rng(62)
    for fmt, rows, cols in ((2, 64, 256), (3, 256, 64), (2, 512, 32)):
        desc = quant_desc(fmt, rows, cols, 0x00000, 0x40000, 0x60000, axis=1)
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch,
                  rng.standard_normal((rows, cols)).astype(np.float32))
        start = bench.cycle
        await run_and_compare(dut, bench, [desc], training=True)
        cycles = bench.dones[-1]["cycle"] - start
        ideal = rows * cols // 16
        log(dut, f"column-axis QUANT {FORMATS[fmt]} {rows}x{cols}: {cycles} cycles to retire, "
                 f"{ideal} ideal")
        assert cycles <= ideal + 64, "column-axis QUANT below 16 elements per cycle"


@cocotb.test()
async def rate(dut):
    """QUANT and VEC keep 16 elements per cycle while every port is ready."""
    bench = Bench(dut, seed=61, read_jitter=4, write_jitter=4)
    await bench.start()
    rng = np.random.default_rng(61)
    rows, cols = 32, 512
    desc = quant_desc(2, rows, cols, 0x00000, 0x20000, 0x30000)
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch,
              rng.standard_normal((rows, cols)).astype(np.float32))
    start = bench.cycle
    await run_and_compare(dut, bench, [desc])
    quant_cycles = bench.dones[-1]["cycle"] - start
    ideal = rows * cols // 16
    log(dut, f"QUANT {rows}x{cols}: {quant_cycles} cycles to retire, {ideal} ideal")
    assert quant_cycles <= ideal + 64, "QUANT below 16 elements per cycle"

    desc = vec_desc(7, 64, 128, 0x40000, region=0x10000)
    vec_fill(bench, rng, desc, special=False)
    start = bench.cycle
    await run_and_compare(dut, bench, [desc])
    vec_cycles = bench.dones[-1]["cycle"] - start
    ideal = 64 * 128 // 16 + 2 * (128 // 16)
    log(dut, f"VEC 64x128: {vec_cycles} cycles to retire, {ideal} ideal")
    assert vec_cycles <= ideal + 64, "VEC below 16 elements per cycle"

    # A chain of small QUANTs, each 16 cycles of work
    descs = []
    for i in range(16):
        desc = quant_desc(2, 4, 64, 0x80000 + i * 0x1000, 0xA0000 + i * 0x400,
                          0xB0000 + i * 0x40)
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch,
                  rng.standard_normal((4, 64)).astype(np.float32))
        descs.append(desc)
    start = bench.cycle
    await run_and_compare(dut, bench, descs)
    chain_cycles = bench.dones[-1]["cycle"] - start
    ideal = len(descs) * 4 * 64 // 16
    log(dut, f"16 QUANTs of 4x64 back to back: {chain_cycles} cycles to retire the last, "
             f"{ideal} ideal")

    # A chain of small VECs, each 16 cycles of work
    descs = []
    for i in range(16):
        desc = vec_desc(4, 16, 16, 0xC0000 + i * 0x4000, region=0x800)
        vec_fill(bench, rng, desc, special=False)
        descs.append(desc)
    start = bench.cycle
    await run_and_compare(dut, bench, descs)
    chain_cycles = bench.dones[-1]["cycle"] - start
    ideal = len(descs) * 16
    log(dut, f"16 VECs of 16x16 back to back: {chain_cycles} cycles to retire the last, "
             f"{ideal} ideal")

    # QUANT and VEC in turn, which drains each datapath before the other starts
    descs = []
    for i in range(16):
        if i % 2:
            desc = vec_desc(4, 16, 16, 0xC0000 + i * 0x4000, region=0x800)
            vec_fill(bench, rng, desc, special=False)
        else:
            desc = quant_desc(2, 4, 64, 0x80000 + i * 0x1000, 0xA0000 + i * 0x400,
                              0xB0000 + i * 0x40)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch,
                      rng.standard_normal((4, 64)).astype(np.float32))
        descs.append(desc)
    start = bench.cycle
    await run_and_compare(dut, bench, descs)
    chain_cycles = bench.dones[-1]["cycle"] - start
    ideal = len(descs) * 16
    log(dut, f"8 QUANTs and 8 VECs in turn: {chain_cycles} cycles to retire the last, "
             f"{ideal} ideal")


# SOFTMAX

SPM_SIZE = 1 << 20
SMX_FP32 = 7


def smx_layout(base, rows, cols, fmt=SMX_FP32, src_extra=0, dst_extra=0, scale_extra=0, scale_skew=0,
               **fields):
    """A SOFTMAX with its source, results, scales and statistics placed one after another from base."""
    src_pitch = 32 * (-(-4 * cols // 32) + src_extra)
    addr = base
    src = addr
    addr += rows * src_pitch
    if fmt == SMX_FP32:
        dst_pitch = 32 * (-(-4 * cols // 32) + dst_extra)
        scale_addr, scale_pitch = 0, 0
    else:
        nb = -(-cols // 32)
        dst_pitch = 32 * (-(-nb * BLOCK_BYTES[fmt] // 32) + dst_extra)
        scale_pitch = nb + scale_extra
    dst = addr
    addr += rows * dst_pitch
    if fmt != SMX_FP32:
        scale_addr = addr + scale_skew
        addr = -(-(scale_addr + rows * scale_pitch) // 32) * 32
    stats = addr
    addr += 4 * enc.stats_vector_bytes(rows)
    assert addr <= SPM_SIZE, "SOFTMAX test layout past the scratchpad"
    fields.setdefault("scale", 0.125)
    fields.setdefault("flag_mode", 1)
    desc = enc.softmax_descriptor(rows, cols, src, dst, stats, fmt=fmt, src_pitch=src_pitch,
                                  dst_pitch=dst_pitch, scale_addr=scale_addr, scale_pitch=scale_pitch,
                                  **fields)
    return desc, addr


def smx_scores(rng, rows, cols, spread=8.0):
    """Gaussian scores with a row offset, so that rows have different maxima."""
    offset = rng.standard_normal((rows, 1)) * 30.0
    return (rng.standard_normal((rows, cols)) * spread + offset).astype(np.float32)


def smx_old_stats(rng, rows, special=False):
    """Old M and d vectors: integers and fractions, and with special set, infinities, NaN and zeros."""
    m_old = np.round(rng.standard_normal(rows) * 40.0) + rng.choice([0.0, 0.25, -0.5], rows)
    d_old = np.abs(rng.standard_normal(rows) * 4.0) + 0.5
    if special:
        pick = rng.random(rows)
        m_old[pick < 0.1] = -np.inf
        d_old[pick < 0.1] = 0.0
        m_old[(pick >= 0.1) & (pick < 0.15)] = np.inf
        m_old[(pick >= 0.15) & (pick < 0.2)] = np.nan
        d_old[(pick >= 0.2) & (pick < 0.25)] = np.nan
        m_old[(pick >= 0.25) & (pick < 0.3)] = 3.0e38
        m_old[(pick >= 0.3) & (pick < 0.35)] = -3.0e38
        d_old[(pick >= 0.35) & (pick < 0.4)] = 1.0e-40
        d_old[(pick >= 0.4) & (pick < 0.45)] = 3.0e38
    return m_old.astype(np.float32), d_old.astype(np.float32)


def smx_fill(bench, rng, desc, scores=None, special_stats=False):
    """Write the scores and, without init, old M and d vectors."""
    if scores is None:
        scores = smx_scores(rng, desc.rows, desc.cols)
    fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, scores)
    if not desc.init:
        m_old, d_old = smx_old_stats(rng, desc.rows, special_stats)
        vector = enc.stats_vector_bytes(desc.rows)
        bench.spm.write(desc.stats_addr, m_old.tobytes())
        bench.spm.write(desc.stats_addr + vector, d_old.tobytes())
    return scores


def smx_read_fp32(spm, addr, pitch, rows, cols):
    return np.stack([np.frombuffer(spm.read(addr + r * pitch, 4 * cols), dtype=np.float32)
                     for r in range(rows)])


def smx_accuracy(spm, desc, scores):
    """Errors of an init and norm FP32 SOFTMAX against the float64 softmax, rows with a visible score."""
    got = smx_read_fp32(spm, desc.dst_addr, desc.dst_pitch, desc.rows, desc.cols)
    scale = float(np.uint32(desc.scale).view(np.float32))
    r = np.arange(desc.rows)[:, None]
    c = np.arange(desc.cols)[None, :]
    masked = (desc.k0 + c > desc.q0 + r) if desc.causal else np.zeros(got.shape, dtype=bool)
    visible = ~masked.all(axis=1)
    return softmax_check.check_output(got[visible], scores[visible], scale, masked[visible])


@cocotb.test()
async def softmax_fp32(dut):
    """SOFTMAX to FP32 with and without init, norm and causal, rows of 1 to 300 scores."""
    bench = Bench(dut, seed=81)
    await bench.start()
    rng = np.random.default_rng(81)
    shapes = [(1, 1), (3, 7), (5, 16), (17, 17), (9, 33), (20, 64), (33, 100), (4, 255), (6, 300),
              (40, 24), (2, 129), (90, 16), (200, 8)]
    worst = 0.0
    for i, (rows, cols) in enumerate(shapes):
        init, norm, causal = int(i % 3 != 1), int(i % 2 == 0), int(i % 3 == 2)
        desc, _ = smx_layout(0x10000, rows, cols, init=init, norm=norm, causal=causal,
                             q0=int(rng.integers(0, 40)) + cols // 2, k0=int(rng.integers(0, 40)),
                             scale=float(rng.choice([0.125, 1.0, 0.0883883])),
                             src_extra=int(rng.integers(0, 2)), dst_extra=int(rng.integers(0, 2)))
        scores = smx_fill(bench, rng, desc)
        await run_and_compare(dut, bench, [desc])
        note = ""
        if init and norm:
            errors = smx_accuracy(bench.spm, desc, scores)
            worst = max(worst, errors.relative)
            note = f", largest relative error {errors.relative:.2e} against float64"
            assert errors.failures == 0, f"SOFTMAX output outside the accuracy limits: {errors}"
        log(dut, f"SOFTMAX FP32 {rows}x{cols} init {init} norm {norm} causal {causal}: matches the "
                 f"model{note}")
    log(dut, f"largest relative error of the normalized results: {worst:.2e} (limit 2^-16)")


@cocotb.test()
async def softmax_chain(dut):
    """A chain over three key tiles leaves the statistics of the whole row, in place and MX."""
    bench = Bench(dut, seed=82, stall=0.1)
    await bench.start()
    rng = np.random.default_rng(82)
    rows, tile = 24, 48
    scores = smx_scores(rng, rows, 3 * tile)
    stats = None
    for j in range(3):
        fmt = SMX_FP32 if j != 1 else 2
        desc, _ = smx_layout(0x20000 + j * 0x10000, rows, tile, fmt=fmt, init=int(j == 0),
                             causal=1, q0=100, k0=j * tile, scale=0.25)
        if stats is None:
            stats = desc.stats_addr
        # Every tile shares the statistics vectors of the first
        desc.stats_addr = stats
        fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, scores[:, j * tile:(j + 1) * tile])
        if j == 2:
            desc.dst_addr = desc.src_addr
        await run_and_compare(dut, bench, [desc])
        log(dut, f"tile {j}: matches the model")
    vector = enc.stats_vector_bytes(rows)
    m = np.frombuffer(bench.spm.read(stats, 4 * rows), dtype=np.float32).astype(np.float64)
    d = np.frombuffer(bench.spm.read(stats + vector, 4 * rows), dtype=np.float32).astype(np.float64)
    y = scores.astype(np.float64) * 0.25 * np.log2(np.e)
    c = np.arange(3 * tile)[None, :]
    r = np.arange(rows)[:, None]
    y = np.where(c > 100 + r, -np.inf, y)
    want = np.log2(np.exp2(y - y.max(axis=1, keepdims=True)).sum(axis=1)) + y.max(axis=1)
    error = np.abs(np.log2(d) + m - want).max()
    log(dut, f"log2 of the row sums from the statistics: largest error {error:.2e}")
    assert error < 2.0**-16, "chained statistics do not give the softmax sum of the whole row"


@cocotb.test()
async def softmax_mx(dut):
    """SOFTMAX to every MX format with partial last blocks, init, norm and causal."""
    bench = Bench(dut, seed=83)
    await bench.start()
    rng = np.random.default_rng(83)
    for fmt in FORMATS:
        for cols in rng.choice([1, 20, 32, 40, 77, 96, 129, 300], 3, replace=False):
            rows, cols = int(rng.integers(1, 20)), int(cols)
            init, norm, causal = (int(v) for v in rng.integers(0, 2, 3))
            desc, _ = smx_layout(0x10000, rows, cols, fmt=fmt, init=init, norm=norm, causal=causal,
                                 q0=int(rng.integers(0, 60)), k0=int(rng.integers(0, 60)),
                                 dst_extra=int(rng.integers(0, 2)), scale_extra=int(rng.integers(0, 9)),
                                 scale_skew=int(rng.integers(0, 32)))
            smx_fill(bench, rng, desc)
            await run_and_compare(dut, bench, [desc])
            log(dut, f"SOFTMAX {FORMATS[fmt]} {rows}x{cols} init {init} norm {norm} causal {causal}: "
                     f"matches the model, flags {bench.dones[-1]['flags']:#x}")


@cocotb.test()
async def softmax_specials(dut):
    """NaN, infinities, subnormals and huge scores, special old statistics and scales, flags and trap."""
    bench = Bench(dut, seed=84)
    await bench.start()
    rng = np.random.default_rng(84)
    scales = [0.125, 0.0, 1.0e-40, -0.5, 2.0**100, 3.0e38, -1.0e-3]
    for i, scale in enumerate(scales):
        for fmt in (SMX_FP32, int(rng.integers(0, 6))):
            rows, cols = int(rng.integers(1, 24)), int(rng.integers(1, 80))
            flag_mode = i % 3
            desc, _ = smx_layout(0x10000, rows, cols, fmt=fmt, init=int(rng.integers(0, 2)),
                                 norm=int(rng.integers(0, 2)), causal=int(rng.integers(0, 2)),
                                 q0=int(rng.integers(0, 30)), k0=int(rng.integers(0, 60)),
                                 scale=scale, flag_mode=flag_mode)
            smx_fill(bench, rng, desc, scores=special_values(rng, (rows, cols)), special_stats=True)
            await run_and_compare(dut, bench, [desc])
            done = bench.dones[-1]
            log(dut, f"SOFTMAX scale {scale:g} {'FP32' if fmt == SMX_FP32 else FORMATS[fmt]} "
                     f"{rows}x{cols} flag_mode {flag_mode}: matches the model, code {done['code']:#x} "
                     f"flags {done['flags']:#x}")

    # A row whose only finite score stays, and one NaN row, under trap
    desc, _ = smx_layout(0x10000, 2, 20, init=1, flag_mode=2)
    scores = np.full((2, 20), -np.inf, dtype=np.float32)
    scores[0, 5] = 3.0
    scores[1, 7] = np.nan
    smx_fill(bench, rng, desc, scores=scores)
    await run_and_compare(dut, bench, [desc])
    assert bench.dones[-1]["code"] == ERR_FP_TRAP, "a NaN row under trap did not retire with ERR_FP_TRAP"
    log(dut, "NaN row under flag_mode 2 retires with ERR_FP_TRAP after writing its results")


@cocotb.test()
async def softmax_stream(dut):
    """SOFTMAX between VEC and QUANT, back to back under port backpressure and random latency."""
    bench = Bench(dut, seed=85, stall=0.4, read_jitter=11, write_jitter=11)
    await bench.start()
    rng = np.random.default_rng(85)
    descs = []
    for i in range(12):
        base = i * 0x14000
        kind = i % 3
        if kind == 1:
            fmt = int(rng.choice([SMX_FP32, 0, 2, 3, 5]))
            rows, cols = int(rng.integers(1, 40)), int(rng.integers(1, 140))
            desc, end = smx_layout(base, rows, cols, fmt=fmt, init=int(rng.integers(0, 2)),
                                   norm=int(rng.integers(0, 2)), causal=int(rng.integers(0, 2)),
                                   q0=int(rng.integers(0, 40)), k0=int(rng.integers(0, 40)),
                                   flag_mode=int(rng.integers(0, 2)))
            assert end <= base + 0x14000
            if fmt == SMX_FP32 and rng.random() < 0.5:
                desc.dst_addr = desc.src_addr
            smx_fill(bench, rng, desc)
        elif kind == 0:
            ops = int(rng.choice([1, 3, 7, 16]))
            desc = vec_desc(ops, int(rng.integers(1, 6)), int(rng.integers(1, 60)), base)
            vec_fill(bench, rng, desc, special=bool(rng.integers(0, 2)))
        else:
            fmt = int(rng.integers(0, 6))
            rows, cols = int(rng.integers(1, 6)), int(rng.integers(1, 130))
            desc = quant_desc(fmt, rows, cols, base, base + 0x8000, base + 0xC000)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, rows, cols))
        descs.append(desc)

    # Many groups of short rows, so that the statistics entries are refilled under stalls
    for base, rows, cols, fmt in ((0xF0000, 100, 20, SMX_FP32), (0xF8000, 70, 3, 5),
                                  (0xFB000, 90, 16, SMX_FP32)):
        desc, end = smx_layout(base, rows, cols, fmt=fmt, init=0, norm=1, causal=1, q0=5)
        assert end <= min(base + 0x8000, SPM_SIZE)
        if fmt == SMX_FP32:
            desc.dst_addr = desc.src_addr
        smx_fill(bench, rng, desc)
        descs.append(desc)
    await run_and_compare(dut, bench, descs, training=bool(TRAINING), seed=0x50F7)
    log(dut, f"{len(descs)} VEC, SOFTMAX and QUANT descriptors in turn: match the model in "
             f"{bench.cycle} cycles, {bench.reads_checked} word reads inside the read footprints")


@cocotb.test()
async def softmax_abort(dut):
    """Abort a SOFTMAX in mid-descriptor, reset in mid-SOFTMAX, and run cleanly after each."""
    bench = Bench(dut, seed=86, stall=0.2)
    await bench.start()
    rng = np.random.default_rng(86)
    for wait, fmt in ((15, SMX_FP32), (90, 2), (260, SMX_FP32), (400, 3)):
        desc, _ = smx_layout(0x10000, 48, 70, fmt=fmt, init=0)
        smx_fill(bench, rng, desc)
        bench.submit(desc, 1)
        await bench.run(wait)
        await bench.abort_and_wait()
        log(dut, f"SOFTMAX aborted after {wait} cycles: idle at cycle {bench.cycle}")
        desc, _ = smx_layout(0x80000, 20, 40, fmt=int(rng.choice([SMX_FP32, 2])), init=0, norm=1)
        smx_fill(bench, rng, desc)
        bench.dones.clear()
        await run_and_compare(dut, bench, [desc])
        log(dut, "SOFTMAX after the abort matches the model")

    desc, _ = smx_layout(0x10000, 48, 70, init=1)
    smx_fill(bench, rng, desc)
    bench.submit(desc, 1)
    await bench.run(120)
    await bench.reset()
    bench.dones.clear()
    idle = await bench.step()
    assert idle, "engine not idle in the first cycle after reset"
    desc, _ = smx_layout(0x80000, 20, 40, fmt=5, init=1, norm=1)
    smx_fill(bench, rng, desc)
    await run_and_compare(dut, bench, [desc])
    log(dut, "SOFTMAX after a reset in mid-SOFTMAX matches the model")


@cocotb.test()
async def softmax_stochastic(dut):
    """Training build: SOFTMAX to MX with stochastic rounding against the model's LFSR streams."""
    assert TRAINING, "stochastic rounding needs the training build (TRAINING=1)"
    bench = Bench(dut, seed=88, stall=0.2, read_jitter=7)
    await bench.start()
    rng = np.random.default_rng(88)
    descs = []
    for i, fmt in enumerate(FORMATS):
        rows, cols = int(rng.integers(1, 12)), int(rng.integers(1, 120))
        desc, _ = smx_layout(i * 0x20000, rows, cols, fmt=fmt, init=int(rng.integers(0, 2)),
                             norm=int(rng.integers(0, 2)), round=1)
        smx_fill(bench, rng, desc)
        descs.append(desc)
    await run_and_compare(dut, bench, descs, training=True, seed=0x5A17)
    log(dut, f"{len(descs)} stochastic SOFTMAXes match the model")


# Rate limits of SOFTMAX to MXFP8 E4M3, from the issue to the retirement
SMX_RATE_LIMITS = {(256, 256): 9011, (256, 64): 2457}


@cocotb.test()
async def softmax_throughput(dut):
    """SOFTMAX to E4M3 at 256x256 and 256x64, with and without init, every port ready."""
    bench = Bench(dut, seed=87, read_jitter=4, write_jitter=4)
    await bench.start()
    rng = np.random.default_rng(87)
    failures = []
    for (rows, cols), limit in SMX_RATE_LIMITS.items():
        for init in (1, 0):
            desc, _ = smx_layout(0x00000, rows, cols, fmt=2, init=init)
            smx_fill(bench, rng, desc)
            start = bench.cycle
            await run_and_compare(dut, bench, [desc])
            cycles = bench.dones[-1]["cycle"] - start
            ideal = 2 * rows * -(-cols // 16)
            log(dut, f"SOFTMAX E4M3 {rows}x{cols} init {init}: {cycles} cycles to retire, ideal "
                     f"{ideal}, limit {limit}")
            if cycles > limit:
                failures.append(f"{rows}x{cols} init {init}: {cycles} cycles, limit {limit}")
    assert not failures, "SOFTMAX over its rate limit: " + "; ".join(failures)
# VEC row scale


ROWSCALE_ALPHA = 1
ROWSCALE_RECIP = 2


def factor_addr(desc):
    """The alpha (k = 2) or recip (k = 3) vector at stats_addr + k * V."""
    vector_bytes = 32 * -(-4 * desc.rows // 32)
    return desc.stats_addr + (desc.rowscale + 1) * vector_bytes


def row_scaled(desc):
    return desc.opcode == enc.OP_VEC and desc.rowscale in (ROWSCALE_ALPHA, ROWSCALE_RECIP)


def factor_values(rng, count, special):
    """Row factors: softmax-like values in (0, 1], or special values of every class."""
    values = np.exp2(-rng.uniform(0, 30, count)).astype(np.float32)
    if special:
        bits = values.view(np.uint32)
        kinds = rng.integers(0, 12, count)
        bits[kinds == 0] = 0x7FC00000 | rng.integers(0, 2, (kinds == 0).sum()).astype(np.uint32) << 31
        bits[kinds == 1] = 0x7F800001 | rng.integers(0, 1 << 22, (kinds == 1).sum()).astype(np.uint32)
        bits[kinds == 2] = 0x7F800000
        bits[kinds == 3] = 0xFF800000
        bits[kinds == 4] = rng.integers(0, 2, (kinds == 4).sum()).astype(np.uint32) << 31
        bits[kinds == 5] = rng.integers(1, 1 << 23, (kinds == 5).sum()).astype(np.uint32)
        bits[kinds == 6] = rng.integers(0x72000000, 0x7F7FFFFF, (kinds == 6).sum()).astype(np.uint32)
        bits[kinds == 7] = rng.integers(0x00800000, 0x0D000000, (kinds == 7).sum()).astype(np.uint32)
        bits[kinds == 8] |= np.uint32(1 << 31)
        values = bits.view(np.float32)
    return values


def rowscale_case(bench, rng, ops, rows, cols, base, rowscale, special=True, region=0x4000,
                  flag_mode=1):
    """A row-scaled VEC over its own region, with every statistics vector filled, so that a
    factor read from the wrong vector or past the row changes the result."""
    desc = vec_desc(ops, rows, cols, base, flag_mode=flag_mode, region=region)
    desc.rowscale = rowscale
    desc.stats_addr = base + 3 * region + 0x2000
    vec_fill(bench, rng, desc, special=special)
    vector_bytes = 32 * -(-4 * rows // 32)
    assert 4 * vector_bytes <= region - 0x2000, "statistics overlap the next region"
    noise = rng.standard_normal(vector_bytes).astype(np.float32) * 1e3
    bench.spm.write(desc.stats_addr, noise.tobytes())
    factors = factor_values(rng, rows, special)
    bench.spm.write(factor_addr(desc), factors.tobytes())
    return desc


def apply_rowscale(desc, spm):
    """The row scale as the specification gives it, by the test's own FP32 product, then the
    other operations by the model's arithmetic.

    Returns the reported flags and error code like apply_model.
    """
    rows, cols = desc.rows, desc.cols
    src, defined = model_vec.read_matrix(spm, desc.src_addr, desc.src_pitch, rows, cols)
    factors = np.frombuffer(spm.read(factor_addr(desc), 4 * rows), dtype=np.float32)
    scaled, mul_flags = model_vec.fp32_mul(src, np.broadcast_to(factors[:, None], src.shape))
    ops = desc.ops
    scale = bias = res = None
    if ops & enc.VEC_SCALE:
        scale, _ = model_vec.read_matrix(spm, desc.scale_addr, 0, 1, cols)
    if ops & enc.VEC_BIAS:
        bias, _ = model_vec.read_matrix(spm, desc.bias_addr, 0, 1, cols)
    if ops & enc.VEC_RESIDUAL:
        res, _ = model_vec.read_matrix(spm, desc.res_addr, desc.res_pitch, rows, cols)
    result, flags = model_vec.compute(ops, scaled, scale, bias, res)
    flags |= int(np.bitwise_or.reduce(mul_flags.ravel()))
    model_vec.write_matrix(spm, desc.dst_addr, desc.dst_pitch, result, defined)
    try:
        return model_vec.apply_flag_mode(flags, desc.flag_mode), 0
    except TrapError as trap:
        return trap.flags, trap.code


def rowscale_written(desc, spm):
    return [(desc.dst_addr + r * desc.dst_pitch, spm.read(desc.dst_addr + r * desc.dst_pitch, 4 * desc.cols))
            for r in range(desc.rows)]


async def run_rowscale(dut, bench, descs, training=False, seed=0):
    """run_and_compare for a list that holds row-scaled VECs among plain descriptors, whose
    expected results come from the test's own row scale and are held against the model's."""
    model_spm = bench.spm.copy()
    reference_spm = bench.spm.copy()
    expected = []
    for index, desc in enumerate(descs):
        reference = apply_model(desc, reference_spm, training, seed, index + 1)
        if row_scaled(desc):
            expected.append(apply_rowscale(desc, model_spm))
            assert reference == expected[-1], f"the model gives {reference} for {desc}, the test {expected[-1]}"
        else:
            expected.append(apply_model(desc, model_spm, training, seed, index + 1))
    assert (reference_spm.data == model_spm.data).all(), "the model's image differs from the test's own"
    for index, desc in enumerate(descs):
        if row_scaled(desc):
            bench.expect_written(desc, rowscale_written(desc, model_spm))
        else:
            bench.expect_written(desc, written_bytes(desc, model_spm, training))
        bench.submit(desc, index + 1, seed)
    await bench.drain()
    for done, (flags, code) in zip(bench.dones[-len(descs):], expected):
        assert done["code"] == code, f"done code {done['code']:#x}, expected {code:#x}"
        assert done["error"] == int(code != 0), f"done {done} expected error code {code:#x}"
        assert done["flags"] == flags, f"done flags {done['flags']:#x}, expected {flags:#x}"
    diff = np.nonzero(bench.spm.data != model_spm.data)[0]
    if diff.size:
        listing = ", ".join(f"{a:#x}: {bench.spm.data[a]:#04x}/{model_spm.data[a]:#04x}"
                            for a in diff[:24])
        raise AssertionError(f"{diff.size} scratchpad bytes differ from the expected image "
                             f"(address: got/want): {listing}")
    return expected


@cocotb.test()
async def rowscale_ops(dut):
    """Row scale by alpha and recip, with and without a residual add, over row counts around
    the factor words and blocks, with special values in the sources and the factors."""
    bench = Bench(dut, seed=25)
    await bench.start()
    rng = np.random.default_rng(25)
    seen = 0
    for rowscale in (ROWSCALE_ALPHA, ROWSCALE_RECIP):
        for residual in (0, enc.VEC_RESIDUAL):
            for rows, cols in ((1, 3), (7, 16), (8, 17), (9, 33), (32, 8), (33, 20), (70, 40)):
                ops = residual | int(rng.choice([0, enc.VEC_SCALE, enc.VEC_BIAS | enc.VEC_RELU,
                                                 enc.VEC_SCALE | enc.VEC_GELU]))
                desc = rowscale_case(bench, rng, ops, rows, cols, 0x20000, rowscale,
                                     special=bool(rng.integers(0, 2)), region=0x8000)
                flags, _ = (await run_rowscale(dut, bench, [desc]))[0]
                seen |= flags
                log(dut, f"VEC rowscale {rowscale} ops {ops:#04x} {rows}x{cols}: matches, flags "
                         f"{bench.dones[-1]['flags']:#x}")
    assert seen & 0x7 == 0x7, f"the row scale cases raised flags {seen:#x}, not invalid, overflow and underflow"

    # Flags of the row scale alone: NaN, infinity times zero, overflow, underflow, and trap
    cases = [
        ("NaN factor", 1.0, np.float32(np.nan), 1),
        ("infinity times zero", np.inf, 0.0, 1),
        ("overflow", 3.0e38, 4.0, 2),
        ("underflow", 2.0**-100 * (1 + 2.0**-23), 2.0**-40, 4),
        ("exact subnormal", 2.0**-100, 2.0**-30, 0),
    ]
    for mode in (1, 2):
        for label, x, v, want in cases:
            desc = rowscale_case(bench, rng, 0, 2, 5, 0x40000, ROWSCALE_ALPHA, special=False,
                                 flag_mode=mode)
            bench.spm.write(desc.src_addr, np.array([x] * 5, dtype=np.float32).tobytes())
            bench.spm.write(desc.src_addr + desc.src_pitch, np.array([1.0] * 5, dtype=np.float32).tobytes())
            bench.spm.write(factor_addr(desc), np.array([v, 0.5], dtype=np.float32).tobytes())
            flags, code = (await run_rowscale(dut, bench, [desc]))[0]
            assert flags == want, f"{label}: expected flags {want:#x}, the specification gives {flags:#x}"
            assert code == (ERR_FP_TRAP if mode == 2 and want & 3 else 0)
            log(dut, f"row scale {label}, flag_mode {mode}: flags {flags:#x} code {code:#x}")


@cocotb.test()
async def rowscale_stream(dut):
    """Row-scaled VECs among plain VECs and QUANTs back to back, under random port stalls and
    latency, one of them in place, then an abort in mid-descriptor."""
    bench = Bench(dut, seed=26, stall=0.4, read_jitter=11, write_jitter=11)
    await bench.start()
    rng = np.random.default_rng(26)
    descs = []
    for i in range(14):
        base = i * 0x10000
        kind = int(rng.integers(0, 4))
        if kind < 2:
            ops = int(rng.choice([0, 1, 3, 4, 7, 15, 23, 5]))
            desc = rowscale_case(bench, rng, ops, int(rng.integers(1, 45)), int(rng.integers(1, 40)),
                                 base, int(rng.integers(1, 3)), special=bool(rng.integers(0, 2)),
                                 region=0x3000)
            if i == 3:
                desc.dst_addr = desc.src_addr
        elif kind == 2:
            ops = int(rng.choice([1, 3, 4, 7, 16]))
            desc = vec_desc(ops, int(rng.integers(1, 12)), int(rng.integers(1, 40)), base)
            vec_fill(bench, rng, desc, special=bool(rng.integers(0, 2)))
        else:
            rows, cols = int(rng.integers(1, 5)), int(rng.integers(1, 100))
            desc = quant_desc(int(rng.integers(0, 6)), rows, cols, base, base + 0x8000, base + 0xC000)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, quant_source(rng, rows, cols))
        descs.append(desc)
    await run_rowscale(dut, bench, descs)
    kinds = sum(row_scaled(d) for d in descs)
    log(dut, f"{len(descs)} descriptors, {kinds} of them row-scaled: match in {bench.cycle} cycles")

    # Abort in the middle of a row-scaled VEC, then run one from a fresh factor buffer
    desc = rowscale_case(bench, rng, enc.VEC_RESIDUAL, 60, 40, 0xE0000, ROWSCALE_RECIP, special=False,
                         region=0x4000)
    bench.submit(desc, 1)
    await bench.run(50)
    await bench.abort_and_wait()
    bench.dones.clear()
    desc = rowscale_case(bench, rng, enc.VEC_SCALE, 40, 24, 0xE0000, ROWSCALE_ALPHA, special=False,
                         region=0x4000)
    await run_rowscale(dut, bench, [desc])
    log(dut, f"row-scaled VEC after an abort matches, {bench.reads_checked} word reads inside the "
             f"read footprints")


@cocotb.test()
async def softmax_rowscale(dut):
    """The VQ half of attention over key tiles: a SOFTMAX per tile, a VEC that scales the FP32
    accumulator O in place by alpha after every later tile, and a last VEC by recip, each reading
    the statistics of the SOFTMAX before it. Each descriptor waits for the one before it to
    retire, as the footprint rules order them at the top. Fresh values in O stand in for the
    P V GEMMs, and an abort that finds the engine idle comes between a SOFTMAX and the VEC that
    reads its statistics."""
    bench = Bench(dut, seed=90, stall=0.3, read_jitter=9, write_jitter=9)
    await bench.start()
    rng = np.random.default_rng(90)
    # The causal shape leaves rows 0 to 3 without a visible key and crosses the diagonal in every tile
    for rows, cols, width, tiles, fmt, causal in ((40, 16, 40, 3, 2, 1), (37, 70, 24, 3, SMX_FP32, 0)):
        for tile in range(tiles):
            # Score the tile, keeping the statistics of the tile before it
            desc, end = smx_layout(0x10000, rows, cols, fmt=fmt, init=int(tile == 0), norm=0,
                                   causal=causal, q0=0, k0=tile * cols + 4)
            fill_fp32(bench.spm, desc.src_addr, desc.src_pitch, smx_scores(rng, rows, cols))
            await run_rowscale(dut, bench, [desc])
            if tile == 1:
                await bench.abort_and_wait()
                log(dut, f"abort of the idle engine at cycle {bench.cycle}")

            # Rescale O by alpha, after fresh P V sums on every tile but the first
            pitch = 32 * -(-4 * width // 32)
            fill_fp32(bench.spm, end, pitch, (rng.standard_normal((rows, width)) * 3).astype(np.float32))
            if tile > 0:
                scaled = enc.rowscale_descriptor(ROWSCALE_ALPHA, rows, width, end, end, desc.stats_addr,
                                                 src_pitch=pitch, dst_pitch=pitch, flag_mode=1)
                await run_rowscale(dut, bench, [scaled])
            log(dut, f"SOFTMAX {rows}x{cols} tile {tile}{' and VEC by alpha' if tile else ''}: match")

        # Normalize O by recip
        scaled = enc.rowscale_descriptor(ROWSCALE_RECIP, rows, width, end, end, desc.stats_addr,
                                         src_pitch=pitch, dst_pitch=pitch, flag_mode=1)
        await run_rowscale(dut, bench, [scaled])
        log(dut, f"{tiles} tiles of {rows}x{cols}, O {rows}x{width}: VEC by recip matches")

        # Check that query rows with no visible key end with O = 0
        if causal:
            output = smx_read_fp32(bench.spm, end, pitch, rows, width)
            assert (output[:4] == 0).all(), f"fully masked rows of O are not 0: {output[:4]}"
            assert (output[4:] != 0).any(), "no visible row of O is nonzero"


async def count_sequencer(dut, counts):
    """Count the cycles in which the read sequencer holds a descriptor, and its stalls."""
    seq = dut.u_dut.u_seq
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(seq.busy.value):
            counts["busy"] += 1
            if int(seq.group_valid.value) and not int(seq.group_ready.value):
                counts["stall"] += 1


@cocotb.test()
async def rowscale_throughput(dut):
    """The row scale costs no cycle without a residual add, and one cycle per 32 rows of a
    stripe with one, while every port is ready. The cost is counted in the cycles that the
    read sequencer holds the descriptor, which the latency of the reads does not change."""
    bench = Bench(dut, seed=63, read_jitter=4, write_jitter=4)
    await bench.start()
    counts = {"busy": 0, "stall": 0}
    cocotb.start_soon(count_sequencer(dut, counts))
    rng = np.random.default_rng(63)
    rows, cols = 64, 128
    stripes = cols // 16
    figures = {}
    for residual in (0, enc.VEC_RESIDUAL):
        for rowscale in (0, ROWSCALE_ALPHA):
            ops = enc.VEC_SCALE | enc.VEC_BIAS | residual
            if rowscale:
                desc = rowscale_case(bench, rng, ops, rows, cols, 0x40000, rowscale, special=False,
                                     region=0x10000)
            else:
                desc = vec_desc(ops, rows, cols, 0x40000, region=0x10000)
                vec_fill(bench, rng, desc, special=False)
            start = bench.cycle
            counts.update(busy=0, stall=0)
            await run_rowscale(dut, bench, [desc])
            figures[residual, rowscale] = (counts["busy"], counts["stall"], bench.dones[-1]["cycle"] - start)
    ideal = rows * stripes + 2 * stripes
    factor_cycles = stripes * -(-rows // 32)
    for residual in (0, enc.VEC_RESIDUAL):
        plain, scaled = figures[residual, 0], figures[residual, ROWSCALE_ALPHA]
        lost = scaled[0] - plain[0]
        log(dut, f"VEC {rows}x{cols} scale, bias{', residual' if residual else ''}: sequencer "
                 f"{plain[0]} cycles, {scaled[0]} with the row scale ({lost} lost, {scaled[1]} stalled); "
                 f"issue to retire {plain[2]} and {scaled[2]} cycles, {ideal} ideal")
        allowed = factor_cycles if residual else 0
        assert lost <= allowed, f"the row scale lost {lost} cycles, the specification allows {allowed}"
        assert scaled[1] == 0, f"the sequencer stalled {scaled[1]} cycles with every port ready"

"""CONV with more than 32 output channels"""

import time

import cocotb
import numpy as np

from model import quant, sparse
from tb.axi_memory import MemoryConfig
from tb.env import Env, TestFailure
from tests.softmax.smx_jobs import ELEMENT_BITS, Host, Scenario, ceil_div, fp32_words, pack_codes, words
from tests.sparse import sparse_cases as cases
from tests.sparse.sparse_cases import FMT_E2M1, FMT_E2M3, FMT_E4M3, FMT_MXINT8, MX_BLOCK, ConvCase, ConvRun, Matrix, SparseRows

MEMORY = MemoryConfig.stalls(0.1, read_latency=60, read_jitter=20, write_latency=30, in_order=False)

# Scale spread: every block of every pixel and weight row is multiplied by its own power of two in this range
SCALE_SPREAD = (-4, 4)

# Cases that fit the 32 KiB scratchpad of the reduced top, one job each
DENSE_CASES = [
    ConvCase("E4M3 x E4M3 C=32 c_out=64 3x3", FMT_E4M3, FMT_E4M3, 32, 64, (4, 4), 3, 1, 1),
    ConvCase("E2M3 x E4M3 C=64 c_out=40 2x2", FMT_E2M3, FMT_E4M3, 64, 40, (5, 5), 2, 1, 0),
    ConvCase("MXINT8 C=32 c_out=48 3x3 stride 2", FMT_MXINT8, FMT_MXINT8, 32, 48, (7, 7), 3, 2, 1),
    ConvCase("E2M1 x E2M1 C=64 c_out=64 3x3", FMT_E2M1, FMT_E2M1, 64, 64, (4, 4), 3, 1, 1),
    ConvCase("E4M3 x E2M1 C=96 c_out=40 3x3", FMT_E4M3, FMT_E2M1, 96, 40, (3, 3), 3, 1, 1),
]
SPARSE_CASES = [
    ConvCase("E4M3 x E4M3 C=32 c_out=64 3x3", FMT_E4M3, FMT_E4M3, 32, 64, (4, 4), 3, 1, 1),
    ConvCase("E2M3 x E4M3 C=64 c_out=40 3x3", FMT_E2M3, FMT_E4M3, 64, 40, (4, 4), 3, 1, 1),
    ConvCase("E2M1 x E2M1 C=64 c_out=64 3x3", FMT_E2M1, FMT_E2M1, 64, 64, (4, 4), 3, 1, 1),
]
# Small enough to run beside the dense CONV on the same weights, which must give the same bytes
SPARSE_DENSE_CASES = [
    ConvCase("MXINT8 C=32 c_out=48 2x2", FMT_MXINT8, FMT_MXINT8, 32, 48, (5, 5), 2, 1, 0),
    ConvCase("E4M3 x E2M1 C=40 c_out=40 3x3", FMT_E4M3, FMT_E2M1, 40, 40, (3, 3), 3, 1, 1),
]

# Case at the shipped size: the failing load and CONV of an 8x8x128 E4M3 input, 64 output channels
SHIPPED_CASES = [
    ConvCase("E4M3 x E4M3 C=128 c_out=64 3x3 8x8", FMT_E4M3, FMT_E4M3, 128, 64, (8, 8), 3, 1, 1),
]


def spread_matrix(rng, fmt, rows, k, distribution="gauss", pruned=False):
    """MX rows whose block scales differ from block to block and row to row."""
    blocks = ceil_div(k, MX_BLOCK)
    source = cases.originals(rng, rows, k, distribution).astype(np.float64)
    factor = np.exp2(rng.integers(SCALE_SPREAD[0], SCALE_SPREAD[1] + 1, (rows, blocks)))
    source *= np.repeat(factor, MX_BLOCK, axis=1)[:, :k]
    if pruned:
        source = cases.prune(source)
    source = source.astype(np.float32)
    codes, scales, _ = quant.quantize_matrix(fmt, source)
    clean = codes.astype(np.int64)
    codes = clean.copy()
    codes[:, k:] = rng.integers(0, 1 << ELEMENT_BITS[fmt], codes[:, k:].shape)
    return Matrix(fmt, k, codes, clean, scales.astype(np.int64), source)


def place_dense_weights(builder, case, weights):
    """Weights of each output channel as taps one after the other; returns (w_addr, w_pitch)."""
    taps = case.kernel * case.kernel
    tap_read = cases.dense_read(case.fmt_b, case.c_in)
    pitch = taps * tap_read + 32 * int(builder.rng.integers(0, 2))
    image = builder.garbage((case.c_out - 1) * pitch + taps * tap_read)
    for row in range(case.c_out * taps):
        channel, tap = divmod(row, taps)
        packed = pack_codes(case.fmt_b, weights.codes[row].astype(np.uint8))
        start = channel * pitch + tap * tap_read
        image[start : start + len(packed)] = packed
    return builder.put(image), pitch


def place_sparse_weights(builder, case, weights):
    """Compressed weights with random codes past C and their index rows; returns the descriptor fields."""
    rng = builder.rng
    taps = case.kernel * case.kernel
    nb = ceil_div(case.c_in, MX_BLOCK)
    operand = sparse.compress_conv_weights(case.fmt_b, weights.clean.reshape(case.c_out, taps, nb * MX_BLOCK)[:, :, : case.c_in],
                                           weights.scales.reshape(case.c_out, taps, nb))
    past = ~sparse.keep_below(operand.words, case.c_in, nb * MX_BLOCK)
    values = np.where(past, rng.integers(0, 1 << ELEMENT_BITS[case.fmt_b], past.shape), operand.values)
    stored = SparseRows(case.fmt_b, case.c_in, values, operand.words, weights)
    read = cases.compressed_read(case.fmt_b, taps * nb)
    w_pitch = read + 32 * int(rng.integers(0, 2))
    w_addr = builder.place_rows(case.fmt_b, stored.values, w_pitch, read)
    idx_bytes = 4 * taps * nb
    idx_pitch = words(idx_bytes)
    image = builder.garbage((case.c_out - 1) * idx_pitch + idx_bytes)
    for row in range(case.c_out):
        image[row * idx_pitch : row * idx_pitch + idx_bytes] = np.asarray(stored.words[row], dtype="<u4").tobytes()
    idx_addr = builder.put(image)
    return dict(sparse=1, w_addr=w_addr, w_pitch=w_pitch, **cases.enc.index_fields(idx_addr, idx_pitch))


class ChannelReport:
    """The output channels whose results differ from the model's, for a failure message."""

    def __init__(self, label, case, addr, pitch):
        self.label, self.case, self.addr, self.pitch = label, case, addr, pitch

    def wrong_channels(self, seen, expected):
        out_h, out_w = self.case.out_size
        pixels = out_h * out_w
        span = (pixels - 1) * self.pitch + 4 * self.case.c_out
        left = fp32_words(seen(self.addr, span), pixels, self.case.c_out, self.pitch)
        right = fp32_words(expected(self.addr, span), pixels, self.case.c_out, self.pitch)
        return sorted(int(channel) for channel in np.nonzero((left != right).any(axis=0))[0])


def ranges(values):
    """Runs of consecutive numbers as text, such as 32..63."""
    spans, start = [], None
    for index, value in enumerate(values):
        if start is None:
            start = value
        if index + 1 == len(values) or values[index + 1] != value + 1:
            spans.append(f"{start}..{value}" if value != start else f"{value}")
            start = None
    return ", ".join(spans)


def add_job(scenario, case, mode):
    """One CONV job: mode is dense, sparse, or both on the same 2:4 weights; returns its ConvRuns and ChannelReports."""
    rng = scenario.rng
    builder = cases.SparseBuilder(scenario)
    height, width = case.size
    taps = case.kernel * case.kernel
    nb = ceil_div(case.c_in, MX_BLOCK)
    ifm = spread_matrix(rng, case.fmt_a, height * width, case.c_in)
    weights = spread_matrix(rng, case.fmt_b, case.c_out * taps, case.c_in, "student", pruned=mode != "dense")

    # Stage the input, the weight scales and the weights
    ifm_addr, pixel_pitch, ifm_scale, ifm_scale_pitch = builder.place_matrix(ifm, int(rng.integers(0, 2)))
    w_scale, w_scale_pitch = builder.place_scales(weights.scales.reshape(case.c_out, taps * nb), int(rng.integers(0, 3)))
    variants = []
    if mode in ("dense", "both"):
        w_addr, w_pitch = place_dense_weights(builder, case, weights)
        variants.append(("dense", dict(w_addr=w_addr, w_pitch=w_pitch)))
    if mode in ("sparse", "both"):
        variants.append(("sparse", place_sparse_weights(builder, case, weights)))

    # Add the CONVs and the stores of their results
    out_h, out_w = case.out_size
    pixels = out_h * out_w
    pitch = words(4 * case.c_out)
    common = dict(fmt_a=case.fmt_a, fmt_b=case.fmt_b, kernel_h_m1=case.kernel - 1, kernel_w_m1=case.kernel - 1, stride_m1=case.stride - 1,
                  pad=case.pad, c_in=case.c_in, c_out=case.c_out, in_h=height, in_w=width, out_h=out_h, out_w=out_w, ifm_addr=ifm_addr,
                  ifm_scale_addr=ifm_scale, ifm_scale_pitch=ifm_scale_pitch, pixel_pitch=pixel_pitch, w_scale_addr=w_scale,
                  w_scale_pitch=w_scale_pitch, out_pitch=pitch, **cases.enc.signal_fields(cases.SEM_DONE))
    ifm_values, weight_values = cases.conv_values(case, ifm, weights)
    runs, reports, stored = [], [], []
    for kind, fields in variants:
        out = builder.spm.take(pixels * pitch)
        builder.work.append(cases.enc.Conv(out_addr=out, **fields, **common))
        builder.done += 1
        dest = builder.store(out, 4 * case.c_out, pixels, pitch)
        label = f"{kind} CONV {case.label}"
        runs.append(ConvRun(label, case, ifm_values, weight_values, dest, pitch))
        reports.append(ChannelReport(label, case, dest, pitch))
        stored.append(dest)
    checks = [run.check for run in runs]
    if mode == "both":
        checks.append(cases.same_bytes(f"CONV {case.label}", stored[1], stored[0], 4 * case.c_out, pixels, pitch))
    scenario.add(f"{mode} CONV {case.label}", builder.body(), checks)
    return runs, reports, (len(np.unique(ifm.scales)), len(np.unique(weights.scales)))


async def run_cases(dut, jobs, max_cycles=2_000_000):
    """Run the CONV jobs against the model byte for byte, then against onnxruntime within the bound."""
    env = Env(dut, config=MEMORY)
    await env.start()
    model = env.new_model()
    host = Host.for_env(env, model)
    rng = np.random.default_rng(env.seed)
    scenario = Scenario(host, rng)
    runs, reports = [], []
    for case, mode in jobs:
        added, channel_reports, scales = add_job(scenario, case, mode)
        runs += added
        reports += channel_reports
        dut._log.info("%s CONV %s: %d distinct input scales, %d distinct weight scales", mode, case.label, *scales)

    started = time.monotonic()
    begin = env.cycle()
    failures = []
    try:
        results = await env.run(scenario.ring, model, use_irq=True, max_cycles=max_cycles)
        dut._log.info("%d jobs in %d cycles: memory image, records and registers match the model", len(results), env.cycle() - begin)
    except TestFailure as failure:
        results = None
        failures.append(f"against the model: {failure}")
        for report in reports:
            wrong = report.wrong_channels(host.read, model.mem.read)
            text = f"{report.label}: {len(wrong)} of {report.case.c_out} output channels differ from the model" + (
                f" ({ranges(wrong)})" if wrong else "")
            dut._log.error(text) if wrong else dut._log.info(text)
            if wrong:
                failures.append(text)

    # Hold every output to onnxruntime on the dequantized tensors
    for run in runs:
        bad = run.check(host.read)
        if bad:
            dut._log.error("; ".join(bad))
            failures += bad
        else:
            dut._log.info("%s: %d outputs within the bound around onnxruntime", run.label, run.checked)
    if results is not None:
        failures += scenario.judge(results) + scenario.unjudged()
    dut._log.info("run and checks done in %.0f s, %d failures", time.monotonic() - started, len(failures))
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + " | ".join(failures[:6]))


@cocotb.test()
async def conv_wide(dut):
    """Dense and 2:4 sparse CONVs with 40 to 64 output channels in five format pairs, scales spread over blocks and pixels."""
    jobs = [(case, "dense") for case in DENSE_CASES] + [(case, "sparse") for case in SPARSE_CASES]
    jobs += [(case, "both") for case in SPARSE_DENSE_CASES]
    await run_cases(dut, jobs)


@cocotb.test()
async def conv_wide_shipped(dut):
    """The 8x8x128 E4M3 CONV with 64 output channels at the shipped size, dense."""
    await run_cases(dut, [(case, "dense") for case in SHIPPED_CASES])

"""Array tests of short tiles behind a slow drain, and of scale reuse"""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from array_env import (
    Allocator,
    ConvCase,
    Engine,
    GemmCase,
    drain_accepted,
    place_conv,
    place_dwconv,
    place_gemm,
)
from model import conv as model_conv
from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model.memory import SPM_BYTES, SystemMemory
from model.npu import Context

SEED = int(os.environ.get("COCOTB_RANDOM_SEED", "1"))

# Groups of the reload and drain ports
BACK_PORTS = ("reload", "reload_second", "drain", "drain_second")


def dims(dut):
    return int(dut.ROWS.value), int(dut.COLS.value)


def training(dut):
    return int(dut.TRAINING.value) == 1


def hold_back_ports(engine, stall, names=BACK_PORTS):
    """Drop ready on the named reload and drain ports only, and with the
    drain on the AXI store channels."""
    engine.spm.stall = 0.0
    engine.spm.read_jitter = engine.spm.write_jitter = 0
    engine.spm.port_stall = {name: stall for name in names}
    engine.axi.stall = stall if "drain" in names else 0.0


def stall_everywhere(engine, stall, jitter):
    engine.spm.stall = stall
    engine.spm.read_jitter = engine.spm.write_jitter = jitter
    engine.spm.port_stall = {}
    engine.axi.stall = stall


class Reference:
    """The model's scratchpad and system memory, kept in step with the testbench."""

    def __init__(self, engine, trained):
        self.engine = engine
        self.training = trained
        self.mem = SystemMemory()
        self.sync()

    def sync(self):
        """Take the testbench's scratchpad image as it stands."""
        self.spm = self.engine.spm.image.copy()

    def context(self):
        return Context(self.training, self.spm, self.mem, SPM_BYTES, array_rows=self.engine.rows,
                       array_cols=self.engine.cols)

    def apply(self, desc):
        """Check a descriptor as the command processor would, then run it on the model's images."""
        unit = model_gemm if desc.opcode == enc.OP_GEMM else model_conv
        ctx = self.context()
        unit.check(desc, ctx)
        unit.execute(desc, ctx)


def describe(desc):
    name = enc.OPCODE_NAMES.get(desc.opcode, "?")
    formats = f"{fm.FORMAT_NAMES[desc.fmt_a]}x{fm.FORMAT_NAMES[desc.fmt_b]}"
    if desc.opcode == enc.OP_GEMM:
        shape = f"M={desc.m} N={desc.n} K={desc.k} panel={desc.panel}"
    else:
        shape = (f"C={desc.c_in} Cout={desc.c_out} {desc.in_h}x{desc.in_w} kernel {desc.kernel_h_m1 + 1}x"
                 f"{desc.kernel_w_m1 + 1} stride {desc.stride_m1 + 1} pad {desc.pad}")
    return f"{name} {formats} {shape} acc={desc.acc} out_kind={desc.out_kind}"


def result_rows(desc):
    """(first byte, bytes) of every result row."""
    if desc.opcode == enc.OP_GEMM:
        count, width = desc.m, desc.n
    else:
        count = desc.out_h * desc.out_w
        width = desc.c_in if desc.opcode == enc.OP_DWCONV else desc.c_out
    base = desc.out_mem_addr if desc.out_kind else desc.out_addr
    return [(base + row * desc.out_pitch, 4 * width) for row in range(count)]


def tile_sizes(desc, rows, cols):
    """Rows of every tile in the order of the tile walk."""
    if desc.opcode == enc.OP_GEMM:
        order = model_gemm.tile_rows(desc.m, desc.n, max(1, desc.panel), rows, cols)
    else:
        width = desc.c_in if desc.opcode == enc.OP_DWCONV else desc.c_out
        order = model_gemm.tile_rows(desc.out_h * desc.out_w, width, 1, rows, cols)
    sizes = []
    previous = None
    for row, first_col, _ in order:
        tile = (row // rows, first_col)
        if tile != previous:
            sizes.append(0)
            previous = tile
        sizes[-1] += 1
    return sizes


def check_results(dut, engine, reference, descs, label):
    """Compare the scratchpad on every byte the model defines, and every stored row."""
    spm = engine.spm.image
    wrong = np.argwhere((spm.data != reference.spm.data) & reference.spm.defined)
    if wrong.size:
        byte = int(wrong[0][0])
        owner = next((describe(d) for d in descs for lo, size in result_rows(d)
                      if not d.out_kind and lo <= byte < lo + size), "outside every result")
        raise AssertionError(f"{label}: {wrong.size} scratchpad bytes differ from the model, first at {byte:#x} "
                             f"({spm.data[byte]:#04x}, expected {reference.spm.data[byte]:#04x}), {owner}")
    stored = 0
    for desc in descs:
        if not desc.out_kind:
            continue
        for lo, size in result_rows(desc):
            got = engine.axi.read(lo, size)
            expected = reference.mem.read(lo, size)
            assert got == expected, f"{label}: stored row at {lo:#x} differs from the model, {describe(desc)}"
            stored += size // 4
    results = sum(size // 4 for d in descs if not d.out_kind for _, size in result_rows(d))
    dut._log.info("%s: %d scratchpad and %d stored results match the model", label, results, stored)


def backlog(engine, descs, first_end, first_commit, first_store):
    """Most tiles whose last K-step had entered row 0 while the writes of their
    rows had not all completed, counting scratchpad commits and store handshakes."""
    sizes = [size for desc in descs for size in tile_sizes(desc, engine.rows, engine.cols)]
    writes = sorted([cycle for cycle, _, _ in engine.spm.commits[first_commit:]]
                    + [cycle for cycle, _ in engine.axi.taken[first_store:]])
    drained = []
    total = 0
    for size in sizes:
        total += size
        drained.append(writes[total - 1] if total <= len(writes) else None)
    most = 0
    for index, end in enumerate(engine.tile_ends[first_end:first_end + len(sizes)]):
        open_tiles = sum(1 for tile in range(index + 1) if drained[tile] is None or drained[tile] > end)
        most = max(most, open_tiles)
    return most


def overlaps(first, second):
    return any(lo < other_hi and other_lo < hi for lo, hi in first for other_lo, other_hi in second)


def check_disjoint(reference, descs, label):
    """Descriptors issued back to back must not write bytes that another of them
    reads or writes, since only the command processor orders those."""
    ctx = reference.context()
    prints = [(model_gemm if d.opcode == enc.OP_GEMM else model_conv).footprint(d, ctx) for d in descs]
    for index, first in enumerate(prints):
        for other, second in enumerate(prints[index + 1:], index + 1):
            clash = (overlaps(first.spm_write, second.spm_read + second.spm_write)
                     or overlaps(second.spm_write, first.spm_read)
                     or overlaps(first.mem_write, second.mem_write))
            assert not clash, f"{label}: descriptors {index} and {other} share bytes that one of them writes"


async def run_group(dut, engine, reference, descs, label, limit=400000):
    """Issue descriptors back to back, wait for their dones and compare the images with the model's."""
    check_disjoint(reference, descs, label)
    reference.sync()
    for desc in descs:
        reference.apply(desc)
    first = len(engine.done)
    marks = (len(engine.tile_ends), len(engine.spm.commits), len(engine.axi.taken))
    start = engine.cycle
    for offset, desc in enumerate(descs):
        await engine.issue(first + offset, desc)
    await engine.wait_done(first + len(descs), limit)
    done = engine.done[first:]
    assert [d[0] for d in done] == list(range(first, first + len(descs))), f"{label}: done out of order {done}"
    assert not any(d[1] for d in done), f"{label}: done reported an error {done}"
    await engine.wait_idle(2000)
    while engine.spm.pending():
        await RisingEdge(dut.clk)
    check_results(dut, engine, reference, descs, label)
    dut._log.info("%s: %d descriptors in %d cycles, at most %d finished tiles ahead of the drain", label,
                  len(descs), engine.cycle - start, backlog(engine, descs, *marks))


def fill_partial_sums(engine, rng, desc):
    """Give an acc=load descriptor finite FP32 partial sums in its result rows."""
    for lo, size in spm_result_rows(desc):
        values = rng.normal(0.0, 4.0, size // 4).astype("<f4")
        engine.spm.image.write(lo, values.tobytes())


def spm_result_rows(desc):
    """Result rows in the scratchpad, where acc=load reads its partial sums."""
    if desc.opcode == enc.OP_GEMM:
        count, width = desc.m, desc.n
    else:
        count = desc.out_h * desc.out_w
        width = desc.c_in if desc.opcode == enc.OP_DWCONV else desc.c_out
    return [(desc.out_addr + row * desc.out_pitch, 4 * width) for row in range(count)]


def short_gemms(engine, rng, alloc, trained, count_scale=1):
    """GEMMs of 1 to 14 K-steps per tile over several stripes, column tiles and panels."""
    rows, cols = engine.rows, engine.cols
    formats = [(fm.FMT_E4M3, (32, 96, 160, 224)), (fm.FMT_E2M1, (32, 128, 224)), (fm.FMT_MXINT8, (32, 64))]
    if trained:
        formats.append((fm.FMT_BF16, (4, 24, 56)))
    descs = []
    index = 0
    for fmt, ks in formats:
        for k in ks:
            acc = index % 2
            out_kind = int(trained and index % 3 == 2)
            m = (3 + index % 2) * rows // count_scale + 1 + index % 3
            n = (3 + index % 3) * cols // count_scale + index % 2
            case = GemmCase(fmt, fmt, max(m, 1), max(n, 1), k, acc=acc, panel=1 + index % 3, out_kind=out_kind,
                            out_mem_addr=0x1_0000_0000 + index * 0x10_0000 if out_kind else 0)
            place_gemm(engine.spm, case, alloc, rng, pitch_slack=index % 2)
            desc = case.descriptor()
            if acc:
                fill_partial_sums(engine, rng, desc)
            descs.append(desc)
            index += 1
    return descs


@cocotb.test()
async def pileup_gemm(dut):
    """Short-tile GEMMs with the reload and drain ports held back, then with
    stalls on every port, each against the model."""
    rows, cols = dims(dut)
    trained = training(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED)
    rng = np.random.default_rng(SEED)
    reference = Reference(engine, trained)
    scale = 2 if rows >= 16 else 1

    # Hold back the reload and drain on most cycles, together and each alone
    for stall, names, label in ((0.85, BACK_PORTS, "reload and drain"), (0.9, BACK_PORTS[2:], "drain alone"),
                                (0.85, BACK_PORTS[:2], "reload alone"), (0.6, BACK_PORTS, "reload and drain")):
        hold_back_ports(engine, stall, names)
        descs = short_gemms(engine, rng, Allocator(), trained, scale)
        await run_group(dut, engine, reference, descs, f"GEMMs, {label} ready {1 - stall:.2f}")

    # Drop ready on every port, with late responses
    stall_everywhere(engine, 0.4, 6)
    descs = short_gemms(engine, rng, Allocator(), trained, scale)
    await run_group(dut, engine, reference, descs, "GEMMs, stalls on every port")

    # Continue one GEMM's sums twice with acc=load, each waiting for the last
    hold_back_ports(engine, 0.85)
    alloc = Allocator()
    first = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 3 * rows + 2, 3 * cols + 1, 64, panel=2)
    place_gemm(engine.spm, first, alloc, rng)
    await run_group(dut, engine, reference, [first.descriptor()], "K split, first part")
    for k in (32, 96):
        case = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, first.m, first.n, k, acc=1, panel=3, out_addr=first.out_addr,
                        out_pitch=first.out_pitch)
        place_gemm(engine.spm, case, alloc, rng)
        await run_group(dut, engine, reference, [case.descriptor()], f"K split, acc=load K={k}")


def depthwise_shapes(rows, cols):
    # fmt_a, fmt_b, C, H, W, kh, kw, stride, pad
    c = 3 * cols + 2
    return [
        (fm.FMT_E4M3, fm.FMT_E4M3, c, 5, 5, 3, 3, 1, 1),
        (fm.FMT_MXINT8, fm.FMT_MXINT8, c + 3, 4, 6, 1, 1, 1, 0),
        (fm.FMT_E2M1, fm.FMT_E5M2, 2 * cols + 1, 5, 4, 1, 2, 1, 0),
        (fm.FMT_E4M3, fm.FMT_E2M3, 40, 6, 5, 2, 1, 2, 0),
        (fm.FMT_E5M2, fm.FMT_E4M3, c, 7, 6, 3, 3, 2, 1),
    ]


@cocotb.test()
async def pileup_dwconv(dut):
    """DWCONVs of 1 to 9 taps and 1x1 CONVs with acc=load behind a held-back
    reload and drain, then with stalls on every port."""
    rows, cols = dims(dut)
    trained = training(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 1)
    rng = np.random.default_rng(SEED + 1)
    reference = Reference(engine, trained)

    async def round_of(label, acc_pattern):
        alloc = Allocator()
        descs = []
        shapes = depthwise_shapes(rows, cols)
        if trained:
            shapes.append((fm.FMT_BF16, fm.FMT_BF16, 3 * cols, 5, 5, 3, 3, 1, 1))
        for index, (fa, fb, c, h, w, kh, kw, s, p) in enumerate(shapes):
            case = ConvCase(fa, fb, c, h, w, c, kh, kw, s, p, acc=acc_pattern[index % len(acc_pattern)])
            place_dwconv(engine.spm, case, alloc, rng, slack=index % 2)
            if trained and index == 2:
                case.out_kind = 1
                case.out_mem_addr = 0x2_0000_0000
            desc = case.descriptor(depthwise=True)
            if case.acc:
                fill_partial_sums(engine, rng, desc)
            descs.append(desc)

        # One K block per tile: 1x1 CONVs with C of 32 and below
        for index, (fa, c, cout) in enumerate(((fm.FMT_E4M3, 32, 3 * cols + 1), (fm.FMT_E2M1, 20, 2 * cols))):
            case = ConvCase(fa, fa, c, 5, 6, cout, 1, 1, 1, 0, acc=1)
            place_conv(engine.spm, case, alloc, rng, slack=index)
            desc = case.descriptor()
            fill_partial_sums(engine, rng, desc)
            descs.append(desc)
        await run_group(dut, engine, reference, descs, label)

    hold_back_ports(engine, 0.85)
    await round_of("DWCONV and 1x1 CONV, reload and drain ready 0.15", (1,))
    hold_back_ports(engine, 0.7)
    await round_of("DWCONV and 1x1 CONV, reload and drain ready 0.30", (1, 0))
    stall_everywhere(engine, 0.4, 6)
    await round_of("DWCONV and 1x1 CONV, stalls on every port", (1, 1, 0))


# Abort points: reload and drain stall, tiles of the second GEMM in, store it to memory
ABORT_POINTS = ((0.85, 3, 0), (0.95, 1, 1), (0.7, 6, 0))


@cocotb.test()
async def pileup_abort(dut):
    """Abort while short acc=load tiles wait for a held-back drain, then run
    an acc=load GEMM and a DWCONV cleanly, at three points."""
    rows, cols = dims(dut)
    trained = training(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 2)
    rng = np.random.default_rng(SEED + 2)
    reference = Reference(engine, trained)
    alloc = Allocator()
    for stall, point, store in ABORT_POINTS:
        hold_back_ports(engine, stall)
        index = len(engine.done)
        if alloc.next > SPM_BYTES // 2:
            alloc = Allocator()

        # Start two GEMMs of short tiles and abort in the second. The second
        # is taken once the first's tile walk is done, so the abort comes
        # while tiles of both can wait for the drain.
        descs = []
        for offset, (fmt, k) in enumerate(((fm.FMT_E4M3, 64), (fm.FMT_E2M1, 96))):
            out_kind = int(trained and store and offset == 1)
            case = GemmCase(fmt, fmt, 4 * rows + 1, 4 * cols, k, acc=1, panel=2, out_kind=out_kind,
                            out_mem_addr=0x3_0000_0000 + index * 0x10_0000 if out_kind else 0)
            place_gemm(engine.spm, case, alloc, rng)
            desc = case.descriptor()
            fill_partial_sums(engine, rng, desc)
            descs.append(desc)
        tiles_first = len(tile_sizes(descs[0], rows, cols))
        base_tiles = len(engine.tile_ends)
        base_done = index
        for offset, desc in enumerate(descs):
            await engine.issue(index + offset, desc)
        for _ in range(200000):
            await RisingEdge(dut.clk)
            if len(engine.tile_ends) - base_tiles >= tiles_first + point:
                break
        assert len(engine.tile_ends) - base_tiles >= tiles_first + point, f"the second GEMM never got {point} tiles in"
        finished = len(engine.tile_ends) - base_tiles
        committed = len(engine.spm.commits)
        dut.abort.value = 1
        await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, 2)
        accepted_at_abort = drain_accepted(engine)

        # A drain request already waiting for ready may still be taken
        held = [engine.spm.port(name).held for name in ("drain", "drain_second")]
        await engine.wait_idle(5000)
        await ClockCycles(dut.clk, 5)
        await ReadOnly()
        assert int(dut.idle.value) == 1, "idle dropped while abort is held"
        late = drain_accepted(engine) - accepted_at_abort
        waiting = sum(request is not None for request in held)
        assert late <= waiting, f"{late} drain writes taken after the abort, {waiting} were waiting for ready"
        await RisingEdge(dut.clk)
        dut.abort.value = 0
        reported = engine.done[base_done:]
        dut._log.info("abort with ready %.2f: %d tiles at row 0, %d rows committed, %d descriptors done, %d drain "
                      "writes taken after it of %d waiting", 1 - stall, finished, committed, len(reported), late, waiting)
        assert all(d[0] == index and not d[1] for d in reported), f"done after abort: {reported}"
        while engine.spm.pending():
            await RisingEdge(dut.clk)

        # Run clean descriptors on the image the abort left
        case = GemmCase(fm.FMT_E4M3, fm.FMT_E4M3, 3 * rows + 1, 3 * cols + 1, 96, acc=1, panel=2)
        place_gemm(engine.spm, case, alloc, rng)
        gemm_desc = case.descriptor()
        fill_partial_sums(engine, rng, gemm_desc)
        dw = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, 2 * cols + 3, 5, 5, 0, 3, 3, 1, 1, acc=1)
        place_dwconv(engine.spm, dw, alloc, rng)
        dw_desc = dw.descriptor(depthwise=True)
        fill_partial_sums(engine, rng, dw_desc)
        await run_group(dut, engine, reference, [gemm_desc, dw_desc], f"after the abort at ready {1 - stall:.2f}")


def rewrite_scales(engine, rng, ranges):
    """Give every scale byte of the ranges a new value, different from the old one."""
    for lo, hi in ranges:
        old = engine.spm.image.data[lo:hi].astype(np.int64)
        new = 118 + (old - 118 + rng.integers(1, 17, size=hi - lo)) % 18
        engine.spm.image.write(lo, new.astype(np.uint8).tobytes())


def model_results(reference, image, desc):
    """The model's results of one descriptor run alone on an image, as FP32 bits per row."""
    spm = image.copy()
    ctx = Context(reference.training, spm, SystemMemory(), SPM_BYTES, array_rows=reference.engine.rows,
                  array_cols=reference.engine.cols)
    (model_gemm if desc.opcode == enc.OP_GEMM else model_conv).execute(desc, ctx)
    source = ctx.mem if desc.out_kind else spm
    return np.array([np.frombuffer(source.read(lo, size), dtype="<u4") for lo, size in result_rows(desc)])


def check_rewrite_matters(dut, reference, before, after, desc, label):
    """Every result row and column must change with the new scales, so a lane
    that kept an old scale word gives a wrong result. Rows whose taps all lie
    in the padding stay +0 and are left out."""
    old = model_results(reference, before, desc)
    changed = old != model_results(reference, after, desc)
    zero = (old == 0) & ~changed
    assert (changed.any(axis=1) | zero.all(axis=1)).all() and (changed.any(axis=0) | zero.all(axis=0)).all(), \
        f"{label}: the scale rewrite leaves a result row or column unchanged"
    dut._log.info("%s: the scale rewrite changes %d of %d results", label, changed.sum(), changed.size)


def scale_ranges(desc):
    """Scale bytes a descriptor reads, as byte ranges."""
    if desc.opcode == enc.OP_GEMM:
        return model_gemm.scale_ranges(desc, "a") + model_gemm.scale_ranges(desc, "b")
    blocks = model_conv.channel_blocks(desc)
    taps = model_conv.taps(desc)
    used = np.unique(model_conv.source_pixels(desc))
    ranges = []
    if desc.fmt_a != fm.FMT_BF16:
        ranges += [(desc.ifm_scale_addr + int(p) * desc.ifm_scale_pitch,
                    desc.ifm_scale_addr + int(p) * desc.ifm_scale_pitch + blocks) for p in used if p >= 0]
    if desc.fmt_b != fm.FMT_BF16:
        count, length = (taps, blocks) if desc.opcode == enc.OP_DWCONV else (desc.c_out, taps * blocks)
        ranges += [(desc.w_scale_addr + row * desc.w_scale_pitch, desc.w_scale_addr + row * desc.w_scale_pitch + length)
                   for row in range(count)]
    return ranges


@cocotb.test()
async def scale_reuse(dut):
    """GEMM, CONV and DWCONV pairs that read the same scale words, with the
    scale bytes rewritten while the engine is idle between descriptors."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 3)
    rng = np.random.default_rng(SEED + 3)
    reference = Reference(engine, training(dut))

    # One tile each, so that every lane reads the same scale words every time
    alloc = Allocator()
    gemm = GemmCase(fm.FMT_E4M3, fm.FMT_E2M3, rows, cols, 96)
    place_gemm(engine.spm, gemm, alloc, rng)
    wide = GemmCase(fm.FMT_MXINT8, fm.FMT_MXINT8, 2 * rows + 1, 2 * cols + 1, 200, panel=2)
    place_gemm(engine.spm, wide, alloc, rng, pitch_slack=1)
    conv = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, 40, 4, 4, cols, 3, 3, 1, 1)
    place_conv(engine.spm, conv, alloc, rng, slack=1)
    dw = ConvCase(fm.FMT_E2M1, fm.FMT_E4M3, 2 * cols + 5, 4, 5, 0, 3, 3, 1, 1)
    place_dwconv(engine.spm, dw, alloc, rng)
    descs = {"GEMM": gemm.descriptor(), "GEMM MXINT8": wide.descriptor(), "CONV": conv.descriptor(),
             "DWCONV": dw.descriptor(depthwise=True)}

    # Point the CONV's and DWCONV's scales at the GEMM's A scales, so the
    # modes also meet on one scale word
    shared = descs["GEMM"].a_scale_addr
    mixed_conv = conv.descriptor()
    mixed_conv.ifm_scale_addr = shared
    mixed_dw = dw.descriptor(depthwise=True)
    mixed_dw.w_scale_addr = shared + 1

    sequence = [("GEMM", descs["GEMM"])] * 3 + [("CONV", descs["CONV"])] * 3 + [("DWCONV", descs["DWCONV"])] * 3
    sequence += [("GEMM MXINT8", descs["GEMM MXINT8"])] * 2
    sequence += [("GEMM", descs["GEMM"]), ("CONV on GEMM scales", mixed_conv), ("GEMM", descs["GEMM"]),
                 ("DWCONV on GEMM scales", mixed_dw), ("CONV on GEMM scales", mixed_conv)]
    ranges = sorted({r for _, desc in sequence for r in scale_ranges(desc)})
    for stall, label in ((0.0, "no stalls"), (0.3, "stalls")):
        stall_everywhere(engine, stall, 4 if stall else 0)
        for index, (name, desc) in enumerate(sequence):
            before = engine.spm.image.copy()
            rewrite_scales(engine, rng, ranges)
            check_rewrite_matters(dut, reference, before, engine.spm.image, desc, f"{name} #{index}")
            await run_group(dut, engine, reference, [desc], f"{name} #{index}, {label}", limit=100000)


def restripe_scales(engine, alloc, rng, case, depthwise, ifm_pitch, w_pitch, ifm_offset, w_offset):
    """Give a convolution fresh scales at the given pitches, starting the given
    bytes past a word boundary."""
    blocks = case.cblocks
    pixels = case.in_h * case.in_w
    w_rows, w_length = (case.taps, blocks) if depthwise else (case.c_out, case.taps * blocks)
    ifm_base = alloc.take(ifm_pitch * pixels + 64) + ifm_offset
    w_base = alloc.take(w_pitch * w_rows + 64) + w_offset
    for pixel in range(pixels):
        engine.spm.image.write(ifm_base + pixel * ifm_pitch, rng.integers(118, 136, blocks, dtype=np.uint8).tobytes())
    for row in range(w_rows):
        engine.spm.image.write(w_base + row * w_pitch, rng.integers(118, 136, w_length, dtype=np.uint8).tobytes())
    case.ifm_scale_addr, case.ifm_scale_pitch = ifm_base, ifm_pitch
    case.w_scale_addr, case.w_scale_pitch = w_base, w_pitch


@cocotb.test()
async def conv_scale_straddle(dut):
    """CONVs whose tap and pixel scales straddle scale words at odd byte
    offsets, C of 40, 96 and 160 and strides 1 to 3, under stalls."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 4)
    stall_everywhere(engine, 0.3, 4)
    rng = np.random.default_rng(SEED + 4)
    reference = Reference(engine, training(dut))
    alloc = Allocator()
    shapes = [
        # fmt_a, fmt_b, C, H, W, Cout, kh, kw, stride, pad
        (fm.FMT_E4M3, fm.FMT_E4M3, 40, 6, 6, cols + 1, 3, 3, 1, 1),
        (fm.FMT_E2M3, fm.FMT_E4M3, 96, 7, 5, cols, 3, 3, 2, 1),
        (fm.FMT_MXINT8, fm.FMT_MXINT8, 160, 7, 7, cols + 2, 3, 3, 3, 1),
        (fm.FMT_E2M1, fm.FMT_E3M2, 160, 5, 6, 2 * cols, 2, 2, 1, 0),
        (fm.FMT_E5M2, fm.FMT_E2M1, 96, 6, 6, cols, 3, 2, 3, 2),
        (fm.FMT_E4M3, fm.FMT_E5M2, 40, 9, 7, 2 * cols + 1, 5, 5, 2, 2),
    ]
    descs = []
    for index, (fa, fb, c, h, w, cout, kh, kw, s, p) in enumerate(shapes):
        case = ConvCase(fa, fb, c, h, w, cout, kh, kw, s, p)
        place_conv(engine.spm, case, alloc, rng, slack=0)

        # Lay both scale tensors out at odd offsets and pitches, so a tap's
        # or pixel's scales run across a word boundary
        ifm_pitch = case.cblocks + 1 + index % 3
        w_pitch = case.taps * case.cblocks + 1 + index % 2
        restripe_scales(engine, alloc, rng, case, False, ifm_pitch, w_pitch, 31 - 2 * index, 29 - 2 * index)
        descs.append(case.descriptor())
        dut._log.info("CONV C=%d stride %d: input scales at %#x pitch %d, weight scales at %#x pitch %d", c, s,
                      case.ifm_scale_addr, ifm_pitch, case.w_scale_addr, w_pitch)
    await run_group(dut, engine, reference, descs, "CONVs with straddling scales")

    # The same CONVs one at a time with their scales rewritten in between
    ranges = sorted({r for desc in descs for r in scale_ranges(desc)})
    for index, desc in enumerate(descs):
        before = engine.spm.image.copy()
        rewrite_scales(engine, rng, ranges)
        check_rewrite_matters(dut, reference, before, engine.spm.image, desc, f"CONV #{index}")
        await run_group(dut, engine, reference, [desc], f"CONV #{index} after a scale rewrite")


@cocotb.test()
async def scale_alias(dut):
    """Scale words of one lane that lie 1 to 32 KiB apart, so that their word
    addresses share the low bits, each against the model."""
    rows, cols = dims(dut)
    engine = Engine(dut, rows, cols)
    await engine.start(seed=SEED + 5)
    stall_everywhere(engine, 0.2, 2)
    rng = np.random.default_rng(SEED + 5)
    reference = Reference(engine, training(dut))
    descs = []
    alloc = Allocator()

    # A lane's rows one stripe apart, and a B lane's one column tile apart
    for span in (1024, 32768):
        case = GemmCase(fm.FMT_E4M3, fm.FMT_E2M3, 3 * rows + 1, 3 * cols + 1, 64, panel=2,
                        a_scale_pitch=span // rows, b_scale_pitch=span // cols)
        place_gemm(engine.spm, case, alloc, rng)
        descs.append(case.descriptor())
        await run_group(dut, engine, reference, descs[-1:], f"GEMM, scales of a lane {span} bytes apart")

    # Neighbouring pixels and taps 1 KiB, 4 KiB and 8 KiB apart
    conv = ConvCase(fm.FMT_E4M3, fm.FMT_E4M3, 40, 6, 6, 2 * cols + 1, 3, 3, 1, 1)
    place_conv(engine.spm, conv, alloc, rng)
    restripe_scales(engine, alloc, rng, conv, False, 4096, 32768 // cols, 0, 7)
    dw = ConvCase(fm.FMT_E4M3, fm.FMT_E2M1, 2 * cols + 3, 6, 6, 0, 3, 3, 1, 1)
    place_dwconv(engine.spm, dw, alloc, rng)
    restripe_scales(engine, alloc, rng, dw, True, 1024, 8192, 3, 0)
    descs += [conv.descriptor(), dw.descriptor(depthwise=True)]
    await run_group(dut, engine, reference, descs[-2:], "CONV and DWCONV, scales of a lane KiB apart")

    # All of them back to back
    await run_group(dut, engine, reference, descs, "every descriptor again, back to back")

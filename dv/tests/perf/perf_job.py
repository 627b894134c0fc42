#!/usr/bin/env python3
"""Shipped-size rate tests in the SV testbench: stimulus files, and the check against the model and the targets"""

import argparse
import asyncio
import dataclasses
import logging
import random
import re
import sys
import time
from pathlib import Path
from types import SimpleNamespace

import numpy as np

from checks import conv as conv_check
from model import encode as enc
from model.npu import Npu
from tb.env import ERR_VALID, IRQ_ALL, REGS, TestFailure, dma_load, dma_store, wait
from tb.operands import check_bound, make_operand, result_values
from tests.softmax.smx_jobs import as_fp32, fp32_words, pack_codes
from tests.sparse.sparse_cases import ConvCase, conv_values, make_matrix
from gate_job import DUMPED_REGS, LINE_BYTES, STEP_REGS, Dump, Image
from test_top import DEST, RING_BASE, SOURCE, SPARSE_INDEX_OFFSET, compressed_b, record_addr, target4_job
from test_top_perf import DMA_READ_IDS, TILE, UNDER_GEMM_PIECE_BYTES, UNDER_GEMM_PIECES, tiled_job, under_gemm_job

SIZE = 256
DEPTH = 1024
FMT_E4M3 = 2
BEAT_BYTES = 64

# Targets: array busy over the measured window, cycles of the sparse job, DMA R beats per cycle
TARGET = 0.90
SPARSE_LIMIT = 19_275
LOAD_RATE = 0.9
MAX_CYCLES = 400_000
LONGEST_IDLE = 8
BOUND_ROWS = 32

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "common" / "dv_pkg.sv"

# Convolutions with packed input scales (ceil(C / 32) bytes a pixel), as a QUANT of the activations writes them,
# and one with a scratchpad word of input scales a pixel
CONV_JOBS = {
    "conv_packed": (ConvCase("CONV 3x3 E4M3 C=64 c_out=16", FMT_E4M3, FMT_E4M3, 64, 16, (8, 8), 3, 1, 1), False),
    "conv_scale_word": (ConvCase("CONV 3x3 E4M3 C=64 c_out=16", FMT_E4M3, FMT_E4M3, 64, 16, (8, 8), 3, 1, 1), False),
    "dwconv7_packed": (ConvCase("DWCONV 7x7 E4M3 C=64", FMT_E4M3, FMT_E4M3, 64, 64, (8, 8), 7, 1, 3), True),
    "dwconv3_packed": (ConvCase("DWCONV 3x3 E4M3 C=64", FMT_E4M3, FMT_E4M3, 64, 64, (8, 8), 3, 1, 1), True),
}

# Busy cycles between the first and last K-step that the Array section (Rate) gives each of them
CONV_REQUIREMENT = {"conv_packed": 1.0, "conv_scale_word": 1.0, "dwconv7_packed": 0.45, "dwconv3_packed": 0.37}

# Input scale pitch of the jobs that give each pixel a whole scratchpad word of scales, the rest of it filler
CONV_IFM_SCALE_PITCH = {"conv_scale_word": 32}

# Scratchpad layout of the convolution jobs
CONV_IFM = 0x00000
CONV_WEIGHTS = 0x10000
CONV_IFM_SCALES = 0x20000
CONV_W_SCALES = 0x20C00
CONV_OUT = 0x40000
SEM_LOADS = 1
SEM_DONE = 2

log = logging.getLogger("perf_job")


def shipped_size(seed):
    """Array and scratchpad size of the inference build, from the package, and the seeded random source."""
    text = PACKAGE.read_text()
    value = {}
    for name in ("ROWS", "COLS", "BANKS", "BANK_WORDS"):
        found = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
        if found is None:
            raise TestFailure(f"{name} not found in {PACKAGE}")
        value[name] = int(found.group(1))
    return SimpleNamespace(training=0, rows=value["ROWS"], cols=value["COLS"], spm_bytes=value["BANKS"] * value["BANK_WORDS"] * 32,
                           rng=random.Random(seed))


# Exit code of a check that passed every data check and missed only rate figures
RATE_MISS_EXIT = 3
RATE_MISSES = "rate_misses.txt"


class RateMiss(Exception):
    """Rate figures missed by a job whose every data check passed, one message each."""

    def __init__(self, misses):
        super().__init__("; ".join(misses))
        self.misses = misses


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def judge_rates(figures):
    """Raise RateMiss with the message of every (met, message) figure that is not met."""
    misses = [text for met, text in figures if not met]
    if misses:
        raise RateMiss(misses)


class Job:
    """One rate test's ring, laid out by the code of the cocotb rate tests, and its model run."""

    def __init__(self, kind, seed):
        env = shipped_size(seed)
        self.kind = kind
        self.rows, self.cols = env.rows, env.cols
        self.model = Npu(training=bool(env.training), spm_bytes=env.spm_bytes, strict=True, rows=env.rows, cols=env.cols)
        self.image = Image()
        self.panels = None
        self.sparse = kind == "sparse"

        def load(addr, data):
            self.image.write(addr, data)
            self.model.mem.write(addr, bytes(data))

        # Operands and ring from the same generator calls as the cocotb tests
        nrng = np.random.default_rng(seed)
        if kind == "under_gemm":
            self.ring, self.ends, self.a, self.b, self.size = under_gemm_job(env, nrng, load)
        else:
            self.size = SIZE
            self.a = make_operand(nrng, FMT_E4M3, SIZE, DEPTH)
            if self.sparse:
                self.b, b_bytes, index_bytes = compressed_b(nrng, FMT_E4M3, SIZE, DEPTH)
                load(SOURCE + SPARSE_INDEX_OFFSET, index_bytes)
            else:
                self.b = make_operand(nrng, FMT_E4M3, SIZE, DEPTH)
                b_bytes = self.b.element_bytes()
            for offset, data in ((0, self.a.element_bytes()), (0x100000, self.a.scale_bytes()),
                                 (0x200000, b_bytes), (0x300000, self.b.scale_bytes())):
                load(SOURCE + offset, data)
            if kind == "tiled":
                body, self.panels = tiled_job(env, self.a, self.b, SIZE, DEPTH, FMT_E4M3, SOURCE, DEST)
                self.ring = enc.Ring(RING_BASE, 256)
            else:
                body = target4_job(env, self.a, self.b, SIZE, DEPTH, FMT_E4M3, SOURCE, DEST, sparse_b=self.sparse)
                self.ring = enc.Ring(RING_BASE, 512)
            self.ring.add_job(1, body, record_addr(1), irq=1)
            self.ends = [self.ring.tail]
        self.descriptors = self.ring.tail - self.ring.head
        self.ring.write_to(self.image)

        # Run the model job by job, as the testbench posts them
        started = time.monotonic()
        self.model.load_ring(self.ring)
        self.results = []
        for end in self.ends:
            self.model.tail = end % self.ring.entries
            self.results += self.model.run()
        log.info("model ran %d jobs in %.0f s", len(self.results), time.monotonic() - started)
        self.ideal = SIZE * SIZE * DEPTH // (env.rows * env.cols * (32 if self.sparse else 16))

    def program(self):
        """Register writes that start the ring with nothing posted, as (offset, value)."""
        ring = self.ring
        return [
            (REGS["RING_BASE_LO"], ring.base & 0xFFFFFFFF),
            (REGS["RING_BASE_HI"], ring.base >> 32),
            (REGS["RING_LOG2"], ring.entries.bit_length() - 1),
            (REGS["HEAD"], ring.head % ring.entries),
            (REGS["TAIL"], ring.head % ring.entries),
            (REGS["IRQ_ENABLE"], IRQ_ALL),
            (REGS["WATCHDOG"], 0),
            (REGS["CONTROL"], 1),
        ]


class ConvJob:
    """A CONV or DWCONV alone in its job, with its operands loaded ahead of it and its results stored after it."""

    def __init__(self, kind, seed):
        env = shipped_size(seed)
        self.kind = kind
        self.case, self.depthwise = CONV_JOBS[kind]
        self.requirement = CONV_REQUIREMENT[kind]
        self.rows, self.cols = env.rows, env.cols
        self.model = Npu(training=False, spm_bytes=env.spm_bytes, strict=True, rows=env.rows, cols=env.cols)
        self.image = Image()
        case = self.case
        height, width = case.size
        taps = case.kernel * case.kernel
        nb = -(-case.c_in // 32)
        channels = case.c_in if self.depthwise else case.c_out
        out_h, out_w = case.out_size
        self.pixels = out_h * out_w
        self.out_pitch = 4 * channels

        # Draw the input and the weights
        nrng = np.random.default_rng(seed)
        self.ifm = make_matrix(nrng, case.fmt_a, height * width, case.c_in)
        weight_rows = taps if self.depthwise else case.c_out * taps
        self.weights = make_matrix(nrng, case.fmt_b, weight_rows, case.c_in, "student")
        pixel_pitch = case.c_in
        if self.depthwise:
            w_pitch, w_scale_pitch, weight_lines = case.c_in, nb, taps
        else:
            w_pitch, w_scale_pitch, weight_lines = taps * case.c_in, taps * nb, case.c_out

        # Pack pixels, weight rows and both scale tables at their pitches
        ifm_bytes = b"".join(bytes(pack_codes(case.fmt_a, row.astype(np.uint8))) for row in self.ifm.codes)
        weight_bytes = b"".join(bytes(pack_codes(case.fmt_b, row.astype(np.uint8))) for row in self.weights.codes)
        ifm_scale_pitch = CONV_IFM_SCALE_PITCH.get(kind, nb)
        ifm_scales = self.ifm.scales.astype(np.uint8).tobytes()

        # Fill the rest of each pixel's scale word with E8M0 scales that would change the result if read
        if ifm_scale_pitch > nb:
            filler = np.random.default_rng([seed, ifm_scale_pitch]).integers(112, 143, (height * width, ifm_scale_pitch - nb))
            ifm_scales = np.concatenate([self.ifm.scales.astype(np.uint8), filler.astype(np.uint8)], axis=1).tobytes()
        w_scales = self.weights.scales.astype(np.uint8).tobytes()
        expect(len(ifm_bytes) == height * width * pixel_pitch and len(weight_bytes) == weight_lines * w_pitch,
               "packed operands do not have the descriptor's pitches")
        loads = []
        for offset, data in ((CONV_IFM, ifm_bytes), (CONV_WEIGHTS, weight_bytes), (CONV_IFM_SCALES, ifm_scales), (CONV_W_SCALES, w_scales)):
            self.image.write(SOURCE + offset, data)
            self.model.mem.write(SOURCE + offset, data)
            loads.append(dma_load(SOURCE + offset, offset, len(data), sem=SEM_LOADS))

        # Run the convolution alone between the loads and the store
        descriptor = enc.DwConv if self.depthwise else enc.Conv
        self.desc = descriptor(fmt_a=case.fmt_a, fmt_b=case.fmt_b, kernel_h_m1=case.kernel - 1, kernel_w_m1=case.kernel - 1,
                               stride_m1=case.stride - 1, pad=case.pad, c_in=case.c_in, c_out=channels, in_h=height, in_w=width,
                               out_h=out_h, out_w=out_w, ifm_addr=CONV_IFM, pixel_pitch=pixel_pitch, ifm_scale_addr=CONV_IFM_SCALES,
                               ifm_scale_pitch=ifm_scale_pitch, w_addr=CONV_WEIGHTS, w_pitch=w_pitch, w_scale_addr=CONV_W_SCALES,
                               w_scale_pitch=w_scale_pitch, out_addr=CONV_OUT, out_pitch=self.out_pitch, **enc.signal_fields(SEM_DONE))
        body = loads + [wait(enc.QUEUE_ARRAY, SEM_LOADS, len(loads)), self.desc, wait(enc.QUEUE_DMA, SEM_DONE, 1),
                        dma_store(CONV_OUT, DEST, self.pixels * self.out_pitch)]
        self.ring = enc.Ring(RING_BASE, 64)
        self.ring.add_job(1, body, record_addr(1), irq=1)
        self.ends = [self.ring.tail]
        self.descriptors = self.ring.tail - self.ring.head
        self.ring.write_to(self.image)

        # Count the K-steps that the Array section gives the tiles
        stripes = -(-self.pixels // env.rows)
        if self.depthwise:
            self.expected_steps = stripes * -(-case.c_in // env.cols) * taps
        else:
            self.expected_steps = stripes * -(-case.c_out // env.cols) * taps * nb * 2

        started = time.monotonic()
        self.model.load_ring(self.ring)
        self.results = self.model.run()
        log.info("model ran the job in %.0f s", time.monotonic() - started)

    def summary(self):
        return (f"{self.case.label}, {self.case.size[0]}x{self.case.size[1]} input, ifm_scale_pitch {self.desc.ifm_scale_pitch}, "
                f"{self.expected_steps} K-steps")

    def program(self):
        return Job.program(self)


def prepare(job, out):
    """Write the start image, the register program and the registers to read back."""
    for stale in ("dump.txt", "activity.txt", "marks.txt", RATE_MISSES):
        (out / stale).unlink(missing_ok=True)
    with open(out / "mem.hex", "w") as handle:
        for line, data in sorted(job.image.lines.items()):
            handle.write(f"{line * LINE_BYTES:016x} {int.from_bytes(data, 'little'):0128x}\n")

    # Post the jobs one at a time and wait for each, the last after the program
    entries = job.ring.entries
    with open(out / "regs.txt", "w") as handle:
        for offset, value in job.program():
            handle.write(f"W {offset:03x} {value:08x}\n")
        for end in job.ends[:-1]:
            handle.write(f"W {REGS['TAIL']:03x} {end % entries:08x}\n")
            handle.write(f"D {end % entries:x} {MAX_CYCLES:x}\n")
        handle.write(f"W {REGS['TAIL']:03x} {job.ends[-1] % entries:08x}\n")
        for name in DUMPED_REGS + (STEP_REGS if isinstance(job, ConvJob) else ()):
            handle.write(f"R {REGS[name]:03x}\n")
        handle.write(f"E {job.model.head:x} {MAX_CYCLES:x}\n")
    if isinstance(job, ConvJob):
        log.info("%d memory lines, a job of %d descriptors, %s", len(job.image.lines), job.descriptors, job.summary())
    else:
        log.info("%d memory lines, %d jobs of %d descriptors in all, MXFP8 GEMM M=N=%d K=%d%s", len(job.image.lines), len(job.ends),
                 job.descriptors, job.size, DEPTH, " with 2:4 B" if job.sparse else "")


class Activity:
    """The probe's events: K-steps, DMA read requests and R beats, store requests and B responses, drain writes, and waits.

    The waits are those of R data and of the DMA write, drain and DMA read
    ports of the scratchpad.
    """

    def __init__(self, path):
        self.steps, self.beats, self.r_waits, self.port_waits, self.reads = [], [], [], [], []
        self.stores, self.store_responses, self.drains, self.drain_waits, self.store_read_waits = [], [], [], [], []
        if not path.exists():
            raise TestFailure(f"no probe events in {path}: the probe is not bound or did not run")
        lines = path.read_text().splitlines()
        if not lines or lines[0] != "PROBE":
            raise TestFailure(f"{path} does not start with the probe's header")
        lists = {"S": self.steps, "R": self.beats, "W": self.r_waits, "P": self.port_waits, "Q": self.stores, "B": self.store_responses,
                 "D": self.drains, "G": self.drain_waits, "H": self.store_read_waits}
        for number, text in enumerate(lines[1:], 2):
            fields = text.split()
            try:
                if fields[0] in lists and len(fields) == 2:
                    lists[fields[0]].append(int(fields[1]))
                elif fields[0] == "A" and len(fields) == 4:
                    self.reads.append((int(fields[1]), int(fields[2]), int(fields[3], 16)))
                else:
                    raise ValueError
            except (ValueError, IndexError):
                raise TestFailure(f"{path}:{number}: unparsed line '{text}'") from None

    @staticmethod
    def between(cycles, lo, hi):
        return [cycle for cycle in cycles if lo < cycle <= hi]


def read_marks(path, count):
    """Cycles at which the testbench saw each job complete."""
    if not path.exists():
        raise TestFailure(f"no job completion marks in {path}")
    marks = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        fields = text.split()
        if len(fields) != 3 or fields[0] != "J":
            raise TestFailure(f"{path}:{number}: unparsed line '{text}'")
        marks.append(int(fields[2]))
    expect(len(marks) == count, f"{len(marks)} job completions marked, expected {count}")
    return marks


def stream_rate(cycles):
    """Events per cycle from the first to the last event."""
    return len(cycles) / (cycles[-1] - cycles[0] + 1)


def check_results(job, dump):
    """Protocol, records, every defined byte and the registers against the model; outputs against the bound."""
    missing = [name for name in DUMPED_REGS if name not in dump.registers]
    expect(not missing, f"registers missing from the dump: {', '.join(missing)}")
    expect(all(result.status == 0 for result in job.results), "the model did not finish every job OK")
    asyncio.run(dump.compare(job.model, job.results))
    expect(not dump.registers["ERR_CODE"] & ERR_VALID, f"error log holds 0x{dump.registers['ERR_CODE']:x}")

    # Hold every output to the bound a stripe of A rows at a time, which keeps the pairs in memory small
    size = job.size
    result = result_values(dump.mem.read(DEST, size * size * 4), size, size, 4 * size)
    failures, checked = 0, 0
    for first in range(0, size, BOUND_ROWS):
        rows = slice(first, first + BOUND_ROWS)
        stripe = dataclasses.replace(job.a, rows=BOUND_ROWS, codes=job.a.codes[rows], clean=job.a.clean[rows], scales=job.a.scales[rows])
        bad, count = check_bound(stripe, job.b, result[rows], sparse=job.sparse)
        failures += len(bad)
        checked += count
    expect(not failures, f"{failures} outputs of the MXFP8 GEMM break the bound")
    log.info("memory, record and registers match the model; %d outputs within the bound", checked)


def report_steps(steps, first_read, last_store, activity):
    """Log the K-step count and span, where the array idles, the window's ends, and the stores around the last K-step."""
    expect(steps, "no K-step seen")
    idle = sorted(((later - earlier - 1, earlier + 1) for earlier, later in zip(steps, steps[1:]) if later - earlier > 1), reverse=True)
    log.info("first read at %d, first K-step %d cycles later at %d, %d K-steps from %d to %d with %d idle cycles between "
             "(%d gaps), last K-step %d cycles before the last store response at %d", first_read, steps[0] - first_read, steps[0],
             len(steps), steps[0], steps[-1], steps[-1] - steps[0] + 1 - len(steps), len(idle), last_store - steps[-1], last_store)
    log.info("longest idle stretches of the array (cycles, from cycle): %s", idle[:LONGEST_IDLE])

    # Split the tail at the last store request
    stores, responses = activity.stores, activity.store_responses
    expect(stores and responses, "no store request or B response seen")
    log.info("store requests %d to %d, B responses %d to %d; after the last K-step %d of %d requests and %d of %d responses, "
             "the last request %d cycles after it", stores[0], stores[-1], responses[0], responses[-1],
             len(activity.between(stores, steps[-1], last_store)), len(stores), len(activity.between(responses, steps[-1], last_store)),
             len(responses), stores[-1] - steps[-1])
    drains = activity.drains
    expect(drains, "no drain write seen")
    log.info("drain writes: %d words, %d after the last K-step, the last %d cycles after it; a drain port waited %d cycles and "
             "a DMA read port %d cycles", len(drains), len(activity.between(drains, steps[-1], last_store)), drains[-1] - steps[-1],
             len(activity.drain_waits), len(activity.store_read_waits))


def report_tiles(job, steps, reads, first_read):
    """Log each tile's first K-step against the read requests of its new panels.

    A panel can be loaded again later, so only the requests made from the
    start of tile t-2 on count for tile t.
    """
    per_tile = len(steps) // len(job.panels)
    starts = [steps[number * per_tile] for number in range(len(job.panels))]
    for number, loads in enumerate(job.panels):
        first = starts[number]
        before = first - steps[number * per_tile - 1] - 1 if number else first - first_read
        after = starts[number - 2] if number >= 2 else 0
        requests = []
        for operand, lo, length in loads:
            accepts = [accept for accept, ident, addr in reads if ident < DMA_READ_IDS and lo <= addr < lo + length and after <= accept <= first]
            requests.append(f"{operand} read requests {min(accepts)} to {max(accepts)}" if accepts else f"{operand} not found")
        log.info("tile %d: first K-step at %d after %d idle cycles; %s", number, first, before, ", ".join(requests))


def check_target4(job, dump, activity):
    """Utilization from the first DMA read request to the last store's B response, and the K-step count."""
    expect(dump.window is not None and min(dump.window) >= 0, f"no measuring window in the dump ({dump.window})")
    first_read, last_store = dump.window
    expect(activity.reads and activity.reads[0][0] == first_read,
           f"the probe's first DMA read request ({activity.reads[0][0] if activity.reads else None}) is not the memory's ({first_read})")
    expect(activity.store_responses and activity.store_responses[-1] == last_store,
           f"the probe's last store B response ({activity.store_responses[-1] if activity.store_responses else None}) "
           f"is not the memory's ({last_store})")
    steps = activity.steps
    span = last_store - first_read
    utilization = job.ideal / span
    if job.sparse:
        log.info("target 4 with 2:4 B, panel layout: %d measured cycles (first read %d, last store response %d) for a sparse ideal "
                 "of %d, %.1f%% of it (limit %d cycles)", span, first_read, last_store, job.ideal, 100 * utilization, SPARSE_LIMIT)
    else:
        label = f"{TILE}x{TILE} tiles" if job.kind == "tiled" else "panel layout"
        log.info("target 4, %s: %d ideal cycles over %d measured cycles (first read %d, last store response %d) = %.1f%% (target %.0f%%)",
                 label, job.ideal, span, first_read, last_store, 100 * utilization, 100 * TARGET)
    report_steps(steps, first_read, last_store, activity)
    if job.kind == "tiled":
        report_tiles(job, steps, activity.reads, first_read)
    expect(len(steps) == job.ideal, f"{len(steps)} K-steps, expected {job.ideal}")

    # Judge the rate once every data check has passed
    if job.sparse:
        judge_rates([(span <= SPARSE_LIMIT, f"sparse target-4 cycles {span}, {span - SPARSE_LIMIT} over the limit of {SPARSE_LIMIT}")])
    else:
        judge_rates([(utilization >= TARGET, f"target-4 utilization {100 * utilization:.1f}% under the {100 * TARGET:.0f}% target")])


def check_under_gemm(job, activity, marks):
    """The GEMM alone against the GEMM beside 256 KiB of loads: K-steps per cycle and the load rate."""
    alone_steps = activity.between(activity.steps, marks[0], marks[1])
    shared_steps = activity.between(activity.steps, marks[1], marks[2])
    beats = activity.between(activity.beats, marks[1], marks[2])
    pieces, piece_bytes = UNDER_GEMM_PIECES, UNDER_GEMM_PIECE_BYTES
    expect(len(alone_steps) == len(shared_steps) > 0, f"K-steps {len(alone_steps)} alone and {len(shared_steps)} with loads")
    expect(len(beats) == pieces * piece_bytes // BEAT_BYTES, f"{len(beats)} load beats, expected {pieces * piece_bytes // BEAT_BYTES}")
    alone_busy = stream_rate(alone_steps)
    shared_busy = stream_rate(shared_steps)
    window_steps = [cycle for cycle in shared_steps if beats[0] <= cycle <= beats[-1]]
    window_busy = len(window_steps) / (beats[-1] - beats[0] + 1)
    load_rate = stream_rate(beats)
    size = job.size
    log.info("MXFP8 GEMM %dx%dx%d: %d K-steps, array busy %.4f alone (K-steps %d to %d) and %.4f beside the loads "
             "(K-steps %d to %d, %.4f within the load span)", size, size, DEPTH, len(shared_steps), alone_busy, alone_steps[0],
             alone_steps[-1], shared_busy, shared_steps[0], shared_steps[-1], window_busy)
    log.info("DMA loads beside the GEMM: %d beats in %d cycles (%d to %d), %.3f beats per cycle (target %.1f)", len(beats),
             beats[-1] - beats[0] + 1, beats[0], beats[-1], load_rate, LOAD_RATE)
    log.info("while the GEMM and loads ran: R data waited %d cycles, a DMA scratchpad write waited on its port %d cycles",
             len(activity.between(activity.r_waits, marks[1], marks[2])), len(activity.between(activity.port_waits, marks[1], marks[2])))
    for name, steps in (("alone", alone_steps), ("beside the loads", shared_steps)):
        idle = sorted(((later - earlier - 1, earlier + 1) for earlier, later in zip(steps, steps[1:]) if later - earlier > 1), reverse=True)
        log.info("GEMM %s: %d idle cycles between K-steps in %d gaps, longest (cycles, from cycle): %s", name,
                 steps[-1] - steps[0] + 1 - len(steps), len(idle), idle[:LONGEST_IDLE])
    expect(beats[0] > shared_steps[0] and beats[-1] < shared_steps[-1], "the loads did not run inside the GEMM")
    judge_rates([
        (load_rate >= LOAD_RATE, f"load rate beside the GEMM {load_rate:.3f} beats per cycle, under {LOAD_RATE}"),
        (shared_busy >= alone_busy and window_busy >= alone_busy,
         f"array busy beside the loads {shared_busy:.4f} ({window_busy:.4f} within the loads) under {alone_busy:.4f} alone"),
    ])


def check_conv_results(job, dump):
    """Protocol, record, every defined byte and the registers against the model, then every output against onnxruntime."""
    missing = [name for name in DUMPED_REGS + STEP_REGS if name not in dump.registers]
    expect(not missing, f"registers missing from the dump: {', '.join(missing)}")
    expect(all(result.status == 0 for result in job.results), "the model did not finish the job OK")
    asyncio.run(dump.compare(job.model, job.results))
    expect(not dump.registers["ERR_CODE"] & ERR_VALID, f"error log holds 0x{dump.registers['ERR_CODE']:x}")

    case = job.case
    out_h, out_w = case.out_size
    channels = case.c_in if job.depthwise else case.c_out
    bits = fp32_words(dump.mem.read(DEST, job.pixels * job.out_pitch), job.pixels, channels, job.out_pitch)
    result = as_fp32(bits).reshape(out_h, out_w, channels)
    ifm_values = job.ifm.values()[:, : case.c_in].reshape(case.size[0], case.size[1], case.c_in)
    if job.depthwise:
        weight_values = job.weights.values()[:, : case.c_in].reshape(case.kernel, case.kernel, case.c_in).transpose(2, 0, 1)
    else:
        _, weight_values = conv_values(case, job.ifm, job.weights)
    bad, checked = conv_check.check(case.fmt_a, case.fmt_b, result, ifm_values, weight_values, case.stride, case.pad,
                                    depthwise=job.depthwise)
    expect(checked == result.size, f"{result.size - checked} of {result.size} outputs are not finite")
    expect(not bad, f"{len(bad)} outputs outside the bound around onnxruntime, first {bad[0] if bad else None}")
    log.info("memory, record and registers match the model; %d outputs within the bound around onnxruntime", checked)


def check_conv_rate(job, dump, activity):
    """K-steps per cycle from the first K-step to the last, against the Array section's figure."""
    steps = activity.steps
    expect(steps, "no K-step seen")
    counted = dump.registers["ARRAY_STEPS_LO"] | dump.registers["ARRAY_STEPS_HI"] << 32
    expect(len(steps) == job.expected_steps, f"{len(steps)} K-steps seen, expected {job.expected_steps}")
    expect(counted == job.expected_steps, f"ARRAY_STEPS reads {counted}, expected {job.expected_steps}")
    span = steps[-1] - steps[0] + 1
    busy = len(steps) / span
    idle = sorted(((later - earlier - 1, earlier + 1) for earlier, later in zip(steps, steps[1:]) if later - earlier > 1), reverse=True)
    log.info("%s: %d K-steps from cycle %d to %d, busy %.3f of %d cycles, job %d cycles from ring start to done; requirement %.2f",
             job.summary(), len(steps), steps[0], steps[-1], busy, span, dump.cycles, job.requirement)
    log.info("idle cycles between K-steps: %d in %d gaps, longest (cycles, from cycle): %s", span - len(steps), len(idle),
             idle[:LONGEST_IDLE])

    text = (f"{job.case.label} with ifm_scale_pitch {job.desc.ifm_scale_pitch}: busy {busy:.3f} ({len(steps)} K-steps in "
            f"{span} cycles), requirement {job.requirement:.2f}")
    log.info("rate: %s", text)
    judge_rates([(busy >= job.requirement, text)])


def check(job, out):
    """Compare the dump with the model, then judge the rates from the probe's events."""
    (out / RATE_MISSES).unlink(missing_ok=True)
    dump = Dump(out / "dump.txt")
    activity = Activity(out / "activity.txt")
    if isinstance(job, ConvJob):
        check_conv_results(job, dump)
        check_conv_rate(job, dump, activity)
        return
    check_results(job, dump)
    if job.kind == "under_gemm":
        check_under_gemm(job, activity, read_marks(out / "marks.txt", len(job.ends)))
    else:
        check_target4(job, dump, activity)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("prepare", "check"))
    parser.add_argument("--job", choices=("panel", "sparse", "tiled", "under_gemm") + tuple(CONV_JOBS), default="panel")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=112)
    args = parser.parse_args()
    logging.basicConfig(level=logging.INFO, format="%(name)s: %(message)s")
    args.out.mkdir(parents=True, exist_ok=True)
    log.info("%s: building the %s job and running the model, seed %d", args.step, args.job, args.seed)
    try:
        job = ConvJob(args.job, args.seed) if args.job in CONV_JOBS else Job(args.job, args.seed)
        if args.step == "prepare":
            prepare(job, args.out)
        else:
            check(job, args.out)
    except TestFailure as failure:
        log.error("FAIL: %s", failure)
        return 1

    # Hand each missed figure to the testbench, which reports it as a rate miss
    except RateMiss as miss:
        for text in miss.misses:
            log.error("RATE MISS: %s", text)
        (args.out / RATE_MISSES).write_text("".join(f"{text}\n" for text in miss.misses))
        return RATE_MISS_EXIT
    log.info("%s: PASS", args.step)
    return 0


if __name__ == "__main__":
    sys.exit(main())

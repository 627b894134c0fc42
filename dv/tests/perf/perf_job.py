#!/usr/bin/env python3
"""Target-4 jobs for the SV testbench: stimulus files and the check against the model"""

import argparse
import asyncio
import logging
import re
import sys
import time
from pathlib import Path
from types import SimpleNamespace

import numpy as np

from model import encode as enc
from model.npu import Npu
from tb.env import ERR_VALID, IRQ_ALL, REGS, TestFailure
from tb.operands import check_bound, make_operand, result_values
from gate_job import DUMPED_REGS, LINE_BYTES, Dump, Image
from test_top import DEST, RING_BASE, SOURCE, record_addr, target4_job
from test_top_perf import TILE, tiled_job

SIZE = 256
DEPTH = 1024
FMT_E4M3 = 2
TARGET = 0.90
MAX_CYCLES = 400_000

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "common" / "dv_pkg.sv"


def shipped_size():
    """Array and scratchpad size of the inference build, from the package."""
    text = PACKAGE.read_text()
    value = {}
    for name in ("ROWS", "COLS", "BANKS", "BANK_WORDS"):
        found = re.search(rf"localparam\s+int\s+unsigned\s+{name}\s*=\s*(\d+)\s*;", text)
        if found is None:
            raise TestFailure(f"{name} not found in {PACKAGE}")
        value[name] = int(found.group(1))
    return SimpleNamespace(training=0, rows=value["ROWS"], cols=value["COLS"], spm_bytes=value["BANKS"] * value["BANK_WORDS"] * 32)

log = logging.getLogger("perf_job")


class Job:
    """One target-4 job, built by the layout code of the cocotb rate tests."""

    def __init__(self, kind, seed):
        env = shipped_size()
        self.kind = kind
        self.model = Npu(training=bool(env.training), spm_bytes=env.spm_bytes, strict=True, rows=env.rows, cols=env.cols)
        self.image = Image()

        # Operands from the same generator calls as the cocotb tests
        nrng = np.random.default_rng(seed)
        self.a = make_operand(nrng, FMT_E4M3, SIZE, DEPTH)
        self.b = make_operand(nrng, FMT_E4M3, SIZE, DEPTH)
        for offset, data in ((0, self.a.element_bytes()), (0x100000, self.a.scale_bytes()),
                             (0x200000, self.b.element_bytes()), (0x300000, self.b.scale_bytes())):
            self.image.write(SOURCE + offset, data)
            self.model.mem.write(SOURCE + offset, bytes(data))

        # Lay out the job and run the model
        if kind == "tiled":
            body, _ = tiled_job(env, self.a, self.b, SIZE, DEPTH, FMT_E4M3, SOURCE, DEST)
            self.ring = enc.Ring(RING_BASE, 256)
        else:
            body = target4_job(env, self.a, self.b, SIZE, DEPTH, FMT_E4M3, SOURCE, DEST)
            self.ring = enc.Ring(RING_BASE, 512)
        self.descriptors = len(body) + 2
        self.ring.add_job(1, body, record_addr(1), irq=1)
        self.ring.write_to(self.image)
        self.model.load_ring(self.ring)
        started = time.monotonic()
        self.results = self.model.run()
        log.info("model ran the job in %.0f s", time.monotonic() - started)
        self.ideal = SIZE * SIZE * DEPTH // (env.rows * env.cols * 16)

    def program(self):
        """Register writes that start the ring, as (offset, value)."""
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
            (REGS["TAIL"], ring.tail % ring.entries),
        ]


def prepare(job, out):
    """Write the start image, the register program and the registers to read back."""
    with open(out / "mem.hex", "w") as handle:
        for line, data in sorted(job.image.lines.items()):
            handle.write(f"{line * LINE_BYTES:016x} {int.from_bytes(data, 'little'):0128x}\n")
    with open(out / "regs.txt", "w") as handle:
        for offset, value in job.program():
            handle.write(f"W {offset:03x} {value:08x}\n")
        for name in DUMPED_REGS:
            handle.write(f"R {REGS[name]:03x}\n")
        handle.write(f"E {job.model.head:x} {MAX_CYCLES:x}\n")
    log.info("%d memory lines, job of %d descriptors, MXFP8 GEMM M=N=%d K=%d", len(job.image.lines), job.descriptors, SIZE, DEPTH)


def check(job, out):
    """Compare the dump with the model, then measure utilization over the AXI window."""
    dump = Dump(out / "dump.txt")
    missing = [name for name in DUMPED_REGS if name not in dump.registers]
    if missing:
        raise TestFailure(f"registers missing from the dump: {', '.join(missing)}")
    if any(result.status != 0 for result in job.results):
        raise TestFailure("the model did not finish the job OK")

    # Compare memory, record and registers with the model
    asyncio.run(dump.compare(job.model, job.results))
    if dump.registers["ERR_CODE"] & ERR_VALID:
        raise TestFailure(f"error log holds 0x{dump.registers['ERR_CODE']:x}")
    failures, checked = check_bound(job.a, job.b, result_values(dump.mem.read(DEST, SIZE * SIZE * 4), SIZE, SIZE, 4 * SIZE))
    if failures:
        raise TestFailure(f"{len(failures)} outputs of the MXFP8 GEMM break the bound")

    # Measure from the first DMA read request to the last store's B response
    if dump.window is None or min(dump.window) < 0:
        raise TestFailure(f"no measuring window in the dump ({dump.window})")
    first_read, last_store = dump.window
    span = last_store - first_read
    utilization = job.ideal / span
    label = f"{TILE}x{TILE} tiles" if job.kind == "tiled" else "panel layout"
    log.info("target 4, %s: %d ideal cycles over %d measured cycles (first read %d, last store response %d) = %.1f%% (target %.0f%%), "
             "%d outputs within the bound", label, job.ideal, span, first_read, last_store, 100 * utilization, 100 * TARGET, checked)
    if utilization < TARGET:
        raise TestFailure(f"MXFP8 utilization {100 * utilization:.1f}% is below the {100 * TARGET:.0f}% of target 4")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("prepare", "check"))
    parser.add_argument("--job", choices=("panel", "tiled"), default="panel")
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=112)
    args = parser.parse_args()
    logging.basicConfig(level=logging.INFO, format="%(name)s: %(message)s")
    args.out.mkdir(parents=True, exist_ok=True)
    log.info("%s: building the %s job and running the model, seed %d", args.step, args.job, args.seed)
    job = Job(args.job, args.seed)
    try:
        if args.step == "prepare":
            prepare(job, args.out)
        else:
            check(job, args.out)
    except TestFailure as failure:
        log.error("FAIL: %s", failure)
        return 1
    log.info("%s: PASS", args.step)
    return 0


if __name__ == "__main__":
    sys.exit(main())

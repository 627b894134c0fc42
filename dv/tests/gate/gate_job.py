#!/usr/bin/env python3
"""Netlist job: stimulus files and the check against the model"""

import argparse
import asyncio
import logging
import os
import sys
from pathlib import Path

import numpy as np

from model import encode as enc
from model import formats as fm
from model.npu import Npu
from tb.env import ERR_VALID, REGS, Env, TestFailure, dma_load, dma_store, wait
from tb.operands import block_bytes, make_operand, result_values

RING_BASE = 0x0001_0000
RING_ENTRIES = 64
RECORD = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
LINE_BYTES = 64
PAGE_BYTES = 4096
MAX_CYCLES = 100_000

# Registers the testbench reads back at the end, in this order
DUMPED_REGS = ("STATUS", "HEAD", "IRQ_STATUS", "ERR_CODE", "ERR_JOB", "ERR_ADDR_LO", "ERR_ADDR_HI", "JOBS_DONE", "JOBS_ABORTED")

log = logging.getLogger("gate_job")


def words(nbytes):
    return -(-nbytes // 32) * 32


def fp32_rows(values, pitch):
    rows, cols = values.shape
    data = bytearray(pitch * (rows - 1) + 4 * cols)
    for row in range(rows):
        data[row * pitch : row * pitch + 4 * cols] = np.asarray(values[row], dtype="<f4").tobytes()
    return data


class Image:
    """System memory as the testbench starts it: 64-byte lines by address."""

    def __init__(self):
        self.lines = {}

    def write(self, addr, data):
        for offset, byte in enumerate(bytes(data)):
            line, index = divmod(addr + offset, LINE_BYTES)
            self.lines.setdefault(line, bytearray(LINE_BYTES))[index] = byte


class Place:
    """Sources at unaligned system addresses, loaded into consecutive scratchpad words."""

    def __init__(self, image, model, rng, spm_bytes):
        self.image = image
        self.model = model
        self.rng = rng
        self.spm_bytes = spm_bytes
        self.mem_next = SOURCE
        self.spm_next = 0
        self.dest_next = DEST
        self.loads = []

    def take(self, nbytes):
        addr = self.spm_next
        self.spm_next += words(nbytes)
        if self.spm_next > self.spm_bytes:
            raise ValueError(f"scratchpad full at 0x{self.spm_next:x}")
        return addr

    def put(self, data, sem):
        src = self.mem_next + int(self.rng.integers(1, 64))
        self.mem_next = -(-(src + len(data)) // 64) * 64 + 64
        self.image.write(src, data)
        self.model.mem.write(src, bytes(data))
        dst = self.take(len(data))
        self.loads.append(dma_load(src, dst, len(data), sem=sem))
        return dst

    def store(self, spm_addr, nbytes):
        dst = self.dest_next + int(self.rng.integers(0, 64))
        self.dest_next = -(-(dst + nbytes) // 64) * 64 + 64
        return dma_store(spm_addr, dst, nbytes), dst


class Job:
    """Load by DMA, MXFP8 GEMM onto loaded partial sums, VEC bias and ReLU, QUANT to MXFP8, store."""

    def __init__(self, seed, training, rows, cols, banks, bank_words):
        self.spm_bytes = banks * bank_words * 32
        self.model = Npu(training=bool(training), spm_bytes=self.spm_bytes, strict=True, rows=rows, cols=cols)
        self.image = Image()
        rng = np.random.default_rng(seed)
        place = Place(self.image, self.model, rng, self.spm_bytes)
        m, n, k = rows, cols * 2, 64
        fmt = fm.FMT_E4M3
        self.shape = (m, n, k)

        # Place operands, partial sums and bias
        a = make_operand(rng, fmt, m, k)
        b = make_operand(rng, fmt, n, k)
        a_addr = place.put(a.element_bytes(), sem=1)
        a_scale = place.put(a.scale_bytes(), sem=1)
        b_addr = place.put(b.element_bytes(), sem=1)
        b_scale = place.put(b.scale_bytes(), sem=1)
        out_pitch = words(4 * n)
        self.partial = (rng.standard_normal((m, n)) * 4).astype(np.float32)
        c_addr = place.put(fp32_rows(self.partial, out_pitch), sem=1)
        bias = (rng.standard_normal(n) * 2).astype(np.float32)
        bias_addr = place.put(np.asarray(bias, dtype="<f4").tobytes(), sem=2)
        array_loads = len(place.loads) - 1

        # Place the VEC and QUANT results
        d_addr = place.take(out_pitch * m)
        blocks = -(-n // fm.MX_BLOCK)
        q_pitch = words(blocks * block_bytes(fmt))
        q_addr = place.take(q_pitch * m)
        q_scale = place.take(blocks * m)

        # Build the job
        body = list(place.loads)
        body.append(wait(enc.QUEUE_ARRAY, 1, array_loads))
        body.append(
            enc.Gemm(
                fmt_a=fmt, fmt_b=fmt, acc=enc.ACC_LOAD, panel=1, m=m, n=n, k=k,
                a_addr=a_addr, a_scale_addr=a_scale, b_addr=b_addr, b_scale_addr=b_scale,
                out_addr=c_addr, a_pitch=a.pitch, b_pitch=b.pitch, out_pitch=out_pitch,
                a_scale_pitch=a.blocks, b_scale_pitch=b.blocks, **enc.signal_fields(3),
            )
        )
        body.append(wait(enc.QUEUE_VQ, 2, 1))
        body.append(wait(enc.QUEUE_VQ, 3, 1))
        body.append(
            enc.Vec(
                ops=enc.VEC_BIAS | enc.VEC_RELU, flag_mode=enc.FLAGS_STICKY, rows=m, cols=n,
                src_addr=c_addr, dst_addr=d_addr, bias_addr=bias_addr,
                src_pitch=out_pitch, dst_pitch=out_pitch, **enc.signal_fields(4),
            )
        )
        body.append(wait(enc.QUEUE_VQ, 4, 1))
        body.append(
            enc.Quant(
                fmt=fmt, flag_mode=enc.FLAGS_STICKY, rows=m, cols=n, src_addr=d_addr, dst_addr=q_addr,
                scale_addr=q_scale, src_pitch=out_pitch, dst_pitch=q_pitch, scale_pitch=blocks,
                **enc.signal_fields(5),
            )
        )
        body.append(wait(enc.QUEUE_DMA, 5, 1))
        self.stores = {}
        for name, addr, nbytes in (
            ("GEMM", c_addr, out_pitch * m),
            ("VEC", d_addr, out_pitch * m),
            ("QUANT", q_addr, q_pitch * m + blocks * m),
        ):
            store, self.stores[name] = place.store(addr, nbytes)
            body.append(store)
        self.out_pitch = out_pitch
        self.descriptors = len(body) + 2

        # Put the ring in memory and run the model
        self.ring = enc.Ring(RING_BASE, RING_ENTRIES)
        self.ring.add_job(1, body, RECORD, irq=1)
        self.ring.write_to(self.image)
        self.model.load_ring(self.ring)
        self.results = self.model.run()

    def program(self):
        """Register writes that start the ring, as (offset, value)."""
        ring = self.ring
        return [
            (REGS["RING_BASE_LO"], ring.base & 0xFFFFFFFF),
            (REGS["RING_BASE_HI"], ring.base >> 32),
            (REGS["RING_LOG2"], ring.entries.bit_length() - 1),
            (REGS["HEAD"], ring.head % ring.entries),
            (REGS["TAIL"], ring.head % ring.entries),
            (REGS["IRQ_ENABLE"], 0xF),
            (REGS["WATCHDOG"], 0),
            (REGS["CONTROL"], 1),
            (REGS["TAIL"], ring.tail % ring.entries),
        ]


def job_from_env(seed):
    get = lambda name, default: int(os.environ.get(f"NPU_{name}", default))
    return Job(seed, get("TRAINING", 1), get("ROWS", 4), get("COLS", 2), get("BANKS", 4), get("BANK_WORDS", 256))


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
    log.info("%d memory lines, %d register writes, job of %d descriptors, M=%d N=%d K=%d E4M3 x E4M3, acc=load",
             len(job.image.lines), len(job.program()), job.descriptors, *job.shape)


class DumpedMemory:
    """System memory as the testbench left it, with a mask of unknown bytes."""

    def __init__(self):
        self.lines = {}
        self.unknown = {}

    @property
    def mem(self):
        return self

    @property
    def segs(self):
        return {line * LINE_BYTES // PAGE_BYTES * PAGE_BYTES for line in self.lines}

    def read(self, addr, length, unknown=False):
        source = self.unknown if unknown else self.lines
        out = bytearray(length)
        for offset in range(length):
            line, index = divmod(addr + offset, LINE_BYTES)
            if line in source:
                out[offset] = source[line][index]
        return bytes(out)


class Dump(Env):
    """The testbench's final memory and registers, in the place of a running simulation."""

    def __init__(self, path):
        self.log = log
        self.mem = DumpedMemory()
        self.registers = {}
        self.irq_seen = 0
        self.cycles = None
        self.window = None
        self.violations = []
        finished = False
        names = {offset: name for name, offset in REGS.items()}
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            fields = text.split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "M" and len(fields) == 3:
                line = int(fields[1], 16) // LINE_BYTES
                self.mem.lines[line], self.mem.unknown[line] = parse_line(fields[2])
            elif kind == "R" and len(fields) == 3:
                self.registers[names[int(fields[1], 16)]] = int(fields[2], 16)
            elif kind == "I" and len(fields) == 2:
                self.irq_seen = int(fields[1], 16)
            elif kind == "C" and len(fields) == 2:
                self.cycles = int(fields[1])
            elif kind == "W" and len(fields) == 3:
                self.window = (int(fields[1]), int(fields[2]))
            elif kind == "V":
                self.violations.append(" ".join(fields[1:]))
            elif kind == "END":
                finished = True
            else:
                raise TestFailure(f"{path}:{number}: unparsed line '{text}'")
        if not finished:
            raise TestFailure(f"{path} has no END line: the testbench did not finish its dump")

    async def read(self, name, expect_resp=None):
        return self.registers[name]

    def check_protocol(self):
        if self.violations:
            raise TestFailure("AXI rule broken: " + "; ".join(self.violations[:8]))

    def compare_memory(self, model, skip=()):
        """Compare every defined byte of every page either side has touched; unknown bytes fail."""
        pages = {addr for addr, _, _ in model.mem.ranges()} | self.mem.segs
        mismatches = []
        compared = 0
        for page in sorted(pages):
            expected = np.frombuffer(model.mem.read(page, PAGE_BYTES), dtype=np.uint8)
            defined = model.mem.defined_mask(page, PAGE_BYTES)
            for lo, hi in skip:
                if lo < page + PAGE_BYTES and page < hi:
                    defined[max(lo, page) - page : min(hi, page + PAGE_BYTES) - page] = False
            seen = np.frombuffer(self.mem.read(page, PAGE_BYTES), dtype=np.uint8)
            unknown = np.frombuffer(self.mem.read(page, PAGE_BYTES, unknown=True), dtype=np.uint8) != 0
            bad = np.nonzero(defined & ((expected != seen) | unknown))[0]
            compared += int(defined.sum())
            for offset in bad[: 8 - len(mismatches)]:
                shown = "X" if unknown[offset] else f"0x{seen[offset]:02x}"
                mismatches.append(f"0x{page + offset:x}: expected 0x{expected[offset]:02x} seen {shown}")
        if mismatches:
            raise TestFailure("memory image differs from the model: " + "; ".join(mismatches))
        log.info("memory image matches the model (%d defined bytes in %d pages)", compared, len(pages))


def parse_line(text):
    """Bytes of one dumped line, least significant byte first, and a mask of unknown bytes."""
    if len(text) != 2 * LINE_BYTES:
        raise TestFailure(f"memory line of {len(text)} digits: {text}")
    data = bytearray(LINE_BYTES)
    unknown = bytearray(LINE_BYTES)
    for index in range(LINE_BYTES):
        pair = text[len(text) - 2 * index - 2 : len(text) - 2 * index]
        try:
            data[index] = int(pair, 16)
        except ValueError:
            unknown[index] = 1
    return data, unknown


def check(job, out):
    """Compare the dump with the model: protocol, records, every defined byte, registers."""
    dump = Dump(out / "dump.txt")
    missing = [name for name in DUMPED_REGS if name not in dump.registers]
    if missing:
        raise TestFailure(f"registers missing from the dump: {', '.join(missing)}")
    if job.results[0].status != 0:
        raise TestFailure(f"the model finished the job with status {job.results[0].status}")

    # Compare as the top-level tests do, with registers read from the dump
    asyncio.run(dump.compare(job.model, job.results))

    # Check the stored results are not trivially zero
    m, n, _ = job.shape
    pitch = job.out_pitch
    gemm = result_values(dump.mem.read(job.stores["GEMM"], pitch * m), m, n, pitch)
    vec = result_values(dump.mem.read(job.stores["VEC"], pitch * m), m, n, pitch)
    if not np.any(gemm != job.partial):
        raise TestFailure("the GEMM left the partial sums unchanged")
    if not (np.all(vec >= 0) and np.any(vec > 0)):
        raise TestFailure("the ReLU output is not a nonnegative, nonzero tensor")
    if dump.registers["ERR_CODE"] & ERR_VALID:
        raise TestFailure(f"error log holds 0x{dump.registers['ERR_CODE']:x}")
    log.info("GEMM, VEC and QUANT results, the record and the registers match the model, %s cycles", dump.cycles)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("step", choices=("prepare", "check"))
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    logging.basicConfig(level=logging.INFO, format="%(name)s: %(message)s")
    args.out.mkdir(parents=True, exist_ok=True)
    log.info("%s: building the job and running the model, seed %d", args.step, args.seed)
    job = job_from_env(args.seed)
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

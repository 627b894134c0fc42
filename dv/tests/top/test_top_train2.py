"""More top-level tests of the training features"""

import os
import time

import cocotb
import numpy as np

from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model.errors import (
    ERR_ALIGN,
    ERR_FIELD,
    ERR_FORMAT,
    ERR_OUT_WR_DECERR,
    ERR_OUT_WR_SLVERR,
    STATUS_ABORTED,
    STATUS_OK,
)
from model.memory import RESP_DECERR, RESP_SLVERR
from tb.axi_memory import MEMORY_BYTES, MemoryConfig
from tb.env import Env, TestFailure, dma_load, dma_store, wait
from tb.operands import make_operand
from tb.random_jobs import Features, JobGenerator, Task, words
from tb.rounds import run_rounds
from test_top import RECORDS, check_abort_reported, record_addr
from test_top_ext import ConvCase, Stage, check_gemm_bound, clean_job, garbage, legal_conv, read_fp32, refuse_each
from test_top_training import BF16_NAN, Bf16, bf16_gemm, check_drain, conv_to_memory, pad_to, start_training

RING_BASE = 0x0001_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
TOP = 1 << 64

SETTINGS = {
    "limits": MemoryConfig.stalls(0.2, read_latency=40, read_jitter=20, write_latency=30, in_order=False),
    "retire": MemoryConfig(read_latency=30, read_jitter=10, write_latency=700, ar_stall=0.1, r_stall=0.1, aw_stall=0.2, w_stall=0.2,
                           b_stall=0.4),
    "faults": MemoryConfig.stalls(0.3, read_latency=100, read_jitter=60, write_latency=120, in_order=False),
    # B is never paused, so the cycle a B response is logged is the cycle it is taken
    "queue": MemoryConfig(read_latency=60, read_jitter=30, write_latency=3000, in_order=False, ar_stall=0.1, r_stall=0.1, aw_stall=0.1,
                          w_stall=0.1),
}


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def check_every(label, fmt_a, fmt_b, result, a_values, b_values, init=None):
    """The float64 bound on every output, none of them skipped."""
    checked = check_gemm_bound(label, fmt_a, fmt_b, result, a_values, b_values, init)
    expect(checked == result.size, f"{label}: {result.size - checked} of {result.size} outputs are not finite")
    return checked


def stored_rows(operand, pitch, rng):
    """K stored rows of a transposed BF16 operand, pitch bytes apart, ending at the last byte read.

    Each row holds the operand's column and NaN codes up to the end of its read width.
    """
    read = model_gemm.transposed_read_bytes(operand.rows)
    image = garbage(rng, (operand.k - 1) * pitch + read)
    for step in range(operand.k):
        codes = np.full(read // 2, BF16_NAN, dtype=np.int64)
        codes[: operand.rows] = operand.codes[:, step]
        image[step * pitch : step * pitch + read] = codes.astype("<u2").tobytes()
    return image


def overlapped_rows(rng, rows, k, pitch):
    """A transposed BF16 operand whose stored rows overlap: (image, operand of rows x K)."""
    read = model_gemm.transposed_read_bytes(rows)
    size = (k - 1) * pitch + read
    values = rng.standard_normal(size // 2).astype(np.float32)
    flat = Bf16(values[None, :])
    image = bytearray(flat.codes[0].astype("<u2").tobytes())
    columns = np.stack([flat.values[0, step * pitch // 2 : step * pitch // 2 + rows] for step in range(k)], axis=1)
    return image, Bf16(columns)


def place_at(env, model, spm_addr, image, source):
    """A load of image from a fresh system address to spm_addr."""
    env.load(model, source, bytes(image))
    return dma_load(source, spm_addr, len(image), sem=1)


# Legality boundaries of transposed operands and of convolution results in memory


class LimitCase:
    """A transposed BF16 GEMM placed by hand, storing C to system memory."""

    def __init__(self, env, model, rng, number, label, m, n, k, trans_a, trans_b, top=None, pitch=None, overlap=None):
        self.label, self.m, self.n, self.k = label, m, n, k
        source = SOURCE + 0x400000 + number * 0x20000
        placed = {}
        loads = []
        low = 0
        for side, rows, transposed in (("a", m, trans_a), ("b", n, trans_b)):
            if transposed and overlap is not None:
                image, operand = overlapped_rows(rng, rows, k, overlap)
                stored_pitch = overlap
            elif transposed:
                operand = Bf16.random(rng, rows, k)
                stored_pitch = pitch if pitch is not None and top in (None, side) else model_gemm.transposed_read_bytes(rows)
                if stored_pitch == 0:
                    # Every stored row is the same one, so A[m][k] is the same for every k
                    operand = Bf16(np.repeat(Bf16.random(rng, rows, 1).values, k, axis=1))
                    image = stored_rows(Bf16(operand.values[:, :1]), 32, rng)
                else:
                    image = stored_rows(operand, stored_pitch, rng)
            else:
                operand = Bf16.random(rng, rows, k)
                image, stored_pitch = operand.image(rng, False)
            if side == top:
                addr = env.spm_bytes - len(image)
            else:
                addr = low
                low += -(-len(image) // 32) * 32 + 64
            loads.append(place_at(env, model, addr, image, source + 0x8000 * len(loads)))
            placed[side] = (addr, stored_pitch, transposed)
            setattr(self, side, operand)
            if side == top:
                last = addr + (k - 1) * stored_pitch + model_gemm.transposed_read_bytes(rows) - 1
                expect(last == env.spm_bytes - 1, f"{label}: last byte read 0x{last:x}, not the last scratchpad byte")
        self.out_pitch = words(4 * n)
        self.mem_at = DEST + 0x400000 + number * 0x10000
        self.desc = bf16_gemm(placed["a"], placed["b"], m, n, k, low, self.out_pitch, out_mem=self.mem_at, panel=1 + number % 2)
        self.body = loads + [wait(enc.QUEUE_ARRAY, 1, len(loads)), self.desc]

    def check(self, env):
        result = read_fp32(env, self.mem_at, self.m, self.n, self.out_pitch)
        checked = check_every(self.label, 6, 6, result, pad_to(self.a.values, 4), pad_to(self.b.values, 4))
        check_drain(env, self.label, self.mem_at, self.out_pitch, self.m, self.n, self.desc.panel)
        return checked


def limit_cases(env, model, rng):
    spm = env.spm_bytes
    return [
        LimitCase(env, model, rng, 0, "A transposed, 6 stored rows of 96 bytes ending at the last scratchpad byte", 40, 5, 6, 1, 0, top="a"),
        LimitCase(env, model, rng, 1, "B transposed, 5 stored rows of 64 bytes ending at the last scratchpad byte", 7, 20, 5, 0, 1, top="b"),
        LimitCase(env, model, rng, 2, "both transposed, A at the top with stored rows 4 KiB apart", 6, 9, 5, 1, 1, top="a", pitch=4096),
        LimitCase(env, model, rng, 3, "A transposed with a pitch of 0", 11, 6, 9, 1, 0, pitch=0),
        LimitCase(env, model, rng, 4, "A transposed, stored rows of 96 bytes 32 bytes apart", 40, 3, 13, 1, 0, overlap=32),
        LimitCase(env, model, rng, 5, "B transposed, stored rows of 64 bytes 32 bytes apart", 5, 30, 11, 0, 1, overlap=32),
    ]


def limit_rejects(env):
    """(label, descriptor, error) at and past each boundary that the training build refuses."""
    spm = env.spm_bytes
    gemm = lambda **fields: enc.Gemm(**(dict(fmt_a=6, fmt_b=6, m=40, n=5, k=6, a_addr=0, b_addr=0x1000, out_addr=0x2000, a_pitch=96,
                                            b_pitch=32, out_pitch=32) | fields))
    conv_mem = lambda cls, addr, **fields: legal_conv(cls, out_kind=1, out_mem_addr=addr, **fields)
    # 16 output pixels of 8 FP32 channels at a pitch of 32 take 512 bytes
    return (
        ("A transposed, last byte read one past the scratchpad", gemm(trans_a=1, a_addr=spm - 576 + 32), ERR_FIELD),
        ("B transposed, last byte read one past the scratchpad", gemm(m=7, n=20, k=5, trans_b=1, a_pitch=32, b_pitch=64, out_pitch=96,
                                                                      b_addr=spm - 320 + 32), ERR_FIELD),
        ("A transposed, two stored rows 0xFFFE0 bytes apart", gemm(trans_a=1, k=2, a_pitch=0xFFFE0), ERR_FIELD),
        ("A transposed with a pitch of 16", gemm(trans_a=1, a_pitch=16), ERR_ALIGN),
        ("A transposed at a_addr 16", gemm(trans_a=1, a_addr=16), ERR_ALIGN),
        ("B transposed at b_addr 0x1010", gemm(trans_b=1, b_addr=0x1010, b_pitch=32), ERR_ALIGN),
        ("B transposed with a pitch of 48", gemm(trans_b=1, b_pitch=48), ERR_ALIGN),
        ("A transposed in MXINT8", gemm(fmt_a=0, fmt_b=0, trans_a=1, a_scale_addr=0x3000, b_scale_addr=0x3100, a_scale_pitch=2,
                                        b_scale_pitch=2, a_pitch=32), ERR_FORMAT),
        ("B transposed in E3M2", gemm(fmt_a=3, fmt_b=3, trans_b=1, a_scale_addr=0x3000, b_scale_addr=0x3100, a_scale_pitch=1,
                                      b_scale_pitch=1, a_pitch=32), ERR_FORMAT),
        ("A transposed in E4M3, past the scratchpad and misaligned, the format error first",
         gemm(fmt_a=2, fmt_b=2, trans_a=1, a_addr=spm - 16, a_pitch=48, a_scale_addr=0x3000, b_scale_addr=0x3100, a_scale_pitch=1,
              b_scale_pitch=1), ERR_FORMAT),
        ("A transposed past the scratchpad with a pitch of 48, the field error first", gemm(trans_a=1, a_pitch=48, a_addr=spm - 64),
         ERR_FIELD),
        ("CONV to memory, last byte one past 2^64", conv_mem(enc.Conv, TOP - 512 + 32), ERR_FIELD),
        ("DWCONV to memory, last byte one past 2^64", conv_mem(enc.DwConv, TOP - 512 + 32), ERR_FIELD),
        ("DWCONV to memory at an address 16 past a 32-byte boundary", conv_mem(enc.DwConv, DEST + 0x50010), ERR_ALIGN),
        ("CONV to memory with acc=load from partial sums past the scratchpad", conv_mem(enc.Conv, DEST + 0x60000, acc=1, out_addr=spm - 32),
         ERR_FIELD),
        ("DWCONV to memory with acc=load from partial sums past the scratchpad", conv_mem(enc.DwConv, DEST + 0x60000, acc=1,
                                                                                           out_addr=spm - 32), ERR_FIELD),
        ("GEMM A transposed to memory, last byte one past 2^64", gemm(trans_a=1, out_kind=1, n=8, out_mem_addr=TOP - 40 * 32 + 32),
         ERR_FIELD),
    )


@cocotb.test()
async def transpose_limits(dut):
    """Transposed operands and convolution results in memory at and one past each legality boundary."""
    env, rng, model = await start_training(dut, SETTINGS["limits"])
    started = time.monotonic()
    ring = enc.Ring(RING_BASE, 512)

    # Run the legal ones at the boundary
    cases = limit_cases(env, model, rng)
    for number, case in enumerate(cases):
        ring.add_job(300 + number, case.body, record_addr(300 + number), irq=1)
        dut._log.info("job %d: %s, M=%d N=%d K=%d", 300 + number, case.label, case.m, case.n, case.k)
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=60_000)
    expect(all(result.status == STATUS_OK for result in results), f"model outcomes {[result.outcomes() for result in results]}")
    total = 0
    for case in cases:
        total += case.check(env)
        dut._log.info("%s: image matches the model, every output within the bound", case.label)

    # Convolutions whose last result byte is the last byte below 2^64 are legal, and DECERR there aborts them.
    # The AXI memory holds no page that high, so its reads there give zeros,
    # against which the model's undefined bytes of the aborted results compare.
    read = env.mem.read
    env.mem.read = lambda addr, length: bytes(length) if addr >= MEMORY_BYTES else read(addr, length)
    job_id = 320
    tops = []
    for number, cls in enumerate((enc.Conv, enc.DwConv)):
        base = TOP - 512
        env.add_error(model, base, TOP, RESP_DECERR, on_read=False)
        desc = legal_conv(cls, out_kind=1, out_mem_addr=base)
        body = clean_job(env, model, rng, 20 + number)
        ring.add_job(job_id, body[:1] + [desc] + body[1:], record_addr(job_id))
        ring.add_job(job_id + 1, clean_job(env, model, rng, 30 + number), record_addr(job_id + 1), irq=1)
        tops.append((cls.__name__, base))
        dut._log.info("job %d: %s to memory ending at 2^64 - 1 under DECERR, then clean job %d", job_id, cls.__name__, job_id + 1)
        job_id += 2
    results = await env.run_more(ring, model, use_irq=True, max_cycles=40_000)
    for number, (name, base) in enumerate(tops):
        bad, good = results[2 * number], results[2 * number + 1]
        expect((bad.status, bad.error, bad.index, bad.fault_addr) == (STATUS_ABORTED, ERR_OUT_WR_DECERR, 2, base),
               f"{name} at the top: model outcome {bad.outcomes()}")
        expect(good.status == STATUS_OK, f"the job after the {name} at the top does not finish OK in the model")
        record = env.mem.read(record_addr(320 + 2 * number), 64)
        fault = int.from_bytes(record[12:20], "little")
        expect(fault == base, f"{name} at the top: record fault address 0x{fault:x}, expected 0x{base:x}")
    await check_abort_reported(env, model, ERR_OUT_WR_DECERR)
    dut._log.info("CONV and DWCONV ending at 2^64 - 1 are legal and report DECERR at 0x%x", TOP - 512)

    # With out_kind 1 and acc=zero the scratchpad result range is neither read nor written, so it may pass the scratchpad
    job_id = 330
    for number, cls in enumerate((enc.Conv, enc.DwConv)):
        desc = legal_conv(cls, out_kind=1, out_addr=env.spm_bytes - 32, out_mem_addr=DEST + 0x480000 + number * 0x1000)
        body = clean_job(env, model, rng, 40 + number)
        ring.add_job(job_id + number, body[:1] + [desc] + body[1:], record_addr(job_id + number), irq=1)
        dut._log.info("job %d: %s to memory with out_addr 32 bytes below the scratchpad end", job_id + number, cls.__name__)
    results = await env.run_more(ring, model, use_irq=True, max_cycles=40_000)
    expect(all(result.status == STATUS_OK for result in results), f"model outcomes {[result.outcomes() for result in results]}")
    for number in range(2):
        lo = DEST + 0x480000 + number * 0x1000
        stored = [burst for burst in env.mem.writes if burst.ident == 33 and lo <= burst.addr < lo + 512]
        expect(len(stored) == 16 * -(-8 // env.cols), f"{len(stored)} result bursts from the convolution with out_addr past the scratchpad")

    # Refuse the ones past each boundary, each followed by a clean job
    rejects = limit_rejects(env)
    await refuse_each(env, model, ring, rng, rejects, 340, max_cycles=40_000)
    drain = [hex(burst.addr) for burst in env.mem.writes if burst.ident == 33 and burst.addr >= TOP - 4096]
    expect(len(drain) == 2 * 16 * -(-8 // env.cols), f"{len(drain)} result bursts near 2^64, only the two legal convolutions may store there")
    dut._log.info("%d legal boundary GEMMs with %d outputs within the bound, %d descriptors refused, %.0f s", len(cases), total, len(rejects),
                  time.monotonic() - started)


# Retirement of convolutions that store to memory


def b_cycles(env, lo, hi):
    """Cycles of the B responses of result bursts in [lo, hi)."""
    return [cycle for cycle, burst in env.mem.responses if burst.ident == 33 and lo <= burst.addr < hi]


def first_read(env, lo, hi):
    return min((burst.accept for burst in env.mem.reads if lo <= burst.addr < hi), default=None)


def record_accept(env, job_id):
    return min((burst.accept for burst in env.mem.writes if burst.ident == 32 and burst.addr == record_addr(job_id)), default=None)


class ReadBack:
    """A CONV or DWCONV to memory, then a load of its result back into the scratchpad and a store of that copy.

    The load waits for the convolution's semaphore, so it may read the
    result only after the B responses of every result store.
    """

    def __init__(self, env, model, rng, number, depthwise, fault=None, **spec):
        self.case = ConvCase(env, model, rng, number, depthwise=depthwise, **spec)
        case = self.case
        stage = case.stage
        size = case.pixels * case.out_pitch
        self.size = (case.pixels - 1) * case.out_pitch + 4 * case.channels
        case.result_addr = stage.dest.take(size, 64)
        case.desc.out_kind = 1
        case.desc.out_mem_addr = case.result_addr
        copy = stage.take(self.size)
        self.copy_at = stage.dest.take(self.size + 64, 64)
        self.fault = None
        self.fault_kind = fault
        if fault is not None:
            # Fail the line of the last result burst in store order. The
            # fault address is the first burst in store order on that line.
            order = model_gemm.tile_rows(case.pixels, case.channels, 1, env.rows, env.cols)
            bursts = [(case.result_addr + row * case.out_pitch + 4 * first, count) for row, first, count in order]
            line = bursts[-1][0] - bursts[-1][0] % 64
            env.add_error(model, line, line + 64, fault, on_read=False)
            self.fault = next(addr for addr, count in bursts if addr < line + 64 and line < addr + 4 * count)
        tail = [wait(enc.QUEUE_DMA, 2, 1), dma_load(case.result_addr, copy, self.size, sem=3), wait(enc.QUEUE_DMA, 3, 1),
                dma_store(copy, self.copy_at, self.size)]
        case.body = case.body[:-2] + tail

    def label(self):
        return self.case.label() + " to memory" + (", last burst failing" if self.fault is not None else "")

    def check_order(self, env, job_id):
        """The copy's first read and the job's record come after the last B response of the result stores."""
        case = self.case
        last_b = max(b_cycles(env, case.result_addr, case.result_addr + case.pixels * case.out_pitch))
        record = record_accept(env, job_id)
        expect(record is not None and record > last_b, f"{self.label()}: record written at cycle {record}, last result B at {last_b}")
        if self.fault is None:
            read = first_read(env, case.result_addr, case.result_addr + self.size)
            expect(read is not None and read > last_b, f"{self.label()}: result read back at cycle {read}, before its last B at {last_b}")
            return last_b, read, record
        return last_b, None, record

    def check(self, env):
        checked = self.case.check(env)
        check_drain(env, self.label(), self.case.result_addr, self.case.out_pitch, self.case.pixels, self.case.channels)
        copy = env.mem.read(self.copy_at, self.size)
        expect(copy == env.mem.read(self.case.result_addr, self.size), f"{self.label()}: the copy read back differs from the result")
        return checked


RETIRE_CASES = (
    dict(depthwise=False, fmt_a=2, fmt_b=1, c_in=12, c_out=3, size=(5, 5), kernel=3, stride=2, pad=1, out_size=(3, 3)),
    dict(depthwise=True, fmt_a=4, fmt_b=2, c_in=5, c_out=5, size=(5, 4), kernel=5, stride=1, pad=2, out_size=(5, 4), acc=True),
    dict(depthwise=False, fmt_a=0, fmt_b=0, c_in=9, c_out=3, size=(6, 6), kernel=3, stride=2, pad=1, out_size=(3, 3), acc=True,
         fault=RESP_SLVERR),
    dict(depthwise=True, fmt_a=3, fmt_b=5, c_in=6, c_out=6, size=(4, 4), kernel=5, stride=1, pad=2, out_size=(4, 4), fault=RESP_DECERR),
    dict(depthwise=False, fmt_a=5, fmt_b=2, c_in=33, c_out=3, size=(5, 6), kernel=3, stride=2, pad=1, out_size=(3, 3)),
)


@cocotb.test()
async def conv_store_retire(dut):
    """CONV and DWCONV to memory under B responses 700 cycles late: the semaphore and the record wait for every B.

    A load that waits for the convolution's semaphore reads the result back,
    and must start after the last B response. SLVERR or DECERR on the last
    result burst must still abort the job, which an early retirement would
    have reported as done.
    """
    env, rng, model = await start_training(dut, SETTINGS["retire"])
    ring = enc.Ring(RING_BASE, 128)
    cases = []
    for number, spec in enumerate(RETIRE_CASES):
        case = ReadBack(env, model, rng, number, **spec)
        ring.add_job(360 + number, case.case.body, record_addr(360 + number), irq=1)
        cases.append(case)
        dut._log.info("job %d: %s, read back at 0x%x", 360 + number, case.label(), case.copy_at)
    results = await env.run(ring, model, use_irq=True, max_cycles=150_000)
    for number, (case, result) in enumerate(zip(cases, results)):
        if case.fault is None:
            expect(result.status == STATUS_OK, f"{case.label()}: model outcome {result.outcomes()}")
            checked = case.check(env)
            last_b, read, record = case.check_order(env, 360 + number)
            dut._log.info("%s: %d outputs within the onnxruntime bound; last B at cycle %d, read back at %d, record at %d", case.label(), checked,
                          last_b, read, record)
        else:
            code = ERR_OUT_WR_SLVERR if case.fault_kind == RESP_SLVERR else ERR_OUT_WR_DECERR
            expect((result.status, result.error, result.fault_addr) == (STATUS_ABORTED, code, case.fault),
                   f"{case.label()}: model outcome {result.outcomes()}")
            record = env.mem.read(record_addr(360 + number), 64)
            seen = (record[4], record[5], int.from_bytes(record[12:20], "little"))
            expect(seen == (STATUS_ABORTED, code, case.fault), f"{case.label()}: record gives {seen}, expected {(STATUS_ABORTED, code, case.fault)}")
            last_b, _, record_at = case.check_order(env, 360 + number)
            dut._log.info("%s: aborted with 0x%02x at 0x%x; last B at cycle %d, record at %d", case.label(), code, case.fault, last_b, record_at)


# Result store faults in mid-store, each followed by a convolution to memory


class FaultCase:
    """A convolution to memory with one failing 64-byte line at the start of an output pixel."""

    def __init__(self, env, model, rng, number, depthwise, resp, **spec):
        self.case = conv_to_memory(ConvCase(env, model, rng, number, depthwise=depthwise, **spec))
        case = self.case
        pixels = [p for p in range(case.pixels // 3, case.pixels) if (case.result_addr + p * case.out_pitch) % 64 == 0]
        self.pixel = pixels[0]
        self.fault = case.result_addr + self.pixel * case.out_pitch
        self.resp = resp
        env.add_error(model, self.fault, self.fault + 64, resp, on_read=False)

    def label(self):
        name = "SLVERR" if self.resp == RESP_SLVERR else "DECERR"
        return f"{self.case.label()} to memory, {name} at pixel {self.pixel}"


FAULT_PLANS = (
    (dict(depthwise=False, fmt_a=2, fmt_b=4, c_in=20, c_out=5, size=(7, 9), kernel=3, stride=2, pad=1, out_size=(4, 5), acc=True), RESP_DECERR,
     dict(depthwise=True, fmt_a=1, fmt_b=1, c_in=11, c_out=11, size=(6, 5), kernel=5, stride=1, pad=2, out_size=(6, 5))),
    (dict(depthwise=True, fmt_a=0, fmt_b=0, c_in=13, c_out=13, size=(6, 7), kernel=5, stride=1, pad=2, out_size=(6, 7), acc=True), RESP_SLVERR,
     dict(depthwise=False, fmt_a=3, fmt_b=2, c_in=24, c_out=3, size=(7, 7), kernel=3, stride=2, pad=1, out_size=(4, 4), acc=True)),
)


@cocotb.test()
async def conv_store_faults(dut):
    """DECERR on a CONV and SLVERR on a DWCONV result store in mid-store, each followed by a convolution to memory that must be right."""
    env, rng, model = await start_training(dut, SETTINGS["faults"])
    ring = enc.Ring(RING_BASE, 64)
    plans = []
    for number, (spec, resp, follow_spec) in enumerate(FAULT_PLANS):
        fault = FaultCase(env, model, rng, 2 * number, resp=resp, **spec)
        follow = conv_to_memory(ConvCase(env, model, rng, 2 * number + 1, **follow_spec))
        ring.add_job(380 + 2 * number, fault.case.body, record_addr(380 + 2 * number))
        ring.add_job(381 + 2 * number, follow.body, record_addr(381 + 2 * number), irq=1)
        plans.append((fault, follow))
        dut._log.info("job %d: %s at 0x%x; job %d: %s to memory", 380 + 2 * number, fault.label(), fault.fault, 381 + 2 * number,
                      follow.label())
    results = await env.run(ring, model, pieces=True, use_irq=True, max_cycles=120_000)
    for number, (fault, follow) in enumerate(plans):
        bad, good = results[2 * number], results[2 * number + 1]
        code = ERR_OUT_WR_SLVERR if fault.resp == RESP_SLVERR else ERR_OUT_WR_DECERR
        expect((bad.status, bad.error, bad.fault_addr) == (STATUS_ABORTED, code, fault.fault), f"{fault.label()}: model outcome {bad.outcomes()}")
        record = env.mem.read(record_addr(380 + 2 * number), 64)
        seen = (record[4], record[5], int.from_bytes(record[8:10], "little"), int.from_bytes(record[12:20], "little"))
        want = (STATUS_ABORTED, code, fault.case.body.index(fault.case.desc) + 1, fault.fault)
        expect(seen == want, f"{fault.label()}: record gives status, error, index, address {seen}, expected {want}")
        expect(good.status == STATUS_OK, f"the job after {fault.label()} does not finish OK in the model")
        checked = follow.check(env)
        check_drain(env, follow.label(), follow.result_addr, follow.out_pitch, follow.pixels, follow.channels)
        dut._log.info("%s: record 0x%02x at 0x%x; the next job's %d outputs are within the onnxruntime bound", fault.label(), code, fault.fault,
                      checked)
    await check_abort_reported(env, model, ERR_OUT_WR_DECERR)


# Array descriptors waiting for the B responses of their result stores


class QueuedGemm:
    """A GEMM of freshly loaded operands that stores FP32 to system memory and signals semaphore 2."""

    def __init__(self, stage, rng, fmt_a, fmt_b, m, n, k, panel):
        self.fmt_a, self.fmt_b, self.m, self.n, self.k, self.panel = fmt_a, fmt_b, m, n, k, panel
        self.label = f"GEMM {fm.FORMAT_NAMES[fmt_a]} x {fm.FORMAT_NAMES[fmt_b]} M={m} N={n} K={k} panel {panel}"
        placed = []
        for fmt, rows in ((fmt_a, m), (fmt_b, n)):
            if fmt == fm.FMT_BF16:
                operand = Bf16.random(rng, rows, k)
                image, pitch = operand.image(rng, False)
                placed.append((pad_to(operand.values, 4), stage.put(image), pitch, 0, 0))
            else:
                operand = make_operand(rng, fmt, rows, k)
                addr = stage.put(operand.element_bytes())
                placed.append((operand.values(), addr, operand.pitch, stage.put(operand.scale_bytes(), align=1), operand.blocks))
        (self.a, a_addr, a_pitch, a_scale, a_scale_pitch), (self.b, b_addr, b_pitch, b_scale, b_scale_pitch) = placed
        self.out_pitch = words(4 * n)
        self.span = m * self.out_pitch
        self.size = (m - 1) * self.out_pitch + 4 * n
        self.mem_at = stage.dest.take(self.span, 64)
        self.desc = enc.Gemm(fmt_a=fmt_a, fmt_b=fmt_b, out_kind=enc.OUT_MEM, panel=panel, m=m, n=n, k=k, a_addr=a_addr, a_scale_addr=a_scale,
                             b_addr=b_addr, b_scale_addr=b_scale, out_addr=stage.take(self.span), a_pitch=a_pitch, b_pitch=b_pitch,
                             out_pitch=self.out_pitch, a_scale_pitch=a_scale_pitch, b_scale_pitch=b_scale_pitch, out_mem_addr=self.mem_at,
                             **enc.signal_fields(2))

        # Read the result back once the GEMM has retired, and store the copy
        copy = stage.take(self.size)
        self.copy_at = stage.dest.take(self.size + 64, 64)
        self.read_back = [wait(enc.QUEUE_DMA, 2, 1), dma_load(self.mem_at, copy, self.size)]
        self.store = dma_store(copy, self.copy_at, self.size)

    def rows(self, env):
        """Address of every result row in store order."""
        order = model_gemm.tile_rows(self.m, self.n, self.panel, env.rows, env.cols)
        return [self.mem_at + row * self.out_pitch + 4 * first for row, first, _ in order]

    def accepts(self, env):
        """AW cycle of every result row, by address."""
        return {burst.addr: burst.accept for burst in env.mem.writes if burst.ident == 33 and self.mem_at <= burst.addr < self.mem_at + self.span}

    def last_b(self, env):
        return max(b_cycles(env, self.mem_at, self.mem_at + self.span))

    def check(self, env):
        """Every output within the bound, one burst per tile row, and the copy read back after the last B response."""
        result = read_fp32(env, self.mem_at, self.m, self.n, self.out_pitch)
        checked = check_every(self.label, self.fmt_a, self.fmt_b, result, self.a, self.b)
        check_drain(env, self.label, self.mem_at, self.out_pitch, self.m, self.n, self.panel)
        read, last_b = first_read(env, self.mem_at, self.mem_at + self.size), self.last_b(env)
        expect(read is not None and read > last_b, f"{self.label}: result read back at cycle {read}, before its last B at {last_b}")
        copy = env.mem.read(self.copy_at, self.size)
        expect(copy == env.mem.read(self.mem_at, self.size), f"{self.label}: the copy read back differs from the result")
        return checked


class QueueJob:
    """Operand loads, one WAIT, then GEMMs to memory back to back in the array queue, each read back after it retires."""

    def __init__(self, env, model, rng, number, specs):
        share = env.spm_bytes // 4
        stage = Stage(env, model, rng, SOURCE + 0x800000 + number * 0x100000, spm_base=number * share, spm_limit=(number + 1) * share,
                      dest_base=DEST + 0x800000 + number * 0x10000)
        self.gemms = [QueuedGemm(stage, rng, *spec) for spec in specs]
        self.body = stage.loads + [stage.wait_loads(enc.QUEUE_ARRAY)] + [gemm.desc for gemm in self.gemms]
        self.body += [desc for gemm in self.gemms for desc in gemm.read_back] + [gemm.store for gemm in self.gemms]
        self.fault = None

    def fail(self, env, model, position, resp):
        """Fail the line of one GEMM's last result row; the fault address is the first row in store order on that line."""
        gemm = self.gemms[position]
        rows = gemm.rows(env)
        line = rows[-1] - rows[-1] % 64
        env.add_error(model, line, line + 64, resp, on_read=False)
        self.fault = (self.body.index(gemm.desc) + 1, next(addr for addr in rows if line <= addr < line + 64))

    def check_order(self, env, label):
        """(held, late): GEMMs that stored rows before the last B of the GEMM four ahead, and those whose last row did not wait for it."""
        for gemm in self.gemms:
            accepts, answers = gemm.accepts(env), b_cycles(env, gemm.mem_at, gemm.mem_at + gemm.span)
            env.log.info("%s: %s: %d rows stored at cycles %d to %d, last row at %d, B responses at %d to %d, read back at %d", label, gemm.label,
                         len(accepts), min(accepts.values()), max(accepts.values()), accepts[gemm.rows(env)[-1]], min(answers), max(answers),
                         first_read(env, gemm.mem_at, gemm.mem_at + gemm.size))
        held, late = 0, []
        for ahead, gemm in zip(self.gemms, self.gemms[4:]):
            last_b = ahead.last_b(env)
            accepts = gemm.accepts(env)
            last = accepts[gemm.rows(env)[-1]]
            held += min(accepts.values()) < last_b
            if last <= last_b:
                late.append(f"{label}: {gemm.label} stored its last row at cycle {last}, not after the last B of {ahead.label} at {last_b}")
        return held, late


QUEUE_GEMMS = (
    (fm.FMT_MXINT8, fm.FMT_MXINT8, 4, 2, 40, 1),
    (fm.FMT_E4M3, fm.FMT_E2M1, 6, 3, 64, 1),
    (fm.FMT_BF16, fm.FMT_BF16, 5, 2, 20, 1),
    (fm.FMT_E5M2, fm.FMT_E3M2, 3, 4, 96, 2),
    (fm.FMT_MXINT8, fm.FMT_MXINT8, 8, 2, 33, 2),
    (fm.FMT_E2M3, fm.FMT_E4M3, 4, 3, 32, 1),
    (fm.FMT_BF16, fm.FMT_BF16, 7, 3, 12, 1),
    (fm.FMT_E2M1, fm.FMT_E2M1, 2, 2, 70, 1),
)


@cocotb.test()
async def retire_queue(dut):
    """Eight GEMMs to memory back to back under B responses 3,000 cycles late, three times, the second with SLVERR on one of them.

    Four GEMMs wait to retire, so the fifth must hold its last row until
    the first retires. A load behind each GEMM's semaphore must read its
    result only after the last B response. The job with SLVERR must abort
    with the failing row, and the job after it must run clean.
    """
    env, rng, model = await start_training(dut, SETTINGS["queue"])
    started = time.monotonic()
    ring = enc.Ring(RING_BASE, 256)
    jobs = []
    for number in range(3):
        specs = QUEUE_GEMMS if number == 0 else [QUEUE_GEMMS[int(index)] for index in rng.permutation(len(QUEUE_GEMMS))]
        job = QueueJob(env, model, rng, number, specs)
        if number == 1:
            job.fail(env, model, 2, RESP_SLVERR)
        ring.add_job(400 + number, job.body, record_addr(400 + number), irq=int(number == 2))
        jobs.append(job)
        dut._log.info("job %d: %s%s", 400 + number, "; ".join(gemm.label for gemm in job.gemms),
                      f"; SLVERR on the last row of GEMM 3 at 0x{job.fault[1]:x}" if job.fault else "")
    results = await env.run(ring, model, use_irq=True, max_cycles=80_000)

    # Check the aborted job against the failing row
    bad = results[1]
    index, fault = jobs[1].fault
    want = (STATUS_ABORTED, ERR_OUT_WR_SLVERR, index, fault)
    expect((bad.status, bad.error, bad.index, bad.fault_addr) == want, f"job 401: model outcome {bad.outcomes()}, expected {want}")
    record = env.mem.read(record_addr(401), 64)
    seen = (record[4], record[5], int.from_bytes(record[8:10], "little"), int.from_bytes(record[12:20], "little"))
    expect(seen == want, f"job 401: record gives status, error, index, address {seen}, expected {want}")
    await check_abort_reported(env, model, ERR_OUT_WR_SLVERR)
    dut._log.info("job 401: aborted with SLVERR at 0x%x, descriptor %d", fault, index)

    # Check every output of the clean jobs, then the order of their last rows
    late = []
    for number in (0, 2):
        label = f"job {400 + number}"
        expect(results[number].status == STATUS_OK, f"{label}: model outcome {results[number].outcomes()}")
        checked = sum(gemm.check(env) for gemm in jobs[number].gemms)
        held, job_late = jobs[number].check_order(env, label)
        late += job_late
        expect(held, f"{label}: no GEMM stored rows before the last B of the GEMM four ahead, so the retire queue never filled")
        dut._log.info("%s: %d outputs within the bound, every result read back after its last B; %d of %d GEMMs stored rows while the GEMM "
                      "four ahead waited, %d of them stored the last row too early", label, checked, held, len(jobs[number].gemms) - 4, len(job_late))
    expect(not late, "; ".join(late))
    dut._log.info("retire queue: %.0f s", time.monotonic() - started)


# Random job streams weighted towards the training features


class TrainingFocus(JobGenerator):
    """Jobs of transposed BF16 GEMMs, convolutions to memory and QUANTs, with result store faults.

    GEMMs replace VEC, and nearly every convolution stores to memory.
    """

    def transposed_operand(self, task, rows, k, sem):
        """A BF16 operand stored [K][rows] at a pitch of the read width or more; (address, pitch)."""
        codes = self.bf16_codes(rows, k)[:, :k]
        read = model_gemm.transposed_read_bytes(rows)
        pitch = self.pick([read, read + 32 * self.randint(1, 3), max(64, 1 << (read - 1).bit_length())])
        image = self.garbage((k - 1) * pitch + read)
        for step in range(k):
            image[step * pitch : step * pitch + 2 * rows] = codes[:, step].astype("<u2").tobytes()
        return self.put(task, image, sem=sem), pitch

    def gemm_task(self, sems):
        task = Task("gemm")
        m, n, k = self.randint(1, 3 * self.rows + 3), self.randint(1, 3 * self.cols + 3), self.randint(1, 140)
        trans_a, trans_b = self.pick([(1, 0), (0, 1), (1, 1)])
        loads_sem, done_sem = sems[0], sems[1]
        placed = {}
        for side, rows, transposed in (("a", m, trans_a), ("b", n, trans_b)):
            if transposed:
                placed[side] = self.transposed_operand(task, rows, k, loads_sem)
            else:
                addr, pitch, _, _ = self.gemm_operand(task, fm.FMT_BF16, rows, k, loads_sem)
                placed[side] = (addr, pitch)
        out_pitch = words(4 * n) + 32 * self.randint(0, 1)
        out_span = (m - 1) * out_pitch + words(4 * n)
        init = self.coin(0.4)
        if init:
            image = self.fp32_table((self.rng.standard_normal((m, n)) * 4).astype(np.float32), out_pitch)
            image += self.garbage(out_span - len(image))
            out_addr = self.put(task, image, sem=loads_sem)
        else:
            out_addr = self.take(out_span)
        task.descs.append(wait(enc.QUEUE_ARRAY, loads_sem, len(task.loads)))
        out_mem = self.coin(0.6)
        out_mem_addr = self.dest.take(m * out_pitch + 64, 64) if out_mem else 0

        def gemm(first, count, acc, kind_out):
            a_addr, a_pitch = placed["a"]
            b_addr, b_pitch = placed["b"]
            return enc.Gemm(fmt_a=fm.FMT_BF16, fmt_b=fm.FMT_BF16, acc=acc, out_kind=kind_out, panel=self.randint(1, 3), trans_a=trans_a,
                            trans_b=trans_b, m=m, n=n, k=count, a_addr=a_addr + first * (a_pitch if trans_a else 2),
                            b_addr=b_addr + first * (b_pitch if trans_b else 2), out_addr=out_addr, a_pitch=a_pitch, b_pitch=b_pitch,
                            out_pitch=out_pitch, out_mem_addr=out_mem_addr if kind_out else 0, **enc.signal_fields(done_sem))

        # Split K at a multiple of 16, so that the untransposed side's second part stays 32-byte aligned
        if k > 16 and self.coin(0.5):
            first = 16 * self.randint(1, (k - 1) // 16)
            task.descs += [gemm(0, first, int(init), 0), gemm(first, k - first, 1, int(out_mem))]
            gemms, mode = 2, f"split at {first}"
        else:
            task.descs.append(gemm(0, k, int(init), int(out_mem)))
            gemms, mode = 1, "whole"
        if not out_mem:
            task.descs.append(wait(enc.QUEUE_DMA, done_sem, gemms))
            self.store(task, out_addr, 4 * n, rows=m, spm_row=out_pitch)
        task.out_mem = (out_mem_addr, m * out_pitch) if out_mem else None
        task.label = (f"GEMM BF16{'^T' if trans_a else ''} x BF16{'^T' if trans_b else ''} M={m} N={n} K={k} pitches "
                      f"{placed['a'][1]}/{placed['b'][1]} {mode}{' acc=load' if init else ''}{' out=mem' if out_mem else ''}")
        return task

    def conv_task(self, sems, depthwise):
        task = super().conv_task(sems, depthwise)
        desc = next(d for d in task.descs if isinstance(d, (enc.Conv, enc.DwConv)))
        if desc.out_kind or self.coin(0.15):
            return task

        # Store the result to memory instead of the scratchpad
        pixels = desc.out_h * desc.out_w
        desc.out_kind = 1
        desc.out_mem_addr = self.dest.take(pixels * desc.out_pitch + 64, 64)
        store = task.descs.pop()
        task.descs.pop()
        task.stores.remove(store)
        task.out_mem = (desc.out_mem_addr, pixels * desc.out_pitch)
        task.label += " out=mem"
        return task

    def pick(self, options):
        # Make half the faults result store faults
        if "out_mem" in options and self.coin(0.5):
            return "out_mem"
        return super().pick(options)

    def vec_task(self, sems, trap=False):
        if trap:
            return super().vec_task(sems, trap=True)
        return self.gemm_task(sems)


def focus_config(rng):
    """Long and late B responses, with random latency and backpressure elsewhere."""
    stall = lambda: float(rng.choice([0.0, 0.1, 0.3]))
    return MemoryConfig(read_latency=int(rng.choice([10, 60, 200])), read_jitter=int(rng.integers(0, 50)),
                        write_latency=int(rng.choice([100, 300, 600])), in_order=bool(rng.random() < 0.3), ar_stall=stall(), r_stall=stall(),
                        aw_stall=stall(), w_stall=stall(), b_stall=float(rng.choice([0.2, 0.5])))


@cocotb.test()
async def training_focus(dut):
    """Random jobs weighted towards transposed GEMMs, convolutions to memory, QUANT axis 1 and result store faults."""
    env = Env(dut)
    await env.start()
    expect(env.training == 1, "this test needs the training build")
    rng = np.random.default_rng(env.seed)
    features = Features(training=True, transpose=True, conv_out_mem=True, errors=0.35, watchdog=False)
    rounds, jobs = int(os.environ.get("NPU_FOCUS_ROUNDS", 3)), int(os.environ.get("NPU_FOCUS_JOBS", 10))
    make_generator = lambda env, model, rng, source, dest: TrainingFocus(env, model, rng, features, source, dest)
    notes = await run_rounds(env, rng, make_generator, focus_config, rounds, jobs, RING_BASE, 256, RECORDS, SOURCE, DEST,
                             max_cycles=80_000 * jobs)

    # Count what the streams drew
    kinds = {kind: sum(kind in note for job in notes for note in job) for kind in ("^T", "CONV", "out=mem", "axis 1", "on the result stores")}
    dut._log.info("drawn: %s", ", ".join(f"{count} {kind}" for kind, count in kinds.items()))
    expect(kinds["^T"] and kinds["out=mem"], f"the streams drew no transposed GEMM or no store to memory: {kinds}")

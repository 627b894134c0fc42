"""Encodings, stimulus and a stall-aware pipeline driver for the softmax row path."""

import random
import struct
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

import smx_rows_ref as ref

PERIOD_PS = 2500
M_W = 25
PAIR_W = 2 + M_W + 32
CLASS_CODE = {"-inf": 1, "+inf": 2, "nan": 3}
CODE_CLASS = {1: "-inf", 2: "+inf", 3: "nan"}
ROW_FIELDS = (("invalid", 1), ("recip", 32), ("alpha", 32), ("d", 32), ("m_fp", 32), ("m", 2 + M_W))


def f32(x):
    return struct.unpack("<I", struct.pack("<f", x))[0]


def encode_max(m):
    if isinstance(m, str):
        return CLASS_CODE[m] << M_W
    return m & ((1 << M_W) - 1)


def decode_max(word):
    code = word >> M_W
    if code:
        return CODE_CLASS[code]
    m = word & ((1 << M_W) - 1)
    return m - (1 << M_W) if m >> (M_W - 1) else m


def encode_pair(pair):
    return (encode_max(pair[0]) << 32) | pair[1]


def decode_pair(word):
    return (decode_max(word >> 32), word & 0xFFFFFFFF)


def decode_row(word):
    row = {}
    for name, width in ROW_FIELDS:
        row[name] = word & ((1 << width) - 1)
        word >>= width
    row["m"] = decode_max(row["m"])
    return row


def show_pair(pair):
    return f"({pair[0]}, {pair[1]:#010x})"


# Stimulus

def random_max(rng, spread=None):
    """A maximum: mostly finite, with each special class now and then."""
    pick = rng.random()
    if pick < 0.12:
        return "-inf"
    if pick < 0.16:
        return "+inf"
    if pick < 0.19:
        return "nan"
    if spread is not None:
        return rng.randint(-spread, spread)
    kind = rng.random()
    if kind < 0.5:
        return rng.randint(-6, 6)
    if kind < 0.7:
        return rng.choice((-ref.M_LIMIT, ref.M_LIMIT, -ref.M_LIMIT + 1, ref.M_LIMIT - 1))
    if kind < 0.85:
        return rng.randint(-200, 200)
    return rng.randint(-ref.M_LIMIT, ref.M_LIMIT)


def random_d(rng, typical=0.5):
    """An FP32 normalizer, typical values first, then every class of FP32 value."""
    if rng.random() < typical:
        return f32(rng.uniform(0.5, 16.0)) if rng.random() < 0.8 else f32(rng.uniform(0.0, 1.0))
    kind = rng.randrange(10)
    sign = rng.getrandbits(1) << 31
    if kind == 0:
        return sign
    if kind == 1:
        return sign | rng.randint(1, 0x7FFFFF)
    if kind == 2:
        return sign | (rng.randint(1, 30) << 23) | rng.getrandbits(23)
    if kind == 3:
        return sign | ref.POS_INF
    if kind == 4:
        return sign | ref.POS_INF | rng.randint(1, 0x7FFFFF)
    if kind == 5:
        return sign | (rng.randint(250, 254) << 23) | rng.getrandbits(23)
    if kind == 6:
        return sign | (1 << 23) | rng.getrandbits(23)
    if kind == 7:
        return sign | (rng.randint(120, 134) << 23) | rng.getrandbits(2)
    return rng.getrandbits(32)


def random_pair(rng, spread=None, typical=0.5):
    return (random_max(rng, spread), random_d(rng, typical))


# Pipeline driver

class PipeBench:
    """Drives a fixed-latency pipeline with enable stalls and checks it in order.

    Each item is accepted in a cycle where enable and valid are both 1, and its
    result is taken exactly `latency` enabled cycles later, in a cycle where
    enable and the output valid are both 1. Inputs are randomized while enable
    is 0, valid included, since the pipeline must ignore them.
    """

    def __init__(self, dut, latency, valid_in, valid_out, stall=0.25, gap=0.15):
        self.dut = dut
        self.latency = latency
        self.valid_in = valid_in
        self.valid_out = valid_out
        self.stall = stall
        self.gap = gap
        self.rng = random.Random(random.getrandbits(32))

    async def start(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, PERIOD_PS, unit="ps").start())
        dut.rst_n.value = 0
        dut.enable.value = 0
        self.valid_in.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        await RisingEdge(dut.clk)

    async def run(self, items, drive, scramble, sample, check):
        """drive(item) sets the inputs, scramble() sets random ones, sample() reads the
        outputs, check(item, output, index) compares."""
        dut = self.dut
        pending = deque()
        cycle = 0
        sent = 0
        done = 0
        watchdog = 20 * (len(items) + self.latency) + 200
        while done < len(items):
            assert watchdog > 0, f"watchdog: {done} of {len(items)} results after the run"
            watchdog -= 1
            enable = self.rng.random() >= self.stall
            offer = sent < len(items) and self.rng.random() >= self.gap
            dut.enable.value = int(enable)
            if enable and offer:
                drive(items[sent])
                self.valid_in.value = 1
            else:
                scramble()
                self.valid_in.value = int(not enable and self.rng.random() < 0.5)
            await ReadOnly()
            if enable:
                if int(self.valid_out.value):
                    assert pending, "output valid with nothing in flight"
                    start, index = pending.popleft()
                    assert cycle - start == self.latency, (
                        f"item {index}: result after {cycle - start} enabled cycles, "
                        f"expected {self.latency}"
                    )
                    check(items[index], sample(), index)
                    done += 1
                if offer:
                    pending.append((cycle, sent))
                    sent += 1
                cycle += 1
            await RisingEdge(dut.clk)
        self.valid_in.value = 0
        # Let a spurious result show up
        dut.enable.value = 1
        for _ in range(self.latency + 2):
            await ReadOnly()
            assert not int(self.valid_out.value), "output valid with nothing in flight"
            await RisingEdge(dut.clk)
        return done

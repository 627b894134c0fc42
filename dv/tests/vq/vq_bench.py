"""VQ engine testbench: command driver and done monitor."""

import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from cocotb.types import LogicArray

from model import quant as model_quant
from model import softmax as model_softmax
from model import vec as model_vec
from model.errors import TrapError
from model.memory import SPM_BYTES, Scratchpad
from model.npu import Context
from tb.spm_ports import SpmPorts

WORD = 32
SPM_PORTS = (("spm_wr0", "write"), ("spm_wr1", "write"), ("spm_rd0", "read"), ("spm_rd1", "read"),
             ("spm_rd2", "read"), ("spm_rd3", "read"))


class Bench:
    """Clock, reset, command driver and done monitor around the port model."""

    def __init__(self, dut, seed, stall=0.0, read_jitter=5, write_jitter=5, training=False, log=None):
        self.dut = dut
        self.rng = random.Random(seed)
        self.training = training
        self.spm = Scratchpad(defined=True)
        self.ports = SpmPorts.named(dut, SPM_PORTS, self.rng, image=self.spm, stall=stall,
                                    read_jitter=read_jitter, write_jitter=write_jitter, read_at="accept",
                                    log_reads=True)
        self.idle_rng = random.Random(seed + 1)
        self.four_state = "verilator" not in cocotb.SIM_NAME.lower()
        self.cycle = 0
        self.commands = deque()
        self.issued = deque()
        self.dones = []
        self.abort = 0
        self.log = log
        self.expect_at_done = {}
        self.read_ranges = {}
        self.reads_checked = 0

    async def start(self):
        from cocotb import start_soon
        start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset()

    async def reset(self, cycles=3):
        dut = self.dut
        dut.rst_n.value = 0
        dut.cmd_valid.value = 0
        self.drive_no_command()
        dut.abort.value = 0
        self.ports.drive_idle()
        for _ in range(cycles):
            await ReadOnly()
            self.ports.sample(self.cycle)
            await RisingEdge(dut.clk)
        self.commands.clear()
        self.issued.clear()
        self.expect_at_done.clear()
        self.read_ranges.clear()
        dut.rst_n.value = 1

    def drive_no_command(self):
        """Drive the command fields as an empty queue leaves them.

        The queue's storage is not reset, so its descriptor, index and seed
        are unknown until a command is written and hold stale values after.
        Unknown values go out in four states and random ones in two, so a
        ready or a state that reads them without cmd_valid shows up.
        """
        for handle in (self.dut.cmd_desc, self.dut.cmd_index, self.dut.cmd_seed):
            width = len(handle)
            if self.four_state:
                handle.value = LogicArray("X" * width)
            else:
                handle.value = self.idle_rng.getrandbits(width)

    def submit(self, desc, index, seed=0):
        self.commands.append((desc, index, seed))
        self.read_ranges[id(desc)] = read_footprint(desc, self.spm, self.training)

    def check_reads(self):
        """Every word read must hold a byte of the read footprint of a descriptor in flight.

        Another queue may own any other byte, and words past the last column
        of a row are never read.
        """
        for port, addr in self.ports.read_log:
            lo, hi = addr * WORD, (addr + 1) * WORD
            owners = [index for desc, index, _ in self.issued
                      if any(a < hi and lo < b for a, b in self.read_ranges.get(id(desc), []))]
            assert owners, (f"{port} read word {addr:#x} (bytes {lo:#x} to {hi - 1:#x}) outside "
                            f"the read footprint of every descriptor in flight "
                            f"({[index for _, index, _ in self.issued]})")
            self.reads_checked += 1
        self.ports.read_log.clear()

    def expect_written(self, desc, intervals):
        """Bytes that must already hold their final value when desc reports done."""
        self.expect_at_done[id(desc)] = intervals

    def check_written(self, desc, index):
        for lo, data in self.expect_at_done.pop(id(desc), []):
            got = self.spm.read(lo, len(data))
            if got != data:
                first = next(i for i in range(len(data)) if got[i] != data[i])
                raise AssertionError(f"done for index {index} before its writes were committed, or with a "
                                     f"wrong result (byte {lo + first:#x}: {got[first]:#04x}, model "
                                     f"{data[first]:#04x})")

    async def step(self):
        dut = self.dut
        self.ports.drive(self.cycle)
        offer = bool(self.commands) and not self.abort
        if offer:
            desc, index, seed = self.commands[0]
            dut.cmd_valid.value = 1
            dut.cmd_desc.value = desc.to_int()
            dut.cmd_index.value = index
            dut.cmd_seed.value = seed
        else:
            dut.cmd_valid.value = 0
            self.drive_no_command()
        dut.abort.value = self.abort

        await ReadOnly()
        self.ports.sample(self.cycle)
        if offer and int(dut.cmd_ready.value):
            self.issued.append(self.commands.popleft())
        self.check_reads()
        if int(dut.done_valid.value):
            assert not self.abort, "done while aborting"
            assert self.issued, "done with no descriptor issued"
            desc, index, seed = self.issued.popleft()
            got = int(dut.done_index.value)
            assert got == index, f"done for index {got}, expected {index} (in issue order)"
            self.check_written(desc, index)
            self.read_ranges.pop(id(desc), None)
            self.dones.append({"index": index, "desc": desc, "error": int(dut.done_error.value),
                               "code": int(dut.done_code.value),
                               "flags": int(dut.done_flags.value), "cycle": self.cycle})
        idle = int(dut.idle.value)
        await RisingEdge(dut.clk)
        self.cycle += 1
        return idle

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def drain(self, limit=200000):
        """Run until every descriptor has reported done and the engine is idle."""
        for _ in range(limit):
            idle = await self.step()
            if idle and not self.commands and not self.issued:
                assert not self.ports.pending(), "idle with scratchpad requests outstanding"
                return
        raise AssertionError(f"VQ engine did not finish within {limit} cycles "
                             f"({len(self.issued)} descriptors without done)")

    async def abort_and_wait(self, limit=20000):
        """Hold abort until the engine reports idle, then release it."""
        self.abort = 1
        for _ in range(limit):
            idle = await self.step()
            if idle:
                break
        else:
            raise AssertionError("VQ engine did not go idle under abort")
        assert not self.ports.pending(), "idle under abort with scratchpad requests outstanding"
        self.abort = 0
        self.commands.clear()
        self.issued.clear()
        await self.step()


def model_context(spm, training, seed=0, position=0):
    return Context(training=training, spm=spm, mem=None, spm_bytes=SPM_BYTES, seed=seed,
                   position=position)


def model_module(desc):
    """The reference model module of a VEC, QUANT or SOFTMAX."""
    return {0x31: model_quant, 0x32: model_softmax}.get(desc.opcode, model_vec)


def read_footprint(desc, spm, training=False):
    """Half-open byte intervals that desc reads, from the reference model."""
    ctx = model_context(spm, training)
    module = model_module(desc)
    return list(module.footprint(desc, ctx).spm_read)


def written_bytes(desc, spm, training=False):
    """The bytes of desc's write footprint as they stand in spm, as (address, bytes) pairs."""
    ctx = model_context(spm, training)
    module = model_module(desc)
    return [(lo, spm.read(lo, hi - lo)) for lo, hi in module.footprint(desc, ctx).spm_write]


def apply_model(desc, spm, training=False, seed=0, position=0):
    """Run one VEC, QUANT or SOFTMAX through the reference model; returns (flags, error code)."""
    ctx = model_context(spm, training, seed, position)
    module = model_module(desc)
    module.check(desc, ctx)
    try:
        return module.execute(desc, ctx), 0
    except TrapError as trap:
        return trap.flags if hasattr(trap, "flags") else 0, trap.code


def fill_fp32(spm, addr, pitch, values):
    """Write an FP32 matrix (numpy float32 or uint32) row by row."""
    values = np.asarray(values)
    rows = values.shape[0]
    for r in range(rows):
        spm.write(addr + r * pitch, values[r].astype(values.dtype).tobytes())

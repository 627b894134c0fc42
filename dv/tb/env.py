"""Top-level testbench environment"""

import os
import random
import warnings

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

from model import encode as enc
from model.npu import Npu

from .axi_memory import AxiMemory, MemoryConfig
from .clocking import Cycles

CLOCK_PS = 2500
PAGE_BYTES = 4096
ZERO_PAGE = bytes(PAGE_BYTES)

# cocotbext-axi reads Event.data, which cocotb 2.1 flags on every access
warnings.filterwarnings("ignore", message="The data field will be removed", category=DeprecationWarning)

# Register map of the interface specification
REGS = {
    "ID": 0x000,
    "BUILD": 0x004,
    "CONTROL": 0x008,
    "STATUS": 0x00C,
    "RING_BASE_LO": 0x010,
    "RING_BASE_HI": 0x014,
    "RING_LOG2": 0x018,
    "HEAD": 0x020,
    "TAIL": 0x024,
    "IRQ_STATUS": 0x030,
    "IRQ_ENABLE": 0x034,
    "WATCHDOG": 0x038,
    "ERR_CODE": 0x040,
    "ERR_JOB": 0x044,
    "ERR_ADDR_LO": 0x048,
    "ERR_ADDR_HI": 0x04C,
    "JOBS_DONE": 0x050,
    "JOBS_ABORTED": 0x054,
    "DESC_RETIRED": 0x058,
    "JOB_CYCLES_LO": 0x060,
    "JOB_CYCLES_HI": 0x064,
    "ARRAY_STEPS_LO": 0x068,
    "ARRAY_STEPS_HI": 0x06C,
}
ID_VALUE = 0x44560102
BUILD_SOFTMAX = 0x2
BUILD_SPARSE = 0x4

# Registers compared with the model after a ring
COMPARED_REGS = ("STATUS", "HEAD", "IRQ_STATUS", "ERR_CODE", "ERR_JOB", "ERR_ADDR_LO", "ERR_ADDR_HI", "JOBS_DONE", "JOBS_ABORTED",
                 "DESC_RETIRED")

STATUS_STOPPED = 1 << 0
STATUS_HALTED = 1 << 1
STATUS_JOB_ACTIVE = 1 << 2
ERR_VALID = 1 << 31
IRQ_ALL = 0xF

# Signals that must stay low while the block is in reset
RESET_QUIET = (
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_arvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_arready",
    "s_axil_bvalid",
    "s_axil_rvalid",
    "irq",
)


# Inputs held at 0 until the AXI models take them over
IDLE_INPUTS = (
    "m_axi_awready",
    "m_axi_wready",
    "m_axi_bvalid",
    "m_axi_arready",
    "m_axi_rvalid",
    "s_axil_awvalid",
    "s_axil_wvalid",
    "s_axil_arvalid",
    "s_axil_bready",
    "s_axil_rready",
)


class TestFailure(AssertionError):
    pass


def parameter(dut, name, default):
    """A parameter of the top, from the design or from NPU_<name> in the environment."""
    try:
        return int(getattr(dut, name).value)
    except (AttributeError, TypeError, ValueError):
        return int(os.environ.get(f"NPU_{name}", default))


class Env:
    """Clock, reset, AXI memory, AXI4-Lite master and the ring driver."""

    def __init__(self, dut, seed=None, config=None):
        self.dut = dut
        self.seed = int(os.environ.get("COCOTB_RANDOM_SEED", 1)) if seed is None else seed
        self.rng = random.Random(self.seed)
        self.log = dut._log
        self.training = parameter(dut, "TRAINING", 0)
        self.rows = parameter(dut, "ROWS", 16)
        self.cols = parameter(dut, "COLS", 8)
        self.banks = parameter(dut, "BANKS", 32)
        self.bank_words = parameter(dut, "BANK_WORDS", 1024)
        self.spm_bytes = self.banks * self.bank_words * 32
        self.clock = dut.clk
        self.axil = None
        self.mem = None
        self.config = config or MemoryConfig()
        self.irq_seen = 0
        self.in_reset = False
        self.reset_faults = []
        self.driver = None
        self.ring_copy = None

    # Start-up and reset

    async def start(self, reset_cycles=8):
        # Hold every input of both AXI ports idle before the clock runs
        for name in IDLE_INPUTS:
            getattr(self.dut, name).value = 0
        self.dut.rst_n.value = 1
        await Timer(1, unit="ns")

        # Set the reset synchronizer before the first reset. One that starts
        # at 0 gives the flops behind it no falling reset edge, and some of
        # them then keep their random start values through reset. Setting it
        # takes no clock edge, so no checker sees the random state out of reset.
        chain = self._sync_chain()
        if chain is not None:
            chain.value = (1 << len(chain.value)) - 1
            await Timer(1, unit="ns")
        self.dut.rst_n.value = 0
        await Timer(1, unit="ns")

        # Toggle the clock from the simulator interface, since a Python clock wakes Python at both edges of every cycle
        self._clock_task = cocotb.start_soon(Clock(self.clock, CLOCK_PS, unit="ps", impl="gpi").start())
        self.mem = AxiMemory(self.dut, self.clock, self.dut.rst_n, CLOCK_PS, self.config, seed=self.seed)
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(self.dut, "s_axil"), self.clock, self.dut.rst_n, reset_active_level=False)
        self.axil.write_if.log.setLevel("WARNING")
        self.axil.read_if.log.setLevel("WARNING")
        await self.reset(reset_cycles)

    def _sync_chain(self):
        try:
            return self.dut.u_rst_sync.sync_chain_q
        except AttributeError:
            self.log.warning("reset synchronizer chain not found; flops behind it reset only if it starts at 1 or X")
            return None

    def cycle(self):
        return self.mem.cycle()

    async def reset(self, cycles=8, offset_ps=0, poke=False):
        """Assert rst_n for some cycles; returns after the edge that ends reset.

        rst_n falls offset_ps after a falling clock edge, so a nonzero offset
        asserts it at any phase, and rises at a falling edge. The logic
        leaves reset on the second rising edge after rst_n rises. Every edge
        up to that one, and the moment after rst_n falls, is checked for
        quiet ports. With poke, the AXI4-Lite valids are held high in reset
        with a write of CONTROL.ENABLE and a read, which must not be taken.
        """
        await FallingEdge(self.clock)
        if offset_ps:
            await Timer(offset_ps, unit="ps")
        self.dut.rst_n.value = 0
        self.in_reset = True
        await Timer(100, unit="ps")
        self._check_quiet("as rst_n fell")
        for cycle in range(cycles):
            await RisingEdge(self.clock)
            self._check_quiet("in reset")
            await FallingEdge(self.clock)
            self._check_quiet("in reset")
            if poke:
                self._poke(cycle < cycles - 1)
        self.dut.rst_n.value = 1
        for edge in range(2):
            await RisingEdge(self.clock)
            self._check_quiet(f"at edge {edge + 1} after rst_n rose")
            if edge == 0:
                await FallingEdge(self.clock)
                self._check_quiet("between the edges after rst_n rose")
        self.in_reset = False
        if self.reset_faults:
            raise TestFailure("ports active during reset: " + "; ".join(self.reset_faults[:8]))

    def _poke(self, active):
        dut = self.dut
        dut.s_axil_awaddr.value = REGS["CONTROL"]
        dut.s_axil_wdata.value = 1
        dut.s_axil_wstrb.value = 0xF
        dut.s_axil_araddr.value = REGS["ID"]
        for name in ("s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid"):
            getattr(dut, name).value = int(active)

    def _check_quiet(self, when):
        for name in RESET_QUIET:
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                self.reset_faults.append(f"{name}={value} {when}")

        # Check the response channels of the master take no beat
        for channel in ("m_axi_r", "m_axi_b"):
            valid = getattr(self.dut, channel + "valid").value
            ready = getattr(self.dut, channel + "ready").value
            if valid.is_resolvable and ready.is_resolvable and int(valid) and int(ready):
                self.reset_faults.append(f"{channel} handshake {when}")

    async def cycles(self, count):
        await ClockCycles(self.clock, count)

    # Registers

    async def read(self, name, expect_resp=AxiResp.OKAY):
        addr = REGS[name] if isinstance(name, str) else name
        result = await self.axil.read(addr, 4)
        if expect_resp is not None and result.resp != expect_resp:
            raise TestFailure(f"read of {name} answered {result.resp!r}, expected {expect_resp!r}")
        return int.from_bytes(result.data, "little")

    async def read_resp(self, addr):
        result = await self.axil.read(addr, 4)
        return int.from_bytes(result.data, "little"), result.resp

    async def write(self, name, value, expect_resp=AxiResp.OKAY, strobe=None):
        addr = REGS[name] if isinstance(name, str) else name
        data = (value & 0xFFFFFFFF).to_bytes(4, "little")
        if strobe is None:
            result = await self.axil.write(addr, data)
        else:
            # Only the enabled bytes go out, so a partial strobe reaches the slave
            first = (strobe & -strobe).bit_length() - 1
            last = strobe.bit_length()
            result = await self.axil.write(addr + first, data[first:last])
        if expect_resp is not None and result.resp != expect_resp:
            raise TestFailure(f"write of {name} answered {result.resp!r}, expected {expect_resp!r}")
        return result.resp

    async def stop(self, max_cycles=20_000):
        """Clear ENABLE and wait for STATUS.STOPPED."""
        await self.write("CONTROL", 0)
        start = self.cycle()
        while not await self.read("STATUS") & STATUS_STOPPED:
            if self.cycle() - start > max_cycles:
                raise TestFailure(f"STATUS.STOPPED not set {max_cycles} cycles after ENABLE was cleared")
            await Cycles(self.clock, 16, CLOCK_PS)

    async def read64(self, low):
        lo = await self.read(low)
        hi = await self.read(low.replace("_LO", "_HI"))
        return lo | hi << 32

    # Memory

    def load(self, model, addr, data):
        """Write bytes into the AXI memory and the model's system memory."""
        self.mem.load(addr, data)
        model.mem.write(addr, bytes(data))

    def add_error(self, model, lo, hi, resp, on_read=True, on_write=True):
        self.mem.add_error(lo, hi, resp, on_read, on_write)
        model.mem.add_error(lo, hi, resp, on_read, on_write)

    def new_model(self, strict=True):
        return Npu(training=bool(self.training), spm_bytes=self.spm_bytes, strict=strict,
                   rows=self.rows, cols=self.cols)

    def configure(self, config):
        self.config = config
        self.mem.configure(config)

    def check_protocol(self):
        if self.mem.violations:
            raise TestFailure("AXI rule broken: " + "; ".join(self.mem.violations[:8]))

    # Ring

    async def program_ring(self, ring, enable=True, irq_enable=IRQ_ALL, watchdog=0):
        entries = ring.entries
        await self.write("RING_BASE_LO", ring.base & 0xFFFFFFFF)
        await self.write("RING_BASE_HI", ring.base >> 32)
        await self.write("RING_LOG2", entries.bit_length() - 1)
        await self.write("HEAD", ring.head % entries)
        await self.write("TAIL", ring.head % entries)
        await self.write("IRQ_ENABLE", irq_enable)
        await self.write("WATCHDOG", watchdog)
        if enable:
            await self.write("CONTROL", 1)
        return RingDriver(self, ring)

    async def run(self, ring, model, pieces=False, use_irq=False, max_cycles=200_000, watchdog=0):
        """Run a ring from its start on the block and on the model, then compare everything.

        pieces posts TAIL in random steps, with gaps, inside jobs.
        """
        model.load_ring(ring)
        self.ring_copy = (ring, model.mem, dict(ring.slots))
        results = model.run()
        self.driver = await self.program_ring(ring, watchdog=watchdog)
        return await self._finish(ring, model, results, pieces, use_irq, max_cycles)

    async def run_more(self, ring, model, pieces=False, use_irq=False, max_cycles=200_000):
        """Post the jobs added to a running ring since the last call, and compare again."""
        self.write_ring(ring, model.mem)
        model.tail = ring.tail % ring.entries
        results = model.run()
        return await self._finish(ring, model, results, pieces, use_irq, max_cycles)

    def write_ring(self, ring, memory):
        """Copy the ring's slots into memory, skipping those this call already copied there unchanged.

        A ring of a long test holds thousands of slots, and copying them all
        before each run took much of its time.
        """
        copied = self.ring_copy
        if copied is None or copied[0] is not ring or copied[1] is not memory:
            copied = self.ring_copy = (ring, memory, {})
        slots = copied[2]
        for slot, data in ring.slots.items():
            if slots.get(slot) is not data:
                memory.write(ring.base + enc.DESC_BYTES * slot, data)
                slots[slot] = data

    async def _finish(self, ring, model, results, pieces, use_irq, max_cycles):
        poster = cocotb.start_soon(self.driver.post(ring.tail, pieces))
        await self.wait_done(model.head, model.halted, max_cycles, use_irq, poster)
        await poster
        await self.compare(model, results)
        return results

    async def wait_done(self, head, halted, max_cycles, use_irq=False, poster=None, poll=64):
        """Wait for HEAD to reach head (or for a halt), failing after max_cycles."""
        start = self.cycle()
        report = start + 20_000
        while True:
            if self.cycle() >= report:
                self.log.info("waiting for HEAD %d, %d cycles so far, %d reads and %d writes done", head, self.cycle() - start, len(self.mem.reads), len(self.mem.writes))
                report += 20_000
            if self.cycle() - start > max_cycles:
                status = await self.read("STATUS")
                now_head = await self.read("HEAD")
                raise TestFailure(f"watchdog: no completion after {max_cycles} cycles (HEAD {now_head}, expected {head}, STATUS 0x{status:x})")
            if use_irq:
                await First(RisingEdge(self.dut.irq), Cycles(self.clock, poll * 4, CLOCK_PS))
                if int(self.dut.irq.value):
                    await self.service_irq()
            else:
                await Cycles(self.clock, poll, CLOCK_PS)
            if poster is not None and not poster.done():
                continue
            status = await self.read("STATUS")
            if halted:
                if status & STATUS_HALTED and status & STATUS_STOPPED:
                    return
                continue
            if await self.read("HEAD") == head and not status & STATUS_JOB_ACTIVE:
                return

    async def service_irq(self):
        """Read IRQ_STATUS, remember it and clear what was set."""
        status = await self.read("IRQ_STATUS")
        self.irq_seen |= status
        if status:
            await self.write("IRQ_STATUS", status)
        return status

    # Comparison with the model

    async def compare(self, model, results, registers=True):
        self.check_protocol()
        records = self.compare_records(results)
        self.compare_memory(model, skip=records)
        if registers:
            await self.compare_registers(model, results)

    def compare_records(self, results):
        """Check every completion record; returns the record ranges for the image check."""
        ranges = []
        for result in results:
            if not result.record_written:
                continue
            ranges.append((result.record_addr, result.record_addr + 64))
            if result.record_error:
                continue
            data = self.mem.read(result.record_addr, 64)
            if not result.record_matches(data):
                words = [int.from_bytes(data[4 * n : 4 * n + 4], "little") for n in range(6)]
                allowed = [(o.status, o.error, o.index, hex(o.fault_addr)) for o in result.outcomes()]
                raise TestFailure(f"job {result.job_id}: record {[hex(w) for w in words]} is none of {allowed}")
            self.log.info("record of job %d: status %d error 0x%02x", result.job_id, data[4], data[5])
        return ranges

    def compare_memory(self, model, skip=()):
        """Compare every defined byte of every page either side has touched."""
        model_pages = model.mem.pages
        seen_pages = self.mem.mem.segs
        undefined = model.mem.undefined
        fill = bytes([model.mem.fill]) * PAGE_BYTES
        pages = {number * PAGE_BYTES for number in model_pages}
        pages |= set(seen_pages)
        mismatches = []
        compared = 0
        for page in sorted(pages):
            number = page // PAGE_BYTES
            expected_bytes = model_pages.get(number, fill)
            seen_bytes = seen_pages.get(page, ZERO_PAGE)
            skipped = [(lo, hi) for lo, hi in skip if lo < page + PAGE_BYTES and page < hi]

            # Count the defined bytes alone where both images hold the same bytes
            if expected_bytes == seen_bytes and not skipped:
                mask = undefined.get(number)
                compared += PAGE_BYTES if mask is None else PAGE_BYTES - int(np.count_nonzero(mask))
                continue
            expected = np.frombuffer(expected_bytes, dtype=np.uint8)
            defined = model.mem.defined_mask(page, PAGE_BYTES)
            for lo, hi in skipped:
                defined[max(lo, page) - page : min(hi, page + PAGE_BYTES) - page] = False
            seen = np.frombuffer(seen_bytes, dtype=np.uint8)
            bad = np.nonzero(defined & (expected != seen))[0]
            compared += int(defined.sum())
            for offset in bad[: 8 - len(mismatches)]:
                mismatches.append(f"0x{page + offset:x}: expected 0x{expected[offset]:02x} seen 0x{seen[offset]:02x}")
            if bad.size and len(mismatches) >= 8:
                break
        if mismatches:
            raise TestFailure("memory image differs from the model: " + "; ".join(mismatches))
        self.log.info("memory image matches the model (%d defined bytes in %d pages)", compared, len(pages))

    def defined_image(self, model, lo=0):
        """The AXI memory's pages at or above lo, with bytes the model leaves undefined zeroed."""
        image = {}
        for page in sorted(self.mem.mem.segs):
            if page < lo:
                continue
            data = np.frombuffer(self.mem.read(page, 4096), dtype=np.uint8)
            image[page] = np.where(model.mem.defined_mask(page, 4096), data, 0).tobytes()
        return image

    async def compare_registers(self, model, results):
        expected = model.registers()
        seen = {}
        for name in COMPARED_REGS:
            seen[name] = await self.read(name)
        seen["IRQ_STATUS"] |= self.irq_seen
        problems = []
        if seen["HEAD"] != expected["HEAD"]:
            problems.append(f"HEAD {seen['HEAD']} expected {expected['HEAD']}")
        status_mask = STATUS_STOPPED | STATUS_HALTED
        if model.halted and (seen["STATUS"] & status_mask) != (expected["STATUS"] & status_mask):
            problems.append(f"STATUS 0x{seen['STATUS']:x} expected 0x{expected['STATUS']:x}")
        if not model.halted and seen["STATUS"] & STATUS_HALTED:
            problems.append(f"STATUS 0x{seen['STATUS']:x} shows a halt")
        if seen["IRQ_STATUS"] != expected["IRQ_STATUS"]:
            problems.append(f"IRQ_STATUS 0x{seen['IRQ_STATUS']:x} expected 0x{expected['IRQ_STATUS']:x}")
        for name in ("JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED"):
            if seen[name] != expected[name]:
                problems.append(f"{name} {seen[name]} expected {expected[name]}")
        if not self._error_log_allowed(model, results, seen):
            problems.append(
                f"error log 0x{seen['ERR_CODE']:x} job {seen['ERR_JOB']} addr 0x{seen['ERR_ADDR_HI']:x}_{seen['ERR_ADDR_LO']:08x}, "
                f"expected 0x{expected['ERR_CODE']:x} job {expected['ERR_JOB']} addr 0x{expected['ERR_ADDR_HI']:x}_{expected['ERR_ADDR_LO']:08x}"
            )
        if problems:
            raise TestFailure("registers differ from the model: " + "; ".join(problems))

    def _error_log_allowed(self, model, results, seen):
        log = model.err_log
        if not log.valid:
            return seen["ERR_CODE"] == 0
        if not seen["ERR_CODE"] & ERR_VALID:
            return False
        code = seen["ERR_CODE"] & 0xFF
        index = seen["ERR_CODE"] >> 8 & 0xFFFF
        addr = seen["ERR_ADDR_LO"] | seen["ERR_ADDR_HI"] << 32
        if (code, index, seen["ERR_JOB"], addr) == (log.code, log.index, log.job_id, log.fault_addr):
            return True
        # The first failing job may have reached its record through another allowed outcome
        for result in results:
            if result.status == 0 and not result.record_error:
                continue
            for outcome in result.outcomes():
                index_ok = outcome.index is None or outcome.index == index
                if (code, seen["ERR_JOB"], addr) == (outcome.error, result.job_id, outcome.fault_addr) and index_ok:
                    return True
            return False
        return False


class RingDriver:
    """Writes ring entries into system memory and moves TAIL."""

    def __init__(self, env, ring):
        self.env = env
        self.ring = ring
        self.posted = ring.head

    def write_slots(self, upto):
        ring = self.ring
        for index in range(self.posted, upto):
            slot = index % ring.entries
            self.env.mem.load(ring.base + 64 * slot, ring.slots[slot])

    async def post(self, upto, pieces=False, max_gap=60):
        """Make entries up to the running index upto visible, in one or more steps."""
        rng = self.env.rng
        while self.posted < upto:
            step = upto - self.posted
            if pieces:
                step = rng.randint(1, min(step, 3))
            target = self.posted + step
            self.write_slots(target)
            await self.env.write("TAIL", target % self.ring.entries)
            self.posted = target
            if pieces:
                await ClockCycles(self.env.clock, rng.randint(1, max_gap))


def dma_load(mem_addr, spm_addr, nbytes, rows=1, planes=1, mem_row=0, spm_row=0, mem_plane=0, spm_plane=0, sem=None):
    signal = enc.signal_fields(sem) if sem is not None else {}
    return enc.DmaLoad(
        mem_addr=mem_addr,
        spm_addr=spm_addr,
        bytes=nbytes,
        rows=rows,
        planes=planes,
        mem_row_stride=mem_row,
        spm_row_stride=spm_row,
        mem_plane_stride=mem_plane,
        spm_plane_stride=spm_plane,
        **signal,
    )


def dma_store(spm_addr, mem_addr, nbytes, rows=1, planes=1, mem_row=0, spm_row=0, mem_plane=0, spm_plane=0, sem=None):
    signal = enc.signal_fields(sem) if sem is not None else {}
    return enc.DmaStore(
        mem_addr=mem_addr,
        spm_addr=spm_addr,
        bytes=nbytes,
        rows=rows,
        planes=planes,
        mem_row_stride=mem_row,
        spm_row_stride=spm_row,
        mem_plane_stride=mem_plane,
        spm_plane_stride=spm_plane,
        **signal,
    )


def wait(queue, sem, count):
    return enc.Wait(target_queue=queue, sem=sem, count=count)


def random_bytes(rng, count):
    return rng.randbytes(count)

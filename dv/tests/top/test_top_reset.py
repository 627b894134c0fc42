"""Reset of the top: quiet ports, traffic under reset and the first cycle after it"""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, First, ReadOnly, RisingEdge

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import CLOCK_PS, ID_VALUE, REGS, STATUS_STOPPED, Env, TestFailure, dma_load, dma_store
from tb.random_jobs import Features, JobGenerator

RING_BASE = 0x0001_0000
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
ACCEPT_CYCLES = 16

RESET_VALUES = ("CONTROL", "RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "HEAD", "TAIL", "IRQ_STATUS", "IRQ_ENABLE", "WATCHDOG",
                "ERR_CODE", "ERR_JOB", "JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED")


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


async def check_reset_values(env):
    expect(await env.read("ID") == ID_VALUE, "ID wrong after reset")
    expect(await env.read("STATUS") == STATUS_STOPPED, "STATUS is not STOPPED after reset")
    for name in RESET_VALUES:
        value = await env.read(name)
        expect(value == 0, f"{name} 0x{value:x} after reset, expected 0")


async def first_cycle_access(env, tail):
    """Present a TAIL doorbell write and an ID read in the first cycle after reset; returns the cycles to acceptance."""
    dut = env.dut
    dut.s_axil_awaddr.value = REGS["TAIL"]
    dut.s_axil_awprot.value = 0
    dut.s_axil_wdata.value = tail
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_araddr.value = REGS["ID"]
    dut.s_axil_arprot.value = 0
    channels = {"aw": None, "w": None, "ar": None, "b": None, "r": None}
    for name in ("aw", "w", "ar"):
        getattr(dut, f"s_axil_{name}valid").value = 1
    for cycle in range(1, ACCEPT_CYCLES + 1):
        await RisingEdge(dut.clk)
        for name in ("aw", "w", "ar"):
            if channels[name] is None and int(getattr(dut, f"s_axil_{name}valid").value) and int(getattr(dut, f"s_axil_{name}ready").value):
                channels[name] = cycle
                getattr(dut, f"s_axil_{name}valid").value = 0
        if channels["b"] is None and int(dut.s_axil_bvalid.value) and int(dut.s_axil_bready.value):
            channels["b"] = cycle
            expect(int(dut.s_axil_bresp.value) == 0, f"doorbell write in the first cycle after reset answered {int(dut.s_axil_bresp.value)}")
        if channels["r"] is None and int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
            channels["r"] = cycle
            value = int(dut.s_axil_rdata.value)
            expect(value == ID_VALUE and int(dut.s_axil_rresp.value) == 0, f"read in the first cycle after reset gave 0x{value:x}")
        if all(channels.values()):
            break
    missing = [name for name, cycle in channels.items() if cycle is None]
    expect(not missing, f"channels {missing} of the accesses presented in the first cycle after reset saw no handshake in {ACCEPT_CYCLES} cycles")

    # Drop the beats the AXI4-Lite master's own sinks took alongside
    await RisingEdge(dut.clk)
    env.axil.read_if.r_channel.clear()
    env.axil.write_if.b_channel.clear()
    return channels


def traffic_ring(env, rng, model, base, job_id, jobs=2):
    """A ring of random jobs with no faults, for traffic to reset under."""
    generator = JobGenerator(env, model, rng, Features(training=bool(env.training), errors=0.0, watchdog=False), SOURCE + job_id * 0x100000, DEST + job_id * 0x100000)
    ring = enc.Ring(base, 64)
    for number in range(jobs):
        body, notes, _ = generator.job(job_id + number, RECORDS + 64 * (job_id + number))
        ring.add_job(job_id + number, body, RECORDS + 64 * (job_id + number), seed=int(rng.integers(0, 1 << 32)), irq=1)
        env.log.info("job %d: %s", job_id + number, "; ".join(notes))
    return ring


async def clean_ring_after_reset(env, rng, label, job_id):
    """Post a ring by a doorbell in the first cycle after reset, then set it up, enable it and compare it with the model."""
    model = env.new_model()
    env.mem.mem.clear()
    ring = traffic_ring(env, rng, model, RING_BASE + 0x20000, job_id, jobs=1)
    ring.write_to(env.mem)
    tail = ring.tail % ring.entries
    channels = await first_cycle_access(env, tail)
    env.log.info("first-cycle accesses after reset %s: handshakes at cycles %s", label, channels)
    await check_reset_values_after_doorbell(env, tail)
    await env.write("RING_BASE_LO", ring.base & 0xFFFFFFFF)
    await env.write("RING_BASE_HI", ring.base >> 32)
    await env.write("RING_LOG2", ring.entries.bit_length() - 1)
    await env.write("HEAD", ring.head % ring.entries)
    await env.write("IRQ_ENABLE", 0xF)
    await env.write("CONTROL", 1)
    model.load_ring(ring)
    results = model.run()
    await env.wait_done(model.head, False, 200_000)
    env.irq_seen = int(await env.read("IRQ_STATUS"))
    await env.compare(model, results)
    env.check_protocol()
    await env.stop()
    env.irq_seen = 0


@cocotb.test()
async def reset_sequences(dut):
    """Resets at random phases, idle and under DMA, array and VQ traffic, with the AXI4-Lite valids held high.

    After each reset the registers read their reset values, and a TAIL
    doorbell and an ID read presented in the first cycle are taken. The ring
    that the doorbell posts then runs to the model's memory image.
    """
    env = Env(dut, config=MemoryConfig.stalls(0.2, read_latency=120, read_jitter=40, write_latency=30, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    await check_reset_values(env)
    dut._log.info("reset values hold after the first reset")
    job_id = 1
    for attempt in range(4):
        busy = attempt > 0
        if busy:
            model = env.new_model()
            ring = traffic_ring(env, rng, model, RING_BASE + 0x4000 * attempt, job_id)
            job_id += 8
            driver = await env.program_ring(ring)
            await driver.post(ring.tail)
            await env.cycles(int(rng.integers(50, 1500)))
            for _ in range(3000):
                in_flight = len(env.mem.read_if.pending) + len(env.mem.write_if.responses)
                if in_flight or attempt == 3:
                    break
                await RisingEdge(dut.clk)
        else:
            in_flight = 0
        cycles = int(rng.integers(1, 7))
        offset = int(rng.integers(0, 2500))
        dut._log.info("reset %d at cycle %d, %d ps after a falling edge, for %d cycles, %d bursts in flight", attempt, env.cycle(), offset, cycles, in_flight)
        await env.reset(cycles, offset_ps=offset, poke=True)

        await clean_ring_after_reset(env, rng, attempt, 100 + 10 * attempt)
    dut._log.info("4 resets: ports quiet at every edge in reset, first-cycle accesses taken, rings after each reset match the model")


async def check_reset_values_after_doorbell(env, tail):
    """Every register but TAIL at its reset value, and TAIL as the doorbell wrote it."""
    value = await env.read("TAIL")
    expect(value == tail, f"TAIL 0x{value:x} after the first-cycle doorbell, expected 0x{tail:x}")
    value = await env.read("CONTROL")
    expect(value == 0, f"CONTROL 0x{value:x} after reset: a write presented in reset was taken")
    expect(await env.read("STATUS") == STATUS_STOPPED, "STATUS is not STOPPED after reset")
    for name in RESET_VALUES:
        if name in ("TAIL", "CONTROL"):
            continue
        value = await env.read(name)
        expect(value == 0, f"{name} 0x{value:x} after reset, expected 0")


# Outputs of the block that the Clock and reset section holds at 0 from rst_n falling until the logic leaves reset
RESET_LOW = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_rready", "m_axi_bready", "s_axil_awready", "s_axil_wready",
             "s_axil_arready", "s_axil_bvalid", "s_axil_rvalid", "irq")

# Inputs from the memory model and the AXI4-Lite master, logged beside them
RESET_INPUTS = ("m_axi_awready", "m_axi_wready", "m_axi_arready", "m_axi_rvalid", "m_axi_bvalid", "s_axil_awvalid", "s_axil_wvalid",
                "s_axil_arvalid", "s_axil_bready", "s_axil_rready")

# Phases of rst_n falling after a falling clock edge: at it, and between the edges on either side of the rising one
RESET_OFFSETS_PS = (0, 600, 1900)
RESET_LENGTHS = (1, 2, 3, 4)
SWEEP_SOURCE = SOURCE + 0x0100_0000
SWEEP_DEST = DEST + 0x0100_0000
SWEEP_LOAD_BYTES = 0x2000
SWEEP_STORE_BYTES = 0x2000


class ResetWindow:
    """Samples the AXI and AXI4-Lite handshake signals after every clock edge from rst_n falling until the logic leaves reset."""

    def __init__(self, dut):
        self.dut = dut
        self.samples = 0
        self.high = {name: 0 for name in RESET_LOW}
        self.first_high = {}
        self.inputs_high = {name: 0 for name in RESET_INPUTS}
        self.task = cocotb.start_soon(self.run())

    def sample(self, when):
        self.samples += 1
        for name in RESET_LOW:
            value = getattr(self.dut, name).value
            if not value.is_resolvable or int(value):
                self.high[name] += 1
                self.first_high.setdefault(name, f"{value} {when}")
        for name in RESET_INPUTS:
            value = getattr(self.dut, name).value
            if value.is_resolvable and int(value):
                self.inputs_high[name] += 1

    async def run(self):
        dut = self.dut
        await FallingEdge(dut.rst_n)
        await ReadOnly()
        self.sample("as rst_n fell")
        edge = 0
        rises_after_release = 0
        while True:
            await First(RisingEdge(dut.clk), FallingEdge(dut.clk))
            edge += 1
            rising = dut.clk.value.is_resolvable and int(dut.clk.value) == 1
            released = dut.rst_n.value.is_resolvable and int(dut.rst_n.value) == 1
            if rising and released:
                rises_after_release += 1
                # The logic leaves reset on this edge, so what it drives from here on is free
                if rises_after_release == 2:
                    return
            await ReadOnly()
            self.sample(f"after clock edge {edge} ({'rising' if rising else 'falling'}) since rst_n fell")

    def faults(self):
        return [f"{name} high or unknown in {count} of {self.samples} samples, first {self.first_high[name]}"
                for name, count in self.high.items() if count]

    def inputs(self):
        return ", ".join(f"{name} {count}" for name, count in self.inputs_high.items() if count) or "none"


def traffic_job(env, rng, model, base, job_id):
    """A ring of one job with large loads and stores, so that R beats and B responses are outstanding at once."""
    env.load(model, SWEEP_SOURCE, rng.integers(0, 256, SWEEP_LOAD_BYTES, dtype=np.uint8).tobytes())
    half = SWEEP_LOAD_BYTES // 2
    body = [
        dma_load(SWEEP_SOURCE, 0, half),
        dma_store(0x4000, SWEEP_DEST, SWEEP_STORE_BYTES // 2),
        dma_load(SWEEP_SOURCE + half, half, half // 4, rows=4, mem_row=half // 4, spm_row=half // 4 + 64),
        dma_store(0x6000, SWEEP_DEST + 0x8000, SWEEP_STORE_BYTES // 2, rows=2, mem_row=0x2000, spm_row=SWEEP_STORE_BYTES // 2),
    ]
    ring = enc.Ring(base, 16)
    ring.add_job(job_id, body, RECORDS + 64 * (job_id % 64))
    return ring


async def wait_for_traffic(env, rng, mid_burst):
    """Wait until R beats and B responses are both outstanding, and with mid_burst until an R burst is on the bus."""
    dut = env.dut
    await env.cycles(int(rng.integers(20, 200)))
    for _ in range(5000):
        reads = len(env.mem.read_if.pending) + int(dut.m_axi_rvalid.value)
        writes = len(env.mem.write_if.responses) + int(dut.m_axi_bvalid.value)
        on_bus = int(dut.m_axi_rvalid.value) or int(dut.m_axi_bvalid.value)
        if reads and writes and (on_bus or not mid_burst):
            return reads, writes
        await RisingEdge(dut.clk)
    raise TestFailure(f"no cycle with R beats and B responses both outstanding to reset under ({len(env.mem.reads)} read and "
                      f"{len(env.mem.writes)} write bursts seen)")


@cocotb.test()
async def reset_ready_sweep(dut):
    """Resets of 1 to 4 cycles at three phases with R beats and B responses outstanding, sampled at every clock edge.

    Every valid and ready that the block drives on both AXI ports, and irq,
    must be low from rst_n falling until the logic leaves reset. After each
    reset a doorbell and a read in the first cycle are taken and a clean
    ring matches the model.
    """
    env = Env(dut, config=MemoryConfig.stalls(0.1, read_latency=60, read_jitter=20, write_latency=60, in_order=False))
    await env.start()
    rng = np.random.default_rng(env.seed)
    failures = []
    job_id = 1
    for length in RESET_LENGTHS:
        for phase, offset in enumerate(RESET_OFFSETS_PS):
            label = f"{length}-cycle reset at +{offset} ps"
            model = env.new_model()
            ring = traffic_job(env, rng, model, RING_BASE + 0x1000 * (job_id % 8), job_id)
            driver = await env.program_ring(ring)
            await driver.post(ring.tail)
            reads, writes = await wait_for_traffic(env, rng, mid_burst=phase != 1)
            window = ResetWindow(dut)
            dut._log.info("%s: rst_n falls at cycle %d with %d read bursts and %d write responses outstanding, R valid %d, B valid %d",
                          label, env.cycle(), reads, writes, int(dut.m_axi_rvalid.value), int(dut.m_axi_bvalid.value))
            assert 0 <= offset < CLOCK_PS
            await env.reset(length, offset_ps=offset, poke=True)
            await window.task
            faults = window.faults()
            dut._log.info("%s: %d samples up to the edge that ends reset, memory and AXI4-Lite inputs high: %s", label, window.samples,
                          window.inputs())
            if faults:
                dut._log.error("%s: %s", label, "; ".join(faults))
                failures.append(f"{label}: " + "; ".join(faults))
            await clean_ring_after_reset(env, rng, label, 100 + job_id)
            job_id += 1
    if failures:
        raise TestFailure(f"{len(failures)} of {len(RESET_LENGTHS) * len(RESET_OFFSETS_PS)} resets drove a handshake signal in reset: "
                          + " | ".join(failures[:4]))
    dut._log.info("%d resets: every AXI and AXI4-Lite valid and ready of the block low in reset, first-cycle accesses taken, "
                  "clean rings after each reset match the model", len(RESET_LENGTHS) * len(RESET_OFFSETS_PS))

"""Reset of the top: quiet ports, traffic under reset and the first cycle after it"""

import cocotb
import numpy as np
from cocotb.triggers import RisingEdge

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import ID_VALUE, REGS, STATUS_STOPPED, Env, TestFailure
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

        # Post a ring with a doorbell in the first cycle, then set it up and enable it
        model = env.new_model()
        env.mem.mem.clear()
        ring = traffic_ring(env, rng, model, RING_BASE + 0x20000, 100 + 10 * attempt, jobs=1)
        ring.write_to(env.mem)
        tail = ring.tail % ring.entries
        channels = await first_cycle_access(env, tail)
        dut._log.info("first-cycle accesses after reset %d: handshakes at cycles %s", attempt, channels)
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

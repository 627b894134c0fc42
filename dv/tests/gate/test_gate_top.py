"""Top-level tests of the synthesized netlist"""

import time

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.types import Logic, LogicArray
from cocotbext.axi import AxiLiteBus, AxiLiteMaster
from cocotbext.axi.constants import AxiResp

from model import encode as enc
from model import formats as fm
from tb.axi_memory import MemoryConfig
from tb.env import CLOCK_PS, ID_VALUE, Env, TestFailure, dma_load, dma_store, wait
from tb.operands import block_bytes, make_operand, result_values

RING_BASE = 0x0001_0000
RECORD = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000

# Outputs that must be known from reset on
CONTROL_OUTPUTS = (
    "m_axi_awvalid",
    "m_axi_wvalid",
    "m_axi_bready",
    "m_axi_arvalid",
    "m_axi_rready",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "irq",
)

# Valid inputs, low from the end of reset on
VALID_INPUTS = ("m_axi_bvalid", "m_axi_rvalid", "s_axil_awvalid", "s_axil_wvalid", "s_axil_arvalid")

# Every input but the clock, unknown at power-up
INPUTS = VALID_INPUTS + (
    "rst_n",
    "m_axi_awready",
    "m_axi_wready",
    "m_axi_bid",
    "m_axi_bresp",
    "m_axi_arready",
    "m_axi_rid",
    "m_axi_rdata",
    "m_axi_rresp",
    "m_axi_rlast",
    "s_axil_awaddr",
    "s_axil_awprot",
    "s_axil_wdata",
    "s_axil_wstrb",
    "s_axil_bready",
    "s_axil_araddr",
    "s_axil_arprot",
    "s_axil_rready",
)


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def words(nbytes):
    return -(-nbytes // 32) * 32


class Place:
    """Sources at unaligned system addresses, loaded into consecutive scratchpad words."""

    def __init__(self, env, model, rng):
        self.env = env
        self.model = model
        self.rng = rng
        self.mem_next = SOURCE
        self.spm_next = 0
        self.dest_next = DEST
        self.loads = []

    def take(self, nbytes):
        addr = self.spm_next
        self.spm_next += words(nbytes)
        if self.spm_next > self.env.spm_bytes:
            raise ValueError(f"scratchpad full at 0x{self.spm_next:x}")
        return addr

    def put(self, data, sem):
        src = self.mem_next + int(self.rng.integers(1, 64))
        self.mem_next = -(-(src + len(data)) // 64) * 64 + 64
        self.env.load(self.model, src, bytes(data))
        dst = self.take(len(data))
        self.loads.append(dma_load(src, dst, len(data), sem=sem))
        return dst

    def store(self, spm_addr, nbytes):
        dst = self.dest_next + int(self.rng.integers(0, 64))
        self.dest_next = -(-(dst + nbytes) // 64) * 64 + 64
        return dma_store(spm_addr, dst, nbytes), dst


def fp32_rows(values, pitch):
    rows, cols = values.shape
    data = bytearray(pitch * (rows - 1) + 4 * cols)
    for row in range(rows):
        data[row * pitch : row * pitch + 4 * cols] = np.asarray(values[row], dtype="<f4").tobytes()
    return data


async def report_progress(env, every=100):
    """Log the cycle count now and then, because a netlist runs slowly."""
    start = time.monotonic()
    while True:
        await ClockCycles(env.clock, every)
        env.log.info("cycle %d, %.0f s of wall time", env.cycle(), time.monotonic() - start)


@cocotb.test()
async def gemm_vec_quant(dut):
    """Load by DMA, MXFP8 GEMM onto loaded partial sums, VEC bias and ReLU, QUANT to MXFP8, store."""
    env = Env(dut, config=MemoryConfig.stalls(0.1, read_latency=20, write_latency=8))
    await env.start()
    cocotb.start_soon(report_progress(env))
    log = dut._log
    rng = np.random.default_rng(env.seed)
    model = env.new_model()
    place = Place(env, model, rng)
    m, n, k = env.rows, env.cols * 2, 64
    fmt = fm.FMT_E4M3

    # Place operands, partial sums and bias
    a = make_operand(rng, fmt, m, k)
    b = make_operand(rng, fmt, n, k)
    a_addr = place.put(a.element_bytes(), sem=1)
    a_scale = place.put(a.scale_bytes(), sem=1)
    b_addr = place.put(b.element_bytes(), sem=1)
    b_scale = place.put(b.scale_bytes(), sem=1)
    out_pitch = words(4 * n)
    partial = (rng.standard_normal((m, n)) * 4).astype(np.float32)
    c_addr = place.put(fp32_rows(partial, out_pitch), sem=1)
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
    stores = {}
    for name, addr, nbytes in (
        ("GEMM", c_addr, out_pitch * m),
        ("VEC", d_addr, out_pitch * m),
        ("QUANT", q_addr, q_pitch * m + blocks * m),
    ):
        store, stores[name] = place.store(addr, nbytes)
        body.append(store)
    ring = enc.Ring(RING_BASE, 64)
    ring.add_job(1, body, RECORD, irq=1)
    log.info("job of %d descriptors: M=%d N=%d K=%d E4M3 x E4M3, acc=load", len(body) + 2, m, n, k)

    # Run on the netlist and the model, then compare the memory image and registers
    results = await env.run(ring, model, use_irq=True, max_cycles=100_000)
    expect(results[0].status == 0, f"the model finished the job with status {results[0].status}")

    # Check the stored results are not trivially zero
    gemm = result_values(env.mem.read(stores["GEMM"], out_pitch * m), m, n, out_pitch)
    vec = result_values(env.mem.read(stores["VEC"], out_pitch * m), m, n, out_pitch)
    expect(np.any(gemm != partial), "the GEMM left the partial sums unchanged")
    expect(np.all(vec >= 0) and np.any(vec > 0), "the ReLU output is not a nonnegative, nonzero tensor")
    log.info("GEMM, VEC and QUANT results match the model, %d cycles", env.cycle())


def drive_unknown(handle):
    try:
        handle.value = LogicArray("X" * len(handle))
    except TypeError:
        handle.value = Logic("X")


def unknown_outputs(dut):
    return [f"{name}={getattr(dut, name).value}" for name in CONTROL_OUTPUTS if not getattr(dut, name).value.is_resolvable]


@cocotb.test()
async def reset_from_x(dut):
    """From power-up with unknown flops and inputs, reset makes every control output known."""
    log = dut._log
    env = Env(dut)

    # Power up with every input but the clock unknown
    for name in INPUTS:
        drive_unknown(getattr(dut, name))
    await Timer(5, unit="ns")
    log.info("at power-up, unknown control outputs: %s", ", ".join(unknown_outputs(dut)) or "none")

    # Assert reset with data inputs still unknown
    dut.rst_n.value = 0
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())
    faults = []
    for cycle in range(16):
        await RisingEdge(dut.clk)
        if cycle >= 2:
            faults += [f"{fault} in reset cycle {cycle}" for fault in unknown_outputs(dut)]

    # Release reset with every valid input low and the rest unknown
    await FallingEdge(dut.clk)
    for name in VALID_INPUTS:
        getattr(dut, name).value = 0
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    for cycle in range(64):
        await RisingEdge(dut.clk)
        faults += [f"{fault} in cycle {cycle} after reset" for fault in unknown_outputs(dut)]
    expect(not faults, "control outputs unknown: " + "; ".join(faults[:8]))
    log.info("control outputs known from the third reset cycle on and for 64 cycles after reset")

    # Check that register responses are known and correct
    env.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst_n, reset_active_level=False)
    expect(await env.read("ID") == ID_VALUE, "ID register reads a wrong value")
    _, resp = await env.read_resp(0x800)
    expect(resp == AxiResp.SLVERR, f"read of an unmapped offset answered {resp!r}")
    await env.write("IRQ_ENABLE", 0xF)
    expect(await env.read("IRQ_ENABLE") == 0xF, "IRQ_ENABLE did not hold its write")
    for cycle in range(8):
        await RisingEdge(dut.clk)
        faults += [f"{fault} after register accesses" for fault in unknown_outputs(dut)]
    expect(not faults, "control outputs unknown: " + "; ".join(faults[:8]))
    log.info("register reads and writes answer with known responses")

"""Register header against the register block, through the AXI4-Lite port"""

import os
import re

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from cmd_env import Harness

HEADER = os.path.join(os.path.dirname(__file__), "..", "..", "..", "include", "dv_npu_regs.h")

# Field groups of each register, as the header names them (prefix after DV_NPU_)
FIELDS = {
    "BUILD": ["BUILD_TRAINING", "BUILD_SOFTMAX", "BUILD_SPARSE", "BUILD_ROWS", "BUILD_COLS", "BUILD_BANKS"],
    "CONTROL": ["CONTROL_ENABLE"],
    "STATUS": ["STATUS_STOPPED", "STATUS_HALTED", "STATUS_JOB_ACTIVE"],
    "RING_BASE_LO": ["RING_BASE_LO_ADDR"],
    "RING_BASE_HI": ["RING_BASE_HI_ADDR"],
    "RING_LOG2": ["RING_LOG2_LOG2"],
    "HEAD": ["HEAD_INDEX"],
    "TAIL": ["TAIL_INDEX"],
    "IRQ_STATUS": ["IRQ_JOB_DONE", "IRQ_JOB_ERROR", "IRQ_RING_HALT", "IRQ_RECORD_ERROR"],
    "IRQ_ENABLE": ["IRQ_JOB_DONE", "IRQ_JOB_ERROR", "IRQ_RING_HALT", "IRQ_RECORD_ERROR"],
    "WATCHDOG": ["WATCHDOG_LIMIT"],
    "ERR_CODE": ["ERR_CODE_CODE", "ERR_CODE_INDEX", "ERR_CODE_VALID"],
    "JOBS_DONE": ["COUNT"],
    "JOBS_ABORTED": ["COUNT"],
    "DESC_RETIRED": ["COUNT"],
    "ARRAY_STEPS_LO": ["COUNT"],
    "ARRAY_STEPS_HI": ["COUNT"],
}
COUNTERS = ("JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED", "ARRAY_STEPS_LO", "ARRAY_STEPS_HI")
UNMAPPED = (0x01C, 0x028, 0x02C, 0x03C, 0x05C, 0x070, 0x100, 0xFFC)


def parse_header():
    text = open(HEADER).read()
    defs = {}
    for name, value in re.findall(r"#define[ \t]+DV_NPU_(\w+)[ \t]+(\S+)", text):
        if value.startswith('"'):
            defs[name] = value.strip('"')
        else:
            defs[name] = int(value.rstrip("u"), 0)
    regs = {}
    for name, value in defs.items():
        if f"{name}_ACCESS" in defs:
            regs[name] = dict(offset=value, access=defs[f"{name}_ACCESS"], reset=defs[f"{name}_RESET"],
                              fields=[(defs[f"{f}_SHIFT"], defs[f"{f}_MASK"]) for f in FIELDS.get(name, [])])
    return regs


@cocotb.test()
async def cmd_regs_header(dut):
    """Every register's offset, reset value, access type and fields match the header."""
    regs = parse_header()
    assert len(regs) == 23, f"header lists {len(regs)} registers"
    h = Harness(dut, 5)
    await h.start()
    log = dut._log

    # Offsets and reset values
    for name, reg in regs.items():
        value, resp = await h.rd_resp(reg["offset"])
        assert resp == 0, f"{name}: read response {resp}"
        assert value == reg["reset"], f"{name}: reset {value:#x}, header {reg['reset']:#x}"
        for shift, mask in reg["fields"]:
            assert mask >> shift << shift == mask and mask, f"{name}: field mask {mask:#x} shift {shift}"
    log.info("offsets and reset values of %d registers match", len(regs))

    # Access types while stopped
    for name, reg in regs.items():
        off = reg["offset"]
        before, _ = await h.rd_resp(off)
        field_mask = 0
        for _, mask in reg["fields"]:
            field_mask |= mask
        if name == "CONTROL":
            continue
        if name == "RING_LOG2":
            assert await h.wr_resp(off, 0) == 2, "RING_LOG2 of 0 must be refused"
        resp = await h.wr_resp(off, 0xFFFF_FFFF)
        after, _ = await h.rd_resp(off)
        access = reg["access"]
        if name in COUNTERS:
            assert resp == 0 and after == 0, f"{name}: a write must clear it"
        elif access in ("RW", "RWS"):
            assert resp == 0 and after == field_mask, f"{name}: wrote ones, read {after:#x}, fields {field_mask:#x}"
            refused = name == "RING_LOG2"
            assert await h.wr_resp(off, 0) == (2 if refused else 0)
            after, _ = await h.rd_resp(off)
            expect = field_mask if refused else 0
            assert after == expect, f"{name}: wrote 0, read {after:#x}"
        elif access == "W1C":
            assert resp == 0 and after == before, f"{name}: W1C changed from {before:#x} to {after:#x}"
        else:
            assert access == "RO", f"{name}: unknown access {access}"
            assert resp == 0 and after == before, f"{name}: RO changed from {before:#x} to {after:#x}"
    log.info("access types match while stopped")

    # Partial strobes touch only enabled bytes
    await h.wr("WATCHDOG", 0x1122_3344)
    await h.regs.write(regs["WATCHDOG"]["offset"] + 1, b"\xAA")
    assert await h.rd("WATCHDOG") == 0x1122_AA44
    await h.wr("WATCHDOG", 0)

    # Unmapped addresses return SLVERR and writes there do nothing
    for off in UNMAPPED:
        value, resp = await h.rd_resp(off)
        assert resp == 2 and value == 0, f"read of {off:#x}: resp {resp} data {value:#x}"
        assert await h.wr_resp(off, 0xFFFF_FFFF) == 2, f"write of {off:#x} accepted"
    log.info("unmapped addresses return SLVERR")

    # RWS registers refuse writes while running
    await h.wr("RING_LOG2", 4)
    await h.wr("CONTROL", 1)
    await ClockCycles(dut.clk, 4)
    assert await h.rd("STATUS") & 1 == 0, "STOPPED still set with ENABLE"
    for name in ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "HEAD"):
        before = await h.rd(name)
        assert await h.wr_resp(regs[name]["offset"], 0x5A5A_5A40) == 2, f"{name} written while running"
        assert await h.rd(name) == before
    assert await h.wr_resp(regs["TAIL"]["offset"], 0) == 0
    await h.wr("CONTROL", 0)
    await h.wait_stopped()
    assert await h.rd("STATUS") == 1
    log.info("RWS registers are locked while running")

    # ARRAY_STEPS counts steps; a read of the low half captures the high half
    h.array_step = 1
    await ClockCycles(dut.clk, 50)
    h.array_step = 0
    await ClockCycles(dut.clk, 3)
    assert await h.rd("ARRAY_STEPS_LO") == 50
    assert await h.rd("ARRAY_STEPS_HI") == 0
    await h.wr("ARRAY_STEPS_HI", 0)
    assert await h.rd("ARRAY_STEPS_LO") == 0
    log.info("array step counter checked")

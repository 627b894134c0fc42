"""Register port corners and doorbell races of dv_npu_top"""

from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi.constants import AxiResp

from model import encode as enc
from tb.axi_memory import MemoryConfig
from tb.env import BUILD_SOFTMAX, BUILD_SPARSE, ERR_VALID, ID_VALUE, REGS, STATUS_HALTED, STATUS_JOB_ACTIVE, STATUS_STOPPED, Env, TestFailure, dma_load, dma_store, random_bytes

RING_BASE = 0x0001_0000
RECORDS = 0x0002_0000
SOURCE = 0x8000_0000
DEST = 0x9000_0000
COMMAND_ID = 32

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)

# Writable bits of the RW and RWS registers
WRITE_MASKS = {
    "CONTROL": 0x1,
    "RING_BASE_LO": 0xFFFFFFC0,
    "RING_BASE_HI": 0xFFFFFFFF,
    "RING_LOG2": 0xF,
    "HEAD": 0x7FFF,
    "TAIL": 0x7FFF,
    "IRQ_ENABLE": 0xF,
    "WATCHDOG": 0xFFFFFFFF,
}
READ_ONLY = ("ID", "BUILD", "STATUS", "ERR_JOB", "ERR_ADDR_LO", "ERR_ADDR_HI", "JOB_CYCLES_LO", "JOB_CYCLES_HI")
COUNTERS = ("JOBS_DONE", "JOBS_ABORTED", "DESC_RETIRED")


def expect(condition, text):
    if not condition:
        raise TestFailure(text)


def strobe_merge(old, new, strobe):
    mask = sum(0xFF << (8 * byte) for byte in range(4) if strobe >> byte & 1)
    return (old & ~mask) | (new & mask)


@dataclass
class Access:
    kind: str
    addr: int
    data: int = 0
    strobe: int = 0xF
    address_at: int = 0
    data_at: int = 0
    address_cycle: int = None
    data_cycle: int = None
    resp_cycle: int = None
    resp: int = None
    rdata: int = None
    done: Event = field(default_factory=Event)


@dataclass
class Result:
    resp: AxiResp
    data: bytes


class RegisterPort:
    """AXI4-Lite master on s_axil with every channel under cycle control.

    It replaces the testbench's own master after the first reset, answers
    Env.read and Env.write, and checks each handshake against the AXI rules:
    payloads hold while valid waits, responses come in order and only after
    their requests, and none is extra.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.cycle = 0
        self.aw_queue, self.w_queue, self.ar_queue = [], [], []
        self.writes, self.reads = [], []
        self.bready = lambda cycle: True
        self.rready = lambda cycle: True
        self.faults = []
        self.fetches = []
        self.records = []
        self.fetch_returns = []
        self.fetch_offers = []
        self.held = {}
        self._take_over()
        self.task = cocotb.start_soon(self._run())

    def _take_over(self):
        # Stop the testbench master's processes and channels, which would drive the same valids and readies
        master = self.env.axil
        for side in (master.write_if, master.read_if):
            side._handle_reset(True)
        for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                        master.read_if.ar_channel, master.read_if.r_channel):
            channel._handle_reset(True)
        master.write_if._handle_reset = lambda state: None
        master.read_if._handle_reset = lambda state: None
        for channel in (master.write_if.aw_channel, master.write_if.w_channel, master.write_if.b_channel,
                        master.read_if.ar_channel, master.read_if.r_channel):
            channel._handle_reset = lambda state: None
        dut = self.dut
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready", "awprot", "arprot"):
            getattr(dut, "s_axil_" + name).value = 0
        self.env.axil = self

    # Requests

    def post_write(self, addr, data, strobe=0xF, address_at=None, data_at=None):
        now = self.cycle + 1
        access = Access("w", addr, data & 0xFFFFFFFF, strobe, now if address_at is None else address_at, now if data_at is None else data_at)
        self.aw_queue.append(access)
        self.w_queue.append(access)
        self.writes.append(access)
        return access

    def post_read(self, addr, address_at=None):
        access = Access("r", addr, address_at=self.cycle + 1 if address_at is None else address_at)
        self.ar_queue.append(access)
        self.reads.append(access)
        return access

    async def finish(self, access):
        await access.done.wait()
        return access

    async def write(self, addr, data):
        offset = addr & 3
        value = int.from_bytes(bytes(offset) + bytes(data) + bytes(4 - offset - len(data)), "little")
        strobe = ((1 << len(data)) - 1) << offset
        access = await self.finish(self.post_write(addr & ~3, value, strobe))
        return Result(AxiResp(access.resp), b"")

    async def read(self, addr, length):
        access = await self.finish(self.post_read(addr & ~3))
        return Result(AxiResp(access.rresp), access.rdata.to_bytes(4, "little"))

    async def idle(self):
        while self.aw_queue or self.w_queue or self.ar_queue or self.pending_b() or self.pending_r():
            await RisingEdge(self.dut.clk)

    def pending_b(self):
        return [access for access in self.writes if access.resp is None]

    def pending_r(self):
        return [access for access in self.reads if access.resp is None]

    def check(self):
        if self.faults:
            raise TestFailure("AXI4-Lite rule broken: " + "; ".join(self.faults[:8]))

    # Clocked process

    def _value(self, name):
        value = getattr(self.dut, "s_axil_" + name).value
        if not value.is_resolvable:
            self.faults.append(f"s_axil_{name} is {value} at cycle {self.cycle}")
            return 0
        return int(value)

    def _hold(self, channel, valid, ready, payload):
        # A response payload must hold from valid until its handshake
        if valid and not ready:
            previous = self.held.get(channel)
            if previous is not None and previous != payload:
                self.faults.append(f"{channel} payload changed from {previous} to {payload} while waiting at cycle {self.cycle}")
            self.held[channel] = payload
        else:
            if channel in self.held and not valid:
                self.faults.append(f"{channel}valid dropped before its handshake at cycle {self.cycle}")
            self.held.pop(channel, None)

    async def _run(self):
        dut = self.dut
        drive = {"aw": None, "w": None, "ar": None}
        while True:
            self._present(drive)
            await RisingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle

            # Sample the handshakes of this edge
            for name, queue in (("aw", self.aw_queue), ("w", self.w_queue), ("ar", self.ar_queue)):
                access = drive[name]
                if access is not None and self._value(name + "ready"):
                    if name == "w":
                        access.data_cycle = cycle
                    else:
                        access.address_cycle = cycle
                    queue.remove(access)
                    drive[name] = None
            bvalid, bready = self._value("bvalid"), int(dut.s_axil_bready.value)
            rvalid, rready = self._value("rvalid"), int(dut.s_axil_rready.value)
            self._hold("b", bvalid, bready, self._value("bresp") if bvalid else None)
            self._hold("r", rvalid, rready, (self._value("rresp"), self._value("rdata")) if rvalid else None)
            if bvalid and bready:
                self._respond_b(cycle, self._value("bresp"))
            if rvalid and rready:
                self._respond_r(cycle, self._value("rresp"), self._value("rdata"))
            self._watch_master(cycle)

    def _present(self, drive):
        # Present the next requests whose time has come
        dut = self.dut
        cycle = self.cycle
        for name, queue in (("aw", self.aw_queue), ("w", self.w_queue), ("ar", self.ar_queue)):
            if drive[name] is None:
                ready = [access for access in queue if (access.data_at if name == "w" else access.address_at) <= cycle]
                if ready and ready[0] is queue[0]:
                    drive[name] = queue[0]
            access = drive[name]
            if access is not None:
                if name == "aw":
                    dut.s_axil_awaddr.value = access.addr & 0xFFF
                elif name == "w":
                    dut.s_axil_wdata.value = access.data
                    dut.s_axil_wstrb.value = access.strobe
                else:
                    dut.s_axil_araddr.value = access.addr & 0xFFF
            getattr(dut, f"s_axil_{name}valid").value = int(access is not None)
        dut.s_axil_bready.value = int(bool(self.bready(cycle)))
        dut.s_axil_rready.value = int(bool(self.rready(cycle)))

    def _respond_b(self, cycle, resp):
        pending = self.pending_b()
        if not pending:
            self.faults.append(f"B beat with no write outstanding at cycle {cycle}")
            return
        access = pending[0]
        if access.address_cycle is None or access.data_cycle is None or max(access.address_cycle, access.data_cycle) >= cycle:
            self.faults.append(f"B of the write to 0x{access.addr:03x} at cycle {cycle} before its AW ({access.address_cycle}) and W ({access.data_cycle})")
        access.resp, access.resp_cycle = resp, cycle
        access.done.set()

    def _respond_r(self, cycle, resp, data):
        pending = self.pending_r()
        if not pending:
            self.faults.append(f"R beat with no read outstanding at cycle {cycle}")
            return
        access = pending[0]
        if access.address_cycle is None or access.address_cycle >= cycle:
            self.faults.append(f"R of the read of 0x{access.addr:03x} at cycle {cycle} before its AR ({access.address_cycle})")
        access.resp, access.rresp, access.rdata, access.resp_cycle = resp, resp, data, cycle
        access.done.set()

    def _watch_master(self, cycle):
        # Note the ring fetches and record writes of the command processor
        dut = self.dut
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value) and int(dut.m_axi_arid.value) == COMMAND_ID:
            self.fetches.append((cycle, int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value) + 1))
        if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arid.value) == COMMAND_ID:
            self.fetch_offers.append(cycle)
        if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value) and int(dut.m_axi_rid.value) == COMMAND_ID:
            self.fetch_returns.append(cycle)
        if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value) and int(dut.m_axi_awid.value) == COMMAND_ID:
            self.records.append((cycle, int(dut.m_axi_awaddr.value)))


async def start(dut, config=None):
    env = Env(dut, config=config)
    await env.start()
    port = RegisterPort(env)
    return env, port


async def start_ring(dut, config, entries):
    """Start the block with a model and a programmed, enabled ring of the given entries."""
    env, port = await start(dut, config)
    model = env.new_model()
    ring = enc.Ring(RING_BASE, entries)
    env.driver = await env.program_ring(ring)
    model.load_ring(ring)
    return env, port, model, ring


async def expect_register(env, name, value, text=""):
    seen = await env.read(name)
    expect(seen == value, f"{name} reads 0x{seen:x}, expected 0x{value:x} {text}")


def small_job(env, model, ring, job_id, size=0x80, irq=1, bad=False):
    """A load and a store of size bytes, or an illegal descriptor."""
    source = SOURCE + 0x1000 * job_id
    env.load(model, source, random_bytes(env.rng, size))
    spm = (0x200 * job_id) % (env.spm_bytes - size)
    body = [dma_load(source, spm, size), dma_store(spm, DEST + 0x1000 * job_id, size)]
    if bad:
        body.insert(1, enc.raw(bytes([0x7E]) + bytes(63)))
    return ring.add_job(job_id, body, RECORDS + 64 * job_id, irq=irq)


# AXI4-Lite corners


@cocotb.test()
async def register_channels(dut):
    """Channel timing, held responses, same-cycle accesses, strobes and the whole 4 KiB window."""
    env, port = await start(dut)
    log = dut._log

    # Write and read in the first cycle after reset
    first_write = port.post_write(REGS["WATCHDOG"], 0x1234_5678, address_at=0, data_at=0)
    first_read = port.post_read(REGS["ID"], address_at=0)
    await port.finish(first_write)
    await port.finish(first_read)
    expect(first_write.resp == OKAY and first_read.resp == OKAY and first_read.rdata == ID_VALUE, f"first-cycle accesses answered B {first_write.resp}, R {first_read.resp} 0x{first_read.rdata:x}")
    await expect_register(env, "WATCHDOG", 0x1234_5678, "after the first-cycle write")
    log.info("accesses presented in the first cycle after reset taken at AW %d, W %d, AR %d", first_write.address_cycle, first_write.data_cycle, first_read.address_cycle)

    # Sweep AW ahead of W, W ahead of AW and both together
    offsets = [0, 1, 2, 3, 7, 17, 40, -1, -2, -5, -13, -40]
    taken = []
    for offset in offsets:
        value = env.rng.getrandbits(32)
        now = port.cycle + 2
        access = port.post_write(REGS["WATCHDOG"], value, address_at=now + max(0, -offset), data_at=now + max(0, offset))
        await port.finish(access)
        expect(access.resp == OKAY, f"write with W {offset} cycles after AW answered {access.resp}")
        taken.append(access.data_cycle - access.address_cycle)
        await expect_register(env, "WATCHDOG", value, f"after a write with W {offset} cycles after AW")
    log.info("W presented %s cycles after AW each wrote once, taken %s cycles apart", offsets, taken)

    # Queue writes and reads behind a held BREADY, with an unmapped offset in the middle
    values = {name: env.rng.getrandbits(32) & WRITE_MASKS[name] for name in ("WATCHDOG", "IRQ_ENABLE", "RING_BASE_LO", "RING_BASE_HI", "TAIL")}
    hold_until = port.cycle + 60
    port.bready = lambda cycle: cycle >= hold_until
    batch = [port.post_write(REGS[name], value) for name, value in list(values.items())[:3]]
    batch.append(port.post_write(0x05C, 0xFFFFFFFF))
    batch += [port.post_write(REGS[name], value) for name, value in list(values.items())[3:]]
    reads = [port.post_read(REGS[name]) for name in ("ID", "BUILD", "STATUS")]
    for access in reads:
        await port.finish(access)
    read_cycles = [access.resp_cycle - hold_until for access in reads]
    for access in batch:
        await port.finish(access)
    expect([access.resp for access in batch] == [OKAY, OKAY, OKAY, SLVERR, OKAY, OKAY], f"held writes answered {[access.resp for access in batch]}")
    cycles = [access.resp_cycle for access in batch]
    expect(cycles == sorted(cycles) and len(set(cycles)) == len(cycles), f"B beats out of order or merged at cycles {cycles}")
    port.bready = lambda cycle: True
    for name, value in values.items():
        await expect_register(env, name, value, "after writes held behind BREADY")
    log.info("%d writes behind BREADY held for 60 cycles answered in order, reads beside them answered %s cycles from the release", len(batch), read_cycles)

    # Hold RREADY while writes go on
    hold_until = port.cycle + 80
    port.rready = lambda cycle: cycle >= hold_until
    names = ("ID", "BUILD", "IRQ_ENABLE", "RING_BASE_HI", "HEAD", 0x07C, "TAIL")
    expected = [ID_VALUE, env.training | BUILD_SOFTMAX | BUILD_SPARSE | env.rows << 8 | env.cols << 16 | env.banks << 24, values["IRQ_ENABLE"], values["RING_BASE_HI"], 0, None, values["TAIL"]]
    reads = [port.post_read(REGS[name] if isinstance(name, str) else name) for name in names]
    writes = [port.post_write(REGS["WATCHDOG"], 0x1000 + number) for number in range(6)]
    for access in writes:
        await port.finish(access)
    expect(all(access.resp == OKAY for access in writes), f"writes beside held reads answered {[access.resp for access in writes]}")
    for access in reads:
        await port.finish(access)
    for name, access, value in zip(names, reads, expected):
        if value is None:
            expect(access.resp == SLVERR, f"held read of unmapped 0x{access.addr:x} answered {access.resp}")
        else:
            expect(access.resp == OKAY and access.rdata == value, f"held read of {name} gave {access.resp} 0x{access.rdata:x}, expected 0x{value:x}")
    port.rready = lambda cycle: True
    await expect_register(env, "WATCHDOG", 0x1005, "after writes beside held reads")
    log.info("%d reads held for 80 cycles beside %d writes", len(reads), len(writes))

    # Read and write one register in the same cycle
    outcomes = {}
    for name in ("WATCHDOG", "IRQ_ENABLE", "TAIL", "RING_BASE_LO"):
        old = await env.read(name)
        new = (old ^ 0xFFFFFFFF) & WRITE_MASKS[name]
        at = port.cycle + 3
        write = port.post_write(REGS[name], new, address_at=at, data_at=at)
        read = port.post_read(REGS[name], address_at=at)
        await port.finish(write)
        await port.finish(read)
        expect(write.resp == OKAY and read.resp == OKAY, f"same-cycle write and read of {name} answered {write.resp} and {read.resp}")
        expect(read.rdata in (old, new), f"same-cycle read of {name} gave 0x{read.rdata:x}, neither old 0x{old:x} nor new 0x{new:x}")
        outcomes[name] = ("old" if read.rdata == old else "new", write.address_cycle, read.address_cycle)
        await expect_register(env, name, new, "after the same-cycle write")
    log.info("same-cycle read beside a write returns %s", outcomes)

    # Ignore the low address bits
    await port.finish(port.post_write(REGS["WATCHDOG"] | 2, 0xCAFE_F00D))
    for low in range(4):
        access = await port.finish(port.post_read(REGS["WATCHDOG"] | low))
        expect(access.rdata == 0xCAFE_F00D, f"read of WATCHDOG+{low} gave 0x{access.rdata:x}")

    # Leave ENABLE alone under a strobe without byte 0
    await port.finish(port.post_write(REGS["CONTROL"], 0xFFFF_FFFF, 0b1110))
    await expect_register(env, "CONTROL", 0, "after a write without byte 0")
    await expect_register(env, "STATUS", STATUS_STOPPED, "after a write of CONTROL without byte 0")

    # Merge every partial strobe into each RW and RWS register while stopped
    for name, mask in WRITE_MASKS.items():
        if name == "CONTROL":
            continue
        for strobe in range(16):
            old = (0x3C5A_96E1 if name != "RING_LOG2" else 0x5) & mask
            await env.write(name, old)
            new = 0xA5C3_0F7E if name != "RING_LOG2" else 0x0000_000A
            access = await port.finish(port.post_write(REGS[name], new, strobe))
            expect(access.resp == OKAY, f"write of {name} with strobe 0b{strobe:04b} answered {access.resp}")
            await expect_register(env, name, strobe_merge(old, new, strobe) & mask, f"after strobe 0b{strobe:04b}")
    await env.write("RING_LOG2", 4)
    log.info("16 strobes merged into %d RW and RWS registers", len(WRITE_MASKS) - 1)

    # Reject a strobe that would set RING_LOG2 to 0
    for value in (0x0000_0100, 0x0000_0010, 0xFFFF_FFF0):
        await env.write("RING_LOG2", value, expect_resp=AxiResp.SLVERR)
        await expect_register(env, "RING_LOG2", 4, f"after a refused write of 0x{value:x}")
    access = await port.finish(port.post_write(REGS["RING_LOG2"], 0, 0b0001))
    expect(access.resp == SLVERR, f"strobed write of 0 to RING_LOG2 answered {access.resp}")
    access = await port.finish(port.post_write(REGS["RING_LOG2"], 0, 0b1110))
    expect(access.resp == OKAY, f"write to RING_LOG2 without byte 0 answered {access.resp}")
    await expect_register(env, "RING_LOG2", 4, "after a write without byte 0")

    # Leave read-only registers alone under every strobe
    before = {name: await env.read(name) for name in READ_ONLY}
    for name in READ_ONLY:
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0xF, 0x0):
            access = await port.finish(port.post_write(REGS[name], 0xFFFF_FFFF, strobe))
            expect(access.resp == OKAY, f"write of RO {name} with strobe 0b{strobe:04b} answered {access.resp}")
        await expect_register(env, name, before[name], "after writes to a read-only register")

    # Answer SLVERR at every unmapped word, with no effect
    snapshot = {name: await env.read(name) for name in REGS}
    mapped = set(REGS.values())
    unmapped = [offset for offset in range(0, 0x1000, 4) if offset not in mapped]
    for offset in unmapped:
        strobe = (0xF, 0x1, 0x6, 0x8)[offset >> 2 & 3]
        write = port.post_write(offset | (offset >> 4 & 3), 0xFFFF_FFFF, strobe)
        read = port.post_read(offset)
        await port.finish(write)
        await port.finish(read)
        expect(write.resp == SLVERR, f"write of unmapped 0x{offset:03x} answered {write.resp}")
        expect(read.resp == SLVERR, f"read of unmapped 0x{offset:03x} answered {read.resp}")
    for name in REGS:
        value = await env.read(name)
        if name.startswith("JOB_CYCLES") or name.startswith("ARRAY_STEPS"):
            continue
        expect(value == snapshot[name], f"{name} changed from 0x{snapshot[name]:x} to 0x{value:x} by writes to unmapped offsets")
    log.info("%d unmapped words answered SLVERR on read and write with no effect", len(unmapped))
    port.check()
    env.check_protocol()


@cocotb.test()
async def register_strobes_live(dut):
    """Partial strobes on W1C bits, the error log and counters, and on RWS registers while running."""
    env, port = await start(dut, MemoryConfig(read_latency=20, write_latency=8))
    log = dut._log

    # Run good and illegal jobs to fill IRQ_STATUS, the error log and the counters
    model = env.new_model()
    ring = enc.Ring(RING_BASE, 32)
    for job_id in (1, 2, 3):
        small_job(env, model, ring, job_id)
    small_job(env, model, ring, 4, bad=True)
    small_job(env, model, ring, 5)
    await env.run(ring, model)
    await expect_register(env, "IRQ_STATUS", 0b11, "after four good jobs and an illegal one")
    error = await env.read("ERR_CODE")
    expect(error & ERR_VALID, f"ERR_CODE 0x{error:x} has no VALID")

    # Clear IRQ_STATUS only through byte 0
    for strobe in range(2, 16, 2):
        await port.finish(port.post_write(REGS["IRQ_STATUS"], 0xFFFF_FFFF, strobe))
        await expect_register(env, "IRQ_STATUS", 0b11, f"after a W1C write with strobe 0b{strobe:04b}")
    await port.finish(port.post_write(REGS["IRQ_STATUS"], 0xFFFF_FF02, 0b0001))
    await expect_register(env, "IRQ_STATUS", 0b01, "after clearing JOB_ERROR through byte 0")

    # Clear the error log only through byte 3
    for strobe in range(0, 8):
        await port.finish(port.post_write(REGS["ERR_CODE"], 0xFFFF_FFFF, strobe))
        await expect_register(env, "ERR_CODE", error, f"after a write with strobe 0b{strobe:04b}")
    await port.finish(port.post_write(REGS["ERR_CODE"], 0x8000_0000, 0b1000))
    await expect_register(env, "ERR_CODE", 0, "after clearing VALID through byte 3")
    await expect_register(env, "ERR_JOB", 0, "after clearing VALID")

    # Clear each counter with any strobe, none included
    expected = model.registers()
    for name, strobe in zip(COUNTERS, (0b0100, 0b0000, 0b1000)):
        await expect_register(env, name, expected[name], "before its clear")
        access = await port.finish(port.post_write(REGS[name], 0, strobe))
        expect(access.resp == OKAY, f"clear of {name} answered {access.resp}")
        await expect_register(env, name, 0, f"after a write with strobe 0b{strobe:04b}")
    log.info("W1C, error log and counter clears follow their strobes")

    # Refuse partial writes to RWS registers while running
    before = {name: await env.read(name) for name in ("RING_BASE_LO", "RING_BASE_HI", "RING_LOG2", "HEAD")}
    status = await env.read("STATUS")
    expect(not status & STATUS_STOPPED, f"STATUS 0x{status:x} stopped while ENABLE is set")
    for name in before:
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x3, 0xC):
            access = await port.finish(port.post_write(REGS[name], 0x0000_0300 ^ 0xFFFF_FF01, strobe))
            expect(access.resp == SLVERR, f"write of {name} with strobe 0b{strobe:04b} while running answered {access.resp}")
        await expect_register(env, name, before[name], "after refused writes while running")
    log.info("RWS registers refuse every strobe while running")
    await env.stop()
    port.check()
    env.check_protocol()


# Doorbell races


async def drain(env, model, results, head, halted=False, max_cycles=100_000):
    await env.wait_done(head, halted, max_cycles)
    await env.compare(model, results)


def advance(env, model, ring):
    """Show the model the ring's new tail and run it; returns the new results."""
    ring.write_to(model.mem)
    model.tail = ring.tail % ring.entries
    return model.run()


@cocotb.test()
async def doorbell_steps(dut):
    """TAIL in single steps while jobs run, TAIL wrapping the ring with its upper bits set, HEAD written while stopped."""
    env, port, model, ring = await start_ring(dut, MemoryConfig.stalls(0.1, read_latency=30, read_jitter=10, write_latency=10, in_order=False), 16)
    log = dut._log

    # Post three jobs one entry at a time with gaps of 0 to 6 cycles
    for job_id in (1, 2, 3):
        small_job(env, model, ring, job_id, size=0x40 * job_id)
    results = advance(env, model, ring)
    for index in range(env.driver.posted, ring.tail):
        env.driver.write_slots(index + 1)
        await env.write("TAIL", (index + 1) % ring.entries)
        env.driver.posted = index + 1
        await env.cycles(env.rng.randint(0, 6))
    await drain(env, model, results, model.head)
    log.info("three jobs posted one entry at a time, HEAD %d", model.head)

    # Wrap the ring, with TAIL written above its RING_LOG2 bits
    for round_number in range(3):
        ring.retire(ring.tail - ring.head)
        for job_id in range(10 + 3 * round_number, 13 + 3 * round_number):
            small_job(env, model, ring, job_id)
        results = advance(env, model, ring)
        env.driver.write_slots(ring.tail)
        env.driver.posted = ring.tail
        tail = ring.tail % ring.entries | (round_number + 1) << 4 | 0x4000
        await env.write("TAIL", tail)
        await expect_register(env, "TAIL", tail, "after a write above the RING_LOG2 bits")
        await drain(env, model, results, model.head)
        log.info("round %d wrapped the ring to HEAD %d with TAIL written as 0x%x", round_number, model.head, tail)

    # Skip a job by moving HEAD forward while stopped
    await env.stop()
    ring.retire(ring.tail - ring.head)
    skipped = small_job(env, model, ring, 20)
    kept = small_job(env, model, ring, 21)
    ring.write_to(model.mem)
    env.driver.write_slots(ring.tail)
    env.driver.posted = ring.tail
    await env.write("TAIL", ring.tail % ring.entries)
    await env.cycles(200)
    await expect_register(env, "HEAD", skipped % ring.entries, "while stopped with jobs posted")
    await env.write("HEAD", kept % ring.entries)
    model.head = kept % ring.entries
    model.tail = ring.tail % ring.entries
    results = model.run()
    await env.write("CONTROL", 1)
    await drain(env, model, results, model.head)
    expect(env.mem.read(RECORDS + 64 * 20, 64) == bytes(64), "the skipped job wrote a record")

    # Run a job again by moving HEAD back while stopped
    await env.stop()
    await env.write("HEAD", kept % ring.entries)
    await env.write("JOBS_DONE", 0)
    model.jobs_done = 0
    model.desc_retired = 0
    await env.write("DESC_RETIRED", 0)
    env.mem.load(RECORDS + 64 * 21, bytes(64))
    model.head = kept % ring.entries
    results = model.run()
    await env.write("CONTROL", 1)
    await drain(env, model, results, model.head)
    await expect_register(env, "JOBS_DONE", 1, "after running job 21 again")
    log.info("HEAD moved forward past job 20 and back to job 21 while stopped")

    # Fill the ring with one job of 15 entries, HEAD and TAIL written above their RING_LOG2 bits
    await env.stop()
    ring.retire(ring.tail - ring.head)
    env.load(model, SOURCE + 0x30000, random_bytes(env.rng, 0x200))
    body = [dma_load(SOURCE + 0x30000 + 0x40 * n, 0x2000 + 0x40 * n, 0x40) for n in range(7)]
    body += [dma_store(0x2000 + 0x40 * n, DEST + 0x30000 + 0x80 * n, 0x40) for n in range(6)]
    full = ring.add_job(30, body, RECORDS + 64 * 30, irq=1)
    ring.write_to(model.mem)
    env.driver.write_slots(ring.tail)
    env.driver.posted = ring.tail
    head = full % ring.entries
    await env.write("HEAD", head | 0x20 | 0x2000)
    model.head = head
    model.tail = ring.tail % ring.entries
    expect(model.tail == (head - 1) % ring.entries, "the job does not fill the ring")
    results = model.run()
    await env.write("CONTROL", 1)
    await env.write("TAIL", model.tail | 0x40)
    await drain(env, model, results, model.head)
    log.info("a job of 15 entries filled the ring of 16 from HEAD %d to %d", head, model.head)
    port.check()


@cocotb.test()
async def doorbell_tail_race(dut):
    """TAIL written around the cycle the processor fetches the entry before the old TAIL."""
    env, port, model, ring = await start_ring(dut, MemoryConfig(read_latency=12, write_latency=6), 512)
    log = dut._log
    delay = None
    landed = {}
    for offset in [None] + list(range(-4, 40)):
        job_id = 100 + (offset if offset is not None else -10)
        first = small_job(env, model, ring, job_id, size=0x40)
        small_job(env, model, ring, job_id + 50, size=0x40)
        middle = first + 4
        results = advance(env, model, ring)
        env.driver.write_slots(ring.tail)
        env.driver.posted = ring.tail

        # Post the first job, and the second one offset cycles after the expected fetch of the first's last entry
        fetched = len(port.fetches)
        last_addr = ring.slot_addr(middle - 1)
        at = port.cycle + 4
        doorbell = port.post_write(REGS["TAIL"], middle % ring.entries, address_at=at, data_at=at)
        second = None
        if offset is not None:
            second = port.post_write(REGS["TAIL"], ring.tail % ring.entries, address_at=at + delay + offset, data_at=at + delay + offset)
        for _ in range(2000):
            if any(addr <= last_addr < addr + 64 * beats for _, addr, beats in port.fetches[fetched:]):
                break
            await RisingEdge(dut.clk)
        fetch_cycle = next(cycle for cycle, addr, beats in port.fetches[fetched:] if addr <= last_addr < addr + 64 * beats)
        await port.finish(doorbell)
        taken = max(doorbell.address_cycle, doorbell.data_cycle)
        if offset is None:
            delay = fetch_cycle - taken
            second = await port.finish(port.post_write(REGS["TAIL"], ring.tail % ring.entries))
        else:
            await port.finish(second)
            landed[offset] = max(second.address_cycle, second.data_cycle) - fetch_cycle
        expect(second.resp == OKAY, f"TAIL doorbell answered {second.resp}")
        await drain(env, model, results, model.head)
    log.info("ring fetch of the last posted entry %d cycles after the TAIL handshake", delay)
    log.info("TAIL handshakes landed at these cycles after the fetch of the old last entry: %s", sorted(set(landed.values())))
    expect(0 in landed.values(), "no TAIL doorbell landed in the cycle of the fetch of the old last entry")
    port.check()


@cocotb.test()
async def doorbell_stop_start(dut):
    """CONTROL stop in the middle of a job, around its record write, and restart; RING_LOG2 and the base changed while stopped."""
    env, port, model, ring = await start_ring(dut, MemoryConfig(read_latency=40, write_latency=10), 256)
    log = dut._log

    # Stop inside a long job: it finishes, the next one waits
    long_job = small_job(env, model, ring, 1, size=0x1000)
    after = small_job(env, model, ring, 2)
    results = advance(env, model, ring)
    env.driver.write_slots(ring.tail)
    env.driver.posted = ring.tail
    await env.write("TAIL", ring.tail % ring.entries)
    await wait_active(env)
    await env.cycles(20)
    await env.write("CONTROL", 0)
    await wait_stopped(env)
    await expect_register(env, "HEAD", after % ring.entries, "after a stop inside job 1")
    expect(env.mem.read(RECORDS + 64 * 2, 64) == bytes(64), "job 2 ran after the stop")
    await env.write("CONTROL", 1)
    await drain(env, model, results, model.head)
    log.info("stop inside job 1 at entry %d let it finish and held job 2", long_job)

    # Stop and start again before STOPPED rises
    small_job(env, model, ring, 3, size=0x1000)
    small_job(env, model, ring, 4)
    results = advance(env, model, ring)
    env.driver.write_slots(ring.tail)
    env.driver.posted = ring.tail
    await env.write("TAIL", ring.tail % ring.entries)
    await wait_active(env)
    await env.write("CONTROL", 0)
    await env.write("CONTROL", 1)
    await drain(env, model, results, model.head)

    # Measure when the record of a reference job is written
    reference = []
    for attempt in range(2):
        job_id = 5 + attempt
        small_job(env, model, ring, job_id)
        results = advance(env, model, ring)
        env.driver.write_slots(ring.tail)
        env.driver.posted = ring.tail
        written = len(port.records)
        access = await port.finish(port.post_write(REGS["TAIL"], ring.tail % ring.entries))
        await drain(env, model, results, model.head)
        reference.append(port.records[written][0] - access.data_cycle)
    delay = reference[-1]
    log.info("record AW %s cycles after the TAIL doorbell", reference)

    # Sweep a stop around the record write
    landed = {}
    for offset in range(-8, 24):
        ring.retire(ring.tail - ring.head)
        job_id = 40 + offset
        first = small_job(env, model, ring, job_id)
        second = small_job(env, model, ring, job_id + 50)
        results = advance(env, model, ring)
        env.driver.write_slots(ring.tail)
        env.driver.posted = ring.tail
        written = len(port.records)
        tail = await port.finish(port.post_write(REGS["TAIL"], ring.tail % ring.entries))
        stop_at = tail.data_cycle + delay + offset
        stop = await port.finish(port.post_write(REGS["CONTROL"], 0, address_at=stop_at, data_at=stop_at))
        await wait_stopped(env)
        record_cycle = port.records[written][0]
        landed[offset] = stop.data_cycle - record_cycle

        # Only job boundaries are allowed, and the records and counters must agree with HEAD
        head = await env.read("HEAD")
        status = await env.read("STATUS")
        expect(not status & STATUS_JOB_ACTIVE and not status & STATUS_HALTED, f"STATUS 0x{status:x} after a stop at offset {offset}")
        expect(head in (second % ring.entries, ring.tail % ring.entries), f"HEAD {head} after a stop at offset {offset}, not a job boundary past job {job_id}")
        second_written = env.mem.read(RECORDS + 64 * (job_id + 50), 64) != bytes(64)
        expect(second_written == (head == ring.tail % ring.entries), f"record of job {job_id + 50} written {second_written} with HEAD {head}")
        await env.write("CONTROL", 1)
        await drain(env, model, results, model.head)
        log.info("stop %+d cycles from the record AW of job %d: HEAD %d, next job %s", landed[offset], job_id, head, "ran" if second_written else "held")
    expect(0 in landed.values(), f"no stop landed in the cycle of a record AW: {sorted(landed.values())}")

    # Move to a larger ring at another base, then back with a smaller RING_LOG2
    await env.stop()
    for base, entries, jobs in ((0x0004_0000, 64, 2), (0x0006_0000, 8, 1)):
        ring = enc.Ring(base, entries)
        ring.head = ring.tail = entries - 2
        for number in range(jobs):
            small_job(env, model, ring, 60 + entries + number)
        model.ring_base = base
        model.ring_log2 = entries.bit_length() - 1
        model.head = ring.head % entries
        model.enable = True
        results = advance(env, model, ring)
        await env.write("RING_BASE_LO", base)
        await env.write("RING_LOG2", entries.bit_length() - 1)
        await env.write("HEAD", ring.head % entries)
        ring.write_to(env.mem)
        await env.write("TAIL", ring.tail % entries)
        await env.write("CONTROL", 1)
        await drain(env, model, results, model.head)
        await env.stop()
        log.info("ring of %d entries at 0x%x wrapped to HEAD %d", entries, base, model.head)
    port.check()


async def wait_stopped(env, max_cycles=20_000):
    start = env.cycle()
    while not await env.read("STATUS") & STATUS_STOPPED:
        expect(env.cycle() - start < max_cycles, "STATUS.STOPPED not set after ENABLE was cleared")
        await env.cycles(8)


async def wait_active(env, max_cycles=5_000):
    start = env.cycle()
    while not await env.read("STATUS") & STATUS_JOB_ACTIVE:
        expect(env.cycle() - start < max_cycles, "STATUS.JOB_ACTIVE not set after TAIL was posted")


@cocotb.test()
async def doorbell_enable_race(dut):
    """HEAD and RING_BASE_LO written in the cycles after ENABLE is set, while STOPPED may still read 1."""
    env, port = await start(dut, MemoryConfig(read_latency=16, write_latency=6))
    log = dut._log
    model = env.new_model()
    other_base = RING_BASE + 0x8000
    ring = enc.Ring(RING_BASE, 128)
    env.driver = await env.program_ring(ring, enable=False)
    model.load_ring(ring)
    model.enable = True
    outcomes = []
    mismatches = []
    falls = []
    for delay in range(-1, 10):
        for register in ("HEAD", "RING_BASE_LO"):
            job_id = 200 + 2 * delay + (register == "HEAD") * 40
            start_entry = ring.tail
            small_job(env, model, ring, job_id)
            moved = small_job(env, model, ring, job_id + 1)
            ring.write_to(model.mem)
            ring.write_to(env.mem)

            # Give the other base a copy of the ring whose first job writes elsewhere
            shadow = enc.Ring(other_base, ring.entries)
            shadow.head = shadow.tail = start_entry
            small_job(env, model, shadow, job_id + 100)
            small_job(env, model, shadow, job_id + 101)
            shadow.write_to(model.mem)
            shadow.write_to(env.mem)
            await env.write("TAIL", ring.tail % ring.entries)

            # Enable, then write the register delay cycles after the enable is taken
            at = port.cycle + 3
            enable = port.post_write(REGS["CONTROL"], 1, address_at=at, data_at=at)
            probes = [port.post_read(REGS["STATUS"], address_at=at + (delay & 1) + step) for step in range(6)]
            fetched = len(port.fetches)
            offered = len(port.fetch_offers)
            value = moved % ring.entries if register == "HEAD" else other_base
            # A delay of -1 presents both W beats ahead, so the second AW can follow the first at once
            if delay < 0:
                enable.data_at = at - 4
                change = port.post_write(REGS[register], value, address_at=at + 1, data_at=at - 3)
            else:
                change = port.post_write(REGS[register], value, address_at=at + 1 + delay, data_at=at + 1 + delay)
            await port.finish(enable)
            await port.finish(change)
            gap = max(change.address_cycle, change.data_cycle) - max(enable.address_cycle, enable.data_cycle)
            expect(change.resp in (OKAY, SLVERR), f"{register} write {gap} cycles after ENABLE answered {change.resp}")
            taken = change.resp == OKAY
            enabled = max(enable.address_cycle, enable.data_cycle)
            stopped = []
            for probe in probes:
                await port.finish(probe)
                stopped.append((probe.address_cycle - enabled, probe.rdata & STATUS_STOPPED))
            outcomes.append((register, gap, "taken" if taken else "refused", stopped))

            # A probe read in the cycle the write is taken shows which answer the write must get
            accepted = max(change.address_cycle, change.data_cycle)
            for probe in probes:
                if probe.address_cycle == accepted and bool(probe.rdata & STATUS_STOPPED) != taken:
                    mismatches.append(f"{register} write taken at cycle {accepted - enabled} after the ENABLE write "
                                      f"(AW {change.address_cycle - enabled}, W {change.data_cycle - enabled}) "
                                      f"answered {'OKAY' if taken else 'SLVERR'} while a STATUS read taken in that cycle gave 0x{probe.rdata:x}")

            # Run the model on the ring the block must use
            if taken and register == "HEAD":
                model.head = moved % ring.entries
            if taken and register == "RING_BASE_LO":
                model.ring_base = other_base
            model.tail = ring.tail % ring.entries
            results = model.run()
            await drain(env, model, results, model.head)
            # The first ring fetch must be offered 3 cycles after the first cycle STOPPED reads 0
            falls.append((stopped, port.fetch_offers[offered] - enabled))
            if delay in (0, 1) and register == "HEAD":
                log.info("first ring fetch offered %d and taken %d cycles after the ENABLE write, STATUS.STOPPED reads (cycle, bit) %s",
                         port.fetch_offers[offered] - enabled, port.fetches[fetched][0] - enabled, stopped)
            await env.stop()
            if taken and register == "RING_BASE_LO":
                await env.write("RING_BASE_LO", RING_BASE)
                model.ring_base = RING_BASE
            ring.retire(ring.tail - ring.head)
    log.info("writes after ENABLE (register, cycles after it, outcome): %s", [outcome[:3] for outcome in outcomes])
    # Every point has the same timing, so both probe phases together place the fall of STOPPED to the cycle
    last_one = max(cycle for stopped, _ in falls for cycle, bit in stopped if bit)
    first_zero = min(cycle for stopped, _ in falls for cycle, bit in stopped if not bit)
    offers = sorted({offer for _, offer in falls})
    expect(first_zero - last_one == 1 and len(offers) == 1, f"STOPPED reads 1 up to cycle {last_one} and 0 from {first_zero}, first fetches at {offers}")
    log.info("STOPPED reads 0 from cycle %d after the ENABLE write, first ring fetch offered at cycle %d", first_zero, offers[0])
    if offers[0] - first_zero != 3:
        mismatches.append(f"first ring fetch offered {offers[0] - first_zero} cycles after the first cycle STOPPED reads 0, not 3")
    for text in mismatches:
        log.error("%s", text)
    expect(not mismatches, f"{len(mismatches)} disagreements with STATUS.STOPPED: {mismatches[0] if mismatches else ''}")
    port.check()


@cocotb.test()
async def doorbell_stop_fetch(dut):
    """CONTROL stop while ring fetches are out under a long read latency, then a restart, swept across the fetch."""
    latency = 150
    env, port, model, ring = await start_ring(dut, MemoryConfig(read_latency=latency, write_latency=6), 256)
    log = dut._log
    seen = []
    for number, delay in enumerate(list(range(0, 12, 2)) + list(range(latency - 4, latency + 30, 3))):
        ring.retire(ring.tail - ring.head)
        job_id = 300 + number
        first = small_job(env, model, ring, job_id)
        small_job(env, model, ring, job_id + 100)
        results = advance(env, model, ring)
        env.driver.write_slots(ring.tail)
        env.driver.posted = ring.tail

        # Post two jobs, clear ENABLE delay cycles later and poll STATUS
        at = port.cycle + 3
        port.post_write(REGS["TAIL"], ring.tail % ring.entries, address_at=at, data_at=at)
        stop = port.post_write(REGS["CONTROL"], 0, address_at=at + delay, data_at=at + delay)
        await port.finish(stop)
        while True:
            probe = await port.finish(port.post_read(REGS["STATUS"]))
            if probe.rdata & STATUS_STOPPED:
                break
            expect(port.cycle - stop.data_cycle < 5000, f"STOPPED not set after a stop {delay} cycles after TAIL")
        fetches = [cycle for cycle, _, _ in port.fetches if cycle < probe.address_cycle]
        returns = [cycle for cycle in port.fetch_returns if cycle < probe.address_cycle]
        expect(len(returns) >= len(fetches), f"STATUS.STOPPED read 1 at cycle {probe.address_cycle} with {len(fetches) - len(returns)} ring fetches outstanding (stop {delay} cycles after TAIL)")
        head = await env.read("HEAD")
        expect(head in (first % ring.entries, (first + 4) % ring.entries, ring.tail % ring.entries), f"HEAD {head} after a stop {delay} cycles after TAIL")
        done = (head - first) % ring.entries // 4
        for position, job in enumerate((job_id, job_id + 100)):
            written = env.mem.read(RECORDS + 64 * job, 64) != bytes(64)
            expect(written == (position < done), f"record of job {job} written {written} with HEAD {head}")
        outstanding = len([c for c, _, _ in port.fetches if c <= stop.data_cycle]) - len([c for c in port.fetch_returns if c <= stop.data_cycle])
        seen.append((delay, outstanding, done))

        # Restart and finish both jobs
        await env.write("CONTROL", 1)
        await drain(env, model, results, model.head)
    log.info("stop delay after TAIL, ring fetches out at the stop and jobs finished before STOPPED: %s", seen)
    port.check()

"""Scratchpad port model"""

import re
from collections import deque
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from model.memory import Scratchpad

WORD_BYTES = 32
WORD_BITS = 8 * WORD_BYTES
WADDR_BITS = 15
FULL_MASK = (1 << WORD_BYTES) - 1

# Earliest responses to a request accepted in cycle n, and to a grant in cycle g
READ_LATENCY = 6
FULL_WRITE_LATENCY = 3
PARTIAL_WRITE_LATENCY = 5
GRANT_TO_RVALID = 5
GRANT_TO_FULL_WDONE = 2
GRANT_TO_PARTIAL_WDONE = 4
PARTIAL_WRITE_HOLD = 2
AGE_CYCLES = 16

READ_FIELDS = ("valid", "ready", "addr", "write", "rvalid", "rdata")
WRITE_FIELDS = ("valid", "ready", "addr", "write", "mask", "data", "wdone")

QUEUE_DEPTH = 2
WDONE_MAX = 3
BANK_BITS = 5
BANK_MASK = (1 << BANK_BITS) - 1

PACKAGE = Path(__file__).resolve().parents[2] / "rtl" / "common" / "dv_pkg.sv"


def package_ports():
    """Scratchpad port numbers by their dv_pkg names (SPM_PORT_A0 ... SPM_PORTS)."""
    text = PACKAGE.read_text()
    found = re.findall(r"localparam\s+int\s+unsigned\s+(SPM_PORT\w*)\s*=\s*(\d+)\s*;", text)
    assert found, f"no scratchpad port numbers in {PACKAGE}"
    return {name: int(value) for name, value in found}


PORTS = package_ports()

# Second ports of the A lanes, which join reads of one word in one bank
JOIN_PORTS = range(PORTS["SPM_PORT_A_SECOND0"], PORTS["SPM_PORT_B0"])


def lanes_value(signal, enables, lane_bits, label):
    """Integer value of a data bus whose disabled lanes may be unknown."""
    text = str(signal.value)
    try:
        return int(text, 2)
    except ValueError:
        pass
    lanes = len(text) // lane_bits
    out = 0
    for lane in range(lanes):
        chunk = text[len(text) - (lane + 1) * lane_bits : len(text) - lane * lane_bits]
        if enables >> lane & 1:
            assert set(chunk) <= {"0", "1"}, f"{label}: unknown bits in enabled lane {lane}"
            out |= int(chunk, 2) << (lane * lane_bits)
    return out


def bus_lanes(signal, lane_bits, count):
    """Split a packed bus into lane values, None for a lane with unknown bits."""
    text = str(signal.value)
    out = []
    for lane in range(count):
        chunk = text[len(text) - (lane + 1) * lane_bits : len(text) - lane * lane_bits]
        out.append(int(chunk, 2) if set(chunk) <= {"0", "1"} else None)
    return out


def known_int(signal):
    """Integer value of a signal, None when a bit is unknown."""
    try:
        return int(signal.value)
    except ValueError:
        return None


def bank_of(addr, bank_bits=BANK_BITS):
    """Bank of a word address by the scratchpad's address map."""
    mask = (1 << bank_bits) - 1
    high = (addr >> bank_bits) & mask
    return (addr & mask) ^ high ^ ((high & 1) << (bank_bits - 1))


class Port:
    """One port: responses due, bank queue and the request left waiting for ready."""

    def __init__(self, name, number=None):
        self.name = name
        self.number = number
        self.due = deque()
        self.last_due = 0
        self.bank_queue = deque()
        self.head_since = 0
        self.held = None
        self.accepted = 0
        self.bank_grants = 0
        self.bank_wait = 0
        self.longest_wait = 0
        self.aged_grants = 0
        self.joined = 0

    def clear(self):
        self.due.clear()
        self.last_due = 0
        self.bank_queue.clear()
        self.head_since = 0
        self.held = None


@dataclass
class PortGroup:
    """Ports of one direction that share packed buses, one lane each.

    A read group has valid, ready, addr, rvalid and rdata, and write when the
    port carries it. A write group is a single port with valid, ready, addr,
    write, mask, data and wdone. ``operand`` and ``engine`` give the
    arbitration class of the ports in the bank model, and ``first`` the
    scratchpad port number of lane 0.
    """

    name: str
    kind: str
    lanes: int
    signals: dict
    operand: bool = False
    engine: bool = False
    first: int = None
    ready_bits: int = 0
    ports: list = field(default_factory=list)
    driven: dict = field(default_factory=dict)

    def __post_init__(self):
        assert self.kind in ("read", "write"), f"{self.name}: unknown direction {self.kind}"
        assert not (self.operand and self.engine), f"{self.name}: ports of one class only"
        assert self.kind == "read" or self.lanes == 1, f"{self.name}: write ports are modelled one per group"
        self.ports = [Port(self.name if self.lanes == 1 else f"{self.name}{lane}",
                           None if self.first is None else self.first + lane) for lane in range(self.lanes)]

    @classmethod
    def from_prefix(cls, dut, prefix, kind, lanes=1, operand=False, engine=False, first=None):
        """Group whose signals are named <prefix>_<field>; write is optional on a read port."""
        fields = READ_FIELDS if kind == "read" else WRITE_FIELDS
        signals = {name: getattr(dut, f"{prefix}_{name}") for name in fields
                   if name != "write" or kind == "write" or hasattr(dut, f"{prefix}_write")}
        return cls(prefix, kind, lanes, signals, operand, engine, first)

    @property
    def banked(self):
        return self.operand or self.engine

    def signal(self, name):
        return self.signals.get(name)

    def put(self, name, value):
        """Drive a field, skipping the write when it already holds the value."""
        if self.driven.get(name) != value:
            self.signals[name].value = value
            self.driven[name] = value


class SpmPorts:
    """Scratchpad seen through an engine's ports, as the scratchpad section specifies.

    A read accepted in cycle n returns in request order in cycle n+6 or later,
    one per cycle. A write is committed to the image and counted on wdone in
    cycle n+3 or later (n+5 for a partial write), in request order and at
    most three a cycle. ``stall`` is the chance that ready is low in a cycle,
    ``port_stall`` overrides it for the groups it names, and the jitters add 0
    to that many cycles to every response. A read takes
    its word from the image when it is accepted or when it returns
    (``read_at``), both points that the specification allows.

    With ``banks`` set, the operand and engine ports follow the scratchpad
    banks instead of random ready. Each one queues two requests, the head of
    a queue competes for its bank from the cycle after it was accepted, and
    every bank grants one request a cycle by the class order of the
    specification: an aged engine request, operands in round robin, then
    engine requests in round robin. An engine request ages after 16 cycles at
    the head of its queue, and after an aged grant the next grant follows
    the class order when a request that is not aged waits. A read returns 5
    cycles after its grant, a full write is counted 2 cycles after it and a
    partial write 4, and a bank grants nothing in the 2 cycles after a
    partial write. Ready is high while the queue had room at the start of
    the cycle.

    With ``joins`` set (the default), a bank that grants a read to one of
    the A lanes' second ports also serves every other such port whose head
    reads the same word, as the scratchpad's joined reads do. The joined
    reads return with the granted one and leave the round robin and aging
    alone.
    """

    def __init__(self, dut, groups, rng, image=None, stall=0.0, read_jitter=0, write_jitter=0,
                 read_at="return", log_reads=False, joins=True, port_stall=None):
        assert read_at in ("accept", "return"), f"read_at {read_at}"
        self.dut = dut
        self.groups = groups
        self.rng = rng
        self.image = image if image is not None else Scratchpad(defined=True)
        self.stall = stall
        self.port_stall = dict(port_stall or {})
        self.read_jitter = read_jitter
        self.write_jitter = write_jitter
        self.read_at = read_at
        self.banks = False
        self.joins = joins
        self.bank_next = [0] * (BANK_MASK + 1)
        self.engine_next = [0] * (BANK_MASK + 1)
        self.aged_next = [0] * (BANK_MASK + 1)
        self.last_aged = [False] * (BANK_MASK + 1)
        self.bank_hold = [0] * (BANK_MASK + 1)
        self.operand_ports = [port for group in groups if group.operand for port in group.ports]
        self.engine_ports = [port for group in groups if group.engine for port in group.ports]
        self.read_log = [] if log_reads else None
        self.commits = []
        self.cycle = 0
        self.quiet = True
        self.reset_samples = 0

    @classmethod
    def named(cls, dut, ports, rng, **options):
        """Ports with one signal per field, named <prefix>_<field>, given as (prefix, kind) in order."""
        groups = [PortGroup.from_prefix(dut, prefix, kind) for prefix, kind in ports]
        return cls(dut, groups, rng, **options)

    def port(self, name):
        return next(port for group in self.groups for port in group.ports if port.name == name)

    # Image access
    def read_word(self, addr):
        base = addr * WORD_BYTES
        return int.from_bytes(self.image.data[base : base + WORD_BYTES].tobytes(), "little")

    def commit(self, addr, mask, data):
        base = addr * WORD_BYTES
        raw = np.frombuffer(data.to_bytes(WORD_BYTES, "little"), dtype=np.uint8)
        lanes = np.unpackbits(np.frombuffer(mask.to_bytes(4, "little"), dtype=np.uint8), bitorder="little")
        lanes = lanes.astype(bool)
        self.image.data[base : base + WORD_BYTES][lanes] = raw[lanes]
        self.image.defined[base : base + WORD_BYTES][lanes] = True

    # State
    def clear(self):
        for group in self.groups:
            for port in group.ports:
                port.clear()

    def pending(self):
        return any(port.due or port.bank_queue for group in self.groups for port in group.ports)

    def uncommitted(self, lo, hi):
        """Byte addresses in [lo, hi) that an accepted write has not yet committed."""
        out = []
        for group in self.groups:
            if group.kind != "write":
                continue
            port = group.ports[0]
            for _, addr, mask, _ in list(port.bank_queue) + list(port.due):
                for lane in range(WORD_BYTES):
                    byte = addr * WORD_BYTES + lane
                    if mask >> lane & 1 and lo <= byte < hi:
                        out.append(byte)
        return out

    def drive_idle(self):
        """Drive ready and every response low, as in reset."""
        for group in self.groups:
            group.driven.clear()
            group.put("ready", 0)
            group.ready_bits = 0
            if group.kind == "read":
                group.put("rvalid", 0)
                group.put("rdata", 0)
            else:
                group.put("wdone", 0)

    # Cycle
    def drive(self, cycle):
        """Present this cycle's responses and ready, after the clock edge."""
        self.cycle = cycle
        for group in self.groups:
            if group.kind == "write":
                self._count_writes(group, cycle)
            else:
                self._return_reads(group, cycle)
        for group in self.groups:
            self._offer_ready(group)
        if self.banks:
            self._grant(cycle)

    def sample(self, cycle):
        """Take the requests that meet ready, in the read-only phase of the cycle."""
        if known_int(self.dut.rst_n) != 1:
            self._sample_reset()
            return
        self.reset_samples = 0
        self.quiet = False
        for group in self.groups:
            self._take(group, cycle)

    async def run(self):
        """Run the ports on every clock edge, for a bench without a step loop."""
        cycle = 0
        while True:
            await RisingEdge(self.dut.clk)
            cycle += 1
            self.drive(cycle)
            await ReadOnly()
            self.sample(cycle)

    # Responses
    def _count_writes(self, group, cycle):
        port = group.ports[0]
        count = 0
        while port.due and port.due[0][0] <= cycle and count < WDONE_MAX:
            _, addr, mask, data = port.due.popleft()
            self.commit(addr, mask, data)
            self.commits.append((cycle, addr, mask))
            count += 1
        group.put("wdone", count)

    def _return_reads(self, group, cycle):
        rvalid = 0
        rdata = 0
        for lane, port in enumerate(group.ports):
            if port.due and port.due[0][0] <= cycle:
                _, addr, word = port.due.popleft()
                rvalid |= 1 << lane
                rdata |= (self.read_word(addr) if word is None else word) << (WORD_BITS * lane)
        group.put("rvalid", rvalid)
        if rvalid:
            group.put("rdata", rdata)

    def _offer_ready(self, group):
        # Draw for every port and cycle, also while ready is held low, so that
        # a seed gives one random stream whatever the stall and reset timing
        bits = 0
        stall = self.port_stall.get(group.name, self.stall)
        for lane, port in enumerate(group.ports):
            if self.banks and group.operand:
                ready = len(port.bank_queue) < QUEUE_DEPTH
            else:
                ready = self.rng.random() >= stall
            # Draw for the engine ports in the bank model too, so that the
            # runs that follow it keep their random stream
            if self.banks and group.engine:
                ready = len(port.bank_queue) < QUEUE_DEPTH
            bits |= int(ready and not self.quiet) << lane
        group.ready_bits = bits
        group.put("ready", bits)

    def _grant(self, cycle):
        """Grant one waiting request per bank: aged, then operand, then engine."""
        heads = {}
        for engine, ports in ((False, self.operand_ports), (True, self.engine_ports)):
            for index, port in enumerate(ports):
                if port.bank_queue and port.bank_queue[0][0] < cycle:
                    aged = engine and cycle >= port.head_since + AGE_CYCLES
                    heads.setdefault(bank_of(port.bank_queue[0][1]), []).append((engine, index, aged))
        for bank, waiting in heads.items():
            if cycle <= self.bank_hold[bank]:
                continue

            # Pick by class, alternating aged grants with the others
            aged = [index for _, index, old in waiting if old]
            young = any(not old for _, _, old in waiting)
            operands = [index for engine, index, _ in waiting if not engine]
            engines = [index for engine, index, _ in waiting if engine]
            if aged and not (self.last_aged[bank] and young):
                port = self.engine_ports[self._round_robin(aged, self.aged_next, bank, len(self.engine_ports))]
                port.aged_grants += 1
                self.last_aged[bank] = True
            elif operands:
                port = self.operand_ports[self._round_robin(operands, self.bank_next, bank, len(self.operand_ports))]
                self.last_aged[bank] = False
            else:
                port = self.engine_ports[self._round_robin(engines, self.engine_next, bank, len(self.engine_ports))]
                self.last_aged[bank] = False

            # Count the wait from the head, start the request, move the queue up
            wait = cycle - port.head_since
            port.bank_grants += 1
            port.bank_wait += wait
            port.longest_wait = max(port.longest_wait, wait)
            _, addr, mask, data = self._pop_head(port, cycle)
            if mask is None:
                self._queue_read(port, addr, cycle + GRANT_TO_RVALID)
                if self.joins and port.number in JOIN_PORTS:
                    self._join(port, addr, waiting, cycle)
                continue
            latency = GRANT_TO_FULL_WDONE
            if mask != FULL_MASK:
                latency = GRANT_TO_PARTIAL_WDONE
                self.bank_hold[bank] = cycle + PARTIAL_WRITE_HOLD
            due = max(cycle + latency, port.last_due)
            port.last_due = due
            port.due.append((due, addr, mask, data))

    def _join(self, granted, addr, waiting, cycle):
        """Serve every other second port of an A lane whose head reads the granted word."""
        for engine, index, _ in waiting:
            port = self.engine_ports[index] if engine else self.operand_ports[index]
            if port is granted or port.number not in JOIN_PORTS:
                continue
            _, head_addr, mask, _ = port.bank_queue[0]
            if mask is None and head_addr == addr:
                port.joined += 1
                self._pop_head(port, cycle)
                self._queue_read(port, addr, cycle + GRANT_TO_RVALID)

    @staticmethod
    def _pop_head(port, cycle):
        entry = port.bank_queue.popleft()
        if port.bank_queue:
            port.head_since = max(port.bank_queue[0][0] + 1, cycle + 1)
        return entry

    @staticmethod
    def _round_robin(indices, pointers, bank, count):
        """Take the first index at or after the bank's pointer and move the pointer past it."""
        start = pointers[bank]
        pick = min(indices, key=lambda index: (index - start) % count)
        pointers[bank] = (pick + 1) % count
        return pick

    def _queue_read(self, port, addr, due):
        due = max(due, port.last_due + 1)
        port.last_due = due
        word = self.read_word(addr) if self.read_at == "accept" else None
        port.due.append((due, addr, word))

    def _jitter(self, limit):
        return self.rng.randint(0, limit)

    # Requests
    def _sample_reset(self):
        """Forget every request in reset; requesters must keep valid low from the second cycle."""
        if self.reset_samples:
            for group in self.groups:
                valid = str(group.signal("valid").value)
                assert valid == "0" * len(valid), f"{group.name}: valid {valid} while rst_n is low"
        self.reset_samples += 1
        self.quiet = True
        self.clear()

    def _take(self, group, cycle):
        valid = known_int(group.signal("valid"))
        assert valid is not None, f"{group.name}: valid unknown ({group.signal('valid').value}) out of reset"
        if not valid and not any(port.held is not None for port in group.ports):
            return
        if group.lanes == 1:
            addrs = [known_int(group.signal("addr"))]
        else:
            addrs = bus_lanes(group.signal("addr"), WADDR_BITS, group.lanes)
        for lane, port in enumerate(group.ports):
            present = valid >> lane & 1
            request = self._request(group, port, addrs[lane]) if present else None
            if port.held is not None:
                assert present, f"{port.name}: valid dropped before ready (request {port.held})"
                assert request == port.held, (f"{port.name}: request changed while waiting for ready, "
                                              f"{port.held} then {request}")
                port.held = None
            if not present:
                continue
            if group.ready_bits >> lane & 1:
                self._accept(group, port, request, cycle)
            else:
                port.held = request

    def _request(self, group, port, addr):
        assert addr is not None, f"{port.name}: request with an unknown address"
        write = group.signal("write")
        flag = 0 if write is None else known_int(write)
        if group.kind == "read":
            return (addr, flag)
        mask = known_int(group.signal("mask"))
        assert mask is not None, f"{port.name}: write mask unknown ({group.signal('mask').value})"
        data = lanes_value(group.signal("data"), mask, 8, f"{port.name} write data")
        return (addr, flag, mask, data)

    def _accept(self, group, port, request, cycle):
        port.accepted += 1
        if group.kind == "read":
            addr, flag = request
            assert flag == 0, f"{port.name}: read port request with the write flag {flag}"
            if self.read_log is not None:
                self.read_log.append((port.name, addr))
            if self.banks and group.banked:
                self._queue_bank(port, (cycle, addr, None, None))
            else:
                self._queue_read(port, addr, cycle + READ_LATENCY + self._jitter(self.read_jitter))
            return
        addr, flag, mask, data = request
        assert flag == 1, f"{port.name}: write port request without the write flag ({flag})"
        assert mask != 0, f"{port.name}: scratchpad write with an empty mask"
        if self.banks and group.engine:
            self._queue_bank(port, (cycle, addr, mask, data))
            return
        latency = FULL_WRITE_LATENCY if mask == FULL_MASK else PARTIAL_WRITE_LATENCY
        due = max(cycle + latency + self._jitter(self.write_jitter), port.last_due)
        port.last_due = due
        port.due.append((due, addr, mask, data))

    def _queue_bank(self, port, entry):
        if not port.bank_queue:
            port.head_since = entry[0] + 1
        port.bank_queue.append(entry)

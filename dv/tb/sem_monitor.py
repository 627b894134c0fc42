"""Scratchpad access monitor for the semaphore invariant"""

from collections import deque

import cocotb
from cocotb.triggers import FallingEdge

from model import encode as enc
from model.npu import Context, _handler

from .clocking import idle, next_active, resolvable
from .spm_ports import PORTS

WORD_BYTES = 32
WORD_ADDR_W = 15
RECORD_ID = 32

# Scratchpad ports of each queue's engine, as numbered in dv_pkg: the array's
# ports come first, then the VQ engine's, then the DMA's
PORT_QUEUES = ([enc.QUEUE_ARRAY] * PORTS["SPM_PORT_VQ_RD0"]
               + [enc.QUEUE_VQ] * (PORTS["SPM_PORT_DMA_RD0"] - PORTS["SPM_PORT_VQ_RD0"])
               + [enc.QUEUE_DMA] * (PORTS["SPM_PORTS"] - PORTS["SPM_PORT_DMA_RD0"]))
QUEUE_NAMES = {enc.QUEUE_DMA: "DMA", enc.QUEUE_ARRAY: "array", enc.QUEUE_VQ: "VQ"}
OP_QUEUES = {
    enc.OP_DMA_LD: enc.QUEUE_DMA,
    enc.OP_DMA_ST: enc.QUEUE_DMA,
    enc.OP_GEMM: enc.QUEUE_ARRAY,
    enc.OP_CONV: enc.QUEUE_ARRAY,
    enc.OP_DWCONV: enc.QUEUE_ARRAY,
    enc.OP_VEC: enc.QUEUE_VQ,
    enc.OP_QUANT: enc.QUEUE_VQ,
    enc.OP_SOFTMAX: enc.QUEUE_VQ,
}


def find_instance(root, name, depth=3):
    """Breadth-first search of the design for an instance name.

    Bound instances are not listed when a scope is iterated, so each scope
    is asked for the name directly.
    """
    todo = deque([(root, 0)])
    while todo:
        handle, level = todo.popleft()
        try:
            return handle[name]
        except (AttributeError, KeyError, IndexError, TypeError):
            pass
        if level == depth:
            continue
        for child in handle:
            if type(child).__name__ == "HierarchyObject":
                todo.append((child, level + 1))
    return None


def words_of(intervals):
    words = set()
    for lo, hi in intervals:
        words.update(range(lo // WORD_BYTES, (hi - 1) // WORD_BYTES + 1))
    return words


class JobGuard:
    """Words that a job's descriptors behind each WAIT touch, per queue.

    guard[queue][word] is the index of the last WAIT of that queue that
    must pass before the queue's engine may touch the word. Words that an
    earlier descriptor of the same queue also touches are left out, since
    the monitor cannot tell whose access it sees.
    """

    def __init__(self, job_id, body, context):
        self.job_id = job_id
        self.guard = {queue: {} for queue in QUEUE_NAMES}
        self.waits = {queue: [] for queue in QUEUE_NAMES}
        first_touch = {queue: {} for queue in QUEUE_NAMES}
        wait_positions = {queue: [] for queue in QUEUE_NAMES}
        for position, desc in enumerate(body, 1):
            if isinstance(desc, enc.Wait):
                if desc.count and desc.target_queue in QUEUE_NAMES:
                    wait_positions[desc.target_queue].append(position)
                    self.waits[desc.target_queue].append((desc.sem, desc.count, position))
                continue
            queue = OP_QUEUES.get(getattr(desc, "opcode", None))
            if queue is None:
                continue
            try:
                footprint = _handler(desc.opcode).footprint(desc, context)
            except Exception:
                continue
            for word in words_of(footprint.spm_read + footprint.spm_write):
                first_touch[queue].setdefault(word, position)
        for queue in QUEUE_NAMES:
            positions = wait_positions[queue]
            for word, touched in first_touch[queue].items():
                index = sum(1 for position in positions if position < touched) - 1
                if index >= 0:
                    self.guard[queue][word] = index

    def guarded_words(self):
        return sum(len(words) for words in self.guard.values())


class SemMonitor:
    """Watches accepted scratchpad requests and WAIT grants against the ring.

    Samples at falling clock edges, so a request taken or a WAIT granted
    at the next rising edge is seen once, and sleeps through cycles in
    which no request, grant or B response is offered. A request of a queue's
    engine to a word guarded by a WAIT of that queue that has not passed yet
    is a violation. Jobs advance at each completion record's B response.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.spm = find_instance(env.dut, "u_dv_top_spm_probe")
        self.sem = find_instance(env.dut, "u_dv_top_sem_probe")
        if self.spm is None or self.sem is None:
            raise RuntimeError("semaphore monitor probes not found; add dv/bind/top/top_bind.f to the test's files")
        self.jobs = []
        self.job = 0
        self.grants = {queue: 0 for queue in QUEUE_NAMES}
        self.violations = []
        self.checked = 0
        self.guarded_hits = 0
        self.granted = 0
        self.task = None

    def begin(self, jobs, training, spm_bytes, rows, cols):
        """Expect a new ring: jobs is (job_id, body) in ring order, body without JOB and SIGNAL."""
        context = Context(training=training, spm=None, mem=None, spm_bytes=spm_bytes, array_rows=rows, array_cols=cols)
        self.jobs = [JobGuard(job_id, body, context) for job_id, body in jobs]
        self.job = 0
        self.grants = {queue: 0 for queue in QUEUE_NAMES}

    def start(self):
        self.task = cocotb.start_soon(self._run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def _current(self):
        return self.jobs[self.job] if self.job < len(self.jobs) else None

    async def _run(self):
        dut = self.dut
        clock, reset = dut.clk, dut.rst_n
        take_signal = self.spm.probe_take
        addr_signal = self.spm.probe_addr
        grant_signal = self.sem.probe_grant
        b_valid, b_ready, b_id = dut.m_axi_bvalid, dut.m_axi_bready, dut.m_axi_bid
        quiet = (take_signal, grant_signal, b_valid)
        await FallingEdge(clock)
        while True:
            if not int(reset.value):
                await next_active(clock, quiet + (reset,))
                continue
            job = self._current()
            take_value = take_signal.value
            if not resolvable(take_value):
                self.violations.append(f"cycle {self.env.cycle()}: scratchpad request valid or ready unknown ({take_value})")
                await FallingEdge(clock)
                continue
            take = int(take_value)
            if take and job is not None:
                self._check_requests(job, take, str(addr_signal.value))
            grant = int(grant_signal.value)
            if grant:
                self._take_grants(job, grant)
            if int(b_valid.value) and int(b_ready.value) and int(b_id.value) == RECORD_ID:
                self.job += 1
                self.grants = {queue: 0 for queue in QUEUE_NAMES}

            # Sleep while no request, grant or B response is offered
            if not idle(quiet):
                await FallingEdge(clock)
            else:
                await next_active(clock, quiet)

    def _check_requests(self, job, take, addrs):
        port = 0
        while take:
            if take & 1:
                queue = PORT_QUEUES[port]
                end = len(addrs) - port * WORD_ADDR_W
                bits = addrs[end - WORD_ADDR_W : end]
                if not set(bits) <= {"0", "1"}:
                    self.violations.append(f"cycle {self.env.cycle()}: port {port} request taken with address {bits}")
                    take >>= 1
                    port += 1
                    continue
                word = int(bits, 2)
                self.checked += 1
                index = job.guard[queue].get(word)
                if index is not None:
                    self.guarded_hits += 1
                    if self.grants[queue] <= index:
                        sem, count, position = job.waits[queue][index]
                        self.violations.append(
                            f"cycle {self.env.cycle()}: job {job.job_id} port {port} ({QUEUE_NAMES[queue]}) touched scratchpad word 0x{word * WORD_BYTES:x} "
                            f"before the WAIT at position {position} (sem {sem}, count {count}) passed"
                        )
            take >>= 1
            port += 1

    def _take_grants(self, job, grant):
        sems = int(self.sem.probe_sem.value)
        counts = int(self.sem.probe_count.value)
        for queue in QUEUE_NAMES:
            if not grant >> queue & 1:
                continue
            sem = sems >> (3 * queue) & 0x7
            count = counts >> (8 * queue) & 0xFF
            self.granted += 1

            # Skip a WAIT of count 0, which the guards leave out
            if count == 0:
                continue
            if job is not None:
                index = self.grants[queue]
                waits = job.waits[queue]
                if index >= len(waits):
                    self.violations.append(f"cycle {self.env.cycle()}: job {job.job_id} {QUEUE_NAMES[queue]} WAIT granted beyond the {len(waits)} the ring holds")
                elif waits[index][:2] != (sem, count):
                    self.violations.append(
                        f"cycle {self.env.cycle()}: job {job.job_id} {QUEUE_NAMES[queue]} WAIT {index} granted on sem {sem} count {count}, the ring has sem {waits[index][0]} count {waits[index][1]}"
                    )
            self.grants[queue] += 1

    def report(self):
        return f"{self.checked} scratchpad requests checked, {self.guarded_hits} to guarded words, {self.granted} WAIT grants, {len(self.violations)} violations"

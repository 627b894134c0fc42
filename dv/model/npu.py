"""Command processor, jobs and the whole-block model"""

from dataclasses import dataclass, field

from . import encode as enc
from . import dma, order
from .errors import (
    ERR_ALIGN,
    ERR_FETCH_DECERR,
    ERR_FETCH_SLVERR,
    ERR_FIELD,
    ERR_JOB_LENGTH,
    ERR_JOB_NO_SIGNAL,
    ERR_NONE,
    ERR_OPCODE,
    ERR_PLACEMENT,
    ERR_RECORD_DECERR,
    ERR_RECORD_SLVERR,
    ERR_RESERVED,
    ERR_SEM_OVERFLOW,
    ERR_WATCHDOG,
    STATUS_ABORTED,
    STATUS_FETCH_ERROR,
    STATUS_OK,
    DescriptorError,
    ExecutionError,
    RingOrderError,
    TrapError,
)
from .memory import RESP_DECERR, SPM_BYTES, Scratchpad, SystemMemory

SEMS = 8
SEM_MAX = 255
RECORD_BYTES = 64

IRQ_JOB_DONE = 1 << 0
IRQ_JOB_ERROR = 1 << 1
IRQ_RING_HALT = 1 << 2
IRQ_RECORD_ERROR = 1 << 3

# Opcode to (queue, handler module name); handlers are bound lazily so that a
# missing unit only fails the descriptors that need it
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


def _handler(opcode):
    if opcode in (enc.OP_DMA_LD, enc.OP_DMA_ST):
        return dma
    if opcode == enc.OP_GEMM:
        from . import gemm

        return gemm
    if opcode in (enc.OP_CONV, enc.OP_DWCONV):
        from . import conv

        return conv
    if opcode == enc.OP_VEC:
        from . import vec

        return vec
    if opcode == enc.OP_QUANT:
        from . import quant

        return quant
    if opcode == enc.OP_SOFTMAX:
        from . import softmax

        return softmax
    raise KeyError(opcode)


@dataclass
class Context:
    """What an engine handler sees while one descriptor runs."""

    training: bool
    spm: Scratchpad
    mem: SystemMemory
    spm_bytes: int
    seed: int = 0
    position: int = 0
    job_state: dict = field(default_factory=dict)
    opcodes: object = enc
    array_rows: int = 16
    array_cols: int = 8


@dataclass
class Outcome:
    """One possible first error of a job: (status, error, index, fault_addr)."""

    status: int
    error: int
    index: int
    fault_addr: int = 0


@dataclass
class JobResult:
    """What one job left behind, as the model sees it.

    status, error, index and fault_addr are the outcome of the ring-order
    schedule. alternatives holds every other outcome that some timing can
    produce, and record_matches() accepts any of them.
    """

    ring_index: int
    job_id: int
    length: int
    record_addr: int
    status: int = STATUS_OK
    error: int = ERR_NONE
    index: int = 0
    fault_addr: int = 0
    flags: int = 0
    irq: bool = False
    record_written: bool = True
    record_error: int = ERR_NONE
    halted: bool = False
    alternatives: list = field(default_factory=list)
    notes: list = field(default_factory=list)

    def outcomes(self):
        first = Outcome(self.status, self.error, self.index, self.fault_addr)
        return [first] + [outcome for outcome in self.alternatives if outcome != first]

    def record_bytes(self):
        """The 64-byte completion record of the ring-order outcome."""
        return _record(self.job_id, self.status, self.error, self.index, self.fault_addr, self.flags)

    def record_matches(self, data):
        """True when a record read back from memory is one the model allows.

        Flags are compared only for status OK, because an aborted job's flags
        depend on which descriptors retired first.
        """
        data = bytes(data)
        if len(data) != RECORD_BYTES:
            return False
        word = lambda n: int.from_bytes(data[4 * n : 4 * n + 4], "little")
        if word(0) != self.job_id:
            return False
        got_status = word(1) & 0xFF
        got_error = (word(1) >> 8) & 0xFF
        if word(1) >> 16 or word(2) >> 16:
            return False
        got_index = word(2) & 0xFFFF
        got_fault = word(3) | (word(4) << 32)
        if any(word(n) for n in range(6, 16)) or word(5) >> 4:
            return False
        for outcome in self.outcomes():
            if (got_status, got_error) != (outcome.status, outcome.error):
                continue
            if got_index != outcome.index:
                continue
            if got_fault != outcome.fault_addr:
                continue
            if outcome.status == STATUS_OK and (word(5) & 0xF) != self.flags:
                continue
            return True
        return False


def _record(job_id, status, error, index, fault_addr, flags):
    words = [0] * 16
    words[0] = job_id
    words[1] = status | (error << 8)
    words[2] = index & 0xFFFF
    words[3] = fault_addr & 0xFFFFFFFF
    words[4] = fault_addr >> 32
    words[5] = flags & 0xF
    return b"".join(word.to_bytes(4, "little") for word in words)


@dataclass
class ErrorLog:
    valid: bool = False
    code: int = 0
    index: int = 0
    job_id: int = 0
    fault_addr: int = 0

    def capture(self, code, index, job_id, fault_addr):
        if not self.valid:
            self.valid = True
            self.code = code
            self.index = index or 0
            self.job_id = job_id
            self.fault_addr = fault_addr


# How the first error of a job arose
DECODED = "decoded"  # found when the descriptor at position was decoded or fetched
FAULT = "fault"  # the work item at position failed and never retired
RETIRED = "retired"  # the work item at position retired with the error
HANG = "hang"  # the WAIT at position never passed


class _Abort(Exception):
    def __init__(self, outcomes, halt, position, kind):
        super().__init__(outcomes)
        self.outcomes = outcomes
        self.halt = halt
        self.position = position
        self.kind = kind


class Npu:
    """Transaction-level model of the block.

    Load memory (system memory and scratchpad), set the ring registers and
    call run(). The model runs every whole job between HEAD and TAIL in ring
    order and returns their JobResults. Registers follow the register map of
    the specification where the model can know them.
    """

    def __init__(self, training=False, spm_bytes=SPM_BYTES, strict=True, rows=16, cols=8):
        self.training = bool(training)
        self.spm_bytes = spm_bytes
        self.array_rows = rows
        self.array_cols = cols
        self.strict = strict
        self.mem = SystemMemory()
        self.spm = Scratchpad(spm_bytes)
        self.ring_base = 0
        self.ring_log2 = 1
        self.head = 0
        self.tail = 0
        self.enable = True
        self.halted = False
        self.watchdog = 0
        self.irq_status = 0
        self.err_log = ErrorLog()
        self.jobs_done = 0
        self.jobs_aborted = 0
        self.desc_retired = 0
        self.results = []
        self.warnings = []

    # Ring set-up

    def load_ring(self, ring):
        """Copy an encode.Ring into memory and set the ring registers from it."""
        ring.write_to(self.mem)
        self.ring_base = ring.base
        self.ring_log2 = ring.entries.bit_length() - 1
        self.head = ring.head % ring.entries
        self.tail = ring.tail % ring.entries

    @property
    def entries(self):
        return 1 << self.ring_log2

    def _slot_addr(self, index):
        return self.ring_base + enc.DESC_BYTES * (index % self.entries)

    def _fetch(self, index):
        """Read one ring entry: (descriptor bytes, fetch error outcome or None)."""
        addr = self._slot_addr(index)
        hit = self.mem.error_at(addr, addr + enc.DESC_BYTES, write=False)
        if hit is not None:
            code = ERR_FETCH_DECERR if hit[1] == RESP_DECERR else ERR_FETCH_SLVERR
            return None, (code, addr)
        return self.mem.read(addr, enc.DESC_BYTES), None

    # Running

    def run(self):
        """Run whole jobs from HEAD towards TAIL; returns the new JobResults."""
        new = []
        while self.enable and not self.halted and self.head != self.tail:
            result = self._run_job()
            if result is None:
                break
            new.append(result)
            self.results.append(result)
            if result.halted:
                break
        return new

    def _halt(self, code, index, job_id, fault_addr=0):
        self.halted = True
        self.enable = False
        self.irq_status |= IRQ_RING_HALT
        self.err_log.capture(code, index, job_id, fault_addr)

    def _run_job(self):
        start = self.head
        available = (self.tail - start) % self.entries
        data, fetch_error = self._fetch(start)
        if fetch_error is not None:
            self._halt(fetch_error[0], 0, 0, fetch_error[1])
            return JobResult(start, 0, 0, 0, STATUS_FETCH_ERROR, fetch_error[0], 0, fetch_error[1], record_written=False, halted=True)

        job = enc.decode(data)
        problems = self._job_problems(job)
        job_id = getattr(job, "job_id", 0)
        if problems:
            self._halt(problems[0], 0, job_id)
            result = JobResult(start, job_id, getattr(job, "length", 0), getattr(job, "record_addr", 0), STATUS_ABORTED, problems[0], 0)
            result.record_written = False
            result.halted = True
            result.notes.append("malformed JOB: ring halted, no record")
            return result
        if job.length > available:
            return None

        result = JobResult(start, job.job_id, job.length, job.record_addr)
        context = Context(self.training, self.spm, self.mem, self.spm_bytes, seed=job.seed, array_rows=self.array_rows, array_cols=self.array_cols)
        ran = []
        try:
            self._run_body(job, start, context, result, ran)
        except _Abort as abort:
            outcomes = self._settle_abort(job, start, context, ran, abort)
            first = outcomes[0]
            result.status, result.error, result.index, result.fault_addr = first.status, first.error, first.index, first.fault_addr
            result.alternatives = outcomes[1:]
            result.halted = abort.halt
            self.irq_status |= IRQ_JOB_ERROR
            self.err_log.capture(first.error, first.index, job.job_id, first.fault_addr)

        self._write_record(result, job)
        if result.status == STATUS_OK:
            self.jobs_done += 1
            self.desc_retired += job.length
            if result.irq:
                self.irq_status |= IRQ_JOB_DONE
        else:
            self.jobs_aborted += 1
        if result.halted:
            self.halted = True
            self.enable = False
            self.irq_status |= IRQ_RING_HALT
        else:
            self.head = (start + job.length) % self.entries
        return result

    def _job_problems(self, job):
        """Every reason a JOB halts the ring, in the order they are checked."""
        if not isinstance(job, enc.Job):
            return [ERR_OPCODE]
        problems = []
        if job.reserved_nonzero() or job.signal_en or job.signal_sem or job.irq:
            problems.append(ERR_RESERVED)
        if job.record_addr % RECORD_BYTES:
            problems.append(ERR_ALIGN)
        if job.length < 2 or job.length >= self.entries:
            problems.append(ERR_JOB_LENGTH)
        return problems

    def _write_record(self, result, job):
        if not result.record_written:
            return
        addr = job.record_addr
        hit = self.mem.error_at(addr, addr + RECORD_BYTES, write=True)
        if hit is not None:
            code = ERR_RECORD_DECERR if hit[1] == RESP_DECERR else ERR_RECORD_SLVERR
            result.record_error = code
            self.irq_status |= IRQ_RECORD_ERROR
            self.err_log.capture(code, 0, job.job_id, addr)
            self.mem.undefine(addr, RECORD_BYTES)
            return
        self.mem.write(addr, result.record_bytes())

    def _header_problems(self, desc, allow_signal, allow_irq, body=True):
        """Reserved-bit problems; body=False leaves the body's reserved fields to the handler."""
        problems = []
        header_reserved = desc.reserved_hdr or desc.reserved_hdr_sem
        if header_reserved or (body and desc.reserved_nonzero()):
            problems.append(ERR_RESERVED)
        if not allow_signal and (desc.signal_en or desc.signal_sem):
            problems.append(ERR_RESERVED)
        if not allow_irq and desc.irq:
            problems.append(ERR_RESERVED)
        return problems

    def _examine(self, job, start, position, context):
        """Fetch and decode the descriptor at a position of the job.

        Returns (descriptor, problem), where problem is None or the (Outcome,
        halt) of a descriptor that stops the job when it is decoded.
        """
        data, fetch_error = self._fetch(start + position)
        if fetch_error is not None:
            return None, (Outcome(STATUS_FETCH_ERROR, fetch_error[0], position, fetch_error[1]), True)
        desc = enc.decode(data)
        problems = []
        if position == job.length - 1:
            if not isinstance(desc, enc.Signal):
                return desc, (Outcome(STATUS_ABORTED, ERR_JOB_NO_SIGNAL, position), True)
            problems = self._header_problems(desc, allow_signal=False, allow_irq=True)
        elif isinstance(desc, enc.RawDescriptor):
            problems = [ERR_OPCODE]
        elif isinstance(desc, (enc.Job, enc.Signal)):
            problems = [ERR_PLACEMENT]
        elif isinstance(desc, enc.Wait):
            problems = self._header_problems(desc, allow_signal=False, allow_irq=False)
            if desc.target_queue == 3:
                problems.append(ERR_FIELD)
        else:
            handler = _handler(desc.opcode)
            own = getattr(handler, "CHECKS_OWN_RESERVED", False)
            problems = self._header_problems(desc, allow_signal=True, allow_irq=False, body=not own)
            try:
                handler.check(desc, context)
            except DescriptorError as error:
                problems.append(error.code)
        if problems:
            return desc, (Outcome(STATUS_ABORTED, problems[0], position), False)
        return desc, None

    def _item(self, desc, position, context):
        """The scheduling view of a dispatched descriptor."""
        if isinstance(desc, enc.Wait):
            return order.Item(position, desc.target_queue, wait=(desc.sem, desc.count), desc=desc)
        signal = desc.signal_sem if desc.signal_en else None
        footprint = _handler(desc.opcode).footprint(desc, context)
        return order.Item(position, OP_QUEUES[desc.opcode], signal=signal, footprint=footprint, desc=desc)

    def _run_body(self, job, start, context, result, ran):
        sems = [0] * SEMS
        for position in range(1, job.length):
            desc, problem = self._examine(job, start, position, context)
            if problem is not None:
                outcome, halt = problem
                raise _Abort([outcome], halt, position, DECODED)
            if position == job.length - 1:
                result.irq = bool(desc.irq)
                flags = 0
                for entry in ran:
                    flags |= entry.get("flags", 0)
                result.flags = flags
                return

            entry = {"position": position, "desc": desc, "item": self._item(desc, position, context)}
            ran.append(entry)
            if isinstance(desc, enc.Wait):
                if sems[desc.sem] < desc.count:
                    self._ring_order_violation(job, position, desc, sems)
                sems[desc.sem] -= desc.count
                continue

            context.position = position
            try:
                entry["flags"] = _handler(desc.opcode).execute(desc, context) or 0
            except ExecutionError as error:
                outcomes = [Outcome(STATUS_ABORTED, code, position, addr) for code, addr in error.faults]
                raise _Abort(outcomes, False, position, FAULT)
            except TrapError as trap:
                raise _Abort([Outcome(STATUS_ABORTED, trap.code, position)], False, position, RETIRED)

            if desc.signal_en:
                sems[desc.signal_sem] += 1
                if sems[desc.signal_sem] > SEM_MAX:
                    raise _Abort([Outcome(STATUS_ABORTED, ERR_SEM_OVERFLOW, 0)], False, position, RETIRED)

    def _look_ahead(self, job, start, position, context):
        """Items after position that the dispatcher can place, and the problem that stops it."""
        items = []
        for later in range(position + 1, job.length):
            desc, problem = self._examine(job, start, later, context)
            if problem is not None:
                return items, problem[0]
            if later == job.length - 1:
                break
            items.append(self._item(desc, later, context))
        return items, None

    def _settle_abort(self, job, start, context, ran, abort):
        """Every outcome the abort can have, first the ring-order one.

        Also marks as undefined the bytes that any of those outcomes can leave
        part written. A fault of a later descriptor in another queue, a later
        illegal descriptor or a later fetch error can reach the command
        processor first. Later traps are not predicted.
        """
        items = [entry["item"] for entry in ran]
        failing = abort.position
        scenarios = [(outcome, abort.kind, failing) for outcome in abort.outcomes]
        base = set()
        if abort.kind != DECODED:
            later, stop = self._look_ahead(job, start, failing, context)
            items += later
            if abort.kind != HANG:
                base = {failing} | order.queue_successors(items, failing)
            started = order.can_start(items, base)
            failing_queue = next(item.queue for item in items if item.position == failing)
            for queue in order.QUEUES:
                if queue == failing_queue and abort.kind != HANG:
                    continue
                for item in items:
                    if item.queue != queue or item.position <= failing or item.position not in started or item.wait is not None:
                        continue
                    found = getattr(_handler(item.desc.opcode), "faults", lambda desc, ctx: [])(item.desc, context)
                    if found:
                        scenarios += [(Outcome(STATUS_ABORTED, code, item.position, addr), FAULT, item.position) for code, addr in found]
                        break
            if stop is not None:
                scenarios.append((stop, DECODED, stop.index))

        undefined = set()
        for _, kind, position in scenarios:
            if kind == DECODED:
                undefined |= order.can_start([item for item in items if item.position < position], base)
            elif kind == HANG:
                undefined |= order.can_start(items, base)
            else:
                no_retire = base | {position} | order.queue_successors(items, position)
                retires = kind == RETIRED and position == failing
                undefined |= order.unsettled(items, position, no_retire, retires)
        for item in items:
            if item.position in undefined and item.footprint is not None:
                for lo, hi in item.footprint.spm_write:
                    self.spm.undefine(lo, hi - lo)
                for lo, hi in item.footprint.mem_write:
                    self.mem.undefine(lo, hi - lo)

        outcomes = []
        for outcome, _, _ in scenarios:
            if outcome not in outcomes:
                outcomes.append(outcome)
        return outcomes

    def _ring_order_violation(self, job, position, desc, sems):
        message = f"job {job.job_id}: WAIT at position {position} needs sem {desc.sem} >= {desc.count}, earlier descriptors give {sems[desc.sem]}"
        self.warnings.append(message)
        if self.strict or not self.watchdog:
            raise RingOrderError(message)
        raise _Abort([Outcome(STATUS_ABORTED, ERR_WATCHDOG, 0)], False, position, HANG)

    # Registers

    def registers(self):
        """Register values the model can predict, by name."""
        return {
            "CONTROL": int(self.enable),
            "STATUS": int(not self.enable) | (int(self.halted) << 1),
            "HEAD": self.head,
            "TAIL": self.tail,
            "IRQ_STATUS": self.irq_status,
            "ERR_CODE": (self.err_log.code | (self.err_log.index << 8) | (1 << 31)) if self.err_log.valid else 0,
            "ERR_JOB": self.err_log.job_id,
            "ERR_ADDR_LO": self.err_log.fault_addr & 0xFFFFFFFF,
            "ERR_ADDR_HI": self.err_log.fault_addr >> 32,
            "JOBS_DONE": self.jobs_done,
            "JOBS_ABORTED": self.jobs_aborted,
            "DESC_RETIRED": self.desc_retired & 0xFFFFFFFF,
        }


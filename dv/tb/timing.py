"""Error timing helpers"""

import os
import time

from tb.clocking import resolvable
from tb.env import ERR_VALID, IRQ_ALL, TestFailure, dma_load, random_bytes

# Field offsets of dv_eng_done_t and dv_eng_cmd_t, least significant first
DONE_FLAGS_W = 4
DONE_ADDR_W = 64
DONE_CODE_W = 8
DONE_CODE_SHIFT = DONE_FLAGS_W + DONE_ADDR_W
DONE_ERROR_SHIFT = DONE_CODE_SHIFT + DONE_CODE_W
DONE_INDEX_SHIFT = DONE_ERROR_SHIFT + 1
CMD_INDEX_SHIFT = 32 + 512

JOB_ERROR = 1 << 1


def find_all(root, name, depth=4):
    """Every instance of a bound checker name below root."""
    found = []
    todo = [(root, 0)]
    while todo:
        handle, level = todo.pop()
        try:
            found.append(handle[name])
        except (AttributeError, KeyError, IndexError, TypeError):
            pass
        if level == depth:
            continue
        for child in handle:
            kind = type(child).__name__
            if kind == "HierarchyObject":
                todo.append((child, level + 1))
            elif kind == "HierarchyArrayObject":
                todo.extend((element, level + 1) for element in child)
    return found


def known(signal):
    value = signal.value
    return int(value) if resolvable(value) else 0


def issued(queue):
    """Descriptor index a command queue hands to its engine in this cycle, or None."""
    if int(queue.cmd_eng_cmd_valid.value) and int(queue.eng_cmd_cmd_ready.value):
        return int(queue.cmd_eng_cmd.value) >> CMD_INDEX_SHIFT & 0xFFFF
    return None


def retired(queue):
    """(index, code, error, fault address) of the retirement a queue takes in this cycle, or None."""
    if not int(queue.eng_cmd_done_valid.value):
        return None
    done = int(queue.eng_cmd_done.value)
    fault = done >> DONE_FLAGS_W & ((1 << DONE_ADDR_W) - 1)
    code = done >> DONE_CODE_SHIFT & 0xFF
    error = done >> DONE_ERROR_SHIFT & 1
    index = done >> DONE_INDEX_SHIFT & 0xFFFF
    return index, code, error, fault


class JobAreas:
    """Job numbers with their record slots, and fresh areas of system memory."""

    def __init__(self, env, model, ring, records, areas, area_bytes, rng=None):
        self.env = env
        self.model = model
        self.ring = ring
        self.rng = env.rng if rng is None else rng
        self.records = records
        self.areas_base = areas
        self.area_bytes = area_bytes
        self.job_id = 1
        self.areas = 0

    def next_job(self, records=None):
        job_id = self.job_id
        self.job_id += 1
        return job_id, (self.records if records is None else records) + 64 * job_id

    def area(self):
        base = self.areas_base + self.areas * self.area_bytes
        self.areas += 1
        return base

    def fill(self, addr, count):
        data = random_bytes(self.rng, count)
        self.env.load(self.model, addr, data)
        return data


def prefill_body(env, model, images, prefill):
    """Put each scratchpad image in system memory at prefill plus its address, and return the loads that bring them in."""
    body = []
    for spm_addr, data in images.items():
        env.load(model, prefill + spm_addr, data)
        body.append(dma_load(prefill + spm_addr, spm_addr, len(data)))
    return body


def forget_records(model):
    """Leave earlier records out of later image checks, since timing can choose among their allowed outcomes."""
    for result in model.results:
        if result.record_written:
            model.mem.undefine(result.record_addr, 64)


async def clear_reports(env, model):
    await env.write("ERR_CODE", ERR_VALID)
    await env.write("IRQ_STATUS", IRQ_ALL)
    model.err_log.valid = False
    model.irq_status = 0
    env.irq_seen = 0


async def clear_error_report(env, model, code):
    """Check the interrupt and the error log of an aborted job, then clear both."""
    problems = []
    if not env.irq_seen & JOB_ERROR and not await env.read("IRQ_STATUS") & JOB_ERROR:
        problems.append("no JOB_ERROR interrupt")
    err = await env.read("ERR_CODE")
    if not err & ERR_VALID or err & 0xFF != code:
        problems.append(f"ERR_CODE 0x{err:x}, expected code 0x{code:02x}")
    await clear_reports(env, model)
    return problems


def sweep_part():
    """(part, parts) from NPU_SWEEP_PART and NPU_SWEEP_PARTS, by default (0, 1).

    A sweep split into parts runs every parts-th of its cases in each part,
    starting from the part's own number, so that the parts run side by side
    and every case runs in exactly one of them.
    """
    part = int(os.environ.get("NPU_SWEEP_PART", 0))
    parts = int(os.environ.get("NPU_SWEEP_PARTS", 1))
    if parts < 1 or not 0 <= part < parts:
        raise TestFailure(f"sweep part {part} of {parts} does not exist")
    return part, parts


def missing_offsets(offsets, side):
    return [offset for offset in range(-side, side + 1) if offset not in offsets]


def raise_failures(failures):
    if failures:
        raise TestFailure(f"{len(failures)} failures: " + "; ".join(failures[:6]))


def finish(log, label, started, failures):
    """Log the run time of a test, then fail it on any failure."""
    log.info("%s done in %.0f s", label, time.monotonic() - started)
    raise_failures(failures)

"""Jobs, DMA, errors and ring handling of the model"""

import numpy as np
import pytest

from model import encode as enc
from model import errors as er
from model import npu as npu_model
from model.memory import RESP_DECERR, RESP_SLVERR

RING = 0x1000
SRC = 0x8000_0000
DST = 0x9000_0000


def make_npu(entries=64, training=False):
    model = npu_model.Npu(training=training)
    rng = np.random.default_rng(1)
    model.mem.write(SRC, rng.integers(0, 256, 1 << 16, dtype=np.uint8).tobytes())
    ring = enc.Ring(RING, entries)
    return model, ring


def run(model, ring):
    model.load_ring(ring)
    return model.run()


def reference_copy(memory, src, dst, rows, planes, nbytes, src_row, src_plane, dst_row, dst_plane):
    """Naive 3D copy over flat bytearrays, independent of the model's DMA."""
    for p in range(planes):
        for r in range(rows):
            s = src + p * src_plane + r * src_row
            d = dst + p * dst_plane + r * dst_row
            memory[d : d + nbytes] = memory[s : s + nbytes]


@pytest.mark.parametrize("seed", range(6))
def test_strided_load_store_round_trip(seed):
    rng = np.random.default_rng(seed)
    model, ring = make_npu()
    nbytes = int(rng.integers(1, 300))
    rows = int(rng.integers(1, 5))
    planes = int(rng.integers(1, 4))
    mem_row = nbytes + int(rng.integers(-nbytes // 2, 64))
    mem_plane = rows * max(mem_row, nbytes) + int(rng.integers(0, 100))
    spm_row = nbytes + int(rng.integers(0, 70))
    spm_plane = (rows - 1) * spm_row + nbytes + int(rng.integers(0, 50))
    spm_addr = int(rng.integers(0, 4096))
    src = SRC + int(rng.integers(0, 512))
    dst = DST + int(rng.integers(0, 512))
    load = enc.DmaLoad(mem_addr=src, spm_addr=spm_addr, bytes=nbytes, rows=rows, planes=planes, mem_row_stride=max(mem_row, 0),
                       mem_plane_stride=mem_plane, spm_row_stride=spm_row, spm_plane_stride=spm_plane, **enc.signal_fields(0))
    store = enc.DmaStore(mem_addr=dst, spm_addr=spm_addr, bytes=nbytes, rows=rows, planes=planes, mem_row_stride=spm_row,
                         mem_plane_stride=spm_plane, spm_row_stride=spm_row, spm_plane_stride=spm_plane)
    ring.add_job(3, [load, enc.Wait(target_queue=enc.QUEUE_DMA, sem=0, count=1), store], record_addr=0x3000)

    flat_size = 1 << 21
    flat = bytearray(flat_size)
    flat[0 : 1 << 16] = model.mem.read(SRC, 1 << 16)
    reference_copy(flat, src - SRC, (1 << 20) + spm_addr, rows, planes, nbytes, load.mem_row_stride, mem_plane, spm_row, spm_plane)
    reference_copy(flat, (1 << 20) + spm_addr, (1 << 20) + (1 << 19) + dst - DST, rows, planes, nbytes, spm_row, spm_plane, spm_row, spm_plane)

    (result,) = run(model, ring)
    assert result.status == er.STATUS_OK
    span = (planes - 1) * spm_plane + (rows - 1) * spm_row + nbytes
    got = model.mem.read(dst, span)
    defined = model.mem.defined_mask(dst, span)
    want = flat[(1 << 20) + (1 << 19) + dst - DST :][:span]
    assert defined.all()
    assert got == bytes(want)
    assert result.record_matches(model.mem.read(0x3000, 64))
    assert model.head == ring.tail % ring.entries


def test_record_layout_and_irq():
    model, ring = make_npu()
    ring.add_job(0xABCD, [enc.DmaLoad(mem_addr=SRC, bytes=64)], record_addr=0x2040, irq=1)
    (result,) = run(model, ring)
    assert model.registers()["DESC_RETIRED"] == 3
    record = model.mem.read(0x2040, 64)
    assert record == (0xABCD).to_bytes(4, "little") + bytes(60)
    assert model.irq_status == npu_model.IRQ_JOB_DONE
    assert model.jobs_done == 1 and model.jobs_aborted == 0


def test_destination_overlap_is_illegal():
    model, ring = make_npu()
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=64, rows=2, spm_row_stride=32, mem_row_stride=64)], record_addr=0x3000)
    ring.add_job(2, [enc.DmaLoad(mem_addr=SRC, bytes=64, rows=2, spm_row_stride=64, mem_row_stride=0)], record_addr=0x3040)
    ring.add_job(3, [enc.DmaStore(mem_addr=DST, bytes=16, rows=2, planes=2, mem_row_stride=16, mem_plane_stride=31)], record_addr=0x3080)
    first, second, third = run(model, ring)
    assert (first.status, first.error, first.index) == (er.STATUS_ABORTED, er.ERR_FIELD, 1)
    # overlapping source rows are legal
    assert second.status == er.STATUS_OK
    assert (third.error, third.index) == (er.ERR_FIELD, 1)
    assert model.irq_status & npu_model.IRQ_JOB_ERROR


def test_scratchpad_end_is_illegal():
    model, ring = make_npu()
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, spm_addr=(1 << 20) - 10, bytes=11)], record_addr=0x3000)
    ring.add_job(2, [enc.DmaLoad(mem_addr=SRC, spm_addr=(1 << 20) - 10, bytes=10)], record_addr=0x3040)
    first, second = run(model, ring)
    assert first.error == er.ERR_FIELD and second.status == er.STATUS_OK


def test_reserved_fields():
    model, ring = make_npu()
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=4, reserved_w1=1)], record_addr=0x3000)
    ring.add_job(2, [enc.DmaLoad(mem_addr=SRC, bytes=4, irq=1)], record_addr=0x3040)
    ring.add_job(3, [enc.Wait(signal_en=1)], record_addr=0x3080)
    ring.add_job(4, [enc.Wait(target_queue=3)], record_addr=0x30C0)
    results = run(model, ring)
    assert [(r.error, r.index) for r in results] == [(er.ERR_RESERVED, 1)] * 3 + [(er.ERR_FIELD, 1)]


@pytest.mark.parametrize("resp, code", [(RESP_SLVERR, er.ERR_DMA_RD_SLVERR), (RESP_DECERR, er.ERR_DMA_RD_DECERR)])
def test_read_error_mid_job_then_next_job(resp, code):
    model, ring = make_npu()
    model.mem.add_error(SRC + 5000, SRC + 5001, resp)
    good = enc.DmaLoad(mem_addr=SRC, spm_addr=0x100, bytes=256, **enc.signal_fields(2))
    bad = enc.DmaLoad(mem_addr=SRC + 100, spm_addr=0x1000, bytes=8192)
    ring.add_job(1, [good, bad, enc.Wait(target_queue=0, sem=2, count=1)], record_addr=0x3000)
    ring.add_job(2, [enc.DmaLoad(mem_addr=SRC, spm_addr=0x8000, bytes=100), enc.DmaStore(mem_addr=DST, spm_addr=0x8000, bytes=100)],
                 record_addr=0x3040, irq=1)
    first, second = run(model, ring)
    # the burst that holds byte SRC+5000 starts at the 4 KiB boundary SRC+4096
    assert (first.status, first.error, first.index, first.fault_addr) == (er.STATUS_ABORTED, code, 2, SRC + 4096)
    assert first.record_matches(model.mem.read(0x3000, 64))
    assert second.status == er.STATUS_OK
    assert model.mem.read(DST, 100) == model.mem.read(SRC, 100)
    # the earlier load of the DMA queue completes, and the failing one is undefined
    assert model.spm.defined[0x100:0x200].all()
    assert model.spm.read(0x100, 256) == model.mem.read(SRC, 256)
    assert not model.spm.defined[0x1000:0x3000].any()
    assert model.irq_status == npu_model.IRQ_JOB_ERROR | npu_model.IRQ_JOB_DONE
    assert model.err_log.code == code and model.err_log.job_id == 1 and model.err_log.index == 2
    assert model.head == ring.tail % ring.entries


def test_store_error_reports_write_code():
    model, ring = make_npu()
    model.mem.add_error(DST + 64, DST + 128, RESP_DECERR, on_read=False)
    ring.add_job(1, [enc.DmaStore(mem_addr=DST, bytes=256)], record_addr=0x3000)
    (result,) = run(model, ring)
    assert (result.error, result.fault_addr) == (er.ERR_DMA_WR_DECERR, DST)
    assert not model.mem.defined_mask(DST, 256).any()


def test_later_dma_fault_is_no_alternative():
    model, ring = make_npu()
    model.mem.add_error(SRC, SRC + 1)
    model.mem.add_error(SRC + 0x8000, SRC + 0x8001)
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=64), enc.DmaLoad(mem_addr=SRC + 0x8000, bytes=64, spm_addr=64)], record_addr=0x3000)
    (result,) = run(model, ring)
    # the DMA reports done in order, so the earlier descriptor's error is always first
    assert [(o.index, o.fault_addr) for o in result.outcomes()] == [(1, SRC)]
    assert result.record_matches(npu_model._record(1, er.STATUS_ABORTED, er.ERR_DMA_RD_SLVERR, 1, SRC, 0))
    assert not result.record_matches(npu_model._record(1, er.STATUS_ABORTED, er.ERR_DMA_RD_SLVERR, 2, SRC + 0x8000, 0))


def test_malformed_job_halts_without_record():
    model, ring = make_npu(entries=8)
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3010)
    results = run(model, ring)
    assert results[0].error == er.ERR_ALIGN and results[0].halted and not results[0].record_written
    assert model.head == 0 and model.halted and not model.enable
    assert model.irq_status == npu_model.IRQ_RING_HALT
    assert model.mem.read(0x3000, 64) == bytes(64)


@pytest.mark.parametrize("length", [0, 1, 8, 9])
def test_bad_job_length_halts(length):
    model, ring = make_npu(entries=8)
    ring.add_job(1, [], record_addr=0x3000, length=length)
    (result,) = run(model, ring)
    assert result.error == er.ERR_JOB_LENGTH and result.halted


def test_first_descriptor_not_job_halts():
    model, ring = make_npu(entries=8)
    ring.push(enc.Signal())
    (result,) = run(model, ring)
    assert result.error == er.ERR_OPCODE and result.halted


def test_missing_signal_aborts_then_halts():
    model, ring = make_npu(entries=16)
    ring.add_job(5, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3000, signal=False)
    ring.add_job(6, [], record_addr=0x3040)
    (result,) = run(model, ring)
    assert (result.status, result.error, result.index) == (er.STATUS_ABORTED, er.ERR_JOB_NO_SIGNAL, 1)
    assert result.record_matches(model.mem.read(0x3000, 64))
    assert model.head == 0 and model.halted


def test_signal_or_job_out_of_place():
    model, ring = make_npu()
    ring.add_job(1, [enc.Signal()], record_addr=0x3000)
    ring.add_job(2, [enc.Job(length=2)], record_addr=0x3040)
    results = run(model, ring)
    assert [(r.error, r.index) for r in results] == [(er.ERR_PLACEMENT, 1), (er.ERR_PLACEMENT, 1)]


def test_unknown_opcode():
    model, ring = make_npu()
    ring.add_job(1, [enc.raw(bytes([0x12]) + bytes(63))], record_addr=0x3000)
    (result,) = run(model, ring)
    assert (result.error, result.index) == (er.ERR_OPCODE, 1)


def test_fetch_error_mid_job():
    model, ring = make_npu(entries=16)
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3000)
    ring.add_job(2, [enc.DmaLoad(mem_addr=SRC, bytes=4), enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3040)
    model.mem.add_error(RING + 64 * 5, RING + 64 * 6, RESP_SLVERR)
    first, second = run(model, ring)
    assert first.status == er.STATUS_OK
    assert (second.status, second.error, second.index, second.fault_addr) == (er.STATUS_FETCH_ERROR, er.ERR_FETCH_SLVERR, 2, RING + 64 * 5)
    assert second.halted and model.head == 3
    assert model.irq_status == npu_model.IRQ_JOB_ERROR | npu_model.IRQ_RING_HALT


def test_fetch_error_on_job_writes_no_record():
    model, ring = make_npu(entries=16)
    ring.add_job(1, [], record_addr=0x3000)
    model.mem.add_error(RING, RING + 64, RESP_DECERR)
    (result,) = run(model, ring)
    assert result.error == er.ERR_FETCH_DECERR and not result.record_written and model.halted


def test_record_write_error_is_logged_and_ring_continues():
    model, ring = make_npu()
    model.mem.add_error(0x3000, 0x3040, RESP_SLVERR, on_read=False)
    ring.add_job(1, [], record_addr=0x3000)
    ring.add_job(2, [], record_addr=0x3040)
    first, second = run(model, ring)
    assert first.record_error == er.ERR_RECORD_SLVERR and second.status == er.STATUS_OK
    assert model.irq_status & npu_model.IRQ_RECORD_ERROR
    assert model.err_log.code == er.ERR_RECORD_SLVERR
    assert (model.err_log.index, model.err_log.job_id, model.err_log.fault_addr) == (0, 1, 0x3000)
    assert model.jobs_done == 2 and model.registers()["DESC_RETIRED"] == 4
    assert not model.halted and model.head == ring.tail


def test_wait_that_nothing_earlier_satisfies():
    model, ring = make_npu()
    ring.add_job(1, [enc.Wait(target_queue=1, sem=3, count=1), enc.DmaLoad(mem_addr=SRC, bytes=4, **enc.signal_fields(3))], record_addr=0x3000)
    model.load_ring(ring)
    with pytest.raises(er.RingOrderError):
        model.run()


def test_wait_count_uses_earlier_signals_only_once():
    model, ring = make_npu()
    body = [
        enc.DmaLoad(mem_addr=SRC, bytes=4, **enc.signal_fields(1)),
        enc.Wait(target_queue=1, sem=1, count=1),
        enc.Wait(target_queue=2, sem=1, count=1),
    ]
    ring.add_job(1, body, record_addr=0x3000)
    model.load_ring(ring)
    with pytest.raises(er.RingOrderError):
        model.run()


def test_semaphores_clear_between_jobs():
    model, ring = make_npu()
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=4, **enc.signal_fields(1))], record_addr=0x3000)
    ring.add_job(2, [enc.Wait(target_queue=0, sem=1, count=1)], record_addr=0x3040)
    model.load_ring(ring)
    with pytest.raises(er.RingOrderError):
        model.run()


def test_semaphore_overflow():
    model, ring = make_npu(entries=512)
    body = [enc.DmaLoad(mem_addr=SRC, bytes=1, **enc.signal_fields(7)) for _ in range(256)]
    ring.add_job(1, body, record_addr=0x3000)
    (result,) = run(model, ring)
    # a semaphore overflow reports index 0, in the record and in the log
    assert (result.error, result.index) == (er.ERR_SEM_OVERFLOW, 0)
    assert model.err_log.index == 0 and model.registers()["DESC_RETIRED"] == 0


def test_aborted_job_adds_no_retired_descriptors():
    model, ring = make_npu(entries=32)
    model.mem.add_error(SRC + 0x2000, SRC + 0x2040, RESP_DECERR)
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, spm_addr=0x100, bytes=64), enc.DmaLoad(mem_addr=SRC, spm_addr=0x200, bytes=64)],
                 record_addr=0x3000)
    body = [
        enc.DmaLoad(mem_addr=SRC, spm_addr=0x300, bytes=64, **enc.signal_fields(1)),
        enc.Wait(target_queue=enc.QUEUE_VQ, sem=1, count=1),
        enc.DmaLoad(mem_addr=SRC + 0x2000, spm_addr=0x400, bytes=64),
    ]
    ring.add_job(2, body, record_addr=0x3040)
    ring.add_job(3, [enc.DmaLoad(mem_addr=SRC, spm_addr=0x500, bytes=64), enc.DmaStore(mem_addr=DST, spm_addr=0x500, bytes=64)],
                 record_addr=0x3080)
    first, second, third = run(model, ring)
    assert (first.status, second.error, third.status) == (er.STATUS_OK, er.ERR_DMA_RD_DECERR, er.STATUS_OK)

    # Count jobs 1 and 3 only, although the first load of job 2 retired
    assert model.registers()["DESC_RETIRED"] == 8
    assert (model.jobs_done, model.jobs_aborted) == (2, 1)


def test_retired_descriptors_across_aborts_and_halts():
    model = npu_model.Npu(strict=False)
    model.watchdog = 500
    ring = enc.Ring(RING, 32)
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3000)
    ring.add_job(2, [enc.Wait(target_queue=enc.QUEUE_DMA, sem=4, count=1), enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3040)
    ring.add_job(3, [enc.DmaLoad(mem_addr=SRC, bytes=4), enc.raw(bytes([0x12]) + bytes(63))], record_addr=0x3080)
    ring.add_job(4, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x30C0, signal=False)
    results = run(model, ring)
    assert [r.error for r in results] == [0, er.ERR_WATCHDOG, er.ERR_OPCODE, er.ERR_JOB_NO_SIGNAL]
    assert model.halted and model.registers()["DESC_RETIRED"] == 3

    # Restart after the halted job with a clean job and one whose JOB fetch fails
    model.head, model.halted, model.enable = ring.tail % ring.entries, False, True
    ring.add_job(5, [enc.DmaLoad(mem_addr=SRC, bytes=4), enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3100)
    ring.add_job(6, [], record_addr=0x3140)
    model.mem.add_error(RING + 64 * (ring.tail - 2), RING + 64 * (ring.tail - 1), RESP_SLVERR)
    ring.write_to(model.mem)
    model.tail = ring.tail % ring.entries
    fifth, sixth = model.run()
    assert fifth.status == er.STATUS_OK and not sixth.record_written and model.halted
    assert model.registers()["DESC_RETIRED"] == 3 + 4
    assert (model.jobs_done, model.jobs_aborted) == (2, 3)


def test_job_waits_for_tail():
    model, ring = make_npu()
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3000)
    model.load_ring(ring)
    model.tail = 2
    assert model.run() == []
    model.tail = 3
    assert model.run()[0].status == er.STATUS_OK


def test_ring_wrap():
    model, ring = make_npu(entries=8)
    ring.head = ring.tail = 6
    ring.add_job(9, [enc.DmaLoad(mem_addr=SRC, bytes=4)], record_addr=0x3000)
    (result,) = run(model, ring)
    assert result.status == er.STATUS_OK and model.head == 1


def test_store_of_unwritten_scratchpad_is_undefined():
    model, ring = make_npu()
    ring.add_job(1, [enc.DmaLoad(mem_addr=SRC, spm_addr=0, bytes=16, **enc.signal_fields(0)),
                     enc.Wait(target_queue=0, sem=0, count=1),
                     enc.DmaStore(mem_addr=DST, spm_addr=0, bytes=48)], record_addr=0x3000)
    run(model, ring)
    defined = model.mem.defined_mask(DST, 48)
    assert defined[:16].all() and not defined[16:].any()


def test_record_flags_compared_for_status_ok_only():
    result = npu_model.JobResult(0, 9, 3, 0x3000, flags=0b0010)
    assert result.record_matches(npu_model._record(9, 0, 0, 0, 0, 0b0010))
    assert not result.record_matches(npu_model._record(9, 0, 0, 0, 0, 0b0011))
    aborted = npu_model.JobResult(0, 9, 3, 0x3000, status=er.STATUS_ABORTED, error=er.ERR_FIELD, index=1)
    assert aborted.record_matches(npu_model._record(9, er.STATUS_ABORTED, er.ERR_FIELD, 1, 0, 0b1111))
    assert not aborted.record_matches(npu_model._record(9, er.STATUS_ABORTED, er.ERR_FIELD, 2, 0, 0))


@pytest.mark.parametrize(
    "fields, error",
    [
        (dict(reserved=1, record_addr=0x3010, length=1), er.ERR_RESERVED),
        (dict(signal_en=1, record_addr=0x3010), er.ERR_RESERVED),
        (dict(irq=1, length=0), er.ERR_RESERVED),
        (dict(record_addr=0x3020, length=1), er.ERR_ALIGN),
        (dict(record_addr=0x3000, length=8), er.ERR_JOB_LENGTH),
    ],
)
def test_job_checks_report_the_first_failing_rule(fields, error):
    model, ring = make_npu(entries=8)
    job = dict(job_id=0x77, length=3, record_addr=0x3000)
    job.update(fields)
    ring.push(enc.Job(**job))
    ring.push(enc.DmaLoad(mem_addr=SRC, bytes=4))
    ring.push(enc.Signal())
    (result,) = run(model, ring)
    assert result.outcomes() == [npu_model.Outcome(er.STATUS_ABORTED, error, 0)]
    assert model.err_log.code == error and model.err_log.job_id == 0x77 and model.err_log.index == 0
    assert model.registers()["ERR_JOB"] == 0x77 and model.head == 0


def test_watchdog_abort_reports_index_zero():
    # nothing signals semaphore 5, so the array queue hangs
    model = npu_model.Npu(strict=False)
    model.watchdog = 1000
    ring = enc.Ring(RING, 16)
    body = [
        enc.DmaLoad(mem_addr=SRC, spm_addr=0x100, bytes=64),
        enc.Wait(target_queue=enc.QUEUE_ARRAY, sem=5, count=1),
        enc.DmaLoad(mem_addr=SRC, spm_addr=0x200, bytes=64),
        enc.Vec(ops=enc.VEC_RELU, rows=1, cols=8, src_addr=0, dst_addr=0x400, src_pitch=32, dst_pitch=32),
    ]
    ring.add_job(4, body, record_addr=0x3000)
    ring.add_job(5, [enc.DmaLoad(mem_addr=SRC, spm_addr=0x800, bytes=64)], record_addr=0x3040)
    first, second = run(model, ring)
    assert first.outcomes() == [npu_model.Outcome(er.STATUS_ABORTED, er.ERR_WATCHDOG, 0)]
    assert first.record_matches(model.mem.read(0x3000, 64)) and model.warnings
    assert model.err_log.code == er.ERR_WATCHDOG and model.err_log.index == 0
    # every descriptor that the dispatcher could place may have run
    for addr in (0x100, 0x200, 0x400):
        assert not model.spm.defined[addr : addr + 32].any()
    assert second.status == er.STATUS_OK and model.head == ring.tail % ring.entries

"""Sparse top-level rings on the model alone, with every float64 and onnxruntime check"""

import time
from dataclasses import replace

import numpy as np
import pytest

from model import encode as enc
from model.npu import Npu
from tb.random_jobs import Features, JobGenerator
from tests.softmax.smx_jobs import Host, run_on_model

import sparse_cases as cases

REDUCED_SPM = 4 * 256 * 32


def model_host(training=False):
    return Host.for_model(Npu(training=training, spm_bytes=REDUCED_SPM, rows=4, cols=2))


def run_scenario(scenario, label):
    started = time.monotonic()
    results = run_on_model(scenario)
    failures = scenario.judge(results) + scenario.unjudged()
    print(f"{label}: {len(results)} jobs on the model in {time.monotonic() - started:.1f} s, {len(failures)} failures")
    assert not failures, "; ".join(failures[:8])
    return results


@pytest.mark.parametrize("part", ["fp8", "rest"])
def test_format_pairs(part):
    """Every format pair with 2:4 B at K = 70 and 1,000 (whole and split with acc=load), to the bound and target 2."""
    pairs = [pair for pair in cases.PAIRS if (pair[0] in (cases.FMT_E5M2, cases.FMT_E4M3)) == (part == "fp8")]
    scenario, targets = cases.format_pairs(model_host(), np.random.default_rng(501 if part == "fp8" else 502), pairs)
    run_scenario(scenario, f"format pairs, {part}")
    runs = [check.__self__ for expectation in scenario.expectations for check in expectation.checks if hasattr(check, "__self__")]
    gemms = [run for run in runs if isinstance(run, cases.GemmRun)]
    assert all(run.checked == np.prod(run.shape) for run in gemms), "an output of a clean GEMM was left out of the bound"
    for target in targets:
        print(f"{target.label}: ratio {target.ratio:.3g}")
    print(f"{len(gemms)} GEMMs, {sum(run.checked for run in gemms)} outputs within the bound, largest error "
          f"{max(run.largest for run in gemms):.3f} of it")
    assert len(targets) == len(pairs)


def test_dense_against_sparse():
    """Sparse and dense GEMMs on the decompressed B give the same bytes, with NaN and Inf elements and NaN scales."""
    scenario, specials, equal = cases.dense_against_sparse(model_host(), np.random.default_rng(503))
    run_scenario(scenario, "sparse against dense")
    for run, nans, infs in specials:
        print(f"{run.label}: {int(nans.sum())} NaN and {int(infs.sum())} infinite outputs, {run.checked} finite within the bound")
        assert nans.any()
    for run, count in equal:
        print(f"{run.label}: {run.checked} outputs within the bound over the stored products")
        assert count > 0 and run.checked == np.prod(run.shape)
    selected = sum(int(infs.any()) for _, _, infs in specials)
    assert selected, "no Inf reached an output through a selected position"


def test_sparse_conv():
    """Sparse CONVs against onnxruntime on the decompressed weights and bit for bit against the dense CONV."""
    scenario, runs = cases.sparse_conv(model_host(), np.random.default_rng(504))
    run_scenario(scenario, "sparse CONV")
    for run in runs:
        print(f"{run.label}: {run.checked} outputs within the bound around onnxruntime")


def test_mixed_modes():
    """Dense GEMM, sparse GEMM, sparse CONV and DWCONV back to back in each job."""
    scenario, runs = cases.mixed_modes(model_host(), np.random.default_rng(505), jobs=3)
    run_scenario(scenario, "modes back to back")
    print(f"{len(runs)} results checked: " + "; ".join(run.label for run in runs))


@pytest.mark.parametrize("training", [False, True], ids=["inference", "training"])
def test_rejects(training):
    """Every illegal sparse field gives its code at index 2, each followed by a clean job, and the legal corners run."""
    host = model_host(training)
    scenario, rejected, corners = cases.rejects(host, np.random.default_rng(506 + training))
    results = run_scenario(scenario, f"rejects, {'training' if training else 'inference'} build")
    print(f"{len(rejected)} illegal descriptors refused, {len(corners)} legal corners run")
    assert results[-1].status == 0
    registers = host.model.registers()
    print(f"JOBS_DONE {registers['JOBS_DONE']} JOBS_ABORTED {registers['JOBS_ABORTED']} ERR_CODE 0x{registers['ERR_CODE']:x}")
    assert registers["JOBS_ABORTED"] == len(rejected)
    assert registers["ERR_CODE"] == 1 << 31 | 2 << 8 | rejected[0][2], "the error log does not hold the first refusal"


def test_aborted():
    """A sparse GEMM job aborted by a read error of a load in the same job, then clean jobs."""
    run_scenario(cases.aborted(model_host(), np.random.default_rng(507)), "read error beside a sparse GEMM")


def test_index_reload():
    """A load into an index range ordered by a semaphore before the sparse GEMM that reads it."""
    scenario, runs, idx_addr = cases.index_reload(model_host(), np.random.default_rng(508))
    results = run_scenario(scenario, "index load behind a semaphore")
    first, second = (run.read(scenario.host.read) for run in runs)
    print(f"index range at 0x{idx_addr:x}, results of the two jobs differ in {int((first != second).sum())} outputs")
    assert (first != second).any(), "the two index tensors give the same results, so the ordering is not observable"
    assert all(result.status == 0 for result in results)


def corrupt(host, addr, mask):
    """Flip bits of one byte in the model's memory."""
    data = bytearray(host.read(addr, 1))
    host.model.mem.write(addr, bytes([data[0] ^ mask]))


def test_checks_catch_faults():
    """Each check fails on a corrupted result, so that none of them passes by construction."""
    rng = np.random.default_rng(509)
    host = model_host()
    scenario = cases.Scenario(host, rng)
    runs, target = cases.add_pair_job(scenario, (cases.FMT_E4M3, cases.FMT_E2M3), split=False)
    special, _, _ = cases.add_special_job(scenario, cases.SPECIAL_CASES[0])
    equal, _ = cases.add_equal_index_job(scenario, (cases.FMT_E4M3, cases.FMT_E4M3), 100)
    conv_runs = cases.add_conv_job(scenario, cases.CONV_CASES[1])
    run_scenario(scenario, "fault checks")
    pair_checks = scenario.expectations[0].checks
    special_checks = scenario.expectations[1].checks
    conv_checks = scenario.expectations[3].checks

    # Flip the low exponent bit of one output of each result, then check the matching checks fail
    first_finite = lambda result: np.argwhere(np.isfinite(result) & (result != 0))[0]
    targets = [("GEMM bound and target 2", runs[1], pair_checks), ("equal-index bound", equal, [equal.check]),
               ("sparse CONV against onnxruntime", conv_runs[0], conv_checks), ("sparse against dense bytes", special, special_checks[:1])]
    for label, run, checks in targets:
        result = run.read(host.read)
        where = first_finite(result)
        offset = int(where[-2]) * run.pitch + 4 * int(where[-1]) if result.ndim == 2 else \
            (int(where[0]) * run.case.out_size[1] + int(where[1])) * run.pitch + 4 * int(where[2])
        corrupt(host, run.addr + offset + 2, 0x80)
        failures = [failure for check in checks for failure in check(host.read)]
        corrupt(host, run.addr + offset + 2, 0x80)
        assert failures, f"{label}: a corrupted output passes"
        if run is runs[1]:
            assert any("target 2" in failure for failure in failures), "target 2 passes with a corrupted output"
        print(f"{label}: caught ({'; '.join(failure[:100] for failure in failures)})")

    # Turn an expected NaN into a number
    nan_at = np.argwhere(special.nan_outputs)[0]
    offset = int(nan_at[0]) * special.pitch + 4 * int(nan_at[1])
    saved = host.read(special.addr + offset, 4)
    host.model.mem.write(special.addr + offset, np.float32(1.0).tobytes())
    assert special.check(host.read), "a number where NaN is expected passes"
    host.model.mem.write(special.addr + offset, bytes(saved))
    assert not special.check(host.read)


class GeneratorHost:
    """What the random job generator needs of the environment, on the model alone."""

    def __init__(self, training, seed):
        self.rows, self.cols, self.spm_bytes, self.training, self.seed = 4, 2, REDUCED_SPM, int(training), seed

    def load(self, model, addr, data):
        model.mem.write(addr, bytes(data))

    def add_error(self, model, lo, hi, resp, on_read=True, on_write=True):
        model.mem.add_error(lo, hi, resp, on_read, on_write)


def random_bodies(seed, features, rounds=2, jobs=8):
    """Job bodies as test_top_random draws them, with the model's results of each round."""
    rng = np.random.default_rng(seed)
    host = GeneratorHost(features.training, seed)
    bodies, results, notes = [], [], []
    for number in range(rounds):
        model = Npu(training=features.training, spm_bytes=REDUCED_SPM, strict=False, rows=4, cols=2)
        model.watchdog = 10_000
        generator = JobGenerator(host, model, rng, features, 0x8000_0000 + number * 0x1000_0000, 0x9000_0000 + number * 0x1000_0000)
        ring = enc.Ring(0x0010_0000, 1024)
        for job_id in range(1, jobs + 1):
            body, job_notes, _ = generator.job(job_id, 0x2_0000 + 64 * job_id)
            ring.add_job(job_id, body, 0x2_0000 + 64 * job_id, seed=int(rng.integers(0, 1 << 32)), irq=int(rng.random() < 0.5))
            bodies.append([desc.pack() for desc in body])
            notes.append(job_notes)
        model.load_ring(ring)
        results += model.run()
    return bodies, results, notes


def is_subsequence(short, long):
    rest = iter(long)
    return all(any(item == other for other in rest) for item in short)


def sparse_descriptors(body):
    return sum(1 for desc in body if desc[0] in (enc.OP_GEMM, enc.OP_CONV) and int.from_bytes(desc[4:8], "little") >> 10 & 1)


@pytest.mark.parametrize("seed,training,softmax", [(201, False, True), (202, False, False), (211, True, True), (212, True, True)])
def test_random_sparse_tasks(seed, training, softmax):
    """Sparse tasks only add descriptors to the random jobs, the option is off by default, and the model runs every job."""
    plain_features = Features(training=training, transpose=training, conv_out_mem=training, softmax=softmax)
    assert not plain_features.sparse
    plain, _, _ = random_bodies(seed, plain_features)
    added, results, notes = random_bodies(seed, replace(plain_features, sparse=True))
    assert all(is_subsequence(old, new) for old, new in zip(plain, added)), "a sparse task changed the other descriptors of a job"
    holds = [sparse_descriptors(new) > 0 for new in added]
    done = sum(result.status == 0 for result in results)
    sparse_done = sum(result.status == 0 and hold for result, hold in zip(results, holds))
    print(f"seed {seed}: {sum(holds)} of {len(added)} jobs hold a sparse GEMM or CONV, "
          f"{sum(len(new) - len(old) for old, new in zip(plain, added))} descriptors added, {done} jobs OK on the model, "
          f"{sparse_done} of them with sparse work")
    for job_notes in notes:
        print("  " + "; ".join(note for note in job_notes if note.startswith("sparse")) or "  (no sparse task)")
    assert sparse_done, "no job with a sparse task ran clean"
    assert len(results) == len(added)


def test_index_footprints():
    """The GEMMs ahead of and behind a sparse GEMM write its index range, and the results follow ring order."""
    scenario, report = cases.index_footprints(model_host(), np.random.default_rng(510))
    run_scenario(scenario, "index range between GEMMs")
    print(f"sparse GEMM on FP32 results as index words: {report['checked']} outputs within the bound, "
          f"{report['equal_groups']} groups with equal indices")

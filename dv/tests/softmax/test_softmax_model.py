"""Softmax test rings on the model alone, with every float64 check"""

import time

import numpy as np
import pytest

from model import encode as enc
from model.npu import Npu
from tb.random_jobs import Features, JobGenerator

import smx_cases
from smx_jobs import Host, run_on_model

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


def report_runs(scenario):
    runs = [check.__self__ for expectation in scenario.expectations for check in expectation.checks]
    print(f"{sum(run.outputs_checked for run in runs)} outputs within the limit, largest relative error "
          f"{max(run.largest_error for run in runs):.2e}; {sum(run.tiny_checked for run in runs)} results below 2^-126, largest error "
          f"{max(run.tiny_worst for run in runs) / 2.0**-149:.3f} x 2^-149 against the limit of 2^-142")


@pytest.mark.parametrize("part", ["short", "long"])
def test_single_rows(part):
    scenario = smx_cases.single_rows(model_host(), np.random.default_rng(11 if part == "short" else 12), part)
    run_scenario(scenario, f"single rows, {part}")
    report_runs(scenario)


def test_subnormal_band():
    """Results from 2^-130 to 2^-126 against the absolute limit of 2^-142."""
    scenario = smx_cases.subnormal_band(model_host(), np.random.default_rng(13))
    run_scenario(scenario, "results below 2^-126")
    report_runs(scenario)


@pytest.mark.parametrize("part", ["open", "masked"])
def test_attention(part):
    scenario, jobs = smx_cases.attention(model_host(), np.random.default_rng(21), part)
    run_scenario(scenario, f"attention, {part}")
    for job in jobs:
        print(f"{job.label}: error at most {job.largest:.3f} of the bound, {job.empty_rows} fully masked rows")


def test_specials():
    run_scenario(smx_cases.specials(model_host(), np.random.default_rng(31)), "specials")


def test_many_rows():
    scenario = smx_cases.many_rows(model_host(), np.random.default_rng(14))
    run_scenario(scenario, "many short rows")
    report_runs(scenario)


def test_aborted():
    """The job with the failing load aborts with its error and index, and the jobs after it pass their checks."""
    run_scenario(smx_cases.aborted(model_host(), np.random.default_rng(35)), "read error in mid-SOFTMAX")


def test_chain():
    run_scenario(smx_cases.chain(model_host(), np.random.default_rng(32), count=3), "chains")


def test_rejects():
    run_scenario(smx_cases.rejects(model_host(), np.random.default_rng(33)), "rejects")


def test_stochastic():
    run_scenario(smx_cases.stochastic(model_host(training=True), np.random.default_rng(34)), "stochastic rounding")


def corrupt(host, addr, mask):
    """Flip bits of one byte in the model's memory."""
    data = bytearray(host.read(addr, 1))
    host.model.mem.write(addr, bytes([data[0] ^ mask]))


def test_checks_catch_faults():
    """Each float64 check fails on a corrupted result, so that none of them passes by construction."""
    rng = np.random.default_rng(41)
    host = model_host()
    scenario = smx_cases.Scenario(host, rng)
    builder = scenario.builder()
    fp32 = builder.softmax("FP32", rng.normal(0, 3, (3, 40)).astype(np.float32), 0.5)
    mx = builder.softmax("E4M3", rng.normal(0, 3, (3, 40)).astype(np.float32), 0.5, fmt=2, norm=0)
    scenario.add_builder("faults", builder)
    run_on_model(scenario)
    assert not scenario.judge(scenario.host.model.results)

    # Corrupt a result's low significand byte, an element, a scale and each statistic in turn
    cases = [("FP32 result", fp32, fp32.result_addr + 4 * 7 + 1, 0x10), ("E4M3 element", mx, mx.result_addr + 9, 0x01),
             ("E4M3 scale", mx, mx.scale_result_addr + 1, 0x01)]
    vector = smx_cases.stats_vector_bytes(3)
    cases += [(f"statistic {k}", fp32, fp32.stats_result_addr + k * vector + 4 + 2, 0x01) for k in range(4)]
    for label, run, addr, mask in cases:
        corrupt(host, addr, mask)
        failures = run.check(host.read)
        corrupt(host, addr, mask)
        assert failures, f"{label}: a corrupted byte passes the checks"
        print(f"{label}: caught ({failures[0][:100]})")

    # Corrupt one output of an attention job
    scenario, jobs = smx_cases.attention(host, rng, "open")
    job = jobs[0]
    run_on_model(scenario)
    assert not job.check(host.read)
    corrupt(host, job.o_mem + 4 * 5 + 3, 0x01)
    assert job.check(host.read), "a corrupted O passes the attention bound"


@pytest.mark.parametrize("part", ["init", "continue", "short", "vec"])
def test_rate_ring(part):
    """The rate test's rings run on the model with status OK."""
    from test_softmax_rate import rate_job

    host = Host.for_model(Npu(spm_bytes=512 * 1024, rows=4, cols=2))
    scenario, labels = rate_job(host, np.random.default_rng(9), part)
    run_scenario(scenario, f"{part} rate ring of {len(labels)} VQ descriptors")


class GeneratorHost:
    """What the random job generator needs of the environment, on the model alone."""

    def __init__(self, training, seed):
        self.rows, self.cols, self.spm_bytes, self.training, self.seed = 4, 2, REDUCED_SPM, int(training), seed

    def load(self, model, addr, data):
        model.mem.write(addr, bytes(data))

    def add_error(self, model, lo, hi, resp, on_read=True, on_write=True):
        model.mem.add_error(lo, hi, resp, on_read, on_write)


def random_bodies(seed, training, softmax, rounds=2, jobs=8):
    """Job bodies as test_top_random draws them, with the model's results of each round."""
    rng = np.random.default_rng(seed)
    host = GeneratorHost(training, seed)
    bodies, results = [], []
    for number in range(rounds):
        model = Npu(training=training, spm_bytes=REDUCED_SPM, strict=False, rows=4, cols=2)
        model.watchdog = 10_000
        generator = JobGenerator(host, model, rng, Features(training=training, softmax=softmax), 0x8000_0000 + number * 0x1000_0000,
                                 0x9000_0000 + number * 0x1000_0000)
        ring = enc.Ring(0x0010_0000, 1024)
        for job_id in range(1, jobs + 1):
            body, _, _ = generator.job(job_id, 0x2_0000 + 64 * job_id)
            ring.add_job(job_id, body, 0x2_0000 + 64 * job_id, seed=int(rng.integers(0, 1 << 32)), irq=int(rng.random() < 0.5))
            bodies.append([desc.pack() for desc in body])
        model.load_ring(ring)
        results += model.run()
    return bodies, results


def is_subsequence(short, long):
    rest = iter(long)
    return all(any(item == other for other in rest) for item in short)


@pytest.mark.parametrize("seed,training", [(201, False), (202, False), (211, True), (212, True)])
def test_random_softmax_tasks(seed, training):
    """SOFTMAX tasks only add descriptors to the random jobs, and the model runs every job."""
    plain, _ = random_bodies(seed, training, False)
    added, results = random_bodies(seed, training, True)
    assert all(is_subsequence(old, new) for old, new in zip(plain, added)), "a softmax task changed the other descriptors of a job"
    extra = sum(len(new) - len(old) for old, new in zip(plain, added))
    with_softmax = sum(any(desc[0] == enc.OP_SOFTMAX for desc in new) for new in added)
    print(f"seed {seed}: {with_softmax} of {len(added)} jobs hold a SOFTMAX, {extra} descriptors added, "
          f"{sum(result.status == 0 for result in results)} jobs OK on the model")
    assert with_softmax, "no job drew a SOFTMAX"

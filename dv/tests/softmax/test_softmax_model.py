"""Softmax test rings on the model alone, with every float64 check"""

import time

import numpy as np
import pytest

from model.npu import Npu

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


@pytest.mark.parametrize("part", ["short", "long"])
def test_single_rows(part):
    scenario = smx_cases.single_rows(model_host(), np.random.default_rng(11 if part == "short" else 12), part)
    run_scenario(scenario, f"single rows, {part}")
    runs = [check.__self__ for expectation in scenario.expectations for check in expectation.checks]
    print(f"{sum(run.outputs_checked for run in runs)} outputs within the limit, largest relative error "
          f"{max(run.largest_error for run in runs):.2e}")


@pytest.mark.parametrize("part", ["open", "masked"])
def test_attention(part):
    scenario, jobs = smx_cases.attention(model_host(), np.random.default_rng(21), part)
    run_scenario(scenario, f"attention, {part}")
    for job in jobs:
        print(f"{job.label}: error at most {job.largest:.3f} of the bound, {job.empty_rows} fully masked rows")


def test_specials():
    run_scenario(smx_cases.specials(model_host(), np.random.default_rng(31)), "specials")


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

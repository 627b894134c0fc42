"""Random sparse GEMM and CONV descriptors against the reference model's legality"""

import os
import random

import cocotb

from cmd_env import (ERR, conv_ranges, conv_tap_bytes, desc_int, enc, entry_footprint, gemm_row_read, index_fields,
                     model_check, sparse_row_read, spec_footprint)
from test_cmd_sparse import BF16, SPM_TOP, start


def place(rng, extent, aligned):
    """A base address for a range of extent + 1 bytes: at the top of the scratchpad, a step
    past it or a step below it, or anywhere below the top."""
    step = 32 if aligned else 1
    top = SPM_TOP - (extent + 1)
    if top < 0:
        return 0
    if aligned:
        top -= top % 32
    return min(max(top + step * rng.randint(-1, 1), 0), SPM_TOP - step)


def low(rng, extent, aligned=True):
    top = max(SPM_TOP - (extent + 1), 0) // 2
    base = rng.randint(0, top)
    return base - base % 32 if aligned else base


def random_sparse_gemm(rng, training):
    """A random sparse GEMM with one of its ranges placed against the top of the scratchpad."""
    if rng.random() < 0.15:
        fmt_a, fmt_b = 0, 0
    elif training and rng.random() < 0.05:
        fmt_a, fmt_b = BF16, BF16
    else:
        fmt_a, fmt_b = rng.randint(1, 5), rng.randint(1, 5)
    m, n, k = rng.randint(1, 40), rng.randint(1, 40), rng.randint(1, 600)
    blocks = -(-k // 32)
    row_a = gemm_row_read(fmt_a, k)
    row_b = sparse_row_read(fmt_b if fmt_b != BF16 else 2, blocks)
    fields = dict(fmt_a=fmt_a, fmt_b=fmt_b, sparse=1, m=m, n=n, k=k, acc=rng.randint(0, 1),
                  trans_a=int(rng.random() < 0.03), a_pitch=row_a + 32 * rng.randint(0, 1),
                  a_scale_pitch=blocks + rng.randint(0, 2), b_pitch=max(row_b + 32 * rng.randint(-1, 1), 0),
                  b_scale_pitch=blocks + rng.randint(0, 2), out_pitch=32 * -(-4 * n // 32) + 32 * rng.randint(0, 1))
    idx_pitch = 32 * rng.randint(0, -(-4 * blocks // 32) + 1) + (16 if rng.random() < 0.05 else 0)
    extents = {
        "a": ((m - 1) * fields["a_pitch"] + row_a - 1, True),
        "a_scale": ((m - 1) * fields["a_scale_pitch"] + blocks - 1, False),
        "b": ((n - 1) * fields["b_pitch"] + row_b - 1, True),
        "b_scale": ((n - 1) * fields["b_scale_pitch"] + blocks - 1, False),
        "idx": ((n - 1) * idx_pitch + 4 * blocks - 1, True),
        "out": ((m - 1) * fields["out_pitch"] + 4 * n - 1, True),
    }
    chosen = rng.choice(sorted(extents))
    bases = {}
    for name, (extent, aligned) in extents.items():
        bases[name] = place(rng, extent, aligned) if name == chosen else low(rng, extent, aligned)
    if rng.random() < 0.05:
        bases["idx"] += 8
    fields.update(a_addr=bases["a"], a_scale_addr=bases["a_scale"], b_addr=bases["b"],
                  b_scale_addr=bases["b_scale"], out_addr=bases["out"])
    fields.update(index_fields(bases["idx"], idx_pitch))
    return enc.Gemm(**fields)


def random_sparse_conv(rng, training):
    """A random sparse CONV, or now and then a sparse DWCONV, with one of its ranges placed against
    the top of the scratchpad."""
    cls = enc.DwConv if rng.random() < 0.05 else enc.Conv
    if training and rng.random() < 0.05:
        fmt_a, fmt_b = BF16, BF16
    elif rng.random() < 0.15:
        fmt_a, fmt_b = 0, 0
    else:
        fmt_a, fmt_b = rng.randint(1, 5), rng.randint(1, 5)
    c_in = rng.randint(1, 100)
    c_out = c_in if cls is enc.DwConv else rng.randint(1, 20)
    kernel_h, kernel_w, stride = rng.randint(1, 7), rng.randint(1, 7), rng.randint(1, 4)
    blocks = -(-c_in // 32)
    taps = kernel_h * kernel_w
    pixel_bytes = conv_tap_bytes(fmt_a, blocks)
    row_w = sparse_row_read(fmt_b if fmt_b != BF16 else 2, taps * blocks)
    idx_pitch = 32 * rng.randint(0, -(-4 * taps * blocks // 32) + 1) + (16 if rng.random() < 0.05 else 0)
    fields = dict(fmt_a=fmt_a, fmt_b=fmt_b, sparse=1, acc=rng.randint(0, 1), kernel_h_m1=kernel_h - 1,
                  kernel_w_m1=kernel_w - 1, stride_m1=stride - 1, pad=rng.randint(0, 7), c_in=c_in, c_out=c_out,
                  in_h=rng.randint(1, 40), in_w=rng.randint(1, 40), out_h=rng.randint(1, 12),
                  out_w=rng.randint(1, 12), pixel_pitch=pixel_bytes + 32 * rng.randint(0, 2),
                  ifm_scale_pitch=blocks + rng.randint(0, 3), w_pitch=max(row_w + 32 * rng.randint(-1, 1), 0),
                  w_scale_pitch=taps * blocks + rng.randint(0, 3),
                  out_pitch=32 * -(-4 * c_out // 32) + 32 * rng.randint(0, 1))
    fields.update(index_fields(0, idx_pitch))
    desc = cls(**fields)
    extents = {name: (hi - lo, name not in ("ifm_scale", "w_scale"))
               for name, span in conv_ranges(desc).items() if span is not None for lo, hi in [span]}
    chosen = rng.choice(sorted(extents))
    for name, (extent, aligned) in extents.items():
        base = place(rng, extent, aligned) if name == chosen else low(rng, extent, aligned)
        if name == "idx":
            if rng.random() < 0.05:
                base += 8
            for key, value in index_fields(base, idx_pitch).items():
                setattr(desc, key, value)
        else:
            setattr(desc, name + "_addr", base)
    return desc


@cocotb.test()
async def cmd_sparse_random(dut):
    """Random sparse GEMM and CONV descriptors with one range at the top of the scratchpad, against
    the error code of the reference model and the footprint of the specification."""
    h, jobs = await start(dut, 173, log2=8, budget=8000)
    training = (await h.rd("BUILD")) & 1
    seed = int(os.environ.get("COCOTB_RANDOM_SEED", "173"))
    rng = random.Random(seed)
    dut._log.info("%s build, descriptor seed %d", "training" if training else "inference", seed)
    built = []
    for _ in range(80):
        desc = random_sparse_gemm(rng, training) if rng.random() < 0.6 else random_sparse_conv(rng, training)
        job = jobs.make([desc])
        jobs.write(job)
        built.append((desc, model_check(desc, training), job))
    await h.doorbell()
    await h.wait_head(jobs.end(built[-1][2]), limit=8000)

    codes = {}
    for desc, expected, job in built:
        if expected:
            jobs.check_aborted(job, 1, expected, index=1, none_after=True)
        else:
            jobs.check_ok(job)
            entry = next(e for e in h.decoded if e["desc"] == desc_int(desc))
            seen = entry_footprint(entry)
            wanted = spec_footprint(desc)
            assert seen == wanted, f"{desc}: footprint {seen}, expected {wanted}"
        codes[expected] = codes.get(expected, 0) + 1
    dut._log.info("%d descriptors, codes %s", len(built), {f"{c:#x}": n for c, n in sorted(codes.items())})
    assert codes.get(0, 0) >= 10 and codes.get(ERR["FIELD"], 0) >= 10, "too few legal or out-of-bounds cases"

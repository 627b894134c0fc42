"""Command processor tests of sparse GEMM and CONV descriptors: legality, footprints and order"""

import cocotb

from cmd_env import (ERR, Harness, Jobs, check_hazards, check_semaphores, desc_int, dma_ld, enc, entry_footprint,
                     index_fields, spec_footprint, wait)

RING_BASE = 0x1_0000_0F00
SPM_TOP = 1 << 20
BF16 = 6


async def start(dut, seed, log2=6, budget=2000):
    h = Harness(dut, seed, budget)
    await h.start()
    await h.setup_ring(RING_BASE, log2, 0)
    await h.wr("CONTROL", 1)
    return h, Jobs(h)


def sparse_gemm(idx_addr=0x38000, idx_pitch=32, **fields):
    """A sparse E4M3 GEMM of 16 by 8 with K = 64: compressed B rows of 32 bytes, index rows of 8."""
    desc = dict(fmt_a=2, fmt_b=2, sparse=1, m=16, n=8, k=64, a_addr=0x10000, a_pitch=64, a_scale_addr=0x18000,
                a_scale_pitch=2, b_addr=0x20000, b_pitch=32, b_scale_addr=0x28000, b_scale_pitch=2,
                out_addr=0x30000, out_pitch=32)
    desc.update(index_fields(idx_addr, idx_pitch))
    desc.update(fields)
    return enc.Gemm(**desc)


def sparse_conv(cls=enc.Conv, idx_addr=0x38000, idx_pitch=64, **fields):
    """A sparse 3x3 CONV over an 8x8 input of 32 E4M3 channels: weight rows of 9 blocks of 16 bytes,
    read as 160, and index rows of 36 bytes."""
    desc = dict(fmt_a=2, fmt_b=2, sparse=1, kernel_h_m1=2, kernel_w_m1=2, stride_m1=0, pad=1, c_in=32, c_out=8,
                in_h=8, in_w=8, out_h=8, out_w=8, ifm_addr=0x10000, ifm_scale_addr=0x18000, w_addr=0x20000,
                w_scale_addr=0x28000, out_addr=0x30000, pixel_pitch=32, w_pitch=160, out_pitch=32,
                ifm_scale_pitch=1, w_scale_pitch=9)
    if cls is enc.DwConv:
        desc.update(c_out=32, w_pitch=32, w_scale_pitch=1, out_pitch=128)
    desc.update(index_fields(idx_addr, idx_pitch))
    desc.update(fields)
    return cls(**desc)


def kernel(size, c_in, **fields):
    """Geometry of a square kernel over an 8x8 input of c_in channels, with the pitches of dense rows."""
    blocks = -(-c_in // 32)
    return dict(kernel_h_m1=size - 1, kernel_w_m1=size - 1, pad=size // 2, c_in=c_in, pixel_pitch=32 * blocks,
                ifm_scale_pitch=blocks, w_scale_pitch=size * size * blocks, **fields)


def sparse_decode_cases():
    """(label, descriptor, code in the inference build, code in the training build), from the
    legality tables of the GEMM, CONV and sparsity sections."""
    reserved, training, fmt, field, align = (ERR["RESERVED"], ERR["TRAINING"], ERR["FORMAT"], ERR["FIELD"],
                                             ERR["ALIGN"])
    g = sparse_gemm
    c = sparse_conv
    dw = enc.DwConv
    return [
        # Fields and reserved bits
        ("sparse GEMM", g(), 0, 0),
        ("dense GEMM ignores a misaligned index range past the top",
         g(sparse=0, idx_addr=0xFFFF1, idx_pitch=0xFFFF7), 0, 0),
        ("reserved bits 31:28 of word 7", g(reserved_idx_addr=1), reserved, reserved),
        ("reserved bits 31:28 of word 9 in a dense GEMM", g(sparse=0, reserved_idx_pitch=8), reserved, reserved),
        ("reserved bit 11 of word 1", g(reserved_out_kind=1), reserved, reserved),
        ("index address in its high part", g(idx_addr=0x81000), 0, 0),
        ("index pitch in its high part", g(idx_pitch=0x1020), 0, 0),
        ("index pitch 0", g(idx_pitch=0), 0, 0),
        # Formats and transposed operands
        ("BF16 A and B", g(fmt_a=BF16, fmt_b=BF16, a_pitch=128), training, fmt),
        ("dense BF16 A and B", g(sparse=0, fmt_a=BF16, fmt_b=BF16, a_pitch=128), training, 0),
        ("BF16 B against E4M3 A", g(fmt_b=BF16), training, fmt),
        ("trans_a with E4M3", g(trans_a=1), training, fmt),
        ("trans_b with BF16", g(fmt_a=BF16, fmt_b=BF16, a_pitch=128, trans_b=1), training, fmt),
        ("dense trans_b with BF16", g(sparse=0, fmt_a=BF16, fmt_b=BF16, a_pitch=128, trans_b=1), training, 0),
        ("sparse MXINT8", g(fmt_a=0, fmt_b=0), 0, 0),
        ("sparse E2M1 against E5M2", g(fmt_a=1, fmt_b=5, k=70, a_pitch=96), 0, 0),
        # Index alignment
        ("index address 16 bytes into a word", g(idx_addr=0x38010), align, align),
        ("index address 1 byte into a word", g(idx_addr=0x38001), align, align),
        ("index pitch 48", g(idx_pitch=48), align, align),
        ("index pitch 1", g(idx_pitch=1), align, align),
        # B row pitch against the compressed row, ceil(K / 32) * cb
        ("E4M3 pitch 32 at K = 64, 32 bytes", g(k=64, b_pitch=32), 0, 0),
        ("E4M3 pitch 32 at K = 65, 48 bytes", g(k=65, b_pitch=32, a_pitch=96), field, field),
        ("E4M3 pitch 64 at K = 65", g(k=65, b_pitch=64, a_pitch=96), 0, 0),
        ("E2M3 pitch 96 at K = 256, 96 bytes", g(fmt_a=4, fmt_b=4, k=256, b_pitch=96, a_pitch=192), 0, 0),
        ("E2M3 pitch 96 at K = 257, 108 bytes", g(fmt_a=4, fmt_b=4, k=257, b_pitch=96, a_pitch=224), field, field),
        ("E2M1 pitch 32 at K = 128, 32 bytes", g(fmt_a=5, fmt_b=5, k=128, b_pitch=32), 0, 0),
        ("E2M1 pitch 32 at K = 129, 40 bytes", g(fmt_a=5, fmt_b=5, k=129, b_pitch=32, a_pitch=96), field, field),
        ("one B row ignores the pitch", g(n=1, k=1024, b_pitch=0, a_pitch=1024, a_scale_pitch=32), 0, 0),
        ("short pitch before a misaligned index", g(k=65, b_pitch=32, a_pitch=96, idx_addr=0x38010), field, field),
        ("dense B ignores the compressed row", g(sparse=0, k=65, b_pitch=32, a_pitch=96), 0, 0),
        # Compressed B rows as read against the top of the scratchpad
        ("E2M3 row of 36 bytes read as 64 at the top", g(fmt_a=4, fmt_b=4, k=96, n=1, a_pitch=96, b_addr=SPM_TOP - 64), 0, 0),
        ("E2M3 row of 36 bytes one word past", g(fmt_a=4, fmt_b=4, k=96, n=1, a_pitch=96, b_addr=SPM_TOP - 32), field, field),
        ("dense E2M3 row of 96 bytes past the top", g(sparse=0, fmt_a=4, fmt_b=4, k=96, n=1, a_pitch=96, b_addr=SPM_TOP - 64),
         field, field),
        ("8 B rows end at the top", g(b_addr=SPM_TOP - 256), 0, 0),
        ("8 B rows one word past", g(b_addr=SPM_TOP - 224), field, field),
        # Index range against the top: 8 rows of 32 bytes, then of 36
        ("index rows end at the top", g(k=256, b_pitch=128, a_pitch=256, idx_addr=SPM_TOP - 256), 0, 0),
        ("index rows 4 bytes past", g(k=257, b_pitch=160, a_pitch=288, idx_addr=SPM_TOP - 256), field, field),
        ("index pitch 0 ends at the top", g(k=256, b_pitch=128, a_pitch=256, idx_addr=SPM_TOP - 32, idx_pitch=0),
         0, 0),
        ("index pitch 0 one block past",
         g(k=257, b_pitch=160, a_pitch=288, idx_addr=SPM_TOP - 32, idx_pitch=0), field, field),
        ("second index row past the top", g(n=2, idx_pitch=0xE0000), field, field),
        ("dense GEMM ignores an index range past the top", g(sparse=0, n=2, idx_pitch=0xE0000), 0, 0),
        # CONV and DWCONV
        ("sparse CONV", c(), 0, 0),
        ("dense CONV ignores a misaligned index range", c(sparse=0, w_pitch=288, idx_addr=0xFFFF3), 0, 0),
        ("reserved bits 31:28 of CONV word 7", c(reserved_idx_addr=2), reserved, reserved),
        ("reserved bits 31:28 of CONV word 9", c(reserved_idx_pitch=4), reserved, reserved),
        ("CONV with BF16", c(fmt_a=BF16, fmt_b=BF16, pixel_pitch=64), training, fmt),
        ("dense CONV with BF16", c(sparse=0, fmt_a=BF16, fmt_b=BF16, pixel_pitch=64, w_pitch=576), training, 0),
        ("sparse DWCONV", c(dw), field, field),
        ("dense DWCONV with index fields", c(dw, sparse=0, idx_addr=0x38008), 0, 0),
        ("sparse DWCONV with BF16", c(dw, fmt_a=BF16, fmt_b=BF16, pixel_pitch=64, w_pitch=64), training, fmt),
        ("sparse DWCONV with a misaligned index", c(dw, idx_addr=0x38008), field, field),
        ("CONV index address 8 bytes into a word", c(idx_addr=0x38008), align, align),
        ("CONV index pitch 16", c(idx_pitch=16), align, align),
        ("CONV index in the high parts", c(idx_addr=0x7F000, idx_pitch=0x2000), 0, 0),
        # Weight row pitch against taps * ceil(C / 32) * cb, with no 32-byte rule per tap
        ("3x3 of 64 E4M3 channels, pitch 288", c(**kernel(3, 64, w_pitch=288)), 0, 0),
        ("3x3 of 64 E4M3 channels, pitch 256", c(**kernel(3, 64, w_pitch=256)), field, field),
        ("3x3 of 32 E2M1 channels, 72 bytes, pitch 96", c(fmt_b=5, w_pitch=96), 0, 0),
        ("3x3 of 32 E2M1 channels, pitch 64", c(fmt_b=5, w_pitch=64), field, field),
        ("1x1 of 256 E2M3 channels, pitch 96", c(fmt_a=4, fmt_b=4, **kernel(1, 256, w_pitch=96)), 0, 0),
        ("1x1 of 256 E2M3 channels, pitch 64", c(fmt_a=4, fmt_b=4, **kernel(1, 256, w_pitch=64)), field, field),
        ("2x2 of 32 E2M1 channels, pitch 32", c(fmt_b=5, **kernel(2, 32, w_pitch=32)), 0, 0),
        ("one output channel ignores the pitch", c(c_out=1, w_pitch=0, out_pitch=32), 0, 0),
        ("dense CONV ignores the compressed row", c(sparse=0, w_pitch=64), 0, 0),
        ("3x3 of 40 MXINT8 channels", c(fmt_a=0, fmt_b=0, c_in=40, pixel_pitch=64, w_pitch=288,
                                        ifm_scale_pitch=2, w_scale_pitch=18), 0, 0),
        ("5x5 of 96 E3M2 channels, 900 bytes read as 928",
         c(fmt_a=3, fmt_b=3, **kernel(5, 96, w_pitch=928)), 0, 0),
        # Weight rows and index rows against the top of the scratchpad
        ("E4M3 weight rows end at the top", c(w_addr=SPM_TOP - 1280), 0, 0),
        ("E4M3 weight rows one word past", c(w_addr=SPM_TOP - 1248), field, field),
        ("E2M3 weight rows of 108 bytes end at the top", c(fmt_b=4, w_pitch=128, w_addr=SPM_TOP - 1024), 0, 0),
        ("E2M3 weight rows one word past", c(fmt_b=4, w_pitch=128, w_addr=SPM_TOP - 992), field, field),
        ("2x2 index rows end at the top", c(**kernel(2, 64, w_pitch=128), idx_addr=SPM_TOP - 480), 0, 0),
        ("2x2 index rows one word past", c(**kernel(2, 64, w_pitch=128), idx_addr=SPM_TOP - 448), field, field),
        ("3x3 index rows of 36 bytes below the top", c(idx_addr=SPM_TOP - 512), 0, 0),
        ("3x3 index rows of 36 bytes one word past", c(idx_addr=SPM_TOP - 480), field, field),
    ]


async def run_decode_cases(dut, h, jobs, cases, training):
    legal_after = {enc.OP_GEMM: sparse_gemm(out_addr=0x40000), enc.OP_CONV: sparse_conv(out_addr=0x40000),
                   enc.OP_DWCONV: sparse_conv(out_addr=0x40000)}
    built = []
    for label, desc, code_inference, code_training in cases:
        expected = code_training if training else code_inference
        job = jobs.make([desc])
        jobs.write(job)
        built.append((label, desc, expected, job))
        if expected:
            follow = legal_after[desc.opcode]
            job = jobs.make([follow])
            jobs.write(job)
            built.append(("legal descriptor after " + label, follow, 0, job))
    assert 3 * len(built) <= h.ring_entries, "the jobs do not fit the ring"
    await h.doorbell()
    await h.wait_head(jobs.end(built[-1][3]), limit=60000)
    dut._log.info("%d jobs ran in %d cycles", len(built), h.cycle)

    for label, desc, expected, job in built:
        if expected:
            jobs.check_aborted(job, 1, expected, index=1, none_after=True)
        else:
            jobs.check_ok(job)
            entry = next(e for e in h.decoded if e["desc"] == desc_int(desc))
            seen = entry_footprint(entry)
            wanted = spec_footprint(desc)
            assert seen == wanted, f"{label}: footprint {seen}, expected {wanted}"
        dut._log.info("%s: %s", label, f"code {expected:#x}" if expected else "legal, footprint matches")
    return built


@cocotb.test()
async def cmd_sparse_decode(dut):
    """Every sparse legality rule at and next to its boundary, each illegal descriptor followed by a
    legal one, with the footprint of every legal descriptor from the specification's ranges."""
    h, jobs = await start(dut, 163, log2=9, budget=60000)
    training = (await h.rd("BUILD")) & 1
    dut._log.info("%s build", "training" if training else "inference")
    built = await run_decode_cases(dut, h, jobs, sparse_decode_cases(), training)
    codes = {}
    for _, _, expected, _ in built:
        codes[expected] = codes.get(expected, 0) + 1
    dut._log.info("codes %s", {f"{c:#x}": n for c, n in sorted(codes.items())})
    check_hazards(h)
    assert h.rready_low == 0, "the ring fetch held R ready low"


@cocotb.test()
async def cmd_sparse_footprint(dut):
    """A sparse GEMM behind a WAIT issues after the DMA load of its indices retires; in the array
    queue a sparse GEMM or CONV waits for a write into its index range and overlaps a write that
    ends just below it, and a dense GEMM ignores its index fields."""
    h, jobs = await start(dut, 167, budget=8000)
    for e in h.engines:
        e.done_delay = (30, 60)
        e.accept_prob = 1.0

    # Each footprint is one range from the lowest to the highest byte, so the index range of
    # each sparse descriptor is its highest read range
    def gemm_to(out_addr):
        return enc.Gemm(fmt_a=2, fmt_b=2, m=1, n=8, k=32, a_addr=0x60000, a_pitch=32, a_scale_addr=0x60100,
                        b_addr=0x60200, b_pitch=32, b_scale_addr=0x60300, b_scale_pitch=1, out_addr=out_addr,
                        out_pitch=32, panel=1)

    # Index rows of 32 bytes end a word below the write at x, rows of 36 bytes 4 bytes into it
    def gemm_below(x, out_addr):
        return sparse_gemm(k=256, a_pitch=256, a_scale_pitch=8, b_pitch=128, b_scale_pitch=8,
                           idx_addr=x - 256, out_addr=out_addr)

    def gemm_into(x, out_addr):
        return sparse_gemm(k=257, a_pitch=288, a_scale_pitch=9, b_pitch=160, b_scale_pitch=9,
                           idx_addr=x - 256, out_addr=out_addr)

    def conv_below(x, out_addr):
        return sparse_conv(**kernel(2, 64, w_pitch=128), idx_addr=x - 480, out_addr=out_addr)

    def conv_into(x, out_addr):
        return sparse_conv(idx_addr=x - 480, out_addr=out_addr)

    body = [
        # 0: indices from memory, 1: the array waits for them, 2: the sparse GEMM that reads them
        dma_ld(0x8000_0000, 0x50000, 232, sem=1),
        wait(1, 1, 1),
        sparse_gemm(idx_addr=0x50000, out_addr=0x70000),
        # 3: C at 0x51000, 4: indices end at 0x50FFF, 5: indices end at 0x51003
        gemm_to(0x51000),
        gemm_below(0x51000, 0x71000),
        gemm_into(0x51000, 0x72000),
        # 6: C at 0x53000, 7 and 8: sparse CONV indices end at 0x52FFF and 0x53003
        gemm_to(0x53000),
        conv_below(0x53000, 0x80000),
        conv_into(0x53000, 0x90000),
        # 9: C at 0x55000, 10: a dense GEMM whose index fields point at it
        gemm_to(0x55000),
        sparse_gemm(sparse=0, idx_addr=0x55000, out_addr=0x73000),
    ]
    job = jobs.make(body)
    jobs.write(job)
    await h.doorbell()
    await h.wait_head(jobs.end(job))
    jobs.check_ok(job)
    dma = jobs.issued_of(job, 0)
    arr = jobs.issued_of(job, 1)
    dut._log.info("DMA issue and retire cycles: %s", [(e["index"], e["issue"], e["done"]) for e in dma])
    dut._log.info("array issue and retire cycles: %s", [(e["index"], e["issue"], e["done"]) for e in arr])
    for e in arr:
        entry = next(x for x in h.decoded if x["desc"] == e["raw"])
        assert entry_footprint(entry) == spec_footprint(e["desc"]), f"descriptor {e['index']}: footprint"
    assert arr[0]["issue"] > dma[0]["done"], "sparse GEMM issued before the load of its indices retired"
    assert arr[2]["issue"] < arr[1]["done"], "indices below the GEMM's results did not overlap it"
    assert arr[3]["issue"] > arr[1]["done"], "sparse GEMM read indices that a GEMM in flight writes"
    assert arr[5]["issue"] < arr[4]["done"], "CONV indices below the GEMM's results did not overlap it"
    assert arr[6]["issue"] > arr[4]["done"], "sparse CONV read indices that a GEMM in flight writes"
    assert arr[8]["issue"] < arr[7]["done"], "dense GEMM waited for a write into the range of its index fields"
    check_hazards(h)
    check_semaphores(h, [job])
    assert h.rready_low == 0, "the ring fetch held R ready low"

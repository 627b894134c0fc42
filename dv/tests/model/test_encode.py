"""Descriptor encodings against the package structs"""

import re
from pathlib import Path

import pytest

from model import encode as enc

PACKAGE = Path(__file__).resolve().parents[3] / "rtl" / "common" / "dv_pkg.sv"

TYPE_WIDTHS = {
    "dv_opcode_e": 8,
    "dv_queue_e": 2,
    "dv_fmt_e": 4,
    "dv_acc_e": 1,
    "dv_out_e": 1,
    "dv_flag_mode_e": 2,
    "dv_round_e": 1,
    "dv_axis_e": 1,
    "dv_vec_ops_t": 5,
    "dv_rowscale_e": 2,
    "logic": 1,
}


def package_structs():
    """Struct name to [(field, width)] in declaration order, from the package source."""
    text = PACKAGE.read_text()
    params = {}
    for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*([^;]+);", text):
        params[name] = eval(value, {}, dict(params))
    structs = {}
    for body, name in re.findall(r"typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;", text, re.S):
        members = []
        for line in body.splitlines():
            line = line.split("//")[0].strip()
            if not line:
                continue
            match = re.match(r"(\w+)\s*(?:\[(.+?):0\])?\s+(\w+)\s*;", line)
            assert match, line
            kind, msb, field = match.groups()
            if msb is None:
                width = TYPE_WIDTHS.get(kind)
                if width is None and kind in structs:
                    width = sum(w for _, w in structs[kind])
            else:
                msb = msb.replace(" ", "")
                width = eval(msb, {}, dict(params)) + 1
            members.append((field, width))
        structs[name] = members
    return structs


@pytest.mark.parametrize("kind", sorted(enc.BODY_LAYOUTS))
def test_layout_matches_package(kind):
    structs = package_structs()
    members = structs[enc.PACKAGE_STRUCTS[kind]]
    assert members[-1][0] == "hdr"
    assert list(enc.BODY_LAYOUTS[kind]) == members[:-1]
    assert sum(width for _, width in members) == enc.DESC_BITS


def test_header_matches_package():
    assert [w for _, w in package_structs()["dv_desc_hdr_t"]] == [w for _, w in enc.HEADER_LAYOUT]


def test_opcodes_match_package():
    text = PACKAGE.read_text()
    for name, value in re.findall(r"(OP_\w+)\s*=\s*8'h([0-9A-Fa-f]+)", text):
        assert getattr(enc, name) == int(value, 16)


def word(data, index):
    return int.from_bytes(data[4 * index : 4 * index + 4], "little")


def test_job_words():
    data = enc.Job(job_id=0x11223344, length=9, record_addr=0x1_2345_6780, seed=0xCAFEF00D).pack()
    assert data[0] == enc.OP_JOB
    assert word(data, 1) == 0x11223344
    assert word(data, 2) == 9
    assert word(data, 3) == 0x23456780 and word(data, 4) == 1
    assert word(data, 5) == 0xCAFEF00D


def test_header_bits():
    data = enc.DmaLoad(signal_en=1, signal_sem=5).pack()
    assert word(data, 0) == enc.OP_DMA_LD | (1 << 8) | (5 << 9)
    assert word(enc.Signal(irq=1).pack(), 0) == enc.OP_SIGNAL | (1 << 12)


def test_wait_words():
    data = enc.Wait(target_queue=2, sem=6, count=200).pack()
    assert word(data, 1) == 2 | (6 << 2)
    assert word(data, 2) == 200


def test_dma_words():
    desc = enc.DmaStore(mem_addr=0x8000_0001, spm_addr=0xFFFFF, bytes=1024, rows=128, planes=3,
                        mem_row_stride=4096, mem_plane_stride=1 << 20, spm_row_stride=0x400, spm_plane_stride=0x20000)
    data = desc.pack()
    assert [word(data, n) for n in range(2, 11)] == [0x8000_0001, 0, 0xFFFFF, 1024, 128 | (3 << 16), 4096, 1 << 20, 0x400, 0x20000]


def test_gemm_words():
    desc = enc.Gemm(fmt_a=2, fmt_b=4, acc=1, out_kind=1, panel=4, m=128, n=64, k=1024, a_addr=0x100, a_scale_addr=0x200,
                    b_addr=0x300, b_scale_addr=0x400, out_addr=0x500, a_pitch=0x600, b_pitch=0x700, out_pitch=0x800,
                    a_scale_pitch=33, b_scale_pitch=34, out_mem_addr=0x1_0000_0040)
    data = desc.pack()
    assert word(data, 1) == 2 | (4 << 4) | (1 << 8) | (1 << 9) | (4 << 12)
    assert word(data, 2) == 128 | (64 << 16)
    assert word(data, 3) == 1024
    assert [word(data, n) for n in range(4, 12)] == [0x100, 0x200, 0x300, 0x400, 0x500, 0x600, 0x700, 0x800]
    assert word(data, 12) == 33 | (34 << 16)
    assert word(data, 13) == 0x40 and word(data, 14) == 1


def test_conv_words():
    desc = enc.Conv(kernel_h_m1=6, kernel_w_m1=4, stride_m1=1, pad=3, c_in=3, c_out=64, in_h=224, in_w=225,
                    out_h=112, out_w=113, ifm_addr=1, ifm_scale_addr=2, w_addr=3, w_scale_addr=4, out_addr=5,
                    pixel_pitch=6, w_pitch=7, out_pitch=8, ifm_scale_pitch=9, w_scale_pitch=10, fmt_a=2, fmt_b=5, acc=1, out_kind=1,
                    out_mem_addr=0x1_2345_6780)
    data = desc.pack()
    assert word(data, 1) == 2 | (5 << 4) | (1 << 8) | (1 << 9) | (9 << 16)
    assert word(data, 2) == 6 | (4 << 4) | (1 << 8) | (3 << 12) | (10 << 16)
    assert [word(data, n) for n in range(3, 14)] == [3 | (64 << 16), 224 | (225 << 16), 112 | (113 << 16), 1, 2, 3, 4, 5, 6, 7, 8]
    assert word(data, 14) == 0x23456780 and word(data, 15) == 1


def test_gemm_transpose_bits():
    data = enc.Gemm(fmt_a=6, fmt_b=6, trans_a=1).pack()
    assert word(data, 1) == 6 | (6 << 4) | (1 << 12) | (1 << 16)
    data = enc.Gemm(panel=0, trans_b=1).pack()
    assert word(data, 1) == 1 << 17


def test_vec_and_quant_words():
    vec = enc.Vec(ops=0x1F, flag_mode=2, rows=3, cols=4, src_addr=1, dst_addr=2, res_addr=3, scale_addr=4, bias_addr=5,
                  src_pitch=6, dst_pitch=7, res_pitch=8).pack()
    assert word(vec, 1) == 0x1F | (2 << 9)
    assert [word(vec, n) for n in range(2, 11)] == [3 | (4 << 16), 1, 2, 3, 4, 5, 6, 7, 8]
    quant = enc.Quant(fmt=5, axis=1, round=1, flag_mode=1, rows=3, cols=4, src_addr=1, dst_addr=2, scale_addr=3,
                      src_pitch=4, dst_pitch=5, scale_pitch=6).pack()
    assert word(quant, 1) == 5 | (1 << 4) | (1 << 5) | (1 << 8)
    assert [word(quant, n) for n in range(2, 9)] == [3 | (4 << 16), 1, 2, 3, 4, 5, 6]


@pytest.mark.parametrize("cls", list(enc.DESCRIPTOR_CLASSES.values()), ids=lambda c: c.__name__)
def test_decode_round_trip(cls):
    import random

    rng = random.Random(cls.__name__)
    positions = enc.FIELD_POSITIONS[cls.KIND]
    values = {name: rng.getrandbits(width) for name, (_, width) in positions.items()}
    values["opcode"] = cls.OPCODE
    desc = cls(**values)
    assert enc.decode(desc.pack()) == desc


def test_field_overflow_is_refused():
    with pytest.raises(ValueError):
        enc.Wait(count=256).pack()


def test_unknown_opcode_decodes_raw():
    desc = enc.decode(bytes([0x7F]) + bytes(63))
    assert isinstance(desc, enc.RawDescriptor) and desc.opcode == 0x7F


def test_ring_wraps():
    ring = enc.Ring(0x4000, 8)
    ring.head = ring.tail = 6
    first = ring.add_job(1, [enc.Wait()], record_addr=0x100)
    assert first == 6
    base, image = ring.image()
    assert image[6 * 64] == enc.OP_JOB
    assert image[0] == enc.OP_SIGNAL
    assert ring.tail % ring.entries == 1

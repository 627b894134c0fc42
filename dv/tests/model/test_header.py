"""Descriptor definitions of the register header against the model and the package"""

import re
from pathlib import Path

import pytest

from model import encode as enc
from model import formats as fm
from test_encode import PACKAGE, package_structs

HEADER = Path(__file__).resolve().parents[3] / "include" / "dv_npu_regs.h"

# Header name of each descriptor kind; SIGNAL has the header only
KINDS = {"job": "JOB", "wait": "WAIT", "dma": "DMA", "gemm": "GEMM", "conv": "CONV", "vec": "VEC", "quant": "QUANT", "softmax": "SOFTMAX"}


def field_macros(kind, layout):
    """WORD, SHIFT and MASK of every named field of a most-significant-first layout.

    A field wider than 32 bits starts at bit 0 of its word and continues in
    the next word, so its mask is that of the low word.
    """
    macros = {}
    lsb = sum(width for _, width in layout)
    for name, width in layout:
        lsb -= width
        if name.startswith("reserved"):
            continue
        word, shift = divmod(lsb, 32)
        if width > 32:
            assert shift == 0 and width == 64, (kind, name)
            mask = 0xFFFFFFFF
        else:
            assert shift + width <= 32, (kind, name)
            mask = ((1 << width) - 1) << shift
        prefix = f"DV_NPU_DESC_{kind}_{name.upper()}"
        macros[f"{prefix}_WORD"] = word
        macros[f"{prefix}_SHIFT"] = shift
        macros[f"{prefix}_MASK"] = mask
    return macros


def expected_fields(layouts, header_layout):
    macros = field_macros("HDR", header_layout)
    for kind, name in KINDS.items():
        macros |= field_macros(name, layouts[kind] + header_layout)
    # The header's own fields belong to HDR only
    header_names = {name.upper() for name, _ in header_layout}
    return {key: value for key, value in macros.items() if key.startswith("DV_NPU_DESC_HDR_") or key.split("_", 4)[4].rsplit("_", 1)[0] not in header_names}


def expected_codes():
    codes = {f"DV_NPU_OP_{name[3:]}": getattr(enc, name) for name in dir(enc) if name.startswith("OP_")}
    codes |= {f"DV_NPU_FMT_{name[4:]}": getattr(fm, name) for name in dir(fm) if re.fullmatch(r"FMT_[A-Z0-9]+", name)}
    codes |= {f"DV_NPU_QUEUE_{name[6:]}": getattr(enc, name) for name in dir(enc) if name.startswith("QUEUE_")}
    return codes


def header_defines():
    values = {}
    for name, value in re.findall(r"^#define\s+(DV_NPU_DESC_\w+_(?:WORD|SHIFT|MASK)|DV_NPU_(?:OP|FMT|QUEUE)_\w+)\s+(\S+)", HEADER.read_text(), re.M):
        values[name] = int(value.rstrip("uU"), 0)
    return values


def render():
    """The descriptor section of the header, as it was written from the model's layouts."""
    fields = expected_fields(enc.BODY_LAYOUTS, enc.HEADER_LAYOUT)
    groups = {}
    for name, value in fields.items():
        stem, part = name.rsplit("_", 1)
        groups.setdefault(stem.split("_")[3], {}).setdefault(stem, {})[part] = value
    lines = ["/* Descriptor fields: word index, shift and mask within the word. A 64-bit",
             "   field fills its word and the next one, low half first. DMA covers",
             "   DMA.LD3D and DMA.ST3D, and CONV covers CONV and DWCONV. The section from",
             "   here to the end of the queue codes is rendered from the model's layouts",
             "   by dv/tests/model/test_header.py, which checks it against rtl/common/dv_pkg.sv. */"]
    for kind in ["HDR"] + list(KINDS.values()):
        lines.append("")
        for stem, parts in sorted(groups[kind].items(), key=lambda item: (item[1]["WORD"], item[1]["SHIFT"])):
            lines.append(f"#define {stem + '_WORD':<40} {parts['WORD']}")
            lines.append(f"#define {stem + '_SHIFT':<40} {parts['SHIFT']}")
            lines.append(f"#define {stem + '_MASK':<40} 0x{parts['MASK']:08X}u")
    codes = expected_codes()
    for title, prefix in (("Descriptor opcodes", "DV_NPU_OP_"), ("Element format codes", "DV_NPU_FMT_"), ("WAIT target queues", "DV_NPU_QUEUE_")):
        lines += ["", f"/* {title} */"]
        for name, value in sorted(((n, v) for n, v in codes.items() if n.startswith(prefix)), key=lambda item: item[1]):
            lines.append(f"#define {name:<40} 0x{value:02X}u")
    return "\n".join(lines) + "\n"


def test_fields_match_the_model_layouts():
    want = expected_fields(enc.BODY_LAYOUTS, enc.HEADER_LAYOUT)
    got = {key: value for key, value in header_defines().items() if key.startswith("DV_NPU_DESC_")}
    assert sorted(set(want) - set(got)) == []
    assert sorted(set(got) - set(want)) == []
    wrong = {key: (got[key], want[key]) for key in want if got[key] != want[key]}
    assert wrong == {}


def test_fields_match_the_package_structs():
    structs = package_structs()
    layouts = {kind: [member for member in structs[enc.PACKAGE_STRUCTS[kind]] if member[0] != "hdr"] for kind in KINDS}
    header_layout = structs["dv_desc_hdr_t"]
    want = expected_fields({kind: tuple(layout) for kind, layout in layouts.items()}, tuple(header_layout))
    got = {key: value for key, value in header_defines().items() if key.startswith("DV_NPU_DESC_")}
    assert {key: got.get(key) for key in want} == want


@pytest.mark.parametrize("kind", sorted(KINDS))
def test_every_kind_has_its_fields(kind):
    names = [name for name, _ in enc.BODY_LAYOUTS[kind] if not name.startswith("reserved")]
    defines = header_defines()
    for name in names:
        assert f"DV_NPU_DESC_{KINDS[kind]}_{name.upper()}_WORD" in defines


def test_codes_match_the_model_and_the_package():
    want = expected_codes()
    got = {key: value for key, value in header_defines().items() if not key.startswith("DV_NPU_DESC_")}
    assert got == want
    text = PACKAGE.read_text()
    package = {}
    for name, width, base, value in re.findall(r"\b((?:OP|FMT|QUEUE)_\w+)\s*=\s*(\d+)'([hd])([0-9A-Fa-f]+)", text):
        package[f"DV_NPU_{name}"] = int(value, 16 if base == "h" else 10)
    assert {key: package.get(key) for key in want} == want


def test_gemm_transpose_bits_in_word_1():
    defines = header_defines()
    assert (defines["DV_NPU_DESC_GEMM_TRANS_A_WORD"], defines["DV_NPU_DESC_GEMM_TRANS_A_MASK"]) == (1, 1 << 16)
    assert (defines["DV_NPU_DESC_GEMM_TRANS_B_WORD"], defines["DV_NPU_DESC_GEMM_TRANS_B_MASK"]) == (1, 1 << 17)
    assert defines["DV_NPU_DESC_CONV_OUT_MEM_ADDR_WORD"] == 14


def test_section_is_as_rendered():
    assert render() in HEADER.read_text()


if __name__ == "__main__":
    print(render(), end="")

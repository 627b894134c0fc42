"""Descriptor encoder, decoder and ring builder"""

from dataclasses import dataclass, fields

import numpy as np

DESC_BYTES = 64
DESC_BITS = 512

# Opcodes of dv_opcode_e
OP_JOB = 0x01
OP_SIGNAL = 0x02
OP_WAIT = 0x03
OP_DMA_LD = 0x10
OP_DMA_ST = 0x11
OP_GEMM = 0x20
OP_CONV = 0x21
OP_DWCONV = 0x22
OP_VEC = 0x30
OP_QUANT = 0x31
OP_SOFTMAX = 0x32

OPCODE_NAMES = {
    OP_JOB: "JOB",
    OP_SIGNAL: "SIGNAL",
    OP_WAIT: "WAIT",
    OP_DMA_LD: "DMA.LD3D",
    OP_DMA_ST: "DMA.ST3D",
    OP_GEMM: "GEMM",
    OP_CONV: "CONV",
    OP_DWCONV: "DWCONV",
    OP_VEC: "VEC",
    OP_QUANT: "QUANT",
    OP_SOFTMAX: "SOFTMAX",
}

# Queues of dv_queue_e
QUEUE_DMA = 0
QUEUE_ARRAY = 1
QUEUE_VQ = 2

# Split of idx_addr and idx_pitch over two words each
INDEX_LOW_BITS = 12
INDEX_HIGH_BITS = 8

ACC_ZERO = 0
ACC_LOAD = 1
OUT_SPM = 0
OUT_MEM = 1
FLAGS_IGNORE = 0
FLAGS_STICKY = 1
FLAGS_TRAP = 2
ROUND_RNE = 0
ROUND_SR = 1
AXIS_ROW = 0
AXIS_COL = 1

# VEC operation enable bits of dv_vec_ops_t
VEC_SCALE = 1 << 0
VEC_BIAS = 1 << 1
VEC_RESIDUAL = 1 << 2
VEC_RELU = 1 << 3
VEC_GELU = 1 << 4

# VEC row scale of dv_rowscale_e
ROWSCALE_NONE = 0
ROWSCALE_ALPHA = 1
ROWSCALE_RECIP = 2

# Common header of dv_desc_hdr_t, declaration order (most significant first)
HEADER_LAYOUT = (
    ("reserved_hdr", 16),
    ("reserved_hdr_sem", 3),
    ("irq", 1),
    ("signal_sem", 3),
    ("signal_en", 1),
    ("opcode", 8),
)

# Body fields of each descriptor struct, declaration order (most significant first)
BODY_LAYOUTS = {
    "job": (
        ("reserved", 320),
        ("seed", 32),
        ("record_addr", 64),
        ("length", 32),
        ("job_id", 32),
    ),
    "signal": (("reserved", 480),),
    "wait": (
        ("reserved", 416),
        ("reserved_count", 24),
        ("count", 8),
        ("reserved_sel", 27),
        ("sem", 3),
        ("target_queue", 2),
    ),
    "dma": (
        ("reserved", 160),
        ("reserved_spm_plane", 12),
        ("spm_plane_stride", 20),
        ("reserved_spm_row", 12),
        ("spm_row_stride", 20),
        ("mem_plane_stride", 32),
        ("mem_row_stride", 32),
        ("planes", 16),
        ("rows", 16),
        ("reserved_bytes", 12),
        ("bytes", 20),
        ("reserved_spm", 12),
        ("spm_addr", 20),
        ("mem_addr", 64),
        ("reserved_w1", 32),
    ),
    "gemm": (
        ("reserved", 32),
        ("out_mem_addr", 64),
        ("b_scale_pitch", 16),
        ("a_scale_pitch", 16),
        ("reserved_out_pitch", 12),
        ("out_pitch", 20),
        ("reserved_b_pitch", 12),
        ("b_pitch", 20),
        ("reserved_idx_pitch", 4),
        ("idx_pitch_hi", 8),
        ("a_pitch", 20),
        ("idx_pitch_lo", 12),
        ("out_addr", 20),
        ("reserved_idx_addr", 4),
        ("idx_addr_hi", 8),
        ("b_scale_addr", 20),
        ("idx_addr_lo", 12),
        ("b_addr", 20),
        ("reserved_a_scale", 12),
        ("a_scale_addr", 20),
        ("reserved_a", 12),
        ("a_addr", 20),
        ("reserved_k", 16),
        ("k", 16),
        ("n", 16),
        ("m", 16),
        ("reserved_mode", 14),
        ("trans_b", 1),
        ("trans_a", 1),
        ("panel", 4),
        ("reserved_out_kind", 1),
        ("sparse", 1),
        ("out_kind", 1),
        ("acc", 1),
        ("fmt_b", 4),
        ("fmt_a", 4),
    ),
    "conv": (
        ("out_mem_addr", 64),
        ("reserved_out_pitch", 12),
        ("out_pitch", 20),
        ("reserved_w_pitch", 12),
        ("w_pitch", 20),
        ("reserved_pixel_pitch", 12),
        ("pixel_pitch", 20),
        ("reserved_out", 12),
        ("out_addr", 20),
        ("reserved_idx_pitch", 4),
        ("idx_pitch_hi", 8),
        ("w_scale_addr", 20),
        ("idx_pitch_lo", 12),
        ("w_addr", 20),
        ("reserved_idx_addr", 4),
        ("idx_addr_hi", 8),
        ("ifm_scale_addr", 20),
        ("idx_addr_lo", 12),
        ("ifm_addr", 20),
        ("out_w", 16),
        ("out_h", 16),
        ("in_w", 16),
        ("in_h", 16),
        ("c_out", 16),
        ("c_in", 16),
        ("w_scale_pitch", 16),
        ("reserved_pad", 1),
        ("pad", 3),
        ("reserved_stride", 1),
        ("stride_m1", 3),
        ("reserved_kernel_w", 1),
        ("kernel_w_m1", 3),
        ("reserved_kernel_h", 1),
        ("kernel_h_m1", 3),
        ("ifm_scale_pitch", 16),
        ("reserved_panel", 4),
        ("reserved_out_kind", 1),
        ("sparse", 1),
        ("out_kind", 1),
        ("acc", 1),
        ("fmt_b", 4),
        ("fmt_a", 4),
    ),
    "vec": (
        ("reserved", 128),
        ("reserved_stats", 12),
        ("stats_addr", 20),
        ("reserved_res_pitch", 12),
        ("res_pitch", 20),
        ("reserved_dst_pitch", 12),
        ("dst_pitch", 20),
        ("reserved_src_pitch", 12),
        ("src_pitch", 20),
        ("reserved_bias", 12),
        ("bias_addr", 20),
        ("reserved_scale", 12),
        ("scale_addr", 20),
        ("reserved_res", 12),
        ("res_addr", 20),
        ("reserved_dst", 12),
        ("dst_addr", 20),
        ("reserved_src", 12),
        ("src_addr", 20),
        ("cols", 16),
        ("rows", 16),
        ("reserved_mode", 21),
        ("flag_mode", 2),
        ("reserved_ops", 2),
        ("rowscale", 2),
        ("ops", 5),
    ),
    "quant": (
        ("reserved", 224),
        ("reserved_scale_pitch", 12),
        ("scale_pitch", 20),
        ("reserved_dst_pitch", 12),
        ("dst_pitch", 20),
        ("reserved_src_pitch", 12),
        ("src_pitch", 20),
        ("reserved_scale", 12),
        ("scale_addr", 20),
        ("reserved_dst", 12),
        ("dst_addr", 20),
        ("reserved_src", 12),
        ("src_addr", 20),
        ("cols", 16),
        ("rows", 16),
        ("reserved_mode", 22),
        ("flag_mode", 2),
        ("reserved_round", 2),
        ("round", 1),
        ("axis", 1),
        ("fmt", 4),
    ),
    "softmax": (
        ("reserved", 128),
        ("k0", 16),
        ("q0", 16),
        ("scale", 32),
        ("reserved_stats", 12),
        ("stats_addr", 20),
        ("reserved_scale_pitch", 12),
        ("scale_pitch", 20),
        ("reserved_dst_pitch", 12),
        ("dst_pitch", 20),
        ("reserved_src_pitch", 12),
        ("src_pitch", 20),
        ("reserved_scale", 12),
        ("scale_addr", 20),
        ("reserved_dst", 12),
        ("dst_addr", 20),
        ("reserved_src", 12),
        ("src_addr", 20),
        ("cols", 16),
        ("rows", 16),
        ("reserved_mode", 17),
        ("causal", 1),
        ("norm", 1),
        ("init", 1),
        ("reserved_flags", 2),
        ("flag_mode", 2),
        ("reserved_round", 2),
        ("round", 1),
        ("reserved_fmt", 1),
        ("fmt", 4),
    ),
}

# Struct name in dv_pkg for each body layout
PACKAGE_STRUCTS = {
    "job": "dv_desc_job_t",
    "signal": "dv_desc_signal_t",
    "wait": "dv_desc_wait_t",
    "dma": "dv_desc_dma_t",
    "gemm": "dv_desc_gemm_t",
    "conv": "dv_desc_conv_t",
    "vec": "dv_desc_vec_t",
    "quant": "dv_desc_quant_t",
    "softmax": "dv_desc_softmax_t",
}


def _bit_positions(layout):
    """Map each field of a most-significant-first layout to (lsb, width)."""
    positions = {}
    lsb = sum(width for _, width in layout)
    for name, width in layout:
        lsb -= width
        positions[name] = (lsb, width)
    if lsb != 0:
        raise ValueError("layout does not end at bit 0")
    return positions


def full_layout(kind):
    """Body fields followed by the header, as one 512-bit layout."""
    return BODY_LAYOUTS[kind] + HEADER_LAYOUT


FIELD_POSITIONS = {kind: _bit_positions(full_layout(kind)) for kind in BODY_LAYOUTS}


class Descriptor:
    """Common behaviour of the descriptor dataclasses."""

    KIND = ""
    OPCODE = 0

    def to_int(self):
        positions = FIELD_POSITIONS[self.KIND]
        word = 0
        for item in fields(self):
            lsb, width = positions[item.name]
            value = int(getattr(self, item.name))
            if value < 0 or value >> width:
                raise ValueError(f"{type(self).__name__}.{item.name}={value} does not fit {width} bits")
            word |= value << lsb
        return word

    def pack(self):
        """The 64-byte little-endian encoding."""
        return self.to_int().to_bytes(DESC_BYTES, "little")

    @property
    def name(self):
        return OPCODE_NAMES.get(self.opcode, f"OP_{self.opcode:02X}")

    def reserved_nonzero(self):
        """Names of reserved fields that hold a nonzero value."""
        return [item.name for item in fields(self) if item.name.startswith("reserved") and getattr(self, item.name)]

    @property
    def idx_addr(self):
        """Index tensor address of a GEMM, CONV or DWCONV, from its two parts."""
        return self.idx_addr_lo | self.idx_addr_hi << INDEX_LOW_BITS

    @property
    def idx_pitch(self):
        return self.idx_pitch_lo | self.idx_pitch_hi << INDEX_LOW_BITS


def _make_class(class_name, kind, opcode, **defaults):
    annotations = {}
    namespace = {}
    for name, _ in full_layout(kind):
        annotations[name] = int
        namespace[name] = defaults.get(name, 0)
    namespace["opcode"] = opcode
    namespace["__annotations__"] = annotations
    namespace["KIND"] = kind
    namespace["OPCODE"] = opcode
    cls = type(class_name, (Descriptor,), namespace)
    return dataclass(cls)


Job = _make_class("Job", "job", OP_JOB)
Signal = _make_class("Signal", "signal", OP_SIGNAL)
Wait = _make_class("Wait", "wait", OP_WAIT)
# Counts default to 1 so that a test names only the fields it cares about
DmaLoad = _make_class("DmaLoad", "dma", OP_DMA_LD, rows=1, planes=1)
DmaStore = _make_class("DmaStore", "dma", OP_DMA_ST, rows=1, planes=1)
Gemm = _make_class("Gemm", "gemm", OP_GEMM, panel=1)
Conv = _make_class("Conv", "conv", OP_CONV)
DwConv = _make_class("DwConv", "conv", OP_DWCONV)
Vec = _make_class("Vec", "vec", OP_VEC)
Quant = _make_class("Quant", "quant", OP_QUANT)
Softmax = _make_class("Softmax", "softmax", OP_SOFTMAX)

DESCRIPTOR_CLASSES = {
    OP_JOB: Job,
    OP_SIGNAL: Signal,
    OP_WAIT: Wait,
    OP_DMA_LD: DmaLoad,
    OP_DMA_ST: DmaStore,
    OP_GEMM: Gemm,
    OP_CONV: Conv,
    OP_DWCONV: DwConv,
    OP_VEC: Vec,
    OP_QUANT: Quant,
    OP_SOFTMAX: Softmax,
}


@dataclass
class RawDescriptor:
    """A descriptor whose opcode is not defined, kept as its 64 bytes."""

    data: bytes
    opcode: int = 0

    def pack(self):
        return bytes(self.data)

    @property
    def name(self):
        return f"OP_{self.opcode:02X}"

    def reserved_nonzero(self):
        return []


def decode(data):
    """Decode 64 bytes into the dataclass of its opcode (RawDescriptor if none)."""
    data = bytes(data)
    if len(data) != DESC_BYTES:
        raise ValueError("descriptor must be 64 bytes")
    word = int.from_bytes(data, "little")
    opcode = word & 0xFF
    cls = DESCRIPTOR_CLASSES.get(opcode)
    if cls is None:
        return RawDescriptor(data=data, opcode=opcode)
    positions = FIELD_POSITIONS[cls.KIND]
    values = {name: (word >> lsb) & ((1 << width) - 1) for name, (lsb, width) in positions.items()}
    return cls(**values)


def raw(data):
    """A descriptor given as bytes or an int, for illegal encodings in tests."""
    if isinstance(data, int):
        data = data.to_bytes(DESC_BYTES, "little")
    data = bytes(data)
    return RawDescriptor(data=data, opcode=data[0])


def fp32_bits(value):
    """Bit pattern of an FP32 value, for the scale field of SOFTMAX."""
    return int(np.float32(value).view(np.uint32))


def stats_vector_bytes(rows):
    """Bytes from one softmax statistics vector to the next (V)."""
    return -(-4 * rows // 32) * 32


def softmax_descriptor(rows, cols, src_addr, dst_addr, stats_addr, scale=1.0, fmt=7, **fields):
    """SOFTMAX with FP32 rows packed at both ends unless pitches are given.

    scale is a number; the other fields go to the descriptor as they are.
    """
    fields.setdefault("src_pitch", 32 * -(-4 * cols // 32))
    if fmt == 7:
        fields.setdefault("dst_pitch", 32 * -(-4 * cols // 32))
    return Softmax(rows=rows, cols=cols, src_addr=src_addr, dst_addr=dst_addr, stats_addr=stats_addr, scale=fp32_bits(scale), fmt=fmt, **fields)


def rowscale_descriptor(rowscale, rows, cols, src_addr, dst_addr, stats_addr, **fields):
    """VEC that scales each row by alpha (ROWSCALE_ALPHA) or recip (ROWSCALE_RECIP) of the statistics at stats_addr."""
    pitch = 32 * -(-4 * cols // 32)
    fields.setdefault("src_pitch", pitch)
    fields.setdefault("dst_pitch", pitch)
    return Vec(rowscale=rowscale, rows=rows, cols=cols, src_addr=src_addr, dst_addr=dst_addr, stats_addr=stats_addr, **fields)


def index_fields(idx_addr, idx_pitch):
    """Descriptor fields that hold a 20-bit index address and pitch, for sparse GEMM and CONV."""
    low = (1 << INDEX_LOW_BITS) - 1
    for value in (idx_addr, idx_pitch):
        if value < 0 or value >> (INDEX_LOW_BITS + INDEX_HIGH_BITS):
            raise ValueError(f"index address or pitch {value} does not fit 20 bits")
    return dict(
        idx_addr_lo=idx_addr & low,
        idx_addr_hi=idx_addr >> INDEX_LOW_BITS,
        idx_pitch_lo=idx_pitch & low,
        idx_pitch_hi=idx_pitch >> INDEX_LOW_BITS,
    )


def signal_fields(sem):
    """Header fields that make a descriptor increment semaphore sem on retirement."""
    return dict(signal_en=1, signal_sem=sem)


class Ring:
    """A descriptor ring in system memory, filled job by job.

    Entries are 64 bytes at base + 64 * (index mod entries). The ring keeps a
    running index (head and tail are counted in entries from the start, and a
    slot is index mod entries), so a test can lay jobs past the wrap.
    """

    def __init__(self, base, entries):
        if entries & (entries - 1) or entries < 2:
            raise ValueError("ring entries must be a power of two")
        if base % DESC_BYTES:
            raise ValueError("ring base must be 64-byte aligned")
        self.base = base
        self.entries = entries
        self.head = 0
        self.tail = 0
        self.slots = {}

    def slot_addr(self, index):
        return self.base + DESC_BYTES * (index % self.entries)

    def push(self, descriptor):
        """Write one descriptor at the tail and advance the tail."""
        if self.tail - self.head >= self.entries:
            raise ValueError("ring full")
        data = descriptor.pack() if hasattr(descriptor, "pack") else bytes(descriptor)
        self.slots[self.tail % self.entries] = data
        self.tail += 1
        return self.tail - 1

    def add_job(self, job_id, body, record_addr, seed=0, irq=0, length=None, signal=None):
        """Append JOB, the body descriptors and SIGNAL; returns the JOB's index.

        length defaults to the whole job, JOB and SIGNAL included. Pass
        signal=False to leave the SIGNAL out, or a descriptor to use in its place.
        """
        count = len(body) + 2 if signal is not False else len(body) + 1
        job = Job(job_id=job_id, length=count if length is None else length, record_addr=record_addr, seed=seed)
        first = self.push(job)
        for descriptor in body:
            self.push(descriptor)
        if signal is None:
            self.push(Signal(irq=irq))
        elif signal is not False:
            self.push(signal)
        return first

    def retire(self, count):
        """Move head on after the hardware consumed count entries."""
        self.head += count

    def write_to(self, memory):
        """Copy every slot into a memory object with a write(addr, data) method."""
        for slot, data in self.slots.items():
            memory.write(self.base + DESC_BYTES * slot, data)

    def image(self):
        """(address, bytes) of the whole ring, empty slots zero."""
        data = bytearray(self.entries * DESC_BYTES)
        for slot, desc in self.slots.items():
            data[slot * DESC_BYTES : (slot + 1) * DESC_BYTES] = desc
        return self.base, bytes(data)

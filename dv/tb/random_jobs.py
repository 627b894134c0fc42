"""Random job generator for the top-level testbench"""

from dataclasses import dataclass, replace

import numpy as np

from model import encode as enc
from model import formats as fm
from model import gemm as model_gemm
from model import quant, sparse
from model.memory import RESP_DECERR, RESP_SLVERR

from .env import dma_load, dma_store, wait
from .operands import make_operand

MX_FLOAT_FORMATS = (fm.FMT_E5M2, fm.FMT_E4M3, fm.FMT_E3M2, fm.FMT_E2M3, fm.FMT_E2M1)
QUANT_FORMATS = (fm.FMT_MXINT8,) + MX_FLOAT_FORMATS
GAP = 64


def ceil_div(value, divisor):
    return -(-value // divisor)


def words(nbytes):
    return 32 * ceil_div(nbytes, 32)


@dataclass
class Features:
    """Switches of the generator.

    transpose adds transposed BF16 GEMM operands and conv_out_mem CONV and
    DWCONV results stored to system memory, both training-build features.
    errors is the share of jobs that get a fault. softmax adds a SOFTMAX
    task, with or without a VEC row scale behind it, to jobs that have two
    semaphores left. Its draws come from a generator of their own, so the
    other tasks of each job stay as they are without it. sparse adds a
    sparse GEMM or CONV task to jobs that have two semaphores left after
    the others, from a generator of its own in the same way.
    """

    training: bool = False
    transpose: bool = False
    conv_out_mem: bool = False
    errors: float = 0.3
    watchdog: bool = True
    softmax: bool = False
    sparse: bool = False


class Allocator:
    def __init__(self, base, limit):
        self.next = base
        self.limit = limit

    def take(self, size, align=32):
        addr = -(-self.next // align) * align
        if addr + size > self.limit:
            raise MemoryError(f"{size} bytes do not fit below 0x{self.limit:x}")
        self.next = addr + size
        return addr

    def room(self):
        return self.limit - self.next


class Task:
    """Descriptors of one piece of work, in the order they must keep."""

    def __init__(self, kind):
        self.kind = kind
        self.descs = []
        self.loads = []
        self.stores = []
        self.label = kind


class JobGenerator:
    """Builds random jobs of every descriptor kind against the model and the AXI memory.

    Every job gets its own system memory windows and the whole scratchpad.
    Its tasks take disjoint scratchpad ranges and semaphores of their own,
    and their descriptors are merged at random in ring order. Each WAIT is
    satisfied by descriptors placed before it.
    """

    def __init__(self, env, model, rng, features, source_base, dest_base):
        self.env = env
        self.model = model
        self.rng = rng
        self.features = features
        self.source_base = source_base
        self.dest_base = dest_base
        self.rows = env.rows
        self.cols = env.cols
        self.spm_bytes = env.spm_bytes
        self.jobs = 0
        self.errors_planned = []
        self.softmax_rng = np.random.default_rng([int(getattr(env, "seed", 0)) & 0xFFFFFFFF, source_base >> 20, 0x50F7])
        self.sparse_rng = np.random.default_rng([int(getattr(env, "seed", 0)) & 0xFFFFFFFF, source_base >> 20, 0x5A45])

    # Helpers

    def coin(self, probability=0.5):
        return self.rng.random() < probability

    def pick(self, options):
        return options[int(self.rng.integers(0, len(options)))]

    def randint(self, low, high):
        """Integer in [low, high], both ends included."""
        return int(self.rng.integers(low, high + 1))

    def garbage(self, nbytes):
        return bytearray(self.rng.integers(0, 256, nbytes, dtype=np.uint8).tobytes())

    def fp32_table(self, values, pitch):
        rows, cols = values.shape
        image = self.garbage((rows - 1) * pitch + 4 * cols)
        for row in range(rows):
            image[row * pitch : row * pitch + 4 * cols] = np.asarray(values[row], dtype="<f4").tobytes()
        return image

    def put(self, task, data, align=32, sem=None):
        """Stage bytes in system memory and load them into the scratchpad; returns the scratchpad address."""
        src = self.mem.take(len(data) + 128, 64) + self.randint(0, 63)
        self.env.load(self.model, src, bytes(data))
        dst = self.spm.take(len(data) + GAP, align)
        load = dma_load(src, dst, len(data), sem=sem)
        task.descs.append(load)
        task.loads.append(load)
        return dst

    def take(self, size, align=32):
        return self.spm.take(size + GAP, align)

    def store(self, task, spm_addr, nbytes, rows=1, spm_row=0, sem=None):
        row_bytes = nbytes + self.randint(0, 40) if rows > 1 else 0
        dst = self.dest.take((rows - 1) * row_bytes + nbytes + 128, 64) + self.randint(0, 63)
        store = dma_store(spm_addr, dst, nbytes, rows=rows, spm_row=spm_row, mem_row=row_bytes, sem=sem)
        task.descs.append(store)
        task.stores.append(store)
        return store

    # Tasks

    def dma_task(self, sems):
        task = Task("dma")
        nbytes = self.randint(1, 400)
        rows = self.randint(1, 4)
        planes = self.randint(1, 3)
        spm_row = nbytes + self.randint(0, 40)
        spm_plane = rows * spm_row + self.randint(0, 70)
        mem_row = self.pick([nbytes + self.randint(0, 200), max(1, nbytes // 2)])
        mem_plane = rows * mem_row + self.randint(0, 300)
        load = self.load_3d(task, nbytes, rows, planes, mem_row, spm_row, mem_plane, spm_plane, sems[0])
        task.descs.append(wait(enc.QUEUE_DMA, sems[0], 1))
        self.store_back(task, load)
        task.label = f"DMA {planes}x{rows}x{nbytes} spm 0x{load.spm_addr:x} mem 0x{load.mem_addr:x}"
        return task

    def load_3d(self, task, nbytes, rows, planes, mem_row, spm_row, mem_plane, spm_plane, sem, slack=32):
        """A 3D load of random bytes from an unaligned source, placed 0 to slack - 1 bytes into a fresh scratchpad range."""
        src_span = (planes - 1) * mem_plane + (rows - 1) * mem_row + nbytes
        spm_span = (planes - 1) * spm_plane + (rows - 1) * spm_row + nbytes
        src = self.mem.take(src_span + 128, 64) + self.randint(0, 63)
        self.env.load(self.model, src, bytes(self.garbage(src_span)))
        spm_addr = self.spm.take(spm_span + GAP, 1) + self.randint(0, slack - 1)
        self.spm.next += slack
        load = dma_load(src, spm_addr, nbytes, rows, planes, mem_row, spm_row, mem_plane, spm_plane, sem=sem)
        task.descs.append(load)
        task.loads.append(load)
        return load

    def store_back(self, task, load):
        """A 3D store of what a load brought in, to an unaligned destination with strides of its own."""
        dst_row = load.bytes + self.randint(0, 100)
        dst_plane = load.rows * dst_row + self.randint(0, 200)
        span = (load.planes - 1) * dst_plane + (load.rows - 1) * dst_row + load.bytes
        dst = self.dest.take(span + 128, 64) + self.randint(0, 63)
        store = dma_store(load.spm_addr, dst, load.bytes, load.rows, load.planes, dst_row, load.spm_row_stride, dst_plane,
                          load.spm_plane_stride)
        task.descs.append(store)
        task.stores.append(store)
        return store

    def bf16_codes(self, rows, k):
        # Import ml-dtypes here, since loading it takes about a second of CPU time and inference streams draw no BF16
        import ml_dtypes

        values = self.rng.standard_normal((rows, k)).astype(np.float32)
        padded = 4 * ceil_div(k, 4)
        codes = self.rng.integers(0, 1 << 16, size=(rows, padded)).astype(np.int64)
        codes[:, :k] = values.astype(ml_dtypes.bfloat16).view(np.uint16)
        return codes

    def gemm_operand(self, task, fmt, rows, k, sem, transposed=False):
        """Load one operand; returns (address, pitch, scale address, scale pitch)."""
        if fmt == fm.FMT_BF16:
            codes = self.bf16_codes(rows, k)
            if transposed:
                stored = codes[:, :k].T
                pitch = model_gemm.transposed_read_bytes(rows) + 32 * self.randint(0, 1)
                image = self.garbage((k - 1) * pitch + model_gemm.transposed_read_bytes(rows))
                for row in range(k):
                    packed = fm.pack_elements(fmt, stored[row])
                    image[row * pitch : row * pitch + len(packed)] = packed
            else:
                pitch = model_gemm.row_read_bytes(fmt, k) + 32 * self.randint(0, 1)
                image = self.garbage((rows - 1) * pitch + model_gemm.row_read_bytes(fmt, k))
                for row in range(rows):
                    packed = fm.pack_elements(fmt, codes[row])
                    image[row * pitch : row * pitch + len(packed)] = packed
            return self.put(task, image, sem=sem), pitch, 0, 0
        operand = make_operand(self.rng, fmt, rows, k, spread=float(self.pick([0.5, 1.0, 4.0])))
        operand = replace(operand, pitch=operand.pitch + 32 * self.randint(0, 1))
        read = model_gemm.row_read_bytes(fmt, k)
        image = self.garbage((rows - 1) * operand.pitch + read)
        packed = operand.element_bytes()
        image[: len(packed)] = packed
        scale_pitch = operand.blocks + self.randint(0, 3)
        addr = self.put(task, image, sem=sem)
        scale_addr = self.put(task, model_gemm.pack_scales(operand.scales, scale_pitch), align=1, sem=sem)
        return addr, operand.pitch, scale_addr, scale_pitch

    def gemm_task(self, sems):
        task = Task("gemm")
        features = self.features
        choices = ["int8", "mx", "mx"] + (["bf16"] if features.training else [])
        kind = self.pick(choices)
        if kind == "int8":
            fmt_a = fmt_b = fm.FMT_MXINT8
        elif kind == "mx":
            fmt_a, fmt_b = self.pick(MX_FLOAT_FORMATS), self.pick(MX_FLOAT_FORMATS)
        else:
            fmt_a = fmt_b = fm.FMT_BF16
        m = self.randint(1, 2 * self.rows + 3)
        n = self.randint(1, 2 * self.cols + 3)
        k = self.randint(1, 260)
        trans_a = trans_b = 0
        if kind == "bf16" and features.transpose:
            trans_a, trans_b = int(self.coin(0.5)), int(self.coin(0.5))
        loads_sem, done_sem = sems[0], sems[1]
        a_addr, a_pitch, a_scale, a_scale_pitch = self.gemm_operand(task, fmt_a, m, k, loads_sem, bool(trans_a))
        b_addr, b_pitch, b_scale, b_scale_pitch = self.gemm_operand(task, fmt_b, n, k, loads_sem, bool(trans_b))
        out_pitch = words(4 * n) + 32 * self.randint(0, 1)
        out_span = (m - 1) * out_pitch + words(4 * n)
        init = self.coin(0.3)
        if init:
            values = (self.rng.standard_normal((m, n)) * 4).astype(np.float32)
            image = self.fp32_table(values, out_pitch)
            image += self.garbage(out_span - len(image))
            out_addr = self.put(task, image, sem=loads_sem)
        else:
            out_addr = self.take(out_span)
        task.descs.append(wait(enc.QUEUE_ARRAY, loads_sem, len(task.loads)))
        out_mem = features.training and self.coin(0.3)
        out_mem_addr = self.dest.take(m * out_pitch + 64, 64) if out_mem else 0

        def gemm(k_first, k_count, acc, kind_out, sem):
            if fmt_a == fm.FMT_BF16:
                a_step = k_first * (a_pitch if trans_a else 2)
                b_step = k_first * (b_pitch if trans_b else 2)
                scale_step = 0
            else:
                a_step = k_first // 32 * model_gemm.block_bytes(fmt_a)
                b_step = k_first // 32 * model_gemm.block_bytes(fmt_b)
                scale_step = k_first // 32
            return enc.Gemm(
                fmt_a=fmt_a, fmt_b=fmt_b, acc=acc, out_kind=kind_out, panel=self.randint(1, 3), trans_a=trans_a, trans_b=trans_b,
                m=m, n=n, k=k_count, a_addr=a_addr + a_step, a_scale_addr=a_scale + scale_step if fmt_a != fm.FMT_BF16 else 0,
                b_addr=b_addr + b_step, b_scale_addr=b_scale + scale_step if fmt_b != fm.FMT_BF16 else 0, out_addr=out_addr,
                a_pitch=a_pitch, b_pitch=b_pitch, out_pitch=out_pitch,
                a_scale_pitch=a_scale_pitch if fmt_a != fm.FMT_BF16 else 0, b_scale_pitch=b_scale_pitch if fmt_b != fm.FMT_BF16 else 0,
                out_mem_addr=out_mem_addr if kind_out else 0, **enc.signal_fields(sem),
            )

        # Split K where the second part's operand addresses stay 32-byte aligned
        step = 16 if fmt_a == fm.FMT_BF16 else 128
        split = k > step and self.coin(0.5)
        mode = "whole"
        if split:
            k1 = step * self.randint(1, (k - 1) // step)
            if self.coin(0.5) or len(sems) < 4:
                mode = "chained"
                task.descs.append(gemm(0, k1, int(init), 0, done_sem))
                task.descs.append(gemm(k1, k - k1, 1, int(out_mem), done_sem))
                gemms = 2
            else:
                mode = "stored"
                task.descs.append(gemm(0, k1, int(init), 0, sems[2]))
                task.descs.append(wait(enc.QUEUE_DMA, sems[2], 1))
                self.store(task, out_addr, 4 * n, rows=m, spm_row=out_pitch, sem=sems[3])
                task.descs.append(wait(enc.QUEUE_ARRAY, sems[3], 1))
                task.descs.append(gemm(k1, k - k1, 1, int(out_mem), done_sem))
                gemms = 1
        else:
            task.descs.append(gemm(0, k, int(init), int(out_mem), done_sem))
            gemms = 1
        if not out_mem:
            task.descs.append(wait(enc.QUEUE_DMA, done_sem, gemms))
            self.store(task, out_addr, 4 * n, rows=m, spm_row=out_pitch)
        task.out_mem = (out_mem_addr, m * out_pitch) if out_mem else None
        names = fm.FORMAT_NAMES
        task.label = (f"GEMM {names[fmt_a]}{'^T' if trans_a else ''} x {names[fmt_b]}{'^T' if trans_b else ''} M={m} N={n} K={k} "
                      f"{mode}{' acc=load' if init else ''}{' out=mem' if out_mem else ''}")
        return task

    def conv_task(self, sems, depthwise):
        task = Task("dwconv" if depthwise else "conv")
        fmt_a, fmt_b = self.pick([(fm.FMT_MXINT8, fm.FMT_MXINT8), (self.pick(MX_FLOAT_FORMATS), self.pick(MX_FLOAT_FORMATS))])
        c_in = self.randint(1, 40)
        c_out = c_in if depthwise else self.randint(1, 2 * self.cols + 1)
        in_h, in_w = self.randint(2, 7), self.randint(2, 7)
        stride = self.randint(1, 3)
        kernel_h, kernel_w = self.randint(1, min(5, in_h)), self.randint(1, min(5, in_w))
        pad = self.randint(0, min(kernel_h, kernel_w) - 1)
        out_h = (in_h + 2 * pad - kernel_h) // stride + 1
        out_w = (in_w + 2 * pad - kernel_w) // stride + 1
        nb = ceil_div(c_in, 32)
        taps = kernel_h * kernel_w
        pixel_read = words(nb * model_gemm.block_bytes(fmt_a))
        tap_read = words(nb * model_gemm.block_bytes(fmt_b))
        loads_sem, done_sem = sems[0], sems[1]

        # Input pixels with random codes in the channels past C_in
        codes, scales, _ = quant.quantize_matrix(fmt_a, self.rng.standard_normal((in_h * in_w, c_in)) * 2)
        codes[:, c_in:] = self.rng.integers(0, 1 << fm.element_bits(fmt_a), size=codes[:, c_in:].shape)
        pixel_pitch = pixel_read + 32 * self.randint(0, 1)
        image = self.garbage((in_h * in_w - 1) * pixel_pitch + pixel_read)
        for pixel in range(in_h * in_w):
            packed = fm.pack_elements(fmt_a, codes[pixel])
            image[pixel * pixel_pitch : pixel * pixel_pitch + len(packed)] = packed
        ifm_addr = self.put(task, image, sem=loads_sem)
        ifm_scale_pitch = nb + self.randint(0, 2)
        ifm_scale_addr = self.put(task, model_gemm.pack_scales(scales, ifm_scale_pitch), align=1, sem=loads_sem)

        # Weights, one row of blocks per tap
        weight_rows = taps if depthwise else c_out * taps
        codes, scales, _ = quant.quantize_matrix(fmt_b, self.rng.standard_t(3, (weight_rows, c_in)))
        codes[:, c_in:] = self.rng.integers(0, 1 << fm.element_bits(fmt_b), size=codes[:, c_in:].shape)
        if depthwise:
            w_pitch = tap_read + 32 * self.randint(0, 1)
            w_scale_pitch = nb + self.randint(0, 2)
            w_image = self.garbage((taps - 1) * w_pitch + tap_read)
            for tap in range(taps):
                packed = fm.pack_elements(fmt_b, codes[tap])
                w_image[tap * w_pitch : tap * w_pitch + len(packed)] = packed
            w_scales = model_gemm.pack_scales(scales, w_scale_pitch)
        else:
            w_pitch = taps * tap_read + 32 * self.randint(0, 1)
            w_scale_pitch = taps * nb + self.randint(0, 3)
            w_image = self.garbage((c_out - 1) * w_pitch + taps * tap_read)
            for row in range(weight_rows):
                channel, tap = divmod(row, taps)
                at = channel * w_pitch + tap * tap_read
                packed = fm.pack_elements(fmt_b, codes[row])
                w_image[at : at + len(packed)] = packed
            w_scales = model_gemm.pack_scales(scales.reshape(c_out, taps * nb), w_scale_pitch)
        w_addr = self.put(task, w_image, sem=loads_sem)
        w_scale_addr = self.put(task, w_scales, align=1, sem=loads_sem)

        # Output, with loaded partial sums or random bytes
        pixels = out_h * out_w
        out_pitch = words(4 * c_out) + 32 * self.randint(0, 1)
        out_span = (pixels - 1) * out_pitch + words(4 * c_out)
        acc = self.coin(0.3)
        if acc:
            image = self.fp32_table((self.rng.standard_normal((pixels, c_out)) * 4).astype(np.float32), out_pitch)
        else:
            image = bytearray()
        image += self.garbage(out_span - len(image))
        out_addr = self.put(task, image, sem=loads_sem)
        out_mem = self.features.conv_out_mem and self.coin(0.3)
        out_mem_addr = self.dest.take(pixels * out_pitch + 64, 64) if out_mem else 0
        task.descs.append(wait(enc.QUEUE_ARRAY, loads_sem, len(task.loads)))
        cls = enc.DwConv if depthwise else enc.Conv
        task.descs.append(cls(
            fmt_a=fmt_a, fmt_b=fmt_b, acc=int(acc), out_kind=int(out_mem), kernel_h_m1=kernel_h - 1, kernel_w_m1=kernel_w - 1,
            stride_m1=stride - 1, pad=pad, c_in=c_in, c_out=c_out, in_h=in_h, in_w=in_w, out_h=out_h, out_w=out_w,
            ifm_addr=ifm_addr, ifm_scale_addr=ifm_scale_addr, w_addr=w_addr, w_scale_addr=w_scale_addr, out_addr=out_addr,
            pixel_pitch=pixel_pitch, w_pitch=w_pitch, out_pitch=out_pitch, ifm_scale_pitch=ifm_scale_pitch,
            w_scale_pitch=w_scale_pitch, out_mem_addr=out_mem_addr, **enc.signal_fields(done_sem),
        ))
        if not out_mem:
            task.descs.append(wait(enc.QUEUE_DMA, done_sem, 1))
            self.store(task, out_addr, out_span)
        task.out_mem = (out_mem_addr, pixels * out_pitch) if out_mem else None
        names = fm.FORMAT_NAMES
        task.label = (f"{'DWCONV' if depthwise else 'CONV'} {names[fmt_a]} x {names[fmt_b]} C={c_in}->{c_out} {in_h}x{in_w} "
                      f"k{kernel_h}x{kernel_w} s{stride} p{pad}{' acc=load' if acc else ''}{' out=mem' if out_mem else ''}")
        return task

    def vec_task(self, sems, trap=False):
        task = Task("vec")
        rows, cols = self.randint(1, 9), self.randint(1, 40)
        loads_sem, done_sem = sems[0], sems[1]
        values = (self.rng.standard_normal((rows, cols)) * 3).astype(np.float32)
        flag_mode = self.pick([enc.FLAGS_IGNORE, enc.FLAGS_STICKY, enc.FLAGS_STICKY, enc.FLAGS_TRAP])
        if trap:
            flag_mode = enc.FLAGS_TRAP
            values[self.randint(0, rows - 1), self.randint(0, cols - 1)] = np.nan
        elif flag_mode != enc.FLAGS_TRAP and self.coin(0.3):
            values.reshape(-1)[self.randint(0, rows * cols - 1)] = self.pick([np.inf, -np.inf, np.nan, 3.0e38, 1e-41])
        src_pitch = words(4 * cols) + 32 * self.randint(0, 1)
        res_pitch = words(4 * cols) + 32 * self.randint(0, 1)
        src_addr = self.put(task, self.fp32_table(values, src_pitch), sem=loads_sem)
        res = (self.rng.standard_normal((rows, cols)) * 3).astype(np.float32)
        res_addr = self.put(task, self.fp32_table(res, res_pitch), sem=loads_sem)
        scale_addr = self.put(task, (self.rng.standard_normal(cols) * 2).astype("<f4").tobytes(), sem=loads_sem)
        bias_addr = self.put(task, (self.rng.standard_normal(cols) * 2).astype("<f4").tobytes(), sem=loads_sem)
        ops = self.randint(0, 31)
        if ops & enc.VEC_RELU and ops & enc.VEC_GELU:
            ops &= ~self.pick([enc.VEC_RELU, enc.VEC_GELU])
        if trap:
            ops = enc.VEC_BIAS
        place = self.pick(["new", "new", "src", "res"])
        if place == "src":
            dst_addr, dst_pitch = src_addr, src_pitch
        elif place == "res" and ops & enc.VEC_RESIDUAL:
            dst_addr, dst_pitch = res_addr, res_pitch
        else:
            place = "new"
            dst_pitch = words(4 * cols) + 32 * self.randint(0, 1)
            dst_addr = self.take((rows - 1) * dst_pitch + 4 * cols)
        task.descs.append(wait(enc.QUEUE_VQ, loads_sem, len(task.loads)))
        task.descs.append(enc.Vec(
            ops=ops, flag_mode=flag_mode, rows=rows, cols=cols, src_addr=src_addr, dst_addr=dst_addr, res_addr=res_addr,
            scale_addr=scale_addr, bias_addr=bias_addr, src_pitch=src_pitch, dst_pitch=dst_pitch, res_pitch=res_pitch,
            **enc.signal_fields(done_sem),
        ))
        task.descs.append(wait(enc.QUEUE_DMA, done_sem, 1))
        self.store(task, dst_addr, 4 * cols, rows=rows, spm_row=dst_pitch)
        task.label = f"VEC ops 0x{ops:02x} {rows}x{cols} flags {flag_mode} dst {place}{' trap' if trap else ''}"
        return task

    def quant_task(self, sems):
        task = Task("quant")
        training = self.features.training
        rows, cols = self.randint(1, 40), self.randint(1, 70)
        fmt = self.pick(QUANT_FORMATS)
        axis = int(training and self.coin(0.4))
        round_mode = int(training and self.coin(0.4))
        loads_sem, done_sem = sems[0], sems[1]
        values = (self.rng.standard_normal((rows, cols)) * float(self.pick([1e-3, 1.0, 100.0]))).astype(np.float32)
        if self.coin(0.2):
            values.reshape(-1)[self.randint(0, rows * cols - 1)] = self.pick([np.inf, np.nan, 1e-40])
        src_pitch = words(4 * cols) + 32 * self.randint(0, 1)
        src_addr = self.put(task, self.fp32_table(values, src_pitch), sem=loads_sem)
        element_rows, nb = (rows, ceil_div(cols, 32)) if axis == 0 else (cols, ceil_div(rows, 32))
        dst_pitch = words(nb * model_gemm.block_bytes(fmt)) + 32 * self.randint(0, 1)
        scale_pitch = nb + self.randint(0, 3)
        dst = self.take(element_rows * dst_pitch)
        scales = self.take(element_rows * scale_pitch, 1)
        task.descs.append(wait(enc.QUEUE_VQ, loads_sem, len(task.loads)))
        task.descs.append(enc.Quant(
            fmt=fmt, axis=axis, round=round_mode, flag_mode=self.pick([enc.FLAGS_IGNORE, enc.FLAGS_STICKY]), rows=rows, cols=cols,
            src_addr=src_addr, dst_addr=dst, scale_addr=scales, src_pitch=src_pitch, dst_pitch=dst_pitch, scale_pitch=scale_pitch,
            **enc.signal_fields(done_sem),
        ))
        task.descs.append(wait(enc.QUEUE_DMA, done_sem, 1))
        block = model_gemm.block_bytes(fmt)
        self.store(task, dst, nb * block, rows=element_rows, spm_row=dst_pitch)
        self.store(task, scales, nb, rows=element_rows, spm_row=scale_pitch)
        task.label = f"QUANT {fm.FORMAT_NAMES[fmt]} {rows}x{cols} axis {axis} round {round_mode}"
        return task

    def softmax_scores(self, rows, cols, flag_mode):
        spread = float(self.pick([0.5, 4.0, 40.0]))
        scores = (self.rng.standard_normal((rows, cols)) * spread).astype(np.float32)
        if self.coin(0.2):
            scores.reshape(-1)[self.randint(0, rows * cols - 1)] = -np.inf
        if flag_mode != enc.FLAGS_TRAP and self.coin(0.15):
            scores.reshape(-1)[self.randint(0, rows * cols - 1)] = self.pick([np.nan, np.inf])
        return scores

    def softmax_task(self, sems):
        """One or two SOFTMAX on one statistics range, a VEC row scale behind them or one on loaded statistics, and stores."""
        task = Task("softmax")
        training = self.features.training
        loads_sem, done_sem = sems[0], sems[1]
        rows, cols = self.randint(1, 12), self.randint(1, 80)
        vector = words(4 * rows)
        stats_image = self.garbage(4 * vector)
        kind = self.pick(["single", "chain", "loaded", "rowscale"])
        if kind in ("loaded", "rowscale"):
            values = np.concatenate([self.rng.integers(-20, 20, (2, rows)).astype(np.float32),
                                     self.rng.uniform(0.5, 8.0, (2, rows)).astype(np.float32)])
            values = values[[0, 2, 1, 3]]
            if self.coin(0.3):
                values[self.randint(0, 3), self.randint(0, rows - 1)] = self.pick([np.nan, np.inf, -np.inf, 0.0, 1e-40])
            for k in range(4):
                stats_image[k * vector : k * vector + 4 * rows] = values[k].astype("<f4").tobytes()
        stats = self.put(task, stats_image, sem=loads_sem)
        descs = []
        labels = []
        if kind != "rowscale":
            for number in range(2 if kind == "chain" else 1):
                fmt = self.pick([7, 7] + list(QUANT_FORMATS))
                flag_mode = self.pick([enc.FLAGS_IGNORE, enc.FLAGS_STICKY, enc.FLAGS_STICKY, enc.FLAGS_TRAP])
                scores = self.softmax_scores(rows, cols, flag_mode)
                src_pitch = words(4 * cols) + 32 * self.randint(0, 1)
                src = self.put(task, self.fp32_table(scores, src_pitch), sem=loads_sem)
                init = int(kind == "single" or (kind == "chain" and number == 0))
                round_mode = int(training and fmt != 7 and self.coin(0.4))
                causal = int(self.coin(0.3))
                q0, k0 = self.randint(0, 40), self.randint(0, 40)
                scale_addr = scale_pitch = 0
                if fmt == 7:
                    if self.coin(0.3):
                        dst, dst_pitch = src, src_pitch
                    else:
                        dst_pitch = words(4 * cols) + 32 * self.randint(0, 1)
                        dst = self.take((rows - 1) * dst_pitch + 4 * cols)
                    row_bytes = 4 * cols
                else:
                    nb = ceil_div(cols, 32)
                    row_bytes = nb * model_gemm.block_bytes(fmt)
                    dst_pitch = words(row_bytes) + 32 * self.randint(0, 1)
                    dst = self.take(rows * dst_pitch)
                    scale_pitch = nb + self.randint(0, 3)
                    scale_addr = self.take(rows * scale_pitch, 1)
                scale = float(self.pick([1.0, 0.125, 0.3, -0.5]))
                descs.append(enc.Softmax(
                    fmt=fmt, round=round_mode, flag_mode=flag_mode, init=init, norm=int(self.coin(0.5)), causal=causal, rows=rows, cols=cols,
                    src_addr=src, dst_addr=dst, scale_addr=scale_addr, src_pitch=src_pitch, dst_pitch=dst_pitch, scale_pitch=scale_pitch,
                    stats_addr=stats, scale=int(np.array(scale, dtype=np.float32).view(np.uint32)), q0=q0 if causal else 0,
                    k0=k0 if causal else 0, **enc.signal_fields(done_sem),
                ))
                labels.append(f"{fm.FORMAT_NAMES[fmt]}{' init' if init else ''}{' causal' if causal else ''}")
                self.stores_after.append((dst, row_bytes, rows, dst_pitch))
                if fmt != 7:
                    self.stores_after.append((scale_addr, ceil_div(cols, 32), rows, scale_pitch))
        if kind == "rowscale" or self.coin(0.6):
            vec_cols = self.randint(1, 40)
            pitch = words(4 * vec_cols) + 32 * self.randint(0, 1)
            values = (self.rng.standard_normal((rows, vec_cols)) * 3).astype(np.float32)
            src = self.put(task, self.fp32_table(values, pitch), sem=loads_sem)
            res = self.put(task, self.fp32_table((self.rng.standard_normal((rows, vec_cols)) * 3).astype(np.float32), pitch), sem=loads_sem)
            ops = self.pick([0, 0, enc.VEC_RESIDUAL, enc.VEC_RELU, enc.VEC_RESIDUAL | enc.VEC_GELU])
            dst = src if self.coin(0.3) else self.take(rows * pitch)
            rowscale = self.pick([1, 2])
            descs.append(enc.Vec(ops=ops, rowscale=rowscale, flag_mode=self.pick([enc.FLAGS_IGNORE, enc.FLAGS_STICKY]), rows=rows, cols=vec_cols,
                                 src_addr=src, dst_addr=dst, res_addr=res, src_pitch=pitch, dst_pitch=pitch, res_pitch=pitch, stats_addr=stats,
                                 **enc.signal_fields(done_sem)))
            labels.append(f"VEC rowscale {('alpha', 'recip')[rowscale - 1]} ops 0x{ops:02x}")
            self.stores_after.append((dst, 4 * vec_cols, rows, pitch))
        self.stores_after.append((stats, 4 * vector, 1, 0))
        task.descs.append(wait(enc.QUEUE_VQ, loads_sem, len(task.loads)))
        task.descs += descs
        task.descs.append(wait(enc.QUEUE_DMA, done_sem, len(descs)))
        for addr, nbytes, count, pitch in self.stores_after:
            self.store(task, addr, nbytes, rows=count, spm_row=pitch)
        task.label = f"SOFTMAX task {kind} {rows}x{cols}: " + ", ".join(labels)
        return task

    def add_softmax(self, body, notes, sems):
        """Draw a softmax task from its own generator and merge it into a finished body, keeping its order."""
        if len(sems) < 2:
            return
        saved = self.rng
        self.rng = self.softmax_rng
        self.stores_after = []
        try:
            task = self.softmax_task(sems[:2])
        except MemoryError:
            task = None
        finally:
            self.rng = saved
        if task is None:
            return
        places = np.sort(self.softmax_rng.integers(0, len(body) + 1, len(task.descs)))
        for offset, (place, desc) in enumerate(zip(places, task.descs)):
            body.insert(int(place) + offset, desc)
        notes.append(task.label)

    def pruned_codes(self, fmt, rows, cols):
        """Student-t values with the two largest of every four along a row kept, quantized to fmt."""
        values = self.rng.standard_t(3, (rows, cols))
        padded = np.zeros((rows, ceil_div(cols, 4) * 4))
        padded[:, :cols] = values
        groups = padded.reshape(rows, -1, 4)
        order = np.argsort(-np.abs(groups), axis=-1, kind="stable")
        keep = np.zeros(groups.shape, dtype=bool)
        np.put_along_axis(keep, order[..., :2], True, axis=-1)
        pruned = np.where(keep, groups, 0.0).reshape(rows, -1)[:, :cols]
        codes, scales, _ = quant.quantize_matrix(fmt, pruned.astype(np.float32))
        return codes, scales

    def compressed_rows(self, task, fmt, codes, scales, limit, segment, sem, shared=False):
        """Load compressed rows, index rows and scales; returns the descriptor fields.

        Stored values at or past limit (within each segment) get random
        codes, which the array must replace by zero. With shared, every row
        takes the indices of the first row (idx_pitch 0), which is legal
        whatever the stored values hold.
        """
        operand = sparse.compress_operand(fmt, codes, scales)
        rows, blocks = operand.words.shape
        keep = sparse.keep_below(operand.words, limit, segment)
        values = np.where(keep, operand.values, self.rng.integers(0, 1 << fm.element_bits(fmt), operand.values.shape))
        read = sparse.row_read_bytes(fmt, blocks)
        pitch = 0 if rows == 1 and self.coin(0.2) else read + 32 * self.randint(0, 1)
        image = self.garbage((rows - 1) * pitch + read)
        for row in range(rows):
            packed = fm.pack_elements(fmt, values[row])
            image[row * pitch : row * pitch + len(packed)] = packed
        b_addr = self.put(task, image, sem=sem)
        index_bytes = sparse.index_row_bytes(blocks)
        idx_pitch = 0 if shared else words(index_bytes) + 32 * self.randint(0, 1)
        index_rows = 1 if shared else rows
        image = self.garbage((index_rows - 1) * idx_pitch + index_bytes)
        for row in range(index_rows):
            image[row * idx_pitch : row * idx_pitch + index_bytes] = sparse.index_bytes(operand.words[row])
        idx_addr = self.put(task, image, sem=sem)
        scale_pitch = blocks + self.randint(0, 3)
        scale_addr = self.put(task, model_gemm.pack_scales(operand.scales, scale_pitch), align=1, sem=sem)
        return dict(addr=b_addr, pitch=pitch, scale_addr=scale_addr, scale_pitch=scale_pitch, idx_addr=idx_addr, idx_pitch=idx_pitch)

    def sparse_gemm_task(self, sems):
        """A GEMM with 2:4 B, whole or split along K with acc=load."""
        task = Task("sparse_gemm")
        fmt_a, fmt_b = self.pick([(fm.FMT_MXINT8, fm.FMT_MXINT8), (self.pick(MX_FLOAT_FORMATS), self.pick(MX_FLOAT_FORMATS))])
        m = self.randint(1, 2 * self.rows + 3)
        n = self.randint(1, 2 * self.cols + 3)
        k = self.randint(1, 600)
        loads_sem, done_sem = sems[0], sems[1]
        a_addr, a_pitch, a_scale, a_scale_pitch = self.gemm_operand(task, fmt_a, m, k, loads_sem)
        codes, scales = self.pruned_codes(fmt_b, n, k)
        shared = self.coin(0.15)
        b = self.compressed_rows(task, fmt_b, codes, scales, k, None, loads_sem, shared)
        out_pitch = words(4 * n) + 32 * self.randint(0, 1)
        out_span = (m - 1) * out_pitch + words(4 * n)
        init = self.coin(0.3)
        if init:
            image = self.fp32_table((self.rng.standard_normal((m, n)) * 4).astype(np.float32), out_pitch)
            image += self.garbage(out_span - len(image))
            out_addr = self.put(task, image, sem=loads_sem)
        else:
            out_addr = self.take(out_span)
        task.descs.append(wait(enc.QUEUE_ARRAY, loads_sem, len(task.loads)))

        def gemm(k_first, k_count, acc):
            blocks = k_first // 32
            return enc.Gemm(
                fmt_a=fmt_a, fmt_b=fmt_b, acc=acc, sparse=1, panel=self.randint(1, 3), m=m, n=n, k=k_count,
                a_addr=a_addr + blocks * model_gemm.block_bytes(fmt_a), a_scale_addr=a_scale + blocks, a_pitch=a_pitch,
                a_scale_pitch=a_scale_pitch, b_addr=b["addr"] + blocks * sparse.block_bytes(fmt_b), b_scale_addr=b["scale_addr"] + blocks,
                b_pitch=b["pitch"], b_scale_pitch=b["scale_pitch"], out_addr=out_addr, out_pitch=out_pitch,
                **enc.index_fields(b["idx_addr"] + blocks * sparse.INDEX_BYTES_PER_BLOCK, b["idx_pitch"]), **enc.signal_fields(done_sem),
            )

        # Split K where the second part's A, B and index addresses stay 32-byte aligned for every format
        step = 256
        split = k > step and self.coin(0.5)
        if split:
            k1 = step * self.randint(1, (k - 1) // step)
            task.descs += [gemm(0, k1, int(init)), gemm(k1, k - k1, 1)]
        else:
            task.descs.append(gemm(0, k, int(init)))
        task.descs.append(wait(enc.QUEUE_DMA, done_sem, 2 if split else 1))
        self.store(task, out_addr, 4 * n, rows=m, spm_row=out_pitch)
        names = fm.FORMAT_NAMES
        task.label = (f"sparse GEMM {names[fmt_a]} x {names[fmt_b]} M={m} N={n} K={k}{' split' if split else ''}{' acc=load' if init else ''}"
                      f"{' idx_pitch 0' if shared else ''}")
        return task

    def sparse_conv_task(self, sems):
        """A CONV with 2:4 weights along the channels, every tap's compressed blocks back to back."""
        task = Task("sparse_conv")
        fmt_a, fmt_b = self.pick([(fm.FMT_MXINT8, fm.FMT_MXINT8), (self.pick(MX_FLOAT_FORMATS), self.pick(MX_FLOAT_FORMATS))])
        c_in = self.randint(1, 70)
        c_out = self.randint(1, 2 * self.cols + 1)
        in_h, in_w = self.randint(2, 7), self.randint(2, 7)
        stride = self.randint(1, 4)
        kernel_h, kernel_w = self.randint(1, min(5, in_h)), self.randint(1, min(5, in_w))
        pad = self.randint(0, min(kernel_h, kernel_w) - 1)
        out_h = (in_h + 2 * pad - kernel_h) // stride + 1
        out_w = (in_w + 2 * pad - kernel_w) // stride + 1
        nb = ceil_div(c_in, 32)
        taps = kernel_h * kernel_w
        loads_sem, done_sem = sems[0], sems[1]

        # Input pixels with random codes in the channels past C_in
        codes, scales, _ = quant.quantize_matrix(fmt_a, self.rng.standard_normal((in_h * in_w, c_in)) * 2)
        codes[:, c_in:] = self.rng.integers(0, 1 << fm.element_bits(fmt_a), size=codes[:, c_in:].shape)
        pixel_read = words(nb * model_gemm.block_bytes(fmt_a))
        pixel_pitch = pixel_read + 32 * self.randint(0, 1)
        image = self.garbage((in_h * in_w - 1) * pixel_pitch + pixel_read)
        for pixel in range(in_h * in_w):
            packed = fm.pack_elements(fmt_a, codes[pixel])
            image[pixel * pixel_pitch : pixel * pixel_pitch + len(packed)] = packed
        ifm_addr = self.put(task, image, sem=loads_sem)
        ifm_scale_pitch = nb + self.randint(0, 2)
        ifm_scale_addr = self.put(task, model_gemm.pack_scales(scales, ifm_scale_pitch), align=1, sem=loads_sem)

        # Weights pruned per tap, one compressed row of taps * nb blocks per output channel
        codes, scales = self.pruned_codes(fmt_b, c_out * taps, c_in)
        weights = codes.reshape(c_out, taps * nb * 32)
        w = self.compressed_rows(task, fmt_b, weights, scales.reshape(c_out, taps * nb), c_in, nb * 32, loads_sem)

        # Output, with loaded partial sums or random bytes
        pixels = out_h * out_w
        out_pitch = words(4 * c_out) + 32 * self.randint(0, 1)
        out_span = (pixels - 1) * out_pitch + words(4 * c_out)
        acc = self.coin(0.3)
        image = self.fp32_table((self.rng.standard_normal((pixels, c_out)) * 4).astype(np.float32), out_pitch) if acc else bytearray()
        image += self.garbage(out_span - len(image))
        out_addr = self.put(task, image, sem=loads_sem)
        task.descs.append(wait(enc.QUEUE_ARRAY, loads_sem, len(task.loads)))
        task.descs.append(enc.Conv(
            fmt_a=fmt_a, fmt_b=fmt_b, acc=int(acc), sparse=1, kernel_h_m1=kernel_h - 1, kernel_w_m1=kernel_w - 1, stride_m1=stride - 1,
            pad=pad, c_in=c_in, c_out=c_out, in_h=in_h, in_w=in_w, out_h=out_h, out_w=out_w, ifm_addr=ifm_addr,
            ifm_scale_addr=ifm_scale_addr, w_addr=w["addr"], w_scale_addr=w["scale_addr"], out_addr=out_addr, pixel_pitch=pixel_pitch,
            w_pitch=w["pitch"], out_pitch=out_pitch, ifm_scale_pitch=ifm_scale_pitch, w_scale_pitch=w["scale_pitch"],
            **enc.index_fields(w["idx_addr"], w["idx_pitch"]), **enc.signal_fields(done_sem),
        ))
        task.descs.append(wait(enc.QUEUE_DMA, done_sem, 1))
        self.store(task, out_addr, out_span)
        names = fm.FORMAT_NAMES
        task.label = (f"sparse CONV {names[fmt_a]} x {names[fmt_b]} C={c_in}->{c_out} {in_h}x{in_w} k{kernel_h}x{kernel_w} s{stride} p{pad}"
                      f"{' acc=load' if acc else ''}")
        return task

    def add_sparse(self, body, notes, sems):
        """Draw a sparse GEMM or CONV task from its own generator and merge it into a finished body, keeping its order."""
        if len(sems) < 2:
            return
        saved = self.rng
        self.rng = self.sparse_rng
        try:
            task = self.sparse_gemm_task(sems[:2]) if self.coin(0.6) else self.sparse_conv_task(sems[:2])
        except MemoryError:
            task = None
        finally:
            self.rng = saved
        if task is None:
            return
        places = np.sort(self.sparse_rng.integers(0, len(body) + 1, len(task.descs)))
        for offset, (place, desc) in enumerate(zip(places, task.descs)):
            body.insert(int(place) + offset, desc)
        notes.append(task.label)

    # Faults

    def illegal(self):
        """One descriptor that the decoder rejects, and its label."""
        kind = self.randint(0, 3)
        if kind == 0:
            return enc.raw(bytes([self.pick([0x00, 0x04, 0x12, 0x23, 0x33, 0x7F])]) + bytes(63)), "unknown opcode"
        if kind == 1:
            return enc.Vec(ops=enc.VEC_RELU, rows=0, cols=4, src_addr=0, dst_addr=0x100), "VEC with rows 0"
        if kind == 2:
            return enc.Gemm(fmt_a=0, fmt_b=0, m=1, n=1, k=32, a_addr=0x10, b_addr=0x40, out_addr=0x80, a_pitch=32, b_pitch=32, out_pitch=32), "misaligned GEMM"
        return enc.DmaLoad(mem_addr=0x1000, spm_addr=self.spm_bytes - 8, bytes=64), "DMA load past the scratchpad"

    def add_error(self, lo, hi, resp, on_read):
        line = lo // 64 * 64
        self.env.add_error(self.model, line, line + 64, resp, on_read=on_read, on_write=not on_read)

    # Jobs

    def open_job(self):
        """Give the next job its own system memory windows and the whole scratchpad; returns the semaphores in random order."""
        self.mem = Allocator(self.source_base + self.jobs * 0x80000, self.source_base + (self.jobs + 1) * 0x80000)
        self.dest = Allocator(self.dest_base + self.jobs * 0x40000, self.dest_base + (self.jobs + 1) * 0x40000)
        self.spm = Allocator(self.randint(0, 8) * 32, self.spm_bytes)
        self.jobs += 1
        return [int(s) for s in self.rng.permutation(8)]

    def job(self, job_id, record_addr):
        """Body of one random job and a description of what it holds."""
        sems = self.open_job()
        spare = sems.pop()
        makers = [
            ("dma", 2, lambda s: self.dma_task(s)),
            ("gemm", 4, lambda s: self.gemm_task(s)),
            ("conv", 2, lambda s: self.conv_task(s, False)),
            ("dwconv", 2, lambda s: self.conv_task(s, True)),
            ("vec", 2, lambda s: self.vec_task(s)),
            ("quant", 2, lambda s: self.quant_task(s)),
        ]
        fault = None
        if self.coin(self.features.errors):
            fault = self.pick(["read", "write", "record", "illegal", "trap", "out_mem"] + (["watchdog"] if self.features.watchdog else []))
        trap_sems = [sems.pop(), sems.pop()] if fault == "trap" else None
        tasks = []
        for _ in range(self.randint(1, 3)):
            name, need, make = self.pick(makers)
            if len(sems) < 2:
                break
            taken, sems = sems[:need], sems[need:]
            try:
                tasks.append(make(taken))
            except MemoryError:
                break
        if fault == "trap":
            tasks.append(self.vec_task(trap_sems, trap=True))
        if fault == "out_mem" and not any(getattr(task, "out_mem", None) for task in tasks):
            fault = "write"
        body = self.merge(tasks)
        notes = [task.label for task in tasks]

        # Add a WAIT of count 0, which passes at once
        if self.coin(0.2):
            body.insert(self.randint(0, len(body)), wait(self.randint(0, 2), self.randint(0, 7), 0))
            notes.append("WAIT of count 0")
        self.place_fault(fault, tasks, body, notes, record_addr, spare)
        if self.features.softmax:
            self.add_softmax(body, notes, sems)
            sems = sems[2:]
        if self.features.sparse:
            self.add_sparse(body, notes, sems)
        return body, notes, fault == "watchdog"

    def place_fault(self, fault, tasks, body, notes, record_addr, spare=None):
        """Put a fault on one of the tasks' loads or stores, their result stores or the record, or into the body."""
        resp = self.pick([RESP_SLVERR, RESP_DECERR])
        resp_name = "SLVERR" if resp == RESP_SLVERR else "DECERR"
        loads = [load for task in tasks for load in task.loads]
        stores = [store for task in tasks for store in task.stores]
        if fault == "read" and loads:
            load = self.pick(loads)
            self.add_error(load.mem_addr + self.randint(0, load.bytes - 1), 0, resp, True)
            notes.append(f"{resp_name} on the load from 0x{load.mem_addr:x}")
        elif fault == "write" and stores:
            store = self.pick(stores)
            self.add_error(store.mem_addr + self.randint(0, store.bytes - 1), 0, resp, False)
            notes.append(f"{resp_name} on the store to 0x{store.mem_addr:x}")
        elif fault == "out_mem":
            addr, size = self.pick([t.out_mem for t in tasks if getattr(t, "out_mem", None)])
            self.add_error(addr + self.randint(0, size // 2), 0, resp, False)
            notes.append(f"{resp_name} on the result stores at 0x{addr:x}")
        elif fault == "record":
            self.add_error(record_addr, 0, resp, False)
            notes.append(f"{resp_name} on the completion record")
        elif fault == "illegal":
            desc, label = self.illegal()
            body.insert(self.randint(0, len(body)), desc)
            notes.append(label)
        elif fault == "watchdog":
            queue = self.randint(0, 2)
            body.insert(self.randint(0, len(body)), wait(queue, spare, 1))
            notes.append(f"WAIT of the {('DMA', 'array', 'VQ')[queue]} queue on semaphore {spare} that nothing signals")

    def merge(self, tasks):
        """Interleave the tasks' descriptors at random, keeping each task's order."""
        queues = [list(task.descs) for task in tasks if task.descs]
        body = []
        while queues:
            weights = np.array([len(q) for q in queues], dtype=float)
            index = int(self.rng.choice(len(queues), p=weights / weights.sum()))
            body.append(queues[index].pop(0))
            if not queues[index]:
                queues.pop(index)
        return body

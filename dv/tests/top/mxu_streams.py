import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import mxu_model as mm  # noqa: E402

# ROWS of the top-level build. The runner sets it in each simulation to the size of the model
# that runs, and in the pytest process it picks the build of every test that takes no size of
# its own (the mutant runs use ROWS = 2).
ROWS = int(os.environ.get("MXU_TOP_ROWS", "8"))
OPND_OF_INPUT = {mm.IN_BF16: mm.OPND_EXP8, mm.IN_FP32: mm.OPND_EXP8, mm.IN_E4M3: mm.OPND_EXP8,
                 mm.IN_E5M2: mm.OPND_EXP8, mm.IN_FP16: mm.OPND_FP16, mm.IN_INT8: mm.OPND_INT8}


def align(value, unit=16):
    return (value + unit - 1) // unit * unit


def float_bits(rng, shape, in_fmt, spread=8, zeros=0.05, centre=None):
    """Random input elements (bit patterns) of one format, exponents within spread of centre."""
    sign = rng.integers(0, 2, shape)
    if in_fmt == mm.IN_BF16:
        centre = 127 if centre is None else centre
        exp = np.clip(centre + rng.integers(-spread, spread + 1, shape), 1, 254)
        bits = (sign << 15) | (exp << 7) | rng.integers(0, 128, shape)
    elif in_fmt == mm.IN_FP16:
        centre = 15 if centre is None else centre
        exp = np.clip(centre + rng.integers(-spread, spread + 1, shape), 1, 30)
        bits = (sign << 15) | (exp << 10) | rng.integers(0, 1024, shape)
    elif in_fmt == mm.IN_FP32:
        centre = 127 if centre is None else centre
        exp = np.clip(centre + rng.integers(-spread, spread + 1, shape), 1, 254)
        bits = (sign << 31) | (exp << 23) | rng.integers(0, 1 << 23, shape)
    elif in_fmt in (mm.IN_E4M3, mm.IN_E5M2, mm.IN_INT8):
        bits = rng.integers(0, 256, shape)
        if in_fmt == mm.IN_E4M3:
            bits = np.where(bits & 0x7F == 0x7F, bits ^ 1, bits)
        if in_fmt == mm.IN_E5M2:
            bits = np.where(bits & 0x7C == 0x7C, bits ^ 0x40, bits)
    else:
        raise ValueError(in_fmt)
    return np.where(rng.random(shape) < zeros, 0, bits).astype(np.int64)


def to_bytes(bits, width):
    return np.asarray(bits, dtype=np.int64).astype({1: np.uint8, 2: np.uint16, 4: np.uint32}[width]).tobytes()


def matrix_image(bits, width, row_stride):
    """Bytes of a row-major matrix stored with a row stride (gaps filled with a fixed pattern)."""
    rows, columns = bits.shape
    image = bytearray(b"\xa5" * (rows * row_stride))
    for r in range(rows):
        image[r * row_stride:r * row_stride + columns * width] = to_bytes(bits[r], width)
    return bytes(image)


@dataclass
class Gemm:
    """One GEMM C (m x n) = B (m x k) times A (k x n) held in the scratchpad."""

    m: int
    n: int
    k: int
    in_fmt: int = mm.IN_BF16
    acc_fmt: int = mm.ACC_FP32
    passes: int = 1
    transpose: bool = False
    a_addr: int = 0
    a_stride: int = 0
    b_addr: int = 0
    b_stride: int = 0
    c_addr: int = 0
    c_stride: int = 0
    out_fmt: int = mm.OUT_FP32
    relu: bool = False
    half: int = 0
    acc_base: int = 0
    m_stride: int = 0
    n_stride: int = 1
    a_base: int = 0
    b_base: int = 0
    clear: bool = True
    scale_addr: int = 0
    tags: list = field(default_factory=lambda: [1, 2, 3, 4])

    def __post_init__(self):
        width = mm.IN_BYTES[self.in_fmt]
        a_columns = self.k if self.transpose else self.n
        self.a_stride = self.a_stride or align(a_columns * width)
        self.b_stride = self.b_stride or align(self.k * width)
        self.c_stride = self.c_stride or align(self.n * mm.OUT_BYTES[self.out_fmt])
        self.m_stride = self.m_stride or self.n // 16

    @property
    def m_blocks(self):
        return self.m // ROWS

    @property
    def n_tiles(self):
        return self.n // 16

    @property
    def k_steps(self):
        return self.k // 16

    @property
    def opnd_fmt(self):
        return OPND_OF_INPUT[self.in_fmt]

    def unpack_a(self, **head):
        width = mm.IN_BYTES[self.in_fmt]
        if self.transpose:
            slot_stride, step_stride = 16 * self.a_stride, 16 * width
        else:
            slot_stride, step_stride = 16 * width, 16 * self.a_stride
        return mm.unpack(unit_b=0, in_fmt=self.in_fmt, transpose=int(self.transpose), release_step=1,
                         spad_addr=self.a_addr, row_stride=self.a_stride, slot_stride=slot_stride,
                         step_stride=step_stride, scale_addr=self.scale_addr, count=self.n_tiles,
                         first_slot=self.a_base, k_steps=self.k_steps, tag=self.tags[0], **head)

    def unpack_b(self, **head):
        width = mm.IN_BYTES[self.in_fmt]
        return mm.unpack(unit_b=1, in_fmt=self.in_fmt, release_step=1, spad_addr=self.b_addr,
                         row_stride=self.b_stride, slot_stride=ROWS * self.b_stride, step_stride=16 * width,
                         scale_addr=self.scale_addr, count=self.m_blocks, first_slot=self.b_base,
                         k_steps=self.k_steps, tag=self.tags[1], **head)

    def math(self, **head):
        return mm.math(op=mm.MATMUL, opnd_fmt=self.opnd_fmt, acc_fmt=self.acc_fmt, clear=int(self.clear),
                       release_step=1, passes=self.passes, m_count=self.m_blocks, n_count=self.n_tiles,
                       half=self.half, k_steps=self.k_steps, acc_base=self.acc_base, m_stride=self.m_stride,
                       n_stride=self.n_stride, b_base=self.b_base, b_stride=1, a_base=self.a_base,
                       a_stride=1, tag=self.tags[2], **head)

    def pack(self, **head):
        return mm.pack(half=self.half, slot_fmt=self.acc_fmt, out_fmt=self.out_fmt, relu=int(self.relu),
                       acc_base=self.acc_base, m_count=self.m_blocks, n_count=self.n_tiles,
                       m_stride=self.m_stride, n_stride=self.n_stride, spad_addr=self.c_addr,
                       row_stride=self.c_stride, tag=self.tags[3], **head)

    def blocks(self):
        return [(self.acc_base + mi * self.m_stride + ni * self.n_stride) % 32
                for mi in range(self.m_blocks) for ni in range(self.n_tiles)]

    def a_image(self, a_bits):
        """a_bits is A (k x n); the image is A or, transposed, A^T (n x k)."""
        width = mm.IN_BYTES[self.in_fmt]
        return matrix_image(a_bits.T if self.transpose else a_bits, width, self.a_stride)

    def b_image(self, b_bits):
        return matrix_image(b_bits, mm.IN_BYTES[self.in_fmt], self.b_stride)


def dma_gemm_stream(gemm, a_axi, b_axi, c_axi, tags=(10, 11, 12)):
    """One GEMM from AXI memory back to it, the steps ordered through semaphores 0 to 3."""
    a_rows = gemm.n if gemm.transpose else gemm.k
    c_bytes = gemm.n * mm.OUT_BYTES[gemm.out_fmt]
    return [
        mm.dma(dir_store=0, axi_addr=a_axi, spad_addr=gemm.a_addr, row_bytes=gemm.a_stride, rows=a_rows,
               axi_stride=gemm.a_stride, spad_stride=gemm.a_stride, post_en=1, post_sem=0, tag=tags[0]),
        mm.dma(dir_store=0, axi_addr=b_axi, spad_addr=gemm.b_addr, row_bytes=gemm.b_stride, rows=gemm.m,
               axi_stride=gemm.b_stride, spad_stride=gemm.b_stride, post_en=1, post_sem=1, tag=tags[1]),
        gemm.unpack_a(wait_en=1, wait_sem=0),
        gemm.unpack_b(wait_en=1, wait_sem=1),
        gemm.math(post_en=1, post_sem=2),
        gemm.pack(wait_en=1, wait_sem=2, post_en=1, post_sem=3),
        mm.dma(dir_store=1, axi_addr=c_axi, spad_addr=gemm.c_addr, row_bytes=c_bytes, rows=gemm.m,
               axi_stride=gemm.c_stride, spad_stride=gemm.c_stride, wait_en=1, wait_sem=3, tag=tags[2]),
    ]


def gemm_stream(gemm, math_wait=None, math_post=None, pack_wait=None, pack_post=None):
    """The four commands of a GEMM; math and pack are ordered through the given semaphores."""
    def head(wait, post):
        result = {}
        if wait is not None:
            result.update(wait_en=1, wait_sem=wait)
        if post is not None:
            result.update(post_en=1, post_sem=post)
        return result
    return [gemm.unpack_a(), gemm.unpack_b(), gemm.math(**head(math_wait, math_post)),
            gemm.pack(**head(pack_wait, pack_post))]

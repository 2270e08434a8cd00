"""Sombor-MXU datapath arithmetic, bit for bit, on NumPy int64 arrays.

Every function takes arrays with any leading (batch) shape and broadcasts over
it, so one call can evaluate one block, a batch of blocks or a batch of single
datums.  Operands are 19-bit words (sign [18], mantissa [17:8], exponent
[7:0]), slots are 32-bit words held as non-negative int64.  The arithmetic is
the one of the reference page "Matrix Unit (FPU) floating-point arithmetic,
exactly", section Functional model (Blackhole, DstLow = 0), with the slot
formats, clear, pass order and INT8 path of the Sombor-MXU numerics chapter.
"""

from dataclasses import dataclass

import numpy as np

MATMUL, ELWMUL, ELWADD, ELWSUB = range(4)
OPND_EXP8, OPND_FP16, OPND_INT8 = range(3)
ACC_FP32, ACC_BF16, ACC_FP16, ACC_INT32 = range(4)

OP_NAMES = ("MATMUL", "ELWMUL", "ELWADD", "ELWSUB")
OPND_NAMES = ("EXP8", "FP16", "INT8")
ACC_NAMES = ("FP32", "BF16", "FP16", "INT32")

LEGAL_FORMATS = (
    (OPND_EXP8, ACC_FP32),
    (OPND_EXP8, ACC_BF16),
    (OPND_FP16, ACC_FP32),
    (OPND_FP16, ACC_FP16),
    (OPND_INT8, ACC_INT32),
)

COLS = 16
KDIM = 16
LANE_PRODUCTS = 8
OPERAND_MASK = (1 << 19) - 1
SLOT_MASK = (1 << 32) - 1
INT32_MIN = -(1 << 31)
INT32_MAX = (1 << 31) - 1

_I64 = np.int64


def _arr(x):
    return np.asarray(x, dtype=_I64)


@dataclass(frozen=True)
class LaneControl:
    """The reference's LaneControl for one instruction."""

    sum_of_products: bool
    add: bool
    add_dst: bool
    fp32: bool
    exp8: bool
    phase: int


def lane_control(op, opnd_fmt, acc_fmt, phase, clear=False):
    """LaneControl of a floating-point instruction.

    clear only matters for ELWADD and ELWSUB, where it clears AddDst; for the
    other ops a clear is a +0 Dst datum, which the caller supplies.
    """
    add = op in (ELWADD, ELWSUB)
    return LaneControl(
        sum_of_products=(op == MATMUL),
        add=add,
        add_dst=not (add and clear),
        fp32=(acc_fmt == ACC_FP32),
        exp8=(opnd_fmt == OPND_EXP8),
        phase=int(phase) & 3,
    )


def make_operand(sign, man, exp):
    """Packs operand fields into 19-bit words."""
    return ((_arr(sign) & 1) << 18) | ((_arr(man) & 0x3FF) << 8) | (_arr(exp) & 0xFF)


def read_operand(x):
    """Splits 19-bit words into (sign, man, exp, zero)."""
    x = _arr(x)
    exp = x & 0xFF
    return (x >> 18) & 1, (x >> 8) & 0x3FF, exp, exp == 0


def one_operand(opnd_fmt):
    """The reference's One operand for element-wise add (exponent 127 or 15)."""
    return 127 if opnd_fmt == OPND_EXP8 else 15


def _shift_round(x, n):
    """x / 2**n to nearest, ties towards +inf (the reference's ShiftRound)."""
    x = _arr(x)
    n = _arr(n)
    safe = np.clip(n, 1, 62)
    rounded = (x + (_I64(1) << (safe - 1))) >> safe
    return np.where(n == 0, x, np.where(n >= 63, 0, rounded))


def _multiplier_bits(ctrl, a_man, b_man):
    if ctrl.phase & 1:
        a_bits = (a_man >> 1) & 0x1F
    else:
        a_bits = 0x10 | (a_man >> 6)
    if ctrl.phase & 2:
        b_bits = (b_man & 0xF) << 3
    else:
        b_bits = 0x40 | (b_man >> 4)
    return a_bits, b_bits


def _lane_exp(ctrl, max_exp_sum):
    if ctrl.exp8:
        bias = -127
    elif ctrl.fp32:
        bias = 127 - 30
    else:
        bias = -15
    phase_adjust = (5 if ctrl.phase & 1 else 0) + (7 if ctrl.phase & 2 else 0)
    exp = (max_exp_sum + bias - phase_adjust) & 0x3FF
    return exp, (exp == 0) | (exp >= 512)


def _lane_sum(ctrl, exp_sum, product, negative):
    max_exp_sum = exp_sum.max(axis=-1)
    # clamping the shift at 16 leaves nothing of a 13-bit product, like the reference's cut-off
    shift = np.minimum(max_exp_sum[..., None] - exp_sum, 16)
    aligned = (((product << 1) >> shift) + 1) >> 1
    lane_sum = np.where(negative, -aligned, aligned).sum(axis=-1)
    exp, under = _lane_exp(ctrl, max_exp_sum)
    return np.where(under, 0, exp), np.where(under, 0, lane_sum)


def lane_sum_of_products(ctrl, a, b):
    """LaneSumOfProducts over the last axis (8 operand pairs).

    a, b: 19-bit words, shape (..., 8).  Returns (exp, sum), shape (...), with
    exp the 9-bit rebiased lane exponent and sum the signed fixed-point sum
    with 10 fractional bits; an underflowed lane gives (0, 0).
    """
    a = _arr(a)
    b = _arr(b)
    a_sign, a_man, a_exp, a_zero = read_operand(a)
    b_sign, b_man, b_exp, b_zero = read_operand(b)
    pair_zero = a_zero | b_zero
    exp_sum = np.where(pair_zero, 0, a_exp + b_exp)
    if ctrl.add:
        index = np.arange(a.shape[-1])
        product = np.where(index == 0, np.where(a_zero, 0, 0x400 | a_man),
                           np.where(index == 1, np.where(b_zero, 0, 0x400 | b_man), 0))
    else:
        a_bits, b_bits = _multiplier_bits(ctrl, a_man, b_man)
        product = np.where(pair_zero, 0, a_bits * b_bits)
    return _lane_sum(ctrl, exp_sum, product, a_sign != b_sign)


def widen_slot(slot, acc_fmt):
    """A slot read as the reference's DstOperand: (sign, exp, man) in FP32 layout."""
    slot = _arr(slot) & SLOT_MASK
    sign = (slot >> 31) & 1
    if acc_fmt == ACC_FP32:
        return sign, (slot >> 23) & 0xFF, slot & 0x7FFFFF
    if acc_fmt == ACC_BF16:
        return sign, (slot >> 23) & 0xFF, ((slot >> 16) & 0x7F) << 16
    if acc_fmt == ACC_FP16:
        return sign, (slot >> 26) & 0x1F, ((slot >> 16) & 0x3FF) << 13
    raise ValueError("widen_slot: integer slots have no DstOperand")


def narrow_result(result, acc_fmt):
    """LanePairResult's FP32-layout word stored into a slot of acc_fmt."""
    result = _arr(result) & SLOT_MASK
    if acc_fmt == ACC_FP32:
        return result
    if acc_fmt == ACC_BF16:
        return (result >> 16) << 16
    if acc_fmt == ACC_FP16:
        sign = (result >> 31) & 1
        exp = (result >> 23) & 0x1F
        man = (result >> 13) & 0x3FF
        return ((sign << 15) | (exp << 10) | man) << 16
    raise ValueError("narrow_result: integer slots are not narrowed")


def lane_pair_result(ctrl, r0, r1, dst, random=None):
    """LanePairResult with DstLow = 0.

    r0, r1: (exp, sum) lane sums; dst: (sign, exp, man) DstOperand.  Returns
    (result, overflow, flush): the FP32-layout result word, and per datum
    whether the result became infinity or the FP16 clamp (overflow) or became
    +0 because its exponent was 0 or less (flush).

    random, when given, holds the 16-bit R of every datum of a 16-bit
    accumulator: the terms are then aligned to 23 fractional bits and the sum
    is rounded once by the stochastic rule of the Numerics chapter.
    """
    r0_exp, r0_sum = (_arr(v) for v in r0)
    r1_exp, r1_sum = (_arr(v) for v in r1)
    d_sign, d_exp, d_man = (_arr(v) for v in dst)

    no_dst = ctrl.add and not ctrl.add_dst
    dst_exp = np.zeros_like(d_exp) if no_dst else d_exp
    dst_zero = (d_exp == 0) | no_dst
    dst_sign = np.where(dst_zero, 0, d_sign)
    dst_man = np.where(dst_zero, 0, 0x800000 | d_man)

    exp = r0_exp
    if ctrl.sum_of_products:
        exp = np.maximum(exp, r1_exp)
    exp = np.maximum(exp, dst_exp)

    stochastic = random is not None
    low = 0 if ctrl.fp32 or stochastic else 13
    acc = _shift_round(r0_sum << (13 - low), np.minimum(exp - r0_exp, 31)) << low
    if ctrl.sum_of_products:
        acc = acc + (_shift_round(r1_sum << (13 - low), np.minimum(exp - r1_exp, 31)) << low)
    dst_term = _shift_round(dst_man, np.minimum(exp - dst_exp, 31) + low) << low
    acc = acc + np.where(dst_sign == 1, -dst_term, dst_term)

    sign = (acc < 0).astype(_I64)
    mag = np.abs(acc)
    zero = (exp == 0) | (mag == 0)
    top = np.frexp(np.where(zero, 1, mag).astype(np.float64))[1].astype(_I64) - 1
    result_exp = exp + top - 23
    normalized = np.where(zero, 0, mag << np.clip(28 - top, 0, 63))

    dropped = 5 if ctrl.fp32 else (21 if ctrl.exp8 else 18)
    if stochastic:
        below = (normalized >> (dropped - 16)) & 0xFFFF
        increment = (below + _arr(random)) >> 16
    else:
        increment = (normalized >> (dropped - 1)) & 1
    rounded = (normalized >> dropped) + increment
    carry = (rounded >> (29 - dropped)) != 0
    rounded = np.where(carry, rounded >> 1, rounded)
    result_exp = np.where(carry, result_exp + 1, result_exp)
    man = (rounded << (dropped - 5)) & 0x7FFFFF

    flush = ~zero & (result_exp <= 0)
    if ctrl.fp32 or ctrl.exp8:
        overflow = ~zero & (result_exp >= 255)
        big = (sign << 31) | (255 << 23)
    else:
        overflow = ~zero & (result_exp >= 32)
        big = (sign << 31) | (31 << 23) | (0x3FF << 13)
    normal = (sign << 31) | (np.clip(result_exp, 0, 255) << 23) | man
    result = np.where(zero | flush, 0, np.where(overflow, big, normal))
    return result, overflow, flush


def _sat32(value):
    sat = (value > INT32_MAX) | (value < INT32_MIN)
    return np.clip(value, INT32_MIN, INT32_MAX) & SLOT_MASK, sat


def int8_value(x):
    """The signed INT8 value in bits [7:0] of an operand word."""
    low = _arr(x) & 0xFF
    return low - ((low & 0x80) << 1)


def int32_value(slot):
    """A slot read as a signed INT32."""
    slot = _arr(slot) & SLOT_MASK
    return slot - ((slot & 0x80000000) << 1)


def sum_of_products_block(ctrl, a_tile, b_block, dst_slots, acc_fmt, random=None):
    """SumOfProductsDatum for every datum of a block.

    a_tile: (..., 16, 16) words indexed [k][j]; b_block: (..., ROWS, 16)
    indexed [i][k]; dst_slots: (..., ROWS, 16); random: None or the R of
    every datum, (..., ROWS, 16).  Returns (slots, overflow, flush), each
    (..., ROWS, 16).
    """
    a_sign, a_man, a_exp, a_zero = read_operand(np.swapaxes(_arr(a_tile), -1, -2))
    b_sign, b_man, b_exp, b_zero = read_operand(b_block)
    a_bits, b_bits = _multiplier_bits(ctrl, a_man, b_man)
    a_bits = np.where(a_zero, 0, a_bits)[..., None, :, :]
    b_bits = np.where(b_zero, 0, b_bits)[..., :, None, :]
    a_exp = np.where(a_zero, -1024, a_exp)[..., None, :, :]
    b_exp = np.where(b_zero, -1024, b_exp)[..., :, None, :]

    # products indexed [..., i, j, k]; a zero pair has exponent sum 0 and product 0
    exp_sum = np.maximum(a_exp + b_exp, 0)
    product = a_bits * b_bits
    negative = a_sign[..., None, :, :] != b_sign[..., :, None, :]
    lanes = LANE_PRODUCTS
    r0 = _lane_sum(ctrl, exp_sum[..., :lanes], product[..., :lanes], negative[..., :lanes])
    r1 = _lane_sum(ctrl, exp_sum[..., lanes:], product[..., lanes:], negative[..., lanes:])
    result, overflow, flush = lane_pair_result(ctrl, r0, r1, widen_slot(dst_slots, acc_fmt), random)
    return narrow_result(result, acc_fmt), overflow, flush


def elementwise_lane_operands(ctrl, opnd_fmt, a_value, b_value):
    """The eight operand pairs of lane r0 for ElementwiseDatum, shape (..., 8)."""
    a_value = _arr(a_value)
    b_value = _arr(b_value)
    shape = np.broadcast_shapes(a_value.shape, b_value.shape) + (LANE_PRODUCTS,)
    a = np.zeros(shape, dtype=_I64)
    b = np.zeros(shape, dtype=_I64)
    a[..., 0] = a_value
    if ctrl.add:
        one = one_operand(opnd_fmt)
        b[..., 0] = one
        a[..., 1] = one
        b[..., 1] = b_value
    else:
        b[..., 0] = b_value
    return a, b


def elementwise_block(ctrl, opnd_fmt, a_elw, b_block, dst_slots, acc_fmt, subtract=False, random=None):
    """ElementwiseDatum for every datum of a block (a_elw and b_block (..., ROWS, 16)).

    subtract flips the sign of every SrcB datum as it is read (ELWSUB).
    random is None or the R of every datum, as for lane_pair_result.
    """
    b_block = _arr(b_block)
    if subtract:
        b_block = b_block ^ (1 << 18)
    a, b = elementwise_lane_operands(ctrl, opnd_fmt, a_elw, b_block)
    r0 = lane_sum_of_products(ctrl, a, b)
    result, overflow, flush = lane_pair_result(ctrl, r0, r0, widen_slot(dst_slots, acc_fmt), random)
    return narrow_result(result, acc_fmt), overflow, flush


def int8_block(op, a_tile, b_block, a_elw, dst_slots):
    """The INT8 path for a block: exact lanes, saturating INT32 combiner.

    Returns (slots, overflow, flush) with overflow the saturated datums.
    """
    dst = int32_value(dst_slots)
    if op == MATMUL:
        a = int8_value(a_tile)
        b = int8_value(b_block)
        products = b[..., :, None, :] * np.swapaxes(a, -1, -2)[..., None, :, :]
        r0 = products[..., :LANE_PRODUCTS].sum(axis=-1)
        r1 = products[..., LANE_PRODUCTS:].sum(axis=-1)
        total = r0 + r1 + dst
    else:
        a = int8_value(a_elw)
        b = int8_value(b_block)
        if op == ELWMUL:
            lane = a * b
        elif op == ELWADD:
            lane = a + b
        else:
            lane = a - b
        total = lane + dst
    slots, overflow = _sat32(total)
    return slots, overflow, np.zeros_like(overflow)


@dataclass
class BlockResult:
    """Slots written by one instruction and their per-datum status flags."""

    slots: np.ndarray
    overflow: np.ndarray
    flush: np.ndarray

    @property
    def overflow_count(self):
        return int(np.count_nonzero(self.overflow))

    @property
    def flush_count(self):
        return int(np.count_nonzero(self.flush))


def apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw, dst_slots, random=None):
    """One issued instruction applied to one block (or a batch of blocks).

    op, opnd_fmt, acc_fmt, phase, clear: the instruction (ints, as in
    mxu_pkg).  a_tile: (..., 16, 16) words [k][j], used by MATMUL.
    b_block: (..., ROWS, 16) words [i][k] for MATMUL, [i][j] element-wise.
    a_elw: (..., ROWS, 16) SrcA words [i][j] of the element-wise ops (may be
    None for MATMUL).  dst_slots: (..., ROWS, 16) slots before the
    instruction; ignored (read as +0) when clear is set.  The pair
    (opnd_fmt, acc_fmt) must be one of LEGAL_FORMATS.  random is None for an
    instruction that rounds to nearest, or for a stochastic one (BF16 and
    FP16 accumulators only) the 16-bit R of every datum, an integer array
    that broadcasts to (..., ROWS, 16), R of slot (i, j) coming from math
    generator 16 i + j.  Returns a BlockResult.
    """
    if (opnd_fmt, acc_fmt) not in LEGAL_FORMATS:
        raise ValueError(f"illegal format pair {opnd_fmt}, {acc_fmt}")
    if op in (ELWADD, ELWSUB) and phase != 0:
        raise ValueError("element-wise add and subtract run phase 0 only")
    if random is not None:
        if acc_fmt not in (ACC_BF16, ACC_FP16):
            raise ValueError("stochastic rounding needs a BF16 or FP16 accumulator")
        random = _arr(random)
        if np.any((random < 0) | (random > 0xFFFF)):
            raise ValueError("R is a 16-bit number")
    dst_slots = _arr(dst_slots)
    if clear:
        dst_slots = np.zeros_like(dst_slots)

    if opnd_fmt == OPND_INT8:
        slots, overflow, flush = int8_block(op, a_tile, b_block, a_elw, dst_slots)
        return BlockResult(slots, overflow, flush)

    ctrl = lane_control(op, opnd_fmt, acc_fmt, phase, clear)
    if op == MATMUL:
        slots, overflow, flush = sum_of_products_block(ctrl, a_tile, b_block, dst_slots, acc_fmt, random)
    else:
        slots, overflow, flush = elementwise_block(ctrl, opnd_fmt, a_elw, b_block, dst_slots, acc_fmt,
                                                   subtract=(op == ELWSUB), random=random)
    return BlockResult(slots, overflow, flush)


def operand_value(x, opnd_fmt):
    """Real value of operand words (float64); exponent 255 or 31 is ordinary."""
    sign, man, exp, zero = read_operand(x)
    bias = 127 if opnd_fmt == OPND_EXP8 else 15
    value = np.ldexp(1.0 + man / 1024.0, (exp - bias).astype(np.int32))
    return np.where(zero, 0.0, np.where(sign == 1, -value, value))


def slot_value(slot, acc_fmt):
    """Real value of slots (float64); exponent 255 or 31 is ordinary."""
    if acc_fmt == ACC_INT32:
        return int32_value(slot).astype(np.float64)
    sign, exp, man = widen_slot(slot, acc_fmt)
    bias = 15 if acc_fmt == ACC_FP16 else 127
    value = np.ldexp(1.0 + man / float(1 << 23), (exp - bias).astype(np.int32))
    return np.where(exp == 0, 0.0, np.where(sign == 1, -value, value))

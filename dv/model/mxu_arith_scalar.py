"""Per-datum transcription of the reference arithmetic in plain Python ints.

A second implementation, written line by line from the C of the reference
page "Matrix Unit (FPU) floating-point arithmetic, exactly" and sharing no
code with mxu_arith, so that the vectorized model can be checked against it.
It is slow (tens of microseconds per datum) and is meant for tests only.
"""

MATMUL, ELWMUL, ELWADD, ELWSUB = 0, 1, 2, 3
OPND_EXP8, OPND_FP16, OPND_INT8 = 0, 1, 2
ACC_FP32, ACC_BF16, ACC_FP16, ACC_INT32 = 0, 1, 2, 3


class Control:
    def __init__(self, op, opnd_fmt, acc_fmt, phase, clear):
        self.sum_of_products = op == MATMUL
        self.add = op == ELWADD or op == ELWSUB
        self.add_dst = True
        if self.add and clear:
            self.add_dst = False
        self.fp32 = acc_fmt == ACC_FP32
        self.exp8 = opnd_fmt == OPND_EXP8
        self.phase = phase


class Operand:
    def __init__(self, sign, exp, man, zero):
        self.sign = sign
        self.exp = exp
        self.man = man
        self.zero = zero


def read_operand(x):
    return Operand(x >> 18 & 1, x & 0xFF, (x >> 8) & 0x3FF, (x & 0xFF) == 0)


def src_a_multiplier_bits(a, phase):
    if phase & 1:
        return (a.man >> 1) & 0x1F
    return 0x10 | (a.man >> 6)


def src_b_multiplier_bits(b, phase):
    if phase & 2:
        return (b.man & 0xF) << 3
    return 0x40 | (b.man >> 4)


def lane_sum_of_products(c, a, b):
    exp_sum = [0] * 8
    max_exp_sum = 0
    for i in range(8):
        if a[i].zero or b[i].zero:
            exp_sum[i] = 0
        else:
            exp_sum[i] = (a[i].exp + b[i].exp) & 0x1FF
        if exp_sum[i] > max_exp_sum:
            max_exp_sum = exp_sum[i]

    total = 0
    for i in range(8):
        if c.add:
            if i == 0:
                product = 0 if a[0].zero else 0x400 | a[0].man
            elif i == 1:
                product = 0 if b[1].zero else 0x400 | b[1].man
            else:
                product = 0
        elif a[i].zero or b[i].zero:
            product = 0
        else:
            product = src_a_multiplier_bits(a[i], c.phase) * src_b_multiplier_bits(b[i], c.phase)
        shift = max_exp_sum - exp_sum[i]
        aligned = 0 if shift >= 16 else (((product << 1) >> shift) + 1) >> 1
        if a[i].sign != b[i].sign:
            total -= aligned
        else:
            total += aligned

    if c.exp8:
        bias = -127
    elif c.fp32:
        bias = 127 - 30
    else:
        bias = -15
    phase_adjust = (5 if c.phase & 1 else 0) + (7 if c.phase & 2 else 0)
    exp = (max_exp_sum + bias - phase_adjust) % 1024
    if exp == 0 or exp >= 512:
        return 0, 0
    return exp, total


def shift_round(x, n):
    if n == 0:
        return x
    if n >= 63:
        return 0
    return (x + (1 << (n - 1))) >> n


def lane_pair_result(c, r0, r1, d_sign, d_exp, d_man, random=None):
    """Returns (result word, overflow, flush); random is R of a stochastic instruction."""
    no_dst = c.add and not c.add_dst
    dst_is_zero = d_exp == 0 or no_dst
    dst_exp = 0 if no_dst else d_exp
    dst_sign = 0 if dst_is_zero else d_sign
    dst_man = 0 if dst_is_zero else 0x800000 | d_man

    exp = r0[0]
    if c.sum_of_products and r1[0] > exp:
        exp = r1[0]
    if dst_exp > exp:
        exp = dst_exp

    low = 13
    if c.fp32 or random is not None:
        low = 0
    acc = shift_round(r0[1] << (13 - low), min(exp - r0[0], 31)) << low
    if c.sum_of_products:
        acc += shift_round(r1[1] << (13 - low), min(exp - r1[0], 31)) << low
    dst_term = shift_round(dst_man, min(exp - dst_exp, 31) + low) << low
    acc += -dst_term if dst_sign else dst_term

    sign = 1 if acc < 0 else 0
    mag = -acc if sign else acc
    assert mag < (1 << 29)
    if exp == 0 or mag == 0:
        return 0, False, False
    top = mag.bit_length() - 1
    result_exp = exp + top - 23
    normalized = mag << (28 - top)

    if c.fp32:
        dropped = 5
    elif c.exp8:
        dropped = 21
    else:
        dropped = 18
    rounded = normalized >> dropped
    if random is None:
        rounded += (normalized >> (dropped - 1)) & 1
    else:
        fraction = normalized & ((1 << dropped) - 1)
        if (fraction >> (dropped - 16)) + random >= 1 << 16:
            rounded += 1
    if rounded >> (29 - dropped):
        rounded >>= 1
        result_exp += 1
    man = (rounded << (dropped - 5)) & 0x7FFFFF

    if c.fp32 or c.exp8:
        if result_exp <= 0:
            return 0, False, True
        if result_exp >= 255:
            return (sign << 31) | (255 << 23), True, False
        return (sign << 31) | (result_exp << 23) | man, False, False
    if result_exp <= 0:
        return 0, False, True
    if result_exp >= 32:
        return (sign << 31) | (31 << 23) | (0x3FF << 13), True, False
    return (sign << 31) | (result_exp << 23) | man, False, False


def dst_operand(slot, acc_fmt):
    """Slot bits as (sign, exp, man) in FP32 layout."""
    if acc_fmt == ACC_FP32:
        return slot >> 31 & 1, slot >> 23 & 0xFF, slot & 0x7FFFFF
    if acc_fmt == ACC_BF16:
        return slot >> 31 & 1, slot >> 23 & 0xFF, (slot >> 16 & 0x7F) << 16
    return slot >> 31 & 1, slot >> 26 & 0x1F, (slot >> 16 & 0x3FF) << 13


def to_slot(result, acc_fmt):
    if acc_fmt == ACC_FP32:
        return result
    if acc_fmt == ACC_BF16:
        return result & 0xFFFF0000
    fp16 = (result >> 31 & 1) << 15 | (result >> 23 & 0x1F) << 10 | (result >> 13 & 0x3FF)
    return fp16 << 16


def sum_of_products_datum(c, a_col, b_row, d_sign, d_exp, d_man, random=None):
    a = [[None] * 8, [None] * 8]
    b = [[None] * 8, [None] * 8]
    for k in range(16):
        a[k // 8][k % 8] = read_operand(a_col[k])
        b[k // 8][k % 8] = read_operand(b_row[k])
    r0 = lane_sum_of_products(c, a[0], b[0])
    r1 = lane_sum_of_products(c, a[1], b[1])
    return lane_pair_result(c, r0, r1, d_sign, d_exp, d_man, random)


def elementwise_datum(c, src_a, src_b, d_sign, d_exp, d_man, random=None):
    one = Operand(0, 127 if c.exp8 else 15, 0, False)
    zero = Operand(0, 0, 0, True)
    a = [zero] * 8
    b = [zero] * 8
    a[0] = read_operand(src_a)
    if c.add:
        b[0] = one
        a[1] = one
        b[1] = read_operand(src_b)
    else:
        b[0] = read_operand(src_b)
    r0 = lane_sum_of_products(c, a, b)
    return lane_pair_result(c, r0, r0, d_sign, d_exp, d_man, random)


def _int8(x):
    x &= 0xFF
    return x - 256 if x & 0x80 else x


def _int32(slot):
    slot &= 0xFFFFFFFF
    return slot - (1 << 32) if slot & 0x80000000 else slot


def _saturate(value):
    if value > 0x7FFFFFFF:
        return 0x7FFFFFFF, True
    if value < -0x80000000:
        return 0x80000000, True
    return value & 0xFFFFFFFF, False


def datum(op, opnd_fmt, acc_fmt, phase, clear, a_col, b_row, a_value, b_value, slot, random=None):
    """One output datum: returns (new slot, overflow, flush).

    MATMUL uses a_col (SrcA[k][j], 16 words) and b_row (SrcB[i][k]); the
    element-wise ops use a_value and b_value.  slot is the Dst slot before
    the instruction; it is not read when clear is set.  random is None to
    round to nearest, or the 16-bit R of a stochastic instruction into a
    BF16 or FP16 slot.
    """
    slot = 0 if clear else int(slot)
    if a_col is not None:
        a_col = [int(x) for x in a_col]
        b_row = [int(x) for x in b_row]
    else:
        a_value = int(a_value)
        b_value = int(b_value)

    if opnd_fmt == OPND_INT8:
        dst = _int32(slot)
        if op == MATMUL:
            r0 = sum(_int8(a_col[k]) * _int8(b_row[k]) for k in range(8))
            r1 = sum(_int8(a_col[k]) * _int8(b_row[k]) for k in range(8, 16))
            value = r0 + r1 + dst
        else:
            x = _int8(a_value)
            y = _int8(b_value)
            if op == ELWMUL:
                r0 = x * y
            elif op == ELWADD:
                r0 = x + y
            else:
                r0 = x - y
            value = r0 + dst
        new, saturated = _saturate(value)
        return new, saturated, False

    if random is not None:
        assert acc_fmt in (ACC_BF16, ACC_FP16) and 0 <= random <= 0xFFFF
        random = int(random)
    c = Control(op, opnd_fmt, acc_fmt, phase, clear)
    d_sign, d_exp, d_man = dst_operand(slot, acc_fmt)
    if op == MATMUL:
        result, overflow, flush = sum_of_products_datum(c, a_col, b_row, d_sign, d_exp, d_man, random)
    else:
        if op == ELWSUB:
            b_value ^= 1 << 18
        result, overflow, flush = elementwise_datum(c, a_value, b_value, d_sign, d_exp, d_man, random)
    return to_slot(result, acc_fmt), overflow, flush


# pack conversions, one slot at a time

OUT_FP32, OUT_BF16, OUT_FP16, OUT_E4M3, OUT_E5M2, OUT_INT8, OUT_INT32 = 0, 1, 2, 3, 4, 5, 6

# output: (exponent bits, mantissa bits, bias, whether overflow gives an infinity)
PACK_FORMATS = {
    OUT_FP32: (8, 23, 127, True),
    OUT_BF16: (8, 7, 127, True),
    OUT_FP16: (5, 10, 15, True),
    OUT_E4M3: (4, 3, 7, False),
    OUT_E5M2: (5, 2, 15, False),
}
PACK_NAN = {OUT_BF16: 0x7FC0, OUT_FP16: 0x7E00, OUT_E4M3: 0x7F, OUT_E5M2: 0x7E}
PACK_LARGEST = {OUT_E4M3: (0x7E, 448.0), OUT_E5M2: (0x7B, 57344.0)}


def _fp32_bits_of_slot(slot, slot_fmt):
    if slot_fmt == ACC_FP32:
        return slot
    if slot_fmt == ACC_BF16:
        return slot & 0xFFFF0000
    e = slot >> 26 & 0x1F
    if e == 0:
        return 0
    return (slot & 0x80000000) | (e - 15 + 127) << 23 | (slot >> 16 & 0x3FF) << 13


def _round_to_format(sign, mag, scale, out_fmt, random):
    """Code of (-1)^sign x mag x 2^scale in out_fmt, to nearest even or stochastically with R random."""
    exp_bits, man_bits, bias, has_infinity = PACK_FORMATS[out_fmt]
    width = 1 + exp_bits + man_bits
    sign_bit = sign << (width - 1)
    if mag == 0:
        return sign_bit, False
    if not has_infinity:
        largest, limit = PACK_LARGEST[out_fmt]
        if mag * 2.0 ** scale > limit:
            return sign_bit | largest, True

    top = mag.bit_length() - 1
    e = top + scale
    if e < 1 - bias:
        e = 1 - bias
    ulp = e - man_bits
    shift = ulp - scale
    if shift <= 0:
        kept = mag << -shift
    else:
        kept = mag >> shift
        rest = mag & ((1 << shift) - 1)
        if random is None:
            half = 1 << (shift - 1)
            if rest > half or (rest == half and kept & 1):
                kept += 1
        elif (rest << 16 >> shift) + random >= 1 << 16:
            kept += 1
    if kept >> (man_bits + 1):
        kept >>= 1
        ulp += 1
    if kept >> man_bits:
        biased = ulp + man_bits + bias
    else:
        biased = 0
    if has_infinity and biased >= (1 << exp_bits) - 1:
        return sign_bit | ((1 << exp_bits) - 1) << man_bits, False
    return sign_bit | biased << man_bits | (kept & ((1 << man_bits) - 1)), False


def pack_datum(slot, slot_fmt, out_fmt, relu=False, random=None):
    """(code, saturated) of one slot converted by PACK; random is None or the slot's 16-bit R.

    INT8 outputs, which are scaled per column, are not covered.
    """
    slot = int(slot) & 0xFFFFFFFF
    if relu and slot >> 31:
        slot = 0
    if out_fmt == OUT_INT32 or (slot_fmt == ACC_FP32 and out_fmt == OUT_FP32):
        return slot, False
    if (slot_fmt, out_fmt) in ((ACC_BF16, OUT_BF16), (ACC_FP16, OUT_FP16)):
        return slot >> 16, False
    if random is not None:
        random = int(random)
    if slot_fmt == ACC_INT32:
        value = _int32(slot)
        return _round_to_format(int(value < 0), abs(value), 0, out_fmt, random)

    bits = _fp32_bits_of_slot(slot, slot_fmt)
    if out_fmt == OUT_FP32:
        return bits, False
    sign = bits >> 31
    e = bits >> 23 & 0xFF
    m = bits & 0x7FFFFF
    if e == 255 and m:
        return sign << (7 if out_fmt in PACK_LARGEST else 15) | PACK_NAN[out_fmt], False
    if e == 255:
        if out_fmt in PACK_LARGEST:
            return sign << 7 | PACK_LARGEST[out_fmt][0], True
        return sign << 15 | (0x7F80 if out_fmt == OUT_BF16 else 0x7C00), False
    if e == 0:
        return _round_to_format(sign, m, -149, out_fmt, random)
    return _round_to_format(sign, m | 1 << 23, e - 150, out_fmt, random)

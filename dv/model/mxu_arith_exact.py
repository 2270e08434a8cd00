"""Result data of math instructions and pack conversions in exact rational arithmetic, from the Numerics chapter.

Each rounding step of the chapter is applied to Fraction values on a grid of powers of two,
so that this checker shares neither code nor integer layout with mxu_arith or mxu_arith_scalar.
"""

import math
from fractions import Fraction

MATMUL, ELWMUL, ELWADD, ELWSUB = range(4)
OPND_EXP8, OPND_FP16, OPND_INT8 = range(3)
ACC_FP32, ACC_BF16, ACC_FP16, ACC_INT32 = range(4)

OPERAND_BIAS = {OPND_EXP8: 127, OPND_FP16: 15}
SLOT_BIAS = {ACC_FP32: 127, ACC_BF16: 127, ACC_FP16: 15}
SLOT_PRECISION = {ACC_FP32: 24, ACC_BF16: 8, ACC_FP16: 11}
PHASE_ADJUST = (0, 5, 7, 12)
LANE_FRACTION_BITS = 10
INT32_MIN, INT32_MAX = -(1 << 31), (1 << 31) - 1


def power(exponent):
    return Fraction(2) ** exponent


def floor_log2(value):
    """The integer e with 2^e <= value < 2^(e + 1), for a positive value."""
    value = Fraction(value)
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    if power(exponent) > value:
        exponent -= 1
    return exponent


def is_tie(value, unit):
    return (value / unit - Fraction(1, 2)).denominator == 1


def round_away(value, unit, events=None, tie=None):
    """value rounded to a multiple of unit, to nearest, ties away from zero."""
    if events is not None and is_tie(value, unit):
        events.add(tie)
    count = math.floor(abs(value) / unit + Fraction(1, 2))
    return (-count if value < 0 else count) * unit


def round_stochastic(value, unit, random, events=None):
    """A non-negative value rounded to a multiple of unit by the stochastic rule with the 16-bit R random.

    F is the fraction of a unit below the truncated value, cut to 16 bits; one unit is added when F + R
    reaches 2^16.
    """
    units = value / unit
    kept = math.floor(units)
    below = math.floor((units - kept) * (1 << 16))
    if events is not None:
        if units == kept:
            events.add("stochastic exact")
        elif below + random == 1 << 16:
            events.add("stochastic carry at the limit")
        elif below + random == (1 << 16) - 1:
            events.add("stochastic truncation at the limit")
        events.add("stochastic up" if below + random >= 1 << 16 else "stochastic down")
    return (kept + (below + random >= 1 << 16)) * unit


def round_up(value, unit, events=None, tie=None):
    """value rounded to a multiple of unit, to nearest, ties towards positive infinity."""
    if events is not None and is_tie(value, unit):
        events.add(tie)
    return math.floor(value / unit + Fraction(1, 2)) * unit


# operands

def fields(word):
    """(sign, man, exp) of a 19-bit operand."""
    return word >> 18 & 1, word >> 8 & 0x3FF, word & 0xFF


def significand_part(man, phase, side):
    """The part of an operand's significand that a multiplier sees in a fidelity phase.

    A is split into 1.man[9:6] and man[5:1] (phases with bit 0 set take the low part), B into
    1.man[9:4] and man[3:0] (phases with bit 1 set take the low part), each at its true weight.
    """
    if side == "a":
        if phase & 1:
            return Fraction(man >> 1 & 0x1F) * power(-9)
        return 1 + Fraction(man >> 6, 16)
    if phase & 2:
        return Fraction(man & 0xF) * power(-10)
    return 1 + Fraction(man >> 4, 64)


def operand_value(word, opnd_fmt):
    sign, man, exp = fields(word)
    if exp == 0:
        return Fraction(0)
    value = (1 + Fraction(man, 1024)) * power(exp - OPERAND_BIAS[opnd_fmt])
    return -value if sign else value


# lanes

def lane(terms, opnd_fmt, acc_fmt, phase, events=None):
    """(biased exponent, value) of one lane, or None when it has underflowed.

    terms holds (value, exponent) of each nonzero term, the exponent being the unbiased power of two
    of its operands' exponents before the fidelity scaling.
    """
    top = max((exponent for _, exponent in terms), default=-2 * OPERAND_BIAS[opnd_fmt])
    top -= PHASE_ADJUST[phase]
    biased = (top + SLOT_BIAS[acc_fmt]) % 1024
    if biased == 0 or biased >= 512:
        if events is not None and terms:
            events.add("lane underflow")
        return None
    if events is not None and not terms:
        events.add("empty lane")
    unit = power(top - LANE_FRACTION_BITS)
    return biased, sum((round_away(value, unit, events, "lane tie") for value, _ in terms), Fraction(0))


def product_terms(pairs, opnd_fmt, phase):
    terms = []
    for a_word, b_word in pairs:
        a_sign, a_man, a_exp = fields(a_word)
        b_sign, b_man, b_exp = fields(b_word)
        if a_exp == 0 or b_exp == 0:
            continue
        exponent = a_exp + b_exp - 2 * OPERAND_BIAS[opnd_fmt]
        value = significand_part(a_man, phase, "a") * significand_part(b_man, phase, "b") * power(exponent)
        terms.append((-value if a_sign != b_sign else value, exponent))
    return terms


def bypass_terms(words, opnd_fmt):
    terms = []
    for word in words:
        exp = word & 0xFF
        if exp:
            terms.append((operand_value(word, opnd_fmt), exp - OPERAND_BIAS[opnd_fmt]))
    return terms


# the slot

def dst_value(slot, acc_fmt):
    """(biased exponent, value) of a slot read as the Dst datum, or None when it is zero."""
    slot &= 0xFFFFFFFF
    sign = slot >> 31
    if acc_fmt == ACC_FP16:
        exp, significand = slot >> 26 & 0x1F, 1 + Fraction(slot >> 16 & 0x3FF, 1 << 10)
    elif acc_fmt == ACC_BF16:
        exp, significand = slot >> 23 & 0xFF, 1 + Fraction(slot >> 16 & 0x7F, 1 << 7)
    else:
        exp, significand = slot >> 23 & 0xFF, 1 + Fraction(slot & 0x7FFFFF, 1 << 23)
    if exp == 0:
        return None
    value = significand * power(exp - SLOT_BIAS[acc_fmt])
    return exp, (-value if sign else value)


def encode(total, acc_fmt, events=None, random=None):
    """(slot, overflow, flush) of an unrounded sum, rounded once into the slot format.

    The magnitude is rounded to nearest with ties away from zero, or stochastically with the R random.
    """
    if total == 0:
        return 0, False, False
    sign = int(total < 0)
    precision, bias = SLOT_PRECISION[acc_fmt], SLOT_BIAS[acc_fmt]
    magnitude = abs(total)
    unit = power(floor_log2(magnitude) - precision + 1)
    if random is None:
        rounded = round_away(magnitude, unit, events, "final tie")
    else:
        rounded = round_stochastic(magnitude, unit, random, events)
    exponent = floor_log2(rounded)
    biased = exponent + bias
    if events is not None and exponent > floor_log2(magnitude):
        limit = 32 if acc_fmt == ACC_FP16 else 255
        if biased == 1:
            events.add("rounded out of flush")
        if biased == limit:
            events.add("rounded into overflow")
    if biased <= 0:
        return 0, False, True
    fraction = (rounded / power(exponent) - 1) * (1 << (precision - 1))
    assert fraction.denominator == 1
    if acc_fmt == ACC_FP16:
        if biased >= 32:
            return sign << 31 | 0x7FFF0000, True, False
        return (sign << 15 | biased << 10 | int(fraction)) << 16, False, False
    if biased >= 255:
        return sign << 31 | 0x7F800000, True, False
    return sign << 31 | biased << 23 | int(fraction) << (24 - precision), False, False


def combine(lanes, dst, acc_fmt, events=None, random=None):
    """Aligns the lane values (ties up) and the Dst datum (ties away) to their common exponent and rounds.

    A stochastic sum (random given) is aligned to 23 fractional bits, as an FP32 one is.
    """
    lanes = [entry for entry in lanes if entry is not None]
    exponents = [exponent for exponent, _ in lanes] + ([] if dst is None else [dst[0]])
    if not exponents:
        return 0, False, False
    fraction_bits = 23 if acc_fmt == ACC_FP32 or random is not None else 10
    unit = power(max(exponents) - SLOT_BIAS[acc_fmt] - fraction_bits)
    total = Fraction(0)
    for _, value in lanes:
        total += round_up(value, unit, events, "negative lane tie" if value < 0 else "lane sum tie")
    if dst is not None:
        total += round_away(dst[1], unit, events, "dst tie")
    if events is not None and total == 0:
        events.add("cancelled")
    return encode(total, acc_fmt, events, random)


# instructions

def int8(word):
    word &= 0xFF
    return word - 256 if word & 0x80 else word


def datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot, events=None, random=None):
    """(new slot, overflow, flush) of one output datum.

    a_words and b_words are the 16 words A[k][j] and B[i][k] of a MATMUL, or one word each for the
    element-wise instructions. slot is the slot before the instruction, not read with clear. events,
    when given, collects the names of the rounding ties and limits that the datum meets. random is None
    to round to nearest, or the 16-bit R of a stochastic instruction into a BF16 or FP16 slot.
    """
    if random is not None and acc_fmt not in (ACC_BF16, ACC_FP16):
        raise ValueError("stochastic rounding needs a BF16 or FP16 slot")
    slot = 0 if clear else int(slot) & 0xFFFFFFFF
    if opnd_fmt == OPND_INT8:
        before = slot - (1 << 32) if slot >> 31 else slot
        if op == MATMUL:
            value = sum(int8(a) * int8(b) for a, b in zip(a_words, b_words))
        elif op == ELWMUL:
            value = int8(a_words) * int8(b_words)
        elif op == ELWADD:
            value = int8(a_words) + int8(b_words)
        else:
            value = int8(a_words) - int8(b_words)
        total = before + value
        saturated = min(INT32_MAX, max(INT32_MIN, total))
        return saturated & 0xFFFFFFFF, saturated != total, False

    dst = dst_value(slot, acc_fmt)
    if op == MATMUL:
        pairs = list(zip(a_words, b_words))
        lanes = [lane(product_terms(pairs[:8], opnd_fmt, phase), opnd_fmt, acc_fmt, phase, events),
                 lane(product_terms(pairs[8:], opnd_fmt, phase), opnd_fmt, acc_fmt, phase, events)]
    elif op == ELWMUL:
        lanes = [lane(product_terms([(a_words, b_words)], opnd_fmt, phase), opnd_fmt, acc_fmt, phase, events)]
    else:
        b_word = b_words ^ (1 << 18) if op == ELWSUB else b_words
        lanes = [lane(bypass_terms([a_words, b_word], opnd_fmt), opnd_fmt, acc_fmt, 0, events)]
    result = combine(lanes, dst, acc_fmt, events, None if random is None else int(random))
    if events is not None:
        events.update(name for name, flag in zip(("overflow", "flush"), result[1:]) if flag)
    return result


# pack conversions

OUT_FP32, OUT_BF16, OUT_FP16, OUT_E4M3, OUT_E5M2, OUT_INT8, OUT_INT32 = range(7)

# precision, smallest normal exponent, the magnitude that overflows to infinity (None for FP8, which
# saturates above its largest finite value instead), that largest value and the width
PACK_OUTPUTS = {
    OUT_FP32: (24, -126, power(128), None, 32),
    OUT_BF16: (8, -126, power(128), None, 16),
    OUT_FP16: (11, -14, power(16), None, 16),
    OUT_E4M3: (4, -6, None, Fraction(448), 8),
    OUT_E5M2: (3, -14, None, Fraction(57344), 8),
}
PACK_NAN_CODES = {OUT_BF16: 0x7FC0, OUT_FP16: 0x7E00, OUT_E4M3: 0x7F, OUT_E5M2: 0x7E}
PACK_INFINITY_CODES = {OUT_FP32: 0x7F800000, OUT_BF16: 0x7F80, OUT_FP16: 0x7C00}


def round_even(value, unit, events=None):
    """A non-negative value rounded to a multiple of unit, to nearest, ties to even."""
    units = value / unit
    kept = math.floor(units)
    if events is not None and units - kept == Fraction(1, 2):
        events.add("pack tie")
    if units - kept > Fraction(1, 2) or (units - kept == Fraction(1, 2) and kept % 2):
        kept += 1
    return kept * unit


def slot_reading(slot, slot_fmt):
    """(sign, value) of a slot as pack reads it, the value being a Fraction, "nan" or "inf"."""
    sign = slot >> 31 & 1
    if slot_fmt == ACC_INT32:
        value = slot - (1 << 32) if sign else slot
        return int(value < 0), Fraction(abs(value))
    if slot_fmt == ACC_FP16:
        exp = slot >> 26 & 0x1F
        if exp == 0:
            return 0, Fraction(0)
        return sign, (1 + Fraction(slot >> 16 & 0x3FF, 1 << 10)) * power(exp - 15)
    if slot_fmt == ACC_BF16:
        slot &= 0xFFFF0000
    exp, fraction = slot >> 23 & 0xFF, slot & 0x7FFFFF
    if exp == 255:
        return sign, "nan" if fraction else "inf"
    if exp == 0:
        return sign, Fraction(fraction) * power(-149)
    return sign, (1 + Fraction(fraction, 1 << 23)) * power(exp - 127)


def encode_output(magnitude, out_fmt):
    """The unsigned code of a magnitude that out_fmt holds exactly."""
    precision, smallest = PACK_OUTPUTS[out_fmt][:2]
    if magnitude == 0:
        return 0
    exponent = floor_log2(magnitude)
    if exponent < smallest:
        count = magnitude / power(smallest - precision + 1)
        assert count.denominator == 1
        return int(count)
    fraction = (magnitude / power(exponent) - 1) * (1 << (precision - 1))
    assert fraction.denominator == 1
    return (exponent - smallest + 1) << (precision - 1) | int(fraction)


def pack_datum(slot, slot_fmt, out_fmt, relu=False, random=None, events=None):
    """(code, saturated) of one slot converted by PACK, from the Interface and Numerics chapters.

    random is None to round to nearest, ties to even, or the slot's 16-bit R. INT8 outputs are not
    covered. events, when given, collects the rounding cases met.
    """
    slot = int(slot) & 0xFFFFFFFF
    if relu and slot >> 31:
        slot = 0
    if out_fmt == OUT_INT32 or (slot_fmt, out_fmt) == (ACC_FP32, OUT_FP32):
        return slot, False
    if (slot_fmt, out_fmt) in ((ACC_BF16, OUT_BF16), (ACC_FP16, OUT_FP16)):
        return slot >> 16, False
    if (slot_fmt, out_fmt) == (ACC_BF16, OUT_FP32):
        return slot & 0xFFFF0000, False
    precision, smallest, overflow, largest, width = PACK_OUTPUTS[out_fmt]
    sign, value = slot_reading(slot, slot_fmt)
    sign_bit = sign << (width - 1)
    if (slot_fmt, out_fmt) == (ACC_FP16, OUT_FP32):
        return sign_bit | encode_output(value, out_fmt), False
    if value == "nan":
        return sign_bit | PACK_NAN_CODES[out_fmt], False
    if largest is not None and (value == "inf" or value > largest):
        if events is not None:
            events.add("saturation")
        return sign_bit | encode_output(largest, out_fmt), True
    if value == "inf":
        return sign_bit | PACK_INFINITY_CODES[out_fmt], False

    if value == 0:
        return sign_bit, False
    unit = power(max(floor_log2(value), smallest) - precision + 1)
    if events is not None and floor_log2(value) < smallest:
        events.add("subnormal")
    if random is None:
        rounded = round_even(value, unit, events)
    else:
        rounded = round_stochastic(value, unit, int(random), events)
    if events is not None and rounded == 0:
        events.add("rounded to zero")
    if overflow is not None and rounded >= overflow:
        if events is not None:
            events.add("overflow to infinity")
        return sign_bit | PACK_INFINITY_CODES[out_fmt], False
    return sign_bit | encode_output(rounded, out_fmt), False

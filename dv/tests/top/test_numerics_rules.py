import sys
from fractions import Fraction
from pathlib import Path

import cocotb
import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_streams as streams  # noqa: E402
from mxu_env import ACC_DUMP_HALF, ACC_DUMP_STRIDE, AXI_ACC_DUMP, AXI_SPAD_DUMP, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = streams.mm
arith = mm.arith
ROWS = streams.ROWS
SEEDS = {"input_decode": 4101, "input_events": 4102, "operand_style": 4103, "empty_lane_dst": 4202,
         "rounding_edges": 4303, "pack_edges": 4404}
STICKY_PACK_SAT = 1 << 8
EVENT_BITS = {"nan_inf": 0, "scale_sat": 1, "fp8_flush": 2}


# exact values

def floor_log2(value):
    """The exponent e with 2^e <= value < 2^(e + 1), for a positive Fraction or int."""
    value = Fraction(value)
    exponent = value.numerator.bit_length() - value.denominator.bit_length()
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    return exponent


def is_multiple(value, power):
    """Whether value is an integer multiple of 2^power."""
    return (Fraction(value) / Fraction(2) ** power).denominator == 1


def fp32_exact(value):
    """FP32 bits of a value that FP32 holds exactly as a normal number or zero."""
    value = Fraction(value)
    if value == 0:
        return 0
    exponent = floor_log2(abs(value))
    significand = abs(value) / Fraction(2) ** (exponent - 23)
    if significand.denominator != 1 or not 1 <= exponent + 127 <= 254:
        raise ValueError(f"{value} is not a normal FP32 value")
    return int(value < 0) << 31 | (exponent + 127) << 23 | (int(significand) - (1 << 23))


def fp32_value(bits):
    """(sign, magnitude) of FP32 bits read as IEEE 754 does, the magnitude a Fraction, 'inf' or 'nan'."""
    sign, exponent, mantissa = bits >> 31 & 1, bits >> 23 & 0xFF, bits & 0x7FFFFF
    if exponent == 255:
        return sign, ("nan" if mantissa else "inf")
    if exponent == 0:
        return sign, Fraction(mantissa, 1 << 149)
    return sign, Fraction((1 << 23) | mantissa) * Fraction(2) ** (exponent - 150)


# input decoding, from the format definitions and the unpack conversion table

def operand(sign, man, exp):
    return sign << 18 | man << 8 | exp


def decode_input(bits, in_fmt, scale=127):
    """(operand word, set of events) of one input element."""
    if in_fmt == mm.IN_BF16:
        exp = bits >> 7 & 0xFF
        events = {"nan_inf"} if exp == 255 else set()
        return (0 if exp == 0 else operand(bits >> 15 & 1, (bits & 0x7F) << 3, exp)), events
    if in_fmt == mm.IN_FP16:
        exp = bits >> 10 & 0x1F
        events = {"nan_inf"} if exp == 31 else set()
        return (0 if exp == 0 else operand(bits >> 15 & 1, bits & 0x3FF, exp)), events
    if in_fmt == mm.IN_FP32:
        sign, exp, mantissa = bits >> 31 & 1, bits >> 23 & 0xFF, bits & 0x7FFFFF
        if exp == 0:
            return 0, set()
        if exp == 255:
            return operand(sign, mantissa >> 13, 255), {"nan_inf"}
        keep, rest = mantissa >> 13, mantissa & 0x1FFF
        if rest > 0x1000 or (rest == 0x1000 and keep & 1):
            keep += 1
        if keep == 1 << 10:
            keep, exp = 0, exp + 1
        return operand(sign, keep, exp), set()
    if in_fmt == mm.IN_INT8:
        return bits & 0xFF, set()
    return decode_fp8(bits, in_fmt, scale)


def decode_fp8(code, in_fmt, scale):
    """An FP8 element scaled by its E8M0 byte, by the rules of the unpack conversion in their order."""
    sign = code >> 7
    if in_fmt == mm.IN_E4M3:
        field, fraction, width, bias = code >> 3 & 0xF, code & 0x7, 3, 7
        top = code & 0x7F == 0x7F
        infinity = False
    else:
        field, fraction, width, bias = code >> 2 & 0x1F, code & 0x3, 2, 15
        top = field == 31
        infinity = top and fraction == 0
    if scale == 0xFF or top:
        return operand(sign, 0 if infinity and scale != 0xFF else 0x3FF, 255), {"nan_inf"}
    if field == 0 and fraction == 0:
        return 0, set()
    # the element is significand x 2^power with an integer significand
    if field == 0:
        significand, power = fraction, 1 - bias - width
    else:
        significand, power = (1 << width) | fraction, field - bias - width
    lead = significand.bit_length() - 1
    biased = power + lead + scale
    if biased > 255:
        return operand(sign, 0x3FF, 255), {"scale_sat"}
    if biased < 1:
        return 0, {"fp8_flush"}
    return operand(sign, (significand - (1 << lead)) << (10 - lead), biased), set()


def operand_value(word, opnd_fmt):
    exp = word & 0xFF
    if exp == 0:
        return Fraction(0)
    bias = 127 if opnd_fmt == mm.OPND_EXP8 else 15
    magnitude = Fraction(1024 + (word >> 8 & 0x3FF), 1024) * Fraction(2) ** (exp - bias)
    return -magnitude if word >> 18 & 1 else magnitude


# pack conversions, in integer and rational arithmetic

# (exponent bits, mantissa bits, bias, largest finite value or None for IEEE overflow to infinity)
OUT_FORMATS = {
    mm.OUT_BF16: (8, 7, 127, None),
    mm.OUT_FP16: (5, 10, 15, None),
    mm.OUT_E4M3: (4, 3, 7, Fraction(448)),
    mm.OUT_E5M2: (5, 2, 15, Fraction(57344)),
    mm.OUT_FP32: (8, 23, 127, None),
}
NAN_CODES = {mm.OUT_BF16: 0x7FC0, mm.OUT_FP16: 0x7E00, mm.OUT_E4M3: 0x7F, mm.OUT_E5M2: 0x7E}


def round_even(sign, magnitude, out_fmt):
    """(code, saturated) of a signed magnitude (a Fraction, 'inf' or 'nan'), to nearest, ties to even."""
    exp_bits, man_bits, bias, largest = OUT_FORMATS[out_fmt]
    sign_bit = sign << (exp_bits + man_bits)
    if magnitude == "nan":
        return NAN_CODES[out_fmt] | sign_bit, False
    if magnitude == "inf":
        magnitude = Fraction(2) ** 200
    if largest is not None and magnitude > largest:
        return sign_bit | largest_code(out_fmt), True
    if magnitude == 0:
        return sign_bit, False
    smallest_exp = 1 - bias
    exponent = max(floor_log2(magnitude), smallest_exp)
    scaled = magnitude / Fraction(2) ** (exponent - man_bits)
    count = int(scaled)
    remainder = scaled - count
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and count & 1):
        count += 1
    if count >= 2 << man_bits:
        count >>= 1
        exponent += 1
    if count < 1 << man_bits:
        field = 0
    else:
        field = exponent + bias
        count -= 1 << man_bits
    if largest is None and field >= (1 << exp_bits) - 1:
        return sign_bit | ((1 << exp_bits) - 1) << man_bits, False
    return sign_bit | field << man_bits | count, False


def largest_code(out_fmt):
    return {mm.OUT_E4M3: 0x7E, mm.OUT_E5M2: 0x7B}[out_fmt]


def slot_read(slot, slot_fmt):
    """(sign, magnitude) of the FP32 value that pack reads from a slot of a floating-point format."""
    if slot_fmt == mm.ACC_FP32:
        return fp32_value(slot)
    if slot_fmt == mm.ACC_BF16:
        return fp32_value(slot & 0xFFFF0000)
    exp = slot >> 26 & 0x1F
    if exp == 0:
        return 0, Fraction(0)
    return slot >> 31, Fraction(1024 + (slot >> 16 & 0x3FF), 1024) * Fraction(2) ** (exp - 15)


def signed32(slot):
    return slot - (1 << 32) if slot & 0x80000000 else slot


def pack_reference(slot, slot_fmt, out_fmt, relu=False, scale=0):
    """(output code, saturated) of one slot, from the pack conversion table."""
    slot &= 0xFFFFFFFF
    if relu and slot >> 31:
        slot = 0
    if slot_fmt == mm.ACC_INT32:
        if out_fmt == mm.OUT_INT32:
            return slot, False
        value = signed32(slot)
        if out_fmt == mm.OUT_FP32:
            return round_even(int(value < 0), Fraction(abs(value)), mm.OUT_FP32)
        multiplier = (scale & 0xFFFF) - (0x10000 if scale & 0x8000 else 0)
        shift = scale >> 16 & 0x3F
        y = value * multiplier
        if shift:
            y = (y + (1 << (shift - 1))) >> shift
        return min(127, max(-128, y)) & 0xFF, not -128 <= y <= 127
    copies = {mm.ACC_FP32: mm.OUT_FP32, mm.ACC_BF16: mm.OUT_BF16, mm.ACC_FP16: mm.OUT_FP16}
    if copies[slot_fmt] == out_fmt:
        return (slot if out_fmt == mm.OUT_FP32 else slot >> 16), False
    if out_fmt == mm.OUT_FP32 and slot_fmt == mm.ACC_BF16:
        return slot & 0xFFFF0000, False
    return round_even(*slot_read(slot, slot_fmt), out_fmt)


# accumulator rounding of an exact sum, from the Numerics chapter

ACC_PRECISION = {mm.ACC_FP32: (24, 127), mm.ACC_BF16: (8, 127), mm.ACC_FP16: (11, 15)}


def round_accumulator(total, acc_fmt):
    """(slot, overflow, flush) of an exact sum rounded once into the slot format, ties away from zero."""
    if total == 0:
        return 0, False, False
    precision, bias = ACC_PRECISION[acc_fmt]
    sign = int(total < 0)
    exponent = floor_log2(abs(total))
    scaled = abs(total) / Fraction(2) ** (exponent - precision + 1)
    count = int(scaled + Fraction(1, 2))
    if count == 1 << precision:
        count >>= 1
        exponent += 1
    biased = exponent + bias
    if biased <= 0:
        return 0, False, True
    mantissa = count - (1 << (precision - 1))
    if acc_fmt == mm.ACC_FP16:
        if biased >= 32:
            return sign << 31 | 0x7FFF0000, True, False
        return (sign << 15 | biased << 10 | mantissa) << 16, False, False
    if biased >= 255:
        return sign << 31 | 0x7F800000, True, False
    return sign << 31 | biased << 23 | mantissa << (24 - precision), False, False


# helpers on the environment

def observed_slots(env, half, block):
    """A block of the accumulator as the last check dumped it into AXI memory."""
    start = AXI_ACC_DUMP + half * ACC_DUMP_HALF + block * env.rows * ACC_DUMP_STRIDE
    data = env.axi.image()[start:start + env.rows * ACC_DUMP_STRIDE].copy()
    return data.view(np.uint32).reshape(env.rows, 16).astype(np.int64)


def observed_spad(env, address, length):
    """Scratchpad bytes as the last check dumped them into AXI memory."""
    start = AXI_SPAD_DUMP + address
    return env.axi.image()[start:start + length].copy()


def compare_words(env, label, expected, observed, model, describe, limit=12):
    """Fails for every word where the design or the model differs from the independent expectation."""
    wrong = 0
    for index in np.ndindex(expected.shape):
        want, got, modelled = int(expected[index]), int(observed[index]), int(model[index])
        if got != want or modelled != want:
            wrong += 1
            if wrong <= limit:
                env.fail(f"{label} {describe(index)}: expected {want:#x}, design {got:#x}, model {modelled:#x}")
    if wrong:
        env.fail(f"{label}: {wrong} of {expected.size} words differ from the independent reference")
    else:
        env.log.info("%s: %d words equal to the independent reference", label, expected.size)
    return wrong


# the model's conversions against the independent reference, no simulation

FP32_EDGES = (0x00000000, 0x80000000, 0x00000001, 0x007FFFFF, 0x807FF000, 0x00400000, 0x00800000, 0x00FFF000,
              0x00FFF001, 0x3F801000, 0x3F803000, 0x3F800FFF, 0x7F7FFFFF, 0x7F7FF000, 0x7F7FE000, 0x7F800000,
              0xFF800000, 0x7FC00000, 0x7FFFFFFF, 0x7F801FFF, 0xFFFFFFFF, 0x43E00000, 0x43E08000, 0x43E80000,
              0x43F00000, 0x47600000, 0x47601000, 0x47700000, 0x477FE000, 0x477FF000, 0x477FEFFF, 0x33800000,
              0x33000001, 0x3B800000, 0x3A800000, 0x3A000000, 0x37800000, 0x37000000, 0x36800000, 0x36000000)


def random_fp32_bits(rng, count):
    """Bit patterns over every exponent, with ties of the 10-bit rounding and the narrow formats' ranges."""
    bits = rng.integers(0, 1 << 32, count, dtype=np.int64)
    narrow = (rng.integers(0, 2, count) << 31) | (rng.integers(100, 150, count) << 23) | rng.integers(0, 1 << 23, count)
    ties = (bits & ~0x1FFF) | 0x1000
    subnormal = (rng.integers(0, 2, count) << 31) | rng.integers(0, 1 << 23, count)
    return np.concatenate([bits, narrow, ties, subnormal, np.array(FP32_EDGES, dtype=np.int64)])


def test_model_input_conversions():
    """convert_input of every BF16, FP16 and FP8 code (FP8 with every scale byte) and of FP32 patterns."""
    rng = np.random.default_rng(SEEDS["input_decode"])
    cases = [(mm.IN_BF16, np.arange(1 << 16), None), (mm.IN_FP16, np.arange(1 << 16), None),
             (mm.IN_FP32, random_fp32_bits(rng, 4000), None)]
    codes, scales = np.meshgrid(np.arange(256), np.arange(256))
    for in_fmt in (mm.IN_E4M3, mm.IN_E5M2):
        cases.append((in_fmt, codes.ravel(), scales.ravel()))
    wrong = []
    for in_fmt, bits, scale in cases:
        words, nan_inf, scale_sat, fp8_flush = mm.convert_input(bits, in_fmt, scale)
        for index, element in enumerate(bits):
            element_scale = 127 if scale is None else int(scale[index])
            word, events = decode_input(int(element), in_fmt, element_scale)
            modelled = {name for name, flags in (("nan_inf", nan_inf), ("scale_sat", scale_sat),
                                                 ("fp8_flush", fp8_flush)) if flags[index]}
            if int(words[index]) != word or modelled != events:
                wrong.append(f"format {in_fmt} element {int(element):#x} scale {element_scale}: model "
                             f"{int(words[index]):#07x} {sorted(modelled)}, reference {word:#07x} {sorted(events)}")
    assert not wrong, f"{len(wrong)} conversions differ, first: " + "; ".join(wrong[:8])


def test_model_pack_conversions():
    """convert_output of every legal pair, with and without relu, on FP32 patterns and INT32 values."""
    rng = np.random.default_rng(SEEDS["pack_edges"])
    slots = random_fp32_bits(rng, 600)
    signed = np.concatenate([rng.integers(-(1 << 31), 1 << 31, 600), rng.integers(-(1 << 26), 1 << 26, 600),
                             np.array([0, 1, -1, (1 << 31) - 1, -(1 << 31), (1 << 24) + 1, (1 << 24) + 3,
                                       (1 << 25) + 2, (1 << 25) + 6, -(1 << 24) - 1, 16777217, 33554435])])
    int_slots = signed & 0xFFFFFFFF
    scale_words = rng.integers(0, 1 << 22, int_slots.size)
    wrong = []
    for slot_fmt, outputs in mm.PACK_PAIRS.items():
        source = int_slots if slot_fmt == mm.ACC_INT32 else slots
        for out_fmt in outputs:
            for relu in (False, True):
                scales = scale_words if out_fmt == mm.OUT_INT8 else None
                codes, saturated = mm.convert_output(source, slot_fmt, out_fmt, relu, scales)
                for index, slot in enumerate(source):
                    scale = 0 if scales is None else int(scales[index])
                    code, sat = pack_reference(int(slot), slot_fmt, out_fmt, relu, scale)
                    if int(codes[index]) != code or bool(saturated[index]) != sat:
                        wrong.append(f"slot {int(slot):#010x} format {slot_fmt} to {out_fmt} relu {relu}: model "
                                     f"{int(codes[index]):#x} {bool(saturated[index])}, reference {code:#x} {sat}")
    assert not wrong, f"{len(wrong)} conversions differ, first: " + "; ".join(wrong[:8])



def test_model_bf16_single_rounding_example():
    """The Numerics chapter's example: BF16 1.0 plus the product 1.5 x 2^-8 rounds once to 0x3F81."""
    one, product = decode_input(0x3F80, mm.IN_BF16)[0], decode_input(0x3BC0, mm.IN_BF16)[0]
    a_tile = np.zeros((16, 16), dtype=np.int64)
    b_block = np.zeros((1, 16), dtype=np.int64)
    a_tile[0, 0], b_block[0, 0] = product, one
    result = arith.apply_instruction(mm.MATMUL, mm.OPND_EXP8, mm.ACC_BF16, 0, False, a_tile, b_block, None,
                                     np.full((1, 16), 0x3F800000, dtype=np.int64))
    lanes = [[(operand_value(product, mm.OPND_EXP8), -8)], []]
    expected = exact_result(lanes, dst_term(0x3F800000, mm.ACC_BF16), mm.ACC_BF16)
    assert expected == (0x3F810000, False, False)
    assert int(result.slots[0, 0]) == 0x3F810000


# input conversions through ELWADD

SPECIAL_INPUTS = {
    mm.IN_BF16: (0x0000, 0x8000, 0x0001, 0x007F, 0x8001, 0x807F, 0x0040, 0x0080, 0x8080, 0x7F7F, 0xFF7F, 0x7F80,
                 0xFF80, 0x7FC0, 0x7F81, 0xFFFF, 0x7FFF, 0xFFC1),
    mm.IN_FP16: (0x0000, 0x8000, 0x0001, 0x03FF, 0x8200, 0x83FF, 0x0400, 0x8400, 0x7BFF, 0xFBFF, 0x7C00, 0xFC00,
                 0x7E00, 0x7C01, 0x7FFF, 0xFFFF, 0xFE01),
    mm.IN_FP32: FP32_EDGES,
}
# scale bytes around the flush and saturation limits of each FP8 format, and the NaN scale
FP8_SCALES = {mm.IN_E4M3: (0, 9, 10, 127, 200, 247, 248, 0xFF), mm.IN_E5M2: (0, 16, 17, 127, 200, 240, 241, 0xFF)}


def special_tile(rng, in_fmt):
    """16 x 16 inputs: the format's edge codes, then zeros, subnormals and top exponents of random mantissa."""
    count = 256
    edges = np.array(SPECIAL_INPUTS[in_fmt], dtype=np.int64)
    if in_fmt == mm.IN_FP32:
        sign, top, man_bits = rng.integers(0, 2, count) << 31, 255, 23
    else:
        sign, top, man_bits = rng.integers(0, 2, count) << 15, 255 if in_fmt == mm.IN_BF16 else 31, \
            7 if in_fmt == mm.IN_BF16 else 10
    mantissa = rng.integers(0, 1 << man_bits, count)
    exponent = rng.choice([0, 0, top, top, 1, top - 1], count)
    ordinary = rng.integers(1, top, count)
    exponent = np.where(rng.random(count) < 0.25, ordinary, exponent)
    bits = sign | exponent << man_bits | mantissa
    bits[:edges.size] = edges
    return bits.reshape(16, 16)


def decode_rounds(rng):
    """(in_fmt, element bits 16 x 16, scale bytes, elements in B) of every round of input_decode."""
    rounds = []
    for in_fmt in (mm.IN_BF16, mm.IN_FP16, mm.IN_FP32):
        for in_b in (False, True):
            rounds.append((in_fmt, special_tile(rng, in_fmt), None, in_b))
    # every FP8 code meets every scale byte once, through unpacker A or B
    for in_fmt in (mm.IN_E4M3, mm.IN_E5M2):
        for shift in range(8):
            codes = (np.arange(256) + 32 * shift) % 256
            rounds.append((in_fmt, codes.reshape(16, 16), np.array(FP8_SCALES[in_fmt]), bool(shift & 1)))
    return rounds


def expected_decode_slot(word, opnd_fmt):
    """The FP32 slot of ELWADD of the operand and its partner: zero, or -2^128 times its sign for exponent 255."""
    if word & 0xFF == 0:
        return 0
    if opnd_fmt == mm.OPND_FP16:
        return fp32_exact(operand_value(word, opnd_fmt))
    if word & 0xFF < 255:
        return word >> 18 << 31 | (word & 0xFF) << 23 | (word >> 8 & 0x3FF) << 13
    sign = -1 if word >> 18 else 1
    return fp32_exact(sign * Fraction(word >> 8 & 0x3FF) * Fraction(2) ** 118)


@cocotb.test()
async def input_decode(dut):
    """Zero, subnormal, exponent-max and NaN inputs of BF16, FP16 and FP32, and every FP8 code at the scale limits."""
    env = MxuEnv(dut, SEEDS["input_decode"], name="input_decode", rows=ROWS, watchdog_cycles=400_000)
    await env.start()
    rng = env.np_rng
    groups = 16 // ROWS
    per_batch = 64 // groups
    rounds = decode_rounds(rng)
    events = set()
    for first in range(0, len(rounds), per_batch):
        batch = rounds[first:first + per_batch]
        loads, commands, expected = [], [], []
        for number, (in_fmt, bits, scales, in_b) in enumerate(batch):
            base = 0x10000 + 0x800 * number
            scale_addr = 0x30000 + 16 * number
            width = mm.IN_BYTES[in_fmt]
            row_stride = streams.align(16 * width)
            opnd_fmt = streams.OPND_OF_INPUT[in_fmt]
            words = np.zeros((16, 16), dtype=np.int64)
            partner = np.zeros((16, 16), dtype=np.int64)
            for r, c in np.ndindex(16, 16):
                scale = 127 if scales is None else int(scales[r >> 1])
                words[r, c], element_events = decode_input(int(bits[r, c]), in_fmt, scale)
                events |= element_events
                if words[r, c] & 0xFF == 255 and opnd_fmt == mm.OPND_EXP8:
                    partner[r, c] = (1 - (words[r, c] >> 18)) << 15 | 0x7F80
            if partner.any():
                events.add("nan_inf")
            partner_fmt = mm.IN_FP16 if in_fmt == mm.IN_FP16 else mm.IN_BF16
            partner_stride = streams.align(16 * mm.IN_BYTES[partner_fmt])
            a_bits, a_fmt, a_stride = (partner, partner_fmt, partner_stride) if in_b else (bits, in_fmt, row_stride)
            b_bits, b_fmt, b_stride = (bits, in_fmt, row_stride) if in_b else (partner, partner_fmt, partner_stride)
            loads += [(base, streams.matrix_image(a_bits, mm.IN_BYTES[a_fmt], a_stride)),
                      (base + 0x400, streams.matrix_image(b_bits, mm.IN_BYTES[b_fmt], b_stride))]
            if scales is not None:
                loads.append((scale_addr, bytes(int(s) for s in scales)))
            half, acc_base = divmod(number * groups, 32)
            commands += [
                mm.unpack(unit_b=0, in_fmt=a_fmt, release_step=1, spad_addr=base, row_stride=a_stride,
                          slot_stride=16 * a_stride, scale_addr=scale_addr, count=1, k_steps=1, tag=number),
                mm.unpack(unit_b=1, in_fmt=b_fmt, release_step=1, spad_addr=base + 0x400, row_stride=b_stride,
                          slot_stride=ROWS * b_stride, scale_addr=scale_addr, count=groups, k_steps=1, tag=number),
                mm.math(op=mm.ELWADD, opnd_fmt=opnd_fmt, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                        m_count=groups, n_count=1, half=half, k_steps=1, acc_base=acc_base, m_stride=1, a_base=0,
                        a_stride=1, b_base=0, b_stride=1, tag=number)]
            slots = np.vectorize(lambda word: expected_decode_slot(int(word), opnd_fmt), otypes=[np.int64])(words)
            expected.append((in_fmt, in_b, half, acc_base, slots, bits, scales))
        await env.preload(loads)
        await env.run_stream(commands)
        await env.check(f"input_decode_{first}", final=True)

        for in_fmt, in_b, half, acc_base, slots, bits, scales in expected:
            observed = np.concatenate([observed_slots(env, half, acc_base + g) for g in range(groups)])
            model = env.model.acc[half, acc_base:acc_base + groups].reshape(16, 16) & 0xFFFFFFFF

            def describe(index, bits=bits, scales=scales):
                scale = "" if scales is None else f" scale {int(scales[index[0] >> 1]):#04x}"
                return f"element {int(bits[index]):#x}{scale} at {index}"
            compare_words(env, f"format {in_fmt} in {'B' if in_b else 'A'}", slots, observed, model, describe)

    modelled = {name for name, bit in EVENT_BITS.items() if env.model.status.sticky() >> bit & 1}
    if modelled != events:
        env.fail(f"the model's events {sorted(modelled)} differ from the reference's {sorted(events)}")

    # four E4M3 tiles whose 32 scale bytes run across the end of the scratchpad, each granule its own scale
    codes = rng.integers(0, 256, (64, 16))
    codes = np.where(codes & 0x7F == 0x7F, codes ^ 1, codes)
    scales = np.arange(32) + 100
    scale_addr = mm.SPAD_BYTES - 16
    await env.preload([(0x38000, streams.matrix_image(codes, 1, 16)), (0x39000, bytes(32 * ROWS)),
                       (scale_addr, bytes(int(x) for x in scales))])
    commands = [
        mm.unpack(unit_b=0, in_fmt=mm.IN_E4M3, release_step=1, spad_addr=0x38000, row_stride=16, slot_stride=256,
                  scale_addr=scale_addr, count=4, k_steps=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x39000, row_stride=32, count=1,
                  k_steps=1)]
    for first in range(0, 4 * groups, 8):
        commands.append(mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1,
                                release_step=int(first + 8 >= 4 * groups), passes=1, m_count=min(8, 4 * groups),
                                n_count=1, half=0, k_steps=1, acc_base=first, m_stride=1, a_base=first,
                                a_stride=1))
    await env.run_stream(commands)
    await env.check("input_decode_scale_wrap", final=True)
    expected = np.zeros((64, 16), dtype=np.int64)
    for r, c in np.ndindex(64, 16):
        word, _ = decode_input(int(codes[r, c]), mm.IN_E4M3, int(scales[r >> 1]))
        expected[r, c] = expected_decode_slot(word, mm.OPND_EXP8)
    observed = np.concatenate([observed_slots(env, 0, block) for block in range(4 * groups)])
    model = env.model.acc[0, :4 * groups].reshape(64, 16) & 0xFFFFFFFF
    compare_words(env, "E4M3 with scale bytes across the end of the scratchpad", expected, observed, model,
                  lambda index: f"element {int(codes[index]):#04x} scale {int(scales[index[0] >> 1])} at {index}")
    env.finish()


# FP16 lanes without a product into an FP32 Dst

PHASE_ADJUST = (0, 5, 7, 12)


def empty_lane_round(slot, lane_exp):
    """An FP32 Dst datum aligned to the exponent of empty lanes, rounded half away from zero."""
    exp = slot >> 23 & 0xFF
    if exp == 0 or exp >= lane_exp:
        return slot
    shift = lane_exp - exp
    count = (((1 << 23) | (slot & 0x7FFFFF)) + (1 << (shift - 1))) >> shift
    if count == 0:
        return 0
    lead = count.bit_length() - 1
    return (slot & 0x80000000) | (lane_exp - 23 + lead) << 23 | ((count - (1 << lead)) << (23 - lead))


# (op, opnd_fmt, acc_fmt, passes) after a preset of FP32 slots, every operand zero
EMPTY_LANE_OPS = (
    (mm.MATMUL, mm.OPND_FP16, mm.ACC_FP32, 4),
    (mm.ELWMUL, mm.OPND_FP16, mm.ACC_FP32, 3),
    (mm.ELWADD, mm.OPND_FP16, mm.ACC_FP32, 1),
    (mm.MATMUL, mm.OPND_FP16, mm.ACC_FP32, 2),
    (mm.MATMUL, mm.OPND_EXP8, mm.ACC_FP32, 4),
    (mm.MATMUL, mm.OPND_FP16, mm.ACC_FP16, 1),
)


def empty_lane_expected(slot, op, opnd_fmt, acc_fmt, passes):
    if opnd_fmt == mm.OPND_EXP8:
        return slot
    if acc_fmt == mm.ACC_FP16:
        return 0 if slot >> 26 & 0x1F == 0 else slot & 0xFFFF0000
    for phase in range(passes):
        slot = empty_lane_round(slot, 97 - PHASE_ADJUST[phase])
    return slot


@cocotb.test()
async def empty_lane_dst(dut):
    """FP32 Dst data below exponent 97 rounded by FP16 lanes without a product, and kept by EXP8 and FP16 lanes."""
    env = MxuEnv(dut, SEEDS["empty_lane_dst"], name="empty_lane_dst", rows=ROWS)
    await env.start()
    rng = env.np_rng
    groups = 16 // ROWS

    # the preset is the sum of two FP32 inputs 11 binades apart, so the slot mantissa is filled down to bit 2
    sign = rng.integers(0, 2, (16, 16))
    exponent = rng.integers(55, 108, (16, 16))
    exponent[0] = 97 - np.arange(16)
    exponent[1] = 85 - np.arange(16)
    exponent[2, :8] = [97 - 24, 92 - 24, 90 - 24, 85 - 24, 97 - 25, 92 - 25, 96, 98]
    high = sign << 31 | exponent << 23 | rng.integers(0, 1 << 10, (16, 16)) << 13
    low = sign << 31 | (exponent - 11) << 23 | rng.integers(0, 1 << 10, (16, 16)) << 13
    low[3, :4] = 0
    high[4, :4] = sign[4, :4] << 31 | exponent[4, :4] << 23 | 0x7FE000
    low[4, :4] = sign[4, :4] << 31 | (exponent[4, :4] - 11) << 23 | 0x7FE000
    preset = np.zeros((16, 16), dtype=np.int64)
    for index in np.ndindex(16, 16):
        values = [operand_value(decode_input(int(x[index]), mm.IN_FP32)[0], mm.OPND_EXP8) for x in (high, low)]
        preset[index] = fp32_exact(values[0] + values[1] if low[index] else values[0])
    zeros = np.zeros((16, 16), dtype=np.int64)
    await env.preload([(0x10000, streams.matrix_image(np.concatenate([high, low, zeros, zeros]), 4, 64)),
                       (0x12000, streams.matrix_image(zeros[:ROWS], 2, 32))])
    commands = [
        mm.unpack(unit_b=0, in_fmt=mm.IN_FP32, release_step=1, spad_addr=0x10000, row_stride=64, slot_stride=1024,
                  count=4, k_steps=1, tag=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x12000, row_stride=32, count=1,
                  k_steps=1, tag=2)]
    placed = []
    for number, (op, opnd_fmt, acc_fmt, passes) in enumerate(EMPTY_LANE_OPS):
        half, acc_base = divmod(number * groups, 32)
        blocks = dict(m_count=groups, n_count=1, half=half, acc_base=acc_base, m_stride=1, b_base=0, b_stride=0,
                      k_steps=1)
        commands += [
            mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, passes=1, a_base=0,
                    a_stride=1, tag=3, **blocks),
            mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=0, passes=1, a_base=groups,
                    a_stride=1, tag=4, **blocks)]
        if op == mm.MATMUL:
            operands = dict(a_base=2, a_stride=0)
        else:
            operands = dict(a_base=2 * groups, a_stride=1)
        commands.append(mm.math(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=0, passes=passes,
                                release_step=int(number == len(EMPTY_LANE_OPS) - 1), tag=5 + number,
                                **operands, **blocks))
        placed.append((half, acc_base, op, opnd_fmt, acc_fmt, passes))
    await env.run_stream(commands)
    await env.check("empty_lane_dst", final=True)

    reached = set()
    for half, acc_base, op, opnd_fmt, acc_fmt, passes in placed:
        expected = np.vectorize(lambda slot: empty_lane_expected(int(slot), op, opnd_fmt, acc_fmt, passes),
                                otypes=[np.int64])(preset)
        observed = np.concatenate([observed_slots(env, half, acc_base + g) for g in range(groups)])
        model = env.model.acc[half, acc_base:acc_base + groups].reshape(16, 16) & 0xFFFFFFFF
        label = f"{arith.OP_NAMES[op]} {arith.OPND_NAMES[opnd_fmt]} into {arith.ACC_NAMES[acc_fmt]}, {passes} passes"
        compare_words(env, label, expected, observed, model,
                      lambda index: f"preset {int(preset[index]):#010x} at {index}")
        if opnd_fmt == mm.OPND_FP16 and acc_fmt == mm.ACC_FP32:
            changed = expected != preset
            reached |= {"rounded"} if changed.any() else set()
            reached |= {"to zero"} if (changed & (expected == 0)).any() else set()
            reached |= {"kept"} if (~changed).any() else set()
    if reached != {"rounded", "to zero", "kept"}:
        env.fail(f"the presets reach only {sorted(reached)} of rounded, to zero and kept")
    env.finish()


# rounding into the slot, flush and overflow decided after it, and the sign of a zero result

def bf16_term(bits):
    """(value, power of two of the exponent) of a BF16 input as an EXP8 operand."""
    word = decode_input(int(bits), mm.IN_BF16)[0]
    return operand_value(word, mm.OPND_EXP8), (word & 0xFF) - 127


def dst_term(slot, acc_fmt):
    """(value, power) of a slot read as the Dst datum of a floating-point instruction, exponent 255 ordinary."""
    bits = slot & (0xFFFFFFFF if acc_fmt == mm.ACC_FP32 else 0xFFFF0000)
    exp = bits >> 23 & 0xFF
    if exp == 0:
        return Fraction(0), None
    magnitude = Fraction((1 << 23) | (bits & 0x7FFFFF)) * Fraction(2) ** (exp - 150)
    return (-magnitude if bits >> 31 else magnitude), exp - 127


def exact_result(lanes, dst, acc_fmt):
    """(slot, overflow, flush) of terms that every alignment keeps exactly, or None when one would round.

    lanes holds one list of (value, power) terms per lane, a term's power being the exponent of its
    operands' exponents, and dst is (value, power) of the Dst datum.
    """
    fraction_bits = 23 if acc_fmt == mm.ACC_FP32 else 10
    sums, powers = [], []
    for terms in lanes:
        terms = [(value, power) for value, power in terms if value != 0]
        if not terms:
            continue
        top = max(power for _, power in terms)
        if not 1 <= top + 127 < 512 or not all(is_multiple(value, top - 10) for value, _ in terms):
            return None
        sums.append(sum(value for value, _ in terms))
        powers.append(top)
    dst_value, dst_power = dst
    common = max(powers + ([] if dst_power is None else [dst_power]), default=None)
    if common is None:
        return 0, False, False
    if not all(is_multiple(value, common - fraction_bits) for value in sums + [dst_value]):
        return None
    return round_accumulator(sum(sums) + dst_value, acc_fmt)


def elementwise_pairs(rng):
    """16 x 16 BF16 pairs (a, b) whose sum and difference are exact in the lane: edges first, then random."""
    edges = [
        (0x7F7F, 0x7B00), (0xFF7F, 0xFB00), (0x7F7F, 0x7B80), (0xFF7F, 0xFB80), (0x7F7F, 0x7A80),
        (0x0101, 0x8100), (0x8101, 0x0100), (0x0100, 0x8080), (0x8100, 0x0080), (0x0080, 0x0080),
        (0x0180, 0x8100), (0x00C0, 0x8080), (0x3F80, 0xBF80), (0xBF80, 0x3F80), (0xC2F5, 0x42F5), (0x0080, 0x8080),
    ]
    pairs = list(edges)
    while len(pairs) < 256:
        a = int(rng.integers(0, 2)) << 15 | int(rng.integers(2, 254)) << 7 | int(rng.integers(0, 128))
        kind = rng.integers(0, 4)
        if kind == 0:
            b = a ^ 0x8000
        elif kind == 1:
            b = a
        elif kind == 2:
            b = int(rng.integers(0, 2)) << 15 | (a & 0x7F80) | int(rng.integers(0, 128))
        else:
            exponent = (a >> 7 & 0xFF) - int(rng.integers(1, 11))
            if exponent < 1:
                continue
            b = int(rng.integers(0, 2)) << 15 | exponent << 7
        terms = [bf16_term(a), bf16_term(b)]
        negated = [terms[0], (-terms[1][0], terms[1][1])]
        if all(exact_result([t], (Fraction(0), None), fmt) is not None
               for t in (terms, negated) for fmt in (mm.ACC_FP32, mm.ACC_BF16)):
            pairs.append((a, b))
    pairs = np.array(pairs, dtype=np.int64)
    return pairs[:, 0].reshape(16, 16), pairs[:, 1].reshape(16, 16)


def matmul_operands(rng):
    """A tile [k][j] and B block [i][k] of powers of two whose products meet the flush and overflow limits.

    Even rows of B are 2^-63 and odd rows 2^63, each scaled by 2^(i // 2). Columns 0 to 6 put lane sums
    at 2^-126, columns 8 to 10 at 2^128, and the rest are random exact sums.
    """
    def power(exponent, sign=0):
        return sign << 15 | (exponent + 127) << 7

    tile = np.zeros((16, 16), dtype=np.int64)
    low = {0: [(-62, 0), (-63, 1), (-72, 1)], 1: [(-62, 0), (-63, 1), (-71, 1)], 2: [(-62, 0), (-63, 1)],
           3: [(-62, 0), (-63, 1), (-72, 0)], 4: [(-62, 1), (-63, 0), (-72, 0)], 5: [(-62, 0), (-62, 1)],
           6: [(-62, 1), (-62, 0)]}
    for j, entries in low.items():
        for k, (exponent, sign) in enumerate(entries):
            tile[k, j] = power(exponent, sign)
    for k in range(8):
        tile[k, 8] = tile[k, 9] = power(64 - k)
    tile[8, 8] = power(56)
    tile[0, 10] = tile[8, 10] = power(64)
    block = np.array([[power((-63 if i % 2 == 0 else 63) + i // 2)] * 16 for i in range(ROWS)], dtype=np.int64)
    for j in (7, *range(11, 16)):
        while True:
            top = int(rng.integers(-70, 70))
            column = np.zeros(16, dtype=np.int64)
            for k in rng.choice(16, int(rng.integers(2, 7)), replace=False):
                column[k] = power(top - int(rng.integers(0, 4)), int(rng.integers(0, 2)))
            if all(matmul_expected(column, row, fmt) is not None for row in block
                   for fmt in (mm.ACC_FP32, mm.ACC_BF16)):
                tile[:, j] = column
                break
    return tile, block


def matmul_expected(column, row, acc_fmt):
    lanes = [[], []]
    for k in range(16):
        if column[k] & 0x7F80 and row[k] & 0x7F80:
            (a_value, a_power), (b_value, b_power) = bf16_term(column[k]), bf16_term(row[k])
            lanes[k // 8].append((a_value * b_value, a_power + b_power))
    return exact_result(lanes, (Fraction(0), None), acc_fmt)


@cocotb.test()
async def rounding_edges(dut):
    """Results that round into and out of the flush and overflow limits, and exact cancellations, with counts."""
    env = MxuEnv(dut, SEEDS["rounding_edges"], name="rounding_edges", rows=ROWS)
    await env.start()
    rng = env.np_rng
    groups = 16 // ROWS
    a_bits, b_bits = elementwise_pairs(rng)
    tile, block = matmul_operands(rng)
    await env.preload([(0x10000, streams.matrix_image(np.concatenate([a_bits, a_bits ^ 0x8000]), 2, 32)),
                       (0x11000, streams.matrix_image(b_bits, 2, 32)),
                       (0x12000, streams.matrix_image(tile, 2, 32)),
                       (0x13000, streams.matrix_image(block, 2, 32))])

    # element-wise sets of 16 / ROWS blocks in half 0: a + b into BF16 and FP32, a - b, then (a + b) - a - b
    def elementwise(op, acc_fmt, number, clear=1, a_base=0, release_step=0):
        return mm.math(op=op, opnd_fmt=mm.OPND_EXP8, acc_fmt=acc_fmt, clear=clear, release_step=release_step,
                       passes=1, m_count=groups, n_count=1, half=0, k_steps=1, acc_base=number * groups, m_stride=1,
                       a_base=a_base, a_stride=1, b_base=0, b_stride=1)
    commands = [
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x10000, row_stride=32, slot_stride=512,
                  count=2, k_steps=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x11000, row_stride=32,
                  slot_stride=ROWS * 32, count=groups, k_steps=1),
        elementwise(mm.ELWADD, mm.ACC_BF16, 0),
        elementwise(mm.ELWADD, mm.ACC_FP32, 1),
        elementwise(mm.ELWSUB, mm.ACC_FP32, 2),
        elementwise(mm.ELWADD, mm.ACC_FP32, 3),
        elementwise(mm.ELWSUB, mm.ACC_FP32, 3, clear=0, a_base=groups, release_step=1),
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x12000, row_stride=32, count=1,
                  k_steps=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x13000, row_stride=32, count=1,
                  k_steps=1)]
    for number, acc_fmt in enumerate((mm.ACC_BF16, mm.ACC_FP32)):
        commands.append(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=acc_fmt, clear=1,
                                release_step=number, passes=1, m_count=1, n_count=1, half=1, k_steps=1,
                                acc_base=number))
    await env.run_stream(commands)
    await env.check("rounding_edges", final=True)

    counts = {"overflow": 0, "flush": 0}
    outcomes = set()

    def expect(lanes, dst, acc_fmt, where):
        result = exact_result(lanes, dst, acc_fmt)
        if result is None:
            raise ValueError(f"{where}: the case rounds before the final rounding")
        slot, overflow, flush = result
        counts["overflow"] += overflow
        counts["flush"] += flush
        outcomes.add("overflow" if overflow else "flush" if flush else "zero" if slot == 0 else "finite")
        return slot

    none = (Fraction(0), None)
    for number, (op, acc_fmt) in enumerate(((mm.ELWADD, mm.ACC_BF16), (mm.ELWADD, mm.ACC_FP32),
                                            (mm.ELWSUB, mm.ACC_FP32), (mm.ELWADD, mm.ACC_FP32))):
        expected = np.zeros((16, 16), dtype=np.int64)
        for index in np.ndindex(16, 16):
            a, b = bf16_term(a_bits[index]), bf16_term(b_bits[index])
            b = (-b[0], b[1]) if op == mm.ELWSUB else b
            expected[index] = expect([[a, b]], none, acc_fmt, f"set {number} {index}")
            if number == 3:
                first = int(expected[index])
                expected[index] = expect([[(-a[0], a[1]), (-b[0], b[1])]], dst_term(first, acc_fmt), acc_fmt,
                                         f"set {number} {index}, second")
        observed = np.concatenate([observed_slots(env, 0, number * groups + g) for g in range(groups)])
        model = env.model.acc[0, number * groups:(number + 1) * groups].reshape(16, 16) & 0xFFFFFFFF
        compare_words(env, f"{arith.OP_NAMES[op]} into {arith.ACC_NAMES[acc_fmt]}, set {number}", expected,
                      observed, model, lambda index: f"a {int(a_bits[index]):#06x} b {int(b_bits[index]):#06x} "
                                                     f"at {index}")
    for number, acc_fmt in enumerate((mm.ACC_BF16, mm.ACC_FP32)):
        expected = np.zeros((ROWS, 16), dtype=np.int64)
        for i, j in np.ndindex(ROWS, 16):
            lanes = [[], []]
            for k in range(16):
                if tile[k, j] & 0x7F80:
                    (a_value, a_power), (b_value, b_power) = bf16_term(tile[k, j]), bf16_term(block[i, k])
                    lanes[k // 8].append((a_value * b_value, a_power + b_power))
            expected[i, j] = expect(lanes, none, acc_fmt, f"matmul ({i}, {j})")
        compare_words(env, f"MATMUL into {arith.ACC_NAMES[acc_fmt]}", expected, observed_slots(env, 1, number),
                      env.model.acc[1, number] & 0xFFFFFFFF, lambda index: f"slot {index}")

    for name, register in (("overflow", "OVF_COUNT"), ("flush", "FLUSH_COUNT")):
        value = await env.read(reg(register))
        if value != counts[name]:
            env.fail(f"{register} {value}, the reference counts {counts[name]}")
    if outcomes != {"overflow", "flush", "zero", "finite"}:
        env.fail(f"the cases reach only {sorted(outcomes)}")
    env.finish()


# pack conversions at the saturation limits, of FP32 subnormals and of large INT32 values

def tf32(value):
    """FP32 bits of a value that an FP32 input carries into a slot unchanged (ten mantissa bits)."""
    bits = fp32_exact(Fraction(value))
    if bits & 0x1FFF:
        raise ValueError(f"{value} needs more than ten mantissa bits")
    return bits


def fp8_threshold_blocks(rng):
    """(out_fmt, FP32 slot bits ROWS x 16) blocks: one quiet block per FP8 output, then one per loud value."""
    quiet = {mm.OUT_E4M3: [448, -448, 440, -440, 447.75, 432, -432, 2.0 ** -10, 3 * 2.0 ** -10, -(2.0 ** -11),
                           2.0 ** -9, 1.0, 0.0, 5 * 2.0 ** -11, 240, 464 - 32],
             mm.OUT_E5M2: [57344, -57344, 57312, 53248, -55296, 2.0 ** -17, 3 * 2.0 ** -17, -(2.0 ** -18), 2.0 ** -16,
                           1.0, 0.0, 448.25, 57344 - 1024, 5 * 2.0 ** -18, 61440 - 4096, 2.0 ** -15]}
    loud = {mm.OUT_E4M3: [448.25, 464, 480, 2.0 ** 33, "inf", -448.25, "-inf"],
            mm.OUT_E5M2: [57376, 61440, 65536, -57376, "inf", "-inf"]}
    blocks = []
    for out_fmt in (mm.OUT_E4M3, mm.OUT_E5M2):
        base = np.array([tf32(v) for v in quiet[out_fmt]], dtype=np.int64)
        values = base[rng.integers(0, base.size, (ROWS, 16))]
        values[0, :base.size] = base
        blocks.append((out_fmt, values))
        for value in loud[out_fmt]:
            block = values.copy()
            block[0, 0] = {"inf": 0x7F800000, "-inf": 0xFF800000}.get(value) or tf32(value)
            blocks.append((out_fmt, block))
    return blocks


INT8_SCALES = [(1, 0), (1, 1), (2, 0), (0xFFFF, 0), (3, 2), (1, 1)] * 2 + [(1, 0)] * 4
INT8_QUIET = [[127, -128, 0, 5], [254, -256, 253, -255], [63, -64, 0, -1], [-127, 128, 0, 1], [169, -171, 0, 2],
              [-1, 1, -2, 3]]
INT8_LOUD = [(0, 128), (0, -129), (4, 170), (4, -172), (3, -128), (2, 64)]


def int8_threshold_blocks(rng):
    """INT32 blocks of ELWADD sums: one whose INT8 outputs reach -128 and 127 exactly, then one per overshoot."""
    quiet = rng.integers(-128, 128, (ROWS, 16))
    for column, values in enumerate(INT8_QUIET):
        quiet[:, column] = [values[i % 4] for i in range(ROWS)]
        quiet[:, column + 6] = [values[(i + 2) % 4] for i in range(ROWS)]
    blocks = [quiet]
    for column, value in INT8_LOUD:
        block = quiet.copy()
        block[0, column] = value
        blocks.append(block)
    return blocks


def int8_dot(a_tile, b_block, i, j):
    return sum(signed8(a_tile[k, j]) * signed8(b_block[i, k]) for k in range(16))


def signed8(value):
    value = int(value) & 0xFF
    return value - 256 if value & 0x80 else value


def saturate32(value):
    return min(max(value, -(1 << 31)), (1 << 31) - 1)


def int32_operands(rng):
    """INT8 A tiles and B blocks of the INT32 blocks P, R, N, M and T (see pack_edges)."""
    tiles = np.zeros((4, 16, 16), dtype=np.int64)
    classes = np.arange(16) % 4
    tiles[0] = np.where(classes == 1, rng.integers(-128, 128, (16, 16)),
                        np.where(classes == 2, rng.integers(-8, 9, (16, 16)), 0))
    tiles[0, 0] = np.where(classes == 0, rng.integers(1, 4, 16), tiles[0, 0])
    tiles[1] = 127
    tiles[2] = np.where(np.arange(16) % 5 == 4, 0, rng.integers(0, 6, (16, 16)))
    odd_a = rng.choice(np.arange(65, 128, 2), (16, 16))
    odd_b = np.array([[rng.choice(np.arange(8196 // a + 1 | 1, 128, 2)) for a in row] for row in odd_a])
    sign = np.where(rng.random((16, 16)) < 0.5, -1, 1)
    tiles[3] = np.where(np.arange(16) % 2 == 0, odd_a * sign, rng.integers(-128, 128, (16, 16)))
    blocks = np.zeros((8, ROWS, 16), dtype=np.int64)
    blocks[0] = np.where(np.arange(ROWS)[:, None] % 2 == 0, rng.integers(-128, 128, (ROWS, 16)),
                         rng.integers(0, 4, (ROWS, 16)))
    blocks[1] = rng.integers(-128, 128, (ROWS, 16))
    blocks[2] = 127
    blocks[3] = -128
    blocks[4] = rng.integers(0, 8, (ROWS, 16))
    blocks[5] = -rng.integers(0, 8, (ROWS, 16))
    blocks[6] = np.where(np.arange(16) % 2 == 0, odd_b[:ROWS], rng.integers(-128, 128, (ROWS, 16)))
    return tiles & 0xFF, blocks & 0xFF


REINTERPRETED = [(mm.ACC_INT32, out_fmt, 0) for out_fmt in (mm.OUT_FP32, mm.OUT_INT32, mm.OUT_INT8)]
REINTERPRETED += [(mm.ACC_FP32, out_fmt, relu) for out_fmt in (mm.OUT_FP32, mm.OUT_BF16, mm.OUT_FP16, mm.OUT_E4M3,
                                                               mm.OUT_E5M2) for relu in (0, 1)]
REINTERPRETED += [(slot_fmt, out_fmt, 0) for slot_fmt in (mm.ACC_BF16, mm.ACC_FP16)
                  for out_fmt in mm.PACK_PAIRS[slot_fmt]]


@cocotb.test()
async def pack_edges(dut):
    """FP8 and INT8 outputs at their saturation limits one block at a time, and INT32 slots packed as every format."""
    env = MxuEnv(dut, SEEDS["pack_edges"], name="pack_edges", rows=ROWS, watchdog_cycles=300_000)
    await env.start()
    rng = env.np_rng
    groups = 16 // ROWS
    expected_slots = {}

    # FP32 slots of half 0 and the FP32 presets of blocks N and M in half 1, from FP32 inputs through ELWADD
    fp8_blocks = fp8_threshold_blocks(rng)
    presets = [(0, number, values) for number, (_, values) in enumerate(fp8_blocks)]
    presets += [(1, 19, np.full((ROWS, 16), 0x80800000)), (1, 20, np.full((ROWS, 16), 0x7F7FE000))]
    zeros = np.zeros((ROWS, 16), dtype=np.int64)
    loads = [(0x1F000, streams.matrix_image(zeros, 2, 32))]
    commands = []
    for first in range(0, len(presets), 4 * groups):
        chunk = presets[first:first + 4 * groups]
        rows = np.concatenate([values for _, _, values in chunk])
        address = 0x10000 + 0x1000 * len(loads)
        loads.append((address, streams.matrix_image(rows, 4, 64)))
        commands += [
            mm.unpack(unit_b=0, in_fmt=mm.IN_FP32, release_step=1, spad_addr=address, row_stride=64, slot_stride=1024,
                      count=(len(rows) + 15) // 16, k_steps=1),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x1F000, row_stride=32, count=1,
                      k_steps=1)]
        for index, (half, block, values) in enumerate(chunk):
            commands.append(mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1,
                                    release_step=int(index == len(chunk) - 1), passes=1, m_count=1, n_count=1,
                                    half=half, k_steps=1, acc_base=block, a_base=index))
            expected_slots[half, block] = values & 0xFFFFFFFF

    # INT32 threshold blocks 0 to 6 of half 1, A + B with both in the INT8 range
    int8_blocks = int8_threshold_blocks(rng)
    sums = np.concatenate(int8_blocks)
    a_part = np.clip(sums, -128, 127)
    tiles = np.zeros((64, 16), dtype=np.int64)
    tiles[:sums.shape[0]] = a_part
    loads += [(0x14000, streams.matrix_image(tiles & 0xFF, 1, 16)),
              (0x15000, streams.matrix_image((sums - a_part) & 0xFF, 1, 16))]
    commands += [
        mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=0x14000, row_stride=16, slot_stride=256,
                  count=4, k_steps=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=0x15000, row_stride=16,
                  slot_stride=ROWS * 16, count=len(int8_blocks), k_steps=1),
        mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=1, release_step=1, passes=1,
                m_count=len(int8_blocks), n_count=1, half=1, k_steps=1, acc_base=0, m_stride=1, a_base=0,
                a_stride=1, b_base=0, b_stride=1)]
    for number, block in enumerate(int8_blocks):
        expected_slots[1, number] = block & 0xFFFFFFFF

    # INT32 blocks 16 to 20 of half 1: P and R from long accumulations, T from ELWMUL ties, N and M from
    # saturation of the FP32 presets, then small additions
    a_tiles, b_blocks = int32_operands(rng)
    loads += [(0x16000, streams.matrix_image(a_tiles.reshape(64, 16), 1, 16)),
              (0x17000, streams.matrix_image(b_blocks.reshape(8 * ROWS, 16), 1, 16))]
    int8 = dict(opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, passes=1, m_count=1, n_count=1, half=1)
    steps = [("P", 16, mm.MATMUL, 1, 32, 0, 0), ("R", 17, mm.MATMUL, 1, 2047, 0, 1),
             ("T", 18, mm.ELWMUL, 1, 2047, 3 * groups, 6), ("N", 19, mm.MATMUL, 0, 33, 1, 3),
             ("N", 19, mm.MATMUL, 0, 1, 2, 4), ("M", 20, mm.MATMUL, 0, 33, 1, 2), ("M", 20, mm.MATMUL, 0, 1, 2, 5)]
    commands += [
        mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=0x16000, row_stride=16, slot_stride=256,
                  count=4, k_steps=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=0x17000, row_stride=16,
                  slot_stride=ROWS * 16, count=8, k_steps=1)]
    for number, (_, block, op, clear, k_steps, a_base, b_base) in enumerate(steps):
        commands.append(mm.math(op=op, clear=clear, k_steps=k_steps, acc_base=block, a_base=a_base, b_base=b_base,
                                release_step=int(number == len(steps) - 1), **int8))
        values = np.zeros((ROWS, 16), dtype=np.int64)
        for i, j in np.ndindex(ROWS, 16):
            if op == mm.MATMUL:
                term = int8_dot(a_tiles[a_base], b_blocks[b_base], i, j)
            else:
                term = signed8(a_tiles[3, i, j]) * signed8(b_blocks[b_base, i, j])
            value = 0 if clear else signed32(int(expected_slots[1, block][i, j]))
            for _ in range(k_steps):
                value = saturate32(value + term)
            values[i, j] = value & 0xFFFFFFFF
        expected_slots[1, block] = values
    await env.preload(loads)
    await env.run_stream(commands)
    env.log.info("accumulator written in %d cycles", env.cycle)

    # FP8 threshold packs one at a time, each with its own pack_sat
    outputs = []
    spad = 0x40000
    scale_table = 0x3F000
    await env.preload([(scale_table, np.array([m | s << 16 for m, s in INT8_SCALES], dtype=np.uint32).tobytes())])
    single = [(0, number, mm.ACC_FP32, out_fmt, 0, 0) for number, (out_fmt, _) in enumerate(fp8_blocks)]
    single += [(0, 0, mm.ACC_FP32, mm.OUT_E5M2, 0, 0)]
    single += [(1, number, mm.ACC_INT32, mm.OUT_INT8, 0, scale_table) for number in range(len(int8_blocks))]
    # blocks N and M read as FP32 hold only negative subnormals, -0 and NaN, none of which saturates
    single += [(1, block, mm.ACC_FP32, out_fmt, 0, 0) for block in (19, 20) for out_fmt in (mm.OUT_E4M3, mm.OUT_E5M2)]
    reached = set()
    for half, block, slot_fmt, out_fmt, relu, scale_addr in single:
        row_stride = streams.align(16 * mm.OUT_BYTES[out_fmt])
        command = mm.pack(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, acc_base=block, m_count=1,
                          n_count=1, spad_addr=spad, row_stride=row_stride, scale_addr=scale_addr)
        outputs.append((command, [(half, block)]))
        spad += ROWS * row_stride
        await env.run_stream([command])
        saturated = any(pack_reference(int(slot), slot_fmt, out_fmt, relu,
                                       (lambda m_s: m_s[0] | m_s[1] << 16)(INT8_SCALES[j]))[1]
                        for (i, j), slot in np.ndenumerate(expected_slots[half, block]))
        reached.add((out_fmt, saturated))
        sticky = await env.read(reg("STICKY"))
        if bool(sticky & STICKY_PACK_SAT) != saturated:
            env.fail(f"pack of block {block} of half {half} to format {out_fmt}: STICKY {sticky:#x}, pack_sat "
                     f"expected {int(saturated)}")
        if env.model.status.pack_sat != saturated:
            env.fail(f"pack of block {block} of half {half} to format {out_fmt}: the model's pack_sat "
                     f"{env.model.status.pack_sat}, the reference's {saturated}")
        await env.write_ok(reg("STICKY"), STICKY_PACK_SAT)
        env.model.status.pack_sat = False
    if reached != {(fmt, sat) for fmt in (mm.OUT_E4M3, mm.OUT_E5M2, mm.OUT_INT8) for sat in (False, True)}:
        env.fail(f"the threshold packs reach only {sorted(reached)}")

    # the INT32 blocks 16 to 20 read as every slot format
    random_scales = [int(x) for x in rng.integers(0, 1 << 22, 16)]
    await env.preload([(scale_table + 0x100, np.array(random_scales, dtype=np.uint32).tobytes())])
    commands = []
    for slot_fmt, out_fmt, relu in REINTERPRETED:
        row_stride = streams.align(16 * mm.OUT_BYTES[out_fmt])
        command = mm.pack(half=1, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, acc_base=16, m_count=5, m_stride=1,
                          n_count=1, spad_addr=spad, row_stride=row_stride, scale_addr=scale_table + 0x100)
        outputs.append((command, [(1, 16 + m) for m in range(5)]))
        commands.append(command)
        spad += 5 * ROWS * row_stride
    await env.run_stream(commands)
    await env.check("pack_edges", final=True)

    for (half, block), values in sorted(expected_slots.items()):
        compare_words(env, f"slots of block {block} of half {half}", values, observed_slots(env, half, block),
                      env.model.acc[half, block] & 0xFFFFFFFF, lambda index: f"slot {index}")
    for command, blocks in outputs:
        width = mm.OUT_BYTES[command.out_fmt]
        scales = [0] * 16
        if command.out_fmt == mm.OUT_INT8:
            scales = [m | s << 16 for m, s in INT8_SCALES] if command.scale_addr == scale_table else random_scales
        slots = np.concatenate([expected_slots[key] for key in blocks])
        expected = np.zeros(slots.shape, dtype=np.int64)
        for (r, c), slot in np.ndenumerate(slots):
            expected[r, c] = pack_reference(int(slot), command.slot_fmt, command.out_fmt, command.relu, scales[c])[0]
        length = slots.shape[0] * command.row_stride
        dtype = {1: np.uint8, 2: np.uint16, 4: np.uint32}[width]

        def words(image, command=command, width=width, dtype=dtype, rows=slots.shape[0]):
            rows_bytes = np.asarray(image, dtype=np.uint8).reshape(rows, command.row_stride)[:, :16 * width].copy()
            return rows_bytes.view(dtype).astype(np.int64)
        observed = words(observed_spad(env, command.spad_addr, length))
        model = words(env.model.spad[command.spad_addr:command.spad_addr + length])
        label = (f"pack {arith.ACC_NAMES[command.slot_fmt]} to format {command.out_fmt}"
                 f"{' with relu' if command.relu else ''} of blocks {blocks[0][1]} to {blocks[-1][1]}")
        compare_words(env, label, expected, observed, model,
                      lambda index, slots=slots: f"slot {int(slots[index]):#010x} at {index}")
    env.finish()



# the input events, one unpack at a time

def event_cases():
    """(in_fmt, element codes, scale byte) of unpacks whose events sit on either side of each limit."""
    fp8 = [
        (mm.IN_E4M3, (0x00, 0x80), 0x00), (mm.IN_E4M3, (0x00, 0x80), 0xFF), (mm.IN_E4M3, (0x01, 0x81), 10),
        (mm.IN_E4M3, (0x01,), 9), (mm.IN_E4M3, (0x7E, 0xFE), 247), (mm.IN_E4M3, (0xFE,), 248),
        (mm.IN_E4M3, (0x7F,), 127), (mm.IN_E4M3, (0xFF, 0x08), 1), (mm.IN_E4M3, (0x08, 0x07), 1),
        (mm.IN_E5M2, (0x7C,), 1), (mm.IN_E5M2, (0xFD,), 127), (mm.IN_E5M2, (0x01, 0x7B), 17),
        (mm.IN_E5M2, (0x81,), 16), (mm.IN_E5M2, (0x7B,), 241), (mm.IN_E5M2, (0x00, 0x04), 0xFE),
    ]
    floats = [
        (mm.IN_BF16, (0x7F80,), 0), (mm.IN_BF16, (0xFFC1,), 0), (mm.IN_BF16, (0x0001, 0x7F7F, 0x807F), 0),
        (mm.IN_FP16, (0x7C00,), 0), (mm.IN_FP16, (0x7BFF, 0x03FF, 0x8001), 0), (mm.IN_FP16, (0xFE01,), 0),
        (mm.IN_FP32, (0x7F7FFFFF, 0x007FFFFF, 0xFF7FF000), 0), (mm.IN_FP32, (0xFF800000,), 0),
        (mm.IN_FP32, (0x7F800001,), 0), (mm.IN_INT8, (0x80, 0x7F, 0xFF), 0),
    ]
    return fp8 + floats


@cocotb.test()
async def input_events(dut):
    """STICKY.nan_inf, scale_sat and fp8_flush after each unpack of elements on either side of their limits."""
    env = MxuEnv(dut, SEEDS["input_events"], name="input_events", rows=ROWS)
    await env.start()
    cases = event_cases()
    loads = []
    for number, (in_fmt, codes, scale) in enumerate(cases):
        width = mm.IN_BYTES[in_fmt]
        bits = np.resize(np.array(codes, dtype=np.int64), 256).reshape(16, 16)
        loads += [(0x10000 + 0x400 * number, streams.matrix_image(bits, width, 16 * width)),
                  (0x20000 + 16 * number, bytes([scale] * 16))]
    await env.preload(loads)
    events_mask = sum(1 << bit for bit in EVENT_BITS.values())
    reached = set()
    for number, (in_fmt, codes, scale) in enumerate(cases):
        width = mm.IN_BYTES[in_fmt]
        unit_b = number % 2
        command = mm.unpack(unit_b=unit_b, in_fmt=in_fmt, release_step=0, spad_addr=0x10000 + 0x400 * number,
                            row_stride=16 * width, slot_stride=ROWS * 16 * width, scale_addr=0x20000 + 16 * number,
                            count=16 // ROWS if unit_b else 1, k_steps=1, tag=number)
        await env.run_stream([command])
        expected = set()
        for code in codes:
            expected |= decode_input(code, in_fmt, scale)[1]
        reached |= expected
        modelled = {name for name, bit in EVENT_BITS.items() if env.model.status.sticky() >> bit & 1}
        sticky = await env.read(reg("STICKY"))
        observed = {name for name, bit in EVENT_BITS.items() if sticky >> bit & 1}
        label = f"unpack {'B' if unit_b else 'A'} of format {in_fmt}, codes {[hex(c) for c in codes]}, scale {scale:#x}"
        if observed != expected or modelled != expected:
            env.fail(f"{label}: events {sorted(observed)}, model {sorted(modelled)}, reference {sorted(expected)}")
        else:
            env.log.info("%s: events %s", label, sorted(expected))
        await env.write_ok(reg("STICKY"), events_mask)
        env.model.status.nan_inf = env.model.status.scale_sat = env.model.status.fp8_flush = False
    if reached != set(EVENT_BITS):
        env.fail(f"the cases raise only {sorted(reached)}")
    await env.check("input_events", final=True)
    env.finish()



# operands read in another style than the one they were unpacked in

def style_rounds(rng):
    """(A format, A bits, B format, B bits, op, opnd_fmt, acc_fmt) of each mismatched read."""
    half_inputs = rng.integers(0, 1 << 16, (16, 16)) & ~(0x1F << 10) | rng.integers(0, 32, (16, 16)) << 10
    wide = rng.integers(0, 2, (16, 16)) << 15 | rng.integers(1, 160, (16, 16)) << 7 | rng.integers(0, 128, (16, 16))
    wide[0, :6] = [0x0000, 0x8000, 0x4780, 0xC77F, 0x4800, 0x0080]
    every_byte = np.arange(256).reshape(16, 16)
    bf16_random = rng.integers(0, 1 << 16, (16, 16))
    zeros = np.zeros((16, 16), dtype=np.int64)
    return [
        (mm.IN_FP16, half_inputs, mm.IN_FP16, zeros, mm.ELWADD, mm.OPND_EXP8, mm.ACC_FP32),
        (mm.IN_BF16, wide, mm.IN_BF16, zeros, mm.ELWADD, mm.OPND_FP16, mm.ACC_FP32),
        (mm.IN_BF16, wide, mm.IN_BF16, zeros, mm.ELWADD, mm.OPND_FP16, mm.ACC_FP16),
        (mm.IN_INT8, every_byte, mm.IN_INT8, zeros, mm.ELWADD, mm.OPND_EXP8, mm.ACC_FP32),
        (mm.IN_BF16, bf16_random, mm.IN_BF16, rng.integers(0, 1 << 16, (16, 16)), mm.ELWADD, mm.OPND_INT8,
         mm.ACC_INT32),
        (mm.IN_BF16, bf16_random, mm.IN_FP16, rng.integers(0, 1 << 16, (16, 16)), mm.ELWMUL, mm.OPND_INT8,
         mm.ACC_INT32),
    ]


def style_expected(a_word, b_word, op, opnd_fmt, acc_fmt):
    """The slot of an element-wise instruction that reads both words in opnd_fmt, B being zero for floats."""
    if opnd_fmt == mm.OPND_INT8:
        x, y = signed8(a_word), signed8(b_word)
        return (x * y if op == mm.ELWMUL else x + y) & 0xFFFFFFFF
    if b_word & 0xFF:
        raise ValueError("the floating-point cases add a zero B operand")
    return round_accumulator(operand_value(a_word, opnd_fmt), acc_fmt)[0]


@cocotb.test()
async def operand_style(dut):
    """FP16 operands read as EXP8, BF16 as FP16 and INT8, and INT8 as EXP8, which math neither detects nor refuses."""
    env = MxuEnv(dut, SEEDS["operand_style"], name="operand_style", rows=ROWS)
    await env.start()
    rng = env.np_rng
    groups = 16 // ROWS
    rounds = style_rounds(rng)
    loads, commands, expected = [], [], []
    for number, (a_fmt, a_bits, b_fmt, b_bits, op, opnd_fmt, acc_fmt) in enumerate(rounds):
        base = 0x10000 + 0x1000 * number
        a_stride, b_stride = (streams.align(16 * mm.IN_BYTES[fmt]) for fmt in (a_fmt, b_fmt))
        loads += [(base, streams.matrix_image(a_bits, mm.IN_BYTES[a_fmt], a_stride)),
                  (base + 0x800, streams.matrix_image(b_bits, mm.IN_BYTES[b_fmt], b_stride))]
        half, acc_base = divmod(number * groups, 32)
        commands += [
            mm.unpack(unit_b=0, in_fmt=a_fmt, release_step=1, spad_addr=base, row_stride=a_stride, count=1,
                      k_steps=1, tag=number),
            mm.unpack(unit_b=1, in_fmt=b_fmt, release_step=1, spad_addr=base + 0x800, row_stride=b_stride,
                      slot_stride=ROWS * b_stride, count=groups, k_steps=1, tag=number),
            mm.math(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=1, release_step=1, passes=1, m_count=groups,
                    n_count=1, half=half, k_steps=1, acc_base=acc_base, m_stride=1, a_base=0, a_stride=1, b_base=0,
                    b_stride=1, tag=number)]
        slots = np.zeros((16, 16), dtype=np.int64)
        for index in np.ndindex(16, 16):
            a_word = decode_input(int(a_bits[index]), a_fmt)[0]
            b_word = decode_input(int(b_bits[index]), b_fmt)[0]
            slots[index] = style_expected(a_word, b_word, op, opnd_fmt, acc_fmt)
        expected.append((half, acc_base, slots, a_bits, b_bits, op, opnd_fmt, acc_fmt, a_fmt))
    await env.preload(loads)
    await env.run_stream(commands)
    await env.check("operand_style", final=True)
    for half, acc_base, slots, a_bits, b_bits, op, opnd_fmt, acc_fmt, a_fmt in expected:
        observed = np.concatenate([observed_slots(env, half, acc_base + g) for g in range(groups)])
        model = env.model.acc[half, acc_base:acc_base + groups].reshape(16, 16) & 0xFFFFFFFF
        label = (f"format {a_fmt} read as {arith.OPND_NAMES[opnd_fmt]} by {arith.OP_NAMES[op]} into "
                 f"{arith.ACC_NAMES[acc_fmt]}")

        def describe(index, a_bits=a_bits, b_bits=b_bits):
            return f"A {int(a_bits[index]):#x} B {int(b_bits[index]):#x} at {index}"
        compare_words(env, label, slots, observed, model, describe)
    env.finish()


# pytest entry points, on the shared top-level builds at ROWS = 8 and 2

SIZES = [pytest.param(2, id="rows2"), pytest.param(8, id="rows8")]


def run_rules(testcase, rows):
    run_top_level("test_numerics_rules", testcase, SEEDS[testcase], rows)


@pytest.mark.parametrize("rows", SIZES)
def test_input_decode(rows):
    run_rules("input_decode", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_input_events(rows):
    run_rules("input_events", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_operand_style(rows):
    run_rules("operand_style", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_empty_lane_dst(rows):
    run_rules("empty_lane_dst", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_rounding_edges(rows):
    run_rules("rounding_edges", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_pack_edges(rows):
    run_rules("pack_edges", rows)

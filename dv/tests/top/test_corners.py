import json
import math
import sys
from collections import Counter
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))

import mxu_arith_scalar as scalar  # noqa: E402
import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = env_module.mm
arith = mm.arith
CASES = json.loads((HERE.parents[0] / "cases" / "corners.json").read_text())
ROWS = 8
A_ADDR = 0x10000
B_ADDR = 0x20000
ROW_STRIDE = 64
FORWARD_DISTANCES = (1, 2, 3, 4)
PIPELINE_LATENCY = 9
INT32_MAX = (1 << 31) - 1


def case(name):
    return CASES[name]


# input elements

def bf16(sign, exp, man):
    return sign << 15 | exp << 7 | man


def fp16(sign, exp, man):
    return sign << 15 | exp << 10 | man


def fp32(sign, exp, man):
    return sign << 31 | exp << 23 | man


def fp16_of(value):
    """FP16 bits of a value exact in FP16, exponent 31 being an ordinary binade (65536 to 131008)."""
    if value == 0:
        return 0
    fraction, exp = math.frexp(abs(value))
    man = fraction * 2048 - 1024
    if man != int(man) or not 1 <= exp + 14 <= 31:
        raise ValueError(f"{value} is not an FP16 value")
    return fp16(int(value < 0), exp + 14, int(man))


def int8(value):
    return value & 0xFF


class Operands:
    """Input elements of the operand file: A tiles [k][j] and B blocks [i][k] by slot, each with its format."""

    def __init__(self):
        self.a = {}
        self.b = {}

    def loads(self):
        result = []
        for slot, (in_fmt, bits) in sorted(self.a.items()):
            image = streams.matrix_image(np.asarray(bits, dtype=np.int64), mm.IN_BYTES[in_fmt], ROW_STRIDE)
            result.append((A_ADDR + slot * 16 * ROW_STRIDE, image))
        for slot, (in_fmt, bits) in sorted(self.b.items()):
            image = streams.matrix_image(np.asarray(bits, dtype=np.int64), mm.IN_BYTES[in_fmt], ROW_STRIDE)
            result.append((B_ADDR + slot * ROWS * ROW_STRIDE, image))
        return result

    def unpacks(self):
        """One unpack per slot, the last of each unit releasing its region of bank 0."""
        commands = []
        for unit_b, slots, base, rows in ((0, self.a, A_ADDR, 16), (1, self.b, B_ADDR, ROWS)):
            order = sorted(slots)
            for index, slot in enumerate(order):
                commands.append(mm.unpack(unit_b=unit_b, in_fmt=slots[slot][0],
                                          release_step=int(index == len(order) - 1),
                                          spad_addr=base + slot * rows * ROW_STRIDE, row_stride=ROW_STRIDE,
                                          slot_stride=rows * ROW_STRIDE, step_stride=0, count=1,
                                          first_slot=slot, k_steps=1))
        return commands

    def words(self):
        a = {slot: mm.convert_input(np.asarray(bits), in_fmt)[0] for slot, (in_fmt, bits) in self.a.items()}
        b = {slot: mm.convert_input(np.asarray(bits), in_fmt)[0] for slot, (in_fmt, bits) in self.b.items()}
        return a, b


# scalar replay with corner detection

def lane_operands(op, c, a_col, b_row, a_value, b_value):
    """Operand pairs of lanes r0 and r1, as the reference page presents them to the multipliers."""
    if op == mm.MATMUL:
        a = [scalar.read_operand(int(x)) for x in a_col]
        b = [scalar.read_operand(int(x)) for x in b_row]
        return (a[:8], b[:8]), (a[8:], b[8:])
    one = scalar.Operand(0, 127 if c.exp8 else 15, 0, False)
    zero = scalar.Operand(0, 0, 0, True)
    a = [zero] * 8
    b = [zero] * 8
    a[0] = scalar.read_operand(int(a_value))
    if op == mm.ELWSUB:
        b_value = int(b_value) ^ (1 << 18)
    if c.add:
        b[0] = one
        a[1] = one
        b[1] = scalar.read_operand(int(b_value))
    else:
        b[0] = scalar.read_operand(int(b_value))
    return (a, b), (a, b)


def lane_bias(c):
    if c.exp8:
        return -127
    return 127 - 30 if c.fp32 else -15


def lane_corners(c, a, b, events):
    exp_sum = [0 if a[i].zero or b[i].zero else (a[i].exp + b[i].exp) & 0x1FF for i in range(8)]
    top = max(exp_sum)
    products = []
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
            product = scalar.src_a_multiplier_bits(a[i], c.phase) * scalar.src_b_multiplier_bits(b[i], c.phase)
        products.append(product)
    if not any(products):
        return None
    adjust = (5 if c.phase & 1 else 0) + (7 if c.phase & 2 else 0)
    exp = (top + lane_bias(c) - adjust) % 1024
    if exp == 0:
        events.add("lane exponent 0")
        return exp
    if exp >= 512:
        events.add("lane exponent wrapped")
        return exp
    if exp == 1:
        events.add("lane exponent 1")
    for i in range(8):
        shift = top - exp_sum[i]
        if products[i] and 0 < shift < 16 and products[i] % (1 << shift) == 1 << (shift - 1):
            events.add("lane tie negative" if a[i].sign != b[i].sign else "lane tie positive")
    return exp


def combine(c, r0, r1, dst, events=None):
    """The lane pair's sum before its special cases: (sign, unrounded exponent, exponent, mantissa) or None."""
    d_sign, d_exp, d_man = dst
    no_dst = c.add and not c.add_dst
    dst_exp = 0 if no_dst else d_exp
    dst_zero = d_exp == 0 or no_dst
    lanes = [r0, r1] if c.sum_of_products else [r0]
    exp = max([lane[0] for lane in lanes] + [dst_exp])
    low = 0 if c.fp32 else 13
    acc = 0
    for lane_exp, lane_sum in lanes:
        x = lane_sum << (13 - low)
        n = min(exp - lane_exp, 31)
        if events is not None and x and n > 0 and x & ((1 << n) - 1) == 1 << (n - 1):
            events.add("combiner tie negative" if x < 0 else "combiner tie positive")
        acc += scalar.shift_round(x, n) << low
    if not dst_zero:
        man = 0x800000 | d_man
        n = min(exp - dst_exp, 31) + low
        if events is not None and n > 0 and man & ((1 << n) - 1) == 1 << (n - 1):
            events.add("dst tie negative" if d_sign else "dst tie positive")
        term = scalar.shift_round(man, n) << low
        acc += -term if d_sign else term
    magnitude = abs(acc)
    if exp == 0 or magnitude == 0:
        return None
    top = magnitude.bit_length() - 1
    unrounded = exp + top - 23
    normalized = magnitude << (28 - top)
    dropped = 5 if c.fp32 else (21 if c.exp8 else 18)
    rounded = (normalized >> dropped) + ((normalized >> (dropped - 1)) & 1)
    result_exp = unrounded
    if rounded >> (29 - dropped):
        rounded >>= 1
        result_exp += 1
    return int(acc < 0), unrounded, result_exp, (rounded << (dropped - 5)) & 0x7FFFFF


class Trace:
    """Replays math commands datum by datum with mxu_arith_scalar and records the corners they meet.

    marks holds, per slot, the special outcome of its last write; an instruction that reads the slot
    records it with the distance in instructions to that write (0 after a barrier, when the write is in RAM).
    """

    def __init__(self, operands):
        self.a, self.b = operands.words()
        self.slots = {}
        self.marks = {}
        self.events = Counter()
        self.reads = []
        self.issued = 0
        self.waits = []
        self.last_write = {}
        self.last_format = {}
        self.overflow = 0
        self.flush = 0

    def barrier(self):
        self.last_write.clear()

    def math(self, c, label):
        elementwise = c.op != mm.MATMUL
        for step in range(c.k_steps):
            for phase in range(c.passes):
                for m in range(c.m_count):
                    for n in range(c.n_count):
                        b_block = self.b[(c.b_base + m * c.b_stride) % 8]
                        if elementwise:
                            x = (c.a_base + m * c.a_stride) % (64 // ROWS)
                            tile = self.a[x // (16 // ROWS)]
                            a_row = (x % (16 // ROWS)) * ROWS
                            operand = tile[a_row:a_row + ROWS]
                            block = (c.acc_base + m * c.m_stride) % 32
                        else:
                            operand = self.a[(c.a_base + n * c.a_stride) % 4]
                            block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                        clear = bool(c.clear) and step == 0 and phase == 0
                        self.instruction(c, label, phase, clear, operand, b_block, (c.half, block),
                                         dict(step=step, phase=phase, m=m, n=n))

    def instruction(self, c, label, phase, clear, operand, b_block, key, where):
        if not clear and key not in self.slots:
            raise CheckFailure(f"{label}: block {key} is read before any write")
        old = np.zeros((ROWS, 16), dtype=np.int64) if clear else self.slots[key]
        old_marks = self.marks.get(key)
        distance = None
        if not clear:
            distance = self.issued - self.last_write[key] if key in self.last_write else 0
            fmt = (c.opnd_fmt, c.acc_fmt)
            previous = self.last_format.get(key, fmt)
            # only a change of accumulator format with a write in flight waits, and at most the 9-cycle latency
            stalled = any(self.issued - distance < point < self.issued for point in self.waits)
            if previous[1] != c.acc_fmt and 0 < distance <= PIPELINE_LATENCY:
                self.waits.append(self.issued)
            self.reads.append(dict(label=label, key=key, distance=distance, where=where, stalled=stalled,
                                   format_change=previous != fmt, acc_change=previous[1] != c.acc_fmt,
                                   pass_change=self.last_format.get((key, "passes"), c.passes) != c.passes))
        new = np.zeros_like(old)
        marks = np.full((ROWS, 16), None, dtype=object)
        for i in range(ROWS):
            for j in range(16):
                if c.op == mm.MATMUL:
                    args = (operand[:, j], b_block[i], None, None)
                else:
                    args = (None, None, operand[i, j], b_block[i, j])
                slot, events, marks[i, j] = self.datum(c, phase, clear, args, int(old[i, j]))
                new[i, j] = slot
                for event in events:
                    self.events[(label, event)] += 1
                if distance is not None and old_marks is not None and old_marks[i, j] is not None:
                    mark, wrong = old_marks[i, j]
                    self.events[(label, f"read {mark}", distance)] += 1
                    if self.visible(c, phase, args, wrong, slot):
                        self.events[(label, f"visible {mark}", distance)] += 1
        self.slots[key] = new
        self.marks[key] = marks
        self.last_write[key] = self.issued
        self.last_format[key] = (c.opnd_fmt, c.acc_fmt)
        self.last_format[(key, "passes")] = c.passes
        self.issued += 1

    def datum(self, c, phase, clear, args, slot):
        """(new slot, corner events, mark) of one datum, the slot from scalar.datum.

        A mark is (outcome, wrong Dst) for a slot written with a special outcome: the Dst datum that a
        design taking the outcome wrongly would pass on, that is the raw sum before an overflow, flush or
        saturation (DR2), or the clamp value for an FP16 result of exponent 31 (the clamp threshold one lower).
        """
        a_col, b_row, a_value, b_value = args
        expected, overflow, flush = scalar.datum(c.op, c.opnd_fmt, c.acc_fmt, phase, clear, a_col, b_row,
                                                 a_value, b_value, slot)
        self.overflow += bool(overflow)
        self.flush += bool(flush)
        events = set()
        if c.opnd_fmt == mm.OPND_INT8:
            if not overflow:
                return expected, events, None
            events.add("saturated positive" if expected == INT32_MAX else "saturated negative")
            if c.op == mm.MATMUL:
                total = sum(scalar._int8(a_col[k]) * scalar._int8(b_row[k]) for k in range(16))
            else:
                x, y = scalar._int8(a_value), scalar._int8(b_value)
                total = {mm.ELWMUL: x * y, mm.ELWADD: x + y, mm.ELWSUB: x - y}[c.op]
            return expected, events, ("saturated", int(total) + (0 if clear else scalar._int32(slot)))
        control = scalar.Control(c.op, c.opnd_fmt, c.acc_fmt, phase, clear)
        (a0, b0), (a1, b1) = lane_operands(c.op, control, a_col, b_row, a_value, b_value)
        lanes = [lane_corners(control, a0, b0, events)]
        if c.op == mm.MATMUL:
            lanes.append(lane_corners(control, a1, b1, events))
        r0 = scalar.lane_sum_of_products(control, a0, b0)
        r1 = scalar.lane_sum_of_products(control, a1, b1)
        raw = combine(control, r0, r1, scalar.dst_operand(0 if clear else slot, c.acc_fmt), events)
        mark = None
        if overflow:
            name = "fp16 clamp" if c.acc_fmt == mm.ACC_FP16 else "infinity"
            if raw[1] < (32 if c.acc_fmt == mm.ACC_FP16 else 255):
                events.add("rounded into " + name)
            mark = (name, (raw[0], raw[2], raw[3]))
        elif flush:
            mark = ("flush", (raw[0], raw[2], raw[3]))
        elif c.acc_fmt == mm.ACC_FP16 and raw is not None and raw[2] == 31:
            mark = ("fp16 exponent 31", (raw[0], 31, 0x3FF << 13))
            if expected >> 16 & 0x3FF == 0x3FF:
                events.add("fp16 exact largest")
        if mark is not None:
            events.add(mark[0])
        if expected == 0 and not flush and any(exp is not None and (exp == 0 or exp >= 512) for exp in lanes):
            events.add("zero from underflowed lanes")
        return expected, events, mark

    def visible(self, c, phase, args, wrong, result):
        """Whether the reading instruction's result changes when it takes the wrong Dst datum."""
        a_col, b_row, a_value, b_value = args
        if c.opnd_fmt == mm.OPND_INT8:
            if not isinstance(wrong, int):
                return False
            if c.op == mm.MATMUL:
                total = sum(scalar._int8(a_col[k]) * scalar._int8(b_row[k]) for k in range(16))
            else:
                x, y = scalar._int8(a_value), scalar._int8(b_value)
                total = {mm.ELWMUL: x * y, mm.ELWADD: x + y, mm.ELWSUB: x - y}[c.op]
            return scalar._saturate(wrong + int(total))[0] != result
        if isinstance(wrong, int):
            return False
        control = scalar.Control(c.op, c.opnd_fmt, c.acc_fmt, phase, False)
        (a0, b0), (a1, b1) = lane_operands(c.op, control, a_col, b_row, a_value, b_value)
        r0 = scalar.lane_sum_of_products(control, a0, b0)
        r1 = scalar.lane_sum_of_products(control, a1, b1)
        taken = combine(control, r0, r1, wrong)
        word = 0 if taken is None else pack_raw(taken, control)
        return scalar.to_slot(word, c.acc_fmt) != result


def pack_raw(raw, c):
    """The FP32-layout result word of combine's sum, with the special cases of the reference page."""
    sign, _, exp, man = raw
    if exp <= 0:
        return 0
    if c.fp32 or c.exp8:
        return (sign << 31) | (255 << 23) if exp >= 255 else (sign << 31) | (exp << 23) | man
    if exp >= 32:
        return (sign << 31) | (31 << 23) | (0x3FF << 13)
    return (sign << 31) | (exp << 23) | man


# scenarios

def f32(value):
    return int(np.array(value, dtype=np.float32).view(np.uint32))


def bf16_of(value):
    return int(np.array(value, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16))


def zeros(shape):
    return np.zeros(shape, dtype=np.int64)


def chain(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, **fields):
    """A math command that keeps the operand bank (release_step 0), so its instructions issue back to back."""
    values = dict(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=0, release_step=0, passes=1, m_count=1,
                  n_count=1, half=0, k_steps=1, acc_base=0, m_stride=0, n_stride=0, b_base=0, b_stride=0,
                  a_base=0, a_stride=0)
    values.update(fields)
    return mm.math(**values)


def preset(opnd_fmt, acc_fmt, row_group, zero_block, acc_base, m_count=1, m_stride=1, half=0):
    """ELWADD with clear of an A row group and a zero B block: each slot becomes the A datum, exactly."""
    return chain(op=mm.ELWADD, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=1, m_count=m_count, half=half,
                 acc_base=acc_base, m_stride=m_stride, b_base=zero_block, a_base=row_group)


def lane_ties_stream(rng):
    """Ties in lane alignment (away from zero), in combiner alignment (towards +inf) and of the Dst datum."""
    chained = zeros((16, 16))
    dst = zeros((16, 16))
    tie = 1 + 1 / 16
    for j, (k_big, k_small, small) in enumerate(((0, 1, -tie * 2.0 ** -7), (0, 1, tie * 2.0 ** -7),
                                                 (8, 0, -tie * 2.0 ** -20), (8, 0, tie * 2.0 ** -20))):
        chained[k_big, j] = f32(1.0)
        chained[k_small, j] = f32(small)
    for j, sign in ((4, -1.0), (5, 1.0)):
        chained[0, j] = f32(2.0)
        dst[0, j] = f32(sign)
        dst[8, j] = f32(sign * 2.0 ** -23)
    for j in range(6, 16):
        exp = 127 - rng.integers(0, 5, 16)
        man = rng.integers(0, 1024, 16) & ~rng.integers(0, 64, 16)
        chained[:, j] = fp32(rng.integers(0, 2, 16), exp, man << 13)
        dst[:, j] = fp32(rng.integers(0, 2, 16), 127 - rng.integers(0, 3, 16), rng.integers(0, 1 << 23, 16))
    rows = zeros((ROWS, 16))
    signs = ((1, 1), (-1, -1), (1, -1), (-1, 1))
    for i, (low, high) in enumerate(signs):
        rows[i, :8] = f32(low)
        rows[i, 8:] = f32(high)
    for i in range(4, ROWS):
        rows[i] = fp32(rng.integers(0, 2, 16), 127 - rng.integers(0, 2, 16), rng.integers(0, 64, 16) << 17)
    ones = np.full((ROWS, 16), f32(1.0), dtype=np.int64)
    operands = Operands()
    operands.a = {0: (mm.IN_FP32, chained), 1: (mm.IN_FP32, dst)}
    operands.b = {0: (mm.IN_FP32, rows), 1: (mm.IN_FP32, ones)}
    phases = [
        ("preset", [chain(clear=1, acc_base=5, a_base=1, b_base=1), chain(clear=1, acc_base=6, a_base=1, b_base=1,
                                                                          passes=3)]),
        ("ties", [chain(acc_base=5), chain(acc_base=6, passes=4)]),
    ]
    required = [("ties", event) for event in ("lane tie negative", "lane tie positive", "combiner tie negative",
                                              "combiner tie positive", "dst tie negative", "dst tie positive")]
    return operands, phases, required


def correctly_rounded_bf16(value):
    return int(np.array(value, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16))


def bf16_value(bits):
    return float(np.array(bits, dtype=np.uint16).view(ml_dtypes.bfloat16).astype(np.float64))


def one_ulp_pairs(rng, count):
    """BF16 pairs (big, small) of different exponent whose ELWADD into a BF16 slot is one ulp off the
    correctly rounded sum, found with the scalar transcription."""
    found = []
    while len(found) < count:
        big = bf16(int(rng.integers(0, 2)), 127 + int(rng.integers(-2, 3)), int(rng.integers(0, 128)))
        small = bf16(int(rng.integers(0, 2)), (big >> 7 & 0xFF) - int(rng.integers(8, 12)), int(rng.integers(0, 128)))
        a_word, b_word = (int(mm.convert_input(np.array([x]), mm.IN_BF16)[0][0]) for x in (big, small))
        slot = scalar.datum(mm.ELWADD, mm.OPND_EXP8, mm.ACC_BF16, 0, True, None, None, a_word, b_word, 0)[0]
        if one_ulp_off(slot >> 16, bf16_value(big) + bf16_value(small)):
            found.append((big, small) if rng.random() < 0.5 else (small, big))
    return found


def one_ulp_off(result, exact):
    rounded = correctly_rounded_bf16(exact)
    return result != rounded and result >> 15 == rounded >> 15 and abs(result - rounded) == 1


def one_ulp_stream(rng):
    """ELWADD and MATMUL of two BF16 addends of different exponent into BF16 slots, one ulp off."""
    pairs = one_ulp_pairs(rng, 96)
    elementwise_a = zeros((16, 16))
    second = zeros((ROWS, 16))
    for index in range(128):
        i, j = divmod(index, 16)
        if index < len(pairs):
            elementwise_a[i, j], second[i, j] = pairs[index]
        else:
            elementwise_a[i, j] = bf16(int(rng.integers(0, 2)), 127, int(rng.integers(0, 128)))
            second[i, j] = bf16(int(rng.integers(0, 2)), 127 - int(rng.integers(0, 12)), int(rng.integers(0, 128)))
    elementwise_a[ROWS:] = bf16(rng.integers(0, 2, (ROWS, 16)), 127 - rng.integers(0, 12, (ROWS, 16)),
                                rng.integers(0, 128, (ROWS, 16)))

    # matmul: product one is 1.0, product two a column value times a row power of two, in lane r0 or r1
    columns = zeros((16, 16))
    rows = zeros((ROWS, 16))
    for i in range(ROWS):
        rows[i, 0] = bf16_of(1.0)
        scale = (-1.0) ** (i // 4) * 2.0 ** -(i % 4)
        rows[i, 1] = rows[i, 8] = bf16_of(scale)
    j = 0
    while j < 16:
        big = (-1.0) ** int(rng.integers(0, 2)) * (1 + int(rng.integers(0, 16)) / 16)
        small = (-1.0) ** int(rng.integers(0, 2)) * (1 + int(rng.integers(0, 16)) / 16) * 2.0 ** -int(
            rng.integers(8, 12))
        k = 1 if j < 8 else 8
        column = zeros(16)
        column[0] = bf16_of(big)
        column[k] = bf16_of(small)
        a_words = mm.convert_input(column, mm.IN_BF16)[0]
        b_words = mm.convert_input(rows[0], mm.IN_BF16)[0]
        slot = scalar.datum(mm.MATMUL, mm.OPND_EXP8, mm.ACC_BF16, 0, True, a_words, b_words, None, None, 0)[0]
        if one_ulp_off(slot >> 16, big + small):
            columns[:, j] = column
            j += 1
    operands = Operands()
    operands.a = {0: (mm.IN_BF16, elementwise_a), 1: (mm.IN_BF16, columns)}
    operands.b = {0: (mm.IN_BF16, second), 1: (mm.IN_BF16, rows)}
    phases = [("one ulp", [
        chain(op=mm.ELWADD, acc_fmt=mm.ACC_BF16, clear=1, acc_base=0, a_base=0),
        chain(op=mm.ELWADD, acc_fmt=mm.ACC_BF16, clear=1, acc_base=1, a_base=1),
        chain(acc_fmt=mm.ACC_BF16, clear=1, acc_base=2, a_base=1, b_base=1),
    ])]
    return operands, phases, []


def lane_wrap_stream(rng):
    """Lane exponents at 1, at 0 and wrapped past 512 (negative), with a Dst datum close enough to show them."""
    # exp8: B[i][0] exponent 124 to 127 and A[0][j] exponent 1 to 16 give exponent sums 125 to 143
    chained = zeros((16, 16))
    chained[0] = bf16(rng.integers(0, 2, 16), np.arange(1, 17), rng.integers(0, 128, 16))
    chained[8, ::2] = bf16(0, 15, rng.integers(0, 128, 8))
    chained[1, 1::4] = bf16(1, 2, rng.integers(0, 128, 4))
    rows = zeros((ROWS, 16))
    rows[:, 0] = bf16(rng.integers(0, 2, ROWS), 124 + np.arange(ROWS) % 4, rng.integers(0, 128, ROWS))
    rows[:, 1] = bf16(0, 124, rng.integers(0, 128, ROWS))
    rows[:, 8] = bf16(0, 127, rng.integers(0, 128, ROWS))
    dst = zeros((16, 16))
    dst[:ROWS] = bf16(rng.integers(0, 2, (ROWS, 16)), 17 - rng.integers(0, 3, (ROWS, 16)),
                      rng.integers(0, 128, (ROWS, 16)))

    # fp16: exponent sums 13 to 16 around the bias of 15
    half_chained = zeros((16, 16))
    half_chained[0] = fp16(rng.integers(0, 2, 16), 1 + np.arange(16) % 4, rng.integers(0, 1024, 16))
    half_chained[9, 1::2] = fp16(0, 2, rng.integers(0, 1024, 8))
    half_rows = zeros((ROWS, 16))
    half_rows[:, 0] = fp16(rng.integers(0, 2, ROWS), 12 + np.arange(ROWS) % 2, rng.integers(0, 1024, ROWS))
    half_rows[:, 9] = fp16(0, 14, rng.integers(0, 1024, ROWS))
    half_dst = zeros((16, 16))
    half_dst[:ROWS] = fp16(rng.integers(0, 2, (ROWS, 16)), 5, rng.integers(0, 1024, (ROWS, 16)))

    # element-wise multiply: exponent sums 125 to 128
    dst[ROWS:] = bf16(rng.integers(0, 2, (ROWS, 16)), 60 + np.arange(16) % 4, rng.integers(0, 128, (ROWS, 16)))
    product_b = bf16(rng.integers(0, 2, (ROWS, 16)), np.full((ROWS, 16), 65), rng.integers(0, 128, (ROWS, 16)))
    operands = Operands()
    operands.a = {0: (mm.IN_BF16, chained), 1: (mm.IN_BF16, dst), 2: (mm.IN_FP16, half_chained),
                  3: (mm.IN_FP16, half_dst)}
    operands.b = {0: (mm.IN_BF16, rows), 1: (mm.IN_BF16, zeros((ROWS, 16))), 2: (mm.IN_FP16, half_rows),
                  3: (mm.IN_BF16, product_b)}
    phases = [
        ("preset", [
            preset(mm.OPND_EXP8, mm.ACC_FP32, 2, 1, acc_base=0, m_count=2),
            preset(mm.OPND_FP16, mm.ACC_FP16, 6, 1, acc_base=4),
            preset(mm.OPND_EXP8, mm.ACC_FP32, 2, 1, acc_base=5),
        ]),
        ("wrap", [
            chain(acc_base=0, passes=4),
            chain(acc_base=1),
            chain(acc_base=2, clear=1, passes=4),
            chain(opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16, acc_base=4, a_base=2, b_base=2, passes=2),
            chain(op=mm.ELWMUL, acc_base=5, a_base=3, b_base=3, passes=2),
        ]),
    ]
    required = [("wrap", event) for event in ("lane exponent wrapped", "lane exponent 0", "lane exponent 1",
                                              "zero from underflowed lanes")]
    return operands, phases, required


FP16_CLAMP_CASES = (
    # (Dst, added) around the clamp: 2^16 x (2 - 2^-10) is the largest magnitude, 2^17 is clamped
    (65536.0, 32768.0),
    (98304.0, 32768.0),
    (65504.0, 0.0),
    (130944.0, 64.0),
    (131008.0, 65536.0),
    (65504.0, 65536.0),
    (114688.0, 16384.0),
    (114688.0, 8192.0),
    (130048.0, 1024.0),
    (129024.0, 2048.0),
    (131008.0, 16.0),
    (122880.0, 8192.0),
)


def fp16_clamp_stream(rng):
    """FP16 results at exponent 31 and clamped from 32, each read by the next instruction into its block.

    Instruction m = 0 adds a column value to the Dst datum, and m = 1, into the same block one to four
    instructions later, subtracts 2^15, so that the slot it read shows in its result.
    """
    tile = zeros((16, 16))
    dst = zeros((16, 16))
    for j in range(16):
        if j < len(FP16_CLAMP_CASES):
            start, added = FP16_CLAMP_CASES[j]
        else:
            start = float(rng.integers(1024, 2048)) * 64.0
            added = float(rng.integers(16, 32)) * 2.0 ** int(rng.integers(6, 12))
        tile[0, j] = fp16_of(added)
        for i in range(ROWS):
            shift = 64.0 * int(rng.integers(0, 3)) if i % 4 == 3 else 0.0
            dst[i, j] = fp16_of((-1.0) ** (i // 4) * max(start - shift, 1.0))
    # column 2: 65504 from lane r0, 32 from lane r1 and a Dst datum of 65504 add up at exponent 30 to
    # 2^17 - 32, which rounds into the clamp
    tile[:, 2] = 0
    tile[0, 2] = fp16_of(63488.0)
    tile[2, 2] = fp16_of(1984.0)
    tile[3, 2] = tile[8, 2] = fp16_of(32.0)
    dst[:ROWS, 2] = [fp16_of((-1.0) ** (i // 4) * 65504.0) for i in range(ROWS)]
    tile[1] = fp16_of(32768.0)
    add_rows = zeros((ROWS, 16))
    subtract_rows = zeros((ROWS, 16))
    for i in range(ROWS):
        sign = (-1.0) ** (i // 4)
        add_rows[i, [0, 2, 3, 8]] = fp16_of(sign)
        subtract_rows[i, 1] = fp16_of(-sign)
    operands = Operands()
    operands.a = {0: (mm.IN_FP16, tile), 1: (mm.IN_FP16, dst)}
    operands.b = {0: (mm.IN_FP16, add_rows), 1: (mm.IN_FP16, subtract_rows), 2: (mm.IN_FP16, zeros((ROWS, 16)))}
    fp16_chain = dict(opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16)
    bases = {1: 0, 2: 2, 3: 5, 4: 9}
    presets = [preset(mm.OPND_FP16, mm.ACC_FP16, 2, 2, acc_base=base, m_count=distance)
               for distance, base in bases.items()]
    presets.append(preset(mm.OPND_FP16, mm.ACC_FP16, 2, 2, acc_base=20))
    chains = [chain(**fp16_chain, acc_base=base, m_count=2, n_count=distance, n_stride=1, b_stride=1)
              for distance, base in bases.items()]
    phases = [
        ("preset", presets),
        ("chain", chains),
        ("ram add", [chain(**fp16_chain, acc_base=20)]),
        ("ram", [chain(**fp16_chain, acc_base=20, b_base=1)]),
    ]
    required = [("chain", "rounded into fp16 clamp"), ("chain", "fp16 exact largest")]
    for distance in FORWARD_DISTANCES:
        for mark in ("fp16 clamp", "fp16 exponent 31"):
            required += [("chain", f"read {mark}", distance), ("chain", f"visible {mark}", distance)]
    required += [("ram", "visible fp16 clamp", 0), ("ram", "visible fp16 exponent 31", 0)]
    return operands, phases, required


def format_pass_change_stream(rng):
    """Two accumulations into one block, the second changing the pass count or the slot format,
    at distances 1 to 5 from the first one's write of that block."""
    operands = Operands()
    operands.a = {0: (mm.IN_FP16, streams.float_bits(rng, (16, 16), mm.IN_FP16, spread=4, zeros=0.02)),
                  1: (mm.IN_FP32, streams.float_bits(rng, (16, 16), mm.IN_FP32, spread=6, zeros=0.02)),
                  2: (mm.IN_INT8, streams.float_bits(rng, (16, 16), mm.IN_INT8))}
    operands.b = {0: (mm.IN_FP16, streams.float_bits(rng, (ROWS, 16), mm.IN_FP16, spread=4, zeros=0.02)),
                  1: (mm.IN_FP32, streams.float_bits(rng, (ROWS, 16), mm.IN_FP32, spread=6, zeros=0.02)),
                  2: (mm.IN_INT8, streams.float_bits(rng, (ROWS, 16), mm.IN_INT8))}
    source = {mm.OPND_FP16: 0, mm.OPND_EXP8: 1, mm.OPND_INT8: 2}
    fp16_fp16, fp16_fp32 = (mm.OPND_FP16, mm.ACC_FP16), (mm.OPND_FP16, mm.ACC_FP32)
    exp8_fp32, exp8_bf16, int8 = (mm.OPND_EXP8, mm.ACC_FP32), (mm.OPND_EXP8, mm.ACC_BF16), (mm.OPND_INT8, mm.ACC_INT32)
    pass_pairs = {1: (fp16_fp16, 1, 4), 2: (exp8_bf16, 4, 1), 3: (exp8_fp32, 2, 3), 4: (fp16_fp32, 3, 2),
                  5: (fp16_fp16, 1, 2)}
    format_pairs = {1: (fp16_fp32, fp16_fp16, 2), 2: (fp16_fp16, fp16_fp32, 3), 3: (exp8_fp32, exp8_bf16, 1),
                    4: (exp8_bf16, exp8_fp32, 4), 5: (exp8_fp32, int8, 1)}

    def command(formats, passes, base, count, half, clear):
        opnd_fmt, acc_fmt = formats
        if opnd_fmt == mm.OPND_INT8:
            passes = 1
        slot = source[opnd_fmt]
        return chain(opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=clear, passes=passes, acc_base=base, m_count=count,
                     m_stride=1, half=half, a_base=slot, b_base=slot)

    passes_commands, format_commands = [], []
    base = 0
    for distance in range(1, 6):
        formats, first, second = pass_pairs[distance]
        passes_commands += [command(formats, first, base, distance, 0, 1), command(formats, second, base, 1, 0, 0)]
        first_formats, second_formats, passes = format_pairs[distance]
        format_commands += [command(first_formats, passes, base, distance, 1, 1),
                            command(second_formats, passes, base, 1, 1, 0)]
        base += distance
    phases = [("pass change", passes_commands), ("format change", format_commands)]
    return operands, phases, []


def special_forward_stream(rng):
    """An FP32 or BF16 infinity, a flush to +0 and an INT32 saturation, each read by the next instruction.

    Instruction m = 0 makes the special value from a preset Dst datum and m = 1, one instruction later into
    the same block, adds a term that shows which Dst datum it read.
    """
    # (preset, m = 0 term, m = 1 term negated) for rows 0 to 3; rows 4 to 7 take the negated values
    columns = [
        (1.5 * 2.0 ** 127, 2.0 ** 127, 1.5 * 2.0 ** 127),
        (2.0 ** 127, 2.0 ** 127, 1.5 * 2.0 ** 127),
        ((2 - 2.0 ** -10) * 2.0 ** 127, 2.0 ** 117, 1.5 * 2.0 ** 127),
        ((2 - 2.0 ** -10) * 2.0 ** 127, 2.0 ** 126, 1.5 * 2.0 ** 127),
        (2.0 ** 127, None, 1.5 * 2.0 ** 127),
        (1.75 * 2.0 ** 127, 1.25 * 2.0 ** 126, 1.25 * 2.0 ** 127),
        ((2 - 2.0 ** -7) * 2.0 ** 127, 2.0 ** 119, 1.5 * 2.0 ** 127),
        ((1 + 2.0 ** -3) * 2.0 ** 127, 1.875 * 2.0 ** 127, 1.5 * 2.0 ** 127),
        (1.5 * 2.0 ** -126, -1.25 * 2.0 ** -126, -(2.0 ** -124)),
        (2.0 ** -125, -1.75 * 2.0 ** -126, -(2.0 ** -123)),
        (1.5 * 2.0 ** -126, -(2.0 ** -126), -(2.0 ** -125)),
        (2.0 ** -126, -(2.0 ** -126), -(2.0 ** -124)),
        (1.125 * 2.0 ** -126, -1.0625 * 2.0 ** -126, -1.5 * 2.0 ** -126),
        (1.875 * 2.0 ** -126, -1.5 * 2.0 ** -126, -(2.0 ** -122)),
        (1.5 * 2.0 ** -125, -1.375 * 2.0 ** -125, -1.25 * 2.0 ** -126),
        (1.25 * 2.0 ** -126, -1.125 * 2.0 ** -126, -(2.0 ** -126)),
    ]
    dst = zeros((16, 16))
    tile = zeros((16, 16))
    for j, (start, first, second) in enumerate(columns):
        for i in range(ROWS):
            dst[i, j] = f32((-1.0) ** (i // 4) * start)
        # 1.5 x 2^128 enters as an operand of exponent 255 (an FP32 NaN pattern, converted as an ordinary value)
        tile[0, j] = fp32(0, 255, 0x400000) if first is None else f32(first)
        tile[1, j] = f32(second)
    dst[ROWS:ROWS + 4] = fp32(0, 255, 0)
    dst[ROWS + 4:] = fp32(1, 1, 0)
    add_rows = zeros((ROWS, 16))
    subtract_rows = zeros((ROWS, 16))
    int_add = zeros((ROWS, 16))
    int_subtract = zeros((ROWS, 16))
    # against A = -128, rows 0 to 3 gain 262144 and lose 260096 per step, rows 4 to 7 lose 260096 and gain
    # 258048, so each saturation overshoots by less than the next term and the raw sum would show
    for i in range(ROWS):
        sign = (-1.0) ** (i // 4)
        add_rows[i, 0] = f32(sign)
        subtract_rows[i, 1] = f32(-sign)
        int_add[i] = int8(-128 if i < 4 else 127)
        int_subtract[i] = int8(127 if i < 4 else -126)
    operands = Operands()
    operands.a = {0: (mm.IN_FP32, dst), 1: (mm.IN_FP32, tile), 2: (mm.IN_INT8, np.full((16, 16), int8(-128)))}
    operands.b = {0: (mm.IN_FP32, add_rows), 1: (mm.IN_FP32, subtract_rows), 2: (mm.IN_FP32, zeros((ROWS, 16))),
                  3: (mm.IN_INT8, int_add), 4: (mm.IN_INT8, int_subtract)}
    forward = dict(m_count=2, b_base=0, b_stride=1, a_base=1)
    phases = [
        ("preset", [preset(mm.OPND_EXP8, mm.ACC_FP32, 0, 2, acc_base=0),
                    preset(mm.OPND_EXP8, mm.ACC_BF16, 0, 2, acc_base=1),
                    preset(mm.OPND_EXP8, mm.ACC_FP32, 1, 2, acc_base=2),
                    chain(opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, acc_base=2, k_steps=31, b_base=3, a_base=2)]),
        ("fp32", [chain(acc_base=0, **forward)]),
        ("bf16", [chain(acc_fmt=mm.ACC_BF16, acc_base=1, **forward)]),
        ("int32", [chain(opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, acc_base=2, k_steps=36, m_count=2,
                         b_base=3, b_stride=1, a_base=2)]),
    ]
    required = []
    for label, mark in (("fp32", "infinity"), ("fp32", "flush"), ("bf16", "infinity"), ("bf16", "flush"),
                        ("int32", "saturated")):
        required += [(label, f"read {mark}", 1), (label, f"visible {mark}", 1)]
    required += [("int32", "saturated positive"), ("int32", "saturated negative"), ("bf16", "rounded into infinity")]
    return operands, phases, required


def pack_hold_stream(rng):
    """Blocks preset once and then rewritten unchanged by math (Dst plus zero products) while pack reads them."""
    operands = Operands()
    operands.a = {slot: (mm.IN_FP32, streams.float_bits(rng, (16, 16), mm.IN_FP32, spread=20, zeros=0.0))
                  for slot in range(3)}
    operands.a[3] = (mm.IN_FP32, zeros((16, 16)))
    operands.b = {0: (mm.IN_FP32, zeros((ROWS, 16))),
                  1: (mm.IN_FP32, streams.float_bits(rng, (ROWS, 16), mm.IN_FP32, spread=20, zeros=0.0))}
    phases = [("preset", [chain(op=mm.ELWADD, clear=1, m_count=6, m_stride=1, a_stride=1)])]
    identity = dict(a_base=3, b_base=1)
    fp32_copy = dict(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32)
    # stage 1: math rewrites block 0 every cycle from its own forwarded result, and pack reads only block 0
    # stage 2: math also reads blocks from the RAM, and pack reads all six blocks
    stages = [
        ([chain(k_steps=160, **identity)],
         [mm.pack(**fp32_copy, acc_base=0, m_count=32, n_count=1, m_stride=0, n_stride=0, spad_addr=0x40000,
                  row_stride=64)]),
        ([chain(m_count=6, m_stride=1, k_steps=24, **identity), chain(k_steps=160, n_count=2, n_stride=1, **identity)],
         [mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, acc_base=0, m_count=6, n_count=4, m_stride=1,
                  n_stride=0, spad_addr=0x48000, row_stride=128),
          mm.pack(**fp32_copy, acc_base=0, m_count=32, n_count=2, m_stride=0, n_stride=1, spad_addr=0x50000,
                  row_stride=128)]),
    ]
    return operands, phases, stages


def single_block_stream(rng):
    operands = Operands()
    operands.a = {0: (mm.IN_BF16, streams.float_bits(rng, (16, 16), mm.IN_BF16, spread=3)),
                  1: (mm.IN_FP16, streams.float_bits(rng, (16, 16), mm.IN_FP16, spread=2))}
    operands.b = {0: (mm.IN_BF16, streams.float_bits(rng, (ROWS, 16), mm.IN_BF16, spread=3)),
                  1: (mm.IN_FP16, streams.float_bits(rng, (ROWS, 16), mm.IN_FP16, spread=2))}
    commands = [chain(clear=1, passes=4, k_steps=64, acc_base=3),
                chain(opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP32, clear=1, passes=3, k_steps=40, acc_base=4,
                      a_base=1, b_base=1)]
    return operands, commands


RANDOM_SOURCES = {
    mm.OPND_EXP8: ((0, 3), (0, 1, 6, 7)),
    mm.OPND_FP16: ((1,), (2, 3)),
    mm.OPND_INT8: ((2,), (4, 5)),
}


def random_operands(rng):
    operands = Operands()
    operands.a = {0: (mm.IN_BF16, streams.float_bits(rng, (16, 16), mm.IN_BF16, spread=2)),
                  1: (mm.IN_FP16, streams.float_bits(rng, (16, 16), mm.IN_FP16, spread=2)),
                  2: (mm.IN_INT8, streams.float_bits(rng, (16, 16), mm.IN_INT8)),
                  3: (mm.IN_FP32, streams.float_bits(rng, (16, 16), mm.IN_FP32, spread=2))}
    operands.b = {}
    for slot, in_fmt in enumerate((mm.IN_BF16, mm.IN_BF16, mm.IN_FP16, mm.IN_FP16, mm.IN_INT8, mm.IN_INT8,
                                   mm.IN_FP32, mm.IN_FP32)):
        operands.b[slot] = (in_fmt, streams.float_bits(rng, (ROWS, 16), in_fmt, spread=2))
    return operands


def random_command(rng, written, blocks):
    """One math command of one to six instructions per pass into the few blocks of one half."""
    opnd_fmt, acc_fmt = arith.LEGAL_FORMATS[int(rng.integers(0, len(arith.LEGAL_FORMATS)))]
    tiles, b_slots = RANDOM_SOURCES[opnd_fmt]
    op = int(rng.choice([mm.MATMUL, mm.MATMUL, mm.ELWMUL, mm.ELWADD, mm.ELWSUB]))
    half = int(rng.integers(0, 2))
    m_count = int(rng.integers(1, 4))
    n_count = int(rng.integers(1, 3)) if op == mm.MATMUL else 1
    passes = 1 if op in (mm.ELWADD, mm.ELWSUB) or opnd_fmt == mm.OPND_INT8 else int(rng.integers(1, 5))
    acc_base = int(rng.integers(0, blocks))
    m_stride = int(rng.integers(0, blocks))
    n_stride = int(rng.integers(0, blocks))
    targets = {(acc_base + m * m_stride + n * n_stride) % 32 for m in range(m_count) for n in range(n_count)}
    clear = int(not all(written[half][block] for block in targets) or rng.random() < 0.15)
    for block in targets:
        written[half][block] = True
    tile = int(rng.choice(tiles))
    a_base = tile if op == mm.MATMUL else 2 * tile + int(rng.integers(0, 2))
    return chain(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=clear, passes=passes, half=half,
                 k_steps=int(rng.integers(1, 4)), m_count=m_count, n_count=n_count, acc_base=acc_base,
                 m_stride=m_stride, n_stride=n_stride, b_base=int(rng.choice(b_slots)), b_stride=0,
                 a_base=a_base, a_stride=0)


# probes and checks

class Probes:
    """Samples the testbench probes every cycle: the Dst source of each instruction in stage A and pack holds."""

    NAMES = ("probe_dst_valid", "probe_dst_dist", "probe_pack_hold")

    def __init__(self, env):
        self.dut = env.dut
        self.env = env
        missing = [name for name in self.NAMES if not hasattr(env.dut, name)]
        if missing:
            raise CheckFailure(f"mxu_tb_top has no {', '.join(missing)}; the probe checks cannot run")
        self.reads = []
        self.holds = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.probe_dst_valid.value):
                self.reads.append((self.env.cycle, int(dut.probe_dst_dist.value)))
            if int(dut.probe_pack_hold.value):
                self.holds += 1

    def histogram(self):
        return Counter(distance for _, distance in self.reads)


def expected_distance(read):
    """The probe value a read must show, or None where a wait for a format change lies between it and its write.

    A read across a change of accumulator format waits until the write is in the RAM, so it shows 0.
    """
    if read["acc_change"] or read["distance"] == 0:
        return 0
    if read["stalled"]:
        return None
    return read["distance"] if read["distance"] in FORWARD_DISTANCES else None


def match_reads(env, trace, probes, label):
    """Pairs the probe's Dst reads with the replay's, in issue order, and checks their distances."""
    if len(probes.reads) != len(trace.reads):
        env.fail(f"{label}: the probe saw {len(probes.reads)} instructions reading Dst, "
                 f"the stream has {len(trace.reads)}")
        return
    wrong = []
    for read, (cycle, seen) in zip(trace.reads, probes.reads):
        read["seen"] = seen
        read["cycle"] = cycle
        expected = expected_distance(read)
        if expected is not None and seen != expected:
            wrong.append(f"{read['label']} block {read['key']} {read['where']}: Dst distance {seen}, "
                         f"expected {expected}")
    for line in wrong[:20]:
        env.log.error("%s: %s", label, line)
    if wrong:
        env.fail(f"{label}: {len(wrong)} instructions took Dst from another distance than expected")


def check_required(env, trace, label, required):
    for key in required:
        count = trace.events[key]
        env.log.info("%s: %-55s %d", label, " / ".join(str(part) for part in key), count)
        if count == 0:
            env.fail(f"{label}: the stream does not reach its corner {key}")


def compare_replay(env, trace, label):
    """The scalar replay's slots against the model's, which the design's were compared with."""
    for (half, block), slots in sorted(trace.slots.items()):
        model = env.model.acc[half, block]
        if not np.array_equal(model, slots):
            count = int(np.count_nonzero(model != slots))
            env.fail(f"{label}: half {half} block {block}: {count} slots of the scalar replay differ from the model")
    status = env.model.status
    if (trace.overflow, trace.flush) != (status.overflow_count, status.flush_count):
        env.fail(f"{label}: the scalar replay counts {trace.overflow} overflows and {trace.flush} flushes, "
                 f"the model {status.overflow_count} and {status.flush_count}")


def make_env(dut, name, **options):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, **options)


async def load(env, operands):
    await env.preload(operands.loads())
    await env.push_all(operands.unpacks())
    await env.wait_idle()


async def run_queued(env, commands):
    """Pushes the commands with run clear, so that each engine finds all of its own queued when run is set."""
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()


async def run_phases(env, trace, phases):
    for label, commands in phases:
        for command in commands:
            trace.math(command, label)
        await run_queued(env, commands)
        trace.barrier()


async def directed(dut, name, builder):
    env = make_env(dut, name)
    await env.start()
    probes = Probes(env)
    operands, phases, required = builder(np.random.default_rng(case(name)["seed"]))
    trace = Trace(operands)
    await load(env, operands)
    await run_phases(env, trace, phases)
    await env.check(name, final=True)
    compare_replay(env, trace, name)
    check_required(env, trace, name, required)
    match_reads(env, trace, probes, name)
    return env, trace, probes


# tests

@cocotb.test()
async def lane_ties(dut):
    env, _, _ = await directed(dut, "lane_ties", lane_ties_stream)
    env.finish()


def count_one_ulp(trace, operands, key, a_rows, matmul):
    a_bits = operands.a[1 if matmul else 0][1]
    b_bits = operands.b[1 if matmul else 0][1]
    count = 0
    for i in range(ROWS):
        for j in range(16):
            if matmul:
                exact = sum(bf16_value(a_bits[k, j]) * bf16_value(b_bits[i, k]) for k in range(16))
            else:
                exact = bf16_value(a_bits[a_rows + i, j]) + bf16_value(b_bits[i, j])
            count += one_ulp_off(int(trace.slots[key][i, j]) >> 16, exact)
    return count


@cocotb.test()
async def one_ulp(dut):
    env, trace, _ = await directed(dut, "one_ulp", one_ulp_stream)
    operands = one_ulp_stream(np.random.default_rng(case("one_ulp")["seed"]))[0]
    for label, key, a_rows, matmul, least in (("ELWADD", (0, 0), 0, False, 96), ("ELWADD", (0, 1), ROWS, False, 0),
                                              ("MATMUL", (0, 2), 0, True, 16)):
        count = count_one_ulp(trace, operands, key, a_rows, matmul)
        env.log.info("one_ulp: %s into block %d: %d of 128 results one ulp off the correctly rounded sum",
                     label, key[1], count)
        if count < least:
            env.fail(f"one_ulp: {label} into block {key[1]} has {count} results one ulp off, fewer than {least}")
    env.finish()


@cocotb.test()
async def lane_wrap(dut):
    env, _, _ = await directed(dut, "lane_wrap", lane_wrap_stream)
    env.finish()


@cocotb.test()
async def fp16_clamp(dut):
    env, trace, _ = await directed(dut, "fp16_clamp", fp16_clamp_stream)
    seen = sorted({read["seen"] for read in trace.reads if read["label"] == "chain" and read["distance"]})
    env.log.info("fp16_clamp: clamped and exponent-31 slots read at distances %s", seen)
    env.finish()


@cocotb.test()
async def format_pass_change(dut):
    env, trace, _ = await directed(dut, "format_pass_change", format_pass_change_stream)
    for label, flag in (("pass change", "pass_change"), ("format change", "format_change")):
        for distance in range(1, 6):
            reads = [read for read in trace.reads if read["label"] == label and read[flag]
                     and read["distance"] == distance]
            if not reads:
                env.fail(f"format_pass_change: no {label} read at distance {distance}")
                continue
            env.log.info("format_pass_change: %s at distance %d, the probe saw distance %s", label, distance,
                         reads[0].get("seen"))
    env.finish()


@cocotb.test()
async def special_forward(dut):
    env, _, _ = await directed(dut, "special_forward", special_forward_stream)
    env.finish()


@cocotb.test()
async def pack_hold(dut):
    name = "pack_hold"
    env = make_env(dut, name)
    await env.start()
    probes = Probes(env)
    operands, phases, stages = pack_hold_stream(np.random.default_rng(case(name)["seed"]))
    trace = Trace(operands)
    await load(env, operands)
    await run_phases(env, trace, phases)
    for stage, (rewrite, packs) in enumerate(stages, start=1):
        before = {key: slots.copy() for key, slots in trace.slots.items()}
        for command in rewrite:
            trace.math(command, f"rewrite {stage}")
        for key, slots in trace.slots.items():
            if not np.array_equal(slots, before[key]):
                env.fail(f"{name}: the rewrite changes block {key}, so the packed data would depend on the order")
        holds, first_read = probes.holds, len(probes.reads)
        await run_queued(env, rewrite + packs)
        trace.barrier()
        holds = probes.holds - holds
        from_ram = sum(distance == 0 for _, distance in probes.reads[first_read:])
        env.log.info("%s: stage %d, pack read held in %d cycles, %d math instructions read the RAM", name, stage,
                     holds, from_ram)
        if holds == 0:
            env.fail(f"{name}: stage {stage}: probe_pack_hold never rose, so no pack read met math on its half")
        # a math read from the RAM holds a pack read for one cycle at most, so further holds are same-block writes
        if stage == 1 and holds <= from_ram:
            env.fail(f"{name}: stage 1: {holds} holds for {from_ram} math reads from the RAM, so none is shown "
                     "to come from a math write to the block that pack reads")
    await env.check(name, final=True)
    compare_replay(env, trace, name)
    match_reads(env, trace, probes, name)
    env.finish()


@cocotb.test()
async def single_block_rate(dut):
    name = "single_block_rate"
    env = make_env(dut, name)
    await env.start()
    probes = Probes(env)
    operands, commands = single_block_stream(np.random.default_rng(case(name)["seed"]))
    trace = Trace(operands)
    await load(env, operands)
    for command in commands:
        await env.write_ok(reg("PERF_CLEAR"), 1)
        first_read = len(trace.reads)
        issued_before = trace.issued
        trace.math(command, "single block")
        await run_queued(env, [command])
        perf = await env.perf()
        issued, hazard = perf[env_module.PERF_ISSUED], perf[env_module.PERF_STALL_HAZARD]
        count = trace.issued - issued_before
        env.log.info("%s: %d instructions into one block, PERF issued %d, hazard stalls %d, math active %d", name,
                     count, issued, hazard, perf[env_module.PERF_MATH_ACTIVE])
        if issued != count:
            env.fail(f"{name}: PERF issued {issued}, the command has {count} instructions")
        if hazard != 0:
            env.fail(f"{name}: PERF hazard stall {hazard}, expected 0 for one instruction per cycle")
        if len(probes.reads) == len(trace.reads):
            cycles = [cycle for cycle, _ in probes.reads[first_read:]]
            gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:]) if later - earlier != 1]
            if gaps or len(cycles) != count - 1:
                env.fail(f"{name}: {len(cycles)} Dst reads with {len(gaps)} gaps (not one instruction per cycle)")
    await env.check(name, final=True)
    compare_replay(env, trace, name)
    match_reads(env, trace, probes, name)
    env.finish()


@cocotb.test()
async def random_forwarding(dut):
    name = "random_forwarding"
    scenario = case(name)
    env = make_env(dut, name)
    await env.start()
    probes = Probes(env)
    rng = np.random.default_rng(scenario["seed"])
    operands = random_operands(rng)
    trace = Trace(operands)
    await load(env, operands)
    written = [[False] * 32, [False] * 32]
    for burst in range(scenario["bursts"]):
        commands = [random_command(rng, written, scenario["blocks"]) for _ in range(scenario["commands"])]
        for command in commands:
            trace.math(command, f"burst {burst}")
        await run_queued(env, commands)
        trace.barrier()
        await env.check(f"{name}_burst{burst}", final=burst == scenario["bursts"] - 1)
    compare_replay(env, trace, name)
    match_reads(env, trace, probes, name)
    histogram = probes.histogram()
    env.log.info("%s: %d instructions, Dst distance histogram %s", name, trace.issued,
                 ", ".join(f"{distance}: {histogram[distance]}" for distance in sorted(histogram)))
    for distance in range(0, 5):
        if histogram[distance] == 0:
            env.fail(f"{name}: no instruction took its Dst datum at distance {distance}")
    env.finish()


# pytest entry points: one build, one simulator run per test

def run_corners(testcase):
    run_top_level("test_corners", testcase, case(testcase)["seed"], ROWS)


def test_lane_ties():
    run_corners("lane_ties")


def test_one_ulp():
    run_corners("one_ulp")


def test_lane_wrap():
    run_corners("lane_wrap")


def test_fp16_clamp():
    run_corners("fp16_clamp")


def test_format_pass_change():
    run_corners("format_pass_change")


def test_special_forward():
    run_corners("special_forward")


def test_pack_hold():
    run_corners("pack_hold")


def test_single_block_rate():
    run_corners("single_block_rate")


def test_random_forwarding():
    run_corners("random_forwarding")

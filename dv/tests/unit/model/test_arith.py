import sys
import time
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import mxu_arith as arith  # noqa: E402
import mxu_arith_scalar as scalar  # noqa: E402

ROWS = 8


def random_operands(rng, shape, opnd_fmt, kind=None, tiny=1):
    """Operand words mixing raw words, clustered exponents and special fields.

    kind 0 is raw exponents, 1 clustered, 2 clustered with edge exponents, 3 clustered
    just above the exponent tiny (to reach results near the underflow).
    """
    if opnd_fmt == arith.OPND_INT8:
        return rng.integers(0, 256, shape)
    top = 31 if opnd_fmt == arith.OPND_FP16 else 255
    if kind is None:
        kind = rng.integers(0, 4)
    if kind == 3:
        exp = tiny + rng.integers(0, 4, shape)
        exp = np.where(rng.random(shape) < 0.08, 0, np.clip(exp, 1, top))
        return arith.make_operand(rng.integers(0, 2, shape), rng.integers(0, 1024, shape), exp)
    sign = rng.integers(0, 2, shape)
    man = rng.integers(0, 1024, shape)
    man = np.where(rng.random(shape) < 0.1, rng.choice([0, 0x3FF, 0x200, 0x3F8, 0x001], shape), man)
    if opnd_fmt == arith.OPND_EXP8 and rng.random() < 0.3:
        man = man & 0x3F8
    if kind == 0:
        exp = rng.integers(0, top + 1, shape)
    else:
        spread = int(rng.integers(0, 24))
        base = int(rng.integers(1, max(2, top + 1 - spread)))
        exp = base + rng.integers(0, spread + 1, shape)
        if kind == 2:
            exp = np.where(rng.random(shape) < 0.5, np.minimum(exp, top), rng.choice([1, top], shape))
    exp = np.clip(exp, 0, top)
    exp = np.where(rng.random(shape) < 0.08, 0, exp)
    return arith.make_operand(sign, man, exp)


def random_slots(rng, shape, acc_fmt, scale_exp):
    """Dst slots: raw words, values near the products, zeros and extremes."""
    raw = rng.integers(0, 1 << 32, shape, dtype=np.int64)
    if acc_fmt == arith.ACC_INT32:
        near = rng.choice([0, 0x7FFFFFFF, 0x80000000, 0x7FFF0000, 0x80010000], shape)
        near = (near + rng.integers(-70000, 70000, shape)) & arith.SLOT_MASK
        return np.where(rng.random(shape) < 0.5, raw, near)
    sign = rng.integers(0, 2, shape)
    if acc_fmt == arith.ACC_FP16:
        exp = np.clip(scale_exp + rng.integers(-12, 12, shape), 0, 31)
        word = ((sign << 15) | (exp << 10) | rng.integers(0, 1024, shape)) << 16
    else:
        exp = np.clip(scale_exp + rng.integers(-30, 30, shape), 0, 255)
        word = (sign << 31) | (exp << 23) | rng.integers(0, 1 << 23, shape)
        if acc_fmt == arith.ACC_BF16:
            word = np.where(rng.random(shape) < 0.8, word & 0xFFFF0000, word)
    pick = rng.random(shape)
    word = np.where(pick < 0.1, 0, np.where(pick < 0.3, raw, word))
    return word.astype(np.int64)


def scale_of(opnd_fmt, acc_fmt, a, b):
    """A typical result exponent for the Dst generator."""
    exps = np.concatenate([(np.ravel(a) & 0xFF), (np.ravel(b) & 0xFF)])
    mean = int(np.median(exps)) if exps.size else 0
    if opnd_fmt == arith.OPND_EXP8:
        return 2 * mean - 127
    if acc_fmt == arith.ACC_FP32:
        return 2 * mean + 97
    return 2 * mean - 15


def modes():
    for op in range(4):
        for opnd_fmt, acc_fmt in arith.LEGAL_FORMATS:
            phases = [0] if op in (arith.ELWADD, arith.ELWSUB) else [0, 1, 2, 3]
            for phase in phases:
                for clear in (0, 1):
                    yield op, opnd_fmt, acc_fmt, phase, clear


def mode_id(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    return f"{arith.OP_NAMES[op]}-{arith.OPND_NAMES[opnd_fmt]}-{arith.ACC_NAMES[acc_fmt]}-p{phase}-c{clear}"


def compare_blocks(mode, a_tile, b_block, a_elw, dst):
    """Runs the vectorized model on a batch and the scalar one per datum."""
    op, opnd_fmt, acc_fmt, phase, clear = mode
    got = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw, dst)
    mismatches = []
    count = 0
    for n in range(b_block.shape[0]):
        for i in range(b_block.shape[1]):
            for j in range(arith.COLS):
                if op == arith.MATMUL:
                    expect = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear,
                                          a_tile[n, :, j], b_block[n, i, :], None, None, dst[n, i, j])
                else:
                    expect = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear,
                                          None, None, a_elw[n, i, j], b_block[n, i, j], dst[n, i, j])
                observed = (int(got.slots[n, i, j]), bool(got.overflow[n, i, j]), bool(got.flush[n, i, j]))
                count += 1
                if observed != expect:
                    mismatches.append((n, i, j, expect, observed))
    for n, i, j, expect, observed in mismatches[:20]:
        print(f"{mode_id(mode)} block {n} row {i} col {j}: scalar {expect[0]:#010x} ovf {expect[1]} "
              f"flush {expect[2]}, vector {observed[0]:#010x} ovf {observed[1]} flush {observed[2]}")
    assert not mismatches, f"{len(mismatches)} of {count} datums differ in {mode_id(mode)}"
    return count


BLOCKS_PER_MODE = {arith.MATMUL: 18, arith.ELWMUL: 30, arith.ELWADD: 60, arith.ELWSUB: 60}


def stimulus(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    rng = np.random.default_rng(zlib.crc32(mode_id(mode).encode()))
    blocks = BLOCKS_PER_MODE[op]
    if op in (arith.ELWADD, arith.ELWSUB):
        tiny = 1
    elif opnd_fmt == arith.OPND_EXP8:
        tiny = 63
    else:
        tiny = 7
    kinds = [int(rng.integers(0, 5)) for _ in range(blocks)]
    kinds = [None if kind == 4 else kind for kind in kinds]
    a_tile = np.stack([random_operands(rng, (16, 16), opnd_fmt, kinds[n], tiny) for n in range(blocks)])
    b_block = np.stack([random_operands(rng, (ROWS, 16), opnd_fmt, kinds[n], tiny) for n in range(blocks)])
    a_elw = np.stack([random_operands(rng, (ROWS, 16), opnd_fmt, kinds[n], tiny) for n in range(blocks)])
    dst = np.stack([random_slots(rng, (ROWS, 16), acc_fmt, scale_of(opnd_fmt, acc_fmt, a_tile[n], b_block[n]))
                    for n in range(blocks)])
    return a_tile, b_block, a_elw, dst


@pytest.mark.parametrize("mode", list(modes()), ids=mode_id)
def test_random_against_scalar(mode):
    compare_blocks(mode, *stimulus(mode))


def test_random_stimulus_reaches_special_results():
    events = {}
    for mode in modes():
        op, opnd_fmt, acc_fmt, phase, clear = mode
        a_tile, b_block, a_elw, dst = stimulus(mode)
        got = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw, dst)
        key = (op, acc_fmt)
        counts = events.setdefault(key, np.zeros(4, dtype=np.int64))
        counts += [got.overflow_count, got.flush_count, int(np.count_nonzero(got.slots == 0)), got.slots.size]
        if op == arith.MATMUL and opnd_fmt != arith.OPND_INT8:
            ctrl = arith.lane_control(op, opnd_fmt, acc_fmt, phase)
            cols = np.swapaxes(a_tile, -1, -2)[:, None, :, :8]
            rows = b_block[:, :, None, :8]
            cols, rows = np.broadcast_arrays(cols, rows)
            lane_exp, _ = arith.lane_sum_of_products(ctrl, cols, rows)
            live = ((cols & 0xFF) != 0) & ((rows & 0xFF) != 0)
            events.setdefault(("lane underflow", acc_fmt), [0])[0] += int(np.count_nonzero(
                (lane_exp == 0) & live.any(axis=-1)))
    for (op, acc_fmt), counts in sorted((k, v) for k, v in events.items() if k[0] != "lane underflow"):
        print(f"{arith.OP_NAMES[op]} {arith.ACC_NAMES[acc_fmt]}: overflow {counts[0]} flush {counts[1]} "
              f"zero {counts[2]} of {counts[3]}")
        assert counts[0] > 0, "random stimulus never overflows"
        if acc_fmt != arith.ACC_INT32:
            # with fp16 operands into fp32 every lane exponent is at least 85, so no result
            # can flush there; the (FP16, FP32) pair shares its counts with (EXP8, FP32)
            assert counts[1] > 0, "random stimulus never flushes"
            assert counts[2] > 0, "random stimulus never gives zero"
    for acc_fmt in (arith.ACC_FP32, arith.ACC_BF16, arith.ACC_FP16):
        print(f"lane underflows into {arith.ACC_NAMES[acc_fmt]}: {events[('lane underflow', acc_fmt)][0]}")
        assert events[("lane underflow", acc_fmt)][0] > 0


def one_datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot):
    """Both models on one datum; a_words/b_words are the k-ordered pairs or one element-wise pair."""
    a_tile = np.zeros((16, 16), dtype=np.int64)
    b_block = np.zeros((1, 16), dtype=np.int64)
    a_elw = np.zeros((1, 16), dtype=np.int64)
    if op == arith.MATMUL:
        for k, (x, y) in enumerate(zip(a_words, b_words)):
            a_tile[k, 0] = x
            b_block[0, k] = y
    else:
        a_elw[0, 0] = a_words
        b_block[0, 0] = b_words
    got = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw,
                                  np.full((1, 16), slot, dtype=np.int64))
    vector = (int(got.slots[0, 0]), bool(got.overflow[0, 0]), bool(got.flush[0, 0]))
    if op == arith.MATMUL:
        ref = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear, a_tile[:, 0], b_block[0], None, None, slot)
    else:
        ref = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear, None, None, a_words, b_words, slot)
    assert vector == ref, f"vector {vector} scalar {ref}"
    return vector


def exp8(sign, man, exp):
    return int(arith.make_operand(sign, man, exp))


ONE = exp8(0, 0, 127)


def test_bf16_accumulator_rounds_once_to_seven_bits():
    # dst 1.0 plus the product 1.5*2^-8 * 1.0: the term is 6 units of 2^-10 at the common
    # exponent, acc = 0x80c000 (1 + 3*2^-9); rounding once to 7 fractional bits drops
    # 0.75 ulp, which rounds up to 1 + 2^-7 (bf16 0x3f81)
    slot, ovf, flush = one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_BF16, 0, 0,
                                 [exp8(0, 0x200, 119)], [ONE], 0x3F800000)
    assert (slot, ovf, flush) == (0x3F810000, False, False)


def test_lane_tie_goes_away_from_zero():
    # products 1.0 and -2^-11 in one lane: the second aligns to -0.5 unit of 2^-10 and
    # rounds away from zero to -1, so the sum is 1 - 2^-10 (fp32 0x3f7fc000), not 1 - 2^-11
    slot, _, _ = one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 1,
                           [ONE, exp8(1, 0, 116)], [ONE, ONE], 0)
    assert slot == 0x3F7FC000


def test_combiner_tie_goes_towards_plus_infinity():
    # r0 = -(17*65) units of 2^-10 at exponent 113 and r1 = 1.0 at 127: r0 shifted by 14
    # at 23 fractional bits is -552.5 and rounds up to -552, so acc = 2^23 - 552
    # (fp32 0x3f7ffbb0); rounding away from zero would give 0x3f7ffbae
    a_words = [exp8(1, 0x040, 113)] + [0] * 7 + [ONE]
    b_words = [exp8(0, 0x010, 127)] + [0] * 7 + [ONE]
    slot, _, _ = one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 1, a_words, b_words, 0)
    assert slot == 0x3F7FFBB0


def test_bf16_addends_one_ulp_from_correct_sum():
    # 1.0 + (2^-8 - 2^-16): the lane rounds the addend to 2^-8, and the bf16 result is then
    # a tie that goes away to 1 + 2^-7, one ulp above the correctly rounded 1.0
    slot, _, _ = one_datum(arith.ELWADD, arith.OPND_EXP8, arith.ACC_BF16, 0, 1,
                           ONE, exp8(0, 0x3F8, 118), 0x12345678)
    assert slot == 0x3F810000


def test_lane_exponent_wraps_and_underflows():
    # exp8 products of exponent fields 1 and 1: 2 - 127 wraps to 899, past 512, so the
    # lane is zero and the result is +0 with no flush
    assert one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 1,
                     [exp8(1, 0x155, 1)], [exp8(0, 0x2AA, 1)], 0) == (0, False, False)
    # phase 3 subtracts 12: an exponent sum of 139 gives exactly 0 and underflows
    assert one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 3, 1,
                     [exp8(0, 0x3FF, 12)], [exp8(0, 0x3FF, 127)], 0) == (0, False, False)


def test_fp16_clamp_and_fp32_infinity():
    fp16_max = int(arith.make_operand(0, 0x3FF, 31))
    # fp16 dst 0x7bff (exp 30, all ones) plus half an ulp (2^4): the aligned term is a tie
    # that rounds up, giving exponent 31 (an ordinary exponent), no clamp
    slot, ovf, _ = one_datum(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0,
                             int(arith.make_operand(0, 0, 19)), 0, 0x7BFF0000)
    assert (slot, ovf) == (0x7C000000, False)
    # 0x7bff + 0x7bff is exponent 31 with an all-ones mantissa, exact and not clamped
    slot, ovf, _ = one_datum(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0,
                             int(arith.make_operand(0, 0x3FF, 30)), 0, 0x7BFF0000)
    assert (slot, ovf) == (0x7FFF0000, False)
    # 0x7bff + 2^16 at common exponent 30: acc = 0x1ffe000, exponent 31 with eleven ones and
    # a round bit, so the final rounding carries into exponent 32 and the result clamps
    fp16_one = int(arith.make_operand(0, 0, 15))
    fp16_big = int(arith.make_operand(0, 0, 30))
    slot, ovf, _ = one_datum(arith.MATMUL, arith.OPND_FP16, arith.ACC_FP16, 0, 0,
                             [fp16_one] * 2, [fp16_big] * 2, 0x7BFF0000)
    assert (slot, ovf) == (0x7FFF0000, True)
    # exponent 31 all ones plus half an ulp: the lane rounds into 32 and the result clamps
    slot, ovf, _ = one_datum(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 1,
                             fp16_max, int(arith.make_operand(0, 0, 20)), 0)
    assert (slot, ovf) == (0x7FFF0000, True)
    slot, ovf, _ = one_datum(arith.ELWMUL, arith.OPND_FP16, arith.ACC_FP16, 0, 1,
                             int(arith.make_operand(1, 0, 30)), int(arith.make_operand(0, 0, 30)), 0)
    assert (slot, ovf) == (0xFFFF0000, True)
    # fp32 0x7f7fffff plus half an ulp (2^103) is a tie at alignment and becomes infinity
    slot, ovf, _ = one_datum(arith.ELWADD, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                             exp8(0, 0, 230), 0, 0x7F7FFFFF)
    assert (slot, ovf) == (0x7F800000, True)
    # 0x7effffff + 2^127: exponent 254 with 24 ones and a round bit, rounded into infinity
    slot, ovf, _ = one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                             [exp8(0, 0, 253)] * 2, [ONE] * 2, 0x7EFFFFFF)
    assert (slot, ovf) == (0x7F800000, True)
    slot, ovf, _ = one_datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                             [exp8(1, 0, 253)] * 2, [ONE] * 2, 0xFEFFFFFF)
    assert (slot, ovf) == (0xFF800000, True)


def test_exponent_255_is_ordinary():
    # +inf dst (2^128) minus 1.5*2^127 leaves 2^126
    slot, ovf, _ = one_datum(arith.ELWADD, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                             exp8(1, 0x200, 254), 0, 0x7F800000)
    assert (slot, ovf) == (0x7E800000, False)
    # a nan dst plus a small value becomes +inf
    slot, ovf, _ = one_datum(arith.ELWADD, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                             ONE, 0, 0x7FC00001)
    assert (slot, ovf) == (0x7F800000, True)


def test_underflow_and_zero_are_plus_zero():
    # zero operands leave the dst alone
    slot, ovf, flush = one_datum(arith.ELWADD, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                                 exp8(1, 0x200, 0), exp8(1, 0x200, 0), 0x00800000)
    assert (slot, ovf, flush) == (0x00800000, False, False)
    # 2^-126 - 1.5*2^-126 = -2^-127 has exponent field 0, so it flushes to +0
    slot, ovf, flush = one_datum(arith.ELWMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                                 exp8(1, 0x200, 64), exp8(0, 0, 64), 0x00800000)
    assert (slot, ovf, flush) == (0, False, True)
    # a product of exponent fields 63 and 63 underflows in the lane, leaving the dst alone
    slot, ovf, flush = one_datum(arith.ELWMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 0,
                                 exp8(1, 0x200, 63), exp8(0, 0, 63), 0x00800000)
    assert (slot, ovf, flush) == (0x00800000, False, False)
    # x - x is +0 whatever the signs
    slot, _, flush = one_datum(arith.ELWSUB, arith.OPND_EXP8, arith.ACC_FP32, 0, 1,
                               exp8(1, 0x123, 140), exp8(1, 0x123, 140), 0)
    assert (slot, flush) == (0, False)


def test_int8_saturates_at_both_ends():
    big = 0x7F
    small = 0x80
    assert one_datum(arith.MATMUL, arith.OPND_INT8, arith.ACC_INT32, 0, 0,
                     [big] * 16, [big] * 16, 0x7FFFFF00) == (0x7FFFFFFF, True, False)
    assert one_datum(arith.MATMUL, arith.OPND_INT8, arith.ACC_INT32, 0, 0,
                     [small] * 16, [big] * 16, 0x80000100) == (0x80000000, True, False)
    assert one_datum(arith.MATMUL, arith.OPND_INT8, arith.ACC_INT32, 0, 1,
                     [small] * 16, [small] * 16, 0x80000000) == (16 * 128 * 128, False, False)
    assert one_datum(arith.ELWSUB, arith.OPND_INT8, arith.ACC_INT32, 0, 0,
                     small, big, 5) == ((5 - 255) & arith.SLOT_MASK, False, False)


def test_fp16_into_fp32_empty_lane_keeps_exponent_97():
    # with fp16 operands into fp32 an all-zero lane still has exponent 97, so a dst of
    # exponent 96 is aligned to it: 0x800001 shifted by one is a tie that rounds up
    slot, _, _ = one_datum(arith.MATMUL, arith.OPND_FP16, arith.ACC_FP32, 0, 0,
                           [0], [0], 0x30000001)
    assert slot == 0x30000002


def test_throughput_report():
    rng = np.random.default_rng(7)
    a_tile = random_operands(rng, (1000, 16, 16), arith.OPND_EXP8)
    b_block = random_operands(rng, (1000, ROWS, 16), arith.OPND_EXP8)
    dst = random_slots(rng, (1000, ROWS, 16), arith.ACC_FP32, 127)
    start = time.perf_counter()
    got = arith.apply_instruction(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 0, a_tile, b_block, None, dst)
    elapsed = time.perf_counter() - start
    print(f"vectorized MATMUL: {elapsed / got.slots.size * 1e6:.2f} us per datum")
    compare_blocks((arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 0), a_tile[:4], b_block[:4], None, dst[:4])

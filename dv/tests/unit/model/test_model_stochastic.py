import sys
import time
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import mxu_arith as arith  # noqa: E402
import mxu_arith_exact as exact  # noqa: E402
import mxu_arith_scalar as scalar  # noqa: E402
import mxu_model as mm  # noqa: E402

ROWS = 8
MASK = 0xFFFFFFFF


# generators, from the Interface chapter in plain integers

def plain_xorshift(x):
    x ^= (x << 13) & MASK
    x ^= x >> 17
    x ^= (x << 5) & MASK
    return x


def plain_key(unit, lane):
    step = 0x9E3779B9 if unit == "math" else 0x85EBCA6B
    return step * (lane + 1) % (1 << 32)


def plain_seeded(unit, lanes, seed):
    return [(seed ^ plain_key(unit, lane)) or plain_key(unit, lane) for lane in range(lanes)]


def test_xorshift_matches_plain_integers():
    rng = np.random.default_rng(40)
    states = [1, 2, 0x80000000, MASK, 0x12345678, 0xDEADBEEF] + [int(x) for x in rng.integers(1, 1 << 32, 2000)]
    stepped = mm.xorshift(np.array(states, dtype=np.int64))
    assert [int(x) for x in stepped] == [plain_xorshift(x) for x in states]
    # the classic xorshift32 sequence from 1 starts 270369, 67634689, 2647435461
    assert [int(mm.xorshift(1)), int(mm.xorshift(270369)), int(mm.xorshift(67634689))] == [
        270369, 67634689, 2647435461]
    assert int(mm.xorshift(0)) == 0


def test_generator_steps_give_the_upper_half():
    generators = mm.Generators(mm.MATH_KEY_STEP, 16 * ROWS)
    generators.reseed(0xCAFEF00D)
    plain = plain_seeded("math", 16 * ROWS, 0xCAFEF00D)
    random = generators.steps(300)
    for index in range(300):
        plain = [plain_xorshift(x) for x in plain]
        assert [int(r) for r in random[index]] == [x >> 16 for x in plain]
    assert [int(x) for x in generators.state] == plain
    ahead = generators.copy()
    assert np.array_equal(ahead.steps(5), generators.steps(5))
    ahead.steps(1)
    assert [int(x) for x in generators.state] != [int(x) for x in ahead.state]


@pytest.mark.parametrize("rows", [1, 2, 4, 8, 16])
def test_lane_constants(rows):
    for unit, step, lanes in (("math", mm.MATH_KEY_STEP, 16 * rows), ("pack", mm.PACK_KEY_STEP, mm.PACK_LANES)):
        keys = [int(k) for k in mm.lane_keys(step, lanes)]
        assert keys == [plain_key(unit, lane) for lane in range(lanes)]
        assert len(set(keys)) == lanes
        # an odd step is invertible modulo 2^32, which keeps the lanes distinct and nonzero; only the
        # constants of even l are odd themselves
        assert step & 1
        assert all(key != 0 for key in keys)
    model = mm.MxuModel(rows=rows)
    assert model.generator_state("math").shape == (16 * rows,)
    assert model.generator_state(mm.ENG_PACK).shape == (mm.PACK_LANES,)


def test_reseed_and_reset():
    model = mm.MxuModel(rows=ROWS)
    # reset loads every generator as a reseed with seed 0, which is K(l) itself
    assert [int(x) for x in model.generator_state("math")] == [plain_key("math", lane) for lane in range(128)]
    assert [int(x) for x in model.generator_state("pack")] == [plain_key("pack", lane) for lane in range(64)]
    generators = mm.Generators(mm.PACK_KEY_STEP, mm.PACK_LANES)
    for seed in (1, MASK, 0x13579BDF):
        generators.reseed(seed)
        assert [int(x) for x in generators.state] == plain_seeded("pack", 64, seed)
    # a seed equal to K(5) would load 0 into lane 5, which gets K(5) instead
    generators.reseed(plain_key("pack", 5))
    assert int(generators.state[5]) == plain_key("pack", 5)
    assert int(generators.state[4]) == plain_key("pack", 4) ^ plain_key("pack", 5)
    model.math_generators.steps(7)
    model.pack_generators.steps(3)
    model.reset()
    assert [int(x) for x in model.generator_state("math")] == plain_seeded("math", 128, 0)
    assert [int(x) for x in model.generator_state("pack")] == plain_seeded("pack", 64, 0)


# command fields at the word and bit the Interface chapter gives

def test_command_fields():
    words = [mm.OPC_MATH, 1 << 28, 0, 0, 0, 0, 0, 0x89ABCDEF]
    command = mm.from_words(words)
    assert (command.stochastic, command.reseed, command.seed) == (1, 0, 0x89ABCDEF)
    words[1] = 1 << 29
    assert (mm.from_words(words).stochastic, mm.from_words(words).reseed) == (0, 1)
    words = [mm.OPC_PACK | 1 << 31, 0, 0, 0, 0, 0, 0, 0x01234567]
    command = mm.from_words(words)
    assert (command.stochastic, command.reseed, command.seed, command.relu) == (1, 0, 0x01234567, 0)
    words = [mm.OPC_PACK, 1 << 31, 0, 0, 0, 0, 0, 0]
    command = mm.from_words(words)
    assert (command.stochastic, command.reseed, command.n_count) == (0, 1, 0)
    math = mm.math(op=mm.MATMUL, acc_fmt=mm.ACC_BF16, passes=1, m_count=1, n_count=1, k_steps=1, tag=9)
    changed = mm.with_rounding(math, reseed=1, seed=0x55AA55AA)
    assert changed.words[1] == math.words[1] | 3 << 28
    assert changed.words[7] == 0x55AA55AA
    assert changed.words[:1] + changed.words[2:7] == math.words[:1] + math.words[2:7]
    pack = mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, m_count=1, n_count=1)
    assert mm.with_rounding(pack, stochastic=1, reseed=1, seed=7).words == [
        pack.words[0] | 1 << 31, pack.words[1] | 1 << 31] + pack.words[2:7] + [7]
    with pytest.raises(ValueError):
        mm.with_rounding(mm.dma(rows=1, row_bytes=16))


# the rounding rule on the Numerics chapter's examples

def one_math(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot, random):
    """(slot, overflow, flush) of one datum, asserted equal in all three implementations."""
    a_tile = np.zeros((16, 16), dtype=np.int64)
    b_block = np.zeros((1, 16), dtype=np.int64)
    a_elw = np.zeros((1, 16), dtype=np.int64)
    if op == arith.MATMUL:
        a_words = list(a_words) + [0] * (16 - len(a_words))
        b_words = list(b_words) + [0] * (16 - len(b_words))
        a_tile[:, 0], b_block[0] = a_words, b_words
    else:
        a_elw[0, 0], b_block[0, 0] = a_words, b_words
    randoms = None if random is None else np.full((1, 16), random)
    model = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw,
                                    np.full((1, 16), slot, dtype=np.int64), randoms)
    vector = (int(model.slots[0, 0]), bool(model.overflow[0, 0]), bool(model.flush[0, 0]))
    if op == arith.MATMUL:
        plain = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, None, None, slot, random)
    else:
        plain = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear, None, None, a_words, b_words, slot, random)
    rational = exact.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot, random=random)
    assert vector == plain == rational, f"vector {vector}, scalar {plain}, exact {rational}"
    return vector


def word(sign, man, exp):
    return int(arith.make_operand(sign, man, exp))


ONE = word(0, 0, 127)
FP16_ONE = word(0, 0, 15)


@pytest.mark.parametrize("random,expected", [(0, 0x3F80), (0xBFFF, 0x3F80), (0xC000, 0x3F81), (0xFFFF, 0x3F81)])
def test_bf16_example(random, expected):
    # 1.0 plus the product 2^-9: f is a quarter of a unit, F = 0x4000
    assert one_math(arith.MATMUL, arith.OPND_EXP8, arith.ACC_BF16, 0, 0, [word(0, 0, 118)], [ONE], 0x3F800000,
                    random) == (expected << 16, False, False)
    assert one_math(arith.ELWADD, arith.OPND_EXP8, arith.ACC_BF16, 0, 0, word(0, 0, 118), 0, 0x3F800000,
                    random) == (expected << 16, False, False)


def test_math_rounding_rules():
    # a nearest BF16 instruction of the same data always gives 1.0
    assert one_math(arith.MATMUL, arith.OPND_EXP8, arith.ACC_BF16, 0, 0, [word(0, 0, 118)], [ONE], 0x3F800000,
                    0)[0] == 0x3F800000
    # an exact result is never changed, whatever R
    for random in (0, 0xFFFF):
        assert one_math(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 1, word(0, 0x155, 16), 0, 0,
                        random) == (0x41550000, False, False)
    # the terms keep 23 fractional bits: FP16 1 + 2^-14 has F = 0x1000, so R = 0xF000 carries and 0xEFFF
    # does not, where a term rounded to 10 fractional bits would have vanished
    assert one_math(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0, word(0, 0, 1), 0, 0x3C000000,
                    0xF000)[0] == 0x3C010000
    assert one_math(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0, word(0, 0, 1), 0, 0x3C000000,
                    0xEFFF)[0] == 0x3C000000
    assert one_math(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0, word(0, 0, 1), 0, 0x3C000000,
                    None)[0] == 0x3C000000
    # a negative sum rounds its magnitude: -(1 + 2^-9) goes to -(1 + 2^-7) or -1
    assert one_math(arith.ELWSUB, arith.OPND_EXP8, arith.ACC_BF16, 0, 1, word(1, 0, 127), word(0, 0, 118), 0,
                    0xC000)[0] == 0xBF810000
    assert one_math(arith.ELWSUB, arith.OPND_EXP8, arith.ACC_BF16, 0, 1, word(1, 0, 127), word(0, 0, 118), 0,
                    0xBFFF)[0] == 0xBF800000
    # the FP16 clamp is tested after the increment: all ones at exponent 31 plus a little
    assert one_math(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0, word(0, 0, 10), 0, 0x7FFF0000,
                    0xFFFF) == (0x7FFF0000, True, False)
    assert one_math(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 0, word(0, 0, 10), 0, 0x7FFF0000,
                    0) == (0x7FFF0000, False, False)
    # BF16 overflow to infinity after the increment
    assert one_math(arith.ELWADD, arith.OPND_EXP8, arith.ACC_BF16, 0, 0, word(0, 0, 240), 0, 0x7F7F0000,
                    0xFFFF) == (0x7F800000, True, False)
    assert one_math(arith.ELWADD, arith.OPND_EXP8, arith.ACC_BF16, 0, 0, word(0, 0, 240), 0, 0x7F7F0000,
                    0) == (0x7F7F0000, False, False)
    # a result that cancels exactly is +0 and no flush
    assert one_math(arith.ELWSUB, arith.OPND_EXP8, arith.ACC_BF16, 0, 1, word(1, 0x128, 140), word(1, 0x128, 140),
                    0, 0xFFFF) == (0, False, False)
    with pytest.raises(ValueError):
        arith.apply_instruction(arith.MATMUL, arith.OPND_EXP8, arith.ACC_FP32, 0, 1, np.zeros((16, 16)),
                                np.zeros((1, 16)), None, np.zeros((1, 16)), np.zeros((1, 16)))
    with pytest.raises(ValueError):
        arith.apply_instruction(arith.MATMUL, arith.OPND_EXP8, arith.ACC_BF16, 0, 1, np.zeros((16, 16)),
                                np.zeros((1, 16)), None, np.zeros((1, 16)), np.full((1, 16), 1 << 16))


# random data, the three implementations against each other

STOCHASTIC_FORMATS = ((arith.OPND_EXP8, arith.ACC_BF16), (arith.OPND_FP16, arith.ACC_FP16))
TOP_EXP = {arith.OPND_EXP8: 255, arith.OPND_FP16: 31}
BLOCKS = {arith.MATMUL: 3, arith.ELWMUL: 6, arith.ELWADD: 8, arith.ELWSUB: 8}
LIMIT_R = np.array([0, 1, 0x1000, 0x2000, 0x4000, 0x7FFF, 0x8000, 0xBFFF, 0xC000, 0xE000, 0xF000, 0xF800, 0xFFFF])


def math_modes():
    for op in range(4):
        for opnd_fmt, acc_fmt in STOCHASTIC_FORMATS:
            for phase in ([0] if op in (arith.ELWADD, arith.ELWSUB) else range(4)):
                for clear in (0, 1):
                    yield op, opnd_fmt, acc_fmt, phase, clear


def math_mode_id(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    return f"{arith.OP_NAMES[op]}-{arith.ACC_NAMES[acc_fmt]}-p{phase}-c{clear}"


def mantissas(rng, shape):
    raw = rng.integers(0, 1024, shape)
    sparse = (1 << rng.integers(0, 10, shape)) | np.where(rng.random(shape) < 0.5, 1 << rng.integers(0, 10, shape), 0)
    kind = rng.integers(0, 5, shape)
    return np.select([kind == 0, kind == 1, kind == 2, kind == 3], [raw, sparse, 0x3FF, raw & 0x3F8], 0)


def operands(rng, shape, opnd_fmt, centre, spread):
    exp = np.clip(centre + rng.integers(-spread, spread + 1, shape), 1, TOP_EXP[opnd_fmt])
    exp = np.where(rng.random(shape) < 0.08, 0, exp)
    return arith.make_operand(rng.integers(0, 2, shape), mantissas(rng, shape), exp)


def dst_slots(rng, shape, acc_fmt, centre):
    """16-bit slots near the result exponent, with random low halves that must be ignored."""
    sign = rng.integers(0, 2, shape)
    if acc_fmt == arith.ACC_FP16:
        exp = np.clip(centre + rng.integers(-13, 14, shape), 0, 31)
        words = ((sign << 15) | (exp << 10) | mantissas(rng, shape)) << 16
    else:
        exp = np.clip(centre + rng.integers(-26, 27, shape), 0, 255)
        words = (sign << 31) | (exp << 23) | (mantissas(rng, shape) >> 3 << 16)
    words = words | rng.integers(0, 1 << 16, shape)
    return np.where(rng.random(shape) < 0.08, 0, words)


def random_numbers(rng, shape):
    return np.where(rng.random(shape) < 0.4, rng.choice(LIMIT_R, shape), rng.integers(0, 1 << 16, shape))


def math_stimulus(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    rng = np.random.default_rng(zlib.crc32(("stochastic " + math_mode_id(mode)).encode()))
    top = TOP_EXP[opnd_fmt]
    bias = 127 if opnd_fmt == arith.OPND_EXP8 else 15
    batches = []
    for _ in range(BLOCKS[op]):
        centre = int(rng.choice([1, 2, 8, top // 2, top // 2 + 4, top - 8, top - 1, top,
                                 int(rng.integers(1, top + 1))]))
        if opnd_fmt == arith.OPND_EXP8 and op in (arith.MATMUL, arith.ELWMUL) and rng.random() < 0.5:
            centre = int(rng.choice([64, 65, 66, 67, 70, 72, 190, 191, 192]))
        spread = int(rng.choice([0, 1, 2, 4, 12, 30]))
        a_tile = operands(rng, (16, 16), opnd_fmt, centre, spread)
        b_block = operands(rng, (ROWS, 16), opnd_fmt, centre, spread)
        a_elw = operands(rng, (ROWS, 16), opnd_fmt, centre, spread)
        scale = 1 if op in (arith.ELWADD, arith.ELWSUB) else 2
        target = scale * (centre - bias) + bias - exact.PHASE_ADJUST[phase]
        batches.append((a_tile, b_block, a_elw, dst_slots(rng, (ROWS, 16), acc_fmt, target),
                        random_numbers(rng, (ROWS, 16))))
    return batches


MATH_EVENTS = {}


@pytest.mark.parametrize("mode", list(math_modes()), ids=math_mode_id)
def test_math_vector_scalar_exact(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    events = MATH_EVENTS.setdefault(math_mode_id(mode), set())
    wrong = []
    count = 0
    for a_tile, b_block, a_elw, dst, random in math_stimulus(mode):
        model = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw, dst, random)
        for i, j in np.ndindex(dst.shape):
            if op == arith.MATMUL:
                a_words, b_words = [int(x) for x in a_tile[:, j]], [int(x) for x in b_block[i]]
                plain = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, None, None,
                                     int(dst[i, j]), int(random[i, j]))
            else:
                a_words, b_words = int(a_elw[i, j]), int(b_block[i, j])
                plain = scalar.datum(op, opnd_fmt, acc_fmt, phase, clear, None, None, a_words, b_words,
                                     int(dst[i, j]), int(random[i, j]))
            rational = exact.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, int(dst[i, j]), events,
                                   int(random[i, j]))
            vector = (int(model.slots[i, j]), bool(model.overflow[i, j]), bool(model.flush[i, j]))
            count += 1
            if not vector == plain == rational:
                wrong.append(f"({i}, {j}) Dst {int(dst[i, j]):#010x} R {int(random[i, j]):#06x}: vector "
                             f"{vector[0]:#010x} {vector[1:]}, scalar {plain[0]:#010x} {plain[1:]}, "
                             f"exact {rational[0]:#010x} {rational[1:]}")
    assert not wrong, f"{len(wrong)} of {count} datums differ in {math_mode_id(mode)}, first: " + "; ".join(wrong[:4])


def test_math_stimulus_reaches_the_rounding_cases():
    reached = set()
    for mode in math_modes():
        if math_mode_id(mode) not in MATH_EVENTS:
            events = MATH_EVENTS.setdefault(math_mode_id(mode), set())
            op, opnd_fmt, acc_fmt, phase, clear = mode
            for a_tile, b_block, a_elw, dst, random in math_stimulus(mode):
                for i, j in np.ndindex(dst.shape):
                    if op == arith.MATMUL:
                        a_words, b_words = [int(x) for x in a_tile[:, j]], [int(x) for x in b_block[i]]
                    else:
                        a_words, b_words = int(a_elw[i, j]), int(b_block[i, j])
                    exact.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, int(dst[i, j]), events,
                                int(random[i, j]))
        reached |= MATH_EVENTS[math_mode_id(mode)]
    needed = {"stochastic exact", "stochastic up", "stochastic down", "stochastic carry at the limit",
              "stochastic truncation at the limit", "lane tie", "lane sum tie", "negative lane tie", "dst tie",
              "lane underflow", "cancelled", "overflow", "flush", "rounded into overflow"}
    assert needed <= reached, f"never reached: {sorted(needed - reached)}"


def test_nearest_results_unchanged_by_the_new_argument():
    rng = np.random.default_rng(77)
    for op in range(4):
        for opnd_fmt, acc_fmt in arith.LEGAL_FORMATS:
            a_tile = rng.integers(0, 1 << 19, (6, 16, 16))
            b_block = rng.integers(0, 1 << 19, (6, ROWS, 16))
            a_elw = rng.integers(0, 1 << 19, (6, ROWS, 16))
            dst = rng.integers(0, 1 << 32, (6, ROWS, 16))
            first = arith.apply_instruction(op, opnd_fmt, acc_fmt, 0, 0, a_tile, b_block, a_elw, dst)
            second = arith.apply_instruction(op, opnd_fmt, acc_fmt, 0, 0, a_tile, b_block, a_elw, dst, None)
            assert np.array_equal(first.slots, second.slots)
            for n, i, j in [(0, 0, 0), (5, ROWS - 1, 15), (3, 2, 7)]:
                if op == arith.MATMUL:
                    expect = scalar.datum(op, opnd_fmt, acc_fmt, 0, 0, a_tile[n, :, j], b_block[n, i], None, None,
                                          dst[n, i, j])
                else:
                    expect = scalar.datum(op, opnd_fmt, acc_fmt, 0, 0, None, None, a_elw[n, i, j], b_block[n, i, j],
                                          dst[n, i, j])
                assert expect[0] == int(first.slots[n, i, j])


# math commands: generator order and persistence

def loaded_model(rows, rng, opnd_fmt):
    model = mm.MxuModel(rows=rows)
    for bank in range(2):
        model.opnd_a[bank] = operands(rng, (mm.P["A_TILES"], 16, 16), opnd_fmt, 120 if opnd_fmt == 0 else 15, 6)
        model.opnd_b[bank] = operands(rng, (mm.P["B_BLOCKS"], rows, 16), opnd_fmt, 120 if opnd_fmt == 0 else 15, 6)
        model.opnd_a_defined[bank] = model.opnd_b_defined[bank] = True
    model.region_valid[:] = True
    acc_fmt = arith.ACC_BF16 if opnd_fmt == arith.OPND_EXP8 else arith.ACC_FP16
    model.acc[:] = dst_slots(rng, model.acc.shape, acc_fmt, 113 if opnd_fmt == 0 else 13)
    model.acc_defined[:] = True
    return model


def replay_math(model, acc, plain_state, c, rows):
    """The MATH loops of the Interface chapter, one scalar datum at a time, with plain generators.

    Every command here has release_step 0, so all of it reads bank 0.
    """
    lanes = 16 * rows
    if c.reseed:
        plain_state[:] = plain_seeded("math", lanes, c.seed)
    for step in range(c.k_steps):
        for phase in range(c.passes):
            for m in range(c.m_count):
                b_block = model.opnd_b[0, (c.b_base + m * c.b_stride) % 8]
                for n in range(c.n_count):
                    random = None
                    if c.stochastic:
                        plain_state[:] = [plain_xorshift(x) for x in plain_state]
                    clear = bool(c.clear) and step == 0 and phase == 0
                    if c.op == arith.MATMUL:
                        a_tile = model.opnd_a[0, (c.a_base + n * c.a_stride) % 4]
                        block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                    else:
                        sub = (c.a_base + m * c.a_stride) % (64 // rows)
                        a_tile = model.opnd_a[0, sub // (16 // rows)]
                        a_row = (sub % (16 // rows)) * rows
                        block = (c.acc_base + m * c.m_stride) % 32
                    for i, j in np.ndindex(rows, 16):
                        if c.stochastic:
                            random = plain_state[16 * i + j] >> 16
                        if c.op == arith.MATMUL:
                            datum = scalar.datum(c.op, c.opnd_fmt, c.acc_fmt, phase, clear, a_tile[:, j], b_block[i],
                                                 None, None, acc[c.half, block, i, j], random)
                        else:
                            datum = scalar.datum(c.op, c.opnd_fmt, c.acc_fmt, phase, clear, None, None,
                                                 a_tile[a_row + i, j], b_block[i, j], acc[c.half, block, i, j], random)
                        acc[c.half, block, i, j] = datum[0]


@pytest.mark.parametrize("rows", [8, 2])
def test_math_commands_step_in_issue_order(rows):
    rng = np.random.default_rng(300 + rows)
    model = loaded_model(rows, rng, arith.OPND_EXP8)
    acc = model.acc.copy()
    plain_state = plain_seeded("math", 16 * rows, 0)
    common = dict(opnd_fmt=arith.OPND_EXP8, acc_fmt=arith.ACC_BF16, half=1)
    commands = [
        # blocks 3 and 4 each take two contributions per K step and pass
        mm.math(op=mm.MATMUL, passes=2, m_count=2, n_count=2, k_steps=2, acc_base=3, m_stride=1, n_stride=0,
                b_stride=1, a_stride=1, clear=1, stochastic=1, reseed=1, seed=0x2468ACE0, **common),
        mm.math(op=mm.ELWMUL, passes=3, m_count=3, n_count=1, k_steps=1, acc_base=3, m_stride=2, a_stride=1,
                b_stride=3, **common),
        mm.math(op=mm.ELWADD, passes=1, m_count=4, n_count=1, k_steps=2, acc_base=2, m_stride=1, a_base=1,
                a_stride=2, b_stride=1, stochastic=1, **common),
        mm.math(op=mm.MATMUL, passes=1, m_count=1, n_count=3, k_steps=1, acc_base=4, n_stride=1, reseed=1,
                seed=plain_key("math", 7), **common),
        mm.math(op=mm.ELWSUB, passes=1, m_count=2, n_count=1, k_steps=3, acc_base=5, m_stride=1, b_base=2,
                stochastic=1, **common),
    ]
    for command in commands:
        assert mm.validate(command, rows) == mm.REFUSE_NONE
        model.push(command)
        model.run()
        replay_math(model, acc, plain_state, command, rows)
        assert [int(x) for x in model.generator_state("math")] == plain_state
        assert np.array_equal(model.acc, acc), f"accumulator differs after {command}"
    # the fourth command only reseeds, giving lane 7 K(7), and the fifth steps six times from there
    fresh = plain_seeded("math", 16 * rows, plain_key("math", 7))
    assert fresh[7] == plain_key("math", 7)
    for _ in range(6):
        fresh = [plain_xorshift(x) for x in fresh]
    assert fresh == plain_state


def test_stochastic_math_stream_speed():
    """A few thousand stochastic instructions through the model, timed against nearest ones."""
    elapsed = {}
    results = {}
    for stochastic in (0, 1):
        model = loaded_model(ROWS, np.random.default_rng(5), arith.OPND_EXP8)
        start = time.process_time()
        model.push(mm.math(op=mm.MATMUL, opnd_fmt=arith.OPND_EXP8, acc_fmt=arith.ACC_BF16, passes=4, m_count=8,
                           n_count=4, k_steps=25, m_stride=4, n_stride=1, b_stride=1, a_stride=1, clear=1,
                           stochastic=stochastic, reseed=1, seed=99))
        model.run()
        elapsed[stochastic] = time.process_time() - start
        results[stochastic] = model.acc[0].copy()
        assert model.status.issued == 3200
    print(f"3200 MATMUL instructions: nearest {elapsed[0]:.2f} s, stochastic {elapsed[1]:.2f} s")
    assert elapsed[1] < 2 * elapsed[0] + 1.0
    assert not np.array_equal(results[0], results[1])


# pack conversions

def one_pack(slot, slot_fmt, out_fmt, random, relu=False):
    """(code, saturated) of one slot, asserted equal in the model, the scalar and the exact conversion."""
    codes, saturated = mm.convert_output(np.array([slot]), slot_fmt, out_fmt, relu,
                                         random=None if random is None else np.array([random]))
    vector = (int(codes[0]), bool(saturated[0]))
    plain = scalar.pack_datum(slot, slot_fmt, out_fmt, relu, random)
    rational = exact.pack_datum(slot, slot_fmt, out_fmt, relu, random)
    assert vector == plain == rational, f"vector {vector}, scalar {plain}, exact {rational}"
    return vector


@pytest.mark.parametrize("slot_fmt", [mm.ACC_FP32, mm.ACC_BF16])
def test_fp16_example(slot_fmt):
    # -2^-30 has f = 2^-6 of the FP16 subnormal unit 2^-24, so F = 0x400
    minus = 0xB0800000
    assert one_pack(minus, slot_fmt, mm.OUT_FP16, 0xFBFF) == (0x8000, False)
    assert one_pack(minus, slot_fmt, mm.OUT_FP16, 0xFC00) == (0x8001, False)
    assert one_pack(minus, slot_fmt, mm.OUT_FP16, 0xFFFF) == (0x8001, False)
    assert one_pack(minus, slot_fmt, mm.OUT_FP16, None) == (0x8000, False)
    assert one_pack(minus, slot_fmt, mm.OUT_FP16, 0xFFFF, relu=True) == (0, False)


def test_pack_rounding_cases():
    # FP16 overflow after the increment: 65519 is below 65520, so nearest gives 65504
    assert one_pack(0x477FEF00, mm.ACC_FP32, mm.OUT_FP16, None) == (0x7BFF, False)
    assert one_pack(0x477FEF00, mm.ACC_FP32, mm.OUT_FP16, 0xFFFF) == (0x7C00, False)
    assert one_pack(0xC77FEF00, mm.ACC_FP32, mm.OUT_FP16, 0) == (0xFBFF, False)
    # 2^16 and more is an infinity in FP16, while BF16 rounds an FP16 slot of exponent 31 (2^16 x 1.m),
    # here with F = 0x2000
    assert one_pack(0x47800000, mm.ACC_FP32, mm.OUT_FP16, 0) == (0x7C00, False)
    assert one_pack(0xFC010000, mm.ACC_FP16, mm.OUT_BF16, 0xDFFF) == (0xC780, False)
    assert one_pack(0xFC010000, mm.ACC_FP16, mm.OUT_BF16, 0xE000) == (0xC781, False)
    # BF16 overflow after the increment
    assert one_pack(0x7F7FFFFF, mm.ACC_FP32, mm.OUT_BF16, 0) == (0x7F7F, False)
    assert one_pack(0x7F7FFFFF, mm.ACC_FP32, mm.OUT_BF16, 0x0001) == (0x7F80, False)
    # E4M3 between 416 and 448 rounds either way without saturation, and above 448 saturates whatever R
    assert one_pack(0x43DF8000, mm.ACC_FP32, mm.OUT_E4M3, 0) == (0x7D, False)
    assert one_pack(0x43DF8000, mm.ACC_FP32, mm.OUT_E4M3, 0xFFFF) == (0x7E, False)
    assert one_pack(0x43E08000, mm.ACC_FP32, mm.OUT_E4M3, 0) == (0x7E, True)
    assert one_pack(0xFF800000, mm.ACC_FP32, mm.OUT_E5M2, 0) == (0xFB, True)
    # INT32 to FP32: 2^24 + 1 is half a unit above 2^24
    assert one_pack(0x01000001, mm.ACC_INT32, mm.OUT_FP32, 0x7FFF) == (0x4B800000, False)
    assert one_pack(0x01000001, mm.ACC_INT32, mm.OUT_FP32, 0x8000) == (0x4B800001, False)
    assert one_pack(0x80000000, mm.ACC_INT32, mm.OUT_FP32, 0xFFFF) == (0xCF000000, False)
    assert one_pack(0xFEFFFFFF, mm.ACC_INT32, mm.OUT_FP32, 0x0001) == (0xCB800000, False)
    # subnormal results: 1.5 x 2^-25 is 0.75 of the FP16 unit, and the FP32 subnormal 2^-136 is 2^-3 of the
    # BF16 unit
    assert one_pack(0x33400000, mm.ACC_FP32, mm.OUT_FP16, 0x3FFF) == (0x0000, False)
    assert one_pack(0x33400000, mm.ACC_FP32, mm.OUT_FP16, 0x4000) == (0x0001, False)
    assert one_pack(0x00002000, mm.ACC_FP32, mm.OUT_BF16, 0xDFFF) == (0x0000, False)
    assert one_pack(0x00002000, mm.ACC_FP32, mm.OUT_BF16, 0xE000) == (0x0001, False)
    # a carry out of the subnormals gives the smallest normal
    assert one_pack(0x387FFFFF, mm.ACC_FP32, mm.OUT_FP16, 0x0100) == (0x0400, False)
    # NaNs, infinities, zeros, copies and exact widenings do not depend on R
    for random in (0, 0xFFFF):
        assert one_pack(0xFFC12345, mm.ACC_FP32, mm.OUT_BF16, random) == (0xFFC0, False)
        assert one_pack(0x7F800001, mm.ACC_FP32, mm.OUT_FP16, random) == (0x7E00, False)
        assert one_pack(0xFF800000, mm.ACC_FP32, mm.OUT_FP16, random) == (0xFC00, False)
        assert one_pack(0x80000000, mm.ACC_FP32, mm.OUT_E4M3, random) == (0x80, False)
        assert one_pack(0x80000000, mm.ACC_FP16, mm.OUT_BF16, random) == (0x0000, False)
        assert one_pack(0xFFC12345, mm.ACC_BF16, mm.OUT_FP32, random) == (0xFFC10000, False)
        assert one_pack(0x3F812345, mm.ACC_FP32, mm.OUT_FP32, random) == (0x3F812345, False)
        assert one_pack(0x3C01FFFF, mm.ACC_FP16, mm.OUT_FP16, random) == (0x3C01, False)
        assert one_pack(0x3F800001, mm.ACC_FP32, mm.OUT_BF16, random) == (0x3F80 + (random > 0xFF00), False)


ROUNDING_PAIRS = [(slot_fmt, out_fmt) for slot_fmt, outs in mm.PACK_PAIRS.items() for out_fmt in outs
                  if out_fmt not in (mm.OUT_INT8, mm.OUT_INT32)]


def pack_slots(rng, count, slot_fmt, out_fmt):
    """Slots around the output's subnormal, normal and largest ranges, with sparse and full fractions."""
    if slot_fmt == mm.ACC_INT32:
        magnitude = rng.integers(0, 1 << 32, count) >> rng.integers(0, 32, count)
        magnitude = np.where(rng.random(count) < 0.3, (1 << rng.integers(0, 31, count)) + rng.integers(-3, 4, count),
                             magnitude)
        value = np.where(rng.random(count) < 0.5, -magnitude, magnitude)
        return value & 0xFFFFFFFF
    precision, smallest = mm.ROUNDED_OUTPUTS[out_fmt]
    largest = {mm.OUT_FP32: 127, mm.OUT_BF16: 127, mm.OUT_FP16: 15, mm.OUT_E4M3: 8, mm.OUT_E5M2: 15}[out_fmt]
    centre = rng.choice([smallest - precision - 2, smallest - 1, smallest, largest, largest + 1], count)
    exponent = centre + rng.integers(-3, 4, count)
    exponent = np.where(rng.random(count) < 0.2, rng.integers(-149, 129, count), exponent)
    fraction = rng.integers(0, 1 << 23, count)
    sparse = (1 << rng.integers(0, 23, count)) | ((1 << 23) - (1 << rng.integers(0, 23, count)))
    fraction = np.where(rng.random(count) < 0.4, sparse & ((1 << 23) - 1), fraction)
    sign = rng.integers(0, 2, count)
    field = np.clip(exponent + 127, 0, 255)
    bits = (sign << 31) | (field << 23) | fraction
    special = rng.random(count)
    bits = np.where(special < 0.02, (sign << 31) | 0x7F800000, bits)
    bits = np.where((special >= 0.02) & (special < 0.04), bits | 0x7F800000, bits)
    bits = np.where((special >= 0.04) & (special < 0.06), sign << 31, bits)
    if slot_fmt == mm.ACC_FP16:
        field = np.clip(exponent + 15, 0, 31)
        bits = ((sign << 15) | (field << 10) | (fraction >> 13)) << 16
    return bits | rng.integers(0, 1 << 16, count)


PACK_EVENTS = {}


OUT_NAMES = ("FP32", "BF16", "FP16", "E4M3", "E5M2")


@pytest.mark.parametrize("pair", ROUNDING_PAIRS, ids=lambda pair: f"{arith.ACC_NAMES[pair[0]]}-{OUT_NAMES[pair[1]]}")
def test_pack_vector_scalar_exact(pair):
    slot_fmt, out_fmt = pair
    rng = np.random.default_rng(zlib.crc32(f"pack {slot_fmt} {out_fmt}".encode()))
    events = PACK_EVENTS.setdefault(pair, set())
    wrong = []
    count = 3000
    for relu in (False, True):
        slots = pack_slots(rng, count, slot_fmt, out_fmt)
        random = random_numbers(rng, count)
        for mode in (random, None):
            codes, saturated = mm.convert_output(slots, slot_fmt, out_fmt, relu, random=mode)
            for index in range(count):
                r = None if mode is None else int(mode[index])
                plain = scalar.pack_datum(int(slots[index]), slot_fmt, out_fmt, relu, r)
                rational = exact.pack_datum(int(slots[index]), slot_fmt, out_fmt, relu, r,
                                            events if mode is not None else None)
                vector = (int(codes[index]), bool(saturated[index]))
                if not vector == plain == rational:
                    wrong.append(f"slot {int(slots[index]):#010x} relu {relu} R {r}: vector {vector}, "
                                 f"scalar {plain}, exact {rational}")
    assert not wrong, f"{len(wrong)} of {4 * count} slots differ, first: " + "; ".join(wrong[:4])


def test_pack_stimulus_reaches_the_rounding_cases():
    reached = set()
    for pair in ROUNDING_PAIRS:
        if pair not in PACK_EVENTS:
            test_pack_vector_scalar_exact(pair)
        reached |= PACK_EVENTS[pair]
    needed = {"stochastic exact", "stochastic up", "stochastic down", "stochastic carry at the limit",
              "stochastic truncation at the limit", "subnormal", "rounded to zero", "overflow to infinity",
              "saturation"}
    assert needed <= reached, f"never reached: {sorted(needed - reached)}"


# pack beats

def plain_pack_beats(m_count, n_count, rows):
    """[(lane, m, n, i, j) of every carried lane] of every beat, transcribed from the Interface chapter."""
    beats = []
    for m in range(m_count):
        n = 0
        while n < n_count:
            if n < n_count - 1:
                pair = 1 if rows == 1 else 2
                for b in range(rows // pair):
                    beats.append([(16 * q + j, m, n + q % 2, b * pair + q // 2, j)
                                  for q in range(2 * pair) for j in range(16)])
                n += 2
            else:
                single = min(rows, 4)
                for b in range(rows // single):
                    beats.append([(16 * q + j, m, n, b * single + q, j) for q in range(single) for j in range(16)])
                n += 1
    return beats


@pytest.mark.parametrize("rows", [1, 2, 4, 8, 16])
def test_pack_lanes(rows):
    for m_count, n_count in [(1, 1), (1, 2), (1, 3), (2, 5), (3, 32), (32, 1), (32, 32)]:
        lanes = mm.pack_lanes(m_count, n_count, rows)
        beats = plain_pack_beats(m_count, n_count, rows)
        assert lanes.shape == (len(beats), 64)
        for beat, carried in enumerate(beats):
            expected = np.full(64, -1)
            for lane, m, n, i, j in carried:
                expected[lane] = ((m * n_count + n) * rows + i) * 16 + j
            assert np.array_equal(lanes[beat], expected), f"beat {beat} of {m_count} x {n_count}"
        # every slot of the command is converted exactly once
        carried = np.sort(lanes[lanes >= 0])
        assert np.array_equal(carried, np.arange(m_count * n_count * rows * 16))
    # a pair takes ROWS / 2 beats (1 at ROWS = 1) and a single block ROWS / min(ROWS, 4)
    assert mm.pack_lanes(1, 3, rows).shape[0] == max(rows // 2, 1) + rows // min(rows, 4)


def replay_pack(model, plain_state, c, rows):
    """The expected output words of a PACK command, with plain generators stepped per beat."""
    if c.reseed:
        plain_state[:] = plain_seeded("pack", 64, c.seed)
    random = np.zeros((c.m_count, c.n_count, rows, 16), dtype=np.int64)
    if c.stochastic:
        for carried in plain_pack_beats(c.m_count, c.n_count, rows):
            plain_state[:] = [plain_xorshift(x) for x in plain_state]
            for lane, m, n, i, j in carried:
                random[m, n, i, j] = plain_state[lane] >> 16
    words = {}
    width = mm.OUT_BYTES[c.out_fmt]
    for m, n, i, j in np.ndindex(random.shape):
        block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
        slot = int(model.acc[c.half, block, i, j])
        code = scalar.pack_datum(slot, c.slot_fmt, c.out_fmt, bool(c.relu),
                                 int(random[m, n, i, j]) if c.stochastic else None)[0]
        address = c.spad_addr + (m * rows + i) * c.row_stride + (n * 16 + j) * width
        words[address] = code
    return words


@pytest.mark.parametrize("rows", [1, 8, 16])
def test_pack_commands_step_per_beat(rows):
    rng = np.random.default_rng(500 + rows)
    model = mm.MxuModel(rows=rows)
    model.acc[:] = rng.integers(0, 1 << 32, model.acc.shape)
    model.acc[1, :, :, :8] = pack_slots(rng, 32 * rows * 8, mm.ACC_FP32, mm.OUT_E5M2).reshape(32, rows, 8)
    model.acc_defined[:] = True
    plain_state = plain_seeded("pack", 64, 0)
    math_state = model.generator_state("math")
    common = dict(spad_addr=0x1000, row_stride=0x400, half=1, m_stride=3, n_stride=1)
    commands = [
        mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, m_count=2, n_count=3, stochastic=1, reseed=1,
                seed=0x0BADCAFE, acc_base=1, **common),
        mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E5M2, m_count=3, n_count=5, stochastic=1, relu=1, **common),
        mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP16, m_count=1, n_count=2, **common),
        mm.pack(slot_fmt=mm.ACC_FP16, out_fmt=mm.OUT_E4M3, m_count=2, n_count=1, stochastic=1, acc_base=7, **common),
        mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, m_count=1, n_count=4, reseed=1, seed=77, **common),
        mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_FP32, m_count=2, n_count=2, stochastic=1, **common),
        mm.pack(slot_fmt=mm.ACC_BF16, out_fmt=mm.OUT_BF16, m_count=1, n_count=3, stochastic=1, **common),
        mm.pack(slot_fmt=mm.ACC_BF16, out_fmt=mm.OUT_FP16, m_count=4, n_count=7, stochastic=1, acc_base=9, **common),
    ]
    for command in commands:
        assert mm.validate(command, rows) == mm.REFUSE_NONE
        model.push(command)
        model.run()
        if command.out_fmt == mm.OUT_INT8:
            if command.reseed:
                plain_state[:] = plain_seeded("pack", 64, command.seed)
        else:
            width = mm.OUT_BYTES[command.out_fmt]
            for address, code in replay_pack(model, plain_state, command, rows).items():
                got = int.from_bytes(model.spad[address:address + width].tobytes(), "little")
                assert got == code, f"{command}: word at {address:#x} is {got:#x}, expected {code:#x}"
        assert [int(x) for x in model.generator_state("pack")] == plain_state
    assert np.array_equal(model.generator_state("math"), math_state)

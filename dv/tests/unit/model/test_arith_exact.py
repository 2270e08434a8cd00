import sys
import zlib
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import mxu_arith as arith  # noqa: E402
import mxu_arith_exact as exact  # noqa: E402
import mxu_model as mm  # noqa: E402

ROWS = 8
BLOCKS = {arith.MATMUL: 4, arith.ELWMUL: 12, arith.ELWADD: 12, arith.ELWSUB: 12}
TOP_EXP = {arith.OPND_EXP8: 255, arith.OPND_FP16: 31}


def modes():
    for op in range(4):
        for opnd_fmt, acc_fmt in arith.LEGAL_FORMATS:
            for phase in ([0] if op in (arith.ELWADD, arith.ELWSUB) else range(4)):
                for clear in (0, 1):
                    yield op, opnd_fmt, acc_fmt, phase, clear


def mode_id(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    return f"{arith.OP_NAMES[op]}-{arith.OPND_NAMES[opnd_fmt]}-{arith.ACC_NAMES[acc_fmt]}-p{phase}-c{clear}"


# stimulus that makes ties and limits likely

def mantissas(rng, shape):
    """Random, sparse, all-ones and BF16-like mantissas, so that aligned terms often end in a half unit."""
    raw = rng.integers(0, 1024, shape)
    sparse = (1 << rng.integers(0, 10, shape)) | np.where(rng.random(shape) < 0.5, 1 << rng.integers(0, 10, shape), 0)
    kind = rng.integers(0, 5, shape)
    return np.select([kind == 0, kind == 1, kind == 2, kind == 3], [raw, sparse, 0x3FF, raw & 0x3F8], 0)


def operands(rng, shape, opnd_fmt, centre, spread):
    if opnd_fmt == arith.OPND_INT8:
        return rng.choice([0x00, 0x01, 0x7F, 0x80, 0xFF], shape) if rng.random() < 0.3 else rng.integers(0, 256, shape)
    top = TOP_EXP[opnd_fmt]
    exp = np.clip(centre + rng.integers(-spread, spread + 1, shape), 1, top)
    exp = np.where(rng.random(shape) < 0.08, 0, exp)
    return arith.make_operand(rng.integers(0, 2, shape), mantissas(rng, shape), exp)


def slots(rng, shape, acc_fmt, centre):
    """Dst slots near the exponent centre, with random low halves in 16-bit formats."""
    sign = rng.integers(0, 2, shape)
    if acc_fmt == arith.ACC_INT32:
        near = rng.choice([0, 0x7FFFFFFF, 0x80000000], shape) + rng.integers(-40000, 40000, shape)
        return np.where(rng.random(shape) < 0.5, near, rng.integers(0, 1 << 32, shape)) & arith.SLOT_MASK
    if acc_fmt == arith.ACC_FP16:
        exp = np.clip(centre + rng.integers(-13, 14, shape), 0, 31)
        words = ((sign << 15) | (exp << 10) | mantissas(rng, shape)) << 16
    else:
        exp = np.clip(centre + rng.integers(-26, 27, shape), 0, 255)
        man = np.where(rng.random(shape) < 0.5, rng.integers(0, 1 << 23, shape), mantissas(rng, shape) << 13)
        man = np.where(rng.random(shape) < 0.3, man | 1 << rng.integers(0, 23, shape), man)
        words = (sign << 31) | (exp << 23) | man
    words = words | np.where(acc_fmt == arith.ACC_FP32, 0, rng.integers(0, 1 << 16, shape))
    return np.where(rng.random(shape) < 0.08, 0, words)


def result_centre(opnd_fmt, acc_fmt, centre, op):
    """The biased slot exponent of a typical result, from the operand exponent centre."""
    if op in (arith.ELWADD, arith.ELWSUB):
        offset = centre - exact.OPERAND_BIAS.get(opnd_fmt, 0)
    else:
        offset = 2 * (centre - exact.OPERAND_BIAS.get(opnd_fmt, 0))
    return offset + exact.SLOT_BIAS.get(acc_fmt, 0)


def stimulus(mode):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    rng = np.random.default_rng(zlib.crc32(("exact " + mode_id(mode)).encode()))
    batches = []
    for _ in range(BLOCKS[op]):
        top = TOP_EXP.get(opnd_fmt, 255)
        centre = int(rng.choice([1, 2, 8, top // 2, top // 2 + 4, top - 8, top - 1, top,
                                 int(rng.integers(1, top + 1))]))
        if opnd_fmt == arith.OPND_EXP8 and op in (arith.MATMUL, arith.ELWMUL) and rng.random() < 0.5:
            centre = int(rng.choice([64, 65, 66, 67, 70, 72, 190, 191, 192]))
        spread = int(rng.choice([0, 1, 2, 4, 12, 30]))
        a_tile = operands(rng, (16, 16), opnd_fmt, centre, spread)
        b_block = operands(rng, (ROWS, 16), opnd_fmt, centre, spread)
        a_elw = operands(rng, (ROWS, 16), opnd_fmt, centre, spread)
        target = result_centre(opnd_fmt, acc_fmt, centre, op) - exact.PHASE_ADJUST[phase]
        dst = slots(rng, (ROWS, 16), acc_fmt, target)
        batches.append((a_tile, b_block, a_elw, dst))
    return batches


def exact_block(mode, a_tile, b_block, a_elw, dst, events=None):
    op, opnd_fmt, acc_fmt, phase, clear = mode
    result = np.zeros((3,) + dst.shape, dtype=np.int64)
    for i, j in np.ndindex(dst.shape):
        if op == arith.MATMUL:
            a_words, b_words = [int(x) for x in a_tile[:, j]], [int(x) for x in b_block[i, :]]
        else:
            a_words, b_words = int(a_elw[i, j]), int(b_block[i, j])
        result[:, i, j] = exact.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, int(dst[i, j]), events)
    return result


EVENTS = {}


@pytest.mark.parametrize("mode", list(modes()), ids=mode_id)
def test_model_against_exact(mode):
    """The vectorized model and the rational checker agree on every datum, flags included."""
    op, opnd_fmt, acc_fmt, phase, clear = mode
    wrong = []
    for a_tile, b_block, a_elw, dst in stimulus(mode):
        model = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw, dst)
        expected = exact_block(mode, a_tile, b_block, a_elw, dst, EVENTS.setdefault(mode_id(mode), set()))
        for index in np.ndindex(dst.shape):
            got = (int(model.slots[index]), int(model.overflow[index]), int(model.flush[index]))
            want = tuple(int(x) for x in expected[(slice(None),) + index])
            if got != want:
                wrong.append(f"{index} Dst {int(dst[index]):#010x}: model {got[0]:#010x} {got[1:]}, "
                             f"exact {want[0]:#010x} {want[1:]}")
    assert not wrong, f"{len(wrong)} datums differ in {mode_id(mode)}, first: " + "; ".join(wrong[:6])


def test_stimulus_reaches_every_rounding_step():
    """The stimulus must meet a tie at every rounding step and every limit (reusing the comparisons' events)."""
    reached = set()
    for mode in modes():
        if mode_id(mode) not in EVENTS:
            for batch in stimulus(mode):
                exact_block(mode, *batch, EVENTS.setdefault(mode_id(mode), set()))
        reached |= EVENTS[mode_id(mode)]
    needed = {"lane tie", "lane sum tie", "negative lane tie", "dst tie", "final tie", "lane underflow",
              "empty lane", "cancelled", "overflow", "flush"}
    assert needed <= reached, f"never reached: {sorted(needed - reached)}"


# rules stated in the Numerics chapter, checked on both implementations

def one(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot):
    """(slot, overflow, flush) from the checker, asserted equal to the model's."""
    a_tile = np.zeros((16, 16), dtype=np.int64)
    b_block = np.zeros((1, 16), dtype=np.int64)
    a_elw = np.zeros((1, 16), dtype=np.int64)
    if op == arith.MATMUL:
        a_words = list(a_words) + [0] * (16 - len(a_words))
        b_words = list(b_words) + [0] * (16 - len(b_words))
        a_tile[:, 0], b_block[0] = a_words, b_words
    else:
        a_elw[0, 0], b_block[0, 0] = a_words, b_words
    model = arith.apply_instruction(op, opnd_fmt, acc_fmt, phase, clear, a_tile, b_block, a_elw,
                                    np.full((1, 16), slot, dtype=np.int64))
    got = (int(model.slots[0, 0]), bool(model.overflow[0, 0]), bool(model.flush[0, 0]))
    want = exact.datum(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot)
    assert got == want, f"model {got}, exact {want}"
    return want


def fp16(sign, man, exp):
    return int(arith.make_operand(sign, man, exp))


def test_bf16_single_rounding_example():
    # the chapter's example: BF16 1.0 plus 1.5 x 2^-8 rounds once to 0x3F81
    assert one(arith.MATMUL, arith.OPND_EXP8, arith.ACC_BF16, 0, 0, [fp16(0, 0x200, 119)], [fp16(0, 0, 127)],
               0x3F800000) == (0x3F810000, False, False)


def test_fp16_clamp_counted_after_rounding():
    # one unit added to exponent 31 with a mantissa of 0x3FE is exact, all ones, and not counted
    assert one(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 1, fp16(0, 0x3FE, 31), fp16(0, 0, 21),
               0) == (0x7FFF0000, False, False)
    # all ones at 31 plus half a unit rounds into exponent 32, the clamp, and is counted
    assert one(arith.ELWADD, arith.OPND_FP16, arith.ACC_FP16, 0, 1, fp16(1, 0x3FF, 31), fp16(1, 0, 20),
               0) == (0xFFFF0000, True, False)


def test_fidelity_phases_sum_to_the_full_product():
    # four passes of ELWMUL add A_hi B_hi, A_lo B_hi, A_hi B_lo and A_lo B_lo; man[0] of A is never used
    a, b = fp16(0, 0x3FF, 127), fp16(0, 0x3FF, 127)
    slot = 0
    for phase in range(4):
        slot = one(arith.ELWMUL, arith.OPND_EXP8, arith.ACC_FP32, phase, phase == 0, a, b, slot)[0]
    product = (1 + exact.Fraction(0x3FE, 1024)) * (1 + exact.Fraction(0x3FF, 1024))
    assert exact.encode(product, arith.ACC_FP32)[0] == slot


def test_command_order_is_k_step_then_pass():
    """A MATMUL of two K steps and three passes into one block, in the model and step by step."""
    rng = np.random.default_rng(2901)
    model = mm.MxuModel(rows=ROWS)
    tile = operands(rng, (16, 16), arith.OPND_EXP8, 127, 6)
    block = operands(rng, (ROWS, 16), arith.OPND_EXP8, 127, 6)
    start = slots(rng, (ROWS, 16), arith.ACC_BF16, 128)
    for bank in range(2):
        model.opnd_a[bank, 0] = tile if bank == 0 else tile ^ (1 << 18)
        model.opnd_b[bank, 0] = block
        model.opnd_a_defined[bank] = model.opnd_b_defined[bank] = True
    model.region_valid[:] = True
    model.acc[0, 5] = start
    model.acc_defined[0, 5] = True
    model.push(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_BF16, clear=0, release_step=1, passes=3,
                       m_count=1, n_count=1, half=0, k_steps=2, acc_base=5))
    model.run()
    expected = start.copy()
    for step in range(2):
        a = tile if step == 0 else tile ^ (1 << 18)
        for phase in range(3):
            for i, j in np.ndindex(ROWS, 16):
                expected[i, j] = exact.datum(arith.MATMUL, arith.OPND_EXP8, arith.ACC_BF16, phase, False,
                                             [int(x) for x in a[:, j]], [int(x) for x in block[i]],
                                             int(expected[i, j]))[0]
    assert np.array_equal(model.acc[0, 5], expected)

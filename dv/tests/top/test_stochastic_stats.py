import math
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_streams as streams  # noqa: E402
from mxu_env import STATUS_IDLE, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = streams.mm
ROWS = 8
SEED = 5301
COLS = 16
GROUPS = 16 // ROWS

WALK_STEPS = 2048
WALK_BLOCKS = 8
SLOT_TAIL = 1e-10
SUM_TAIL = 1e-8
F_TAIL = 1e-9
LANE_TAIL = 1e-9
WINDOW = 64
MATH_STEPS = 256
PACK_BEATS = 512
PACK_ROUNDS = 4

# scratchpad images and the AXI area of the results
SPAD_TILES = 0x10000
SPAD_ZERO = 0x12000
SPAD_PAIRS = 0x14000
SPAD_OUT = 0x20000
AXI_IN = 0x000000
AXI_OUT = 0x200000

BF16_ONE, BF16_STEP = 0x3F80, 0x3B00
FP16_ONE, FP16_STEP = 0x3C00, 0x0C00
FP32_HALF_UNIT = 0x3F808000

# accumulator blocks of half 0
BF16_WALK, FP16_WALK, BF16_NEAREST, FP16_NEAREST, PACK_SOURCE, F_BLOCKS = 0, 8, 16, 17, 18, 20

F_CHOSEN = (0x0000, 0x0004, 0x0100, 0x1000, 0x2000, 0x3FFC, 0x4000, 0x5554, 0x8000, 0x8004, 0xAAA8, 0xC000,
            0xE000, 0xF000, 0xFF00, 0xFFFC)


# exact and float64 references

def binomial_pmf(trials, p):
    k = np.arange(trials + 1)
    if p in (0.0, 1.0):
        return (k == round(p * trials)).astype(float)
    logs = np.array([math.lgamma(trials + 1) - math.lgamma(i + 1) - math.lgamma(trials - i + 1) for i in k])
    return np.exp(logs + k * math.log(p) + (trials - k) * math.log1p(-p))


def central_interval(pmf, tail):
    """The narrowest [lo, hi] of support indices leaving at most tail / 2 on each side."""
    cdf = np.cumsum(pmf)
    upper = np.cumsum(pmf[::-1])[::-1]
    lo = int(np.flatnonzero(cdf > tail / 2)[0])
    hi = int(np.flatnonzero(upper > tail / 2)[-1])
    return lo, hi


def bernstein_radius(count, variance, largest, tail):
    """t with 2 exp(-t^2 / (2 (count variance + largest t / 3))) = tail."""
    log_term = math.log(2 / tail)
    a = largest / 3
    return log_term * a + math.sqrt((log_term * a) ** 2 + 2 * log_term * count * variance)


def walk_distribution(precision, start, steps, states):
    """Probabilities of a slot after steps stochastic additions of one step, in units of the step.

    The slot starts at start (a power of two) and the result has states + 1 entries, the
    last of them the mass at states or above.
    """
    total = np.arange(states) + 1
    unit = 2 ** np.maximum(np.floor(np.log2(total)).astype(np.int64) - (precision - 1), 0)
    down = total - total % unit
    fraction = total % unit * 65536 // unit
    up = np.where(fraction > 0, down + unit, down)
    p_up = np.append(fraction / 65536, 0.0)
    down = np.append(np.minimum(down, states), states)
    up = np.append(np.minimum(up, states), states)
    probability = np.zeros(states + 1)
    probability[start] = 1.0
    for _ in range(steps):
        probability = (np.bincount(down, weights=probability * (1 - p_up), minlength=states + 1)
                       + np.bincount(up, weights=probability * p_up, minlength=states + 1))
    return probability


# command path without the model

async def push(env, command):
    for word, value in enumerate(command.words):
        await env.write_ok(reg("CMD", word), value)
    while True:
        refused = await env.write_checked(reg("DOORBELL"), 0)
        if not refused:
            env.pushed.append((env.cycle, 0, command))
            return
        reason = (await env.read(reg("PUSH_STATUS"))) & 0xF
        if reason not in (mm.REFUSE_FULL, mm.REFUSE_LIST_FULL):
            env.pushed.append((env.cycle, reason, command))
            env.fail(f"push of {command} refused with reason {reason}")
            return
        await ClockCycles(env.dut.clk, 16)


async def idle(env, limit=400_000):
    start = env.cycle
    while not (await env.read(reg("STATUS"))) & STATUS_IDLE:
        if env.cycle - start > limit:
            env.fail(f"not idle {limit} cycles after cycle {start}")
            raise AssertionError("hang")
        await ClockCycles(env.dut.clk, 64)


async def load(env, spad_addr, data):
    env.axi.mem[AXI_IN:AXI_IN + len(data)] = bytes(data)
    await push(env, mm.dma(dir_store=0, axi_addr=AXI_IN, spad_addr=spad_addr, row_bytes=len(data), rows=1,
                           axi_stride=0, spad_stride=0))
    await idle(env)


async def read_back(env, spad_addr, length):
    for offset in range(0, length, 0x8000):
        size = min(0x8000, length - offset)
        await push(env, mm.dma(dir_store=1, axi_addr=AXI_OUT + offset, spad_addr=spad_addr + offset,
                               row_bytes=size, rows=1, axi_stride=0, spad_stride=0))
    await idle(env)
    return np.frombuffer(bytes(env.axi.mem[AXI_OUT:AXI_OUT + length]), dtype=np.uint8).copy()


async def read_slots(env, half, first, count):
    """Raw 32-bit slots of count blocks, shape (count, ROWS, 16), through an FP32 copy pack."""
    await push(env, mm.pack(half=half, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=first, m_count=count,
                            n_count=1, m_stride=1, n_stride=0, spad_addr=SPAD_OUT, row_stride=64))
    await idle(env)
    data = await read_back(env, SPAD_OUT, count * ROWS * 64)
    return data.view("<u4").astype(np.int64).reshape(count, ROWS, COLS)


def elwadd(opnd_fmt, acc_fmt, a_base, acc_base, m_count, **fields):
    values = dict(op=mm.ELWADD, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, passes=1, m_count=m_count, n_count=1,
                  k_steps=1, half=0, acc_base=acc_base, m_stride=1, a_base=a_base, a_stride=0, b_base=0,
                  b_stride=0)
    values.update(fields)
    return mm.math(**values)


# stimulus

def fp32_pairs(rng, f_values):
    """(L, H, slot) FP32 bit patterns per slot, with slot = H + L exactly and the slot's low 16 bits F."""
    count = len(f_values)
    sign = rng.integers(0, 2, count)
    exponent = rng.integers(97, 158, count)
    top = rng.integers(0, 128, count)
    top[:8] = 127
    mantissa = top << 16 | np.asarray(f_values)
    high10 = mantissa >> 13
    r = (mantissa & 0x1FFF) >> 2
    low = np.zeros(count, dtype=np.int64)
    high = sign << 31 | exponent << 23 | high10 << 13
    for n in range(count):
        if r[n] >= 1024:
            low[n] = sign[n] << 31 | (exponent[n] - 11) << 23 | (r[n] - 1024) << 13
        elif r[n] > 0:
            # H one unit above and a negative L, the carry of H into the next exponent included
            high[n] = sign[n] << 31 | ((exponent[n] << 23 | high10[n] << 13) + (1 << 13))
            low[n] = (1 - sign[n]) << 31 | (exponent[n] - 11) << 23 | (1024 - r[n]) << 13
    slot = sign << 31 | exponent << 23 | mantissa
    return low, high, slot


def fp32_value(bits):
    return np.asarray(bits, dtype=np.uint32).view(np.float32).astype(np.float64)


def windows(sequence, width):
    """Every width-bit window of a 0/1 sequence as an integer."""
    weights = np.uint64(1) << np.arange(width, dtype=np.uint64)
    view = np.lib.stride_tricks.sliding_window_view(sequence.astype(np.uint64), width)
    return (view * weights).sum(axis=1, dtype=np.uint64)


def check_lanes(env, label, bits):
    """bits is (lanes, steps) of 0/1; checks repeated windows and each lane's count of ones."""
    lanes, steps = bits.shape
    found = {}
    repeats = 0
    for lane in range(lanes):
        for position, value in enumerate(windows(bits[lane], WINDOW).tolist()):
            if value in found:
                repeats += 1
                if repeats <= 8:
                    other = found[value]
                    env.fail(f"{label}: lane {lane} steps {position}..{position + WINDOW - 1} repeat lane "
                             f"{other[0]} steps {other[1]}..{other[1] + WINDOW - 1}")
            else:
                found[value] = (lane, position)
    lo, hi = central_interval(binomial_pmf(steps, 0.5), LANE_TAIL)
    ones = bits.sum(axis=1)
    for lane in np.flatnonzero((ones < lo) | (ones > hi))[:8]:
        env.fail(f"{label}: lane {lane} rounded up {ones[lane]} times in {steps}, bound {lo} to {hi}")
    identical = sum(int((bits[a] == bits[b]).all()) for a in range(lanes) for b in range(a))
    env.log.info("%s: %d lanes of %d steps, %d windows of %d bits, %d repeated, %d identical pairs, "
                 "ones per lane %d to %d (bound %d to %d)", label, lanes, steps, len(found) + repeats, WINDOW,
                 repeats, identical, ones.min(), ones.max(), lo, hi)


# the test

@cocotb.test()
async def stochastic_stats(dut):
    """Walks, pack round-up frequencies and lane sequences of stochastic rounding.

    Every bound treats the R values as independent and uniform over 0 to 2^16 - 1, and every
    probability below is the chance that such a generator fails the check. The checks of one
    run together fail with probability below 10^-6.

    The walks add d = 2^-9 2,048 times to BF16 slots of 1.0 and d = 2^-12 to FP16 slots of 1.0,
    one ELWADD K step each. The sum X + d is exact, and d is a quarter, an eighth or a sixteenth
    of a unit of X, so f = F / 2^16 exactly and X moves up one unit with probability F / 2^16.
    The distribution of the final value is the chain of these binomial steps, computed state
    by state in float64 (for FP16 it never leaves [1, 2) and is 1 + 2^-10 Bin(2048, 1/4)), and
    its mean is the exact sum. Each slot must lie within the central interval that leaves at
    most 5 x 10^-11 of probability in each tail (10^-10 per slot, 2.1 x 10^-7 over the 2,048
    slots). With every slot inside it, the slots equal their values clipped to it, so the sum
    of the n = 1,024 slots of one format must lie within t of n times the clipped mean, where
    2 exp(-t^2 / (2 (n v + b t / 3))) = 10^-8 (Bernstein's inequality with the clipped
    variance v and largest clipped deviation b). Round to nearest must leave every slot at
    1.0, since d is a quarter of a unit there.

    The pack frequency test packs FP32 slots with chosen F values (multiples of 4) to BF16. Each
    F value has 16 slots converted 32 times by each of PACK_ROUNDS stochastic packs. The number
    of results rounded up is Bin(n, F / 2^16), and it must lie within the central interval that
    leaves at most 5 x 10^-10 in each tail (exact binomial tails, 10^-9 per F value). F = 0 must
    never round up. The total over every F value must lie within t of its mean by Bernstein's
    inequality with b = 1 at 10^-8.

    The lane sequences come from slots of 1 + 2^-8 (F = 0x8000), so each conversion shows
    whether R >= 0x8000. Math gives 256 steps of all 128 generators (ELWADD with clear into BF16
    slots), and pack 512 beats of all 64 lanes. Every 64-bit window of every lane sequence must
    occur only once over all lanes and positions, which excludes two equal sequences and any
    shifted copy that overlaps another sequence by 64 steps or more. For N windows a false match
    has probability at most N^2 / 2 x 2^-64, below 10^-10 here. Each lane's count of ones must
    lie within the central interval of Bin(T, 1/2) at 10^-9.
    """
    env = MxuEnv(dut, SEED, name="stochastic_stats", rows=ROWS)
    await env.start()
    rng = env.np_rng

    # operand banks, 0 with the walk, preset and half-unit tiles and 1 with the parts of the pack slots
    tile_bf16 = np.concatenate([np.full((8, 16), BF16_ONE), np.full((8, 16), BF16_STEP)])
    tile_fp16 = np.concatenate([np.full((8, 16), FP16_ONE), np.full((8, 16), FP16_STEP)])
    tile_half = np.full((32, 16), FP32_HALF_UNIT)
    f_values = np.array(list(F_CHOSEN) + [int(x) * 4 for x in rng.integers(1, 1 << 14, 16)])
    f_slots = np.repeat(f_values, 16)
    rng.shuffle(f_slots)
    low, high, slots = fp32_pairs(rng, f_slots)
    low, high, slots = (x.reshape(4, ROWS, COLS) for x in (low, high, slots))
    pair_tiles = np.concatenate([np.concatenate([low[t], high[t]]) for t in range(4)])
    await load(env, SPAD_TILES, streams.matrix_image(tile_bf16, 2, 32) + streams.matrix_image(tile_fp16, 2, 32))
    await load(env, SPAD_TILES + 0x400, streams.matrix_image(tile_half, 4, 64))
    await load(env, SPAD_ZERO, bytes(ROWS * 32))
    await load(env, SPAD_PAIRS, streams.matrix_image(pair_tiles, 4, 64))
    for command in (
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=SPAD_TILES, row_stride=32, count=1, first_slot=0,
                      k_steps=1),
            mm.unpack(unit_b=0, in_fmt=mm.IN_FP16, spad_addr=SPAD_TILES + 0x200, row_stride=32, count=1,
                      first_slot=1, k_steps=1),
            mm.unpack(unit_b=0, in_fmt=mm.IN_FP32, spad_addr=SPAD_TILES + 0x400, row_stride=64, slot_stride=0x400,
                      count=2, first_slot=2, k_steps=1, release_step=1),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, spad_addr=SPAD_ZERO, row_stride=32, count=1, k_steps=1,
                      release_step=1),
            mm.unpack(unit_b=0, in_fmt=mm.IN_FP32, spad_addr=SPAD_PAIRS, row_stride=64, slot_stride=0x400, count=4,
                      k_steps=1, release_step=1),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, spad_addr=SPAD_ZERO, row_stride=32, count=1, k_steps=1,
                      release_step=1)):
        await push(env, command)

    # walks from 1.0, stochastic and to nearest
    exp8, fp16 = mm.OPND_EXP8, mm.OPND_FP16
    for command in (
            elwadd(exp8, mm.ACC_BF16, 0, BF16_WALK, WALK_BLOCKS, clear=1),
            elwadd(exp8, mm.ACC_BF16, 0, BF16_NEAREST, 1, clear=1),
            elwadd(fp16, mm.ACC_FP16, 2, FP16_WALK, WALK_BLOCKS, clear=1),
            elwadd(fp16, mm.ACC_FP16, 2, FP16_NEAREST, 1, clear=1),
            elwadd(exp8, mm.ACC_FP32, 6, PACK_SOURCE, 2, clear=1),
            elwadd(exp8, mm.ACC_BF16, 1, BF16_WALK, WALK_BLOCKS, k_steps=WALK_STEPS, stochastic=1, reseed=1,
                   seed=int(rng.integers(0, 1 << 32))),
            elwadd(fp16, mm.ACC_FP16, 3, FP16_WALK, WALK_BLOCKS, k_steps=WALK_STEPS, stochastic=1),
            elwadd(exp8, mm.ACC_BF16, 1, BF16_NEAREST, 1, k_steps=WALK_STEPS),
            elwadd(fp16, mm.ACC_FP16, 3, FP16_NEAREST, 1, k_steps=WALK_STEPS)):
        await push(env, command)
    await idle(env)
    walked = await read_slots(env, 0, 0, PACK_SOURCE + 2)
    check_walk(env, "BF16 walk", walked[BF16_WALK:BF16_WALK + WALK_BLOCKS], walked[BF16_NEAREST], 8, -9,
               BF16_ONE << 16)
    check_walk(env, "FP16 walk", walked[FP16_WALK:FP16_WALK + WALK_BLOCKS], walked[FP16_NEAREST], 11, -12,
               FP16_ONE << 16)
    source = walked[PACK_SOURCE:PACK_SOURCE + 2]
    if (source != FP32_HALF_UNIT).any():
        env.fail(f"pack source slots are not {FP32_HALF_UNIT:#x}: {np.unique(source)[:4]}")

    # math lane sequences, one generator step per block
    per_round = 32
    math_bits = np.zeros((ROWS * COLS, MATH_STEPS), dtype=np.uint8)
    for first in range(0, MATH_STEPS, per_round):
        for command_index in range(per_round // 8):
            fields = dict(stochastic=1)
            if first == 0 and command_index == 0:
                fields.update(reseed=1, seed=int(rng.integers(0, 1 << 32)))
            if first + per_round == MATH_STEPS and command_index == per_round // 8 - 1:
                fields.update(release_step=1)
            await push(env, elwadd(exp8, mm.ACC_BF16, 4, 8 * command_index, 8, clear=1, half=1, **fields))
        await idle(env)
        observed = await read_slots(env, 1, 0, per_round)
        unknown = (observed != BF16_ONE << 16) & (observed != (BF16_ONE + 1) << 16)
        if unknown.any():
            env.fail(f"math lanes: {int(unknown.sum())} slots neither 1.0 nor 1 + 2^-7, e.g. "
                     f"{int(observed[unknown][0]):#010x}")
        up = (observed == (BF16_ONE + 1) << 16).astype(np.uint8)
        math_bits[:, first:first + per_round] = up.reshape(per_round, ROWS * COLS).T
    check_lanes(env, "math lanes", math_bits)

    # FP32 slots with chosen F values, built as H + L in bank 1
    await push(env, elwadd(exp8, mm.ACC_FP32, 0, F_BLOCKS, 4, clear=1, a_stride=2))
    await push(env, elwadd(exp8, mm.ACC_FP32, 1, F_BLOCKS, 4, a_stride=2))
    await idle(env)
    built = await read_slots(env, 0, F_BLOCKS, 4)
    if (built != slots).any():
        wrong = np.argwhere(built != slots)
        block, i, j = wrong[0]
        env.fail(f"{len(wrong)} FP32 slots differ from H + L, e.g. block {F_BLOCKS + block} ({i}, {j}): "
                 f"{int(built[block, i, j]):#010x}, expected {int(slots[block, i, j]):#010x} "
                 f"(H {int(high[block, i, j]):#010x}, L {int(low[block, i, j]):#010x})")
        if not (fp32_value(built) == fp32_value(high) + fp32_value(low)).all():
            env.fail("and H + L itself is not exact in the design")

    # pack round-up frequency, 32 conversions of each slot per pack
    out_rows = 32 * ROWS
    row_bytes = 4 * COLS * 2
    ups = np.zeros((4, ROWS, COLS), dtype=np.int64)
    for round_index in range(PACK_ROUNDS):
        fields = dict(reseed=1, seed=int(rng.integers(0, 1 << 32))) if round_index == 0 else {}
        await push(env, mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, stochastic=1, acc_base=F_BLOCKS,
                                m_count=32, n_count=4, m_stride=0, n_stride=1, spad_addr=SPAD_OUT,
                                row_stride=row_bytes, **fields))
        await idle(env)
        data = await read_back(env, SPAD_OUT, out_rows * row_bytes)
        out = data.view("<u2").astype(np.int64).reshape(32, ROWS, 4, COLS).transpose(0, 2, 1, 3)
        truncated = (slots >> 16)[None]
        stray = (out != truncated) & (out != truncated + 1)
        if stray.any():
            m, block, i, j = np.argwhere(stray)[0]
            env.fail(f"pack round {round_index}: {int(stray.sum())} outputs neither truncated nor one unit up, "
                     f"e.g. slot {int(slots[block, i, j]):#010x} gave {int(out[m, block, i, j]):#06x}")
        ups += (out == truncated + 1).sum(axis=0)
    check_frequencies(env, slots & 0xFFFF, ups, 32 * PACK_ROUNDS)

    # pack lane sequences from slots of 1 + 2^-8, blocks 18 and 19 converted as a pair
    pack_bits = np.zeros((64, PACK_BEATS), dtype=np.uint8)
    beats_per_pack = 32 * ROWS // 2
    for first in range(0, PACK_BEATS, beats_per_pack):
        await push(env, mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, stochastic=1,
                                acc_base=PACK_SOURCE, m_count=32, n_count=2, m_stride=0, n_stride=1,
                                spad_addr=SPAD_OUT, row_stride=64))
        await idle(env)
        data = await read_back(env, SPAD_OUT, 32 * ROWS * 64)
        out = data.view("<u2").astype(np.int64).reshape(32, ROWS, 2, COLS)
        if ((out != 0x3F80) & (out != 0x3F81)).any():
            env.fail(f"pack lanes: outputs other than 0x3F80 and 0x3F81: {np.unique(out)[:6]}")
        # lane 16 q + j converts slot (2 b + q / 2, j) of block n + q mod 2 in beat b of the pair
        for m, i, n, j in np.ndindex(out.shape):
            q = 2 * (i % 2) + n
            pack_bits[16 * q + j, first + 4 * m + i // 2] = int(out[m, i, n, j] == 0x3F81)
    check_lanes(env, "pack lanes", pack_bits)
    env.finish()


def check_walk(env, label, stochastic, nearest, precision, step_exponent, one):
    """Stochastic walk slots against the exact distribution, nearest slots against 1.0."""
    if (nearest != one).any():
        env.fail(f"{label}: round to nearest moved {int((nearest != one).sum())} slots, e.g. "
                 f"{int(nearest[nearest != one][0]):#010x}")
    start = 1 << -step_exponent
    states = 16 * start
    probability = walk_distribution(precision, start, WALK_STEPS, states)
    support = np.arange(states + 1)
    exact = start + WALK_STEPS
    mean = float((support * probability).sum())
    if abs(mean - exact) > 1e-9 * exact:
        env.fail(f"{label}: the reference walk has mean {mean / start}, not the exact sum {exact / start}")
    lo, hi = central_interval(probability, SLOT_TAIL)

    # slot values in units of the step, -1 for a negative value or nonzero low half
    if precision == 8:
        exponent = (stochastic >> 23 & 0xFF) - 127
        significand = stochastic >> 16 & 0x7F | 0x80
    else:
        exponent = (stochastic >> 26 & 0x1F) - 15
        significand = stochastic >> 16 & 0x3FF | 0x400
    value = np.ldexp(significand.astype(float), (exponent - (precision - 1) - step_exponent).astype(np.int32))
    value = np.where((stochastic & 0xFFFF) | stochastic >> 31, -1.0, value)
    outside = (value < lo) | (value > hi)
    for index in np.argwhere(outside)[:8]:
        env.fail(f"{label}: block {index[0]} slot ({index[1]}, {index[2]}) is {int(stochastic[tuple(index)]):#010x}"
                 f", {value[tuple(index)] / start} against the exact sum {exact / start}, bound "
                 f"{lo / start} to {hi / start}")

    # sum over the slots, against the distribution clipped to the interval
    clipped = np.clip(support, lo, hi)
    clipped_mean = float((clipped * probability).sum())
    variance = float(((clipped - clipped_mean) ** 2 * probability).sum())
    count = value.size
    radius = bernstein_radius(count, variance, max(hi - clipped_mean, clipped_mean - lo), SUM_TAIL)
    off = abs(float(value.sum()) - count * clipped_mean)
    if not outside.any() and off > radius:
        env.fail(f"{label}: the mean slot is {value.mean() / start}, the exact sum {exact / start}, and the "
                 f"sum of the slots is {off / start} off, bound {radius / start}")
    env.log.info("%s: mean slot %.5f against the exact sum %.5f, slots %.5f to %.5f within %.5f to %.5f, "
                 "sum off by %.3f of %.3f allowed", label, value.mean() / start, exact / start,
                 value.min() / start, value.max() / start, lo / start, hi / start, off / start, radius / start)


def check_frequencies(env, f_slots, ups, conversions):
    """Round-up counts per F value against Bin(n, F / 2^16), and their total against its mean."""
    expected_total = 0.0
    variance = 0.0
    observed_total = 0
    largest = 0.0
    for f in np.unique(f_slots):
        mask = f_slots == f
        trials = int(mask.sum()) * conversions
        count = int(ups[mask].sum())
        p = f / 65536
        lo, hi = central_interval(binomial_pmf(trials, p), F_TAIL)
        expected_total += trials * p
        variance += trials * p * (1 - p)
        observed_total += count
        if not lo <= count <= hi:
            env.fail(f"pack F {int(f):#06x}: {count} of {trials} rounded up, expected {trials * p:.1f}, "
                     f"bound {lo} to {hi}")
        if 0 < p < 1:
            largest = max(largest, abs(count - trials * p) / math.sqrt(trials * p * (1 - p)))
    radius = bernstein_radius(1, variance, 1.0, SUM_TAIL)
    if abs(observed_total - expected_total) > radius:
        env.fail(f"pack: {observed_total} round-ups in all, expected {expected_total:.1f}, bound {radius:.1f}")
    env.log.info("pack frequency: %d values of F, at most %.2f standard deviations off, %d round-ups in all "
                 "against %.1f (bound %.1f)", len(np.unique(f_slots)), largest, observed_total, expected_total, radius)


def test_stochastic_stats():
    run_top_level("test_stochastic_stats", "stochastic_stats", SEED, ROWS)

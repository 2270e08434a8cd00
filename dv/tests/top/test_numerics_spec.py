import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))
sys.path.insert(0, str(HERE.parents[1] / "model"))

import mxu_arith_exact as exact  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import ACC_DUMP_HALF, ACC_DUMP_STRIDE, AXI_ACC_DUMP, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = streams.mm
arith = mm.arith
ROWS = streams.ROWS
SEEDS = {"matmul_rounding": 4501, "elementwise_rounding": 4502, "limits_counted": 4503, "fp8_scale_steps": 4504}
A_ADDR = 0x10000
B_ADDR = 0x20000
STICKY_OVERFLOW = 1 << 6
STICKY_FLUSH = 1 << 7
ACC_OF_STYLE = {mm.OPND_EXP8: (mm.ACC_FP32, mm.ACC_BF16), mm.OPND_FP16: (mm.ACC_FP32, mm.ACC_FP16),
                mm.OPND_INT8: (mm.ACC_INT32,)}
TIES = {"lane tie", "lane sum tie", "negative lane tie", "dst tie", "final tie"}
REREADS = {(mm.ACC_FP32, mm.ACC_BF16), (mm.ACC_BF16, mm.ACC_FP32), (mm.ACC_FP32, mm.ACC_FP16),
           (mm.ACC_FP16, mm.ACC_FP32), (mm.ACC_FP32, mm.ACC_INT32), (mm.ACC_INT32, mm.ACC_FP32)}


# input elements and the operands the unpack conversion table makes of them

def operand_of_input(bits, in_fmt):
    if in_fmt == mm.IN_INT8:
        return bits & 0xFF
    if in_fmt == mm.IN_BF16:
        sign, exp, man = bits >> 15 & 1, bits >> 7 & 0xFF, (bits & 0x7F) << 3
    elif in_fmt == mm.IN_FP16:
        sign, exp, man = bits >> 15 & 1, bits >> 10 & 0x1F, bits & 0x3FF
    else:
        sign, exp, wide = bits >> 31 & 1, bits >> 23 & 0xFF, bits & 0x7FFFFF
        man, rest = wide >> 13, wide & 0x1FFF
        if exp not in (0, 255) and (rest > 0x1000 or (rest == 0x1000 and man & 1)):
            man += 1
            if man == 1 << 10:
                man, exp = 0, exp + 1
    return 0 if exp == 0 else sign << 18 | man << 8 | exp


def mantissas(rng, shape):
    """Random, sparse and all-ones mantissas, so that aligned terms often end in half a unit."""
    raw = rng.integers(0, 1024, shape)
    sparse = 1 << rng.integers(0, 10, shape) | np.where(rng.random(shape) < 0.5, 1 << rng.integers(0, 10, shape), 0)
    kind = rng.integers(0, 4, shape)
    return np.select([kind == 0, kind == 1, kind == 2], [raw, sparse, 0x3FF], 0)


def random_inputs(rng, shape, in_fmt, centre, spread, zeros=0.08):
    """Input elements of exponents within spread of centre, a few of them zero or subnormal.

    INT8 elements are drawn from the whole range, half of them from its ends.
    """
    if in_fmt == mm.IN_INT8:
        ends = rng.choice([0x7F, 0x7E, 0x80, 0x81, 0xFF, 0x00, 0x01], shape)
        return np.where(rng.random(shape) < 0.5, ends, rng.integers(0, 256, shape))
    sign = rng.integers(0, 2, shape)
    man = mantissas(rng, shape)
    top = 31 if in_fmt == mm.IN_FP16 else 255
    exp = np.clip(centre + rng.integers(-spread, spread + 1, shape), 1, top)
    exp = np.where(rng.random(shape) < zeros, 0, exp)
    if in_fmt == mm.IN_FP16:
        return sign << 15 | exp << 10 | man
    if in_fmt == mm.IN_BF16:
        return sign << 15 | exp << 7 | man >> 3
    low = np.where(rng.random(shape) < 0.1, rng.integers(0, 1 << 13, shape), 0)
    return sign << 31 | exp << 23 | man << 13 | low


def decode(bits, in_fmt):
    return np.vectorize(lambda x: operand_of_input(int(x), in_fmt), otypes=[np.int64])(bits)


# the accumulator as the specification computes it

class Reference:
    """Operand banks, accumulator blocks and status counts, advanced per MATH command by the Interface loops."""

    def __init__(self, rows):
        self.rows = rows
        self.a = np.zeros((2, 4, 16, 16), dtype=np.int64)
        self.b = np.zeros((2, 8, rows, 16), dtype=np.int64)
        self.read_bank = 0
        self.acc = {}
        self.written_fmt = {}
        self.overflow = 0
        self.flush = 0
        self.events = set()
        self.rereads = set()
        self.phases = set()

    def instruction(self, command, phase, clear, half, block, a_words, b_words):
        key = (half, block)
        if not clear and key not in self.acc:
            raise ValueError(f"block {block} of half {half} is read before it is written")
        if not clear:
            self.rereads.add((self.written_fmt[key], command.acc_fmt))
        before = self.acc.get(key, np.zeros((self.rows, 16), dtype=np.int64))
        after = np.zeros_like(before)
        for i, j in np.ndindex(self.rows, 16):
            if command.op == mm.MATMUL:
                pair = ([int(x) for x in a_words[:, j]], [int(x) for x in b_words[i]])
            else:
                pair = (int(a_words[i, j]), int(b_words[i, j]))
            slot, overflow, flush = exact.datum(command.op, command.opnd_fmt, command.acc_fmt, phase, clear, *pair,
                                                int(before[i, j]), self.events)
            after[i, j] = slot
            if command.acc_fmt == mm.ACC_FP16 and slot & 0x7FFFFFFF == 0x7FFF0000 and not overflow:
                self.events.add("exact largest magnitude")
            self.overflow += overflow
            self.flush += flush
        self.acc[key] = after
        self.written_fmt[key] = command.acc_fmt
        self.phases.add((command.op, phase))

    def math(self, command):
        c = command
        groups = 16 // self.rows
        for step in range(c.k_steps):
            bank = self.read_bank
            for phase in range(c.passes):
                for m in range(c.m_count):
                    b_words = self.b[bank, (c.b_base + m * c.b_stride) % 8]
                    clear = bool(c.clear) and step == 0 and phase == 0
                    if c.op == mm.MATMUL:
                        for n in range(c.n_count):
                            block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                            a_words = self.a[bank, (c.a_base + n * c.a_stride) % 4]
                            self.instruction(c, phase, clear, c.half, block, a_words, b_words)
                    else:
                        x = (c.a_base + m * c.a_stride) % (64 // self.rows)
                        a_row = (x % groups) * self.rows
                        a_words = self.a[bank, x // groups, a_row:a_row + self.rows]
                        self.instruction(c, phase, clear, c.half, (c.acc_base + m * c.m_stride) % 32, a_words,
                                         b_words)
            if c.release_step:
                self.read_bank ^= 1


# one round: two operand banks unpacked from inputs, then MATH commands that read them

def unpack_commands(in_fmt, steps=2):
    width = mm.IN_BYTES[in_fmt]
    row = 16 * width
    return [
        mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=A_ADDR, row_stride=row, slot_stride=16 * row,
                  step_stride=64 * row, count=4, k_steps=steps, tag=1),
        mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=B_ADDR, row_stride=row,
                  slot_stride=ROWS * row, step_stride=8 * ROWS * row, count=8, k_steps=steps, tag=2)]


def load_banks(reference, rng, in_fmt, centre, spread):
    """Random inputs for both banks, their scratchpad images, and the operands placed in the reference."""
    width = mm.IN_BYTES[in_fmt]
    a_bits = random_inputs(rng, (2, 4, 16, 16), in_fmt, centre, spread)
    b_bits = random_inputs(rng, (2, 8, ROWS, 16), in_fmt, centre, spread)
    reference.a = decode(a_bits, in_fmt)
    reference.b = decode(b_bits, in_fmt)
    return [(A_ADDR, streams.matrix_image(a_bits.reshape(-1, 16), width, 16 * width)),
            (B_ADDR, streams.matrix_image(b_bits.reshape(-1, 16), width, 16 * width))]


def random_math(rng, reference, style, ops, blocks, last, clear_rate, reread=False, four_passes=False):
    """A MATH command into a few blocks, cleared where a block has not been written yet.

    With reread, the command accumulates into one written block in a format other than the one that wrote it,
    preferring a pair of formats of REREADS that no command has met yet. With four_passes, it is the first
    multiplying op of ops with four passes.
    """
    op = int(rng.choice(ops))
    if four_passes:
        op = next(candidate for candidate in ops if candidate in (mm.MATMUL, mm.ELWMUL))
    acc_fmt = int(rng.choice(ACC_OF_STYLE[style]))
    half = int(rng.integers(0, 2))
    base = int(rng.choice(blocks))
    elementwise = op != mm.MATMUL
    passes = 4 if four_passes else 1 if op in (mm.ELWADD, mm.ELWSUB) or style == mm.OPND_INT8 else \
        int(rng.integers(1, 5))
    m_count = int(rng.integers(1, 5 if elementwise else 3))
    n_count = 1 if elementwise else int(rng.integers(1, 3))
    written = reference.written_fmt.get((half, base))
    others = [fmt for fmt in ACC_OF_STYLE[style] if written is not None and fmt != written]
    if others and rng.random() < 0.7:
        acc_fmt = others[0]
    candidates = [(key, fmt, other) for key, fmt in sorted(reference.written_fmt.items()) if key[1] in blocks
                  for other in ACC_OF_STYLE[style] if other != fmt]
    if reread and candidates:
        candidates.sort(key=lambda candidate: (candidate[1:] in reference.rereads, candidate[1:] not in REREADS))
        (half, base), _, acc_fmt = candidates[0]
        m_count = n_count = 1
    fields = dict(op=op, opnd_fmt=style, acc_fmt=acc_fmt, passes=passes, m_count=m_count, n_count=n_count,
                  half=half, acc_base=base, m_stride=int(rng.integers(0, 3)),
                  n_stride=int(rng.integers(1, 3)), b_base=int(rng.integers(0, 8)), b_stride=int(rng.integers(0, 3)),
                  a_base=int(rng.integers(0, 64 // ROWS if elementwise else 4)), a_stride=int(rng.integers(0, 3)),
                  k_steps=2 if last else int(rng.integers(1, 3)), release_step=int(last))
    targets = {(fields["acc_base"] + m * fields["m_stride"] + n * fields["n_stride"] * (not elementwise)) % 32
               for m in range(m_count) for n in range(n_count)}
    fresh = any((half, block) not in reference.acc for block in targets)
    fields["clear"] = int(fresh or (not reread and rng.random() < clear_rate))
    return mm.math(**fields)


def observed_slots(env, half, block):
    start = AXI_ACC_DUMP + half * ACC_DUMP_HALF + block * env.rows * ACC_DUMP_STRIDE
    data = env.axi.image()[start:start + env.rows * ACC_DUMP_STRIDE].copy()
    return data.view(np.uint32).reshape(env.rows, 16).astype(np.int64)


def compare_blocks(env, label, reference, limit=10):
    """Every block the reference holds, against the design's slots and the model's."""
    wrong = 0
    for (half, block), expected in sorted(reference.acc.items()):
        observed = observed_slots(env, half, block)
        model = env.model.acc[half, block] & 0xFFFFFFFF
        for i, j in np.ndindex(expected.shape):
            want, got, modelled = int(expected[i, j]), int(observed[i, j]), int(model[i, j])
            if got != want or modelled != want:
                wrong += 1
                if wrong <= limit:
                    env.fail(f"{label}: half {half} block {block} slot ({i}, {j}) expected {want:#010x}, "
                             f"design {got:#010x}, model {modelled:#010x}")
    if wrong:
        env.fail(f"{label}: {wrong} slots differ from the specification")
    else:
        env.log.info("%s: %d blocks equal to the specification", label, len(reference.acc))


async def check_counts(env, label, reference):
    """OVF_COUNT, FLUSH_COUNT and their STICKY bits against the reference's counts."""
    for name, expected in (("OVF_COUNT", reference.overflow), ("FLUSH_COUNT", reference.flush)):
        value = await env.read(reg(name))
        if value != expected:
            env.fail(f"{label}: {name} {value}, the specification counts {expected}")
    sticky = await env.read(reg("STICKY"))
    for bit, count, name in ((STICKY_OVERFLOW, reference.overflow, "overflow"),
                             (STICKY_FLUSH, reference.flush, "flush")):
        if bool(sticky & bit) != (count > 0):
            env.fail(f"{label}: STICKY {sticky:#x}, {name} expected {int(count > 0)}")


# rounding through every phase

# (input format, exponent centre, spread, edge) of each round. Edge rounds, whose centres lie near the ends of
# the range, write blocks of their own and clear often, so that the flushes and infinities they reach do not
# saturate the blocks that the other rounds share.
MATMUL_ROUNDS = ((mm.IN_FP32, 127, 3, False), (mm.IN_FP16, 15, 2, False), (mm.IN_INT8, 0, 0, False),
                 (mm.IN_FP32, 127, 12, False), (mm.IN_BF16, 128, 1, False), (mm.IN_FP16, 12, 6, False),
                 (mm.IN_FP32, 64, 2, True), (mm.IN_FP32, 188, 2, True), (mm.IN_FP16, 21, 1, True))
ELEMENTWISE_ROUNDS = ((mm.IN_FP32, 127, 2, False), (mm.IN_FP16, 15, 3, False), (mm.IN_INT8, 0, 0, False),
                      (mm.IN_BF16, 127, 9, False), (mm.IN_FP32, 127, 14, False), (mm.IN_FP16, 23, 2, True),
                      (mm.IN_FP32, 3, 4, True), (mm.IN_FP32, 250, 2, True), (mm.IN_FP16, 4, 4, True))
SHARED_BLOCKS = (0, 3, 5, 6, 9, 17)
EDGE_BLOCKS = (20, 21, 22)


def plan_rounds(rng, rounds, ops, commands_per_round):
    """(loads, commands) of every round and the reference after all of them."""
    reference = Reference(ROWS)
    plan = []
    edges = 0
    for in_fmt, centre, spread, edge in rounds:
        style = streams.OPND_OF_INPUT[in_fmt]
        loads = load_banks(reference, rng, in_fmt, centre, spread)
        commands = unpack_commands(in_fmt)
        blocks = [block + 3 * edges for block in EDGE_BLOCKS] if edge else SHARED_BLOCKS
        edges += edge
        for number in range(commands_per_round):
            command = random_math(rng, reference, style, ops, blocks, number == commands_per_round - 1,
                                  0.6 if edge else 0.15, reread=number < 2 and not edge,
                                  four_passes=number == 2 and style != mm.OPND_INT8)
            reference.math(command)
            commands.append(command)
        plan.append((loads, commands, {key: value.copy() for key, value in reference.acc.items()}))
    return plan, reference


async def run_rounds(env, name, rounds, ops, commands_per_round):
    plan, reference = plan_rounds(env.np_rng, rounds, ops, commands_per_round)
    for number, (loads, commands, acc) in enumerate(plan):
        await env.preload(loads)
        await env.run_stream(commands)
        await env.check(f"{name}_{number}", final=number == len(plan) - 1)
        snapshot = Reference(ROWS)
        snapshot.acc = acc
        compare_blocks(env, f"{name} round {number}", snapshot)
    await check_counts(env, name, reference)
    return reference


def require(env, label, reached, needed):
    missing = set(needed) - set(reached)
    if missing:
        env.fail(f"{label}: the stream never reaches {sorted(missing)}")


@cocotb.test()
async def matmul_rounding(dut):
    """MATMUL of every phase through ties at every rounding step, over K steps, passes and slot formats."""
    env = MxuEnv(dut, SEEDS["matmul_rounding"], name="matmul_rounding", rows=ROWS)
    await env.start()
    reference = await run_rounds(env, "matmul_rounding", MATMUL_ROUNDS, [mm.MATMUL], 6)
    require(env, "matmul_rounding", reference.events, TIES | {"overflow", "flush", "lane underflow"})
    require(env, "matmul_rounding", reference.phases, {(mm.MATMUL, phase) for phase in range(4)})
    require(env, "matmul_rounding", reference.rereads, REREADS)
    env.log.info("events %s, overflows %d, flushes %d", sorted(reference.events), reference.overflow,
                 reference.flush)
    env.finish()


@cocotb.test()
async def elementwise_rounding(dut):
    """ELWMUL of every phase, ELWADD and ELWSUB through ties at every rounding step into every float slot."""
    env = MxuEnv(dut, SEEDS["elementwise_rounding"], name="elementwise_rounding", rows=ROWS)
    await env.start()
    reference = await run_rounds(env, "elementwise_rounding", ELEMENTWISE_ROUNDS, [mm.ELWMUL, mm.ELWADD, mm.ELWSUB],
                                 8)
    require(env, "elementwise_rounding", reference.events,
            (TIES - {"negative lane tie"}) | {"overflow", "flush", "cancelled"})
    require(env, "elementwise_rounding", reference.phases,
            {(mm.ELWMUL, phase) for phase in range(4)} | {(mm.ELWADD, 0), (mm.ELWSUB, 0)})
    require(env, "elementwise_rounding", reference.rereads, {(mm.ACC_FP32, mm.ACC_INT32), (mm.ACC_INT32, mm.ACC_FP32)})
    env.log.info("events %s, overflows %d, flushes %d", sorted(reference.events), reference.overflow,
                 reference.flush)
    env.finish()


# the limits of each slot format, counted per command

def edge_inputs(rng, shape, in_fmt, exponents, sides):
    """Elements of the given exponents with mantissas near zero or all ones, signs drawn from sides."""
    sign = rng.choice(sides, shape)
    exp = rng.choice(exponents, shape)
    man = rng.choice([0, 1, 2, 0x200, 0x3F8, 0x3FE, 0x3FF], shape)
    man = np.where(rng.random(shape) < 0.3, rng.integers(0, 1024, shape), man)
    if in_fmt == mm.IN_FP16:
        return sign << 15 | exp << 10 | man
    return sign << 31 | exp << 23 | man << 13


# (input format, accumulator formats, exponents, signs, ops); exponents sit where sums, products or the lanes
# of some phases cross the flush or overflow limit of the slot
LIMIT_ROUNDS = (
    (mm.IN_FP16, (mm.ACC_FP16,), (28, 29, 30, 31), (0, 1), (mm.ELWADD, mm.ELWSUB)),
    (mm.IN_FP16, (mm.ACC_FP16,), (22, 23, 24), (0,), (mm.ELWMUL, mm.MATMUL)),
    (mm.IN_FP16, (mm.ACC_FP16, mm.ACC_FP32), (1, 2, 3), (0, 1), (mm.ELWADD, mm.ELWSUB)),
    (mm.IN_FP16, (mm.ACC_FP16, mm.ACC_FP32), (7, 8, 9, 10, 11), (0, 1), (mm.ELWMUL, mm.MATMUL)),
    (mm.IN_FP32, (mm.ACC_BF16, mm.ACC_FP32), (253, 254), (0, 1), (mm.ELWADD, mm.ELWSUB)),
    (mm.IN_FP32, (mm.ACC_BF16, mm.ACC_FP32), (190, 191), (0,), (mm.ELWMUL, mm.MATMUL)),
    (mm.IN_FP32, (mm.ACC_BF16, mm.ACC_FP32), (1, 2), (0, 1), (mm.ELWADD, mm.ELWSUB)),
    (mm.IN_FP32, (mm.ACC_BF16, mm.ACC_FP32), (63, 64, 65, 66, 69, 70), (0, 1), (mm.ELWMUL, mm.MATMUL)),
)
LIMIT_EVENTS = {
    mm.ACC_FP16: {"overflow", "exact largest magnitude", "flush", "lane underflow", "cancelled"},
    mm.ACC_BF16: {"overflow", "rounded into overflow", "flush", "rounded out of flush", "lane underflow",
                  "cancelled"},
    mm.ACC_FP32: {"overflow", "flush", "lane underflow", "cancelled"},
}


def limit_command(rng, in_fmt, acc_formats, ops, index, last, written):
    """The index-th command of a round, which takes each pair of accumulator format and op in turn."""
    style = streams.OPND_OF_INPUT[in_fmt]
    op = ops[index // len(acc_formats) % len(ops)]
    elementwise = op != mm.MATMUL
    blocks = 16 // ROWS if elementwise else 2
    fields = dict(op=op, opnd_fmt=style, acc_fmt=acc_formats[index % len(acc_formats)], m_count=blocks, n_count=1,
                  passes=1 if op in (mm.ELWADD, mm.ELWSUB) else int(rng.integers(1, 5)), half=1,
                  acc_base=int(rng.choice([0, 8, 16])), m_stride=1, b_base=int(rng.integers(0, 8)), b_stride=1,
                  a_base=int(rng.integers(0, 4)), a_stride=1, k_steps=2 if last else 1, release_step=int(last))
    fresh = any(fields["acc_base"] + m not in written for m in range(blocks))
    fields["clear"] = int(fresh or rng.random() < 0.5)
    written.update(fields["acc_base"] + m for m in range(blocks))
    return mm.math(**fields)


# ELWADD cases of the Status counts section and of the BF16 flush limit:
# (input format, acc_fmt, A element, B element, clear, slot, overflow, flush)
LIMIT_CASES = (
    (mm.IN_FP16, mm.ACC_FP16, 0x7BFF, 0x0000, 1, 0x7BFF0000, False, False),
    (mm.IN_FP16, mm.ACC_FP16, 0x7800, 0x7800, 0, 0x7FFF0000, True, False),
    (mm.IN_FP16, mm.ACC_FP16, 0x7BFF, 0x4C00, 1, 0x7C000000, False, False),
    (mm.IN_FP16, mm.ACC_FP16, 0x7FFE, 0x5400, 1, 0x7FFF0000, False, False),
    (mm.IN_FP16, mm.ACC_FP16, 0xFBFF, 0x8000, 1, 0xFBFF0000, False, False),
    (mm.IN_FP16, mm.ACC_FP16, 0xF800, 0xF800, 0, 0xFFFF0000, True, False),
    (mm.IN_FP32, mm.ACC_BF16, 0x01000000, 0x80804000, 1, 0x00800000, False, False),
    (mm.IN_FP32, mm.ACC_FP32, 0x01000000, 0x80804000, 1, 0x00000000, False, True),
    (mm.IN_FP32, mm.ACC_BF16, 0x81000000, 0x00804000, 1, 0x80800000, False, False),
)


async def count_command(env, reference, command, label):
    """Runs one MATH command and checks the counts it adds, then clears them in the design and the model."""
    counts = (reference.overflow, reference.flush)
    reference.math(command)
    await env.run_stream([command])
    delta = Reference(ROWS)
    delta.overflow, delta.flush = reference.overflow - counts[0], reference.flush - counts[1]
    await check_counts(env, label, delta)
    env.log.info("%s: %d overflows, %d flushes", label, delta.overflow, delta.flush)
    await env.write_ok(reg("OVF_COUNT"), 0)
    await env.write_ok(reg("FLUSH_COUNT"), 0)
    await env.write_ok(reg("STICKY"), STICKY_OVERFLOW | STICKY_FLUSH)
    env.model.status.overflow_count = env.model.status.flush_count = 0
    env.model.status.overflow = env.model.status.flush = False
    return delta


async def limit_cases(env, reference, in_fmt, first_block, reached):
    """The listed cases of one input format, each a one-instruction ELWADD with its own counts."""
    cases = [case for case in LIMIT_CASES if case[0] == in_fmt]
    groups = 16 // ROWS
    width = mm.IN_BYTES[in_fmt]
    a_bits = np.zeros((2, 4, 16, 16), dtype=np.int64)
    b_bits = np.zeros((2, 8, ROWS, 16), dtype=np.int64)
    for number, (_, _, a, b, *_) in enumerate(cases):
        a_bits[0, number // groups, (number % groups) * ROWS:(number % groups + 1) * ROWS] = a
        b_bits[0, number] = b
    reference.a, reference.b = decode(a_bits, in_fmt), decode(b_bits, in_fmt)
    await env.preload([(A_ADDR, streams.matrix_image(a_bits.reshape(-1, 16), width, 16 * width)),
                       (B_ADDR, streams.matrix_image(b_bits.reshape(-1, 16), width, 16 * width))])
    await env.run_stream(unpack_commands(in_fmt))
    for number, (_, acc_fmt, a, b, clear, slot, overflow, flush) in enumerate(cases):
        block = first_block + number - (1 - clear)
        last = number == len(cases) - 1
        command = mm.math(op=mm.ELWADD, opnd_fmt=streams.OPND_OF_INPUT[in_fmt], acc_fmt=acc_fmt, clear=clear,
                          passes=1, m_count=1, n_count=1, half=1, acc_base=block, a_base=number, b_base=number,
                          k_steps=2 if last else 1, release_step=int(last))
        label = f"case {a:#x} + {b:#x}{'' if clear else ' + slot'} into {arith.ACC_NAMES[acc_fmt]}"
        reference.events = set()
        delta = await count_command(env, reference, command, label)
        reached[acc_fmt] |= reference.events
        expected = reference.acc[(1, block)]
        if (expected != slot).any() or (delta.overflow, delta.flush) != (overflow * ROWS * 16, flush * ROWS * 16):
            env.fail(f"{label}: the reference gives {int(expected[0, 0]):#010x}, {delta.overflow} overflows and "
                     f"{delta.flush} flushes, the Numerics chapter {slot:#010x}, {overflow * ROWS * 16} and "
                     f"{flush * ROWS * 16}")


@cocotb.test()
async def limits_counted(dut):
    """Results at the flush and overflow limits of every slot format, with OVF_COUNT and FLUSH_COUNT per command."""
    env = MxuEnv(dut, SEEDS["limits_counted"], name="limits_counted", rows=ROWS)
    await env.start()
    rng = env.np_rng
    reference = Reference(ROWS)
    reached = {acc_fmt: set() for acc_fmt in LIMIT_EVENTS}
    await limit_cases(env, reference, mm.IN_FP16, 24, reached)
    await limit_cases(env, reference, mm.IN_FP32, 29, reached)
    for number, (in_fmt, acc_formats, exponents, sides, ops) in enumerate(LIMIT_ROUNDS):
        width = mm.IN_BYTES[in_fmt]
        a_bits = edge_inputs(rng, (2, 4, 16, 16), in_fmt, exponents, sides)
        b_bits = edge_inputs(rng, (2, 8, ROWS, 16), in_fmt, exponents, sides)
        reference.a, reference.b = decode(a_bits, in_fmt), decode(b_bits, in_fmt)
        await env.preload([(A_ADDR, streams.matrix_image(a_bits.reshape(-1, 16), width, 16 * width)),
                           (B_ADDR, streams.matrix_image(b_bits.reshape(-1, 16), width, 16 * width))])
        await env.run_stream(unpack_commands(in_fmt))
        written = set()
        for index in range(6):
            command = limit_command(rng, in_fmt, acc_formats, ops, index, index == 5, written)
            reference.events = set()
            label = (f"round {number} command {index}: {arith.OP_NAMES[command.op]} "
                     f"{arith.OPND_NAMES[command.opnd_fmt]} into {arith.ACC_NAMES[command.acc_fmt]}, "
                     f"{command.passes} passes")
            await count_command(env, reference, command, label)
            reached[command.acc_fmt] |= reference.events
        await env.check(f"limits_counted_{number}", final=number == len(LIMIT_ROUNDS) - 1)
        compare_blocks(env, f"limits_counted round {number}", reference)
    for acc_fmt, needed in LIMIT_EVENTS.items():
        require(env, f"limits_counted into {arith.ACC_NAMES[acc_fmt]}", reached[acc_fmt], needed)
    env.finish()


# FP8 scale bytes of elements in later steps, tiles and rows

def fp8_operand(code, in_fmt, scale):
    """The EXP8 operand of an FP8 element that neither saturates nor flushes, by the unpack rules."""
    if in_fmt == mm.IN_E4M3:
        field, fraction, width, bias = code >> 3 & 0xF, code & 0x7, 3, 7
    else:
        field, fraction, width, bias = code >> 2 & 0x1F, code & 0x3, 2, 15
    if field == 0 and fraction == 0:
        return 0
    significand = fraction if field == 0 else (1 << width) | fraction
    power = (1 - bias if field == 0 else field - bias) - width
    lead = significand.bit_length() - 1
    biased = power + lead + scale
    if not 1 <= biased <= 254:
        raise ValueError(f"element {code:#04x} with scale {scale} leaves the range of ordinary operands")
    return (code >> 7) << 18 | ((significand - (1 << lead)) << (10 - lead)) << 8 | biased


# (unit B, input format, transpose, scratchpad address, row stride, slot stride, step stride)
FP8_LAYOUTS = (
    (0, mm.IN_E4M3, 0, 0x10000, 48, 16 * 48 + 32, 4 * (16 * 48 + 32) + 16),
    (0, mm.IN_E5M2, 1, 0x10000, 48, 16 * 48 + 32, 4 * (16 * 48 + 32) + 16),
    (0, mm.IN_E5M2, 0, mm.SPAD_BYTES - 0x800, 32, 16 * 32 + 16, 4 * (16 * 32 + 16) + 48),
    (0, mm.IN_E4M3, 1, mm.SPAD_BYTES - 0x400, 80, 16 * 80, 4 * 16 * 80 + 32),
    (1, mm.IN_E4M3, 0, 0x10000, 32, ROWS * 32 + 16, 8 * (ROWS * 32 + 16) + 48),
    (1, mm.IN_E5M2, 0, mm.SPAD_BYTES - 0x200, 48, ROWS * 48 + 32, 8 * (ROWS * 48 + 32) + 16),
)
SCALE_TABLE = 0x30000


def fp8_elements(unit_b, transpose, base, row_stride, slot_stride, step_stride):
    """(step, slot, row, column, scratchpad address) of every element an unpack of two steps reads."""
    slots, rows = (8, ROWS) if unit_b else (4, 16)
    for step, slot, row, column in np.ndindex(2, slots, rows, 16):
        line, offset = (column, row) if transpose else (row, column)
        yield step, slot, row, column, base + step * step_stride + slot * slot_stride + line * row_stride + offset


@cocotb.test()
async def fp8_scale_steps(dut):
    """FP8 elements of both steps, every tile or block, transposed, with row gaps and across the scratchpad end."""
    env = MxuEnv(dut, SEEDS["fp8_scale_steps"], name="fp8_scale_steps", rows=ROWS)
    await env.start()
    rng = env.np_rng
    groups = 16 // ROWS
    scales = 100 + rng.permutation(512) % 48
    await env.preload([(SCALE_TABLE, bytes(int(x) for x in scales))])
    zeros_a = [(0x60000, bytes(2 * 4 * 16 * 32))]
    zeros_b = [(0x68000, bytes(2 * 8 * ROWS * 32))]
    for number, (unit_b, in_fmt, transpose, base, row_stride, slot_stride, step_stride) in enumerate(FP8_LAYOUTS):
        elements = list(fp8_elements(unit_b, transpose, base, row_stride, slot_stride, step_stride))
        span = max(address for *_, address in elements) - base + 16
        image = bytearray(rng.integers(0, 256, span, dtype=np.uint8).tobytes())
        words = np.zeros((2, 8 if unit_b else 4, ROWS if unit_b else 16, 16), dtype=np.int64)
        for step, slot, row, column, address in elements:
            code = int(rng.integers(0, 256))
            while (code & 0x7F == 0x7F) if in_fmt == mm.IN_E4M3 else (code & 0x7C == 0x7C):
                code = int(rng.integers(0, 256))
            image[address - base] = code
            scale = int(scales[((address - base) % mm.SPAD_BYTES) >> 5])
            words[step, slot, row, column] = fp8_operand(code, in_fmt, scale)
        await env.preload([(base, bytes(image))] + (zeros_a if unit_b else zeros_b))

        fp8 = mm.unpack(unit_b=unit_b, in_fmt=in_fmt, transpose=transpose, release_step=1, spad_addr=base,
                        row_stride=row_stride, slot_stride=slot_stride, step_stride=step_stride,
                        scale_addr=SCALE_TABLE, count=8 if unit_b else 4, k_steps=2, tag=number)
        zero = mm.unpack(unit_b=1 - unit_b, in_fmt=mm.IN_BF16, release_step=1,
                         spad_addr=0x60000 if unit_b else 0x68000, row_stride=32,
                         slot_stride=512 if unit_b else ROWS * 32, step_stride=2048 if unit_b else 8 * ROWS * 32,
                         count=4 if unit_b else 8, k_steps=2, tag=number)
        commands = [fp8, zero]
        instructions = 8 if unit_b else 4 * groups
        for step in range(2):
            for first in range(0, instructions, 8):
                count = min(8, instructions - first)
                if unit_b:
                    operands = dict(a_base=0, a_stride=0, b_base=first, b_stride=1)
                else:
                    operands = dict(a_base=first, a_stride=1, b_base=0, b_stride=0)
                commands.append(mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1,
                                        passes=1, m_count=count, n_count=1, half=step, k_steps=1,
                                        acc_base=first, m_stride=1, release_step=int(first + count == instructions),
                                        **operands))
        await env.run_stream(commands)
        await env.check(f"fp8_scale_steps_{number}", final=number == len(FP8_LAYOUTS) - 1)

        wrong = 0
        for step in range(2):
            observed = np.concatenate([observed_slots(env, step, block) for block in range(instructions)])
            model = np.concatenate([env.model.acc[step, block] & 0xFFFFFFFF for block in range(instructions)])
            expected = words[step].reshape(-1, 16)
            expected = np.where(expected & 0xFF == 0, 0, (expected >> 18) << 31 | (expected & 0xFF) << 23
                                | (expected >> 8 & 0x3FF) << 13)
            for index in np.ndindex(expected.shape):
                if observed[index] != expected[index] or model[index] != expected[index]:
                    wrong += 1
                    if wrong <= 8:
                        env.fail(f"layout {number} step {step} element {index}: expected {int(expected[index]):#010x},"
                                 f" design {int(observed[index]):#010x}, model {int(model[index]):#010x}")
        if wrong:
            env.fail(f"layout {number}: {wrong} elements differ from the unpack rules")
        else:
            env.log.info("layout %d: %d elements equal to the unpack rules", number, 2 * words[0].size)
    env.finish()


# pytest entry points, on the shared top-level builds at ROWS = 8 and 2

SIZES = [pytest.param(2, id="rows2"), pytest.param(8, id="rows8")]


def run_spec(testcase, rows):
    run_top_level("test_numerics_spec", testcase, SEEDS[testcase], rows)


@pytest.mark.parametrize("rows", SIZES)
def test_matmul_rounding(rows):
    run_spec("matmul_rounding", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_elementwise_rounding(rows):
    run_spec("elementwise_rounding", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_limits_counted(rows):
    run_spec("limits_counted", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_fp8_scale_steps(rows):
    run_spec("fp8_scale_steps", rows)

import math
import sys
from collections import Counter
from fractions import Fraction
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import ACC_DUMP_HALF, AXI_ACC_DUMP, CTRL_RUN, CheckFailure, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import matrix_image  # noqa: E402
from test_math_spec import instruction_list  # noqa: E402
from test_pack_random import elementwise_fill, fp32_parts, tile_image  # noqa: E402
from test_pack_spec import observed_outputs, output_addresses  # noqa: E402

import mxu_arith_exact as exact  # noqa: E402

mm = env_module.mm
ROWS = streams.ROWS
SEEDS = {"sr_random_streams": 7101, "sr_accumulate": 7202, "sr_reseed_order": 7303, "sr_math_corners": 7404,
         "sr_pack_corners": 7505, "sr_refused": 7606, "sr_release_words": 7707, "sr_reset": 7808,
         "sr_switch_forwarding": 7909, "sr_refused_reseed": 8010}

# generators of the Stochastic rounding section
MASK32 = 0xFFFFFFFF
MATH_KEY = 0x9E3779B9
PACK_KEY = 0x85EBCA6B
PACK_LANES = 64
RAND_RANGE = 1 << 16

BLOCKS = mm.P["ACC_BLOCKS"]
GROUPS = 16 // ROWS
ROW_STRIDE = 64
TILE_BYTES = 16 * ROW_STRIDE
BLOCK_BYTES = ROWS * ROW_STRIDE
OPERANDS = 0x20000
SCALES = 0x2F000
OUTPUTS = 0x40000
OUTPUTS_END = 0x70000
PERF_BUSY_MATH = 9
PERF_BUSY_PACK = 10
OVERFLOW_REG, FLUSH_REG = "OVF_COUNT", "FLUSH_COUNT"

ACC_NAMES = {mm.ACC_FP32: "FP32", mm.ACC_BF16: "BF16", mm.ACC_FP16: "FP16", mm.ACC_INT32: "INT32"}
OUT_NAMES = {mm.OUT_FP32: "FP32", mm.OUT_BF16: "BF16", mm.OUT_FP16: "FP16", mm.OUT_E4M3: "E4M3",
             mm.OUT_E5M2: "E5M2", mm.OUT_INT8: "INT8", mm.OUT_INT32: "INT32"}
OP_NAMES = {mm.MATMUL: "MATMUL", mm.ELWMUL: "ELWMUL", mm.ELWADD: "ELWADD", mm.ELWSUB: "ELWSUB"}
SR_ACC = (mm.ACC_BF16, mm.ACC_FP16)
SR_PAIRS = [(slot, out) for slot in (mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16, mm.ACC_INT32)
            for out in mm.PACK_PAIRS[slot] if out not in (mm.OUT_INT8, mm.OUT_INT32)]
COPIES = ((mm.ACC_FP32, mm.OUT_FP32), (mm.ACC_BF16, mm.OUT_BF16), (mm.ACC_BF16, mm.OUT_FP32),
          (mm.ACC_FP16, mm.OUT_FP16), (mm.ACC_FP16, mm.OUT_FP32))
ROUNDING_PAIRS = [pair for pair in SR_PAIRS if pair not in COPIES]

# output formats of pack rounding: precision, bias, exponent bits, width
OUT_FORMATS = {mm.OUT_BF16: (8, 127, 8, 16), mm.OUT_FP16: (11, 15, 5, 16), mm.OUT_E4M3: (4, 7, 4, 8),
               mm.OUT_E5M2: (3, 15, 5, 8), mm.OUT_FP32: (24, 127, 8, 32)}
OUT_NAN = {mm.OUT_BF16: 0x7FC0, mm.OUT_FP16: 0x7E00, mm.OUT_E4M3: 0x7F, mm.OUT_E5M2: 0x7E}
OUT_INFINITY = {mm.OUT_BF16: 0x7F80, mm.OUT_FP16: 0x7C00}
FP8_LARGEST = {mm.OUT_E4M3: (Fraction(448), 0x7E), mm.OUT_E5M2: (Fraction(57344), 0x7B)}

power = exact.power
floor_log2 = exact.floor_log2


def make_env(dut, name, **options):
    options.setdefault("watchdog_cycles", 400_000)
    return MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, **options)


# generators

def lane_keys(key, lanes):
    return (np.arange(1, lanes + 1, dtype=np.uint64) * np.uint64(key)) & np.uint64(MASK32)


def seeded(key, lanes, seeds):
    """Generator states after a reseed with each of seeds, shape (seeds, lanes)."""
    keys = lane_keys(key, lanes)[None, :]
    state = (np.asarray(seeds, dtype=np.uint64)[:, None] ^ keys) & np.uint64(MASK32)
    return np.where(state == 0, keys, state)


def xorshift(state):
    mask = np.uint64(MASK32)
    state = state ^ ((state << np.uint64(13)) & mask)
    state = state ^ (state >> np.uint64(17))
    return state ^ ((state << np.uint64(5)) & mask)


def rand_after(key, lanes, seeds, steps):
    """R of every lane at step number steps (from 1) after a reseed with each of seeds."""
    state = seeded(key, lanes, seeds)
    for _ in range(steps):
        state = xorshift(state)
    return (state >> np.uint64(16)).astype(np.int64)


class Generators:
    """The generators of one unit, reseeded and stepped as the Stochastic rounding section defines."""

    def __init__(self, key, lanes, seed=0):
        self.key = key
        self.lanes = lanes
        self.reseed(seed)

    def reseed(self, seed):
        self.state = seeded(self.key, self.lanes, [seed])[0]

    def step(self):
        self.state = xorshift(self.state)
        return (self.state >> np.uint64(16)).astype(np.int64)

    def copy(self):
        twin = Generators(self.key, self.lanes)
        twin.state = self.state.copy()
        return twin


# stochastic rounding of math results, in exact arithmetic

def sr_total(op, opnd_fmt, acc_fmt, phase, clear, a_words, b_words, slot):
    """The exact sum of the combiner's terms, each aligned to 23 fractional bits of the common exponent."""
    slot = 0 if clear else int(slot) & MASK32
    dst = exact.dst_value(slot, acc_fmt)
    if op == mm.MATMUL:
        pairs = list(zip(a_words, b_words))
        lanes = [exact.lane(exact.product_terms(pairs[:8], opnd_fmt, phase), opnd_fmt, acc_fmt, phase),
                 exact.lane(exact.product_terms(pairs[8:], opnd_fmt, phase), opnd_fmt, acc_fmt, phase)]
    elif op == mm.ELWMUL:
        lanes = [exact.lane(exact.product_terms([(a_words, b_words)], opnd_fmt, phase), opnd_fmt, acc_fmt, phase)]
    else:
        b_word = b_words ^ (1 << 18) if op == mm.ELWSUB else b_words
        lanes = [exact.lane(exact.bypass_terms([a_words, b_word], opnd_fmt), opnd_fmt, acc_fmt, 0)]
    lanes = [entry for entry in lanes if entry is not None]
    exponents = [exponent for exponent, _ in lanes] + ([] if dst is None else [dst[0]])
    if not exponents:
        return Fraction(0)
    unit = power(max(exponents) - exact.SLOT_BIAS[acc_fmt] - 23)
    total = sum((exact.round_up(value, unit) for _, value in lanes), Fraction(0))
    if dst is not None:
        total += exact.round_away(dst[1], unit)
    return total


def stochastic_units(magnitude, ulp, rand):
    """(units kept, round up, F) of a magnitude at one unit in the last place, by the rule of the Numerics chapter."""
    units = magnitude / ulp
    kept = math.floor(units)
    below = math.floor((units - kept) * RAND_RANGE)
    return kept, below + rand >= RAND_RANGE, below


def rounding_events(events, below, rand, up):
    if events is None:
        return
    events.add("exact" if below == 0 else ("up" if up else "truncated"))
    if below and below + rand == RAND_RANGE:
        events.add("threshold up")
    if below and below + rand == RAND_RANGE - 1:
        events.add("threshold down")


def sr_slot(total, acc_fmt, rand, events=None):
    """(slot, overflow, flush) of an exact sum rounded stochastically into a BF16 or FP16 slot."""
    if total == 0:
        if events is not None:
            events.add("zero")
        return 0, False, False
    sign = int(total < 0)
    magnitude = abs(total)
    precision, bias = exact.SLOT_PRECISION[acc_fmt], exact.SLOT_BIAS[acc_fmt]
    before = floor_log2(magnitude)
    kept, up, below = stochastic_units(magnitude, power(before - precision + 1), rand)
    rounding_events(events, below, rand, up)
    rounded = (kept + up) * power(before - precision + 1)
    exponent = floor_log2(rounded)
    biased = exponent + bias
    limit = 32 if acc_fmt == mm.ACC_FP16 else 255
    if events is not None and exponent > before:
        if biased == 1:
            events.add("up out of flush")
        if biased == limit:
            events.add("up into overflow")
    if biased <= 0:
        if events is not None:
            events.add("flush after truncation" if below else "flush")
        return 0, False, True
    fraction = (rounded / power(exponent) - 1) * (1 << (precision - 1))
    if acc_fmt == mm.ACC_FP16:
        if biased >= limit:
            return sign << 31 | 0x7FFF0000, True, False
        if events is not None and biased == 31 and int(fraction) == 0x3FF:
            events.add("exponent 31 all ones kept")
        return (sign << 15 | biased << 10 | int(fraction)) << 16, False, False
    if biased >= limit:
        return sign << 31 | 0x7F800000, True, False
    if events is not None and biased == 254 and int(fraction) == 0x7F:
        events.add("exponent 254 all ones kept")
    return sign << 31 | biased << 23 | int(fraction) << 16, False, False


class MathReplay:
    """MATH commands replayed datum by datum in exact arithmetic, with the math generators."""

    def __init__(self, rows, seed=0):
        self.rows = rows
        self.generators = Generators(MATH_KEY, 16 * rows, seed)

    def command(self, c, acc, bank_a, bank_b, select=None, events=None, compute=True):
        """Applies c to acc (half, block, row, column) in place for the selected slots, and returns the overflow and
        flush counts of those slots."""
        if c.reseed:
            self.generators.reseed(c.seed)
        rows = self.rows
        select = np.ones((rows, 16), dtype=bool) if select is None else select
        positions = [tuple(index) for index in np.argwhere(select)]
        overflow = flush = 0
        for step, phase, m, n, block, clear in instruction_list(c):
            rand = self.generators.step() if c.stochastic else None
            if not compute:
                continue
            b_block = bank_b[(c.b_base + m * c.b_stride) % 8]
            if c.op == mm.MATMUL:
                a_tile = bank_a[(c.a_base + n * c.a_stride) % 4]
            else:
                x = (c.a_base + m * c.a_stride) % (64 // rows)
                groups = 16 // rows
                a_rows = bank_a[x // groups][(x % groups) * rows:(x % groups) * rows + rows]
            slots = acc[c.half, block]
            for i, j in positions:
                if c.op == mm.MATMUL:
                    a_words, b_words = [int(w) for w in a_tile[:, j]], [int(w) for w in b_block[i, :]]
                else:
                    a_words, b_words = int(a_rows[i, j]), int(b_block[i, j])
                if rand is None:
                    value, over, flushed = exact.datum(c.op, c.opnd_fmt, c.acc_fmt, phase, clear, a_words, b_words,
                                                       int(slots[i, j]))
                else:
                    total = sr_total(c.op, c.opnd_fmt, c.acc_fmt, phase, clear, a_words, b_words, slots[i, j])
                    value, over, flushed = sr_slot(total, c.acc_fmt, int(rand[16 * i + j]), events)
                slots[i, j] = value
                overflow += over
                flush += flushed
        return overflow, flush


# stochastic rounding of pack conversions

def pack_input(slot, slot_fmt, relu):
    """(kind, sign, magnitude) of a slot as the PACK section reads it: kind is value, nan or infinity."""
    slot = int(slot) & MASK32
    if relu and slot >> 31:
        slot = 0
    if slot_fmt == mm.ACC_INT32:
        value = slot - (1 << 32) if slot >> 31 else slot
        return "value", int(value < 0), Fraction(abs(value))
    if slot_fmt == mm.ACC_FP16:
        exponent = slot >> 26 & 0x1F
        if exponent == 0:
            return "value", 0, Fraction(0)
        return "value", slot >> 31, (1 + Fraction(slot >> 16 & 0x3FF, 1024)) * power(exponent - 15)
    bits = slot if slot_fmt == mm.ACC_FP32 else slot & 0xFFFF0000
    sign, exponent, mantissa = bits >> 31, bits >> 23 & 0xFF, bits & 0x7FFFFF
    if exponent == 255:
        return ("nan" if mantissa else "infinity"), sign, None
    if exponent == 0:
        return "value", sign, mantissa * power(-149)
    return "value", sign, (1 + Fraction(mantissa, 1 << 23)) * power(exponent - 127)


def encode_output(sign, magnitude, out_fmt):
    precision, bias, _, width = OUT_FORMATS[out_fmt]
    top = sign << (width - 1)
    if magnitude == 0:
        return top
    exponent = floor_log2(magnitude)
    if exponent < 1 - bias:
        fraction = magnitude / power(2 - bias - precision)
        assert fraction.denominator == 1
        return top | int(fraction)
    fraction = (magnitude / power(exponent) - 1) * (1 << (precision - 1))
    assert fraction.denominator == 1
    return top | (exponent + bias) << (precision - 1) | int(fraction)


def pack_stochastic(slot, slot_fmt, out_fmt, relu, rand, events=None):
    """(output word, saturated) of one slot converted with stochastic rounding, from the Numerics chapter."""
    if (slot_fmt, out_fmt) in COPIES:
        words, saturated = mm.convert_output(np.array([slot]), slot_fmt, out_fmt, bool(relu))
        return int(words[0]), bool(saturated[0])
    kind, sign, magnitude = pack_input(slot, slot_fmt, relu)
    precision, bias, exponent_bits, width = OUT_FORMATS[out_fmt]
    if kind == "nan":
        if events is not None:
            events.add("nan")
        return OUT_NAN[out_fmt] | sign << (width - 1), False
    if kind == "infinity":
        if events is not None:
            events.add("infinity")
        if out_fmt in FP8_LARGEST:
            return FP8_LARGEST[out_fmt][1] | sign << 7, True
        return OUT_INFINITY[out_fmt] | sign << (width - 1), False
    if magnitude == 0:
        if events is not None:
            events.add(f"zero input sign {sign}")
        return sign << (width - 1), False
    if out_fmt in FP8_LARGEST and magnitude > FP8_LARGEST[out_fmt][0]:
        if events is not None:
            events.add("saturated")
        return FP8_LARGEST[out_fmt][1] | sign << 7, True
    exponent = max(floor_log2(magnitude), 1 - bias)
    ulp = power(exponent - precision + 1)
    kept, up, below = stochastic_units(magnitude, ulp, rand)
    rounding_events(events, below, rand, up)
    rounded = (kept + up) * ulp
    if out_fmt in OUT_INFINITY and rounded >= power(1 << (exponent_bits - 1)):
        if events is not None:
            events.add("up into infinity" if up and kept * ulp < power(1 << (exponent_bits - 1)) else "infinity")
        return OUT_INFINITY[out_fmt] | sign << (width - 1), False
    if events is not None:
        if rounded == 0:
            events.add(f"zero result sign {sign}")
        elif floor_log2(rounded) < 1 - bias:
            events.add("subnormal result")
    return encode_output(sign, rounded, out_fmt), False


def pack_beats(c, rows):
    """Beats of a pack in order, each a list of (lane, m, n, i, j), as the Stochastic rounding section orders them."""
    pair_rows = 2 if rows > 1 else 1
    single_rows = min(rows, 4)
    beats = []
    for m in range(c.m_count):
        n = 0
        while n < c.n_count:
            if n < c.n_count - 1:
                for b in range(rows // pair_rows):
                    beats.append([(16 * q + j, m, n + q % 2, b * pair_rows + q // 2, j)
                                  for q in range(2 * pair_rows) for j in range(16)])
                n += 2
            else:
                for b in range(rows // single_rows):
                    beats.append([(16 * q + j, m, n, b * single_rows + q, j) for q in range(single_rows)
                                  for j in range(16)])
                n += 1
    return beats


def pack_block(c, m, n):
    return (c.acc_base + m * c.m_stride + n * c.n_stride) % BLOCKS


class PackReplay:
    """PACK commands replayed slot by slot, with the pack generators."""

    def __init__(self, rows, seed=0):
        self.rows = rows
        self.generators = Generators(PACK_KEY, PACK_LANES, seed)

    def command(self, c, acc_half, events=None):
        """(words, saturated, R per output) of a stochastic pack, or None for a pack without stochastic, whose beats
        leave the generators alone."""
        if c.reseed:
            self.generators.reseed(c.seed)
        if not c.stochastic:
            return None
        rows = self.rows
        shape = (c.m_count * rows, c.n_count * 16)
        words = np.zeros(shape, dtype=np.int64)
        saturated = np.zeros(shape, dtype=bool)
        rands = np.full(shape, -1, dtype=np.int64)
        for beat in pack_beats(c, rows):
            rand = self.generators.step()
            for lane, m, n, i, j in beat:
                slot = acc_half[pack_block(c, m, n), i, j]
                r, column = m * rows + i, n * 16 + j
                if rands[r, column] >= 0:
                    raise CheckFailure(f"the beat order converts output ({r}, {column}) twice")
                rands[r, column] = rand[lane]
                words[r, column], saturated[r, column] = pack_stochastic(slot, c.slot_fmt, c.out_fmt, c.relu,
                                                                         int(rand[lane]), events)
        if (rands < 0).any():
            raise CheckFailure("the beat order leaves outputs unconverted")
        return words, saturated, rands


# operands and accumulator

def value_bits(value, fmt):
    """Bits of an exact nonzero value (a signed Fraction) in FP32, BF16 or FP16 input format."""
    sign = int(value < 0)
    magnitude = abs(Fraction(value))
    exponent = floor_log2(magnitude)
    if fmt == mm.IN_FP16:
        fraction = (magnitude / power(exponent) - 1) * 1024
        assert fraction.denominator == 1 and 1 <= exponent + 15 <= 31, value
        return sign << 15 | (exponent + 15) << 10 | int(fraction)
    fraction = (magnitude / power(exponent) - 1) * (1 << 23)
    assert fraction.denominator == 1 and 1 <= exponent + 127 <= 254, value
    bits = sign << 31 | (exponent + 127) << 23 | int(fraction)
    if fmt == mm.IN_BF16:
        assert bits & 0xFFFF == 0
        return bits >> 16
    assert bits & 0x1FFF == 0, "not exact in TF32"
    return bits


def odd_part(units):
    return units >> ((units & -units).bit_length() - 1)


def bank_images(a_bits, a_formats, b_bits, b_formats):
    loads = [(OPERANDS + t * TILE_BYTES, matrix_image(a_bits[t], mm.IN_BYTES[a_formats[t]], ROW_STRIDE))
             for t in range(4)]
    loads += [(OPERANDS + 0x1000 + b * BLOCK_BYTES, matrix_image(b_bits[b], mm.IN_BYTES[b_formats[b]], ROW_STRIDE))
              for b in range(8)]
    return loads


def bank_unpacks(a_formats, b_formats, tag):
    """Unpacks of four A tiles and eight B blocks, one command each, the last of each unpacker releasing."""
    commands = [mm.unpack(unit_b=0, in_fmt=a_formats[t], release_step=int(t == 3), spad_addr=OPERANDS + t * TILE_BYTES,
                          row_stride=ROW_STRIDE, slot_stride=TILE_BYTES, count=1, first_slot=t, k_steps=1,
                          tag=(tag + t) & 0xFF) for t in range(4)]
    commands += [mm.unpack(unit_b=1, in_fmt=b_formats[b], release_step=int(b == 7),
                           spad_addr=OPERANDS + 0x1000 + b * BLOCK_BYTES, row_stride=ROW_STRIDE,
                           slot_stride=BLOCK_BYTES, count=1, first_slot=b, k_steps=1, tag=(tag + 4 + b) & 0xFF)
                 for b in range(8)]
    return commands


async def fill_bank(env, a_bits, a_formats, b_bits, b_formats, tag=0xC0):
    """Unpacks four A tiles and eight B blocks into the next bank, and returns its operands."""
    await env.preload(bank_images(a_bits, a_formats, b_bits, b_formats))
    bank = env.model.write_bank[0]
    await env.run_stream(bank_unpacks(a_formats, b_formats, tag))
    return env.model.opnd_a[bank].copy(), env.model.opnd_b[bank].copy()


def clear_halves(tag):
    """Every block of both halves written by a nearest FP32 MATMUL that clears, so that every later read is defined."""
    return [mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=0, passes=1,
                    m_count=8, n_count=4, half=half, k_steps=1, acc_base=0, m_stride=4, n_stride=1,
                    tag=(tag + half) & 0xFF) for half in (0, 1)]


async def run_queued(env, commands):
    """Pushes commands with run clear, so that they run back to back, then sets run and waits for idle."""
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)


async def check_all(env, label):
    """The model check with every written accumulator block dumped, so that the dump holds the design's slots."""
    env.acc_dumped = [None, None]
    return await env.check(label)


def observed_half(env, half):
    base = AXI_ACC_DUMP + half * ACC_DUMP_HALF
    data = np.frombuffer(bytes(env.axi.mem[base:base + BLOCKS * BLOCK_BYTES]), dtype="<u4")
    return data.reshape(BLOCKS, ROWS, 16).astype(np.int64)


def compare_blocks(env, label, expected, blocks, half=0, select=None, limit=12):
    """Design slots from the last dump, and the model's, against expected slots (block, row, column) of the
    listed blocks."""
    select = np.ones((ROWS, 16), dtype=bool) if select is None else select
    wrong = 0
    for source, slots in (("design", observed_half(env, half)), ("model", env.model.acc[half])):
        lines = []
        for block in blocks:
            for i, j in np.argwhere(select):
                want, seen = int(expected[block, i, j]) & MASK32, int(slots[block, i, j]) & MASK32
                if want != seen:
                    lines.append(f"{source} half {half} block {block} slot ({i}, {j}): expected {want:08x} "
                                 f"observed {seen:08x}")
        for line in lines[:limit]:
            env.log.error("%s: %s", label, line)
        if lines:
            env.fail(f"{label}: {len(lines)} slots of the {source} differ from the exact stochastic reference")
        wrong += len(lines)
    return wrong


def model_outputs(env, c):
    """Output words of a pack in the model's scratchpad."""
    addresses = output_addresses(c)
    words = np.zeros(addresses.shape, dtype=np.int64)
    for byte in range(mm.OUT_BYTES[c.out_fmt]):
        words |= env.model.spad[(addresses + byte) % mm.SPAD_BYTES].astype(np.int64) << (8 * byte)
    return words


def compare_pack_words(env, label, c, expected, limit=8):
    """Pack outputs of the design, from the last dump, and of the model against expected words."""
    wrong = 0
    for source, observed in (("design", observed_outputs(env, c)), ("model", model_outputs(env, c))):
        positions = np.argwhere(observed != expected)
        for r, column in positions[:limit]:
            env.log.error("%s: %s output (%d, %d): expected %x observed %x", label, source, r, column,
                          expected[r, column], observed[r, column])
        if len(positions):
            env.fail(f"{label}: {len(positions)} of {expected.size} {source} pack outputs differ from the "
                     "stochastic reference")
        wrong += len(positions)
    return wrong


async def read_counts(env):
    return await env.read(reg(OVERFLOW_REG)), await env.read(reg(FLUSH_REG))


class DstProbe:
    """Dst distances of the instructions in stage A, from the testbench probes."""

    def __init__(self, env):
        for name in ("probe_dst_valid", "probe_dst_dist"):
            if not hasattr(env.dut, name):
                raise CheckFailure(f"mxu_tb_top has no {name}; the forwarding checks cannot run")
        self.env = env
        self.reads = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.probe_dst_valid.value):
                self.reads.append(int(dut.probe_dst_dist.value))

    def take(self):
        reads, self.reads = self.reads, []
        return reads


def require(env, label, reached, wanted):
    missing = [name for name in wanted if not reached.get(name)]
    env.log.info("%s: reached %s", label, dict(sorted(reached.items())))
    if missing:
        env.fail(f"{label}: the case does not reach {', '.join(missing)}")


def special_seeds(rng, key, lanes):
    """Seeds of every kind: random, 0, all ones and one equal to a lane constant, whose lane takes the constant."""
    keys = lane_keys(key, lanes)
    return [int(rng.integers(1, 1 << 32)), 0, MASK32, int(keys[int(rng.integers(0, lanes))])]


# random streams

RANDOM_A = (mm.IN_FP32, mm.IN_BF16, mm.IN_FP16, mm.IN_INT8)
RANDOM_B = (mm.IN_FP32, mm.IN_FP32, mm.IN_BF16, mm.IN_BF16, mm.IN_FP16, mm.IN_FP16, mm.IN_INT8, mm.IN_INT8)
STYLE_TILES = {mm.OPND_EXP8: (0, 1), mm.OPND_FP16: (2,), mm.OPND_INT8: (3,)}
STYLE_BLOCKS = {mm.OPND_EXP8: (0, 1, 2, 3), mm.OPND_FP16: (4, 5), mm.OPND_INT8: (6, 7)}


def random_bank(rng):
    a_bits = [streams.float_bits(rng, (16, 16), fmt, spread=4) for fmt in RANDOM_A]
    b_bits = [streams.float_bits(rng, (ROWS, 16), fmt, spread=4) for fmt in RANDOM_B]
    return a_bits, b_bits


def random_math(rng, tag, half, stochastic, op=None, acc_fmt=None, reseed=None, seed=None, clear=None):
    """A MATH command of a few instructions into a few blocks of half, on operands of its own style."""
    if acc_fmt is None:
        acc_fmt = int(rng.integers(0, 4))
    styles = [opnd for opnd, acc in mm.arith.LEGAL_FORMATS if acc == acc_fmt]
    opnd_fmt = int(rng.choice(styles))
    op = int(rng.integers(0, 4)) if op is None else op
    single = op in (mm.ELWADD, mm.ELWSUB) or opnd_fmt == mm.OPND_INT8
    element = op != mm.MATMUL
    tile = int(rng.choice(STYLE_TILES[opnd_fmt]))
    clear = rng.random() < 0.3 if clear is None else clear
    fields = dict(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=int(clear), release_step=0,
                  passes=1 if single else int(rng.integers(1, 5)), m_count=int(rng.integers(1, 4)),
                  n_count=1 if element else int(rng.integers(1, 3)), half=half, k_steps=int(rng.integers(1, 3)),
                  acc_base=int(rng.integers(0, BLOCKS)), m_stride=int(rng.integers(0, 4)),
                  n_stride=int(rng.integers(0, 4)), b_base=int(rng.choice(STYLE_BLOCKS[opnd_fmt])), b_stride=0,
                  a_base=tile * GROUPS + int(rng.integers(0, GROUPS)) if element else tile, a_stride=0,
                  stochastic=int(stochastic and acc_fmt in SR_ACC), tag=tag & 0xFF)
    if reseed is None:
        reseed = rng.random() < 0.3
    if reseed:
        fields.update(reseed=1, seed=int(rng.integers(0, 1 << 32)) if seed is None else seed)
    return mm.math(**fields)


class OutputWindow:
    """Scratchpad areas for pack outputs, handed out in turn."""

    def __init__(self, start=OUTPUTS, end=OUTPUTS_END):
        self.start, self.end, self.next = start, end, start

    def take(self, size):
        size = streams.align(size, 512)
        if self.next + size > self.end:
            self.next = self.start
        address = self.next
        self.next += size
        return address


def random_pack(rng, window, tag, half, slot_fmt, out_fmt, stochastic, reseed=None, seed=None, **shape):
    fields = dict(m_count=int(rng.integers(1, 4)), n_count=int(rng.integers(1, 4)),
                  acc_base=int(rng.integers(0, BLOCKS)), m_stride=int(rng.integers(0, BLOCKS)),
                  n_stride=int(rng.integers(0, BLOCKS)))
    fields.update(shape)
    width = mm.OUT_BYTES[out_fmt]
    row_stride = streams.align(16 * fields["n_count"] * width) + 16 * int(rng.integers(0, 3))
    spad_addr = window.take(fields["m_count"] * ROWS * row_stride)
    if reseed is None:
        reseed = rng.random() < 0.3
    extra = dict(reseed=1, seed=int(rng.integers(0, 1 << 32)) if seed is None else seed) if reseed else {}
    return mm.pack(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=int(rng.random() < 0.3),
                   stochastic=int(stochastic), spad_addr=spad_addr, row_stride=row_stride, scale_addr=SCALES,
                   tag=tag & 0xFF, **fields, **extra)


def check_packs(env, label, replay, packs, acc_half, reached):
    """Each stochastic pack of a burst against the pack replay, which follows every pack in push order."""
    wrong = 0
    for index, c in enumerate(packs):
        events = set()
        result = replay.command(c, acc_half, events)
        if result is None:
            continue
        wrong += compare_pack_words(env, f"{label} pack {index} {ACC_NAMES[c.slot_fmt]} to {OUT_NAMES[c.out_fmt]}",
                                    c, result[0])
        for event in events:
            reached[f"pack {event}"] += 1
        reached[f"stochastic pack {ACC_NAMES[c.slot_fmt]} to {OUT_NAMES[c.out_fmt]}"] += 1
    return wrong


@cocotb.test()
async def sr_random_streams(dut):
    """Random MATH and PACK commands with the stochastic flag set and clear, reseeds with random and special seeds,
    queued back to back, every datum against the model and every stochastic pack against the pack rule."""
    name = "sr_random_streams"
    env = make_env(dut, name, backpressure=0.2)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    scales = rng.integers(0, 1 << 22, 64).astype("<u4")
    await env.preload([(SCALES, scales.tobytes())])
    await run_queued(env, clear_halves(0xE0))
    window = OutputWindow()
    replay = PackReplay(ROWS)
    reached = Counter()
    math_cases = [(op, acc) for op in range(4) for acc in SR_ACC]
    nearest_cases = [(op, acc) for op in range(4) for acc in range(4)]
    pack_cases = list(SR_PAIRS)
    rng.shuffle(math_cases)
    rng.shuffle(nearest_cases)
    rng.shuffle(pack_cases)
    math_seeds = special_seeds(rng, MATH_KEY, 16 * ROWS)
    pack_seeds = special_seeds(rng, PACK_KEY, PACK_LANES)
    tag = 0
    bursts = 6
    for burst in range(bursts):
        label = f"{name} burst {burst}"
        half = burst % 2
        maths = []
        for index in range(10):
            stochastic = rng.random() < 0.6
            cases = math_cases if stochastic else nearest_cases
            op, acc = cases.pop() if cases else (None, None)
            seed = math_seeds.pop() if math_seeds and index == 3 else None
            maths.append(random_math(rng, tag, half, stochastic, op=op, acc_fmt=acc,
                                     reseed=True if seed is not None else None, seed=seed))
            tag += 1
        packs = []
        for index in range(5):
            stochastic = rng.random() < 0.7
            if stochastic:
                slot_fmt, out_fmt = pack_cases.pop() if pack_cases else SR_PAIRS[int(rng.integers(0, len(SR_PAIRS)))]
            else:
                slot_fmt = int(rng.choice(list(mm.PACK_PAIRS)))
                out_fmt = int(rng.choice(mm.PACK_PAIRS[slot_fmt]))
            seed = pack_seeds.pop() if pack_seeds and index == 1 else None
            packs.append(random_pack(rng, window, tag, 1 - half, slot_fmt, out_fmt, stochastic,
                                     reseed=True if seed is not None else None, seed=seed))
            tag += 1
        acc_half = env.model.acc[1 - half].copy()
        order = maths + packs
        rng.shuffle(order)
        packs = [c for c in order if c.opcode == mm.OPC_PACK]
        await run_queued(env, order)
        await env.check(label)
        check_packs(env, label, replay, packs, acc_half, reached)
        for c in maths:
            mode = "stochastic" if c.stochastic else "nearest"
            reached[f"{mode} {OP_NAMES[c.op]} into {ACC_NAMES[c.acc_fmt]}"] += 1
            reached["math reseed"] += c.reseed
        for c in packs:
            reached["pack reseed"] += c.reseed
            reached["pack pair and last block"] += int(c.n_count % 2 == 1 and c.n_count > 1 and c.stochastic)
    await env.check(name, final=True)
    wanted = [f"stochastic {OP_NAMES[op]} into {ACC_NAMES[acc]}" for op in range(4) for acc in SR_ACC]
    wanted += [f"nearest {OP_NAMES[op]} into {ACC_NAMES[acc]}" for op in range(4) for acc in SR_ACC]
    wanted += [f"stochastic pack {ACC_NAMES[slot]} to {OUT_NAMES[out]}" for slot, out in SR_PAIRS]
    wanted += ["math reseed", "pack reseed", "pack pair and last block", "pack up", "pack truncated", "pack exact"]
    require(env, name, reached, wanted)
    env.finish()


# accumulation into one block

def accumulation_commands(acc_fmt, tag, first_block, seed):
    """MATMULs of one stochastic chain: one block over many K steps and passes (distance 1), then two, three and
    sixteen blocks in turn (distances 2 and 3 and the RAM), and commands that alternate nearest and stochastic."""
    opnd_fmt = mm.OPND_FP16 if acc_fmt == mm.ACC_FP16 else mm.OPND_EXP8
    tile = 2 if acc_fmt == mm.ACC_FP16 else 0
    b_base = 4 if acc_fmt == mm.ACC_FP16 else 0

    def command(tag, stochastic, **fields):
        shape = dict(m_count=1, n_count=1, m_stride=1, n_stride=0, passes=2, k_steps=1, clear=0,
                     b_stride=int(acc_fmt != mm.ACC_FP16), a_stride=0)
        shape.update(fields)
        return mm.math(op=mm.MATMUL, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, release_step=0, half=0,
                       acc_base=first_block, b_base=b_base, a_base=tile, stochastic=int(stochastic),
                       tag=tag & 0xFF, **shape)

    segments = [
        ("distance 1", [command(tag, True, clear=1, k_steps=12, passes=3, reseed=1, seed=seed)]),
        ("distance 2", [command(tag + 1, True, m_count=2, k_steps=6, passes=2)]),
        ("distance 3", [command(tag + 2, True, m_count=3, k_steps=4, passes=2, clear=1)]),
        ("ram", [command(tag + 3, True, m_count=4, n_count=4, m_stride=4, n_stride=1, k_steps=2, passes=1,
                         b_stride=0)]),
        ("alternating", [command(tag + 4 + index, index % 2 == 0 if index < 6 else index % 3 != 0,
                                 m_count=1 + index % 2, k_steps=1 + index % 3, passes=1 + index % 2)
                         for index in range(10)]),
    ]
    return segments


@cocotb.test()
async def sr_accumulate(dut):
    """Stochastic MATMULs accumulating into one block over many K steps and passes, reading their Dst at
    distances 1, 2 and 3 and from the RAM, and nearest and stochastic commands alternating into the same blocks,
    into BF16 and FP16 accumulators."""
    name = "sr_accumulate"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    bank_a, bank_b = await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    probe = DstProbe(env)
    replay = MathReplay(ROWS)
    select = np.zeros((ROWS, 16), dtype=bool)
    select[0, [0, 5, 10, 15]] = True
    select[ROWS - 1, [3, 8, 12]] = True
    select[ROWS // 2, 6] = True
    reached = Counter()
    for acc_fmt, first_block, seed in ((mm.ACC_BF16, 0, int(rng.integers(0, 1 << 32))), (mm.ACC_FP16, 16, 0)):
        for label, commands in accumulation_commands(acc_fmt, 0x10 + first_block, first_block, seed):
            label = f"{name} {ACC_NAMES[acc_fmt]} {label}"
            acc = env.model.acc.copy()
            probe.take()
            await run_queued(env, commands)
            await check_all(env, label)
            events = set()
            for c in commands:
                replay.command(c, acc, bank_a, bank_b, select, events)
            compare_blocks(env, label, acc[0], sorted({block for c in commands
                                                       for *_, block, _ in instruction_list(c)}), select=select)
            distances = Counter(probe.take())
            env.log.info("%s: Dst distances %s, rounding %s", label, dict(distances), sorted(events))
            for distance in distances:
                reached[f"{ACC_NAMES[acc_fmt]} distance {distance}"] += distances[distance]
            for event in events:
                reached[f"{ACC_NAMES[acc_fmt]} {event}"] += 1
            if label.endswith("alternating"):
                modes = [c.stochastic for c in commands]
                switches = sum(a != b for a, b in zip(modes, modes[1:]))
                reached[f"{ACC_NAMES[acc_fmt]} mode switches into one block"] += switches
    wanted = [f"{ACC_NAMES[acc]} {what}" for acc in SR_ACC
              for what in ("distance 1", "distance 2", "distance 3", "distance 0", "up", "truncated",
                           "mode switches into one block")]
    require(env, name, reached, wanted)
    probe.task.cancel()
    await env.check(name, final=True)
    env.finish()


# reseed order

# the slots replayed in exact arithmetic where a command has many MATMUL instructions
SUBSET = np.zeros((ROWS, 16), dtype=bool)
SUBSET[0, ::3] = True
SUBSET[ROWS - 1, 1::4] = True


def differs(first, second, blocks):
    return any(not np.array_equal(first[0, block] & MASK32, second[0, block] & MASK32) for block in blocks)


def reseed_math_commands(tag, acc_fmt, seeds):
    """C1 stochastic with reseed A, C2 nearest with reseed B, C3 stochastic without reseed, then C4 with reseed C
    right behind C3 and C5 continuing it. C3 reads the block of C1's last instruction."""
    opnd_fmt = mm.OPND_FP16 if acc_fmt == mm.ACC_FP16 else mm.OPND_EXP8
    tile = 2 if acc_fmt == mm.ACC_FP16 else 0
    b_base = 4 if acc_fmt == mm.ACC_FP16 else 0
    base = 0 if acc_fmt == mm.ACC_BF16 else 16

    def command(index, op, stochastic, block, **fields):
        shape = dict(m_count=1, n_count=1, m_stride=1, n_stride=1, passes=1, k_steps=1, clear=0)
        shape.update(fields)
        element = op != mm.MATMUL
        return mm.math(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, release_step=0, half=0, acc_base=base + block,
                       b_base=b_base, b_stride=1, a_base=tile * GROUPS if element else tile, a_stride=0,
                       stochastic=int(stochastic), tag=(tag + index) & 0xFF, **shape)

    return [
        command(0, mm.MATMUL, True, 0, clear=1, m_count=2, n_count=2, m_stride=2, k_steps=2, passes=2, reseed=1,
                seed=seeds[0]),
        command(1, mm.ELWADD, False, 4, clear=1, m_count=2, reseed=1, seed=seeds[1]),
        command(2, mm.MATMUL, True, 3, m_count=2, k_steps=1, passes=2),
        command(3, mm.ELWMUL, True, 6, clear=1, reseed=1, seed=seeds[2]),
        command(4, mm.ELWADD, True, 6, m_count=1, k_steps=2),
    ]


def reseed_pack_commands(rng, window, tag, seeds):
    """P1 stochastic with reseed A, P2 nearest with reseed B, P3 stochastic without reseed, P4 with reseed C right
    behind P3 and P5 continuing it, over FP32 slots of half 1."""
    shapes = [(mm.ACC_FP32, mm.OUT_BF16, dict(m_count=2, n_count=3), dict(reseed=1, seed=seeds[0])),
              (mm.ACC_FP32, mm.OUT_E4M3, dict(m_count=1, n_count=2), dict(reseed=1, seed=seeds[1])),
              (mm.ACC_FP32, mm.OUT_FP16, dict(m_count=2, n_count=1), {}),
              (mm.ACC_BF16, mm.OUT_E5M2, dict(m_count=1, n_count=1), dict(reseed=1, seed=seeds[2])),
              (mm.ACC_INT32, mm.OUT_FP32, dict(m_count=1, n_count=2), {})]
    packs = []
    for index, (slot_fmt, out_fmt, shape, extra) in enumerate(shapes):
        fields = dict(shape, acc_base=int(rng.integers(0, BLOCKS)), m_stride=int(rng.integers(1, BLOCKS)),
                      n_stride=int(rng.integers(1, BLOCKS)))
        width = mm.OUT_BYTES[out_fmt]
        row_stride = streams.align(16 * fields["n_count"] * width)
        packs.append(mm.pack(half=1, slot_fmt=slot_fmt, out_fmt=out_fmt, stochastic=int(index != 1),
                             spad_addr=window.take(fields["m_count"] * ROWS * row_stride), row_stride=row_stride,
                             tag=(tag + index) & 0xFF, **fields, **extra))
    return packs


@cocotb.test()
async def sr_reseed_order(dut):
    """Reseeds against instructions and beats still in the pipeline, for MATH and PACK: C1 stochastic with reseed A,
    C2 nearest with reseed B, C3 stochastic without reseed, which must continue B's sequence, and a reseed right
    behind a stochastic command, all queued back to back, with special seeds."""
    name = "sr_reseed_order"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    bank_a, bank_b = await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    math_replay = MathReplay(ROWS)
    pack_replay = PackReplay(ROWS)
    window = OutputWindow()
    math_seeds = special_seeds(rng, MATH_KEY, 16 * ROWS)
    pack_seeds = special_seeds(rng, PACK_KEY, PACK_LANES)
    probe = DstProbe(env)
    reached = Counter()
    for round_index in range(2):
        label = f"{name} round {round_index}"
        seeds = [math_seeds[(round_index + k) % 4] for k in range(3)]
        maths = []
        for acc_fmt in SR_ACC:
            maths += reseed_math_commands(0x20 + 8 * round_index, acc_fmt, seeds)
        pseeds = [pack_seeds[(round_index + k) % 4] for k in range(3)]
        packs = reseed_pack_commands(rng, window, 0x80 + 8 * round_index, pseeds)
        acc = env.model.acc.copy()
        acc_half = env.model.acc[1].copy()
        probe.take()
        await run_queued(env, maths + packs)
        await check_all(env, label)
        distances = Counter(probe.take())
        reached["distance 1 across a reseed"] += distances[1]

        # the design against the replay, and the replay against the sequences a wrong order would give
        for index, c in enumerate(maths):
            generators = math_replay.generators.copy()
            before = acc.copy()
            math_replay.command(c, acc, bank_a, bank_b, SUBSET if c.op == mm.MATMUL else None)
            if index % 5 != 2:
                continue
            # C3 as it would come out with C2's reseed skipped, or with C2's instructions stepping the generators
            skipped = generators.copy()
            skipped.reseed(maths[index - 2].seed)
            for _ in instruction_list(maths[index - 2]):
                skipped.step()
            stepping = generators.copy()
            for _ in instruction_list(maths[index - 1]):
                stepping.step()
            blocks = sorted({block for *_, block, _ in instruction_list(c)})
            for wrong, state in (("C2's reseed skipped", skipped), ("C2's instructions stepping", stepping)):
                other = MathReplay(ROWS)
                other.generators = state
                alternative = before.copy()
                other.command(c, alternative, bank_a, bank_b, SUBSET)
                reached[f"math {wrong} changes C3"] += differs(acc, alternative, blocks)
        # blocks that a MATMUL writes are replayed in part, the others whole
        partly = {block for c in maths if c.op == mm.MATMUL for *_, block, _ in instruction_list(c)}
        wholly = {block for c in maths for *_, block, _ in instruction_list(c)} - partly
        compare_blocks(env, label, acc[0], sorted(partly), select=SUBSET)
        compare_blocks(env, label, acc[0], sorted(wholly))

        for index, c in enumerate(packs):
            generators = pack_replay.generators.copy()
            result = pack_replay.command(c, acc_half)
            if result is None:
                continue
            compare_pack_words(env, f"{label} pack {index}", c, result[0])
            if index != 2:
                continue
            skipped = PackReplay(ROWS)
            skipped.generators = generators.copy()
            skipped.generators.reseed(packs[0].seed)
            for _ in pack_beats(packs[0], ROWS):
                skipped.generators.step()
            stepping = PackReplay(ROWS)
            stepping.generators = generators.copy()
            for _ in pack_beats(packs[1], ROWS):
                stepping.generators.step()
            for wrong, other in (("P2's reseed skipped", skipped), ("P2's beats stepping", stepping)):
                alternative = other.command(c, acc_half)
                reached[f"pack {wrong} changes P3"] += int((alternative[0] != result[0]).any())
    wanted = ["distance 1 across a reseed", "math C2's reseed skipped changes C3",
              "math C2's instructions stepping changes C3", "pack P2's reseed skipped changes P3",
              "pack P2's beats stepping changes P3"]
    require(env, name, reached, wanted)
    probe.task.cancel()
    await env.check(name, final=True)
    env.finish()


# math corners

def threshold_target(rand, prefer_up, granule):
    """F that puts F + R at 2^16 (round up) or at 2^16 - 1 (truncate), if an operand can carry it."""
    def fits(units):
        return 0 < units < RAND_RANGE and units % granule == 0 and odd_part(units // granule) < 2048

    up, down = RAND_RANGE - rand, RAND_RANGE - 1 - rand
    for target, kind in ((up, "up"), (down, "down")) if prefer_up else ((down, "down"), (up, "up")):
        if fits(target):
            return target, kind
    return None, None


def random_units(rng, granule):
    while True:
        units = int(rng.integers(1, RAND_RANGE // granule)) * granule
        if odd_part(units // granule) < 2048:
            return units


def choose_seed(rng, steps, granule, candidates=3000):
    """The seed, among random ones, under which the most slots at the given steps can sit on a threshold."""
    seeds = rng.integers(0, 1 << 32, candidates, dtype=np.uint64)
    score = np.zeros(candidates, dtype=np.int64)
    for step in steps:
        rands = rand_after(MATH_KEY, 16 * ROWS, seeds, step)
        ups = np.zeros(candidates, dtype=np.int64)
        downs = np.zeros(candidates, dtype=np.int64)
        for index in range(candidates):
            for lane, rand in enumerate(rands[index]):
                target, kind = threshold_target(int(rand), lane % 2 == 0, granule)
                ups[index] += kind == "up"
                downs[index] += kind == "down"
        score += np.minimum(ups, downs)
    return int(seeds[int(np.argmax(score))])


def corner_round(rng, in_fmt, seed):
    """Operands and ELWADD/ELWSUB commands of one corner round for in_fmt (FP32 for BF16 slots, FP16 for FP16).

    Block 0 (4 for FP16): a slot of all-ones significand at the largest exponent, plus an addend on a threshold
    (overflow or the clamp), then plus zero. Block 1: the underflow edge. Block 2: exact writes. Block 8: a value
    minus itself. Block 3: ordinary values plus an addend on a threshold."""
    fp16 = in_fmt == mm.IN_FP16
    acc_fmt = mm.ACC_FP16 if fp16 else mm.ACC_BF16
    opnd_fmt = mm.OPND_FP16 if fp16 else mm.OPND_EXP8
    granule = 8 if fp16 else 1
    blocks = dict(edge=0, underflow=1, exact=2, zero=8, threshold=3)
    if fp16:
        blocks = {key: block + 4 if key != "zero" else 9 for key, block in blocks.items()}
        blocks["threshold"] = 7
    a = [np.zeros((16, 16), dtype=np.int64) for _ in range(4)]
    b = [np.zeros((ROWS, 16), dtype=np.int64) for _ in range(8)]
    groups = dict(edge=0, underflow=1, exact=2, threshold=3)
    zero_group = 3 * GROUPS
    sources = dict(edge=0, underflow=1, exact=2, threshold=3)

    def put_group(group, values):
        tile, row = group // GROUPS, (group % GROUPS) * ROWS
        a[tile][row:row + ROWS] = [[value_bits(v, in_fmt) if v else 0 for v in line] for line in values]

    def put_block(block, values):
        b[block][:] = [[value_bits(v, in_fmt) if v else 0 for v in line] for line in values]

    precision = 11 if fp16 else 8
    bias = 15 if fp16 else 127
    top_exponent = 16 if fp16 else 127
    edge_steps, threshold_steps, underflow_step = 2, 10, 5
    rands = {step: rand_after(MATH_KEY, 16 * ROWS, [seed], step)[0] for step in range(1, 11)}

    def signs():
        return rng.integers(0, 2, (ROWS, 16))

    def addends(base_values, step):
        values = []
        for i in range(ROWS):
            line = []
            for j in range(16):
                d = base_values[i][j]
                u = floor_log2(abs(d))
                target, _ = threshold_target(int(rands[step][16 * i + j]), j % 2 == 0, granule)
                units = target if target is not None else random_units(rng, granule)
                value = units * power(u - precision + 1 - 16)
                line.append(value if d > 0 else -value)
            values.append(line)
        return values

    # overflow or clamp edge
    largest = (2 - power(1 - precision)) * power(top_exponent)
    edge = [[largest if s == 0 else -largest for s in row] for row in signs()]
    put_group(groups["edge"], edge)
    put_block(sources["edge"], addends(edge, edge_steps))

    # underflow edge: 2^(2 - bias) less (1 + k/1024) 2^(1 - bias)
    low = power(2 - bias)
    underflow = [[low if s == 0 else -low for s in row] for row in signs()]
    put_group(groups["underflow"], underflow)
    values = []
    for i in range(ROWS):
        line = []
        for j in range(16):
            rand = int(rands[underflow_step][16 * i + j])
            if fp16:
                k = int(rng.choice([0, 1, 2, int(rng.integers(3, 1024))]))
            else:
                # k of 1, 2 and 3 leave F of 49152, 32768 and 16384 below an all-ones significand
                wanted_up = (i + j) % 2 == 0
                choices = [k for k in (1, 2, 3) if ((4 - k) * 16384 + rand >= RAND_RANGE) == wanted_up]
                k = int(rng.choice(choices)) if choices and rng.random() < 0.85 else int(rng.choice(
                    [0, 4, int(rng.integers(5, 1024))]))
            magnitude = (1 + Fraction(k, 1024)) * power(1 - bias)
            line.append(-magnitude if underflow[i][j] > 0 else magnitude)
        values.append(line)
    put_block(sources["underflow"], values)

    # exact values, and the same values as a B block
    exponents = (8, 24) if fp16 else (100, 150)
    exact_values = []
    for s_row in signs():
        line = []
        for s in s_row:
            units = int(rng.integers(0, 1 << (precision - 1))) + (1 << (precision - 1))
            value = units * power(int(rng.integers(*exponents)) - bias - precision + 1)
            line.append(-value if s else value)
        exact_values.append(line)
    put_group(groups["exact"], exact_values)
    put_block(sources["exact"], exact_values)

    # ordinary values on a threshold
    exponents = (24, 31) if fp16 else (90, 170)
    ordinary = []
    for s_row in signs():
        line = []
        for s in s_row:
            units = int(rng.integers(0, 1 << (precision - 1))) + (1 << (precision - 1))
            value = units * power(int(rng.integers(*exponents)) - bias - precision + 1)
            line.append(-value if s else value)
        ordinary.append(line)
    put_group(groups["threshold"], ordinary)
    put_block(sources["threshold"], addends(ordinary, threshold_steps))

    def command(index, op, block, a_group, b_block, clear=0, release_step=0, **extra):
        return mm.math(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=clear, release_step=release_step, passes=1,
                       m_count=1, n_count=1, half=0, k_steps=1, acc_base=block, a_base=a_group, b_base=b_block,
                       stochastic=1, tag=(0x40 + 16 * fp16 + index) & 0xFF, **extra)

    add, sub = mm.ELWADD, mm.ELWSUB
    commands = [
        command(0, add, blocks["edge"], groups["edge"], 7, clear=1, reseed=1, seed=seed),
        command(1, add, blocks["edge"], zero_group, sources["edge"]),
        command(2, add, blocks["edge"], zero_group, 7),
        command(3, add, blocks["underflow"], groups["underflow"], 7, clear=1),
        command(4, add, blocks["underflow"], zero_group, sources["underflow"]),
        command(5, add, blocks["exact"], groups["exact"], 7, clear=1),
        command(6, add, blocks["zero"], groups["exact"], 7, clear=1),
        command(7, sub, blocks["zero"], zero_group, sources["exact"]),
        command(8, add, blocks["threshold"], groups["threshold"], 7, clear=1),
        command(9, add, blocks["threshold"], zero_group, sources["threshold"], release_step=1),
    ]
    formats_a = [in_fmt] * 4
    formats_b = [in_fmt] * 8
    return a, formats_a, b, formats_b, commands, blocks, exact_values


@cocotb.test()
async def sr_math_corners(dut):
    """Stochastic results at the edges: all-ones significands rounded up at distance 1 into BF16 overflow and into
    the FP16 clamp, addends that put F + R exactly at 2^16 and one below, the BF16 underflow edge, exact results,
    which must not change, and zero results, which must be +0, against exact arithmetic and the model."""
    name = "sr_math_corners"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0) + [mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32,
                                                        clear=1, release_step=1, passes=1, m_count=1, n_count=1,
                                                        half=1, k_steps=1, acc_base=31, tag=0xE2)])
    probe = DstProbe(env)
    replay = MathReplay(ROWS)
    reached = Counter()
    for in_fmt in (mm.IN_FP32, mm.IN_FP16):
        fmt_name = "FP16" if in_fmt == mm.IN_FP16 else "BF16"
        label = f"{name} {fmt_name}"
        seed = choose_seed(rng, (2, 10), 8 if in_fmt == mm.IN_FP16 else 1, candidates=400)
        a, formats_a, b, formats_b, commands, blocks, exact_values = corner_round(rng, in_fmt, seed)
        bank_a, bank_b = await fill_bank(env, a, formats_a, b, formats_b, tag=0xA0)
        acc = env.model.acc.copy()
        counts = await read_counts(env)
        probe.take()
        await run_queued(env, commands)
        await check_all(env, label)
        reads = probe.take()
        if reads != [1] * 5:
            env.fail(f"{label}: Dst distances {reads}, expected five reads at distance 1")
        overflow = flush = 0
        for index, c in enumerate(commands):
            events = set()
            over, flushed = replay.command(c, acc, bank_a, bank_b, events=events)
            overflow += over
            flush += flushed
            for event in events:
                reached[f"{fmt_name} command {index} {event}"] += 1
        compare_blocks(env, label, acc[0], sorted(blocks.values()))
        after = await read_counts(env)
        if (after[0] - counts[0], after[1] - counts[1]) != (overflow, flush):
            env.fail(f"{label}: OVF_COUNT and FLUSH_COUNT grew by {after[0] - counts[0]} and {after[1] - counts[1]}, "
                     f"the exact reference counts {overflow} and {flush}")

        # exact results are the written values, and zero results +0
        observed = observed_half(env, 0)
        wanted = np.array([[value_bits(v, in_fmt) for v in line] for line in exact_values], dtype=np.int64)
        if in_fmt == mm.IN_FP32:
            wanted >>= 16
        if not np.array_equal(observed[blocks["exact"]] >> 16, wanted):
            env.fail(f"{label}: stochastic exact results differ from the values written")
        if (observed[blocks["zero"]] != 0).any():
            env.fail(f"{label}: a value minus itself gave {observed[blocks['zero']][observed[blocks['zero']] != 0]}, "
                     "expected +0")
        env.log.info("%s: seed %#010x, %d overflows, %d flushes", label, seed, overflow, flush)
    wanted = ["BF16 command 1 up into overflow", "BF16 command 1 exponent 254 all ones kept",
              "BF16 command 1 threshold up", "BF16 command 1 threshold down", "BF16 command 9 threshold up",
              "BF16 command 9 threshold down", "BF16 command 4 up out of flush", "BF16 command 4 flush after truncation",
              "BF16 command 5 exact", "BF16 command 7 zero",
              "FP16 command 1 up into overflow", "FP16 command 1 exponent 31 all ones kept",
              "FP16 command 1 threshold up", "FP16 command 1 threshold down", "FP16 command 9 threshold up",
              "FP16 command 9 threshold down", "FP16 command 4 flush", "FP16 command 5 exact", "FP16 command 7 zero"]
    require(env, name, reached, wanted)
    probe.task.cancel()
    await env.check(name, final=True)
    env.finish()


# pack corners

SPECIAL_FP16 = (0x7F80, 0xFF80, 0x7FC0, 0xFFC0, 0x7F81, 0xFE01, 0x7FFF, 0xFFFF, 0x7C00, 0xFBFF, 0x7BFF, 0x0001,
                0x8001, 0x0400, 0x8400, 0x3C00, 0x3DFF, 0x3C7F, 0x3C40, 0xBDFF, 0xC040)
# pairs whose outputs cannot be -0: an FP16 slot of -0 widens to +0, and no nonzero FP16 or INT32 value rounds to 0
NO_NEGATIVE_ZERO = ((mm.ACC_FP16, mm.OUT_FP32), (mm.ACC_FP16, mm.OUT_BF16), (mm.ACC_FP16, mm.OUT_E5M2),
                    (mm.ACC_INT32, mm.OUT_FP32))
SPECIAL_FP32 = (0x7F800000, 0xFF800000, 0x00000000, 0x80800000, 0x7F7FFFFF, 0xB0800000, 0x30800001, 0x0D000001,
                0x8D7FFFFF, 0x477FF000, 0x477FFFFF, 0x43E00001, 0x43E10000, 0xC3F00000, 0x47600001, 0xC7700000,
                0x4F000000, 0xCEFFFFFF, 0x3F800000, 0xBF800001, 0x33800000, 0xB3C00000, 0x387FC000, 0x3B800000)


def designed_slot(rng, out_fmt, rand, prefer_up):
    """FP32 slot bits whose F against out_fmt sits on a threshold of rand, or a random value in range."""
    if out_fmt == mm.OUT_BF16:
        exponent, keep = int(rng.integers(60, 190)), 7
    elif out_fmt == mm.OUT_E4M3:
        exponent, keep = int(rng.integers(121, 135)), 3
    elif out_fmt == mm.OUT_E5M2:
        exponent, keep = int(rng.integers(113, 142)), 2
    else:
        exponent, keep = int(rng.integers(113, 142)), 10
    dropped = 23 - keep
    top = int(rng.integers(0, 1 << keep))
    target, _ = threshold_target(rand, prefer_up, 8 if out_fmt == mm.OUT_FP16 else 1)
    if target is None or (out_fmt == mm.OUT_FP16 and target >> 16):
        below = int(rng.integers(0, 1 << dropped))
    elif dropped >= 16:
        below = target << (dropped - 16) | int(rng.integers(0, 1 << (dropped - 16)))
    else:
        below = target >> (16 - dropped)
    sign = int(rng.integers(0, 2))
    return sign << 31 | exponent << 23 | top << dropped | below


def slot_parts(bits):
    parts = [0, 0, 0] if bits == 0 else fp32_parts(bits)
    if parts is None:
        raise CheckFailure(f"the FP32 slot {bits:#010x} cannot be written by three TF32 additions")
    return parts


async def write_fp32_slots(env, half, slots, first_block, tag):
    """FP32 slots (rows of 16, a multiple of 16 rows) written into consecutive blocks by three ELWADD layers."""
    parts = np.array([[slot_parts(int(bits)) for bits in row] for row in slots], dtype=np.int64)
    zero_block = OPERANDS + 0x7800
    await env.preload([(zero_block, bytes(ROWS * 64))])
    for start in range(0, len(slots), 64):
        rows = min(64, len(slots) - start)
        area = OPERANDS
        for layer in range(3):
            await env.preload([(area, tile_image(parts[start:start + rows, :, layer], 4))])
            await env.run_stream(elementwise_fill(half, mm.IN_FP32, mm.ACC_FP32, area, zero_block, rows,
                                                  (first_block + start // ROWS) % BLOCKS, tag, clear=int(layer == 0)))


async def write_fp16_slots(env, half, values, first_block, tag):
    zero_block = OPERANDS + 0x7800
    await env.preload([(OPERANDS, tile_image(values, 2)), (zero_block, bytes(ROWS * 64))])
    await env.run_stream(elementwise_fill(half, mm.IN_FP16, mm.ACC_FP16, OPERANDS, zero_block, len(values),
                                          first_block, tag))


async def saturate_int32(env, half, block, tag):
    """Rows 0 and 1 of a block, holding 0x80800000 and 0x7F7FFFFF, driven past both INT32 limits by INT8 MATMULs."""
    a = np.full((16, 16), 127, dtype=np.int64)
    b = np.zeros((ROWS, 16), dtype=np.int64)
    b[0] = -128
    b[1] = 127
    await env.preload([(OPERANDS + 0x6000, (a & 0xFF).astype(np.uint8).tobytes()),
                       (OPERANDS + 0x6800, (b & 0xFF).astype(np.uint8).tobytes())])
    steps = 34
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=OPERANDS + 0x6000, row_stride=16,
                  slot_stride=256, count=1, k_steps=1, tag=tag),
        mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=OPERANDS + 0x6800, row_stride=16,
                  slot_stride=16 * ROWS, count=1, k_steps=1, tag=tag + 1),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=0, release_step=0, passes=1,
                m_count=1, n_count=1, half=half, k_steps=steps - 1, acc_base=block, tag=tag + 2),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=0, release_step=1, passes=1,
                m_count=1, n_count=1, half=half, k_steps=1, acc_base=block, tag=tag + 3)])


@cocotb.test()
async def sr_pack_corners(dut):
    """Stochastic packs of every conversion pair over NaN, infinity, signed-zero and range-edge slots, and packs
    whose slots put F + R exactly at 2^16 and one below, every output against the pack rule and the model."""
    name = "sr_pack_corners"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0) + [mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32,
                                                        clear=1, release_step=1, passes=1, m_count=1, n_count=1,
                                                        half=1, k_steps=1, acc_base=31, tag=0xE2)])
    window = OutputWindow()
    reached = Counter()

    # threshold packs: two rows of blocks, a pair and a last block in each
    thresholds = []
    shape = dict(m_count=2, n_count=3, m_stride=3, n_stride=1)
    for index, out_fmt in enumerate((mm.OUT_BF16, mm.OUT_E4M3, mm.OUT_E5M2, mm.OUT_FP16)):
        width = mm.OUT_BYTES[out_fmt]
        row_stride = streams.align(48 * width)
        c = mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=out_fmt, stochastic=1, reseed=1,
                    seed=int(rng.integers(0, 1 << 32)), acc_base=6 * index, spad_addr=window.take(2 * ROWS * row_stride),
                    row_stride=row_stride, tag=0x50 + index, **shape)
        thresholds.append(c)
    slots = np.zeros((24 * ROWS, 16), dtype=np.int64)
    for c in thresholds:
        generators = Generators(PACK_KEY, PACK_LANES, c.seed)
        for beat in pack_beats(c, ROWS):
            rand = generators.step()
            for lane, m, n, i, j in beat:
                block = pack_block(c, m, n)
                slots[block * ROWS + i, j] = designed_slot(rng, c.out_fmt, int(rand[lane]), (i + j + m) % 2 == 0)
    await write_fp32_slots(env, 0, slots, 0, 0x60)

    # special slots in half 1: FP32 values, FP16 values and the INT32 limits
    fp32_rows = np.array(list(SPECIAL_FP32) * 40, dtype=np.int64)[:32 * 16].reshape(32, 16)
    fp32_rows[16:] = [[rng.permutation(SPECIAL_FP32)[j] for j in range(16)] for _ in range(16)]
    fp16_rows = np.array(list(SPECIAL_FP16) * 32, dtype=np.int64)[:16 * 16].reshape(16, 16)
    fp16_rows = np.array([rng.permutation(row) for row in fp16_rows])
    fp32_first, fp16_first = 0, 32 // ROWS
    await write_fp32_slots(env, 1, fp32_rows, fp32_first, 0x70)
    await write_fp16_slots(env, 1, fp16_rows, fp16_first, 0x78)
    await saturate_int32(env, 1, fp32_first, 0x7C)
    await env.check(f"{name}_slots")
    limits = env.model.acc[1, fp32_first] & MASK32
    if not ((limits == 0x80000000).any() and (limits == 0x7FFFFFFF).any()):
        raise CheckFailure("the INT32 block reaches neither INT32 limit, the case is not what it is written for")

    # every pair over the special blocks, some with relu, then the threshold packs
    special_blocks = (32 + 16) // ROWS
    specials = []
    for index, (slot_fmt, out_fmt) in enumerate(SR_PAIRS):
        for relu in (0, 1) if slot_fmt == mm.ACC_FP32 else (0,):
            width = mm.OUT_BYTES[out_fmt]
            row_stride = streams.align(16 * width)
            fields = dict(reseed=1, seed=int(rng.integers(0, 1 << 32))) if index % 3 == 0 else {}
            specials.append(mm.pack(half=1, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, stochastic=1,
                                    acc_base=fp32_first, m_count=special_blocks, n_count=1, m_stride=1,
                                    spad_addr=window.take(special_blocks * ROWS * row_stride), row_stride=row_stride,
                                    tag=(0x90 + index) & 0xFF, **fields))
    replay = PackReplay(ROWS)
    packs = specials + thresholds
    acc = env.model.acc.copy()
    await run_queued(env, packs)
    await env.check(name)
    for index, c in enumerate(packs):
        events = set()
        words, _, _ = replay.command(c, acc[c.half], events)
        pair = f"{ACC_NAMES[c.slot_fmt]} to {OUT_NAMES[c.out_fmt]}"
        compare_pack_words(env, f"{name} pack {index} {pair}", c, words)
        for event in events:
            reached[f"{pair} {event}"] += 1
        width = OUT_FORMATS.get(c.out_fmt, (0, 0, 0, 32))[3]
        reached[f"{pair} negative zero output"] += int((words == 1 << (width - 1)).any())
        reached[f"{pair} positive zero output"] += int((words == 0).any())
    wanted = [f"{ACC_NAMES[slot]} to {OUT_NAMES[out]} {sign} zero output" for slot, out in SR_PAIRS
              for sign in ("positive", "negative") if sign == "positive" or (slot, out) not in NO_NEGATIVE_ZERO]
    wanted += [f"{ACC_NAMES[slot]} to {OUT_NAMES[out]} {event}" for slot, out in ROUNDING_PAIRS
               for event in ("up", "truncated") if slot != mm.ACC_BF16 or out != mm.OUT_FP16]
    wanted += [f"{ACC_NAMES[slot]} to {OUT_NAMES[out]} {event}" for slot, out in ROUNDING_PAIRS
               if slot in (mm.ACC_FP32, mm.ACC_BF16) for event in ("nan", "infinity")]
    wanted += [f"FP32 to {OUT_NAMES[out]} {event}" for out in (mm.OUT_BF16, mm.OUT_E4M3, mm.OUT_E5M2, mm.OUT_FP16)
               for event in ("threshold up", "threshold down")]
    wanted += ["FP32 to FP16 up into infinity", "FP32 to FP16 subnormal result", "FP32 to E4M3 subnormal result",
               "FP32 to FP16 zero result sign 1", "FP32 to E4M3 saturated", "FP16 to E5M2 saturated"]
    require(env, name, reached, wanted)
    await env.check(name, final=True)
    env.finish()


# refused combinations

def expected_reason(c):
    """The push validation reason of the Interface chapter for the MATH and PACK cases of this test."""
    if c.opcode == mm.OPC_MATH:
        pairs = ((mm.OPND_EXP8, mm.ACC_FP32), (mm.OPND_EXP8, mm.ACC_BF16), (mm.OPND_FP16, mm.ACC_FP32),
                 (mm.OPND_FP16, mm.ACC_FP16), (mm.OPND_INT8, mm.ACC_INT32))
        if (c.opnd_fmt, c.acc_fmt) not in pairs or (c.stochastic and c.acc_fmt in (mm.ACC_FP32, mm.ACC_INT32)):
            return mm.REFUSE_FORMAT
        if not 1 <= c.passes <= 4 or not 1 <= c.m_count <= 8 or c.k_steps == 0:
            return mm.REFUSE_COUNT
        return mm.REFUSE_NONE
    if c.out_fmt == 7 or c.out_fmt not in mm.PACK_PAIRS.get(c.slot_fmt, ()) or (
            c.stochastic and c.out_fmt in (mm.OUT_INT8, mm.OUT_INT32)):
        return mm.REFUSE_FORMAT
    if not 1 <= c.m_count <= 32 or not 1 <= c.n_count <= 32 or (c.out_fmt == mm.OUT_INT8 and c.n_count > 4):
        return mm.REFUSE_COUNT
    if any(x % 16 for x in (c.spad_addr, c.row_stride, c.scale_addr)):
        return mm.REFUSE_ALIGN
    return mm.REFUSE_NONE


@cocotb.test()
async def sr_refused(dut):
    """Every combination that push validation refuses for the stochastic flag, alone and beside count and
    alignment faults that are checked after it: REFUSE_FORMAT in PUSH_STATUS with PSLVERR, STICKY.illegal, the
    first reason in ILLEGAL, and nothing queued. The legal combinations are accepted and run."""
    name = "sr_refused"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    await env.preload(bank_images(a_bits, RANDOM_A, b_bits, RANDOM_B))
    await env.write_ok(reg("CTRL"), 0)
    math_base = dict(op=mm.MATMUL, clear=1, release_step=0, passes=1, m_count=1, n_count=1, k_steps=1)
    pack_base = dict(m_count=1, n_count=1, spad_addr=OUTPUTS, row_stride=256)
    cases = []
    for opnd_fmt, acc_fmt in ((mm.OPND_EXP8, mm.ACC_FP32), (mm.OPND_FP16, mm.ACC_FP32), (mm.OPND_INT8, mm.ACC_INT32),
                              (mm.OPND_EXP8, mm.ACC_FP16), (mm.OPND_INT8, mm.ACC_BF16)):
        for reseed in (0, 1):
            cases.append(mm.math(opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, stochastic=1, reseed=reseed, seed=0x1234,
                                 **math_base))
    cases.append(mm.math(opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, stochastic=1, **dict(math_base, passes=0)))
    cases.append(mm.math(opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, stochastic=1, **dict(math_base, m_count=9)))
    for out_fmt in (mm.OUT_INT8, mm.OUT_INT32):
        for reseed in (0, 1):
            cases.append(mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=out_fmt, stochastic=1, reseed=reseed, seed=7,
                                 **pack_base))
    cases.append(mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, stochastic=1, **dict(pack_base, n_count=5)))
    cases.append(mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT32, stochastic=1, **dict(pack_base, spad_addr=8)))
    cases.append(mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=7, stochastic=1, **pack_base))
    cases.append(mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_INT8, stochastic=1, **pack_base))
    legal = [mm.math(opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, stochastic=1, reseed=1, seed=0xFFFFFFFF, **math_base)
             for opnd_fmt, acc_fmt in ((mm.OPND_EXP8, mm.ACC_BF16), (mm.OPND_FP16, mm.ACC_FP16))]
    # the packs read the other half, which math leaves alone, so that their slots do not race with math
    legal += [mm.pack(slot_fmt=slot_fmt, out_fmt=out_fmt, stochastic=1, reseed=int(rng.integers(0, 2)), seed=3,
                      half=1, **pack_base) for slot_fmt, out_fmt in SR_PAIRS]
    order = list(rng.permutation(len(cases) + len(legal)))
    pushes = [(cases + legal)[index] for index in order]
    illegal_seen = False
    first = None
    refused = 0
    for index, c in enumerate(pushes):
        c = mm.from_words([c.words[0] & ~(0xFF << 16) | (index & 0xFF) << 16] + c.words[1:])
        want = expected_reason(c)
        if index % 5 == 0 and illegal_seen:
            await env.write_ok(reg("STICKY"), env_module.STICKY_ILLEGAL)
            await env.write_ok(reg("IRQ_STATUS"), 1 << 6)
            illegal_seen = False
            first = None
        queues = [await env.read(reg("QUEUE", engine)) & 0x7F for engine in (mm.ENG_MATH, mm.ENG_PACK)]
        pool = await env.read(reg("POOL"))
        for word, value in enumerate(c.words):
            await env.write_ok(reg("CMD", word), value)
        error = await env.write_checked(reg("DOORBELL"), 0)
        label = f"push {index} {c}"
        if error != (want != mm.REFUSE_NONE):
            env.fail(f"{label}: PSLVERR {error}, expected reason {want}")
        model_reason = mm.validate(c, ROWS)
        if model_reason != want:
            env.fail(f"{label}: the model's push validation gives reason {model_reason}, the Interface chapter {want}")
        await ClockCycles(dut.clk, 8)
        after_queues = [await env.read(reg("QUEUE", engine)) & 0x7F for engine in (mm.ENG_MATH, mm.ENG_PACK)]
        after_pool = await env.read(reg("POOL"))
        if want == mm.REFUSE_NONE:
            env.model.push(c)
            engine = 0 if c.opcode == mm.OPC_MATH else 1
            if after_queues[engine] != queues[engine] + 1 or after_pool != pool - (queues[engine] > 0):
                env.fail(f"{label}: accepted push left QUEUE {after_queues} and POOL {after_pool}, before "
                         f"{queues} and {pool}")
            continue
        refused += 1
        if after_queues != queues or after_pool != pool:
            env.fail(f"{label}: a refused push changed QUEUE {queues} to {after_queues} or POOL {pool} to {after_pool}")
        status = await env.read(reg("PUSH_STATUS"))
        if status & 0xF != want:
            env.fail(f"{label}: PUSH_STATUS {status:#x}, expected reason {want}")
        if first is None:
            first = (want, c.opcode, c.tag)
        illegal_seen = True
        env.sticky_host |= env_module.STICKY_ILLEGAL
        illegal = await env.read(reg("ILLEGAL"))
        captured = (illegal & 0xF, illegal >> 8 & 0xF, illegal >> 16 & 0xFF)
        if captured != first:
            env.fail(f"{label}: ILLEGAL {illegal:#x}, expected the first illegal push since the clear {first}")
        sticky = await env.read(reg("STICKY"))
        irq = await env.read(reg("IRQ_STATUS"))
        if not sticky & env_module.STICKY_ILLEGAL or not irq & 1 << 6:
            env.fail(f"{label}: STICKY {sticky:#x} and IRQ_STATUS {irq:#x} without illegal")
    env.log.info("%s: %d pushes refused, %d accepted", name, refused, len(legal))
    if refused != len(cases):
        env.fail(f"{name}: {refused} pushes refused, the cases hold {len(cases)} refused combinations")

    # the accepted commands run from a valid bank, unless the design queued commands that the model refused
    if env.errors:
        await env.reset()
        env.finish()
    await run_queued(env, bank_unpacks(RANDOM_A, RANDOM_B, 0xC0))
    await env.check(name, final=True)
    env.finish()


# release 1.0 command streams

async def push_words(env, c, words):
    """Writes only those of the listed staging words that differ from what CMD holds, as a host that writes the
    words its command defines, and pushes. The model receives c, the command as its words are meant; returns the
    command that the staging registers held."""
    staged = [await env.read(reg("CMD", word)) for word in range(8)]
    for word in words:
        if staged[word] != c.words[word]:
            await env.write_ok(reg("CMD", word), c.words[word])
            staged[word] = c.words[word]
    sent = mm.from_words(staged)
    if await env.write_checked(reg("DOORBELL"), 0):
        reason = (await env.read(reg("PUSH_STATUS"))) & 0xF
        env.fail(f"push of {sent} refused with reason {reason}, words {' '.join(f'{w:08x}' for w in staged)}")
        return sent
    env.model.push(c)
    return sent


@cocotb.test()
async def sr_release_words(dut):
    """Release 1.0 MATH and PACK commands, which write only the words release 1.0 defines, pushed while a DMA has
    left word 5, an UNPACK word 6 and a stochastic command with reseed its seed in word 7 of the staging registers.
    They must give the results of the same commands with those words 0, and leave both generators alone, so that
    the stochastic commands after them continue the sequences of the commands before them."""
    name = "sr_release_words"
    env = make_env(dut, name, backpressure=0.1)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    bank_a, bank_b = await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    await check_all(env, f"{name}_start")
    acc = env.model.acc.copy()
    window = OutputWindow()
    reached = Counter()
    stale_seed = int(rng.integers(1, 1 << 32))
    env.stage_axi(0x180000, rng.integers(0, 256, 0x400, dtype=np.uint8).tobytes())

    # a stochastic pack and math command with reseed, then a DMA that leaves words 5 and 6, and an UNPACK that
    # waits for it and writes word 6, its scale address being the staged word 5 already
    sr_pack = random_pack(rng, window, 0x10, 1, mm.ACC_FP32, mm.OUT_BF16, True, reseed=True,
                          seed=int(rng.integers(1, 1 << 32)))
    sr_math = random_math(rng, 0x11, 0, True, op=mm.MATMUL, acc_fmt=mm.ACC_BF16, reseed=True, seed=stale_seed)
    dma = mm.dma(dir_store=0, axi_addr=0x180000, spad_addr=0x7F000, row_bytes=0x100, rows=4, axi_stride=0x100,
                 spad_stride=0x100, post_en=1, post_sem=0, tag=0x12)
    unpack = mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=0, spad_addr=0x7F000, row_stride=0x20,
                       slot_stride=0x20, count=1, first_slot=1, k_steps=3, scale_addr=0x100, wait_en=1, wait_sem=0,
                       tag=0x13)
    await push_words(env, sr_pack, range(8))
    await push_words(env, sr_math, (0, 1, 2, 3, 4, 7))
    await push_words(env, dma, range(7))
    await push_words(env, unpack, range(7))
    stale = [await env.read(reg("CMD", word)) for word in (5, 6, 7)]
    env.log.info("%s: staging words 5 to 7 before the release 1.0 commands %s", name, [f"{w:#x}" for w in stale])
    if stale != [dma.words[5], unpack.words[6], stale_seed] or 0 in stale:
        raise CheckFailure(f"{name}: staging words 5 to 7 are {stale}, not those the DMA, the UNPACK and the seed "
                           "left")

    # release 1.0 commands: MATH writes words 0 to 4 and PACK words 0 to 5
    releases = []
    for index, acc_fmt in enumerate((mm.ACC_BF16, mm.ACC_FP16, mm.ACC_BF16)):
        c = random_math(rng, 0x20 + index, 0, False, acc_fmt=acc_fmt, reseed=False)
        sent = await push_words(env, c, range(5))
        releases.append(c)
        reached["MATH pushed with stale words 5 to 7"] += int(sent.words[5:] == stale)
    for index, out_fmt in enumerate((mm.OUT_BF16, mm.OUT_E4M3)):
        c = random_pack(rng, window, 0x28 + index, 1, mm.ACC_FP32, out_fmt, False, reseed=False)
        sent = await push_words(env, c, range(6))
        releases.append(c)
        reached["PACK pushed with stale words 6 and 7"] += int(sent.words[6:] == stale[1:])

    # stochastic commands without reseed, in the words release 1.0 software writes; the MATH command clears, so
    # that its result does not depend on the blocks the release commands left
    follow_math = random_math(rng, 0x30, 0, True, op=mm.MATMUL, acc_fmt=mm.ACC_BF16, reseed=False, clear=True)
    follow_pack = random_pack(rng, window, 0x31, 1, mm.ACC_FP32, mm.OUT_E5M2, True, reseed=False)
    await push_words(env, follow_math, range(5))
    await push_words(env, follow_pack, range(6))
    await env.wait_idle()
    await check_all(env, name)

    # the followers against the replay, and the replay against the generators that a stale word 7 or a stepping
    # release command would leave
    math_replay = MathReplay(ROWS)
    pack_replay = PackReplay(ROWS)
    math_replay.command(sr_math, acc.copy(), bank_a, bank_b, compute=False)
    pack_replay.command(sr_pack, acc[1])
    math_stepping = math_replay.generators.copy()
    pack_stepping = pack_replay.generators.copy()
    for c in releases:
        work = (instruction_list(c) if c.opcode == mm.OPC_MATH else pack_beats(c, ROWS))
        for _ in work:
            (math_stepping if c.opcode == mm.OPC_MATH else pack_stepping).step()
    expected = acc.copy()
    math_replay.command(follow_math, expected, bank_a, bank_b, SUBSET)
    blocks = sorted({block for *_, block, _ in instruction_list(follow_math)})
    compare_blocks(env, f"{name} stochastic MATH after the release commands", expected[0], blocks, select=SUBSET)
    for wrong, generators in (("stale seed taken", Generators(MATH_KEY, 16 * ROWS, stale_seed)),
                              ("release commands stepping", math_stepping)):
        other = MathReplay(ROWS)
        other.generators = generators
        alternative = acc.copy()
        other.command(follow_math, alternative, bank_a, bank_b, SUBSET)
        reached[f"math {wrong} changes the follower"] += differs(expected, alternative, blocks)

    words = pack_replay.command(follow_pack, acc[1])[0]
    compare_pack_words(env, f"{name} stochastic PACK after the release commands", follow_pack, words)
    for wrong, generators in (("stale seed taken", Generators(PACK_KEY, PACK_LANES, stale_seed)),
                              ("release commands stepping", pack_stepping)):
        other = PackReplay(ROWS)
        other.generators = generators
        reached[f"pack {wrong} changes the follower"] += int((other.command(follow_pack, acc[1])[0] != words).any())
    wanted = ["MATH pushed with stale words 5 to 7", "PACK pushed with stale words 6 and 7"]
    wanted += [f"{unit} {wrong} changes the follower" for unit in ("math", "pack")
               for wrong in ("stale seed taken", "release commands stepping")]
    require(env, name, reached, wanted)
    await env.check(name, final=True)
    env.finish()


# reset

@cocotb.test()
async def sr_reset(dut):
    """A reset in the middle of a stochastic MATH command and a stochastic PACK command, both reseeded. The first
    stochastic commands after the reset, without reseed, must use the sequences of seed 0."""
    name = "sr_reset"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    cut_seed = int(rng.integers(1, 1 << 32))
    long_math = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_BF16, clear=0, release_step=0, passes=4,
                        m_count=1, n_count=1, half=0, k_steps=400, acc_base=3, stochastic=1, reseed=1, seed=cut_seed,
                        tag=0x20)
    long_pack = mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, stochastic=1, reseed=1, seed=cut_seed,
                        acc_base=0, m_count=32, n_count=32, m_stride=1, n_stride=1, spad_addr=OUTPUTS,
                        row_stride=0x400, tag=0x21)
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.push_all([long_math, long_pack])
    await ClockCycles(dut.clk, 300)
    issued = await env.read(reg("PERF", env_module.PERF_ISSUED))
    busy = [await env.read(reg("PERF", PERF_BUSY_MATH)), await env.read(reg("PERF", PERF_BUSY_PACK))]
    await ClockCycles(dut.clk, 4)
    still = [await env.read(reg("PERF", PERF_BUSY_MATH)), await env.read(reg("PERF", PERF_BUSY_PACK))]
    total = len(instruction_list(long_math))
    if not 0 < issued < total or still[0] <= busy[0] or still[1] <= busy[1]:
        env.fail(f"before the reset math issued {issued} of {total} instructions, busy {busy} then {still}: the "
                 "reset does not fall in the middle of both commands")
    await env.reset(cycles=5)
    env.log.info("%s: reset after %d stochastic instructions", name, issued)

    # from an empty model: operands, cleared halves and stochastic commands without reseed
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    window = OutputWindow()
    a_bits, b_bits = random_bank(rng)
    bank_a, bank_b = await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    maths = [random_math(rng, 0x30 + index, 0, True, op=op, acc_fmt=acc_fmt, reseed=False)
             for index, (op, acc_fmt) in enumerate(((mm.MATMUL, mm.ACC_BF16), (mm.ELWADD, mm.ACC_FP16),
                                                    (mm.MATMUL, mm.ACC_FP16)))]
    packs = [random_pack(rng, window, 0x40 + index, 1, slot_fmt, out_fmt, True, reseed=False)
             for index, (slot_fmt, out_fmt) in enumerate(((mm.ACC_FP32, mm.OUT_BF16), (mm.ACC_FP32, mm.OUT_E4M3)))]
    acc = env.model.acc.copy()
    await run_queued(env, maths + packs)
    await check_all(env, name)

    # the replay from seed 0, and from the cut commands' seed, which the results must tell apart
    reached = Counter()
    blocks = sorted({block for c in maths for *_, block, _ in instruction_list(c)})
    results = {}
    for seed in (0, cut_seed):
        math_replay = MathReplay(ROWS, seed)
        pack_replay = PackReplay(ROWS, seed)
        expected = acc.copy()
        for c in maths:
            math_replay.command(c, expected, bank_a, bank_b, SUBSET)
        results[seed] = (expected, [pack_replay.command(c, acc[1])[0] for c in packs])
    expected, words = results[0]
    compare_blocks(env, f"{name} stochastic MATH after the reset", expected[0], blocks, select=SUBSET)
    for index, c in enumerate(packs):
        compare_pack_words(env, f"{name} stochastic PACK {index} after the reset", c, words[index])
    other, other_words = results[cut_seed]
    reached["math cut seed changes the result"] += differs(expected, other, blocks)
    for index in range(len(packs)):
        reached[f"pack {index} cut seed changes the result"] += int((other_words[index] != words[index]).any())
    require(env, name, reached, ["math cut seed changes the result", "pack 0 cut seed changes the result",
                                 "pack 1 cut seed changes the result"])
    await env.check(name, final=True)
    env.finish()


# mode switches and reseeds forwarded into one block

class IssueProbe:
    """Math reseeds at issue, each with whether an instruction issued in the cycles before it is still in the
    pipeline, from mxu_cover."""

    def __init__(self, env):
        cover = env.dut.u_top.u_cover
        for name in ("issue_reseed", "issued_recent_q"):
            if not hasattr(cover, name):
                raise CheckFailure(f"mxu_cover has no {name}; the reseed checks cannot run")
        self.env = env
        self.reseeds = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        cover = dut.u_top.u_cover
        while True:
            await FallingEdge(dut.clk)
            if int(cover.issue_reseed.value):
                self.reseeds.append(int(cover.issued_recent_q.value) != 0)

    def take(self):
        reseeds, self.reseeds = self.reseeds, []
        return reseeds


def switch_commands(acc_fmt, tag, base, distance, seeds):
    """Four MATMULs into blocks base to base + distance - 1, stochastic, nearest, stochastic and nearest, so that
    the first instruction of each of the last three reads block base written distance instructions before by a
    command of the other mode. The second and third reseed."""
    opnd_fmt = mm.OPND_FP16 if acc_fmt == mm.ACC_FP16 else mm.OPND_EXP8
    tile = 2 if acc_fmt == mm.ACC_FP16 else 0
    b_base = 4 if acc_fmt == mm.ACC_FP16 else 0
    commands = []
    for index, stochastic in enumerate((True, False, True, False)):
        extra = dict(reseed=1, seed=seeds[index - 1]) if index in (1, 2) else {}
        commands.append(mm.math(op=mm.MATMUL, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=int(index == 0),
                                release_step=0, passes=1 + index % 2, m_count=distance, n_count=1, half=0,
                                k_steps=2, acc_base=base, m_stride=1, n_stride=0, b_base=b_base,
                                b_stride=int(acc_fmt != mm.ACC_FP16), a_base=tile, a_stride=0,
                                stochastic=int(stochastic), tag=(tag + index) & 0xFF, **extra))
    return commands


def expected_reads(commands):
    """(reader stochastic, writer stochastic or None, block) of every instruction that reads its block, in issue
    order; the writer is the nearest instruction ahead into the same block within commands."""
    writers = {}
    reads = []
    for c in commands:
        for *_, block, clear in instruction_list(c):
            if not clear:
                reads.append((bool(c.stochastic), writers.get(block), block))
            writers[block] = bool(c.stochastic)
    return reads


@cocotb.test()
async def sr_switch_forwarding(dut):
    """Nearest and stochastic MATMULs alternating into one block queued back to back, each command's first
    instruction reading the result of the other mode at distance 1, 2 or 3, nearest and stochastic commands with
    reseed issued behind instructions still in the pipeline, for BF16 and FP16 accumulators. The probes must
    show each switch in both directions forwarded at each distance, and every slot must match the model and the
    selected ones the exact replay."""
    name = "sr_switch_forwarding"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    bank_a, bank_b = await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    probe = DstProbe(env)
    issues = IssueProbe(env)
    replay = MathReplay(ROWS)
    select = np.zeros((ROWS, 16), dtype=bool)
    select[0, [1, 6, 11]] = True
    select[ROWS - 1, [2, 9, 15]] = True
    reached = Counter()
    modes = {True: "stochastic", False: "nearest"}
    for acc_fmt, base in ((mm.ACC_BF16, 4), (mm.ACC_FP16, 20)):
        commands = []
        for distance in (1, 2, 3):
            seeds = special_seeds(rng, MATH_KEY, 16 * ROWS)[distance - 1:distance + 1]
            commands += switch_commands(acc_fmt, 0x10 * distance + 4 * (acc_fmt == mm.ACC_FP16), base, distance,
                                        seeds)
        label = f"{name} {ACC_NAMES[acc_fmt]}"
        acc = env.model.acc.copy()
        probe.take()
        issues.take()
        await run_queued(env, commands)
        await check_all(env, label)
        events = set()
        for c in commands:
            replay.command(c, acc, bank_a, bank_b, select, events)
        compare_blocks(env, label, acc[0], sorted({block for c in commands for *_, block, _ in instruction_list(c)}),
                       select=select)

        # each probe read against the instruction that makes it
        reads = probe.take()
        wanted_reads = expected_reads(commands)
        if len(reads) != len(wanted_reads):
            env.fail(f"{label}: the probes show {len(reads)} Dst reads, the commands make {len(wanted_reads)}")
        for distance, (reader, writer, _) in zip(reads, wanted_reads):
            if writer is not None and writer != reader and distance:
                reached[f"{ACC_NAMES[acc_fmt]} {modes[writer]} to {modes[reader]} at distance {distance}"] += 1
        in_flight = issues.take()
        reseeding = [c for c in commands if c.reseed]
        env.log.info("%s: Dst distances %s, reseeds in flight %s, rounding %s", label, dict(Counter(reads)),
                     in_flight, sorted(events))
        if len(in_flight) != len(reseeding) or not all(in_flight):
            env.fail(f"{label}: {len(reseeding)} reseeding commands queued behind others, the issue probe shows "
                     f"reseeds {in_flight} (True where instructions were still in the pipeline)")
        for c, flight in zip(reseeding, in_flight):
            reached[f"{ACC_NAMES[acc_fmt]} {modes[bool(c.stochastic)]} reseed in flight"] += int(flight)
        for event in events:
            reached[f"{ACC_NAMES[acc_fmt]} {event}"] += 1
    wanted = [f"{ACC_NAMES[acc]} {modes[writer]} to {modes[not writer]} at distance {distance}" for acc in SR_ACC
              for writer in (True, False) for distance in (1, 2, 3)]
    wanted += [f"{ACC_NAMES[acc]} {mode} reseed in flight" for acc in SR_ACC for mode in ("stochastic", "nearest")]
    wanted += [f"{ACC_NAMES[acc]} {event}" for acc in SR_ACC for event in ("up", "truncated")]
    require(env, name, reached, wanted)
    probe.task.cancel()
    issues.task.cancel()
    await env.check(name, final=True)
    env.finish()


# refused reseeds

@cocotb.test()
async def sr_refused_reseed(dut):
    """Reseeding MATH and PACK commands that push validation refuses, for their format, count or alignment,
    between a stochastic command with reseed and a stochastic command without. The refused seeds must not reach
    the generators, so that the later commands continue the sequences of the earlier ones."""
    name = "sr_refused_reseed"
    env = make_env(dut, name, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    a_bits, b_bits = random_bank(rng)
    bank_a, bank_b = await fill_bank(env, a_bits, RANDOM_A, b_bits, RANDOM_B)
    await run_queued(env, clear_halves(0xE0))
    acc = env.model.acc.copy()
    window = OutputWindow()
    reached = Counter()
    math_seed, refused_math_seed, pack_seed, refused_pack_seed = (int(x) for x in rng.integers(1, 1 << 32, 4))

    first_math = random_math(rng, 0x10, 0, True, op=mm.MATMUL, acc_fmt=mm.ACC_BF16, reseed=True, seed=math_seed)
    first_pack = random_pack(rng, window, 0x11, 1, mm.ACC_FP32, mm.OUT_BF16, True, reseed=True, seed=pack_seed)
    math_base = dict(op=mm.MATMUL, clear=1, release_step=0, passes=1, m_count=1, n_count=1, k_steps=1,
                     reseed=1, seed=refused_math_seed)
    pack_base = dict(half=1, m_count=1, n_count=1, spad_addr=OUTPUTS, row_stride=256, reseed=1,
                     seed=refused_pack_seed)
    refused = [mm.math(opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, stochastic=1, tag=0x20, **math_base),
               mm.math(opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16, stochastic=1, tag=0x21,
                       **dict(math_base, passes=0)),
               mm.math(opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_BF16, stochastic=0, tag=0x22,
                       **dict(math_base, m_count=9)),
               mm.pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, stochastic=1, tag=0x23, **pack_base),
               mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, stochastic=1, tag=0x24,
                       **dict(pack_base, n_count=0)),
               mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, stochastic=0, tag=0x25,
                       **dict(pack_base, spad_addr=OUTPUTS + 8))]
    follow_math = random_math(rng, 0x30, 0, True, op=mm.MATMUL, acc_fmt=mm.ACC_BF16, reseed=False, clear=True)
    follow_pack = random_pack(rng, window, 0x31, 1, mm.ACC_FP32, mm.OUT_BF16, True, reseed=False)

    await env.write_ok(reg("CTRL"), 0)
    await env.push_all([first_math, first_pack])
    for c in refused:
        want = expected_reason(c)
        if want == mm.REFUSE_NONE:
            raise CheckFailure(f"{name}: {c} is legal, the case is not what it is written for")
        queues = [await env.read(reg("QUEUE", engine)) & 0x7F for engine in (mm.ENG_MATH, mm.ENG_PACK)]
        reason = await env.push(c, retry=False)
        after = [await env.read(reg("QUEUE", engine)) & 0x7F for engine in (mm.ENG_MATH, mm.ENG_PACK)]
        if reason != want or after != queues:
            env.fail(f"{name}: push of {c} gave reason {reason}, expected {want}, and QUEUE {queues} became {after}")
        reached[f"refused with reason {want}"] += 1
    await env.push_all([follow_math, follow_pack])
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    await check_all(env, name)

    # the followers against the sequences the accepted reseeds started, which the refused seeds would change
    math_replay = MathReplay(ROWS)
    math_replay.command(first_math, acc.copy(), bank_a, bank_b, compute=False)
    blocks = sorted({block for *_, block, _ in instruction_list(follow_math)})
    expected = acc.copy()
    refused_generators = Generators(MATH_KEY, 16 * ROWS, refused_math_seed)
    math_replay.command(follow_math, expected, bank_a, bank_b, SUBSET)
    compare_blocks(env, f"{name} stochastic MATH after the refused reseeds", expected[0], blocks, select=SUBSET)
    other = MathReplay(ROWS)
    other.generators = refused_generators
    alternative = acc.copy()
    other.command(follow_math, alternative, bank_a, bank_b, SUBSET)
    reached["math refused seed changes the follower"] += differs(expected, alternative, blocks)

    pack_replay = PackReplay(ROWS)
    pack_replay.command(first_pack, acc[1])
    words = pack_replay.command(follow_pack, acc[1])[0]
    compare_pack_words(env, f"{name} stochastic PACK after the refused reseeds", follow_pack, words)
    other = PackReplay(ROWS, refused_pack_seed)
    reached["pack refused seed changes the follower"] += int((other.command(follow_pack, acc[1])[0] != words).any())
    wanted = [f"refused with reason {reason}" for reason in (mm.REFUSE_FORMAT, mm.REFUSE_COUNT, mm.REFUSE_ALIGN)]
    wanted += ["math refused seed changes the follower", "pack refused seed changes the follower"]
    require(env, name, reached, wanted)
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the top-level builds at both sizes

SIZES = [pytest.param(2, id="rows2"), pytest.param(8, id="rows8")]


def run_case(testcase, rows):
    run_top_level("test_stochastic", testcase, SEEDS[testcase], rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_random_streams(rows):
    run_case("sr_random_streams", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_accumulate(rows):
    run_case("sr_accumulate", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_reseed_order(rows):
    run_case("sr_reseed_order", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_math_corners(rows):
    run_case("sr_math_corners", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_pack_corners(rows):
    run_case("sr_pack_corners", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_refused(rows):
    run_case("sr_refused", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_release_words(rows):
    run_case("sr_release_words", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_reset(rows):
    run_case("sr_reset", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_switch_forwarding(rows):
    run_case("sr_switch_forwarding", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_sr_refused_reseed(rows):
    run_case("sr_refused_reseed", rows)

import json
import sys
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import AXI_SPAD_DUMP, CTRL_RUN, CheckFailure, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import OPND_OF_INPUT, float_bits, matrix_image, to_bytes  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "pack_random.json").read_text())
ROWS = streams.ROWS

GRANULE = 16
BANK_PERIOD = 512
GRANULES = mm.SPAD_BYTES // GRANULE
BLOCKS = mm.P["ACC_BLOCKS"]
PACK_LIST = 4
LAST_TAG_VALID = 1 << 31
STICKY_PACK_SAT = 1 << 8
IRQ_PACK_DONE = 1 << PACK_LIST
IRQ_NUMERIC = 1 << 7
PERF_BUSY_PACK = 10

SLOT_NAMES = {mm.ACC_FP32: "FP32", mm.ACC_BF16: "BF16", mm.ACC_FP16: "FP16", mm.ACC_INT32: "INT32"}
OUT_NAMES = {mm.OUT_FP32: "FP32", mm.OUT_BF16: "BF16", mm.OUT_FP16: "FP16", mm.OUT_E4M3: "E4M3",
             mm.OUT_E5M2: "E5M2", mm.OUT_INT8: "INT8", mm.OUT_INT32: "INT32"}
COMBINATIONS = [(slot_fmt, out_fmt, relu) for slot_fmt in SLOT_NAMES for out_fmt in mm.PACK_PAIRS[slot_fmt]
                for relu in (0, 1)]
SATURATING = (mm.OUT_E4M3, mm.OUT_E5M2, mm.OUT_INT8)


def case(name):
    return CASES[name]


def make_env(dut, name, **options):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, **options)


async def fill_window(env, start, length):
    """Random bytes over a scratchpad range, so that a stray write into it is seen by the final check."""
    data = env.np_rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    staging = 0x100000
    for offset in range(0, length, 0x80000):
        env.stage_axi(staging, data[offset:offset + 0x80000])
        await env.dma_copy(staging, (start + offset) % mm.SPAD_BYTES, min(0x80000, length - offset), store=False)
        await env.wait_idle()
    env.model.spad_written[:] = False


async def run_together(env, commands, held=40):
    """Pushes commands with run clear, so that they start together, and waits for idle.

    Only the first held commands are pushed before run is set, because a push refused for room is retried and
    would wait forever with run clear.
    """
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands[:held])
    await env.write_ok(reg("PERF_CLEAR"), 1)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.push_all(commands[held:])
    await env.wait_idle(poll=8)
    return await env.perf()


# reference conversions, written from the pack conversion table apart from the model

def reference_pack(slots, slot_fmt, out_fmt, relu, scales=None):
    """(output words, saturated per datum) of the Interface chapter's pack rules, with ml-dtypes and NumPy."""
    slots = np.asarray(slots, dtype=np.int64) & 0xFFFFFFFF
    if relu:
        slots = np.where(slots >= 1 << 31, 0, slots)
    quiet = np.zeros(slots.shape, dtype=bool)
    high = slots >> 16
    signed = np.where(slots >= 1 << 31, slots - (1 << 32), slots)
    if slot_fmt == mm.ACC_INT32:
        if out_fmt == mm.OUT_INT32:
            return slots, quiet
        if out_fmt == mm.OUT_FP32:
            return signed.astype(np.int32).astype(np.float32).view(np.uint32).astype(np.int64), quiet
        words = np.asarray(scales, dtype=np.int64)
        multiplier = np.where(words & 0x8000, (words & 0xFFFF) - 0x10000, words & 0xFFFF)
        shift = words >> 16 & 0x3F
        product = signed * multiplier
        half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
        scaled = np.right_shift(product + half, shift)
        return np.clip(scaled, -128, 127) & 0xFF, (scaled < -128) | (scaled > 127)
    if slot_fmt == mm.ACC_FP32:
        if out_fmt == mm.OUT_FP32:
            return slots, quiet
        value = slots.astype(np.uint32).view(np.float32)
    elif slot_fmt == mm.ACC_BF16:
        if out_fmt == mm.OUT_BF16:
            return high, quiet
        value = (high << 16).astype(np.uint32).view(np.float32)
    else:
        if out_fmt == mm.OUT_FP16:
            return high, quiet
        exponent = high >> 10 & 0x1F
        magnitude = np.ldexp(1.0 + (high & 0x3FF) / 1024.0, exponent - 15)
        value = np.where(exponent == 0, 0.0, np.where(high >> 15 == 1, -magnitude, magnitude)).astype(np.float32)
    sign = value.view(np.uint32).astype(np.int64) >> 31
    nan = np.isnan(value)
    with np.errstate(all="ignore"):
        if out_fmt == mm.OUT_FP32:
            return value.view(np.uint32).astype(np.int64), quiet
        if out_fmt == mm.OUT_BF16:
            rounded = value.astype(ml_dtypes.bfloat16).view(np.uint16).astype(np.int64)
            return np.where(nan, 0x7FC0 | sign << 15, rounded), quiet
        if out_fmt == mm.OUT_FP16:
            rounded = value.astype(np.float16).view(np.uint16).astype(np.int64)
            return np.where(nan, 0x7E00 | sign << 15, rounded), quiet
        dtype, largest, largest_code, nan_code = {
            mm.OUT_E4M3: (ml_dtypes.float8_e4m3fn, 448.0, 0x7E, 0x7F),
            mm.OUT_E5M2: (ml_dtypes.float8_e5m2, 57344.0, 0x7B, 0x7E)}[out_fmt]
        rounded = value.astype(dtype).view(np.uint8).astype(np.int64)
        over = ~nan & (np.abs(value.astype(np.float64)) > largest)
        rounded = np.where(over, largest_code | sign << 7, rounded)
        return np.where(nan, nan_code | sign << 7, rounded), over


def pack_blocks(command):
    """Accumulator block of each (m, n) of a pack."""
    c = command
    m = np.arange(c.m_count)[:, None]
    n = np.arange(c.n_count)[None, :]
    return (c.acc_base + m * c.m_stride + n * c.n_stride) % BLOCKS


def pack_slots(acc_half, command):
    """The slots a pack reads, as its output matrix of m_count * ROWS rows and n_count * 16 columns."""
    blocks = pack_blocks(command)
    slots = acc_half[blocks]
    return slots.transpose(0, 2, 1, 3).reshape(command.m_count * ROWS, command.n_count * 16)


def output_addresses(command):
    """Byte address of every output datum of a pack, modulo the scratchpad size."""
    c = command
    width = mm.OUT_BYTES[c.out_fmt]
    row = np.arange(c.m_count * ROWS)[:, None]
    column = np.arange(c.n_count * 16)[None, :]
    return (c.spad_addr + row * c.row_stride + column * width) % mm.SPAD_BYTES


def output_granules(command):
    addresses = output_addresses(command)
    return np.unique(addresses // GRANULE)


def read_scales(model, command):
    index = (command.scale_addr + np.arange(64 * command.n_count)) % mm.SPAD_BYTES
    return np.frombuffer(model.spad[index].tobytes(), dtype="<u4").astype(np.int64)


def expected_pack(model, command, acc_half=None, scales=None):
    """(words, saturated) of a pack from the slots and scale words the model holds, or those given, converted
    by the reference."""
    acc_half = model.acc[command.half] if acc_half is None else acc_half
    slots = pack_slots(acc_half, command)
    if command.out_fmt == mm.OUT_INT8:
        scales = read_scales(model, command) if scales is None else scales
        scales = np.broadcast_to(scales[None, :], slots.shape)
    return reference_pack(slots, command.slot_fmt, command.out_fmt, command.relu, scales)


def observed_pack(env, command):
    """Output words of a pack as the last scoreboard dump found them in AXI memory."""
    width = mm.OUT_BYTES[command.out_fmt]
    addresses = output_addresses(command)
    image = env.axi.image()
    words = np.zeros(addresses.shape, dtype=np.int64)
    for byte in range(width):
        words |= image[AXI_SPAD_DUMP + (addresses + byte) % mm.SPAD_BYTES].astype(np.int64) << (8 * byte)
    return words


def describe(command):
    return (f"tag {command.tag:#04x} half {command.half} {SLOT_NAMES[command.slot_fmt]} to "
            f"{OUT_NAMES[command.out_fmt]}{' relu' if command.relu else ''}, {command.m_count} x "
            f"{command.n_count} blocks from {command.acc_base} by {command.m_stride}/{command.n_stride}, "
            f"spad {command.spad_addr:#07x} row stride {command.row_stride:#x}")


def compare_pack(env, command, expected, label):
    """Every output datum of a pack against the reference; returns the number that differ."""
    observed = observed_pack(env, command)
    wrong = np.argwhere(observed != expected)
    slots = pack_slots(env.model.acc[command.half], command)
    for r, c in wrong[:8]:
        env.log.error("%s, %s: output (%d, %d) from slot %08x: expected %x observed %x", label, describe(command),
                      r, c, slots[r, c] & 0xFFFFFFFF, expected[r, c], observed[r, c])
    if len(wrong):
        env.fail(f"{label}: {describe(command)}: {len(wrong)} of {expected.size} outputs differ from the reference")
    return len(wrong)


class Placer:
    """Puts areas on scratchpad granules that no earlier area uses."""

    def __init__(self, rng):
        self.rng = rng
        self.used = np.zeros(GRANULES, dtype=bool)

    def reserve(self, granules):
        self.used[np.asarray(granules, dtype=np.int64) % GRANULES] = True

    def reserve_bytes(self, start, length):
        self.reserve(np.arange(start // GRANULE, (start + length + GRANULE - 1) // GRANULE))

    def place(self, offsets, first=None, across_end=False):
        """The byte address of the first free base from first (random by default), or None; with across_end,
        only a base from which the area runs past the end of the scratchpad."""
        offsets = np.unique(np.asarray(offsets, dtype=np.int64) % GRANULES)
        first = int(self.rng.integers(0, GRANULES)) if first is None else first
        taken = np.zeros(GRANULES, dtype=bool)
        for offset in offsets:
            taken |= np.roll(self.used, -int(offset))
        free = np.flatnonzero(~taken)
        if across_end:
            free = free[free + offsets.max() >= GRANULES]
        if not free.size:
            return None
        base = int(free[(free >= first).argmax()] if (free >= first).any() else free[0])
        self.reserve(base + offsets)
        return base * GRANULE


class PackTrace:
    """Pack starts, the idle cycles of pack before each, and the cycles with a pack read held by math."""

    def __init__(self, env):
        self.env = env
        self.starts = []
        self.idle = []
        self.held = 0
        self.beside_math = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        cover = dut.u_top.u_cover
        idle = 0
        while True:
            await RisingEdge(dut.clk)
            self.held += int(dut.probe_pack_hold.value)
            busy = int(cover.eng_busy_i.value)
            self.beside_math += busy >> mm.ENG_PACK & busy >> mm.ENG_MATH & 1
            if int(cover.eng_cmd_start_i.value) >> mm.ENG_PACK & 1:
                self.starts.append(self.env.cycle)
                self.idle.append(idle)
                idle = 0
            elif not int(cover.eng_busy_i.value) >> mm.ENG_PACK & 1:
                idle += 1

    def stop(self):
        self.task.cancel()


async def clear_pack_status(env):
    """Clears STICKY.pack_sat and IRQ_STATUS.done[4] and numeric, in the model's record too."""
    await env.write_ok(reg("STICKY"), STICKY_PACK_SAT)
    await env.write_ok(reg("IRQ_STATUS"), IRQ_PACK_DONE | IRQ_NUMERIC)
    env.model.status.pack_sat = False


async def check_pack_status(env, label, saturated, done, other_events=False):
    """STICKY.pack_sat, IRQ_STATUS.numeric and done[4], and irq_o, against rules computed by the test.

    With other_events, math and unpack events may also raise numeric, so only pack_sat and done[4] are checked.
    """
    sticky = await env.read(reg("STICKY"))
    status = await env.read(reg("IRQ_STATUS"))
    await ClockCycles(env.dut.clk, 2)
    irq = int(env.dut.irq.value)
    if bool(sticky & STICKY_PACK_SAT) != saturated:
        env.fail(f"{label}: STICKY {sticky:#05x}, pack_sat expected {int(saturated)}")
    if bool(status & IRQ_PACK_DONE) != done:
        env.fail(f"{label}: IRQ_STATUS {status:#05x}, done[4] expected {int(done)}")
    if other_events:
        return
    if bool(status & IRQ_NUMERIC) != saturated:
        env.fail(f"{label}: IRQ_STATUS {status:#05x}, numeric expected {int(saturated)}")
    if irq != int(saturated or done):
        env.fail(f"{label}: irq_o {irq} with IRQ_STATUS {status:#05x}, numeric and done[4] enabled")


async def check_last_pack(env, label, command):
    last = await env.read(reg("LAST_TAG", PACK_LIST))
    if last != LAST_TAG_VALID | command.tag:
        env.fail(f"{label}: LAST_TAG[4] {last:#x}, expected tag {command.tag:#04x}")


# accumulator contents

def matmul_fill(env, half, groups, area, tag):
    """Operand loads and commands of one MATMUL per group, each clearing eight blocks of a half.

    Group g writes blocks 8g to 8g + 7 in its own accumulator format and input format, with inputs whose
    exponents lie within its spread.
    """
    loads, commands = [], []
    for group, (acc_fmt, in_fmt, spread) in enumerate(groups):
        width = mm.IN_BYTES[in_fmt]
        a_addr = area + 0x2000 * group
        b_addr = a_addr + 0x1000
        a_stride, b_stride = 64 * width, streams.align(16 * width)
        centre = 140 if in_fmt in (mm.IN_BF16, mm.IN_FP32) and spread > 40 else None
        a_bits = float_bits(env.np_rng, (16, 64), in_fmt, spread=spread, centre=centre)
        b_bits = float_bits(env.np_rng, (2 * ROWS, 16), in_fmt, spread=spread, centre=centre)
        loads += [(a_addr, matrix_image(a_bits, width, a_stride)), (b_addr, matrix_image(b_bits, width, b_stride))]
        commands += [
            mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=a_stride,
                      slot_stride=16 * width, count=4, k_steps=1, tag=tag),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=b_stride,
                      slot_stride=ROWS * b_stride, count=2, k_steps=1, tag=tag + 1),
            mm.math(op=mm.MATMUL, opnd_fmt=OPND_OF_INPUT[in_fmt], acc_fmt=acc_fmt, clear=1, release_step=1,
                    passes=int(env.np_rng.integers(1, 5)) if in_fmt != mm.IN_INT8 else 1, m_count=2, n_count=4,
                    half=half, k_steps=1, acc_base=8 * group, m_stride=4, n_stride=1, b_stride=1, a_stride=1,
                    tag=tag + 2),
        ]
        tag += 3
    return loads, commands


def fp16_specials(rng, count):
    """FP16 inputs, a third of them with exponent 31 and the rest of every exponent from 1."""
    sign = rng.integers(0, 2, count) << 15
    exponent = np.where(rng.random(count) < 0.35, 31, rng.integers(1, 32, count))
    mantissa = np.where(rng.random(count) < 0.3, 0x380 | rng.integers(0, 128, count), rng.integers(0, 1024, count))
    return sign | exponent << 10 | mantissa


def elementwise_fill(half, in_fmt, acc_fmt, a_addr, b_addr, rows, acc_base, tag, clear=1):
    """ELWADD of rows of A (at a_addr, 16 wide, tiles side by side) and a zero B block into consecutive blocks.

    Row r of A lands in block acc_base + r / ROWS. The element-wise commands hold at most eight blocks each.
    """
    width = mm.IN_BYTES[in_fmt]
    tiles = rows // 16
    commands = [
        mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=16 * width * tiles,
                  slot_stride=16 * width, count=tiles, k_steps=1, tag=tag),
        mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=streams.align(16 * width),
                  slot_stride=0, count=1, k_steps=1, tag=tag + 1),
    ]
    blocks = rows // ROWS
    for first in range(0, blocks, 8):
        commands.append(mm.math(op=mm.ELWADD, opnd_fmt=OPND_OF_INPUT[in_fmt], acc_fmt=acc_fmt, clear=clear,
                                release_step=int(first + 8 >= blocks), passes=1, m_count=min(8, blocks - first),
                                n_count=1, half=half, k_steps=1, acc_base=(acc_base + first) % BLOCKS, m_stride=1,
                                a_base=first, a_stride=1, b_base=0, b_stride=0, tag=tag + 2))
    return commands


def tile_image(rows_of_values, width):
    """Rows of 16 values as tiles of 16 rows side by side, the layout elementwise_fill unpacks."""
    values = np.asarray(rows_of_values, dtype=np.int64)
    tiles = values.shape[0] // 16
    image = values.reshape(tiles, 16, 16).transpose(1, 0, 2).reshape(16, 16 * tiles)
    return to_bytes(image, width)


# designed FP32 slots

def fp32_parts(bits):
    """Three FP32 inputs that are exact in TF32 and add up to the FP32 value bits, or None.

    ELWADD of each to a zero B, the first with clear, leaves bits in an FP32 slot. An infinity is 2^127 added
    twice. None when a nonzero part would need an exponent below 1.
    """
    sign = bits >> 31 & 1
    exponent = bits >> 23 & 0xFF
    if exponent == 255:
        return None if bits & 0x7FFFFF else [sign << 31 | 0x7F000000, sign << 31 | 0x7F000000, 0]
    if exponent == 0:
        return None
    significand = bits & 0x7FFFFF | 0x800000
    parts = []
    for top, width in ((23, 11), (12, 11), (1, 2)):
        low = top - width + 1
        value = significand >> low & ((1 << width) - 1)
        if value == 0:
            parts.append(0)
            continue
        lead = value.bit_length() - 1
        part_exponent = exponent - (23 - low - lead)
        if part_exponent < 1:
            return None
        parts.append(sign << 31 | part_exponent << 23 | (value - (1 << lead)) << (23 - lead))
    return parts


def random_designable(rng, count, low_exponent, high_exponent, negative=0.5):
    values = []
    while len(values) < count:
        exponent = int(rng.integers(low_exponent, high_exponent + 1))
        bits = int(rng.random() < negative) << 31 | exponent << 23 | int(rng.integers(0, 1 << 23))
        if fp32_parts(bits) is not None:
            values.append(bits)
    return values


def int8_boundary_rows(rng, scales):
    """Eight rows of INT32 values (as FP32 bits) that meet the INT8 rounding and saturation edges of columns 0-15.

    For each column's multiplier m and shift s, rows 0 to 5 straddle y = 127.5, -128.5 and 126.5 (in units of
    2^s), and rows 6 and 7 are random values inside the range that an FP32 slot can hold.
    """
    rows = np.zeros((8, 16), dtype=np.int64)
    for column, (multiplier, shift) in enumerate(scales):
        candidates = []
        for target in (255, -257, 253):
            bound = target << (shift - 1)
            low = bound // multiplier
            candidates += [low, low + 1]
        while len(candidates) < 8:
            value = int(rng.integers(-127, 127)) * (1 << shift) // multiplier + int(rng.integers(-9, 9))
            if fp32_parts(value & 0xFFFFFFFF) is not None:
                candidates.append(value)
        for row, value in enumerate(candidates):
            bits = value & 0xFFFFFFFF
            if fp32_parts(bits) is None:
                raise CheckFailure(f"INT8 edge {value} of column {column} cannot be built in an FP32 slot")
            rows[row, column] = bits
    return rows


def corner_values(env, setting):
    """32 rows of designed FP32 slots in four groups of eight rows (E4M3 and E5M2 quiet, E4M3 loud only
    when negative, E5M2 loud, INT8 edges), and 16 rows of FP16 slots."""
    rng = env.np_rng
    hex_list = lambda name: [int(text, 16) for text in setting[name]]  # noqa: E731
    small, negative, large = hex_list("quiet_small"), hex_list("quiet_negative"), hex_list("loud_large")
    groups = [
        small + random_designable(rng, 128 - len(small), 24, 134),
        negative + random_designable(rng, 64 - len(negative), 136, 141, negative=1.0)
        + random_designable(rng, 64, 24, 134, negative=0.0),
        large + random_designable(rng, 128 - len(large), 143, 254),
    ]
    groups = [rng.permutation(np.array(values, dtype=np.int64)).reshape(8, 16) for values in groups]
    scales = setting["int8_scales"]
    groups.append(int8_boundary_rows(rng, scales))
    designed = np.concatenate(groups)

    listed = hex_list("fp16_slots")
    fp16 = np.concatenate([np.array(listed), fp16_specials(rng, 256 - len(listed))])
    return designed, rng.permutation(fp16).reshape(16, 16)


def scale_table(rng, designed_columns):
    """64 INT8 scale words, columns 0-15 from the case and the rest random."""
    words = []
    for column in range(64):
        if column < len(designed_columns):
            multiplier, shift = designed_columns[column]
        else:
            multiplier, shift = int(rng.integers(-3000, 3000)), int(rng.integers(24, 40))
        words.append((multiplier & 0xFFFF) | shift << 16)
    return np.array(words, dtype=np.uint32)


def int8_saturation_block(rng):
    """INT8 A tile and B block whose slots, added up many times, reach both INT32 limits and small values."""
    a = rng.integers(-3, 4, (16, 16))
    a[:, 0] = -128
    a[:, 1] = 127
    a[:, 2] = 0
    a[:, 3] = 0
    a[0, 3] = 1
    a[:, 4] = 0
    a[0, 4] = -1
    b = rng.integers(-3, 4, (ROWS, 16))
    b[0] = -128
    return a & 0xFF, b & 0xFF


# conversion corners

CORNER_OPERANDS = 0x00000
CORNER_SCALES = (0x0E000, 0x0E100)
CORNER_LOAD = 0x48000
CORNER_FILL = 0x50000
CORNER_RESERVED = ((CORNER_OPERANDS, 0x10000), (CORNER_LOAD, 0x10000))


@cocotb.test()
async def pack_corners(dut):
    """Designed slots at the rounding, saturation and special-value edges of every pack conversion, packed from
    both halves one at a time with the status checked after each, then all again back to back."""
    name = "pack_corners"
    setting = case(name)
    env = make_env(dut, name, backpressure=0)
    rng = env.np_rng
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_NUMERIC | IRQ_PACK_DONE)
    await fill_window(env, 0, mm.SPAD_BYTES)

    # every block of both halves first, then the designed blocks over them
    loads, commands = [], []
    for half in range(2):
        groups = ((mm.ACC_FP32, mm.IN_FP32, 60), (mm.ACC_BF16, mm.IN_BF16, 20), (mm.ACC_FP16, mm.IN_FP16, 8),
                  (mm.ACC_INT32, mm.IN_INT8, 0))
        half_loads, half_commands = matmul_fill(env, half, groups, CORNER_FILL + 0x8000 * half, 0x10 + 0x20 * half)
        loads += half_loads
        commands += half_commands
    await env.preload(loads)
    await env.run_stream(commands)

    designed, fp16 = corner_values(env, setting)
    parts = np.array([[fp32_parts(int(bits)) for bits in row] for row in designed])
    design_rows = designed.shape[0]
    fp16_rows = fp16.shape[0]
    layer_bytes = design_rows * 16 * 4
    loads = [(CORNER_OPERANDS + layer * layer_bytes, tile_image(parts[:, :, layer], 4)) for layer in range(3)]
    loads += [(CORNER_OPERANDS + 0x7000, tile_image(fp16, 2)), (CORNER_OPERANDS + 0x7800, bytes(ROWS * 64))]
    a, b = int8_saturation_block(rng)
    loads += [(CORNER_OPERANDS + 0x8000, to_bytes(a, 1)), (CORNER_OPERANDS + 0x8800, to_bytes(b, 1))]
    await env.preload(loads)

    # design blocks, FP16 blocks and the INT32 block of each half
    design_blocks = design_rows // ROWS
    fp16_blocks = fp16_rows // ROWS
    bases = {0: (0, design_blocks, design_blocks + fp16_blocks), 1: (16, (16 + design_blocks) % BLOCKS, None)}
    commands = []
    for layer in range(3):
        for half in range(2):
            commands += elementwise_fill(half, mm.IN_FP32, mm.ACC_FP32, CORNER_OPERANDS + layer * layer_bytes,
                                         CORNER_OPERANDS + 0x7800, design_rows, bases[half][0], 0x60 + 4 * layer,
                                         clear=int(layer == 0))
    for half in range(2):
        commands += elementwise_fill(half, mm.IN_FP16, mm.ACC_FP16, CORNER_OPERANDS + 0x7000,
                                     CORNER_OPERANDS + 0x7800, fp16_rows, bases[half][1], 0x70)
    steps = setting["int8_saturation_steps"]
    int_block = bases[0][2]
    commands += [
        mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=CORNER_OPERANDS + 0x8000, row_stride=16,
                  slot_stride=256, count=1, k_steps=1, tag=0x78),
        mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=CORNER_OPERANDS + 0x8800, row_stride=16,
                  slot_stride=16 * ROWS, count=1, k_steps=1, tag=0x79),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=1, release_step=0, passes=1,
                m_count=1, n_count=1, half=0, k_steps=steps - 1, acc_base=int_block, tag=0x7A),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=0, release_step=1, passes=1,
                m_count=1, n_count=1, half=0, k_steps=1, acc_base=int_block, tag=0x7B),
    ]
    await env.run_stream(commands, limit=4 * steps + 20_000)
    await env.check(f"{name}_accumulator")

    # the case must hold what it is written for
    model = env.model
    found = model.acc[0, :design_blocks].reshape(design_rows, 16) & 0xFFFFFFFF
    again = model.acc[1, np.arange(16, 16 + design_blocks) % BLOCKS].reshape(design_rows, 16) & 0xFFFFFFFF
    if not (np.array_equal(found, designed) and np.array_equal(again, designed)):
        raise CheckFailure("the model's FP32 slots are not the designed values, the case is not what it is written for")
    for half in range(2):
        blocks = (bases[half][1] + np.arange(fp16_blocks)) % BLOCKS
        if not np.array_equal(model.acc[half, blocks].reshape(fp16_rows, 16) & 0xFFFFFFFF, fp16 << 16):
            raise CheckFailure(f"the model's FP16 slots of half {half} are not the designed values")
    limits = model.acc[0, int_block] & 0xFFFFFFFF
    if not ((limits == 0x7FFFFFFF).any() and (limits == 0x80000000).any()):
        raise CheckFailure("the INT32 block holds neither INT32 limit, the case is not what it is written for")

    # the scale tables, B with every shift one higher, so that the edges of table A stay inside the range
    table = scale_table(rng, setting["int8_scales"])
    tables = (table, table & 0xFFFF | ((table >> 16) + 1) << 16)
    await env.preload([(address, table.tobytes()) for address, table in zip(CORNER_SCALES, tables)])

    # targeted packs over the four groups of designed rows, then one random pack of every conversion
    group_blocks = 8 // ROWS
    packs = []

    def add(half, slot_fmt, out_fmt, relu, acc_base, m_count, n_count, m_stride, n_stride, table=0):
        packs.append(dict(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, acc_base=acc_base % BLOCKS,
                          m_count=m_count, n_count=n_count, m_stride=m_stride % BLOCKS, n_stride=n_stride % BLOCKS,
                          scale_addr=CORNER_SCALES[table]))

    for half in range(2):
        first = bases[half][0]
        for slot_fmt in (mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16):
            for relu in (0, 1) if slot_fmt == mm.ACC_FP32 else (int(rng.integers(0, 2)),):
                add(half, slot_fmt, mm.OUT_E4M3, relu, first, group_blocks, 1, 1, 0)
                add(half, slot_fmt, mm.OUT_E4M3, relu, first + group_blocks, 1, group_blocks, 0, 1)
                add(half, slot_fmt, mm.OUT_E5M2, relu, first, 2 * group_blocks, 1, 1, 0)
                add(half, slot_fmt, mm.OUT_E5M2, relu, first + 2 * group_blocks, group_blocks, 1, 1, 0)
        for relu in (0, 1):
            for table in (0, 1):
                add(half, mm.ACC_INT32, mm.OUT_INT8, relu, first + 3 * group_blocks, group_blocks, 1, 1, 0, table)
        for slot_fmt in SLOT_NAMES:
            for out_fmt in mm.PACK_PAIRS[slot_fmt]:
                add(half, slot_fmt, out_fmt, int(rng.integers(0, 2)), first, design_blocks + fp16_blocks, 1, 1, 0,
                    int(rng.integers(0, 2)))
    for slot_fmt in SLOT_NAMES:
        add(0, slot_fmt, mm.PACK_PAIRS[slot_fmt][0], 0, int_block, 1, 1, 0, 0)
        add(0, slot_fmt, mm.PACK_PAIRS[slot_fmt][-1], 1, int_block, 1, 1, 0, 0)
    for slot_fmt, out_fmt, relu in COMBINATIONS:
        half = int(rng.integers(0, 2))
        n_count = int(rng.integers(1, 5))
        add(half, slot_fmt, out_fmt, relu, bases[half][0] + int(rng.integers(0, design_blocks + fp16_blocks)),
            int(rng.integers(1, 5)), n_count, int(rng.integers(0, BLOCKS)), int(rng.integers(0, BLOCKS)),
            int(rng.integers(0, 2)))

    window = Placer(rng)
    for start, length in CORNER_RESERVED:
        window.reserve_bytes(start, length)

    # one at a time, with the status after each
    saturating = {}
    single = []
    order = rng.permutation(len(packs))
    for command in place_all(rng, window, [packs[index] for index in order], range(len(packs))):
        single.append(command)
        _, over = expected_pack(model, command)
        saturated = bool(over.any())
        saturating.setdefault((command.slot_fmt, command.out_fmt), set()).add(saturated)
        await clear_pack_status(env)
        await env.run_stream([command])
        label = f"{name}_single {describe(command)}"
        await check_pack_status(env, label, saturated, bool(command.irq))
        await check_last_pack(env, label, command)
    await clear_pack_status(env)
    await env.check(f"{name}_single")
    wrong = sum(compare_pack(env, command, expected_pack(model, command)[0], f"{name}_single")
                for command in single)
    reach = {f"{SLOT_NAMES[slot_fmt]} to {OUT_NAMES[out_fmt]}": outcomes for (slot_fmt, out_fmt), outcomes in
             saturating.items() if out_fmt in SATURATING}
    env.log.info("%s: %d packs one at a time, %d outputs wrong, pack_sat outcomes %s", name, len(single), wrong, reach)
    missing = [pair for pair, outcomes in reach.items() if len(outcomes) < 2]
    if missing:
        env.fail(f"no pack with and without saturation for {missing}, the case does not reach both")
    corner_edges(env, single)

    # half of the same packs back to back in another order, over the outputs of the first ones, beside a load
    # and a store in their banks
    source = single[int(np.argmax([c.m_count * c.n_count for c in single]))]
    window = Placer(rng)
    for start, length in CORNER_RESERVED:
        window.reserve_bytes(start, length)
    window.reserve(output_granules(source))
    again = [{key: getattr(command, key) for key in ("half", "slot_fmt", "out_fmt", "relu", "acc_base", "m_count",
                                                    "n_count", "m_stride", "n_stride", "scale_addr")}
             for command in rng.permutation(np.array(single, dtype=object))[:len(single) // 2]]
    queued = place_all(rng, window, again, [(0x90 + index) % 256 for index in range(len(again))])
    row_bytes = 16 * source.n_count * mm.OUT_BYTES[source.out_fmt]
    env.stage_axi(0x300000, rng.integers(0, 256, 64 * 64, dtype=np.uint8).tobytes())
    traffic = [
        mm.dma(dir_store=1, axi_addr=0x310000, spad_addr=source.spad_addr, row_bytes=row_bytes,
               rows=source.m_count * ROWS, axi_stride=row_bytes, spad_stride=source.row_stride, tag=0xF0),
        mm.dma(dir_store=0, axi_addr=0x300000, spad_addr=CORNER_LOAD + 16 * int(rng.integers(0, 32)), row_bytes=64,
               rows=64, axi_stride=64, spad_stride=BANK_PERIOD, tag=0xF1),
    ]
    await clear_pack_status(env)
    trace = PackTrace(env)
    perf = await run_together(env, traffic + queued)
    trace.stop()
    saturated = any(expected_pack(model, command)[1].any() for command in queued)
    await check_pack_status(env, f"{name}_queued", saturated, any(command.irq for command in queued))
    await check_last_pack(env, f"{name}_queued", queued[-1])
    env.log.info("%s: %d packs back to back in %d busy cycles, %d scratchpad conflict cycles, %d starts without an "
                 "idle cycle before them", name, len(queued), perf[PERF_BUSY_PACK], perf[env_module.PERF_CONFLICT],
                 trace.idle.count(0))
    await env.check(f"{name}_queued")
    for command in queued:
        compare_pack(env, command, expected_pack(model, command)[0], f"{name}_queued")
    await env.check(name, final=True)
    env.finish()


def row_strides(width):
    """Row strides of an output row width bytes wide: dense, a bank further, every row in the same banks."""
    period = -(-width // BANK_PERIOD) * BANK_PERIOD
    strides = [width, width + 16, period, period + 16, period + 0x10 * 31, 2 * period, 0x1F0, 0x210, 0x230, 0x410]
    return sorted({stride for stride in strides if stride >= width})


def corner_edges(env, commands):
    """Fails unless the packs met every special value and edge the case is written for."""
    edges = dict.fromkeys(("NaN rounded", "infinity saturated", "negative zero output", "relu of -0",
                           "BF16 tie", "FP16 subnormal output", "FP8 subnormal output", "INT8 tie",
                           "FP16 overflow to infinity", "INT32 rounded to FP32"), 0)
    for command in commands:
        slots = pack_slots(env.model.acc[command.half], command) & 0xFFFFFFFF
        words, _ = expected_pack(env.model, command)
        width = mm.OUT_BYTES[command.out_fmt]
        fp32 = command.slot_fmt == mm.ACC_FP32
        rounding = command.out_fmt in (mm.OUT_BF16, mm.OUT_FP16, mm.OUT_E4M3, mm.OUT_E5M2) and (
            command.slot_fmt, command.out_fmt) not in ((mm.ACC_BF16, mm.OUT_BF16), (mm.ACC_FP16, mm.OUT_FP16))
        kept = slots if not command.relu else np.where(slots >> 31 == 1, 0, slots)
        nan = (kept >> 23 & 0xFF == 255) & (kept & 0x7FFFFF != 0) if fp32 else np.zeros(kept.shape, dtype=bool)
        edges["NaN rounded"] += int(rounding and nan.any())
        edges["infinity saturated"] += int(fp32 and command.out_fmt in SATURATING
                                           and ((kept & 0x7FFFFFFF) == 0x7F800000).any())
        if command.out_fmt not in (mm.OUT_INT8, mm.OUT_INT32):
            edges["negative zero output"] += int(np.count_nonzero(words == 1 << (8 * width - 1)))
        edges["relu of -0"] += int(bool(command.relu) and (slots == 0x80000000).any())
        edges["BF16 tie"] += int(fp32 and command.out_fmt == mm.OUT_BF16 and ((kept & 0xFFFF) == 0x8000).any())
        edges["FP16 subnormal output"] += int(command.out_fmt == mm.OUT_FP16
                                              and ((words & 0x7C00 == 0) & (words & 0x3FF != 0)).any())
        edges["FP8 subnormal output"] += int(command.out_fmt in (mm.OUT_E4M3, mm.OUT_E5M2)
                                             and ((words & 0x78 == 0) & (words & 0x7 != 0)).any())
        edges["FP16 overflow to infinity"] += int(command.out_fmt == mm.OUT_FP16
                                                  and (words & 0x7FFF == 0x7C00).any())
        edges["INT32 rounded to FP32"] += int(command.slot_fmt == mm.ACC_INT32 and command.out_fmt == mm.OUT_FP32
                                              and (np.abs(np.where(kept >= 1 << 31, kept - (1 << 32), kept))
                                                   > 1 << 24).any())
        if command.out_fmt == mm.OUT_INT8:
            scales = read_scales(env.model, command)[None, :]
            multiplier = np.where(scales & 0x8000, (scales & 0xFFFF) - 0x10000, scales & 0xFFFF)
            shift = scales >> 16 & 0x3F
            signed = np.where(kept >= 1 << 31, kept - (1 << 32), kept)
            product = signed * multiplier
            ties = (shift > 0) & ((product & ((1 << shift) - 1)) == np.left_shift(1, np.maximum(shift - 1, 0)))
            edges["INT8 tie"] += int(ties.any())
    env.log.info("edges reached by the packs: %s", edges)
    unmet = [edge for edge, count in edges.items() if not count]
    if unmet:
        env.fail(f"no pack meets {unmet}, the case does not reach them")


# random programs

SOURCE_AREA = 0x40000
SOURCE_SET = 0x8000
SOURCE_STEPS = 2
LOAD_AREA = 0x50000
AXI_LOAD = 0x300000
AXI_STORE = 0x340000
SHAPES = ("small", "small", "tall", "wide")
SEM_GATE = 7


def random_pack_fields(rng, half, largest=False, avoid=()):
    """Fields of a random pack of one half, which reads none of the blocks in avoid."""
    for _ in range(200):
        fields = any_pack_fields(rng, half, largest)
        if largest or not set(pack_blocks(mm.pack(**fields)).ravel().tolist()) & set(avoid):
            return fields
    fields.update(m_count=1, n_count=1, acc_base=int(rng.choice([b for b in range(BLOCKS) if b not in avoid])))
    return fields


def any_pack_fields(rng, half, largest, long=False):
    slot_fmt = int(rng.choice(list(SLOT_NAMES)))
    out_fmt = int(rng.choice(mm.PACK_PAIRS[slot_fmt]))
    if largest:
        slot_fmt = int(rng.choice([mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16]))
        out_fmt = int(rng.choice([mm.OUT_E4M3, mm.OUT_E5M2]))
        m_count = n_count = 32
    else:
        shape = SHAPES[int(rng.integers(2 if long else 0, len(SHAPES)))]
        low, high = {"small": ((1, 4), (1, 4)), "tall": ((8, 32), (1, 2)), "wide": ((1, 2), (6, 32))}[shape]
        m_count = int(rng.integers(low[0], low[1] + 1))
        n_count = int(rng.integers(high[0], high[1] + 1))
        if out_fmt == mm.OUT_INT8:
            n_count = min(n_count, 4)
        while m_count * ROWS * n_count * 16 * mm.OUT_BYTES[out_fmt] > 0x6000 and max(m_count, n_count) > 1:
            if m_count >= n_count:
                m_count //= 2
            else:
                n_count //= 2
    return dict(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=int(rng.integers(0, 2)),
                acc_base=int(rng.integers(0, BLOCKS)),
                m_count=m_count, n_count=n_count, m_stride=int(rng.integers(0, BLOCKS)),
                n_stride=int(rng.integers(0, BLOCKS)))


def place_all(rng, placer, field_list, tags, heads=None):
    """Packs of field_list, each with a random row stride and its head fields or a random irq bit, placed largest
    first so that they find room before the small ones break up the scratchpad, and returned in the order
    given."""
    strides = [int(rng.choice(row_strides(16 * fields["n_count"] * mm.OUT_BYTES[fields["out_fmt"]])))
               for fields in field_list]
    sizes = [fields["m_count"] * fields["n_count"] * mm.OUT_BYTES[fields["out_fmt"]] for fields in field_list]
    commands = [None] * len(field_list)
    for index in np.argsort(sizes, kind="stable")[::-1]:
        head = heads[index] if heads else {"irq": int(rng.integers(0, 2))}
        commands[index] = place_pack(rng, placer, field_list[index], tags[index], row_stride=strides[index], **head)
    return commands


def place_pack(rng, placer, fields, tag, across_end=False, row_stride=None, **head):
    """A pack of fields at a free place, with a random row stride, and a place for its INT8 scale words unless
    fields gives their address."""
    width = 16 * fields["n_count"] * mm.OUT_BYTES[fields["out_fmt"]]
    fields = dict(fields)
    chosen = row_stride
    for attempt in range(8):
        row_stride = width if attempt == 7 else chosen or int(rng.choice(row_strides(width)))
        probe = mm.pack(spad_addr=0, row_stride=row_stride, **fields)
        if fields["out_fmt"] == mm.OUT_INT8 and "scale_addr" not in fields:
            scale_addr = placer.place(np.arange(4 * fields["n_count"]))
            if scale_addr is None:
                continue
            fields["scale_addr"] = scale_addr
        address = placer.place(output_granules(probe), across_end=across_end)
        if address is not None:
            return mm.pack(spad_addr=address, row_stride=row_stride, tag=tag, **fields, **head)
    raise CheckFailure(f"no room for a pack of {fields}, {int(placer.used.sum())} granules in use")


def source_sets(rng):
    """Unpack sources of BF16 and of FP16 values, one set each, read by every round at a random bank offset.

    INT8 commands read the BF16 set as bytes.
    """
    a_bytes = (SOURCE_STEPS * 16 + 1) * BANK_PERIOD
    b_bytes = (SOURCE_STEPS * ROWS + 1) * BANK_PERIOD
    loads = []
    for number, in_fmt in enumerate((mm.IN_BF16, mm.IN_FP16)):
        base = SOURCE_AREA + SOURCE_SET * number
        spread = 12 if in_fmt == mm.IN_BF16 else 4
        loads += [(base, to_bytes(float_bits(rng, (a_bytes // 2,), in_fmt, spread=spread), 2)),
                  (base + a_bytes, to_bytes(float_bits(rng, (b_bytes // 2,), in_fmt, spread=spread), 2))]
    return loads, a_bytes


def traffic_operands(rng, in_fmt, steps, a_bytes, tag, dense=False):
    """Unpacks of steps K steps from the source set of in_fmt, every row of a tile or block in the same banks, or
    with dense, the tiles and blocks side by side in rows read at full rate."""
    base = SOURCE_AREA + (SOURCE_SET if in_fmt == mm.IN_FP16 else 0)
    width = mm.IN_BYTES[in_fmt]
    offset = GRANULE * int(rng.integers(0, 32))
    a_stride = 64 * width if dense else BANK_PERIOD
    b_stride = 128 * width if dense else BANK_PERIOD
    return [
        mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=base + offset, row_stride=a_stride,
                  slot_stride=16 * width, step_stride=16 * a_stride, count=4, k_steps=steps, tag=tag),
        mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=base + a_bytes + offset, row_stride=b_stride,
                  slot_stride=16 * width, step_stride=ROWS * b_stride, count=8, k_steps=steps, tag=tag + 1),
    ]


def random_math(rng, in_fmt, half, steps, tag, blocks=None, release_step=1, short=False, **head):
    """A random MATMUL of steps K steps into a half, into any blocks or into blocks, given as (first, stride,
    count); a short one has one pass and at most four instructions per step."""
    opnd_fmt = OPND_OF_INPUT[in_fmt]
    acc_fmt = int(rng.choice([acc for opnd, acc in mm.arith.LEGAL_FORMATS if opnd == opnd_fmt]))
    passes = 1 if in_fmt == mm.IN_INT8 or short else int(rng.integers(1, 5))
    if blocks is None:
        most = (2, 2) if short else (8, 4)
        shape = dict(m_count=int(rng.integers(1, most[0] + 1)), n_count=int(rng.integers(1, most[1] + 1)),
                     acc_base=int(rng.integers(0, BLOCKS)), m_stride=int(rng.integers(0, BLOCKS)),
                     n_stride=int(rng.integers(0, BLOCKS)))
    else:
        shape = dict(m_count=blocks[2], n_count=1, acc_base=blocks[0], m_stride=blocks[1])
    return mm.math(op=mm.MATMUL, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=int(rng.integers(0, 2)),
                   release_step=release_step, passes=passes, half=half, k_steps=steps, b_stride=1, a_stride=1,
                   tag=tag, **shape, **head)


async def fill_random_accumulator(env, area):
    """Every block of both halves from MATMULs of every accumulator format, and FP16 slots of exponent 31."""
    groups = ((mm.ACC_FP32, mm.IN_FP32, 60), (mm.ACC_BF16, mm.IN_BF16, 20), (mm.ACC_FP16, mm.IN_FP16, 8),
              (mm.ACC_INT32, mm.IN_INT8, 0))
    loads, commands = [], []
    for half in range(2):
        half_loads, half_commands = matmul_fill(env, half, groups, area + 0x8000 * half, 0x10 + 0x20 * half)
        loads += half_loads
        commands += half_commands
    specials = area + 0x10000
    loads += [(specials, tile_image(fp16_specials(env.np_rng, 256).reshape(16, 16), 2)),
              (specials + 0x200, bytes(ROWS * 32))]
    for half in range(2):
        commands += elementwise_fill(half, mm.IN_FP16, mm.ACC_FP16, specials, specials + 0x200, 16, 4 + 16 * half,
                                     0x50 + 4 * half)
    await env.preload(loads)
    await env.run_stream(commands)


async def start_with_sources(dut, name):
    """The environment of a case started with pack interrupts on, a random scratchpad holding the unpack sources
    and a random accumulator."""
    setting = case(name)
    env = make_env(dut, name, backpressure=0)
    rng = env.np_rng
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_PACK_DONE)
    await fill_window(env, 0, mm.SPAD_BYTES)
    loads, a_bytes = source_sets(rng)
    await env.preload(loads)
    await fill_random_accumulator(env, 0x60000)
    return setting, env, rng, a_bytes


@cocotb.test()
async def pack_traffic(dut):
    """Rounds of random packs of one half back to back, beside math on both halves, unpack reads and DMA loads and
    stores in the banks of the packs, with AXI stalls."""
    name = "pack_traffic"
    setting, env, rng, a_bytes = await start_with_sources(dut, name)

    reserved = Placer(rng)
    reserved.reserve_bytes(SOURCE_AREA, LOAD_AREA + 65 * BANK_PERIOD - SOURCE_AREA)
    previous = None
    held, beside_math, back_to_back, wrong = 0, 0, 0, 0
    for number in range(setting["rounds"]):
        label = f"{name}_round{number}"
        half = number % 2
        placer = Placer(rng)
        placer.used[:] = reserved.used
        tag = 0x20 * number

        # the store of the largest pack of the round before, whose granules this round leaves alone
        dma = []
        if previous is not None:
            row_bytes = 16 * previous.n_count * mm.OUT_BYTES[previous.out_fmt]
            placer.reserve(output_granules(previous))
            dma.append(mm.dma(dir_store=1, axi_addr=AXI_STORE + 0x8000 * number, spad_addr=previous.spad_addr,
                              row_bytes=row_bytes, rows=previous.m_count * ROWS, axi_stride=row_bytes,
                              spad_stride=previous.row_stride, tag=tag + 0x1E))
        load_rows = 64
        env.stage_axi(AXI_LOAD + 0x2000 * number, rng.integers(0, 256, load_rows * 64, dtype=np.uint8).tobytes())
        dma.append(mm.dma(dir_store=0, axi_addr=AXI_LOAD + 0x2000 * number,
                          spad_addr=LOAD_AREA + GRANULE * int(rng.integers(0, 28)), row_bytes=64, rows=load_rows,
                          axi_stride=64, spad_stride=BANK_PERIOD, tag=tag + 0x1F))

        # packs of this half, the first of round 0 the largest and the first of round 1 across the scratchpad's end
        # eight blocks of this half for math, odd steps apart, which no pack reads except the largest one
        largest = number == 0
        shared = (int(rng.integers(0, BLOCKS)), int(rng.integers(0, BLOCKS // 2)) * 2 + 1, 8)
        avoid = [(shared[0] + i * shared[1]) % BLOCKS for i in range(shared[2])]
        packs = []
        for index in range(int(rng.integers(3, 6))):
            fields = random_pack_fields(rng, half, largest=largest and index == 0, avoid=avoid)
            gate = {"wait_en": 1, "wait_sem": SEM_GATE} if index == 0 else {}
            packs.append(place_pack(rng, placer, fields, tag + index, across_end=number == 1 and index == 0,
                                    irq=int(rng.integers(0, 2)), **gate))
        if number == 1 and packs[0].spad_addr + packs[0].m_count * ROWS * packs[0].row_stride <= mm.SPAD_BYTES:
            env.fail(f"{label}: {describe(packs[0])} does not run across the end of the scratchpad")
        scales = [(command.scale_addr, rng.integers(-3000, 3000, 16 * command.n_count).astype(np.int64) & 0xFFFF
                   | rng.integers(8, 30, 16 * command.n_count) << 16) for command in packs
                  if command.out_fmt == mm.OUT_INT8]
        await env.preload([(address, words.astype(np.uint32).tobytes()) for address, words in scales])

        # math on the other half, and on the shared blocks of this half, in turns, both over the first of two
        # steps of operands unpacked in the same banks; the packs wait for a first short command, so that they
        # run beside the long ones while the second step is unpacked
        in_fmt = int(rng.choice([mm.IN_BF16, mm.IN_FP16, mm.IN_INT8]))
        same_half = 1 - half if largest else half
        same_first = number // 2 % 2 == 1
        math = [random_math(rng, in_fmt, 1 - half, setting["other_steps"], tag + 0x18, release_step=0),
                random_math(rng, in_fmt, same_half, setting["same_steps"], tag + 0x19, blocks=shared,
                            release_step=0)]
        if same_first:
            math.reverse()
        math.insert(0, random_math(rng, in_fmt, same_half, 1, tag + 0x1A, blocks=shared, release_step=0,
                                   post_en=1, post_sem=SEM_GATE))
        math += [random_math(rng, in_fmt, 1 - half, 1, tag + 0x1B), random_math(rng, in_fmt, 1 - half, 1, tag + 0x1C)]
        operands = traffic_operands(rng, in_fmt, 2, a_bytes, tag + 0x1D)

        stalls = [float(p) for p in rng.choice(setting["stalls"], 5)]
        # the scoreboard's accumulator dump may overwrite scale words, so the reference keeps its own copies
        expected_slots = env.model.acc[half].copy()
        expected_scales = {command.tag: read_scales(env.model, command) for command in packs}
        await clear_pack_status(env)
        env.axi.set_stalls(env.rng, stalls)
        trace = PackTrace(env)
        perf = await run_together(env, packs + math + operands + dma)
        trace.stop()
        env.axi.set_stalls(env.rng, [0] * 5)
        held += trace.held
        beside_math += trace.beside_math
        back_to_back += trace.idle[1:].count(0)
        env.log.info("%s, AXI stalls %s, math of half %d first: %d packs in %d busy cycles, %d of them beside math, "
                     "%d scratchpad conflict cycles, %d cycles of pack reads held, idle cycles before each pack start "
                     "%s", label, stalls, math[1].half, len(packs), perf[PERF_BUSY_PACK], trace.beside_math,
                     perf[env_module.PERF_CONFLICT], trace.held, trace.idle)
        for command in packs:
            env.log.info("%s: %s", label, describe(command))

        saturated = any(expected_pack(env.model, command, expected_slots, expected_scales[command.tag])[1].any()
                        for command in packs)
        await check_pack_status(env, label, saturated, any(command.irq for command in packs), other_events=True)
        await check_last_pack(env, label, packs[-1])
        await env.check(label)
        for command in packs:
            expected = expected_pack(env.model, command, expected_slots, expected_scales[command.tag])[0]
            wrong += compare_pack(env, command, expected, label)
        previous = max(packs[1:] if number == 0 else packs, key=lambda c: c.m_count * c.n_count)

    env.log.info("%s: %d cycles of pack reads held by math, %d cycles of pack beside math, %d pack starts with no "
                 "idle cycle before them, %d outputs different from the reference", name, held, beside_math,
                 back_to_back, wrong)
    if not back_to_back:
        env.fail("no pack started right behind the one before it")
    if not held:
        env.fail("no pack read was held by math, the rounds do not reach the shared half")
    if not beside_math:
        env.fail("no pack ran beside math")
    await env.check(name, final=True)
    env.finish()


# packs of alternating halves ordered against math and stores

SEM_FULL = (0, 1)
SEM_FREE = (2, 3)
SEM_PACKED = 4


@cocotb.test()
async def pack_pipeline(dut):
    """Jobs on alternating halves: the pack of a half waits on its math, its store on the pack, and the next math
    of that half on the store, so that each pack runs beside the math of the other half and behind the pack
    before it."""
    name = "pack_pipeline"
    setting, env, rng, a_bytes = await start_with_sources(dut, name)

    placer = Placer(rng)
    placer.reserve_bytes(SOURCE_AREA, LOAD_AREA + 9 * BANK_PERIOD - SOURCE_AREA)
    jobs = range(setting["jobs"])
    heads = [{"wait_en": 1, "wait_sem": SEM_FULL[job % 2], "post_en": 1, "post_sem": SEM_PACKED,
              "irq": int(job % 3 == 0)} for job in jobs]
    packs = place_all(rng, placer, [any_pack_fields(rng, job % 2, False, long=True) for job in jobs],
                      [(0x10 * job + 3) % 256 for job in jobs], heads)
    operands, maths, dma = [], [], []
    for job, command in zip(jobs, packs):
        half = job % 2
        tag = 0x10 * job % 256
        in_fmt = int(rng.choice([mm.IN_BF16, mm.IN_FP16, mm.IN_INT8]))
        steps = int(rng.integers(1, 3))
        operands += traffic_operands(rng, in_fmt, steps, a_bytes, tag, dense=True)
        head = {"post_en": 1, "post_sem": SEM_FULL[half]}
        if job >= 2:
            head.update(wait_en=1, wait_sem=SEM_FREE[half])
        maths.append(random_math(rng, in_fmt, half, steps, tag + 2, short=True, **head))

        # the store reads the first rows only, so that it ends before the next pack does
        row_bytes = min(256, 16 * command.n_count * mm.OUT_BYTES[command.out_fmt])
        dma.append(mm.dma(dir_store=1, axi_addr=AXI_STORE + 0x8000 * job, spad_addr=command.spad_addr,
                          row_bytes=row_bytes, rows=2, axi_stride=row_bytes,
                          spad_stride=command.row_stride, wait_en=1, wait_sem=SEM_PACKED, post_en=1,
                          post_sem=SEM_FREE[half], tag=tag + 4))
        env.stage_axi(AXI_LOAD + 0x800 * job, rng.integers(0, 256, 8 * 64, dtype=np.uint8).tobytes())
        dma.append(mm.dma(dir_store=0, axi_addr=AXI_LOAD + 0x800 * job,
                          spad_addr=LOAD_AREA + GRANULE * int(rng.integers(0, 28)), row_bytes=64, rows=8,
                          axi_stride=64, spad_stride=BANK_PERIOD, tag=tag + 5))
    scales = [(command.scale_addr, rng.integers(-3000, 3000, 16 * command.n_count).astype(np.int64) & 0xFFFF
               | rng.integers(8, 30, 16 * command.n_count) << 16) for command in packs
              if command.out_fmt == mm.OUT_INT8]
    await env.preload([(address, words.astype(np.uint32).tobytes()) for address, words in scales])
    for command in packs:
        env.log.info("%s: %s", name, describe(command))

    env.axi.set_stalls(env.rng, [setting["stall"]] * 5)
    trace = PackTrace(env)
    perf = await run_together(env, operands + maths + packs + dma)
    trace.stop()
    env.axi.set_stalls(env.rng, [0] * 5)
    env.log.info("%s: %d jobs, pack busy %d, math busy %d, DMA busy %d cycles, %d scratchpad conflict cycles, %d "
                 "cycles of pack reads held, pack starts at %s, idle cycles before each %s", name, len(packs),
                 perf[PERF_BUSY_PACK], perf[9], perf[6], perf[env_module.PERF_CONFLICT], trace.held, trace.starts,
                 trace.idle)
    if not trace.idle[1:].count(0):
        env.fail("no pack started right behind the one before it, the jobs do not reach the overlap")
    if not trace.beside_math:
        env.fail("no pack ran beside math")
    for index in range(8):
        value = await env.read(reg("SEM", index))
        if value & 0xF != env.model.sem_value[index]:
            env.fail(f"SEM[{index}] {value:#x} at the end, expected value {env.model.sem_value[index]}")
    await check_last_pack(env, name, packs[-1])
    if not (await env.read(reg("IRQ_STATUS"))) & IRQ_PACK_DONE:
        env.fail("IRQ_STATUS.done[4] is clear after packs with irq")
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_pack_random(testcase):
    run_top_level("test_pack_random", testcase, CASES[testcase]["seed"], ROWS)


def test_pack_corners():
    run_pack_random("pack_corners")


def test_pack_traffic():
    run_pack_random("pack_traffic")


def test_pack_pipeline():
    run_pack_random("pack_pipeline")

import json
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import OPND_OF_INPUT, align, float_bits, matrix_image  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "pack_stress.json").read_text())
ROWS = streams.ROWS

# scratchpad banks of the Interface chapter
GRANULE = 16
BANKS = 32
BANK_PERIOD = GRANULE * BANKS
GRANULES = mm.SPAD_BYTES // GRANULE
ACC_BLOCKS = mm.P["ACC_BLOCKS"]
PACK_GRANULES_PER_CYCLE = 16
RESET_UNDEFINED_CYCLES = 3

# AXI areas clear of the scoreboard's dumps and of the fill staging
AXI_LOOSE = 0x300000
AXI_TRAFFIC_IN = 0x380000
AXI_TRAFFIC_OUT = 0x3C0000
AXI_TRAFFIC_SPAN = 0x4000

LAST_TAG_VALID = 1 << 31
PERF_BUSY_DMA, PERF_BUSY_UNPACK_A, PERF_BUSY_UNPACK_B, PERF_BUSY_MATH, PERF_BUSY_PACK = range(6, 11)
PACK_LIST = 4
DENSE = -1

INPUT_OF_SLOT = {mm.ACC_FP32: mm.IN_BF16, mm.ACC_BF16: mm.IN_BF16, mm.ACC_FP16: mm.IN_FP16,
                 mm.ACC_INT32: mm.IN_INT8}
FORMAT_NAMES = {mm.OUT_FP32: "FP32", mm.OUT_BF16: "BF16", mm.OUT_FP16: "FP16", mm.OUT_E4M3: "E4M3",
                mm.OUT_E5M2: "E5M2", mm.OUT_INT8: "INT8", mm.OUT_INT32: "INT32"}
SLOT_NAMES = {mm.ACC_FP32: "FP32", mm.ACC_BF16: "BF16", mm.ACC_FP16: "FP16", mm.ACC_INT32: "INT32"}

# (accumulator format, input exponent spread) of the four groups of eight blocks in each half
HALF_GROUPS = (
    ((mm.ACC_FP32, 40), (mm.ACC_FP32, 6), (mm.ACC_BF16, 20), (mm.ACC_FP16, 5)),
    ((mm.ACC_INT32, 0), (mm.ACC_FP16, 3), (mm.ACC_BF16, 8), (mm.ACC_FP32, 3)),
)


def case(name):
    return CASES[name]


def make_env(dut, name, **options):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, **options)


async def fill_window(env, start, length):
    """Random bytes over a scratchpad range, so that every later write into it or beside it is checked.

    They are left to the final check, like preloaded bytes.
    """
    data = env.np_rng.integers(0, 256, length, dtype=np.uint8).tobytes()
    env.stage_axi(0x100000, data)
    await env.dma_copy(0x100000, start, length, store=False)
    await env.wait_idle()
    env.model.spad_written[:] = False


# accumulator contents

def fill_jobs(env, half, groups, area, tag):
    """Operand loads and commands of one MATMUL per group, each clearing eight blocks of a half.

    Group g writes blocks 8g to 8g + 7 in its own accumulator format, from operands at area + 0x1000 * g.
    """
    loads, commands = [], []
    for group, (acc_fmt, spread) in enumerate(groups):
        in_fmt = INPUT_OF_SLOT[acc_fmt]
        width = mm.IN_BYTES[in_fmt]
        a_addr = area + 0x1000 * group
        b_addr = a_addr + 0x800
        a_stride, b_stride = 64 * width, align(16 * width)
        a_bits = float_bits(env.np_rng, (16, 64), in_fmt, spread=spread)
        b_bits = float_bits(env.np_rng, (2 * ROWS, 16), in_fmt, spread=spread)
        loads += [(a_addr, matrix_image(a_bits, width, a_stride)), (b_addr, matrix_image(b_bits, width, b_stride))]
        commands += [
            mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=a_stride,
                      slot_stride=16 * width, count=4, k_steps=1, tag=tag),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=b_stride,
                      slot_stride=ROWS * b_stride, count=2, k_steps=1, tag=tag + 1),
            mm.math(op=mm.MATMUL, opnd_fmt=OPND_OF_INPUT[in_fmt], acc_fmt=acc_fmt, clear=1, release_step=1,
                    passes=1, m_count=2, n_count=4, half=half, k_steps=1, acc_base=8 * group, m_stride=4,
                    n_stride=1, b_stride=1, a_stride=1, tag=tag + 2),
        ]
        tag += 3
    return loads, commands


async def fill_accumulator(env, area, halves=(0, 1)):
    """Every block of the given halves, written by math in the formats of HALF_GROUPS."""
    loads, commands = [], []
    for half in halves:
        half_loads, half_commands = fill_jobs(env, half, HALF_GROUPS[half], area + 0x4000 * half, 0x10 + 0x20 * half)
        loads += half_loads
        commands += half_commands
    await env.preload(loads)
    await env.run_stream(commands)
    for half in halves:
        if not env.model.acc_defined[half].all():
            env.fail(f"accumulator half {half} is not fully written by the fill")


def scale_words(rng, columns):
    """INT8 scale words whose results fall both inside and outside -128 to 127."""
    multiplier = rng.integers(-2000, 2000, columns) & 0xFFFF
    shift = rng.integers(16, 37, columns)
    return (multiplier | shift << 16).astype(np.uint32).tobytes()


# pack outputs from the model's slots

def pack_writes(model, command):
    """(granule address, 16 bytes) of every granule a pack writes, in command order, converted by the model."""
    c = command
    width = mm.OUT_BYTES[c.out_fmt]
    scales = None
    if c.out_fmt == mm.OUT_INT8:
        index = (c.scale_addr + np.arange(64 * c.n_count)) % mm.SPAD_BYTES
        scales = np.frombuffer(model.spad[index].tobytes(), dtype="<u4").astype(np.int64)
    writes = []
    for m in range(c.m_count):
        for n in range(c.n_count):
            block = (c.acc_base + m * c.m_stride + n * c.n_stride) % ACC_BLOCKS
            slots = model.acc[c.half, block]
            block_scales = None if scales is None else np.broadcast_to(scales[16 * n:16 * n + 16], slots.shape)
            words, _ = mm.convert_output(slots, c.slot_fmt, c.out_fmt, c.relu, block_scales)
            data = streams.to_bytes(words, width)
            for i in range(model.rows):
                row = data[16 * width * i:16 * width * (i + 1)]
                address = c.spad_addr + (m * model.rows + i) * c.row_stride + 16 * width * n
                for granule in range(width):
                    writes.append(((address + GRANULE * granule) % mm.SPAD_BYTES,
                                   row[GRANULE * granule:GRANULE * (granule + 1)]))
    return writes


def pack_offsets(rows, n_count, out_fmt, row_stride):
    """Granule offsets from spad_addr of every granule a pack writes."""
    width = mm.OUT_BYTES[out_fmt]
    row = np.arange(rows)[:, None] * (row_stride // GRANULE)
    return np.unique((row + np.arange(n_count * width)[None, :]).ravel() % GRANULES)


def repeated_granules(writes):
    """Granules that one pack writes more than once with different values, with every value written."""
    values = {}
    for address, data in writes:
        values.setdefault(address, set()).add(data)
    return {address: found for address, found in values.items() if len(found) > 1}


def granule_runs(addresses, gap=1024):
    runs = []
    for address in sorted(addresses):
        if runs and address - runs[-1][1] < gap:
            runs[-1][1] = address + GRANULE
        else:
            runs.append([address, address + GRANULE])
    return runs


class LooseGranules:
    """Granules the specification leaves open to a set of values, out of the model's comparison.

    Each group may hold up to its limit of granules with a value outside their set.
    """

    def __init__(self, env):
        self.env = env
        self.groups = {}
        self.last = {}

    def add(self, group, limit, address, values, last=None):
        entries, _ = self.groups.setdefault(group, ({}, limit))
        entries[address] = set(values)
        if last is not None:
            self.last[address] = last
        self.env.model.spad_defined[address:address + GRANULE] = False

    def __len__(self):
        return sum(len(entries) for entries, _ in self.groups.values())

    async def check(self, label):
        """Dumps the granules, checks each group against its limit and returns {group: {address: observed}}."""
        env = self.env
        addresses = [address for entries, _ in self.groups.values() for address in entries]
        for start, end in granule_runs(addresses):
            await env.dma_copy(AXI_LOOSE + start, start, end - start, store=True)
        await env.wait_idle()
        image = env.axi.image()
        observed = {}
        for group, (entries, limit) in self.groups.items():
            seen = {address: bytes(image[AXI_LOOSE + address:AXI_LOOSE + address + GRANULE]) for address in entries}
            outside = [address for address in entries if seen[address] not in entries[address]]
            env.log.info("%s, %s: %d granules open to several values, %d outside their set (limit %d)", label, group,
                         len(entries), len(outside), limit)
            ordered = [address for address in entries if address in self.last]
            if ordered:
                env.log.info("%s, %s: %d of %d granules hold the value written last in command order", label, group,
                             sum(seen[address] == self.last[address] for address in ordered), len(ordered))
            if len(outside) > limit:
                for address in outside[:8]:
                    env.log.error("%s, %s: granule %#07x holds %s, allowed %s", label, group, address,
                                  seen[address].hex(), sorted(value.hex() for value in entries[address]))
                env.fail(f"{label}, {group}: {len(outside)} granules hold a value outside their set, limit {limit}")
            observed[group] = seen
        self.groups = {}
        self.last = {}
        return observed


class Placer:
    """Puts areas on scratchpad granules that no earlier area uses, one granule clear of them."""

    def __init__(self, rng):
        self.rng = rng
        self.used = np.zeros(GRANULES, dtype=bool)

    def reserve(self, granules):
        self.used[np.asarray(granules) % GRANULES] = True

    def place(self, offsets, first=None):
        """The byte address of the first free base from first (random by default), or None."""
        blocked = self.used | np.roll(self.used, 1) | np.roll(self.used, -1)
        first = int(self.rng.integers(0, GRANULES)) if first is None else first
        for attempt in range(GRANULES):
            base = (first + attempt) % GRANULES
            if not blocked[(base + offsets) % GRANULES].any():
                self.reserve(base + offsets)
                return base * GRANULE
        return None


def describe(command):
    return (f"tag {command.tag:#04x} half {command.half} {SLOT_NAMES[command.slot_fmt]} to "
            f"{FORMAT_NAMES[command.out_fmt]}{' relu' if command.relu else ''}, {command.m_count} x "
            f"{command.n_count} blocks, spad {command.spad_addr:#07x} row stride {command.row_stride:#x}")


def loosen_repeats(env, loose, command):
    """Granules a pack writes more than once with different values may end as any of them."""
    writes = pack_writes(env.model, command)
    last = dict(writes)
    repeats = repeated_granules(writes)
    for address, values in repeats.items():
        loose.add(f"rows of tag {command.tag:#04x}", 0, address, values, last=last[address])
    return len(repeats)


# long packs at clashing row strides

# (slot_fmt, out_fmt, relu, n_count, row_stride); 512 is the bank period, a stride below the row width
# overlaps rows and 0 repeats one row
STRIDE_PLAN = (
    (mm.ACC_FP32, mm.OUT_FP32, 0, 2, 512),
    (mm.ACC_FP32, mm.OUT_FP32, 1, 4, DENSE),
    (mm.ACC_FP32, mm.OUT_BF16, 1, 4, 0x1010),
    (mm.ACC_FP32, mm.OUT_FP16, 0, 3, 32),
    (mm.ACC_FP32, mm.OUT_E4M3, 1, 4, 0),
    (mm.ACC_FP32, mm.OUT_E5M2, 0, 1, 1024),
    (mm.ACC_BF16, mm.OUT_BF16, 0, 2, 0x230),
    (mm.ACC_BF16, mm.OUT_FP32, 1, 8, 512),
    (mm.ACC_BF16, mm.OUT_FP16, 0, 4, 64),
    (mm.ACC_BF16, mm.OUT_E4M3, 0, 2, 0x800),
    (mm.ACC_BF16, mm.OUT_E5M2, 1, 4, DENSE),
    (mm.ACC_FP16, mm.OUT_FP16, 1, 4, 0x210),
    (mm.ACC_FP16, mm.OUT_FP32, 0, 2, 0x800),
    (mm.ACC_FP16, mm.OUT_BF16, 0, 1, 16),
    (mm.ACC_FP16, mm.OUT_E4M3, 1, 4, 512),
    (mm.ACC_FP16, mm.OUT_E5M2, 0, 3, 0),
    (mm.ACC_INT32, mm.OUT_INT32, 0, 4, 0x410),
    (mm.ACC_INT32, mm.OUT_FP32, 1, 1, 48),
    (mm.ACC_INT32, mm.OUT_INT8, 0, 4, 512),
    (mm.ACC_INT32, mm.OUT_INT8, 1, 3, 0x1F0),
)
# the dense BF16 to E5M2 pack is placed across the end of the scratchpad
WRAPPING = 10


@cocotb.test()
async def pack_strides(dut):
    """Long packs of every slot and output format at row strides that put the packer's own granules in one bank."""
    name = "pack_strides"
    env = make_env(dut, name, backpressure=0)
    rng = env.np_rng
    rows = case(name)["output_rows"]
    await env.start()
    await fill_window(env, 0, mm.SPAD_BYTES)
    await fill_accumulator(env, 0x70000)

    # rounds of packs on distinct granules, first fit, the wrapping pack and then the widest spans first
    plan = []
    for index, (slot_fmt, out_fmt, relu, n_count, row_stride) in enumerate(STRIDE_PLAN):
        width = mm.OUT_BYTES[out_fmt]
        row_stride = 16 * n_count * width if row_stride == DENSE else row_stride
        span = (rows - 1) * row_stride + 16 * n_count * width
        plan.append((index, slot_fmt, out_fmt, relu, n_count, row_stride, span))
    plan.sort(key=lambda entry: (entry[0] != WRAPPING, -entry[6]))
    rounds = []
    for index, slot_fmt, out_fmt, relu, n_count, row_stride, span in plan:
        offsets = pack_offsets(rows, n_count, out_fmt, row_stride)
        first = GRANULES - span // (2 * GRANULE) if index == WRAPPING else None
        for placer, packs in rounds + [(None, None)]:
            if placer is None:
                placer, packs = Placer(rng), []
                rounds.append((placer, packs))
            scale_addr = placer.place(np.arange(4 * n_count)) if out_fmt == mm.OUT_INT8 else 0
            address = None if scale_addr is None else placer.place(offsets, first=first)
            if address is None:
                continue
            if index == WRAPPING and address + span <= mm.SPAD_BYTES:
                env.fail(f"the wrapping pack at {address:#07x} ends inside the scratchpad")
            packs.append(mm.pack(half=index % 2, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu,
                                 acc_base=int(rng.integers(0, ACC_BLOCKS)), m_count=rows // ROWS, n_count=n_count,
                                 m_stride=int(rng.integers(0, 16)) * 2 + 1, n_stride=int(rng.integers(1, 4)),
                                 spad_addr=address, row_stride=row_stride, scale_addr=scale_addr, tag=index))
            break

    overlapped = 0
    for number, (_, packs) in enumerate(rounds):
        label = f"{name}_round{number}"
        await env.preload([(command.scale_addr, scale_words(rng, 16 * command.n_count))
                           for command in packs if command.out_fmt == mm.OUT_INT8])
        perf = await run_with_perf(env, packs)
        env.log.info("%s, %d packs: pack busy %d cycles, scratchpad conflict %d cycles", label, len(packs),
                     perf[PERF_BUSY_PACK], perf[env_module.PERF_CONFLICT])
        loose = LooseGranules(env)
        for command in packs:
            repeats = loosen_repeats(env, loose, command)
            overlapped += repeats
            env.log.info("%s: %d granules written with several values", describe(command), repeats)
        await loose.check(label)
        await env.check(label)
    if not overlapped:
        env.fail("no pack writes one granule with several values, the plan misses overlapping rows")
    await env.check(name, final=True)
    env.finish()


async def run_with_perf(env, commands):
    """Pushes commands with run clear, clears PERF, sets run and returns PERF at idle."""
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("PERF_CLEAR"), 1)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    return await env.perf()


# every requester on the packer's banks

# (slot_fmt, out_fmt, relu, n_count, row_stride) of one round
CONTENTION_PLAN = (
    (mm.ACC_FP32, mm.OUT_FP32, 0, 2, 512),
    (mm.ACC_BF16, mm.OUT_BF16, 1, 4, 0x210),
    (mm.ACC_INT32, mm.OUT_INT8, 0, 4, 1024),
    (mm.ACC_FP16, mm.OUT_E5M2, 1, 4, 512),
    (mm.ACC_FP32, mm.OUT_E4M3, 0, 1, 512),
    (mm.ACC_BF16, mm.OUT_FP32, 1, 8, 512),
)
SPAD_PACK, SPAD_LOAD, SPAD_STORE, SPAD_UNPACK_A, SPAD_UNPACK_B, SPAD_SCALES = (
    0x00000, 0x10000, 0x18000, 0x20000, 0x28000, 0x2E000)
DMA_ROW_BYTES = 128


@cocotb.test()
async def pack_contention(dut):
    """Packs beside DMA loads and stores and both unpackers on the same banks, with every AXI channel stalling."""
    name = "pack_contention"
    setting = case(name)
    env = make_env(dut, name, backpressure=0)
    rng = env.np_rng
    rows, k_steps = setting["output_rows"], setting["k_steps"]
    await env.start()
    await fill_window(env, 0, SPAD_SCALES + BANK_PERIOD)
    await fill_accumulator(env, 0x40000, halves=(0,))

    # unpack sources of ordinary BF16 values, rows 512 bytes apart, one period more for the bank offset
    a_bytes = (k_steps * 16 + 1) * BANK_PERIOD
    b_bytes = (k_steps * ROWS + 1) * BANK_PERIOD
    await env.preload([
        (SPAD_UNPACK_A, streams.to_bytes(float_bits(rng, (a_bytes // 2,), mm.IN_BF16, spread=6), 2)),
        (SPAD_UNPACK_B, streams.to_bytes(float_bits(rng, (b_bytes // 2,), mm.IN_BF16, spread=6), 2))])

    for number, (slot_fmt, out_fmt, relu, n_count, row_stride) in enumerate(CONTENTION_PLAN):
        # every requester on the banks from eight banks up per round
        offset = GRANULE * 8 * (number % 4)
        stalls = [float(p) for p in rng.choice(setting["stalls"], 5)]
        scale_addr = SPAD_SCALES + offset
        if out_fmt == mm.OUT_INT8:
            await env.preload([(scale_addr, scale_words(rng, 16 * n_count))])
        env.stage_axi(AXI_TRAFFIC_IN + AXI_TRAFFIC_SPAN * number,
                      rng.integers(0, 256, rows * DMA_ROW_BYTES, dtype=np.uint8).tobytes())
        tag = 0x20 * number
        pack = mm.pack(half=0, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, acc_base=int(rng.integers(0, 32)),
                       m_count=rows // ROWS, n_count=n_count, m_stride=int(rng.integers(0, 16)) * 2 + 1, n_stride=1,
                       spad_addr=SPAD_PACK + offset, row_stride=row_stride, scale_addr=scale_addr, tag=tag)
        commands = [
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=SPAD_UNPACK_A + offset,
                      row_stride=BANK_PERIOD, slot_stride=32, step_stride=16 * BANK_PERIOD, count=4, k_steps=k_steps,
                      tag=tag + 1),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=SPAD_UNPACK_B + offset,
                      row_stride=BANK_PERIOD, slot_stride=32, step_stride=ROWS * BANK_PERIOD, count=8,
                      k_steps=k_steps, tag=tag + 2),
            mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                    m_count=8, n_count=4, half=1, k_steps=k_steps, acc_base=0, m_stride=4, n_stride=1, b_stride=1,
                    a_stride=1, tag=tag + 3),
            mm.dma(dir_store=0, axi_addr=AXI_TRAFFIC_IN + AXI_TRAFFIC_SPAN * number, spad_addr=SPAD_LOAD + offset,
                   row_bytes=DMA_ROW_BYTES, rows=rows, axi_stride=DMA_ROW_BYTES, spad_stride=BANK_PERIOD, tag=tag + 4),
            mm.dma(dir_store=1, axi_addr=AXI_TRAFFIC_OUT + AXI_TRAFFIC_SPAN * number, spad_addr=SPAD_STORE + offset,
                   row_bytes=DMA_ROW_BYTES, rows=rows, axi_stride=DMA_ROW_BYTES, spad_stride=BANK_PERIOD, tag=tag + 5),
            pack,
        ]
        env.axi.set_stalls(env.rng, stalls)
        perf = await run_with_perf(env, commands)
        env.axi.set_stalls(env.rng, [0] * 5)
        env.log.info("round %d, %s, AXI stalls %s: pack busy %d, DMA busy %d, unpack busy %d and %d, math busy %d, "
                     "scratchpad conflict %d cycles", number, describe(pack), stalls, perf[PERF_BUSY_PACK],
                     perf[PERF_BUSY_DMA], perf[PERF_BUSY_UNPACK_A], perf[PERF_BUSY_UNPACK_B], perf[PERF_BUSY_MATH],
                     perf[env_module.PERF_CONFLICT])
        if perf[env_module.PERF_CONFLICT] == 0:
            env.fail(f"round {number}: no scratchpad conflict counted, the requesters never met in a bank")
        loose = LooseGranules(env)
        if loosen_repeats(env, loose, pack):
            await loose.check(f"{name}_round{number}")
        await env.check(f"{name}_round{number}")
    await env.check(name, final=True)
    env.finish()


# command boundaries with the write queue full

SEM_MATH = (0, 1)
SEM_PACKED = 2
SEM_STORED = (3, 4)
SEM_PACK_ORDER = 5
BOUNDARY_AREA = 0x10000
OPERAND_AREA = 0x70000

# (half, acc_fmt of the math before it or None, slot_fmt, out_fmt, relu, n_count, row_stride)
BOUNDARY_PLAN = (
    (0, mm.ACC_FP32, mm.ACC_FP32, mm.OUT_FP32, 0, 4, 512),
    (1, mm.ACC_BF16, mm.ACC_BF16, mm.OUT_FP32, 0, 4, 512),
    (0, mm.ACC_FP32, mm.ACC_FP32, mm.OUT_E4M3, 1, 1, 1024),
    (1, mm.ACC_FP16, mm.ACC_FP16, mm.OUT_E5M2, 0, 1, 512),
    (0, mm.ACC_INT32, mm.ACC_INT32, mm.OUT_INT8, 0, 4, 512),
    (0, None, mm.ACC_INT32, mm.OUT_INT8, 1, 4, 512),
    (0, None, mm.ACC_INT32, mm.OUT_FP32, 0, 1, 512),
)
# rows of the DMA store and load after each pack, walking down from the pack's last row
BOUNDARY_DMA_ROWS = 2


class PackTrace:
    """Cycles in which mxu_cover sees a pack start, and the cycles without a busy pack before each."""

    def __init__(self, env):
        self.env = env
        self.starts = []
        self.idle = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        cover = self.env.dut.u_top.u_cover
        idle = 0
        while True:
            await RisingEdge(self.env.dut.clk)
            if int(cover.eng_cmd_start_i.value) >> mm.ENG_PACK & 1:
                self.starts.append(self.env.cycle)
                self.idle.append(idle)
                idle = 0
            elif not int(cover.eng_busy_i.value) >> mm.ENG_PACK & 1:
                idle += 1


@cocotb.test()
async def pack_boundaries(dut):
    """Back-to-back packs on alternating and on one accumulator half, ordered against math, DMA and each other
    by semaphores, each starting behind a full write queue in the same banks."""
    name = "pack_boundaries"
    setting = case(name)
    env = make_env(dut, name, backpressure=0)
    rng = env.np_rng
    rows = case(name)["output_rows"]
    await env.start()
    await fill_window(env, BOUNDARY_AREA, OPERAND_AREA - BOUNDARY_AREA)

    # math of each job writes every block of its half
    loads, unpack_math = [], []
    for job, (half, acc_fmt, *_) in enumerate(BOUNDARY_PLAN):
        if acc_fmt is None:
            continue
        in_fmt = INPUT_OF_SLOT[acc_fmt]
        width = mm.IN_BYTES[in_fmt]
        a_addr = OPERAND_AREA + 0x1000 * job
        b_addr = a_addr + 0x800
        a_stride, b_stride = 64 * width, align(16 * width)
        spread = {mm.ACC_FP16: 4, mm.ACC_INT32: 0}.get(acc_fmt, 12)
        loads += [(a_addr, matrix_image(float_bits(rng, (16, 64), in_fmt, spread=spread), width, a_stride)),
                  (b_addr, matrix_image(float_bits(rng, (8 * ROWS, 16), in_fmt, spread=spread), width, b_stride))]
        unpack_math.append((
            mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=a_stride,
                      slot_stride=16 * width, count=4, k_steps=1, tag=0x80 + job),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=b_stride,
                      slot_stride=ROWS * b_stride, count=8, k_steps=1, tag=0x90 + job),
            job, half, in_fmt, acc_fmt))
    await env.preload(loads)

    # pack areas in the same banks, the last pack over the second half of the one before
    areas = [BOUNDARY_AREA + 0x10000 * min(job, 5) for job in range(len(BOUNDARY_PLAN))]
    areas[6] += rows // 2 * BOUNDARY_PLAN[5][6]
    # the second table in the banks of the first pack's writes
    scale_areas = {4: 0x7E000, 5: 0x7E200}
    await env.preload([(address, scale_words(rng, 64)) for address in scale_areas.values()])

    unpack_a, unpack_b, maths, packs, dma = [], [], [], [], []
    for a, b, job, half, in_fmt, acc_fmt in unpack_math:
        unpack_a.append(a)
        unpack_b.append(b)
        head = {"post_en": 1, "post_sem": SEM_MATH[half]}
        # math waits until the store after the last pack of its half is done
        if job >= 2:
            head.update(wait_en=1, wait_sem=SEM_STORED[half])
        maths.append(mm.math(op=mm.MATMUL, opnd_fmt=OPND_OF_INPUT[in_fmt], acc_fmt=acc_fmt, clear=1,
                             release_step=1, passes=1, m_count=8, n_count=4, half=half, k_steps=1, acc_base=0,
                             m_stride=4, n_stride=1, b_stride=1, a_stride=1, tag=0xA0 + job, **head))
    for job, (half, acc_fmt, slot_fmt, out_fmt, relu, n_count, row_stride) in enumerate(BOUNDARY_PLAN):
        head = {}
        if acc_fmt is not None:
            head.update(wait_en=1, wait_sem=SEM_MATH[half])
        if job == 5:
            head.update(post_en=1, post_sem=SEM_PACK_ORDER)
        elif job == 6:
            head.update(wait_en=1, wait_sem=SEM_PACK_ORDER)
        if job in (0, 1, 2, 3, 6):
            head.update(post_en=1, post_sem=SEM_PACKED)
        packs.append(mm.pack(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu,
                             acc_base=int(rng.integers(0, 32)), m_count=rows // ROWS, n_count=n_count,
                             m_stride=int(rng.integers(0, 16)) * 2 + 1, n_stride=1, spad_addr=areas[job],
                             row_stride=row_stride, scale_addr=scale_areas.get(job, 0), tag=0xC0 + job, **head))

        # after the pack's post, a store of its last rows and a load over the rows before them, both starting
        # at the rows the pack writes last, with a scratchpad stride that wraps downwards
        if job in (0, 1, 2, 3, 6):
            row_bytes = 16 * n_count * mm.OUT_BYTES[out_fmt]
            last = areas[job] + (rows - 1) * row_stride
            downwards = mm.SPAD_BYTES - row_stride
            head = {"wait_en": 1, "wait_sem": SEM_PACKED}
            if job < 3:
                head.update(post_en=1, post_sem=SEM_STORED[half])
            dma.append(mm.dma(dir_store=1, axi_addr=AXI_TRAFFIC_OUT + 0x1000 * job, spad_addr=last,
                              row_bytes=row_bytes, rows=BOUNDARY_DMA_ROWS, axi_stride=row_bytes,
                              spad_stride=downwards, tag=0xD0 + job, **head))
            if job != 6:
                source = AXI_TRAFFIC_IN + 0x1000 * job
                env.stage_axi(source, rng.integers(0, 256, BOUNDARY_DMA_ROWS * row_bytes, dtype=np.uint8).tobytes())
                dma.append(mm.dma(dir_store=0, axi_addr=source, spad_addr=last - BOUNDARY_DMA_ROWS * row_stride,
                                  row_bytes=row_bytes, rows=BOUNDARY_DMA_ROWS, axi_stride=row_bytes,
                                  spad_stride=downwards, tag=0xE0 + job))

    env.axi.set_stalls(env.rng, [setting["stall"]] * 5)
    trace = PackTrace(env)
    perf = await run_with_perf(env, unpack_a + unpack_b + maths + packs + dma)
    trace.task.cancel()
    env.axi.set_stalls(env.rng, [0] * 5)
    env.log.info("pack starts at cycles %s, idle cycles of pack before each start %s", trace.starts, trace.idle)
    env.log.info("%d packs back to back: pack busy %d, math busy %d, DMA busy %d, scratchpad conflict %d cycles",
                 len(packs), perf[PERF_BUSY_PACK], perf[PERF_BUSY_MATH], perf[PERF_BUSY_DMA],
                 perf[env_module.PERF_CONFLICT])
    for command in packs:
        env.log.info("%s", describe(command))
    for index in range(8):
        value = await env.read(reg("SEM", index))
        if value & 0xF != env.model.sem_value[index]:
            env.fail(f"SEM[{index}] {value:#x} at the end, expected value {env.model.sem_value[index]}")
    last_pack = await env.read(reg("LAST_TAG", PACK_LIST))
    if last_pack != LAST_TAG_VALID | packs[-1].tag:
        env.fail(f"LAST_TAG[{PACK_LIST}] {last_pack:#x}, expected tag {packs[-1].tag:#x}")
    await env.check(name, final=True)
    env.finish()


# reset with the write queue full

RESET_PLAN = (
    (mm.ACC_FP32, mm.OUT_E4M3, 0, 4, 512),
    (mm.ACC_FP32, mm.OUT_FP32, 1, 2, 1024),
)
RESET_MEASURE, RESET_CUT, RESET_AFTER = 0x00000, 0x10000, 0x20000
RESET_STORE, RESET_UNPACK_A, RESET_UNPACK_B = 0x30000, 0x40000, 0x50000


async def first_cycle_setup(env, released):
    """Whether PSEL is high in the first cycle after rst_n rises."""
    await FallingEdge(env.dut.clk)
    return env.cycle == released + 1 and str(env.dut.s_apb_psel.value) == "1"


@cocotb.test()
async def pack_reset(dut):
    """rst_n in the middle of a long pack whose writes wait on its banks, then a pack pushed from the first cycle
    after the reset."""
    name = "pack_reset"
    setting = case(name)
    env = make_env(dut, name, backpressure=0)
    rng = env.np_rng
    rows, k_steps = setting["output_rows"], setting["k_steps"]
    await env.start()
    await fill_window(env, 0, RESET_UNPACK_B + (k_steps * ROWS + 1) * BANK_PERIOD)
    await fill_accumulator(env, 0x60000)
    await env.preload([
        (RESET_UNPACK_A, streams.to_bytes(float_bits(rng, (k_steps * 16 * BANK_PERIOD // 2,), mm.IN_BF16), 2)),
        (RESET_UNPACK_B, streams.to_bytes(float_bits(rng, (k_steps * ROWS * BANK_PERIOD // 2,), mm.IN_BF16), 2))])

    def traffic(tag, number):
        """Reads of unpackers A and B and a DMA store on the pack's banks, and math on half 1."""
        return [
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=RESET_UNPACK_A, row_stride=BANK_PERIOD,
                      slot_stride=32, step_stride=16 * BANK_PERIOD, count=4, k_steps=k_steps, tag=tag),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=RESET_UNPACK_B, row_stride=BANK_PERIOD,
                      slot_stride=32, step_stride=ROWS * BANK_PERIOD, count=8, k_steps=k_steps, tag=tag + 1),
            mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                    m_count=8, n_count=4, half=1, k_steps=k_steps, acc_base=0, m_stride=4, n_stride=1, b_stride=1,
                    a_stride=1, tag=tag + 2),
            mm.dma(dir_store=1, axi_addr=AXI_TRAFFIC_OUT + AXI_TRAFFIC_SPAN * number, spad_addr=RESET_STORE,
                   row_bytes=DMA_ROW_BYTES, rows=rows, axi_stride=DMA_ROW_BYTES, spad_stride=BANK_PERIOD, tag=tag + 3),
        ]

    async def start(commands):
        await env.write_ok(reg("CTRL"), 0)
        await env.push_all(commands)
        await env.write_ok(reg("PERF_CLEAR"), 1)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        return env.cycle

    for number, (slot_fmt, out_fmt, relu, n_count, row_stride) in enumerate(RESET_PLAN):
        label = f"{name}_phase{number}"

        def pack(spad_addr, tag):
            return mm.pack(half=0, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, acc_base=3, m_count=rows // ROWS,
                           n_count=n_count, m_stride=5, n_stride=1, spad_addr=spad_addr, row_stride=row_stride,
                           tag=tag)

        # the pack's time with the same traffic, uncut
        base = 0x40 * number
        measured = pack(RESET_MEASURE, base + 0x10)
        env.axi.set_stalls(env.rng, [setting["stall"]] * 5)
        started = await start(traffic(base, 2 * number) + [measured])
        duration = None
        while env.cycle - started < 50_000:
            if await env.read(reg("LAST_TAG", PACK_LIST)) == LAST_TAG_VALID | measured.tag:
                duration = env.cycle - started
                break
        if duration is None:
            raise CheckFailure(f"{label}: the uncut pack did not complete")
        await env.wait_idle()
        env.axi.set_stalls(env.rng, [0] * 5)
        await env.check(f"{label}_uncut")

        # the same traffic, cut by rst_n
        model = env.model
        kept = {key: getattr(model, key).copy() for key in ("spad", "spad_defined", "acc", "acc_defined",
                                                             "acc_written", "axi", "axi_defined")}
        cut = pack(RESET_CUT, base + 0x20)
        new = dict(pack_writes(model, cut))
        if len(new) != len(pack_writes(model, cut)):
            raise CheckFailure(f"{label}: the cut pack writes a granule twice, the case needs distinct granules")
        old = {address: bytes(kept["spad"][address:address + GRANULE]) for address in new}
        env.axi.set_stalls(env.rng, [setting["stall"]] * 5)
        started = await start(traffic(base + 4, 2 * number + 1) + [cut])
        reset_at = int(setting["reset_at"][number] * duration)
        await ClockCycles(dut.clk, max(0, reset_at - (env.cycle - started)))
        last = await env.read(reg("LAST_TAG", PACK_LIST))
        conflicts = await env.read(reg("PERF", env_module.PERF_CONFLICT))
        if last == LAST_TAG_VALID | cut.tag:
            env.fail(f"{label}: the pack completed before the reset")
        if conflicts == 0:
            env.fail(f"{label}: no scratchpad conflict before the reset")
        env.log.info("%s: rst_n asserted %d cycles after run (uncut pack %d cycles), %d conflict cycles", label,
                     env.cycle - started, duration, conflicts)

        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        env.axi.set_reset(True)
        for _ in range(setting["reset_cycles"]):
            await FallingEdge(dut.clk)
            env._check_reset_outputs()
        dut.rst_n.value = 1
        env.axi.set_reset(False)
        env.axi.set_stalls(env.rng, [0] * 5)
        released = env.cycle
        model.reset()
        for key, value in kept.items():
            getattr(model, key)[:] = value
        model.spad_written[:] = False
        env.sticky_host = 0
        env.acc_dumped = [None, None]
        # math on half 1 and the store were cut as well
        model.acc_defined[1] = False
        store = AXI_TRAFFIC_OUT + AXI_TRAFFIC_SPAN * (2 * number + 1)
        model.axi_defined[store:store + rows * DMA_ROW_BYTES] = False
        loose = LooseGranules(env)
        limit = RESET_UNDEFINED_CYCLES * PACK_GRANULES_PER_CYCLE
        for address in new:
            loose.add("cut pack", limit, address, (old[address], new[address]))

        # the next pack from the first cycle after rst_n rises
        setup = cocotb.start_soon(first_cycle_setup(env, released))
        after = pack(RESET_AFTER, base + 0x30)
        await env.push(after)
        if not await setup:
            env.fail(f"{label}: the push after the reset did not start in the first cycle after rst_n rose")
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await env.wait_idle()

        observed = (await loose.check(label))["cut pack"]
        counts = {"old": 0, "new": 0, "other": 0}
        for address, value in observed.items():
            if old[address] == new[address]:
                continue
            counts["old" if value == old[address] else "new" if value == new[address] else "other"] += 1
        env.log.info("%s: cut pack granules %s", label, counts)
        if not counts["old"] or not counts["new"]:
            env.fail(f"{label}: the reset did not fall inside the pack's writes ({counts})")
        await env.check(label)

        # known bytes again where the cut left some open
        await env.preload([(RESET_CUT, rng.integers(0, 256, rows * row_stride, dtype=np.uint8).tobytes())])
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_pack_stress(testcase):
    run_top_level("test_pack_stress", testcase, CASES[testcase]["seed"], ROWS)


def test_pack_strides():
    run_pack_stress("pack_strides")


def test_pack_contention():
    run_pack_stress("pack_contention")


def test_pack_boundaries():
    run_pack_stress("pack_boundaries")


def test_pack_reset():
    run_pack_stress("pack_reset")

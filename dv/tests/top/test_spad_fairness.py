import json
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, MxuEnv, ReadGate, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "spad_fairness.json").read_text())
ROWS = streams.ROWS

# scratchpad banks and rates of the Interface chapter
GRANULE = 16
BANKS = 32
BANK_PERIOD = GRANULE * BANKS
GRANT_CYCLES = 4
DMA_TURN_CYCLES = 1
BEAT_BYTES = 32
FP8_ROWS_PER_CYCLE = 4
COMMAND_BITS = 32 * mm.CMD_WORDS

PERF_BUSY_UNPACK_A = 7
IRQ_DONE_DMA = 1
IRQ_ALL = 0x1FF
SEM_SHORT = 0

# scratchpad areas
# the unpack rows, the short DMA rows and the pack rows lie in bank 0 (and bank 1), the long DMA rows in
# banks 4 and 5, and the operands of the accumulator fill are dense
SPAD_A = 0x00000
SPAD_B = 0x08000
SPAD_SHORT = 0x10000
SPAD_PACK = 0x20000
SPAD_LONG = 0x30040
SPAD_FILL = 0x60000
SHORT_AREA_END = SPAD_PACK

# AXI areas clear of the scoreboard's dumps and of the staging of preloads
AXI_LONG_IN = 0x300000
AXI_SHORT_IN = 0x340000
AXI_LONG_OUT = 0x380000
AXI_SHORT_OUT = 0x3C0000
AXI_RUN_SPAN = 0x4000


def case(name):
    return CASES[name]


def high(signal):
    return str(signal.value) == "1"


class Trace:
    """Port handshakes, DMA starts and the last busy cycle of each engine, cleared for every run."""

    def __init__(self, env):
        self.env = env
        self.phase()
        cocotb.start_soon(self._run())

    def phase(self):
        self.dma_starts = {}
        self.r_beats = []
        self.w_beats = []
        self.b_responses = []
        self.irq_rises = []
        self.last_busy = {}

    async def _run(self):
        dut = self.env.dut
        cover = dut.u_top.u_cover
        irq = False
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready):
                self.r_beats.append(cycle)
            if high(dut.m_axi_wvalid) and high(dut.m_axi_wready):
                self.w_beats.append(cycle)
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self.b_responses.append(cycle)
            now = high(dut.irq)
            if now and not irq:
                self.irq_rises.append(cycle)
            irq = now
            if int(cover.eng_cmd_start_i.value) >> mm.ENG_DMA & 1:
                entry = int(cover.eng_cmd_i.value) >> (COMMAND_BITS * mm.ENG_DMA) & ((1 << COMMAND_BITS) - 1)
                self.dma_starts[mm.Command(entry).tag] = cycle
            busy = int(cover.eng_busy_i.value)
            for engine in range(len(mm.ENGINE_NAMES)):
                if busy >> engine & 1:
                    self.last_busy[engine] = cycle


# dma fairness

class Layout:
    """Commands of one run: unpackers A and B, math and packs on bank 0, a long DMA transfer on banks 4 and 5
    and a short one of the other direction on banks 0 and 1."""

    def __init__(self, setting):
        self.short_rows = setting["short_rows"]
        self.long_rows = setting["long_rows"]
        self.k_steps = setting["k_steps"]
        self.packs = setting["packs"]
        # sixteen INT8 rows per step on either unpacker, each one granule in bank 0
        self.b_count = min(mm.P["B_BLOCKS"], 16 // ROWS)
        self.pack_blocks = max(1, 64 // ROWS)
        self.long_spad = setting.get("long_spad", SPAD_LONG)

    def short_spad(self, number):
        address = SPAD_SHORT + number * self.short_rows * BANK_PERIOD
        if address + self.short_rows * BANK_PERIOD > SHORT_AREA_END:
            raise CheckFailure(f"run {number} does not fit the short transfer area")
        return address

    def traffic(self, tag):
        return [
            mm.unpack(unit_b=0, in_fmt=mm.IN_INT8, release_step=1, spad_addr=SPAD_A, row_stride=BANK_PERIOD,
                      slot_stride=16 * BANK_PERIOD, step_stride=0, count=1, k_steps=self.k_steps, tag=tag),
            mm.unpack(unit_b=1, in_fmt=mm.IN_INT8, release_step=1, spad_addr=SPAD_B, row_stride=BANK_PERIOD,
                      slot_stride=ROWS * BANK_PERIOD, step_stride=0, count=self.b_count, k_steps=self.k_steps,
                      tag=tag + 1),
            mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, clear=1, release_step=1, passes=1,
                    m_count=self.b_count, n_count=1, half=0, k_steps=self.k_steps, acc_base=0, m_stride=1,
                    b_stride=1, tag=tag + 2),
        ] + [
            mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, acc_base=0, m_count=self.pack_blocks,
                    n_count=1, m_stride=1, spad_addr=SPAD_PACK, row_stride=BANK_PERIOD, tag=tag + 3 + index)
            for index in range(self.packs)
        ]

    def long_dma(self, store, number, tag):
        axi = (AXI_LONG_OUT if store else AXI_LONG_IN) + number * AXI_RUN_SPAN
        return mm.dma(dir_store=int(store), axi_addr=axi, spad_addr=self.long_spad, row_bytes=BEAT_BYTES,
                      rows=self.long_rows, axi_stride=BEAT_BYTES, spad_stride=BANK_PERIOD, tag=tag)

    def short_dma(self, store, number, tag):
        axi = (AXI_SHORT_OUT if store else AXI_SHORT_IN) + number * AXI_RUN_SPAN
        # the store waits for the host's post, the load reports its completion on irq_o
        head = {"wait_en": 1, "wait_sem": SEM_SHORT} if store else {"irq": 1}
        return mm.dma(dir_store=int(store), axi_addr=axi, spad_addr=self.short_spad(number), row_bytes=BEAT_BYTES,
                      rows=self.short_rows, axi_stride=BEAT_BYTES, spad_stride=BANK_PERIOD, tag=tag, **head)


async def prepare(env, layout, runs):
    """INT8 unpack rows, the short store rows of every run and the long store rows, and with packs the
    accumulator half they read."""
    rng = env.np_rng
    loads = [
        (SPAD_A, rng.integers(0, 256, 16 * BANK_PERIOD, dtype=np.uint8).tobytes()),
        (SPAD_B, rng.integers(0, 256, 16 * BANK_PERIOD, dtype=np.uint8).tobytes()),
        (SPAD_SHORT, rng.integers(0, 256, runs * layout.short_rows * BANK_PERIOD, dtype=np.uint8).tobytes()),
        (layout.long_spad, rng.integers(0, 256, layout.long_rows * BANK_PERIOD, dtype=np.uint8).tobytes()),
    ]
    fill = None
    if layout.packs:
        fill = Gemm(8 * ROWS, 64, 16, a_addr=SPAD_FILL, b_addr=SPAD_FILL + 0x1000, half=1, acc_base=0,
                    tags=[0xF0, 0xF1, 0xF2, 0xF3])
        loads += [(fill.a_addr, fill.a_image(float_bits(rng, (16, 64), mm.IN_BF16, spread=6))),
                  (fill.b_addr, fill.b_image(float_bits(rng, (8 * ROWS, 16), mm.IN_BF16, spread=6)))]
    await env.preload(loads)
    if fill is not None:
        await env.run_stream([fill.unpack_a(), fill.unpack_b(), fill.math()])
        blocks = fill.blocks()
        if not env.model.acc_defined[1, blocks].all() or not set(range(layout.pack_blocks)) <= set(blocks):
            raise CheckFailure("the fill leaves accumulator blocks that pack reads undefined")


async def until(env, done, limit, what):
    """Waits until done() or limit cycles; a transfer that never ends is reported and not waited for."""
    start = env.cycle
    while not done():
        if env.cycle - start > limit:
            env.fail(f"{what} not seen {limit} cycles after it was due")
            return False
        await RisingEdge(env.dut.clk)
    return True


async def fairness_run(env, trace, gate, layout, setting, number, store, shift, traffic):
    """One run; returns (cycles of the short transfer, parity of its arrival) or None if it hung.

    store selects a short store beside a long load, else a short load beside a long store. The short store
    starts when the host posts its semaphore, lead + shift cycles after run is set. The short load's R beats
    are held until then. Its cycles run from its start to its last B response, or from the short load's first
    R beat to irq_o.
    """
    tag = 0x10 * number
    short = layout.short_dma(store, number, tag + 0xA)
    long_dma = layout.long_dma(not store, number, tag + 0xB)
    commands = layout.traffic(tag) if traffic else []
    if traffic:
        commands += [long_dma, short] if store else [short, long_dma]
        if store:
            env.stage_axi(AXI_LONG_IN + number * AXI_RUN_SPAN,
                          env.np_rng.integers(0, 256, layout.long_rows * BEAT_BYTES, dtype=np.uint8).tobytes())
    else:
        commands.append(short)
    if not store:
        env.stage_axi(AXI_SHORT_IN + number * AXI_RUN_SPAN,
                      env.np_rng.integers(0, 256, layout.short_rows * BEAT_BYTES, dtype=np.uint8).tobytes())

    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_DMA)
    await env.write_ok(reg("IRQ_STATUS"), IRQ_ALL)
    await env.write_ok(reg("PERF_CLEAR"), 1)
    gate.closed = not store
    # every run sets run on an even cycle, so that the shifts give the same parities in every run
    while env.cycle % 2:
        await RisingEdge(env.dut.clk)
    trace.phase()
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(env.dut.clk, setting["lead"] + shift)
    if store:
        await env.write_ok(reg("SEM_POST"), SEM_SHORT)
        env.model.sem_post(SEM_SHORT)
    else:
        gate.closed = False

    limit = 20 * setting["long_rows"] + 5000
    if store:
        seen = await until(env, lambda: len(trace.b_responses) >= layout.short_rows, limit,
                           f"run {number}: the last B response of the short store")
        begin = trace.dma_starts.get(short.tag)
        end = trace.b_responses[layout.short_rows - 1] if seen else None
    else:
        seen = await until(env, lambda: trace.irq_rises, limit, f"run {number}: irq_o after the short load")
        begin = trace.r_beats[0] if trace.r_beats else None
        end = trace.irq_rises[0] if seen else None
    await env.wait_idle(limit=limit)
    perf = await env.perf()
    await env.write_ok(reg("IRQ_ENABLE"), 0)
    await env.write_ok(reg("IRQ_STATUS"), IRQ_ALL)
    if begin is None or end is None:
        env.fail(f"run {number}: the short {'store' if store else 'load'} did not start or complete")
        return None

    # the other requesters must still be at work when the short transfer ends
    if traffic:
        engines = [mm.ENG_UNPACK_A, mm.ENG_UNPACK_B] + ([mm.ENG_PACK] if layout.packs else [])
        for engine in engines:
            if trace.last_busy.get(engine, 0) <= end:
                env.fail(f"run {number}: {mm.ENGINE_NAMES[engine]} was idle before the short transfer ended "
                         f"(cycle {end})")
        long_beats = trace.r_beats if store else trace.w_beats
        if not long_beats or long_beats[-1] <= end:
            env.fail(f"run {number}: the long {'load' if store else 'store'} ended before the short transfer")
        if not perf[env_module.PERF_CONFLICT]:
            env.fail(f"run {number}: no scratchpad conflict counted")
    env.log.info("run %d, short %s %s, shift %d: %d cycles, arrival on cycle %d (parity %d), %d conflict cycles",
                 number, "store" if store else "load", "beside traffic" if traffic else "alone", shift, end - begin,
                 begin, begin % 2, perf[env_module.PERF_CONFLICT])
    return end - begin, begin % 2


async def dma_fairness(dut, name):
    setting = case(name)
    env = MxuEnv(dut, setting["seed"], name=name, rows=ROWS, backpressure=0, watchdog_cycles=setting["watchdog"])
    layout = Layout(setting)
    orders = [order == "store" for order in setting["orders"]]
    runs = len(orders) * (1 + len(setting["shifts"]))
    await env.start()
    trace = Trace(env)
    gate = ReadGate(env)
    await prepare(env, layout, runs)

    number = 0
    for store in orders:
        what = "store" if store else "load"
        alone = await fairness_run(env, trace, gate, layout, setting, number, store, 0, traffic=False)
        await env.check(f"{name}_run{number}")
        number += 1
        if alone is None:
            continue

        # Each beat of the short transfer needs bank 0. The DMA serves its load and its store in alternate
        # cycles, and the long transfer's beat on banks 4 and 5 is granted at once, so a short beat waits at
        # most one turn of the other direction. It is then presented until granted, which takes at most four
        # cycles. The latency of the same transfer alone on idle banks covers what the Interface chapter
        # leaves open. A long transfer on bank 0 may hold the turn for four cycles instead.
        turn = DMA_TURN_CYCLES if layout.long_spad == SPAD_LONG else GRANT_CYCLES
        bound = alone[0] + layout.short_rows * (turn + GRANT_CYCLES)
        parities = set()
        for shift in setting["shifts"]:
            result = await fairness_run(env, trace, gate, layout, setting, number, store, shift, traffic=True)
            await env.check(f"{name}_run{number}")
            if result is not None:
                cycles, parity = result
                parities.add(parity)
                env.log.info("figure: short %s of %d beats, shift %d: %d cycles, alone %d, bound %d", what,
                             layout.short_rows, shift, cycles, alone[0], bound)
                if cycles > bound:
                    env.fail(f"run {number}: the short {what} of {layout.short_rows} beats took {cycles} cycles "
                             f"beside the traffic on bank 0, bound {bound} ({alone[0]} alone)")
            number += 1
        if len(setting["shifts"]) > 1 and parities != {0, 1}:
            env.fail(f"the short {what} arrived on cycles of parity {sorted(parities)} only")
    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def dma_store_fairness(dut):
    """A short DMA store on banks 0 and 1 beside both unpackers on bank 0 and a long load on banks 4 and 5."""
    await dma_fairness(dut, "dma_store_fairness")


@cocotb.test()
async def dma_load_fairness(dut):
    """A short DMA load on banks 0 and 1 beside both unpackers on bank 0 and a long store on banks 4 and 5."""
    await dma_fairness(dut, "dma_load_fairness")


@cocotb.test()
async def dma_turn_held(dut):
    """The short store arrives while the long load, on bank 0 beside both unpackers, waits for a grant.

    The load's beat keeps the requester until it is granted, which mxu_cover asserts.
    """
    await dma_fairness(dut, "dma_turn_held")


@cocotb.test()
async def dma_fairness_with_pack(dut):
    """Both orders again with pack writing to banks 0 and 1 as a fourth requester."""
    await dma_fairness(dut, "dma_fairness_with_pack")


# fp8 unpack rate

FP8_ROW_STRIDE = 0x210
FP8_TILE_STRIDE = 0x4000
FP8_A = 0x40000
FP8_SCALES = 0x4000
FP8_SCALE_SPAN = 0x800
# B rows in banks 24 and 25, clear of every bank that A and its scales use in the conflict-free case
FP8_B = 0x60180


def bank(address):
    return (address >> 4) % BANKS


def fp8_read_groups(spad_addr, scale_addr, tiles):
    """Per group of rows read in one cycle, the banks of each row and of its scale granule.

    Every row is one granule of 16 E4M3 elements, and its scale bytes, one per 32 bytes of the command's
    address range, lie in one granule.
    """
    groups = []
    for tile in range(tiles):
        for first in range(0, 16, FP8_ROWS_PER_CYCLE):
            rows, scales = [], []
            for row in range(first, first + FP8_ROWS_PER_CYCLE):
                offset = tile * FP8_TILE_STRIDE + row * FP8_ROW_STRIDE
                scale_granules = {(scale_addr + ((offset + byte) >> 5)) >> 4 for byte in range(GRANULE)}
                if len(scale_granules) != 1:
                    raise CheckFailure(f"the scales of row {row} of tile {tile} span {len(scale_granules)} granules")
                rows.append(bank(spad_addr + offset))
                scales.append(next(iter(scale_granules)) % BANKS)
            groups.append((rows, scales))
    return groups


def scale_clear(spad_addr, scale_addr, tiles):
    """The bank rule: no scale granule in a bank of a row read with it, and no two granules of a read in one
    bank."""
    for rows, scales in fp8_read_groups(spad_addr, scale_addr, tiles):
        if len(set(rows + scales)) != len(rows) + len(scales):
            return False
    return True


def scale_in_own_bank(spad_addr, scale_addr, tiles):
    return all(row == scale for rows, scales in fp8_read_groups(spad_addr, scale_addr, tiles)
               for row, scale in zip(rows, scales))


@cocotb.test()
async def fp8_unpack_rate(dut):
    """Unpacker A reading E4M3 tiles at a row stride of 0x210, with scale granules clear of the rows read with
    them and with each in the bank of its own row."""
    name = "fp8_unpack_rate"
    setting = case(name)
    env = MxuEnv(dut, setting["seed"], name=name, rows=ROWS, backpressure=0)
    rng = env.np_rng
    steps, tiles = setting["k_steps"], setting["tiles"]
    conflicting = setting["conflicting_scale_addr"]
    await env.start()

    # scale addresses that meet the rule, by bank offset from the rows
    offsets = [offset for offset in range(BANKS) if scale_clear(FP8_A, FP8_SCALES + GRANULE * offset, tiles)]
    b_banks = {bank(FP8_B), bank(FP8_B + GRANULE)}
    used = {row for rows, _ in fp8_read_groups(FP8_A, FP8_SCALES, tiles) for row in rows}
    candidates = [offset for offset in offsets
                  if not {(row + offset) % BANKS for row in used} & b_banks]
    env.log.info("scale granule bank offsets from the rows that meet the bank rule: %s", offsets)
    if not candidates:
        raise CheckFailure("no scale address meets the bank rule clear of the B rows")
    clear = FP8_SCALES + GRANULE * candidates[0]
    if not scale_in_own_bank(FP8_A, conflicting, tiles):
        raise CheckFailure(f"scale_addr {conflicting:#x} does not put each scale granule in its row's bank")
    scale_end = max(clear, conflicting) + (((tiles - 1) * FP8_TILE_STRIDE + 16 * FP8_ROW_STRIDE) >> 5)
    if scale_end > FP8_SCALES + FP8_SCALE_SPAN:
        raise CheckFailure("the scale bytes run past their preloaded area")

    # E4M3 tiles, E8M0 scales near 2^0 and one BF16 block with its rows in banks 24 and 25
    tile_span = 15 * FP8_ROW_STRIDE + GRANULE
    loads = [(FP8_A + tile * FP8_TILE_STRIDE, streams.to_bytes(float_bits(rng, (tile_span,), mm.IN_E4M3), 1))
             for tile in range(tiles)]
    loads.append((FP8_SCALES, rng.integers(120, 135, FP8_SCALE_SPAN, dtype=np.uint8).tobytes()))
    b_rows = float_bits(rng, (ROWS, 16), mm.IN_BF16, spread=6)
    loads += [(FP8_B + row * BANK_PERIOD, streams.to_bytes(b_rows[row], 2)) for row in range(ROWS)]
    await env.preload(loads)

    def stream(k_steps, scale_addr, tag):
        return [
            mm.unpack(unit_b=0, in_fmt=mm.IN_E4M3, release_step=1, spad_addr=FP8_A, row_stride=FP8_ROW_STRIDE,
                      slot_stride=FP8_TILE_STRIDE, step_stride=0, scale_addr=scale_addr, count=tiles,
                      k_steps=k_steps, tag=tag),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=FP8_B, row_stride=BANK_PERIOD,
                      slot_stride=ROWS * BANK_PERIOD, step_stride=0, count=1, k_steps=k_steps, tag=tag + 1),
            mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                    m_count=1, n_count=tiles, half=0, k_steps=k_steps, acc_base=0, n_stride=1, a_stride=1,
                    tag=tag + 2),
        ]

    # 64 bytes per cycle, four rows, and half of that when every scale granule shares its row's bank
    step_bytes = tiles * 16 * GRANULE
    for label, scale_addr, rows_per_cycle in (("clear", clear, FP8_ROWS_PER_CYCLE),
                                              ("own bank", conflicting, FP8_ROWS_PER_CYCLE // 2)):
        busy, conflicts = [], []
        for k_steps in steps:
            await env.write_ok(reg("CTRL"), 0)
            await env.push_all(stream(k_steps, scale_addr, 0x10 * len(busy) + (0x80 if label == "own bank" else 0)))
            await env.write_ok(reg("PERF_CLEAR"), 1)
            await env.write_ok(reg("CTRL"), CTRL_RUN)
            await env.wait_idle(poll=8)
            perf = await env.perf()
            busy.append(perf[PERF_BUSY_UNPACK_A])
            conflicts.append(perf[env_module.PERF_CONFLICT])
        added = (steps[1] - steps[0]) * step_bytes
        cycles = busy[1] - busy[0]
        limit = (steps[1] - steps[0]) * tiles * 16 // rows_per_cycle
        rate = added / cycles if cycles > 0 else float("inf")
        env.log.info("figure: E4M3 unpack, row stride %#x, scale_addr %#x (%s): %d bytes more took %d busy cycles "
                     "more, %.1f bytes per cycle, at most %d cycles allowed", FP8_ROW_STRIDE, scale_addr, label, added,
                     cycles, rate, limit)
        if cycles > limit:
            env.fail(f"E4M3 unpack with scale_addr {scale_addr:#x} ({label}): {added} more bytes took {cycles} more "
                     f"busy cycles, at most {limit} at {rows_per_cycle} rows per cycle")
        if any(conflicts):
            env.fail(f"E4M3 unpack with scale_addr {scale_addr:#x}: PERF scratchpad conflict {conflicts} with "
                     f"unpacker A and B on banks of their own")
        await env.check(f"{name}_{label.replace(' ', '_')}")
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_fairness(testcase):
    run_top_level("test_spad_fairness", testcase, CASES[testcase]["seed"], ROWS)


def test_dma_store_fairness():
    run_fairness("dma_store_fairness")


def test_dma_load_fairness():
    run_fairness("dma_load_fairness")


def test_dma_turn_held():
    run_fairness("dma_turn_held")


def test_dma_fairness_with_pack():
    run_fairness("dma_fairness_with_pack")


def test_fp8_unpack_rate():
    run_fairness("fp8_unpack_rate")

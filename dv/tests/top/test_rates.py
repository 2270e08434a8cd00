import json
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.triggers import RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, IssueTrace, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "rates.json").read_text())
ROWS = streams.ROWS

# figures of the Interface chapter
OUTSTANDING_LIMIT = 16
UNPACK_BYTES_PER_CYCLE = 128
# FP32 output of 8-row blocks, 64 columns at a row stride of 256 bytes
PACK_FP32_CYCLES_PER_BLOCK = 2
# issue to the accumulator write
MATH_LATENCY = 9

PERF_BUSY_DMA, PERF_BUSY_UNPACK_A, PERF_BUSY_UNPACK_B, PERF_BUSY_MATH, PERF_BUSY_PACK = range(6, 11)
AXI_IN = 0x100000
LONG_BYTES = 0x8000
AXI_OUT = 0x180000


def case(name):
    return CASES[name]


def make_env(dut, name):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, backpressure=0)


async def until(env, cycle):
    while env.cycle < cycle:
        await RisingEdge(env.dut.clk)


def high(signal):
    return str(signal.value) == "1"


class PortMonitor:
    """Bursts outstanding per direction and beat handshakes, sampled at every rising edge."""

    def __init__(self, env):
        self.env = env
        self.reads = 0
        self.writes = 0
        self.ar_cycles = deque()
        self.w_last_cycles = deque()
        self.memory_stalls = {"AR": 0, "AW": 0, "W": 0}
        self.phase()
        cocotb.start_soon(self._run())

    def phase(self):
        self.read_peak = 0
        self.write_peak = 0
        self.r_beats = []
        self.w_beats = []
        self.aw_cycles = []
        self.both_outstanding = 0
        self.rready_low = 0
        self.bready_low = 0

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle
            for channel, valid, ready in (("AR", dut.m_axi_arvalid, dut.m_axi_arready),
                                          ("AW", dut.m_axi_awvalid, dut.m_axi_awready),
                                          ("W", dut.m_axi_wvalid, dut.m_axi_wready)):
                if high(valid) and not high(ready):
                    self.memory_stalls[channel] += 1
            self.rready_low += high(dut.m_axi_rvalid) and not high(dut.m_axi_rready)
            self.bready_low += high(dut.m_axi_bvalid) and not high(dut.m_axi_bready)

            # a burst whose last beat or response is taken in the cycle of a new address handshake is
            # counted as done before the new one is counted
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready):
                self.r_beats.append(cycle)
                if high(dut.m_axi_rlast):
                    self.reads -= 1
            if high(dut.m_axi_bvalid) and high(dut.m_axi_bready):
                self.writes -= 1
            if high(dut.m_axi_arvalid) and high(dut.m_axi_arready):
                self.reads += 1
                self.ar_cycles.append(cycle)
            if high(dut.m_axi_awvalid) and high(dut.m_axi_awready):
                self.writes += 1
                self.aw_cycles.append(cycle)
            if high(dut.m_axi_wvalid) and high(dut.m_axi_wready):
                self.w_beats.append(cycle)
                if high(dut.m_axi_wlast):
                    self.w_last_cycles.append(cycle)
            self.read_peak = max(self.read_peak, self.reads)
            self.write_peak = max(self.write_peak, self.writes)
            self.both_outstanding += self.reads > 0 and self.writes > 0


def fixed_latency(env, monitor, latency):
    """Holds the first R beat of each burst until latency cycles after its AR handshake, and each B
    response until latency cycles after its last W beat, with every ready kept high."""
    read_if, write_if = env.axi.read_if, env.axi.write_if
    send_r, send_b = read_if.r_channel.send, write_if.b_channel.send
    first = [True]
    # every W beat of the bursts waiting for their responses is taken at once
    write_if.w_channel.queue_occupancy_limit = -1

    async def next_cycle(queue):
        while not queue:
            await RisingEdge(env.dut.clk)
        return queue.popleft()

    async def delayed_r(beat):
        if first[0]:
            await until(env, await next_cycle(monitor.ar_cycles) + latency)
        first[0] = bool(int(beat.rlast))
        await send_r(beat)

    async def delayed_b(response):
        await until(env, await next_cycle(monitor.w_last_cycles) + latency)
        await send_b(response)

    read_if.r_channel.send = delayed_r
    write_if.b_channel.send = delayed_b


def rate(cycles):
    return len(cycles) / (cycles[-1] - cycles[0] + 1) if cycles else 0.0


async def run_clean(env, commands):
    """Pushes commands with run clear, clears the PERF counters, sets run and waits for idle."""
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("PERF_CLEAR"), 1)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    return await env.perf()


def issue_span(dut):
    """Instructions issued since reset and the cycles from the first issue to the last, from mxu_cover."""
    cover = dut.u_top.u_cover
    issued = int(cover.issued_q.value)
    span = int(cover.last_issue_q.value) - int(cover.first_issue_q.value) + 1 if issued else 0
    return issued, span


def check_issue_rate(env, perf, count, label):
    issued, span = issue_span(env.dut)
    env.log.info("%s: %d instructions issued over %d cycles from first to last issue, math active %d, bank wait %d, "
                 "semaphore wait %d, hazard %d", label, issued, span, perf[env_module.PERF_MATH_ACTIVE],
                 perf[env_module.PERF_STALL_BANK], perf[env_module.PERF_STALL_SEM], perf[env_module.PERF_STALL_HAZARD])
    if perf[env_module.PERF_ISSUED] != count or issued != count:
        env.fail(f"{label}: PERF issued {perf[env_module.PERF_ISSUED]}, {issued} issues seen, expected {count}")
    # one instruction per cycle while the operand bank is valid, across command boundaries too
    if span != count:
        env.fail(f"{label}: {count} instructions took {span} cycles from first to last issue, expected {count}")
    for index, name in ((env_module.PERF_STALL_BANK, "bank wait"), (env_module.PERF_STALL_HAZARD, "hazard")):
        if perf[index]:
            env.fail(f"{label}: PERF {name} counted {perf[index]} cycles, expected 0")
    # from idle math, only the cycle before the first issue and the pipeline latency after the last have no instruction
    empty = 1 + MATH_LATENCY
    if perf[env_module.PERF_EMPTY] != empty or perf[env_module.PERF_MATH_ACTIVE] != count + empty:
        env.fail(f"{label}: PERF empty {perf[env_module.PERF_EMPTY]} and math active "
                 f"{perf[env_module.PERF_MATH_ACTIVE]}, expected {empty} and {count + empty}")


async def load_operands(env, a_addr=0x0000, b_addr=0x1000):
    """One BF16 A tile and one B block in operand bank 0, both regions left valid."""
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=6)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16, spread=6)
    await env.preload([(a_addr, streams.matrix_image(a_bits, 2, 32)), (b_addr, streams.matrix_image(b_bits, 2, 32))])
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=a_addr, row_stride=32, slot_stride=512,
                  count=1, k_steps=1, tag=0xA0),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=b_addr, row_stride=32,
                  slot_stride=32 * ROWS, count=1, k_steps=1, tag=0xB0),
    ])


def one_instruction(block, clear, tag):
    return mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=int(clear), release_step=0,
                   passes=1, m_count=1, n_count=1, half=0, k_steps=1, acc_base=block, tag=tag)


def note(env, text):
    env.log.info("figure: %s", text)


# dma

@cocotb.test()
async def dma_outstanding(dut):
    """Bursts outstanding and beat rates against a memory of fixed latency that never stalls a channel."""
    name = "dma_outstanding"
    env = make_env(dut, name)
    latency = case(name)["latency"]
    await env.start()
    await env.preload([(0x00000, env.np_rng.integers(0, 256, LONG_BYTES, dtype="uint8").tobytes())])
    monitor = PortMonitor(env)
    fixed_latency(env, monitor, latency)
    env.stage_axi(AXI_IN, env.np_rng.integers(0, 256, 0x10000, dtype="uint8").tobytes())

    # one-beat bursts, four per command, so the limit is reached only across commands
    for store in (0, 1):
        monitor.phase()
        commands = [mm.dma(dir_store=store, axi_addr=(AXI_OUT if store else AXI_IN) + 0x400 * index,
                           spad_addr=(0x00000 if store else 0x20000) + 0x400 * index, row_bytes=32, rows=4,
                           axi_stride=128, spad_stride=128, tag=0x40 + 0x10 * store + index) for index in range(12)]
        perf = await run_clean(env, commands)
        peak = monitor.write_peak if store else monitor.read_peak
        label = "stores" if store else "loads"
        env.log.info("%s of 48 one-beat bursts, latency %d: %d bursts outstanding at most, DMA busy %d cycles",
                     label, latency, peak, perf[PERF_BUSY_DMA])
        note(env, f"{label} of 48 one-beat bursts at latency {latency}: {perf[PERF_BUSY_DMA]} DMA busy cycles")
        if peak != OUTSTANDING_LIMIT:
            env.fail(f"{label} of one-beat bursts: {peak} bursts outstanding at most, expected {OUTSTANDING_LIMIT}")

    # a long load alone, a long store alone, then both together, in 16-beat bursts
    def long_dma(store, tag):
        return mm.dma(dir_store=store, axi_addr=AXI_OUT + 0x10000 if store else AXI_IN,
                      spad_addr=0x00000 if store else 0x40000, row_bytes=0x1000, rows=LONG_BYTES // 0x1000,
                      axi_stride=0x1000, spad_stride=0x1000, tag=tag)

    for label, commands in (("load alone", [long_dma(0, 0x60)]), ("store alone", [long_dma(1, 0x61)]),
                            ("load and store together", [long_dma(0, 0x62), long_dma(1, 0x63)])):
        monitor.phase()
        perf = await run_clean(env, commands)
        r_rate, w_rate = rate(monitor.r_beats), rate(monitor.w_beats)
        size = LONG_BYTES // 1024
        env.log.info("%d KiB %s, latency %d: %d R beats at %.3f per cycle, %d W beats at %.3f per cycle, peaks %d "
                     "read and %d write bursts, %d cycles with both directions outstanding, RREADY low %d and "
                     "BREADY low %d cycles with VALID high, DMA busy %d cycles", size, label, latency,
                     len(monitor.r_beats), r_rate, len(monitor.w_beats), w_rate, monitor.read_peak, monitor.write_peak,
                     monitor.both_outstanding, monitor.rready_low, monitor.bready_low, perf[PERF_BUSY_DMA])
        note(env, f"{size} KiB {label} at latency {latency}: R {r_rate:.3f} and W {w_rate:.3f} beats per cycle, "
                  f"RREADY low {monitor.rready_low} cycles, DMA busy {perf[PERF_BUSY_DMA]} cycles")
        beats = LONG_BYTES // 32 * len(commands)
        if len(monitor.r_beats) + len(monitor.w_beats) != beats:
            env.fail(f"{label}: {len(monitor.r_beats)} R and {len(monitor.w_beats)} W beats, expected {beats}")
        if monitor.read_peak > OUTSTANDING_LIMIT or monitor.write_peak > OUTSTANDING_LIMIT:
            env.fail(f"{label}: {monitor.read_peak} read and {monitor.write_peak} write bursts outstanding, "
                     f"limit {OUTSTANDING_LIMIT}")
        moved = LONG_BYTES * len(commands)
        if perf[env_module.PERF_DMA_BYTES] != moved:
            env.fail(f"{label}: PERF dma bytes {perf[env_module.PERF_DMA_BYTES]}, expected {moved}")

    # the store starts while the earlier load is still moving data
    first_aw = monitor.aw_cycles[0] if monitor.aw_cycles else None
    if first_aw is None or not monitor.r_beats or first_aw > monitor.r_beats[-1] or not monitor.both_outstanding:
        env.fail(f"the store's first AW (cycle {first_aw}) did not overlap the load's bursts")
    if any(monitor.memory_stalls.values()):
        env.fail(f"the memory stalled its channels, cycles per channel {monitor.memory_stalls}")
    await env.check(name, final=True)
    env.finish()


# math

@cocotb.test()
async def math_short_commands(dut):
    """One-instruction MATH commands back to back, some accumulating into the block of the command before."""
    name = "math_short_commands"
    env = make_env(dut, name)
    count = case(name)["commands"]
    await env.start()
    await load_operands(env)
    used, commands = set(), []
    for index in range(count):
        block = (index // 3) % 32
        commands.append(one_instruction(block, block not in used, index))
        used.add(block)
    trace = IssueTrace(env)
    perf = await run_clean(env, commands)
    check_issue_rate(env, perf, count, name)
    env.log.info("cycles between consecutive issues: %s", trace.gaps())
    note(env, f"{count} one-instruction MATH commands: math busy {perf[PERF_BUSY_MATH]} cycles, math active "
              f"{perf[env_module.PERF_MATH_ACTIVE]}")
    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def math_short_commands_beside_dma(dut):
    """One-instruction MATH commands back to back while short DMA loads start beside them."""
    name = "math_short_commands_beside_dma"
    env = make_env(dut, name)
    count, loads = case(name)["commands"], case(name)["loads"]
    await env.start()
    await load_operands(env)
    commands = [one_instruction(index % 32, True, index) for index in range(count)]
    commands += [mm.dma(dir_store=0, axi_addr=AXI_IN + 0x40 * index, spad_addr=0x60000 + 0x40 * index, row_bytes=0x40,
                        rows=1, tag=0x80 + index) for index in range(loads)]
    trace = IssueTrace(env)
    perf = await run_clean(env, commands)
    env.log.info("cycles between consecutive issues: %s", trace.gaps())
    check_issue_rate(env, perf, count, name)
    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def math_one_block(dut):
    """A MATMUL into one block over many K steps and passes, from a bank that stays valid."""
    name = "math_one_block"
    env = make_env(dut, name)
    k_steps, passes = case(name)["k_steps"], case(name)["passes"]
    await env.start()
    await load_operands(env)
    command = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=0,
                      passes=passes, m_count=1, n_count=1, half=1, k_steps=k_steps, acc_base=7, tag=1)
    perf = await run_clean(env, [command])
    check_issue_rate(env, perf, k_steps * passes, name)
    await env.check(name, final=True)
    env.finish()


# unpack

# A tiles and B blocks interleave in 128-byte lines, A in bytes 0 to 31 and B in bytes 32 to 63, and every
# stride is a multiple of 128, so A reads only banks 0, 1, 8, 9, 16, 17, 24 and 25 and B only the eight
# banks two above. Four BF16 rows of 32 bytes are read per cycle without sharing a bank.
LINE = 128
TILE_BYTES = 16 * LINE
STEP_BYTES = 0x2000


def unpack_step_stream(a_count, b_count, k_steps, tags):
    return [
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0, row_stride=LINE,
                  slot_stride=TILE_BYTES, step_stride=STEP_BYTES, count=a_count, k_steps=k_steps, tag=tags),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=32, row_stride=LINE,
                  slot_stride=ROWS * LINE, step_stride=STEP_BYTES, count=b_count, k_steps=k_steps, tag=tags + 1),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                m_count=b_count, n_count=a_count, half=0, k_steps=k_steps, acc_base=0, m_stride=a_count,
                n_stride=1, b_stride=1, a_stride=1, tag=tags + 2),
    ]


async def unpack_rate(dut, name, unit_b):
    env = make_env(dut, name)
    steps = case(name)["k_steps"]
    a_count, b_count = (1, 8) if unit_b else (4, 1)
    # below 8 rows a B block is read in one cycle, as fast as math issues its instruction, so the
    # unpacker's rate cannot be told apart from math's
    if unit_b and ROWS < 8:
        raise env_module.CheckFailure(f"{name} measures unpacker B only at ROWS = 8, not {ROWS}")
    await env.start()
    region = max(steps) * STEP_BYTES
    await env.preload([(0, env.np_rng.integers(0, 256, region, dtype="uint8").tobytes())])
    busy_index = PERF_BUSY_UNPACK_B if unit_b else PERF_BUSY_UNPACK_A
    step_bytes = 16 * 32 * a_count if not unit_b else ROWS * 32 * b_count
    # rows read per cycle, never more than a tile or block holds
    rows = min(UNPACK_BYTES_PER_CYCLE // 32, 16 if not unit_b else ROWS)
    step_cycles = (16 * a_count if not unit_b else ROWS * b_count) // rows
    busy, conflicts = [], []
    for k_steps in steps:
        perf = await run_clean(env, unpack_step_stream(a_count, b_count, k_steps, 0x10 * k_steps))
        busy.append(perf[busy_index])
        conflicts.append(perf[env_module.PERF_CONFLICT])
        env.log.info("%d steps of %d bytes: unpacker busy %d cycles, math busy %d, bank wait %d, conflicts %d",
                     k_steps, step_bytes, perf[busy_index], perf[PERF_BUSY_MATH], perf[env_module.PERF_STALL_BANK],
                     perf[env_module.PERF_CONFLICT])
    added = (steps[1] - steps[0]) * step_bytes
    cycles = busy[1] - busy[0]
    figure = added / cycles if cycles > 0 else float("inf")
    note(env, f"unpacker {'B' if unit_b else 'A'}, BF16, {added} bytes more took {cycles} cycles more, "
              f"{figure:.1f} bytes per cycle (bound {step_cycles} cycles per step)")
    if cycles > (steps[1] - steps[0]) * step_cycles:
        env.fail(f"{name}: {steps[1] - steps[0]} more steps of {step_bytes} bytes took {cycles} more busy cycles, "
                 f"at most {(steps[1] - steps[0]) * step_cycles} at {rows} rows per cycle")
    # each bank has one requester, so every granule presented is granted
    if any(conflicts):
        env.fail(f"{name}: PERF scratchpad conflict counted {conflicts} on unshared banks")
    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def unpack_a_rate(dut):
    await unpack_rate(dut, "unpack_a_rate", unit_b=0)


@cocotb.test()
async def unpack_b_rate(dut):
    await unpack_rate(dut, "unpack_b_rate", unit_b=1)


# pack

@cocotb.test()
async def pack_rate(dut):
    """FP32 packs of 64 columns at a row stride of 256 bytes, and the other outputs for the record."""
    name = "pack_rate"
    env = make_env(dut, name)
    m_counts = case(name)["m_count"]
    if ROWS != 8:
        raise env_module.CheckFailure(f"{name} checks the figure given for 8-row blocks, not ROWS = {ROWS}")
    await env.start()
    await env.preload([(0, env.np_rng.integers(0, 256, 8 * STEP_BYTES, dtype="uint8").tobytes())])
    await env.run_stream(unpack_step_stream(4, 8, 1, 0x10))

    def pack(out_fmt, m_count, tag):
        return mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=out_fmt, acc_base=0, m_count=m_count, n_count=4,
                       m_stride=4, n_stride=1, spad_addr=0x40000, row_stride=64 * mm.OUT_BYTES[out_fmt], tag=tag)

    busy = {}
    for out_fmt in (mm.OUT_FP32, mm.OUT_BF16, mm.OUT_FP16, mm.OUT_E4M3, mm.OUT_E5M2):
        for m_count in m_counts:
            perf = await run_clean(env, [pack(out_fmt, m_count, m_count)])
            busy[out_fmt, m_count] = perf[PERF_BUSY_PACK]
        added = 4 * (m_counts[1] - m_counts[0])
        cycles = busy[out_fmt, m_counts[1]] - busy[out_fmt, m_counts[0]]
        env.log.info("pack out_fmt %d: %d blocks more took %d busy cycles more, %.2f cycles per block", out_fmt,
                     added, cycles, cycles / added)
        note(env, f"pack out_fmt {out_fmt}, 64 dense columns: {cycles / added:.2f} cycles per block")
        if out_fmt == mm.OUT_FP32 and cycles > PACK_FP32_CYCLES_PER_BLOCK * added:
            env.fail(f"FP32 pack: {added} more blocks took {cycles} more cycles, at most "
                     f"{PACK_FP32_CYCLES_PER_BLOCK * added}")
    await env.check(name, final=True)
    env.finish()


# short commands of every engine

@cocotb.test()
async def short_command_streams(dut):
    """Streams of the shortest command of each engine, for the command rate of each list."""
    name = "short_command_streams"
    env = make_env(dut, name)
    count = case(name)["commands"]
    await env.start()
    await env.preload([(0, env.np_rng.integers(0, 256, 0x4000, dtype="uint8").tobytes())])
    env.stage_axi(AXI_IN, env.np_rng.integers(0, 256, 0x1000, dtype="uint8").tobytes())
    streams_of = {
        # one 16-row BF16 tile, 512 bytes, 4 cycles at full rate; the region is released by the last
        "unpack A": (PERF_BUSY_UNPACK_A, 16 // 4, [
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=int(index == count - 1), spad_addr=0x200 * index,
                      row_stride=32, slot_stride=512, count=1, first_slot=index % 4, k_steps=1, tag=index)
            for index in range(count)]),
        "unpack B": (PERF_BUSY_UNPACK_B, max(1, ROWS // 4), [
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=int(index == count - 1), spad_addr=0x100 * index,
                      row_stride=32, slot_stride=32 * ROWS, count=1, first_slot=index % 8, k_steps=1, tag=index)
            for index in range(count)]),
        "math": (PERF_BUSY_MATH, 1, [
            mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1,
                    release_step=int(index == count - 1), passes=1, m_count=1, n_count=1, half=0, k_steps=1,
                    acc_base=index % 32, tag=index) for index in range(count)]),
        # one block alone is written two rows per cycle, with no column-adjacent block beside it
        "pack": (PERF_BUSY_PACK, ROWS // 2, [
            mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=index % 32, m_count=1, n_count=1,
                    spad_addr=0x8000 + 0x200 * index, row_stride=64, tag=index) for index in range(count)]),
        "dma load": (PERF_BUSY_DMA, 1, [
            mm.dma(dir_store=0, axi_addr=AXI_IN + 0x20 * index, spad_addr=0x10000 + 0x20 * index, row_bytes=32,
                   rows=1, tag=index) for index in range(count)]),
    }
    for label, (index, ideal, commands) in streams_of.items():
        perf = await run_clean(env, commands)
        per_command = perf[index] / count
        env.log.info("%d %s commands: busy %d cycles, %.2f per command (%d at the stated data rate)", count, label,
                     perf[index], per_command, ideal)
        note(env, f"{count} short {label} commands: {per_command:.2f} busy cycles per command, "
                  f"{ideal} at the stated data rate")
        if label == "math":
            if perf[env_module.PERF_ISSUED] != count:
                env.fail(f"math: PERF issued {perf[env_module.PERF_ISSUED]}, expected {count}")
    await env.check(name, final=True)
    env.finish()


# overlap of loading, computing and draining

@cocotb.test()
async def engine_overlap(dut):
    """Four GEMMs from AXI memory and back, ordered by semaphores only, with the store of each job queued
    between the loads of later jobs."""
    name = "engine_overlap"
    env = make_env(dut, name)
    await env.start()
    monitor = PortMonitor(env)
    trace = IssueTrace(env)
    jobs = []
    for index in range(4):
        gemm = Gemm(4 * ROWS, 64, 64, a_addr=0x10000 * index, b_addr=0x10000 * index + 0x4000,
                    c_addr=0x10000 * index + 0x8000, half=index // 2, acc_base=16 * (index % 2),
                    tags=[0x20 * index + tag for tag in range(4)])
        a_bits = float_bits(env.np_rng, (64, 64), mm.IN_BF16, spread=6)
        b_bits = float_bits(env.np_rng, (gemm.m, 64), mm.IN_BF16, spread=6)
        a_axi, b_axi = AXI_IN + 0x10000 * index, AXI_IN + 0x10000 * index + 0x4000
        env.stage_axi(a_axi, gemm.a_image(a_bits))
        env.stage_axi(b_axi, gemm.b_image(b_bits))
        tags = tuple(0x20 * index + tag for tag in (4, 5, 6))
        jobs.append(streams.dma_gemm_stream(gemm, a_axi, b_axi, AXI_OUT + 0x4000 * index, tags=tags))

    # DMA list: loads of jobs 0 to 2, the store of job 0, loads of job 3, then the other stores
    loads = [job[:2] for job in jobs]
    stores = [job[6] for job in jobs]
    dma_list = loads[0] + loads[1] + loads[2] + [stores[0]] + loads[3] + stores[1:]
    others = [command for job in jobs for command in job[2:6]]
    perf = await run_clean(env, dma_list + others)
    busy = perf[PERF_BUSY_DMA:PERF_BUSY_PACK + 1]
    env.log.info("cycles %d, busy DMA %d, unpack A %d, unpack B %d, math %d, pack %d, issued %d", perf[0], *busy,
                 perf[env_module.PERF_ISSUED])
    first, last = (trace.cycles[0], trace.cycles[-1]) if trace.cycles else (None, None)
    note(env, f"four {4 * ROWS}-row GEMMs through every engine: {perf[0]} cycles, {sum(busy)} busy cycles of all engines")
    if first is None or not any(first < beat < last for beat in monitor.r_beats):
        env.fail(f"no R beat of a load between the first ({first}) and the last ({last}) math issue")
    if first is None or not monitor.w_beats or monitor.w_beats[0] > last:
        env.fail(f"the first W beat of a store (cycle {monitor.w_beats[:1]}) came after the last math issue ({last})")
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_rates(testcase):
    run_top_level("test_rates", testcase, CASES[testcase]["seed"], ROWS)


def test_dma_outstanding():
    run_rates("dma_outstanding")


def test_math_short_commands():
    run_rates("math_short_commands")


def test_math_short_commands_beside_dma():
    run_rates("math_short_commands_beside_dma")


def test_math_one_block():
    run_rates("math_one_block")


def test_unpack_a_rate():
    run_rates("unpack_a_rate")


def test_unpack_b_rate():
    run_rates("unpack_b_rate")


def test_pack_rate():
    run_rates("pack_rate")


def test_short_command_streams():
    run_rates("short_command_streams")


def test_engine_overlap():
    run_rates("engine_overlap")

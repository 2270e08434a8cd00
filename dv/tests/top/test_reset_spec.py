import itertools
import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_HALT_ON_ERROR, CTRL_RUN, MxuEnv, pauses, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits  # noqa: E402
from test_control_rules import RESET_LOW, PortWatch, push_raw  # noqa: E402

mm = env_module.mm
ROWS = streams.ROWS
# reset_whole_halves starts from the power-up state of test_unpack_b_rate in test_rates.py
SEEDS = {"reset_keeps_rams": 9311, "reset_whole_halves": 5505, "reset_cuts_engines": 9412, "reset_operand_file": 9715,
         "reset_releases_access": 9816,
         "reset_short_pulse": 9917,
         "halt_while_running": 9513, "status_against_axi": 9614}
VALID = 1 << 31
STATUS_IDLE, STATUS_QUIET, STATUS_RUN, STATUS_HALTED = (env_module.STATUS_IDLE, env_module.STATUS_QUIET,
                                                        env_module.STATUS_RUN, env_module.STATUS_HALTED)
PERF_BUSY = 6
AW, W, B, AR, R = range(5)
# granules per cycle of the DMA's scratchpad requester, and the cycles before rst_ni whose writes are undefined
DMA_GRANULES = 2
UNDEFINED_CYCLES = 3
OUTSTANDING = 16
DUMP = 0x300000


def make_env(dut, name, **options):
    return MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, watchdog_cycles=150_000, **options)


async def expect(env, name, expected, label, index=0):
    value = await env.read(reg(name, index))
    if value != expected:
        env.fail(f"{label}: {name}[{index}] {value:#x}, expected {expected:#x}")
    return value


async def poll(env, name, index, predicate, label, limit=20_000):
    start = env.cycle
    while True:
        value = await env.read(reg(name, index))
        if predicate(value):
            return value
        if env.cycle - start > limit:
            env.fail(f"{label}: {name}[{index}] {value:#x} after {limit} cycles")
            return value
        await ClockCycles(env.dut.clk, 4)


def hold(channel, held):
    channel.set_pause_generator(itertools.repeat(True) if held else None)
    if not held:
        channel.pause = False


def bank_setup(env, base):
    """Loads and unpack commands that leave both regions of operand bank 0 valid with one A tile and one B block."""
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=2)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16, spread=2)
    gemm = Gemm(ROWS, 16, 16, a_addr=base, b_addr=base + 0x1000)
    loads = [(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))]
    return gemm, loads, [gemm.unpack_a(), gemm.unpack_b()]


def matmul(half, block, k_steps, tag, release_step=0, clear=1, **head):
    return mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=clear,
                   release_step=release_step, passes=1, m_count=1, n_count=1, half=half, k_steps=k_steps,
                   acc_base=block, tag=tag, **head)


# scratchpad and accumulator contents across a reset in mid-operation

@cocotb.test()
async def reset_keeps_rams(dut):
    """A reset cut in a DMA load and in a long MATH command keeps every scratchpad granule and accumulator block
    that no write in flight touches, the data of the load and of the math command completed just before included.
    Each granule of the cut load holds its old or its new value, except the writes of the last three cycles."""
    env = make_env(dut, "reset_keeps_rams", backpressure=0)
    await env.start()
    rng = env.np_rng
    model = env.model

    # old contents: operands, a kept area, the areas of the two loads, blocks of both halves
    _, loads, unpacks = bank_setup(env, 0x02000)
    kept_area, first_area, cut_area, cut_bytes = 0x10000, 0x20000, 0x30000, 0x4000
    loads += [(kept_area, rng.integers(0, 256, 0x1000, dtype=np.uint8).tobytes()),
              (first_area, rng.integers(0, 256, 0x800, dtype=np.uint8).tobytes()),
              (cut_area, rng.integers(0, 256, cut_bytes, dtype=np.uint8).tobytes())]
    await env.preload(loads)
    cut_block, first_block = env.rng.sample(range(mm.P["ACC_BLOCKS"]), 2)
    await env.run_stream(unpacks + [matmul(half, block, 1, 0x10) for half in range(2)
                                    for block in range(mm.P["ACC_BLOCKS"]) if (half, block) != (1, cut_block)])
    old_cut = model.spad[cut_area:cut_area + cut_bytes].copy()

    # a load and a math command that complete, then a load and a math command that the reset cuts
    first_axi, cut_axi = 0x110000, 0x120000
    env.stage_axi(first_axi, rng.integers(0, 256, 0x800, dtype=np.uint8).tobytes())
    new_cut = rng.integers(0, 256, cut_bytes, dtype=np.uint8)
    env.stage_axi(cut_axi, new_cut.tobytes())
    watch = PortWatch(env)
    read_data = env.axi.channels[R]
    read_data.set_pause_generator(pauses(env.rng, 0.7))
    await env.push(mm.dma(dir_store=0, axi_addr=first_axi, spad_addr=first_area, row_bytes=0x800, rows=1,
                          tag=0x20))
    await env.push(matmul(1, first_block, 4, 0x21, clear=0))
    cut_tags = (0x22, 0x23)
    for command in (mm.dma(dir_store=0, axi_addr=cut_axi, spad_addr=cut_area, row_bytes=0x1000, rows=4,
                           axi_stride=0x1000, spad_stride=0x1000, tag=cut_tags[0]),
                    matmul(1, cut_block, 3000, cut_tags[1])):
        if await push_raw(env, command):
            env.fail(f"push of {command} refused")
    await poll(env, "LAST_TAG", 0, lambda value: value == VALID | 0x20, "first load")
    await poll(env, "LAST_TAG", 3, lambda value: value == VALID | 0x21, "first math command")
    env.model.run()
    beats = len(watch.handshakes["r"])
    while len(watch.handshakes["r"]) - beats < cut_bytes // 32 * env.rng.randint(10, 60) // 100:
        await ClockCycles(dut.clk, 8)
    tags = [await env.read(reg("LAST_TAG", index)) for index in (0, 3)]
    busy = await env.read(reg("PERF", PERF_BUSY + mm.ENG_MATH))
    await ClockCycles(dut.clk, 4)
    if tags != [VALID | 0x20, VALID | 0x21] or await env.read(reg("PERF", PERF_BUSY + mm.ENG_MATH)) == busy:
        env.fail(f"before the reset LAST_TAG {tags[0]:#x} and {tags[1]:#x}, math busy {busy}; the cut commands "
                 f"do not run")
    received = len(watch.handshakes["r"]) - beats
    await env.reset(cycles=6)
    read_data.set_pause_generator(None)
    read_data.pause = False
    env.log.info("reset after %d of %d R beats of the cut load, block %d of half 1 cut", received,
                 cut_bytes // 32, cut_block)

    # the cut commands were pushed past the model, so their area and block are forgotten here
    model.spad_defined[cut_area:cut_area + cut_bytes] = False
    model.acc_defined[1, cut_block] = False
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("reset_keeps_rams", final=True)

    # the cut load's granules: old or new, at most the writes of three cycles neither
    await env.dma_copy(DUMP, cut_area, cut_bytes, store=True)
    await env.wait_idle()
    seen = np.frombuffer(bytes(env.axi.mem[DUMP:DUMP + cut_bytes]), dtype=np.uint8).reshape(-1, 16)
    old, new = old_cut.reshape(-1, 16), new_cut.reshape(-1, 16)
    is_old, is_new = (seen == old).all(axis=1), (seen == new).all(axis=1)
    neither = int(np.count_nonzero(~is_old & ~is_new))
    env.log.info("cut load: %d granules new, %d old, %d neither", int(np.count_nonzero(is_new & ~is_old)),
                 int(np.count_nonzero(is_old & ~is_new)), neither)
    if neither > UNDEFINED_CYCLES * DMA_GRANULES:
        env.fail(f"cut load: {neither} granules hold neither their old nor their new value, at most "
                 f"{UNDEFINED_CYCLES * DMA_GRANULES} may")
    if not (is_new & ~is_old).any() or not (is_old & ~is_new).any():
        env.fail("the cut load left no new or no old granule; the case does not reach its state")
    watch.task.cancel()
    env.finish()


# whole accumulator halves read after resets

async def check_halves(env, label, written, final=False):
    """env.check with the accumulator's dump area cleared first. The dump packs read whole halves, and exactly the
    written blocks must be compared, which the model must still hold after a reset."""
    start, end = env_module.AXI_ACC_DUMP, env_module.AXI_ACC_DUMP + 2 * env_module.ACC_DUMP_HALF
    env.axi.mem[start:end] = bytes(end - start)
    env.model.axi_defined[start:end] = False
    await env.check(label, final=final)
    blocks = mm.P["ACC_BLOCKS"]
    half_bytes = blocks * ROWS * env_module.ACC_DUMP_STRIDE
    area = env.model.axi_defined[start:end].reshape(2, -1)[:, :half_bytes].reshape(2, blocks, -1)
    compared = area.all(axis=2)
    env.log.info("%s: %d blocks compared", label, int(np.count_nonzero(compared)))
    if not np.array_equal(compared, written):
        env.fail(f"{label}: the dump compared blocks {np.argwhere(compared).tolist()}, written were "
                 f"{np.argwhere(written).tolist()}")


@cocotb.test()
async def reset_whole_halves(dut):
    """Every accumulator block written before a reset is read back through packs of whole halves after one and after
    two resets, and accumulated into after the first. The same packs read blocks that no command has written since
    power-up, whose contents are undefined. The seed gives the power-up state of test_unpack_b_rate, whose packs met
    such a block in a record of the writes that was kept from power-up, and the first writes are those of that
    test."""
    env = make_env(dut, "reset_whole_halves", backpressure=0.2)
    await env.start()
    rng = env.np_rng

    def gemm_load(gemm):
        a_bits = float_bits(rng, (gemm.k, gemm.n), mm.IN_BF16, spread=3)
        b_bits = float_bits(rng, (gemm.m, gemm.k), mm.IN_BF16, spread=3)
        return [(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))]

    # blocks 0 to 7 of half 0, read whole before and after a reset
    first = Gemm(8 * ROWS, 16, 32, a_addr=0x02000, b_addr=0x04000, tags=[0x10, 0x11, 0x12, 0x13])
    await env.preload(gemm_load(first))
    await env.run_stream([first.unpack_a(), first.unpack_b(), first.math()])
    written = np.zeros((2, mm.P["ACC_BLOCKS"]), dtype=bool)
    written[0, first.blocks()] = True
    await check_halves(env, "reset_whole_halves_written", written)
    await env.reset(cycles=6)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await check_halves(env, "reset_whole_halves_first_reset", written)

    # the kept blocks accumulated into and blocks of half 1 written, then a second reset
    again = Gemm(8 * ROWS, 16, 32, a_addr=0x08000, b_addr=0x0A000, clear=False, tags=[0x20, 0x21, 0x22, 0x23])
    other = Gemm(8 * ROWS, 16, 32, a_addr=0x0C000, b_addr=0x0E000, half=1, acc_base=20, tags=[0x30, 0x31, 0x32, 0x33])
    await env.preload(gemm_load(again) + gemm_load(other))
    await env.run_stream([again.unpack_a(), again.unpack_b(), again.math(), other.unpack_a(), other.unpack_b(),
                          other.math()])
    written[1, other.blocks()] = True
    await env.reset(cycles=6)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await check_halves(env, "reset_whole_halves_second_reset", written, final=True)
    env.finish()


# every engine cut in its own state, and the AXI manager after it

@cocotb.test()
async def reset_cuts_engines(dut):
    """A reset with 16 read and 16 write bursts outstanding, unpacker B and math halfway through their commands,
    and unpacker A and pack holding their completions at a semaphore's max. After it no cut command completes,
    posts, issues, counts busy cycles or requests on AXI, the DMA again reaches 16 outstanding bursts per direction,
    and a GEMM from operand bank 0 matches the model."""
    env = make_env(dut, "reset_cuts_engines", backpressure=0)
    await env.start()
    gemm, loads, _ = bank_setup(env, 0x02000)
    await env.preload(loads + [(0x08000, env.np_rng.integers(0, 256, 0x400, dtype=np.uint8).tobytes())])

    # the cut state, pushed with run clear
    await env.write_ok(reg("CTRL"), 0)
    await env.write_ok(reg("IRQ_ENABLE"), 0x1F)
    await env.sem_write(1, 0, 0)
    watch = PortWatch(env)
    for index in (B, R):
        hold(env.axi.channels[index], True)
    tags_before = [await env.read(reg("LAST_TAG", engine)) for engine in range(5)]
    commands = [
        mm.dma(dir_store=0, axi_addr=0x40000, spad_addr=0x10000, row_bytes=32, rows=24, axi_stride=64,
               spad_stride=32, post_en=1, post_sem=1, irq=1, tag=0x31),
        mm.dma(dir_store=1, axi_addr=0x50000, spad_addr=0x08000, row_bytes=32, rows=24, axi_stride=64,
               spad_stride=32, irq=1, tag=0x32),
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=gemm.a_addr, row_stride=32, slot_stride=32,
                  count=1, k_steps=1, post_en=1, post_sem=1, irq=1, tag=0x33),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=gemm.b_addr, row_stride=32,
                  slot_stride=32 * ROWS, step_stride=0, count=1, k_steps=4, irq=1, tag=0x34),
        matmul(0, 5, 2, 0x35, release_step=1, irq=1),
        mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, spad_addr=0x60000,
                row_stride=64, post_en=1, post_sem=1, irq=1, tag=0x36),
    ]
    for command in commands:
        if await push_raw(env, command):
            env.fail(f"push of {command} refused")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 300)

    # unpacker B waits at its fourth step for the bank that math does not release, math at its second step
    counts = watch.count()
    queues = [await env.read(reg("QUEUE", engine)) & 0x7F for engine in range(5)]
    tags = [await env.read(reg("LAST_TAG", engine)) for engine in range(5)]
    busy = [await env.read(reg("PERF", PERF_BUSY + engine)) for engine in range(5)]
    issued = await env.read(reg("PERF", env_module.PERF_ISSUED))
    await ClockCycles(dut.clk, 20)
    rising = [await env.read(reg("PERF", PERF_BUSY + engine)) > busy[engine] for engine in range(5)]
    env.log.info("before the reset: handshakes %s, queues %s, LAST_TAG %s, %d issued", counts, queues,
                 [f"{tag:#x}" for tag in tags], issued)
    if counts["ar"] != OUTSTANDING or counts["aw"] != OUTSTANDING or counts["r"] or counts["b"] or any(queues) \
            or tags != tags_before or not all(rising) or issued != 1:
        env.fail("the engines do not reach the cut state: each must be busy with no completion, with 16 read "
                 "and 16 write bursts outstanding and one instruction issued")

    await env.reset(cycles=6)
    env.model.spad_defined[0x10000:0x10000 + 24 * 32] = False
    for row in range(24):
        env.model.axi_defined[0x50000 + 64 * row:0x50000 + 64 * row + 32] = False
    requests = len(watch.requests)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 400)
    label = "400 cycles after a reset that cut every engine, with run set"
    if len(watch.requests) != requests:
        env.fail(f"{label}: AXI requests in {len(watch.requests) - requests} cycles")
    await expect(env, "STATUS", STATUS_IDLE | STATUS_RUN, label)
    await expect(env, "POOL", 64, label)
    for engine in range(5):
        await expect(env, "QUEUE", 48 << 16, label, engine)
        await expect(env, "LAST_TAG", 0, label, engine)
        await expect(env, "PERF", 0, label, PERF_BUSY + engine)
    for index in range(8):
        await expect(env, "SEM", 15 << 8, label, index)
    for name in ("IRQ_STATUS", "STICKY", "DMA_ERR_STATUS"):
        await expect(env, name, 0, label)
    for n in (env_module.PERF_MATH_ACTIVE, env_module.PERF_ISSUED, env_module.PERF_DMA_BYTES):
        await expect(env, "PERF", 0, label, n)
    if int(dut.irq.value):
        env.fail(f"{label}: irq high")

    # the outstanding bursts of each direction count from 0 again
    marks = watch.count()
    await env.push(mm.dma(dir_store=0, axi_addr=0x70000, spad_addr=0x12000, row_bytes=32, rows=24, axi_stride=64,
                          spad_stride=32, tag=0x41))
    await env.push(mm.dma(dir_store=1, axi_addr=0x78000, spad_addr=0x08000, row_bytes=32, rows=24, axi_stride=64,
                          spad_stride=32, tag=0x42))
    await ClockCycles(dut.clk, 300)
    counts = {channel: count - marks[channel] for channel, count in watch.count().items()}
    if counts["ar"] != OUTSTANDING or counts["aw"] != OUTSTANDING:
        env.fail(f"after the reset with R and B held: {counts['ar']} AR and {counts['aw']} AW handshakes, "
                 f"expected {OUTSTANDING} of each")
    for index in (B, R):
        hold(env.axi.channels[index], False)
    await env.wait_idle()

    # the operand file starts at bank 0 with no valid region
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16)
    fresh = Gemm(ROWS, 16, 16, a_addr=0x04000, b_addr=0x05000, c_addr=0x06000, acc_base=5)
    await env.preload([(fresh.a_addr, fresh.a_image(a_bits)), (fresh.b_addr, fresh.b_image(b_bits))])
    await env.push_all([fresh.unpack_b(), fresh.math(post_en=1, post_sem=0), fresh.pack(wait_en=1, wait_sem=0)])
    await ClockCycles(dut.clk, 300)
    await expect(env, "LAST_TAG", VALID | fresh.tags[1], "unpacker B after the reset", mm.ENG_UNPACK_B)
    await expect(env, "LAST_TAG", 0, "math without an A region after the reset", mm.ENG_MATH)
    await env.push(fresh.unpack_a())
    await env.wait_idle()
    await env.check("reset_cuts_engines", final=True)
    watch.task.cancel()
    env.finish()


# the operand file after a reset

@cocotb.test()
async def reset_operand_file(dut):
    """Both regions of operand bank 0 are valid and the unpackers' write pointers at bank 1 when rst_ni is asserted.
    After the reset a MATH command alone must not issue, and unpacks of new operands must go to bank 0, where that
    command reads them, so the result is that of the new operands."""
    env = make_env(dut, "reset_operand_file", backpressure=0.2)
    await env.start()
    _, loads, unpacks = bank_setup(env, 0x02000)
    await env.preload(loads)
    await env.run_stream(unpacks)
    await env.reset(cycles=6)

    # math alone waits for its bank
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    fresh = Gemm(ROWS, 16, 16, a_addr=0x04000, b_addr=0x05000, c_addr=0x06000, half=1, acc_base=11)
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16)
    await env.preload([(fresh.a_addr, fresh.a_image(a_bits)), (fresh.b_addr, fresh.b_image(b_bits))])
    await env.push(fresh.math(post_en=1, post_sem=0, irq=1))
    await ClockCycles(dut.clk, 300)
    label = "MATH command alone after a reset that left bank 0 valid"
    await expect(env, "PERF", 0, label, env_module.PERF_ISSUED)
    await expect(env, "LAST_TAG", 0, label, mm.ENG_MATH)
    await expect(env, "QUEUE", 48 << 16, f"{label}, started", mm.ENG_MATH)
    waits = await env.read(reg("PERF", env_module.PERF_STALL_BANK))
    if waits < 250:
        env.fail(f"{label}: {waits} bank wait cycles (PERF[3]) in 300 cycles")

    # new operands, then the product
    await env.push_all([fresh.unpack_b(), fresh.unpack_a(), fresh.pack(wait_en=1, wait_sem=0)])
    await env.wait_idle()
    await expect(env, "LAST_TAG", VALID | fresh.tags[2], "after the unpacks", mm.ENG_MATH)
    await env.check("reset_operand_file", final=True)
    env.finish()


# a pulse of rst_ni between two clock edges

@cocotb.test()
async def reset_short_pulse(dut):
    """A pulse of rst_ni that holds no rising clock edge, given while a load waits for R beats, a second load is
    queued and the registers are away from their reset values. Every valid, ready and irq output must fall within
    the pulse and stay low until the second rising edge after it, every register must then read its reset value,
    and nothing cut by the pulse may request, complete, post or interrupt afterwards."""
    env = make_env(dut, "reset_short_pulse", backpressure=0)
    await env.start()
    watch = PortWatch(env)

    # registers away from their reset values, a load held on R and another queued
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    await env.push(mm.encode(0, tag=0x51))
    await env.sem_write(3, 2, 7)
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    hold(env.axi.channels[R], True)
    for index in range(2):
        command = mm.dma(dir_store=0, axi_addr=0x40000 + 0x4000 * index, spad_addr=0x10000 + 0x4000 * index,
                         row_bytes=0x800, rows=4, axi_stride=0x800, spad_stride=0x800, post_en=1, post_sem=3,
                         irq=1, tag=0x52 + index)
        if await push_raw(env, command):
            env.fail(f"push of {command} refused")
    await env.write_ok(reg("CMD", 6), 0x1234)
    await ClockCycles(dut.clk, 100)
    if not watch.handshakes["ar"] or str(dut.irq.value) != "1":
        env.fail(f"before the pulse: {len(watch.handshakes['ar'])} AR handshakes, irq {dut.irq.value}; the case "
                 f"does not reach its state")

    # rst_ni low from 20% to 60% of a clock period after a rising edge, across the falling edge only
    await RisingEdge(dut.clk)
    await Timer(env_module.CLOCK_PS // 5, unit="ps")
    dut.rst_n.value = 0
    env.axi.set_reset(True)
    await Timer(env_module.CLOCK_PS // 5, unit="ps")
    high = [name for name in RESET_LOW if str(getattr(dut, name).value) != "0"]
    await Timer(env_module.CLOCK_PS // 5, unit="ps")
    dut.rst_n.value = 1
    env.axi.set_reset(False)
    hold(env.axi.channels[R], False)
    released = env.cycle
    if high:
        env.fail(f"{high} not low within a pulse of rst_ni")
    for edge in range(2):
        await RisingEdge(dut.clk)
        await Timer(1, unit="ps")
        high = [name for name in RESET_LOW if str(getattr(dut, name).value) != "0"]
        if high:
            env.fail(f"{high} high after rising edge {edge + 1} that follows the pulse")
    env.model.reset()
    env.sticky_host = 0
    env.acc_dumped = [None, None]

    # every register at its reset value, and nothing of the cut load afterwards
    for name, (offset, count, access) in env_module.REGISTERS.items():
        if access == "WO" or name in ("DMA_ERR_INFO", "DMA_ERR_ADDR_LO", "DMA_ERR_ADDR_HI"):
            continue
        for index in range(count):
            value = await env.read(offset + 4 * index)
            if name == "PERF" and index == env_module.PERF_CYCLES:
                if not 0 < value <= env.cycle - released:
                    env.fail(f"PERF[0] {value} with {env.cycle - released} cycles since the pulse")
            elif value != reset_value(name, index):
                env.fail(f"{name}[{index}] {value:#x} after the pulse, expected {reset_value(name, index):#x}")
    requests = len(watch.requests)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 400)
    label = "400 cycles after the pulse, with run set"
    if len(watch.requests) != requests:
        env.fail(f"{label}: AXI requests in {len(watch.requests) - requests} cycles")
    await expect(env, "SEM", 15 << 8, label, 3)
    await expect(env, "LAST_TAG", 0, label)
    await expect(env, "IRQ_STATUS", 0, label)
    await expect(env, "STATUS", STATUS_IDLE | STATUS_RUN, label)

    # the engine works after the pulse
    await env.preload([(0x04000, env.np_rng.integers(0, 256, 0x400, dtype=np.uint8).tobytes())])
    await env.run_stream([mm.dma(dir_store=1, axi_addr=0x190000, spad_addr=0x04000, row_bytes=0x400, rows=1,
                                 tag=4)])
    await env.check("reset_short_pulse", final=True)
    watch.task.cancel()
    env.finish()


def reset_value(name, index):
    values = {"ID": 0x4D585530, "CONFIG": ROWS | 10 << 8 | 4 << 16, "STATUS": STATUS_IDLE | STATUS_QUIET,
              "POOL": 64, "QUEUE": 48 << 16, "SEM": 15 << 8}
    return values.get(name, 0)


# APB accesses that rst_ni releases

async def access_across_reset(env, address, write, data, before):
    """An APB access set up while rst_ni is low, rst_ni released `before` cycles into it; returns
    (value, PSLVERR, cycles from the release of rst_ni to the end of the access, PREADY seen early)."""
    dut = env.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.axi.set_reset(True)
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = int(write)
    dut.s_apb_paddr.value = address
    dut.s_apb_pwdata.value = data
    dut.s_apb_pstrb.value = 0xF
    dut.s_apb_pprot.value = 0
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    early = False
    for _ in range(before):
        await FallingEdge(dut.clk)
        early |= str(dut.s_apb_pready.value) != "0"
    dut.rst_n.value = 1
    env.axi.set_reset(False)
    env.model.reset()
    env.sticky_host = 0
    env.acc_dumped = [None, None]

    # the block leaves reset at the second rising edge with rst_ni high
    cycles = 0
    while True:
        await FallingEdge(dut.clk)
        cycles += 1
        if int(dut.s_apb_pready.value):
            break
        if cycles > 64:
            env.fail(f"access to {address:#05x} across the release of rst_ni: PREADY low for 64 cycles")
            break
    value, error = int(dut.s_apb_prdata.value), bool(int(dut.s_apb_pslverr.value))
    await RisingEdge(dut.clk)
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
        getattr(dut, f"s_apb_{name}").value = 0
    return value, error, cycles, early


@cocotb.test()
async def reset_releases_access(dut):
    """APB accesses set up while rst_ni is low and still in progress when it rises are held with PREADY low until the
    block leaves reset and then served normally: reads of ID, writes of CMD, CTRL, SEM and SEM_POST, and a DOORBELL
    write that pushes the cleared staging words and is refused as illegal."""
    env = make_env(dut, "reset_releases_access", backpressure=0)
    await env.start()
    rng = env.rng
    cases = []
    for before in (1, 2, 3):
        cases += [(before, "ID", reg("ID"), False, 0),
                  (before, "CMD[3]", reg("CMD", 3), True, rng.getrandbits(32)),
                  (before, "CTRL", reg("CTRL"), True, CTRL_RUN),
                  (before, "SEM[2]", reg("SEM", 2), True, 5 | 9 << 8),
                  (before, "SEM_POST", reg("SEM_POST"), True, 4),
                  (before, "DOORBELL", reg("DOORBELL"), True, 0)]
    rng.shuffle(cases)
    for before, name, address, write, data in cases:
        label = f"{'write' if write else 'read'} of {name} set up in reset, rst_ni released {before} cycles into it"
        value, error, cycles, early = await access_across_reset(env, address, write, data, before)
        if early or cycles < 2:
            env.fail(f"{label}: PREADY high in reset (in reset {early}, {cycles} falling edges after the release)")
        if name == "ID":
            if value != 0x4D585530 or error:
                env.fail(f"{label}: {value:#x}, PSLVERR {error}")
        elif name == "DOORBELL":
            if not error:
                env.fail(f"{label}: the push of the cleared staging words was not refused")
            await expect(env, "PUSH_STATUS", mm.REFUSE_OPCODE, label)
            await expect(env, "ILLEGAL", mm.REFUSE_OPCODE, label)
            await expect(env, "STICKY", env_module.STICKY_ILLEGAL, label)
            await expect(env, "POOL", 64, label)
            env.sticky_host |= env_module.STICKY_ILLEGAL
        elif error:
            env.fail(f"{label}: PSLVERR")
        if name == "CMD[3]":
            await expect(env, "CMD", data, label, 3)
        if name == "CTRL":
            await expect(env, "STATUS", STATUS_IDLE | STATUS_RUN, label)
        if name == "SEM[2]":
            await expect(env, "SEM", data, label, 2)
        if name == "SEM_POST":
            await expect(env, "SEM", 15 << 8 | 1, label, 4)
        env.log.info("%s: PREADY at the %d-th falling edge after the release", label, cycles)

    # the engine works after the last of them
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.preload([(0x04000, env.np_rng.integers(0, 256, 0x400, dtype=np.uint8).tobytes())])
    await env.run_stream([mm.dma(dir_store=1, axi_addr=0x190000, spad_addr=0x04000, row_bytes=0x400, rows=1,
                                 tag=4)])
    await env.check("reset_releases_access", final=True)
    env.finish()


# halt from an illegal push while every list runs

@cocotb.test()
async def halt_while_running(dut):
    """An illegal push with halt_on_error set, while commands of every list run, clears run. Started commands
    complete and the rest stay queued, so LAST_TAG, QUEUE and PERF[11] agree on the number started in each list,
    no engine stays busy, and STATUS reads quiet and halted without idle. Setting run again completes the rest."""
    env = make_env(dut, "halt_while_running", backpressure=0.3)
    await env.start()
    rng = env.rng
    gemm, loads, unpacks = bank_setup(env, 0x02000)
    store_area = 0x08000
    loads.append((store_area, env.np_rng.integers(0, 256, 0x2000, dtype=np.uint8).tobytes()))
    await env.preload(loads)
    await env.run_stream(unpacks + [matmul(1, 20 + block, 1, 0x10 + block) for block in range(4)])

    # with run clear, lists of independent commands: DMA areas of their own, unpacks into bank 1 without release,
    # math from bank 0 into half 0, packs of half 1
    await env.write_ok(reg("CTRL"), 0)
    lists = [[] for _ in range(5)]
    for index in range(rng.randint(8, 12)):
        row_bytes, rows = 16 * rng.randint(4, 64), rng.randint(1, 4)
        if index % 3 == 2:
            command = mm.dma(dir_store=1, axi_addr=0x180000 + 0x2000 * index, spad_addr=store_area,
                             row_bytes=row_bytes, rows=rows, axi_stride=0x800, spad_stride=0x800, tag=0x40 + index)
        else:
            env.stage_axi(0x100000 + 0x2000 * index, env.np_rng.integers(0, 256, 0x2000, dtype=np.uint8).tobytes())
            command = mm.dma(dir_store=0, axi_addr=0x100000 + 0x2000 * index, spad_addr=0x40000 + 0x2000 * index,
                             row_bytes=row_bytes, rows=rows, axi_stride=0x800, spad_stride=0x800, tag=0x40 + index)
        lists[mm.ENG_DMA].append(command)
    for unit in range(2):
        for index in range(rng.randint(4, 8)):
            lists[mm.ENG_UNPACK_A + unit].append(
                mm.unpack(unit_b=unit, in_fmt=mm.IN_BF16, release_step=0, spad_addr=gemm.a_addr, row_stride=32,
                          slot_stride=32, step_stride=0, count=1, k_steps=rng.randint(4, 12),
                          tag=0x60 + 0x10 * unit + index))
    for index in range(rng.randint(8, 14)):
        lists[mm.ENG_MATH].append(matmul(0, index % 8, rng.randint(16, 64), 0x80 + index, clear=int(index < 8)))
    for index in range(rng.randint(4, 8)):
        lists[mm.ENG_PACK].append(mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=20,
                                          m_count=4, n_count=1, m_stride=1, spad_addr=0x60000 + 0x1000 * index,
                                          row_stride=64, tag=0xA0 + index))
    order = [command for group in itertools.zip_longest(*lists) for command in group if command is not None]
    for command in order:
        await env.push(command)
    bytes_before = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))

    # run, then the illegal push
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    await ClockCycles(dut.clk, rng.randint(20, 120))
    await env.push(mm.encode(0, tag=0xEE))
    status = await env.read(reg("STATUS"))
    if status & (STATUS_RUN | STATUS_HALTED) != STATUS_HALTED:
        env.fail(f"STATUS {status:#x} after an illegal push with halt_on_error, expected halted and run clear")
    await expect(env, "CTRL", CTRL_HALT_ON_ERROR, "after the halt")
    await env.wait_idle(mask=STATUS_QUIET, poll=8, limit=20_000)
    await ClockCycles(dut.clk, 3000)

    # the started commands of each list have completed, and no other starts
    queues = [await env.read(reg("QUEUE", engine)) for engine in range(5)]
    counts = [queue & 0x7F for queue in queues]
    busy = [await env.read(reg("PERF", PERF_BUSY + engine)) for engine in range(5)]
    moved = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))
    await ClockCycles(dut.clk, 500)
    label = "halted while running"
    for engine in range(5):
        await expect(env, "QUEUE", queues[engine], f"{label}, 500 cycles later", engine)
        await expect(env, "PERF", busy[engine], f"{label}, no engine busy", PERF_BUSY + engine)
        started = len(lists[engine]) - counts[engine]
        if started < 0:
            env.fail(f"{label}: QUEUE[{engine}] count {counts[engine]} above the {len(lists[engine])} pushed")
            continue
        if started:
            await expect(env, "LAST_TAG", VALID | lists[engine][started - 1].tag, f"{label}, {started} started",
                         engine)
    started_dma = max(0, len(lists[mm.ENG_DMA]) - counts[mm.ENG_DMA])
    expected_bytes = bytes_before + sum(c.rows * c.row_bytes for c in lists[mm.ENG_DMA][:started_dma])
    if moved != expected_bytes:
        env.fail(f"{label}: PERF[11] {moved}, expected {expected_bytes} for the first {started_dma} DMA commands")
    await expect(env, "STATUS", STATUS_QUIET | STATUS_HALTED if any(counts) else STATUS_IDLE | STATUS_QUIET |
                 STATUS_HALTED, label)
    env.log.info("halted with %s of %s commands left in the lists", counts, [len(group) for group in lists])
    if not any(counts) or all(len(group) == count for group, count in zip(lists, counts)):
        env.fail(f"the halt left {counts} commands queued; the case does not reach a halt while running")

    # run again
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    await expect(env, "STATUS", STATUS_IDLE | STATUS_RUN, "after run was set again")
    for engine in range(5):
        await expect(env, "LAST_TAG", VALID | lists[engine][-1].tag, "after run was set again", engine)
    await env.check("halt_while_running", final=True)
    env.finish()


# STATUS.idle and STATUS.quiet against AXI bursts outstanding

class BurstWatch:
    """Read and write bursts outstanding at the start of each cycle, from the handshakes at the ports."""

    def __init__(self, env):
        self.env = env
        self.reads = self.writes = 0
        self.last_response = 0
        self.requests = 0
        self.task = cocotb.start_soon(self._run())

    @property
    def outstanding(self):
        return self.reads + self.writes

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            await Timer(1, unit="ps")
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.reads += 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.writes += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.reads -= 1
                self.last_response = self.env.cycle
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.writes -= 1
                self.last_response = self.env.cycle
            if int(dut.m_axi_arvalid.value) or int(dut.m_axi_awvalid.value) or int(dut.m_axi_wvalid.value):
                self.requests += 1


async def read_status(env, watch):
    """STATUS and the bursts outstanding in the cycle in which the read's data is presented."""
    dut = env.dut
    if not env.apb.idle:
        await env.apb.wait()
    await FallingEdge(dut.clk)
    dut.s_apb_psel.value = 1
    dut.s_apb_penable.value = 0
    dut.s_apb_pwrite.value = 0
    dut.s_apb_paddr.value = reg("STATUS")
    await RisingEdge(dut.clk)
    dut.s_apb_penable.value = 1
    while True:
        await FallingEdge(dut.clk)
        if int(dut.s_apb_pready.value):
            break
    # the handshakes of this cycle complete at its end, so the count before them applies
    outstanding = watch.outstanding
    await Timer(2, unit="ps")
    value = int(dut.s_apb_prdata.value)
    await RisingEdge(dut.clk)
    dut.s_apb_psel.value = 0
    dut.s_apb_penable.value = 0
    return value, outstanding


@cocotb.test()
async def status_against_axi(dut):
    """STATUS read back to back through random DMA traffic under AXI stalls, some of it failing, with run cleared
    in mid-traffic. A read that shows quiet or idle must find no burst outstanding, and then LAST_TAG[0], QUEUE[0]
    and PERF[11] must show every started DMA command complete. Quiet must be followed by no AXI request, and it
    must come soon after the last response."""
    env = make_env(dut, "status_against_axi", backpressure=0.5)
    await env.start()
    rng = env.rng
    spad_source = 0x10000
    await env.preload([(spad_source, env.np_rng.integers(0, 256, 0x4000, dtype=np.uint8).tobytes())])
    watch = BurstWatch(env)
    delays = []
    quiet_reads = idle_reads = busy_reads = 0
    tag = 0
    for round_index in range(6):
        commands = []
        for index in range(rng.randint(4, 10)):
            store = rng.random() < 0.4
            row_bytes, rows = 16 * rng.randint(1, 48), rng.randint(1, 4)
            axi_addr = 0x100000 + 0x10000 * (round_index % 3) + 0x1000 * index + 16 * rng.randint(0, 8)
            if not store:
                env.stage_axi(axi_addr, env.np_rng.integers(0, 256, 0x800, dtype=np.uint8).tobytes())
            if rng.random() < 0.2:
                beat = (axi_addr + 32 * rng.randint(0, row_bytes // 32)) & ~31
                resp = rng.choice((mm.RESP_SLVERR, mm.RESP_DECERR))
                env.axi.errors.ranges.append((beat, beat + 32, resp))
                env.model.add_axi_error(beat, beat + 32, resp)
            spad_addr = spad_source if store else 0x40000 + 0x1000 * index
            commands.append(mm.dma(dir_store=int(store), axi_addr=axi_addr, spad_addr=spad_addr,
                                   row_bytes=row_bytes, rows=rows, axi_stride=0x400, spad_stride=0x400,
                                   tag=tag & 0xFF))
            tag += 1
        bytes_before = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        for command in commands:
            await env.push(command)

        # run cleared in mid-traffic, then STATUS until quiet
        await ClockCycles(dut.clk, rng.randint(0, 60))
        await env.write_ok(reg("CTRL"), 0)
        label = f"round {round_index}, run cleared"
        for _ in range(20_000):
            status, outstanding = await read_status(env, watch)
            if status & STATUS_QUIET:
                break
            busy_reads += 1
        else:
            env.fail(f"{label}: STATUS never read quiet")
        quiet_reads += 1
        delays.append(env.cycle - watch.last_response)
        if outstanding or status & STATUS_RUN:
            env.fail(f"{label}: STATUS {status:#x} with {outstanding} bursts outstanding")
        requests = watch.requests
        count = await env.read(reg("QUEUE", mm.ENG_DMA)) & 0x7F
        started = len(commands) - count
        moved = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))
        expected = bytes_before + sum(c.rows * c.row_bytes for c in commands[:started])
        if moved != expected:
            env.fail(f"{label}: PERF[11] {moved} at quiet, expected {expected} for {started} started commands")
        if started:
            await expect(env, "LAST_TAG", VALID | commands[started - 1].tag, f"{label}, {started} started")
        await ClockCycles(dut.clk, 100)
        if watch.requests != requests:
            env.fail(f"{label}: AXI requests after STATUS read quiet")
        if watch.outstanding:
            env.fail(f"{label}: {watch.outstanding} bursts outstanding after quiet")

        # run set again, then STATUS until idle
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        label = f"round {round_index}, run set again"
        for _ in range(20_000):
            status, outstanding = await read_status(env, watch)
            if status & STATUS_IDLE:
                break
            if status & STATUS_QUIET:
                env.fail(f"{label}: STATUS {status:#x} reads quiet with run set")
            busy_reads += 1
        else:
            env.fail(f"{label}: STATUS never read idle")
        idle_reads += 1
        if outstanding:
            env.fail(f"{label}: STATUS {status:#x} with {outstanding} bursts outstanding")
        await expect(env, "QUEUE", 48 << 16, label, mm.ENG_DMA)
        await expect(env, "LAST_TAG", VALID | commands[-1].tag, label)
        await expect(env, "PERF", bytes_before + sum(c.rows * c.row_bytes for c in commands), label,
                     env_module.PERF_DMA_BYTES)
        await env.wait_idle()
        await env.check(f"status_against_axi_{round_index}")
    env.log.info("%d reads before quiet or idle, %d quiet and %d idle; quiet came %s cycles after the last response",
                 busy_reads, quiet_reads, idle_reads, delays)
    if max(delays) > 64:
        env.fail(f"STATUS read quiet up to {max(delays)} cycles after the last AXI response")
    if busy_reads < 12:
        env.fail(f"only {busy_reads} STATUS reads met traffic; the case does not reach it")
    watch.task.cancel()
    env.finish()


# pytest entry points, on the build of test_top

def run_reset(testcase):
    run_top_level("test_reset_spec", testcase, SEEDS[testcase], ROWS)


def test_reset_keeps_rams():
    run_reset("reset_keeps_rams")


def test_reset_whole_halves():
    run_reset("reset_whole_halves")


def test_reset_cuts_engines():
    run_reset("reset_cuts_engines")


def test_reset_operand_file():
    run_reset("reset_operand_file")


def test_reset_releases_access():
    run_reset("reset_releases_access")


def test_reset_short_pulse():
    run_reset("reset_short_pulse")


def test_halt_while_running():
    run_reset("halt_while_running")


def test_status_against_axi():
    run_reset("status_against_axi")

import json
import re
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
from mxu_env import CTRL_HALT_ON_ERROR, CTRL_RUN, MxuEnv, reg  # noqa: E402
from mxu_runner import REPO, probe_seeds, run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "top_cases.json").read_text())
HEADER = REPO / "sw" / "mxu_regs.h"
ROWS = streams.ROWS
UTILIZATION_TARGET = 0.90
AXI_OUT = 0x180000


def case(name):
    return CASES[name]


def make_env(dut, name, **options):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, **options)


async def load_gemm_inputs(env, gemm, a_bits, b_bits):
    await env.preload([(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))])


# end to end

@cocotb.test()
async def gemm_64_bf16(dut):
    env = make_env(dut, "gemm_64_bf16")
    await env.start()
    gemm = Gemm(64, 64, 64, a_addr=0x00000, b_addr=0x04000, c_addr=0x08000)
    a_bits = float_bits(env.np_rng, (64, 64), mm.IN_BF16, spread=12)
    b_bits = float_bits(env.np_rng, (64, 64), mm.IN_BF16, spread=12)
    env.stage_axi(0x000000, gemm.a_image(a_bits))
    env.stage_axi(0x004000, gemm.b_image(b_bits))
    commands = streams.dma_gemm_stream(gemm, 0x000000, 0x004000, AXI_OUT)
    cycles = await env.run_stream(commands)
    env.log.info("gemm 64x64x64 BF16 end to end: %d cycles", cycles)
    dma_bytes = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))
    if dma_bytes != env.model.status.dma_bytes:
        env.fail(f"PERF dma bytes {dma_bytes}, expected {env.model.status.dma_bytes}")
    issued = await env.read(reg("PERF", env_module.PERF_ISSUED))
    if issued != env.model.status.issued:
        env.fail(f"PERF issued {issued}, expected {env.model.status.issued}")
    for engine, tag in ((0, 12), (1, 1), (2, 2), (3, 3), (4, 4)):
        last = await env.read(reg("LAST_TAG", engine))
        if last != (1 << 31) | tag:
            env.fail(f"LAST_TAG[{engine}] {last:#x}, expected valid tag {tag}")
    await env.check("gemm_64_bf16", final=True)
    env.finish()


async def utilization_run(dut, name):
    """Runs four back-to-back 64x64x64 one-pass BF16 GEMMs, halves alternating, from the scratchpad.

    Returns the environment, the perf counters and the cycles from the first issue to the last.
    """
    env = make_env(dut, name, backpressure=0)
    await env.start(run=False)
    gemms, loads = [], []
    for index in range(4):
        gemm = Gemm(64, 64, 64, a_addr=0x2000 * index, b_addr=0x10000 + 0x2000 * index,
                    c_addr=0x20000 + 0x4000 * index, half=index % 2,
                    tags=[4 * index + t for t in range(4)])
        a_bits = float_bits(env.np_rng, (64, 64), mm.IN_BF16, spread=6)
        b_bits = float_bits(env.np_rng, (64, 64), mm.IN_BF16, spread=6)
        loads += [(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))]
        gemms.append(gemm)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.preload(loads)
    await env.write_ok(reg("CTRL"), 0)

    # half h is free (semaphore h) and computed (semaphore 2 + h); math of GEMM g waits for pack of g - 2
    commands = []
    for index, gemm in enumerate(gemms):
        half = index % 2
        wait = dict(wait_en=1, wait_sem=half) if index >= 2 else {}
        commands += [gemm.unpack_a(), gemm.unpack_b(), gemm.math(post_en=1, post_sem=2 + half, **wait),
                     gemm.pack(wait_en=1, wait_sem=2 + half, post_en=1, post_sem=half)]
    await env.push_all(commands)
    await env.write_ok(reg("PERF_CLEAR"), 1)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=64)
    perf = await env.perf()
    env.log.info("perf counters: %s", dict(zip(env_module.PERF_NAMES, perf)))
    issued = perf[env_module.PERF_ISSUED]
    if issued != env.model.status.issued:
        env.fail(f"PERF issued {issued}, the stream has {env.model.status.issued} instructions")

    # the issue span is counted by the cover module bound into mxu_top since the last reset
    cover = dut.u_top.u_cover
    counted = int(cover.issued_q.value)
    if counted != issued:
        env.fail(f"{counted} issues counted since reset, PERF issued {issued}")
    span = int(cover.last_issue_q.value) - int(cover.first_issue_q.value) + 1 if counted else 0
    await env.check(name, final=True)
    return env, perf, span


@cocotb.test()
async def utilization(dut):
    env, perf, _ = await utilization_run(dut, "utilization")
    active, issued = perf[env_module.PERF_MATH_ACTIVE], perf[env_module.PERF_ISSUED]
    figure = issued / active if active else 0.0
    env.log.info("utilization: %d instructions issued over %d math-active cycles = %.1f%% (target %.0f%%)",
                 issued, active, 100 * figure, 100 * UTILIZATION_TARGET)
    if figure < UTILIZATION_TARGET:
        env.fail(f"utilization {100 * figure:.1f}% is below the {100 * UTILIZATION_TARGET:.0f}% target")
    env.finish()


@cocotb.test()
async def utilization_strict(dut):
    """Issued instructions over every cycle from the first issue of the first GEMM to the last of the fourth."""
    env, perf, span = await utilization_run(dut, "utilization_strict")
    issued = perf[env_module.PERF_ISSUED]
    figure = issued / span if span else 0.0
    env.log.info("strict utilization: %d instructions issued over %d cycles from first to last issue = %.1f%% "
                 "(target %.0f%%)", issued, span, 100 * figure, 100 * UTILIZATION_TARGET)
    if figure < UTILIZATION_TARGET:
        env.fail(f"strict utilization {100 * figure:.1f}% is below the {100 * UTILIZATION_TARGET:.0f}% target")
    env.finish()


def random_gemm(seed):
    rng = np.random.default_rng(seed)
    in_fmt = (mm.IN_BF16, mm.IN_FP16)[int(rng.integers(0, 2))]
    m_blocks, n_tiles, k_steps = int(rng.integers(1, 9)), int(rng.integers(1, 5)), int(rng.integers(1, 7))
    transpose = bool(rng.random() < 0.4)
    a_columns = 16 * k_steps if transpose else 16 * n_tiles
    gemm = Gemm(ROWS * m_blocks, 16 * n_tiles, 16 * k_steps, in_fmt=in_fmt, passes=int(rng.integers(1, 5)),
                transpose=transpose,
                a_stride=streams.align(2 * a_columns) + 16 * int(rng.integers(0, 5)),
                b_stride=streams.align(32 * k_steps) + 16 * int(rng.integers(0, 5)),
                c_stride=64 * n_tiles + 16 * int(rng.integers(0, 5)),
                half=int(rng.integers(0, 2)), acc_base=int(rng.integers(0, 32)),
                m_stride=int(rng.integers(1, 32)), n_stride=int(rng.integers(1, 32)),
                a_base=int(rng.integers(0, 5 - n_tiles)), b_base=int(rng.integers(0, 9 - m_blocks)))
    gemm.a_addr = 16 * int(rng.integers(0, 0x1000))
    gemm.b_addr = 0x20000 + 16 * int(rng.integers(0, 0x1000))
    gemm.c_addr = 0x40000 + 16 * int(rng.integers(0, 0x1000))
    a_bits = float_bits(rng, (gemm.k, gemm.n), in_fmt, spread=int(rng.integers(2, 20)))
    b_bits = float_bits(rng, (gemm.m, gemm.k), in_fmt, spread=int(rng.integers(2, 20)))
    return gemm, a_bits, b_bits


@cocotb.test()
async def gemm_random(dut):
    env = make_env(dut, "gemm_random")
    await env.start()
    seeds = probe_seeds(case("gemm_random")["gemm_seeds"])
    for seed in seeds:
        gemm, a_bits, b_bits = random_gemm(seed)
        env.log.info("gemm seed %d: m %d n %d k %d format %d passes %d transpose %d half %d acc base %d "
                     "strides %d/%d", seed, gemm.m, gemm.n, gemm.k, gemm.in_fmt, gemm.passes, gemm.transpose,
                     gemm.half, gemm.acc_base, gemm.m_stride, gemm.n_stride)
        await load_gemm_inputs(env, gemm, a_bits, b_bits)
        await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))
        await env.check(f"gemm_random_seed{seed}", final=seed == seeds[-1])
    env.finish()


@cocotb.test()
async def elementwise(dut):
    env = make_env(dut, "elementwise")
    await env.start()
    rng = env.np_rng
    written = np.zeros((2, 32), dtype=bool)
    for round_index, (in_fmt, opnd_fmt) in enumerate(((mm.IN_BF16, mm.OPND_EXP8), (mm.IN_FP16, mm.OPND_FP16))):
        a_addr, b_addr = 0x10000 * round_index, 0x10000 * round_index + 0x8000
        a_bits = float_bits(rng, (128, 16), in_fmt, spread=10)
        b_bits = float_bits(rng, (128, 16), in_fmt, spread=10)
        await env.preload([(a_addr, streams.matrix_image(a_bits, 2, 48)),
                           (b_addr, streams.matrix_image(b_bits, 2, 32))])
        commands = [
            mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=48,
                      slot_stride=16 * 48, step_stride=64 * 48, count=4, k_steps=2),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=32,
                      slot_stride=ROWS * 32, step_stride=64 * 32, count=8, k_steps=2),
        ]
        for step in range(2):
            count = 5
            for index in range(count):
                op = int(rng.choice([mm.ELWMUL, mm.ELWADD, mm.ELWSUB]))
                m_count = int(rng.integers(1, 9))
                half = int(rng.integers(0, 2))
                acc_base, m_stride = int(rng.integers(0, 32)), int(rng.integers(0, 32))
                blocks = [(acc_base + m * m_stride) % 32 for m in range(m_count)]
                clear = int(not written[half, blocks].all() or rng.random() < 0.3)
                written[half, blocks] = True
                commands.append(mm.math(
                    op=op, opnd_fmt=opnd_fmt, acc_fmt=mm.ACC_FP32, clear=clear, release_step=int(index == count - 1),
                    passes=int(rng.integers(1, 5)) if op == mm.ELWMUL else 1, m_count=m_count, n_count=1,
                    half=half, k_steps=1, acc_base=acc_base, m_stride=m_stride,
                    b_base=int(rng.integers(0, 8)), b_stride=int(rng.integers(0, 8)),
                    a_base=int(rng.integers(0, 64 // ROWS)), a_stride=int(rng.integers(0, 64)),
                    tag=16 * round_index + 4 * step + index))
        await env.run_stream(commands)
        await env.check(f"elementwise_round{round_index}", final=round_index == 1)
    env.finish()


@cocotb.test()
async def unpack_a_before_b(dut):
    env = make_env(dut, "unpack_a_before_b")
    await env.start()
    first = Gemm(32, 32, 64, a_addr=0x00000, b_addr=0x04000, c_addr=0x08000, half=0, tags=[1, 2, 3, 4])
    second = Gemm(32, 32, 64, a_addr=0x10000, b_addr=0x14000, c_addr=0x18000, half=1, tags=[5, 6, 7, 8])
    for gemm in (first, second):
        await load_gemm_inputs(env, gemm, float_bits(env.np_rng, (64, 32), mm.IN_BF16),
                               float_bits(env.np_rng, (32, 64), mm.IN_BF16))
    commands = [first.unpack_a(), second.unpack_a(), first.unpack_b(), second.unpack_b(),
                first.math(post_en=1, post_sem=0), second.math(post_en=1, post_sem=1),
                first.pack(wait_en=1, wait_sem=0), second.pack(wait_en=1, wait_sem=1)]
    cycles = await env.run_stream(commands, limit=20_000)
    env.log.info("all A unpacks before all B unpacks (K = 4 steps): done in %d cycles", cycles)
    await env.check("unpack_a_before_b", final=True)
    env.finish()


# reset

def traffic(env, base_axi, base_spad, count, first_store=0):
    commands, stores = [], []
    for index in range(count):
        store = index % 3 == 2 - 2 * first_store
        axi_addr = base_axi + 0x8000 * index
        spad_addr = base_spad + 0x4000 * (index % 4)
        commands.append(mm.dma(dir_store=int(store), axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=0x400,
                               rows=16, axi_stride=0x800, spad_stride=0x400, tag=index))
        if store:
            stores.append((axi_addr, 16, 0x800, 0x400))
    return commands, stores


def forget_stores(env, stores):
    for axi_addr, rows, stride, length in stores:
        for r in range(rows):
            env.model.axi_defined[axi_addr + r * stride:axi_addr + r * stride + length] = False


async def small_gemm_stream(env, label, axi_in, axi_out):
    gemm = Gemm(16, 32, 32, a_addr=0x30000, b_addr=0x31000, c_addr=0x32000, tags=[21, 22, 23, 24])
    env.stage_axi(axi_in, gemm.a_image(float_bits(env.np_rng, (32, 32), mm.IN_BF16)))
    env.stage_axi(axi_in + 0x1000, gemm.b_image(float_bits(env.np_rng, (16, 32), mm.IN_BF16)))
    commands = [
        mm.dma(dir_store=0, axi_addr=axi_in, spad_addr=gemm.a_addr, row_bytes=32 * gemm.a_stride, rows=1,
               post_en=1, post_sem=0, tag=30),
        mm.dma(dir_store=0, axi_addr=axi_in + 0x1000, spad_addr=gemm.b_addr, row_bytes=16 * gemm.b_stride, rows=1,
               post_en=1, post_sem=1, tag=31),
        gemm.unpack_a(wait_en=1, wait_sem=0), gemm.unpack_b(wait_en=1, wait_sem=1),
        gemm.math(post_en=1, post_sem=2), gemm.pack(wait_en=1, wait_sem=2, post_en=1, post_sem=3),
        mm.dma(dir_store=1, axi_addr=axi_out, spad_addr=gemm.c_addr, row_bytes=128, rows=16, axi_stride=128,
               spad_stride=128, wait_en=1, wait_sem=3, tag=32),
    ]
    await env.run_stream(commands)
    await env.check(label, final=True)


class AxiWatch:
    """Counts read bursts outstanding and write beats into the current burst, sampled mid-cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = 0
        self.beats = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.reads += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.reads -= 1
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.beats = 0 if int(dut.m_axi_wlast.value) else self.beats + 1

    async def wait_for(self, condition, limit):
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            if condition(self):
                break
        self.task.cancel()
        return condition(self)


@cocotb.test()
async def reset_mid_traffic(dut):
    env = make_env(dut, "reset_mid_traffic", backpressure=0.5)
    await env.start()
    phases = (("eight read bursts outstanding", 0, lambda watch: watch.reads >= 8),
              ("a write burst half sent", 1, lambda watch: watch.beats > 0))
    for phase, (name, first_store, condition) in enumerate(phases):
        await env.preload([(0x40000, env.np_rng.integers(0, 256, 0x10000, dtype=np.uint8).tobytes())])
        commands, stores = traffic(env, 0x100000, 0x40000, 12, first_store)
        await env.write_ok(reg("CTRL"), 0)
        await env.push_all(commands)
        watch = AxiWatch(dut)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        if await watch.wait_for(condition, 4000):
            env.log.info("reset asserted with %s (%d reads outstanding, %d write beats into a burst)", name,
                         watch.reads, watch.beats)
        else:
            env.fail(f"traffic never reached {name}; reset asserted anyway")
        first_access = await env.reset(cycles=6, memory=True)
        env.log.info("first APB access after reset completed %s cycles after rst_n rose", first_access)
        forget_stores(env, stores)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await small_gemm_stream(env, f"reset_mid_traffic_phase{phase}", 0x060000, AXI_OUT)
    env.finish()


@cocotb.test()
async def reset_after_drain(dut):
    env = make_env(dut, "reset_after_drain", backpressure=0.4)
    await env.start()
    await env.preload([(0x40000, env.np_rng.integers(0, 256, 0x10000, dtype=np.uint8).tobytes())])
    commands, stores = traffic(env, 0x100000, 0x40000, 9)
    await env.push_all(commands)
    await ClockCycles(dut.clk, 300)
    await env.write_ok(reg("CTRL"), 0)
    drained = await env.wait_idle(limit=20_000, poll=8, mask=env_module.STATUS_QUIET)
    env.log.info("STATUS.quiet %d cycles after run was cleared", drained)
    for _ in range(200):
        await FallingEdge(dut.clk)
        for name in ("m_axi_arvalid", "m_axi_awvalid", "m_axi_wvalid"):
            if int(getattr(dut, name).value):
                env.fail(f"{name} high while STATUS.quiet and run clear")
    if not all(channel.empty() for channel in env.axi.channels):
        env.fail("AXI memory model still holds transactions after STATUS.quiet")
    first_access = await env.reset(cycles=6, memory=False)
    env.log.info("first APB access after reset completed %s cycles after rst_n rose", first_access)
    forget_stores(env, stores)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await small_gemm_stream(env, "reset_after_drain", 0x060000, AXI_OUT)
    env.finish()


# dma errors

@cocotb.test()
async def dma_errors(dut):
    scenario = case("dma_errors")
    env = make_env(dut, "dma_errors")
    await env.start()
    await env.preload([(0x1000, env.np_rng.integers(0, 256, 0x400, dtype=np.uint8).tobytes())])
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    await env.sem_write(4, 0, 15)
    commands = []
    for tag, entry in enumerate(scenario["commands"]):
        axi_addr, spad_addr = int(entry["axi"], 16), int(entry["spad"], 16)
        if entry["error_row"] is not None:
            start = axi_addr + 0x1000 * entry["error_row"]
            resp = {"SLVERR": mm.RESP_SLVERR, "DECERR": mm.RESP_DECERR}[entry["resp"]]
            env.axi.errors.ranges.append((start, start + entry["row_bytes"], resp))
            env.model.add_axi_error(start, start + entry["row_bytes"], resp)
        commands.append(mm.dma(dir_store=entry["store"], axi_addr=axi_addr, spad_addr=spad_addr,
                               row_bytes=entry["row_bytes"], rows=entry["rows"], axi_stride=0x1000,
                               spad_stride=entry["row_bytes"], tag=0x40 + tag, post_en=1, post_sem=4))
    await env.run_stream(commands)
    expected = env.model.status.dma_errors
    env.log.info("%d of %d DMA commands fail", len(expected), len(commands))

    status = await env.read(reg("DMA_ERR_STATUS"))
    held, overflow, dropped = status & 0xF, status >> 8 & 1, status >> 16
    if (held, overflow, dropped) != (8, 1, len(expected) - 8):
        env.fail(f"DMA_ERR_STATUS {status:#x}: held {held} overflow {overflow} dropped {dropped}, "
                 f"expected 8, 1, {len(expected) - 8}")
    semaphore = await env.read(reg("SEM", 4))
    if semaphore & 0xF != env.model.sem_value[4]:
        env.fail(f"SEM[4] {semaphore:#x}: {semaphore & 0xF} posts, expected {env.model.sem_value[4]}")
    last = await env.read(reg("LAST_TAG", 0))
    if last != (1 << 31) | (0x40 + len(commands) - 1):
        env.fail(f"LAST_TAG[0] {last:#x}")
    irq = await env.read(reg("IRQ_STATUS"))
    if irq & 0x120 != 0x120 or not int(dut.irq.value):
        env.fail(f"IRQ_STATUS {irq:#x} (DMA error and log overflow expected), irq {dut.irq.value}")
    for index, record in enumerate(expected[:8]):
        seen = await env.read_error_record()
        if seen != (record.tag, record.resp, record.addr):
            env.fail(f"error record {index}: tag {seen[0]:#x} resp {seen[1]} addr {seen[2]:#x}, expected tag "
                     f"{record.tag:#x} resp {record.resp} addr {record.addr:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    status = await env.read(reg("DMA_ERR_STATUS"))
    if status != (1 << 8) | ((len(expected) - 8) << 16):
        env.fail(f"DMA_ERR_STATUS {status:#x} after popping every record")
    await env.write_ok(reg("DMA_ERR_POP"), 2)
    status = await env.read(reg("DMA_ERR_STATUS"))
    if status != 0:
        env.fail(f"DMA_ERR_STATUS {status:#x} after clearing the overflow")
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await ClockCycles(dut.clk, 2)
    if await env.read(reg("IRQ_STATUS")) or int(dut.irq.value):
        env.fail("IRQ_STATUS or irq still set after W1C")

    # halt on error
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    env.axi.errors.ranges.append((0x01E000, 0x01E100, mm.RESP_SLVERR))
    env.model.add_axi_error(0x01E000, 0x01E100, mm.RESP_SLVERR)
    await env.push(mm.dma(dir_store=0, axi_addr=0x01E000, spad_addr=0x8000, row_bytes=256, rows=1, tag=0x60))
    await env.wait_idle(mask=env_module.STATUS_HALTED)
    ctrl = await env.read(reg("CTRL"))
    if ctrl & CTRL_RUN:
        env.fail(f"CTRL {ctrl:#x}: run still set after a DMA error with halt_on_error")
    await env.push(mm.dma(dir_store=0, axi_addr=0x020000, spad_addr=0x9000, row_bytes=256, rows=2,
                          axi_stride=0x100, spad_stride=0x100, tag=0x61))
    await ClockCycles(dut.clk, 100)
    queue = await env.read(reg("QUEUE", 0))
    if queue & 0x7F != 1:
        env.fail(f"QUEUE[0] {queue:#x}: a command ran while halted")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    status = await env.read(reg("STATUS"))
    if status & env_module.STATUS_HALTED:
        env.fail(f"STATUS {status:#x}: halted not cleared by a CTRL write")
    await env.wait_idle()
    await env.write_ok(reg("DMA_ERR_POP"), 1)
    await env.check("dma_errors", final=True)
    env.finish()


# push refusal under load

@cocotb.test()
async def push_flood(dut):
    env = make_env(dut, "push_flood", backpressure=0.5)
    await env.start()
    loads = [mm.dma(dir_store=0, axi_addr=0x20000 + 0x100 * index, spad_addr=0x10000 + 0x40 * index, row_bytes=64,
                    rows=1, tag=index, **({"wait_en": 1, "wait_sem": 7} if index == 0 else {}))
             for index in range(80)]

    # the first load waits on a semaphore, so the list fills: one decode register and 48 pool entries
    for command in loads[:49]:
        await env.push(command, retry=False)
    reason = await env.push(loads[49], retry=False)
    if reason != mm.REFUSE_LIST_FULL:
        env.fail(f"push 50 to a stalled DMA list: reason {reason}, expected LIST_FULL")
    queue = await env.read(reg("QUEUE", mm.ENG_DMA))
    if queue != 49:
        env.fail(f"QUEUE[0] {queue:#x} with the list full, expected count 49 and room 0")

    # the other lists keep their reserved entries
    reason = await env.push(mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x60000, row_stride=32, count=1,
                                      k_steps=1, release_step=0, tag=0x90), retry=False)
    if reason != mm.REFUSE_NONE:
        env.fail(f"unpack push refused with reason {reason} while only the DMA list is full")

    # retry the refused push; its third refusal posts the semaphore that releases the list
    async def release(count):
        if count == 4:
            await env.write_ok(reg("SEM_POST"), 7)
            env.model.sem_post(7)

    await env.push(loads[49], on_refusal=release)
    if env.refusals < 4:
        env.fail(f"{env.refusals} refused pushes, expected the retried push to be refused three times")
    await env.push_all(loads[50:])
    await env.wait_idle()
    await env.check("push_flood", final=True)
    env.finish()


# registers

def parse_header(path):
    """MXU_<NAME>_OFFSET macros of the register header, evaluated (indexed ones at 0 and 1)."""
    text = path.read_text()
    offsets = {}
    for name, argument, body in re.findall(r"#define\s+MXU_(\w+?)_OFFSET(?:\((\w+)\))?\s+(.+)", text):
        body = re.sub(r"(0x[0-9a-fA-F]+|\d+)[uUlL]+", r"\1", body.split("//")[0].split("/*")[0]).strip()
        body = re.sub(r"\((?:unsigned|int|uint32_t|unsigned int)\)", "", body)
        if argument:
            offsets[name] = [eval(body, {"__builtins__": {}}, {argument: i}) for i in range(2)]
        else:
            offsets[name] = eval(body, {"__builtins__": {}}, {})
    return offsets


def check_header(env):
    if not HEADER.exists():
        env.fail(f"register header {HEADER.relative_to(REPO)} does not exist")
        return
    offsets = parse_header(HEADER)
    for name, (offset, count, _) in env_module.REGISTERS.items():
        candidates = [key for key in offsets if key == name or re.fullmatch(rf"{name}_?0", key)]
        if not candidates:
            env.fail(f"{HEADER.name} has no offset for {name}")
            continue
        value = offsets[candidates[0]]
        base = value[0] if isinstance(value, list) else value
        if isinstance(value, list) and value[1] - value[0] != 4:
            env.fail(f"{HEADER.name}: {name} offsets {value}, expected a stride of 4")
        if base != offset:
            env.fail(f"{HEADER.name}: {name} offset {base:#x}, expected {offset:#x}")
        # the accesses below use the header's offsets, as software would
        env_module.REGISTERS[name] = (base, count, env_module.REGISTERS[name][2])


def reset_value(name, index):
    if name == "ID":
        return 0x4D585530
    if name == "CONFIG":
        return ROWS | 10 << 8 | 4 << 16
    if name == "STATUS":
        return env_module.STATUS_IDLE | env_module.STATUS_QUIET
    if name == "POOL":
        return 64
    if name == "QUEUE":
        return 48 << 16
    if name == "SEM":
        return 15 << 8
    return 0


def legal_command(engine, tag):
    if engine == mm.ENG_DMA:
        return mm.dma(dir_store=0, axi_addr=0, spad_addr=0, row_bytes=16, rows=1, tag=tag)
    if engine in (mm.ENG_UNPACK_A, mm.ENG_UNPACK_B):
        return mm.unpack(unit_b=int(engine == mm.ENG_UNPACK_B), count=1, k_steps=1, tag=tag)
    if engine == mm.ENG_MATH:
        return mm.math(passes=1, m_count=1, n_count=1, k_steps=1, tag=tag)
    return mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, tag=tag)


@cocotb.test()
async def registers(dut):
    env = make_env(dut, "registers")
    await env.start(run=False)
    check_header(env)

    # reset values and write-only reads
    for name, (offset, count, access) in env_module.REGISTERS.items():
        for index in range(count):
            value, error = await env.read_checked(offset + 4 * index)
            if error:
                env.fail(f"read of {name}[{index}] answered PSLVERR")
            if name in ("CMD", "DMA_ERR_INFO", "DMA_ERR_ADDR_LO", "DMA_ERR_ADDR_HI"):
                continue
            if name == "PERF" and index == 0:
                if value == 0:
                    env.fail("PERF[0] (cycles) reads 0 after reset")
                continue
            if value != reset_value(name, index):
                env.fail(f"{name}[{index}] reads {value:#x} after reset, expected {reset_value(name, index):#x}")

    # unmapped offsets
    for offset in (0x002, 0x014, 0x01C, 0x034, 0x03C, 0x06C, 0x07C, 0x0A4, 0x0FC, 0x10C, 0x134, 0x13C, 0x148,
                   0x17C, 0x194, 0x1F8, 0x238, 0x300, 0x800, 0xFFC):
        _, read_error = await env.read_checked(offset)
        write_error = await env.write_checked(offset, 0xFFFFFFFF)
        if not (read_error and write_error):
            env.fail(f"unmapped offset {offset:#05x}: read PSLVERR {read_error}, write PSLVERR {write_error}")

    # writes to read-only registers
    for name, (offset, count, access) in env_module.REGISTERS.items():
        if access != "RO":
            continue
        before = await env.read(offset)
        error = await env.write_checked(offset, ~before)
        after = await env.read(offset)
        if not error:
            env.fail(f"write to read-only {name} did not answer PSLVERR")
        if name not in ("PERF", "STATUS") and after != before:
            env.fail(f"write to read-only {name} changed it from {before:#x} to {after:#x}")

    # partial strobes
    await env.write_ok(reg("CMD", 3), 0x12345678)
    for name, index, strb in (("CMD", 3, 0x3), ("CTRL", 0, 0x1), ("IRQ_ENABLE", 0, 0x8), ("SEM", 2, 0x1)):
        before = await env.read(reg(name, index))
        if not await env.write_checked(reg(name, index), 0xFFFFFFFF, strb=strb):
            env.fail(f"write to {name}[{index}] with PSTRB {strb:#x} did not answer PSLVERR")
        after = await env.read(reg(name, index))
        if after != before:
            env.fail(f"write to {name}[{index}] with PSTRB {strb:#x} changed it from {before:#x} to {after:#x}")

    # read-write registers
    for word in range(8):
        pattern = (0xA5C30F00 ^ (0x01010101 * word)) & 0xFFFFFFFF
        await env.write_ok(reg("CMD", word), pattern)
        if await env.read(reg("CMD", word)) != pattern:
            env.fail(f"CMD[{word}] does not read back {pattern:#x}")
    await env.write_ok(reg("CTRL"), CTRL_HALT_ON_ERROR)
    if (await env.read(reg("CTRL"))) & 3 != CTRL_HALT_ON_ERROR:
        env.fail("CTRL.halt_on_error does not read back")
    await env.write_ok(reg("CTRL"), 0)
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    if (await env.read(reg("IRQ_ENABLE"))) & 0x1FF != 0x1FF:
        env.fail("IRQ_ENABLE does not read back")
    for name in ("OVF_COUNT", "FLUSH_COUNT"):
        await env.write_ok(reg(name), 0x55)
        if await env.read(reg(name)) != 0:
            env.fail(f"a write to {name} does not clear it")

    # semaphores
    await env.sem_write(2, 3, 5)
    if await env.read(reg("SEM", 2)) != 0x503:
        env.fail("SEM[2] does not read back value 3, max 5")
    await env.sem_write(2, 6, 5)
    if await env.read(reg("SEM", 2)) != 0x503:
        env.fail("SEM[2] changed by a refused write")
    for expected_error in (False, False, True):
        error = await env.write_checked(reg("SEM_POST"), 2)
        if error != expected_error:
            env.fail(f"SEM_POST on SEM[2] {await env.read(reg('SEM', 2)):#x}: PSLVERR {error}")
    if await env.read(reg("SEM", 2)) != 0x505:
        env.fail("SEM[2] is not 5 of 5 after two host posts")
    await env.sem_write(2, 0, 15)

    # interrupts
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.write_ok(reg("IRQ_ENABLE"), 0)
    await env.push(mm.dma(dir_store=0, axi_addr=0, spad_addr=0, row_bytes=64, rows=1, irq=1, tag=0x21))
    await env.wait_idle()
    await ClockCycles(dut.clk, 2)
    if await env.read(reg("IRQ_STATUS")) != 1 or int(dut.irq.value):
        env.fail("DMA command with irq: IRQ_STATUS not 1, or irq high while disabled")
    await env.write_ok(reg("IRQ_ENABLE"), 1)
    await ClockCycles(dut.clk, 2)
    if not int(dut.irq.value):
        env.fail("irq low with IRQ_STATUS and IRQ_ENABLE bit 0 set")
    await env.write_ok(reg("IRQ_STATUS"), 1)
    await ClockCycles(dut.clk, 2)
    if await env.read(reg("IRQ_STATUS")) or int(dut.irq.value):
        env.fail("IRQ_STATUS bit 0 not cleared by W1C")
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    await env.preload([(0x100, bytes([0x80, 0x7F] * 32))])
    await env.push(mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x100, row_stride=0, count=1, k_steps=1,
                             irq=1, tag=0x22))
    await env.wait_idle()
    irq = await env.read(reg("IRQ_STATUS"))
    sticky = await env.read(reg("STICKY"))
    if irq != 0x82 or not sticky & 1:
        env.fail(f"unpack of infinities with irq: IRQ_STATUS {irq:#x} (expected 0x82), STICKY {sticky:#x}")

    # fp8 flush on either unpacker
    # E4M3 +-2^-9 with scale byte 9 has a scaled exponent of 0, and release_step 0 leaves both banks free
    await env.preload([(0x200, bytes([0x01, 0x81] * 128)), (0x300, bytes([9] * 16))])
    for unit_b in (0, 1):
        engine = mm.ENG_UNPACK_B if unit_b else mm.ENG_UNPACK_A
        label = f"E4M3 flush on unpacker {'B' if unit_b else 'A'} with irq"
        await env.write_ok(reg("STICKY"), 0x1FF)
        await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
        env.model.status.nan_inf = env.model.status.scale_sat = env.model.status.fp8_flush = False
        await env.push(mm.unpack(unit_b=unit_b, in_fmt=mm.IN_E4M3, spad_addr=0x200, row_stride=16, scale_addr=0x300,
                                 count=1, k_steps=1, release_step=0, irq=1, tag=0x23 + unit_b))
        await env.wait_idle()
        expected_sticky = env.model.status.sticky()
        if expected_sticky != env_module.STICKY_FP8_FLUSH:
            env.fail(f"{label}: the model gives STICKY {expected_sticky:#x}, not fp8_flush alone")
        expected_irq = 1 << engine | (env_module.IRQ_NUMERIC if expected_sticky else 0)
        irq = await env.read(reg("IRQ_STATUS"))
        sticky = await env.read(reg("STICKY"))
        if irq != expected_irq or sticky != expected_sticky:
            env.fail(f"{label}: IRQ_STATUS {irq:#x} (expected {expected_irq:#x}), "
                     f"STICKY {sticky:#x} (expected {expected_sticky:#x})")
    await env.write_ok(reg("STICKY"), 0x1FF)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.write_ok(reg("CTRL"), 0)

    # illegal pushes
    first = True
    for command in (mm.encode(0, tag=0x31), mm.dma(rows=0, row_bytes=16, tag=0x32),
                    mm.unpack(unit_b=1, transpose=1, count=1, k_steps=1, tag=0x33),
                    mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, m_count=1, n_count=1, spad_addr=8,
                            tag=0x34),
                    mm.math(op=mm.ELWADD, passes=2, m_count=1, n_count=1, k_steps=1, tag=0x35)):
        reason = await env.push(command, retry=False)
        illegal = await env.read(reg("ILLEGAL"))
        expected = mm.validate(command, ROWS)
        if first and illegal != (expected | command.opcode << 8 | command.tag << 16):
            env.fail(f"ILLEGAL {illegal:#x} after the first illegal push {command}")
        if not first and illegal & 0xFF0000 != 0x310000:
            env.fail(f"ILLEGAL {illegal:#x} changed by a later illegal push while STICKY.illegal was set")
        first = False
    irq = await env.read(reg("IRQ_STATUS"))
    sticky = await env.read(reg("STICKY"))
    if not irq & 0x40 or not sticky & env_module.STICKY_ILLEGAL:
        env.fail(f"after illegal pushes IRQ_STATUS {irq:#x}, STICKY {sticky:#x}")
    await env.write_ok(reg("STICKY"), env_module.STICKY_ILLEGAL)
    env.sticky_host &= ~env_module.STICKY_ILLEGAL
    command = mm.dma(rows=1, row_bytes=16, axi_addr=4, tag=0x36)
    await env.push(command, retry=False)
    if await env.read(reg("ILLEGAL")) != (mm.REFUSE_ALIGN | mm.OPC_DMA << 8 | 0x36 << 16):
        env.fail("ILLEGAL not captured again after STICKY.illegal was cleared")

    # halt on an illegal push
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    await env.push(mm.encode(15, tag=0x37), retry=False)
    ctrl, status = await env.read(reg("CTRL")), await env.read(reg("STATUS"))
    if ctrl & CTRL_RUN or not status & env_module.STATUS_HALTED:
        env.fail(f"illegal push with halt_on_error: CTRL {ctrl:#x}, STATUS {status:#x}")
    await env.write_ok(reg("CTRL"), 0)
    if (await env.read(reg("STATUS"))) & env_module.STATUS_HALTED:
        env.fail("STATUS.halted not cleared by a CTRL write")
    await env.write_ok(reg("STICKY"), 0x1FF)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)

    # pool reservation, with run clear so nothing drains
    pool = env_module.PoolModel()
    plan = [mm.ENG_DMA] * 50 + [mm.ENG_UNPACK_A] * 6 + [mm.ENG_UNPACK_B] * 6 + [mm.ENG_MATH] * 6 + \
        [mm.ENG_PACK] * 6 + [mm.ENG_DMA]
    for number, engine in enumerate(plan):
        expected = pool.push(engine)
        reason = await env.push(legal_command(engine, number & 0xFF), retry=False)
        if reason != expected:
            env.fail(f"push {number} to list {engine}: reason {reason}, expected {expected} "
                     f"(pool free {pool.free}, counts {pool.count})")
            break
        await ClockCycles(dut.clk, 4)
    for engine in range(5):
        queue = await env.read(reg("QUEUE", engine))
        expected = pool.count[engine] + int(pool.decode[engine]) | pool.room(engine) << 16
        if queue != expected:
            env.fail(f"QUEUE[{engine}] {queue:#x}, expected {expected:#x}")
    if await env.read(reg("POOL")) != pool.free:
        env.fail(f"POOL {await env.read(reg('POOL')):#x}, expected {pool.free}")
    sticky = await env.read(reg("STICKY"))
    if sticky != env_module.STICKY_REFUSED:
        env.fail(f"STICKY {sticky:#x} after refused pushes, expected only the refused bit")
    env.finish()


# formats beyond the first release

# a build with fewer rows runs each part in several rounds, so that it converts as many
# values as the ROWS = 8 build
FORMAT_ROUNDS = max(1, 8 // ROWS)


@cocotb.test()
async def formats(dut):
    env = make_env(dut, "formats")
    await env.start()
    rng = env.np_rng

    # fp32 slots packed to every output, wide exponents so conversions overflow and underflow
    for round_number in range(FORMAT_ROUNDS):
        gemm = Gemm(4 * ROWS, 64, 32, a_addr=0x00000, b_addr=0x02000, c_addr=0x04000, half=0)
        await load_gemm_inputs(env, gemm, float_bits(rng, (32, 64), mm.IN_BF16, spread=40),
                               float_bits(rng, (gemm.m, 32), mm.IN_BF16, spread=40))
        commands = streams.gemm_stream(gemm, math_post=0, pack_wait=0)
        for index, (out_fmt, relu) in enumerate(((mm.OUT_BF16, 0), (mm.OUT_FP16, 1), (mm.OUT_E4M3, 0),
                                                 (mm.OUT_E5M2, 1), (mm.OUT_FP16, 0))):
            commands.append(mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=out_fmt, relu=relu, acc_base=0,
                                    m_count=gemm.m_blocks, n_count=gemm.n_tiles, m_stride=gemm.m_stride, n_stride=1,
                                    spad_addr=0x08000 + 0x2000 * index, row_stride=128, tag=0x50 + index))
        await env.run_stream(commands)
        await env.check(f"formats_fp32_slots_{round_number}")

    # 16-bit accumulators
    for round_number in range(FORMAT_ROUNDS):
        for index, (acc_fmt, in_fmt, outs) in enumerate((
                (mm.ACC_BF16, mm.IN_BF16, (mm.OUT_BF16, mm.OUT_FP32, mm.OUT_FP16, mm.OUT_E4M3)),
                (mm.ACC_FP16, mm.IN_FP16, (mm.OUT_FP16, mm.OUT_FP32, mm.OUT_BF16, mm.OUT_E5M2)))):
            base = 0x10000 + 0x8000 * index
            gemm = Gemm(2 * ROWS, 32, 48, in_fmt=in_fmt, acc_fmt=acc_fmt, passes=2, a_addr=base,
                        b_addr=base + 0x1000, c_addr=base + 0x2000, half=1, acc_base=8 + 8 * index)
            await load_gemm_inputs(env, gemm, float_bits(rng, (48, 32), in_fmt, spread=8),
                                   float_bits(rng, (gemm.m, 48), in_fmt, spread=8))
            commands = streams.gemm_stream(gemm, math_post=0, pack_wait=0)
            for number, out_fmt in enumerate(outs):
                commands.append(mm.pack(half=1, slot_fmt=acc_fmt, out_fmt=out_fmt, acc_base=gemm.acc_base,
                                        m_count=gemm.m_blocks, n_count=gemm.n_tiles, m_stride=gemm.m_stride,
                                        n_stride=1, spad_addr=base + 0x3000 + 0x1000 * number, row_stride=128))
            await env.run_stream(commands)
        await env.check(f"formats_16_bit_accumulators_{round_number}")

    # fp8 and fp32 inputs
    await env.preload([(0x2F000, rng.integers(110, 140, 0x800).astype(np.uint8).tobytes())])
    for round_number in range(FORMAT_ROUNDS):
        for index, in_fmt in enumerate((mm.IN_E4M3, mm.IN_E5M2, mm.IN_FP32)):
            base = 0x20000 + 0x4000 * index
            gemm = Gemm(2 * ROWS, 32, 32, in_fmt=in_fmt, passes=4, a_addr=base, b_addr=base + 0x1000,
                        c_addr=base + 0x2000, scale_addr=0x2F000, half=0, acc_base=16 + 4 * index)
            await load_gemm_inputs(env, gemm, float_bits(rng, (32, 32), in_fmt),
                                   float_bits(rng, (gemm.m, 32), in_fmt))
            await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))
        await env.check(f"formats_fp8_and_fp32_inputs_{round_number}")

    # overflow, flush and the fp16 clamp, accumulated back to back into one block with the pass count changing
    specials = ((mm.IN_BF16, mm.ACC_FP32, 190, 6), (mm.IN_BF16, mm.ACC_FP32, 64, 2), (mm.IN_BF16, mm.ACC_BF16, 190, 6),
                (mm.IN_FP16, mm.ACC_FP16, 24, 6), (mm.IN_FP16, mm.ACC_FP16, 5, 3))
    for round_number in range(FORMAT_ROUNDS):
        for index, (in_fmt, acc_fmt, centre, spread) in enumerate(specials):
            base = 0x30000 + 0x1000 * index
            gemm = Gemm(ROWS, 16, 48, in_fmt=in_fmt, acc_fmt=acc_fmt, a_addr=base, b_addr=base + 0x800,
                        c_addr=base + 0xC00, half=1, acc_base=24 + index)
            await load_gemm_inputs(env, gemm, float_bits(rng, (48, 16), in_fmt, spread=spread, centre=centre),
                                   float_bits(rng, (gemm.m, 48), in_fmt, spread=spread, centre=centre))
            commands = [gemm.unpack_a(), gemm.unpack_b()]
            for step, passes in enumerate((2, 3, 1)):
                post = {"post_en": 1, "post_sem": 0} if step == 2 else {}
                commands.append(mm.math(op=mm.MATMUL, opnd_fmt=gemm.opnd_fmt, acc_fmt=acc_fmt,
                                        clear=int(step == 0), release_step=1, passes=passes, m_count=1, n_count=1,
                                        half=1, k_steps=1, acc_base=gemm.acc_base, tag=0x70 + step, **post))
            commands.append(gemm.pack(wait_en=1, wait_sem=0))
            await env.run_stream(commands)
        await env.check(f"formats_specials_{round_number}")

    # int8 into int32, packed as int32, fp32 and int8 with a per-column scale
    for round_number in range(FORMAT_ROUNDS):
        gemm = Gemm(2 * ROWS, 32, 64, in_fmt=mm.IN_INT8, acc_fmt=mm.ACC_INT32, a_addr=0x38000, b_addr=0x39000,
                    c_addr=0x3A000, half=1, acc_base=0)
        column_scales = (rng.integers(-3000, 3000, 32) & 0xFFFF) | (rng.integers(0, 20, 32) << 16)
        await env.preload([(0x3B000, column_scales.astype(np.uint32).tobytes())])
        await load_gemm_inputs(env, gemm, float_bits(rng, (64, 32), mm.IN_INT8),
                               float_bits(rng, (gemm.m, 64), mm.IN_INT8))
        commands = streams.gemm_stream(gemm, math_post=0, pack_wait=0)
        for index, out_fmt in enumerate((mm.OUT_FP32, mm.OUT_INT8)):
            commands.append(mm.pack(half=1, slot_fmt=mm.ACC_INT32, out_fmt=out_fmt, relu=index, acc_base=0,
                                    m_count=gemm.m_blocks, n_count=gemm.n_tiles, m_stride=gemm.m_stride,
                                    n_stride=1, spad_addr=0x3C000 + 0x1000 * index, row_stride=128,
                                    scale_addr=0x3B000))
        await env.run_stream(commands)
        await env.check(f"formats_int8_{round_number}", final=round_number == FORMAT_ROUNDS - 1)
    env.finish()


# pytest entry points: one build, one simulator run per test

def run_top(testcase):
    run_top_level("test_top", testcase, CASES[testcase]["seed"], ROWS)


def test_gemm_64_bf16():
    run_top("gemm_64_bf16")


def test_utilization():
    run_top("utilization")


def test_utilization_strict():
    run_top("utilization_strict")


def test_gemm_random():
    run_top("gemm_random")


def test_elementwise():
    run_top("elementwise")


def test_unpack_a_before_b():
    run_top("unpack_a_before_b")


def test_reset_mid_traffic():
    run_top("reset_mid_traffic")


def test_reset_after_drain():
    run_top("reset_after_drain")


def test_dma_errors():
    run_top("dma_errors")


def test_push_flood():
    run_top("push_flood")


def test_registers():
    run_top("registers")


def test_formats():
    run_top("formats")

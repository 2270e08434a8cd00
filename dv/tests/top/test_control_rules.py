import itertools
import json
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
from mxu_env import CTRL_HALT_ON_ERROR, CTRL_RUN, MxuEnv, PoolModel, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits, matrix_image  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "control_rules.json").read_text())
ROWS = streams.ROWS
VALID = 1 << 31
STATUS_IDLE, STATUS_QUIET, STATUS_RUN, STATUS_HALTED = (env_module.STATUS_IDLE, env_module.STATUS_QUIET,
                                                        env_module.STATUS_RUN, env_module.STATUS_HALTED)
STICKY_DMA_ERROR = 1 << 5
IRQ_DONE_DMA, IRQ_DMA_ERROR, IRQ_NUMERIC, IRQ_LOG_OVERFLOW = 1, 1 << 5, 1 << 7, 1 << 8
# issue to the accumulator write, from the interface chapter
MATH_LATENCY = 9
PERF_BUSY = 6
RESET_LOW = ("s_apb_pready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "irq")
# registers that keep their value while the engine is idle and nobody writes them
STEADY = ("ID", "CONFIG", "CTRL", "STATUS", "POOL", "QUEUE", "CMD", "PUSH_STATUS", "ILLEGAL", "SEM", "STICKY",
          "OVF_COUNT", "FLUSH_COUNT", "LAST_TAG", "IRQ_ENABLE", "IRQ_STATUS", "DMA_ERR_STATUS", "DMA_ERR_INFO",
          "DMA_ERR_ADDR_LO", "DMA_ERR_ADDR_HI")


def make_env(dut, name, **options):
    return MxuEnv(dut, CASES[name]["seed"], name=name, rows=ROWS, watchdog_cycles=80_000, **options)


async def expect(env, name, expected, label, index=0):
    value = await env.read(reg(name, index))
    if value != expected:
        env.fail(f"{label}: {name}[{index}] {value:#x}, expected {expected:#x}")
    return value


async def push_raw(env, command):
    """Stages and pushes command without telling the model; returns the refusal reason (0 when accepted)."""
    for word, value in enumerate(command.words):
        await env.write_ok(reg("CMD", word), value)
    refused = await env.write_checked(reg("DOORBELL"), 0)
    return (await env.read(reg("PUSH_STATUS"))) & 0xF if refused else mm.REFUSE_NONE


class ApbAccess:
    """One APB transfer driven on the pins, for strobes and protections on reads and for chosen setup cycles.

    setup_edge is the cycle count (env.cycle) of the rising edge that ends the setup cycle.
    """

    def __init__(self, env, address, write=False, data=0, strb=0, prot=0):
        self.env = env
        self.address, self.write, self.data, self.strb, self.prot = address, write, data, strb, prot
        self.value, self.error, self.setup_edge, self.setup_ready = 0, False, None, None

    async def run(self, at_falling_edge=False):
        env, dut = self.env, self.env.dut
        if not env.apb.idle:
            await env.apb.wait()
        if not at_falling_edge:
            await FallingEdge(dut.clk)
        self.setup_edge = env.cycle + 1
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = int(self.write)
        dut.s_apb_paddr.value = self.address
        dut.s_apb_pwdata.value = self.data & 0xFFFFFFFF if self.write else 0
        dut.s_apb_pstrb.value = self.strb
        dut.s_apb_pprot.value = self.prot
        await Timer(1, unit="ps")
        self.setup_ready = str(dut.s_apb_pready.value)
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        for _ in range(200):
            await FallingEdge(dut.clk)
            if int(dut.s_apb_pready.value):
                break
        else:
            env.fail(f"APB access to {self.address:#05x}: PREADY low for 200 cycles")
        self.error = bool(int(dut.s_apb_pslverr.value))
        if not self.write:
            self.value = int(dut.s_apb_prdata.value)
        await RisingEdge(dut.clk)
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, f"s_apb_{name}").value = 0
        return self


async def counter_rise(env, n, cycles):
    """How much PERF[n] rises between two reads whose setup cycles end the given cycles apart, and that distance."""
    first = await ApbAccess(env, reg("PERF", n)).run()
    await ClockCycles(env.dut.clk, cycles)
    second = await ApbAccess(env, reg("PERF", n)).run()
    if first.error or second.error:
        env.fail(f"read of PERF[{n}] answered PSLVERR")
    return (second.value - first.value) % (1 << 32), second.setup_edge - first.setup_edge


class PortWatch:
    """Cycles of the AR, R, AW, W and B handshakes, and the cycles with a request valid, sampled mid-cycle."""

    def __init__(self, env):
        self.env = env
        self.handshakes = {channel: [] for channel in ("ar", "r", "aw", "w", "b")}
        self.requests = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            for channel in self.handshakes:
                valid, ready = getattr(dut, f"m_axi_{channel}valid"), getattr(dut, f"m_axi_{channel}ready")
                if str(valid.value) == "1" and str(ready.value) == "1":
                    self.handshakes[channel].append(self.env.cycle)
            if any(str(getattr(dut, f"m_axi_{name}valid").value) != "0" for name in ("ar", "aw", "w")):
                self.requests.append(self.env.cycle)

    def count(self):
        return {channel: len(cycles) for channel, cycles in self.handshakes.items()}


def outputs_low(env, label):
    high = [name for name in RESET_LOW if str(getattr(env.dut, name).value) != "0"]
    if high:
        env.fail(f"{label}: {high} not low while the block is in reset")


def legal_command(engine, tag, **head):
    if engine == mm.ENG_DMA:
        return mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x100, row_bytes=32, rows=1, tag=tag, **head)
    if engine in (mm.ENG_UNPACK_A, mm.ENG_UNPACK_B):
        return mm.unpack(unit_b=int(engine == mm.ENG_UNPACK_B), in_fmt=mm.IN_BF16, row_stride=32, count=1,
                         k_steps=1, tag=tag, **head)
    if engine == mm.ENG_MATH:
        return mm.math(passes=1, m_count=1, n_count=1, k_steps=1, tag=tag, **head)
    return mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, row_stride=64, tag=tag, **head)


def numeric_program(base):
    """Preloads and commands whose results overflow (ELWMUL) in every slot of block 0 and are flushed
    (ELWADD) in every slot of block 1 of half 0."""
    huge = np.full((16, 16), 227 << 7)
    tiny = np.full((16, 16), 0x00C0)
    # 2^100 squared overflows, and 1.5 x 2^-126 - 2^-126 is below the smallest exponent
    a_bits = np.vstack([huge, tiny])
    b_bits = np.vstack([np.full((ROWS, 16), 227 << 7), np.full((ROWS, 16), 0x8080)])
    loads = [(base, matrix_image(a_bits, 2, 32)), (base + 0x1000, matrix_image(b_bits, 2, 32))]

    def elementwise(op, block, a_base, release_step, tag):
        return mm.math(op=op, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=release_step,
                       passes=1, m_count=1, n_count=1, half=0, k_steps=1, acc_base=block, a_base=a_base,
                       b_base=block, tag=tag)
    commands = [
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=base, row_stride=32, slot_stride=512,
                  count=2, k_steps=1, tag=0xE0),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=base + 0x1000, row_stride=32,
                  slot_stride=32 * ROWS, count=2, k_steps=1, tag=0xE1),
        elementwise(mm.ELWMUL, 0, 0, 0, 0xE2),
        elementwise(mm.ELWADD, 1, 16 // ROWS, 1, 0xE3),
    ]
    return loads, commands


async def snapshot(env):
    values = {name: [await env.read(reg(name, index)) for index in range(env_module.REGISTERS[name][1])]
              for name in STEADY}
    values["PERF"] = [await env.read(reg("PERF", n)) for n in range(env_module.PERF_COUNTERS)]
    return values


def differences(before, after):
    changed = []
    for name, values in before.items():
        for index, (old, new) in enumerate(zip(values, after[name])):
            if old != new and not (name == "PERF" and index == env_module.PERF_CYCLES):
                changed.append(f"{name}[{index}] {old:#x} -> {new:#x}")
    return changed


# writes answered with PSLVERR, refused reads, strobes and protections on reads

@cocotb.test()
async def register_errors(dut):
    """Writes refused for their address or strobes change no register, refused reads return 0, and reads ignore
    PSTRB and PPROT."""
    env = make_env(dut, "register_errors")
    await env.start()

    # overflow and flush counts, sticky bits, interrupts, an error record, a refusal and a staged command
    loads, commands = numeric_program(0x10000)
    await env.preload(loads)
    await env.run_stream(commands)
    if not env.model.status.overflow_count or not env.model.status.flush_count:
        env.fail("the model counts no overflow or no flush; the case does not reach its counters")
    await env.check_status("numeric program")
    env.axi.errors.ranges.append((0x30000, 0x30020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x30000, 0x30020, mm.RESP_SLVERR)
    await env.run_stream([mm.dma(dir_store=0, axi_addr=0x30000, spad_addr=0x20000, row_bytes=64, rows=1, tag=0x21)])
    await env.push(mm.encode(0, tag=0x22), retry=False)
    await env.sem_write(1, 2, 5)
    await env.sem_write(3, 4, 4)
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_NUMERIC)
    staged = mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x21000, row_bytes=64, rows=1, irq=1, tag=0x23)
    for word, value in enumerate(staged.words):
        await env.write_ok(reg("CMD", word), value)
    before = await snapshot(env)
    for name, index in (("OVF_COUNT", 0), ("FLUSH_COUNT", 0), ("STICKY", 0), ("IRQ_STATUS", 0), ("PUSH_STATUS", 0),
                        ("DMA_ERR_STATUS", 0), ("SEM", 1), ("CTRL", 0), ("IRQ_ENABLE", 0)):
        if before[name][index] == 0 or name == "SEM" and before[name][index] == 0xF00:
            env.fail(f"{name}[{index}] reads its reset value; the case does not reach it")
    if not before["PERF"][env_module.PERF_DMA_BYTES]:
        env.fail("PERF[11] reads 0; the case does not reach PERF_CLEAR")

    def at(name, offset=0, index=0):
        return reg(name, index) + offset

    # the last two are refused for the semaphore's value, not for their address or strobes
    refused = [
        (at("OVF_COUNT"), 0, 0x1), (at("OVF_COUNT"), 0, 0x7), (at("OVF_COUNT", 1), 0, 0xF),
        (at("FLUSH_COUNT"), 0, 0xE), (at("FLUSH_COUNT", 2), 0, 0xF),
        (at("CTRL", 1), 0, 0xF), (at("CTRL"), 0, 0x3),
        (at("CMD", 3, 2), 0, 0xF), (at("CMD", 0, 5), 0, 0xC),
        (at("DOORBELL", 1), 0, 0xF), (at("DOORBELL", 2), 0xFFFFFFFF, 0xF),
        (at("SEM", 2, 1), 0xF00, 0xF), (at("SEM", 0, 1), 0xF00, 0x3),
        (at("SEM_POST", 1), 1, 0xF), (at("SEM_POST"), 1, 0x1),
        (at("STICKY", 1), 0x1FF, 0xF), (at("IRQ_ENABLE", 2), 0, 0xF), (at("IRQ_STATUS", 3), 0x1FF, 0xF),
        (at("DMA_ERR_POP", 1), 3, 0xF), (at("PERF_CLEAR", 2), 0, 0xF),
        (at("SEM_POST"), 3, 0xF), (at("SEM", 0, 1), 7 | 5 << 8, 0xF),
    ]
    for address, value, strb in refused:
        label = f"write of {value:#x} to {address:#05x} with PSTRB {strb:#x}"
        if not await env.write_checked(address, value, strb=strb):
            env.fail(f"{label} did not answer PSLVERR")
        await ClockCycles(dut.clk, 8)
        after = await snapshot(env)
        changed = differences(before, after)
        if changed:
            env.fail(f"{label} changed {', '.join(changed[:6])}")
        if after["PERF"][env_module.PERF_CYCLES] <= before["PERF"][env_module.PERF_CYCLES]:
            env.fail(f"{label}: PERF[0] did not advance")
        before = after

    # unmapped and unaligned reads answer PSLVERR with 0, also beside registers that are not 0
    for address in (0x014, 0x034, 0x06C, 0x0A4, 0x10C, 0x134, 0x148, 0x194, 0x238, 0x300, 0x7FC, 0xFFC,
                    at("STICKY", 1), at("IRQ_STATUS", 2), at("OVF_COUNT", 3), at("CMD", 2, 5), at("ID", 1)):
        value, error = await env.read_checked(address)
        if not error or value:
            env.fail(f"read of {address:#05x}: {value:#x}, PSLVERR {error}, expected 0 with PSLVERR")

    # reads with strobes and protection bits set
    for name, index in (("ID", 0), ("CONFIG", 0), ("CTRL", 0), ("CMD", 5), ("SEM", 1), ("STICKY", 0),
                        ("OVF_COUNT", 0), ("FLUSH_COUNT", 0), ("IRQ_STATUS", 0), ("LAST_TAG", 0),
                        ("DMA_ERR_STATUS", 0), ("PUSH_STATUS", 0)):
        for strb, prot in ((0xF, 7), (0x5, 2), (0x8, 1)):
            access = await ApbAccess(env, reg(name, index), strb=strb, prot=prot).run()
            if access.error or access.value != before[name][index]:
                env.fail(f"read of {name}[{index}] with PSTRB {strb:#x} and PPROT {prot}: {access.value:#x}, "
                         f"PSLVERR {access.error}, expected {before[name][index]:#x} without PSLVERR")
    after = await snapshot(env)
    changed = differences(before, after)
    if changed:
        env.fail(f"reads with strobes changed {', '.join(changed[:6])}")

    # STICKY writes of 0 or of clear bits change nothing, and one set bit clears only that bit
    sticky = before["STICKY"][0]
    for written in (0, ~sticky & 0x1FF):
        await env.write_ok(reg("STICKY"), written)
        await expect(env, "STICKY", sticky, f"STICKY {sticky:#x} written with {written:#x}")
    lowest = sticky & -sticky
    await env.write_ok(reg("STICKY"), lowest)
    await expect(env, "STICKY", sticky & ~lowest, f"STICKY {sticky:#x} written with {lowest:#x}")
    env.finish()


# what halts the engine and what does not

@cocotb.test()
async def halt_rules(dut):
    """Refusals for room, numeric events and refused register accesses do not halt; an illegal push and a DMA
    error do, CTRL keeps halt_on_error, and a CTRL write answered with PSLVERR leaves STATUS.halted set."""
    env = make_env(dut, "halt_rules")
    await env.start(run=False)
    run_halt = CTRL_RUN | CTRL_HALT_ON_ERROR
    await env.write_ok(reg("CTRL"), run_halt)

    async def running(label):
        ctrl, status = await env.read(reg("CTRL")), await env.read(reg("STATUS"))
        if ctrl != run_halt or status & (STATUS_HALTED | STATUS_RUN) != STATUS_RUN:
            env.fail(f"{label}: CTRL {ctrl:#x}, STATUS {status:#x}, expected run and halt_on_error set, not halted")

    async def halted(label):
        ctrl, status = await env.read(reg("CTRL")), await env.read(reg("STATUS"))
        if ctrl != CTRL_HALT_ON_ERROR or status & (STATUS_HALTED | STATUS_RUN) != STATUS_HALTED:
            env.fail(f"{label}: CTRL {ctrl:#x}, STATUS {status:#x}, expected CTRL {CTRL_HALT_ON_ERROR:#x} and halted")

    # each list's first command waits on semaphore 7, so the lists fill up to a refusal for list room and
    # then to one for a full pool
    pool = PoolModel()
    plan = [mm.ENG_DMA] * 50 + [mm.ENG_UNPACK_A] * 5 + [mm.ENG_UNPACK_B] * 5 + [mm.ENG_MATH] * 5 + \
        [mm.ENG_PACK] * 5 + [mm.ENG_UNPACK_A]
    refusals = []
    for number, engine in enumerate(plan):
        head = {} if pool.decode[engine] else {"wait_en": 1, "wait_sem": 7}
        expected = pool.push(engine)
        reason = await env.push(legal_command(engine, number, **head), retry=False)
        if reason != expected:
            env.fail(f"push {number} to list {engine}: reason {reason}, expected {expected}")
            break
        if reason != mm.REFUSE_NONE:
            refusals.append(reason)
            await running(f"push {number} refused with reason {reason}")
    if refusals != [mm.REFUSE_LIST_FULL, mm.REFUSE_FULL]:
        env.fail(f"refusals {refusals}, expected one for list room and one for a full pool")
    await env.reset(cycles=4, first_access=False)

    # numeric events
    await env.write_ok(reg("CTRL"), run_halt)
    loads, commands = numeric_program(0x10000)
    await env.preload(loads)
    await env.run_stream(commands)
    await env.check_status("numeric program")
    if not (await env.read(reg("IRQ_STATUS"))) & IRQ_NUMERIC:
        env.fail("the numeric program raised no numeric interrupt; the case does not reach it")
    await running("after overflowed and flushed results")

    # accesses answered with PSLVERR
    await env.sem_write(2, 5, 5)
    refused = (("an unmapped offset", 0x014, 1, 0xF), ("IRQ_ENABLE with PSTRB 0x1", reg("IRQ_ENABLE"), 0x1FF, 0x1),
               ("read-only ID", reg("ID"), 0, 0xF), ("SEM[2] with value above max", reg("SEM", 2), 9 | 5 << 8, 0xF),
               ("SEM_POST to a semaphore at max", reg("SEM_POST"), 2, 0xF), ("CTRL + 2", reg("CTRL") + 2, 0, 0xF))
    for label, address, value, strb in refused:
        if not await env.write_checked(address, value, strb=strb):
            env.fail(f"write to {label} did not answer PSLVERR")
        await running(f"write to {label}")
    _, error = await env.read_checked(0x300)
    if not error:
        env.fail("read of unmapped offset 0x300 did not answer PSLVERR")
    await running("read of an unmapped offset")

    # an illegal push halts, and writes of CTRL answered with PSLVERR leave the halt in place
    await env.push(mm.encode(0, tag=0x40), retry=False)
    await halted("illegal push")
    for label, address, strb in (("CTRL with PSTRB 0x1", reg("CTRL"), 0x1), ("CTRL with PSTRB 0xE", reg("CTRL"), 0xE),
                                 ("CTRL + 1", reg("CTRL") + 1, 0xF)):
        if not await env.write_checked(address, run_halt, strb=strb):
            env.fail(f"write to {label} did not answer PSLVERR")
        await halted(f"halted, then a write to {label}")
    await env.write_ok(reg("CTRL"), run_halt)
    await running("CTRL written after the halt")

    # a DMA error halts, and the failing command still completes
    env.axi.errors.ranges.append((0x40000, 0x40020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x40000, 0x40020, mm.RESP_SLVERR)
    await env.push(mm.dma(dir_store=0, axi_addr=0x40000, spad_addr=0x20000, row_bytes=64, rows=1, tag=0x41))
    await env.wait_idle(mask=STATUS_HALTED)
    await halted("DMA error")
    await expect(env, "LAST_TAG", VALID | 0x41, "DMA error")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    await env.write_ok(reg("DMA_ERR_POP"), 1)
    await env.check("halt_rules", final=True)
    env.finish()


# engine posts granted in priority order, and busy counters while posts are held

@cocotb.test()
async def post_order(dut):
    """Posts of all five engines held at a max of 0, then granted by host writes of SEM in the order DMA, unpacker
    A, unpacker B, math, pack, each raising done only then. Busy counters run while a post is held, math activity
    does not, a load held on its post has counted its bytes, and a held DMA post keeps STATUS.quiet low."""
    env = make_env(dut, "post_order", backpressure=0)
    await env.start()
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=6)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16, spread=6)
    await env.preload([(0x02000, matrix_image(a_bits, 2, 32)), (0x03000, matrix_image(b_bits, 2, 32))])
    last = [await env.read(reg("LAST_TAG", engine)) for engine in range(5)]
    if await env.write_checked(reg("SEM", 0), 0):
        env.fail("SEM[0] write of value 0, max 0 refused")
    tags = [0x50 + engine for engine in range(5)]
    post = {"post_en": 1, "post_sem": 0, "irq": 1}
    commands = [
        mm.dma(dir_store=0, axi_addr=0x8000, spad_addr=0x20000, row_bytes=64, rows=1, tag=tags[0], **post),
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x02000, row_stride=32, count=1, k_steps=1,
                  tag=tags[1], **post),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x03000, row_stride=32, count=1, k_steps=1,
                  tag=tags[2], **post),
    ]
    for command in commands:
        if await push_raw(env, command):
            env.fail(f"push of {command} refused")
    await ClockCycles(dut.clk, 300)

    # the load is complete, though its completion waits for the post
    await expect(env, "PERF", env.model.status.dma_bytes + 64, "a complete load with its post held",
                 env_module.PERF_DMA_BYTES)

    # math starts from idle with its operand bank valid, so its one instruction has one empty cycle before it
    # and the pipeline latency after it
    await env.write_ok(reg("PERF_CLEAR"), 0)
    math = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                   m_count=1, n_count=1, half=0, k_steps=1, acc_base=0, tag=tags[3], **post)
    pack = mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=0, m_count=1, n_count=1,
                   spad_addr=0x30000, row_stride=64, tag=tags[4], **post)
    for command in (math, pack):
        if await push_raw(env, command):
            env.fail(f"push of {command} refused")
        await ClockCycles(dut.clk, 200)

    label = "every post held at max 0"
    for engine in range(5):
        await expect(env, "LAST_TAG", last[engine], label, engine)
        await expect(env, "QUEUE", 48 << 16, label, engine)
    await expect(env, "SEM", 0, label)
    await expect(env, "STATUS", STATUS_RUN, label)
    await expect(env, "IRQ_STATUS", 0, label)
    math_counts = {1: 2 + MATH_LATENCY, 2: 1, 3: 0, 5: 0, 13: 1 + MATH_LATENCY}
    for round_number in range(2):
        for n, value in math_counts.items():
            await expect(env, "PERF", value, f"{label}, math complete, round {round_number}", n)
        await ClockCycles(dut.clk, 100)

    async def busy_counters(label, held):
        """Each busy counter must count every cycle while its engine's post is held, and stand still after."""
        for engine in range(5):
            rise, elapsed = await counter_rise(env, PERF_BUSY + engine, 60)
            if rise != (elapsed if engine in held else 0):
                env.fail(f"{label}: PERF[{PERF_BUSY + engine}] rose by {rise} in {elapsed} cycles, engine {engine} "
                         f"{'holding its post' if engine in held else 'idle'}")

    await busy_counters(label, range(5))
    rise, elapsed = await counter_rise(env, env_module.PERF_CYCLES, 60)
    if rise != elapsed:
        env.fail(f"PERF[0] rose by {rise} in {elapsed} cycles")

    # with run clear the held DMA post keeps quiet low; each host write grants max - value posts in order
    await env.write_ok(reg("CTRL"), 0)
    await expect(env, "STATUS", 0, "run clear with the DMA post held")
    granted = []
    for (value, maximum), engines in (((0, 1), [0]), ((0, 1), [1]), ((0, 2), [2, 3]), ((1, 2), [4])):
        label = f"SEM[0] written with value {value}, max {maximum}"
        if await env.write_checked(reg("SEM", 0), value | maximum << 8):
            env.fail(f"{label}: refused")
        granted += engines
        await ClockCycles(dut.clk, 40)
        await expect(env, "SEM", value + len(engines) | maximum << 8, label)
        for engine in range(5):
            await expect(env, "LAST_TAG", VALID | tags[engine] if engine in granted else last[engine], label, engine)
        await expect(env, "IRQ_STATUS", sum(1 << engine for engine in granted), label)
        await expect(env, "STATUS", STATUS_QUIET | (STATUS_IDLE if len(granted) == 5 else 0), label)
        await busy_counters(label, [engine for engine in range(5) if engine not in granted])
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    env.finish()


# a list waiting on a semaphore holds back no other list

@cocotb.test()
async def lists_independent(dut):
    """Each list's first command waits on a semaphore of its own; each post releases its list alone, the two
    unpackers included, whatever the order."""
    env = make_env(dut, "lists_independent", backpressure=0)
    await env.start()
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=6)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16, spread=6)
    await env.preload([(0x02000, matrix_image(a_bits, 2, 32)), (0x03000, matrix_image(b_bits, 2, 32))])

    def pair(engine, first, second, **fields):
        return [first(wait_en=1, wait_sem=engine, tag=0x10 * (engine + 1), **fields),
                second(tag=0x10 * (engine + 1) + 1, **fields)]

    def load(**fields):
        tag = fields.pop("tag")
        return mm.dma(dir_store=0, axi_addr=0x8000 + 0x100 * tag, spad_addr=0x20000 + 0x100 * tag, row_bytes=64,
                      rows=1, tag=tag, **fields)

    def unpack(unit_b, release_step):
        return lambda **fields: mm.unpack(unit_b=unit_b, in_fmt=mm.IN_BF16, release_step=release_step,
                                          spad_addr=0x03000 if unit_b else 0x02000, row_stride=32, count=1,
                                          k_steps=1, **fields)

    def math(clear, release_step):
        return lambda **fields: mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=clear,
                                        release_step=release_step, passes=1, m_count=1, n_count=1, half=0,
                                        k_steps=1, acc_base=2, **fields)

    def pack(**fields):
        return mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, acc_base=9, m_count=1, n_count=1,
                       spad_addr=0x30000 + 0x100 * fields["tag"], row_stride=32, **fields)

    def store(**fields):
        return mm.dma(dir_store=1, axi_addr=0x190000, spad_addr=0x02000, row_bytes=0x200, rows=1, **fields)

    # the store behind the waiting load moves the other way, but starts in list order all the same
    lists = [pair(mm.ENG_DMA, load, store), pair(mm.ENG_UNPACK_A, unpack(0, 0), unpack(0, 1)),
             pair(mm.ENG_UNPACK_B, unpack(1, 0), unpack(1, 1)), pair(mm.ENG_MATH, math(1, 0), math(0, 1)),
             pair(mm.ENG_PACK, pack, pack)]
    last = [await env.read(reg("LAST_TAG", engine)) for engine in range(5)]
    await env.write_ok(reg("CTRL"), 0)
    for commands in lists:
        await env.push_all(commands)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    released = []
    for engine in (None, mm.ENG_PACK, mm.ENG_UNPACK_B, mm.ENG_DMA, mm.ENG_UNPACK_A, mm.ENG_MATH):
        if engine is not None:
            await env.write_ok(reg("SEM_POST"), engine)
            env.model.sem_post(engine)
            released.append(engine)
        await ClockCycles(dut.clk, 300)
        label = f"semaphores {released} posted"
        for other in range(5):
            queue = await env.read(reg("QUEUE", other))
            tag = await env.read(reg("LAST_TAG", other))
            expected = (0, VALID | lists[other][1].tag) if other in released else (2, last[other])
            if (queue & 0x7F, tag) != expected:
                env.fail(f"{label}: list {other} count {queue & 0x7F}, LAST_TAG {tag:#x}, expected count "
                         f"{expected[0]} and LAST_TAG {expected[1]:#x}")
    await env.wait_idle()
    await env.check("lists_independent", final=True)
    env.finish()


# a wait is granted only at the start of its command

@cocotb.test()
async def wait_at_start(dut):
    """A command that waits on a semaphore takes it only when it starts: not while run is clear, and not while its
    engine holds it in the decode register behind a command that cannot finish."""
    env = make_env(dut, "wait_at_start", backpressure=0)
    await env.start()
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=6)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16, spread=6)
    await env.preload([(0x02000, matrix_image(a_bits, 2, 32)), (0x03000, matrix_image(b_bits, 2, 32))])

    # run clear
    await env.write_ok(reg("CTRL"), 0)
    await env.push(mm.dma(dir_store=0, axi_addr=0x9000, spad_addr=0x20000, row_bytes=64, rows=1, wait_en=1,
                          wait_sem=5, tag=0x20))
    await env.write_ok(reg("SEM_POST"), 5)
    env.model.sem_post(5)
    await ClockCycles(dut.clk, 200)
    label = "run clear, a load waiting on semaphore 5 at 1"
    await expect(env, "SEM", 0xF01, label, 5)
    await expect(env, "QUEUE", 1 | 48 << 16, label)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    await expect(env, "SEM", 0xF00, "run set", 5)
    await expect(env, "LAST_TAG", VALID | 0x20, "run set")

    # unpacker A on the third step of a command, waiting for a region that no math has released
    def unpack(unit_b, k_steps, tag, **head):
        return mm.unpack(unit_b=unit_b, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x03000 if unit_b else 0x02000,
                         row_stride=32, count=1, k_steps=k_steps, tag=tag, **head)

    await env.push_all([unpack(0, 3, 0x21), unpack(0, 1, 0x22, wait_en=1, wait_sem=5), unpack(1, 4, 0x23)])
    await env.write_ok(reg("SEM_POST"), 5)
    env.model.sem_post(5)
    await ClockCycles(dut.clk, 300)
    label = "unpacker A held by its third step, the next command waiting on semaphore 5 at 1"
    semaphore = await env.read(reg("SEM", 5))
    queue = await env.read(reg("QUEUE", 1))
    if (semaphore & 0xF, queue & 0x7F) not in ((1, 1), (0, 0)):
        env.fail(f"{label}: SEM[5] {semaphore:#x} and QUEUE[1] count {queue & 0x7F}; the wait must be granted "
                 f"exactly when the command starts")
    env.log.info("%s: SEM[5] %#x, QUEUE[1] %#x", label, semaphore, queue)
    await expect(env, "LAST_TAG", 0, f"{label}, no unpack A command complete", 1)
    await env.push(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1,
                           passes=1, m_count=1, n_count=1, half=0, k_steps=4, acc_base=6, tag=0x24))
    await env.wait_idle()
    await expect(env, "SEM", 0xF00, "after math released every step", 5)
    await expect(env, "LAST_TAG", VALID | 0x22, "after math released every step", 1)
    await env.check("wait_at_start", final=True)
    env.finish()


# counter relations over a random math stream

@cocotb.test()
async def perf_stream(dut):
    """PERF[1] = PERF[2] + PERF[3] + PERF[5] + PERF[13] and the order of the busy counters after random jobs whose
    math waits for operands, for semaphores that the host posts and for changes of accumulator format."""
    env = make_env(dut, "perf_stream", backpressure=0)
    await env.start()
    rng = env.rng
    bits = float_bits(env.np_rng, (64, 64), mm.IN_BF16, spread=4)
    await env.preload([(0x00000, matrix_image(bits, 2, 128)), (0x08000, matrix_image(bits, 2, 128))])
    commands, waits = [], 0
    for job in range(8):
        m_count, n_count = rng.randint(1, 2), rng.randint(1, 2)
        base = rng.randrange(0, 32, 4)
        commands += [
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=32 * rng.randrange(3), row_stride=128,
                      slot_stride=32, count=n_count, k_steps=1, tag=0x10 * job),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x08000 + 32 * rng.randrange(3),
                      row_stride=128, slot_stride=128 * ROWS, count=m_count, k_steps=1, tag=0x10 * job + 1)]
        for number, (acc_fmt, release_step) in enumerate(((mm.ACC_FP32, 0), (mm.ACC_BF16, 1))):
            head = {"wait_en": 1, "wait_sem": 3} if number == 0 and job % 2 else {}
            waits += bool(head)
            commands.append(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=acc_fmt,
                                    clear=int(number == 0 and job == 0), release_step=release_step,
                                    passes=rng.randint(1, 2), m_count=m_count, n_count=n_count, half=job % 2,
                                    k_steps=1, acc_base=base, m_stride=n_count, n_stride=1,
                                    tag=0x10 * job + 2 + number, **head))
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    issued = env.model.status.issued
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    for _ in range(waits):
        await ClockCycles(dut.clk, rng.randint(60, 160))
        await env.write_ok(reg("SEM_POST"), 3)
        env.model.sem_post(3)
    await env.wait_idle(poll=8)
    perf = await env.perf()
    env.log.info("PERF %s", dict(zip(env_module.PERF_NAMES, perf)))
    parts = perf[2] + perf[3] + perf[5] + perf[13]
    if perf[1] != parts:
        env.fail(f"PERF[1] {perf[1]}, expected PERF[2] + PERF[3] + PERF[5] + PERF[13] = {parts}")
    if perf[2] != env.model.status.issued - issued:
        env.fail(f"PERF[2] {perf[2]}, expected {env.model.status.issued - issued} instructions")
    if not perf[0] >= perf[9] >= perf[1] > perf[2] or max(perf[6:11]) > perf[0]:
        env.fail(f"busy and activity counters out of order: {perf}")
    if not (perf[3] and perf[4] and perf[5]):
        env.fail(f"bank wait {perf[3]}, semaphore wait {perf[4]}, hazard {perf[5]}; the stream must reach all three")
    if perf[6] or perf[11]:
        env.fail(f"PERF[6] {perf[6]} and PERF[11] {perf[11]} with no DMA command")
    await env.check("perf_stream", final=True)
    env.finish()


# a store completes with its last B response

@cocotb.test()
async def store_completion(dut):
    """A DMA store does not complete, post or raise done before its last B response, and a load that waits on
    its post reads the stored data."""
    env = make_env(dut, "store_completion", backpressure=0)
    await env.start()
    await env.preload([(0x4000, env.np_rng.integers(0, 256, 0x800, dtype=np.uint8).tobytes())])
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_DMA)
    last = await env.read(reg("LAST_TAG", 0))
    watch = PortWatch(env)
    responses = env.axi.channels[2]
    env.axi.write_if.b_channel.queue_occupancy_limit = 64
    responses.set_pause_generator(itertools.repeat(True))
    store = mm.dma(dir_store=1, axi_addr=0x180000, spad_addr=0x4000, row_bytes=0x400, rows=2, axi_stride=0x1000,
                   spad_stride=0x400, post_en=1, post_sem=2, irq=1, tag=0x61)
    load = mm.dma(dir_store=0, axi_addr=0x180000, spad_addr=0x8000, row_bytes=0x400, rows=2, axi_stride=0x1000,
                  spad_stride=0x400, wait_en=1, wait_sem=2, tag=0x62)
    await env.push(store)
    await env.push(load)
    beats = 2 * 0x400 // 32
    for _ in range(200):
        if len(watch.handshakes["w"]) >= beats:
            break
        await ClockCycles(dut.clk, 10)
    await ClockCycles(dut.clk, 300)
    counts = watch.count()
    if counts["w"] != beats or counts["aw"] != 4:
        env.fail(f"{counts['aw']} AW and {counts['w']} W handshakes with B held, expected 4 and {beats}")
    label = "every W beat sent, no B response"
    if counts["b"] or counts["ar"]:
        env.fail(f"{label}: {counts['b']} B and {counts['ar']} AR handshakes")
    await expect(env, "SEM", 0xF00, label, 2)
    await expect(env, "LAST_TAG", last, label)
    await expect(env, "IRQ_STATUS", 0, label)
    status = await env.read(reg("STATUS"))
    if status & STATUS_IDLE or int(dut.irq.value):
        env.fail(f"{label}: STATUS {status:#x}, irq {dut.irq.value}")
    responses.set_pause_generator(None)
    responses.pause = False
    await env.wait_idle()
    bursts, reads = watch.handshakes["b"], watch.handshakes["ar"]
    if len(bursts) != 4 or not reads or reads[0] <= bursts[-1]:
        env.fail(f"B handshakes in cycles {bursts}, first AR in cycle {reads[:1]}; the load must start after the "
                 f"last B response")
    await expect(env, "SEM", 0xF00, "store posted, load took the post", 2)
    await expect(env, "LAST_TAG", VALID | 0x62, "after both")
    await expect(env, "IRQ_STATUS", IRQ_DONE_DMA, "after both")
    watch.task.cancel()
    await env.check("store_completion", final=True)
    env.finish()


# the DMA error log when it is full

@cocotb.test()
async def error_log_full(dut):
    """A record dropped by a full log still sets STICKY.dma_error and IRQ_STATUS.dma_error and halts, DMA_ERR_POP
    with both bits pops and clears the overflow at once, and PERF[11] counts the bytes of failed commands."""
    env = make_env(dut, "error_log_full")
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DMA_ERROR | IRQ_LOG_OVERFLOW)
    await env.write_ok(reg("PERF_CLEAR"), 0)
    counted = env.model.status.dma_bytes

    def failing(index, resp=mm.RESP_SLVERR):
        address = 0x40000 + 0x1000 * index
        env.axi.errors.ranges.append((address + 0x20, address + 0x40, resp))
        env.model.add_axi_error(address + 0x20, address + 0x40, resp)
        return mm.dma(dir_store=0, axi_addr=address, spad_addr=0x10000 + 0x100 * index, row_bytes=0x60, rows=1,
                      tag=0x70 + index)

    await env.run_stream([failing(index, (mm.RESP_SLVERR, mm.RESP_DECERR)[index % 2]) for index in range(8)])
    await expect(env, "DMA_ERR_STATUS", 8, "eight failed loads")
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.write_ok(reg("STICKY"), STICKY_DMA_ERROR)
    env.model.status.dma_error = False
    await expect(env, "IRQ_STATUS", 0, "interrupts cleared")
    await expect(env, "STICKY", 0, "dma_error cleared")

    label = "a ninth failed load, dropped"
    await env.run_stream([failing(8)])
    await expect(env, "DMA_ERR_STATUS", 8 | 1 << 8 | 1 << 16, label)
    await expect(env, "STICKY", STICKY_DMA_ERROR, label)
    await expect(env, "IRQ_STATUS", IRQ_DMA_ERROR | IRQ_LOG_OVERFLOW, label)
    if not int(dut.irq.value):
        env.fail(f"{label}: irq low")

    label = "a tenth failed load, dropped, with halt_on_error"
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.write_ok(reg("CTRL"), CTRL_RUN | CTRL_HALT_ON_ERROR)
    await env.push(failing(9))
    await env.wait_idle(mask=STATUS_HALTED, limit=5000)
    await expect(env, "CTRL", CTRL_HALT_ON_ERROR, label)
    await expect(env, "DMA_ERR_STATUS", 8 | 1 << 8 | 2 << 16, label)
    await expect(env, "IRQ_STATUS", IRQ_DMA_ERROR | IRQ_LOG_OVERFLOW, label)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    await expect(env, "PERF", env.model.status.dma_bytes - counted, "bytes of failed loads", env_module.PERF_DMA_BYTES)

    # both bits of DMA_ERR_POP at once, then every record left in order
    await env.write_ok(reg("DMA_ERR_POP"), 3)
    await expect(env, "DMA_ERR_STATUS", 7, "DMA_ERR_POP of 3")
    for number, record in enumerate(env.model.status.dma_errors[1:8]):
        seen = await env.read_error_record()
        if seen != (record.tag, record.resp, record.addr):
            env.fail(f"record {number + 1}: tag {seen[0]:#x} resp {seen[1]} addr {seen[2]:#x}, expected tag "
                     f"{record.tag:#x} resp {record.resp} addr {record.addr:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    await expect(env, "DMA_ERR_STATUS", 0, "every record popped")
    await env.check("error_log_full", final=True)
    env.finish()


# reset with every engine busy or waiting

def reset_value(name, index):
    values = {"ID": 0x4D585530, "CONFIG": ROWS | 10 << 8 | 4 << 16, "STATUS": STATUS_IDLE | STATUS_QUIET,
              "POOL": 64, "QUEUE": 48 << 16, "SEM": 15 << 8}
    return values.get(name, 0)


@cocotb.test()
async def reset_in_operation(dut):
    """A reset in mid-operation returns every register to its reset value, no work cut by it completes, posts,
    counts or interrupts afterwards, outputs stay low until the second rising edge with rst_ni high, and a write
    that starts in the first cycle after rst_ni rises takes effect."""
    env = make_env(dut, "reset_in_operation", backpressure=0)
    await env.start()
    gemm = Gemm(ROWS, 16, 16, a_addr=0x02000, b_addr=0x03000, c_addr=0x04000)
    a_bits = float_bits(env.np_rng, (16, 16), mm.IN_BF16)
    b_bits = float_bits(env.np_rng, (ROWS, 16), mm.IN_BF16)
    await env.preload([(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))])
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    env.axi.errors.ranges.append((0x50000, 0x50020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x50000, 0x50020, mm.RESP_SLVERR)
    await env.run_stream([mm.dma(dir_store=0, axi_addr=0x50000, spad_addr=0x20000, row_bytes=64, rows=1, tag=0x30)])

    # a load held on R, operands unpacked, math and pack waiting on semaphore 4, loads queued, an illegal push
    watch = PortWatch(env)
    read_data = env.axi.channels[4]
    read_data.set_pause_generator(itertools.repeat(True))
    commands = [mm.dma(dir_store=0, axi_addr=0x60000, spad_addr=0x10000, row_bytes=0x800, rows=4, axi_stride=0x800,
                       spad_stride=0x800, post_en=1, post_sem=1, irq=1, tag=0x31),
                gemm.unpack_a(irq=1), gemm.unpack_b(irq=1), gemm.math(wait_en=1, wait_sem=4, post_en=1, post_sem=5),
                gemm.pack(wait_en=1, wait_sem=4)]
    commands += [mm.dma(dir_store=0, axi_addr=0x70000 + 0x100 * index, spad_addr=0x18000 + 0x100 * index,
                        row_bytes=0x100, rows=1, tag=0x32 + index) for index in range(3)]
    for command in commands:
        if await push_raw(env, command):
            env.fail(f"push of {command} refused")
    await push_raw(env, mm.encode(0, tag=0x35))
    if await env.write_checked(reg("SEM", 6), 3 | 9 << 8):
        env.fail("SEM[6] write refused")
    await ClockCycles(dut.clk, 200)
    before = await snapshot(env)
    away = [f"{name}[{index}]" for name, index in (("QUEUE", 0), ("QUEUE", 3), ("QUEUE", 4), ("LAST_TAG", 1),
                                                   ("IRQ_STATUS", 0), ("STICKY", 0), ("DMA_ERR_STATUS", 0),
                                                   ("PUSH_STATUS", 0), ("SEM", 6), ("IRQ_ENABLE", 0))
            if before[name][index] == reset_value(name, index)]
    if away or not watch.handshakes["ar"] or watch.handshakes["r"] or not int(dut.irq.value):
        env.fail(f"before the reset: {away} at reset values, {len(watch.handshakes['ar'])} AR and "
                 f"{len(watch.handshakes['r'])} R handshakes, irq {dut.irq.value}; the case does not reach its state")

    # rst_ni for five cycles, then a write of CMD[5] set up in the first cycle after its release
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    env.axi.set_reset(True)
    for _ in range(5):
        await FallingEdge(dut.clk)
        outputs_low(env, "rst_ni low")
    read_data.set_pause_generator(None)
    read_data.pause = False
    dut.rst_n.value = 1
    env.axi.set_reset(False)
    env.model.reset()
    env.sticky_host = 0
    env.acc_dumped = [None, None]
    released = env.cycle
    await Timer(1, unit="ps")
    outputs_low(env, "rst_ni released, before the first rising edge")
    await FallingEdge(dut.clk)
    outputs_low(env, "after the first rising edge with rst_ni high")
    staged = 0x5A5A1234
    access = await ApbAccess(env, reg("CMD", 5), write=True, data=staged, strb=0xF).run(at_falling_edge=True)
    if access.setup_ready != "0":
        env.fail(f"PREADY {access.setup_ready} in the setup cycle before the block leaves reset")
    env.log.info("write set up in the first cycle after reset: setup ended at cycle %d, %d after the release",
                 access.setup_edge, access.setup_edge - released)
    if access.error:
        env.fail("write of CMD[5] set up in the first cycle after reset answered PSLVERR")
    await expect(env, "CMD", staged, "written in the first cycle after reset", 5)

    # every register at its reset value
    for name, (offset, count, access_type) in env_module.REGISTERS.items():
        if access_type == "WO" or name in ("DMA_ERR_INFO", "DMA_ERR_ADDR_LO", "DMA_ERR_ADDR_HI"):
            continue
        for index in range(count):
            value = await env.read(offset + 4 * index)
            if name == "PERF" and index == env_module.PERF_CYCLES:
                if not 0 < value <= env.cycle - released:
                    env.fail(f"PERF[0] {value} with {env.cycle - released} cycles since the release of rst_ni")
            elif value != (staged if (name, index) == ("CMD", 5) else reset_value(name, index)):
                env.fail(f"{name}[{index}] {value:#x} after a reset in operation, expected "
                         f"{reset_value(name, index):#x}")

    # nothing cut by the reset shows up later
    requests = len(watch.requests)
    await ClockCycles(dut.clk, 500)
    if len(watch.requests) != requests:
        env.fail(f"AR, AW or W valid in {len(watch.requests) - requests} cycles after the reset with run clear")
    after = await snapshot(env)
    for name, values in after.items():
        for index, value in enumerate(values):
            expected = staged if (name, index) == ("CMD", 5) else reset_value(name, index)
            if name == "PERF" and index == env_module.PERF_CYCLES or name.startswith("DMA_ERR_") and \
                    name != "DMA_ERR_STATUS":
                continue
            if value != expected:
                env.fail(f"{name}[{index}] {value:#x} 500 cycles after the reset, expected {expected:#x}")
    if int(dut.irq.value):
        env.fail("irq high after the reset")
    watch.task.cancel()

    # the engine runs a GEMM after it
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.preload([(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))])
    await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))
    await env.check("reset_in_operation", final=True)
    env.finish()


@cocotb.test()
async def reset_cuts_access(dut):
    """rst_ni asserted while a write of DOORBELL, SEM or SEM_POST holds PREADY low leaves no trace of that write:
    no command is queued or run, no semaphore changes and no status records it."""
    env = make_env(dut, "reset_cuts_access", backpressure=0)
    await env.start()
    watch = PortWatch(env)
    load = mm.dma(dir_store=0, axi_addr=0x8000, spad_addr=0x4000, row_bytes=64, rows=1, irq=1, post_en=1, post_sem=2,
                  tag=0x66)
    cases = (("DOORBELL", reg("DOORBELL"), 0), ("SEM[2]", reg("SEM", 2), 5 | 9 << 8), ("SEM_POST", reg("SEM_POST"), 2))
    cut = 0
    for (name, address, data), delay in itertools.product(cases, (0, 1, 2)):
        label = f"rst_ni asserted {delay + 1} falling edges into the access phase of a write of {name}"
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_DMA)
        for word, value in enumerate(load.words):
            await env.write_ok(reg("CMD", word), value)

        # the write's setup cycle, then rst_ni in its access phase while PREADY is low
        await FallingEdge(dut.clk)
        dut.s_apb_psel.value = 1
        dut.s_apb_penable.value = 0
        dut.s_apb_pwrite.value = 1
        dut.s_apb_paddr.value = address
        dut.s_apb_pwdata.value = data
        dut.s_apb_pstrb.value = 0xF
        await RisingEdge(dut.clk)
        dut.s_apb_penable.value = 1
        ready = False
        for _ in range(delay + 1):
            await FallingEdge(dut.clk)
            ready = ready or bool(int(dut.s_apb_pready.value))
        cut += not ready
        dut.rst_n.value = 0
        env.axi.set_reset(True)
        await FallingEdge(dut.clk)
        for signal in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb"):
            getattr(dut, f"s_apb_{signal}").value = 0
        for _ in range(4):
            await FallingEdge(dut.clk)
            outputs_low(env, label)
        dut.rst_n.value = 1
        env.axi.set_reset(False)
        env.model.reset()
        env.sticky_host = 0
        await ClockCycles(dut.clk, 8)

        # with run set again, nothing of the cut write may appear
        requests = len(watch.requests)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await ClockCycles(dut.clk, 100)
        if len(watch.requests) != requests:
            env.fail(f"{label}: AXI requests after the reset")
        await expect(env, "POOL", 64, label)
        for engine in range(5):
            await expect(env, "QUEUE", 48 << 16, label, engine)
            await expect(env, "LAST_TAG", 0, label, engine)
        for index in range(8):
            await expect(env, "SEM", 0xF00, label, index)
        for name_after in ("PUSH_STATUS", "STICKY", "IRQ_STATUS", "CMD"):
            await expect(env, name_after, 0, label)
        if int(dut.irq.value):
            env.fail(f"{label}: irq high")
    if cut < 3:
        env.fail(f"only {cut} resets met PREADY low; the case does not reach its writes")
    env.log.info("%d of %d resets cut a write that held PREADY low", cut, 3 * len(cases))
    watch.task.cancel()
    env.finish()


# scratchpad bytes written more than once by one DMA load

@cocotb.test()
async def load_repeated_rows(dut):
    """Loads whose rows repeat (scratchpad stride 0) or overlap (stride 16) leave in every granule one of the
    granules that the command wrote to it."""
    env = make_env(dut, "load_repeated_rows")
    await env.start()
    rows, row_bytes = 8, 64
    source = 0x60000
    env.stage_axi(source, env.np_rng.integers(0, 256, rows * 0x100, dtype=np.uint8).tobytes())
    cases = ((0x20000, 0), (0x21000, 16), (0x22000, 32))
    for spad_addr, spad_stride in cases:
        await env.push(mm.dma(dir_store=0, axi_addr=source, spad_addr=spad_addr, row_bytes=row_bytes, rows=rows,
                              axi_stride=0x100, spad_stride=spad_stride, tag=spad_stride))
    await env.wait_idle()
    span = row_bytes + (rows - 1) * 32
    for spad_addr, _ in cases:
        await env.dma_copy(0x300000 + spad_addr - 0x20000, spad_addr, span, store=True)
    await env.wait_idle()
    image = env.axi.image()
    repeated = 0
    for spad_addr, spad_stride in cases:
        for granule in range(0, rows * spad_stride + row_bytes, 16):
            if granule >= row_bytes + (rows - 1) * spad_stride:
                break
            candidates = []
            for r in range(rows):
                offset = granule - r * spad_stride
                if 0 <= offset < row_bytes:
                    start = source + 0x100 * r + offset
                    candidates.append(bytes(env.model.axi[start:start + 16]))
            repeated += len(set(candidates)) > 1
            seen = bytes(image[0x300000 + spad_addr - 0x20000 + granule:][:16])
            if seen not in candidates:
                env.fail(f"stride {spad_stride}: granule {spad_addr + granule:#07x} holds {seen.hex()}, which no row "
                         f"of the load wrote there")
        # the order of one load's writes to one granule is free, so the model's last-row value is not compared
        index = np.arange(spad_addr, spad_addr + row_bytes + (rows - 1) * spad_stride)
        env.model.spad_defined[index] = False
        env.model.spad_written[index] = False
        env.model.axi_defined[0x300000 + index - 0x20000] = False
    if repeated < 8:
        env.fail(f"only {repeated} granules were written with different values; the case does not reach the rule")
    await env.check("load_repeated_rows", final=True)
    env.finish()


# a done bit set by hardware in the cycle in which the host clears it

class IrqTrace:
    """irq at every falling edge, by the cycle count of the rising edge before it."""

    def __init__(self, env):
        self.env = env
        self.samples = {}
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.env.dut.clk)
            self.samples[self.env.cycle] = int(self.env.dut.irq.value)

    def low(self, first, last):
        return [cycle for cycle in range(first, last + 1) if not self.samples.get(cycle, 1)]

    def rise(self, first):
        for cycle in sorted(self.samples):
            if cycle >= first and self.samples[cycle] and not self.samples.get(cycle - 1, 1):
                return cycle
        return None


@cocotb.test()
async def clear_race(dut):
    """IRQ_STATUS.done[0] cleared by the host in the cycle in which a completion sets it stays set; cleared earlier
    it is set again, cleared later it stays clear."""
    env = make_env(dut, "clear_race", backpressure=0)
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_DMA)
    load = mm.dma(dir_store=0, axi_addr=0x8000, spad_addr=0x4000, row_bytes=64, rows=1, irq=1, tag=0x71)
    for word, value in enumerate(load.words):
        await env.write_ok(reg("CMD", word), value)
    trace = IrqTrace(env)

    async def ring():
        """Rings DOORBELL on the pins; returns the cycle of the edge that ends its setup cycle."""
        env.model.push(load)
        access = await ApbAccess(env, reg("DOORBELL"), write=True, strb=0xF).run()
        if access.error:
            env.fail("DOORBELL refused")
        return access.setup_edge

    async def clear_at(edge):
        """A W1C of done[0] whose setup cycle ends at edge; False when the bus was still busy by then."""
        while env.cycle < edge - 1:
            await FallingEdge(dut.clk)
        if env.cycle != edge - 1:
            return False
        access = await ApbAccess(env, reg("IRQ_STATUS"), write=True, data=IRQ_DONE_DMA, strb=0xF).run(
            at_falling_edge=True)
        return access.setup_edge == edge and not access.error

    async def latency(label):
        await env.write_ok(reg("IRQ_STATUS"), IRQ_DONE_DMA)
        await ClockCycles(dut.clk, 4)
        doorbell = await ring()
        await env.wait_idle()
        rise = trace.rise(doorbell)
        if rise is None:
            env.fail(f"{label}: irq never rose after the load")
            return None
        # irq follows IRQ_STATUS one cycle later
        env.log.info("%s: done[0] set %d cycles after the doorbell's setup edge", label, rise - 1 - doorbell)
        return rise - 1 - doorbell

    settle = await latency("first calibration")
    if settle is None or settle < 8:
        env.fail(f"completion latency {settle}; the clear cannot be placed before it")
        env.finish()
        return
    for delta in (-2, -1, 0, 0, 1, 2):
        label = f"clear {delta:+d} cycles from the set"
        await expect(env, "IRQ_STATUS", IRQ_DONE_DMA, f"{label}, before")
        doorbell = await ring()
        done_edge = doorbell + settle
        if not await clear_at(done_edge + delta):
            env.fail(f"{label}: the W1C could not be set up to end at cycle {done_edge + delta}")
            continue
        await env.wait_idle()
        final = (await env.read(reg("IRQ_STATUS"))) & IRQ_DONE_DMA
        low = trace.low(doorbell, env.cycle - 2)
        env.log.info("%s: done[0] %d, irq low in cycles %s (set expected at %d)", label, final, low[:4], done_edge)
        if delta < 0:
            if low != list(range(done_edge + delta + 1, done_edge + 1)):
                env.fail(f"{label}: irq low in cycles {low}, expected {done_edge + delta + 1} to {done_edge}, so the "
                         f"completion latency differs from the calibration and the case does not reach its cycle")
            if not final:
                env.fail(f"{label}: done[0] clear after the completion")
        elif delta == 0:
            if low or not final:
                env.fail(f"{label}: done[0] reads {final} and irq was low in cycles {low[:4]}; a bit set by hardware "
                         f"in the cycle of its W1C must stay set")
        else:
            if final or low[:1] != [done_edge + delta + 1]:
                env.fail(f"{label}: done[0] {final}, irq low from cycle {low[:1]}, expected clear from cycle "
                         f"{done_edge + delta + 1}")
            await env.write_ok(reg("IRQ_STATUS"), 0)
            await expect(env, "IRQ_STATUS", 0, f"{label}, after")
            # set again for the next round
            await ring()
            await env.wait_idle()
    again = await latency("second calibration")
    if again != settle:
        env.fail(f"completion latency {again} in the second calibration, {settle} in the first")
    trace.task.cancel()
    await env.check("clear_race", final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_control(testcase):
    run_top_level("test_control_rules", testcase, CASES[testcase]["seed"], ROWS)


def test_register_errors():
    run_control("register_errors")


def test_halt_rules():
    run_control("halt_rules")


def test_post_order():
    run_control("post_order")


def test_lists_independent():
    run_control("lists_independent")


def test_wait_at_start():
    run_control("wait_at_start")


def test_perf_stream():
    run_control("perf_stream")


def test_store_completion():
    run_control("store_completion")


def test_error_log_full():
    run_control("error_log_full")


def test_reset_in_operation():
    run_control("reset_in_operation")


def test_reset_cuts_access():
    run_control("reset_cuts_access")


def test_load_repeated_rows():
    run_control("load_repeated_rows")


def test_clear_race():
    run_control("clear_race")

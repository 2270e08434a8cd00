import itertools
import json
import sys
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotbext.axi.constants import AxiResp

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits, matrix_image  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "spec_cases.json").read_text())
ROWS = streams.ROWS
AXI_SPACE = 1 << 48
VALID = 1 << 31
STATUS_IDLE, STATUS_QUIET, STATUS_RUN = env_module.STATUS_IDLE, env_module.STATUS_QUIET, env_module.STATUS_RUN
STICKY_DMA_ERROR, STICKY_PACK_SAT = 1 << 5, 1 << 8
IRQ_DMA_ERROR = 1 << 5
# issue to the accumulator write, from the interface chapter
MATH_LATENCY = 9

# fields of the interface chapter's command tables as (word, lsb, width); every other bit is reserved
HEAD_FIELDS = [(0, 0, 4), (0, 4, 1), (0, 5, 3), (0, 8, 1), (0, 9, 3), (0, 12, 1), (0, 16, 8)]
SPEC_FIELDS = {
    mm.OPC_DMA: [(0, 24, 1), (1, 0, 32), (2, 0, 16), (3, 0, 19), (4, 0, 16), (4, 16, 16), (5, 0, 32), (6, 0, 19)],
    mm.OPC_UNPACK: [(0, 24, 1), (0, 25, 3), (0, 28, 1), (0, 29, 1), (1, 0, 19), (2, 0, 19), (3, 0, 19), (4, 0, 19),
                    (5, 0, 19), (6, 0, 4), (6, 8, 3), (6, 16, 16)],
    mm.OPC_MATH: [(0, 24, 2), (0, 26, 2), (0, 28, 2), (0, 30, 1), (0, 31, 1), (1, 0, 3), (1, 8, 4), (1, 16, 3),
                  (1, 24, 1), (1, 28, 1), (1, 29, 1), (2, 0, 16), (3, 0, 5), (3, 8, 5), (3, 16, 5), (4, 0, 3),
                  (4, 8, 3), (4, 16, 6), (4, 24, 6), (7, 0, 32)],
    mm.OPC_PACK: [(0, 24, 1), (0, 25, 2), (0, 27, 3), (0, 30, 1), (0, 31, 1), (1, 0, 5), (1, 8, 6), (1, 16, 6),
                  (1, 31, 1), (2, 0, 5), (2, 8, 5), (3, 0, 19), (4, 0, 19), (5, 0, 19), (7, 0, 32)],
}


def case(name):
    return CASES[name]


def make_env(dut, name, **options):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, **options)


def reserved_mask(opcode):
    defined = 0
    for word, lsb, width in HEAD_FIELDS + SPEC_FIELDS[opcode]:
        defined |= ((1 << width) - 1) << (32 * word + lsb)
    return ((1 << 256) - 1) & ~defined


async def push_raw(env, command, doorbell=0, prot=None):
    """Stages and pushes command without telling the model; returns the refusal reason (0 when accepted).

    prot, when given, is driven on PPROT for every write of the push.
    """
    for word, value in enumerate(command.words):
        if prot is None:
            await env.write_ok(reg("CMD", word), value)
        elif await apb_write(env, reg("CMD", word), value, prot):
            env.fail(f"CMD[{word}] write with PPROT {prot} answered PSLVERR")
    refused = await apb_write(env, reg("DOORBELL"), doorbell, prot or 0)
    reason = (await env.read(reg("PUSH_STATUS"))) & 0xF if refused else mm.REFUSE_NONE
    env.pushed.append((env.cycle, reason, command))
    return reason


async def apb_write(env, address, value, prot):
    await env.apb.write(address, value, prot=prot)
    return bool(int(env.dut.s_apb_pslverr.value))


async def push_as(env, command, *model_commands, **options):
    """Pushes command to the design and model_commands (the same effect) to the model."""
    reason = await push_raw(env, command, **options)
    if reason != mm.REFUSE_NONE:
        env.fail(f"push of {command}: refused with reason {reason}")
        return
    for equivalent in model_commands:
        if env.model.push(equivalent) != mm.REFUSE_NONE:
            env.fail(f"the model refuses {equivalent}")


async def expect(env, name, expected, label, index=0):
    value = await env.read(reg(name, index))
    if value != expected:
        env.fail(f"{label}: {name}[{index}] {value:#x}, expected {expected:#x}")
    return value


def split_bursts(address, length):
    """(AxADDR, AxLEN) of one row by the AXI manager rules, addresses modulo 2^48."""
    bursts, end = [], address + length
    while address < end:
        limit = min(end, (address & ~31) + 32 * 16, (address | 0xFFF) + 1)
        beats = ((limit + 31) & ~31) - (address & ~31)
        bursts.append((address % AXI_SPACE, beats // 32 - 1))
        address = limit
    return bursts


class AddressMonitor:
    """Records (AxADDR, AxLEN) of every AR and AW handshake."""

    def __init__(self, dut):
        self.dut = dut
        self.reads, self.writes = [], []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.reads.append((int(dut.m_axi_araddr.value), int(dut.m_axi_arlen.value)))
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.writes.append((int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value)))

    def compare(self, env, label, reads, writes):
        for channel, seen, expected in (("AR", self.reads, reads), ("AW", self.writes, writes)):
            if seen != expected:
                shown = lambda bursts: ", ".join(f"{a:#x}/{n}" for a, n in bursts)  # noqa: E731
                env.fail(f"{label}: {channel} bursts {shown(seen)}, expected {shown(expected)}")
        self.reads, self.writes = [], []


# reserved command bits

@cocotb.test()
async def reserved_bits(dut):
    """Every command of a GEMM from AXI memory and back pushed with all its reserved bits set."""
    env = make_env(dut, "reserved_bits")
    await env.start()
    rng = env.np_rng
    gemm = Gemm(16, 32, 32, a_addr=0x01000, b_addr=0x03000, c_addr=0x05000, half=1, acc_base=5, passes=2)
    a_bits = float_bits(rng, (32, 32), mm.IN_BF16)
    b_bits = float_bits(rng, (16, 32), mm.IN_BF16)
    env.stage_axi(0x010000, gemm.a_image(a_bits))
    env.stage_axi(0x012000, gemm.b_image(b_bits))
    commands = streams.dma_gemm_stream(gemm, 0x010000, 0x012000, 0x180000)
    commands.insert(-1, mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, relu=1, acc_base=5, m_count=2,
                                n_count=2, m_stride=2, n_stride=1, spad_addr=0x06000, row_stride=32, tag=0x3C))
    for command in commands:
        mask = reserved_mask(command.opcode)
        if command.value & mask:
            env.fail(f"the clean command {command} sets reserved bits {command.value & mask:#x}")
        await push_as(env, mm.Command(command.value | mask), command, doorbell=0xFFFFFFFF, prot=7)
    await env.wait_idle()
    for engine, tag in ((0, 12), (1, 1), (2, 2), (3, 3), (4, 0x3C)):
        await expect(env, "LAST_TAG", VALID | tag, "reserved bits set", engine)
    await env.check("reserved_bits", final=True)
    env.finish()


# address arithmetic at the ends of both address spaces

@cocotb.test()
async def address_wrap(dut):
    """Rows across the end of the scratchpad and of the 48-bit AXI space, and a 32-bit AXI stride."""
    env = make_env(dut, "address_wrap")
    await env.start()
    monitor = AddressMonitor(dut)
    size = env_module.AXI_SIZE
    top = AXI_SPACE - 0x20

    # loads: across 2^48, with a stride above 2^31, and across the scratchpad's end
    await push_as(env, mm.dma(dir_store=0, axi_addr=top, spad_addr=0x10000, row_bytes=0x60, rows=2,
                              axi_stride=0x1000, spad_stride=0x60, tag=1),
                  mm.dma(dir_store=0, axi_addr=size - 0x20, spad_addr=0x10000, row_bytes=0x20, rows=1, tag=1),
                  mm.dma(dir_store=0, axi_addr=0, spad_addr=0x10020, row_bytes=0x40, rows=1, tag=1),
                  mm.dma(dir_store=0, axi_addr=0xFE0, spad_addr=0x10060, row_bytes=0x60, rows=1, tag=1))
    await env.wait_idle()
    await push_as(env, mm.dma(dir_store=0, axi_addr=0x2000, spad_addr=0x10100, row_bytes=0x20, rows=2,
                              axi_stride=0xFFFFF000, spad_stride=0x20, tag=2),
                  mm.dma(dir_store=0, axi_addr=0x2000, spad_addr=0x10100, row_bytes=0x20, rows=1, tag=2),
                  mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x10120, row_bytes=0x20, rows=1, tag=2))
    await env.wait_idle()
    await env.push(mm.dma(dir_store=0, axi_addr=0x20000, spad_addr=0x7FFC0, row_bytes=0x80, rows=3,
                          axi_stride=0x80, spad_stride=0x70000, tag=3))
    await env.wait_idle()
    reads = split_bursts(top, 0x60) + split_bursts(top + 0x1000, 0x60) + split_bursts(0x2000, 0x20) + \
        split_bursts(0x2000 + 0xFFFFF000, 0x20) + [(0x20000 + 0x80 * r, 3) for r in range(3)]
    monitor.compare(env, "loads", reads, [])

    # stores: across the scratchpad's end and across 2^48
    await env.push(mm.dma(dir_store=1, axi_addr=0x180000, spad_addr=0x7FFE0, row_bytes=0x40, rows=1, tag=4))
    await env.wait_idle()
    await push_as(env, mm.dma(dir_store=1, axi_addr=AXI_SPACE - 0x40, spad_addr=0x10000, row_bytes=0x80, rows=1,
                              tag=5),
                  mm.dma(dir_store=1, axi_addr=size - 0x40, spad_addr=0x10000, row_bytes=0x40, rows=1, tag=5),
                  mm.dma(dir_store=1, axi_addr=0, spad_addr=0x10040, row_bytes=0x40, rows=1, tag=5))
    await env.wait_idle()
    monitor.compare(env, "stores", [], [(0x180000, 1)] + split_bursts(AXI_SPACE - 0x40, 0x80))
    await env.check("address_wrap_dma")

    # a GEMM whose A tile and output rows run across the scratchpad's end
    gemm = Gemm(8, 16, 16, a_addr=0x7FF00, b_addr=0x7FD00, c_addr=0x7FF80, half=0, acc_base=9)
    await env.preload([(gemm.a_addr, gemm.a_image(float_bits(env.np_rng, (16, 16), mm.IN_BF16))),
                       (gemm.b_addr, gemm.b_image(float_bits(env.np_rng, (8, 16), mm.IN_BF16)))])
    await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))

    # fp8 rows across the end, whose scale bytes follow the address distance from spad_addr
    gemm = Gemm(8, 16, 16, in_fmt=mm.IN_E4M3, a_addr=0x7FF80, b_addr=0x7F000, c_addr=0x7E000, scale_addr=0x7F800,
                half=1, acc_base=17)
    await env.preload([(gemm.a_addr, gemm.a_image(float_bits(env.np_rng, (16, 16), mm.IN_E4M3))),
                       (gemm.b_addr, gemm.b_image(float_bits(env.np_rng, (8, 16), mm.IN_E4M3))),
                       (gemm.scale_addr, env.np_rng.integers(118, 136, 16).astype(np.uint8).tobytes())])
    await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))
    monitor.task.cancel()
    await env.check("address_wrap", final=True)
    env.finish()


# interrupts of every list, status bits and staging

class IrqWatch:
    """Samples irq and the APB write completions at every falling edge of the clock."""

    def __init__(self, dut):
        self.dut = dut
        self.samples = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            written = None
            if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value) \
                    and int(dut.s_apb_pwrite.value):
                written = int(dut.s_apb_paddr.value)
            self.samples.append((int(dut.irq.value), written))

    def check(self, env, offsets):
        """irq takes its new value one cycle after the write's register update at the end of the setup
        cycle, so at the first falling edge after the access cycle."""
        self.task.cancel()
        toggles = 0
        for edge, (level, written) in enumerate(self.samples[:-3]):
            if written not in offsets or self.samples[edge + 3][0] == level:
                continue
            if any(later in offsets for _, later in self.samples[edge + 1:edge + 4]):
                continue
            toggles += 1
            seen = [sample[0] for sample in self.samples[edge:edge + 4]]
            if seen != [level, 1 - level, 1 - level, 1 - level]:
                env.fail(f"irq after a write to {written:#05x}: {seen} at the falling edges from the access "
                         f"cycle on, expected the change at the first edge after it")
        if toggles < 10:
            env.fail(f"only {toggles} writes changed irq, the case does not reach the latency check")


@cocotb.test()
async def irq_every_list(dut):
    """IRQ_STATUS.done of all five lists, its enables, W1C per bit, LAST_TAG, STATUS bits and CMD after a push."""
    env = make_env(dut, "irq_every_list")
    await env.start()
    gemm = Gemm(8, 16, 16, a_addr=0x02000, b_addr=0x03000, c_addr=0x04000, tags=[0x11, 0x12, 0x13, 0x14])
    await env.preload([(gemm.a_addr, gemm.a_image(float_bits(env.np_rng, (16, 16), mm.IN_BF16))),
                       (gemm.b_addr, gemm.b_image(float_bits(env.np_rng, (8, 16), mm.IN_BF16)))])
    await env.write_ok(reg("CTRL"), 0)

    def stream(irq, tags):
        head = {"irq": irq}
        return [gemm.unpack_a(**head), gemm.unpack_b(**head), gemm.math(post_en=1, post_sem=0, **head),
                gemm.pack(wait_en=1, wait_sem=0, post_en=1, post_sem=1, **head),
                mm.dma(dir_store=1, axi_addr=0x180000 + 0x1000 * irq, spad_addr=gemm.c_addr, row_bytes=64,
                       rows=8, axi_stride=64, spad_stride=64, wait_en=1, wait_sem=1, tag=tags[4], **head)]

    commands = stream(1, [0x11, 0x12, 0x13, 0x14, 0x15])
    await env.push_all(commands)
    for word, value in enumerate(commands[-1].words):
        await expect(env, "CMD", value, "staging after a push", word)
    for engine in range(5):
        await expect(env, "QUEUE", 1 | 48 << 16, "one command per list, run 0", engine)
    await expect(env, "POOL", 64, "every command in a decode register")
    await expect(env, "STATUS", STATUS_QUIET, "commands queued with run 0")
    await expect(env, "IRQ_STATUS", 0, "nothing completed")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    status = await env.read(reg("STATUS"))
    if not status & STATUS_RUN or status & STATUS_QUIET:
        env.fail(f"STATUS {status:#x} with run 1, expected run set and quiet clear")
    await env.wait_idle()
    await expect(env, "STATUS", STATUS_IDLE | STATUS_RUN, "idle with run 1")
    await ClockCycles(dut.clk, 2)
    await expect(env, "IRQ_STATUS", 0x1F, "every list completed a command with irq")
    if int(dut.irq.value):
        env.fail("irq high with IRQ_ENABLE 0")
    for engine, tag in enumerate((0x15, 0x11, 0x12, 0x13, 0x14)):
        await expect(env, "LAST_TAG", VALID | tag, "after the stream", engine)

    # one enable at a time, each done bit cleared on its own
    remaining = 0x1F
    for engine in range(5):
        for enable, high in ((1 << engine, True), (~remaining & 0x1FF, False)):
            await env.write_ok(reg("IRQ_ENABLE"), enable)
            await ClockCycles(dut.clk, 2)
            if int(dut.irq.value) != high:
                env.fail(f"irq {dut.irq.value} with IRQ_STATUS {remaining:#x} and IRQ_ENABLE {enable:#x}")
        await env.write_ok(reg("IRQ_ENABLE"), 0x1F)
        await env.write_ok(reg("IRQ_STATUS"), 0)
        await env.write_ok(reg("IRQ_STATUS"), 1 << engine)
        remaining &= ~(1 << engine)
        await ClockCycles(dut.clk, 2)
        await expect(env, "IRQ_STATUS", remaining, f"W1C of done[{engine}]")
        if int(dut.irq.value) != bool(remaining):
            env.fail(f"irq {dut.irq.value} with IRQ_STATUS {remaining:#x} and IRQ_ENABLE 0x1f")

    # commands without irq set no done bit
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    await env.run_stream(stream(0, [0x21, 0x22, 0x23, 0x24, 0x25]))
    await ClockCycles(dut.clk, 2)
    await expect(env, "IRQ_STATUS", 0, "commands without irq")
    if int(dut.irq.value):
        env.fail("irq high after commands without irq")
    await expect(env, "LAST_TAG", VALID | 0x25, "after the second stream", 0)
    await env.check("irq_every_list", final=True)
    env.finish()


@cocotb.test()
async def irq_latency(dut):
    """irq follows IRQ_STATUS & IRQ_ENABLE one cycle after a write changes them."""
    env = make_env(dut, "irq_latency")
    await env.start()
    await env.push(mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x1000, row_bytes=64, rows=1, irq=1, tag=0x51))
    await env.wait_idle()
    await expect(env, "IRQ_STATUS", 1, "after a load with irq")
    watch = IrqWatch(dut)
    for enable in (1, 0, 1, 0, 0x1F, 0x1E, 0x1FF, 0x100, 1):
        await env.write_ok(reg("IRQ_ENABLE"), enable)
        await ClockCycles(dut.clk, 4)
    await env.write_ok(reg("IRQ_STATUS"), 1)
    await ClockCycles(dut.clk, 4)
    watch.check(env, (reg("IRQ_ENABLE"), reg("IRQ_STATUS")))
    env.finish()


# element-wise operations into every accumulator format

@cocotb.test()
async def elementwise_formats(dut):
    """ELWMUL, ELWADD and ELWSUB into BF16, FP16 and INT32 slots, accumulating over several commands."""
    env = make_env(dut, "elementwise_formats")
    await env.start()
    rng = env.np_rng
    rounds = ((mm.IN_BF16, mm.OPND_EXP8, mm.ACC_BF16, 12), (mm.IN_FP16, mm.OPND_FP16, mm.ACC_FP16, 6),
              (mm.IN_INT8, mm.OPND_INT8, mm.ACC_INT32, 0))
    for round_index, (in_fmt, opnd_fmt, acc_fmt, spread) in enumerate(rounds):
        width = mm.IN_BYTES[in_fmt]
        a_addr, b_addr = 0x10000 * round_index, 0x10000 * round_index + 0x8000
        a_bits = float_bits(rng, (64, 16), in_fmt, spread=spread)
        b_bits = float_bits(rng, (8 * ROWS, 16), in_fmt, spread=spread)
        await env.preload([(a_addr, matrix_image(a_bits, width, 32)), (b_addr, matrix_image(b_bits, width, 32))])
        commands = [
            mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=32, slot_stride=16 * 32,
                      count=4, k_steps=1, tag=0x10 * round_index),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=32,
                      slot_stride=ROWS * 32, count=8, k_steps=1, tag=0x10 * round_index + 1),
        ]
        written = np.zeros((2, 32), dtype=bool)
        ops = [mm.ELWMUL, mm.ELWADD, mm.ELWSUB] * 3
        for index, op in enumerate(ops):
            m_count = int(rng.integers(1, 9))
            half = int(rng.integers(0, 2))
            acc_base, m_stride = int(rng.integers(0, 32)), int(rng.integers(1, 4))
            blocks = [(acc_base + m * m_stride) % 32 for m in range(m_count)]
            clear = int(not written[half, blocks].all())
            written[half, blocks] = True
            passes = int(rng.integers(1, 5)) if op == mm.ELWMUL and opnd_fmt != mm.OPND_INT8 else 1
            commands.append(mm.math(
                op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=clear, release_step=int(index == len(ops) - 1),
                passes=passes, m_count=m_count, n_count=1, half=half, k_steps=1, acc_base=acc_base,
                m_stride=m_stride, b_base=int(rng.integers(0, 8)), b_stride=int(rng.integers(0, 8)),
                a_base=int(rng.integers(0, 64 // ROWS)), a_stride=int(rng.integers(0, 64)),
                tag=0x10 * round_index + 2 + index))
        await env.run_stream(commands)
        await env.check(f"elementwise_formats_round{round_index}", final=round_index == len(rounds) - 1)
    env.finish()


# pack conversions of reinterpreted slots

def reference_pack(slots, slot_fmt, out_fmt, relu, scales=None):
    """Pack outputs from the interface chapter's conversion rules, with ml-dtypes and NumPy, apart from the model."""
    slots = np.asarray(slots, dtype=np.int64) & 0xFFFFFFFF
    if relu:
        slots = np.where(slots >> 31 == 1, 0, slots)
    high = slots >> 16
    if slot_fmt == mm.ACC_INT32:
        signed = slots - (slots >> 31 << 32)
        if out_fmt == mm.OUT_INT32:
            return slots, False
        if out_fmt == mm.OUT_FP32:
            return signed.astype(np.int32).astype(np.float32).view(np.uint32).astype(np.int64), False
        result = np.empty(slots.shape, dtype=np.int64)
        saturated = False
        for index in np.ndindex(slots.shape):
            word = int(scales[index[1]])
            multiplier = (word & 0xFFFF) - (word & 0x8000) * 2
            shift = word >> 16 & 0x3F
            y = int(signed[index]) * multiplier
            if shift > 0:
                y = (y + (1 << (shift - 1))) >> shift
            saturated |= not -128 <= y <= 127
            result[index] = min(127, max(-128, y)) & 0xFF
        return result, saturated
    if (slot_fmt, out_fmt) in ((mm.ACC_FP32, mm.OUT_FP32), ):
        return slots, False
    if (slot_fmt, out_fmt) in ((mm.ACC_BF16, mm.OUT_BF16), (mm.ACC_FP16, mm.OUT_FP16)):
        return high, False
    if slot_fmt == mm.ACC_FP32:
        value = slots.astype(np.uint32).view(np.float32)
    elif slot_fmt == mm.ACC_BF16:
        value = (slots & 0xFFFF0000).astype(np.uint32).view(np.float32)
    else:
        exponent = high >> 10 & 0x1F
        magnitude = np.ldexp(1 + (high & 0x3FF) / 1024.0, exponent - 15)
        value = np.where(exponent == 0, 0.0, np.where(high >> 15 == 1, -magnitude, magnitude)).astype(np.float32)
    sign = value.view(np.uint32).astype(np.int64) >> 31
    nan = np.isnan(value)
    with np.errstate(all="ignore"):
        if out_fmt == mm.OUT_FP32:
            return value.view(np.uint32).astype(np.int64), False
        if out_fmt == mm.OUT_BF16:
            return np.where(nan, 0x7FC0 | sign << 15, value.astype(ml_dtypes.bfloat16).view(np.uint16)), False
        if out_fmt == mm.OUT_FP16:
            return np.where(nan, 0x7E00 | sign << 15, value.astype(np.float16).view(np.uint16)), False
        dtype, largest, nan_code = {mm.OUT_E4M3: (ml_dtypes.float8_e4m3fn, 448.0, 0x7F),
                                    mm.OUT_E5M2: (ml_dtypes.float8_e5m2, 57344.0, 0x7E)}[out_fmt]
        result = value.astype(dtype).view(np.uint8).astype(np.int64)
        largest_code = np.int64(np.float64(largest).astype(dtype).view(np.uint8))
        over = ~nan & (np.abs(value.astype(np.float64)) > largest)
        result = np.where(over, largest_code | sign << 7, result)
        return np.where(nan, nan_code | sign << 7, result), bool(over.any())


def scale_words(rng, count):
    """INT8 scale words with extreme multipliers and shifts, among them shifts past the 48-bit product."""
    shifts = [0, 1, 2, 15, 16, 31, 32, 33, 45, 46, 47, 48, 49, 50, 62, 63]
    multipliers = [-32768, 32767, -1, 1, 0, 0x4000, -0x4001, 3]
    words = []
    for index in range(count):
        shift = shifts[index % len(shifts)] if index < 2 * len(shifts) else int(rng.integers(0, 64))
        multiplier = multipliers[index % len(multipliers)] if index < 32 else int(rng.integers(-32768, 32768))
        words.append((multiplier & 0xFFFF) | shift << 16)
    return words


@cocotb.test()
async def pack_reinterpreted(dut):
    """FP32 slots of wide range read as every slot format and packed to every output, with relu and INT8 scales."""
    env = make_env(dut, "pack_reinterpreted")
    await env.start()
    rng = env.np_rng
    a_bits = float_bits(rng, (64, 16), mm.IN_BF16, spread=126, zeros=0.03)
    # fp32 exponents 1 to 7 are FP16 slots with exponent 0, and 240 to 254 give FP16 exponents 30 and 31
    a_bits[0:8] = (a_bits[0:8] & 0x807F) | rng.integers(1, 8, (8, 16)) << 7
    a_bits[8:16] = (a_bits[8:16] & 0x807F) | rng.integers(240, 255, (8, 16)) << 7
    a_bits[16:24] = (a_bits[16:24] & 0x807F) | rng.integers(130, 160, (8, 16)) << 7
    b_bits = np.zeros((8 * ROWS, 16), dtype=np.int64)
    await env.preload([(0x00000, matrix_image(a_bits, 2, 32)), (0x01000, matrix_image(b_bits, 2, 32))])
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x00000, row_stride=32, slot_stride=512,
                  count=4, k_steps=1, tag=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x01000, row_stride=32,
                  slot_stride=ROWS * 32, count=8, k_steps=1, tag=2),
        mm.math(op=mm.ELWADD, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                m_count=64 // ROWS, n_count=1, half=0, k_steps=1, acc_base=0, m_stride=1, a_base=0, a_stride=1,
                b_base=0, b_stride=1, tag=3)])
    blocks = 64 // ROWS
    slots = a_bits << 16
    modelled = env.model.acc[0, :blocks].reshape(64, 16) & 0xFFFFFFFF
    if not np.array_equal(modelled, slots):
        env.fail("the model's slots are not the BF16 inputs widened to FP32; the case is not what it is written for")

    scales = scale_words(rng, 64)
    await env.preload([(0x03000, np.array(scales, dtype=np.uint32).tobytes())])
    numeric = 1 << 7
    if (await env.read(reg("IRQ_STATUS"))) & numeric:
        env.fail("IRQ_STATUS.numeric set before the packs, by inputs written to raise no event")
    packs = []
    spad = 0x10000
    for slot_fmt in (mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16, mm.ACC_INT32):
        for out_fmt in mm.PACK_PAIRS[slot_fmt]:
            for relu in (0, 1):
                settings = [0x03000 + 64 * set_index for set_index in range(4)] if out_fmt == mm.OUT_INT8 else [0]
                for scale_addr in settings:
                    row_stride = streams.align(16 * mm.OUT_BYTES[out_fmt])
                    packs.append((slot_fmt, out_fmt, relu, scale_addr, spad, row_stride))
                    spad += 64 * row_stride
    commands = [mm.pack(half=0, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=relu, acc_base=0, m_count=blocks,
                        n_count=1, m_stride=1, n_stride=0, spad_addr=address, row_stride=row_stride,
                        scale_addr=scale_addr, tag=index)
                for index, (slot_fmt, out_fmt, relu, scale_addr, address, row_stride) in enumerate(packs)]
    # outputs that never saturate run first, FP16 infinities among them
    quiet = [index for index, pack in enumerate(packs) if pack[1] in (mm.OUT_FP32, mm.OUT_BF16, mm.OUT_FP16,
                                                                       mm.OUT_INT32)]
    await env.run_stream([commands[index] for index in quiet])
    infinities = np.count_nonzero(reference_pack(slots, mm.ACC_FP32, mm.OUT_FP16, 0)[0] & 0x7FFF == 0x7C00)
    sticky, irq = await env.read(reg("STICKY")), await env.read(reg("IRQ_STATUS"))
    if sticky & STICKY_PACK_SAT or irq & numeric or not infinities:
        env.fail(f"after packs that cannot saturate ({infinities} FP16 infinities): STICKY {sticky:#x}, "
                 f"IRQ_STATUS {irq:#x}")
    await env.run_stream([command for index, command in enumerate(commands) if index not in quiet])
    await env.dma_copy(0x300000, 0x10000, spad - 0x10000, store=True)
    await env.wait_idle()

    image = env.axi.image()
    saturated = False
    wrong_packs = []
    for slot_fmt, out_fmt, relu, scale_addr, address, row_stride in packs:
        width = mm.OUT_BYTES[out_fmt]
        column_scales = None
        if out_fmt == mm.OUT_INT8:
            column_scales = scales[(scale_addr - 0x03000) // 4:][:16]
        expected, sat = reference_pack(slots, slot_fmt, out_fmt, relu, column_scales)
        saturated |= sat
        base = 0x300000 + address - 0x10000
        rows = image[base:base + 64 * row_stride].reshape(64, row_stride)[:, :16 * width]
        observed = rows.copy().view({1: np.uint8, 2: np.uint16, 4: np.uint32}[width]).astype(np.int64)
        wrong = np.argwhere(observed != expected)
        label = f"slot_fmt {slot_fmt} out_fmt {out_fmt} relu {relu} scale_addr {scale_addr:#x}"
        for r, c in wrong[:6]:
            extra = f" scale {column_scales[c]:#010x}" if column_scales is not None else ""
            env.log.error("%s: slot %08x at (%d, %d)%s: expected %x observed %x", label, slots[r, c], r, c, extra,
                          expected[r, c], observed[r, c])
        if len(wrong):
            wrong_packs.append(f"{label}: {len(wrong)} of {expected.size}")
    if wrong_packs:
        env.fail(f"{len(wrong_packs)} of {len(packs)} packs differ from the reference: " + "; ".join(wrong_packs[:6]))
    sticky = await env.read(reg("STICKY"))
    irq = await env.read(reg("IRQ_STATUS"))
    if bool(sticky & STICKY_PACK_SAT) != saturated or bool(irq & numeric) != saturated:
        env.fail(f"STICKY {sticky:#x}, IRQ_STATUS {irq:#x}, pack_sat and numeric expected {int(saturated)}")
    await env.check("pack_reinterpreted", final=True)
    env.finish()


# every numeric event raises the numeric interrupt, also with its STICKY bit set

@cocotb.test()
async def numeric_events(dut):
    """Each event of STICKY bits 0, 1, 2, 6, 7 and 8 alone, twice, with STICKY and IRQ_STATUS.numeric checked."""
    env = make_env(dut, "numeric_events")
    await env.start()
    numeric = 1 << 7
    await env.write_ok(reg("IRQ_ENABLE"), numeric)
    bf16 = np.zeros((16, 16), dtype=np.int64)
    infinity, huge, tiny, minus = bf16.copy(), bf16.copy(), bf16.copy(), bf16.copy()
    infinity[3, 5] = 0x7F80
    huge[2, 7] = 227 << 7
    # 1.5 x 2^-126 plus -2^-126 is 2^-127, below the smallest exponent
    tiny[2, 7], minus[2, 7] = 0x00C0, 0x8080
    e4m3 = np.zeros((16, 16), dtype=np.int64)
    largest, smallest = e4m3.copy(), e4m3.copy()
    largest[4, 9] = 0x7E
    smallest[6, 1] = 0x08
    images = {"infinity": (0x10000, matrix_image(infinity, 2, 32)), "huge": (0x11000, matrix_image(huge, 2, 32)),
              "tiny": (0x12000, matrix_image(tiny, 2, 32)), "minus": (0x12800, matrix_image(minus, 2, 32)),
              "largest": (0x13000, matrix_image(largest, 1, 16)),
              "smallest": (0x14000, matrix_image(smallest, 1, 16)),
              "scales": (0x15000, bytes([0xFE] * 16 + [0x01] * 16))}
    await env.preload(list(images.values()))

    def unpack_a(name, in_fmt=mm.IN_BF16, scale_addr=0, release_step=0):
        row_stride = 32 if in_fmt == mm.IN_BF16 else 16
        return mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=release_step, spad_addr=images[name][0],
                         row_stride=row_stride, count=1, k_steps=1, scale_addr=scale_addr)

    def elementwise(op, a_name, b_name, block):
        b_block = mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=images[b_name][0], row_stride=32,
                            count=1, k_steps=1)
        return [unpack_a(a_name, release_step=1), b_block,
                mm.math(op=op, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                        m_count=1, n_count=1, half=0, k_steps=1, acc_base=block, a_base=0)]

    events = [
        (0, "nan_inf", [unpack_a("infinity")]),
        (1, "scale_sat", [unpack_a("largest", mm.IN_E4M3, images["scales"][0])]),
        (2, "fp8_flush", [unpack_a("smallest", mm.IN_E4M3, images["scales"][0] + 16)]),
        (6, "overflow", elementwise(mm.ELWMUL, "huge", "huge", 1)),
        (7, "flush", elementwise(mm.ELWADD, "tiny", "minus", 2)),
        (8, "pack_sat", [mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, acc_base=1, m_count=1, n_count=1,
                                 spad_addr=0x16000, row_stride=16)]),
    ]
    for bit, name, commands in events:
        for round_number in range(2):
            label = f"{name}, round {round_number}"
            await env.run_stream(commands)
            sticky, irq = await env.read(reg("STICKY")), await env.read(reg("IRQ_STATUS"))
            if sticky != 1 << bit or irq != numeric or not int(dut.irq.value):
                env.fail(f"{label}: STICKY {sticky:#x} (expected {1 << bit:#x}), IRQ_STATUS {irq:#x}, irq "
                         f"{dut.irq.value}")
            await env.check_status(label)
            await env.write_ok(reg("IRQ_STATUS"), numeric)
        await env.write_ok(reg("STICKY"), 1 << bit)
        status = env.model.status
        status.nan_inf = status.scale_sat = status.fp8_flush = status.overflow = status.flush = False
        status.pack_sat = False
    await env.check("numeric_events", final=True)
    env.finish()


# push checks at the limits of every field

def push_cases():
    """(command, reason) pairs with the reason taken from the interface chapter's push validation table."""
    none, opcode, fmt, count, align = (mm.REFUSE_NONE, mm.REFUSE_OPCODE, mm.REFUSE_FORMAT, mm.REFUSE_COUNT,
                                       mm.REFUSE_ALIGN)
    cases = [(mm.encode(code, tag=code), opcode) for code in (0, 5, 6, 7, 8, 11, 15)]

    def dma(**fields):
        base = dict(dir_store=0, axi_addr=0x1000, spad_addr=0x100, row_bytes=32, rows=2, axi_stride=32, spad_stride=32)
        return mm.dma(**{**base, **fields})
    cases += [(dma(), none), (dma(rows=0), count), (dma(row_bytes=0), count), (dma(rows=0, axi_addr=8), count),
              (dma(axi_addr=8), align), (dma(axi_addr=0xFFFF_0000_1010), none), (dma(spad_addr=0x7FFF8), align),
              (dma(row_bytes=24), align), (dma(axi_stride=0xFFFFFFF8), align), (dma(spad_stride=4), align),
              (dma(rows=0xFFFF, row_bytes=0xFFF0, dir_store=1), none)]

    def unpack(**fields):
        base = dict(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x200, row_stride=32, slot_stride=512, step_stride=0,
                    scale_addr=0, count=1, first_slot=0, k_steps=1)
        return mm.unpack(**{**base, **fields})
    cases += [(unpack(in_fmt=5), none), (unpack(in_fmt=6), fmt), (unpack(in_fmt=7), fmt),
              (unpack(unit_b=1, transpose=1), fmt), (unpack(transpose=1), none), (unpack(count=0), count),
              (unpack(k_steps=0), count), (unpack(first_slot=3, count=1), none), (unpack(first_slot=3, count=2), count),
              (unpack(count=4), none), (unpack(count=5), count), (unpack(unit_b=1, first_slot=7, count=1), none),
              (unpack(unit_b=1, first_slot=4, count=5), count), (unpack(unit_b=1, count=8), none),
              (unpack(unit_b=1, count=9), count), (unpack(in_fmt=6, count=0), fmt),
              (unpack(count=0, spad_addr=8), count),
              (unpack(scale_addr=8), align), (unpack(slot_stride=8), align), (unpack(step_stride=0x7FFF8), align),
              (unpack(row_stride=4), align), (unpack(unit_b=1, k_steps=0xFFFF), none)]

    def math(**fields):
        base = dict(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, passes=1, m_count=1, n_count=1,
                    k_steps=1)
        return mm.math(**{**base, **fields})
    legal = {(mm.OPND_EXP8, mm.ACC_FP32), (mm.OPND_EXP8, mm.ACC_BF16), (mm.OPND_FP16, mm.ACC_FP32),
             (mm.OPND_FP16, mm.ACC_FP16), (mm.OPND_INT8, mm.ACC_INT32)}
    cases += [(math(opnd_fmt=opnd, acc_fmt=acc), none if (opnd, acc) in legal else fmt)
              for opnd in range(4) for acc in range(4)]
    groups = 64 // ROWS
    cases += [(math(passes=0), count), (math(passes=4), none), (math(passes=5), count), (math(passes=7), count),
              (math(op=mm.ELWADD, passes=2), count), (math(op=mm.ELWSUB, passes=2), count),
              (math(op=mm.ELWMUL, passes=4), none),
              (math(opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32, passes=2), count),
              (math(m_count=0), count), (math(m_count=8), none), (math(m_count=9), count), (math(n_count=0), count),
              (math(n_count=4), none), (math(n_count=5), count), (math(op=mm.ELWMUL, n_count=2), count),
              (math(k_steps=0), count), (math(a_base=3), none), (math(a_base=4), count),
              (math(op=mm.ELWADD, a_base=groups - 1), none), (math(op=mm.ELWADD, a_base=groups), count),
              (math(opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_INT32, m_count=0), fmt)]

    def pack(**fields):
        base = dict(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, spad_addr=0x300, row_stride=64,
                    scale_addr=0)
        return mm.pack(**{**base, **fields})
    table = {mm.ACC_FP32: {0, 1, 2, 3, 4}, mm.ACC_BF16: {0, 1, 2, 3, 4}, mm.ACC_FP16: {0, 1, 2, 3, 4},
             mm.ACC_INT32: {0, 5, 6}}
    cases += [(pack(slot_fmt=slot, out_fmt=out), none if out in table[slot] else fmt)
              for slot in range(4) for out in range(8)]
    cases += [(pack(m_count=0), count), (pack(m_count=32), none), (pack(m_count=33), count), (pack(n_count=0), count),
              (pack(n_count=32), none), (pack(n_count=33), count),
              (pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, n_count=4), none),
              (pack(slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, n_count=5), count), (pack(spad_addr=4), align),
              (pack(row_stride=0x7FFF8), align), (pack(scale_addr=8), align), (pack(out_fmt=7, m_count=0), fmt)]
    return cases


@cocotb.test()
async def push_limits(dut):
    """Every push check at the limits of its field, the order of the checks, and the ILLEGAL record of each."""
    env = make_env(dut, "push_limits")
    await env.start(run=False)
    cases = push_cases()
    refused = 0
    for number, (command, expected) in enumerate(cases):
        command = mm.Command(command.value & ~(0xFF << 16) | (number & 0xFF) << 16)
        modelled = mm.validate(command, ROWS)
        if modelled != expected:
            env.fail(f"case {number} {command}: the model gives reason {modelled}, the table {expected}")
        await env.write_ok(reg("STICKY"), env_module.STICKY_ILLEGAL)
        reason = await push_raw(env, command)
        if reason != expected:
            env.fail(f"case {number} {command}: reason {reason}, expected {expected}")
        if expected != mm.REFUSE_NONE:
            refused += 1
            await expect(env, "ILLEGAL", expected | command.opcode << 8 | (number & 0xFF) << 16, f"case {number}")
            await expect(env, "PUSH_STATUS", expected, f"case {number}")
    env.log.info("%d pushes, %d refused", len(cases), refused)
    await env.reset(cycles=4, first_access=False)
    env.finish()


# dma error responses on chosen beats

@cocotb.test()
async def dma_error_beats(dut):
    """Errors on the last beat of a row's last burst, after a 4 KiB split, on two beats of one burst, in
    two bursts with different responses, on stores, and at AXI addresses above 2^32."""
    env = make_env(dut, "dma_error_beats")
    await env.start()
    size = env_module.AXI_SIZE
    await env.preload([(0x01000, env.np_rng.integers(0, 256, 0x600, dtype=np.uint8).tobytes())])
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DMA_ERROR)
    # (store, axi_addr, row_bytes, rows, error beats as (address, response), expected record address and response)
    cases = [
        (0, 0x040000, 0x600, 1, [(0x0405E0, mm.RESP_SLVERR)], 0x040400, mm.RESP_SLVERR),
        (0, 0x042FF0, 0x030, 1, [(0x043000, mm.RESP_DECERR)], 0x043000, mm.RESP_DECERR),
        (0, 0x044000, 0x400, 2, [(0x0443E0, mm.RESP_SLVERR), (0x045000, mm.RESP_DECERR)], 0x044200, mm.RESP_SLVERR),
        (0, 0x046000, 0x400, 1, [(0x0461C0, mm.RESP_DECERR), (0x0461E0, mm.RESP_SLVERR)], 0x046000, mm.RESP_DECERR),
        (1, 0x148000, 0x600, 1, [(0x1485E0, mm.RESP_SLVERR)], 0x148400, mm.RESP_SLVERR),
        (0, 0x00AB_CD04_8000, 0x200, 1, [(0x00AB_CD04_8060, mm.RESP_SLVERR)], 0x00AB_CD04_8000, mm.RESP_SLVERR),
        (1, 0xFFFF_0004_A000, 0x200, 1, [(0xFFFF_0004_A000, mm.RESP_DECERR)], 0xFFFF_0004_A000, mm.RESP_DECERR),
        (0, 0x04C000, 0x200, 1, [], None, None),
    ]
    records = []
    for index, (store, axi_addr, row_bytes, rows, beats, record_addr, record_resp) in enumerate(cases):
        tag = 0x70 + index
        for address, resp in beats:
            env.axi.errors.ranges.append((address, address + 32, resp))
            env.model.add_axi_error(address % size, address % size + 32, resp)
        spad_addr = 0x01000 if store else 0x08000 + 0x1000 * index
        command = mm.dma(dir_store=store, axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=row_bytes, rows=rows,
                         axi_stride=0x1000, spad_stride=row_bytes, post_en=1, post_sem=2, tag=tag)
        await push_as(env, command, mm.Command(command.value & ~((AXI_SPACE - 1) << 32) | (axi_addr % size) << 32))
        if record_addr is not None:
            records.append((tag, record_resp, record_addr))
    await env.wait_idle()

    await expect(env, "DMA_ERR_STATUS", len(records), "after the error commands")
    await expect(env, "SEM", 0xF00 | len(cases), "every command posts, failed or not", index=2)
    await expect(env, "LAST_TAG", VALID | (0x70 + len(cases) - 1), "after the error commands")
    sticky = await env.read(reg("STICKY"))
    irq = await env.read(reg("IRQ_STATUS"))
    if not sticky & STICKY_DMA_ERROR or irq != IRQ_DMA_ERROR or not int(dut.irq.value):
        env.fail(f"STICKY {sticky:#x}, IRQ_STATUS {irq:#x}, irq {dut.irq.value} after DMA errors")
    for number, (tag, resp, address) in enumerate(records):
        seen = await env.read_error_record()
        if seen != (tag, resp, address):
            env.fail(f"error record {number}: tag {seen[0]:#x} resp {seen[1]} addr {seen[2]:#x}, expected tag "
                     f"{tag:#x} resp {resp} addr {address:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
        await expect(env, "DMA_ERR_STATUS", len(records) - number - 1, f"after popping record {number}")
    for pop in (1, 3, 1):
        await env.write_ok(reg("DMA_ERR_POP"), pop)
        await expect(env, "DMA_ERR_STATUS", 0, f"DMA_ERR_POP {pop} on an empty log")
    await env.write_ok(reg("IRQ_STATUS"), IRQ_DMA_ERROR)
    await env.check("dma_error_beats", final=True)
    env.finish()


def exokay_beats(env, ranges):
    """Answers EXOKAY instead of OKAY for every R beat and B response that touches one of ranges."""
    read_if, write_if = env.axi.read_if, env.axi.write_if
    hit = {"read": False, "write": False, "beats": 0, "responses": 0}

    def touches(address, length):
        return any(start < address + length and address < end for start, end in ranges)

    read, write = read_if._read, write_if._write
    send_beat, send_response = read_if.r_channel.send, write_if.b_channel.send

    async def read_beat(address, length):
        hit["read"] = touches(address, length)
        return await read(address, length)

    async def write_data(address, data):
        hit["write"] |= touches(address, len(data))
        await write(address, data)

    async def beat(response):
        if hit["read"] and response.rresp == AxiResp.OKAY:
            response.rresp = AxiResp.EXOKAY
            hit["beats"] += 1
        hit["read"] = False
        await send_beat(response)

    async def response(answer):
        if hit["write"] and answer.bresp == AxiResp.OKAY:
            answer.bresp = AxiResp.EXOKAY
            hit["responses"] += 1
        hit["write"] = False
        await send_response(answer)

    read_if._read, write_if._write = read_beat, write_data
    read_if.r_channel.send, write_if.b_channel.send = beat, response
    return hit


@cocotb.test()
async def dma_exokay(dut):
    """EXOKAY responses on first, middle and last beats and on B responses are successes."""
    env = make_env(dut, "dma_exokay")
    await env.start()
    await env.preload([(0x01000, env.np_rng.integers(0, 256, 0x800, dtype=np.uint8).tobytes())])
    exokay = exokay_beats(env, [(0x050000, 0x050020), (0x0501E0, 0x050200), (0x050400, 0x050420), (0x0515E0, 0x051600),
                       (0x160000, 0x160020), (0x161000, 0x161400), (0x052000, 0x052020)])
    env.axi.errors.ranges.append((0x0521E0, 0x052200, mm.RESP_SLVERR))
    env.model.add_axi_error(0x0521E0, 0x052200, mm.RESP_SLVERR)
    await env.run_stream([
        mm.dma(dir_store=0, axi_addr=0x050000, spad_addr=0x08000, row_bytes=0x600, rows=2, axi_stride=0x1000,
               spad_stride=0x600, tag=1),
        mm.dma(dir_store=1, axi_addr=0x160000, spad_addr=0x01000, row_bytes=0x400, rows=2, axi_stride=0x1000,
               spad_stride=0x400, tag=2),
        mm.dma(dir_store=0, axi_addr=0x052000, spad_addr=0x0A000, row_bytes=0x200, rows=1, tag=3)])
    if (exokay["beats"], exokay["responses"]) != (5, 3):
        env.fail(f"{exokay['beats']} EXOKAY R beats and {exokay['responses']} EXOKAY B responses, expected 5 and 3")
    await expect(env, "DMA_ERR_STATUS", 1, "EXOKAY responses and one SLVERR")
    info = await env.read(reg("DMA_ERR_INFO"))
    low = await env.read(reg("DMA_ERR_ADDR_LO"))
    if (info & 0x3FF, low) != (3 | mm.RESP_SLVERR << 8, 0x052000):
        env.fail(f"error record INFO {info:#x} ADDR_LO {low:#x}, expected tag 3, SLVERR, 0x52000")
    await env.write_ok(reg("DMA_ERR_POP"), 1)
    await env.check("dma_exokay", final=True)
    env.finish()


class Outstanding:
    """Counts AXI read bursts and write bursts outstanding, sampled at every falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.reads = self.writes = 0
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self.reads += 1
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self.reads -= 1
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self.writes += 1
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self.writes -= 1


@cocotb.test()
async def error_drain(dut):
    """A load and a store that fail on their first burst stay in progress until every burst is answered."""
    env = make_env(dut, "error_drain", backpressure=0)
    await env.start()
    await env.preload([(0x01000, env.np_rng.integers(0, 256, 0x1000, dtype=np.uint8).tobytes())])
    for channel in (env.axi.channels[2], env.axi.channels[4]):
        channel.set_pause_generator(env_module.pauses(env.rng, 0.85))
    for start, resp in ((0x060000, mm.RESP_SLVERR), (0x170000, mm.RESP_DECERR)):
        env.axi.errors.ranges.append((start, start + 32, resp))
        env.model.add_axi_error(start, start + 32, resp)
    outstanding = Outstanding(dut)
    await env.push(mm.dma(dir_store=0, axi_addr=0x060000, spad_addr=0x08000, row_bytes=0x200, rows=8,
                          axi_stride=0x1000, spad_stride=0x200, tag=1))
    await env.push(mm.dma(dir_store=1, axi_addr=0x170000, spad_addr=0x01000, row_bytes=0x200, rows=8,
                          axi_stride=0x1000, spad_stride=0x200, tag=2))
    samples, busy = 0, 0
    while True:
        status = await env.read(reg("STATUS"))
        samples += 1
        pending = (outstanding.reads, outstanding.writes)
        if pending != (0, 0):
            busy += 1
        if status & STATUS_IDLE and pending != (0, 0):
            env.fail(f"STATUS {status:#x} reads idle with {pending[0]} read and {pending[1]} write bursts outstanding")
            break
        if status & STATUS_IDLE:
            break
        if samples > 20000:
            env.fail("never idle")
            break
    outstanding.task.cancel()
    env.log.info("%d STATUS reads, %d with bursts outstanding", samples, busy)
    if busy < 10:
        env.fail(f"only {busy} STATUS reads with bursts outstanding; the case does not reach its corner")
    for channel in (env.axi.channels[2], env.axi.channels[4]):
        channel.set_pause_generator(None)
        channel.pause = False
    await env.wait_idle()
    await expect(env, "DMA_ERR_STATUS", 2, "a failed load and a failed store")
    for _ in range(2):
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    await env.check("error_drain", final=True)
    env.finish()


# semaphore limits and held posts

@cocotb.test()
async def semaphore_limits(dut):
    """Posts held at a semaphore's max, released by a wait of another engine and by host writes of SEM."""
    env = make_env(dut, "semaphore_limits")
    await env.start()

    def load(tag, post_sem):
        return mm.dma(dir_store=0, axi_addr=0x1000 + 0x40 * tag, spad_addr=0x1000 + 0x40 * tag, row_bytes=0x40,
                      rows=1, post_en=1, post_sem=post_sem, tag=tag)

    def unpack(unit_b, tag, wait_sem):
        return mm.unpack(unit_b=unit_b, in_fmt=mm.IN_INT8, spad_addr=0x1000, row_stride=16, slot_stride=256,
                         count=1, k_steps=1, release_step=0, wait_en=1, wait_sem=wait_sem, tag=tag)

    async def settle(label, sem, value, maximum, last_dma, idle):
        await ClockCycles(dut.clk, 300)
        await expect(env, "SEM", value | maximum << 8, label, sem)
        await expect(env, "LAST_TAG", VALID | last_dma, label)
        status = await env.read(reg("STATUS"))
        if bool(status & STATUS_IDLE) != idle:
            env.fail(f"{label}: STATUS {status:#x}, expected idle {int(idle)}")

    # a third post finds semaphore 0 at its max of 2 and is held, so the load does not complete
    if await env.write_checked(reg("SEM", 0), 2 << 8):
        env.fail("SEM[0] write of value 0, max 2 refused")
    for tag in (1, 2, 3):
        await push_raw(env, load(tag, 0))
    await settle("third post held at max 2", 0, 2, 2, 2, False)
    await expect(env, "QUEUE", 48 << 16, "third load started")

    # a load whose completion waits for its post is busy every cycle
    first, start = await env.read(reg("PERF", 6)), env.cycle
    await ClockCycles(dut.clk, 100)
    second, end = await env.read(reg("PERF", 6)), env.cycle
    if abs((second - first) - (end - start)) > 2:
        env.fail(f"PERF[6] rose by {second - first} in {end - start} cycles with a DMA post held")
    if not await env.write_checked(reg("SEM_POST"), 0):
        env.fail("SEM_POST to a semaphore at its max was not refused")
    await expect(env, "SEM", 0x202, "refused host post", 0)

    # the wait of unpacker A makes room, and the held post completes the load
    await push_raw(env, unpack(0, 4, 0))
    await settle("wait of unpacker A", 0, 2, 2, 3, True)
    await expect(env, "LAST_TAG", VALID | 4, "wait of unpacker A", 1)

    # host writes: one that leaves no room keeps the post held, one with room grants it
    await push_raw(env, load(5, 0))
    await settle("fourth post held", 0, 2, 2, 3, False)
    if await env.write_checked(reg("SEM", 0), 1 | 1 << 8):
        env.fail("SEM[0] write of value 1, max 1 refused")
    await settle("SEM written to its max", 0, 1, 1, 3, False)
    if await env.write_checked(reg("SEM", 0), 3 << 8):
        env.fail("SEM[0] write of value 0, max 3 refused")
    await settle("SEM written with room", 0, 1, 3, 5, True)

    # the largest max
    if await env.write_checked(reg("SEM", 1), 14 | 15 << 8):
        env.fail("SEM[1] write of value 14, max 15 refused")
    await push_raw(env, load(6, 1))
    await push_raw(env, load(7, 1))
    await settle("post held at max 15", 1, 15, 15, 6, False)
    if not await env.write_checked(reg("SEM_POST"), 1):
        env.fail("SEM_POST to a semaphore at 15 of 15 was not refused")
    await push_raw(env, unpack(1, 8, 1))
    await settle("wait of unpacker B", 1, 15, 15, 7, True)
    await expect(env, "LAST_TAG", VALID | 8, "wait of unpacker B", 2)

    # a wait on a semaphore at 0 holds its list until the host posts
    await push_raw(env, unpack(0, 9, 3))
    await ClockCycles(dut.clk, 200)
    await expect(env, "QUEUE", 1 | 48 << 16, "unpacker A waiting on semaphore 3", 1)
    await expect(env, "LAST_TAG", VALID | 4, "unpacker A waiting on semaphore 3", 1)
    if await env.write_checked(reg("SEM_POST"), 3):
        env.fail("SEM_POST to semaphore 3 at 0 of 15 refused")
    await env.wait_idle()
    await expect(env, "SEM", 0xF00, "wait granted", 3)
    await expect(env, "LAST_TAG", VALID | 9, "wait granted", 1)
    env.finish()


@cocotb.test()
async def semaphore_priority(dut):
    """Waits of all five engines on one semaphore are granted in the order DMA, unpack A, unpack B, math, pack."""
    env = make_env(dut, "semaphore_priority")
    await env.start()
    gemm = Gemm(8, 16, 16, a_addr=0x02000, b_addr=0x03000, c_addr=0x04000, tags=[0x61, 0x62, 0x63, 0x64])
    head = {"wait_en": 1, "wait_sem": 6}
    commands = [mm.dma(dir_store=0, axi_addr=0x8000, spad_addr=0x8000, row_bytes=64, rows=1, tag=0x60, **head),
                gemm.unpack_a(**head), gemm.unpack_b(**head), gemm.math(**head), gemm.pack(**head)]
    for command in commands:
        await push_raw(env, command)
    await ClockCycles(dut.clk, 50)
    for engine in range(5):
        await expect(env, "QUEUE", 1 | 48 << 16, "every engine waiting on semaphore 6", engine)

    # two waits granted by a host write, then one per host post
    if await env.write_checked(reg("SEM", 6), 2 | 15 << 8):
        env.fail("SEM[6] write of value 2, max 15 refused")
    for started in range(2, 6):
        await ClockCycles(dut.clk, 300)
        for engine in range(5):
            await expect(env, "QUEUE", int(engine >= started) | 48 << 16, f"{started} waits granted", engine)
            await expect(env, "LAST_TAG", VALID | 0x60 + engine if engine < started else 0,
                         f"{started} waits granted", engine)
        await expect(env, "SEM", 0xF00, f"{started} waits granted", 6)
        if started < 5 and await env.write_checked(reg("SEM_POST"), 6):
            env.fail("SEM_POST to semaphore 6 refused")
    await env.wait_idle()
    env.finish()


# performance counters after known programs

@cocotb.test()
async def perf_program(dut):
    """PERF[1] to PERF[13] after programs with a semaphore wait, a bank wait, a format hazard, back-to-back math
    from a valid bank and a lone load."""
    env = make_env(dut, "perf_program", backpressure=0)
    await env.start()
    gemm = Gemm(8, 16, 16, a_addr=0x02000, b_addr=0x03000, c_addr=0x04000)
    await env.preload([(gemm.a_addr, gemm.a_image(float_bits(env.np_rng, (16, 16), mm.IN_BF16))),
                       (gemm.b_addr, gemm.b_image(float_bits(env.np_rng, (8, 16), mm.IN_BF16)))])
    delay = 300

    async def run_phase(label, commands, post=None):
        """Pushes commands with run clear, clears PERF, sets run and posts post after delay cycles."""
        await env.write_ok(reg("CTRL"), 0)
        await env.push_all(commands)
        issued = env.model.status.issued
        await env.write_ok(reg("PERF_CLEAR"), 0)
        cleared = env.cycle
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        posted = None
        if post is not None:
            await ClockCycles(dut.clk, delay)
            await env.write_ok(reg("SEM_POST"), post)
            env.model.sem_post(post)
            posted = env.cycle - cleared
        await env.wait_idle(poll=8)
        before = env.cycle - cleared
        perf = await env.perf()
        env.log.info("%s: %s", label, dict(zip(env_module.PERF_NAMES, perf)))
        if not before - 2 <= perf[0] <= env.cycle - cleared + 2:
            env.fail(f"{label}: PERF[0] {perf[0]}, expected {before - 2} to {env.cycle - cleared + 2}")
        if perf[2] != env.model.status.issued - issued:
            env.fail(f"{label}: PERF[2] {perf[2]}, expected {env.model.status.issued - issued}")
        if perf[2] and not perf[9] >= perf[1] >= perf[2]:
            env.fail(f"{label}: busy math {perf[9]}, math active {perf[1]}, issued {perf[2]} out of order")
        # every math-active cycle issues, waits for its bank, waits on a hazard or has no instruction
        parts = perf[2] + perf[3] + perf[5] + perf[13]
        if perf[1] != parts:
            env.fail(f"{label}: PERF[1] {perf[1]}, expected PERF[2] + PERF[3] + PERF[5] + PERF[13] = {parts}")
        return perf, posted

    def expect_zero(label, perf, counters):
        for n in counters:
            if perf[n]:
                env.fail(f"{label}: PERF[{n}] ({env_module.PERF_NAMES[n]}) {perf[n]}, expected 0")

    # math waits on a semaphore that the host posts
    label = "semaphore wait"
    perf, posted = await run_phase(label, streams.gemm_stream(gemm, math_wait=5, math_post=0, pack_wait=0), post=5)
    if not delay - 16 <= perf[4] <= posted + 4:
        env.fail(f"{label}: PERF[4] {perf[4]}, expected {delay - 16} to {posted + 4}")
    expect_zero(label, perf, (5, 6, 11))
    if min(perf[7:11]) == 0:
        env.fail(f"{label}: a busy counter of unpack A, unpack B, math or pack is 0: {perf[7:11]}")

    # with run clear a command that waits is not counted, since it could not start anyway
    label = "semaphore wait with run clear"
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(streams.gemm_stream(gemm, math_wait=5, math_post=0, pack_wait=0))
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await ClockCycles(dut.clk, 200)
    counted = await env.read(reg("PERF", 4))
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 100)
    running = await env.read(reg("PERF", 4))
    await env.write_ok(reg("SEM_POST"), 5)
    env.model.sem_post(5)
    await env.wait_idle()
    if counted != 0 or not 100 <= running <= 112:
        env.fail(f"{label}: PERF[4] {counted} after 200 cycles with run clear (expected 0), {running} 100 cycles "
                 f"after run was set (expected 100 to 112)")

    # math waits for its operand bank while unpacker B waits on a semaphore
    label = "bank wait"
    commands = streams.gemm_stream(gemm, math_post=0, pack_wait=0)
    commands[1] = gemm.unpack_b(wait_en=1, wait_sem=6)
    perf, posted = await run_phase(label, commands, post=6)
    if not delay - 16 <= perf[3] <= perf[1]:
        env.fail(f"{label}: PERF[3] {perf[3]}, expected {delay - 16} to PERF[1] {perf[1]}")
    expect_zero(label, perf, (4, 5, 6, 11))

    # an accumulation into a block whose write in flight has another format waits, a clear does not
    for clear in (0, 1):
        label = f"format change, clear {clear}"
        first = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=0, passes=1,
                        m_count=1, n_count=1, half=1, k_steps=1, acc_base=20, tag=0x40)
        second = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_BF16, clear=clear, release_step=1,
                         passes=1, m_count=1, n_count=1, half=1, k_steps=1, acc_base=20, post_en=1, post_sem=0,
                         tag=0x41)
        pack = mm.pack(half=1, slot_fmt=mm.ACC_BF16, out_fmt=mm.OUT_BF16, acc_base=20, m_count=1, n_count=1,
                       spad_addr=0x05000 + 0x1000 * clear, row_stride=32, wait_en=1, wait_sem=0, tag=0x42)
        perf, _ = await run_phase(label, [gemm.unpack_a(), gemm.unpack_b(), first, second, pack])
        if clear and perf[5] != 0:
            env.fail(f"{label}: PERF[5] {perf[5]}, expected 0 for an instruction that clears")
        if not clear and not 1 <= perf[5] <= 9:
            env.fail(f"{label}: PERF[5] {perf[5]}, expected 1 to 9")
        expect_zero(label, perf, (4, 6, 11))

    # changes of operand format and of pass count do not wait
    label = "operand format and pass change"
    first = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=0, passes=1,
                    m_count=1, n_count=1, half=1, k_steps=1, acc_base=21, tag=0x43)
    second = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP32, clear=0, release_step=0, passes=3,
                     m_count=1, n_count=1, half=1, k_steps=1, acc_base=21, tag=0x44)
    third = mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=0, release_step=1, passes=2,
                    m_count=1, n_count=1, half=1, k_steps=1, acc_base=21, tag=0x45)
    perf, _ = await run_phase(label, [gemm.unpack_a(), gemm.unpack_b(), first, second, third])
    expect_zero(label, perf, (4, 5, 6, 10, 11))

    # commands back to back from a bank that stays valid: one start cycle before the first instruction and
    # the pipeline latency after the last are the only cycles without an instruction
    label = "math back to back"
    await run_phase("operands for " + label, [gemm.unpack_a(), gemm.unpack_b()])
    shapes = [(3, 2, 24, 1)] + [(1, 1, block, 0) for block in (25, 25, 26, 24)]
    commands = [mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=clear, release_step=0,
                        passes=passes, m_count=1, n_count=1, half=0, k_steps=k_steps, acc_base=block, tag=0x46 + index)
                for index, (k_steps, passes, block, clear) in enumerate(shapes)]
    instructions = sum(k_steps * passes for k_steps, passes, _, _ in shapes)
    perf, _ = await run_phase(label, commands)
    expected = {1: instructions + 1 + MATH_LATENCY, 2: instructions, 13: 1 + MATH_LATENCY}
    for n, value in expected.items():
        if perf[n] != value:
            env.fail(f"{label}: PERF[{n}] ({env_module.PERF_NAMES[n]}) {perf[n]}, expected {value}")
    expect_zero(label, perf, (3, 4, 5, 6, 7, 8, 10, 11))

    # a load alone has no scratchpad conflict
    label = "lone load"
    perf, _ = await run_phase(label, [mm.dma(dir_store=0, axi_addr=0x30000, spad_addr=0x20000, row_bytes=0x400,
                                             rows=4, axi_stride=0x400, spad_stride=0x400, tag=0x50)])
    if perf[11] != 0x1000 or not 0 < perf[6] <= perf[0]:
        env.fail(f"{label}: PERF[11] {perf[11]} (expected 4096), PERF[6] {perf[6]}")
    expect_zero(label, perf, (1, 2, 3, 4, 5, 7, 8, 9, 10, 12, 13))
    await env.check("perf_program", final=True)
    env.finish()


# dma at the limits of its fields

@cocotb.test()
async def dma_limits(dut):
    """The largest row, a stride of 0 on the AXI side and a scratchpad stride that wraps downwards."""
    env = make_env(dut, "dma_limits")
    await env.start()
    monitor = AddressMonitor(dut)
    largest = 0xFFF0
    commands = [
        mm.dma(dir_store=0, axi_addr=0x100010, spad_addr=0x00000, row_bytes=largest, rows=1, tag=1),
        mm.dma(dir_store=0, axi_addr=0x120000, spad_addr=0x20000, row_bytes=0x30, rows=40, axi_stride=0,
               spad_stride=0x30, tag=2),
        mm.dma(dir_store=0, axi_addr=0x130000, spad_addr=0x30000, row_bytes=0x20, rows=64, axi_stride=0x20,
               spad_stride=0x7FFF0, tag=3),
    ]
    await env.run_stream(commands)
    await expect(env, "PERF", largest + 40 * 0x30 + 64 * 0x20, "bytes of the loads", env_module.PERF_DMA_BYTES)
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.run_stream([
        mm.dma(dir_store=1, axi_addr=0x200010, spad_addr=0x00000, row_bytes=largest, rows=1, tag=4),
        mm.dma(dir_store=1, axi_addr=0x240000, spad_addr=0x2FC20, row_bytes=0x20, rows=64, axi_stride=0x20,
               spad_stride=0x7FFF0, tag=5)])
    await expect(env, "PERF", largest + 64 * 0x20, "bytes of the stores", env_module.PERF_DMA_BYTES)
    reads = split_bursts(0x100010, largest) + [burst for _ in range(40) for burst in split_bursts(0x120000, 0x30)] + \
        [burst for r in range(64) for burst in split_bursts(0x130000 + 0x20 * r, 0x20)]
    writes = split_bursts(0x200010, largest) + \
        [burst for r in range(64) for burst in split_bursts(0x240000 + 0x20 * r, 0x20)]
    monitor.compare(env, "dma limits", reads, writes)
    monitor.task.cancel()
    await env.check("dma_limits", final=True)
    env.finish()


# scratchpad strides that put rows into the same banks

@cocotb.test()
async def stride_conflicts(dut):
    """Unpacks and packs whose row strides make rows share banks, overlap or repeat, in every input format."""
    env = make_env(dut, "stride_conflicts")
    await env.start()
    rng = env.np_rng
    region = 0x8000
    bases = {mm.IN_BF16: 0x00000, mm.IN_FP16: 0x08000, mm.IN_FP32: 0x10000, mm.IN_INT8: 0x18000, mm.IN_E4M3: 0x20000}
    loads = []
    for in_fmt, base in bases.items():
        width = mm.IN_BYTES[in_fmt]
        loads.append((base, streams.to_bytes(float_bits(rng, (region // width,), in_fmt, spread=6), width)))
    scales = 0x28000
    loads.append((scales, rng.integers(118, 136, 0x400).astype(np.uint8).tobytes()))
    await env.preload(loads)

    # (format, A row stride, transposed, B row stride); (row_stride / 16) mod 32 picks the banks
    configs = [(mm.IN_BF16, 0, False, 512), (mm.IN_BF16, 16, False, 176), (mm.IN_BF16, 176, False, 336),
               (mm.IN_BF16, 512, True, 496), (mm.IN_BF16, 256, False, 16), (mm.IN_FP16, 176, False, 512),
               (mm.IN_FP32, 16, False, 48), (mm.IN_FP32, 464, True, 512), (mm.IN_FP32, 0x810, False, 0x7F0),
               (mm.IN_INT8, 128, False, 256), (mm.IN_INT8, 512, True, 16), (mm.IN_E4M3, 256, False, 512),
               (mm.IN_E4M3, 0, True, 16)]
    commands = []
    for index, (in_fmt, a_stride, transpose, b_stride) in enumerate(configs):
        base = bases[in_fmt] + 0x40 * index
        width = mm.IN_BYTES[in_fmt]
        opnd_fmt = streams.OPND_OF_INPUT[in_fmt]
        acc_fmt = mm.ACC_INT32 if opnd_fmt == mm.OPND_INT8 else mm.ACC_FP32
        commands += [
            mm.unpack(unit_b=0, in_fmt=in_fmt, transpose=int(transpose), release_step=1, spad_addr=base,
                      row_stride=a_stride, scale_addr=scales, count=1, k_steps=1, tag=3 * index),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=base + 16 * width, row_stride=b_stride,
                      scale_addr=scales + 0x200, count=1, k_steps=1, tag=3 * index + 1),
            mm.math(op=mm.MATMUL, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=1, release_step=1, passes=1, m_count=1,
                    n_count=1, half=index % 2, k_steps=1, acc_base=index, tag=3 * index + 2,
                    **({"post_en": 1, "post_sem": 0} if index == len(configs) - 1 else {}))]
    # packs of two column blocks: dense, sharing banks, and wrapping past the end
    outputs = ((mm.OUT_FP32, 128, 0x30000), (mm.OUT_FP32, 512, 0x32000), (mm.OUT_FP32, 144, 0x36000),
               (mm.OUT_BF16, 0x1010, 0x38000), (mm.OUT_E5M2, 512, 0x7F000))
    for number, (out_fmt, row_stride, address) in enumerate(outputs):
        commands.append(mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=out_fmt, acc_base=0, m_count=2, n_count=2,
                                m_stride=4, n_stride=2, spad_addr=address, row_stride=row_stride,
                                tag=0x80 + number, **({"wait_en": 1, "wait_sem": 0} if number == 0 else {})))
    await env.run_stream(commands)
    await env.check("stride_conflicts", final=True)
    env.finish()


# commands at the limits of their fields

@cocotb.test()
async def field_limits(dut):
    """Slots filled by two commands each, tile, block and accumulator indices wrapping, and the largest pack."""
    env = make_env(dut, "field_limits")
    await env.start()
    rng = env.np_rng
    a_bits = float_bits(rng, (16, 64), mm.IN_BF16)
    b_bits = float_bits(rng, (8 * ROWS, 16), mm.IN_BF16)
    await env.preload([(0x00000, matrix_image(a_bits, 2, 128)), (0x02000, matrix_image(b_bits, 2, 32))])

    def unpack_a(first_slot, count, release_step, tag):
        return mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=release_step, spad_addr=32 * first_slot,
                         row_stride=128, slot_stride=32, count=count, first_slot=first_slot, k_steps=1, tag=tag)

    def unpack_b(first_slot, count, release_step, tag):
        return mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=release_step,
                         spad_addr=0x02000 + ROWS * 32 * first_slot, row_stride=32, slot_stride=ROWS * 32,
                         count=count, first_slot=first_slot, k_steps=1, tag=tag)

    scales = (rng.integers(-200, 200, 64) & 0xFFFF) | (rng.integers(20, 36, 64) << 16)
    await env.preload([(0x7FF80, scales.astype(np.uint32).tobytes())])
    commands = [
        unpack_a(3, 1, 0, 1), unpack_a(0, 3, 1, 2), unpack_b(7, 1, 0, 3), unpack_b(0, 7, 1, 4),
        mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=0, passes=2,
                m_count=8, n_count=4, half=1, k_steps=1, acc_base=31, m_stride=28, n_stride=31, b_base=7, b_stride=5,
                a_base=3, a_stride=3, tag=5),
        mm.math(op=mm.ELWMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=4,
                m_count=8, n_count=1, half=0, k_steps=1, acc_base=30, m_stride=1, b_base=7, b_stride=7,
                a_base=64 // ROWS - 1, a_stride=63, post_en=1, post_sem=0, tag=6),
        mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, acc_base=0, m_count=32, n_count=32, m_stride=1,
                n_stride=1, spad_addr=0x40000, row_stride=512, wait_en=1, wait_sem=0, post_en=1, post_sem=1, tag=7),
        mm.pack(half=1, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, acc_base=3, m_count=2, n_count=4, m_stride=8,
                n_stride=1, spad_addr=0x20000, row_stride=64, scale_addr=0x7FF80, wait_en=1, wait_sem=1, tag=8),
    ]
    await env.run_stream(commands)
    blocks = {(31 + 28 * m + 31 * n) % 32 for m in range(8) for n in range(4)}
    if len(blocks) != 32:
        env.fail(f"the MATMUL writes {len(blocks)} distinct blocks, the case needs all 32")
    await env.check("field_limits", final=True)
    env.finish()


# state after a reset that follows activity

ORDINARY_WAIT_FREE = ("DOORBELL", "SEM", "SEM_POST")


class ApbMonitor:
    """Counts the wait cycles of every APB access, by offset."""

    def __init__(self, dut):
        self.dut = dut
        self.waits = []
        self.task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.dut
        waited = 0
        while True:
            await FallingEdge(dut.clk)
            if int(dut.rst_n.value) == 0 or not (int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value)):
                waited = 0
                continue
            if int(dut.s_apb_pready.value):
                self.waits.append((int(dut.s_apb_paddr.value), int(dut.s_apb_pwrite.value), waited))
                waited = 0
            else:
                waited += 1

    def check(self, env):
        slow = set()
        for name, (offset, count, _) in env_module.REGISTERS.items():
            if name in ORDINARY_WAIT_FREE:
                slow |= {offset + 4 * index for index in range(count)}
        late = [(address, write, waited) for address, write, waited in self.waits if waited and address not in slow]
        if not self.waits:
            env.fail("the APB monitor saw no access")
        if late:
            shown = ", ".join(f"{'write' if write else 'read'} {address:#05x} {waited} wait cycles"
                              for address, write, waited in late[:6])
            env.fail(f"{len(late)} of {len(self.waits)} ordinary APB accesses held PREADY low: {shown}")
        self.waits = []


@cocotb.test()
async def reset_state(dut):
    """Every register's reset value after a reset that follows activity, the operand file's pointers and valid
    bits after that reset, and PREADY in the first access cycle of every ordinary access."""
    env = make_env(dut, "reset_state")
    apb = ApbMonitor(dut)
    await env.start()
    rng = env.np_rng

    # leave every register away from its reset value
    hot = Gemm(16, 16, 16, a_addr=0x02000, b_addr=0x03000, c_addr=0x04000, half=1, acc_base=7)
    await env.preload([(hot.a_addr, hot.a_image(float_bits(rng, (16, 16), mm.IN_BF16, spread=4, centre=200))),
                       (hot.b_addr, hot.b_image(float_bits(rng, (16, 16), mm.IN_BF16, spread=4, centre=200)))])
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    env.axi.errors.ranges.append((0x030000, 0x030020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x030000, 0x030020, mm.RESP_SLVERR)
    commands = streams.gemm_stream(hot, math_post=7, pack_wait=7)
    commands[3] = mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_E4M3, acc_base=7, m_count=2, n_count=1,
                          m_stride=1, spad_addr=0x05000, row_stride=16, wait_en=1, wait_sem=7, irq=1, tag=0x44)
    commands += [mm.dma(dir_store=0, axi_addr=0x030000, spad_addr=0x06000, row_bytes=64, rows=1, irq=1, tag=0x45),
                 mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=hot.a_addr, row_stride=32,
                           count=1, k_steps=1, tag=0x46)]
    await env.run_stream(commands)
    for index in range(8):
        await env.sem_write(index, index % 3, 5 + index)
    await env.push(mm.encode(9, tag=0x47), retry=False)
    await env.write_ok(reg("CTRL"), 0)
    for tag in range(6):
        await env.push(mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x7000, row_bytes=16, rows=1, tag=tag))
    before = {name: [await env.read(reg(name, index)) for index in range(count)]
              for name, (_, count, access) in env_module.REGISTERS.items() if access != "WO"}
    for name in ("CMD", "SEM", "STICKY", "OVF_COUNT", "LAST_TAG", "IRQ_ENABLE", "IRQ_STATUS", "DMA_ERR_STATUS",
                 "ILLEGAL", "PUSH_STATUS", "POOL", "QUEUE"):
        if before[name] == [reset_value(name, index) for index in range(len(before[name]))]:
            env.fail(f"{name} reads its reset values {before[name]} before the reset; the case does not reach it")

    # reset, then every register; the scratchpad and the accumulator keep their contents
    model = env.model
    kept = (model.spad_defined.copy(), model.acc.copy(), model.acc_defined.copy(), model.acc_written.copy())
    if not kept[0].any() or not kept[3].any():
        env.fail("nothing written into the scratchpad or the accumulator before the reset")
    await env.reset(cycles=6, first_access=False)
    reset_at = env.cycle
    model.spad_defined[:], model.acc[:], model.acc_defined[:], model.acc_written[:] = kept
    model.spad_written[:] = kept[0]
    for name, (offset, count, access) in env_module.REGISTERS.items():
        if access == "WO" or name.startswith("DMA_ERR_") and name != "DMA_ERR_STATUS":
            continue
        for index in range(count):
            value = await env.read(offset + 4 * index)
            if name == "PERF" and index == 0:
                if not 0 < value <= env.cycle - reset_at + 32:
                    env.fail(f"PERF[0] {value} with {env.cycle - reset_at} cycles since the read after reset")
            elif value != reset_value(name, index):
                env.fail(f"{name}[{index}] {value:#x} after a reset, expected {reset_value(name, index):#x}")
    if int(dut.irq.value):
        env.fail("irq high after a reset")

    # the operand file restarts at bank 0 with both regions not valid
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    gemm = Gemm(16, 32, 32, a_addr=0x08000, b_addr=0x09000, c_addr=0x0A000, half=0, acc_base=3)
    await env.preload([(gemm.a_addr, gemm.a_image(float_bits(rng, (32, 32), mm.IN_BF16))),
                       (gemm.b_addr, gemm.b_image(float_bits(rng, (16, 32), mm.IN_BF16)))])
    await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))
    await env.check("reset_state", final=True)
    apb.check(env)
    apb.task.cancel()
    env.finish()


def reset_value(name, index):
    values = {"ID": 0x4D585530, "CONFIG": ROWS | 10 << 8 | 4 << 16, "STATUS": STATUS_IDLE | STATUS_QUIET,
              "POOL": 64, "QUEUE": 48 << 16, "SEM": 15 << 8}
    return values.get(name, 0)


RESET_LOW = ("s_apb_pready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready", "m_axi_rready", "irq")


@cocotb.test()
async def reset_async(dut):
    """Asserting rst_ni drops every valid, ready and irq output before the next clock edge."""
    env = make_env(dut, "reset_async", backpressure=0)
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), 1)
    await env.push(mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x1000, row_bytes=0x400, rows=1, irq=1, tag=1))
    await env.wait_idle()

    # a store held on W and a load held on AR
    write_data, read_address = env.axi.channels[1], env.axi.channels[3]
    for channel in (write_data, read_address):
        channel.set_pause_generator(itertools.repeat(True))
    await env.push(mm.dma(dir_store=1, axi_addr=0x180000, spad_addr=0x1000, row_bytes=0x400, rows=1, tag=2))
    await env.push(mm.dma(dir_store=0, axi_addr=0x20000, spad_addr=0x9000, row_bytes=0x400, rows=1, tag=3))
    await ClockCycles(dut.clk, 100)
    await FallingEdge(dut.clk)
    before = {name: str(getattr(dut, name).value) for name in RESET_LOW}
    dut.rst_n.value = 0
    env.axi.set_reset(True)
    await Timer(200, unit="ps")
    after = {name: str(getattr(dut, name).value) for name in RESET_LOW}
    env.log.info("outputs before the reset %s, 200 ps after it %s", before, after)
    high = [name for name, value in before.items() if value == "1"]
    if not {"m_axi_wvalid", "m_axi_arvalid", "irq"} <= set(high):
        env.fail(f"only {high} high before the reset; the case does not reach it")
    late = [name for name, value in after.items() if value != "0"]
    if late:
        env.fail(f"{late} not low 200 ps after rst_ni fell, before any clock edge")

    # the engine works after the reset
    for channel in (write_data, read_address):
        channel.set_pause_generator(None)
        channel.pause = False
    await env.reset(cycles=6, first_access=False)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.preload([(0x04000, env.np_rng.integers(0, 256, 0x400, dtype=np.uint8).tobytes())])
    await env.run_stream([mm.dma(dir_store=1, axi_addr=0x190000, spad_addr=0x04000, row_bytes=0x400, rows=1,
                                 tag=4)])
    await env.check("reset_async", final=True)
    env.finish()


@cocotb.test()
async def run_clear(dut):
    """Clearing run lets started commands finish and starts no other, and quiet waits only for the DMA."""
    env = make_env(dut, "run_clear")
    await env.start()
    gemm = Gemm(8, 16, 16, a_addr=0x02000, b_addr=0x03000, c_addr=0x04000)
    await env.preload([(gemm.a_addr, gemm.a_image(float_bits(env.np_rng, (16, 16), mm.IN_BF16))),
                       (gemm.b_addr, gemm.b_image(float_bits(env.np_rng, (8, 16), mm.IN_BF16)))])

    # math started and waiting for operands, a long load started, two loads queued behind it
    commands = streams.gemm_stream(gemm, math_post=0, pack_wait=0)
    commands[1] = gemm.unpack_b(wait_en=1, wait_sem=6)
    await env.push_all(commands)
    loads = [mm.dma(dir_store=0, axi_addr=0x100000 + 0x8000 * index, spad_addr=0x10000 + 0x8000 * index,
                    row_bytes=0x1000, rows=8, axi_stride=0x1000, spad_stride=0x1000, tag=0x30 + index)
             for index in range(3)]
    await env.push_all(loads)
    await ClockCycles(dut.clk, 20)
    await env.write_ok(reg("CTRL"), 0)
    status = await env.read(reg("STATUS"))
    if status & (STATUS_QUIET | STATUS_IDLE | STATUS_RUN):
        env.fail(f"STATUS {status:#x} with the first load running and run just cleared")
    await env.wait_idle(mask=STATUS_QUIET, poll=8)
    await ClockCycles(dut.clk, 100)
    status = await env.read(reg("STATUS"))
    if status != STATUS_QUIET:
        env.fail(f"STATUS {status:#x} with math waiting for operands and run clear, expected quiet only")
    await expect(env, "LAST_TAG", VALID | 0x30, "first load finished with run clear")
    await expect(env, "QUEUE", 2 | 47 << 16, "two loads left with run clear")
    await expect(env, "QUEUE", 1 | 48 << 16, "unpacker B waiting on its semaphore", 2)
    await expect(env, "QUEUE", 0 | 48 << 16, "math started", 3)
    busy = await env.read(reg("PERF", 6))
    await ClockCycles(dut.clk, 50)
    await expect(env, "PERF", busy, "DMA not busy with run clear", 6)
    await env.write_ok(reg("SEM_POST"), 6)
    env.model.sem_post(6)
    await ClockCycles(dut.clk, 200)
    await expect(env, "QUEUE", 1 | 48 << 16, "run clear holds unpacker B", 2)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    await expect(env, "LAST_TAG", VALID | 0x32, "after run was set again")
    await env.check("run_clear", final=True)
    env.finish()


# dma completion order across directions

@cocotb.test()
async def dma_completion_order(dut):
    """A store that finishes during a long earlier load completes, posts, records its error and raises done
    only after the load."""
    env = make_env(dut, "dma_completion_order")
    await env.start()
    await env.preload([(0x01000, env.np_rng.integers(0, 256, 0x100, dtype=np.uint8).tobytes())])
    env.axi.errors.ranges.append((0x10F000 + 0x3E0, 0x10F000 + 0x400, mm.RESP_DECERR))
    env.model.add_axi_error(0x10F000 + 0x3E0, 0x10F000 + 0x400, mm.RESP_DECERR)
    env.axi.errors.ranges.append((0x300000, 0x300020, mm.RESP_SLVERR))
    env.model.add_axi_error(0x300000, 0x300020, mm.RESP_SLVERR)
    load = mm.dma(dir_store=0, axi_addr=0x100000, spad_addr=0x10000, row_bytes=0x400, rows=16, axi_stride=0x1000,
                  spad_stride=0x400, post_en=1, post_sem=4, tag=0x31)
    store = mm.dma(dir_store=1, axi_addr=0x300000, spad_addr=0x01000, row_bytes=0x40, rows=1, post_en=1, post_sem=5,
                   irq=1, tag=0x32)
    watch = AddressMonitor(dut)
    await env.push(load)
    await env.push(store)
    samples, stored_early = 0, False
    while True:
        irq = await env.read(reg("IRQ_STATUS"))
        second = await env.read(reg("SEM", 5))
        last = await env.read(reg("LAST_TAG", 0))
        first = await env.read(reg("SEM", 4))
        status = await env.read(reg("STATUS"))
        samples += 1
        if second & 0xF and not first & 0xF:
            env.fail(f"sample {samples}: the store's post (SEM[5] {second:#x}) before the load's (SEM[4] {first:#x})")
        if irq & 1 and last != VALID | 0x32:
            env.fail(f"sample {samples}: IRQ_STATUS.done[0] set with LAST_TAG[0] {last:#x}")
        if last == VALID | 0x31 and not first & 0xF:
            env.fail(f"sample {samples}: LAST_TAG[0] shows the load before its post")
        if watch.writes and bytes(env.axi.mem[0x300020:0x300040]) == bytes(env.model.spad[0x1020:0x1040]) \
                and last != VALID | 0x32:
            stored_early = True
        if status & STATUS_IDLE:
            break
        await ClockCycles(dut.clk, 4)
    watch.task.cancel()
    if not stored_early:
        env.fail("the store's data never reached memory before its completion; the case does not reach the hold")
    await env.wait_idle()
    await expect(env, "LAST_TAG", VALID | 0x32, "after both commands")
    for number, tag, resp, address in ((0, 0x31, mm.RESP_DECERR, 0x10F200), (1, 0x32, mm.RESP_SLVERR, 0x300000)):
        info = await env.read(reg("DMA_ERR_INFO"))
        low = await env.read(reg("DMA_ERR_ADDR_LO"))
        if (info & 0xFF, info >> 8 & 3, low) != (tag, resp, address):
            env.fail(f"error record {number}: INFO {info:#x} ADDR_LO {low:#x}, expected tag {tag:#x} resp {resp} "
                     f"addr {address:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    env.log.info("%d samples while the load ran", samples)
    await env.check("dma_completion_order", final=True)
    env.finish()


# fp32 inputs rounded into operands at the top exponents

def fp32_operand_value(bits):
    """The EXP8 operand value of an FP32 input by the unpack rules, exponent 255 an ordinary value."""
    exponent, mantissa = bits >> 23 & 0xFF, bits & 0x7FFFFF
    if exponent == 255:
        top = mantissa >> 13
    else:
        top, rest = mantissa >> 13, mantissa & 0x1FFF
        if rest > 0x1000 or rest == 0x1000 and top & 1:
            top += 1
        if top == 1024:
            top, exponent = 0, exponent + 1
    return 2.0 ** (exponent - 127) * (1 + top / 1024)


@cocotb.test()
async def fp32_unpack_top(dut):
    """FP32 inputs with exponents 254 and 255 (ties, carries into exponent 255, truncation) seen through ELWSUB."""
    env = make_env(dut, "fp32_unpack_top")
    await env.start()
    rng = env.np_rng
    special = [0x7FFFFF, 0x001000, 0x003000, 0x002FFF, 0x003001, 0x7FF000, 0x7FE000, 0x7FEFFF, 0x000001, 0x400000,
               0x401000, 0x403000, 0x000000, 0x7FDFFF, 0x1FF000, 0x5FF000]
    mantissa = rng.integers(0, 1 << 23, (16, 16))
    mantissa[:, :8] = (mantissa[:, :8] & ~0x1FFF) | rng.choice([0x1000, 0xFFF, 0x1001, 0x1FFF, 0], (16, 8))
    mantissa[0] = mantissa[8] = special
    a_bits = np.where(np.arange(16)[:, None] < ROWS, 255, 254) << 23 | mantissa
    b_bits = np.zeros((2 * ROWS, 16), dtype=np.int64)
    b_bits[:ROWS], b_bits[ROWS:] = 0x7F80, 0x7F00
    await env.preload([(0x00000, matrix_image(a_bits, 4, 64)), (0x01000, matrix_image(b_bits, 2, 32))])
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_FP32, release_step=1, spad_addr=0x00000, row_stride=64, count=1, k_steps=1,
                  tag=1),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=0x01000, row_stride=32,
                  slot_stride=ROWS * 32, count=2, k_steps=1, tag=2),
        mm.math(op=mm.ELWSUB, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                m_count=2, n_count=1, half=0, k_steps=1, acc_base=0, m_stride=1, a_base=0, a_stride=1, b_base=0,
                b_stride=1, tag=3),
        mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=0, m_count=2, n_count=1, m_stride=1,
                spad_addr=0x02000, row_stride=64, tag=4)])
    await env.dma_copy(0x300000, 0x02000, 2 * ROWS * 64, store=True)
    await env.wait_idle()
    observed = env.axi.image()[0x300000:0x300000 + 2 * ROWS * 64].copy().view(np.uint32).reshape(2 * ROWS, 16)
    wrong = 0
    for r in range(2 * ROWS):
        b_value = 2.0 ** 128 if r < ROWS else 2.0 ** 127
        for c in range(16):
            exact = fp32_operand_value(int(a_bits[r, c])) - b_value
            expected = int(np.float32(exact).view(np.uint32))
            if int(observed[r, c]) != expected:
                wrong += 1
                if wrong <= 8:
                    env.log.error("row %d column %d: input %08x, expected %08x observed %08x", r, c, a_bits[r, c],
                                  expected, observed[r, c])
    if wrong:
        env.fail(f"{wrong} of {32 * ROWS} differences of rounded FP32 inputs differ from the unpack rules")
    await env.check("fp32_unpack_top", final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_spec(testcase):
    run_top_level("test_spec", testcase, case(testcase)["seed"], ROWS)


def test_reserved_bits():
    run_spec("reserved_bits")


def test_address_wrap():
    run_spec("address_wrap")


def test_irq_every_list():
    run_spec("irq_every_list")


def test_irq_latency():
    run_spec("irq_latency")


def test_elementwise_formats():
    run_spec("elementwise_formats")


def test_pack_reinterpreted():
    run_spec("pack_reinterpreted")


def test_dma_error_beats():
    run_spec("dma_error_beats")


def test_semaphore_limits():
    run_spec("semaphore_limits")


def test_perf_program():
    run_spec("perf_program")


def test_field_limits():
    run_spec("field_limits")


def test_reset_state():
    run_spec("reset_state")


def test_dma_completion_order():
    run_spec("dma_completion_order")


def test_fp32_unpack_top():
    run_spec("fp32_unpack_top")


def test_semaphore_priority():
    run_spec("semaphore_priority")


def test_dma_limits():
    run_spec("dma_limits")


def test_dma_exokay():
    run_spec("dma_exokay")


def test_reset_async():
    run_spec("reset_async")


def test_run_clear():
    run_spec("run_clear")


def test_numeric_events():
    run_spec("numeric_events")


def test_push_limits():
    run_spec("push_limits")


def test_stride_conflicts():
    run_spec("stride_conflicts")


def test_error_drain():
    run_spec("error_drain")

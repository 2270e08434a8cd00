import json
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, IssueTrace, MxuEnv, ReadGate, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "perf_split.json").read_text())
ROWS = streams.ROWS
GROUPS = 16 // ROWS

# figures of the Interface chapter
START_TO_ISSUE = 2
WRITE_LATENCY = 9
IDLE_EMPTY = START_TO_ISSUE - 1 + WRITE_LATENCY
# earliest rise of irq_o after a command's last issue, which is written 9 cycles later and raises done at completion
IRQ_AFTER_ISSUE = WRITE_LATENCY + 1

ACTIVE = env_module.PERF_MATH_ACTIVE
ISSUED = env_module.PERF_ISSUED
BANK = env_module.PERF_STALL_BANK
SEMAPHORE = env_module.PERF_STALL_SEM
HAZARD = env_module.PERF_STALL_HAZARD
EMPTY = env_module.PERF_EMPTY
SPLIT = (ACTIVE, ISSUED, BANK, HAZARD, EMPTY)
NAMES = env_module.PERF_NAMES
IRQ_DONE_MATH = 1 << mm.ENG_MATH
IRQ_ALL = 0x1FF

# operand file slots, one A tile and one B block per operand style
SLOT = {mm.OPND_EXP8: 0, mm.OPND_FP16: 1, mm.OPND_INT8: 2}
INPUT_OF_STYLE = {mm.OPND_EXP8: mm.IN_BF16, mm.OPND_FP16: mm.IN_FP16, mm.OPND_INT8: mm.IN_INT8}
STYLE_OF_ACC = {mm.ACC_FP32: mm.OPND_EXP8, mm.ACC_BF16: mm.OPND_EXP8, mm.ACC_FP16: mm.OPND_FP16,
                mm.ACC_INT32: mm.OPND_INT8}
ACC_OF_STYLE = {mm.OPND_EXP8: (mm.ACC_FP32, mm.ACC_BF16), mm.OPND_FP16: (mm.ACC_FP32, mm.ACC_FP16),
                mm.OPND_INT8: (mm.ACC_INT32,)}

ROW_STRIDE = 32
TILE_BYTES = 16 * ROW_STRIDE
BLOCK_BYTES = ROWS * ROW_STRIDE
RESIDENT_A = 0x10000
RESIDENT_B = 0x14000

# bank wait: operands preloaded, and an A tile that a held load brings in
FILL_A = 0x18000
FILL_B = 0x1C000
HELD_A = 0x20000
HELD_AXI = 0x100000
FILL_SEM = 1
STEP_SHAPE = (2, 2)

# random mix
MIX_A = 0x30000
MIX_B = 0x40000
MIX_AXI = 0x120000
MIX_SEM = 2
MIX_BLOCKS = 4
MIX_SLOTS = 2
# INT8 operands have a single accumulator format, so they are drawn less often
STYLE_ODDS = (0.45, 0.45, 0.1)


def high(signal):
    return str(signal.value) == "1"


async def until(env, cycle):
    while env.cycle < cycle:
        await RisingEdge(env.dut.clk)


class PortEvents:
    """Cycles of CTRL writes that set run (their setup cycle), of last R beats and of rises of irq_o."""

    def __init__(self, env):
        self.env = env
        self.run_writes = []
        self.last_beats = []
        self.irq_rises = []
        cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.env.dut
        irq = False
        while True:
            await FallingEdge(dut.clk)
            cycle = self.env.cycle
            if (high(dut.s_apb_psel) and not high(dut.s_apb_penable) and high(dut.s_apb_pwrite)
                    and int(dut.s_apb_paddr.value) == reg("CTRL") and int(dut.s_apb_pwdata.value) & CTRL_RUN):
                self.run_writes.append(cycle)
            if high(dut.m_axi_rvalid) and high(dut.m_axi_rready) and high(dut.m_axi_rlast):
                self.last_beats.append(cycle)
            now = high(dut.irq)
            if now and not irq:
                self.irq_rises.append(cycle)
            irq = now


@dataclass
class Run:
    perf: list
    start: int
    beats: list
    irqs: list
    issues: list
    issued: int


async def run_program(env, events, trace, commands, gate=None, hold=0):
    """Pushes commands with run clear, clears PERF and IRQ_STATUS, sets run and waits for idle.

    With a gate, R beats are held until hold cycles after the setup cycle of the CTRL write.
    """
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    issued = env.model.status.issued
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.write_ok(reg("IRQ_STATUS"), IRQ_ALL)
    marks = (len(events.run_writes), len(events.last_beats), len(events.irq_rises), len(trace.cycles))
    if gate is not None:
        gate.closed = True
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    if len(events.run_writes) != marks[0] + 1:
        raise CheckFailure(f"the port monitor saw {len(events.run_writes) - marks[0]} setup cycles of the CTRL write")
    start = events.run_writes[-1]
    if gate is not None:
        await until(env, start + hold)
        gate.closed = False
    await env.wait_idle(poll=8)
    perf = await env.perf()
    return Run(perf, start, events.last_beats[marks[1]:], events.irq_rises[marks[2]:], trace.cycles[marks[3]:],
               env.model.status.issued - issued)


def judge(env, label, perf, expected):
    """Compares counters with their values or (low, high) ranges and checks the partition of PERF[1].

    Every counter of the partition is printed, expected beside observed.
    """
    lines, wrong = [], []
    for n in sorted(set(expected) | set(SPLIT)):
        want = expected.get(n)
        if want is None:
            shown, good = "any", True
        else:
            low, top = want if isinstance(want, tuple) else (want, want)
            shown = str(low) if low == top else f"{low} to {top}"
            good = low <= perf[n] <= top
        lines.append(f"PERF[{n}] {NAMES[n]}: expected {shown}, observed {perf[n]}")
        if not good:
            wrong.append(f"PERF[{n}] ({NAMES[n]}) expected {shown}, observed {perf[n]}")
    parts = (perf[ISSUED] + perf[BANK] + perf[HAZARD] + perf[EMPTY]) & 0xFFFFFFFF
    if perf[ACTIVE] != parts:
        wrong.append(f"PERF[1] {perf[ACTIVE]}, but PERF[2] + PERF[3] + PERF[5] + PERF[13] = {parts}")
    report = env.log.error if wrong else env.log.info
    for line in lines:
        report("%s: %s", label, line)
    if wrong:
        env.fail(f"{label}: " + "; ".join(wrong))


# instruction streams

@dataclass
class Instruction:
    command: int
    half: int
    block: int
    acc_fmt: int
    clear: bool
    opens_step: bool
    releases: bool


def expand(commands):
    """Instructions in issue order, from the loops of the MATH command."""
    stream = []
    for index, c in enumerate(commands):
        columns = c.n_count if c.op == mm.MATMUL else 1
        for step in range(c.k_steps):
            for phase in range(c.passes):
                for m in range(c.m_count):
                    for n in range(columns):
                        block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                        last = phase == c.passes - 1 and m == c.m_count - 1 and n == columns - 1
                        stream.append(Instruction(index, c.half, block, c.acc_fmt,
                                                  bool(c.clear) and step == 0 and phase == 0,
                                                  phase == 0 and m == 0 and n == 0,
                                                  bool(c.release_step) and last))
    return stream


def hazard_ready(newest, instruction):
    """First cycle in which the instruction may issue by the acc_fmt rule, or None when the rule does not hold it."""
    if instruction.clear:
        return None
    write = newest.get((instruction.half, instruction.block))
    if write is None or write[1] == instruction.acc_fmt:
        return None
    return write[0] + WRITE_LATENCY + 1


def resident_schedule(stream):
    """Issue cycles of a stream whose operand bank stays valid, counted from the first issue."""
    cycles, newest = [], {}
    for instruction in stream:
        natural = cycles[-1] + 1 if cycles else 0
        ready = hazard_ready(newest, instruction)
        cycle = natural if ready is None else max(natural, ready)
        cycles.append(cycle)
        newest[(instruction.half, instruction.block)] = (cycle, instruction.acc_fmt)
    return cycles


def resident_counts(cycles):
    """PERF counters of a stream that is queued whole with run clear, from its issue cycles."""
    count = len(cycles)
    span = cycles[-1] - cycles[0] + 1
    return {ISSUED: count, BANK: 0, SEMAPHORE: 0, HAZARD: span - count, EMPTY: IDLE_EMPTY,
            ACTIVE: span + IDLE_EMPTY}


def check_issues(env, label, predicted, observed):
    """Compares the cycles between consecutive issues with the predicted ones."""
    if len(observed) != len(predicted):
        env.fail(f"{label}: {len(observed)} issues seen, expected {len(predicted)}")
        return
    misses = [(position + 1, b - a, d - c) for position, (a, b, c, d)
              in enumerate(zip(predicted, predicted[1:], observed, observed[1:])) if b - a != d - c]
    if misses:
        env.fail(f"{label}: {len(misses)} instructions issued off the predicted cycle, first "
                 + ", ".join(f"instruction {p} expected {want} cycles after the one before, observed {got}"
                             for p, want, got in misses[:4]))


def check_model_count(env, label, run, stream):
    if run.issued != len(stream):
        env.fail(f"{label}: the model issued {run.issued} instructions, the command loops give {len(stream)}")


# resident operands

def math_command(acc_fmt, tag, opnd_fmt=None, op=mm.MATMUL, half=0, acc_base=0, m_count=1, n_count=1, m_stride=0,
                 n_stride=0, clear=0, passes=1, k_steps=1, release_step=0, **head):
    """A MATH command that reads the A tile and B block of its operand style."""
    opnd_fmt = STYLE_OF_ACC[acc_fmt] if opnd_fmt is None else opnd_fmt
    slot = SLOT[opnd_fmt]
    a_base = slot if op == mm.MATMUL else slot * GROUPS
    return mm.math(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=clear, release_step=release_step, passes=passes,
                   m_count=m_count, n_count=n_count, half=half, k_steps=k_steps, acc_base=acc_base,
                   m_stride=m_stride, n_stride=n_stride, b_base=slot, b_stride=0, a_base=a_base, a_stride=0,
                   tag=tag & 0xFF, **head)


async def resident_operands(env):
    """A tile and a B block of each operand style in one operand bank, both regions left valid."""
    loads, unpacks = [], []
    for unit_b, base, rows, slot_bytes in ((0, RESIDENT_A, 16, TILE_BYTES), (1, RESIDENT_B, ROWS, BLOCK_BYTES)):
        for style, slot in SLOT.items():
            in_fmt = INPUT_OF_STYLE[style]
            bits = streams.float_bits(env.np_rng, (rows, 16), in_fmt, spread=2)
            address = base + slot * 0x400
            loads.append((address, streams.matrix_image(bits, mm.IN_BYTES[in_fmt], ROW_STRIDE)))
            unpacks.append(mm.unpack(unit_b=unit_b, in_fmt=in_fmt, release_step=int(slot == len(SLOT) - 1),
                                     spad_addr=address, row_stride=ROW_STRIDE, slot_stride=slot_bytes, count=1,
                                     first_slot=slot, k_steps=1, tag=0xE0 + 0x10 * unit_b + slot))
    await env.preload(loads)
    await env.run_stream(unpacks)


def build(specs, first_tag):
    return [math_command(tag=first_tag + index, **spec) for index, spec in enumerate(specs)]


def one_format(specs):
    """The same commands, all in FP32 from EXP8 operands."""
    return [{**spec, "acc_fmt": mm.ACC_FP32, "opnd_fmt": mm.OPND_EXP8} for spec in specs]


# hazard

# (m_count, n_count) of d instructions into d blocks
SHAPES = {1: (1, 1), 2: (2, 1), 3: (3, 1), 4: (4, 1), 5: (5, 1), 6: (6, 1), 7: (7, 1), 8: (8, 1), 9: (3, 3),
          10: (5, 2)}


def hazard_programs():
    fp32, bf16, fp16, int32 = mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16, mm.ACC_INT32
    programs = []

    # every accumulation follows a write of another acc_fmt into its block
    specs = [dict(acc_fmt=fp32, clear=1, acc_base=4)]
    specs += [dict(acc_fmt=acc_fmt, acc_base=4) for acc_fmt in (bf16, fp32, bf16, fp32)]
    specs += [dict(acc_fmt=fp32, clear=1, half=1, acc_base=5)]
    specs += [dict(acc_fmt=acc_fmt, half=1, acc_base=5) for acc_fmt in (fp16, int32, bf16, fp32, int32)]
    programs.append(("alternating acc_fmt", specs))

    # a read 1 to 10 instructions after a write of another acc_fmt waits 9 down to 0 cycles
    specs = []
    for distance, (m_count, n_count) in SHAPES.items():
        half = distance % 2
        specs += [dict(acc_fmt=fp32, clear=1, half=half, acc_base=8, m_count=m_count, n_count=n_count,
                       m_stride=n_count, n_stride=1),
                  dict(acc_fmt=bf16, half=half, acc_base=8)]
    programs.append(("write distance", specs))

    # only the newest write of the same half counts, and clears, operand styles and passes do not wait
    specs = [dict(acc_fmt=fp32, clear=1, acc_base=21, m_count=3, m_stride=1),
             dict(acc_fmt=bf16, clear=1, half=1, acc_base=20),
             dict(acc_fmt=fp32, clear=1, acc_base=20),
             dict(acc_fmt=bf16, half=1, acc_base=20),
             dict(acc_fmt=bf16, clear=1, acc_base=20),
             dict(acc_fmt=bf16, acc_base=20),
             dict(acc_fmt=fp32, acc_base=20),
             dict(acc_fmt=fp32, opnd_fmt=mm.OPND_FP16, acc_base=20),
             dict(acc_fmt=fp32, acc_base=20, passes=3),
             dict(acc_fmt=bf16, op=mm.ELWMUL, acc_base=20),
             dict(acc_fmt=fp32, op=mm.ELWADD, acc_base=20, m_count=2, m_stride=1),
             dict(acc_fmt=int32, acc_base=20),
             dict(acc_fmt=int32, clear=1, acc_base=20, k_steps=2),
             dict(acc_fmt=fp16, op=mm.ELWSUB, acc_base=21)]
    programs.append(("newest write, clears, operand style and passes", specs))

    # waits inside a command, behind earlier instructions of that command
    specs = [dict(acc_fmt=fp32, clear=1, acc_base=10, m_count=4, m_stride=1),
             dict(acc_fmt=bf16, clear=1, acc_base=16),
             dict(acc_fmt=bf16, acc_base=16, m_count=3, m_stride=29),
             dict(acc_fmt=fp32, acc_base=13, m_count=2, n_count=2, m_stride=3, n_stride=1, passes=2),
             dict(acc_fmt=fp16, op=mm.ELWMUL, acc_base=13, m_count=3, m_stride=1),
             dict(acc_fmt=fp32, acc_base=14, k_steps=2, passes=2)]
    programs.append(("waits inside a command", specs))
    return programs


@cocotb.test()
async def perf_hazard(dut):
    """Hazard cycles of streams from a resident operand bank, each instruction's wait from the 9-cycle write rule."""
    name = "perf_hazard"
    env = MxuEnv(dut, CASES[name]["seed"], name=name, rows=ROWS, backpressure=0)
    await env.start()
    await resident_operands(env)
    events = PortEvents(env)
    trace = IssueTrace(env)
    tag = 0
    for label, specs in hazard_programs():
        for kind, program in (("", specs), (", control in FP32", one_format(specs))):
            commands = build(program, tag)
            tag += len(commands)
            stream = expand(commands)
            cycles = resident_schedule(stream)
            expected = resident_counts(cycles)
            run = await run_program(env, events, trace, commands)
            judge(env, label + kind, run.perf, expected)
            check_issues(env, label + kind, cycles, run.issues)
            check_model_count(env, label + kind, run, stream)
            if kind and expected[HAZARD]:
                env.fail(f"{label}{kind}: the control predicts {expected[HAZARD]} hazard cycles")
            if not kind and not expected[HAZARD]:
                env.fail(f"{label}: the program predicts no hazard cycle")
    await env.check(name, final=True)
    env.finish()


# bank wait

def fill_bank(tag, held):
    """Unpacks that fill one bank, with the A tile brought in by a load whose post the unpack waits on if held."""
    a_source = dict(spad_addr=FILL_A)
    commands = []
    if held:
        commands.append(mm.dma(dir_store=0, axi_addr=HELD_AXI, spad_addr=HELD_A, row_bytes=TILE_BYTES, rows=1,
                               post_en=1, post_sem=FILL_SEM, tag=tag & 0xFF))
        a_source = dict(spad_addr=HELD_A, wait_en=1, wait_sem=FILL_SEM)
    commands.append(mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=FILL_B, row_stride=ROW_STRIDE,
                              slot_stride=BLOCK_BYTES, count=1, k_steps=1, tag=(tag + 1) & 0xFF))
    commands.append(mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, row_stride=ROW_STRIDE,
                              slot_stride=TILE_BYTES, count=1, k_steps=1, tag=(tag + 2) & 0xFF, **a_source))
    return commands


def step_math(tag, k_steps, acc_base, irq):
    m_count, n_count = STEP_SHAPE
    return mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1, passes=1,
                   m_count=m_count, n_count=n_count, half=0, k_steps=k_steps, acc_base=acc_base, m_stride=n_count,
                   n_stride=1, irq=int(irq), tag=tag & 0xFF)


# (fills before a held run, fills before the reference run, math commands, instructions before the wait)
PER_STEP = STEP_SHAPE[0] * STEP_SHAPE[1]
BANK_SCENARIOS = {
    "first K step": (0, 1, lambda tag: [step_math(tag, 1, 0, True)], 0),
    "second K step": (1, 2, lambda tag: [step_math(tag, 2, 4, True)], PER_STEP),
    "next command": (1, 2, lambda tag: [step_math(tag, 1, 8, False), step_math(tag + 1, 1, 12, True)], PER_STEP),
}


@cocotb.test()
async def perf_bank_wait(dut):
    """Bank wait while the load that feeds the A region is held on AXI until a chosen cycle."""
    name = "perf_bank_wait"
    case = CASES[name]
    env = MxuEnv(dut, case["seed"], name=name, rows=ROWS, backpressure=0)
    await env.start()
    images = [streams.matrix_image(streams.float_bits(env.np_rng, (rows, 16), mm.IN_BF16, spread=2), 2, ROW_STRIDE)
              for rows in (16, ROWS, 16)]
    await env.preload([(FILL_A, images[0]), (FILL_B, images[1])])
    env.stage_axi(HELD_AXI, images[2])
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_MATH)
    events = PortEvents(env)
    trace = IssueTrace(env)
    gate = ReadGate(env)
    tag = 0x10

    for label, (pre, reference_pre, maths, before) in BANK_SCENARIOS.items():
        # reference with every bank the math reads already valid
        for index in range(reference_pre):
            await env.run_stream(fill_bank(tag + 4 * index, held=False))
        commands = maths(tag + 0x40)
        count = len(expand(commands))
        reference = await run_program(env, events, trace, commands)
        judge(env, f"{label}, reference", reference.perf,
              {ISSUED: count, BANK: 0, SEMAPHORE: 0, HAZARD: 0, EMPTY: IDLE_EMPTY, ACTIVE: count + IDLE_EMPTY})
        if len(reference.irqs) != 1:
            raise CheckFailure(f"{label}: {len(reference.irqs)} rises of irq_o in the reference run")
        reference_latency = reference.irqs[0] - reference.start
        # latest start of math after the CTRL write, from the reference run's irq_o
        start_latest = reference_latency - IRQ_AFTER_ISSUE - (count - 1) - START_TO_ISSUE
        tag = (tag + 0x50) & 0xFF

        first = None
        for hold in case["holds"]:
            run_label = f"{label}, A load held {hold} cycles"
            for index in range(pre):
                await env.run_stream(fill_bank(tag + 4 * index, held=False))
            commands = fill_bank(tag + 0x20, held=True) + maths(tag + 0x40)
            stream = expand([command for command in commands if command.opcode == mm.OPC_MATH])
            run = await run_program(env, events, trace, commands, gate=gate, hold=hold)
            tag = (tag + 0x50) & 0xFF
            check_model_count(env, run_label, run, stream)
            if len(run.irqs) != 1 or len(run.beats) != 1:
                raise CheckFailure(f"{run_label}: {len(run.irqs)} rises of irq_o and {len(run.beats)} last R beats")
            beat = run.beats[0] - run.start
            latency = run.irqs[0] - run.start
            if beat < hold:
                env.fail(f"{run_label}: the last R beat came {beat} cycles after the CTRL write, inside the hold")

            # math starts as in the reference, so the wait is exactly the delay of its completion
            wait = latency - reference_latency
            after = count - before
            low = (beat + 1) - start_latest - START_TO_ISSUE - before
            top = latency - IRQ_AFTER_ISSUE - (after - 1) - 1 - START_TO_ISSUE - before
            env.log.info("%s: last R beat %d and irq_o %d cycles after the CTRL write (reference %d), bank wait "
                         "bounds %d to %d", run_label, beat, latency, reference_latency, low, top)
            judge(env, run_label, run.perf, {ISSUED: count, BANK: wait, SEMAPHORE: 0, HAZARD: 0, EMPTY: IDLE_EMPTY,
                                             ACTIVE: count + wait + IDLE_EMPTY})
            if not low <= run.perf[BANK] <= top:
                env.fail(f"{run_label}: PERF[3] {run.perf[BANK]} outside {low} to {top}, the bounds from the last R "
                         f"beat ({beat}) and irq_o ({latency})")
            if low <= 0:
                env.fail(f"{run_label}: the hold of {hold} cycles does not force a bank wait (lower bound {low})")

            # the wait follows the held beat cycle for cycle
            if first is None:
                first = (beat, run.perf[BANK])
            elif run.perf[BANK] - first[1] != beat - first[0]:
                env.fail(f"{run_label}: PERF[3] {run.perf[BANK]} moved by {run.perf[BANK] - first[1]} against the "
                         f"first hold, while the last R beat moved by {beat - first[0]}")

            # a wait behind issued instructions is the gap in their issue cycles
            if len(run.issues) == count:
                gaps = [b - a - 1 for a, b in zip(run.issues, run.issues[1:])]
                expected_gaps = [0] * (count - 1)
                if before:
                    expected_gaps[before - 1] = run.perf[BANK]
                if gaps != expected_gaps:
                    env.fail(f"{run_label}: cycles without issue between the issues {gaps}, expected {expected_gaps}")
            else:
                env.fail(f"{run_label}: {len(run.issues)} issues seen, expected {count}")
    await env.check(name, final=True)
    env.finish()


# empty cycles

@cocotb.test()
async def perf_empty(dut):
    """Empty cycles of math going active and idle, and none between commands queued back to back."""
    name = "perf_empty"
    env = MxuEnv(dut, CASES[name]["seed"], name=name, rows=ROWS, backpressure=0)
    await env.start()
    await resident_operands(env)
    events = PortEvents(env)
    trace = IssueTrace(env)
    fp32, exp8, fp16 = mm.ACC_FP32, mm.OPND_EXP8, mm.OPND_FP16

    back_to_back = [dict(acc_fmt=fp32, clear=1, acc_base=0),
                    dict(acc_fmt=fp32, acc_base=0),
                    dict(acc_fmt=fp32, opnd_fmt=fp16, clear=1, acc_base=1, m_count=2, n_count=2, m_stride=2,
                         n_stride=1, passes=2),
                    dict(acc_fmt=fp32, op=mm.ELWMUL, acc_base=1, m_count=3, m_stride=1),
                    dict(acc_fmt=fp32, op=mm.ELWADD, clear=1, half=1, acc_base=7),
                    dict(acc_fmt=fp32, opnd_fmt=fp16, half=1, acc_base=7, k_steps=3, passes=2),
                    dict(acc_fmt=fp32, op=mm.ELWSUB, acc_base=0),
                    dict(acc_fmt=fp32, clear=1, acc_base=9, m_count=8, m_stride=1),
                    dict(acc_fmt=fp32, acc_base=9),
                    dict(acc_fmt=fp32, opnd_fmt=exp8, half=1, acc_base=7, passes=4),
                    dict(acc_fmt=fp32, op=mm.ELWMUL, opnd_fmt=fp16, acc_base=2),
                    dict(acc_fmt=fp32, acc_base=3)]
    programs = [("one instruction from idle", [dict(acc_fmt=fp32, clear=1, acc_base=0)]),
                ("one command of twelve instructions", [dict(acc_fmt=fp32, clear=1, acc_base=20, m_count=2,
                                                             m_stride=1, passes=2, k_steps=3)]),
                ("twelve commands back to back", back_to_back)]
    tag = 0
    for label, specs in programs:
        commands = build(specs, tag)
        tag += len(commands)
        stream = expand(commands)
        cycles = resident_schedule(stream)
        expected = resident_counts(cycles)
        if expected[HAZARD]:
            raise CheckFailure(f"{label}: the program itself predicts {expected[HAZARD]} hazard cycles")
        run = await run_program(env, events, trace, commands)
        judge(env, label, run.perf, expected)
        check_issues(env, label, cycles, run.issues)
        check_model_count(env, label, run, stream)

    # one command per push with run set, math idle before each push
    label = "three commands with math idle between them"
    commands = build([dict(acc_fmt=fp32, clear=1, acc_base=24, m_count=2, m_stride=1),
                      dict(acc_fmt=fp32, acc_base=24, m_count=2, m_stride=1, passes=2),
                      dict(acc_fmt=fp32, op=mm.ELWMUL, acc_base=25, k_steps=2)], tag)
    tag += len(commands)
    count = len(expand(commands))
    issued = env.model.status.issued
    await env.write_ok(reg("PERF_CLEAR"), 0)
    for command in commands:
        await env.push(command)
        await env.wait_idle(poll=8)
    perf = await env.perf()
    if env.model.status.issued - issued != count:
        env.fail(f"{label}: the model issued {env.model.status.issued - issued}, the command loops give {count}")
    judge(env, label, perf, {ISSUED: count, BANK: 0, SEMAPHORE: 0, HAZARD: 0, EMPTY: 3 * IDLE_EMPTY,
                             ACTIVE: count + 3 * IDLE_EMPTY})

    # the second command waits on the first one's post, which comes after that one's last write
    label = "math waiting on its own post"
    commands = build([dict(acc_fmt=fp32, clear=1, acc_base=26, m_count=3, m_stride=1, post_en=1, post_sem=2),
                      dict(acc_fmt=fp32, acc_base=26, m_count=2, m_stride=1, wait_en=1, wait_sem=2)], tag)
    count = len(expand(commands))
    run = await run_program(env, events, trace, commands)
    judge(env, label, run.perf, {ISSUED: count, BANK: 0, HAZARD: 0, EMPTY: 2 * IDLE_EMPTY,
                                 ACTIVE: count + 2 * IDLE_EMPTY, SEMAPHORE: (WRITE_LATENCY, run.perf[0])})
    check_model_count(env, label, run, expand(commands))
    await env.check(name, final=True)
    env.finish()


# random mix

def pick(rng, count, modulus, valid):
    """A base and a stride whose count indices modulo modulus all satisfy valid."""
    while True:
        base, stride = int(rng.integers(0, modulus)), int(rng.integers(0, modulus))
        if all(valid((base + index * stride) % modulus) for index in range(count)):
            return base, stride


def mix_command(rng, style, written, previous, k_steps, release_step, chase):
    """A random MATH command on the operand slots of a mix bank.

    A chasing command accumulates in another acc_fmt into the block that the command before wrote last.
    """
    formats = ACC_OF_STYLE[style]
    chase = chase and bool(previous)
    if chase and len(formats) > 1:
        acc_fmt = next(acc_fmt for acc_fmt in formats if acc_fmt != previous[2])
    else:
        acc_fmt = int(rng.choice(formats))
    op = int(rng.choice([mm.MATMUL, mm.MATMUL, mm.ELWMUL, mm.ELWADD, mm.ELWSUB]))
    single_pass = op in (mm.ELWADD, mm.ELWSUB) or style == mm.OPND_INT8
    passes = 1 if single_pass or rng.random() < 0.6 else int(rng.integers(2, 4))
    m_count = int(rng.integers(1, 4))
    n_count = int(rng.integers(1, 3)) if op == mm.MATMUL else 1
    b_base, b_stride = pick(rng, m_count, 8, lambda slot: slot < MIX_SLOTS)
    if op == mm.MATMUL:
        a_base, a_stride = pick(rng, n_count, 4, lambda tile: tile < MIX_SLOTS)
    else:
        a_base, a_stride = pick(rng, m_count, 64 // ROWS, lambda group: group // GROUPS < MIX_SLOTS)
    half = int(rng.integers(0, 2))
    acc_base, m_stride, n_stride = (int(value) for value in rng.integers(0, MIX_BLOCKS, 3))
    if chase:
        half, acc_base, m_stride, n_stride = previous[0], previous[1], 0, 0
    targets = {(acc_base + m * m_stride + n * n_stride) % 32 for m in range(m_count) for n in range(n_count)}
    clear = int(not all(written[half][block] for block in targets) or (not chase and rng.random() < 0.25))
    for block in targets:
        written[half][block] = True
    last = (acc_base + (m_count - 1) * m_stride + (n_count - 1) * n_stride) % 32
    previous[:] = [half, last, acc_fmt]
    return dict(op=op, opnd_fmt=style, acc_fmt=acc_fmt, clear=clear, release_step=release_step, passes=passes,
                m_count=m_count, n_count=n_count, half=half, k_steps=k_steps, acc_base=acc_base, m_stride=m_stride,
                n_stride=n_stride, b_base=b_base, b_stride=b_stride, a_base=a_base, a_stride=a_stride)


def split_gaps(stream, cycles):
    """Cycles without issue after each instruction but the first, split by the MATH section's rules.

    Inside a K step, or after a step that keeps its bank, the bank is valid, so an instruction must issue in the
    cycle the acc_fmt rule allows, and every cycle it waits is a hazard. After a release the wait may also be for
    the bank, and only the cycles before the rule allows the issue can be hazard cycles.
    Returns the hazard cycles inside steps, the most hazard cycles after releases, the cycles without issue after
    releases and the instructions that issued off the rule.
    """
    inside, after_release_hazard, after_release, misses = 0, 0, 0, []
    newest = {}
    for position, (instruction, cycle) in enumerate(zip(stream, cycles)):
        if position:
            natural = cycles[position - 1] + 1
            ready = hazard_ready(newest, instruction)
            due = natural if ready is None else max(natural, ready)
            if instruction.opens_step and stream[position - 1].releases:
                after_release += cycle - natural
                after_release_hazard += due - natural
                if cycle < due:
                    misses.append(f"instruction {position} issued {due - cycle} cycles before its hazard ended")
            else:
                inside += cycle - natural
                if cycle != due:
                    misses.append(f"instruction {position} issued {cycle - natural} cycles after the one before, "
                                  f"the acc_fmt rule gives {due - natural}")
        newest[(instruction.half, instruction.block)] = (cycle, instruction.acc_fmt)
    return inside, after_release_hazard, after_release, misses


async def perf_mix(dut, name):
    case = CASES[name]
    env = MxuEnv(dut, case["seed"], name=name, rows=ROWS, backpressure=case["stall"])
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    await env.write_ok(reg("IRQ_ENABLE"), IRQ_DONE_MATH)
    events = PortEvents(env)
    trace = IssueTrace(env)

    # every bank is filled by an A load that unpacker A waits on, and a preloaded B pair
    loads, dma, unpack_a, unpack_b, specs = [], [], [], [], []
    written = [[False] * 32, [False] * 32]
    previous = []
    fill = 0
    while fill < case["fills"]:
        size = 1 if fill == case["fills"] - 1 else int(rng.integers(1, 3))
        style = int(rng.choice(list(SLOT), p=STYLE_ODDS)) if fill else mm.OPND_EXP8
        for _ in range(size):
            in_fmt = INPUT_OF_STYLE[style]
            width = mm.IN_BYTES[in_fmt]
            a_bits = streams.float_bits(env.np_rng, (16 * MIX_SLOTS, 16), in_fmt, spread=2)
            b_bits = streams.float_bits(env.np_rng, (ROWS * MIX_SLOTS, 16), in_fmt, spread=2)
            a_axi, a_spad, b_spad = MIX_AXI + 0x1000 * fill, MIX_A + 0x1000 * fill, MIX_B + 0x400 * fill
            env.stage_axi(a_axi, streams.matrix_image(a_bits, width, ROW_STRIDE))
            loads.append((b_spad, streams.matrix_image(b_bits, width, ROW_STRIDE)))
            dma.append(mm.dma(dir_store=0, axi_addr=a_axi, spad_addr=a_spad, row_bytes=MIX_SLOTS * TILE_BYTES, rows=1,
                              post_en=1, post_sem=MIX_SEM, tag=fill))
            unpack_a.append(mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_spad,
                                      row_stride=ROW_STRIDE, slot_stride=TILE_BYTES, count=MIX_SLOTS, k_steps=1,
                                      wait_en=1, wait_sem=MIX_SEM, tag=0x40 + fill))
            unpack_b.append(mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_spad,
                                      row_stride=ROW_STRIDE, slot_stride=BLOCK_BYTES, count=MIX_SLOTS, k_steps=1,
                                      tag=0x60 + fill))
            fill += 1
        # commands that keep the group's first bank, then one K step per bank of the group with release, the
        # second command of each group chasing the first
        shapes = [(int(rng.integers(1, 3)), 0) for _ in range(int(rng.integers(1, 4)))] + [(size, 1)]
        for position, (k_steps, release_step) in enumerate(shapes):
            chase = position == 1 or (position > 1 and rng.random() < 0.3)
            specs.append(mix_command(rng, style, written, previous, k_steps, release_step, chase))
    maths = [mm.math(tag=0x80 + index, irq=int(index == len(specs) - 1), **spec) for index, spec in enumerate(specs)]
    await env.preload(loads)

    label = f"{name}, {case['fills']} banks, {len(maths)} MATH commands"
    stream = expand(maths)
    count = len(stream)
    run = await run_program(env, events, trace, dma + unpack_a + unpack_b + maths)
    check_model_count(env, label, run, stream)
    if len(run.irqs) != 1 or len(run.issues) != count:
        raise CheckFailure(f"{label}: {len(run.irqs)} rises of irq_o and {len(run.issues)} issues seen, expected one "
                           f"and {count}")
    inside, hazard_after_release, after_release, misses = split_gaps(stream, run.issues)
    for miss in misses[:8]:
        env.log.error("%s: %s", label, miss)
    if misses:
        env.fail(f"{label}: {len(misses)} instructions issued off the acc_fmt rule, first: {misses[0]}")

    # the first instruction may wait for its bank from two cycles after the start, which follows the CTRL write
    span = run.issues[-1] - run.issues[0] + 1
    first_wait = max(0, run.issues[0] - run.start - START_TO_ISSUE)
    irq_latency = run.irqs[0] - run.start
    expected = {
        ISSUED: count,
        SEMAPHORE: 0,
        EMPTY: IDLE_EMPTY,
        HAZARD: (inside, inside + hazard_after_release),
        BANK: (after_release - hazard_after_release, after_release + first_wait),
        ACTIVE: (span + IDLE_EMPTY, min(span + IDLE_EMPTY + first_wait, irq_latency - IRQ_AFTER_ISSUE + WRITE_LATENCY)),
    }
    env.log.info("%s: %d instructions over %d cycles of issue, %d cycles without issue inside steps and %d after "
                 "releases, irq_o %d cycles after the CTRL write", label, count, span, inside, after_release,
                 irq_latency)
    judge(env, label, run.perf, expected)
    if run.perf[BANK] + run.perf[HAZARD] < span - count:
        env.fail(f"{label}: PERF[3] + PERF[5] = {run.perf[BANK] + run.perf[HAZARD]}, fewer than the {span - count} "
                 f"cycles without issue between the first issue and the last")
    if not inside or not after_release:
        env.fail(f"{label}: the stream must reach hazard cycles inside steps ({inside}) and waits after releases "
                 f"({after_release})")
    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def perf_mix_0(dut):
    await perf_mix(dut, "perf_mix_0")


@cocotb.test()
async def perf_mix_1(dut):
    await perf_mix(dut, "perf_mix_1")


# pytest entry points, on the top-level builds at both sizes

SIZES = [pytest.param(2, id="rows2"), pytest.param(8, id="rows8")]


def run_case(testcase, rows):
    run_top_level("test_perf_split", testcase, CASES[testcase]["seed"], rows)


@pytest.mark.parametrize("rows", SIZES)
def test_perf_hazard(rows):
    run_case("perf_hazard", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_perf_bank_wait(rows):
    run_case("perf_bank_wait", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_perf_empty(rows):
    run_case("perf_empty", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_perf_mix_0(rows):
    run_case("perf_mix_0", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_perf_mix_1(rows):
    run_case("perf_mix_1", rows)

import json
import sys
from collections import Counter
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, IssueTrace, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = env_module.mm
CASE = json.loads((HERE.parents[0] / "cases" / "math_stream.json").read_text())["math_stream"]
ROWS = streams.ROWS
GROUPS = 16 // ROWS
ROW_GROUPS = 64 // ROWS
A_ADDR = 0x10000
B_ADDR = 0x20000
ROW_STRIDE = 64

# longest format-change wait, the math pipeline latency
PIPELINE_LATENCY = 9
# Dst sources of probe_dst_dist besides the RAM
FORWARD_DISTANCES = (1, 2, 3, 4)

# input format of each operand file slot, A tiles and B blocks
A_FORMATS = {0: mm.IN_BF16, 1: mm.IN_FP16, 2: mm.IN_INT8, 3: mm.IN_FP32}
B_FORMATS = {0: mm.IN_BF16, 1: mm.IN_BF16, 2: mm.IN_FP16, 3: mm.IN_FP16, 4: mm.IN_INT8, 5: mm.IN_INT8,
             6: mm.IN_FP32, 7: mm.IN_FP32}
SOURCES = {style: ({slot for slot, fmt in A_FORMATS.items() if streams.OPND_OF_INPUT[fmt] == style},
                   {slot for slot, fmt in B_FORMATS.items() if streams.OPND_OF_INPUT[fmt] == style})
           for style in (mm.OPND_EXP8, mm.OPND_FP16, mm.OPND_INT8)}

# one accumulator format, so that no instruction may wait
RATE_FORMATS = ((mm.OPND_EXP8, mm.ACC_FP32), (mm.OPND_FP16, mm.ACC_FP32))

# (m_count, n_count, k_steps) of two or three instructions per pass, drawn when one is not
SHAPES = {
    mm.MATMUL: ((2, 1, 1), (1, 2, 1), (1, 1, 2), (3, 1, 1), (1, 3, 1), (1, 1, 3)),
    mm.ELWMUL: ((2, 1, 1), (1, 1, 2), (3, 1, 1), (1, 1, 3)),
}
SHAPES[mm.ELWADD] = SHAPES[mm.ELWSUB] = SHAPES[mm.ELWMUL]

# issue figures of math_stream, judged by math_stream_rate
RATE = {"measured": False, "problems": [], "figures": []}


class Instruction:
    def __init__(self, command, index, half, block, clear):
        self.command = command
        self.index = index
        self.half = half
        self.block = block
        self.clear = clear


def instructions(c, index):
    """The instructions of one MATH command in issue order, as the Interface chapter's loops give them."""
    result = []
    for step in range(c.k_steps):
        for phase in range(c.passes):
            for m in range(c.m_count):
                for n in range(c.n_count):
                    if c.op == mm.MATMUL:
                        block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                    else:
                        block = (c.acc_base + m * c.m_stride) % 32
                    result.append(Instruction(c, index, c.half, block, bool(c.clear) and step == 0 and phase == 0))
    return result


def pick(rng, count, modulus, valid):
    """A base and a stride whose count indices modulo modulus all satisfy valid."""
    while True:
        base, stride = int(rng.integers(0, modulus)), int(rng.integers(0, modulus))
        if all(valid((base + index * stride) % modulus) for index in range(count)):
            return base, stride


def random_command(rng, formats, written, blocks, tag):
    opnd_fmt, acc_fmt = formats[int(rng.integers(0, len(formats)))]
    op = int(rng.choice([mm.MATMUL, mm.MATMUL, mm.ELWMUL, mm.ELWADD, mm.ELWSUB]))
    shapes = SHAPES[op]
    m_count, n_count, k_steps = (1, 1, 1) if rng.random() < 0.5 else shapes[int(rng.integers(0, len(shapes)))]
    single_pass = op in (mm.ELWADD, mm.ELWSUB) or opnd_fmt == mm.OPND_INT8
    passes = 1 if single_pass or rng.random() < 0.6 else int(rng.integers(2, 5))
    tiles, b_slots = SOURCES[opnd_fmt]
    b_base, b_stride = pick(rng, m_count, 8, lambda slot: slot in b_slots)
    if op == mm.MATMUL:
        a_base, a_stride = pick(rng, n_count, 4, lambda tile: tile in tiles)
    else:
        a_base, a_stride = pick(rng, m_count, ROW_GROUPS, lambda group: group // GROUPS in tiles)
    half = int(rng.integers(0, 2))
    acc_base, m_stride, n_stride = (int(value) for value in rng.integers(0, blocks, 3))
    targets = {(acc_base + m * m_stride + n * n_stride) % 32 for m in range(m_count) for n in range(n_count)}
    clear = int(not all(written[half][block] for block in targets) or rng.random() < 0.2)
    for block in targets:
        written[half][block] = True
    return mm.math(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=clear, release_step=0, passes=passes,
                   m_count=m_count, n_count=n_count, half=half, k_steps=k_steps, acc_base=acc_base,
                   m_stride=m_stride, n_stride=n_stride, b_base=b_base, b_stride=b_stride, a_base=a_base,
                   a_stride=a_stride, tag=tag)


def format_changes(stream):
    """Reads whose newest earlier write into the block, in this burst, has another acc_fmt.

    Returns the instruction distance of each such read to that write.
    """
    last = {}
    distances = []
    for position, instruction in enumerate(stream):
        key = (instruction.half, instruction.block)
        if not instruction.clear and key in last and last[key][1] != instruction.command.acc_fmt:
            distances.append(position - last[key][0])
        last[key] = (position, instruction.command.acc_fmt)
    return distances


class ProbeTrace(IssueTrace):
    """Issue cycles, and Dst reads at stage A from the testbench probes."""

    def __init__(self, env):
        super().__init__(env)
        self.distances = Counter()
        cocotb.start_soon(self._probes())

    async def _probes(self):
        dut = self.env.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.probe_dst_valid.value):
                self.distances[int(dut.probe_dst_dist.value)] += 1


async def load_operands(env):
    """Every A tile and B block of operand bank 0 from the scratchpad, both regions left valid."""
    loads, unpacks = [], []
    for unit_b, formats, base, rows in ((0, A_FORMATS, A_ADDR, 16), (1, B_FORMATS, B_ADDR, ROWS)):
        for slot, in_fmt in formats.items():
            bits = streams.float_bits(env.np_rng, (rows, 16), in_fmt, spread=2)
            address = base + slot * rows * ROW_STRIDE
            loads.append((address, streams.matrix_image(bits, mm.IN_BYTES[in_fmt], ROW_STRIDE)))
            unpacks.append(mm.unpack(unit_b=unit_b, in_fmt=in_fmt, release_step=int(slot == len(formats) - 1),
                                     spad_addr=address, row_stride=ROW_STRIDE, slot_stride=rows * ROW_STRIDE,
                                     count=1, first_slot=slot, k_steps=1, tag=0xC0 + 0x10 * unit_b + slot))
    await env.preload(loads)
    await env.run_stream(unpacks)


async def run_burst(env, trace, commands):
    """Pushes the commands with run clear, clears PERF, sets run and waits for idle."""
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("PERF_CLEAR"), 1)
    first = len(trace.cycles)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    perf = await env.perf()
    return perf, trace.cycles[first:]


def gap_report(stream, cycles, commands):
    """Where the cycles without issue fall, each with the instruction counts of the commands before it."""
    sizes = [len(instructions(command, index)) for index, command in enumerate(commands)]
    lines = []
    for position in range(1, min(len(stream), len(cycles))):
        idle = cycles[position] - cycles[position - 1] - 1
        if idle <= 0:
            continue
        index = stream[position].index
        where = f"command {index}" if stream[position - 1].index != index else f"inside command {index}"
        first = max(0, index - 10)
        lines.append(f"{idle} idle before instruction {position}, {where}, instructions of commands {first} to "
                     f"{index}: {' '.join(str(size) for size in sizes[first:index + 1])}")
    return lines


def judge_rate(env, label, commands, stream, perf, cycles):
    """The issue rate of one burst, against the Interface chapter's MATH section."""
    count = len(stream)
    issued = perf[env_module.PERF_ISSUED]
    hazard = perf[env_module.PERF_STALL_HAZARD]
    active = perf[env_module.PERF_MATH_ACTIVE]
    changes = format_changes(stream)
    span = cycles[-1] - cycles[0] + 1 if cycles else 0
    idle = span - len(cycles)
    singles = sum(len(instructions(command, index)) == 1 for index, command in enumerate(commands))
    figure = (f"{label}: {len(commands)} commands ({singles} of one instruction), {count} instructions, "
              f"{span} cycles from the first issue to the last, {idle} without issue, hazard {hazard}, "
              f"{len(changes)} reads after an acc_fmt change, math active {active}, "
              f"PERF[2]/PERF[1] {issued / active if active else 0:.3f}")
    env.log.info("figure: %s", figure)
    RATE["figures"].append(figure)
    problems = []
    if issued != count or len(cycles) != count:
        problems.append(f"{label}: PERF issued {issued}, {len(cycles)} issues seen, expected {count}")
    for index, name in ((env_module.PERF_STALL_BANK, "bank wait"), (env_module.PERF_STALL_SEM, "semaphore wait")):
        if perf[index]:
            problems.append(f"{label}: PERF {name} {perf[index]}, expected 0 with the bank valid and no waits")
    # one instruction per cycle from the first issue to the last, but for format-change waits
    if idle != hazard:
        problems.append(f"{label}: {count} instructions took {span} cycles from the first issue to the last, "
                        f"{idle} without issue, of which PERF hazard counts {hazard}")
    if hazard > PIPELINE_LATENCY * len(changes):
        problems.append(f"{label}: PERF hazard {hazard}, more than {PIPELINE_LATENCY} for each of the "
                        f"{len(changes)} reads after an acc_fmt change")
    if 1 in changes and hazard == 0:
        problems.append(f"{label}: a read right after a write of another acc_fmt into its block did not wait")
    if active < span:
        problems.append(f"{label}: PERF math active {active}, fewer than the {span} cycles of issue")
    if problems:
        for line in gap_report(stream, cycles, commands)[:12]:
            env.log.info("%s: %s", label, line)
        for index, c in enumerate(commands):
            env.log.info("%s: command %2d op %d passes %d m %d n %d k %d half %d acc_base %2d m_stride %2d "
                         "n_stride %2d clear %d acc_fmt %d", label, index, c.op, c.passes, c.m_count, c.n_count,
                         c.k_steps, c.half, c.acc_base, c.m_stride, c.n_stride, c.clear, c.acc_fmt)
    RATE["problems"] += problems


@cocotb.test()
async def math_stream(dut):
    """Random streams of short MATH commands from a resident operand bank, every datum against the model."""
    name = "math_stream"
    env = MxuEnv(dut, CASE["seed"], name=name, rows=ROWS, backpressure=0)
    rng = np.random.default_rng([CASE["seed"], ROWS])
    await env.start()
    trace = ProbeTrace(env)
    await load_operands(env)

    written = [[False] * 32, [False] * 32]
    bursts = ([("rate", RATE_FORMATS)] * CASE["rate_bursts"]
              + [("formats", mm.arith.LEGAL_FORMATS)] * CASE["format_bursts"])
    reads = 0
    for number, (kind, formats) in enumerate(bursts):
        label = f"burst {number} ({kind})"
        commands = [random_command(rng, formats, written, CASE["blocks"], tag) for tag in range(CASE["commands"])]
        stream = [instruction for index, command in enumerate(commands) for instruction in instructions(command, index)]
        reads += sum(not instruction.clear for instruction in stream)
        perf, cycles = await run_burst(env, trace, commands)
        judge_rate(env, label, commands, stream, perf, cycles)
        await env.check(f"{name}_burst{number}", final=number == len(bursts) - 1)
    RATE["measured"] = True

    # the stream must reach forwarding at every distance and the RAM
    histogram = trace.distances
    env.log.info("%s: Dst sources by distance %s", name, dict(sorted(histogram.items())))
    if sum(histogram.values()) != reads:
        env.fail(f"{name}: the probe saw {sum(histogram.values())} Dst reads, the stream has {reads}")
    for distance in (0, *FORWARD_DISTANCES):
        if histogram[distance] == 0:
            env.fail(f"{name}: no instruction took its Dst datum at distance {distance}")
    env.finish()


@cocotb.test()
async def math_stream_rate(dut):
    """The issue figures that math_stream measured, one instruction per cycle but for format-change waits."""
    if not RATE["measured"]:
        raise CheckFailure("math_stream did not measure the issue rate of every burst")
    for figure in RATE["figures"]:
        cocotb.log.info("figure: %s", figure)
    if RATE["problems"]:
        raise CheckFailure(f"{len(RATE['problems'])} rate problem(s): " + "; ".join(RATE["problems"][:8]))


# pytest entry points, on the top-level builds at both sizes

@pytest.mark.parametrize("rows", [pytest.param(2, id="rows2"), pytest.param(8, id="rows8")])
def test_math_stream(rows):
    run_top_level("test_math_stream", ["math_stream", "math_stream_rate"], CASE["seed"], rows)

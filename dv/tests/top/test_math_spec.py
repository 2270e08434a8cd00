import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, IssueTrace, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402

mm = env_module.mm
arith = mm.arith
ROWS = streams.ROWS
GROUPS = 16 // ROWS
ROW_GROUPS = 64 // ROWS
SEEDS = {"math_random_fields": 8101, "math_loop_order": 8202, "math_forward_gaps": 8303,
         "math_completion_places": 8404, "math_semaphore_wait": 8505, "math_wait_split": 8606}

# figures of the MATH section and the Status section
START_TO_ISSUE = 2
WRITE_LATENCY = 9
IDLE_EMPTY = START_TO_ISSUE - 1 + WRITE_LATENCY
COMPLETION_PLACES = 16

ACTIVE = env_module.PERF_MATH_ACTIVE
ISSUED = env_module.PERF_ISSUED
BANK = env_module.PERF_STALL_BANK
SEMAPHORE = env_module.PERF_STALL_SEM
HAZARD = env_module.PERF_STALL_HAZARD
EMPTY = env_module.PERF_EMPTY
LAST_TAG_VALID = 1 << 31

ROW_STRIDE = 64
TILE_BYTES = 16 * ROW_STRIDE
BLOCK_BYTES = ROWS * ROW_STRIDE
FILL_BASE = 0x10000
FILL_BYTES = 0x4000
FILL_AREAS = 4
# released K steps per burst, so that a burst's unpacks and MATH commands fit the pool with run clear
MAX_RELEASES = 3
BURSTS = 8
RESIDENT_A = 0x30000
RESIDENT_B = 0x32000

# input format of each operand file slot in every fill, A tiles and B blocks
A_FORMATS = (mm.IN_BF16, mm.IN_FP16, mm.IN_INT8, mm.IN_FP32)
B_FORMATS = (mm.IN_BF16, mm.IN_BF16, mm.IN_FP16, mm.IN_FP16, mm.IN_INT8, mm.IN_INT8, mm.IN_FP32, mm.IN_FP32)
A_OF_STYLE = {style: {slot for slot, fmt in enumerate(A_FORMATS) if streams.OPND_OF_INPUT[fmt] == style}
              for style in (mm.OPND_EXP8, mm.OPND_FP16, mm.OPND_INT8)}
B_OF_STYLE = {style: {slot for slot, fmt in enumerate(B_FORMATS) if streams.OPND_OF_INPUT[fmt] == style}
              for style in (mm.OPND_EXP8, mm.OPND_FP16, mm.OPND_INT8)}


def perf_parts(env, label, perf, expected):
    """PERF counters against exact values, and the partition of PERF[1]."""
    env.log.info("%s: PERF[1] %d, PERF[2] %d, PERF[3] %d, PERF[4] %d, PERF[5] %d, PERF[13] %d", label, perf[ACTIVE],
                 perf[ISSUED], perf[BANK], perf[SEMAPHORE], perf[HAZARD], perf[EMPTY])
    for n, value in expected.items():
        if perf[n] != value:
            env.fail(f"{label}: PERF[{n}] ({env_module.PERF_NAMES[n]}) {perf[n]}, expected {value}")
    parts = (perf[ISSUED] + perf[BANK] + perf[HAZARD] + perf[EMPTY]) & 0xFFFFFFFF
    if perf[ACTIVE] != parts:
        env.fail(f"{label}: PERF[1] {perf[ACTIVE]}, but PERF[2] + PERF[3] + PERF[5] + PERF[13] = {parts}")


async def run_burst(env, commands):
    """Pushes commands with run clear, clears PERF and IRQ_STATUS, sets run and waits for idle."""
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    return await env.perf()


def instruction_list(c):
    """(step, phase, m, n, block, clear) of every instruction of a MATH command, in the MATH section's order."""
    result = []
    columns = c.n_count if c.op == mm.MATMUL else 1
    for step in range(c.k_steps):
        for phase in range(c.passes):
            for m in range(c.m_count):
                for n in range(columns):
                    if c.op == mm.MATMUL:
                        block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                    else:
                        block = (c.acc_base + m * c.m_stride) % 32
                    result.append((step, phase, m, n, block, bool(c.clear) and step == 0 and phase == 0))
    return result


# operand fills

def fill_commands(area, tag):
    """Unpacks of every A tile and B block of one operand bank, four commands per unpacker, the last releasing."""
    base = FILL_BASE + area * FILL_BYTES
    commands = []
    for slot, in_fmt in enumerate(A_FORMATS):
        commands.append(mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=int(slot == len(A_FORMATS) - 1),
                                  spad_addr=base + slot * TILE_BYTES, row_stride=ROW_STRIDE, slot_stride=TILE_BYTES,
                                  count=1, first_slot=slot, k_steps=1, tag=(tag + slot) & 0xFF))
    for pair in range(len(B_FORMATS) // 2):
        commands.append(mm.unpack(unit_b=1, in_fmt=B_FORMATS[2 * pair], release_step=int(pair == 3),
                                  spad_addr=base + 0x2000 + 2 * pair * BLOCK_BYTES, row_stride=ROW_STRIDE,
                                  slot_stride=BLOCK_BYTES, count=2, first_slot=2 * pair, k_steps=1,
                                  tag=(tag + 4 + pair) & 0xFF))
    return commands


def fill_images(env, area):
    """Scratchpad images of one fill area, random values of each slot's format."""
    base = FILL_BASE + area * FILL_BYTES
    loads = []
    for slot, in_fmt in enumerate(A_FORMATS):
        bits = streams.float_bits(env.np_rng, (16, 16), in_fmt, spread=2)
        loads.append((base + slot * TILE_BYTES, streams.matrix_image(bits, mm.IN_BYTES[in_fmt], ROW_STRIDE)))
    for slot, in_fmt in enumerate(B_FORMATS):
        bits = streams.float_bits(env.np_rng, (ROWS, 16), in_fmt, spread=2)
        loads.append((base + 0x2000 + slot * BLOCK_BYTES, streams.matrix_image(bits, mm.IN_BYTES[in_fmt], ROW_STRIDE)))
    return loads


async def resident_bank(env):
    """BF16 data in every A tile and B block of operand bank 0, both regions left valid."""
    a_bits = streams.float_bits(env.np_rng, (16, 64), mm.IN_BF16, spread=3)
    b_bits = streams.float_bits(env.np_rng, (8 * ROWS, 16), mm.IN_BF16, spread=3)
    a_image = b"".join(streams.matrix_image(a_bits[:, 16 * t:16 * t + 16], 2, ROW_STRIDE) for t in range(4))
    await env.preload([(RESIDENT_A, a_image), (RESIDENT_B, streams.matrix_image(b_bits, 2, ROW_STRIDE))])
    await env.run_stream([
        mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=RESIDENT_A, row_stride=ROW_STRIDE,
                  slot_stride=TILE_BYTES, count=4, first_slot=0, k_steps=1, tag=0xF0),
        mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=RESIDENT_B, row_stride=ROW_STRIDE,
                  slot_stride=BLOCK_BYTES, count=8, first_slot=0, k_steps=1, tag=0xF1)])


def resident_math(tag, acc_base, acc_fmt=mm.ACC_FP32, clear=0, a_base=0, b_base=0, **fields):
    shape = dict(m_count=1, n_count=1, m_stride=0, n_stride=0, passes=1, k_steps=1, op=mm.MATMUL)
    shape.update(fields)
    return mm.math(opnd_fmt=mm.OPND_EXP8, acc_fmt=acc_fmt, clear=clear, release_step=0, half=0, acc_base=acc_base,
                   a_base=a_base, a_stride=1, b_base=b_base, b_stride=1, tag=tag & 0xFF, **shape)


def clear_halves(tag):
    """Every block of both halves written by a MATMUL that clears, so that every later read is defined."""
    return [mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=0, passes=1,
                    m_count=8, n_count=4, half=half, k_steps=1, acc_base=0, m_stride=4, n_stride=1,
                    tag=(tag + half) & 0xFF) for half in (0, 1)]


# random fields

def draw_math(rng, tag, budget):
    """A MATH command whose every field is drawn over its whole width, kept when push validation accepts it.

    The operand slots it reads must hold its own operand style, and it issues at most budget instructions.
    """
    while True:
        opnd_fmt, acc_fmt = arith.LEGAL_FORMATS[int(rng.integers(0, len(arith.LEGAL_FORMATS)))]
        fields = dict(op=int(rng.integers(0, 4)), opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=int(rng.random() < 0.4),
                      release_step=int(rng.integers(0, 2)), passes=int(rng.integers(0, 8)),
                      m_count=int(rng.integers(0, 16)), n_count=int(rng.integers(0, 8)), half=int(rng.integers(0, 2)),
                      k_steps=int(rng.integers(1, 4)), acc_base=int(rng.integers(0, 32)),
                      m_stride=int(rng.integers(0, 32)), n_stride=int(rng.integers(0, 32)),
                      b_base=int(rng.integers(0, 8)), b_stride=int(rng.integers(0, 8)),
                      a_base=int(rng.integers(0, 64)), a_stride=int(rng.integers(0, 64)),
                      irq=int(rng.random() < 0.3), tag=tag & 0xFF)
        if fields["op"] == mm.MATMUL and fields["a_base"] > 3 and rng.random() < 0.9:
            fields["a_base"] &= 3
        if fields["op"] != mm.MATMUL and rng.random() < 0.8:
            fields["n_count"] = 1
        # a base in a slot of the operand style half of the time, the strides still drawn whole
        if rng.random() < 0.5:
            fields["b_base"] = int(rng.choice(sorted(B_OF_STYLE[opnd_fmt])))
        if rng.random() < 0.5:
            tile = int(rng.choice(sorted(A_OF_STYLE[opnd_fmt])))
            fields["a_base"] = tile if fields["op"] == mm.MATMUL else tile * GROUPS + int(rng.integers(0, GROUPS))
        c = mm.math(**fields)
        if mm.validate(c, ROWS) != mm.REFUSE_NONE:
            continue
        if len(instruction_list(c)) > budget:
            continue
        b_slots = {(c.b_base + m * c.b_stride) % 8 for m in range(c.m_count)}
        if c.op == mm.MATMUL:
            tiles = {(c.a_base + n * c.a_stride) % 4 for n in range(c.n_count)}
        else:
            tiles = {((c.a_base + m * c.a_stride) % ROW_GROUPS) // GROUPS for m in range(c.m_count)}
        if b_slots <= B_OF_STYLE[opnd_fmt] and tiles <= A_OF_STYLE[opnd_fmt]:
            return c


def reach(c):
    """The field cases of the MATH section that one command reaches."""
    found = set()
    if c.op == mm.MATMUL:
        if c.a_stride >= 4 and c.n_count > 1:
            found.add("A tile index past 3")
        if any(c.acc_base + m * c.m_stride + n * c.n_stride >= 32 for m in range(c.m_count) for n in range(c.n_count)):
            found.add("accumulator block index past 31")
    else:
        if any(c.a_base + m * c.a_stride >= ROW_GROUPS for m in range(c.m_count)):
            found.add("row group index past 64/ROWS")
        if any(c.acc_base + m * c.m_stride >= 32 for m in range(c.m_count)):
            found.add("accumulator block index past 31")
    if any(c.b_base + m * c.b_stride >= 8 for m in range(c.m_count)):
        found.add("B block index past 7")
    instructions = instruction_list(c)
    clears = [block for *_, block, clear in instructions if clear]
    if len(clears) != len(set(clears)):
        found.add("two clearing instructions into one block")
    cleared = set()
    for *_, block, clear in instructions:
        if clear:
            cleared.add(block)
        elif block in cleared:
            found.add("accumulation onto a clear of the same command")
    found.add(f"k_steps {min(c.k_steps, 2)}+ with release_step {c.release_step}")
    found.add(f"op {c.op}")
    found.add(f"formats {c.opnd_fmt}/{c.acc_fmt}")
    found.add(f"half {c.half}")
    return found


@cocotb.test()
async def math_random_fields(dut):
    """Random MATH commands over the whole width of every field, with operand banks refilled and released."""
    name = "math_random_fields"
    env = MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, backpressure=0.2)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    valid_ahead = 0
    tag = 0
    reached = set()
    for burst in range(BURSTS):
        label = f"{name} burst {burst}"
        maths = clear_halves(0xE0) if burst == 0 else []
        budget = 600
        releases = 0
        while len(maths) < 14 and budget > 8:
            c = draw_math(rng, tag, min(budget, 160))
            if c.release_step and releases + c.k_steps > MAX_RELEASES:
                continue
            releases += c.k_steps if c.release_step else 0
            tag += 1
            maths.append(c)
            budget -= len(instruction_list(c))
            reached |= reach(c)
        fills = releases + 1 - valid_ahead
        valid_ahead = 1
        if fills > FILL_AREAS:
            raise CheckFailure(f"{label}: {fills} fills for {FILL_AREAS} scratchpad areas")
        loads, unpacks = [], []
        for index in range(fills):
            loads += fill_images(env, index)
            unpacks += fill_commands(index, 0x80 + 8 * index)
        await env.preload(loads)
        issued = env.model.status.issued
        perf = await run_burst(env, unpacks + maths)
        count = sum(len(instruction_list(c)) for c in maths)
        if env.model.status.issued - issued != count:
            env.fail(f"{label}: the model issued {env.model.status.issued - issued}, the loops give {count}")
        perf_parts(env, label, perf, {ISSUED: count, SEMAPHORE: 0, EMPTY: IDLE_EMPTY})
        env.log.info("%s: %d MATH commands, %d instructions, %d fills, PERF[1] %d, bank %d, hazard %d", label,
                     len(maths), count, fills, perf[ACTIVE], perf[BANK], perf[HAZARD])

        # completion of each list, seen through LAST_TAG and done
        for engine in (mm.ENG_UNPACK_A, mm.ENG_UNPACK_B, mm.ENG_MATH):
            expected = env.model.status.last_tag[engine] | LAST_TAG_VALID
            observed = await env.read(reg("LAST_TAG", engine))
            if observed != expected:
                env.fail(f"{label}: LAST_TAG[{engine}] {observed:#x}, expected {expected:#x}")
        done = (await env.read(reg("IRQ_STATUS"))) >> mm.ENG_MATH & 1
        if done != any(c.irq for c in maths):
            env.fail(f"{label}: IRQ_STATUS.done[3] {done}, the burst has {sum(c.irq for c in maths)} commands with irq")
        await env.check(f"{label}", final=burst == BURSTS - 1)

    wanted = {"A tile index past 3", "accumulator block index past 31", "row group index past 64/ROWS",
              "B block index past 7", "two clearing instructions into one block",
              "accumulation onto a clear of the same command", "half 0", "half 1"}
    wanted |= {f"k_steps {k}+ with release_step {r}" for k in (1, 2) for r in (0, 1)}
    wanted |= {f"op {op}" for op in range(4)}
    wanted |= {f"formats {opnd}/{acc}" for opnd, acc in arith.LEGAL_FORMATS}
    missing = sorted(wanted - reached)
    if missing:
        env.fail(f"{name}: the stream did not reach {', '.join(missing)}")
    env.finish()


# loop order

def spec_order_result(model, c, order):
    """The half of the accumulator after command c, with its loops nested in the given order (outermost first).

    The instruction itself follows the MATH section, so only the order of the instructions differs.
    """
    acc = model.acc[c.half].copy()
    bank = model.read_bank
    columns = c.n_count if c.op == mm.MATMUL else 1
    ranges = {"s": range(c.k_steps), "p": range(c.passes), "m": range(c.m_count), "n": range(columns)}
    for a in ranges[order[0]]:
        for b in ranges[order[1]]:
            for d in ranges[order[2]]:
                for e in ranges[order[3]]:
                    index = dict(zip(order, (a, b, d, e)))
                    s, p, m, n = index["s"], index["p"], index["m"], index["n"]
                    clear = bool(c.clear) and s == 0 and p == 0
                    b_block = model.opnd_b[bank, (c.b_base + m * c.b_stride) % 8]
                    if c.op == mm.MATMUL:
                        a_tile = model.opnd_a[bank, (c.a_base + n * c.a_stride) % 4]
                        a_elw = None
                        block = (c.acc_base + m * c.m_stride + n * c.n_stride) % 32
                    else:
                        x = (c.a_base + m * c.a_stride) % ROW_GROUPS
                        row = (x % GROUPS) * ROWS
                        a_tile = None
                        a_elw = model.opnd_a[bank, x // GROUPS, row:row + ROWS]
                        block = (c.acc_base + m * c.m_stride) % 32
                    result = arith.apply_instruction(c.op, c.opnd_fmt, c.acc_fmt, p, clear, a_tile, b_block, a_elw,
                                                     acc[block])
                    acc[block] = result.slots
    return acc


@cocotb.test()
async def math_loop_order(dut):
    """Commands whose result depends on the order of the s, p, m and n loops, each order but the MATH section's
    giving another accumulator image."""
    name = "math_loop_order"
    env = MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, backpressure=0)
    await env.start()
    await resident_bank(env)
    await run_burst(env, clear_halves(0xE0))
    cases = [
        ("MATMUL m and n into shared blocks", dict(op=mm.MATMUL, clear=1, m_count=3, n_count=2, m_stride=1,
                                                   n_stride=1, passes=2, k_steps=2, a_stride=1, b_stride=1)),
        ("MATMUL n and m swapped strides", dict(op=mm.MATMUL, clear=1, m_count=2, n_count=3, m_stride=2,
                                                n_stride=1, passes=3, k_steps=1, a_stride=3, b_stride=5)),
        ("MATMUL passes against steps", dict(op=mm.MATMUL, clear=1, acc_fmt=mm.ACC_BF16, m_count=1, n_count=1,
                                             passes=4, k_steps=3, a_stride=1, b_stride=1)),
        ("ELWMUL every m into one block", dict(op=mm.ELWMUL, clear=1, m_count=3, m_stride=0, passes=2, k_steps=2,
                                               a_stride=5, b_stride=3)),
        ("ELWADD m into shared blocks", dict(op=mm.ELWADD, clear=1, acc_fmt=mm.ACC_BF16, m_count=4, m_stride=16,
                                             passes=1, k_steps=2, a_stride=ROW_GROUPS - 1, b_stride=7)),
    ]
    orders = ("spmn", "psmn", "smpn", "spnm", "snmp", "mnsp", "nmsp")
    tag = 0x10
    for label, fields in cases:
        fields = dict(fields)
        op = fields.pop("op")
        acc_fmt = fields.pop("acc_fmt", mm.ACC_FP32)
        columns = fields.pop("n_count", 1)
        c = mm.math(op=op, opnd_fmt=mm.OPND_EXP8, acc_fmt=acc_fmt, release_step=0, half=tag & 1, n_count=columns,
                    acc_base=(tag * 5) % 32, a_base=1, b_base=2, tag=tag, **fields)
        tag += 1
        if mm.validate(c, ROWS) != mm.REFUSE_NONE:
            raise CheckFailure(f"{label}: push validation refuses {c}")
        results = {order: spec_order_result(env.model, c, order) for order in orders}
        await run_burst(env, [c])
        if not np.array_equal(env.model.acc[c.half], results["spmn"]):
            env.fail(f"{label}: the model's half differs from the MATH section's loop order")
        distinct = [order for order in orders[1:] if not np.array_equal(results[order], results["spmn"])]
        env.log.info("%s: orders giving another image than spmn: %s", label, " ".join(distinct) or "none")
        if not distinct:
            env.fail(f"{label}: no other loop order changes the result, so the case cannot tell the orders apart")
        await env.check(f"{name}_{tag}")
    env.finish()


# forwarding across gaps

def predicted_schedule(commands):
    """Issue cycles, counted from the first issue, of commands queued back to back from a valid bank.

    An instruction that reads a block whose newest write in flight has another acc_fmt issues once that write has
    landed, 10 cycles after it issued; every other instruction issues in the cycle after the one before.
    """
    cycles, newest, reads = [], {}, []
    for index, c in enumerate(commands):
        for *_, block, clear in instruction_list(c):
            cycle = cycles[-1] + 1 if cycles else 0
            key = (c.half, block)
            if not clear and key in newest and newest[key][1] != c.acc_fmt:
                cycle = max(cycle, newest[key][0] + WRITE_LATENCY + 1)
            if not clear and key in newest:
                reads.append((index, cycle - newest[key][0], len(cycles) - newest[key][2]))
            cycles.append(cycle)
            newest[key] = (cycle, c.acc_fmt, len(cycles) - 1)
    return cycles, reads


@cocotb.test()
async def math_forward_gaps(dut):
    """Accumulations into one block at 1 to 10 cycles after its last write, the cycle distance set by format waits
    on another block, every datum against the model."""
    name = "math_forward_gaps"
    env = MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    await resident_bank(env)
    await run_burst(env, clear_halves(0xE0))
    trace = IssueTrace(env)
    tag = 0

    def operands():
        return dict(a_base=int(rng.integers(0, 4)), b_base=int(rng.integers(0, 8)))

    programs = []
    # a format wait on block 10 + j delays the second read of block j by 10 - j cycles at two instructions
    commands = []
    for j in range(9):
        x, y = j, 10 + j
        commands.append(resident_math(tag, y, acc_fmt=mm.ACC_BF16, clear=1, **operands()))
        if j:
            commands.append(resident_math(tag + 1, 20, clear=1, m_count=j, m_stride=1, **operands()))
        commands += [resident_math(tag + 2, x, **operands()), resident_math(tag + 3, y, **operands()),
                     resident_math(tag + 4, x, **operands())]
        tag += 5
    programs.append(("format waits", commands))

    # plain accumulation chains, the distance set by instructions into other blocks
    commands = []
    for distance in range(1, 11):
        x = distance % 8
        commands.append(resident_math(tag, x, **operands()))
        if distance > 1:
            commands.append(resident_math(tag + 1, 20, clear=1, m_count=min(distance - 1, 8), m_stride=1,
                                          **operands()))
            if distance > 9:
                commands.append(resident_math(tag + 2, 28, clear=1, **operands()))
        commands.append(resident_math(tag + 3, x, passes=2, **operands()))
        tag += 4
    programs.append(("instruction gaps", commands))

    # a chain of one command into one block behind a write of another format, the same block of the other half
    # written in between
    commands = [resident_math(tag, 5, acc_fmt=mm.ACC_BF16, clear=1, **operands()),
                mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_BF16, clear=0, release_step=0, half=1,
                        passes=1, m_count=1, n_count=1, k_steps=1, acc_base=5, tag=(tag + 1) & 0xFF),
                resident_math(tag + 2, 5, m_count=3, m_stride=0, passes=2, k_steps=2, **operands())]
    programs.append(("format wait before a chain", commands))

    distances = set()
    for label, commands in programs:
        cycles, reads = predicted_schedule(commands)
        first = len(trace.cycles)
        issued = env.model.status.issued
        perf = await run_burst(env, commands)
        observed = trace.cycles[first:]
        count = len(cycles)
        if env.model.status.issued - issued != count or len(observed) != count:
            env.fail(f"{label}: {len(observed)} issues seen and {env.model.status.issued - issued} in the model, "
                     f"expected {count}")
        else:
            gaps = [b - a for a, b in zip(observed, observed[1:])]
            want = [b - a for a, b in zip(cycles, cycles[1:])]
            if gaps != want:
                wrong = [(i + 1, w, g) for i, (w, g) in enumerate(zip(want, gaps)) if w != g]
                env.fail(f"{label}: issue gaps differ from the acc_fmt rule at {wrong[:6]}")
        span = cycles[-1] + 1
        perf_parts(env, label, perf, {ISSUED: count, BANK: 0, SEMAPHORE: 0, HAZARD: span - count,
                                      EMPTY: IDLE_EMPTY, ACTIVE: span + IDLE_EMPTY})
        distances |= {cycle_distance for _, cycle_distance, _ in reads}
        if label == "format waits":
            stalled = {cycle_distance for _, cycle_distance, instructions in reads if instructions == 2}
            if not set(range(2, 11)) <= stalled:
                env.fail(f"{label}: reads two instructions after a write reach cycle distances {sorted(stalled)}")
        await env.check(f"{name}_{label.replace(' ', '_')}")
    if not set(range(1, 11)) <= distances:
        env.fail(f"{name}: reads reach cycle distances {sorted(distances)}, not every one from 1 to 10")
    env.finish()


# completion places

async def read_queue_count(env):
    return (await env.read(reg("QUEUE", mm.ENG_MATH))) & 0x7F


@cocotb.test()
async def math_completion_places(dut):
    """One-instruction MATH commands whose posts are held: 16 start, one more per accepted completion, in order."""
    name = "math_completion_places"
    env = MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, backpressure=0)
    rng = np.random.default_rng([env.seed, ROWS])
    await env.start()
    await resident_bank(env)
    await run_burst(env, clear_halves(0xE0))
    post_sem, wait_sem = 5, 6
    count = 20
    waiter = COMPLETION_PLACES
    tags = [0x40 + index for index in range(count)]

    # semaphore 5 at max 0 holds every post
    await env.write_ok(reg("CTRL"), 0)
    await env.write_ok(reg("SEM", post_sem), 0)
    await env.write_ok(reg("SEM", wait_sem), 0x0F00)
    for index in range(count):
        fields = dict(acc_base=int(rng.integers(0, 6)), a_base=int(rng.integers(0, 4)),
                      b_base=int(rng.integers(0, 8)), clear=int(index < 2))
        head = dict(post_en=1, post_sem=post_sem)
        if index == waiter:
            head.update(wait_en=1, wait_sem=wait_sem)
        await env.push(resident_math(tags[index], irq=1, **fields, **head))
        # the model has no semaphore limits to meet, the test follows them itself
        env.model.queues[mm.ENG_MATH][-1] = resident_math(tags[index], irq=1, **fields)
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 120)

    async def expect(label, started, accepted, empty):
        perf = await env.perf()
        perf_parts(env, label, perf, {ISSUED: started, BANK: 0, HAZARD: 0, EMPTY: empty, ACTIVE: started + empty})
        queued = await read_queue_count(env)
        if queued != count - started:
            env.fail(f"{label}: QUEUE[3].count {queued}, expected {count - started} commands not started")
        last = await env.read(reg("LAST_TAG", mm.ENG_MATH))
        want = (tags[accepted - 1] | LAST_TAG_VALID) if accepted else (0xE1 | LAST_TAG_VALID)
        if last != want:
            env.fail(f"{label}: LAST_TAG[3] {last:#x}, expected {want:#x}")
        done = (await env.read(reg("IRQ_STATUS"))) >> mm.ENG_MATH & 1
        if done != int(accepted > 0):
            env.fail(f"{label}: IRQ_STATUS.done[3] {done} after {accepted} accepted completions")
        return perf

    perf = await expect("16 completions held", COMPLETION_PLACES, 0, IDLE_EMPTY)
    await ClockCycles(dut.clk, 100)
    later = await env.read(reg("PERF", SEMAPHORE))
    if perf[SEMAPHORE] or later:
        env.fail(f"PERF[4] {perf[SEMAPHORE]} and {later} while math can start no command, expected 0")

    # room for one post at a time: the oldest completion is accepted, and one more command may start
    started, empty = COMPLETION_PLACES, IDLE_EMPTY
    for accepted in range(1, 6):
        await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
        await env.write_ok(reg("SEM", post_sem), 0x0100)
        await ClockCycles(dut.clk, 40)
        if accepted == 1:
            # the next command waits on its own semaphore, and math could take it
            first = await env.read(reg("PERF", SEMAPHORE))
            mark = env.cycle
            await ClockCycles(dut.clk, 57)
            second = await env.read(reg("PERF", SEMAPHORE))
            if second - first != env.cycle - mark or first == 0:
                env.fail(f"PERF[4] rose from {first} to {second} over {env.cycle - mark} cycles of a semaphore wait")
            await env.write_ok(reg("SEM_POST"), wait_sem)
            await ClockCycles(dut.clk, 40)
            held = await env.read(reg("PERF", SEMAPHORE))
            await ClockCycles(dut.clk, 30)
            if await env.read(reg("PERF", SEMAPHORE)) != held:
                env.fail("PERF[4] still counts after the wait of math was granted")
        if started < count:
            started += 1
            empty += IDLE_EMPTY
        sem = await env.read(reg("SEM", post_sem))
        if sem != 0x0101:
            env.fail(f"release {accepted}: SEM[{post_sem}] {sem:#06x}, expected one post granted at max 1 (0x0101)")
        await expect(f"release {accepted}", started, accepted, empty)

    # the other fifteen fill the semaphore to its max
    await env.write_ok(reg("SEM", post_sem), 0x0F00)
    await env.wait_idle(poll=8)
    sem = await env.read(reg("SEM", post_sem))
    if sem != 0x0F0F:
        env.fail(f"SEM[{post_sem}] {sem:#06x} after the last fifteen posts, expected 0x0f0f")
    last = await env.read(reg("LAST_TAG", mm.ENG_MATH))
    if last != tags[-1] | LAST_TAG_VALID:
        env.fail(f"LAST_TAG[3] {last:#x} at the end, expected {tags[-1] | LAST_TAG_VALID:#x}")
    await env.check(name, final=True)
    env.finish()


# semaphore wait of math

@cocotb.test()
async def math_semaphore_wait(dut):
    """PERF[4] counts a waiting command only while math could take it: not behind a command in issue with two
    started commands behind it, and every cycle once there is room."""
    name = "math_semaphore_wait"
    env = MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, backpressure=0)
    await env.start()
    await resident_bank(env)
    await run_burst(env, clear_halves(0xE0))
    trace = IssueTrace(env)
    wait_sem = 7
    long_command = resident_math(0x20, 0, clear=1, m_count=8, n_count=4, m_stride=4, n_stride=1, k_steps=10,
                                 passes=1)
    long_count = len(instruction_list(long_command))
    commands = [long_command, resident_math(0x21, 1), resident_math(0x22, 2),
                resident_math(0x23, 3, wait_en=1, wait_sem=wait_sem)]
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(commands)
    await env.write_ok(reg("PERF_CLEAR"), 0)
    first = len(trace.cycles)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 100)
    during = await env.read(reg("PERF", SEMAPHORE))
    issued = await env.read(reg("PERF", ISSUED))
    if not 0 < issued < long_count:
        raise CheckFailure(f"PERF[2] {issued} at the first read, expected it inside the long command")
    if during:
        env.fail(f"PERF[4] {during} while the long command issues with two started commands behind it, expected 0")
    await ClockCycles(dut.clk, long_count + 60)
    a = await env.read(reg("PERF", SEMAPHORE))
    mark = env.cycle
    await ClockCycles(dut.clk, 45)
    b = await env.read(reg("PERF", SEMAPHORE))
    if b - a != env.cycle - mark:
        env.fail(f"PERF[4] rose by {b - a} over {env.cycle - mark} cycles of a wait that math could take")
    post = env.cycle
    await env.write_ok(reg("SEM_POST"), wait_sem)
    env.model.sem_post(wait_sem)
    await env.wait_idle(poll=8)
    perf = await env.perf()
    issues = trace.cycles[first:]
    if len(issues) != long_count + 3:
        raise CheckFailure(f"{len(issues)} issues seen, expected {long_count + 3}")
    # room for the waiting command opens when the long command's last instruction issues, or at the latest when
    # the next one does
    low, high = post - issues[long_count + 1] - 2, post - issues[long_count - 1] + 4
    if not low <= perf[SEMAPHORE] <= high:
        env.fail(f"PERF[4] {perf[SEMAPHORE]}, expected {low} to {high} from the issue cycles and the post")
    # math goes idle before the waiting command starts
    perf_parts(env, name, perf, {ISSUED: long_count + 3, BANK: 0, HAZARD: 0, EMPTY: 2 * IDLE_EMPTY,
                                 ACTIVE: long_count + 3 + 2 * IDLE_EMPTY})
    await env.check(name, final=True)
    env.finish()


# bank wait against hazard

def resident_unpacks(tag, **head):
    """Unpacks of the resident images into the next write bank of both unpackers, unpacker A with head fields."""
    return [mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=RESIDENT_A, row_stride=ROW_STRIDE,
                      slot_stride=TILE_BYTES, count=4, first_slot=0, k_steps=1, tag=tag & 0xFF, **head),
            mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=1, spad_addr=RESIDENT_B, row_stride=ROW_STRIDE,
                      slot_stride=BLOCK_BYTES, count=8, first_slot=0, k_steps=1, tag=(tag + 1) & 0xFF)]


@cocotb.test()
async def math_wait_split(dut):
    """A read behind a write of another acc_fmt that is also the first of a K step: its wait counts as hazard while
    the next bank is valid, and as bank wait alone while it is not."""
    name = "math_wait_split"
    env = MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, backpressure=0)
    await env.start()
    await resident_bank(env)
    await run_burst(env, clear_halves(0xE0))
    fill_sem = 4
    delay = 200

    def pair(tag, block):
        return [mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_BF16, clear=1, release_step=1, passes=1,
                        m_count=1, n_count=1, half=0, k_steps=1, acc_base=block, a_base=1, b_base=3, tag=tag),
                mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=0, release_step=0, passes=1,
                        m_count=1, n_count=1, half=0, k_steps=1, acc_base=block, a_base=2, b_base=5, tag=tag + 1)]

    # the other bank is valid before the release, so the read waits for its write alone
    await env.run_stream(resident_unpacks(0x30))
    label = "next bank valid"
    perf = await run_burst(env, pair(0x40, 7))
    perf_parts(env, label, perf, {ISSUED: 2, BANK: 0, SEMAPHORE: 0, HAZARD: WRITE_LATENCY, EMPTY: IDLE_EMPTY,
                                  ACTIVE: 2 + WRITE_LATENCY + IDLE_EMPTY})

    # the next bank is filled only when the host posts, long after the write has landed
    label = "next bank filled later"
    await env.write_ok(reg("CTRL"), 0)
    await env.push_all(pair(0x50, 9) + resident_unpacks(0x52, wait_en=1, wait_sem=fill_sem))
    await env.write_ok(reg("PERF_CLEAR"), 0)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, delay)
    await env.write_ok(reg("SEM_POST"), fill_sem)
    env.model.sem_post(fill_sem)
    await env.wait_idle(poll=8)
    perf = await env.perf()
    perf_parts(env, label, perf, {ISSUED: 2, SEMAPHORE: 0, HAZARD: 0, EMPTY: IDLE_EMPTY})
    if perf[BANK] < delay - 20:
        env.fail(f"{label}: PERF[3] {perf[BANK]}, expected the wait of about {delay} cycles for the host's post")
    await env.check(name, final=True)
    env.finish()


# pytest entry points, on the top-level builds at both sizes

SIZES = [pytest.param(2, id="rows2"), pytest.param(8, id="rows8")]


def run_case(testcase, rows):
    run_top_level("test_math_spec", testcase, SEEDS[testcase], rows)


@pytest.mark.parametrize("rows", SIZES)
def test_math_random_fields(rows):
    run_case("math_random_fields", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_math_loop_order(rows):
    run_case("math_loop_order", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_math_forward_gaps(rows):
    run_case("math_forward_gaps", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_math_completion_places(rows):
    run_case("math_completion_places", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_math_semaphore_wait(rows):
    run_case("math_semaphore_wait", rows)


@pytest.mark.parametrize("rows", SIZES)
def test_math_wait_split(rows):
    run_case("math_wait_split", rows)

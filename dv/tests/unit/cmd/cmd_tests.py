"""mxu_cmd unit tests: queues, push validation, prefetch and semaphores."""

import cocotb

from tests.unit.cmd.cmd_bench import (DONE_LAYOUT, ENG_DMA, ENG_MATH, ENG_PACK, ENG_UNPACK_A,
                                      ENG_UNPACK_B, ENGINES, POOL_ENTRIES, REFUSE_FULL, REFUSE_LIST_FULL,
                                      REFUSE_NONE, RESERVED, SEM_COUNT, CmdBench, EngineModel, done_word,
                                      field, legal_command, mm, new_rng, push_reason, random_head)

OTHER_LISTS_TAKE = RESERVED + 1


def tags_started(bench, engine):
    return [command.tag for _, e, command in bench.start_log if e == engine]


@cocotb.test()
async def push_pop_all_lists(dut):
    """Commands pushed to every list come out of each list in push order."""
    bench = CmdBench(dut)
    await bench.reset()
    rng = new_rng(11)
    pushed = [[] for _ in range(ENGINES)]
    order = [e for e in range(ENGINES) for _ in range(7)]
    rng.shuffle(order)
    for tag, engine in enumerate(order):
        assert await bench.push(legal_command(engine, tag=tag)) == REFUSE_NONE
        pushed[engine].append(tag)
    await bench.idle(5)
    assert sum(len(q) for q in bench.lists) == len(order)

    bench.run = 1
    for engine in (ENG_PACK, ENG_UNPACK_B, ENG_DMA, ENG_MATH, ENG_UNPACK_A):
        bench.ready[engine] = 1
        await bench.idle(12)
        bench.ready[engine] = 0
        assert tags_started(bench, engine) == pushed[engine], f"engine {engine} order"
    await bench.idle(2)
    assert not any(bench.lists)
    assert len(bench.start_log) == len(order)


@cocotb.test()
async def reservation_and_full(dut):
    """One list takes 48 pool entries plus its decode register, the others still get theirs."""
    bench = CmdBench(dut)
    for first in range(ENGINES):
        await bench.reset()
        tag = 0
        taken = [0] * ENGINES
        for _ in range(POOL_ENTRIES - (ENGINES - 1) * RESERVED + 1):
            assert await bench.push(legal_command(first, tag=tag % 256)) == REFUSE_NONE
            taken[first] += 1
            tag += 1
            await bench.idle(2)
        assert await bench.push(legal_command(first, tag=tag % 256)) == REFUSE_LIST_FULL

        others = [e for e in range(ENGINES) if e != first]
        for position, engine in enumerate(others):
            while True:
                reason = await bench.push(legal_command(engine, tag=tag % 256))
                await bench.idle(2)
                if reason != REFUSE_NONE:
                    break
                taken[engine] += 1
                tag += 1
            last = position == len(others) - 1
            assert taken[engine] == OTHER_LISTS_TAKE, (
                f"list {engine} took {taken[engine]} after list {first}")
            assert reason == (REFUSE_FULL if last else REFUSE_LIST_FULL), (
                f"list {engine} refused with {reason}")
        assert sum(taken) == POOL_ENTRIES + ENGINES
        for engine in range(ENGINES):
            assert await bench.push(legal_command(engine, tag=1)) == REFUSE_FULL

        # an illegal command is reported as illegal even when the pool is full
        assert await bench.push(mm.math(passes=0, m_count=1, n_count=1, k_steps=1)) == mm.REFUSE_COUNT

        # everything drains in order and the pool is whole again
        bench.run = 1
        bench.ready = [1] * ENGINES
        await bench.idle(POOL_ENTRIES + 20)
        assert sum(len(q) for q in bench.lists) == 0
        assert len(bench.start_log) == sum(taken)
        assert await bench.push(legal_command(first, tag=3)) == REFUSE_NONE
        await bench.idle(6)


# reserved bits beside the rounding fields: MATH word 1 bits 31:30 and 27:25, PACK word 1 bits
# 30:22, and word 6 of both
MATH_RESERVED = (0b11 << 62) | (0b111 << 57) | (0xFFFFFFFF << 192)
PACK_RESERVED = (0x1FF << 54) | (0xFFFFFFFF << 192)


def with_reserved(command, bits):
    return mm.Command(command.value | bits)


def illegal_cases(rows):
    """Commands with one fault each and the reason the push rules give."""
    count, align, fmt = mm.REFUSE_COUNT, mm.REFUSE_ALIGN, mm.REFUSE_FORMAT
    dma = dict(rows=2, row_bytes=64, axi_addr=0x1000, spad_addr=0x200, axi_stride=0x100, spad_stride=0x40)
    unpack = dict(in_fmt=mm.IN_BF16, count=1, k_steps=1, spad_addr=0x400, row_stride=0x20, slot_stride=0x200,
                  step_stride=0x400, scale_addr=0x600)
    math = dict(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, passes=1, m_count=1, n_count=1,
                k_steps=1)
    pack = dict(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, spad_addr=0x800,
                row_stride=0x40, scale_addr=0x900)
    elw = dict(math, op=mm.ELWMUL)
    cases = [
        (mm.Command(0), mm.REFUSE_OPCODE),
        (mm.Command(5), mm.REFUSE_OPCODE),
        (mm.Command(15 | (0xFF << 16)), mm.REFUSE_OPCODE),
        (mm.dma(**dict(dma, rows=0)), count),
        (mm.dma(**dict(dma, row_bytes=0)), count),
        (mm.dma(**dict(dma, axi_addr=0x1008)), align),
        (mm.dma(**dict(dma, spad_addr=0x204)), align),
        (mm.dma(**dict(dma, row_bytes=24)), align),
        (mm.dma(**dict(dma, axi_stride=0x108)), align),
        (mm.dma(**dict(dma, spad_stride=0x41)), align),
        (mm.dma(**dict(dma, rows=0, axi_addr=0x1)), count),
        (mm.unpack(**dict(unpack, in_fmt=6)), fmt),
        (mm.unpack(**dict(unpack, in_fmt=7, unit_b=1)), fmt),
        (mm.unpack(**dict(unpack, transpose=1, unit_b=1)), fmt),
        (mm.unpack(**dict(unpack, count=0)), count),
        (mm.unpack(**dict(unpack, first_slot=3, count=2)), count),
        (mm.unpack(**dict(unpack, first_slot=5, count=4, unit_b=1)), count),
        (mm.unpack(**dict(unpack, count=9, unit_b=1)), count),
        (mm.unpack(**dict(unpack, k_steps=0)), count),
        (mm.unpack(**dict(unpack, k_steps=0, in_fmt=6)), fmt),
        (mm.unpack(**dict(unpack, spad_addr=0x408)), align),
        (mm.unpack(**dict(unpack, row_stride=0x22)), align),
        (mm.unpack(**dict(unpack, slot_stride=0x201)), align),
        (mm.unpack(**dict(unpack, step_stride=0x40C)), align),
        (mm.unpack(**dict(unpack, scale_addr=0x601)), align),
        (mm.unpack(**dict(unpack, count=0, spad_addr=0x1)), count),
        (mm.math(**dict(math, acc_fmt=mm.ACC_FP16)), fmt),
        (mm.math(**dict(math, opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_BF16)), fmt),
        (mm.math(**dict(math, opnd_fmt=mm.OPND_INT8)), fmt),
        (mm.math(**dict(math, opnd_fmt=3)), fmt),
        (mm.math(**dict(math, acc_fmt=mm.ACC_INT32)), fmt),
        (mm.math(**dict(math, passes=0)), count),
        (mm.math(**dict(math, passes=5)), count),
        (mm.math(**dict(math, op=mm.ELWADD, passes=2)), count),
        (mm.math(**dict(math, op=mm.ELWSUB, passes=4)), count),
        (mm.math(**dict(math, m_count=0)), count),
        (mm.math(**dict(math, m_count=9)), count),
        (mm.math(**dict(math, n_count=0)), count),
        (mm.math(**dict(math, n_count=5)), count),
        (mm.math(**dict(elw, n_count=2)), count),
        (mm.math(**dict(math, k_steps=0)), count),
        (mm.math(**dict(math, a_base=4)), count),
        (mm.math(**dict(elw, a_base=64 // rows)), count),
        (mm.math(**dict(math, passes=0, acc_fmt=mm.ACC_INT32)), fmt),
        (mm.pack(**dict(pack, out_fmt=7)), fmt),
        (mm.pack(**dict(pack, out_fmt=mm.OUT_INT8)), fmt),
        (mm.pack(**dict(pack, out_fmt=mm.OUT_INT32)), fmt),
        (mm.pack(**dict(pack, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_BF16)), fmt),
        (mm.pack(**dict(pack, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_E4M3)), fmt),
        (mm.pack(**dict(pack, m_count=0)), count),
        (mm.pack(**dict(pack, m_count=33)), count),
        (mm.pack(**dict(pack, n_count=0)), count),
        (mm.pack(**dict(pack, n_count=40)), count),
        (mm.pack(**dict(pack, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, n_count=5)), count),
        (mm.pack(**dict(pack, spad_addr=0x808)), align),
        (mm.pack(**dict(pack, row_stride=0x44)), align),
        (mm.pack(**dict(pack, scale_addr=0x902)), align),
        (mm.pack(**dict(pack, m_count=0, row_stride=0x3)), count),
    ]
    # stochastic rounding is a format fault with a 32-bit accumulator or an integer output
    # format, checked before the counts and the alignment, and reseed alone is no fault
    seed = dict(reseed=1, seed=0x89ABCDEF)
    int8 = dict(math, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32)
    int_pack = dict(pack, slot_fmt=mm.ACC_INT32)
    cases += [
        (mm.math(**dict(math, stochastic=1)), fmt),
        (mm.math(**dict(math, opnd_fmt=mm.OPND_FP16, stochastic=1)), fmt),
        (mm.math(**dict(int8, stochastic=1)), fmt),
        (mm.math(**dict(math, stochastic=1, **seed)), fmt),
        (mm.math(**dict(elw, stochastic=1, passes=0)), fmt),
        (mm.math(**dict(int8, stochastic=1, passes=2, m_count=0)), fmt),
        (mm.math(**dict(math, acc_fmt=mm.ACC_BF16, stochastic=1, passes=0)), count),
        (mm.math(**dict(math, opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16, stochastic=1, k_steps=0)), count),
        (mm.math(**dict(math, opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_BF16, stochastic=1)), fmt),
        (mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT8, stochastic=1)), fmt),
        (mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT32, stochastic=1)), fmt),
        (mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT8, stochastic=1, **seed)), fmt),
        (mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT8, stochastic=1, n_count=5)), fmt),
        (mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT32, stochastic=1, scale_addr=0x904)), fmt),
        (mm.pack(**dict(pack, out_fmt=mm.OUT_INT8, stochastic=1)), fmt),
        (mm.pack(**dict(pack, out_fmt=mm.OUT_BF16, stochastic=1, m_count=0)), count),
        (mm.pack(**dict(pack, out_fmt=mm.OUT_E4M3, stochastic=1, row_stride=0x48)), align),
    ]
    legal = [
        mm.dma(**dma),
        mm.dma(**dict(dma, dir_store=1, rows=0xFFFF, row_bytes=0xFFF0)),
        mm.unpack(**dict(unpack, first_slot=0, count=4)),
        mm.unpack(**dict(unpack, first_slot=4, count=4, unit_b=1)),
        mm.unpack(**dict(unpack, transpose=1, in_fmt=mm.IN_INT8)),
        mm.unpack(**dict(unpack, in_fmt=mm.IN_E5M2, unit_b=1)),
        mm.math(**dict(math, passes=4, m_count=8, n_count=4, a_base=3)),
        mm.math(**dict(elw, passes=4, a_base=64 // rows - 1)),
        mm.math(**dict(math, op=mm.ELWSUB)),
        mm.math(**dict(math, opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16)),
        mm.math(**dict(math, opnd_fmt=mm.OPND_INT8, acc_fmt=mm.ACC_INT32)),
        mm.pack(**dict(pack, m_count=32, n_count=32)),
        mm.pack(**dict(pack, slot_fmt=mm.ACC_INT32, out_fmt=mm.OUT_INT8, n_count=4)),
        mm.pack(**dict(pack, slot_fmt=mm.ACC_FP16, out_fmt=mm.OUT_E5M2)),
        mm.pack(**dict(pack, slot_fmt=mm.ACC_BF16, out_fmt=mm.OUT_BF16, relu=1)),
        mm.math(**dict(math, acc_fmt=mm.ACC_BF16, stochastic=1)),
        mm.math(**dict(math, opnd_fmt=mm.OPND_FP16, acc_fmt=mm.ACC_FP16, stochastic=1, **seed)),
        mm.math(**dict(elw, acc_fmt=mm.ACC_BF16, stochastic=1, reseed=1, seed=0)),
        mm.math(**dict(math, **seed)),
        mm.math(**dict(math, reseed=1, seed=0xFFFFFFFF)),
        mm.math(**dict(int8, **seed)),
        mm.math(**dict(math, acc_fmt=mm.ACC_BF16, seed=0x12345678)),
        mm.pack(**dict(pack, out_fmt=mm.OUT_BF16, stochastic=1)),
        mm.pack(**dict(pack, out_fmt=mm.OUT_FP16, stochastic=1, **seed)),
        mm.pack(**dict(pack, out_fmt=mm.OUT_E4M3, stochastic=1)),
        mm.pack(**dict(pack, slot_fmt=mm.ACC_FP16, out_fmt=mm.OUT_E5M2, stochastic=1)),
        mm.pack(**dict(pack, out_fmt=mm.OUT_FP32, stochastic=1)),
        mm.pack(**dict(int_pack, out_fmt=mm.OUT_FP32, stochastic=1)),
        mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT8, **seed)),
        mm.pack(**dict(int_pack, out_fmt=mm.OUT_INT32, reseed=1)),
        with_reserved(mm.math(**dict(math, acc_fmt=mm.ACC_BF16, stochastic=1, **seed)), MATH_RESERVED),
        with_reserved(mm.pack(**dict(pack, out_fmt=mm.OUT_FP16, stochastic=1, **seed)), PACK_RESERVED),
    ]
    return cases + [(command, REFUSE_NONE) for command in legal]


@cocotb.test()
async def illegal_reasons(dut):
    """Every refusal reason, and legal commands at the limits of each range."""
    bench = CmdBench(dut)
    await bench.reset()
    bench.run = 1
    bench.ready = [1] * ENGINES
    for command, reason in illegal_cases(bench.rows):
        assert push_reason(command, bench.rows) == reason, f"model and case disagree on {command}"
        got = await bench.push(command)
        assert got == reason, f"{command}: answered {got}, expected {reason}"
    await bench.idle(4)
    assert len(bench.start_log) == sum(1 for _, reason in illegal_cases(bench.rows) if reason == REFUSE_NONE)


@cocotb.test()
async def illegal_fuzz(dut):
    """Legal commands with random fields overwritten, against the model's push rules."""
    bench = CmdBench(dut)
    await bench.reset()
    bench.run = 1
    bench.ready = [1] * ENGINES
    rng = new_rng(23)
    seen = set()
    for n in range(400):
        engine = rng.randrange(ENGINES)
        value = legal_command(engine, tag=n % 256).value
        layout = mm.COMMAND_LAYOUTS[value & 0xF]
        for name in rng.sample(sorted(layout), rng.randint(1, 3)):
            lsb, width = layout[name]
            choice = rng.random()
            if choice < 0.4:
                new = rng.getrandbits(width)
            elif choice < 0.7:
                new = rng.randrange(min(1 << width, 10))
            else:
                new = (((value >> lsb) & ((1 << width) - 1)) ^ (1 << rng.randrange(min(width, 5))))
            value = (value & ~(((1 << width) - 1) << lsb)) | (new << lsb)
        if rng.random() < 0.1:
            value = rng.getrandbits(256)
        got = await bench.push(mm.Command(value))
        seen.add(got)
    assert seen >= {REFUSE_NONE, mm.REFUSE_OPCODE, mm.REFUSE_FORMAT, mm.REFUSE_COUNT, mm.REFUSE_ALIGN}, seen


@cocotb.test()
async def back_to_back_starts(dut):
    """An engine holding ready high takes one command per cycle from a filled list."""
    bench = CmdBench(dut)
    for engine in range(ENGINES):
        await bench.reset()
        bench.run = 1
        for tag in range(12):
            assert await bench.push(legal_command(engine, tag=tag)) == REFUSE_NONE
        await bench.idle(4)
        bench.ready[engine] = 1
        await bench.idle(16)
        cycles = [cycle for cycle, e, _ in bench.start_log if e == engine]
        assert tags_started(bench, engine) == list(range(12))
        gaps = [b - a for a, b in zip(cycles, cycles[1:])]
        assert gaps == [1] * 11, f"engine {engine} start gaps {gaps}"

        # with ready held, a command pushed to the empty list starts within a few cycles
        for tag in range(12, 16):
            assert await bench.push(legal_command(engine, tag=tag)) == REFUSE_NONE
            answered = bench.cycle
            await bench.idle(6)
            started = [cycle for cycle, e, c in bench.start_log if e == engine and c.tag == tag]
            assert started and started[0] - answered <= 3, f"engine {engine} tag {tag} start {started}"

    # every list ready at once: at least one command per cycle overall
    await bench.reset()
    bench.run = 1
    total = 0
    for tag in range(40):
        assert await bench.push(legal_command(tag % ENGINES, tag=tag)) == REFUSE_NONE
        total += 1
    await bench.idle(4)
    first = bench.cycle
    bench.ready = [1] * ENGINES
    await bench.idle(total + 4)
    assert len(bench.start_log) == total
    last = max(cycle for cycle, _, _ in bench.start_log)
    assert last - first <= total, f"{total} commands took {last - first + 1} cycles"


@cocotb.test()
async def stall_mid_stream(dut):
    """An engine that drops ready for a few cycles in the middle of a stream, while refills are in
    flight, takes the rest of its list one command per cycle once ready returns."""
    bench = CmdBench(dut)
    for engine in range(ENGINES):
        for stream, stall in ((1, 1), (2, 2), (3, 5)):
            await bench.reset()
            bench.run = 1
            for tag in range(16):
                assert await bench.push(legal_command(engine, tag=tag)) == REFUSE_NONE
            await bench.idle(4)
            bench.ready[engine] = 1
            await bench.idle(stream)
            bench.ready[engine] = 0
            await bench.idle(stall)
            resumed = bench.cycle
            bench.ready[engine] = 1
            await bench.idle(20)
            assert tags_started(bench, engine) == list(range(16)), f"engine {engine} order"
            after = [cycle for cycle, e, _ in bench.start_log if e == engine and cycle >= resumed]
            assert after[0] == resumed, f"engine {engine} resumed at {after[0]}, ready from {resumed}"
            gaps = [b - a for a, b in zip(after, after[1:])]
            assert gaps == [1] * (16 - stream - 1), (
                f"engine {engine} start gaps after a stall of {stall} at {stream}: {gaps}")


async def set_semaphore(bench, idx, value, maximum):
    assert await bench.sem_write(idx, value, maximum) is True


@cocotb.test()
async def sem_posts_at_limits(dut):
    """Posts from every engine and the host in one cycle at values 0, 1, max-1 and max."""
    bench = CmdBench(dut)
    sem = 2
    for maximum in (15, 5, 1):
        for value in sorted({0, 1, maximum - 1, maximum}):
            await bench.reset()
            await set_semaphore(bench, sem, value, maximum)
            bench.done = [done_word(tag=e, post_en=1, post_sem=sem) for e in range(ENGINES)]
            bench.host = ("post", sem)
            await bench.step()
            room = maximum - value
            granted = sorted(e for _, e, _ in bench.done_log)
            assert granted == list(range(min(ENGINES, room))), f"max {maximum} value {value}: {granted}"
            await bench.step()
            assert bench.host_answers[-1] == (room > ENGINES)
            expected = min(maximum, value + ENGINES + 1)
            assert bench.sem.value[sem] == expected

            # held posts go in as soon as waits or a host write make room
            await bench.idle(3)
            assert len(bench.done_log) == min(ENGINES, room)
            while any(d is not None for d in bench.done):
                await set_semaphore(bench, sem, 0, maximum)
            await bench.idle(2)
            assert len(bench.done_log) == ENGINES
            assert all(v == 0 for i, v in enumerate(bench.sem.value) if i != sem)


@cocotb.test()
async def sem_waits_at_limits(dut):
    """Waits from every engine in one cycle take the value at the start of the cycle, in priority
    order; later host posts start one more each."""
    bench = CmdBench(dut)
    sem = 5
    for maximum in (15, 3):
        for value in sorted({0, 1, maximum - 1, maximum}):
            await bench.reset()
            bench.run = 1
            await set_semaphore(bench, sem, value, maximum)
            for e in range(ENGINES):
                assert await bench.push(legal_command(e, tag=e, wait_en=1, wait_sem=sem)) == REFUSE_NONE
            await bench.idle(4)
            bench.ready = [1] * ENGINES
            await bench.step()
            started = sorted(e for _, e, _ in bench.start_log)
            assert started == list(range(min(ENGINES, value))), f"max {maximum} value {value}: {started}"
            assert bench.sem.value[sem] == max(0, value - ENGINES)
            while len(bench.start_log) < ENGINES:
                before = len(bench.start_log)
                assert await bench.sem_post(sem) is True
                await bench.step()
                assert len(bench.start_log) == before + 1
            assert [e for _, e, _ in bench.start_log] == list(range(ENGINES))


@cocotb.test()
async def sem_waits_and_posts_together(dut):
    """Waits and posts on one semaphore in the same cycle, each bounded by the start value."""
    bench = CmdBench(dut)
    sem = 7
    maximum = 4
    for value in (0, 1, maximum - 1, maximum):
        await bench.reset()
        bench.run = 1
        await set_semaphore(bench, sem, value, maximum)
        for e in (ENG_UNPACK_A, ENG_MATH):
            assert await bench.push(legal_command(e, tag=e, wait_en=1, wait_sem=sem)) == REFUSE_NONE
        await bench.idle(4)
        bench.ready = [1] * ENGINES
        bench.done = [done_word(tag=e, post_en=1, post_sem=sem) if e in (ENG_DMA, ENG_UNPACK_B, ENG_PACK)
                      else None for e in range(ENGINES)]
        await bench.step()
        waits = min(2, value)
        posts = min(3, maximum - value)
        assert [e for _, e, _ in bench.start_log] == [ENG_UNPACK_A, ENG_MATH][:waits]
        assert [e for _, e, _ in bench.done_log] == [ENG_DMA, ENG_UNPACK_B, ENG_PACK][:posts]
        assert bench.sem.value[sem] == value + posts - waits
        await bench.idle(8)
        assert len(bench.start_log) == 2
        while any(d is not None for d in bench.done):
            await set_semaphore(bench, sem, 0, maximum)
        await bench.idle(2)
        assert len(bench.done_log) == 3


@cocotb.test()
async def sem_host_write_races(dut):
    """A host write in the same cycle as engine posts and waits: no wait is granted, posts fill
    only the room below the written max, and a write of a value above its max changes nothing."""
    bench = CmdBench(dut)
    sem = 1
    cases = [(15, 15, 14, 15), (15, 0, 15, 15), (15, 15, 0, 2), (3, 3, 2, 3), (2, 0, 1, 1),
             (15, 7, 9, 8), (4, 2, 0, 0)]
    for old_max, old_value, new_value, new_max in cases:
        await bench.reset()
        bench.run = 1
        await set_semaphore(bench, sem, old_value, old_max)
        for e in (ENG_UNPACK_B, ENG_PACK):
            assert await bench.push(legal_command(e, tag=e, wait_en=1, wait_sem=sem)) == REFUSE_NONE
        await bench.idle(4)
        bench.ready = [1] * ENGINES
        bench.done = [done_word(tag=e, post_en=1, post_sem=sem) if e in (ENG_DMA, ENG_UNPACK_A, ENG_MATH)
                      else None for e in range(ENGINES)]
        bench.host = ("write", sem, new_value, new_max)
        before_starts = len(bench.start_log)
        await bench.step()
        case = (old_max, old_value, new_value, new_max)
        if new_value <= new_max:
            assert len(bench.start_log) == before_starts, f"{case}: wait granted in the write cycle"
            posts = min(3, new_max - new_value)
            assert len(bench.done_log) == posts, f"{case}: {len(bench.done_log)} posts"
            assert bench.sem.value[sem] == new_value + posts
            assert bench.sem.max[sem] == new_max
        else:
            assert bench.sem.max[sem] == old_max
        await bench.step()
        assert bench.host_answers[-1] == (new_value <= new_max)
        await bench.idle(4)
        for _ in range(6):
            if len(bench.start_log) == 2 and not any(d is not None for d in bench.done):
                break
            await set_semaphore(bench, sem, 1, 15)
            await bench.idle(2)
        assert len(bench.start_log) == 2 and len(bench.done_log) == 3


@cocotb.test()
async def random_traffic(dut):
    """Random pushes, engines, host writes and posts; every cycle is checked against the model,
    and at the end every post has been taken exactly once."""
    bench = CmdBench(dut)
    for seed in (101, 202, 303):
        rng = new_rng(seed)
        await bench.reset()
        bench.run = 1
        engines = [EngineModel(e, rng, ready_prob=rng.choice((0.3, 0.7, 1.0)), latency=(1, 12),
                                              depth=rng.choice((1, 2, 4))) for e in range(ENGINES)]
        sems = [0, 1, 2] if seed != 202 else [4]
        for s in range(SEM_COUNT):
            if rng.random() < 0.5:
                await set_semaphore(bench, s, rng.randint(0, 2), rng.randint(2, 4))
        pushed = 0
        host_posts = 0
        cycles = 2500

        for cycle in range(cycles + 4000):
            draining = cycle >= cycles
            for engine in engines:
                engine.prepare(bench)
            if not draining and bench.push_flight is None and rng.random() < 0.4:
                bench.push_cmd = legal_command(rng.randrange(ENGINES), **random_head(rng, pushed % 256, sems))
                pushed += 1
            if bench.host_flight is None and (cycle % 2 == 0):
                waiting = [bench.lists[e][0].wait_sem for e in range(ENGINES)
                                          if bench.lists[e] and bench.lists[e][0].wait_en]
                held = [d for d in bench.done if d is not None and field(DONE_LAYOUT, d, "post_en")]
                if draining:
                    if held:
                                       bench.host = ("write", field(DONE_LAYOUT, held[0], "post_sem"), 0, 15)
                    elif waiting:
                                       s = waiting[0]
                                       if bench.sem.value[s] < bench.sem.max[s]:
                                           bench.host = ("post", s)
                                       else:
                                           bench.host = ("write", s, 1, 15)
                elif rng.random() < 0.15:
                    s = rng.choice(sems)
                    if rng.random() < 0.7:
                                       bench.host = ("post", s)
                    else:
                                       maximum = rng.randint(0, 5)
                                       bench.host = ("write", s, rng.randint(0, maximum + 1), maximum)
                if bench.host is not None and bench.host[0] == "post":
                    host_posts += 1
            rw = rng.random()
            if not draining and rw < 0.02:
                bench.run = 0
            elif rw > 0.9:
                bench.run = 1
            if draining:
                bench.run = 1
            await bench.step()
            for engine in engines:
                engine.observe(bench)
            if draining and all(e.idle for e in engines) and not any(bench.lists) \
                    and bench.push_flight is None and bench.host_flight is None:
                break
        else:
            raise AssertionError(f"seed {seed}: traffic did not drain")

        accepted = sum(1 for _, reason in bench.answers if reason == REFUSE_NONE)
        assert len(bench.start_log) == accepted
        assert len(bench.done_log) == accepted
        assert sum(e.starts for e in engines) == accepted
        posts = sum(1 for command, reason in bench.answers if reason == REFUSE_NONE and command.post_en)
        assert sum(e.posts_done for e in engines) == posts
        waits = sum(1 for command, reason in bench.answers if reason == REFUSE_NONE and command.wait_en)
        dut._log.info(f"seed {seed}: {accepted} commands, {posts} posts, {waits} waits, "
                      f"{host_posts} host posts, {bench.cycle} cycles")
        assert accepted > 200 and posts > 60 and waits > 40


@cocotb.test()
async def math_refills_beside_other_lists(dut):
    """Math and another list with ready held both start one command per cycle for many cycles,
    and math keeps that rate while the four other lists share their refills."""
    bench = CmdBench(dut)
    count = 24
    for other in (ENG_DMA, ENG_UNPACK_A, ENG_UNPACK_B, ENG_PACK):
        await bench.reset()
        bench.run = 1
        pushed = {ENG_MATH: [], other: []}
        for tag in range(2 * count):
            engine = ENG_MATH if tag % 2 == 0 else other
            assert await bench.push(legal_command(engine, tag=tag)) == REFUSE_NONE
            pushed[engine].append(tag)
        await bench.idle(4)
        bench.ready[ENG_MATH] = 1
        bench.ready[other] = 1
        await bench.idle(count + 8)

        starts = {}
        for engine in (ENG_MATH, other):
            assert tags_started(bench, engine) == pushed[engine], f"engine {engine} order beside {other}"
            starts[engine] = [cycle for cycle, e, _ in bench.start_log if e == engine]
            gaps = [b - a for a, b in zip(starts[engine], starts[engine][1:])]
            assert gaps == [1] * (count - 1), f"engine {engine} start gaps beside {other}: {gaps}"
        assert starts[ENG_MATH] == starts[other], f"math and list {other} did not start together"

    # all five lists: math keeps one start per cycle, the other four share one refill per cycle
    await bench.reset()
    bench.run = 1
    math_count = 20
    order = [ENG_MATH] * math_count + [e for e in range(ENGINES) if e != ENG_MATH for _ in range(8)]
    new_rng(17).shuffle(order)
    for tag, engine in enumerate(order):
        assert await bench.push(legal_command(engine, tag=tag)) == REFUSE_NONE
    await bench.idle(4)
    first = bench.cycle
    bench.ready = [1] * ENGINES
    await bench.idle(len(order) + 4)
    assert len(bench.start_log) == len(order)
    math_starts = [cycle for cycle, e, _ in bench.start_log if e == ENG_MATH]
    gaps = [b - a for a, b in zip(math_starts, math_starts[1:])]
    assert gaps == [1] * (math_count - 1), f"math start gaps beside four lists: {gaps}"
    others = [cycle for cycle, e, _ in bench.start_log if e != ENG_MATH]
    assert max(others) - first <= len(others), f"{len(others)} other commands took {max(others) - first + 1} cycles"

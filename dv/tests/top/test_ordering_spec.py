import sys
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, MxuEnv, PoolModel, ReadGate, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import float_bits, matrix_image  # noqa: E402
from test_cmd_flow import SPAD_BLOCKS, fill_half_one, head, one_math, preload_operands, unpack_a  # noqa: E402
from test_cmd_flow import sync_model, unpack_b  # noqa: E402
from test_control_rules import PortWatch  # noqa: E402
from test_control_spec import ErrorLog, expect  # noqa: E402

mm = env_module.mm
ROWS = streams.ROWS
SEEDS = {"load_completion_seen": 9311, "held_posts_in_order": 9412, "math_places": 9513,
         "unpack_completion_valid": 9614, "chain_single_buffer": 9715}
VALID = 1 << 31
SEMAPHORES = 8
SEM_BITS = 4
# started math commands whose completions the sequencer keeps
MATH_PLACES = 16
# math cycles without an instruction when one command runs from idle, by the PERF section
MATH_IDLE_EMPTY = 10
IRQ_DONE_DMA = 1
DOWNWARDS = mm.SPAD_BYTES
# cycles a push may wait for list room while the engines run
PUSH_LIMIT = 50_000

# scratchpad areas
SPAD_TILE_LOAD = 0x60000
SPAD_COPY = 0x61000
SPAD_PACK_BANKS = 0x70000
SPAD_STORE_SOURCE = 0x78000
CHAIN_A = 0x20000
CHAIN_B = 0x28000
CHAIN_C = 0x30000
SPAD_BACKGROUND = 0x48000

# axi areas, clear of the scoreboard's dump areas
AXI_LOAD = 0x100000
AXI_COPY = 0x120000
AXI_OUT = 0x300000
AXI_STORE = 0x340000


def make_env(dut, name, **options):
    return MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, **options)


class SemaphoreTrace:
    """Every change of a semaphore value, sampled mid-cycle at the command unit."""

    def __init__(self, env):
        self.env = env
        self.cover = env.dut.u_top.u_cover
        self.changes = []
        self.task = cocotb.start_soon(self._run())

    def values(self):
        word = int(self.cover.sem_value_i.value)
        return [word >> (SEM_BITS * index) & 0xF for index in range(SEMAPHORES)]

    async def _run(self):
        previous = None
        while True:
            await FallingEdge(self.env.dut.clk)
            now = self.values()
            if previous is not None:
                self.changes += [(self.env.cycle, index, old, new)
                                 for index, (old, new) in enumerate(zip(previous, now)) if old != new]
            previous = now


async def last_tag(env, engine):
    return await env.read(reg("LAST_TAG", engine))


async def perf(env, numbers):
    return {number: await env.read(reg("PERF", number)) for number in numbers}


# dma load completion seen by the engines that wait on it

@cocotb.test()
async def load_completion_seen(dut):
    """A load completes when its last granule write has been granted. Each round loads an A tile and a copy
    area with a scratchpad stride that wraps downwards, so the load's last row is the first one that its
    consumers read. Unpacker A waits on the tile load's post and a store waits on the copy load's post, while
    the R beats are held back for a random time and a pack writes rows into the same banks. Both consumers
    must see only the new bytes."""
    env = make_env(dut, "load_completion_seen")
    await env.start()
    rng = env.rng
    await preload_operands(env)
    await fill_half_one(env)
    old_tile = matrix_image(float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=4), 2, 32)
    await env.preload([(SPAD_TILE_LOAD, old_tile),
                       (SPAD_COPY, env.np_rng.integers(0, 256, 16 * 64, dtype=np.uint8).tobytes())])
    gate = ReadGate(env)

    for round_number in range(6):
        tile_sem, copy_sem = rng.sample(range(SEMAPHORES), 2)
        tile = float_bits(env.np_rng, (16, 16), mm.IN_BF16, spread=4)
        tile_axi = AXI_LOAD + 0x1000 * round_number
        copy_axi = AXI_COPY + 0x1000 * round_number
        # axi row r is tile row 15 - r, which the load writes at the wrapped address of row 15 - r
        env.stage_axi(tile_axi, matrix_image(tile[::-1], 2, 32))
        env.stage_axi(copy_axi, env.np_rng.integers(0, 256, 16 * 64, dtype=np.uint8).tobytes())
        tag = 0x10 * round_number
        commands = []
        if rng.random() < 0.8:
            commands.append(mm.pack(half=1, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=0, m_count=8,
                                    n_count=1, m_stride=1, spad_addr=SPAD_PACK_BANKS, row_stride=512,
                                    tag=tag))
        commands += [
            mm.dma(dir_store=0, axi_addr=tile_axi, spad_addr=SPAD_TILE_LOAD + 15 * 32, row_bytes=32, rows=16,
                   axi_stride=32, spad_stride=DOWNWARDS - 32, **head(tag + 1, post=tile_sem)),
            mm.dma(dir_store=0, axi_addr=copy_axi, spad_addr=SPAD_COPY + 15 * 64, row_bytes=64, rows=16,
                   axi_stride=64, spad_stride=DOWNWARDS - 64, **head(tag + 2, post=copy_sem)),
            mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=1, spad_addr=SPAD_TILE_LOAD, row_stride=32,
                      slot_stride=512, step_stride=512, count=1, first_slot=0, k_steps=1,
                      **head(tag + 3, wait=tile_sem)),
            unpack_b(tag + 4, block=rng.randrange(8)),
            one_math(tag + 5, round_number, True, half=0, release=1),
            mm.dma(dir_store=1, axi_addr=AXI_OUT + 0x1000 * round_number, spad_addr=SPAD_COPY + 15 * 64,
                   row_bytes=64, rows=16, axi_stride=64, spad_stride=DOWNWARDS - 64,
                   **head(tag + 6, wait=copy_sem)),
        ]
        gate.closed = True
        await env.push_all(commands)
        await ClockCycles(dut.clk, rng.randint(20, 300))
        gate.closed = False
        await env.wait_idle()
        await expect(env, "LAST_TAG", VALID | tag + 6, f"round {round_number}", index=mm.ENG_DMA)
        await expect(env, "SEM", 15 << 8, f"round {round_number}", index=tile_sem)
        await expect(env, "SEM", 15 << 8, f"round {round_number}", index=copy_sem)
        env.log.info("round %d: tile semaphore %d, copy semaphore %d, pack %s", round_number, tile_sem,
                     copy_sem, len(commands) == 7)
    await env.check("load_completion_seen", final=True)
    env.finish()


# held dma completions, one per cycle in queue order

@cocotb.test()
async def held_posts_in_order(dut):
    """Stores, some of them failing, receive their B responses while an earlier load waits for its R beats,
    and a second load follows them. Every command posts a semaphore of its own. Once the load's beats are let
    through, its post must come first and each later command's post in a later cycle than the one before it,
    in queue order, with LAST_TAG[0], done[0] and the error records following."""
    env = make_env(dut, "held_posts_in_order", backpressure=0)
    await env.start()
    rng = env.rng
    await env.preload([(SPAD_STORE_SOURCE, env.np_rng.integers(0, 256, 0x800, dtype=np.uint8).tobytes())])
    gate = ReadGate(env)
    watch = PortWatch(env)
    trace = SemaphoreTrace(env)
    log = ErrorLog()
    await env.write_ok(reg("IRQ_ENABLE"), 0)

    for round_number in range(5):
        label = f"round {round_number}"
        store_count = rng.randint(3, 6)
        sems = rng.sample(range(SEMAPHORES), store_count + 2)
        tag = 0x20 + 0x10 * round_number
        rows = rng.randint(1, 4)
        first = mm.dma(dir_store=0, axi_addr=AXI_LOAD + 0x1000 * round_number, spad_addr=SPAD_TILE_LOAD,
                       row_bytes=256, rows=rows, axi_stride=256, spad_stride=256,
                       **head(tag, post=sems[0], irq=1))
        stores = []
        for number in range(store_count):
            address = AXI_STORE + 0x1000 * round_number + 0x100 * number
            if rng.random() < 0.3:
                resp = rng.choice((mm.RESP_SLVERR, mm.RESP_DECERR))
                env.axi.errors.ranges.append((address + 0x20, address + 0x40, resp))
                env.model.add_axi_error(address + 0x20, address + 0x40, resp)
            stores.append(mm.dma(dir_store=1, axi_addr=address, spad_addr=SPAD_STORE_SOURCE + 0x40 * number,
                                 row_bytes=64, rows=1, **head(tag + 1 + number, post=sems[1 + number])))
        last = mm.dma(dir_store=0, axi_addr=AXI_LOAD + 0x1000 * round_number + 0x800,
                      spad_addr=SPAD_COPY, row_bytes=64, rows=1, **head(tag + 15, post=sems[-1]))
        before = await last_tag(env, mm.ENG_DMA)
        await env.write_ok(reg("IRQ_STATUS"), 0x1FF)

        gate.closed = True
        answered = watch.count()["b"] + store_count
        mark = len(trace.changes)
        await env.push_all([first] + stores + [last])
        for _ in range(200):
            if watch.count()["b"] >= answered:
                break
            await ClockCycles(dut.clk, 4)
        else:
            env.fail(f"{label}: handshakes {watch.count()}, the stores never received their B responses")
        await ClockCycles(dut.clk, 40)
        held = f"{label}, stores answered and the load held"
        await expect(env, "LAST_TAG", before, held, index=mm.ENG_DMA)
        await expect(env, "IRQ_STATUS", 0, held)
        await expect(env, "DMA_ERR_STATUS", log.status, held)
        if trace.changes[mark:]:
            env.fail(f"{held}: semaphores changed before the load completed {trace.changes[mark:]}")

        gate.closed = False
        await env.wait_idle()
        changes = trace.changes[mark:]
        seen = [index for _, index, _, _ in changes]
        if seen != sems or any(new != old + 1 for _, _, old, new in changes):
            env.fail(f"{label}: semaphore changes {changes}, expected one post each to {sems} in that order")
        cycles = [cycle for cycle, _, _, _ in changes]
        if any(later <= earlier for earlier, later in zip(cycles, cycles[1:])):
            env.fail(f"{label}: posts in cycles {cycles}, expected one command per cycle at most")
        env.log.info("%s: %d stores, posts %d to %d cycles after the load's", label, store_count,
                     cycles[1] - cycles[0] if len(cycles) > 1 else -1, cycles[-1] - cycles[0] if cycles else -1)
        await expect(env, "LAST_TAG", VALID | tag + 15, label, index=mm.ENG_DMA)
        await expect(env, "IRQ_STATUS", IRQ_DONE_DMA | (1 << 5 if env.model.status.dma_errors[log.taken:] else 0),
                     label, mask=IRQ_DONE_DMA | 1 << 5)
        log.update(env.model.status.dma_errors)
        while log.records:
            await log.compare(env, label)
            await env.write_ok(reg("DMA_ERR_POP"), 1)
            log.pop(1)
        await log.compare(env, label)
        for index in sems:
            await expect(env, "SEM", 1 | 15 << 8, label, index=index)
            await env.sem_write(index, 0, 15)
    watch.task.cancel()
    trace.task.cancel()
    await env.check("held_posts_in_order", final=True)
    env.finish()


# math keeps the completions of 16 started commands

@cocotb.test()
async def math_places(dut):
    """One-instruction MATH commands from a bank left valid, one of them posting a semaphore whose max is 0.
    The commands before it complete, and math must start exactly 16 commands from the held one on and no more,
    so QUEUE[3], PERF[2] and LAST_TAG[3] follow from the count. A host write of SEM releases the rest."""
    env = make_env(dut, "math_places")
    await env.start()
    rng = env.rng
    await preload_operands(env)
    await env.run_stream([unpack_a(0x01), unpack_b(0x02)])
    expected_tag = 0
    written = [set(), set()]

    for round_number, position in enumerate((1, rng.randint(2, 6), rng.randint(7, 20))):
        label = f"round {round_number}, post held at command {position}"
        sem = rng.randrange(SEMAPHORES)
        total = position + MATH_PLACES - 1 + rng.randint(2, 8)
        half = round_number % 2
        await env.write_ok(reg("CTRL"), 0)
        await env.sem_write(sem, 0, 0)
        commands = []
        for number in range(total):
            block = rng.randrange(8)
            clear = block not in written[half] or rng.random() < 0.3
            written[half].add(block)
            sync = {"post": sem} if number == position - 1 else {}
            commands.append(one_math(0x40 + number, block, clear, half=half, release=0, **sync))
        await env.push_all(commands)
        await env.write_ok(reg("PERF_CLEAR"), 0)
        await env.write_ok(reg("CTRL"), CTRL_RUN)

        started = position - 1 + MATH_PLACES
        if position > 1:
            expected_tag = VALID | 0x40 + position - 2
        sync_model(env)
        modelled = env.model.status.last_tag[mm.ENG_MATH]
        if (0 if modelled is None else VALID | modelled) != expected_tag:
            env.fail(f"{label}: the model's LAST_TAG[3] is {modelled}, expected {expected_tag:#x}")
        for wait in (300, 200):
            await ClockCycles(dut.clk, wait)
            await expect(env, "QUEUE", total - started, label, index=mm.ENG_MATH, mask=0x7F)
            await expect(env, "PERF", started, label, index=env_module.PERF_ISSUED)
            await expect(env, "LAST_TAG", expected_tag, label, index=mm.ENG_MATH)
            await expect(env, "SEM", 0, label, index=sem)

        await env.sem_write(sem, 0, 15)
        await env.wait_idle(limit=5000)
        expected_tag = VALID | 0x40 + total - 1
        label = f"round {round_number}, SEM[{sem}] written with room"
        await expect(env, "QUEUE", 0, label, index=mm.ENG_MATH, mask=0x7F)
        await expect(env, "PERF", total, label, index=env_module.PERF_ISSUED)
        await expect(env, "LAST_TAG", expected_tag, label, index=mm.ENG_MATH)
        await expect(env, "SEM", 1 | 15 << 8, label, index=sem)
        await env.sem_write(sem, 0, 15)
    await env.check("math_places", final=True)
    env.finish()


# an unpack completes once its region is valid

@cocotb.test()
async def unpack_completion_valid(dut):
    """The two unpackers fill an operand bank (both banks for two steps) one after the other, the second
    waiting on the first one's post, and a MATH command waits on the second one's post. Since an unpack with
    release_step completes only once its region is marked valid, math must find its banks valid. From idle
    it must then count no bank wait (PERF[3]) and exactly the empty cycles of the PERF section. Some rounds
    fill a region with two commands of one unpacker, the first without release_step."""
    env = make_env(dut, "unpack_completion_valid")
    await env.start()
    rng = env.rng
    await preload_operands(env)

    for round_number in range(8):
        steps = rng.choice((1, 2))
        tiles, blocks = rng.randint(1, 4), rng.randint(1, 8)
        split = steps == 1 and rng.random() < 0.6
        first_unit = rng.choice((0, 1))
        first_sem, second_sem = rng.sample(range(SEMAPHORES), 2)
        tag = 0x10 * round_number

        def fill(unit, count, **sync):
            if unit == 0:
                return [mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=release, spad_addr=512 * slot,
                                  row_stride=32, slot_stride=512, step_stride=512 * rng.randrange(2),
                                  count=parts, first_slot=slot, k_steps=steps, **head(tag + slot, **more))
                        for slot, parts, release, more in pieces(count, sync)]
            return [mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=release,
                              spad_addr=SPAD_BLOCKS + 32 * ROWS * slot, row_stride=32, slot_stride=32 * ROWS,
                              step_stride=0, count=parts, first_slot=slot,
                              k_steps=steps, **head(tag + 8 + slot, **more))
                    for slot, parts, release, more in pieces(count, sync)]

        def pieces(count, sync):
            # (first slot, count, release_step, semaphores), the post on the command that releases
            if split and count > 1:
                cut = rng.randint(1, count - 1)
                return [(0, cut, 0, {}), (cut, count - cut, 1, sync)]
            return [(0, count, 1, sync)]

        counts = (tiles, blocks)
        commands = fill(first_unit, counts[first_unit], post=first_sem)
        commands += fill(1 - first_unit, counts[1 - first_unit], wait=first_sem, post=second_sem)
        acc_base = rng.randrange(32)
        commands.append(mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=1, release_step=1,
                                passes=1, m_count=blocks, n_count=tiles, half=round_number % 2, k_steps=steps,
                                acc_base=acc_base, m_stride=tiles, n_stride=1, b_base=0, b_stride=1, a_base=0,
                                a_stride=1, **head(tag + 15, wait=second_sem)))
        await env.write_ok(reg("CTRL"), 0)
        await env.push_all(commands)
        await env.write_ok(reg("PERF_CLEAR"), 0)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await env.wait_idle()
        counts_seen = await perf(env, range(1, 6))
        counts_seen[13] = await env.read(reg("PERF", env_module.PERF_EMPTY))
        instructions = steps * tiles * blocks
        expected = {1: instructions + MATH_IDLE_EMPTY, 2: instructions, 3: 0, 4: counts_seen[4], 5: 0,
                    13: MATH_IDLE_EMPTY}
        label = (f"round {round_number}: {'AB'[first_unit]} first, {steps} steps, {tiles} tiles, {blocks} blocks"
                 f"{', split' if split else ''}")
        if counts_seen != expected:
            env.fail(f"{label}: PERF {counts_seen}, expected {expected}")
        if counts_seen[4] == 0:
            env.fail(f"{label}: math never waited on semaphore {second_sem}")
        env.log.info("%s: PERF %s", label, counts_seen)
        await expect(env, "LAST_TAG", VALID | tag + 15, label, index=mm.ENG_MATH)
    await env.check("unpack_completion_valid", final=True)
    env.finish()


# a single-buffer chain through every engine, every dependency on a semaphore

class SingleBufferChain:
    """Jobs that load A and B, unpack them, compute, pack and store through one set of scratchpad buffers
    and accumulator blocks, so that each job overwrites what the job before it read. Every read-after-write
    and write-after-read dependency is a semaphore, each edge on its own randomly chosen index: the loads
    wait on the unpacks of the job before, math waits on the store of the job before, pack on math and the
    store on pack. Independent loads run beside them and fill the DMA list."""

    EDGES = ("load A", "load B", "unpack A", "unpack B", "math", "pack", "store")
    # edges that start with a token, because the first job has no job before it
    FIRST_TOKEN = ("unpack A", "unpack B", "store")
    FORMATS = ((mm.IN_BF16, mm.ACC_FP32, mm.OUT_FP32), (mm.IN_BF16, mm.ACC_FP32, mm.OUT_BF16),
               (mm.IN_FP16, mm.ACC_FP32, mm.OUT_FP32), (mm.IN_INT8, mm.ACC_INT32, mm.OUT_INT32))

    def __init__(self, env, jobs, first_area):
        self.env = env
        rng = env.rng
        self.sem = dict(zip(self.EDGES, rng.sample(range(SEMAPHORES), len(self.EDGES))))
        self.jobs = jobs
        self.tag = 0
        self.area = first_area

    def _tag(self):
        self.tag = (self.tag + 1) % 0x100
        return self.tag

    def job(self, number):
        """The commands of one job by list, DMA commands without the store."""
        env, rng = self.env, self.env.rng
        in_fmt, acc_fmt, out_fmt = rng.choice(self.FORMATS)
        gemm = streams.Gemm(m=ROWS * rng.randint(1, 4), n=16 * rng.randint(1, 2), k=16 * rng.randint(1, 2),
                            in_fmt=in_fmt, acc_fmt=acc_fmt, out_fmt=out_fmt, transpose=rng.random() < 0.3,
                            a_addr=CHAIN_A, b_addr=CHAIN_B, c_addr=CHAIN_C, half=1, acc_base=8,
                            tags=[self._tag() for _ in range(4)])
        a_bits = float_bits(env.np_rng, (gemm.k, gemm.n), in_fmt, spread=4)
        b_bits = float_bits(env.np_rng, (gemm.m, gemm.k), in_fmt, spread=4)
        a_axi, b_axi = AXI_LOAD + 0x4000 * number, AXI_LOAD + 0x4000 * number + 0x2000
        a_image, b_image = gemm.a_image(a_bits), gemm.b_image(b_bits)
        env.stage_axi(a_axi, a_image)
        env.stage_axi(b_axi, b_image)
        sem = self.sem
        load_a = mm.dma(dir_store=0, axi_addr=a_axi, spad_addr=gemm.a_addr, row_bytes=gemm.a_stride,
                        rows=len(a_image) // gemm.a_stride, axi_stride=gemm.a_stride, spad_stride=gemm.a_stride,
                        **head(self._tag(), wait=sem["unpack A"], post=sem["load A"]))
        load_b = mm.dma(dir_store=0, axi_addr=b_axi, spad_addr=gemm.b_addr, row_bytes=gemm.b_stride,
                        rows=gemm.m, axi_stride=gemm.b_stride, spad_stride=gemm.b_stride,
                        **head(self._tag(), wait=sem["unpack B"], post=sem["load B"]))
        store = mm.dma(dir_store=1, axi_addr=AXI_OUT + 0x2000 * number, spad_addr=gemm.c_addr,
                       row_bytes=gemm.n * mm.OUT_BYTES[out_fmt], rows=gemm.m, axi_stride=gemm.c_stride,
                       spad_stride=gemm.c_stride, **head(self._tag(), wait=sem["pack"], post=sem["store"]))
        return {
            "loads": [load_a, load_b],
            "unpack A": gemm.unpack_a(wait_en=1, wait_sem=sem["load A"], post_en=1, post_sem=sem["unpack A"]),
            "unpack B": gemm.unpack_b(wait_en=1, wait_sem=sem["load B"], post_en=1, post_sem=sem["unpack B"]),
            "math": gemm.math(wait_en=1, wait_sem=sem["store"], post_en=1, post_sem=sem["math"]),
            "pack": gemm.pack(wait_en=1, wait_sem=sem["math"], post_en=1, post_sem=sem["pack"]),
            "store": store,
        }

    def background(self):
        # bytes of its own, because two loads without a semaphore between them may write in any order
        rng = self.env.rng
        slot = self.area
        self.area += 1
        return mm.dma(dir_store=0, axi_addr=AXI_COPY + 0x100 * rng.randrange(64),
                      spad_addr=SPAD_BACKGROUND + 0x400 * slot, row_bytes=0x100, rows=rng.randint(1, 4),
                      axi_stride=0x800, spad_stride=0x100, **head(self._tag()))

    def program(self):
        """Every command in an order that never pushes a command ahead of one that it depends on."""
        rng = self.env.rng
        commands, store = [], None
        for number in range(self.jobs):
            job = self.job(number)
            dma = job["loads"] + [self.background() for _ in range(rng.randint(2, 10))]
            if store is not None:
                dma.insert(rng.randint(0, len(dma)), store)
            commands += dma + [job[name] for name in ("unpack A", "unpack B", "math", "pack")]
            store = job["store"]
        return commands + [store]


async def push_by_room(env, command, counts, give_up=False, pool=None):
    """Pushes when QUEUE.room allows it, and returns whether the push was accepted. A refusal for room is a
    failure when the room read just before the push was at least 1, and a refusal for a full pool when POOL
    read at least 1. With give_up the first refusal ends the attempt. A pool model, kept while run is clear,
    must predict the reason."""
    engine = command.engine
    first = env.cycle
    while True:
        if env.cycle - first > PUSH_LIMIT:
            await env.report_state()
            tags = [hex(await env.read(reg("LAST_TAG", list_number))) for list_number in range(5)]
            raise CheckFailure(f"no room for {command} in {PUSH_LIMIT} cycles (hang), LAST_TAG {tags}")
        room = await env.read(reg("QUEUE", engine)) >> 16 & 0x7F
        free = await env.read(reg("POOL")) & 0x7F
        reason = await env.push(command, retry=False)
        if pool is not None and pool.push(engine) != reason:
            env.fail(f"push of {command} with run clear: reason {reason}, the pool rule gives another")
        if reason == mm.REFUSE_NONE:
            counts["accepted"] += 1
            return True
        counts["refused"] += 1
        if reason == mm.REFUSE_LIST_FULL and room:
            env.fail(f"push of {command} refused for list room after QUEUE[{engine}].room read {room}")
        if reason == mm.REFUSE_FULL and free:
            env.fail(f"push of {command} refused for a full pool after POOL read {free}")
        if reason not in (mm.REFUSE_LIST_FULL, mm.REFUSE_FULL):
            env.fail(f"push of {command} refused with reason {reason}")
            return True
        if give_up:
            return False
        await ClockCycles(env.dut.clk, env.rng.randint(4, 64))


@cocotb.test()
async def chain_single_buffer(dut):
    """Two programs of single-buffer jobs whose every dependency is a semaphore chosen at random, pushed with
    run set as list room appears, under random AXI stalls. Every result, the tokens left on the semaphores
    and LAST_TAG of every list are compared with the model and the chain."""
    env = make_env(dut, "chain_single_buffer", backpressure=0, watchdog_cycles=400_000)
    await env.start()
    rng = env.rng
    await env.fill_spad()
    counts = {"accepted": 0, "refused": 0}
    area = 0
    for program_number in range(2):
        env.axi.set_stalls(env.rng, [rng.choice((0.0, 0.2, 0.5)) for _ in env.axi.channels])
        chain = SingleBufferChain(env, jobs=8 if ROWS == 2 else 6, first_area=area)
        for edge, index in chain.sem.items():
            await env.sem_write(index, int(edge in chain.FIRST_TOKEN), rng.randint(1, 15))
        commands = chain.program()
        area = chain.area
        # the lists are filled with run clear up to the first refusal, so the engines start from full lists
        await env.write_ok(reg("CTRL"), 0)
        queued = 0
        pool = PoolModel()
        while queued < len(commands) and await push_by_room(env, commands[queued], counts, True, pool):
            queued += 1
        await env.write_ok(reg("CTRL"), CTRL_RUN)

        # run is cleared again now and then, so that later pushes also meet full lists while chains run
        pause = queued + rng.randint(4, 12)
        while queued < len(commands):
            if queued == pause:
                await env.write_ok(reg("CTRL"), 0)
                while queued < len(commands) and await push_by_room(env, commands[queued], counts, True):
                    queued += 1
                await env.write_ok(reg("CTRL"), CTRL_RUN)
                pause = queued + rng.randint(4, 12)
                continue
            await push_by_room(env, commands[queued], counts)
            queued += 1
        await env.wait_idle(limit=400_000)
        label = f"program {program_number}, semaphores {chain.sem}"
        for edge, index in chain.sem.items():
            await expect(env, "SEM", int(edge in chain.FIRST_TOKEN), label, index=index, mask=0xF)
        last = {}
        for command in commands:
            last[command.engine] = command.tag
        for engine, tag in last.items():
            await expect(env, "LAST_TAG", VALID | tag, label, index=engine)
        await env.check(f"chain_single_buffer_{program_number}")
        env.log.info("%s: %d commands, pushes accepted %d and refused %d so far", label, len(commands),
                     counts["accepted"], counts["refused"])
    await env.check("chain_single_buffer", final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_ordering(testcase):
    run_top_level("test_ordering_spec", testcase, SEEDS[testcase], ROWS)


def test_load_completion_seen():
    run_ordering("load_completion_seen")


def test_held_posts_in_order():
    run_ordering("held_posts_in_order")


def test_math_places():
    run_ordering("math_places")


def test_unpack_completion_valid():
    run_ordering("unpack_completion_valid")


def test_chain_single_buffer():
    run_ordering("chain_single_buffer")

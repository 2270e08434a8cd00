import json
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, CheckFailure, IssueTrace, MxuEnv, PoolModel, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import OPND_OF_INPUT, align, float_bits, matrix_image  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "cmd_flow.json").read_text())
ROWS = streams.ROWS
ENGINES = 5
SEMAPHORES = 8
LISTS = ("DMA", "unpack A", "unpack B", "math", "pack")
COMMAND_MASK = (1 << (32 * mm.CMD_WORDS)) - 1
VALID = 1 << 31
POOL_ENTRIES = 64
RESERVED = 4
# cycles for the decode registers to refill after run is cleared
SETTLE_CYCLES = 24
# issue to the accumulator write, from the interface chapter
MATH_LATENCY = 9

# scratchpad areas
SPAD_TILES = 0x00000
SPAD_BLOCKS = 0x00800
SPAD_SOURCE = 0x08000
SPAD_LOADS = 0x10000
SPAD_PACKS = 0x18000
SPAD_CHAIN_A = (0x20000, 0x28000)
SPAD_CHAIN_B = (0x30000, 0x38000)
SPAD_CHAIN_C = (0x40000, 0x44000)
SPAD_BACKGROUND = 0x48000
SPAD_INT8_SCALES = 0x50000

# axi areas, clear of the scoreboard's dump areas
AXI_SOURCE = 0x100000
AXI_CHAIN_IN = 0x140000
AXI_OUTPUT = 0x300000


def make_env(dut, name, backpressure=0.0, watchdog_cycles=300_000):
    return MxuEnv(dut, CASES[name]["seed"], name=name, rows=ROWS, backpressure=backpressure,
                  watchdog_cycles=watchdog_cycles)


def head(tag, wait=None, post=None, irq=0):
    fields = dict(tag=tag & 0xFF, irq=irq)
    if wait is not None:
        fields.update(wait_en=1, wait_sem=wait)
    if post is not None:
        fields.update(post_en=1, post_sem=post)
    return fields


class CommandFlow:
    """Starts and semaphores at the outputs of the command unit, sampled in every cycle.

    Every start must carry the next pushed command of its list and come while run is set. A start whose
    command waits takes one from its semaphore in the same cycle, so in every cycle the semaphore may fall
    by at most its granted waits, and the rest of its change counts posts. Posts must stay within the room
    below max and within the started commands (and accepted host posts) that still owe one, and at the end
    every one of them must have posted exactly once.
    """

    def __init__(self, env, stall_limit=30_000):
        self.env = env
        self.cover = env.dut.u_top.u_cover
        self.stall_limit = stall_limit
        self.waiting = [deque() for _ in range(ENGINES)]
        self.starts = [[] for _ in range(ENGINES)]
        self.owed = [0] * SEMAPHORES
        self.posts = [0] * SEMAPHORES
        self.grants = [0] * SEMAPHORES
        self.writes = [None] * SEMAPHORES
        self.together = Counter()
        self.held_waits = [0] * ENGINES
        self.previous = None
        self.last_start = env.cycle
        self.busy_from = [None] * ENGINES
        self.history = deque(maxlen=10)
        self.problems = 0
        self.task = cocotb.start_soon(self._run())

    # stimulus side

    def expect(self, command):
        self.waiting[command.engine].append(command)

    def withdraw(self, command):
        if not self.waiting[command.engine] or self.waiting[command.engine][-1] is not command:
            self.fail(f"refused {command} was no longer waiting in list {command.engine}")
            return
        self.waiting[command.engine].pop()

    def start_cycles(self, engine):
        return [cycle for cycle, _ in self.starts[engine]]

    async def host_post(self, index, refused=False):
        env = self.env
        self.owed[index] += 1
        answer = await env.write_checked(reg("SEM_POST"), index)
        if answer != refused:
            env.fail(f"host post of SEM[{index}]: PSLVERR {int(answer)}, expected {int(refused)}")
        if answer:
            self.owed[index] -= 1
            return False
        if not env.model.sem_post(index):
            env.fail(f"host post of SEM[{index}] accepted, but the model's semaphore is at max")
        return True

    async def sem_write(self, index, value, maximum):
        """A host write of SEM, made only when no engine post to it can be granted before the write."""
        self.writes[index] = [value, 0, True]
        await self.env.sem_write(index, value, maximum)
        self.writes[index][2] = False

    # monitor

    def fail(self, message):
        self.problems += 1
        if self.problems <= 20:
            self.env.fail(f"cycle {self.env.cycle}: {message}")

    async def _run(self):
        dut, cover = self.env.dut, self.cover
        while True:
            await FallingEdge(dut.clk)
            if str(dut.rst_n.value) != "1":
                self.previous = None
                continue
            cycle = self.env.cycle
            started = int(cover.eng_cmd_start_i.value)
            values = int(cover.sem_value_i.value)
            maxima = int(cover.sem_max_i.value)
            run = int(cover.run_i.value)
            busy = int(cover.eng_busy_i.value)
            held = int(cover.eng_sem_wait_i.value)
            for engine in range(ENGINES):
                self.held_waits[engine] += held >> engine & 1
            value = [values >> 4 * s & 0xF for s in range(SEMAPHORES)]
            maximum = [maxima >> 4 * s & 0xF for s in range(SEMAPHORES)]
            if self.previous is not None:
                self._posts(*self.previous, value)

            waits = [0] * SEMAPHORES
            posters = []
            if started:
                self.last_start = cycle
                self.together[bin(started).count("1")] += 1
                commands = int(cover.eng_cmd_i.value)
                for engine in range(ENGINES):
                    if not started >> engine & 1:
                        continue
                    seen = commands >> (32 * mm.CMD_WORDS * engine) & COMMAND_MASK
                    if not run:
                        self.fail(f"{LISTS[engine]} started a command while run was clear")
                    if not self.waiting[engine]:
                        self.fail(f"{LISTS[engine]} started {mm.Command(seen)}, which was never pushed")
                        continue
                    command = self.waiting[engine].popleft()
                    if command.value != seen:
                        self.fail(f"{LISTS[engine]} started {mm.Command(seen)}, expected the next pushed "
                                  f"command {command}")
                    self.starts[engine].append((cycle, command))
                    if command.wait_en:
                        waits[command.wait_sem] += 1
                    if command.post_en:
                        posters.append(command.post_sem)
            for s in range(SEMAPHORES):
                if value[s] > maximum[s]:
                    self.fail(f"SEM[{s}] value {value[s]} above max {maximum[s]}")
                if waits[s] > value[s] and self.writes[s] is None:
                    self.fail(f"{waits[s]} waits granted on SEM[{s}] at value {value[s]}")
                self.grants[s] += waits[s]
            self.previous = (value, maximum, waits, posters)
            self.history.append([len(commands) for commands in self.waiting])
            self._watch(cycle, run, started, busy)

    def _posts(self, value, maximum, waits, posters, now):
        for s in range(SEMAPHORES):
            write = self.writes[s]
            if write is not None:
                write[1] += waits[s]
                if write[2]:
                    continue
                # the write has been answered: every post since it took effect lifted the written value
                posted = now[s] - write[0] + write[1]
                self.writes[s] = None
            else:
                posted = now[s] - value[s] + waits[s]
                if posted < 0:
                    self.fail(f"SEM[{s}] fell from {value[s]} to {now[s]} with {waits[s]} waits granted")
                    continue
                if posted > maximum[s] - value[s]:
                    self.fail(f"SEM[{s}] took {posted} posts at value {value[s]} and max {maximum[s]}")
            if posted < 0 or posted > self.owed[s]:
                self.fail(f"SEM[{s}] took {posted} posts with {self.owed[s]} posting commands outstanding")
            self.owed[s] -= posted
            self.posts[s] += posted
        for s in posters:
            self.owed[s] += 1

    def _watch(self, cycle, run, started, busy):
        for engine in range(ENGINES):
            if not busy >> engine & 1:
                self.busy_from[engine] = None
                continue
            if self.busy_from[engine] is None or started >> engine & 1:
                self.busy_from[engine] = cycle
            if cycle - self.busy_from[engine] > self.stall_limit:
                self.fail(f"{LISTS[engine]} busy {self.stall_limit} cycles without completing its command")
                raise CheckFailure(f"{LISTS[engine]} hung")
        if run and any(self.waiting) and cycle - self.last_start > self.stall_limit:
            heads = {LISTS[e]: self.waiting[e][0] for e in range(ENGINES) if self.waiting[e]}
            self.fail(f"no command started for {self.stall_limit} cycles, list heads {heads}")
            raise CheckFailure("no command started")

    def finish(self):
        """After idle: every pushed command started and every post owed was made."""
        self.task.cancel()
        for engine in range(ENGINES):
            if self.waiting[engine]:
                self.env.fail(f"{len(self.waiting[engine])} commands of {LISTS[engine]} never started")
        for s in range(SEMAPHORES):
            if self.owed[s]:
                self.env.fail(f"SEM[{s}] still owed {self.owed[s]} posts at idle")
        self.env.log.info("starts per list %s, cycles with n lists starting %s, posts %s, waits %s, cycles of "
                          "waits not granted per list %s, pushes refused %d", [len(starts) for starts in self.starts],
                          dict(sorted(self.together.items())), self.posts, self.grants, self.held_waits,
                          self.env.refusals)


async def push(env, flow, command, pool=None):
    """Pushes one command; a refusal is allowed only when QUEUE.room read 0 just before it.

    With pool (run clear) QUEUE, POOL and the reason must also follow the pool rule exactly. Returns the
    refusal reason, 0 when accepted.
    """
    engine = command.engine
    queue = await env.read(reg("QUEUE", engine))
    room = queue >> 16 & 0x7F
    # the read falls in one of the last few cycles, in each of which the count is the list's commands not yet
    # started
    counts = {seen[engine] for seen in flow.history}
    if queue & 0x7F not in counts:
        env.fail(f"QUEUE[{engine}] count {queue & 0x7F} while the list held {sorted(counts)} commands not yet "
                 "started in the last cycles")
    if pool is not None:
        for index in range(ENGINES):
            seen = queue if index == engine else await env.read(reg("QUEUE", index))
            if seen != pool.queue(index):
                env.fail(f"QUEUE[{index}] {seen:#x} with run clear, expected {pool.queue(index):#x}")
        free = await env.read(reg("POOL"))
        if free != pool.free:
            env.fail(f"POOL {free} with run clear, expected {pool.free}")
    flow.expect(command)
    reason = await env.push(command, retry=False)
    if reason != mm.REFUSE_NONE:
        flow.withdraw(command)
    if pool is not None:
        expected = pool.push(engine)
        if reason != expected:
            env.fail(f"push to {LISTS[engine]} with run clear: reason {reason}, expected {expected}")
    elif reason in (mm.REFUSE_FULL, mm.REFUSE_LIST_FULL) and room:
        env.fail(f"push to {LISTS[engine]} refused with reason {reason} although QUEUE room read {room}")
    return reason


async def push_when_room(env, flow, command, sample=None):
    while await push(env, flow, command) != mm.REFUSE_NONE:
        await ClockCycles(env.dut.clk, env.rng.choice((1, 4, 16, 60)))
        if sample is not None:
            await sample()


async def settled_lists(env, flow):
    """With run clear, the lists must hold exactly the commands not yet started, and POOL and every room must
    follow from the counts, with each non-empty list's head in its decode register. Returns that pool state."""
    await ClockCycles(env.dut.clk, SETTLE_CYCLES)
    pool = PoolModel()
    queues = [await env.read(reg("QUEUE", engine)) for engine in range(ENGINES)]
    for engine in range(ENGINES):
        count = queues[engine] & 0x7F
        pool.decode[engine] = count > 0
        pool.count[engine] = max(0, count - 1)
        if count != len(flow.waiting[engine]):
            env.fail(f"QUEUE[{engine}] count {count} with run clear, but {len(flow.waiting[engine])} pushed "
                     "commands have not started")
    for engine in range(ENGINES):
        if queues[engine] != pool.queue(engine):
            env.fail(f"QUEUE[{engine}] {queues[engine]:#x} with run clear, expected {pool.queue(engine):#x} "
                     "from the counts")
    free = await env.read(reg("POOL"))
    if free != pool.free:
        env.fail(f"POOL {free} with run clear, expected {pool.free} from the counts {[q & 0x7F for q in queues]}")
    return pool


async def fill_until_refused(env, flow, pending, pool, limit=None):
    """Pushes pending commands in order with run clear until the first refusal, which the pool rule predicts."""
    pushed = 0
    while pending and (limit is None or pushed < limit):
        reason = await push(env, flow, pending[0], pool)
        if reason != mm.REFUSE_NONE:
            return reason
        pending.popleft()
        pushed += 1
    return mm.REFUSE_NONE


async def check_drained(env, flow, last_tags, label):
    """At idle the pool is empty, every list is back to its reset reading and LAST_TAG names each list's last
    command; SEM must match the model."""
    await env.wait_idle(limit=200_000)
    free = await env.read(reg("POOL"))
    if free != POOL_ENTRIES:
        env.fail(f"{label}: POOL {free} at idle, expected {POOL_ENTRIES}")
    for engine in range(ENGINES):
        queue = await env.read(reg("QUEUE", engine))
        if queue != (POOL_ENTRIES - RESERVED * (ENGINES - 1)) << 16:
            env.fail(f"{label}: QUEUE[{engine}] {queue:#x} at idle")
        if last_tags[engine] is not None:
            value = await env.read(reg("LAST_TAG", engine))
            if value != VALID | last_tags[engine]:
                env.fail(f"{label}: LAST_TAG[{engine}] {value:#x}, expected {VALID | last_tags[engine]:#x}")
    for index in range(SEMAPHORES):
        value = await env.read(reg("SEM", index))
        expected = env.model.sem_value[index] | env.model.sem_max[index] << 8
        if value != expected:
            env.fail(f"{label}: SEM[{index}] {value:#x}, expected {expected:#x}")
    flow.finish()


def sync_model(env):
    """Runs the model as far as its semaphores and operand banks allow, so a host write meets it in step."""
    try:
        env.model.run()
    except mm.ModelHang:
        pass


# operands in the scratchpad, read by every unpack that does not load its own

async def preload_operands(env):
    a_bits = float_bits(env.np_rng, (64, 16), mm.IN_BF16, spread=4)
    b_bits = float_bits(env.np_rng, (8 * ROWS, 16), mm.IN_BF16, spread=4)
    source = env.np_rng.integers(0, 256, 0x2000, dtype=np.uint8).tobytes()
    await env.preload([(SPAD_TILES, matrix_image(a_bits, 2, 32)), (SPAD_BLOCKS, matrix_image(b_bits, 2, 32)),
                       (SPAD_SOURCE, source)])


def unpack_a(tag, tile=0, slot=0, release=1, **sync):
    return mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, release_step=release, spad_addr=SPAD_TILES + 512 * tile,
                     row_stride=32, slot_stride=512, step_stride=512, count=1, first_slot=slot, k_steps=1,
                     **head(tag, **sync))


def unpack_b(tag, block=0, slot=0, release=1, **sync):
    return mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=release, spad_addr=SPAD_BLOCKS + 32 * ROWS * block,
                     row_stride=32, slot_stride=32 * ROWS, step_stride=32 * ROWS, count=1, first_slot=slot,
                     k_steps=1, **head(tag, **sync))


def one_math(tag, block, clear, half=0, release=0, tile=0, slot=0, **sync):
    return mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, clear=int(clear), release_step=release,
                   passes=1, m_count=1, n_count=1, half=half, k_steps=1, acc_base=block, b_base=slot, a_base=tile,
                   **head(tag, **sync))


def pack_block(tag, block, spad_addr, half=1, **sync):
    return mm.pack(half=half, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_BF16, acc_base=block, m_count=1, n_count=1,
                   spad_addr=spad_addr, row_stride=32, **head(tag, **sync))


def dma_load(tag, axi_addr, spad_addr, row_bytes=64, rows=1, **sync):
    return mm.dma(dir_store=0, axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=row_bytes, rows=rows,
                  axi_stride=row_bytes, spad_stride=row_bytes, **head(tag, **sync))


def dma_store(tag, axi_addr, spad_addr, row_bytes=64, rows=1, **sync):
    return mm.dma(dir_store=1, axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=row_bytes, rows=rows,
                  axi_stride=row_bytes, spad_stride=row_bytes, **head(tag, **sync))


async def fill_half_one(env, tag=0xF0):
    """Defined blocks 0 to 7 of accumulator half 1 for the packs that run beside everything else."""
    commands = []
    for block in range(8):
        commands += [unpack_a(tag, tile=block % 4), unpack_b(tag + 1, block=block),
                     one_math(tag + 2, block, True, half=1, release=1)]
    await env.run_stream(commands)


# pool, reservation and list order

class ListTraffic:
    """Short commands for every list whose results do not depend on the order between lists.

    Loads and packs write areas of their own, stores read bytes nobody writes or wait on the post of the pack
    that wrote them, and every math step consumes the bank of one unpack A and one unpack B.
    """

    def __init__(self, env, pack_sem):
        self.env = env
        self.rng = env.rng
        self.pack_sem = pack_sem
        self.tag = 0
        self.loads = 0
        self.stores = 0
        self.packs = 0
        self.written = set()
        self.last_tag = [None] * ENGINES

    def _tag(self):
        self.tag = (self.tag + 1) & 0xFF
        return self.tag

    def _note(self, commands):
        for command in commands:
            self.last_tag[command.engine] = command.tag
        return commands

    def load(self):
        self.loads += 1
        row_bytes = 16 * self.rng.choice((1, 2, 4, 8))
        assert self.loads * 64 <= SPAD_PACKS - SPAD_LOADS
        return self._note([dma_load(self._tag(), AXI_SOURCE + 16 * self.rng.randrange(0x1000),
                                    SPAD_LOADS + 64 * (self.loads - 1), row_bytes=row_bytes)])

    def store(self):
        self.stores += 1
        return self._note([dma_store(self._tag(), AXI_OUTPUT + 64 * self.stores,
                                     SPAD_SOURCE + 16 * self.rng.randrange(0x1F0), row_bytes=32)])

    def compute(self):
        block = self.rng.randrange(8)
        clear = block not in self.written or self.rng.random() < 0.3
        self.written.add(block)
        tile, slot = self.rng.randrange(4), self.rng.randrange(8)
        return self._note([unpack_a(self._tag(), tile=self.rng.randrange(4), slot=tile),
                           unpack_b(self._tag(), block=self.rng.randrange(8), slot=slot),
                           one_math(self._tag(), block, clear, tile=tile, slot=slot, release=1)])

    def pack(self, synced=True):
        self.packs += 1
        area = SPAD_PACKS + 32 * ROWS * (self.packs - 1)
        assert area + 32 * ROWS <= SPAD_CHAIN_A[0]
        commands = [pack_block(self._tag(), self.rng.randrange(8), area, post=self.pack_sem if synced else None)]
        if synced:
            self.stores += 1
            commands.append(dma_store(self._tag(), AXI_OUTPUT + 64 * self.stores, area, row_bytes=32, rows=ROWS,
                                      wait=self.pack_sem))
        return self._note(commands)

    def program(self, count, segment=30):
        """Segments of their own mix, so that different lists fill the pool in turn."""
        commands = []
        while len(commands) < count:
            weights = [self.rng.choice((0, 1, 4)) for _ in range(4)]
            if not any(weights):
                weights[0] = 1
            end = len(commands) + segment
            while len(commands) < min(end, count):
                commands += self.rng.choices((self.load, self.store, self.compute, self.pack), weights)[0]()
        return commands


@cocotb.test()
async def pool_lists(dut):
    """Pool reservation, refusals, POOL and QUEUE, and the order of every list, with run cleared mid-program."""
    name = "pool_lists"
    case = CASES[name]
    env = make_env(dut, name)
    await env.start()
    await preload_operands(env)
    await fill_half_one(env)
    env.axi.set_stalls(env.rng, case["stalls"])
    pack_sem = 5
    await env.sem_write(pack_sem, 0, 15)
    flow = CommandFlow(env)
    traffic = ListTraffic(env, pack_sem)
    await env.write_ok(reg("CTRL"), 0)
    pool = await settled_lists(env, flow)

    # one list alone takes its 48 pool entries and its decode register
    loads = deque(command for _ in range(60) for command in traffic.load())
    reason = await fill_until_refused(env, flow, loads, pool)
    accepted = 60 - len(loads)
    env.log.info("DMA alone: %d loads accepted, then reason %d", accepted, reason)
    if reason != mm.REFUSE_LIST_FULL or accepted != POOL_ENTRIES - RESERVED * (ENGINES - 1) + 1:
        env.fail(f"DMA alone took {accepted} loads and was refused with reason {reason}, expected 49 and "
                 f"{mm.REFUSE_LIST_FULL}")

    # the other lists fill their reservations until the pool is full
    pending = deque()
    while len(pending) < 40:
        pending += traffic.compute() + traffic.pack(synced=False)
    reason = await fill_until_refused(env, flow, pending, pool)
    if reason != mm.REFUSE_FULL:
        env.fail(f"the reservations filled with reason {reason}, expected {mm.REFUSE_FULL}")
    sticky = await env.read(reg("STICKY"))
    if sticky & (env_module.STICKY_REFUSED | env_module.STICKY_ILLEGAL) != env_module.STICKY_REFUSED:
        env.fail(f"STICKY {sticky:#x} after refusals for room, expected refused and not illegal")
    pending += loads
    pending += traffic.program(case["program"])

    # rounds of running with pushes as room appears, then run clear and the lists full again
    refusals = Counter()
    for number in range(case["rounds"]):
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        for _ in range(env.rng.randint(4, 20)):
            if not pending:
                break
            await push_when_room(env, flow, pending.popleft())
        await ClockCycles(dut.clk, env.rng.randint(0, 200))
        await env.write_ok(reg("CTRL"), 0)
        pool = await settled_lists(env, flow)
        reason = await fill_until_refused(env, flow, pending, pool)
        refusals[reason] += 1
        env.log.info("round %d: lists %s, refused with reason %d, %d commands left", number,
                     [pool.count[e] + pool.decode[e] for e in range(ENGINES)], reason, len(pending))
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    while pending:
        await push_when_room(env, flow, pending.popleft())
    env.log.info("refusals with run clear after the rounds %s, %d pushes refused in all", dict(refusals),
                 env.refusals)
    await check_drained(env, flow, traffic.last_tag, name)
    await env.check(name, final=True)
    env.finish()


# semaphore values at 0, 1, max - 1 and max

async def last_tags(env):
    return [await env.read(reg("LAST_TAG", engine)) for engine in range(ENGINES)]


async def expect_completed(env, expected, label):
    """expected[engine] is the tag of the list's last completed command, or None when it must not have moved."""
    seen = await last_tags(env)
    for engine in range(ENGINES):
        want = expected[engine]
        if want is not None and seen[engine] != VALID | want:
            env.fail(f"{label}: LAST_TAG[{engine}] {seen[engine]:#x}, expected {VALID | want:#x}")
    return seen


async def expect_sem(env, index, value, maximum, label):
    seen = await env.read(reg("SEM", index))
    if seen != value | maximum << 8:
        env.fail(f"{label}: SEM[{index}] {seen:#x}, expected {value | maximum << 8:#x}")


@cocotb.test()
async def semaphore_values(dut):
    """Waits of all five lists on one semaphore at 0, 1 and 3, and engine posts at max - 1 and max."""
    name = "semaphore_values"
    env = make_env(dut, name, backpressure=0.3)
    await env.start()
    await preload_operands(env)
    await fill_half_one(env)
    flow = CommandFlow(env)
    gate = 0

    def waiting_set(base, wait):
        return [dma_load(base, AXI_SOURCE + 0x40 * base, SPAD_LOADS + 0x40 * base, wait=wait),
                unpack_a(base + 1, wait=wait), unpack_b(base + 2, wait=wait),
                one_math(base + 3, base % 8, True, release=1, wait=wait),
                pack_block(base + 4, base % 8, SPAD_PACKS + 0x400 * (base // 8), wait=wait)]

    # five waits meet the value in the cycle run is set, and are granted in list order while value lasts
    tags = [None] * ENGINES
    for number, value in enumerate((1, 3, 0)):
        await env.write_ok(reg("CTRL"), 0)
        await flow.sem_write(gate, value, 15)
        commands = waiting_set(8 * (number + 1), gate)
        for command in commands:
            await push(env, flow, command)
        before = [len(starts) for starts in flow.starts]
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await ClockCycles(dut.clk, 300)
        first = [flow.starts[e][before[e]][0] if len(flow.starts[e]) > before[e] else None for e in range(ENGINES)]
        granted = [e for e in range(ENGINES) if first[e] is not None]
        env.log.info("value %d: lists %s started, in cycles %s", value, granted, first)
        if granted != list(range(value)):
            env.fail(f"value {value}: lists {granted} started on five waits, expected {list(range(value))}")
        if len({first[e] for e in granted}) > 1:
            env.fail(f"value {value}: the granted waits started in cycles {first}, expected one cycle")
        for engine in granted:
            tags[engine] = commands[engine].tag
        await expect_completed(env, tags, f"value {value}")
        await expect_sem(env, gate, 0, 15, f"value {value}")

        # each host post from 0 releases the next list in order and no other
        for engine in range(value, ENGINES):
            await flow.host_post(gate)
            await ClockCycles(dut.clk, 300)
            if len(flow.starts[engine]) != before[engine] + 1:
                env.fail(f"value {value}: a host post from 0 did not start {LISTS[engine]}")
            later = [e for e in range(engine + 1, ENGINES) if len(flow.starts[e]) != before[e]]
            if later:
                env.fail(f"value {value}: a host post from 0 started {[LISTS[e] for e in later]} as well")
            tags[engine] = commands[engine].tag
            await expect_completed(env, tags, f"value {value}, post {engine}")
            await expect_sem(env, gate, 0, 15, f"value {value}, post {engine}")
        await env.wait_idle()

    # engine posts: one fits below max, the rest are held until room appears
    sem, top = 1, 3
    await env.write_ok(reg("CTRL"), 0)
    await flow.sem_write(sem, top - 1, top)
    posters = [dma_load(0x60, AXI_SOURCE + 0x1000, SPAD_LOADS + 0x1000, post=sem),
               unpack_a(0x61, post=sem), unpack_b(0x62, post=sem), None,
               pack_block(0x64, 3, SPAD_PACKS + 0x2000, post=sem)]
    for command in posters:
        if command is not None:
            await push(env, flow, command)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await ClockCycles(dut.clk, 400)
    seen = await last_tags(env)
    held = [e for e in range(ENGINES) if posters[e] is not None and seen[e] != VALID | posters[e].tag]
    env.log.info("posts at max - 1: lists %s held", [LISTS[e] for e in held])
    if len(held) != 3:
        env.fail(f"posts at max - 1: {len(held)} of four posting lists held, expected 3")
    await expect_sem(env, sem, top, top, "posts at max - 1")
    for engine in range(ENGINES):
        if posters[engine] is not None:
            tags[engine] = posters[engine].tag if engine not in held else tags[engine]
    sync_model(env)

    # a write that leaves room for one grants the first held post in list order
    await flow.sem_write(sem, top - 1, top)
    await ClockCycles(dut.clk, 20)
    tags[held[0]] = posters[held[0]].tag
    await expect_completed(env, tags, "write with room for one")
    await expect_sem(env, sem, top, top, "write with room for one")
    env.log.info("write with room for one: %s posted", LISTS[held[0]])

    # a wait at max makes room for the next held post one cycle later
    for number, engine in enumerate(held[1:] + [None]):
        release = int(engine is None)
        math = one_math(0x70 + number, 4 + number, True, release=release, wait=sem)
        math_before = len(flow.starts[mm.ENG_MATH])
        await push(env, flow, math)
        await ClockCycles(dut.clk, 200)
        if len(flow.starts[mm.ENG_MATH]) != math_before + 1:
            env.fail(f"a math command waiting on SEM[{sem}] at max did not start")
        tags[mm.ENG_MATH] = math.tag
        if engine is not None:
            tags[engine] = posters[engine].tag
        await expect_completed(env, tags, f"wait at max, consumer {number}")
        await expect_sem(env, sem, top if engine is not None else top - 1, top, f"wait at max, consumer {number}")

    # host posts from max - 1: one fits, the next is refused
    await flow.host_post(sem)
    await flow.host_post(sem, refused=True)
    await expect_sem(env, sem, top, top, "host posts from max - 1")
    await check_drained(env, flow, tags, name)
    await env.check(name, final=True)
    env.finish()


# one-instruction math commands every cycle beside the other lists

async def load_bank(env, tag=0xE0):
    await env.run_stream([unpack_a(tag + e, tile=e, slot=e, release=int(e == 3)) for e in range(4)]
                         + [unpack_b(tag + 4 + e, block=e, slot=e, release=int(e == 7)) for e in range(8)])


@cocotb.test()
async def math_every_cycle(dut):
    """One-instruction MATH commands with waits and posts, started every cycle beside the four other lists."""
    name = "math_every_cycle"
    case = CASES[name]
    env = make_env(dut, name)
    await env.start()
    await preload_operands(env)
    await fill_half_one(env)
    # fill_half_one releases an even number of steps, so load_bank fills the bank math reads next
    await load_bank(env)
    env.axi.set_stalls(env.rng, case["stalls"])
    rate_sem, chain_sem = 2, 4
    await env.sem_write(rate_sem, 15, 15)
    await env.sem_write(chain_sem, 0, 15)
    flow = CommandFlow(env)
    await env.write_ok(reg("CTRL"), 0)

    # the other lists first, each past its reservation, then math with most of the pool
    rng = env.rng
    tags = [None] * ENGINES
    commands = []
    chained = 0
    for index in range(12):
        if index % 4 == 3:
            commands.append(dma_store(0x20 + index, AXI_OUTPUT + 0x100 * index, SPAD_SOURCE + 0x40 * index))
            continue
        wait = chain_sem if index % 3 == 2 else None
        chained += wait is not None
        commands.append(dma_load(0x20 + index, AXI_SOURCE + 0x40 * index, SPAD_LOADS + 0x40 * index, wait=wait))
    # the unpackers write the other bank without releasing it, so math's bank stays valid
    for index in range(6):
        commands.append(unpack_a(0x40 + index, tile=index % 4, slot=index % 4, release=0))
        commands.append(unpack_b(0x50 + index, block=index, slot=index, release=0))
        commands.append(pack_block(0x60 + index, index, SPAD_PACKS + 0x400 * index))
    written = set()
    posts = 0
    for index in range(case["math"]):
        block = rng.randrange(12)
        sync = {}
        if index % 2 == 0:
            sync = dict(wait=rate_sem, post=rate_sem)
        elif posts < chained:
            sync = dict(post=chain_sem)
            posts += 1
        commands.append(one_math(0x80 + index, block, block not in written, tile=rng.randrange(4),
                                 slot=rng.randrange(8), **sync))
        written.add(block)
    assert posts == chained
    for command in commands:
        if await push(env, flow, command) != mm.REFUSE_NONE:
            env.fail(f"{command} refused with the lists below the pool size")
        tags[command.engine] = command.tag

    await env.write_ok(reg("PERF_CLEAR"), 1)
    trace = IssueTrace(env)
    first_run = env.cycle
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    perf = await env.perf()
    count = case["math"]
    span = trace.cycles[-1] - trace.cycles[0] + 1 if trace.cycles else 0
    env.log.info("%d instructions over %d cycles, perf %s", count, span, dict(zip(env_module.PERF_NAMES, perf)))
    if perf[env_module.PERF_ISSUED] != count or len(trace.cycles) != count:
        env.fail(f"PERF issued {perf[env_module.PERF_ISSUED]}, {len(trace.cycles)} issues seen, expected {count}")
    if span != count:
        env.fail(f"{count} one-instruction MATH commands took {span} cycles from the first issue to the last")
    for index, label in ((env_module.PERF_STALL_BANK, "bank wait"), (env_module.PERF_STALL_SEM, "semaphore wait"),
                         (env_module.PERF_STALL_HAZARD, "hazard")):
        if perf[index]:
            env.fail(f"PERF {label} counted {perf[index]} cycles, expected 0")
    empty = 1 + MATH_LATENCY
    if perf[env_module.PERF_EMPTY] != empty or perf[env_module.PERF_MATH_ACTIVE] != count + empty:
        env.fail(f"PERF empty {perf[env_module.PERF_EMPTY]} and math active {perf[env_module.PERF_MATH_ACTIVE]}, "
                 f"expected {empty} and {count + empty}")

    # in the cycle run is set every list whose head does not wait starts
    opening = [flow.starts[e][0][0] for e in range(ENGINES) if flow.starts[e]]
    if len(opening) != ENGINES or len(set(opening)) != 1 or not first_run < opening[0] <= env.cycle:
        env.fail(f"the first starts of the five lists came in cycles {opening}, expected one cycle")
    math_starts = flow.start_cycles(mm.ENG_MATH)
    gaps = Counter(b - a for a, b in zip(math_starts, math_starts[1:]))
    env.log.info("math start gaps %s, cycles with n lists starting %s", dict(gaps), dict(flow.together))
    if sum(n for k, n in flow.together.items() if k >= 2) < 8:
        env.fail(f"only {dict(flow.together)} cycles with several lists starting")

    # a stream that stalls on its operand bank in the middle, until unpacks that wait on its posts refill it
    await env.wait_idle()
    stall_a, stall_b = 3, 6
    stall_at, count = case["stall_at"], case["stream"]
    await flow.sem_write(stall_a, 0, 15)
    await flow.sem_write(stall_b, 0, 15)
    await env.write_ok(reg("CTRL"), 0)
    commands = []
    for index in range(count):
        block = rng.randrange(12)
        release = index == stall_at
        post = stall_a if release else stall_b if index == stall_at - 1 else None
        # phase one left B slots 6 and 7 of the other bank unwritten
        commands.append(one_math(0xC0 + index, block, block not in written, tile=rng.randrange(4),
                                 slot=rng.randrange(6 if index > stall_at else 8), release=int(release), post=post))
        written.add(block)
    commands += [unpack_a(0xB0, tile=1, slot=1, wait=stall_a), unpack_b(0xB1, block=2, slot=2, wait=stall_b)]
    for command in commands:
        if await push(env, flow, command) != mm.REFUSE_NONE:
            env.fail(f"{command} refused with the lists below the pool size")
        tags[command.engine] = command.tag
    await env.write_ok(reg("PERF_CLEAR"), 1)
    trace = IssueTrace(env)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle(poll=8)
    perf = await env.perf()
    span = trace.cycles[-1] - trace.cycles[0] + 1 if trace.cycles else 0
    bank = perf[env_module.PERF_STALL_BANK]
    env.log.info("stream with a bank stall: %d instructions over %d cycles, issue gaps %s, perf %s", count, span,
                 dict(Counter(trace.gaps())), dict(zip(env_module.PERF_NAMES, perf)))
    if perf[env_module.PERF_ISSUED] != count or len(trace.cycles) != count:
        env.fail(f"stall: PERF issued {perf[env_module.PERF_ISSUED]}, {len(trace.cycles)} issues, expected {count}")
    if not bank:
        env.fail("stall: no bank wait was counted")
    # every cycle without an issue between the first and the last is the bank wait, before it and after it alike
    if span != count + bank:
        env.fail(f"stall: {count} instructions took {span} cycles with {bank} bank wait cycles")
    for index, label in ((env_module.PERF_STALL_SEM, "semaphore wait"), (env_module.PERF_STALL_HAZARD, "hazard")):
        if perf[index]:
            env.fail(f"stall: PERF {label} counted {perf[index]} cycles, expected 0")
    if perf[env_module.PERF_EMPTY] != empty or perf[env_module.PERF_MATH_ACTIVE] != count + bank + empty:
        env.fail(f"stall: PERF empty {perf[env_module.PERF_EMPTY]} and math active "
                 f"{perf[env_module.PERF_MATH_ACTIVE]}, expected {empty} and {count + bank + empty}")
    await check_drained(env, flow, tags, name)
    await env.check(name, final=True)
    env.finish()


# producer and consumer chains through semaphores

SEM_FREE_A, SEM_FULL_A, SEM_FREE_B, SEM_FULL_B, SEM_MATH_DONE, SEM_PACK_DONE, SEM_FREE_C, SEM_HOST = range(8)
ACC_OF_OPERAND = {mm.OPND_EXP8: (mm.ACC_FP32, mm.ACC_BF16), mm.OPND_FP16: (mm.ACC_FP32, mm.ACC_FP16),
                  mm.OPND_INT8: (mm.ACC_INT32,)}
CHAIN_FORMATS = (mm.IN_BF16, mm.IN_FP16, mm.IN_FP32, mm.IN_INT8)


class ChainProgram:
    """Jobs of DMA loads, unpacks, math, pack and a DMA store, each step waiting on the post of the one before.

    Loads fill one of buffers scratchpad buffers each for A and B, the unpackers free them, math waits for an
    accumulator half that its store has drained, pack waits for math and the store for pack. Math of a job
    is split into one command per K step, so short jobs issue one-instruction commands. Background loads and
    stores on the banks of the buffers slow the DMA and the unpackers, and some loads wait on host posts.
    """

    def __init__(self, env, jobs, buffers, banked, host_posts):
        self.env = env
        self.rng = env.rng
        self.buffers = buffers
        self.banked = banked
        self.tag = 0
        self.commands = []
        self.last_tag = [None] * ENGINES
        self.host_posts = 0
        self.background = 0
        self.axi_next = AXI_CHAIN_IN
        self.jobs = [self._job(index) for index in range(jobs)]
        for position, job in enumerate(self.jobs):
            self._compute(job)
            if position:
                self._drain(self.jobs[position - 1])
            for _ in range(self.rng.randint(0, 2)):
                self._background(host_posts)
        self._drain(self.jobs[-1])

    def _head(self, wait=None, post=None):
        self.tag = (self.tag + 1) & 0xFF
        return head(self.tag, wait=wait, post=post, irq=int(self.rng.random() < 0.2))

    def _add(self, command):
        self.commands.append(command)
        self.last_tag[command.engine] = command.tag

    def _job(self, index):
        rng = self.rng
        in_fmt = rng.choice(CHAIN_FORMATS)
        opnd_fmt = OPND_OF_INPUT[in_fmt]
        acc_fmt = rng.choice(ACC_OF_OPERAND[opnd_fmt])
        small = rng.random() < 0.5
        job = dict(index=index, in_fmt=in_fmt, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt,
                   out_fmt=rng.choice([f for f in mm.PACK_PAIRS[acc_fmt] if f != mm.OUT_INT8]),
                   m_blocks=1 if small else rng.randint(1, 3), n_tiles=1 if small else rng.randint(1, 2),
                   k_steps=rng.randint(1, 3), passes=1 if opnd_fmt == mm.OPND_INT8 else rng.randint(1, 2),
                   half=index % 2, acc_base=rng.randrange(24), width=mm.IN_BYTES[in_fmt])
        width = job["width"]
        k = 16 * job["k_steps"]
        job["a_bits"] = float_bits(self.env.np_rng, (k, 16 * job["n_tiles"]), in_fmt, spread=4)
        job["b_bits"] = float_bits(self.env.np_rng, (ROWS * job["m_blocks"], k), in_fmt, spread=4)
        # a row stride of 512 bytes puts every row in the same banks, so the unpackers meet the DMA there
        job["a_stride"] = 512 if self.banked and rng.random() < 0.5 else align(16 * job["n_tiles"] * width)
        job["b_stride"] = 512 if self.banked and rng.random() < 0.5 else align(k * width)
        a_image = matrix_image(job["a_bits"], width, job["a_stride"])
        b_image = matrix_image(job["b_bits"], width, job["b_stride"])
        job["a_axi"], job["b_axi"] = self._stage(a_image), self._stage(b_image)
        job["a_bytes"], job["b_bytes"] = len(a_image), len(b_image)
        out_width = mm.OUT_BYTES[job["out_fmt"]]
        job["c_stride"] = align(16 * job["n_tiles"] * out_width)
        job["c_axi"] = AXI_OUTPUT + 0x2000 * index
        return job

    def _stage(self, image):
        address = self.axi_next
        self.env.stage_axi(address, image)
        self.axi_next = align(address + len(image), 64)
        assert self.axi_next <= env_module.AXI_SPAD_DUMP
        return address

    def _compute(self, job):
        buffer = job["index"] % self.buffers
        width, steps = job["width"], job["k_steps"]
        a_spad, b_spad = SPAD_CHAIN_A[buffer], SPAD_CHAIN_B[buffer]
        self._add(mm.dma(dir_store=0, axi_addr=job["a_axi"], spad_addr=a_spad, row_bytes=job["a_stride"],
                         rows=16 * steps, axi_stride=job["a_stride"], spad_stride=job["a_stride"],
                         **self._head(SEM_FREE_A, SEM_FULL_A)))
        self._add(mm.dma(dir_store=0, axi_addr=job["b_axi"], spad_addr=b_spad, row_bytes=job["b_stride"],
                         rows=ROWS * job["m_blocks"], axi_stride=job["b_stride"], spad_stride=job["b_stride"],
                         **self._head(SEM_FREE_B, SEM_FULL_B)))
        self._add(mm.unpack(unit_b=0, in_fmt=job["in_fmt"], release_step=1, spad_addr=a_spad,
                            row_stride=job["a_stride"], slot_stride=16 * width, step_stride=16 * job["a_stride"],
                            count=job["n_tiles"], first_slot=0, k_steps=steps, **self._head(SEM_FULL_A, SEM_FREE_A)))
        self._add(mm.unpack(unit_b=1, in_fmt=job["in_fmt"], release_step=1, spad_addr=b_spad,
                            row_stride=job["b_stride"], slot_stride=ROWS * job["b_stride"], step_stride=16 * width,
                            count=job["m_blocks"], first_slot=0, k_steps=steps, **self._head(SEM_FULL_B, SEM_FREE_B)))
        for step in range(steps):
            first, last = step == 0, step == steps - 1
            self._add(mm.math(op=mm.MATMUL, opnd_fmt=job["opnd_fmt"], acc_fmt=job["acc_fmt"], clear=int(first),
                              release_step=1, passes=job["passes"], m_count=job["m_blocks"], n_count=job["n_tiles"],
                              half=job["half"], k_steps=1, acc_base=job["acc_base"], m_stride=job["n_tiles"],
                              n_stride=1, b_base=0, b_stride=1, a_base=0, a_stride=1,
                              **self._head(SEM_FREE_C if first else None, SEM_MATH_DONE if last else None)))
        self._add(mm.pack(half=job["half"], slot_fmt=job["acc_fmt"], out_fmt=job["out_fmt"],
                          acc_base=job["acc_base"], m_count=job["m_blocks"], n_count=job["n_tiles"],
                          m_stride=job["n_tiles"], n_stride=1, spad_addr=SPAD_CHAIN_C[job["index"] % 2],
                          row_stride=job["c_stride"], scale_addr=SPAD_INT8_SCALES,
                          **self._head(SEM_MATH_DONE, SEM_PACK_DONE)))

    def _drain(self, job):
        row_bytes = 16 * job["n_tiles"] * mm.OUT_BYTES[job["out_fmt"]]
        self._add(mm.dma(dir_store=1, axi_addr=job["c_axi"], spad_addr=SPAD_CHAIN_C[job["index"] % 2],
                         row_bytes=row_bytes, rows=ROWS * job["m_blocks"], axi_stride=row_bytes,
                         spad_stride=job["c_stride"], **self._head(SEM_PACK_DONE, SEM_FREE_C)))

    def _background(self, host_posts):
        slot = self.background
        self.background += 1
        assert slot < 64
        gate = SEM_HOST if self.host_posts < host_posts and self.rng.random() < 0.5 else None
        self.host_posts += gate is not None
        # 512-byte strides keep these rows in the banks of the buffers
        self._add(mm.dma(dir_store=0, axi_addr=AXI_SOURCE + 0x200 * self.rng.randrange(64),
                         spad_addr=SPAD_BACKGROUND + 0x20 * (slot % 16) + 0x2000 * (slot // 16), row_bytes=32,
                         rows=self.rng.randint(2, 12), axi_stride=32, spad_stride=512, **self._head(gate)))
        self._add(mm.dma(dir_store=1, axi_addr=AXI_OUTPUT + 0x40000 + 0x1000 * slot,
                         spad_addr=SPAD_SOURCE + 16 * self.rng.randrange(0x100), row_bytes=32,
                         rows=self.rng.randint(2, 8), axi_stride=64, spad_stride=512 if self.banked else 32,
                         **self._head()))


async def chain_run(env, name, jobs, buffers, maxima, stalls, banked=True, host_posts=6, pauses_every=24):
    """Pushes a chain program far ahead of the engines, up to the first refusal with run clear and then as room
    appears, with run cleared now and then, and checks it against the model and the flow rules."""
    dut = env.dut
    rng = env.rng
    await env.start()
    await env.preload([(SPAD_SOURCE, env.np_rng.integers(0, 256, 0x2000, dtype=np.uint8).tobytes())])
    program = ChainProgram(env, jobs, buffers, banked, host_posts)
    env.log.info("%s: %d commands, %d jobs, %d buffers, semaphore maxima %s, AXI stalls %s", name,
                 len(program.commands), jobs, buffers, maxima, stalls)
    for job in program.jobs:
        env.log.info("job %d: in %d acc %d out %d, %d x %d blocks, %d steps, %d passes, strides %d %d", job["index"],
                     job["in_fmt"], job["acc_fmt"], job["out_fmt"], job["m_blocks"], job["n_tiles"], job["k_steps"],
                     job["passes"], job["a_stride"], job["b_stride"])
    initial = {SEM_FREE_A: buffers, SEM_FREE_B: buffers, SEM_FREE_C: 2}
    flow = CommandFlow(env)
    for index in range(SEMAPHORES):
        value = initial.get(index, 0)
        await flow.sem_write(index, value, max(value, maxima[index]))
    env.axi.set_stalls(env.rng, stalls)

    await env.write_ok(reg("CTRL"), 0)
    pending = deque(program.commands)
    pool = await settled_lists(env, flow)
    reason = await fill_until_refused(env, flow, pending, pool)
    env.log.info("%s: %d commands queued with run clear, then reason %d", name, len(program.commands) - len(pending),
                 reason)
    if reason == mm.REFUSE_NONE:
        env.fail("the whole program fitted the pool with run clear")

    posted = 0

    async def host_gate(probability):
        nonlocal posted
        if posted < program.host_posts and rng.random() < probability:
            await flow.host_post(SEM_HOST)
            posted += 1

    await env.write_ok(reg("CTRL"), CTRL_RUN)
    number = 0
    while pending:
        await push_when_room(env, flow, pending.popleft(), sample=lambda: host_gate(0.2))
        number += 1
        await host_gate(0.05)
        if number % pauses_every == 0:
            await env.write_ok(reg("CTRL"), 0)
            pool = await settled_lists(env, flow)
            reason = await fill_until_refused(env, flow, pending, pool, limit=rng.randint(1, 30))
            await env.write_ok(reg("CTRL"), CTRL_RUN)
    while posted < program.host_posts:
        await ClockCycles(dut.clk, rng.randint(1, 200))
        await host_gate(1.0)
    await check_drained(env, flow, program.last_tag, name)
    if flow.posts[SEM_HOST] != program.host_posts:
        env.fail(f"SEM[{SEM_HOST}] took {flow.posts[SEM_HOST]} posts, the host made {program.host_posts}")
    # every granule the program wrote and every accumulator block are compared, the preloaded bytes only
    # through the stores that read them
    await env.check(name)
    env.finish()


@cocotb.test()
async def chain_full_queues(dut):
    """Double-buffered producer and consumer chains with the lists pushed up to full under AXI stalls."""
    name = "chain_full_queues"
    case = CASES[name]
    env = make_env(dut, name)
    await chain_run(env, name, case["jobs"], case["buffers"], case["maxima"], case["stalls"])


async def random_mix(dut, name):
    case = CASES[name]
    env = make_env(dut, name)
    rng = env.rng
    buffers = rng.choice((1, 2))
    maxima = [rng.choice((1, 2, 3, 14, 15)) for _ in range(SEMAPHORES - 1)] + [15]
    stalls = [rng.choice((0.0, 0.2, 0.5, 0.8)) for _ in range(5)]
    await chain_run(env, name, case["jobs"], buffers, maxima, stalls, banked=rng.random() < 0.7,
                    host_posts=rng.randint(0, 10), pauses_every=rng.choice((12, 24, 1000)))


@cocotb.test()
async def random_mix_0(dut):
    """Random chain programs, semaphore maxima and AXI stalls, shard 0."""
    await random_mix(dut, "random_mix_0")


@cocotb.test()
async def random_mix_1(dut):
    """Random chain programs, semaphore maxima and AXI stalls, shard 1."""
    await random_mix(dut, "random_mix_1")


# pytest entry points, on the build of test_top

def run_flow(testcase):
    run_top_level("test_cmd_flow", testcase, CASES[testcase]["seed"], ROWS)


def test_pool_lists():
    run_flow("pool_lists")


def test_semaphore_values():
    run_flow("semaphore_values")


def test_math_every_cycle():
    run_flow("math_every_cycle")


def test_chain_full_queues():
    run_flow("chain_full_queues")


def test_random_mix_0():
    run_flow("random_mix_0")


def test_random_mix_1():
    run_flow("random_mix_1")

"""Cycle-level bench for mxu_cmd: drives the push, host and engine ports and checks every cycle
against a model of the queue and semaphore rules."""

import random
import sys
from collections import deque
from pathlib import Path

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from model import mxu_model as mm  # noqa: E402

from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import ReadOnly, RisingEdge  # noqa: E402

P = mm.P
ENGINES = 5
ENG_DMA, ENG_UNPACK_A, ENG_UNPACK_B, ENG_MATH, ENG_PACK = range(ENGINES)
SEM_COUNT = P["SEM_COUNT"]
SEM_W = P["SEM_W"]
SEM_MAX_RESET = (1 << SEM_W) - 1
CMD_W = P["CMD_W"]
POOL_ENTRIES = P["CMD_DEPTH"]
COUNT_W = P["CMD_COUNT_W"]
RESERVED = 4
DONE_LAYOUT = mm.PKG.layout("done_t")
DONE_W = mm.PKG.widths["done_t"]
SEM_REQ_LAYOUT = mm.PKG.layout("sem_host_req_t")
SEM_OP_WRITE, SEM_OP_POST = P["SEM_OP_WRITE"], P["SEM_OP_POST"]
REFUSE_NONE, REFUSE_FULL, REFUSE_LIST_FULL = mm.REFUSE_NONE, mm.REFUSE_FULL, mm.REFUSE_LIST_FULL
REASON_NAMES = {getattr(mm, name): name for name in dir(mm) if name.startswith("REFUSE_")}

# a prefetch that leaves a queued command out of the decode register this long is a failure
PREFETCH_BOUND = 6
CLOCK_NS = 10


def pack_fields(layout, **values):
    word = 0
    for name, value in values.items():
        lsb, width = layout[name]
        assert 0 <= value < (1 << width), f"{name}={value}"
        word |= value << lsb
    return word


def field(layout, word, name):
    lsb, width = layout[name]
    return (word >> lsb) & ((1 << width) - 1)


def split(word, count, width):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def join(values, width):
    return sum(value << (width * i) for i, value in enumerate(values))


def done_word(tag, post_en=0, post_sem=0, irq=0, error=0):
    return pack_fields(DONE_LAYOUT, tag=tag, post_en=post_en, post_sem=post_sem, irq=irq, error=error)


def done_of(command):
    """The done_t an engine reports for a command: head fields copied."""
    return done_word(command.tag, command.post_en, command.post_sem, command.irq)


def push_reason(command, rows):
    """The push check's reason by the model's rules."""
    return mm.validate(command, rows)


def legal_command(engine, **head):
    """A small legal command for one list; head fields (tag, waits, posts, irq) as given."""
    if engine == ENG_DMA:
        return mm.dma(rows=2, row_bytes=64, axi_addr=0x1000, spad_addr=0x200, axi_stride=0x100,
                      spad_stride=0x40, **head)
    if engine in (ENG_UNPACK_A, ENG_UNPACK_B):
        return mm.unpack(unit_b=int(engine == ENG_UNPACK_B), in_fmt=mm.IN_BF16, count=1, k_steps=1,
                         spad_addr=0x400, row_stride=0x20, slot_stride=0x200, step_stride=0x400, **head)
    if engine == ENG_MATH:
        return mm.math(op=mm.MATMUL, opnd_fmt=mm.OPND_EXP8, acc_fmt=mm.ACC_FP32, passes=1, m_count=1,
                       n_count=1, k_steps=1, **head)
    return mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, spad_addr=0x800,
                   row_stride=0x40, **head)


class SemModel:
    """The semaphore rules, one cycle at a time."""

    def __init__(self):
        self.value = [0] * SEM_COUNT
        self.max = [SEM_MAX_RESET] * SEM_COUNT

    def step(self, waits, posts, host):
        """waits, posts: {engine: semaphore} requested this cycle; host: None, ("write", idx, value,
        max) or ("post", idx). Returns (granted waits, granted posts, host granted or None)."""
        start = list(self.value)
        room = [m - v for v, m in zip(self.value, self.max)]
        waitable = list(self.value)
        host_ok = None
        if host is not None and host[0] == "write":
            _, idx, value, maximum = host
            host_ok = value <= maximum
            if host_ok:
                start[idx] = value
                room[idx] = maximum - value
                waitable[idx] = 0
                self.max[idx] = maximum
        taken = [0] * SEM_COUNT
        added = [0] * SEM_COUNT
        wait_gnt = set()
        post_gnt = set()
        for engine in range(ENGINES):
            if engine in waits and waitable[waits[engine]] > 0:
                waitable[waits[engine]] -= 1
                taken[waits[engine]] += 1
                wait_gnt.add(engine)
            if engine in posts and room[posts[engine]] > 0:
                room[posts[engine]] -= 1
                added[posts[engine]] += 1
                post_gnt.add(engine)
        if host is not None and host[0] == "post":
            idx = host[1]
            host_ok = room[idx] > 0
            added[idx] += int(host_ok)
        self.value = [s + a - t for s, a, t in zip(start, added, taken)]
        for value, maximum in zip(self.value, self.max):
            assert 0 <= value <= maximum, "model left its own range"
        return wait_gnt, post_gnt, host_ok


def expected_room(counts, dec_valid):
    """Pool free count and per-list room from the lists' pool entries."""
    pool = [count - valid for count, valid in zip(counts, dec_valid)]
    free = POOL_ENTRIES - sum(pool)
    reserve = [max(0, RESERVED - entries) for entries in pool]
    room = [max(0, free - (sum(reserve) - reserve[lst])) for lst in range(ENGINES)]
    return free, room


class CmdBench:
    def __init__(self, dut, rows=8):
        self.dut = dut
        self.rows = rows
        self.clock_started = False
        self.clear()

    def clear(self):
        self.sem = SemModel()
        self.lists = [deque() for _ in range(ENGINES)]
        self.run = 0
        self.ready = [0] * ENGINES
        self.done = [None] * ENGINES
        self.host = None
        self.push_cmd = None
        self.push_word = 0
        self.push_flight = None
        self.host_flight = None
        self.cycle = 0
        self.started = {}
        self.done_taken = set()
        self.start_log = []
        self.done_log = []
        self.answers = []
        self.host_answers = []
        self.waiting_since = [None] * ENGINES

    async def reset(self):
        dut = self.dut
        if not self.clock_started:
            Clock(dut.clk_i, CLOCK_NS, unit="ns").start()
            self.clock_started = True
        self.clear()
        dut.rst_ni.value = 0
        self.drive()
        for _ in range(3):
            await RisingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await RisingEdge(dut.clk_i)

    # stimulus

    def drive(self):
        dut = self.dut
        dut.run_i.value = self.run
        dut.eng_cmd_ready_i.value = join(self.ready, 1)
        dut.eng_done_valid_i.value = join([int(d is not None) for d in self.done], 1)
        dut.eng_done_i.value = join([d or 0 for d in self.done], DONE_W)
        if self.push_cmd is not None:
            self.push_word = self.push_cmd.value
        dut.push_valid_i.value = int(self.push_cmd is not None)
        dut.push_cmd_i.value = self.push_word
        if self.host is None:
            dut.sem_req_valid_i.value = 0
        else:
            dut.sem_req_valid_i.value = 1
            if self.host[0] == "write":
                _, idx, value, maximum = self.host
                word = pack_fields(SEM_REQ_LAYOUT, op=SEM_OP_WRITE, idx=idx, value=value, max=maximum)
            else:
                word = pack_fields(SEM_REQ_LAYOUT, op=SEM_OP_POST, idx=self.host[1], value=0, max=0)
            dut.sem_req_i.value = word

    async def step(self):
        """One clock cycle: drive, check at the end of the cycle, advance."""
        assert self.push_cmd is None or self.push_flight is None, "one push at a time"
        assert self.host is None or self.host_flight is None, "one host request at a time"
        self.drive()
        await ReadOnly()
        self.check()
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def push(self, command):
        """Pushes one command and returns the reason of the answer."""
        self.push_cmd = command
        count = len(self.answers)
        for _ in range(8):
            await self.step()
            if len(self.answers) > count:
                return self.answers[-1][1]
        raise AssertionError("push not answered")

    async def host_request(self, request):
        self.host = request
        count = len(self.host_answers)
        for _ in range(3):
            await self.step()
            if len(self.host_answers) > count:
                return self.host_answers[-1]
        raise AssertionError("semaphore request not answered")

    async def sem_write(self, idx, value, maximum):
        return await self.host_request(("write", idx, value, maximum))

    async def sem_post(self, idx):
        return await self.host_request(("post", idx))

    # checks

    def read(self, name):
        value = getattr(self.dut, name).value
        assert value.is_resolvable, f"cycle {self.cycle}: {name} is {value}"
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def check(self):
        cyc = self.cycle
        sem_value = split(self.read("sem_value_o"), SEM_COUNT, SEM_W)
        sem_max = split(self.read("sem_max_o"), SEM_COUNT, SEM_W)
        dec_valid = split(self.read("eng_cmd_valid_o"), ENGINES, 1)
        starts = split(self.read("eng_cmd_start_o"), ENGINES, 1)
        sem_wait = split(self.read("eng_sem_wait_o"), ENGINES, 1)
        done_ready = split(self.read("eng_done_ready_o"), ENGINES, 1)
        done_valid_out = split(self.read("done_valid_o"), ENGINES, 1)
        done_out = split(self.read("done_o"), ENGINES, DONE_W)
        counts = split(self.read("queue_count_o"), ENGINES, COUNT_W)
        rooms = split(self.read("queue_room_o"), ENGINES, COUNT_W)
        free = self.read("pool_free_o")
        empty = self.read("queues_empty_o")
        commands = split(self.read("eng_cmd_o"), ENGINES, CMD_W)

        # semaphores hold the model's values and never leave 0..max
        for s in range(SEM_COUNT):
            assert sem_value[s] <= sem_max[s], (
                f"cycle {cyc}: semaphore {s} at {sem_value[s]} above max {sem_max[s]}")
        assert sem_value == self.sem.value, (
            f"cycle {cyc}: semaphore values {sem_value}, model {self.sem.value}")
        assert sem_max == self.sem.max, f"cycle {cyc}: semaphore maxima {sem_max}, model {self.sem.max}"

        # host answer one cycle after its request
        ack, refused = self.read("sem_ack_o"), self.read("sem_refused_o")
        if self.host_flight is not None:
            expected = self.host_flight
            assert (ack, refused) == (int(expected), int(not expected)), (
                f"cycle {cyc}: host request answered ack={ack} refused={refused}, model grants={expected}")
            self.host_answers.append(expected)
            self.host_flight = None
        else:
            assert ack == 0 and refused == 0, f"cycle {cyc}: semaphore answer without a request"

        # queue counts, pool free count and room
        model_counts = [len(q) for q in self.lists]
        assert counts == model_counts, f"cycle {cyc}: queue counts {counts}, model {model_counts}"
        model_free, model_room = expected_room(model_counts, dec_valid)
        assert free == model_free, f"cycle {cyc}: pool free {free}, model {model_free}"
        assert rooms == model_room, f"cycle {cyc}: rooms {rooms}, model {model_room} (counts {counts})"
        assert empty == int(sum(model_counts) == 0), f"cycle {cyc}: queues_empty {empty}"

        # decode registers hold the list heads in push order, refilled within a bound
        for e in range(ENGINES):
            if dec_valid[e]:
                assert self.lists[e], f"cycle {cyc}: engine {e} decode register valid with an empty list"
                assert commands[e] == self.lists[e][0].value, (
                    f"cycle {cyc}: engine {e} decodes {mm.Command(commands[e])}, expected {self.lists[e][0]}")
                self.waiting_since[e] = None
            elif self.lists[e]:
                if self.waiting_since[e] is None:
                    self.waiting_since[e] = cyc
                assert cyc - self.waiting_since[e] < PREFETCH_BOUND, (
                    f"cycle {cyc}: engine {e} has {len(self.lists[e])} queued and an empty decode register")
            else:
                self.waiting_since[e] = None

        # requests of the cycle
        waits = {}
        can_start = [0] * ENGINES
        for e in range(ENGINES):
            can_start[e] = dec_valid[e] and self.ready[e] and self.run
            if can_start[e]:
                head = self.lists[e][0]
                if head.wait_en:
                    waits[e] = head.wait_sem
        posts = {e: field(DONE_LAYOUT, d, "post_sem") for e, d in enumerate(self.done)
                 if d is not None and field(DONE_LAYOUT, d, "post_en")}
        wait_gnt, post_gnt, host_ok = self.sem.step(waits, posts, self.host)

        # starts and stalls
        for e in range(ENGINES):
            expected_start = int(can_start[e] and (e not in waits or e in wait_gnt))
            assert starts[e] == expected_start, (
                f"cycle {cyc}: engine {e} start {starts[e]}, model {expected_start} "
                f"(valid {dec_valid[e]}, ready {self.ready[e]}, run {self.run}, waits {waits}, "
                f"granted {wait_gnt})")
            expected_wait = int(e in waits and e not in wait_gnt)
            assert sem_wait[e] == expected_wait, (
                f"cycle {cyc}: engine {e} sem_wait {sem_wait[e]}, model {expected_wait}")

        # completions: a done with a post is taken only with its post granted
        self.done_taken = set()
        for e in range(ENGINES):
            if self.done[e] is None:
                assert done_valid_out[e] == 0, f"cycle {cyc}: engine {e} completion reported without a done"
                continue
            expected_ready = int(e not in posts or e in post_gnt)
            assert done_ready[e] == expected_ready, (
                f"cycle {cyc}: engine {e} done_ready {done_ready[e]}, model {expected_ready} "
                f"(posts {posts}, granted {post_gnt}, values {self.sem.value})")
            assert done_valid_out[e] == expected_ready, f"cycle {cyc}: engine {e} done_valid_o"
            if expected_ready:
                assert done_out[e] == self.done[e], f"cycle {cyc}: engine {e} done_o {done_out[e]:#x}"
                self.done_taken.add(e)
                self.done_log.append((cyc, e, self.done[e]))
                self.done[e] = None

        self.started = {}
        for e in range(ENGINES):
            if starts[e]:
                command = self.lists[e].popleft()
                self.started[e] = command
                self.start_log.append((cyc, e, command))

        if self.host is not None:
            self.host_flight = host_ok
            self.host = None

        # push: checked one cycle after the request, answered one cycle later
        ack, refused = self.read("push_ack_o"), self.read("push_refused_o")
        reason = self.read("push_reason_o")
        if self.push_flight is not None and self.push_flight[2] == cyc:
            command, expected, _ = self.push_flight
            got = REFUSE_NONE if ack else reason
            assert ack + refused == 1, f"cycle {cyc}: push answered ack={ack} refused={refused}"
            assert got == expected, (
                f"cycle {cyc}: push of {command} answered {REASON_NAMES.get(got, got)}, "
                f"expected {REASON_NAMES.get(expected, expected)}")
            self.answers.append((command, got))
            self.push_flight = None
        else:
            assert ack == 0 and refused == 0, f"cycle {cyc}: push answer without a push"
        if self.push_flight is not None and self.push_flight[1] is None:
            command = self.push_flight[0]
            expected = push_reason(command, self.rows)
            if expected == REFUSE_NONE:
                if model_free == 0:
                    expected = REFUSE_FULL
                elif model_room[command.engine] == 0:
                    expected = REFUSE_LIST_FULL
                else:
                    self.lists[command.engine].append(command)
            self.push_flight = (command, expected, cyc + 1)
        if self.push_cmd is not None:
            self.push_flight = (self.push_cmd, None, None)
            self.push_cmd = None


class EngineModel:
    """An engine that takes commands when it has room, completes them in order after a random
    latency and holds each done until it is accepted."""

    def __init__(self, index, rng, ready_prob, latency, depth):
        self.index = index
        self.rng = rng
        self.ready_prob = ready_prob
        self.latency = latency
        self.depth = depth
        self.running = deque()
        self.completed = deque()
        self.starts = 0
        self.posts_done = 0

    def prepare(self, bench):
        for item in self.running:
            item[1] -= 1
        while self.running and self.running[0][1] <= 0:
            self.completed.append(self.running.popleft()[0])
        busy = len(self.running) + len(self.completed)
        bench.ready[self.index] = int(busy < self.depth and self.rng.random() < self.ready_prob)
        bench.done[self.index] = done_of(self.completed[0]) if self.completed else None

    def observe(self, bench):
        if self.index in bench.started:
            self.running.append([bench.started[self.index], self.rng.randint(*self.latency)])
            self.starts += 1
        if self.index in bench.done_taken:
            command = self.completed.popleft()
            self.posts_done += command.post_en

    @property
    def idle(self):
        return not self.running and not self.completed


def random_head(rng, tag, sems, wait_prob=0.3, post_prob=0.4):
    return dict(tag=tag, wait_en=int(rng.random() < wait_prob), wait_sem=rng.choice(sems),
                post_en=int(rng.random() < post_prob), post_sem=rng.choice(sems), irq=rng.randint(0, 1))


def new_rng(seed):
    return random.Random(seed)

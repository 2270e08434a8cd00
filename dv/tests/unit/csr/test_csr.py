import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
from mxu_runner import REPO, read_filelist, run  # noqa: E402
from model import mxu_model as mm  # noqa: E402

CMD = 0x040
DOORBELL = 0x060
PUSH_STATUS = 0x064
SEM = 0x080
SEM_POST = 0x0A0
OVF_COUNT = 0x104
FLUSH_COUNT = 0x108
IRQ_ENABLE = 0x140
DMA_ERR_STATUS = 0x180
DMA_ERR_INFO = 0x184
DMA_ERR_ADDR_LO = 0x188
DMA_ERR_ADDR_HI = 0x18C
DMA_ERR_POP = 0x190
READY_TIMEOUT = 16

CMD_WORDS = mm.P["CMD_WORDS"]
SEM_COUNT = mm.P["SEM_COUNT"]
SEM_OP_WRITE, SEM_OP_POST = mm.P["SEM_OP_WRITE"], mm.P["SEM_OP_POST"]
SEM_REQ_LAYOUT = mm.PKG.layout("sem_host_req_t")
DMA_ERR_LAYOUT = mm.PKG.layout("dma_err_t")
LOG_DEPTH = mm.P["DMA_ERR_LOG_DEPTH"]
DROPPED_MAX = 0xFFFF

# inputs held at 0 unless a test drives them
IDLE_INPUTS = ("psel_i", "penable_i", "pwrite_i", "pprot_i", "paddr_i", "pwdata_i", "pstrb_i",
               "push_ack_i", "push_refused_i", "push_reason_i", "sem_ack_i", "sem_refused_i",
               "sem_value_i", "sem_max_i", "queue_count_i", "queue_room_i", "pool_free_i",
               "queues_empty_i", "done_valid_i", "done_i", "engine_busy_i", "sem_wait_i",
               "axi_idle_i", "unpack_evt_i", "ovf_count_i", "flush_count_i", "pack_sat_i",
               "dma_err_i", "dma_moved_i", "math_perf_i", "spad_conflict_i")


class Counters:
    """Expected values of OVF_COUNT and FLUSH_COUNT."""

    def __init__(self):
        self.value = {OVF_COUNT: 0, FLUSH_COUNT: 0}

    def count(self, ovf, flush):
        self.value[OVF_COUNT] += ovf
        self.value[FLUSH_COUNT] += flush

    def clear(self, address):
        self.value[address] = 0


async def start(dut):
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.queues_empty_i.value = 1
    dut.axi_idle_i.value = 1
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await FallingEdge(dut.clk_i)


def field(layout, word, name):
    lsb, width = layout[name]
    return (word >> lsb) & ((1 << width) - 1)


def pack_fields(layout, **values):
    word = 0
    for name, value in values.items():
        lsb, width = layout[name]
        word |= (value & ((1 << width) - 1)) << lsb
    return word


async def access(dut, address, write, data=0, setup_events=(0, 0), setup_error=0):
    """One APB transfer from a falling edge; setup_events are the result counts of its setup cycle
    and setup_error a DMA error record (dma_err_t) presented in that cycle."""
    dut.dma_err_i.value = setup_error
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    dut.pwrite_i.value = int(write)
    dut.paddr_i.value = address
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF
    dut.ovf_count_i.value, dut.flush_count_i.value = setup_events
    await FallingEdge(dut.clk_i)
    dut.ovf_count_i.value = 0
    dut.flush_count_i.value = 0
    dut.dma_err_i.value = 0
    dut.penable_i.value = 1

    # PREADY is sampled in the middle of each access cycle, the transfer ends at the next edge
    for _ in range(READY_TIMEOUT):
        await ReadOnly()
        if int(dut.pready_o.value):
            result = (int(dut.prdata_o.value), int(dut.pslverr_o.value))
            break
        await FallingEdge(dut.clk_i)
    else:
        raise AssertionError(f"no PREADY within {READY_TIMEOUT} cycles for address {address:#x}")
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.psel_i.value = 0
    dut.penable_i.value = 0
    return result


async def count_cycles(dut, expected, events, cycles):
    dut.ovf_count_i.value, dut.flush_count_i.value = events
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        expected.count(*events)
    dut.ovf_count_i.value = 0
    dut.flush_count_i.value = 0


async def check(dut, expected, errors):
    for address in (OVF_COUNT, FLUSH_COUNT):
        value, error = await access(dut, address, write=False)
        if error or value != expected.value[address]:
            errors.append(f"{address:#x} reads {value} (error {error}), expected {expected.value[address]}")


@cocotb.test()
async def counter_clear_cycle(dut):
    """A write clears its counter, and results counted in the cycle of the write are not included."""
    await start(dut)
    expected = Counters()
    errors = []

    await count_cycles(dut, expected, (7, 3), 3)
    await check(dut, expected, errors)

    # results in the setup cycle of another register's write are counted
    await access(dut, IRQ_ENABLE, write=True, data=0, setup_events=(4, 6))
    expected.count(4, 6)
    await check(dut, expected, errors)

    # results in the setup cycle of the counter's own write are not included
    for address, events in ((OVF_COUNT, (5, 9)), (FLUSH_COUNT, (8, 2))):
        _, error = await access(dut, address, write=True, data=0x55, setup_events=events)
        if error:
            errors.append(f"write to {address:#x} answered PSLVERR")
        expected.count(*events)
        expected.clear(address)
        await check(dut, expected, errors)

    # counting goes on after the write
    await count_cycles(dut, expected, (2, 1), 2)
    await check(dut, expected, errors)

    assert not errors, "; ".join(errors)


class CommandPath:
    """Answers push and semaphore requests after one to three cycles, as told by decisions, and
    records each request with its payload at the request and at the answer."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.decisions = deque()
        self.answered = []
        self.errors = []

    async def run(self):
        dut = self.dut
        pending = None
        while True:
            await FallingEdge(dut.clk_i)
            for name in ("push_ack_i", "push_refused_i", "sem_ack_i", "sem_refused_i"):
                getattr(dut, name).value = 0
            push = int(dut.push_valid_o.value)
            sem = int(dut.sem_req_valid_o.value)
            if push or sem:
                if pending is not None or (push and sem):
                    self.errors.append("a request while another is outstanding")
                kind = "push" if push else "sem"
                payload = int(dut.push_cmd_o.value) if push else int(dut.sem_req_o.value)
                refuse, reason = self.decisions.popleft() if self.decisions else (False, 0)
                pending = {"kind": kind, "request": payload, "delay": self.rng.randint(1, 3),
                           "refuse": refuse, "reason": reason}
            elif pending is not None:
                pending["delay"] -= 1
                if pending["delay"] == 0:
                    if pending["kind"] == "push":
                        pending["answer"] = int(dut.push_cmd_o.value)
                        dut.push_reason_i.value = pending["reason"]
                        name = "push_refused_i" if pending["refuse"] else "push_ack_i"
                    else:
                        pending["answer"] = int(dut.sem_req_o.value)
                        name = "sem_refused_i" if pending["refuse"] else "sem_ack_i"
                    getattr(dut, name).value = 1
                    self.answered.append(pending)
                    pending = None


@cocotb.test()
async def command_path_requests(dut):
    """Doorbell and semaphore writes send one request each, holding the staged command or the
    semaphore fields until the answer, and a refused request answers PSLVERR."""
    await start(dut)
    rng = random.Random(29)
    path = CommandPath(dut, rng)
    cocotb.start_soon(path.run())
    staged = [0] * CMD_WORDS
    errors = []

    for step in range(60):
        for word in rng.sample(range(CMD_WORDS), rng.randint(0, CMD_WORDS)):
            staged[word] = rng.getrandbits(32)
            _, error = await access(dut, CMD + 4 * word, write=True, data=staged[word])
            if error:
                errors.append(f"step {step}: CMD[{word}] write answered PSLVERR")

        refuse = rng.random() < 0.3
        reason = rng.randint(1, 6) if refuse else 0
        path.decisions.append((refuse, reason))
        choice = rng.randrange(3)
        if choice == 0:
            kind = "push"
            expected = sum(value << (32 * word) for word, value in enumerate(staged))
            _, error = await access(dut, DOORBELL, write=True, data=rng.getrandbits(32))
        elif choice == 1:
            kind = "sem"
            index = rng.randrange(SEM_COUNT)
            value, maximum = rng.randrange(16), rng.randrange(16)
            expected = pack_fields(SEM_REQ_LAYOUT, op=SEM_OP_WRITE, idx=index, value=value, max=maximum)
            _, error = await access(dut, SEM + 4 * index, write=True, data=value | (maximum << 8))
        else:
            kind = "sem"
            index = rng.randrange(SEM_COUNT)
            expected = pack_fields(SEM_REQ_LAYOUT, op=SEM_OP_POST, idx=index)
            _, error = await access(dut, SEM_POST, write=True, data=index)

        if len(path.answered) != 1:
            errors.append(f"step {step}: {len(path.answered)} answered requests, expected 1")
            path.answered.clear()
            continue
        request = path.answered.pop()
        if request["kind"] != kind:
            errors.append(f"step {step}: a {request['kind']} request, expected {kind}")
        for moment in ("request", "answer"):
            if request[moment] != expected:
                errors.append(f"step {step}: {kind} payload {request[moment]:#x} at the {moment}, "
                              f"expected {expected:#x}")
        if error != int(refuse):
            errors.append(f"step {step}: PSLVERR {error}, refused {int(refuse)}")
        if kind == "push" and refuse:
            status, _ = await access(dut, PUSH_STATUS, write=False)
            if status != reason:
                errors.append(f"step {step}: PUSH_STATUS reads {status}, expected {reason}")

    errors += path.errors
    assert not errors, "; ".join(errors[:8])


class ErrorLog:
    """Expected DMA error log: eight records oldest first, the overflow flag and the dropped count."""

    def __init__(self):
        self.records = deque()
        self.overflow = 0
        self.dropped = 0

    def cycle(self, record=None, pop=False, clear=False):
        """One cycle: a pop frees its entry for a record arriving in the same cycle."""
        if pop and self.records:
            self.records.popleft()
        dropped = record is not None and len(self.records) == LOG_DEPTH
        if clear:
            self.overflow = 0
            self.dropped = 0
        if dropped:
            self.overflow = 1
            self.dropped = min(self.dropped + 1, DROPPED_MAX)
        elif record is not None:
            self.records.append(record)


def error_record(rng):
    return {"tag": rng.getrandbits(8), "resp": rng.choice((2, 3)), "addr": rng.getrandbits(44) << 4}


@cocotb.test()
async def dma_error_log(dut):
    """DMA error records are read oldest first and popped in arrival order, and a record that finds
    the log full is dropped and counted unless a pop in its cycle makes room."""
    await start(dut)
    rng = random.Random(31)
    expected = ErrorLog()
    errors = []

    async def compare(label):
        status, _ = await access(dut, DMA_ERR_STATUS, write=False)
        want = len(expected.records) | (expected.overflow << 8) | (expected.dropped << 16)
        if status != want:
            errors.append(f"{label}: DMA_ERR_STATUS reads {status:#x}, expected {want:#x}")
        if not expected.records:
            return
        head = expected.records[0]
        info, _ = await access(dut, DMA_ERR_INFO, write=False)
        low, _ = await access(dut, DMA_ERR_ADDR_LO, write=False)
        high, _ = await access(dut, DMA_ERR_ADDR_HI, write=False)
        seen = {"tag": info & 0xFF, "resp": (info >> 8) & 0x3, "addr": low | (high << 32)}
        if seen != head:
            errors.append(f"{label}: head {seen}, expected {head}")

    for step in range(40):
        for _ in range(rng.choice((0, 1, 3, 6, 11))):
            record = error_record(rng)
            dut.dma_err_i.value = pack_fields(DMA_ERR_LAYOUT, valid=1, **record)
            await FallingEdge(dut.clk_i)
            expected.cycle(record)
            dut.dma_err_i.value = 0
            if rng.random() < 0.3:
                await FallingEdge(dut.clk_i)
        await compare(f"step {step} after the records")

        for _ in range(rng.randint(0, 4)):
            pop = rng.random() < 0.9
            clear = rng.random() < 0.2
            record = error_record(rng) if rng.random() < 0.3 else None
            setup_error = pack_fields(DMA_ERR_LAYOUT, valid=1, **record) if record else 0
            await access(dut, DMA_ERR_POP, write=True, data=int(pop) | (int(clear) << 1),
                         setup_error=setup_error)
            expected.cycle(record, pop=pop, clear=clear)
            await compare(f"step {step} after a pop {int(pop)} clear {int(clear)}")

    assert not errors, "; ".join(errors[:8])


def test_csr():
    sources = [REPO / "rtl" / "pkg" / "mxu_pkg.sv", *read_filelist("csr/csr.f")]
    run(
        toplevel="mxu_csr",
        sources=sources,
        test_module="test_csr",
        test_dir=Path(__file__).resolve().parent,
        build_name="mxu_csr_unit",
    )

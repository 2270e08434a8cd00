import logging
import random
import sys
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiBus
from cocotbext.axi.axi_ram import AxiRamRead, AxiRamWrite
from cocotbext.axi.constants import AxiResp
from cocotbext.axi.memory import Memory

DV = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(DV / "model"))
sys.path.insert(0, str(DV))
import mxu_model as mm  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_runner import BUILD_ROOT, probe_seed  # noqa: E402

REPORTS = BUILD_ROOT / "mxu_top_tb" / "reports"

CLOCK_PS = 2500
AXI_SIZE = 1 << 22
AXI_SPAD_DUMP = 0x200000
AXI_ACC_DUMP = 0x280000
SPAD_ACC_DUMP = mm.SPAD_BYTES - 0x8000
ACC_DUMP_STRIDE = 64
ACC_DUMP_HALF = mm.P["ACC_BLOCKS"] * 8 * ACC_DUMP_STRIDE

# register map: name -> (offset, count, access)
REGISTERS = {
    "ID": (0x000, 1, "RO"),
    "CONFIG": (0x004, 1, "RO"),
    "CTRL": (0x008, 1, "RW"),
    "STATUS": (0x00C, 1, "RO"),
    "POOL": (0x010, 1, "RO"),
    "QUEUE": (0x020, 5, "RO"),
    "CMD": (0x040, 8, "RW"),
    "DOORBELL": (0x060, 1, "WO"),
    "PUSH_STATUS": (0x064, 1, "RO"),
    "ILLEGAL": (0x068, 1, "RO"),
    "SEM": (0x080, 8, "RW"),
    "SEM_POST": (0x0A0, 1, "WO"),
    "STICKY": (0x100, 1, "W1C"),
    "OVF_COUNT": (0x104, 1, "RW"),
    "FLUSH_COUNT": (0x108, 1, "RW"),
    "LAST_TAG": (0x120, 5, "RO"),
    "IRQ_ENABLE": (0x140, 1, "RW"),
    "IRQ_STATUS": (0x144, 1, "W1C"),
    "DMA_ERR_STATUS": (0x180, 1, "RO"),
    "DMA_ERR_INFO": (0x184, 1, "RO"),
    "DMA_ERR_ADDR_LO": (0x188, 1, "RO"),
    "DMA_ERR_ADDR_HI": (0x18C, 1, "RO"),
    "DMA_ERR_POP": (0x190, 1, "WO"),
    "PERF_CLEAR": (0x1FC, 1, "WO"),
    "PERF": (0x200, 14, "RO"),
}


def reg(name, index=0):
    offset, count, _ = REGISTERS[name]
    assert 0 <= index < count
    return offset + 4 * index


STATUS_IDLE, STATUS_QUIET, STATUS_RUN, STATUS_HALTED = 1, 2, 4, 8
CTRL_RUN, CTRL_HALT_ON_ERROR = 1, 2
STICKY_FP8_FLUSH, STICKY_REFUSED, STICKY_ILLEGAL = 1 << 2, 1 << 3, 1 << 4
IRQ_NUMERIC = 1 << 7
PERF_CYCLES, PERF_MATH_ACTIVE, PERF_ISSUED, PERF_STALL_BANK, PERF_STALL_SEM, PERF_STALL_HAZARD = range(6)
PERF_DMA_BYTES, PERF_CONFLICT, PERF_EMPTY = 11, 12, 13
PERF_COUNTERS = 14
PERF_NAMES = ("cycles", "math active", "issued", "stall bank", "stall semaphore", "stall hazard", "busy dma",
              "busy unpack A", "busy unpack B", "busy math", "busy pack", "dma bytes", "spad conflict", "empty")


class CheckFailure(AssertionError):
    pass


def pauses(rng, probability):
    while True:
        run = rng.random() < probability
        for _ in range(rng.randint(1, 6)):
            yield run


class ErrorRanges:
    def __init__(self):
        self.ranges = []

    def lookup(self, address, length):
        for start, end, resp in self.ranges:
            if start < address + length and address < end:
                return resp
        return None


class MemoryRead(AxiRamRead):
    def __init__(self, bus, clock, errors, checker, **kwargs):
        super().__init__(bus, clock, **kwargs)
        self.errors = errors
        self.resp = None
        self.ar_channel.queue_occupancy_limit = 32
        self.log.setLevel(logging.WARNING)
        receive = self.ar_channel.recv
        send = self.r_channel.send

        async def recv():
            request = await receive()
            checker("AR", request.arid, request.arsize, request.arburst, request.arlen, request.arcache,
                    request.arprot, request.arlock, request.arqos, request.araddr)
            return request

        async def respond(beat):
            if beat.rresp == AxiResp.SLVERR and self.resp == mm.RESP_DECERR:
                beat.rresp = AxiResp.DECERR
            self.resp = None
            await send(beat)

        self.ar_channel.recv = recv
        self.r_channel.send = respond

    async def _read(self, address, length):
        resp = self.errors.lookup(address, length)
        if resp is not None:
            self.resp = resp
            raise IOError("injected read error")
        return self.read(address % self.size, length)


class MemoryWrite(AxiRamWrite):
    def __init__(self, bus, clock, errors, checker, **kwargs):
        super().__init__(bus, clock, **kwargs)
        self.errors = errors
        self.resp = None
        self.aw_channel.queue_occupancy_limit = 32
        self.log.setLevel(logging.WARNING)
        receive = self.aw_channel.recv
        send = self.b_channel.send

        async def recv():
            request = await receive()
            checker("AW", request.awid, request.awsize, request.awburst, request.awlen, request.awcache,
                    request.awprot, request.awlock, request.awqos, request.awaddr)
            return request

        async def respond(response):
            if response.bresp == AxiResp.SLVERR and self.resp == mm.RESP_DECERR:
                response.bresp = AxiResp.DECERR
            self.resp = None
            await send(response)

        self.aw_channel.recv = recv
        self.b_channel.send = respond

    async def _write(self, address, data):
        resp = self.errors.lookup(address, len(data))
        if resp is not None:
            self.resp = resp if self.resp is None else self.resp
            raise IOError("injected write error")
        self.write(address % self.size, data)


class AxiMemory(Memory):
    """AxiRam with error responses on chosen address ranges."""

    def __init__(self, bus, clock, size, checker):
        super().__init__(size, mem=bytearray(size))
        self.errors = ErrorRanges()
        self.write_if = MemoryWrite(bus.write, clock, self.errors, checker, mem=self.mem, size=size)
        self.read_if = MemoryRead(bus.read, clock, self.errors, checker, mem=self.mem, size=size)
        self.channels = (self.write_if.aw_channel, self.write_if.w_channel, self.write_if.b_channel,
                         self.read_if.ar_channel, self.read_if.r_channel)

    def set_reset(self, asserted):
        for unit in (self.write_if, self.read_if) + self.channels:
            unit.assert_reset(asserted)

    def set_stalls(self, rng, probabilities):
        """One stall probability per channel, in the order AW, W, B, AR, R, 0 for none."""
        for channel, probability in zip(self.channels, probabilities):
            channel.set_pause_generator(pauses(rng, probability) if probability else None)
            # without a generator a channel keeps the pause it was in, so it is released here
            if not probability:
                channel.pause = False

    def set_backpressure(self, rng, probability):
        self.set_stalls(rng, [probability] * len(self.channels))

    def image(self):
        return np.frombuffer(self.mem, dtype=np.uint8, count=self.size)


class MxuEnv:
    def __init__(self, dut, seed, name="mxu", rows=8, backpressure=0.3, watchdog_cycles=200_000):
        seed = probe_seed(seed)

        # model and command streams of the build's size
        built = int(dut.ROWS.value)
        if rows != built or streams.ROWS != built:
            raise CheckFailure(f"{name}: the build under test has ROWS = {built}, but the test's model has {rows} "
                               f"and its command streams {streams.ROWS}")

        self.dut = dut
        self.name = name
        self.seed = seed
        self.rows = rows
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.log = logging.getLogger("cocotb.mxu_env")
        self.log.setLevel(logging.INFO)
        self.errors = []
        self.protocol_errors = []
        self.cycle = 0
        self.sticky_host = 0
        self.backpressure = backpressure
        self.watchdog_cycles = watchdog_cycles
        self.started = time.time()
        self.pushed = []
        self.acc_dumped = [None, None]
        self.refusals = 0

        dut.rst_n.value = 1
        cocotb.start_soon(self._assert_reset())
        self.clock = Clock(dut.clk, CLOCK_PS, unit="ps")
        self.clock.start(start_high=False)
        bus = ApbBus(dut, "s_apb", optional_signals=["penable", "pstrb", "pprot"])
        self.apb = ApbMaster(bus, dut.clk, seednum=seed, timeout_max=2000)
        self.apb.log.setLevel(logging.WARNING)
        self.axi = AxiMemory(AxiBus.from_prefix(dut, "m_axi"), dut.clk, AXI_SIZE, self._check_request)
        self.axi.set_backpressure(self.rng, backpressure)
        self.model = mm.MxuModel(rows=rows, axi_size=AXI_SIZE)
        fill = self.np_rng.integers(0, 256, AXI_SIZE, dtype=np.uint8)
        self.axi.mem[:] = fill.tobytes()
        self.model.write_axi(0, fill.tobytes())
        cocotb.start_soon(self._count_cycles())

    # clock, reset, watchdog

    async def _assert_reset(self):
        # a falling edge before the first clock edge, so every asynchronously reset flop sees it
        await Timer(CLOCK_PS // 5, unit="ps")
        self.dut.rst_n.value = 0

    async def _count_cycles(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            if self.cycle >= self.watchdog_cycles:
                self.fail(f"watchdog: {self.watchdog_cycles} cycles without finishing the test")
                raise CheckFailure(f"watchdog expired after {self.cycle} cycles")

    async def reset(self, cycles=8, memory=True, first_access=True):
        """Pulses rst_n; with first_access the ID read starts in the first cycle after rst_n rises.

        Returns the cycles from the release of rst_n to the end of that read (None if it hung).
        """
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 0
        if memory:
            self.axi.set_reset(True)
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
            self._check_reset_outputs()
        self.dut.rst_n.value = 1
        if memory:
            self.axi.set_reset(False)
        self.model.reset()
        self.sticky_host = 0
        self.acc_dumped = [None, None]
        latency = None
        if first_access:
            latency = await self._first_access()
        else:
            await ClockCycles(self.dut.clk, 8)
        identity, error = await self.read_checked(reg("ID"))
        if error or identity != 0x4D585530:
            self.fail(f"APB read of ID after reset: {identity:#x}, PSLVERR {error}")
        return latency

    async def _first_access(self, limit=64):
        dut = self.dut
        release = self.cycle
        self.apb.read_nowait(reg("ID"))
        for _ in range(limit):
            await FallingEdge(dut.clk)
            if int(dut.s_apb_psel.value) and int(dut.s_apb_penable.value) and int(dut.s_apb_pready.value):
                value, error = int(dut.s_apb_prdata.value), int(dut.s_apb_pslverr.value)
                await self.apb.wait()
                self.apb.queue_rx.clear()
                if value != 0x4D585530 or error:
                    self.fail(f"ID read started in the first cycle after reset: {value:#x}, PSLVERR {error}")
                return self.cycle - release
        self.fail(f"ID read started in the first cycle after rst_n rose: PREADY still low {limit} cycles later")

        # abandon the access under a second reset, so the rest of the test can run
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        self.apb.clear()
        self.apb._restart()
        dut.s_apb_psel.value = 0
        dut.s_apb_penable.value = 0
        await ClockCycles(dut.clk, 4)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, 8)
        return None

    def _check_reset_outputs(self):
        dut = self.dut
        for name in ("s_apb_pready", "m_axi_awvalid", "m_axi_wvalid", "m_axi_arvalid", "m_axi_bready",
                     "m_axi_rready", "irq"):
            if str(getattr(dut, name).value) != "0":
                self.fail(f"{name} is {getattr(dut, name).value} while rst_n is low (cycle {self.cycle})")

    async def start(self, run=True):
        await self.reset(cycles=10, first_access=False)
        if run:
            await self.write_ok(reg("CTRL"), CTRL_RUN)

    def _check_request(self, channel, ident, size, burst, length, cache, prot, lock, qos, address):
        expected = dict(id=0, size=5, burst=1, cache=3, prot=0, lock=0, qos=0)
        seen = dict(id=int(ident), size=int(size), burst=int(burst), cache=int(cache), prot=int(prot),
                    lock=int(lock), qos=int(qos))
        if seen != expected or int(length) > 15:
            self.protocol_errors.append(f"{channel} {address:#x}: {seen} len {int(length)}")
        beats = int(length) + 1
        if (int(address) & 0xFFF) + 32 * beats - (int(address) & 31) > 0x1000:
            self.protocol_errors.append(f"{channel} {address:#x} len {int(length)} crosses 4 KiB")

    def fail(self, message):
        self.log.error(message)
        self.errors.append(message)

    def finish(self):
        self.log.info("test ran %d cycles in %.1f s", self.cycle, time.time() - self.started)
        problems = self.errors + [f"AXI request: {p}" for p in self.protocol_errors]
        if problems:
            lines = [f"{cycle:8d} refuse {reason} words {' '.join(f'{w:08x}' for w in command.words)}  {command}"
                     for cycle, reason, command in self.pushed]
            REPORTS.mkdir(parents=True, exist_ok=True)
            path = REPORTS / f"stream_{self.name}_{self.seed}.txt"
            path.write_text("\n".join(lines) + "\n")
            self.log.error("pushed commands listed in %s", path.resolve())
            raise CheckFailure(f"{len(problems)} problem(s): " + "; ".join(problems[:8]))

    # apb

    async def write_checked(self, address, value, strb=0xF):
        await self.apb.write(address, value & 0xFFFFFFFF, strb=strb)
        return bool(int(self.dut.s_apb_pslverr.value))

    async def read_checked(self, address):
        data = await self.apb.read(address)
        error = bool(int(self.dut.s_apb_pslverr.value))
        return int.from_bytes(data, "little"), error

    async def write_ok(self, address, value):
        if await self.write_checked(address, value):
            self.fail(f"APB write {address:#05x} = {value:#x} answered PSLVERR")

    async def read(self, address):
        value, error = await self.read_checked(address)
        if error:
            self.fail(f"APB read {address:#05x} answered PSLVERR")
        return value

    # command stream

    async def push(self, command, retry=True, on_refusal=None):
        """Stages and pushes one command; returns the refusal reason (0 when accepted).

        A push refused for lack of room is retried when retry is set, after on_refusal(count) if given.
        """
        for word, value in enumerate(command.words):
            await self.write_ok(reg("CMD", word), value)
        while True:
            refused = await self.write_checked(reg("DOORBELL"), 0)
            reason = (await self.read(reg("PUSH_STATUS"))) & 0xF if refused else mm.REFUSE_NONE
            if refused and reason == mm.REFUSE_NONE:
                self.fail(f"push refused with reason 0: {command}")
            if reason in (mm.REFUSE_FULL, mm.REFUSE_LIST_FULL):
                self.sticky_host |= STICKY_REFUSED
                self.refusals += 1
                if retry:
                    if on_refusal is not None:
                        await on_refusal(self.refusals)
                    await ClockCycles(self.dut.clk, 16)
                    continue
                return reason
            break
        self.pushed.append((self.cycle, reason, command))
        expected = mm.validate(command, self.rows)
        if reason != expected:
            self.fail(f"push of {command}: reason {reason}, expected {expected}")
        if reason == mm.REFUSE_NONE:
            self.model.push(command)
        else:
            self.sticky_host |= STICKY_ILLEGAL
        return reason

    async def push_all(self, commands):
        for command in commands:
            await self.push(command)

    async def sem_write(self, index, value, maximum):
        refused = await self.write_checked(reg("SEM", index), value | (maximum << 8))
        if refused != (not self.model.sem_write(index, value, maximum)):
            self.fail(f"SEM[{index}] write {value}/{maximum}: PSLVERR {refused}")

    async def read_error_record(self):
        """The oldest DMA error record as (tag, resp, address), without popping it."""
        info = await self.read(reg("DMA_ERR_INFO"))
        low = await self.read(reg("DMA_ERR_ADDR_LO"))
        high = await self.read(reg("DMA_ERR_ADDR_HI"))
        return info & 0xFF, info >> 8 & 3, (high & 0xFFFF) << 32 | low

    async def wait_idle(self, limit=100_000, poll=16, mask=STATUS_IDLE):
        start = self.cycle
        while True:
            status = await self.read(reg("STATUS"))
            if status & mask == mask:
                if mask == STATUS_IDLE:
                    self._run_model()
                return self.cycle - start
            if self.cycle - start > limit:
                await self.report_state()
                raise CheckFailure(f"STATUS {status:#x} not {mask:#x} after {limit} cycles (hang)")
            await ClockCycles(self.dut.clk, poll)

    def _run_model(self):
        # idle is a barrier: everything pushed so far has completed, in the model too
        try:
            self.model.run()
        except mm.ModelHang as hang:
            self.fail(f"the design went idle but the model cannot finish the stream: {hang}")
            raise CheckFailure(str(hang)) from hang

    async def report_state(self):
        queues = [await self.read(reg("QUEUE", q)) for q in range(5)]
        sems = [await self.read(reg("SEM", s)) for s in range(8)]
        perf = [await self.read(reg("PERF", n)) for n in range(PERF_COUNTERS)]
        self.log.error("queues %s", [(q & 0x7F, q >> 16 & 0x7F) for q in queues])
        self.log.error("semaphores %s", [(s & 0xF, s >> 8 & 0xF) for s in sems])
        self.log.error("perf %s", dict(zip(PERF_NAMES, perf)))
        self.log.error("model expected order %s", [(name, c.tag) for name, c in self.model.log][-10:])

    async def run_stream(self, commands, limit=100_000):
        await self.push_all(commands)
        return await self.wait_idle(limit)

    # data movement

    def stage_axi(self, address, data):
        data = bytes(data)
        self.axi.mem[address:address + len(data)] = data
        self.model.write_axi(address, data)

    async def preload(self, loads, staging=0x000000):
        """Writes each (spad address, bytes) to AXI memory and loads it through DMA.

        Preloaded bytes are left to the final dump of a check, not to every one.
        """
        for spad_addr, data in loads:
            data = bytes(data) + b"\0" * (-len(data) % 16)
            self.stage_axi(staging, data)
            await self.dma_copy(staging, spad_addr, len(data), store=False)
            staging += (len(data) + 4095) // 4096 * 4096
        await self.wait_idle()
        for spad_addr, data in loads:
            index = (spad_addr + np.arange(len(data))) % mm.SPAD_BYTES
            self.model.spad_written[index] = False

    async def dma_copy(self, axi_addr, spad_addr, length, store, **head):
        chunk = 4096
        offset = 0
        while offset < length:
            rows = max(1, min((length - offset) // chunk, 0xFFFF))
            row_bytes = chunk if length - offset >= chunk else length - offset
            await self.push(mm.dma(dir_store=int(store), axi_addr=axi_addr + offset,
                                   spad_addr=(spad_addr + offset) % mm.SPAD_BYTES, row_bytes=row_bytes, rows=rows,
                                   axi_stride=chunk, spad_stride=chunk, **head))
            offset += rows * row_bytes

    async def fill_spad(self):
        """Loads the whole scratchpad with random bytes, so every later write is checked."""
        data = self.np_rng.integers(0, 256, mm.SPAD_BYTES, dtype=np.uint8).tobytes()
        self.stage_axi(0x100000, data[:0x80000])
        await self.dma_copy(0x100000, 0, mm.SPAD_BYTES, store=False)
        await self.wait_idle()

    # scoreboard

    def _spad_runs(self, full):
        """Granule runs to dump: every defined granule, or those written since the last check."""
        granules = self.model.spad_defined.reshape(-1, 16).any(axis=1)
        if not full:
            granules &= self.model.spad_written.reshape(-1, 16).any(axis=1)
        runs, start = [], None
        for index, defined in enumerate(np.append(granules, False)):
            if defined and start is None:
                start = index
            elif not defined and start is not None:
                if runs and start * 16 - runs[-1][1] < 512:
                    runs[-1] = (runs[-1][0], index * 16)
                else:
                    runs.append((start * 16, index * 16))
                start = None
        return runs

    async def check(self, label, final=False, status=True):
        """Dumps the scratchpad and the accumulator to AXI memory and compares all of it with the model.

        Only the scratchpad granules written since the last check are dumped, except with final,
        which dumps every defined granule. An accumulator half with a defined block is packed whole
        and every block of it compared, unless it is unchanged since its last dump and no reset came
        between.
        """
        await self.wait_idle()
        if status:
            await self.check_status(label)
        for start, end in self._spad_runs(final):
            await self.dma_copy(AXI_SPAD_DUMP + start, start, end - start, store=True)
        await self.wait_idle()
        self.model.spad_written[:] = False
        for half in range(2):
            if not self.model.acc_defined[half].any():
                continue
            snapshot = (self.model.acc[half].copy(), self.model.acc_defined[half].copy())
            previous = self.acc_dumped[half]
            if not final and previous is not None and all(np.array_equal(*pair) for pair in zip(previous, snapshot)):
                continue
            await self.push(mm.pack(half=half, slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, acc_base=0,
                                    m_count=mm.P["ACC_BLOCKS"], n_count=1, m_stride=1, n_stride=0,
                                    spad_addr=SPAD_ACC_DUMP, row_stride=ACC_DUMP_STRIDE))
            await self.wait_idle()
            await self.dma_copy(AXI_ACC_DUMP + half * ACC_DUMP_HALF, SPAD_ACC_DUMP,
                                mm.P["ACC_BLOCKS"] * self.rows * ACC_DUMP_STRIDE, store=True)
            await self.wait_idle()
            self.acc_dumped[half] = snapshot
        self.model.spad_written[SPAD_ACC_DUMP:SPAD_ACC_DUMP + ACC_DUMP_HALF] = False
        return self.compare(label)

    def describe(self, address):
        if AXI_SPAD_DUMP <= address < AXI_SPAD_DUMP + mm.SPAD_BYTES:
            return f"spad {address - AXI_SPAD_DUMP:#07x}"
        if AXI_ACC_DUMP <= address < AXI_ACC_DUMP + 2 * ACC_DUMP_HALF:
            offset = address - AXI_ACC_DUMP
            half, offset = divmod(offset, ACC_DUMP_HALF)
            row, column = divmod(offset, ACC_DUMP_STRIDE)
            block, i = divmod(row, self.rows)
            return f"acc half {half} block {block:2d} slot ({i},{column // 4:2d})"
        return f"axi {address:#08x}"

    def compare(self, label, limit=40):
        observed = self.axi.image()
        expected = self.model.axi
        defined = self.model.axi_defined
        wrong = np.flatnonzero(defined & (observed != expected))
        compared = int(np.count_nonzero(defined))
        if wrong.size == 0:
            self.log.info("%s: %d bytes of AXI memory, scratchpad and accumulator match the model", label, compared)
            return 0
        words = np.unique(wrong >> 2) << 2
        lines = []
        for address in words:
            span = slice(address, address + 4)
            exp = "".join(f"{b:02x}" if d else "--" for b, d in zip(expected[span][::-1], defined[span][::-1]))
            got = "".join(f"{b:02x}" for b in observed[span][::-1])
            lines.append(f"{self.describe(int(address))}: expected {exp} observed {got}")
        REPORTS.mkdir(parents=True, exist_ok=True)
        path = REPORTS / f"mismatches_{label}.txt"
        path.write_text("\n".join(lines) + "\n")
        for line in lines[:limit]:
            self.log.error("%s: %s", label, line)
        self.fail(f"{label}: {len(words)} mismatching words of {compared // 4} (all listed in {path.resolve()})")
        return len(words)

    async def check_status(self, label):
        model = self.model.status
        sticky = await self.read(reg("STICKY"))
        expected = model.sticky() | self.sticky_host
        known = 0x1FF
        if model.uncertain_events:
            known &= ~0x7
        if model.uncertain_counts:
            known &= ~0xC0
        if model.uncertain_pack:
            known &= ~0x100
        if (sticky ^ expected) & known:
            self.fail(f"{label}: STICKY {sticky:#05x}, expected {expected:#05x} (bits compared {known:#05x})")
        if not model.uncertain_counts:
            for name, value in (("OVF_COUNT", model.overflow_count), ("FLUSH_COUNT", model.flush_count)):
                got = await self.read(reg(name))
                if got != min(value, 0xFFFFFFFF):
                    self.fail(f"{label}: {name} {got}, expected {value}")

    async def perf(self):
        return [await self.read(reg("PERF", n)) for n in range(PERF_COUNTERS)]


class IssueTrace:
    """Cycles in which mxu_cover counts an issue."""

    def __init__(self, env):
        self.env = env
        self.cycles = []
        cocotb.start_soon(self._issues())

    async def _issues(self):
        cover = self.env.dut.u_top.u_cover
        seen = int(cover.issued_q.value)
        while True:
            await RisingEdge(self.env.dut.clk)
            now = int(cover.issued_q.value)
            self.cycles += [self.env.cycle] * (now - seen)
            seen = now

    def gaps(self):
        return [b - a for a, b in zip(self.cycles, self.cycles[1:])]


class PoolModel:
    """The push acceptance rule of the command pool with run clear, every list prefetching into its decode register."""

    def __init__(self):
        self.count = [0] * 5
        self.decode = [False] * 5

    @property
    def free(self):
        return 64 - sum(self.count)

    def room(self, engine):
        others = sum(max(0, 4 - self.count[k]) for k in range(5) if k != engine)
        return max(0, self.free - others)

    def queue(self, engine):
        return self.count[engine] + int(self.decode[engine]) | self.room(engine) << 16

    def push(self, engine):
        if self.free == 0:
            return mm.REFUSE_FULL
        if self.room(engine) == 0:
            return mm.REFUSE_LIST_FULL
        if self.decode[engine]:
            self.count[engine] += 1
        else:
            self.decode[engine] = True
        return mm.REFUSE_NONE


class ReadGate:
    """Holds every R beat while closed, so that a load's data reaches the scratchpad in a chosen cycle."""

    def __init__(self, env):
        self.closed = False
        read_if = env.axi.read_if
        send = read_if.r_channel.send

        async def held(beat):
            while self.closed:
                await RisingEdge(env.dut.clk)
            await send(beat)

        read_if.r_channel.send = held

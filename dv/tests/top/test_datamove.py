import itertools
import json
import sys
from collections import deque
from pathlib import Path

import cocotb
import ml_dtypes
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import MxuEnv, reg  # noqa: E402
from mxu_runner import probe_seeds, run_top_level  # noqa: E402

mm = env_module.mm
CASES = json.loads((HERE.parents[0] / "cases" / "datamove.json").read_text())
ROWS = 8
MAX_OUTSTANDING = 16
CHANNEL_NAMES = ("AW", "W", "B", "AR", "R")


def case(name):
    return CASES[name]


def make_env(dut, name, **options):
    return MxuEnv(dut, case(name)["seed"], name=name, rows=ROWS, **options)


def beats(start, end):
    return (end + 31) // 32 - start // 32


def expected_bursts(command):
    """(address, end) of every burst of a DMA command, from the model's burst rule."""
    model = mm.MxuModel.__new__(mm.MxuModel)
    bursts = []
    for r in range(command.rows):
        bursts += model._bursts(command.axi_addr + r * command.axi_stride, command.row_bytes)
    return bursts


class AxiMonitor:
    """Handshakes on the five AXI channels, sampled mid-cycle.

    Every AR and AW request is checked against the burst rules and paired, in order, with the
    next burst of the DMA commands pushed so far, as the model splits them.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.requests = {"AR": [], "AW": []}
        self.unpaired = {"AR": deque(), "AW": deque()}
        self.pending = {"AR": deque(), "AW": deque()}
        self.outstanding = {"AR": deque(), "AW": deque()}
        self.peak = {"AR": 0, "AW": 0}
        self.peak_bursts = {"AR": [], "AW": []}
        self.highest = {"AR": 0, "AW": 0}
        self.both_cycles = 0
        self.w_expected = deque()
        self.w_seen = deque()
        self.errors = []
        self.task = cocotb.start_soon(self._run())
        push = env.model.push

        def model_push(command):
            reason = push(command)
            if reason == mm.REFUSE_NONE and command.opcode == mm.OPC_DMA:
                channel = "AW" if command.dir_store else "AR"
                self.pending[channel].extend((address, end, command.tag) for address, end in expected_bursts(command))
                self._pair(channel)
            return reason

        env.model.push = model_push

    def _error(self, message):
        if len(self.errors) < 50:
            self.env.log.error("AXI monitor: %s", message)
        self.errors.append(message)

    def _request(self, channel, prefix):
        dut = self.dut
        fields = {name: int(getattr(dut, f"m_axi_{prefix}{name}").value)
                  for name in ("addr", "len", "size", "burst", "id")}
        address, length = fields["addr"], fields["len"]
        if fields["burst"] != 1 or fields["size"] != 5 or fields["id"] != 0:
            self._error(f"{channel} {address:#x}: burst {fields['burst']} size {fields['size']} id {fields['id']}")
        if length > 15:
            self._error(f"{channel} {address:#x}: len {length} is more than 16 beats")
        if address % 16:
            self._error(f"{channel} {address:#x} is not 16-byte aligned")
        if (address & ~31 & 0xFFF) + 32 * (length + 1) > 0x1000:
            self._error(f"{channel} {address:#x} len {length} crosses a 4 KiB boundary")
        self.requests[channel].append((self.env.cycle, address, length))
        self.outstanding[channel].append(address)
        self.unpaired[channel].append((address, length))
        self._pair(channel)

    def _pair(self, channel):
        while self.unpaired[channel] and self.pending[channel]:
            address, length = self.unpaired[channel].popleft()
            start, end, tag = self.pending[channel].popleft()
            if (address, length) != (start, beats(start, end) - 1):
                self._error(f"{channel} request {address:#x} len {length}, expected the burst {start:#x}..{end:#x} "
                            f"len {beats(start, end) - 1} of tag {tag:#x}")
            if channel == "AW":
                self._expect_strobes(start, end, length)

    def _expect_strobes(self, start, end, length):
        count = beats(start, end)
        for beat in range(length + 1):
            strobe = (1 << 32) - 1
            if beat == 0 and start % 32:
                strobe &= 0xFFFF0000
            if beat == count - 1 and end % 32:
                strobe &= 0x0000FFFF
            self.w_expected.append((start, beat, strobe, beat == length))
        self._match_w()

    def _match_w(self):
        while self.w_expected and self.w_seen:
            start, beat, strobe, last = self.w_expected.popleft()
            seen_strobe, seen_last = self.w_seen.popleft()
            if (seen_strobe, seen_last) != (strobe, last):
                self._error(f"W beat {beat} of the burst at {start:#x}: WSTRB {seen_strobe:#010x} WLAST "
                            f"{int(seen_last)}, expected {strobe:#010x} {int(last)}")

    def _finish(self, channel):
        if not self.outstanding[channel]:
            self._error(f"{'R last beat' if channel == 'AR' else 'B response'} without an outstanding burst")
            return
        self.outstanding[channel].popleft()

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if int(dut.m_axi_rvalid.value) and int(dut.m_axi_rready.value) and int(dut.m_axi_rlast.value):
                self._finish("AR")
            if int(dut.m_axi_bvalid.value) and int(dut.m_axi_bready.value):
                self._finish("AW")
            if int(dut.m_axi_arvalid.value) and int(dut.m_axi_arready.value):
                self._request("AR", "ar")
            if int(dut.m_axi_awvalid.value) and int(dut.m_axi_awready.value):
                self._request("AW", "aw")
            if int(dut.m_axi_wvalid.value) and int(dut.m_axi_wready.value):
                self.w_seen.append((int(dut.m_axi_wstrb.value), bool(int(dut.m_axi_wlast.value))))
                self._match_w()
            if self.outstanding["AR"] and self.outstanding["AW"]:
                self.both_cycles += 1
            for channel in ("AR", "AW"):
                level = len(self.outstanding[channel])
                self.highest[channel] = max(self.highest[channel], level)
                if level > self.peak[channel]:
                    self.peak[channel] = level
                    self.peak_bursts[channel] = list(self.outstanding[channel])

    def mark(self):
        return {channel: len(requests) for channel, requests in self.requests.items()} | {"both": self.both_cycles}

    def since(self, mark, channel):
        return self.requests[channel][mark[channel]:]

    def check_idle(self, label):
        """With the engine idle every pushed burst has been requested and answered."""
        for channel in ("AR", "AW"):
            for queue, what in ((self.pending, "never requested"), (self.unpaired, "requested but never pushed"),
                                (self.outstanding, "never answered")):
                if queue[channel]:
                    self._error(f"{label}: {len(queue[channel])} {channel} bursts {what}")
                    queue[channel].clear()
        if self.w_expected or self.w_seen:
            self._error(f"{label}: {len(self.w_expected)} W beats expected and {len(self.w_seen)} seen unmatched")
            self.w_expected.clear()
            self.w_seen.clear()

    def finish(self):
        self.check_idle("end of test")
        for channel in ("AR", "AW"):
            if self.highest[channel] > MAX_OUTSTANDING:
                self._error(f"{self.highest[channel]} {channel} bursts outstanding, at most {MAX_OUTSTANDING} allowed")
        self.task.cancel()
        if self.errors:
            path = write_report(f"axi_{self.env.name}.txt", self.errors)
            self.env.fail(f"AXI monitor: {len(self.errors)} problems (all listed in {path}), first: {self.errors[0]}")


def write_report(name, lines):
    env_module.REPORTS.mkdir(parents=True, exist_ok=True)
    path = env_module.REPORTS / name
    path.write_text("\n".join(lines) + "\n")
    return path.resolve()


def hold_channel(channel):
    channel.set_pause_generator(itertools.repeat(True))


def release_channel(channel):
    channel.set_pause_generator(None)
    channel.pause = False


def compare_rows(env, label, src, src_stride, dst, dst_stride, rows, row_bytes):
    """Rows copied in AXI memory, checked against the source rows with NumPy, every wrong byte listed."""
    image = env.axi.image()
    wrong = []
    for r in range(rows):
        expected = image[src + r * src_stride:src + r * src_stride + row_bytes]
        observed = image[dst + r * dst_stride:dst + r * dst_stride + row_bytes]
        for offset in np.flatnonzero(expected != observed):
            wrong.append(f"row {r} byte {offset} at {dst + r * dst_stride + offset:#x}: expected "
                         f"{expected[offset]:02x} observed {observed[offset]:02x}")
    for line in wrong[:40]:
        env.log.error("%s: %s", label, line)
    if wrong:
        path = write_report(f"rows_{label.replace(' ', '_')}.txt", wrong)
        env.fail(f"{label}: {len(wrong)} bytes of {rows} rows differ from their source (all listed in {path})")


def random_transfer(rng, axi_base, spad_base):
    rows = int(rng.integers(1, 13))
    row_bytes = 16 * int(rng.integers(1, 161))
    return dict(rows=rows, row_bytes=row_bytes,
                load_axi=axi_base + 16 * int(rng.integers(0, 0x1000)),
                load_stride=row_bytes + 16 * int(rng.integers(0, 65)),
                store_axi=axi_base + 0x40000 + 16 * int(rng.integers(0, 0x1000)),
                store_stride=row_bytes + 16 * int(rng.integers(0, 65)),
                spad=(spad_base + 16 * int(rng.integers(0, 0x2000))) % mm.SPAD_BYTES,
                spad_stride=row_bytes + 16 * int(rng.integers(0, 33)))


# round trips

@cocotb.test()
async def dma_round_trip(dut):
    env = make_env(dut, "dma_round_trip")
    monitor = AxiMonitor(env)
    await env.start()
    for seed in probe_seeds(case("dma_round_trip")["shape_seeds"]):
        rng = np.random.default_rng(seed)
        probabilities = [float(p) for p in rng.choice([0.0, 0.2, 0.5, 0.8], 5)]
        env.axi.set_stalls(env.rng, probabilities)
        # the second scratchpad range may wrap past the top of the scratchpad
        transfers = [random_transfer(rng, 0x100000 + 0x80000 * index, 0x10000 + 0x50000 * index)
                     for index in range(2)]
        commands = []
        for index, t in enumerate(transfers):
            commands.append(mm.dma(dir_store=0, axi_addr=t["load_axi"], spad_addr=t["spad"], row_bytes=t["row_bytes"],
                                   rows=t["rows"], axi_stride=t["load_stride"], spad_stride=t["spad_stride"],
                                   post_en=1, post_sem=index, tag=2 * index))
        for index, t in enumerate(transfers):
            commands.append(mm.dma(dir_store=1, axi_addr=t["store_axi"], spad_addr=t["spad"],
                                   row_bytes=t["row_bytes"], rows=t["rows"], axi_stride=t["store_stride"],
                                   spad_stride=t["spad_stride"], wait_en=1, wait_sem=index, tag=2 * index + 1))
            env.log.info("seed %d transfer %d: %d rows of %d bytes, AXI %#x/%#x to %#x/%#x, spad %#x/%#x, "
                         "pauses %s", seed, index, t["rows"], t["row_bytes"], t["load_axi"], t["load_stride"],
                         t["store_axi"], t["store_stride"], t["spad"], t["spad_stride"],
                         dict(zip(CHANNEL_NAMES, probabilities)))
        await env.run_stream(commands)
        monitor.check_idle(f"round trip seed {seed}")
        for index, t in enumerate(transfers):
            compare_rows(env, f"round trip seed {seed} transfer {index}", t["load_axi"], t["load_stride"],
                         t["store_axi"], t["store_stride"], t["rows"], t["row_bytes"])
        env.axi.set_stalls(env.rng, [0.3] * 5)
        await env.check(f"dma_round_trip_seed{seed}")
    await env.check("dma_round_trip", final=True)
    monitor.finish()
    env.finish()


# burst rules

@cocotb.test()
async def dma_bursts(dut):
    env = make_env(dut, "dma_bursts")
    monitor = AxiMonitor(env)
    await env.start()
    await env.fill_spad()
    commands = []
    for index, entry in enumerate(case("dma_bursts")["rows"]):
        axi_addr, spad_addr = int(entry["axi"], 16), int(entry["spad"], 16)
        commands.append(mm.dma(dir_store=0, axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=entry["row_bytes"],
                               rows=entry["rows"], axi_stride=int(entry["axi_stride"], 16),
                               spad_stride=entry["row_bytes"], tag=index))
        commands.append(mm.dma(dir_store=1, axi_addr=axi_addr + 0x200000, spad_addr=spad_addr + 0x40000,
                               row_bytes=entry["row_bytes"], rows=entry["rows"],
                               axi_stride=int(entry["axi_stride"], 16), spad_stride=entry["row_bytes"],
                               tag=0x80 + index))
    mark = monitor.mark()
    await env.run_stream(commands)
    monitor.check_idle("dma_bursts")

    # every row that crosses a 4 KiB boundary was split there
    for channel, store in (("AR", 0), ("AW", 1)):
        starts = {address for _, address, _ in monitor.since(mark, channel)}
        splits = 0
        for command in commands:
            if command.dir_store != store:
                continue
            for r in range(command.rows):
                first = command.axi_addr + r * command.axi_stride
                boundary = (first | 0xFFF) + 1
                while boundary < first + command.row_bytes:
                    if boundary not in starts:
                        env.fail(f"{channel}: row at {first:#x} not split at the 4 KiB boundary {boundary:#x}")
                    splits += 1
                    boundary += 0x1000
        env.log.info("%s: %d bursts, %d of them start at a 4 KiB boundary inside a row", channel,
                     len(monitor.since(mark, channel)), splits)
        if splits < 8:
            env.fail(f"{channel}: only {splits} 4 KiB splits in the case, it must force at least 8")
    await env.check("dma_bursts", final=True)
    monitor.finish()
    env.finish()


# outstanding bursts

@cocotb.test()
async def dma_outstanding(dut):
    env = make_env(dut, "dma_outstanding", backpressure=0)
    monitor = AxiMonitor(env)
    await env.start()
    await env.fill_spad()
    write_if, read_if = env.axi.write_if, env.axi.read_if
    write_if.b_channel.queue_occupancy_limit = 64
    phases = (("AR", 0, read_if.r_channel, 0x100000), ("AW", 1, write_if.b_channel, 0x300000))
    for channel, store, held, axi_base in phases:
        # two commands of ten single-burst rows each, so sixteen outstanding bursts span both
        commands = [mm.dma(dir_store=store, axi_addr=axi_base + 0x4000 * index, spad_addr=0x10000 * index,
                           row_bytes=512, rows=10, axi_stride=0x400, spad_stride=512, tag=0x10 * store + index)
                    for index in range(2)]
        monitor.peak[channel] = 0
        hold_channel(held)
        await env.push_all(commands)
        level, steady, start = 0, 0, env.cycle
        while steady < 400 and env.cycle - start < 20_000:
            await ClockCycles(dut.clk, 8)
            steady = steady + 8 if len(monitor.outstanding[channel]) == level else 0
            level = len(monitor.outstanding[channel])
        bursts = monitor.peak_bursts[channel]
        second = [address for address in bursts if address >= axi_base + 0x4000]
        env.log.info("%s held: %d bursts outstanding at most, %d of them of the second command", channel,
                     monitor.peak[channel], len(second))
        if monitor.peak[channel] != MAX_OUTSTANDING:
            env.fail(f"{channel}: at most {monitor.peak[channel]} bursts outstanding with responses held, "
                     f"expected exactly {MAX_OUTSTANDING}")
        if not second or len(second) == len(bursts):
            env.fail(f"{channel}: the outstanding bursts do not span two commands ({len(second)} of the second)")
        release_channel(held)
        mark = monitor.mark()
        await env.wait_idle()
        env.log.info("%s released: %d more requests", channel, len(monitor.since(mark, channel)))
        await env.check(f"dma_outstanding_{channel}")
    await env.check("dma_outstanding", final=True)
    monitor.finish()
    env.finish()


# loads and stores together

@cocotb.test()
async def dma_load_store_overlap(dut):
    env = make_env(dut, "dma_load_store_overlap", backpressure=0.2)
    monitor = AxiMonitor(env)
    await env.start()
    await env.fill_spad()
    for round_index, first_store in enumerate((0, 1)):
        load = mm.dma(dir_store=0, axi_addr=0x100000 + 0x20000 * round_index, spad_addr=0x00000 + 0x20000 * round_index,
                      row_bytes=1024, rows=24, axi_stride=0x500, spad_stride=0x400, tag=0x20 + round_index)
        store = mm.dma(dir_store=1, axi_addr=0x300000 + 0x20000 * round_index,
                       spad_addr=0x10000 + 0x20000 * round_index, row_bytes=1024, rows=24, axi_stride=0x600,
                       spad_stride=0x400, tag=0x30 + round_index)
        commands = [store, load] if first_store else [load, store]
        mark = monitor.mark()
        cycles = await env.run_stream(commands)
        monitor.check_idle(f"overlap round {round_index}")
        reads = [cycle for cycle, _, _ in monitor.since(mark, "AR")]
        writes = [cycle for cycle, _, _ in monitor.since(mark, "AW")]
        if not reads or not writes:
            env.fail(f"round {round_index}: {len(reads)} AR and {len(writes)} AW requests")
            continue
        interleaved = sum(1 for cycle in writes if reads[0] < cycle < reads[-1])
        both = monitor.both_cycles - mark["both"]
        env.log.info("round %d (%s first): %d cycles, AR cycles %d..%d, AW cycles %d..%d, %d AW inside the AR span, "
                     "%d cycles with reads and writes outstanding", round_index, "store" if first_store else "load",
                     cycles, reads[0], reads[-1], writes[0], writes[-1], interleaved, both)
        if max(reads[0], writes[0]) >= min(reads[-1], writes[-1]) or both == 0:
            env.fail(f"round {round_index}: AR requests in cycles {reads[0]}..{reads[-1]} and AW requests in "
                     f"{writes[0]}..{writes[-1]}, {both} cycles with both directions outstanding, "
                     f"the load and the store did not overlap")
        await env.check(f"dma_load_store_overlap_round{round_index}")
    await env.check("dma_load_store_overlap", final=True)
    monitor.finish()
    env.finish()


# errors with loads and stores in flight together

@cocotb.test()
async def dma_errors_concurrent(dut):
    scenario = case("dma_errors_concurrent")
    env = make_env(dut, "dma_errors_concurrent")
    monitor = AxiMonitor(env)
    await env.start()
    await env.fill_spad()
    await env.write_ok(reg("IRQ_ENABLE"), 0x1FF)
    await env.sem_write(5, 0, 15)
    commands = []
    for index, entry in enumerate(scenario["commands"]):
        axi_addr, spad_addr = int(entry["axi"], 16), int(entry["spad"], 16)
        for row, offset, length in entry["errors"]:
            start = axi_addr + entry["axi_stride"] * row + offset
            resp = {"SLVERR": mm.RESP_SLVERR, "DECERR": mm.RESP_DECERR}[entry["resp"]]
            env.axi.errors.ranges.append((start, start + length, resp))
            env.model.add_axi_error(start, start + length, resp)
        commands.append(mm.dma(dir_store=entry["store"], axi_addr=axi_addr, spad_addr=spad_addr,
                               row_bytes=entry["row_bytes"], rows=entry["rows"], axi_stride=entry["axi_stride"],
                               spad_stride=entry["row_bytes"], tag=0x40 + index, post_en=1, post_sem=5))
    mark = monitor.mark()
    await env.run_stream(commands)
    monitor.check_idle("dma_errors_concurrent")
    both = monitor.both_cycles - mark["both"]
    env.log.info("%d cycles with reads and writes outstanding together", both)
    if both == 0:
        env.fail("the loads and stores never had bursts outstanding together")
    expected = env.model.status.dma_errors
    env.log.info("%d of %d DMA commands fail", len(expected), len(commands))
    if len(expected) <= 8:
        env.fail(f"the case has {len(expected)} failing commands, it must overflow the eight-record log")

    status = await env.read(reg("DMA_ERR_STATUS"))
    held, overflow, dropped = status & 0xF, status >> 8 & 1, status >> 16
    if (held, overflow, dropped) != (8, 1, len(expected) - 8):
        env.fail(f"DMA_ERR_STATUS {status:#x}: held {held} overflow {overflow} dropped {dropped}, "
                 f"expected 8, 1, {len(expected) - 8}")
    semaphore = await env.read(reg("SEM", 5))
    if semaphore & 0xF != env.model.sem_value[5]:
        env.fail(f"SEM[5] {semaphore:#x}: {semaphore & 0xF} posts, expected {env.model.sem_value[5]}")
    irq = await env.read(reg("IRQ_STATUS"))
    if irq & 0x120 != 0x120 or not int(dut.irq.value):
        env.fail(f"IRQ_STATUS {irq:#x} (DMA error and log overflow expected), irq {dut.irq.value}")
    sticky = await env.read(reg("STICKY"))
    if not sticky & (1 << 5):
        env.fail(f"STICKY {sticky:#x} without dma_error")
    for index, record in enumerate(expected[:8]):
        seen = await env.read_error_record()
        env.log.info("error record %d: tag %#x resp %d addr %#x", index, *seen)
        if seen != (record.tag, record.resp, record.addr):
            env.fail(f"error record {index}: tag {seen[0]:#x} resp {seen[1]} addr {seen[2]:#x}, expected tag "
                     f"{record.tag:#x} resp {record.resp} addr {record.addr:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    status = await env.read(reg("DMA_ERR_STATUS"))
    if status != (1 << 8) | ((len(expected) - 8) << 16):
        env.fail(f"DMA_ERR_STATUS {status:#x} after popping every record")
    await env.write_ok(reg("DMA_ERR_POP"), 2)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    await env.check("dma_errors_concurrent", final=True)
    monitor.finish()
    env.finish()


# pack outcomes at the format edges

def fp16_specials(rng, count):
    """FP16 input codes with exponent 31, and a few ordinary ones."""
    sign = rng.integers(0, 2, count) << 15
    mantissa = rng.integers(0, 1024, count)
    mantissa[:8] = [0, 0x3FF, 0x380, 0x381, 0x3C0, 0x200, 0x1, 0x37F]
    mantissa[8::13] = 0x380
    codes = sign | (31 << 10) | mantissa
    ordinary = rng.random(count) < 0.2
    return np.where(ordinary, sign | (rng.integers(1, 31, count) << 10) | mantissa, codes)


def reference_pack(slots, slot_fmt, out_fmt):
    """Pack outputs written from the conversion table with ml-dtypes, apart from the model."""
    slots = np.asarray(slots, dtype=np.int64) & 0xFFFFFFFF
    high = slots >> 16
    if slot_fmt == mm.ACC_FP16:
        exponent = high >> 10 & 0x1F
        magnitude = np.ldexp(1 + (high & 0x3FF) / 1024.0, exponent - 15)
        value = np.where(exponent == 0, 0.0, np.where(high >> 15 == 1, -magnitude, magnitude)).astype(np.float32)
        if out_fmt == mm.OUT_FP16:
            return high
    elif slot_fmt == mm.ACC_BF16:
        value = (slots & 0xFFFF0000).astype(np.uint32).view(np.float32)
        if out_fmt == mm.OUT_BF16:
            return high
    else:
        value = slots.astype(np.uint32).view(np.float32)
    if out_fmt == mm.OUT_FP32:
        return value.view(np.uint32).astype(np.int64)
    sign = value.view(np.uint32).astype(np.int64) >> 31
    nan = np.isnan(value)
    with np.errstate(all="ignore"):
        if out_fmt == mm.OUT_BF16:
            return np.where(nan, 0x7FC0 | sign << 15, value.astype(ml_dtypes.bfloat16).view(np.uint16))
        if out_fmt == mm.OUT_FP16:
            return np.where(nan, 0x7E00 | sign << 15, value.astype(np.float16).view(np.uint16))
        dtype, largest, nan_code = {mm.OUT_E4M3: (ml_dtypes.float8_e4m3fn, 448.0, 0x7F),
                                    mm.OUT_E5M2: (ml_dtypes.float8_e5m2, 57344.0, 0x7E)}[out_fmt]
        result = value.astype(dtype).view(np.uint8).astype(np.int64)
        largest_code = np.float64(largest).astype(dtype).view(np.uint8).astype(np.int64)
        result = np.where(np.abs(value.astype(np.float64)) > largest, largest_code | sign << 7, result)
        return np.where(nan, nan_code | sign << 7, result)


@cocotb.test()
async def pack_outcomes(dut):
    env = make_env(dut, "pack_outcomes")
    await env.start()
    rng = env.np_rng

    # fp16 exponent-31 inputs added to zero into fp16 slots (half 0) and fp32 slots (half 1)
    a_bits = fp16_specials(rng, 64 * 16).reshape(64, 16)
    b_bits = np.zeros((8, 16), dtype=np.int64)
    fp32_inputs = streams.float_bits(rng, (64, 16), mm.IN_FP32, spread=20)
    fp32_inputs[:, ::3] |= 0x6000
    await env.preload([(0x00000, streams.matrix_image(a_bits, 2, 32)),
                       (0x01000, streams.matrix_image(b_bits, 2, 32)),
                       (0x02000, streams.matrix_image(fp32_inputs, 4, 64)),
                       (0x04000, streams.matrix_image(b_bits, 4, 64))])
    commands = []
    for half, (in_fmt, opnd_fmt, acc_fmt, a_addr, b_addr, stride) in enumerate((
            (mm.IN_FP16, mm.OPND_FP16, mm.ACC_FP16, 0x00000, 0x01000, 32),
            (mm.IN_FP32, mm.OPND_EXP8, mm.ACC_FP32, 0x02000, 0x04000, 64))):
        commands += [
            mm.unpack(unit_b=0, in_fmt=in_fmt, release_step=1, spad_addr=a_addr, row_stride=stride,
                      slot_stride=16 * stride, count=4, k_steps=1, tag=0x10 + half),
            mm.unpack(unit_b=1, in_fmt=in_fmt, release_step=1, spad_addr=b_addr, row_stride=stride,
                      slot_stride=ROWS * stride, count=1, k_steps=1, tag=0x20 + half),
            mm.math(op=mm.ELWADD, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=1, release_step=1, passes=1, m_count=8,
                    n_count=1, half=half, k_steps=1, acc_base=0, m_stride=1, a_base=0, a_stride=1, b_base=0,
                    b_stride=0, post_en=1, post_sem=half, tag=0x30 + half)]
    await env.run_stream(commands)

    # every slot format read from both halves, packed to every output it has
    packs = []
    spad = 0x10000
    for half in range(2):
        for slot_fmt in (mm.ACC_FP32, mm.ACC_BF16, mm.ACC_FP16):
            for out_fmt in mm.PACK_PAIRS[slot_fmt]:
                row_stride = streams.align(16 * mm.OUT_BYTES[out_fmt])
                packs.append((half, slot_fmt, out_fmt, spad, row_stride))
                spad += 8 * ROWS * row_stride
    commands = [mm.pack(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, acc_base=0, m_count=8, n_count=1,
                        m_stride=1, n_stride=0, spad_addr=address, row_stride=row_stride, tag=index)
                for index, (half, slot_fmt, out_fmt, address, row_stride) in enumerate(packs)]
    await env.run_stream(commands)
    await env.dma_copy(0x300000, 0x10000, spad - 0x10000, store=True)
    await env.wait_idle()

    # the case must hold every edge it is written for
    fp16_slots = env.model.acc[0, :8] & 0xFFFFFFFF
    exponent = fp16_slots >> 23 & 0xFF
    edges = {"NaN": np.count_nonzero((exponent == 255) & (fp16_slots & 0x7F0000 != 0)),
             "infinity": np.count_nonzero((exponent == 255) & (fp16_slots & 0x7FFFFF == 0)),
             "FP16 exponent 31": np.count_nonzero(fp16_slots >> 26 & 0x1F == 31),
             "BF16 slot with a nonzero low half": np.count_nonzero(env.model.acc[1, :8] & 0xFFFF)}
    env.log.info("edge slots: %s", {name: int(count) for name, count in edges.items()})
    for name, count in edges.items():
        if count == 0:
            env.fail(f"the accumulator holds no {name} slot, the case does not reach it")

    # the outputs against ml-dtypes, from the model's slots
    image = env.axi.image()
    mismatches = []
    slot_names = {mm.ACC_FP32: "FP32", mm.ACC_BF16: "BF16", mm.ACC_FP16: "FP16"}
    out_names = {mm.OUT_FP32: "FP32", mm.OUT_BF16: "BF16", mm.OUT_FP16: "FP16", mm.OUT_E4M3: "E4M3",
                 mm.OUT_E5M2: "E5M2"}
    for half, slot_fmt, out_fmt, address, row_stride in packs:
        width = mm.OUT_BYTES[out_fmt]
        slots = env.model.acc[half, :8].reshape(8 * ROWS, 16)
        expected = reference_pack(slots, slot_fmt, out_fmt)
        base = 0x300000 + address - 0x10000
        rows = image[base:base + 8 * ROWS * row_stride].reshape(8 * ROWS, row_stride)[:, :16 * width]
        observed = rows.copy().view({1: np.uint8, 2: np.uint16, 4: np.uint32}[width]).astype(np.int64)
        wrong = np.argwhere(observed != expected)
        label = f"half {half} slot {slot_names[slot_fmt]} to {out_names[out_fmt]}"
        lines = [f"{label}: slot {slots[r, c]:08x} at ({r}, {c}): expected {expected[r, c]:0{2 * width}x} "
                 f"observed {observed[r, c]:0{2 * width}x}" for r, c in wrong]
        for line in lines[:12]:
            env.log.error("%s", line)
        mismatches += lines
        if len(wrong):
            env.fail(f"{label}: {len(wrong)} of {expected.size} outputs differ from ml-dtypes")
        else:
            env.log.info("%s: %d outputs match ml-dtypes", label, expected.size)
    if mismatches:
        env.log.error("every mismatch is listed in %s", write_report("pack_outcomes.txt", mismatches))
    await env.check("pack_outcomes", final=True)
    env.finish()


# pytest entry points: the shared top-level build, one simulator run per test

def run_datamove(testcase):
    run_top_level("test_datamove", testcase, CASES[testcase]["seed"], ROWS)


def test_dma_round_trip():
    run_datamove("dma_round_trip")


def test_dma_bursts():
    run_datamove("dma_bursts")


def test_dma_outstanding():
    run_datamove("dma_outstanding")


def test_dma_load_store_overlap():
    run_datamove("dma_load_store_overlap")


def test_dma_errors_concurrent():
    run_datamove("dma_errors_concurrent")


def test_pack_outcomes():
    run_datamove("pack_outcomes")

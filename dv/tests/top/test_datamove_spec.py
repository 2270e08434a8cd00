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
from mxu_env import CTRL_RUN, MxuEnv, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from test_datamove import AxiMonitor, expected_bursts, hold_channel, release_channel  # noqa: E402

mm = env_module.mm
ROWS = streams.ROWS
SEEDS = {
    "axi_handshake_rules": 9101,
    "directions_independent": 9202,
    "load_store_granules": 9303,
    "unpack_stride_rates": 9404,
    "requester_alone": 9505,
    "dma_wrap_records": 9606,
    "dma_random_stream": 9707,
    "unpack_random_layouts": 9808,
}

# rules of the Interface chapter
GRANULE = 16
BANKS = 32
BANK_BYTES = GRANULE * BANKS
MAX_OUTSTANDING = 16
VALID = 1 << 31
IRQ_DONE_DMA = 1
IRQ_ALL = 0x1FF
PERF_BUSY_UNPACK_A = 7
PERF_CONFLICT = env_module.PERF_CONFLICT

# full-rate values of (row_stride / 16) mod 32, as the table of the Scratchpad banks section lists them
FULL_RATE = {
    mm.IN_FP32: set(range(4, 29)),
    mm.IN_BF16: set(range(BANKS)) - {0, 1, 11, 16, 21, 31},
    mm.IN_FP16: set(range(BANKS)) - {0, 1, 11, 16, 21, 31},
    mm.IN_INT8: {value for value in range(BANKS) if value % 8},
    mm.IN_E4M3: set(range(BANKS)) - {0, 16},
}
ROWS_PER_CYCLE = {mm.IN_FP32: 2, mm.IN_BF16: 4, mm.IN_FP16: 4, mm.IN_INT8: 8, mm.IN_E4M3: 4}
FORMAT_NAMES = {mm.IN_FP32: "FP32", mm.IN_BF16: "BF16", mm.IN_FP16: "FP16", mm.IN_INT8: "INT8", mm.IN_E4M3: "E4M3",
                mm.IN_E5M2: "E5M2"}
ACC_OF_OPERAND = {mm.OPND_EXP8: mm.ACC_FP32, mm.OPND_FP16: mm.ACC_FP32, mm.OPND_INT8: mm.ACC_INT32}

# AXI payload signals that must hold while VALID waits for READY
PAYLOADS = {
    "AR": ("arvalid", "arready", ("araddr", "arlen", "arsize", "arburst", "arid", "arlock", "arcache", "arprot",
                                  "arqos")),
    "AW": ("awvalid", "awready", ("awaddr", "awlen", "awsize", "awburst", "awid", "awlock", "awcache", "awprot",
                                  "awqos")),
    "W": ("wvalid", "wready", ("wdata", "wstrb", "wlast")),
}


def make_env(dut, name, **options):
    return MxuEnv(dut, SEEDS[name], name=name, rows=ROWS, **options)


def random_bytes(env, count):
    return env.np_rng.integers(0, 256, count, dtype=np.uint8).tobytes()


class HandshakeCheck:
    """AR, AW and W sampled mid-cycle: a VALID that waits for READY stays high with its payload unchanged."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.waiting = {channel: None for channel in PAYLOADS}
        self.stalls = {channel: 0 for channel in PAYLOADS}
        self.handshakes = {channel: 0 for channel in PAYLOADS}
        self.errors = []
        self.task = cocotb.start_soon(self._run())

    def _payload(self, names):
        return tuple(int(getattr(self.dut, f"m_axi_{name}").value) for name in names)

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not int(dut.rst_n.value):
                self.waiting = {channel: None for channel in PAYLOADS}
                continue
            for channel, (valid_name, ready_name, names) in PAYLOADS.items():
                valid = int(getattr(dut, f"m_axi_{valid_name}").value)
                ready = int(getattr(dut, f"m_axi_{ready_name}").value)
                held = self.waiting[channel]
                payload = self._payload(names) if valid else None
                if held is not None:
                    if not valid:
                        self._error(f"{channel}VALID dropped at cycle {self.env.cycle} before its handshake")
                    elif payload != held:
                        changed = [name for name, old, new in zip(names, held, payload) if old != new]
                        self._error(f"{channel} payload changed while VALID waited, cycle {self.env.cycle}: "
                                    f"{', '.join(changed)}")
                self.waiting[channel] = payload if valid and not ready else None
                self.handshakes[channel] += valid and ready
                if valid and not ready:
                    self.stalls[channel] += 1

    def _error(self, message):
        if len(self.errors) < 20:
            self.env.log.error("handshake: %s", message)
        self.errors.append(message)

    def finish(self, least_stalls=0):
        self.task.cancel()
        self.env.log.info("cycles of VALID waiting for READY: %s", self.stalls)
        for channel, count in self.stalls.items():
            if count < least_stalls:
                self.env.fail(f"{channel}VALID waited for READY in only {count} cycles, the case needs {least_stalls}")
        if self.errors:
            self.env.fail(f"{len(self.errors)} handshake faults, first: {self.errors[0]}")


async def expect_register(env, name, expected, index=0):
    value = await env.read(reg(name, index))
    if value != expected:
        env.fail(f"{name}[{index}] {value:#x}, expected {expected:#x}")


async def first_cycle(env, predicate, limit):
    """Cycles until predicate() holds at a falling edge, or None after limit cycles."""
    for count in range(limit):
        await FallingEdge(env.dut.clk)
        if predicate():
            return count
    return None


# AXI handshake dependencies and held channels

@cocotb.test()
async def axi_handshake_rules(dut):
    """WVALID may not wait for AWREADY nor AWVALID for WREADY, and every VALID holds its payload until READY."""
    env = make_env(dut, "axi_handshake_rules", backpressure=0)
    monitor = AxiMonitor(env)
    check = HandshakeCheck(env)
    await env.start()
    await env.preload([(0x00000, random_bytes(env, 0x8000))])
    write_if = env.axi.write_if
    write_if.w_channel.queue_occupancy_limit = 64
    write_if.b_channel.queue_occupancy_limit = 64

    # stores whose first burst starts in the upper half of a beat, crosses 4 KiB, is one granule or is long
    shapes = ((0x300010, 0x00000, 0x230, 2, 0x1000), (0x301FC0, 0x01000, 0x100, 1, 0), (0x303000, 0x02000, 16, 3, 0x40),
              (0x304000, 0x03000, 0x800, 2, 0x1000))
    for held_name, held, other in (("AW", write_if.aw_channel, "W"), ("W", write_if.w_channel, "AW")):
        for index, (axi_addr, spad_addr, row_bytes, rows, axi_stride) in enumerate(shapes):
            axi_addr += 0x10000 * (held_name == "W")
            hold_channel(held)
            before = dict(check.handshakes)
            await env.push(mm.dma(dir_store=1, axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=row_bytes, rows=rows,
                                  axi_stride=axi_stride, spad_stride=row_bytes, tag=index))
            passed = await first_cycle(env, lambda: check.handshakes[other] > before[other], 400)
            await ClockCycles(dut.clk, 20)
            moved = check.handshakes[other] - before[other]
            env.log.info("%s held, store %d: %d %s handshakes, the first within %s cycles of the push", held_name,
                         index, moved, other, passed)
            if check.handshakes[held_name] != before[held_name]:
                env.fail(f"store {index}: a {held_name} handshake while {held_name}READY was held low")
            if passed is None:
                env.fail(f"store {index} ({row_bytes} bytes at {axi_addr:#x}) with {held_name}READY held low: "
                         f"no {other} handshake within 400 cycles, so {other}VALID waits for {held_name}READY")
            release_channel(held)
            await env.wait_idle()
        monitor.check_idle(f"{held_name} held")

    # mixed traffic with random stalls, and each channel held long in the middle of it
    write_if.w_channel.queue_occupancy_limit = 2
    for round_index, channel in enumerate(env.axi.channels):
        env.axi.set_stalls(env.rng, [0.5] * 5)
        commands = []
        for index in range(3):
            offset = 0x2000 * index + 0x10 * int(env.rng.randint(0, 3))
            commands.append(mm.dma(dir_store=0, axi_addr=0x100000 + 0x8000 * round_index + offset,
                                   spad_addr=0x10000 + 0x4000 * round_index + 0x1000 * index, row_bytes=0x3F0, rows=3,
                                   axi_stride=0x400, spad_stride=0x400, tag=0x20 + index))
            commands.append(mm.dma(dir_store=1, axi_addr=0x380000 + 0x8000 * round_index + offset,
                                   spad_addr=0x1000 * index + 0x10, row_bytes=0x3F0, rows=3, axi_stride=0x400,
                                   spad_stride=0x400, tag=0x30 + index))
        await env.push_all(commands[:2])
        await ClockCycles(dut.clk, env.rng.randint(5, 40))
        hold_channel(channel)
        await env.push_all(commands[2:])
        await ClockCycles(dut.clk, 300)
        env.axi.set_stalls(env.rng, [0.5] * 5)
        await env.wait_idle()
        monitor.check_idle(f"channel {round_index} held")
    env.axi.set_stalls(env.rng, [0.0] * 5)
    await env.check("axi_handshake_rules", final=True)
    check.finish(least_stalls=100)
    monitor.finish()
    env.finish()


# the two directions progress independently

@cocotb.test()
async def directions_independent(dut):
    """With R held a later store finishes its transfers, with B held a later load does, and neither completes first."""
    env = make_env(dut, "directions_independent", backpressure=0)
    monitor = AxiMonitor(env)
    await env.start()
    await env.preload([(0x00000, random_bytes(env, 0x10000))])
    write_if, read_if = env.axi.write_if, env.axi.read_if
    write_if.b_channel.queue_occupancy_limit = 256
    await env.sem_write(1, 0, 15)
    await env.sem_write(2, 0, 15)

    def long_transfer(store, tag):
        return mm.dma(dir_store=store, axi_addr=0x100000 + 0x200000 * store + 0x10000 * (tag & 0xF),
                      spad_addr=0x0 if store else 0x20000, row_bytes=512, rows=40, axi_stride=0x400, spad_stride=512,
                      tag=tag)

    def short_transfer(store, tag, semaphore):
        return mm.dma(dir_store=store, axi_addr=0x180000 + 0x200000 * store + 0x4000 * (tag & 0xF),
                      spad_addr=0x40000 if not store else 0x1000, row_bytes=1024, rows=4, axi_stride=0x800,
                      spad_stride=1024, post_en=1, post_sem=semaphore, irq=1, tag=tag)

    def finished(channel, mark):
        return len(monitor.requests[channel]) - mark[channel] - len(monitor.outstanding[channel])

    for held_name, held, earlier_store, semaphore in (("R", read_if.r_channel, 0, 1), ("B", write_if.b_channel, 1, 2)):
        tag = 0x40 + 2 * semaphore
        first = long_transfer(earlier_store, tag)
        second = short_transfer(1 - earlier_store, tag + 1, semaphore)
        channel = "AW" if second.dir_store else "AR"
        bursts = len(expected_bursts(second))
        await env.write_ok(reg("IRQ_STATUS"), IRQ_ALL)
        hold_channel(held)
        mark = monitor.mark()
        await env.push(first)
        await env.push(second)
        done = await first_cycle(env, lambda: finished(channel, mark) == bursts, 5000)
        await ClockCycles(dut.clk, 100)
        waiting = len(monitor.outstanding["AW" if earlier_store else "AR"])
        env.log.info("%s held: the later %s finished its %d bursts after %s cycles, %d bursts of the earlier command "
                     "outstanding", held_name, "store" if second.dir_store else "load", bursts, done, waiting)
        if done is None:
            env.fail(f"{held_name} held: the later command answered {finished(channel, mark)} of its {bursts} bursts")
        if waiting != MAX_OUTSTANDING:
            env.fail(f"{held_name} held: {waiting} bursts of the earlier command outstanding, expected exactly "
                     f"{MAX_OUTSTANDING}")
        last = await env.read(reg("LAST_TAG", 0))
        post = await env.read(reg("SEM", semaphore))
        irq = await env.read(reg("IRQ_STATUS"))
        if last & 0xFF in (first.tag, second.tag) or post & 0xF or irq & IRQ_DONE_DMA:
            env.fail(f"{held_name} held: LAST_TAG[0] {last:#x}, SEM[{semaphore}] {post:#x}, IRQ_STATUS {irq:#x} "
                     f"before the earlier command completed")
        release_channel(held)
        await env.wait_idle()
        last = await env.read(reg("LAST_TAG", 0))
        post = await env.read(reg("SEM", semaphore))
        irq = await env.read(reg("IRQ_STATUS"))
        if last != VALID | second.tag or post & 0xF != env.model.sem_value[semaphore] or not irq & IRQ_DONE_DMA:
            env.fail(f"{held_name} released: LAST_TAG[0] {last:#x}, SEM[{semaphore}] {post:#x}, IRQ_STATUS {irq:#x}, "
                     f"expected tag {second.tag:#x} and {env.model.sem_value[semaphore]} posts")
        await env.check(f"directions_independent_{held_name}")

    # stores that finish behind a held load complete, post and log their errors after it, in queue order
    await env.sem_write(3, 0, 15)
    errors = ((0x160000, 0x160020, mm.RESP_SLVERR), (0x3A1000, 0x3A1020, mm.RESP_DECERR),
              (0x3A30E0, 0x3A3100, mm.RESP_SLVERR))
    for start, end, resp in errors:
        env.axi.errors.ranges.append((start, end, resp))
        env.model.add_axi_error(start, end, resp)
    load = mm.dma(dir_store=0, axi_addr=0x160000, spad_addr=0x48000, row_bytes=0x400, rows=2, axi_stride=0x1000,
                  spad_stride=0x400, post_en=1, post_sem=3, tag=0x70)
    stores = [mm.dma(dir_store=1, axi_addr=0x3A0000 + 0x1000 * index, spad_addr=0x2000 + 0x100 * index, row_bytes=0x100,
                     rows=1, post_en=1, post_sem=3, tag=0x71 + index) for index in range(4)]
    hold_channel(read_if.r_channel)
    mark = monitor.mark()
    await env.push_all([load] + stores)
    done = await first_cycle(env, lambda: finished("AW", mark) == len(stores), 3000)
    posts = await env.read(reg("SEM", 3))
    records = await env.read(reg("DMA_ERR_STATUS"))
    last = await env.read(reg("LAST_TAG", 0))
    env.log.info("R held: %d of %d later stores answered (after %s cycles), SEM[3] %#x, DMA_ERR_STATUS %#x, "
                 "LAST_TAG[0] %#x", finished("AW", mark), len(stores), done, posts, records, last)
    if posts & 0xF or records or last & 0xFF >= 0x70:
        env.fail(f"R held: SEM[3] {posts:#x}, DMA_ERR_STATUS {records:#x}, LAST_TAG[0] {last:#x} before the held load "
                 f"completed")
    release_channel(read_if.r_channel)
    await env.wait_idle()
    expected = env.model.status.dma_errors[-3:]
    if [record.tag for record in expected] != [0x70, 0x72, 0x74]:
        env.fail(f"the model logs the tags {[hex(record.tag) for record in expected]}, the case means 0x70, 0x72, 0x74")
    status = await env.read(reg("DMA_ERR_STATUS"))
    if status != len(expected):
        env.fail(f"DMA_ERR_STATUS {status:#x}, expected {len(expected)} records")
    for index, record in enumerate(expected):
        info = await env.read(reg("DMA_ERR_INFO"))
        low = await env.read(reg("DMA_ERR_ADDR_LO"))
        if (info & 0x3FF, low) != (record.tag | record.resp << 8, record.addr):
            env.fail(f"record {index}: INFO {info:#x} ADDR_LO {low:#x}, expected tag {record.tag:#x} resp "
                     f"{record.resp} addr {record.addr:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    await expect_register(env, "SEM", env.model.sem_value[3] | 15 << 8, 3)
    await expect_register(env, "LAST_TAG", VALID | stores[-1].tag, 0)
    await env.check("directions_independent_held")

    # each direction fills its own limit with both response channels held
    hold_channel(read_if.r_channel)
    hold_channel(write_if.b_channel)
    await env.push(long_transfer(0, 0x50))
    await env.push(long_transfer(1, 0x51))
    full = await first_cycle(env, lambda: [len(monitor.outstanding[c]) for c in ("AR", "AW")] == [MAX_OUTSTANDING] * 2,
                             5000)
    await ClockCycles(dut.clk, 100)
    levels = [len(monitor.outstanding[c]) for c in ("AR", "AW")]
    env.log.info("R and B held: %s bursts outstanding (AR, AW), both at the limit after %s cycles", levels, full)
    if full is None or levels != [MAX_OUTSTANDING, MAX_OUTSTANDING]:
        env.fail(f"R and B held: {levels} read and write bursts outstanding, expected {MAX_OUTSTANDING} each")

    # with run clear the engine is quiet only once no burst is outstanding
    await env.write_ok(reg("CTRL"), 0)
    status = await env.read(reg("STATUS"))
    if status & (env_module.STATUS_IDLE | env_module.STATUS_QUIET):
        env.fail(f"R and B held, run clear: STATUS {status:#x} reads idle or quiet with bursts outstanding")
    release_channel(read_if.r_channel)
    release_channel(write_if.b_channel)
    await env.wait_idle(mask=env_module.STATUS_QUIET)
    if any(monitor.outstanding[c] for c in ("AR", "AW")):
        env.fail(f"STATUS reads quiet with {[len(monitor.outstanding[c]) for c in ('AR', 'AW')]} bursts outstanding")
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.check("directions_independent", final=True)
    monitor.finish()
    env.finish()


# a load and a store on the same granules

@cocotb.test()
async def load_store_granules(dut):
    """A store that reads granules a load is writing sends each granule whole, either its old or its new value."""
    env = make_env(dut, "load_store_granules", backpressure=0)
    monitor = AxiMonitor(env)
    await env.start()
    rng = env.np_rng
    mixed = 0
    for round_index in range(12):
        rows = int(rng.integers(4, 13))
        row_bytes = GRANULE * int(rng.integers(8, 49))
        spad_stride = row_bytes + GRANULE * int(rng.integers(0, 5))
        spad = 0x10000 * (round_index % 4) + GRANULE * int(rng.integers(0, 64))
        source = 0x100000 + 0x20000 * (round_index % 4) + GRANULE * int(rng.integers(0, 64))
        target = 0x300000 + 0x20000 * (round_index % 4) + GRANULE * int(rng.integers(0, 64))
        axi_stride = row_bytes + 32 * int(rng.integers(0, 4))
        load_first = bool(round_index % 2)
        downwards = round_index % 4 >= 2
        old = random_bytes(env, (rows - 1) * spad_stride + row_bytes)
        await env.preload([(spad, old)])
        new = random_bytes(env, (rows - 1) * axi_stride + row_bytes)
        env.stage_axi(source, new)

        # the command that starts first is slowed on its data channel, so the other one overtakes it
        env.axi.set_stalls(env.rng, [0.0, 0.0, 0.0, 0.0, 0.6] if load_first else [0.0, 0.6, 0.0, 0.0, 0.0])

        # a store that walks downwards (a stride that wraps) meets the load from the other end
        order = list(range(rows - 1, -1, -1)) if downwards else list(range(rows))
        load = mm.dma(dir_store=0, axi_addr=source, spad_addr=spad, row_bytes=row_bytes, rows=rows,
                      axi_stride=axi_stride, spad_stride=spad_stride, tag=2 * round_index)
        store = mm.dma(dir_store=1, axi_addr=target, spad_addr=(spad + order[0] * spad_stride) % mm.SPAD_BYTES,
                       row_bytes=row_bytes, rows=rows, axi_stride=row_bytes,
                       spad_stride=(-spad_stride if downwards else spad_stride) % mm.SPAD_BYTES,
                       tag=2 * round_index + 1)
        await env.run_stream([load, store] if load_first else [store, load])
        monitor.check_idle(f"round {round_index}")

        image = env.axi.image()
        counts = {"old": 0, "new": 0, "same": 0}
        for position, r in enumerate(order):
            for offset in range(0, row_bytes, GRANULE):
                seen = bytes(image[target + position * row_bytes + offset:][:GRANULE])
                before = old[r * spad_stride + offset:][:GRANULE]
                after = new[r * axi_stride + offset:][:GRANULE]
                if before == after:
                    counts["same"] += 1
                elif seen == before:
                    counts["old"] += 1
                elif seen == after:
                    counts["new"] += 1
                else:
                    address = spad + r * spad_stride + offset
                    env.fail(f"round {round_index} row {r} granule at spad {address:#x}: stored {seen.hex()}, neither "
                             f"its old value {before.hex()} nor the loaded {after.hex()}")
        env.log.info("round %d (%s first, store %s): %d rows of %d bytes, granules stored old %d, new %d",
                     round_index, "load" if load_first else "store", "downwards" if downwards else "upwards", rows,
                     row_bytes, counts["old"], counts["new"])
        mixed += counts["old"] > 0 and counts["new"] > 0

        # the store's bytes are checked above, since the model orders the two commands
        env.model.axi_defined[target:target + rows * row_bytes] = False
    env.log.info("%d of 12 rounds stored old and new granules together", mixed)
    if mixed < 4:
        env.fail(f"only {mixed} rounds stored old and new granules together, the case must race in at least 4")
    env.axi.set_stalls(env.rng, [0.0] * 5)
    await env.check("load_store_granules", final=True)
    monitor.finish()
    env.finish()


# unpack rates at every row stride

def full_rate_strides(row_bytes, rows_together):
    """(row_stride / 16) mod 32 values at which no two rows read together share a bank, from the bank rule."""
    granules = row_bytes // GRANULE
    result = set()
    for value in range(BANKS):
        shared = False
        for distance in range(1, rows_together):
            offset = distance * value % BANKS
            if offset < granules or offset > BANKS - granules:
                shared = True
        if not shared:
            result.add(value)
    return result


def clear_scale_addr(spad_addr, row_stride, search=0x60000):
    """A scale_addr that puts no FP8 scale granule in the bank of a row read with it, nor two granules of one read in
    one bank, for groups of four consecutive rows of a tile, or None."""
    rows_together = ROWS_PER_CYCLE[mm.IN_E4M3]
    for scale_addr in range(search, search + BANK_BYTES, GRANULE):
        clear = True
        for first in range(0, 16, rows_together):
            banks = []
            for row in range(first, first + rows_together):
                offset = row * row_stride
                granules = {(scale_addr + ((offset + byte) >> 5)) >> 4 for byte in range(GRANULE)}
                banks += [(spad_addr + offset) // GRANULE % BANKS] + [granule % BANKS for granule in granules]
            clear &= len(set(banks)) == len(banks)
        if clear:
            return scale_addr
    return None


async def busy_and_conflicts(env, command, busy_index):
    before = [await env.read(reg("PERF", n)) for n in (busy_index, PERF_CONFLICT)]
    await env.push(command)
    await env.wait_idle()
    after = [await env.read(reg("PERF", n)) for n in (busy_index, PERF_CONFLICT)]
    return [(b - a) % (1 << 32) for a, b in zip(before, after)]


@cocotb.test()
async def unpack_stride_rates(dut):
    """Each unpacker alone at every row stride: full rate where the table allows it, never below one row per cycle,
    and no scratchpad conflict."""
    env = make_env(dut, "unpack_stride_rates", backpressure=0)
    await env.start()
    await env.preload([(0x00000, random_bytes(env, 0x10000))])
    for in_fmt, rows_together in ROWS_PER_CYCLE.items():
        derived = full_rate_strides(16 * mm.IN_BYTES[in_fmt], rows_together)
        if derived != FULL_RATE[in_fmt]:
            env.fail(f"{FORMAT_NAMES[in_fmt]}: the bank rule gives the full-rate values {sorted(derived)}, the table "
                     f"{sorted(FULL_RATE[in_fmt])}")

    steps = (1, 5)
    formats = (mm.IN_FP32, mm.IN_BF16, mm.IN_INT8)
    cases = [(unit_b, in_fmt, 16 * value, False, 0) for unit_b in (0, 1) for in_fmt in formats
             for value in range(BANKS)]
    cases += [(unit_b, in_fmt, stride, False, 0) for unit_b in (0, 1) for in_fmt in formats
              for stride in (0x200, 0x610)]
    cases += [(0, mm.IN_FP16, 16 * value, True, 0) for value in range(0, BANKS, 3)]
    cases += [(0, mm.IN_FP32, 16 * value, True, 0) for value in range(1, BANKS, 5)]

    # FP8 rows of the full-rate table, each at the shortest stride of its bank offset whose scale granules can be
    # kept clear of the rows read with them
    for value in sorted(FULL_RATE[mm.IN_E4M3]):
        for row_stride in range(BANK_BYTES + GRANULE * value, 8 * BANK_BYTES, BANK_BYTES):
            scale_addr = clear_scale_addr(0x100, row_stride)
            if scale_addr is not None:
                cases.append((0, mm.IN_E4M3, row_stride, False, scale_addr))
                break
        else:
            env.fail(f"no E4M3 row stride with (row_stride / 16) mod 32 = {value} keeps its scale granules clear")
    summary = []
    for unit_b, in_fmt, row_stride, transpose, scale_addr in cases:
        # rows are read together only within one tile (16 rows) or block (ROWS rows)
        rows, count = (ROWS, 8) if unit_b else (16, 4)
        rows_together = min(ROWS_PER_CYCLE[in_fmt], rows)
        row_bytes = 16 * mm.IN_BYTES[in_fmt]
        busy = []
        for k_steps in steps:
            command = mm.unpack(unit_b=unit_b, in_fmt=in_fmt, transpose=int(transpose), release_step=0,
                                spad_addr=0x100, row_stride=row_stride, scale_addr=scale_addr,
                                slot_stride=0 if scale_addr else 0x2000 if unit_b else 0x3000,
                                step_stride=0 if scale_addr else 0x40, count=count, k_steps=k_steps, tag=k_steps)
            cycles, conflicts = await busy_and_conflicts(env, command, PERF_BUSY_UNPACK_A + unit_b)
            busy.append(cycles)
            if conflicts:
                env.fail(f"unpacker {'AB'[unit_b]} {FORMAT_NAMES[in_fmt]} row stride {row_stride:#x}: {conflicts} "
                         f"scratchpad conflict cycles with the unpacker alone")
        added = busy[1] - busy[0]
        extra_steps = steps[1] - steps[0]
        full = row_stride // GRANULE % BANKS in FULL_RATE[in_fmt]
        per_step = count * -(-rows // rows_together) if full else count * rows
        bound = extra_steps * per_step
        name = f"unpacker {'AB'[unit_b]} {FORMAT_NAMES[in_fmt]}{' transposed' if transpose else ''}"
        summary.append(f"{'AB'[unit_b]} {FORMAT_NAMES[in_fmt]}{' T' if transpose else ''} {row_stride:#x}: {added}")
        if added > bound:
            env.fail(f"{name} row stride {row_stride:#x}: {extra_steps} more steps of {count * rows * row_bytes} bytes "
                     f"took {added} more busy cycles, at most {bound} at {rows_together if full else 1} rows per cycle")
    env.log.info("busy cycles of four more steps: %s", ", ".join(summary))
    env.finish()


# a requester alone never meets a conflict

@cocotb.test()
async def requester_alone(dut):
    """DMA, unpacker B and pack, each alone at row strides that share banks, count no scratchpad conflict, two
    requesters on the same banks do, and a load and a store share the DMA's requester in turns."""
    env = make_env(dut, "requester_alone", backpressure=0.2)
    await env.start()
    await env.preload([(0x00000, random_bytes(env, 0x8000))])
    await env.sem_write(3, 0, 15)

    # a short MATMUL writes every block that the packs read, so their outputs are defined
    a_bits = streams.float_bits(env.np_rng, (16, 64), mm.IN_BF16)
    b_bits = streams.float_bits(env.np_rng, (8 * ROWS, 16), mm.IN_BF16)
    gemm = streams.Gemm(8 * ROWS, 64, 16, a_addr=0x40000, a_stride=128, b_addr=0x44000, b_stride=32,
                        c_addr=0x48000, c_stride=256)
    await env.preload([(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))])
    await env.run_stream(streams.gemm_stream(gemm, math_post=3, pack_wait=3))

    def load(spad_addr, stride, tag):
        return mm.dma(dir_store=0, axi_addr=0x100000 + 0x8000 * (tag & 7), spad_addr=spad_addr, row_bytes=64, rows=32,
                      axi_stride=0x400, spad_stride=stride, tag=tag)

    def store(spad_addr, stride, tag):
        return mm.dma(dir_store=1, axi_addr=0x300000 + 0x8000 * (tag & 7), spad_addr=spad_addr, row_bytes=64,
                      rows=32, axi_stride=0x400, spad_stride=stride, tag=tag)

    def unpack_b(stride, tag):
        return mm.unpack(unit_b=1, in_fmt=mm.IN_BF16, release_step=0, spad_addr=0x0, row_stride=stride,
                         slot_stride=0x40, step_stride=0x20, count=8, k_steps=4, tag=tag)

    def pack(stride, out_fmt, tag, spad_addr=0x20000):
        return mm.pack(half=0, slot_fmt=mm.ACC_FP32, out_fmt=out_fmt, acc_base=0, m_count=8, n_count=4, m_stride=4,
                       n_stride=1, spad_addr=spad_addr, row_stride=stride, tag=tag)

    alone = [
        ("load at 512 bytes", [load(0x10000, 0x200, 1)]),
        ("store at 512 bytes", [store(0x0, 0x200, 2)]),
        ("load and store at 512 bytes", [load(0x10000, 0x200, 3), store(0x0, 0x200, 4)]),
        ("load and store at 0x210 bytes", [load(0x10000, 0x210, 5), store(0x0, 0x210, 6)]),
        ("unpacker B at 512 bytes", [unpack_b(0x200, 7)]),
        ("unpacker B at 0x210 bytes", [unpack_b(0x210, 8)]),
        ("FP32 pack at 512 bytes", [pack(0x200, mm.OUT_FP32, 9)]),
        ("BF16 pack at 0x210 bytes", [pack(0x210, mm.OUT_BF16, 10)]),
        ("E4M3 pack at 1024 bytes", [pack(0x400, mm.OUT_E4M3, 11)]),
    ]
    together = [
        ("pack and load at 512 bytes", [pack(0x200, mm.OUT_FP32, 12, spad_addr=0x30000), load(0x38000, 0x200, 13)]),
        ("unpacker B and store at 512 bytes", [unpack_b(0x200, 14), store(0x0, 0x200, 15)]),
    ]
    for label, commands in alone + together:
        before = await env.read(reg("PERF", PERF_CONFLICT))
        await env.write_ok(reg("CTRL"), 0)
        await env.push_all(commands)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        await env.wait_idle()
        conflicts = (await env.read(reg("PERF", PERF_CONFLICT)) - before) % (1 << 32)
        shared = (label, commands) in together
        env.log.info("%s: %d conflict cycles", label, conflicts)
        if shared and not conflicts:
            env.fail(f"{label}: no scratchpad conflict counted for two requesters on the same banks")
        if not shared and conflicts:
            env.fail(f"{label}: {conflicts} scratchpad conflict cycles with one requester alone")

    # a load and a store that both have beats take turns at the requester, one beat per cycle between them
    env.axi.set_stalls(env.rng, [0.0] * 5)
    beats = []

    async def count_beats():
        while True:
            await FallingEdge(dut.clk)
            beats.append((int(dut.m_axi_rvalid.value) & int(dut.m_axi_rready.value),
                          int(dut.m_axi_wvalid.value) & int(dut.m_axi_wready.value)))

    await env.write_ok(reg("CTRL"), 0)
    await env.push(mm.dma(dir_store=0, axi_addr=0x100000, spad_addr=0x50000, row_bytes=0x800, rows=16,
                          axi_stride=0x800, spad_stride=0x800, tag=16))
    await env.push(mm.dma(dir_store=1, axi_addr=0x3C0000, spad_addr=0x0, row_bytes=0x800, rows=16, axi_stride=0x800,
                          spad_stride=0x800, tag=17))
    counter = cocotb.start_soon(count_beats())
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.wait_idle()
    counter.cancel()
    reads = [cycle for cycle, (read, _) in enumerate(beats) if read]
    writes = [cycle for cycle, (_, write) in enumerate(beats) if write]
    first, last = max(reads[0], writes[0]) + 20, min(reads[-1], writes[-1]) - 20
    window = beats[first:last]
    read_beats, write_beats = sum(read for read, _ in window), sum(write for _, write in window)
    env.log.info("load and store together: %d R and %d W beats in %d cycles", read_beats, write_beats, len(window))
    if len(window) < 400 or min(read_beats, write_beats) < 0.48 * len(window) or \
            read_beats + write_beats > len(window) + 1:
        env.fail(f"load and store together: {read_beats} R and {write_beats} W beats in {len(window)} cycles, "
                 f"expected about one beat per cycle, half of them each")
    await env.check("requester_alone", final=True)
    env.finish()


# rows past the top of the AXI space

@cocotb.test()
async def dma_wrap_records(dut):
    """Rows that run past the top of the 48-bit AXI space, within a row or through the stride, continue at address 0,
    and an error there is recorded with the wrapped AxADDR."""
    env = make_env(dut, "dma_wrap_records")
    monitor = AxiMonitor(env)
    await env.start()
    await env.preload([(0x00000, random_bytes(env, 0x4000))])
    top = mm.AXI_SPACE
    for start, end, resp in ((0x0020, 0x0040, mm.RESP_SLVERR), (0x1040, 0x1060, mm.RESP_DECERR)):
        env.axi.errors.ranges.append((start, end, resp))
        env.model.add_axi_error(start, end, resp)
    commands = [
        mm.dma(dir_store=0, axi_addr=top - 0x30, spad_addr=0x8000, row_bytes=0x80, rows=2, axi_stride=0x1000,
               spad_stride=0x80, tag=0x61),
        mm.dma(dir_store=0, axi_addr=top - 0x1FC0, spad_addr=0x9000, row_bytes=0x40, rows=4, axi_stride=0x1000,
               spad_stride=0x40, tag=0x62),
        mm.dma(dir_store=1, axi_addr=top - 0x40, spad_addr=0x0100, row_bytes=0x80, rows=1, tag=0x63),
        mm.dma(dir_store=1, axi_addr=top - 0xF80, spad_addr=0x0200, row_bytes=0x40, rows=3, axi_stride=0x800,
               spad_stride=0x40, tag=0x64),
        mm.dma(dir_store=0, axi_addr=0x0080, spad_addr=0xA000, row_bytes=0x40, rows=1, tag=0x65),
    ]
    await env.run_stream(commands[:4])
    await env.run_stream(commands[4:])
    monitor.check_idle("dma_wrap_records")
    expected = env.model.status.dma_errors
    env.log.info("records expected: %s", [(hex(e.tag), e.resp, hex(e.addr)) for e in expected])
    if [e.addr for e in expected] != [0x0, 0x1040, 0x0]:
        env.fail(f"the model records the AxADDR {[hex(e.addr) for e in expected]}, the burst rules give 0x0, 0x1040 "
                 f"and 0x0")
    status = await env.read(reg("DMA_ERR_STATUS"))
    if status != len(expected):
        env.fail(f"DMA_ERR_STATUS {status:#x}, expected {len(expected)} records")
    for index, record in enumerate(expected):
        seen = await env.read_error_record()
        if seen != (record.tag, record.resp, record.addr):
            env.fail(f"error record {index}: tag {seen[0]:#x} resp {seen[1]} addr {seen[2]:#x}, expected tag "
                     f"{record.tag:#x} resp {record.resp} addr {record.addr:#x}")
        await env.write_ok(reg("DMA_ERR_POP"), 1)
    await env.check("dma_wrap_records", final=True)
    monitor.finish()
    env.finish()


# a long stream of short transfers

@cocotb.test()
async def dma_random_stream(dut):
    """Loads and stores of random shapes and alignments, a sixth of them failing on one beat, queued with run clear so
    that they run back to back, under random stalls, with every burst, byte and error record compared with the
    model."""
    env = make_env(dut, "dma_random_stream", backpressure=0)
    monitor = AxiMonitor(env)
    await env.start()
    rng = env.np_rng
    await env.preload([(0x00000, random_bytes(env, 0x20000))])
    for batch in range(4):
        env.axi.set_stalls(env.rng, [float(p) for p in rng.choice([0.0, 0.2, 0.5, 0.8], 5)])

        # every load writes scratchpad bytes of its own, and every store and every failing load uses AXI bytes of
        # its own, with a beat to spare on either side
        load_spad, store_axi, failing_axi = 0x40000, 0x300000 + 0x40000 * batch, 0x180000 + 0x10000 * batch
        commands = []
        records = len(env.model.status.dma_errors)
        for index in range(24):
            store = bool(rng.integers(0, 2))
            failing = rng.random() < 1 / 6
            rows = int(rng.integers(1, 7))
            row_bytes = GRANULE * int(rng.integers(1, 49))
            if store:
                axi_stride = row_bytes + GRANULE * int(rng.integers(0, 260))
                spad_stride = GRANULE * int(rng.integers(0, 80))
                axi_addr = store_axi + 32 + GRANULE * int(rng.integers(0, 300))
                spad_addr = GRANULE * int(rng.integers(0, 0x1800))
                store_axi = axi_addr + (rows - 1) * axi_stride + row_bytes + 32
            else:
                axi_stride = GRANULE * int(rng.integers(0, 300))
                spad_stride = row_bytes + GRANULE * int(rng.integers(0, 40))
                if failing:
                    axi_addr = failing_axi + 32 + GRANULE * int(rng.integers(0, 8))
                    failing_axi = axi_addr + (rows - 1) * axi_stride + row_bytes + 32
                else:
                    axi_addr = 0x100000 + GRANULE * int(rng.integers(0, 0x8000))
                spad_addr = load_spad + GRANULE * int(rng.integers(0, 40))
                load_spad = spad_addr + (rows - 1) * spad_stride + row_bytes
            if failing:
                row = int(rng.integers(0, rows))
                beat = (axi_addr + row * axi_stride + GRANULE * int(rng.integers(0, row_bytes // GRANULE))) & ~31
                resp = mm.RESP_SLVERR if rng.integers(0, 2) else mm.RESP_DECERR
                env.axi.errors.ranges.append((beat, beat + 32, resp))
                env.model.add_axi_error(beat, beat + 32, resp)
            commands.append(mm.dma(dir_store=int(store), axi_addr=axi_addr, spad_addr=spad_addr, row_bytes=row_bytes,
                                   rows=rows, axi_stride=axi_stride, spad_stride=spad_stride,
                                   tag=0x20 * batch + index))
        if load_spad > mm.SPAD_BYTES or store_axi > 0x300000 + 0x40000 * (batch + 1) or \
                failing_axi > 0x180000 + 0x10000 * (batch + 1):
            env.fail(f"batch {batch}: the transfers run past their areas")
        moved = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))
        await env.write_ok(reg("CTRL"), 0)
        await env.push_all(commands)
        await env.write_ok(reg("CTRL"), CTRL_RUN)
        cycles = await env.wait_idle()
        monitor.check_idle(f"batch {batch}")
        moved = (await env.read(reg("PERF", env_module.PERF_DMA_BYTES)) - moved) % (1 << 32)
        if moved != sum(c.rows * c.row_bytes for c in commands):
            env.fail(f"batch {batch}: PERF[11] counted {moved} bytes, the commands move "
                     f"{sum(c.rows * c.row_bytes for c in commands)}")

        # a record past the eighth is dropped and counted
        expected = env.model.status.dma_errors[records:]
        env.log.info("batch %d: %d loads and %d stores in %d cycles, %d failing", batch,
                     sum(1 for c in commands if not c.dir_store), sum(1 for c in commands if c.dir_store), cycles,
                     len(expected))
        status = await env.read(reg("DMA_ERR_STATUS"))
        if status != min(len(expected), 8) | (len(expected) > 8) << 8 | max(0, len(expected) - 8) << 16:
            env.fail(f"batch {batch}: DMA_ERR_STATUS {status:#x} after {len(expected)} failing commands")
        for index, record in enumerate(expected[:8]):
            info = await env.read(reg("DMA_ERR_INFO"))
            low = await env.read(reg("DMA_ERR_ADDR_LO"))
            if (info & 0x3FF, low) != (record.tag | record.resp << 8, record.addr):
                env.fail(f"batch {batch} record {index}: INFO {info:#x} ADDR_LO {low:#x}, expected tag {record.tag:#x} "
                         f"resp {record.resp} addr {record.addr:#x}")
            await env.write_ok(reg("DMA_ERR_POP"), 3)
        await env.check(f"dma_random_stream_{batch}")
    if len(env.model.status.dma_errors) < 8:
        env.fail(f"only {len(env.model.status.dma_errors)} failing commands in the stream")
    env.axi.set_stalls(env.rng, [0.0] * 5)
    await env.check("dma_random_stream", final=True)
    monitor.finish()
    env.finish()


# unpack addressing with random fields

# bytes whose every reading (BF16, FP16, FP32, E4M3, E5M2) is a finite value of moderate exponent
MODERATE_BYTES = np.concatenate([np.arange(0x38, 0x47), np.arange(0xB8, 0xC7)]).astype(np.uint8)
SCALE_AREA = 0x70000


def random_stride(rng, limit):
    """0, a multiple of 512, a short stride or any stride below limit, all multiples of 16."""
    kind = int(rng.integers(0, 4))
    if kind == 0:
        return 0
    if kind == 1:
        return min(BANK_BYTES * int(rng.integers(1, 4)), limit - GRANULE)
    if kind == 2:
        return GRANULE * int(rng.integers(1, 9))
    return GRANULE * int(rng.integers(1, limit // GRANULE))


@cocotb.test()
async def unpack_random_layouts(dut):
    """Both unpackers in every input format with random addresses, strides, slots, steps and transposition, read
    back element by element through ELWADD and compared with the model."""
    env = make_env(dut, "unpack_random_layouts", backpressure=0.2)
    await env.start()
    rng = env.np_rng
    image = MODERATE_BYTES[rng.integers(0, len(MODERATE_BYTES), mm.SPAD_BYTES)]
    image[SCALE_AREA:SCALE_AREA + 0x1000] = rng.integers(0x71, 0x7F, 0x1000)
    env.stage_axi(0x100000, image.tobytes())
    await env.dma_copy(0x100000, 0, mm.SPAD_BYTES, store=False)
    await env.wait_idle()
    env.model.spad_written[:] = False

    groups = 64 // ROWS
    formats = (mm.IN_BF16, mm.IN_FP16, mm.IN_FP32, mm.IN_E4M3, mm.IN_E5M2, mm.IN_INT8)
    for round_index in range(12):
        in_fmt = formats[round_index % len(formats)]
        opnd_fmt = streams.OPND_OF_INPUT[in_fmt]
        fp8 = in_fmt in (mm.IN_E4M3, mm.IN_E5M2)
        k_steps = int(rng.integers(1, 3))
        commands, shown = [], []
        for unit_b in (0, 1):
            slots = 8 if unit_b else 4
            count = int(rng.integers(1, slots + 1))
            first_slot = int(rng.integers(0, slots - count + 1))
            transpose = int(not unit_b and rng.integers(0, 2))

            # FP8 offsets stay within the scale area, other formats take any stride
            row_stride = random_stride(rng, 0x400 if fp8 else 0x8000)
            slot_stride = random_stride(rng, 0x2000 if fp8 else mm.SPAD_BYTES)
            step_stride = random_stride(rng, 0x4000 if fp8 else mm.SPAD_BYTES)
            fields = dict(spad_addr=GRANULE * int(rng.integers(0, mm.SPAD_BYTES // GRANULE)), row_stride=row_stride,
                          slot_stride=slot_stride, step_stride=step_stride,
                          scale_addr=SCALE_AREA + GRANULE * int(rng.integers(0, 0x80)))
            commands.append(mm.unpack(unit_b=unit_b, in_fmt=in_fmt, transpose=transpose, release_step=1,
                                      count=count, first_slot=first_slot, k_steps=k_steps,
                                      tag=0x10 * unit_b + round_index, **fields))
            shown.append(f"{'AB'[unit_b]} slots {first_slot}+{count}{' transposed' if transpose else ''} "
                         + " ".join(f"{name} {value:#x}" for name, value in fields.items()))

        # every row group of A and every B block, one step per accumulator half
        per_command = min(8, groups)
        for step in range(k_steps):
            for first in range(0, groups, per_command):
                commands.append(mm.math(op=mm.ELWADD, opnd_fmt=opnd_fmt, acc_fmt=ACC_OF_OPERAND[opnd_fmt], clear=1,
                                        release_step=int(first + per_command >= groups), passes=1, m_count=per_command,
                                        n_count=1, half=step, k_steps=1, acc_base=first, m_stride=1, a_base=first,
                                        a_stride=1, b_base=first % 8, b_stride=1, tag=0x40 + round_index))
        env.log.info("round %d, %s, %d steps: %s", round_index, FORMAT_NAMES[in_fmt], k_steps, "; ".join(shown))
        await env.run_stream(commands)
        defined = int(np.count_nonzero(env.model.acc_defined[:k_steps]))
        if defined < 16 * ROWS:
            env.fail(f"round {round_index}: only {defined} accumulator slots hold defined results to compare")
        await env.check(f"unpack_random_layouts_{round_index}")
    await env.check("unpack_random_layouts", final=True)
    env.finish()


# pytest entry points, on the build of test_top

def run_spec(testcase):
    run_top_level("test_datamove_spec", testcase, SEEDS[testcase], ROWS)


def test_axi_handshake_rules():
    run_spec("axi_handshake_rules")


def test_directions_independent():
    run_spec("directions_independent")


def test_load_store_granules():
    run_spec("load_store_granules")


def test_unpack_stride_rates():
    run_spec("unpack_stride_rates")


def test_requester_alone():
    run_spec("requester_alone")


def test_dma_wrap_records():
    run_spec("dma_wrap_records")


def test_dma_random_stream():
    run_spec("dma_random_stream")


def test_unpack_random_layouts():
    run_spec("unpack_random_layouts")

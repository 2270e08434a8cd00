import os
import random
import sys
from collections import deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
from mxu_runner import REPO, read_filelist, run  # noqa: E402

# the bank count of the build under test, which the runner passes on to the simulation
DEFAULT_BANKS = 32
BANKS = int(os.environ.get("MXU_SPAD_BANKS", DEFAULT_BANKS))
BANK_BITS = BANKS.bit_length() - 1
ROW_BITS = 6
ROWS_PER_BANK = 1 << ROW_BITS
GADDR_W = 15
ALIAS_BITS = GADDR_W - BANK_BITS - ROW_BITS
GRANULE_W = 128
LAYOUT_BANKS = 2
READ_LATENCY = 3
FAIRNESS_CYCLES = 4
MAX_ERRORS = 5


def granule_address(bank, row, alias=0):
    return (alias << (BANK_BITS + ROW_BITS)) | (row << BANK_BITS) | bank


def storage_index(gaddr):
    return gaddr & ((1 << (BANK_BITS + ROW_BITS)) - 1)


def pack_fields(values, width):
    word = 0
    for position, value in enumerate(values):
        word |= value << (position * width)
    return word


def unpack_fields(word, count, width):
    mask = (1 << width) - 1
    return [(word >> (position * width)) & mask for position in range(count)]


class Requester:
    def __init__(self, name, width, writes):
        self.name = name
        self.width = width
        self.writes = writes
        self.we = 0
        self.slots = {}

    def free_positions(self):
        return [p for p in range(self.width) if p not in self.slots]

    def used_banks(self):
        return {gaddr % BANKS for gaddr, _ in self.slots.values()}

    def describe(self):
        if not self.slots:
            return f"{self.name} idle"
        kind = "W" if self.we else "R"
        slots = " ".join(f"{p}:{self.slots[p][0]:#06x}" for p in sorted(self.slots))
        return f"{self.name} {kind} [{slots}]"


class SpadBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.rng = random.Random(seed)
        self.requesters = [
            Requester("unpack_a", 8, False),
            Requester("unpack_b", 8, False),
            Requester("pack", 16, True),
            Requester("dma", 2, True),
        ]
        self.memory = {}
        self.reads = {}
        self.write_log = deque(maxlen=READ_LATENCY)
        self.waiting = [[0] * BANKS for _ in self.requesters]
        self.bank_grants = [[0] * BANKS for _ in self.requesters]
        self.cycle = 0
        self.errors = []
        self.history = {}
        self.data_checks = 0
        self.conflict_cycles = 0
        self.releasing = False

    @property
    def unpack_a(self):
        return self.requesters[0]

    @property
    def unpack_b(self):
        return self.requesters[1]

    @property
    def pack(self):
        return self.requesters[2]

    @property
    def dma(self):
        return self.requesters[3]

    def describe(self):
        return "; ".join(r.describe() for r in self.requesters)

    def fail(self, what, expected, observed, cycle=None):
        if cycle is None:
            cycle = self.cycle
            requests = self.describe()
        else:
            requests = self.history.get(cycle, "not kept")
        if len(self.errors) < MAX_ERRORS:
            self.errors.append(
                f"seed {self.seed} cycle {cycle}: {what}: expected {expected}, "
                f"observed {observed} (requests in cycle {cycle}: {requests})"
            )

    def check(self):
        self.dut._log.info("seed %d: %d cycles, %d read data compared, %d conflict cycles",
                           self.seed, self.cycle, self.data_checks, self.conflict_cycles)
        if self.errors:
            raise AssertionError("\n".join(self.errors))
        if self.data_checks == 0:
            raise AssertionError(f"seed {self.seed}: no read data was compared")

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        dut.rst_ni.value = 0
        self.drive_idle()
        for _ in range(5):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def drive_idle(self):
        dut = self.dut
        for name in ("unpack_valid_i", "unpack_addr_i", "pack_valid_i", "pack_we_i", "pack_addr_i",
                     "pack_wdata_i", "dma_valid_i", "dma_we_i", "dma_addr_i", "dma_wdata_i"):
            getattr(dut, name).value = 0

    def drive(self):
        dut = self.dut
        valid = []
        addr = []
        wdata = []
        for requester in self.requesters:
            valid.append([1 if p in requester.slots else 0 for p in range(requester.width)])
            addr.append([requester.slots[p][0] if p in requester.slots else 0
                         for p in range(requester.width)])
            wdata.append([requester.slots[p][1] if p in requester.slots else 0
                          for p in range(requester.width)])

        dut.unpack_valid_i.value = pack_fields(valid[0] + valid[1], 1)
        dut.unpack_addr_i.value = pack_fields(addr[0] + addr[1], GADDR_W)
        dut.pack_valid_i.value = pack_fields(valid[2], 1)
        dut.pack_we_i.value = self.pack.we if self.pack.slots else 0
        dut.pack_addr_i.value = pack_fields(addr[2], GADDR_W)
        dut.pack_wdata_i.value = pack_fields(wdata[2], GRANULE_W)
        dut.dma_valid_i.value = pack_fields(valid[3], 1)
        dut.dma_we_i.value = self.dma.we if self.dma.slots else 0
        dut.dma_addr_i.value = pack_fields(addr[3], GADDR_W)
        dut.dma_wdata_i.value = pack_fields(wdata[3], GRANULE_W)

    def sample(self):
        dut = self.dut
        unpack_gnt = unpack_fields(dut.unpack_gnt_o.value.to_unsigned(), 16, 1)
        unpack_rvalid = unpack_fields(dut.unpack_rvalid_o.value.to_unsigned(), 16, 1)
        unpack_rdata = unpack_fields(dut.unpack_rdata_o.value.to_unsigned(), 16, GRANULE_W)
        gnt = [unpack_gnt[:8], unpack_gnt[8:],
               unpack_fields(dut.pack_gnt_o.value.to_unsigned(), 16, 1),
               unpack_fields(dut.dma_gnt_o.value.to_unsigned(), 2, 1)]
        rvalid = [unpack_rvalid[:8], unpack_rvalid[8:],
                  unpack_fields(dut.pack_rvalid_o.value.to_unsigned(), 16, 1),
                  unpack_fields(dut.dma_rvalid_o.value.to_unsigned(), 2, 1)]
        rdata = [unpack_rdata[:8], unpack_rdata[8:],
                 unpack_fields(dut.pack_rdata_o.value.to_unsigned(), 16, GRANULE_W),
                 unpack_fields(dut.dma_rdata_o.value.to_unsigned(), 2, GRANULE_W)]
        conflict = int(dut.conflict_o.value)
        return gnt, rvalid, rdata, conflict

    async def step(self):
        dut = self.dut
        if self.releasing:
            dut.rst_ni.value = 1
            self.releasing = False
        else:
            await FallingEdge(dut.clk_i)
        self.drive()
        await ReadOnly()
        gnt, rvalid, rdata, conflict = self.sample()
        self.history[self.cycle] = self.describe()
        self.history.pop(self.cycle - 2 * READ_LATENCY, None)

        # grants against requests
        bank_requested = [False] * BANKS
        bank_winners = [[] for _ in range(BANKS)]
        any_refused = False
        for index, requester in enumerate(self.requesters):
            for position in range(requester.width):
                if position not in requester.slots:
                    if gnt[index][position]:
                        self.fail(f"{requester.name} slot {position} granted without a request",
                                  "gnt 0", "gnt 1")
                    continue
                bank = requester.slots[position][0] % BANKS
                bank_requested[bank] = True
                if gnt[index][position]:
                    bank_winners[bank].append(f"{requester.name}[{position}]")
                else:
                    any_refused = True

        for bank in range(BANKS):
            if len(bank_winners[bank]) > 1:
                self.fail(f"bank {bank} granted twice", "one grant", bank_winners[bank])
            if bank_requested[bank] and not bank_winners[bank]:
                self.fail(f"bank {bank} requested but idle", "one grant", "none")

        if conflict != int(any_refused):
            self.fail("conflict_o", int(any_refused), conflict)
        self.conflict_cycles += any_refused

        # read data from grants three cycles ago
        granted_in = self.cycle - READ_LATENCY
        due = self.reads.pop(granted_in, {})
        for index, requester in enumerate(self.requesters):
            expected = due.get(index, {})
            for position in range(requester.width):
                if rvalid[index][position] != (position in expected):
                    self.fail(f"{requester.name} rvalid[{position}] in cycle {self.cycle}",
                              int(position in expected), rvalid[index][position], granted_in)
                elif position in expected:
                    gaddr, data = expected[position]
                    if data is not None:
                        self.data_checks += 1
                        if rdata[index][position] != data:
                            self.fail(f"{requester.name} rdata[{position}] of granule {gaddr:#06x} "
                                      f"in cycle {self.cycle}", f"{data:#034x}",
                                      f"{rdata[index][position]:#034x}", granted_in)

        # round-robin bound per bank
        for index, requester in enumerate(self.requesters):
            requested = {}
            for position, (gaddr, _) in requester.slots.items():
                requested[gaddr % BANKS] = gnt[index][position]
            for bank in range(BANKS):
                if bank not in requested:
                    self.waiting[index][bank] = 0
                elif requested[bank]:
                    self.waiting[index][bank] = 0
                    self.bank_grants[index][bank] += 1
                else:
                    self.waiting[index][bank] += 1
                    if self.waiting[index][bank] >= FAIRNESS_CYCLES:
                        self.fail(f"{requester.name} kept waiting on bank {bank}",
                                  f"grant within {FAIRNESS_CYCLES} cycles",
                                  f"{self.waiting[index][bank]} cycles without one")

        # memory model in grant order
        writes = []
        for index, requester in enumerate(self.requesters):
            for position in [p for p in requester.slots if gnt[index][p]]:
                gaddr, data = requester.slots.pop(position)
                if requester.we:
                    self.memory[storage_index(gaddr)] = data
                    writes.append(storage_index(gaddr))
                else:
                    value = self.memory.get(storage_index(gaddr))
                    self.reads.setdefault(self.cycle, {}).setdefault(index, {})[position] = (
                        gaddr, value)
        self.write_log.append(writes)
        self.cycle += 1

    async def drain(self, limit=64):
        for _ in range(limit):
            if not any(r.slots for r in self.requesters):
                break
            await self.step()
        for requester in self.requesters:
            if requester.slots:
                self.fail(f"{requester.name} slots never granted", "all granted",
                          requester.describe())
        for _ in range(READ_LATENCY + 1):
            await self.step()

    async def reset(self, cycles):
        # rst_ni rises at the falling edge where the next step drives, so that step is the
        # first cycle out of reset. writes of the last three cycles are left undefined.
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 0
        self.drive_idle()
        for requester in self.requesters:
            requester.slots = {}
        for _ in range(cycles):
            await ReadOnly()
            _, rvalid, _, conflict = self.sample()
            for index, requester in enumerate(self.requesters):
                if any(rvalid[index]):
                    self.fail(f"{requester.name} rvalid in reset", 0, rvalid[index])
            if conflict:
                self.fail("conflict_o in reset", 0, conflict)
            await FallingEdge(dut.clk_i)
        for writes in self.write_log:
            for index in writes:
                self.memory[index] = None
        self.write_log.clear()
        self.reads = {}
        self.waiting = [[0] * BANKS for _ in self.requesters]
        self.releasing = True
        self.cycle += cycles

    def request(self, requester, we, slots):
        requester.we = we
        requester.slots = dict(slots)

    def random_traffic(self, rows, load):
        # ungranted granules stay in their slots until granted, and new ones only fill free
        # slots, because a requester must present an ungranted granule again unchanged
        rng = self.rng
        for requester in self.requesters:
            if not requester.slots:
                if rng.random() > load:
                    continue
                requester.we = int(requester.writes and rng.random() < 0.6)
                count = rng.randint(1, requester.width)
            elif rng.random() < 0.5:
                count = rng.randint(0, len(requester.free_positions()))
            else:
                continue

            free_banks = [b for b in range(BANKS) if b not in requester.used_banks()]
            if rng.random() < 0.3:
                hot = set(range(8))
                free_banks = [b for b in free_banks if b in hot]
            elif rng.random() < 0.5 and free_banks:
                first = rng.randrange(BANKS)
                free_banks = sorted(free_banks, key=lambda b: (b - first) % BANKS)
            else:
                rng.shuffle(free_banks)
            positions = requester.free_positions()
            rng.shuffle(positions)
            for position, bank in zip(positions, free_banks[:count]):
                gaddr = granule_address(bank, rng.randrange(rows), rng.randrange(1 << ALIAS_BITS))
                data = rng.getrandbits(GRANULE_W) if requester.we else 0
                requester.slots[position] = (gaddr, data)

    async def fill(self, rows):
        width = min(self.pack.width, BANKS)
        for row in range(rows):
            for first in range(0, BANKS, width):
                slots = {p: (granule_address(first + p, row), self.rng.getrandbits(GRANULE_W))
                         for p in range(width)}
                self.request(self.pack, 1, slots)
                await self.step()
                await self.drain_one(self.pack)

    async def drain_one(self, requester, limit=8):
        for _ in range(limit):
            if not requester.slots:
                return
            await self.step()
        self.fail(f"{requester.name} slots never granted", "all granted", requester.describe())

    async def sweep(self, rows):
        width = min(self.unpack_a.width, BANKS)
        for row in range(rows):
            for first in range(0, BANKS, width):
                slots = {p: (granule_address(first + p, row), 0) for p in range(width)}
                self.request(self.unpack_a, 0, slots)
                await self.drain_one(self.unpack_a)
        await self.drain()


@cocotb.test()
async def spad_read_latency(dut):
    bench = SpadBench(dut, 11)
    await bench.start()
    await bench.fill(2)
    await bench.drain()

    # one read per requester and slot position, alone on the port
    for requester in bench.requesters:
        for position in range(requester.width):
            gaddr = granule_address((position * 7 + 3) % BANKS, position % 2)
            bench.request(requester, 0, {position: (gaddr, 0)})
            await bench.step()
            if requester.slots:
                bench.fail(f"{requester.name} lone read at {gaddr:#06x} not granted",
                           "gnt 1", "gnt 0")
            for _ in range(READ_LATENCY + 1):
                await bench.step()

    # reads over as many disjoint banks as the port has slots, or the build has banks
    for requester in bench.requesters:
        slots = {p: (granule_address(p, 1), 0) for p in range(min(requester.width, BANKS))}
        bench.request(requester, 0, slots)
        await bench.step()
        if requester.slots:
            bench.fail(f"{requester.name} conflict-free read refused", "all granted",
                       requester.describe())
        await bench.drain()
    bench.check()


@cocotb.test()
async def spad_bank_conflict(dut):
    bench = SpadBench(dut, 12)
    await bench.start()
    await bench.fill(4)
    await bench.drain()

    # four requesters on one bank: one grant per cycle, all done in four cycles
    for bank in (0, 9 % BANKS, BANKS - 1):
        bench.request(bench.unpack_a, 0, {3: (granule_address(bank, 0), 0)})
        bench.request(bench.unpack_b, 0, {5: (granule_address(bank, 1), 0)})
        bench.request(bench.pack, 1, {12: (granule_address(bank, 2), bench.rng.getrandbits(128))})
        bench.request(bench.dma, 1, {1: (granule_address(bank, 3), bench.rng.getrandbits(128))})
        for _ in range(4):
            await bench.step()
        if any(r.slots for r in bench.requesters):
            bench.fail(f"bank {bank} shared by four requesters", "done in 4 cycles",
                       "; ".join(r.describe() for r in bench.requesters))
        await bench.drain()

    # both unpackers over the same eight banks, or every bank of a smaller build
    shared = min(8, BANKS)
    bench.request(bench.unpack_a, 0, {p: (granule_address((p + 4) % BANKS, 0), 0)
                                      for p in range(shared)})
    bench.request(bench.unpack_b, 0, {p: (granule_address((shared + 3 - p) % BANKS, 1), 0)
                                      for p in range(shared)})
    await bench.step()
    granted = [len(bench.unpack_a.slots), len(bench.unpack_b.slots)]
    await bench.step()
    if bench.unpack_a.slots or bench.unpack_b.slots:
        bench.fail(f"two unpackers on {shared} shared banks", "done in 2 cycles",
                   f"left after cycle 1: {granted}")
    await bench.drain()

    # one granule written and read in the same cycle, in either order
    for writer in (bench.pack, bench.dma):
        for reader in (bench.unpack_a, bench.unpack_b):
            gaddr = granule_address(17 % BANKS, 2)
            bench.request(writer, 1, {0: (gaddr, bench.rng.getrandbits(128))})
            bench.request(reader, 0, {1: (gaddr, 0)})
            await bench.step()
            await bench.step()
            await bench.drain()
    bench.check()


@cocotb.test()
async def spad_fairness(dut):
    bench = SpadBench(dut, 13)
    await bench.start()
    await bench.fill(4)
    await bench.drain()
    hot = 7 % BANKS
    cycles = 400
    before = [bench.bank_grants[i][hot] for i in range(4)]

    # every requester keeps one slot on the hot bank, plus other traffic around it
    for _ in range(cycles):
        for index, requester in enumerate(bench.requesters):
            requester.we = int(index >= 2)
            if not any(g % BANKS == hot for g, _ in requester.slots.values()):
                position = bench.rng.choice(requester.free_positions())
                data = bench.rng.getrandbits(GRANULE_W) if requester.we else 0
                requester.slots[position] = (granule_address(hot, bench.rng.randrange(4)), data)
            if bench.rng.random() < 0.5:
                for position in requester.free_positions()[:3]:
                    bank = bench.rng.randrange(BANKS)
                    if bank not in requester.used_banks():
                        data = bench.rng.getrandbits(GRANULE_W) if requester.we else 0
                        requester.slots[position] = (
                            granule_address(bank, bench.rng.randrange(4)), data)
        await bench.step()

    counts = [bench.bank_grants[i][hot] - before[i] for i in range(4)]
    if max(counts) - min(counts) > 1 or sum(counts) != cycles:
        bench.fail(f"grants on bank {hot} over {cycles} saturated cycles",
                   f"{cycles} grants in equal shares within one", counts)
    await bench.drain()
    await bench.sweep(4)
    bench.check()


@cocotb.test()
async def spad_write_then_read(dut):
    bench = SpadBench(dut, 14)
    await bench.start()
    await bench.fill(2)
    await bench.drain()

    # a read granted the cycle after a write sees it, one granted the cycle before does not
    for writer in (bench.pack, bench.dma):
        for reader in bench.requesters:
            for read_first in (False, True):
                gaddr = granule_address(bench.rng.randrange(BANKS), bench.rng.randrange(2))
                order = [(reader, 0), (writer, 1)] if read_first else [(writer, 1), (reader, 0)]
                for requester, we in order:
                    data = bench.rng.getrandbits(GRANULE_W) if we else 0
                    position = bench.rng.randrange(requester.width)
                    bench.request(requester, we, {position: (gaddr, data)})
                    await bench.step()
                    if requester.slots:
                        bench.fail(f"lone {'write' if we else 'read'} by {requester.name} "
                                   f"at {gaddr:#06x} not granted", "gnt 1", "gnt 0")
                        requester.slots = {}
                await bench.drain()
    bench.check()


@cocotb.test()
async def spad_address_wrap(dut):
    bench = SpadBench(dut, 15)
    await bench.start()

    # row bits above the configured depth are ignored
    for alias in range(1, 1 << ALIAS_BITS):
        bank = bench.rng.randrange(BANKS)
        row = bench.rng.randrange(ROWS_PER_BANK)
        data = bench.rng.getrandbits(GRANULE_W)
        bench.request(bench.dma, 1, {0: (granule_address(bank, row, alias), data)})
        await bench.step()
        bench.request(bench.unpack_b, 0, {2: (granule_address(bank, row, 0), 0)})
        await bench.step()
        bench.request(bench.pack, 0, {9: (granule_address(bank, row, alias ^ 0x5), 0)})
        await bench.drain()
    bench.check()


@cocotb.test()
@cocotb.parametrize(seed=[101, 202, 303])
async def spad_random_traffic(dut, seed):
    bench = SpadBench(dut, seed)
    await bench.start()
    rows = 4
    await bench.fill(rows)
    for cycle in range(2500):
        bench.random_traffic(rows, load=0.9 if cycle % 500 < 400 else 0.3)
        await bench.step()
    await bench.drain()
    await bench.sweep(rows)
    bench.check()


@cocotb.test()
async def spad_reset_mid_traffic(dut):
    bench = SpadBench(dut, 404)
    await bench.start()
    rows = 4
    await bench.fill(rows)
    for round_index in range(3):
        for _ in range(150 + 37 * round_index):
            bench.random_traffic(rows, load=0.9)
            await bench.step()
        await bench.reset(2 + round_index)

        # first cycle out of reset: reads and writes on every port
        bench.request(bench.unpack_a, 0, {p: (granule_address(p % BANKS, 0), 0)
                                          for p in range(min(8, BANKS))})
        bench.request(bench.unpack_b, 0, {p: (granule_address((8 + p) % BANKS, 1), 0)
                                          for p in range(min(8, BANKS))})
        bench.request(bench.pack, 1, {p: (granule_address((16 + p) % BANKS, 2),
                                          bench.rng.getrandbits(128))
                                      for p in range(min(16, BANKS))})
        bench.request(bench.dma, 0, {0: (granule_address(0, 0), 0),
                                     1: (granule_address(9 % BANKS, 1), 0)})
        await bench.drain()
        await bench.sweep(rows)
    bench.check()


def run_spad(banks, build_name, parameters):
    sources = [REPO / "rtl" / "pkg" / "mxu_pkg.sv", REPO / "rtl" / "common" / "mxu_ram_1rw.sv"]
    for source in read_filelist("spad/spad.f"):
        if source not in sources:
            sources.append(source)
    os.environ["MXU_SPAD_BANKS"] = str(banks)
    try:
        run(
            toplevel="mxu_spad",
            sources=sources,
            test_module="test_spad",
            test_dir=Path(__file__).resolve().parent,
            build_name=build_name,
            parameters=parameters,
        )
    finally:
        del os.environ["MXU_SPAD_BANKS"]


def test_spad():
    run_spad(DEFAULT_BANKS, "mxu_spad_unit", {"ROWS_PER_BANK": ROWS_PER_BANK})


# the bank count of the scratchpad's layout build
def test_spad_layout_banks():
    run_spad(LAYOUT_BANKS, f"mxu_spad_unit_b{LAYOUT_BANKS}",
             {"BANKS": LAYOUT_BANKS, "ROWS_PER_BANK": ROWS_PER_BANK})

import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))
from mxu_runner import REPO, read_filelist, run  # noqa: E402
from model import mxu_model as mm  # noqa: E402

P = mm.P
KDIM = P["KDIM"]
COLS = P["COLS"]
A_TILES = P["A_TILES"]
B_BLOCKS = P["B_BLOCKS"]
SRC_BANKS = P["SRC_BANKS"]
PORTS = P["UNPACK_WR_ROWS"]
OPERAND_W = mm.PKG.widths["operand_t"]
WR_W = mm.PKG.widths["srf_wr_t"]
WR_LAYOUT = mm.PKG.layout("srf_wr_t")

# the configuration of the build under test, which the runner passes on to the simulation
BUILD = {name: int(os.environ.get(f"MXU_SRCRF_{name}", default))
         for name, default in (("ROWS", 2), ("A_TILE_COUNT", A_TILES), ("ELEMENT_W", OPERAND_W))}
ROWS = BUILD["ROWS"]
A_TILE_COUNT = BUILD["A_TILE_COUNT"]
ELEMENT_MASK = (1 << BUILD["ELEMENT_W"]) - 1

# the operand file's layout build
LAYOUT_BUILD = {"ROWS": 2, "A_TILE_COUNT": 1, "ELEMENT_W": 4}


def join(values, width):
    return sum(value << (width * i) for i, value in enumerate(values))


def split(word, count, width):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def write_port(column, slot, index, data):
    word = join(data, OPERAND_W)
    for name, value in (("valid", 1), ("column", column), ("slot", slot), ("index", index)):
        lsb, _ = WR_LAYOUT[name]
        word |= value << lsb
    return word


class SrcrfBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.a = [[[[None] * COLS for _ in range(KDIM)] for _ in range(A_TILE_COUNT)]
                  for _ in range(SRC_BANKS)]
        self.b = [[[[None] * COLS for _ in range(ROWS)] for _ in range(B_BLOCKS)]
                  for _ in range(SRC_BANKS)]
        self.a_valid = [False] * SRC_BANKS
        self.b_valid = [False] * SRC_BANKS
        self.a_wr_bank = 0
        self.b_wr_bank = 0
        self.rd_bank = 0
        self.errors = []
        self.data_checks = 0

    def fail(self, message):
        if len(self.errors) < 8:
            self.errors.append(message)

    def check(self):
        if self.errors:
            raise AssertionError("\n".join(self.errors))
        if self.data_checks == 0:
            raise AssertionError("no operand was compared")

    def operand(self):
        return self.rng.getrandbits(OPERAND_W)

    def idle(self):
        dut = self.dut
        dut.a_wr_i.value = 0
        dut.b_wr_i.value = 0
        dut.a_step_done_i.value = 0
        dut.b_step_done_i.value = 0
        dut.rd_en_i.value = 0
        dut.rd_a_tile_i.value = 0
        dut.rd_b_block_i.value = 0
        dut.rd_a_row_i.value = 0
        dut.release_i.value = 0

    async def start(self):
        dut = self.dut
        Clock(dut.clk_i, 10, unit="ns").start()
        dut.rst_ni.value = 0
        self.idle()
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await self.cycle()

    async def cycle(self):
        # drive on the falling edge, compare the handshake outputs before the rising edge
        await ReadOnly()
        self.check_handshake()
        await FallingEdge(self.dut.clk_i)
        self.idle()

    def check_handshake(self):
        dut = self.dut
        expected = {
            "a_free_o": not self.a_valid[self.a_wr_bank],
            "b_free_o": not self.b_valid[self.b_wr_bank],
            "a_free_next_o": not self.a_valid[(self.a_wr_bank + 1) % SRC_BANKS],
            "b_free_next_o": not self.b_valid[(self.b_wr_bank + 1) % SRC_BANKS],
            "rd_ready_o": self.a_valid[self.rd_bank] and self.b_valid[self.rd_bank],
        }
        for name, value in expected.items():
            if int(getattr(dut, name).value) != int(value):
                self.fail(f"{name}: expected {int(value)}, observed {getattr(dut, name).value}")

    async def write_a_tile(self, tile):
        bank = self.a_wr_bank
        store = self.a[bank][tile]

        # whole rows, eight a cycle
        for first in range(0, KDIM, PORTS):
            ports = [0] * PORTS
            for k in range(first, first + PORTS):
                data = [self.operand() for _ in range(COLS)]
                store[k] = list(data)
                ports[k % PORTS] = write_port(0, tile, k, data)
            self.dut.a_wr_i.value = join(ports, WR_W)
            await self.cycle()

        # then columns over them, one per port
        ports = [0] * PORTS
        for port in range(PORTS):
            j = port + PORTS * self.rng.randrange(COLS // PORTS)
            if self.rng.random() < 0.3:
                continue
            data = [self.operand() for _ in range(KDIM)]
            for k in range(KDIM):
                store[k][j] = data[k]
            ports[port] = write_port(1, tile, j, data)
        self.dut.a_wr_i.value = join(ports, WR_W)
        await self.cycle()

    async def write_b_block(self, block):
        store = self.b[self.b_wr_bank][block]
        ports = [0] * PORTS
        for i in range(ROWS):
            data = [self.operand() for _ in range(COLS)]
            store[i] = data
            ports[i % PORTS] = write_port(0, block, i, data)
        self.dut.b_wr_i.value = join(ports, WR_W)
        await self.cycle()

    async def fill_region(self):
        for tile in range(A_TILE_COUNT):
            await self.write_a_tile(tile)
        for block in range(B_BLOCKS):
            await self.write_b_block(block)
        self.dut.a_step_done_i.value = 1
        self.dut.b_step_done_i.value = 1
        await self.cycle()
        self.a_valid[self.a_wr_bank] = True
        self.b_valid[self.b_wr_bank] = True
        self.a_wr_bank = (self.a_wr_bank + 1) % SRC_BANKS
        self.b_wr_bank = (self.b_wr_bank + 1) % SRC_BANKS

    async def read_region(self, reads):
        dut = self.dut
        bank = self.rd_bank
        for _ in range(reads):
            tile = self.rng.randrange(A_TILE_COUNT)
            block = self.rng.randrange(B_BLOCKS)
            row = ROWS * self.rng.randrange(KDIM // ROWS)
            dut.rd_en_i.value = 1
            dut.rd_a_tile_i.value = tile
            dut.rd_b_block_i.value = block
            dut.rd_a_row_i.value = row
            await self.cycle()
            await ReadOnly()
            a_tile = split(dut.a_tile_o.value.to_unsigned(), KDIM * COLS, OPERAND_W)
            b_block = split(dut.b_block_o.value.to_unsigned(), ROWS * COLS, OPERAND_W)
            a_elw = split(dut.a_elementwise_o.value.to_unsigned(), ROWS * COLS, OPERAND_W)
            where = f"bank {bank} tile {tile} block {block} row {row}"
            for k in range(KDIM):
                for j in range(COLS):
                    self.compare(f"a_tile_o[{k}][{j}] of {where}", self.a[bank][tile][k][j],
                                 a_tile[k * COLS + j])
            for i in range(ROWS):
                for j in range(COLS):
                    self.compare(f"b_block_o[{i}][{j}] of {where}", self.b[bank][block][i][j],
                                 b_block[i * COLS + j])
                    self.compare(f"a_elementwise_o[{i}][{j}] of {where}", self.a[bank][tile][row + i][j],
                                 a_elw[i * COLS + j])
            await FallingEdge(dut.clk_i)

    def compare(self, what, written, observed):
        expected = written & ELEMENT_MASK
        self.data_checks += 1
        if observed != expected:
            self.fail(f"{what}: expected {expected:#07x} (written {written:#07x}), "
                      f"observed {observed:#07x}")

    async def release(self):
        self.dut.release_i.value = 1
        await self.cycle()
        self.a_valid[self.rd_bank] = False
        self.b_valid[self.rd_bank] = False
        self.rd_bank = (self.rd_bank + 1) % SRC_BANKS


@cocotb.test()
async def srcrf_regions(dut):
    bench = SrcrfBench(dut, 31)
    await bench.start()

    # both regions written, the writers then wait for the first release
    await bench.fill_region()
    await bench.fill_region()
    for _ in range(3):
        await bench.cycle()

    # regions read and refilled in turn
    for _ in range(3):
        await bench.read_region(6)
        await bench.release()
        await bench.fill_region()
    await bench.read_region(6)
    await bench.release()
    await bench.read_region(6)
    await bench.release()
    await bench.cycle()
    bench.check()


def run_srcrf(build, build_name):
    sources = [REPO / "rtl" / "pkg" / "mxu_pkg.sv", *read_filelist("srcrf/srcrf.f")]
    for name, value in build.items():
        os.environ[f"MXU_SRCRF_{name}"] = str(value)
    try:
        run(
            toplevel="mxu_srcrf",
            sources=sources,
            test_module="test_srcrf",
            test_dir=Path(__file__).resolve().parent,
            build_name=build_name,
            parameters=build,
        )
    finally:
        for name in build:
            del os.environ[f"MXU_SRCRF_{name}"]


def test_srcrf():
    run_srcrf({"ROWS": 2}, "mxu_srcrf_unit")


def test_srcrf_layout_build():
    run_srcrf(LAYOUT_BUILD, "mxu_srcrf_unit_layout")

import json
import os
import sys
import time
from collections import deque
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from model import mxu_arith as arith  # noqa: E402
from model import mxu_model  # noqa: E402

import cocotb  # noqa: E402
from cocotb.clock import Clock  # noqa: E402
from cocotb.triggers import FallingEdge  # noqa: E402

COLS = arith.COLS
KDIM = arith.KDIM
OPERAND_W = 19
ACC_BLOCKS = 32
# accumulator requests lead the RAM access by a cycle, and a read takes two more
ACC_RD_DELAY = 3
CLOCK_NS = 10

MATMUL, ELWMUL, ELWADD, ELWSUB = arith.MATMUL, arith.ELWMUL, arith.ELWADD, arith.ELWSUB
EXP8, FP16, INT8 = arith.OPND_EXP8, arith.OPND_FP16, arith.OPND_INT8
ACC_FP32, ACC_BF16, ACC_FP16, ACC_INT32 = arith.ACC_FP32, arith.ACC_BF16, arith.ACC_FP16, arith.ACC_INT32

# packed struct layouts of mxu_pkg, most significant field first
ISSUE_FIELDS = (("valid", 1), ("op", 2), ("opnd_fmt", 2), ("acc_fmt", 2), ("phase", 2), ("clear", 1),
                ("half", 1), ("block", 5), ("last", 1), ("stochastic", 1), ("reseed", 1), ("seed", 32))
ACC_WR_FIELDS = (("valid", 1), ("half", 1), ("block", 5), ("last", 1))
ACC_RD_FIELDS = (("valid", 1), ("half", 1), ("block", 5))

MAX_REPORTED = 60


def pack_fields(fields, **values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def valid_shift(fields):
    """Position of the leading valid bit of a packed struct."""
    return sum(width for _, width in fields) - 1


ACC_WR_VALID = valid_shift(ACC_WR_FIELDS)
ACC_RD_VALID = valid_shift(ACC_RD_FIELDS)


def unpack_fields(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_words(words, width):
    """Packs an array (row-major, element 0 at the least significant end) into an int."""
    value = 0
    for word in reversed(np.ravel(words).tolist()):
        value = (value << width) | word
    return value


def pack_slots(slots):
    return int.from_bytes(np.ravel(slots).astype("<u4").tobytes(), "little")


def unpack_slots(value, rows):
    data = np.frombuffer(value.to_bytes(rows * COLS * 4, "little"), dtype="<u4")
    return data.astype(np.int64).reshape(rows, COLS)


class MathGenerators:
    """The model's math generators after a reset, R in the shape of a block, generator 16 i + j serving slot (i, j)."""

    def __init__(self, rows):
        self.rows = rows
        self.lanes = mxu_model.Generators(mxu_model.MATH_KEY_STEP, rows * COLS)

    def reseed(self, seed):
        self.lanes.reseed(seed)

    def step(self):
        return self.lanes.step().reshape(self.rows, COLS)


def mode_name(op, opnd_fmt, acc_fmt, phase, clear):
    return (f"{arith.OP_NAMES[op]} {arith.OPND_NAMES[opnd_fmt]}->{arith.ACC_NAMES[acc_fmt]} "
            f"phase {phase} clear {clear}")


@dataclass(eq=False)
class Instruction:
    op: int
    opnd_fmt: int
    acc_fmt: int
    phase: int
    clear: int
    half: int
    block: int
    a_tile: np.ndarray
    b_block: np.ndarray
    a_elw: np.ndarray
    last: int = 1
    label: str = ""
    stochastic: int = 0
    seed: int = None
    preload: np.ndarray = None
    hand: dict = None
    expected: arith.BlockResult = None
    expected_dst: np.ndarray = None
    dst: np.ndarray = None
    issue_word: int = 0
    a_int: int = None
    b_int: int = None
    e_int: int = None
    index: int = 0
    random: np.ndarray = None
    observed: np.ndarray = None
    source: "Instruction" = None
    distance: int = None
    model: arith.BlockResult = None

    @property
    def addr(self):
        return self.half, self.block

    def mode(self):
        text = mode_name(self.op, self.opnd_fmt, self.acc_fmt, self.phase, self.clear)
        if self.stochastic:
            text += " stochastic"
        if self.seed is not None:
            text += f" reseed {self.seed:#010x}"
        return text

    def prepare(self, poison):
        self.issue_word = pack_fields(ISSUE_FIELDS, valid=1, op=self.op, opnd_fmt=self.opnd_fmt,
                                      acc_fmt=self.acc_fmt, phase=self.phase, clear=self.clear,
                                      half=self.half, block=self.block, last=self.last,
                                      stochastic=self.stochastic, reseed=int(self.seed is not None),
                                      seed=self.seed or 0)
        if self.a_int is None:
            # operands an op does not use carry poison so that a stray use shows up
            self.a_int = pack_words(self.a_tile, OPERAND_W) if self.op == MATMUL else poison["a"]
            self.b_int = pack_words(self.b_block, OPERAND_W)
            self.e_int = poison["e"] if self.op == MATMUL else pack_words(self.a_elw, OPERAND_W)


class MathArrayBench:
    """Drives mxu_math_array and emulates the accumulator around it."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.issue_i = dut.issue_i
        self.a_tile_i = dut.a_tile_i
        self.b_block_i = dut.b_block_i
        self.a_elementwise_i = dut.a_elementwise_i
        self.acc_rd_o = dut.acc_rd_o
        self.acc_rd_data_i = dut.acc_rd_data_i
        self.acc_wr_o = dut.acc_wr_o
        self.acc_wr_data_o = dut.acc_wr_data_o
        self.ovf_count_o = dut.ovf_count_o
        self.flush_count_o = dut.flush_count_o
        self.rows = len(dut.b_block_i) // (COLS * OPERAND_W)
        self.rng = np.random.default_rng(seed)
        self.log = dut._log
        self.acc = {}
        for half in range(2):
            for block in range(ACC_BLOCKS):
                self.acc[(half, block)] = pack_slots(self.rng.integers(0, 1 << 32, (self.rows, COLS)))
        self.poison = {
            "a": int.from_bytes(self.rng.bytes(KDIM * COLS * OPERAND_W // 8 + 1), "little")
            & ((1 << (KDIM * COLS * OPERAND_W)) - 1),
            "e": int.from_bytes(self.rng.bytes(self.rows * COLS * OPERAND_W // 8 + 1), "little")
            & ((1 << (self.rows * COLS * OPERAND_W)) - 1),
            "b": int.from_bytes(self.rng.bytes(self.rows * COLS * OPERAND_W // 8 + 1), "little")
            & ((1 << (self.rows * COLS * OPERAND_W)) - 1),
            "d": int.from_bytes(self.rng.bytes(self.rows * COLS * 4), "little"),
        }
        self.pending = deque()
        self.in_flight = {}
        self.reads = deque()
        self.writes = deque()
        self.write_request = None
        self.write_data = None
        self.read_data = deque()
        self.stage_r = None
        self.cycle = 0
        self.issued = 0
        self.written = 0
        self.failures = []
        self.failure_count = 0
        self.datum_checks = 0
        self.ovf_seen = 0
        self.flush_seen = 0
        self.ovf_expected = 0
        self.flush_expected = 0
        self.completed = []
        self.read_driven_poison = False
        self.driven = (None, None, None)
        self.issue_idle = False
        # forward: issue every cycle, even behind a write to the same block still in flight
        self.forward = False
        self.last_issued = {}
        self.mismatched = []
        self.forward_reads = 0
        self.read_write_collisions = 0
        self.generators = MathGenerators(self.rows)

    def fail(self, text):
        self.failure_count += 1
        if len(self.failures) < MAX_REPORTED:
            self.failures.append(text)
            self.log.error(text)

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.rst_ni.value = 0
        dut.issue_i.value = 0
        self.set_operands(self.poison["a"], self.poison["b"], self.poison["e"])
        dut.acc_rd_data_i.value = self.poison["d"]
        for _ in range(5):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            self.check_idle_outputs()

    async def quiet_cycles(self, cycles, in_reset=False):
        """Holds issue invalid with random garbage on every other input and checks no output moves."""
        dut = self.dut
        fields = pack_fields(ISSUE_FIELDS, valid=1) - 1
        for _ in range(cycles):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.check_idle_outputs(in_reset)
            self.issue_i.value = int(self.rng.integers(0, fields + 1))
            self.issue_idle = False
            self.set_operands(int.from_bytes(self.rng.bytes(608), "little"),
                              int.from_bytes(self.rng.bytes(self.rows * 38), "little"),
                              int.from_bytes(self.rng.bytes(self.rows * 38), "little"))
            self.acc_rd_data_i.value = int.from_bytes(self.rng.bytes(self.rows * 64), "little")
            self.read_driven_poison = False

    async def step(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
            self.cycle += 1
            self.sample()
            self.drive()

    async def reset_again(self, cycles=3):
        """Resets in the current state; everything in flight is dropped."""
        self.dut.rst_ni.value = 0
        self.issue_i.value = 0
        self.issue_idle = True
        await self.quiet_cycles(cycles, in_reset=True)
        self.dut.rst_ni.value = 1
        self.pending.clear()
        self.writes.clear()
        self.write_request = None
        self.write_data = None
        self.reads.clear()
        self.read_data.clear()
        self.in_flight.clear()
        self.stage_r = None
        self.issued = self.written
        self.generators = MathGenerators(self.rows)

    def check_idle_outputs(self, in_reset=False):
        where = " in reset" if in_reset else ""
        if int(self.acc_wr_o.value) >> ACC_WR_VALID or int(self.acc_rd_o.value) >> ACC_RD_VALID:
            self.fail(f"cycle {self.cycle}: accumulator access with nothing issued{where}")
        if int(self.ovf_count_o.value) or int(self.flush_count_o.value):
            self.fail(f"cycle {self.cycle}: status counts {int(self.ovf_count_o.value)} and "
                      f"{int(self.flush_count_o.value)} with nothing issued{where}")

    def submit(self, instructions):
        for instruction in instructions:
            instruction.prepare(self.poison)
            instruction.index = self.issued + len(self.pending)
            self.pending.append(instruction)

    async def run(self, drain_limit=400):
        """Issues everything submitted, at most one instruction per cycle, and checks every write."""
        dut = self.dut
        idle_cycles = 0
        while self.pending or self.writes or self.read_data:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            progress = self.sample()
            progress |= self.drive()
            idle_cycles = 0 if progress else idle_cycles + 1
            if idle_cycles > drain_limit:
                for instruction in list(self.writes)[:8]:
                    self.fail(f"instruction {instruction.index} ({instruction.mode()}, block "
                              f"{instruction.half}/{instruction.block}) never wrote the accumulator")
                self.fail(f"{len(self.writes)} writes missing after {drain_limit} idle cycles")
                self.writes.clear()
                self.reads.clear()
                self.read_data.clear()
                self.in_flight.clear()
                break
        for _ in range(24):
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.sample()
            self.drive()
        self.check_completed()

    def sample(self):
        progress = False
        rd = int(self.acc_rd_o.value)
        wr = int(self.acc_wr_o.value)
        ovf = int(self.ovf_count_o.value)
        flush = int(self.flush_count_o.value)
        self.ovf_seen += ovf
        self.flush_seen += flush

        # the data of a write come a cycle after its request, and its status counts a cycle later
        if self.write_data is not None:
            progress = True
            self.take_write(*self.write_data, ovf, flush)
            self.write_data = None
        elif ovf or flush:
            self.fail(f"cycle {self.cycle}: status counts ovf {ovf} flush {flush} without a write")
        if self.write_request is not None:
            progress = True
            data = int(self.acc_wr_data_o.value)
            self.acc[(self.write_request["half"], self.write_request["block"])] = data
            self.write_data = (self.write_request, data)
            self.write_request = None

        if rd >> ACC_RD_VALID and self.forward:
            progress = True
            fields = unpack_fields(ACC_RD_FIELDS, rd)
            addr = (fields["half"], fields["block"])
            self.forward_reads += 1
            data = self.acc[addr]
            written = unpack_fields(ACC_WR_FIELDS, wr)
            if wr >> ACC_WR_VALID and (written["half"], written["block"]) == addr:
                # a read of the row written in the same cycle is undefined on the macros
                self.read_write_collisions += 1
                data = self.poison["d"]
            self.read_data.append((self.cycle + ACC_RD_DELAY, data))
        elif rd >> ACC_RD_VALID:
            progress = True
            fields = unpack_fields(ACC_RD_FIELDS, rd)
            addr = (fields["half"], fields["block"])
            if not self.reads or self.reads[0].addr != addr:
                want = f"{self.reads[0].half}/{self.reads[0].block}" if self.reads else "none"
                self.fail(f"cycle {self.cycle}: read of block {addr[0]}/{addr[1]}, expected {want}")
            else:
                self.reads.popleft()
            self.read_data.append((self.cycle + ACC_RD_DELAY, self.acc[addr]))

        if wr >> ACC_WR_VALID:
            progress = True
            self.write_request = unpack_fields(ACC_WR_FIELDS, wr)
        return progress

    def drive(self):
        """Drives this cycle's inputs; returns whether an instruction was issued."""
        if self.read_data and self.read_data[0][0] == self.cycle:
            self.acc_rd_data_i.value = self.read_data.popleft()[1]
            self.read_driven_poison = False
        elif not self.read_driven_poison:
            self.acc_rd_data_i.value = self.poison["d"]
            self.read_driven_poison = True
        if self.read_data and self.read_data[0][0] < self.cycle:
            self.fail(f"cycle {self.cycle}: read data slot missed")
            self.read_data.popleft()

        instruction = self.stage_r
        if instruction is not None:
            self.set_operands(instruction.a_int, instruction.b_int, instruction.e_int)
        else:
            self.set_operands(self.poison["a"], self.poison["b"], self.poison["e"])

        self.stage_r = None
        if self.pending and (self.forward or not self.in_flight.get(self.pending[0].addr)):
            instruction = self.pending.popleft()
            addr = instruction.addr
            if instruction.preload is not None:
                if self.in_flight.get(addr):
                    self.fail(f"instruction {instruction.index}: preload of block {addr[0]}/{addr[1]} "
                              f"with a write in flight")
                self.acc[addr] = pack_slots(instruction.preload)
            if instruction.clear:
                instruction.dst = np.zeros((self.rows, COLS), dtype=np.int64)
            elif self.in_flight.get(addr):
                # sequential semantics: the dst is what the last earlier write to the block wrote
                instruction.source = self.last_issued[addr]
            else:
                instruction.dst = unpack_slots(self.acc[addr], self.rows)
            self.last_issued[addr] = instruction
            self.in_flight[addr] = self.in_flight.get(addr, 0) + 1
            self.writes.append(instruction)
            if not instruction.clear and not self.forward:
                self.reads.append(instruction)
            if instruction.seed is not None:
                self.generators.reseed(instruction.seed)
            if instruction.stochastic:
                instruction.random = self.generators.step()
            self.stage_r = instruction
            self.issued += 1
            self.issue_i.value = instruction.issue_word
            self.issue_idle = False
            return True
        if not self.issue_idle:
            self.issue_i.value = 0
            self.issue_idle = True
        return False

    def set_operands(self, a_value, b_value, e_value):
        # wide writes cost most of the per-cycle time, so unchanged values are not rewritten
        if a_value != self.driven[0]:
            self.a_tile_i.value = a_value
        if b_value != self.driven[1]:
            self.b_block_i.value = b_value
        if e_value != self.driven[2]:
            self.a_elementwise_i.value = e_value
        self.driven = (a_value, b_value, e_value)

    def take_write(self, fields, data, ovf, flush):
        if not self.writes:
            self.fail(f"cycle {self.cycle}: write of block {fields['half']}/{fields['block']} with nothing issued")
            return
        instruction = self.writes.popleft()
        addr = instruction.addr
        self.in_flight[addr] = self.in_flight.get(addr, 1) - 1
        if not self.in_flight[addr]:
            del self.in_flight[addr]
        self.written += 1
        if (fields["half"], fields["block"]) != addr or fields["last"] != instruction.last:
            self.fail(f"cycle {self.cycle}: instruction {instruction.index} wrote half {fields['half']} "
                      f"block {fields['block']} last {fields['last']}, expected "
                      f"{instruction.half}/{instruction.block} last {instruction.last}")
        if self.reads and self.reads[0] is instruction:
            self.fail(f"instruction {instruction.index} ({instruction.mode()}) wrote without reading the accumulator")
            self.reads.popleft()
        self.completed.append((instruction, data, ovf, flush))

    def check_completed(self):
        """Compares every write taken since the last call with the model."""
        done, self.completed = self.completed, []
        if not done:
            return
        observed = np.stack([unpack_slots(data, self.rows) for _, data, _, _ in done])
        for (instruction, _, _, _), data in zip(done, observed):
            instruction.observed = data
            if instruction.source is not None:
                if instruction.source.observed is None:
                    self.fail(f"instruction {instruction.index}: the write it accumulates onto "
                              f"(instruction {instruction.source.index}) never came")
                    instruction.dst = np.zeros((self.rows, COLS), dtype=np.int64)
                else:
                    instruction.dst = instruction.source.observed

        # precomputed expectations hold while the dst the instruction read is the one they assumed
        ready = [n for n, (instruction, _, _, _) in enumerate(done) if instruction.expected is not None]
        fresh = set(range(len(done))) - set(ready)
        if ready:
            dst = np.stack([done[n][0].dst for n in ready])
            assumed = np.stack([done[n][0].expected_dst for n in ready])
            same = (dst == assumed).all(axis=(1, 2))
            fresh |= {n for n, ok in zip(ready, same) if not ok}
            ready = [n for n, ok in zip(ready, same) if ok]
        if ready:
            slots = np.stack([done[n][0].expected.slots for n in ready])
            ovf = np.stack([done[n][0].expected.overflow for n in ready]).sum(axis=(1, 2))
            flush = np.stack([done[n][0].expected.flush for n in ready]).sum(axis=(1, 2))
            self.ovf_expected += int(ovf.sum())
            self.flush_expected += int(flush.sum())
            self.datum_checks += slots.size
            differ = (observed[ready] != slots).any(axis=(1, 2))
            counts = np.array([(done[n][2], done[n][3]) for n in ready]).reshape(-1, 2)
            differ |= (counts[:, 0] != ovf) | (counts[:, 1] != flush)
            for m in np.flatnonzero(differ):
                instruction, _, seen_ovf, seen_flush = done[ready[m]]
                self.compare(instruction, instruction.expected, observed[ready[m]], seen_ovf, seen_flush)
        for n in sorted(fresh):
            instruction, _, seen_ovf, seen_flush = done[n]
            expected = self.model_result(instruction)
            instruction.model = expected
            self.ovf_expected += expected.overflow_count
            self.flush_expected += expected.flush_count
            self.datum_checks += expected.slots.size
            self.compare(instruction, expected, observed[n], seen_ovf, seen_flush)

    def model_result(self, instruction):
        """The model's result of an instruction on the Dst it read, with its R if it rounds stochastically."""
        return arith.apply_instruction(instruction.op, instruction.opnd_fmt, instruction.acc_fmt, instruction.phase,
                                       instruction.clear, instruction.a_tile, instruction.b_block,
                                       instruction.a_elw, instruction.dst,
                                       instruction.random if instruction.stochastic else None)

    def compare(self, instruction, expected, data, ovf, flush):
        addr = instruction.addr
        bad = np.argwhere(data != expected.slots)
        if len(bad) or ovf != expected.overflow_count or flush != expected.flush_count:
            self.mismatched.append((instruction, expected))
        if ovf != expected.overflow_count or flush != expected.flush_count:
            self.fail(f"instruction {instruction.index} ({instruction.mode()}, block {addr[0]}/{addr[1]}"
                      f"{', ' + instruction.label if instruction.label else ''}): ovf count {ovf} flush count "
                      f"{flush}, expected {expected.overflow_count} and {expected.flush_count}")
        for i, j in bad[:8]:
            self.fail(self.describe(instruction, i, j, expected, data))
        if len(bad) > 8:
            self.fail(f"instruction {instruction.index}: {len(bad) - 8} more datums differ")
            self.failure_count += len(bad) - 9
        if instruction.hand:
            for (i, j), slot in instruction.hand.items():
                if int(data[i, j]) != slot:
                    self.fail(f"instruction {instruction.index} ({instruction.label}): datum ({i}, {j}) is "
                              f"{int(data[i, j]):#010x}, worked by hand from the reference {slot:#010x}")

    def describe(self, instruction, i, j, expected, data):
        if instruction.op == MATMUL:
            inputs = (f"A[:, {j}] = [{' '.join(f'{int(w):05x}' for w in instruction.a_tile[:, j])}] "
                      f"B[{i}, :] = [{' '.join(f'{int(w):05x}' for w in instruction.b_block[i, :])}]")
        else:
            inputs = f"A = {int(instruction.a_elw[i, j]):05x} B = {int(instruction.b_block[i, j]):05x}"
        return (f"instruction {instruction.index} ({instruction.mode()}{', ' + instruction.label if instruction.label else ''}) "
                f"block {instruction.half}/{instruction.block} row {i} col {j}: {inputs} "
                f"Dst {int(instruction.dst[i, j]):#010x} expected {int(expected.slots[i, j]):#010x} "
                f"(ovf {int(expected.overflow[i, j])} flush {int(expected.flush[i, j])}) "
                f"observed {int(data[i, j]):#010x}")

    def finish(self, name, started):
        self.check_completed()
        elapsed = time.perf_counter() - started
        self.log.info(f"{name}: {self.issued} instructions, {self.written} writes, {self.datum_checks} datums "
                      f"checked in {self.cycle} cycles, {elapsed:.1f} s; status counts ovf {self.ovf_seen} "
                      f"flush {self.flush_seen} (model {self.ovf_expected} and {self.flush_expected})")
        if self.issued != self.written:
            self.fail(f"{self.issued} instructions issued but {self.written} writes seen")
        if self.ovf_seen != self.ovf_expected or self.flush_seen != self.flush_expected:
            self.fail(f"status count totals ovf {self.ovf_seen} flush {self.flush_seen}, model "
                      f"{self.ovf_expected} and {self.flush_expected}")
        if self.failure_count:
            listing = "\n".join(self.failures)
            raise AssertionError(f"{name}: {self.failure_count} mismatches\n{listing}")


# operand words

def e8(sign, man, exp):
    return int(arith.make_operand(sign, man, exp))


def h16(sign, man, exp):
    return int(arith.make_operand(sign, man, exp))


def i8(value):
    return value & 0xFF


ONE = e8(0, 0, 127)
H_ONE = h16(0, 0, 15)


def random_words(rng, shape, opnd_fmt, low=None, high=None, bf16=False):
    if opnd_fmt == INT8:
        return rng.integers(0, 256, shape)
    top = 31 if opnd_fmt == FP16 else 255
    low = 1 if low is None else low
    high = top if high is None else high
    man = rng.integers(0, 1024, shape)
    if bf16:
        man &= 0x3F8
    exp = rng.integers(low, high + 1, shape)
    return arith.make_operand(rng.integers(0, 2, shape), man, exp)


class Stimulus:
    """Builds instructions with random filler around directed data."""

    def __init__(self, rows, seed):
        self.rows = rows
        self.rng = np.random.default_rng(seed)
        self.next_addr = 0

    def addr(self):
        value = self.next_addr
        self.next_addr = (self.next_addr + 1) % (2 * ACC_BLOCKS)
        return value // ACC_BLOCKS, value % ACC_BLOCKS

    def filler(self, opnd_fmt):
        rows = self.rows
        if opnd_fmt == EXP8:
            low, high = 110, 140
        elif opnd_fmt == FP16:
            low, high = 8, 22
        else:
            low = high = None
        return (random_words(self.rng, (KDIM, COLS), opnd_fmt, low, high),
                random_words(self.rng, (rows, COLS), opnd_fmt, low, high),
                random_words(self.rng, (rows, COLS), opnd_fmt, low, high))

    def dst_filler(self, acc_fmt):
        rows = self.rows
        if acc_fmt == ACC_INT32:
            return self.rng.integers(-(1 << 20), 1 << 20, (rows, COLS)) & arith.SLOT_MASK
        sign = self.rng.integers(0, 2, (rows, COLS))
        if acc_fmt == ACC_FP16:
            exp = self.rng.integers(8, 24, (rows, COLS))
            return ((sign << 15) | (exp << 10) | self.rng.integers(0, 1024, (rows, COLS))) << 16
        exp = self.rng.integers(110, 150, (rows, COLS))
        word = (sign << 31) | (exp << 23) | self.rng.integers(0, 1 << 23, (rows, COLS))
        return word & 0xFFFF0000 if acc_fmt == ACC_BF16 else word

    def datum_case(self, label, op, opnd_fmt, acc_fmt, phase, clear, a, b, dst=None, hand=None,
                   half_block=None):
        """One directed datum at (0, 0): a and b are k-ordered lists (MATMUL) or single words."""
        a_tile, b_block, a_elw = self.filler(opnd_fmt)
        if op == MATMUL:
            column = list(a) + [0] * (KDIM - len(a))
            row = list(b) + [0] * (KDIM - len(b))
            a_tile[:, 0] = column
            b_block[0, :] = row
        else:
            a_elw[0, 0] = a
            b_block[0, 0] = b
        preload = self.dst_filler(acc_fmt)
        if dst is not None:
            preload[0, 0] = dst
        half, block = half_block if half_block else self.addr()
        return Instruction(op, opnd_fmt, acc_fmt, phase, clear, half, block, a_tile, b_block, a_elw,
                           label=label, preload=preload, hand={(0, 0): hand} if hand is not None else None)

    def block_case(self, label, op, opnd_fmt, acc_fmt, phase, clear, half_block, last=1, data=None,
                   preload=None):
        a_tile, b_block, a_elw = data if data is not None else self.filler(opnd_fmt)
        half, block = half_block
        return Instruction(op, opnd_fmt, acc_fmt, phase, clear, half, block, a_tile, b_block, a_elw,
                           last=last, label=label, preload=preload)


def directed_cases(stim):
    cases = []

    def add(*args, **kwargs):
        cases.append(stim.datum_case(*args, **kwargs))

    add("lane tie away from zero", MATMUL, EXP8, ACC_FP32, 0, 1, [ONE, e8(1, 0, 116)], [ONE, ONE],
        hand=0x3F7FC000)
    add("combiner tie towards +inf, negative", MATMUL, EXP8, ACC_FP32, 0, 1,
        [e8(1, 0x040, 113)] + [0] * 7 + [ONE], [e8(0, 0x010, 127)] + [0] * 7 + [ONE], hand=0x3F7FFBB0)
    add("combiner tie towards +inf, positive", MATMUL, EXP8, ACC_FP32, 0, 1,
        [e8(0, 0x040, 113)] + [0] * 7 + [e8(1, 0, 127)], [e8(0, 0x010, 127)] + [0] * 7 + [ONE],
        hand=0xBF7FFBAE)
    add("combiner tie at 10 bits, bf16 dst", MATMUL, EXP8, ACC_BF16, 0, 1,
        [e8(1, 0x040, 126)] + [0] * 7 + [ONE], [e8(0, 0x010, 127)] + [0] * 7 + [ONE])
    add("combiner tie at 10 bits, fp16 dst", MATMUL, FP16, ACC_FP16, 0, 1,
        [h16(1, 0x040, 14)] + [0] * 7 + [H_ONE], [h16(0, 0x010, 15)] + [0] * 7 + [H_ONE])
    add("dst alignment tie away from zero", ELWMUL, EXP8, ACC_FP32, 0, 0, e8(0, 0, 128), ONE,
        dst=0xBF800001, hand=0x3F7FFFFC)
    add("dst alignment tie, bf16 dst", MATMUL, EXP8, ACC_BF16, 0, 0, [e8(0, 0, 131)], [ONE],
        dst=0xBF810000)
    add("bf16 accumulator 1 + 3*2^-9", MATMUL, EXP8, ACC_BF16, 0, 0, [e8(0, 0x200, 119)], [ONE],
        dst=0x3F800000, hand=0x3F810000)
    add("bf16 addends one ulp off, bf16 dst", ELWADD, EXP8, ACC_BF16, 0, 1, ONE, e8(0, 0x3F8, 118),
        hand=0x3F810000)
    add("bf16 addends one ulp off, fp32 dst", ELWADD, EXP8, ACC_FP32, 0, 1, ONE, e8(0, 0x3F8, 118),
        hand=0x3F808000)
    add("lane exponent wraps past 512", MATMUL, EXP8, ACC_FP32, 0, 0, [e8(0, 0x155, 1)], [e8(0, 0x2AA, 1)],
        dst=0x3F800000, hand=0x3F800000)
    add("lane exponent wraps, no dst", MATMUL, EXP8, ACC_FP32, 0, 1, [e8(0, 0x155, 1)], [e8(0, 0x2AA, 1)],
        hand=0)
    add("lane exponent wraps, fp16", MATMUL, FP16, ACC_FP16, 0, 0, [h16(0, 0x155, 1)], [h16(0, 0x2AA, 1)],
        dst=0x3C000000, hand=0x3C000000)
    add("lane exponent exactly 0 at phase 3", MATMUL, EXP8, ACC_FP32, 3, 0, [e8(0, 0x3FF, 12)],
        [e8(0, 0x3FF, 127)], dst=0x3F800000, hand=0x3F800000)
    add("lane exponent 1 at phase 3", MATMUL, EXP8, ACC_FP32, 3, 1, [e8(0, 0x3FF, 13)], [e8(0, 0x3FF, 127)])
    add("lane exponent wraps at phase 1, elwmul", ELWMUL, EXP8, ACC_BF16, 1, 0, e8(0, 0x3FF, 60),
        e8(0, 0x3FF, 70), dst=0x3F800000, hand=0x3F800000)
    add("infinity dst minus 1.5*2^127", ELWADD, EXP8, ACC_FP32, 0, 0, e8(1, 0x200, 254), 0,
        dst=0x7F800000, hand=0x7E800000)
    add("nan dst plus one", ELWADD, EXP8, ACC_FP32, 0, 0, ONE, 0, dst=0x7FC00001, hand=0x7F800000)
    add("exponent 255 operand times a small one", MATMUL, EXP8, ACC_FP32, 0, 1, [e8(0, 0x3FF, 255)],
        [e8(0, 0, 1)])
    add("exponent 255 operands multiplied", ELWMUL, EXP8, ACC_FP32, 0, 1, e8(0, 0, 255), e8(1, 0, 255),
        hand=0xFF800000)
    add("exponent 255 operand added", ELWADD, EXP8, ACC_BF16, 0, 1, e8(0, 0x155, 255), ONE)
    add("exponent 255 dst, bf16", MATMUL, EXP8, ACC_BF16, 0, 0, [e8(1, 0, 254)], [ONE], dst=0x7F800000)
    add("overflow to -infinity", ELWMUL, EXP8, ACC_FP32, 0, 1, e8(1, 0, 200), e8(0, 0, 200),
        hand=0xFF800000)
    add("overflow to infinity, bf16", ELWMUL, EXP8, ACC_BF16, 0, 1, e8(0, 0, 200), e8(0, 0, 200),
        hand=0x7F800000)
    add("fp32 half ulp tie into infinity", ELWADD, EXP8, ACC_FP32, 0, 0, e8(0, 0, 230), 0,
        dst=0x7F7FFFFF, hand=0x7F800000)
    add("fp32 quarter ulp stays finite", ELWADD, EXP8, ACC_FP32, 0, 0, e8(0, 0, 229), 0,
        dst=0x7F7FFFFF, hand=0x7F7FFFFF)
    add("fp32 all ones at 254 rounds into infinity", MATMUL, EXP8, ACC_FP32, 0, 0, [e8(0, 0, 253)] * 2,
        [ONE] * 2, dst=0x7EFFFFFF, hand=0x7F800000)
    add("fp32 all ones at 254 rounds into -infinity", MATMUL, EXP8, ACC_FP32, 0, 0, [e8(1, 0, 253)] * 2,
        [ONE] * 2, dst=0xFEFFFFFF, hand=0xFF800000)
    add("negative result underflows to +0", ELWMUL, EXP8, ACC_FP32, 0, 0, e8(1, 0x200, 64), e8(0, 0, 64),
        dst=0x00800000, hand=0)
    add("positive result underflows to +0", ELWMUL, EXP8, ACC_FP32, 0, 0, e8(0, 0x200, 64), e8(0, 0, 64),
        dst=0x80800000, hand=0)
    add("bf16 result underflows to +0", ELWMUL, EXP8, ACC_BF16, 0, 0, e8(1, 0x200, 64), e8(0, 0, 64),
        dst=0x00800000, hand=0)
    add("fp16 result underflows to +0", ELWADD, FP16, ACC_FP16, 0, 0, h16(0, 0x200, 1), 0,
        dst=0x84000000, hand=0)
    add("x - x is +0", ELWSUB, EXP8, ACC_FP32, 0, 1, e8(1, 0x123, 140), e8(1, 0x123, 140), hand=0)
    add("zero operand and -0 dst give +0", ELWMUL, EXP8, ACC_FP32, 0, 0, e8(1, 0x100, 0), ONE,
        dst=0x80000000, hand=0)
    add("lanes cancel to +0", MATMUL, EXP8, ACC_FP32, 0, 1, [ONE] + [0] * 7 + [e8(1, 0, 127)],
        [ONE] + [0] * 7 + [ONE], hand=0)
    add("fp16 lanes cancel to +0", MATMUL, FP16, ACC_FP16, 2, 0, [h16(0, 0x3FF, 20)], [h16(1, 0x3FF, 20)],
        dst=0x0000FFFF)
    add("fp16 half ulp rounds into exponent 31", ELWADD, FP16, ACC_FP16, 0, 0, h16(0, 0, 19), 0,
        dst=0x7BFF0000, hand=0x7C000000)
    add("fp16 all ones at exponent 31, exact", ELWADD, FP16, ACC_FP16, 0, 0, h16(0, 0x3FF, 30), 0,
        dst=0x7BFF0000, hand=0x7FFF0000)
    add("fp16 all ones at 31 rounds into the clamp", MATMUL, FP16, ACC_FP16, 0, 0, [H_ONE] * 2,
        [h16(0, 0, 30)] * 2, dst=0x7BFF0000, hand=0x7FFF0000)
    add("fp16 lane carry into the clamp", ELWADD, FP16, ACC_FP16, 0, 1, h16(0, 0x3FF, 31), h16(0, 0, 20),
        hand=0x7FFF0000)
    add("fp16 product clamps negative", ELWMUL, FP16, ACC_FP16, 0, 1, h16(1, 0, 30), h16(0, 0, 30),
        hand=0xFFFF0000)
    add("fp16 into fp32, empty lanes at exponent 97", MATMUL, FP16, ACC_FP32, 0, 0, [0], [0],
        dst=0x30000001, hand=0x30000002)
    add("fp16 into fp32, largest fp16 products", MATMUL, FP16, ACC_FP32, 0, 1, [h16(0, 0x3FF, 31)] * 16,
        [h16(1, 0x3FF, 31)] * 16)
    add("bf16 dst low bits ignored", MATMUL, EXP8, ACC_BF16, 0, 0, [ONE], [ONE], dst=0x3F80FFFF,
        hand=0x40000000)
    add("fp16 dst low bits ignored", ELWADD, FP16, ACC_FP16, 0, 0, H_ONE, 0, dst=0x3C00FFFF, hand=0x40000000)
    add("elwadd clear ignores dst", ELWADD, EXP8, ACC_FP32, 0, 1, e8(0, 0x2AB, 130), e8(1, 0x1F0, 128),
        dst=0x7FC00000)
    add("elwadd adds dst", ELWADD, EXP8, ACC_FP32, 0, 0, e8(0, 0x2AB, 130), e8(1, 0x1F0, 128),
        dst=0xC1200000)
    add("elwsub clear ignores dst", ELWSUB, FP16, ACC_FP16, 0, 1, h16(0, 0x2AB, 16), h16(0, 0x1F0, 14),
        dst=0x7FFF0000)
    add("elwsub adds dst", ELWSUB, FP16, ACC_FP32, 0, 0, h16(0, 0x2AB, 16), h16(1, 0x1F0, 14),
        dst=0x40490FDB)
    add("elwmul clear ignores dst", ELWMUL, EXP8, ACC_BF16, 3, 1, e8(0, 0x3FF, 128), e8(1, 0x3FF, 126),
        dst=0x7F800000)
    add("elwmul adds dst", ELWMUL, FP16, ACC_FP16, 1, 0, h16(0, 0x3FF, 16), h16(1, 0x3FF, 16),
        dst=0x3C000000)
    add("int8 saturates high", MATMUL, INT8, ACC_INT32, 0, 0, [0x7F] * 16, [0x7F] * 16, dst=0x7FFFFF00,
        hand=0x7FFFFFFF)
    add("int8 saturates low", MATMUL, INT8, ACC_INT32, 0, 0, [0x80] * 16, [0x7F] * 16, dst=0x80000100,
        hand=0x80000000)
    add("int8 largest exact sum", MATMUL, INT8, ACC_INT32, 1, 1, [0x80] * 16, [0x80] * 16, hand=262144)
    add("int8 elwadd saturates high", ELWADD, INT8, ACC_INT32, 0, 0, i8(127), i8(127), dst=0x7FFFFF90,
        hand=0x7FFFFFFF)
    add("int8 elwsub saturates low", ELWSUB, INT8, ACC_INT32, 0, 0, i8(-128), i8(127), dst=0x80000000,
        hand=0x80000000)
    add("int8 elwsub clear", ELWSUB, INT8, ACC_INT32, 0, 1, i8(-128), i8(127), dst=0x12345678,
        hand=(-255) & 0xFFFFFFFF)
    add("int8 elwmul", ELWMUL, INT8, ACC_INT32, 2, 0, i8(-128), i8(-128), dst=0xFFFFFFFF, hand=16383)
    return cases


def chain_cases(stim, half_block):
    """Accumulations into one block that change pass count and formats between commands."""
    rng = stim.rng
    bf16_data = tuple(words & ~np.int64(0x700) for words in stim.filler(EXP8))
    tf32_data = stim.filler(EXP8)
    fp16_data = stim.filler(FP16)
    int8_data = stim.filler(INT8)
    steps = [
        ("two-pass command", MATMUL, EXP8, ACC_FP32, 0, 1, 0, bf16_data),
        ("two-pass command", MATMUL, EXP8, ACC_FP32, 1, 0, 1, bf16_data),
        ("four-pass command", MATMUL, EXP8, ACC_FP32, 0, 0, 0, tf32_data),
        ("four-pass command", MATMUL, EXP8, ACC_FP32, 1, 0, 0, tf32_data),
        ("four-pass command", MATMUL, EXP8, ACC_FP32, 2, 0, 0, tf32_data),
        ("four-pass command", MATMUL, EXP8, ACC_FP32, 3, 0, 1, tf32_data),
        ("one-pass command", MATMUL, EXP8, ACC_FP32, 0, 0, 1, tf32_data),
        ("operand format change", MATMUL, FP16, ACC_FP32, 0, 0, 1, fp16_data),
        ("fp32 slot read as bf16", MATMUL, EXP8, ACC_BF16, 0, 0, 1, bf16_data),
        ("elwmul into bf16", ELWMUL, EXP8, ACC_BF16, 2, 0, 1, bf16_data),
        ("bf16 slot read as fp16", MATMUL, FP16, ACC_FP16, 0, 0, 1, fp16_data),
        ("elwadd into fp16", ELWADD, FP16, ACC_FP16, 0, 0, 1, fp16_data),
        ("fp16 slot read as fp32", MATMUL, EXP8, ACC_FP32, 3, 0, 1, tf32_data),
        ("fp32 slot read as int32", MATMUL, INT8, ACC_INT32, 0, 0, 1, int8_data),
        ("int32 slot read as fp32", ELWSUB, EXP8, ACC_FP32, 0, 0, 1, tf32_data),
        ("three-pass command", MATMUL, FP16, ACC_FP16, 0, 0, 0, fp16_data),
        ("three-pass command", MATMUL, FP16, ACC_FP16, 1, 0, 0, fp16_data),
        ("three-pass command", MATMUL, FP16, ACC_FP16, 2, 0, 1, fp16_data),
    ]
    preload = rng.integers(0, 1 << 32, (stim.rows, COLS))
    cases = []
    for n, (label, op, opnd_fmt, acc_fmt, phase, clear, last, data) in enumerate(steps):
        cases.append(stim.block_case(label, op, opnd_fmt, acc_fmt, phase, clear, half_block, last=last,
                                     data=data, preload=preload if n == 0 else None))
    return cases


async def start(dut, seed):
    bench = MathArrayBench(dut, seed)
    await bench.reset()
    return bench


@cocotb.test()
async def reset_quiet(dut):
    """After reset, an invalid issue with garbage fields and operands moves nothing."""
    started = time.perf_counter()
    bench = await start(dut, 51)
    await bench.quiet_cycles(40)
    bench.issue_i.value = 0
    bench.issue_idle = True
    stim = Stimulus(bench.rows, 52)
    bench.submit([stim.block_case("first after quiet", MATMUL, EXP8, ACC_FP32, 0, 0, stim.addr())])
    await bench.run()
    bench.finish("reset_quiet", started)


@cocotb.test()
async def reset_in_traffic(dut):
    """A reset with instructions in flight drops them, and the next cycle starts clean."""
    started = time.perf_counter()
    bench = await start(dut, 61)
    stim = Stimulus(bench.rows, 62)
    for cut in (1, 3, 6, 9, 14):
        bench.submit([stim.block_case(f"cut after {cut} cycles", MATMUL, EXP8, ACC_FP32, 0, 0, stim.addr())
                      for _ in range(20)])
        await bench.step(cut)
        await bench.reset_again()
        bench.submit([stim.block_case("first after reset", ELWMUL, FP16, ACC_FP16, 1, 0, stim.addr()),
                      stim.block_case("second after reset", MATMUL, INT8, ACC_INT32, 0, 1, stim.addr())])
        await bench.run()
    bench.finish("reset_in_traffic", started)


@cocotb.test()
async def directed_corners(dut):
    """Directed corner cases, each at datum (0, 0) of a block with random filler."""
    started = time.perf_counter()
    bench = await start(dut, 11)
    stim = Stimulus(bench.rows, 12)
    cases = directed_cases(stim)
    bench.submit(cases)
    chains = []
    for n in range(3):
        chains.append(chain_cases(stim, (n % 2, 29 + n)))
    for step in zip(*chains):
        bench.submit(step)
    await bench.run()
    bench.finish("directed_corners", started)


@cocotb.test()
async def bf16_single_rounding(dut):
    """1 + 3*2^-9 into a bf16 accumulator rounds once to 7 fractional bits: 0x3f81."""
    started = time.perf_counter()
    bench = await start(dut, 21)
    stim = Stimulus(bench.rows, 22)
    cases = []
    for n in (0, 5, 8, 13):
        # the case in every row and column of the block, with the same dst everywhere
        a_tile = np.zeros((KDIM, COLS), dtype=np.int64)
        b_block = np.zeros((bench.rows, COLS), dtype=np.int64)
        a_tile[n, :] = e8(0, 0x200, 119)
        b_block[:, n] = ONE
        preload = np.full((bench.rows, COLS), 0x3F800000 | (0xFFFF * (n & 1)), dtype=np.int64)
        hand = {(i, j): 0x3F810000 for i in range(bench.rows) for j in range(COLS)}
        cases.append(Instruction(MATMUL, EXP8, ACC_BF16, 0, 0, *stim.addr(), a_tile, b_block,
                                 np.zeros_like(b_block), label="1 + 3*2^-9", preload=preload, hand=hand))
    bench.submit(cases)
    await bench.run()
    bench.finish("bf16_single_rounding", started)


def random_block(rng, rows, opnd_fmt, op):
    """Random operands in one of several exponent regimes."""
    regime = int(rng.integers(0, 5))
    top = 31 if opnd_fmt == FP16 else 255
    bf16 = opnd_fmt == EXP8 and rng.random() < 0.5
    shapes = ((KDIM, COLS), (rows, COLS), (rows, COLS))
    if opnd_fmt == INT8:
        return tuple(rng.integers(0, 256, shape) for shape in shapes)
    if regime == 0:
        bounds = (0, top)
    elif regime == 4:
        if op in (ELWADD, ELWSUB):
            bounds = (1, 4)
        elif opnd_fmt == EXP8:
            bounds = (62, 68)
        else:
            bounds = (6, 10)
    else:
        spread = int(rng.integers(0, 24 if opnd_fmt == EXP8 else 12))
        low = int(rng.integers(1, top - spread + 1))
        bounds = (low, low + spread)
    data = []
    for shape in shapes:
        words = random_words(rng, shape, opnd_fmt, bounds[0], bounds[1], bf16)
        zero = rng.random(shape) < (0.3 if regime == 3 else 0.05)
        data.append(np.where(zero, words & ~np.int64(0xFF), words))
    return tuple(data)


def random_slots(rng, rows, acc_fmt):
    shape = (rows, COLS)
    raw = rng.integers(0, 1 << 32, shape, dtype=np.int64)
    if acc_fmt == ACC_INT32:
        edge = rng.choice([0, 0x7FFFFFFF, 0x80000000], shape) + rng.integers(-300000, 300000, shape)
        return np.where(rng.random(shape) < 0.5, raw, edge & arith.SLOT_MASK)
    return raw


@cocotb.test()
async def random_modes(dut):
    """Random instructions over every op, legal format pair and phase, into shared blocks."""
    started = time.perf_counter()
    bench = await start(dut, 31)
    rng = np.random.default_rng(32)
    rows = bench.rows
    modes = []
    for op in range(4):
        for opnd_fmt, acc_fmt in arith.LEGAL_FORMATS:
            for phase in ([0] if op in (ELWADD, ELWSUB) else range(4)):
                modes.append((op, opnd_fmt, acc_fmt, phase))
    instructions = []
    for n in range(int(os.environ.get("MXU_MATH_RANDOM_INSTRUCTIONS", 2400))):
        op, opnd_fmt, acc_fmt, phase = modes[n % len(modes)] if n < 2 * len(modes) else \
            modes[int(rng.integers(0, len(modes)))]
        clear = int(rng.random() < 0.3)
        # a narrow window of blocks makes instructions wait for earlier writes now and then
        window = 64 if rng.random() < 0.8 else 6
        addr = int(rng.integers(0, window))
        preload = random_slots(rng, rows, acc_fmt) if rng.random() < 0.3 else None
        a_tile, b_block, a_elw = random_block(rng, rows, opnd_fmt, op)
        instructions.append(Instruction(op, opnd_fmt, acc_fmt, phase, clear, addr // ACC_BLOCKS,
                                        addr % ACC_BLOCKS, a_tile, b_block, a_elw,
                                        last=int(rng.integers(0, 2)), preload=preload))
    bench.submit(instructions)
    await bench.run()
    bench.finish("random_modes", started)


# forwarding

FORWARD_WINDOW = 9
DISTANCE_BUCKETS = ("1", "2", "3", "4", "5-9", "10+", "first")


def distance_bucket(distance):
    if distance is None:
        return "first"
    if distance <= 4:
        return str(distance)
    return "5-9" if distance <= FORWARD_WINDOW else "10+"


def edge_slots(rng, rows, acc_fmt):
    """Accumulator contents near both ends of the format's range, with ordinary values between."""
    shape = (rows, COLS)
    if acc_fmt == ACC_INT32:
        return random_slots(rng, rows, acc_fmt)
    sign = rng.integers(0, 2, shape)
    band = rng.random(shape)
    if acc_fmt == ACC_FP16:
        exp = np.where(band < 0.4, rng.integers(27, 32, shape),
                       np.where(band < 0.7, rng.integers(1, 4, shape), rng.integers(10, 21, shape)))
        return ((sign << 15) | (exp << 10) | rng.integers(0, 1024, shape)) << 16
    exp = np.where(band < 0.4, rng.integers(245, 256, shape),
                   np.where(band < 0.7, rng.integers(1, 9, shape), rng.integers(110, 146, shape)))
    word = (sign << 31) | (exp << 23) | rng.integers(0, 1 << 23, shape)
    return word & 0xFFFF0000 if acc_fmt == ACC_BF16 else word


def extreme_block(rng, rows, opnd_fmt, op):
    """Operands whose results overflow, clamp, saturate or flush now and then."""
    shapes = ((KDIM, COLS), (rows, COLS), (rows, COLS))
    data = []
    for shape in shapes:
        band = rng.random(shape)
        if opnd_fmt == INT8:
            data.append(np.where(band < 0.6, rng.choice([0x7F, 0x80, 0x81], shape), rng.integers(0, 256, shape)))
            continue
        if opnd_fmt == FP16:
            high, low, mid = (24, 31), (1, 9), (10, 20)
        else:
            high, low, mid = (190, 255), (1, 6) if op in (ELWADD, ELWSUB) else (58, 70), (110, 140)
        exp = np.where(band < 0.4, rng.integers(high[0], high[1] + 1, shape),
                       np.where(band < 0.7, rng.integers(low[0], low[1] + 1, shape),
                                rng.integers(mid[0], mid[1] + 1, shape)))
        man = rng.integers(0, 1024, shape)
        data.append(arith.make_operand(rng.integers(0, 2, shape), man, exp))
    return tuple(data)


def forwarding_stream(rng, rows, count):
    """Commands and single instructions into a few hot blocks, so that most read a write in flight."""
    blocks = 2 * ACC_BLOCKS
    instructions = []
    last = {}
    hot = []
    home = {}
    preloads = {}
    epoch_end = 0

    def address(addr):
        return addr // ACC_BLOCKS, addr % ACC_BLOCKS

    def cold_block(avoid):
        while True:
            addr = int(rng.integers(0, blocks))
            if addr not in hot and addr not in avoid:
                return addr

    def emit(op, opnd_fmt, acc_fmt, phase, clear, addr, data, last_flag):
        if instructions and instructions[-1].addr == address(addr) and instructions[-1].acc_fmt != acc_fmt:
            # the sequencer never issues a format change right behind a write to the same block
            filler = cold_block({addr})
            filler_fmt = arith.LEGAL_FORMATS[int(rng.integers(0, len(arith.LEGAL_FORMATS)))]
            emit(MATMUL, *filler_fmt, 0, 0, filler, random_block(rng, rows, filler_fmt[0], MATMUL), 1)
        n = len(instructions)
        instruction = Instruction(op, opnd_fmt, acc_fmt, phase, clear, *address(addr), *data, last=last_flag,
                                  preload=preloads.pop(addr, None))
        instruction.distance = n - last[addr] if addr in last else None
        instruction.label = f"distance {instruction.distance}" if instruction.distance else "first"
        last[addr] = n
        instructions.append(instruction)

    def operands(opnd_fmt, op):
        if rng.random() < 0.4:
            return extreme_block(rng, rows, opnd_fmt, op)
        return random_block(rng, rows, opnd_fmt, op)

    def random_pair(addr):
        if addr in home and rng.random() < 0.75:
            return home[addr]
        return arith.LEGAL_FORMATS[int(rng.integers(0, len(arith.LEGAL_FORMATS)))]

    while len(instructions) < count:
        n = len(instructions)
        if n >= epoch_end:
            # new hot blocks come from blocks without a write in the last 16 issues, so a preload is safe
            size = int(rng.choice([1, 2, 3, 4], p=[0.2, 0.35, 0.3, 0.15]))
            idle = [addr for addr in range(blocks) if n - last.get(addr, -100) > 16]
            hot = [int(addr) for addr in rng.choice(idle, size, replace=False)]
            preloads.clear()
            for addr in hot:
                home[addr] = arith.LEGAL_FORMATS[int(rng.integers(0, len(arith.LEGAL_FORMATS)))]
                if rng.random() < 0.6:
                    preloads[addr] = edge_slots(rng, rows, home[addr][1])
            epoch_end = n + int(rng.integers(30, 150))

        # one command: passes, then blocks, like the sequencer's loops
        targets = [hot[k] for k in rng.permutation(len(hot))[:int(rng.integers(1, len(hot) + 1))]]
        if rng.random() < 0.2:
            targets.append(cold_block(set(targets)))
        op = int(rng.integers(0, 4))
        opnd_fmt, acc_fmt = random_pair(targets[0])
        passes = 1 if op in (ELWADD, ELWSUB) else int(rng.integers(1, 5))
        clear = int(rng.random() < 0.15)
        data = {addr: operands(opnd_fmt, op) for addr in targets}
        for phase in range(passes):
            for addr in targets:
                emit(op, opnd_fmt, acc_fmt, phase, int(clear and phase == 0), addr, data[addr],
                     int(phase == passes - 1))

        # single instructions between commands, any op and phase
        for _ in range(int(rng.choice([0, 1, 2, 3], p=[0.5, 0.2, 0.15, 0.15]))):
            addr = hot[int(rng.integers(0, len(hot)))] if rng.random() < 0.7 else cold_block(set())
            op = int(rng.integers(0, 4))
            opnd_fmt, acc_fmt = random_pair(addr)
            phase = 0 if op in (ELWADD, ELWSUB) else int(rng.integers(0, 4))
            emit(op, opnd_fmt, acc_fmt, phase, int(rng.random() < 0.1), addr, operands(opnd_fmt, op),
                 int(rng.integers(0, 2)))
    return instructions


def forwarding_coverage(instructions):
    """Counts of the cases the stream is meant to exercise, from the model's results."""
    counts = {f"distance {bucket}": 0 for bucket in DISTANCE_BUCKETS}
    special = ("infinity", "fp16 clamp", "int32 saturation", "flush")
    counts.update({f"{name} fed forward": 0 for name in special})
    counts["format change at distance 2+"] = 0
    counts["clear behind a write in flight"] = 0
    modes = set()
    previous = {}
    for instruction in instructions:
        counts[f"distance {distance_bucket(instruction.distance)}"] += 1
        source = previous.get(instruction.addr)
        previous[instruction.addr] = instruction
        near = instruction.distance is not None and instruction.distance <= FORWARD_WINDOW
        if not near:
            continue
        if instruction.clear:
            counts["clear behind a write in flight"] += 1
            continue
        modes.add((instruction.op, instruction.opnd_fmt, instruction.acc_fmt, instruction.phase))
        if source.acc_fmt != instruction.acc_fmt:
            counts["format change at distance 2+"] += 1
        if source.model is None:
            continue
        if source.model.overflow.any():
            kind = {ACC_FP16: "fp16 clamp", ACC_INT32: "int32 saturation"}.get(source.acc_fmt, "infinity")
            counts[f"{kind} fed forward"] += 1
        if source.model.flush.any():
            counts["flush fed forward"] += 1
    return counts, modes


def forwarding_context(instructions, instruction, expected):
    """The instructions to the same block in the window before a mismatch, and its first bad datum."""
    lines = [f"mismatch at instruction {instruction.index}, block {instruction.half}/{instruction.block}:"]
    for earlier in instructions[max(0, instruction.index - FORWARD_WINDOW):instruction.index + 1]:
        if earlier.addr == instruction.addr:
            lines.append(f"  {earlier.index}: {earlier.mode()} last {earlier.last} ({earlier.label})")
    bad = np.argwhere(instruction.observed != expected.slots)
    if len(bad):
        i, j = bad[0]
        lines.append(f"  slot ({i}, {j}): dst {int(instruction.dst[i, j]):#010x} expected "
                     f"{int(expected.slots[i, j]):#010x} observed {int(instruction.observed[i, j]):#010x}, "
                     f"{len(bad)} slots differ")
    else:
        lines.append(f"  slots agree, status counts differ (model ovf {expected.overflow_count} "
                     f"flush {expected.flush_count})")
    return "\n".join(lines)


@cocotb.test()
async def forwarding_chains(dut):
    """Back-to-back instructions into blocks whose earlier writes are still in flight."""
    started = time.perf_counter()
    bench = await start(dut, 71)
    bench.forward = True
    rng = np.random.default_rng(72)
    # fewer rows carry fewer special values per instruction, so the stream grows to keep its counts
    default_count = 3000 * 8 // bench.rows
    instructions = forwarding_stream(rng, bench.rows, int(os.environ.get("MXU_FORWARD_INSTRUCTIONS", default_count)))
    bench.submit(instructions)
    first_cycle = bench.cycle
    await bench.run()
    bench.check_completed()

    counts, modes = forwarding_coverage(instructions)
    dut._log.info("forwarding_chains coverage: " + ", ".join(f"{name} {value}" for name, value in counts.items()))
    dut._log.info(f"forwarding_chains: {len(instructions)} instructions in {bench.cycle - first_cycle} cycles, "
                  f"{bench.forward_reads} accumulator reads, {bench.read_write_collisions} of them of the row "
                  f"written in the same cycle")
    for instruction, expected in bench.mismatched:
        dut._log.error(forwarding_context(instructions, instruction, expected))

    # the stream itself must reach what it is for, or a pass means little
    for name, value in counts.items():
        if name not in ("distance 10+", "distance first") and value < 20:
            bench.fail(f"forwarding_chains stimulus: only {value} cases of {name}")
    all_modes = {(op, opnd_fmt, acc_fmt, phase) for op in range(4) for opnd_fmt, acc_fmt in arith.LEGAL_FORMATS
                 for phase in ([0] if op in (ELWADD, ELWSUB) else range(4))}
    for mode in sorted(all_modes - modes):
        bench.fail(f"forwarding_chains stimulus: {mode_name(*mode, 0)} never behind a write in flight")
    bench.finish("forwarding_chains", started)


# stochastic rounding

SR_PAIRS = ((EXP8, ACC_BF16), (FP16, ACC_FP16))
SR_GAPS = {"1": (1,), "2": (2,), "3": (3,), "4": (4,), "ram": tuple(range(5, 13))}
SR_GAP_WEIGHTS = (0.4, 0.15, 0.15, 0.1, 0.2)
SR_DISTANCES = tuple(SR_GAPS)


def sr_seed(rng, rows):
    """Word 7 of a reseed: random, 0, all ones or the constant of one generator."""
    kind = int(rng.integers(0, 4))
    if kind == 0:
        return int(rng.integers(0, 1 << 32))
    if kind == 1:
        return 0
    if kind == 2:
        return 0xFFFFFFFF
    return int(mxu_model.lane_keys(mxu_model.MATH_KEY_STEP, rows * COLS)[int(rng.integers(0, rows * COLS))])


def sr_stream(rng, rows, count):
    """Instructions into one BF16 or FP16 block, nearest and stochastic mixed, each reading the
    block at distance 1 to 4 from the one before or from the RAM, with instructions into other
    blocks filling the gaps. The block changes format only through a clear, which reads nothing."""
    home = (int(rng.integers(0, 2)), int(rng.integers(0, ACC_BLOCKS)))
    others = [(half, block) for half in range(2) for block in range(ACC_BLOCKS) if (half, block) != home]
    other_pairs = {addr: arith.LEGAL_FORMATS[int(rng.integers(0, len(arith.LEGAL_FORMATS)))] for addr in others}
    instructions = []
    homes = 0
    pair = None

    # the block's own operands stay mostly in a middle range, so that its sums keep bits below
    # the last place instead of sitting at an infinity or the clamp
    def operands(opnd_fmt, op, middle):
        roll = rng.random()
        if roll < 0.05:
            return extreme_block(rng, rows, opnd_fmt, op)
        if roll < 0.1 or not middle:
            return random_block(rng, rows, opnd_fmt, op)
        low, high = (110, 140) if opnd_fmt == EXP8 else (3, 17)
        bf16 = opnd_fmt == EXP8 and rng.random() < 0.5
        return tuple(random_words(rng, shape, opnd_fmt, low, high, bf16)
                     for shape in ((KDIM, COLS), (rows, COLS), (rows, COLS)))

    def emit(addr, opnd_fmt, acc_fmt, clear, stochastic, label, preload=None):
        op = int(rng.integers(0, 4))
        phase = 0 if op in (ELWADD, ELWSUB) else int(rng.integers(0, 4))
        data = operands(opnd_fmt, op, addr == home)
        instruction = Instruction(op, opnd_fmt, acc_fmt, phase, clear, *addr, *data,
                                  last=int(rng.integers(0, 2)), label=label, preload=preload)
        instruction.stochastic = int(stochastic)
        if rng.random() < 0.04:
            instruction.seed = sr_seed(rng, rows)
        instructions.append(instruction)
        return instruction

    while homes < count:
        gap_name = SR_DISTANCES[int(rng.choice(len(SR_DISTANCES), p=SR_GAP_WEIGHTS))]
        gap = int(rng.choice(SR_GAPS[gap_name]))
        for _ in range(gap - 1):
            addr = others[int(rng.integers(0, len(others)))]
            opnd_fmt, acc_fmt = other_pairs[addr]
            emit(addr, opnd_fmt, acc_fmt, int(rng.random() < 0.1),
                 acc_fmt in (ACC_BF16, ACC_FP16) and rng.random() < 0.5, "filler")
        change = pair is None or rng.random() < 0.04
        if change:
            pair = SR_PAIRS[int(rng.integers(0, len(SR_PAIRS)))]
        preload = Stimulus(rows, int(rng.integers(0, 1 << 30))).dst_filler(pair[1]) if not instructions else None
        instruction = emit(home, *pair, int(change or rng.random() < 0.05), rng.random() < 0.6,
                           f"block, gap {gap_name}", preload)
        instruction.distance = gap if homes else None
        homes += 1
    return instructions


def sr_coverage(instructions):
    """Counts of the cases the stochastic stream is meant to reach."""
    counts = {f"stochastic read at distance {name}": 0 for name in SR_DISTANCES}
    counts.update({"stochastic behind stochastic at distance 1": 0, "stochastic behind nearest at distance 1": 0,
                   "nearest behind stochastic at distance 1": 0, "reseeds": 0,
                   "stochastic overflow or clamp read back": 0, "stochastic flush read back": 0,
                   "datums rounded otherwise than to nearest": 0})
    previous = None
    for instruction in instructions:
        counts["reseeds"] += int(instruction.seed is not None)
        if instruction.label == "filler":
            continue
        reads = previous is not None and not instruction.clear
        if reads and instruction.stochastic:
            name = str(instruction.distance) if instruction.distance <= 4 else "ram"
            counts[f"stochastic read at distance {name}"] += 1
        if reads and instruction.distance == 1:
            if previous.stochastic and instruction.stochastic:
                counts["stochastic behind stochastic at distance 1"] += 1
            elif instruction.stochastic:
                counts["stochastic behind nearest at distance 1"] += 1
            elif previous.stochastic:
                counts["nearest behind stochastic at distance 1"] += 1
        if instruction.stochastic and instruction.model is not None:
            nearest = arith.apply_instruction(instruction.op, instruction.opnd_fmt, instruction.acc_fmt,
                                              instruction.phase, instruction.clear, instruction.a_tile,
                                              instruction.b_block, instruction.a_elw, instruction.dst)
            counts["datums rounded otherwise than to nearest"] += int(np.count_nonzero(
                nearest.slots != instruction.model.slots))
        if reads and previous.stochastic and previous.model is not None:
            counts["stochastic overflow or clamp read back"] += int(previous.model.overflow.any())
            counts["stochastic flush read back"] += int(previous.model.flush.any())
        previous = instruction
    return counts


SR_MINIMUM = {"reseeds": 40, "stochastic overflow or clamp read back": 10, "stochastic flush read back": 5,
              "datums rounded otherwise than to nearest": 2000}


@cocotb.test()
async def stochastic_streams(dut):
    """Nearest and stochastic instructions into one block, read forward and from the RAM, with reseeds."""
    started = time.perf_counter()
    bench = await start(dut, 91)
    bench.forward = True
    rng = np.random.default_rng(92)
    count = int(os.environ.get("MXU_SR_INSTRUCTIONS", 2000 * 2 // bench.rows))
    instructions = sr_stream(rng, bench.rows, count)
    bench.submit(instructions)
    await bench.run()
    bench.check_completed()

    counts = sr_coverage(instructions)
    dut._log.info("stochastic_streams coverage: " + ", ".join(f"{name} {value}" for name, value in counts.items()))
    for instruction, expected in bench.mismatched:
        dut._log.error(forwarding_context(instructions, instruction, expected))
    for name, value in counts.items():
        if value < SR_MINIMUM.get(name, 50):
            bench.fail(f"stochastic_streams stimulus: only {value} cases of {name}")
    bench.finish("stochastic_streams", started)


# each case: label, operand and accumulator formats, the Dst slot, the exponents of the addend B
# (mostly below one unit in the last place of the Dst), whether B is negative with A at the
# smallest normal (A is +0 otherwise) and the mantissas of B (any when None)
SR_CORNERS = (
    ("bf16 all ones at 254 into infinity", EXP8, ACC_BF16, 0x7F7F0000, (240, 247), 0, None),
    ("bf16 all ones carry to the next power", EXP8, ACC_BF16, 0x3FFF0000, (113, 120), 0, None),
    ("fp16 all ones at 30 into exponent 31", FP16, ACC_FP16, 0x7BFF0000, (16, 20), 0, None),
    ("fp16 all ones at 31 into the clamp", FP16, ACC_FP16, 0x7FFF0000, (17, 21), 0, None),
    # 2^-126 (1 + 2^-7) minus 2^-126 (1 + m/1024) is 2^-126 (1 - (m - 8)/1024), with the bits below
    # the last place at 2^-127 a quarter, half or three quarters of a unit
    ("bf16 below the smallest normal", EXP8, ACC_BF16, 0x00810000, (1, 1), 1, (9, 10, 11)),
    ("bf16 exact sum", EXP8, ACC_BF16, 0x3FC00000, (120, 127), 0, (0,)),
)


def sr_corner_cases(rng, stim, rounds):
    """A stochastic ELWADD of a small addend to a Dst whose kept bits are all ones, or that sits at the
    smallest normal, then an instruction into the same block at distance 1 that reads it forward."""
    rows = stim.rows
    shape = (rows, COLS)
    zeros = np.zeros(shape, dtype=np.int64)
    cases = []
    for round_index in range(rounds):
        for label, opnd_fmt, acc_fmt, slot, exponents, negative, mantissas in SR_CORNERS:
            addr = stim.addr()
            a_tile, _, _ = stim.filler(opnd_fmt)
            man = rng.integers(0, 1024, shape) if mantissas is None else rng.choice(mantissas, shape)
            exp = rng.integers(exponents[0], exponents[1] + 1, shape)
            addend = arith.make_operand(np.full(shape, negative), man, exp)
            smallest = arith.make_operand(0, 0, 1) if negative else 0
            first = Instruction(ELWADD, opnd_fmt, acc_fmt, 0, 0, *addr, a_tile, addend,
                                np.full(shape, smallest), label=label, preload=np.full(shape, slot))
            first.stochastic = 1
            second_addend = zeros if round_index % 2 else np.where(rng.random(shape) < 0.5, addend, 0)
            second = Instruction(ELWADD, opnd_fmt, acc_fmt, 0, 0, *addr, a_tile, second_addend, zeros,
                                 label=f"{label}, read at distance 1")
            second.stochastic = int(round_index % 4 < 2)
            cases.append((first, second))
    return cases


@cocotb.test()
async def stochastic_corners(dut):
    """Stochastic increments that carry into the next power, infinity, the FP16 clamp and the smallest normal."""
    started = time.perf_counter()
    bench = await start(dut, 95)
    bench.forward = True
    stim = Stimulus(bench.rows, 96)
    rng = np.random.default_rng(97)
    cases = sr_corner_cases(rng, stim, int(os.environ.get("MXU_SR_CORNER_ROUNDS", 32)))
    for pair in cases:
        bench.submit(pair)
    await bench.run()
    bench.check_completed()

    # the same instruction with R at 0 and at 2^16 - 1 tells each datum's increment apart, by its
    # slot or, into the FP16 clamp, by its overflow count
    def outcome(result):
        return result.slots + (result.overflow.astype(np.int64) << 32)

    taken = {label: [0, 0, 0] for label, *_ in SR_CORNERS}
    for first, _ in cases:
        if first.model is None:
            bench.fail(f"instruction {first.index} has no model result")
            continue
        bounds = [arith.apply_instruction(first.op, first.opnd_fmt, first.acc_fmt, first.phase, first.clear,
                                          first.a_tile, first.b_block, first.a_elw, first.dst, random)
                  for random in (0, 0xFFFF)]
        inexact = outcome(bounds[0]) != outcome(bounds[1])
        up = inexact & (outcome(first.model) == outcome(bounds[1]))
        counts = taken[first.label]
        counts[0] += int(np.count_nonzero(up))
        counts[1] += int(np.count_nonzero(inexact & ~up))
        counts[2] += int(np.count_nonzero(~inexact))
    dut._log.info("stochastic_corners: " + ", ".join(f"{label} up {up} down {down} exact {exact}"
                                                     for label, (up, down, exact) in taken.items()))
    for label, (up, down, exact) in taken.items():
        if label == "bf16 exact sum":
            if up or down:
                bench.fail(f"stochastic_corners stimulus: {up + down} datums of {label} are inexact")
        elif min(up, down) < 100:
            bench.fail(f"stochastic_corners stimulus: {label} rounds up {up} and down {down} times")
    bench.finish("stochastic_corners", started)


# error bound

TRUNCATION = {
    # relative loss of the multiplier bits of P passes, per product
    "bf16": (2.0 ** -4, 2.0 ** -7, 2.0 ** -11, 0.0),
    "fp16": (2.0 ** -4 + 2.0 ** -6, 2.0 ** -6, 2.0 ** -9, 2.0 ** -10),
}
PHASE_SHIFT = (0, 5, 7, 12)


def bound_data(rng, blocks, fmt):
    """Random operand tiles and blocks (8 x 16 rows per block) with exponent spreads up to 40."""
    if fmt == "bf16":
        spread = rng.integers(0, 41, blocks)
        low = rng.integers(87, 128, blocks)
        top_bias = 127
    else:
        spread = rng.integers(0, 31, blocks)
        low = 1 + (rng.integers(0, 31, blocks) % (31 - spread))
        top_bias = 15
    spread = spread[:, None, None]
    low = low[:, None, None]

    def words(shape):
        exp = low + np.floor(rng.random((blocks,) + shape) * (spread + 1)).astype(np.int64)
        man = rng.integers(0, 1024, (blocks,) + shape)
        if fmt == "bf16":
            man &= 0x3F8
        return arith.make_operand(rng.integers(0, 2, (blocks,) + shape), man, exp)

    a_tile = words((KDIM, COLS))
    b_block = words((8, COLS))
    clear = rng.random(blocks) < 0.5
    mid = 2 * low[:, 0, 0] + spread[:, 0, 0] - 2 * top_bias + 127
    d_exp = np.clip(mid[:, None, None] + rng.integers(-20, 21, (blocks, 8, COLS)), 1, 254)
    dst = (rng.integers(0, 2, (blocks, 8, COLS)) << 31) | (d_exp << 23) | rng.integers(0, 1 << 23, (blocks, 8, COLS))
    dst = np.where(clear[:, None, None], 0, dst)
    return a_tile, b_block, dst, clear


def error_bounds(a_tile, b_block, dst, opnd_fmt, fmt):
    """Bound on |engine - exact| after 1 to 4 passes, per datum: shape (4, blocks, 8, 16)."""
    a = arith.operand_value(a_tile, opnd_fmt)
    b = arith.operand_value(b_block, opnd_fmt)
    products = np.abs(b[:, :, None, :] * np.swapaxes(a, -1, -2)[:, None, :, :])
    total = products.sum(axis=-1)
    d = np.abs(arith.slot_value(dst, ACC_FP32))

    # scale of each lane: 2 to the largest product exponent (significands taken as 1)
    bias = 127 if opnd_fmt == EXP8 else 15
    a_exp = (np.swapaxes(a_tile, -1, -2) & 0xFF)[:, None, :, :]
    b_exp = (b_block & 0xFF)[:, :, None, :]
    exp_sum = a_exp + b_exp - 2 * bias
    scale = [np.ldexp(1.0, exp_sum[..., lane * 8:(lane + 1) * 8].max(axis=-1).astype(np.int32))
             for lane in range(2)]

    bounds = []
    accumulated = np.zeros_like(total)
    for phase in range(4):
        step = 2.0 ** -PHASE_SHIFT[phase]
        lane_align = 3.5 * 2.0 ** -10 * step * (scale[0] + scale[1])
        dst_in = d + total + accumulated
        common = np.maximum(np.maximum(scale[0], scale[1]) * step, dst_in)
        combine_align = 1.5 * 2.0 ** -23 * common
        final = 2.0 ** -24 * (dst_in + lane_align + combine_align)
        accumulated = accumulated + lane_align + combine_align + final
        reference = 17 * 2.0 ** -53 * (d + total)
        bounds.append(TRUNCATION[fmt][phase] * total + accumulated + reference)
    return np.stack(bounds)


BOUND_BLOCKS = 10000
BOUND_SHARDS = 4


async def error_bound(dut, shard):
    """One shard of the error-bound test: a quarter of the 10,000 random 8x16 blocks."""
    started = time.perf_counter()
    bench = await start(dut, 41 + shard)
    rows = bench.rows
    rng = np.random.default_rng(4200 + shard)
    shard_blocks = int(os.environ.get("MXU_ERROR_BOUND_BLOCKS", BOUND_BLOCKS)) // BOUND_SHARDS
    per_fmt = {"bf16": shard_blocks // 2, "fp16": shard_blocks - shard_blocks // 2}
    tiles_per_block = 8 // rows
    summary = {"blocks": 0, "worst": {}, "outside": 0, "datums": 0}
    sim_seconds = 0.0
    for fmt, blocks in per_fmt.items():
        opnd_fmt = EXP8 if fmt == "bf16" else FP16
        a_tile, b_block, dst, clear = bound_data(rng, blocks, fmt)
        model_slots = [dst]
        model_flags = []
        chunk = 500
        for phase in range(4):
            parts = [arith.apply_instruction(MATMUL, opnd_fmt, ACC_FP32, phase, 0, a_tile[n:n + chunk],
                                             b_block[n:n + chunk], None, model_slots[-1][n:n + chunk])
                     for n in range(0, blocks, chunk)]
            model_slots.append(np.concatenate([part.slots for part in parts]))
            model_flags.append((np.concatenate([part.overflow for part in parts]),
                                np.concatenate([part.flush for part in parts])))
        bounds = error_bounds(a_tile, b_block, dst, opnd_fmt, fmt)

        # one data block per accumulator block, its four passes interleaved with 63 others
        jobs = [(n, t) for n in range(blocks) for t in range(tiles_per_block)]
        group = 2 * ACC_BLOCKS
        instructions = []
        places = []
        for first in range(0, len(jobs), group):
            batch = jobs[first:first + group]
            for phase in range(4):
                for slot, (n, t) in enumerate(batch):
                    rows_of = slice(t * rows, (t + 1) * rows)
                    instruction = Instruction(
                        MATMUL, opnd_fmt, ACC_FP32, phase, int(clear[n] and phase == 0),
                        slot // ACC_BLOCKS, slot % ACC_BLOCKS, a_tile[n], b_block[n, rows_of],
                        None, last=int(phase == 3), label=f"bound {fmt} {n} {t}",
                        preload=dst[n, rows_of] if phase == 0 else None)
                    instruction.expected = arith.BlockResult(model_slots[phase + 1][n, rows_of],
                                                             model_flags[phase][0][n, rows_of],
                                                             model_flags[phase][1][n, rows_of])
                    instruction.expected_dst = np.zeros((rows, COLS), np.int64) if instruction.clear \
                        else model_slots[phase][n, rows_of]
                    if phase > 0:
                        instruction.a_int = instructions[-len(batch)].a_int
                        instruction.b_int = instructions[-len(batch)].b_int
                        instruction.e_int = instructions[-len(batch)].e_int
                    instruction.prepare(bench.poison)
                    instructions.append(instruction)
                    places.append((phase, n, rows_of))
        bench.submit(instructions)
        sim_started = time.perf_counter()
        await bench.run()
        sim_seconds += time.perf_counter() - sim_started

        exact = arith.slot_value(dst, ACC_FP32) + (
            arith.operand_value(b_block, opnd_fmt)[:, :, None, :]
            * np.swapaxes(arith.operand_value(a_tile, opnd_fmt), -1, -2)[:, None, :, :]).sum(axis=-1)
        engine_slots = np.zeros((4,) + exact.shape, dtype=np.int64)
        for instruction, (phase, n, rows_of) in zip(instructions, places):
            if instruction.observed is None:
                bench.fail(f"error bound: no result for {instruction.label} phase {phase}")
            else:
                engine_slots[phase, n, rows_of] = instruction.observed
        summary["blocks"] += blocks
        for passes in range(1, 5):
            engine = arith.slot_value(engine_slots[passes - 1], ACC_FP32)
            error = np.abs(engine - exact)
            ratio = error / bounds[passes - 1]
            worst = float(np.nanmax(ratio))
            summary["worst"][f"{fmt} {passes}"] = worst
            outside = np.argwhere(~(error <= bounds[passes - 1]))
            summary["outside"] += len(outside)
            summary["datums"] += error.size
            dut._log.info(f"{fmt} {passes} pass{'es' if passes > 1 else ''}: worst error/bound {worst:.3f}, "
                          f"{len(outside)} of {error.size} outside")
            for n, i, j in outside[:5]:
                bench.fail(f"error bound {fmt}, {passes} passes, block {n} row {i} col {j}: engine "
                           f"{engine[n, i, j]!r} exact {exact[n, i, j]!r} error {error[n, i, j]:.3e} "
                           f"bound {bounds[passes - 1][n, i, j]:.3e}")
            if len(outside) > 5:
                bench.failure_count += len(outside) - 5

    elapsed = time.perf_counter() - started
    summary["seconds"] = elapsed
    dut._log.info(f"error bound shard {shard}: {summary['blocks']} blocks of 8x16 at ROWS={rows}, "
                  f"{elapsed:.1f} s ({sim_seconds:.1f} s of it simulating)")
    Path(f"error_bound_{shard}.json").write_text(json.dumps(summary))
    bench.finish(f"error_bound_{shard}", started)


def _error_bound_test(shard):
    async def run_shard(dut):
        await error_bound(dut, shard)

    run_shard.__doc__ = f"Error-bound blocks, shard {shard} of {BOUND_SHARDS}."
    return cocotb.test(name=f"error_bound_{shard}")(run_shard)


for _shard in range(BOUND_SHARDS):
    globals()[f"error_bound_{_shard}"] = _error_bound_test(_shard)


# pytest entry points

def array_sources():
    """The math array's sources, with the generator it shares with the packer after the package."""
    from mxu_runner import REPO, read_filelist

    sources = read_filelist("math/math.f")
    sources.insert(1, REPO / "rtl" / "common" / "mxu_sr_gen.sv")
    return sources


def _run(build_name, rows, testcase, run_name="run"):
    from mxu_runner import BUILD_ROOT, run

    # coverage is measured at ROWS = 2, which runs the same code as ROWS = 8 with a quarter
    # of the lanes, because Verilator instruments every lane and combiner instance apart

    # the simulator runs in the build tree so that its results stay out of the sources
    run_dir = BUILD_ROOT / f"{build_name}_{run_name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    run(toplevel="mxu_math_array",
        sources=array_sources(),
        test_module="tests.unit.math.test_math_array",
        test_dir=run_dir,
        build_name=build_name,
        parameters={"ROWS": rows},
        testcase=testcase,
        coverage=rows <= 2)
    return run_dir


ARRAY_TESTS = ["reset_quiet", "reset_in_traffic", "directed_corners", "bf16_single_rounding", "random_modes",
               "forwarding_chains"]
STOCHASTIC_TESTS = ["stochastic_streams", "stochastic_corners"]


def test_math_array_r8():
    _run("math_array_r8", 8, ARRAY_TESTS)


def test_math_array_r2():
    _run("math_array_r2", 2, ARRAY_TESTS)


def test_math_array_stochastic():
    _run("math_array_r2", 2, STOCHASTIC_TESTS, "stochastic")


def test_math_array_error_bound():
    rows = int(os.environ.get("MXU_ERROR_BOUND_ROWS", 8))
    build_name = f"math_array_r{rows}"
    started = time.perf_counter()

    # build once, then run the shards side by side on the finished build
    _run(build_name, rows, ["reset_quiet"])
    workers = max(1, min(BOUND_SHARDS, os.cpu_count() or 1))
    with ThreadPoolExecutor(max_workers=workers) as pool:
        runs = [pool.submit(_run, build_name, rows, [f"error_bound_{shard}"], f"bound{shard}")
                for shard in range(BOUND_SHARDS)]
        errors = []
        run_dirs = []
        for shard, job in enumerate(runs):
            try:
                run_dirs.append(job.result())
            except BaseException as error:
                errors.append(f"shard {shard}: {error!r}")

    blocks = 0
    worst = {}
    outside = 0
    for shard, run_dir in enumerate(run_dirs):
        summary = json.loads((run_dir / f"error_bound_{shard}.json").read_text())
        blocks += summary["blocks"]
        outside += summary["outside"]
        for key, ratio in summary["worst"].items():
            worst[key] = max(worst.get(key, 0.0), ratio)
    elapsed = time.perf_counter() - started
    for key, ratio in sorted(worst.items()):
        fmt, passes = key.split()
        print(f"error bound {fmt}, {passes} pass(es): worst error/bound {ratio:.3f}")
    print(f"error bound: {blocks} blocks of 8x16 at ROWS={rows} in {BOUND_SHARDS} shards on {workers} "
          f"workers, {outside} datums outside the bound, {elapsed:.1f} s including the build check")
    assert not errors, "\n".join(errors)
    assert blocks == int(os.environ.get("MXU_ERROR_BOUND_BLOCKS", BOUND_BLOCKS)), f"only {blocks} blocks ran"

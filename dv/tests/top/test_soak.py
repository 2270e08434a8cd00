import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import CTRL_RUN, MxuEnv, PoolModel, reg  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import OPND_OF_INPUT, align, float_bits, matrix_image  # noqa: E402

mm = env_module.mm
ROWS = streams.ROWS

# one seed per shard, with the stall probability of each AXI channel (AW, W, B, AR, R)
SHARDS = (
    (7101, (0.3, 0.3, 0.3, 0.3, 0.3)),
    (7202, (0.6, 0.1, 0.5, 0.1, 0.6)),
    (7303, (0.0, 0.7, 0.0, 0.7, 0.2)),
    (7404, (0.2, 0.4, 0.8, 0.4, 0.5)),
)

COMPUTE_SHARDS = (
    (7701, (0.2, 0.2, 0.2, 0.2, 0.2)),
    (7802, (0.5, 0.5, 0.1, 0.1, 0.5)),
)

# scratchpad layout: two buffers each for A chunks, B chunks and C blocks, then the scale tables
SPAD_A = (0x00000, 0x10000)
SPAD_B = (0x20000, 0x30000)
SPAD_C = (0x40000, 0x50000)
SPAD_FP8_SCALES = 0x60000
SPAD_INT8_SCALES = 0x61000
SPAD_OPERANDS = 0x00000
SPAD_OPERAND_BYTES = 0x8000
SPAD_BACKGROUND = 0x70000
AXI_BACKGROUND = 0x380000
COMPUTE_OUTPUT_SPAN = 0x4000
# job inputs fill these AXI ranges in turn, clear of the scoreboard's dump areas
AXI_INPUT_RANGES = ((0x100000, 0x200000), (0x290000, 0x300000))
AXI_OUTPUTS = 0x300000
AXI_OUTPUT_SPAN = 0x8000

# semaphores of the tile program
SEM_FREE_A, SEM_FULL_A, SEM_FREE_B, SEM_FULL_B, SEM_MATH_DONE, SEM_PACK_DONE, SEM_FREE_TILE = range(7)
SEM_HOST = 7
SEM_INITIAL = {SEM_FREE_A: 2, SEM_FREE_B: 2, SEM_FREE_TILE: 2}

REGISTER_SEED = 7505
PROGRAM_COMMANDS = 180
PERF_SEED = 7606

ACC_OF_OPERAND = {mm.OPND_EXP8: (mm.ACC_FP32, mm.ACC_BF16), mm.OPND_FP16: (mm.ACC_FP32, mm.ACC_FP16),
                  mm.OPND_INT8: (mm.ACC_INT32,)}
INPUT_FORMATS = (mm.IN_BF16, mm.IN_FP16, mm.IN_FP32, mm.IN_E4M3, mm.IN_E5M2, mm.IN_INT8)


@dataclass
class Job:
    """One GEMM C = B x A of the tile program, loaded chunk by chunk over K."""

    index: int
    in_fmt: int
    acc_fmt: int
    out_fmt: int
    passes: int
    relu: bool
    transpose: bool
    m_blocks: int
    n_tiles: int
    chunks: int
    chunk_steps: int
    a_first: int
    b_first: int
    acc_base: int
    column_major: bool
    pads: tuple
    op: int = mm.MATMUL
    chunk_formats: tuple = ()
    a_base: int = 0
    a_stride: int = 1

    @property
    def a_tiles(self):
        return 4 if self.op != mm.MATMUL else self.n_tiles

    @property
    def a_n(self):
        return self.a_tiles * 16

    @property
    def width(self):
        return mm.IN_BYTES[self.in_fmt]

    @property
    def m(self):
        return self.m_blocks * ROWS

    @property
    def n(self):
        return self.n_tiles * 16

    @property
    def chunk_k(self):
        return self.chunk_steps * 16

    @property
    def k(self):
        return self.chunks * self.chunk_k

    @property
    def half(self):
        return self.index % 2

    @property
    def strides(self):
        if self.column_major:
            return 1, self.m_blocks
        return self.n_tiles, 1

    def describe(self):
        return (f"job {self.index}: op {self.op} row groups {self.a_base}+{self.a_stride}m in {self.in_fmt} "
                f"acc {self.chunk_formats} out {self.out_fmt} passes {self.passes} "
                f"relu {int(self.relu)} transpose {int(self.transpose)} m {self.m} n {self.n} k {self.k} "
                f"({self.chunks} chunks of {self.chunk_steps} steps) slots A {self.a_first} B {self.b_first} "
                f"acc half {self.half} base {self.acc_base} column-major {int(self.column_major)}")


def make_job(rng, index):
    in_fmt = rng.choice(INPUT_FORMATS)
    opnd_fmt = OPND_OF_INPUT[in_fmt]
    acc_fmt = rng.choice(ACC_OF_OPERAND[opnd_fmt])
    n_tiles = rng.randint(1, 4)
    m_blocks = rng.randint(1, 8)
    op = mm.MATMUL
    if index % 3 == 1 or rng.random() < 0.2:
        op = rng.choice((mm.ELWMUL, mm.ELWADD, mm.ELWSUB))
    if op != mm.MATMUL:
        # element-wise jobs read A row groups of all four tiles and write one block column
        n_tiles = 1
    passes = 1 if opnd_fmt == mm.OPND_INT8 or op in (mm.ELWADD, mm.ELWSUB) else rng.randint(1, 4)
    chunks = rng.randint(1, 4)
    # some jobs change the accumulator format between chunks, so their blocks are read in another format
    chunk_formats = [acc_fmt] * chunks
    if rng.random() < 0.3:
        chunk_formats = [rng.choice(ACC_OF_OPERAND[opnd_fmt]) for _ in range(chunks)]
    acc_fmt = chunk_formats[-1]
    job = Job(index=index, in_fmt=in_fmt, acc_fmt=acc_fmt, out_fmt=rng.choice(mm.PACK_PAIRS[acc_fmt]),
               passes=passes, relu=rng.random() < 0.3,
               transpose=rng.random() < 0.4, m_blocks=m_blocks, n_tiles=n_tiles, chunks=chunks,
               chunk_steps=rng.randint(1, 3), a_first=rng.randint(0, 4 - n_tiles) if op == mm.MATMUL else 0,
               b_first=rng.randint(0, 8 - m_blocks), acc_base=rng.randint(0, 31), column_major=rng.random() < 0.5,
               pads=tuple(16 * rng.choice((0, 0, 1, 2, 5)) for _ in range(6)), op=op,
               chunk_formats=tuple(chunk_formats))
    if op != mm.MATMUL:
        job.a_base = rng.randrange(64 // ROWS)
        job.a_stride = rng.choice((0, 1, 1, 2, 3, 7))
    return job


class TileProgram:
    """Commands of a double-buffered tile program and the AXI images of its inputs.

    DMA loads each K chunk of A and B into one of two scratchpad buffers while the unpackers read the
    other, math accumulates the chunks of a job into its accumulator blocks, and pack and a DMA store
    drain a finished job while the next one computes. Semaphores carry every dependency, so the
    program is correct in any order the engines may take.
    """

    def __init__(self, env, jobs, irq_rate):
        self.env = env
        self.rng = env.rng
        self.jobs = jobs
        self.irq_rate = irq_rate
        self.tag = 0
        self.commands = []
        self.last_tag = [None] * 5
        self.inputs = list(AXI_INPUT_RANGES)
        chunk = 0
        for job in jobs:
            self._stage_inputs(job)
        for position, job in enumerate(jobs):
            for number in range(job.chunks):
                self._chunk(job, number, chunk)
                chunk += 1
            if position > 0:
                self._store(jobs[position - 1])
            self._pack(job)
        self._store(jobs[-1])

    def _head(self, wait=None, post=None):
        self.tag = (self.tag + 1) & 0xFF
        head = dict(tag=self.tag, irq=int(self.rng.random() < self.irq_rate))
        if wait is not None:
            head.update(wait_en=1, wait_sem=wait)
        if post is not None:
            head.update(post_en=1, post_sem=post)
        return head

    def _add(self, command):
        self.commands.append(command)
        self.last_tag[command.engine] = command.tag

    def _stage_inputs(self, job):
        rng = self.env.np_rng
        width = job.width
        a_bits = float_bits(rng, (job.k, job.a_n), job.in_fmt)
        b_bits = float_bits(rng, (job.m, job.k), job.in_fmt)
        a_stored = a_bits.T if job.transpose else a_bits
        job.a_axi_stride = align(a_stored.shape[1] * width) + job.pads[0]
        a_image = matrix_image(a_stored, width, job.a_axi_stride)
        job.b_axi_stride = align(job.k * width) + job.pads[1]
        b_image = matrix_image(b_bits, width, job.b_axi_stride)
        job.a_axi = self._allocate(len(a_image))
        job.b_axi = self._allocate(len(b_image))
        self.env.stage_axi(job.a_axi, a_image)
        self.env.stage_axi(job.b_axi, b_image)
        if job.transpose:
            job.a_spad_stride = align(job.chunk_k * width) + job.pads[2]
        else:
            job.a_spad_stride = align(job.a_n * width) + job.pads[2]
        job.b_spad_stride = align(job.chunk_k * width) + job.pads[3]
        job.c_spad_stride = align(job.n * mm.OUT_BYTES[job.out_fmt]) + job.pads[4]
        job.c_axi = AXI_OUTPUTS + AXI_OUTPUT_SPAN * job.index
        job.c_axi_stride = align(job.n * mm.OUT_BYTES[job.out_fmt]) + job.pads[5]
        assert job.m * job.c_axi_stride <= AXI_OUTPUT_SPAN

    def _allocate(self, size):
        """AXI address of an input image, 16-byte aligned at a random offset within a beat or two."""
        while self.inputs:
            start, end = self.inputs[0]
            address = start + 16 * self.rng.randint(0, 3)
            if address + size <= end:
                self.inputs[0] = (align(address + size, 64), end)
                return address
            self.inputs.pop(0)
        raise ValueError("the job inputs do not fit the AXI input ranges")

    def _chunk(self, job, number, chunk):
        width, steps, buffer = job.width, job.chunk_steps, chunk % 2
        if job.transpose:
            load_a = dict(axi_addr=job.a_axi + number * job.chunk_k * width, rows=job.a_n,
                          row_bytes=job.chunk_k * width)
            unpack_a = dict(row_stride=job.a_spad_stride, slot_stride=16 * job.a_spad_stride,
                            step_stride=16 * width)
        else:
            load_a = dict(axi_addr=job.a_axi + number * job.chunk_k * job.a_axi_stride, rows=job.chunk_k,
                          row_bytes=job.a_n * width)
            unpack_a = dict(row_stride=job.a_spad_stride, slot_stride=16 * width,
                            step_stride=16 * job.a_spad_stride)
        self._add(mm.dma(dir_store=0, spad_addr=SPAD_A[buffer], axi_stride=job.a_axi_stride,
                         spad_stride=job.a_spad_stride, **load_a, **self._head(SEM_FREE_A, SEM_FULL_A)))
        self._add(mm.dma(dir_store=0, axi_addr=job.b_axi + number * job.chunk_k * width, rows=job.m,
                         row_bytes=job.chunk_k * width, spad_addr=SPAD_B[buffer], axi_stride=job.b_axi_stride,
                         spad_stride=job.b_spad_stride, **self._head(SEM_FREE_B, SEM_FULL_B)))
        self._add(mm.unpack(unit_b=0, in_fmt=job.in_fmt, transpose=int(job.transpose), release_step=1,
                            spad_addr=SPAD_A[buffer], scale_addr=SPAD_FP8_SCALES, count=job.a_tiles,
                            first_slot=job.a_first, k_steps=steps, **unpack_a,
                            **self._head(SEM_FULL_A, SEM_FREE_A)))
        self._add(mm.unpack(unit_b=1, in_fmt=job.in_fmt, release_step=1, spad_addr=SPAD_B[buffer],
                            row_stride=job.b_spad_stride, slot_stride=ROWS * job.b_spad_stride,
                            step_stride=16 * width, scale_addr=SPAD_FP8_SCALES, count=job.m_blocks,
                            first_slot=job.b_first, k_steps=steps, **self._head(SEM_FULL_B, SEM_FREE_B)))
        m_stride, n_stride = job.strides
        first, last = number == 0, number == job.chunks - 1
        self._add(mm.math(op=job.op, opnd_fmt=OPND_OF_INPUT[job.in_fmt], acc_fmt=job.chunk_formats[number],
                          clear=int(first),
                          release_step=1, passes=job.passes, m_count=job.m_blocks, n_count=job.n_tiles,
                          half=job.half, k_steps=steps, acc_base=job.acc_base, m_stride=m_stride,
                          n_stride=n_stride, b_base=job.b_first, b_stride=1, a_base=job.a_first + job.a_base,
                          a_stride=job.a_stride,
                          **self._head(SEM_FREE_TILE if first else None, SEM_MATH_DONE if last else None)))

    def _pack(self, job):
        m_stride, n_stride = job.strides
        self._add(mm.pack(half=job.half, slot_fmt=job.acc_fmt, out_fmt=job.out_fmt, relu=int(job.relu),
                          acc_base=job.acc_base, m_count=job.m_blocks, n_count=job.n_tiles, m_stride=m_stride,
                          n_stride=n_stride, spad_addr=SPAD_C[job.index % 2], row_stride=job.c_spad_stride,
                          scale_addr=SPAD_INT8_SCALES, **self._head(SEM_MATH_DONE, SEM_PACK_DONE)))

    def _store(self, job):
        self._add(mm.dma(dir_store=1, axi_addr=job.c_axi, spad_addr=SPAD_C[job.index % 2],
                         row_bytes=job.n * mm.OUT_BYTES[job.out_fmt], rows=job.m, axi_stride=job.c_axi_stride,
                         spad_stride=job.c_spad_stride, **self._head(SEM_PACK_DONE, SEM_FREE_TILE)))


class TagOrder:
    """Samples LAST_TAG of every list; each must move forwards through its list's tags in program order."""

    def __init__(self, env, commands):
        self.env = env
        self.position = [{} for _ in range(5)]
        for command in commands:
            self.position[command.engine][command.tag] = len(self.position[command.engine])
        self.seen = [-1] * 5
        self.samples = 0

    async def sample(self):
        self.samples += 1
        for engine in range(5):
            value = await self.env.read(reg("LAST_TAG", engine))
            if not value >> 31:
                continue
            index = self.position[engine].get(value & 0xFF)
            if index is None:
                if self.seen[engine] >= 0:
                    self.env.fail(f"LAST_TAG[{engine}] {value:#x} names no command of the list after tag index "
                                  f"{self.seen[engine]}")
                continue
            if index < self.seen[engine]:
                self.env.fail(f"LAST_TAG[{engine}] went back to command {index} of the list after {self.seen[engine]}")
            self.seen[engine] = max(self.seen[engine], index)


class HostGate:
    """Host posts of SEM_HOST, one for each command of the program that waits on it."""

    def __init__(self, env, count):
        self.env = env
        self.count = count
        self.posted = 0

    async def post(self, probability):
        env = self.env
        if self.posted >= self.count or env.rng.random() >= probability:
            return
        value = (await env.read(reg("SEM", SEM_HOST))) & 0xF
        if value == 15:
            return
        # only engine waits act on this semaphore, so a value below max can only fall before the post
        if await env.write_checked(reg("SEM_POST"), SEM_HOST):
            env.fail(f"host post of SEM[{SEM_HOST}] refused after it read value {value} of 15")
            return
        env.model.sem_post(SEM_HOST)
        self.posted += 1


async def pause_run(env, dut):
    """Clears run until the DMA is quiet, then checks that no list starts a command before run is set again.

    A DMA command whose post finds its semaphore at max stays in progress until a consumer waits, which
    cannot start while run is clear, so quiet is required only when the DMA's semaphores have room for
    every post the program can make ahead of its consumers (two, the buffer depth).
    """
    posted = (SEM_FULL_A, SEM_FULL_B, SEM_FREE_TILE)
    required = all(env.model.sem_max[index] >= 2 for index in posted)
    await env.write_ok(reg("CTRL"), 0)
    start = env.cycle
    while not (await env.read(reg("STATUS"))) & env_module.STATUS_QUIET:
        if env.cycle - start > (50_000 if required else 2_000):
            if required:
                env.fail("STATUS.quiet not reached 50000 cycles after run was cleared")
            break
        await ClockCycles(dut.clk, 8)
    before = [(await env.read(reg("QUEUE", engine))) & 0x7F for engine in range(5)]
    await ClockCycles(dut.clk, env.rng.randint(20, 300))
    after = [(await env.read(reg("QUEUE", engine))) & 0x7F for engine in range(5)]
    status = await env.read(reg("STATUS"))
    if after != before or status & env_module.STATUS_RUN:
        env.fail(f"with run clear QUEUE counts went from {before} to {after}, STATUS {status:#x}")
    await env.write_ok(reg("CTRL"), CTRL_RUN)


class ComputeProgram(TileProgram):
    """Jobs of one to four math commands into the same blocks, each with its own operand and accumulator
    format and pass count, unpacked straight from preloaded operand images, with background DMA traffic.
    """

    def __init__(self, env, irq_rate):
        self.env = env
        self.rng = env.rng
        self.irq_rate = irq_rate
        self.tag = 0
        self.commands = []
        self.last_tag = [None] * 5
        self.background = 0
        self.gated = 0
        jobs = []
        while sum(len(job["maths"]) * 3 + 4 for job in jobs) < PROGRAM_COMMANDS:
            jobs.append(self._job(len(jobs)))
        assert len(jobs) <= 32
        for position, job in enumerate(jobs):
            for math in job["maths"]:
                self._add(math["unpack_a"])
                self._add(math["unpack_b"])
                self._add(math["command"])
            if position > 0:
                self._store(jobs[position - 1])
            self._background()
            self._add(job["pack"])
        self._store(jobs[-1])

    def _operands(self, in_fmt, count, rows, k_steps):
        """Unpack fields reading count tiles or blocks of rows rows over k_steps steps inside one image."""
        width = mm.IN_BYTES[in_fmt]
        region = SPAD_OPERANDS + SPAD_OPERAND_BYTES * INPUT_FORMATS.index(in_fmt)
        while True:
            row_stride = 16 * self.rng.randint(width, 24)
            slot_stride = 16 * self.rng.randint(1, 40)
            step_stride = 16 * self.rng.randint(1, 60)
            extent = (k_steps - 1) * step_stride + (count - 1) * slot_stride + (rows - 1) * row_stride + 16 * width
            if extent < SPAD_OPERAND_BYTES - 256:
                break
        return dict(spad_addr=region + 16 * self.rng.randint(0, (SPAD_OPERAND_BYTES - extent) // 16 - 1),
                    row_stride=row_stride, slot_stride=slot_stride, step_stride=step_stride,
                    scale_addr=SPAD_FP8_SCALES, in_fmt=in_fmt, count=count, k_steps=k_steps, release_step=1)

    def _job(self, index):
        rng = self.rng
        op = mm.MATMUL if rng.random() < 0.7 else rng.choice((mm.ELWMUL, mm.ELWADD, mm.ELWSUB))
        small = rng.random() < 0.5
        m_blocks = rng.randint(1, 2) if small else rng.randint(1, 8)
        n_tiles = 1 if op != mm.MATMUL else (rng.randint(1, 2) if small else rng.randint(1, 4))
        a_tiles = 4 if op != mm.MATMUL else n_tiles
        a_first = 0 if op != mm.MATMUL else rng.randint(0, 4 - n_tiles)
        b_first = rng.randint(0, 8 - m_blocks)
        column_major = rng.random() < 0.5
        m_stride, n_stride = (1, m_blocks) if column_major else (n_tiles, 1)
        acc_base, half = rng.randint(0, 31), index % 2
        maths = []
        for number in range(rng.randint(1, 4)):
            in_fmt = rng.choice(INPUT_FORMATS)
            opnd_fmt = OPND_OF_INPUT[in_fmt]
            acc_fmt = rng.choice(ACC_OF_OPERAND[opnd_fmt])
            passes = 1 if opnd_fmt == mm.OPND_INT8 or op in (mm.ELWADD, mm.ELWSUB) else rng.randint(1, 4)
            k_steps = rng.randint(1, 3)
            transpose = rng.random() < 0.3
            math = dict(acc_fmt=acc_fmt)
            math["unpack_a"] = mm.unpack(unit_b=0, transpose=int(transpose), first_slot=a_first,
                                         **self._operands(in_fmt, a_tiles, 16, k_steps), **self._head())
            math["unpack_b"] = mm.unpack(unit_b=1, first_slot=b_first,
                                         **self._operands(in_fmt, m_blocks, ROWS, k_steps), **self._head())
            math["fields"] = dict(op=op, opnd_fmt=opnd_fmt, acc_fmt=acc_fmt, clear=int(number == 0),
                                  release_step=1, passes=passes, m_count=m_blocks, n_count=n_tiles, half=half,
                                  k_steps=k_steps, acc_base=acc_base, m_stride=m_stride, n_stride=n_stride,
                                  b_base=b_first, b_stride=1, a_base=a_first, a_stride=1)
            if op != mm.MATMUL:
                math["fields"].update(a_base=rng.randrange(64 // ROWS), a_stride=rng.choice((0, 1, 2, 3)))
            maths.append(math)
        for number, math in enumerate(maths):
            first, last = number == 0, number == len(maths) - 1
            math["command"] = mm.math(**math["fields"], **self._head(SEM_FREE_TILE if first else None,
                                                                      SEM_MATH_DONE if last else None))
        slot_fmt = maths[-1]["acc_fmt"]
        out_fmt = rng.choice(mm.PACK_PAIRS[slot_fmt])
        job = dict(index=index, maths=maths, out_fmt=out_fmt, rows=m_blocks * ROWS, columns=16 * n_tiles,
                   c_spad_stride=align(16 * n_tiles * mm.OUT_BYTES[out_fmt]) + 16 * rng.choice((0, 1, 3)))
        job["pack"] = mm.pack(half=half, slot_fmt=slot_fmt, out_fmt=out_fmt, relu=int(rng.random() < 0.3),
                              acc_base=acc_base, m_count=m_blocks, n_count=n_tiles, m_stride=m_stride,
                              n_stride=n_stride, spad_addr=SPAD_C[index % 2], row_stride=job["c_spad_stride"],
                              scale_addr=SPAD_INT8_SCALES, **self._head(SEM_MATH_DONE, SEM_PACK_DONE))
        return job

    def _store(self, job):
        row_bytes = job["columns"] * mm.OUT_BYTES[job["out_fmt"]]
        self._add(mm.dma(dir_store=1, axi_addr=AXI_OUTPUTS + COMPUTE_OUTPUT_SPAN * job["index"],
                         spad_addr=SPAD_C[job["index"] % 2], row_bytes=row_bytes, rows=job["rows"],
                         axi_stride=row_bytes, spad_stride=job["c_spad_stride"],
                         **self._head(SEM_PACK_DONE, SEM_FREE_TILE)))

    def _background(self):
        """A load into a scratchpad slot of its own and a store of operand bytes, neither synchronized."""
        slot = self.background % 32
        self.background += 1
        # the first loads wait for host posts, as many as the semaphore can hold
        gate = SEM_HOST if self.gated < 15 else None
        self.gated += gate is not None
        row_bytes = 16 * self.rng.randint(1, 16)
        self._add(mm.dma(dir_store=0, axi_addr=16 * self.rng.randint(0x10000, 0x1F000), spad_addr=SPAD_BACKGROUND
                         + 0x400 * slot, row_bytes=row_bytes, rows=self.rng.randint(1, 1024 // row_bytes),
                         axi_stride=row_bytes + 16 * self.rng.randint(0, 8), spad_stride=row_bytes,
                         **self._head(gate)))
        self._add(mm.dma(dir_store=1, axi_addr=AXI_BACKGROUND + 0x1000 * slot + 16 * self.rng.randint(0, 3),
                         spad_addr=SPAD_OPERANDS + 16 * self.rng.randint(0, 0x2F00), row_bytes=row_bytes, rows=2,
                         axi_stride=0x800, spad_stride=0x800, **self._head()))


async def push_with_room(env, command, pool=None):
    """Pushes one command, checking the refusal against QUEUE.room read just before.

    A list whose room reads at least 1 accepts the next push, so a refusal is then an error. With
    pool (run clear) the reason and the list registers must also match the pool rule exactly.
    Returns the refusal reason, 0 when accepted.
    """
    engine = command.engine
    queue = await env.read(reg("QUEUE", engine))
    room = queue >> 16 & 0x7F
    if pool is not None:
        for list_index in range(5):
            seen = queue if list_index == engine else await env.read(reg("QUEUE", list_index))
            if seen != pool.queue(list_index):
                env.fail(f"QUEUE[{list_index}] {seen:#x} with run clear, expected {pool.queue(list_index):#x}")
        free = await env.read(reg("POOL"))
        if free != pool.free:
            env.fail(f"POOL {free} with run clear, expected {pool.free}")
    irq_before = await env.read(reg("IRQ_STATUS"))
    reason = await env.push(command, retry=False)
    if pool is not None:
        expected = pool.push(engine)
        if reason != expected:
            env.fail(f"push to list {engine} with run clear: reason {reason}, expected {expected}")
    if reason in (mm.REFUSE_FULL, mm.REFUSE_LIST_FULL):
        if room:
            env.fail(f"push to list {engine} refused with reason {reason} although QUEUE room read {room}")
        irq_after = await env.read(reg("IRQ_STATUS"))
        if (irq_after ^ irq_before) & 0x40:
            env.fail(f"a push refused for room changed IRQ_STATUS.illegal ({irq_before:#x} to {irq_after:#x})")
    return reason


async def tile_program(env):
    jobs = []
    while len(jobs) < 4 or sum(5 * job.chunks + 2 for job in jobs) < PROGRAM_COMMANDS:
        jobs.append(make_job(env.rng, len(jobs)))
    for job in jobs:
        env.log.info("%s", job.describe())
    return TileProgram(env, jobs, irq_rate=0.2)


async def compute_program(env):
    images = []
    for number, in_fmt in enumerate(INPUT_FORMATS):
        bits = float_bits(env.np_rng, (SPAD_OPERAND_BYTES // mm.IN_BYTES[in_fmt],), in_fmt)
        images.append((SPAD_OPERANDS + SPAD_OPERAND_BYTES * number,
                       streams.to_bytes(bits, mm.IN_BYTES[in_fmt])))
    await env.preload(images)
    return ComputeProgram(env, irq_rate=0.2)


async def soak(dut, name, seed, stalls, make_program):
    env = MxuEnv(dut, seed, name=name, rows=ROWS, backpressure=0, watchdog_cycles=600_000)
    env.log.info("%s: seed %d, AXI stall probabilities AW W B AR R %s", name, env.seed, stalls)
    await env.start()
    env.axi.set_stalls(env.rng, stalls)

    # static tables: FP8 scales near 2^0 and INT8 output scales
    fp8_scales = env.np_rng.integers(112, 140, 0x1000).astype(np.uint8)
    multipliers = env.np_rng.integers(-0x8000, 0x8000, 64)
    shifts = env.np_rng.integers(0, 24, 64)
    int8_scales = ((multipliers & 0xFFFF) | shifts << 16).astype(np.uint32)
    await env.preload([(SPAD_FP8_SCALES, fp8_scales.tobytes()), (SPAD_INT8_SCALES, int8_scales.tobytes())])

    program = await make_program(env)
    env.log.info("%s: %d commands", name, len(program.commands))

    # low maxima make completions wait for their posts, which are retried until granted
    maxima = [env.rng.choice((1, 2, 15)) for _ in range(7)] + [15]
    for index in range(8):
        value = SEM_INITIAL.get(index, 0)
        await env.sem_write(index, value, max(value, maxima[index]))
    env.log.info("%s: semaphore maxima %s", name, [env.model.sem_max[index] for index in range(8)])
    await env.write_ok(reg("IRQ_ENABLE"), 0x1F)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    env.model.status.irq_done = [False] * 5
    issued_before, bytes_before = env.model.status.issued, env.model.status.dma_bytes

    # with run clear the lists fill until the first refusal, which the pool rule predicts
    await env.write_ok(reg("CTRL"), 0)
    status = await env.read(reg("STATUS"))
    if status != env_module.STATUS_IDLE | env_module.STATUS_QUIET:
        env.fail(f"STATUS {status:#x} idle with run clear, expected idle and quiet")
    await env.write_ok(reg("PERF_CLEAR"), 0)
    cleared_at = env.cycle
    pool = PoolModel()
    pending = list(program.commands)
    while pending:
        reason = await push_with_room(env, pending[0], pool)
        if reason != mm.REFUSE_NONE:
            break
        pending.pop(0)
        await ClockCycles(dut.clk, 16)
    else:
        env.fail("the whole program was queued with run clear, so no push was refused")
    env.log.info("%s: %d commands queued with run clear, then refused with reason %d", name,
                 len(program.commands) - len(pending), reason)
    sticky = await env.read(reg("STICKY"))
    if not sticky & env_module.STICKY_REFUSED or sticky & env_module.STICKY_ILLEGAL:
        env.fail(f"STICKY {sticky:#x} after a push refused for room, expected refused only")
    perf = await env.perf()
    if any(perf[1:]):
        env.fail(f"PERF {perf} counted work with run clear after PERF_CLEAR")

    # run, and push the rest as room appears, with run cleared now and then
    assert len(program.commands) < 255
    order = TagOrder(env, program.commands)
    gate = HostGate(env, getattr(program, "gated", 0))
    pauses_made = 0
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    for number, command in enumerate(pending):
        while await push_with_room(env, command) != mm.REFUSE_NONE:
            await ClockCycles(dut.clk, int(env.rng.choice((1, 8, 40))))
            await order.sample()
            await gate.post(0.3)
        if number % 16 == 5:
            await pause_run(env, dut)
            pauses_made += 1
        if env.rng.random() < 0.3:
            await order.sample()
        await gate.post(0.1)
    start = env.cycle
    while not (await env.read(reg("STATUS"))) & env_module.STATUS_IDLE and env.cycle - start < 500_000:
        await order.sample()
        await gate.post(0.5)
        await ClockCycles(dut.clk, env.rng.randint(1, 60))
    if gate.posted != gate.count:
        env.fail(f"the program went idle after {gate.posted} of its {gate.count} host posts")
    await env.wait_idle(limit=500_000)
    await order.sample()
    env.log.info("%s: LAST_TAG sampled %d times, run cleared %d times", name, order.samples, pauses_made)
    elapsed = env.cycle - cleared_at
    env.log.info("%s: idle %d cycles after PERF_CLEAR, %d refused pushes", name, elapsed, env.refusals)

    # registers the program defines
    status = await env.read(reg("STATUS"))
    if status != env_module.STATUS_IDLE | env_module.STATUS_RUN:
        env.fail(f"STATUS {status:#x} after the program, expected idle and run")
    for index in range(8):
        value = await env.read(reg("SEM", index))
        expected = env.model.sem_value[index] | env.model.sem_max[index] << 8
        if value != expected or (index in SEM_INITIAL and value & 0xF != SEM_INITIAL[index]):
            env.fail(f"SEM[{index}] {value:#x} after the program, expected {expected:#x}")
    for engine in range(5):
        value = await env.read(reg("LAST_TAG", engine))
        expected = 1 << 31 | program.last_tag[engine]
        if value != expected or env.model.status.last_tag[engine] != program.last_tag[engine]:
            env.fail(f"LAST_TAG[{engine}] {value:#x}, expected {expected:#x}")
    irq = await env.read(reg("IRQ_STATUS"))
    done = sum(1 << engine for engine in range(5) if env.model.status.irq_done[engine])
    if irq & 0x1F != done:
        env.fail(f"IRQ_STATUS done bits {irq & 0x1F:#x}, expected {done:#x}")
    await ClockCycles(dut.clk, 2)
    if int(dut.irq.value) != int(bool(done)):
        env.fail(f"irq {dut.irq.value} with IRQ_STATUS {irq:#x} and IRQ_ENABLE 0x1f")
    perf = await env.perf()
    env.log.info("%s: perf %s", name, dict(zip(env_module.PERF_NAMES, perf)))
    issued = env.model.status.issued - issued_before
    moved = env.model.status.dma_bytes - bytes_before
    if perf[env_module.PERF_ISSUED] != issued:
        env.fail(f"PERF[2] {perf[env_module.PERF_ISSUED]} instructions, expected {issued}")
    if perf[env_module.PERF_DMA_BYTES] != moved:
        env.fail(f"PERF[11] {perf[env_module.PERF_DMA_BYTES]} bytes, expected {moved}")
    cycles_now = env.cycle - cleared_at
    if not elapsed <= perf[env_module.PERF_CYCLES] <= cycles_now:
        env.fail(f"PERF[0] {perf[0]} cycles, expected between {elapsed} and {cycles_now}")
    if not perf[env_module.PERF_ISSUED] <= perf[env_module.PERF_MATH_ACTIVE] <= perf[9] <= perf[0]:
        env.fail(f"PERF issued {perf[2]}, math active {perf[1]}, busy math {perf[9]}, cycles {perf[0]} "
                 "out of order")
    if max(perf[3:11]) > perf[0]:
        env.fail(f"PERF {perf[3:11]} exceed the cycle count {perf[0]}")

    await env.check(name, final=True)
    env.finish()


@cocotb.test()
async def soak_0(dut):
    """Double-buffered tile program of random jobs on all four engines, shard 0."""
    await soak(dut, "soak_0", *SHARDS[0], tile_program)


@cocotb.test()
async def soak_1(dut):
    """Double-buffered tile program of random jobs on all four engines, shard 1."""
    await soak(dut, "soak_1", *SHARDS[1], tile_program)


@cocotb.test()
async def soak_2(dut):
    """Double-buffered tile program of random jobs on all four engines, shard 2."""
    await soak(dut, "soak_2", *SHARDS[2], tile_program)


@cocotb.test()
async def soak_3(dut):
    """Double-buffered tile program of random jobs on all four engines, shard 3."""
    await soak(dut, "soak_3", *SHARDS[3], tile_program)


@cocotb.test()
async def compute_0(dut):
    """Math-bound program from preloaded operands, with formats changing between math commands, shard 0."""
    await soak(dut, "compute_0", *COMPUTE_SHARDS[0], compute_program)


@cocotb.test()
async def compute_1(dut):
    """Math-bound program from preloaded operands, with formats changing between math commands, shard 1."""
    await soak(dut, "compute_1", *COMPUTE_SHARDS[1], compute_program)


# register rules

BOUNDARY_VALUES = (0, 1, 2, 3, 4, 5, 7, 8, 9, 15, 16, 17, 24, 31, 32, 33, 48, 63, 64, 65, 0xFF, 0x100)


def legal_command(engine, tag):
    if engine == mm.ENG_DMA:
        return mm.dma(dir_store=0, axi_addr=0x1000, spad_addr=0x100, row_bytes=32, rows=2, axi_stride=32,
                      spad_stride=32, tag=tag)
    if engine in (mm.ENG_UNPACK_A, mm.ENG_UNPACK_B):
        return mm.unpack(unit_b=int(engine == mm.ENG_UNPACK_B), in_fmt=mm.IN_BF16, row_stride=32, count=1,
                         k_steps=1, tag=tag)
    if engine == mm.ENG_MATH:
        return mm.math(passes=1, m_count=1, n_count=1, k_steps=1, tag=tag)
    return mm.pack(slot_fmt=mm.ACC_FP32, out_fmt=mm.OUT_FP32, m_count=1, n_count=1, row_stride=64, tag=tag)


def fuzz_command(rng, tag):
    """A legal command with one to three fields set to boundary or random values, or an unknown opcode."""
    if rng.random() < 0.06:
        return mm.encode(rng.choice((0, 5, 6, 7, 8, 12, 15)), tag=tag, spec=rng.getrandbits(8))
    command = legal_command(rng.randrange(5), tag)
    layout = mm.COMMAND_LAYOUTS[command.opcode]
    names = [name for name in layout if name not in ("opcode", "tag")]
    value = command.value
    for name in rng.sample(names, rng.randint(1, 3)):
        lsb, width = layout[name]
        choice = rng.random()
        if choice < 0.6:
            field_value = rng.choice(BOUNDARY_VALUES)
        elif choice < 0.8:
            field_value = 16 * rng.getrandbits(max(1, width - 4)) + rng.choice((0, 0, 0, 8, 4, 1))
        else:
            field_value = rng.getrandbits(width)
        field_value &= (1 << width) - 1
        value = value & ~(((1 << width) - 1) << lsb) | field_value << lsb
    return mm.Command(value)


async def expect_register(env, name, expected, label, index=0):
    value = await env.read(reg(name, index))
    if value != expected:
        env.fail(f"{label}: {name}[{index}] {value:#x}, expected {expected:#x}")
    return value


@cocotb.test()
async def register_rules(dut):
    """Push checks against full lists, ILLEGAL capture, PUSH_STATUS, numeric interrupts and PERF_CLEAR."""
    seed = REGISTER_SEED
    env = MxuEnv(dut, seed, name="register_rules", rows=ROWS, backpressure=0.2)
    rng = env.rng
    env.log.info("register_rules: seed %d", env.seed)
    await env.start(run=False)

    # a write answered with PSLVERR for its strobes has no side effect, and a refused read returns 0
    await env.push(mm.encode(0, tag=0x11), retry=False)
    await env.write_ok(reg("IRQ_ENABLE"), 0x40)
    for word, value in enumerate(legal_command(mm.ENG_DMA, 0x12).words):
        await env.write_ok(reg("CMD", word), value)
    await env.sem_write(3, 4, 9)
    for name, value, strb in (("DOORBELL", 0, 0x1), ("DOORBELL", 0, 0x0), ("SEM_POST", 3, 0x3),
                              ("STICKY", 0x1FF, 0x1), ("IRQ_STATUS", 0x1FF, 0x7), ("PERF_CLEAR", 0, 0xE),
                              ("DMA_ERR_POP", 3, 0x1)):
        cycles = await env.read(reg("PERF", env_module.PERF_CYCLES))
        if not await env.write_checked(reg(name), value, strb=strb):
            env.fail(f"write to {name} with PSTRB {strb:#x} did not answer PSLVERR")
        label = f"{name} written with PSTRB {strb:#x}"
        await expect_register(env, "POOL", 64, label)
        await expect_register(env, "QUEUE", 48 << 16, label)
        await expect_register(env, "PUSH_STATUS", mm.REFUSE_OPCODE, label)
        await expect_register(env, "SEM", 0x904, label, index=3)
        await expect_register(env, "STICKY", env_module.STICKY_ILLEGAL, label)
        await expect_register(env, "IRQ_STATUS", 0x40, label)
        if await env.read(reg("PERF", env_module.PERF_CYCLES)) <= cycles:
            env.fail(f"{label}: PERF[0] cleared")
    if not int(dut.irq.value):
        env.fail("irq low with IRQ_STATUS.illegal and its enable set")
    await env.write_ok(reg("IRQ_ENABLE"), 0)
    for offset in (0x001, 0x002, 0x003, 0x00D, 0x081, 0x102, 0x203):
        value, error = await env.read_checked(offset)
        if not error or value:
            env.fail(f"read of unaligned offset {offset:#05x}: {value:#x}, PSLVERR {error}")
    for name in ("DOORBELL", "SEM_POST", "DMA_ERR_POP", "PERF_CLEAR"):
        value, error = await env.read_checked(reg(name))
        if error or value:
            env.fail(f"read of write-only {name} after writes: {value:#x}, PSLVERR {error}")
    await env.sem_write(3, 0, 15)
    await env.write_ok(reg("STICKY"), 0x1FF)
    await env.write_ok(reg("IRQ_STATUS"), 0x1FF)
    env.sticky_host = 0

    # an illegal command to a full list or a full pool is refused as illegal, not for room
    pool = PoolModel()
    tag = 0
    for engine in (mm.ENG_DMA, mm.ENG_UNPACK_A, mm.ENG_UNPACK_B, mm.ENG_MATH, mm.ENG_PACK):
        while True:
            tag = (tag + 1) & 0xFF
            expected = pool.push(engine)
            reason = await env.push(legal_command(engine, tag), retry=False)
            if reason != expected:
                env.fail(f"filling list {engine}: reason {reason}, expected {expected}")
            if reason != mm.REFUSE_NONE:
                break
            await ClockCycles(dut.clk, 16)
        await expect_register(env, "PUSH_STATUS", reason, f"list {engine} filled")
        queues = [await env.read(reg("QUEUE", index)) for index in range(5)]
        free = await env.read(reg("POOL"))
        illegal = mm.dma(dir_store=0, axi_addr=0x1008, spad_addr=0x100, row_bytes=32, rows=1, tag=0x80 + engine) \
            if engine == mm.ENG_DMA else mm.encode(engine + 8, tag=0x80 + engine)
        reason = await env.push(illegal, retry=False)
        expected = mm.validate(illegal, ROWS)
        if reason != expected:
            env.fail(f"illegal push to full list {engine} (pool free {pool.free}): reason {reason}, "
                     f"expected {expected}")
        if engine == mm.ENG_DMA:
            await expect_register(env, "ILLEGAL", expected | illegal.opcode << 8 | illegal.tag << 16,
                                  "illegal push to a full list")
        for index in range(5):
            await expect_register(env, "QUEUE", queues[index], "after refused pushes", index)
        await expect_register(env, "POOL", free, "after refused pushes")
        irq = await env.read(reg("IRQ_STATUS"))
        if not irq & 0x40:
            env.fail(f"IRQ_STATUS {irq:#x} after an illegal push to a full list")
        await env.write_ok(reg("IRQ_STATUS"), 0x40)
        # a push refused for room afterwards leaves the illegal interrupt and record alone
        reason = await env.push(legal_command(engine, 0x90 + engine), retry=False)
        if reason != pool.push(engine):
            env.fail(f"second push to full list {engine}: reason {reason}")
        await expect_register(env, "PUSH_STATUS", reason, f"room refusal on list {engine}")
        await expect_register(env, "IRQ_STATUS", 0, f"room refusal on list {engine}")
        await expect_register(env, "ILLEGAL", mm.REFUSE_ALIGN | mm.OPC_DMA << 8 | 0x80 << 16,
                              f"room refusal on list {engine}")
    if pool.free != 0:
        env.fail(f"pool model left {pool.free} entries free after filling every list")
    sticky = await env.read(reg("STICKY"))
    if sticky & 0x18 != 0x18:
        env.fail(f"STICKY {sticky:#x} after refused and illegal pushes")

    # fuzz of push checks; ILLEGAL holds the first illegal push after STICKY.illegal was cleared
    await env.reset(cycles=4, first_access=False)
    illegal_set, irq_set, record, last_refusal = False, False, 0, 0
    accepted = 0
    counts = [0] * 6
    for number in range(400):
        command = fuzz_command(rng, number & 0xFF)
        reason = await env.push(command, retry=False)
        counts[min(reason, 5) if reason != mm.REFUSE_LIST_FULL else 1] += 1
        if reason in (mm.REFUSE_FULL, mm.REFUSE_LIST_FULL):
            env.fail(f"fuzz push {number} refused for room with {accepted} commands queued")
        if reason != mm.REFUSE_NONE:
            last_refusal = reason
        if mm.REFUSE_OPCODE <= reason <= mm.REFUSE_ALIGN:
            if not illegal_set:
                record = reason | (command.opcode & 0xF) << 8 | command.tag << 16
            illegal_set = irq_set = True
        elif reason == mm.REFUSE_NONE:
            accepted += 1
        await expect_register(env, "PUSH_STATUS", last_refusal, f"fuzz push {number} {command}")
        if illegal_set:
            await expect_register(env, "ILLEGAL", record, f"fuzz push {number} {command}")
        sticky = await env.read(reg("STICKY"))
        irq = await env.read(reg("IRQ_STATUS"))
        if bool(sticky & env_module.STICKY_ILLEGAL) != illegal_set or bool(irq & 0x40) != irq_set:
            env.fail(f"fuzz push {number}: STICKY {sticky:#x}, IRQ_STATUS {irq:#x}, expected illegal "
                     f"{int(illegal_set)} and {int(irq_set)}")
        if rng.random() < 0.3:
            await env.write_ok(reg("STICKY"), env_module.STICKY_ILLEGAL)
            illegal_set = False
            env.sticky_host &= ~env_module.STICKY_ILLEGAL
        if rng.random() < 0.3:
            await env.write_ok(reg("IRQ_STATUS"), 0x40)
            irq_set = False
        if accepted >= 40:
            await env.reset(cycles=4, first_access=False)
            illegal_set, irq_set, record, last_refusal, accepted = False, False, 0, 0, 0
    env.log.info("fuzz reasons (accepted, room, opcode, format, count, align): %s", counts)
    if min(counts[0], *counts[2:]) == 0:
        env.fail(f"the fuzz missed a reason: {counts}")

    # the numeric interrupt is raised by every event, also with its STICKY bit already set
    await env.reset(cycles=4, first_access=False)
    await env.write_ok(reg("CTRL"), CTRL_RUN)
    await env.write_ok(reg("IRQ_ENABLE"), 0x80)
    await env.preload([(0x200, bytes([0x80, 0x7F] * 32))])
    for round_number in range(3):
        await env.push(mm.unpack(unit_b=0, in_fmt=mm.IN_BF16, spad_addr=0x200, row_stride=0, count=1, k_steps=1,
                                 tag=0x40 + round_number))
        await env.wait_idle()
        await ClockCycles(dut.clk, 2)
        irq = await env.read(reg("IRQ_STATUS"))
        sticky = await env.read(reg("STICKY"))
        if irq & 0x80 == 0 or sticky & 1 == 0 or not int(dut.irq.value):
            env.fail(f"unpack of infinities, round {round_number}: IRQ_STATUS {irq:#x}, STICKY {sticky:#x}, "
                     f"irq {dut.irq.value}")
        await env.write_ok(reg("IRQ_STATUS"), 0x80)
        await ClockCycles(dut.clk, 2)
        if (await env.read(reg("IRQ_STATUS"))) & 0x80 or int(dut.irq.value):
            env.fail(f"round {round_number}: IRQ_STATUS.numeric or irq still set after W1C")
        if not (await env.read(reg("STICKY"))) & 1:
            env.fail(f"round {round_number}: clearing IRQ_STATUS.numeric cleared STICKY.nan_inf")
    await env.write_ok(reg("STICKY"), 1)
    env.model.status.nan_inf = False

    # PERF_CLEAR clears every counter, and an idle engine counts only cycles
    await env.write_ok(reg("PERF_CLEAR"), 0)
    cleared_at = env.cycle
    perf = await env.perf()
    if perf[0] > env.cycle - cleared_at or any(perf[1:]):
        env.fail(f"PERF {perf} just after PERF_CLEAR with the engine idle")
    rows, row_bytes = rng.randint(2, 9), 16 * rng.randint(1, 40)
    await env.push(mm.dma(dir_store=0, axi_addr=0x3000, spad_addr=0x4000, row_bytes=row_bytes, rows=rows,
                          axi_stride=row_bytes + 16, spad_stride=row_bytes, tag=0x50))
    await env.wait_idle()
    perf = await env.perf()
    if not 0 < perf[6] < perf[0] or perf[env_module.PERF_DMA_BYTES] != rows * row_bytes:
        env.fail(f"PERF {perf} after one load of {rows} x {row_bytes} bytes")
    if any(perf[n] for n in (1, 2, 3, 4, 5, 7, 8, 9, 10, 13)):
        env.fail(f"PERF {perf}: counters of engines that did not run")
    await env.check("register_rules", final=True)
    env.finish()


@cocotb.test()
async def perf_dma_bytes(dut):
    """PERF[11] after DMA commands whose rows start or end inside a 32-byte beat, or cross 4 KiB."""
    env = MxuEnv(dut, PERF_SEED, name="perf_dma_bytes", rows=ROWS, backpressure=0.2)
    await env.start()
    shapes = [(0, 1, 16, 16), (0, 1, 32, 32), (16, 1, 16, 16), (16, 1, 48, 48), (0, 6, 208, 224),
              (0xFF0, 1, 64, 64), (16, 3, 0x1010, 0x1020)]
    for number in range(6):
        shapes.append((16 * env.rng.randint(0, 3), env.rng.randint(1, 9), 16 * env.rng.randint(1, 80),
                       16 * env.rng.randint(80, 100)))
    wrong = []
    for number, (offset, rows, row_bytes, axi_stride) in enumerate(shapes):
        for store in (0, 1):
            await env.write_ok(reg("PERF_CLEAR"), 0)
            await env.push(mm.dma(dir_store=store, axi_addr=0x8000 + offset if not store else 0x180000 + offset,
                                  spad_addr=0x2000, row_bytes=row_bytes, rows=rows, axi_stride=axi_stride,
                                  spad_stride=row_bytes, tag=2 * number + store))
            await env.wait_idle()
            counted = await env.read(reg("PERF", env_module.PERF_DMA_BYTES))
            label = f"{'store' if store else 'load'} of {rows} x {row_bytes} bytes at offset {offset:#x}"
            env.log.info("%s: PERF[11] %d, expected %d", label, counted, rows * row_bytes)
            if counted != rows * row_bytes:
                wrong.append(f"{label}: PERF[11] {counted}, expected {rows * row_bytes}")
    if wrong:
        env.fail(f"{len(wrong)} of {2 * len(shapes)} DMA commands counted wrongly in PERF[11]: " + "; ".join(wrong[:4]))
    await env.check("perf_dma_bytes", final=True)
    env.finish()


# pytest entry points, on the build of test_top

def test_soak_0():
    run_top_level("test_soak", "soak_0", SHARDS[0][0], ROWS)


def test_soak_1():
    run_top_level("test_soak", "soak_1", SHARDS[1][0], ROWS)


def test_soak_2():
    run_top_level("test_soak", "soak_2", SHARDS[2][0], ROWS)


def test_soak_3():
    run_top_level("test_soak", "soak_3", SHARDS[3][0], ROWS)


def test_compute_0():
    run_top_level("test_soak", "compute_0", COMPUTE_SHARDS[0][0], ROWS)


def test_compute_1():
    run_top_level("test_soak", "compute_1", COMPUTE_SHARDS[1][0], ROWS)


def test_register_rules():
    run_top_level("test_soak", "register_rules", REGISTER_SEED, ROWS)


def test_perf_dma_bytes():
    run_top_level("test_soak", "perf_dma_bytes", PERF_SEED, ROWS)

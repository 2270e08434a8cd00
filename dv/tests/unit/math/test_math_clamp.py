import sys
import time
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from tests.unit.math.test_math_array import (ACC_FP16, ELWADD, FP16, Instruction, Stimulus,  # noqa: E402
                                             arith, array_sources, start)

ROUNDS = 64
TOP_EXPONENT = 31


def fp16_slots(sign, exponent, mantissa):
    return ((sign << 15) | (exponent << 10) | mantissa) << 16


def reach_check(dut, bench, firsts, name, started):
    """Fails unless at least 1000 first sums reached exponent 31, then ends the test."""
    reached = 0
    for first in firsts:
        if first.model is None:
            bench.fail(f"instruction {first.index} has no model result")
            continue
        exponent = (first.model.slots >> 26) & 0x1F
        reached += int(np.count_nonzero(exponent == TOP_EXPONENT))
    dut._log.info(f"{name}: {reached} datums rounded into exponent {TOP_EXPONENT} and fed forward, "
                  f"{bench.forward_reads} accumulator reads")
    if reached < 1000:
        bench.fail(f"{name} stimulus: only {reached} datums reach exponent {TOP_EXPONENT}")
    bench.finish(name, started)


@cocotb.test()
async def forwarded_fp16_clamp(dut):
    """ELWADD pairs into one FP16 block in consecutive cycles, the first rounding up to 2^16."""
    started = time.perf_counter()
    bench = await start(dut, 81)
    bench.forward = True
    stim = Stimulus(bench.rows, 82)
    rng = stim.rng
    shape = (bench.rows, 16)
    zeros = np.zeros(shape, dtype=np.int64)

    # dst at the largest exponent-30 value, 65504, plus a of 16 to 32 gives sums from 65520 to
    # 65536, which round up into exponent 31; every other round keeps a few below it
    firsts = []
    instructions = []
    for round_index in range(ROUNDS):
        half, block = stim.addr()
        a_tile, _, _ = stim.filler(FP16)
        top = round_index % 4 != 3
        mantissa = np.full(shape, 1023) if top else rng.integers(1000, 1023, shape)
        preload = fp16_slots(rng.integers(0, 2, shape), 30, mantissa)
        signs = (preload >> 31) & 1
        a_elw = arith.make_operand(signs, rng.integers(0, 1024, shape), np.full(shape, 19))
        first = Instruction(ELWADD, FP16, ACC_FP16, 0, 0, half, block, a_tile, zeros, a_elw,
                            label="rounds up to exponent 31", preload=preload)
        second = Instruction(ELWADD, FP16, ACC_FP16, 0, 0, half, block, a_tile, zeros, zeros,
                             label="adds zero to the forwarded sum")
        firsts.append(first)
        instructions += [first, second]
    bench.submit(instructions)
    await bench.run()
    bench.check_completed()

    reach_check(dut, bench, firsts, "forwarded_fp16_clamp", started)


@cocotb.test()
async def forwarded_fp16_carry_clamp(dut):
    """ELWADD pairs whose first sum rounds up from exponent 30 to 31 at the lane exponent."""
    started = time.perf_counter()
    bench = await start(dut, 83)
    bench.forward = True
    stim = Stimulus(bench.rows, 84)
    rng = stim.rng
    shape = (bench.rows, 16)
    zeros = np.zeros(shape, dtype=np.int64)

    # a and b of exponent 29 hold the lane exponent at or above the Dst's, so the sum is
    # formed at the lane exponent with a bit below its fp16 lsb. In units of 16 it is
    # 2048 + a + b + dst, and 4095 rounds up to 2^16 while 4094 stays at 65504
    firsts = []
    instructions = []
    for round_index in range(ROUNDS):
        half, block = stim.addr()
        a_tile, _, _ = stim.filler(FP16)
        a_man = rng.integers(0, 1024, shape)
        b_man = rng.integers(0, 1024, shape)
        dst_units = 2047 - a_man - b_man - (1 if round_index % 4 == 3 else 0)
        dst_units = np.maximum(dst_units, 1)
        dst_exp = np.floor(np.log2(dst_units)).astype(np.int64)
        dst_man = (dst_units << (10 - dst_exp)) & 0x3FF
        signs = rng.integers(0, 2, shape)
        preload = fp16_slots(signs, dst_exp + 19, dst_man)
        a_elw = arith.make_operand(signs, a_man, np.full(shape, 29))
        b_block = arith.make_operand(signs, b_man, np.full(shape, 29))
        first = Instruction(ELWADD, FP16, ACC_FP16, 0, 0, half, block, a_tile, b_block, a_elw,
                            label="rounds up to exponent 31 at the lane exponent", preload=preload)
        second = Instruction(ELWADD, FP16, ACC_FP16, 0, 0, half, block, a_tile, zeros, zeros,
                             label="adds zero to the forwarded sum")
        firsts.append(first)
        instructions += [first, second]
    bench.submit(instructions)
    await bench.run()
    bench.check_completed()

    reach_check(dut, bench, firsts, "forwarded_fp16_carry_clamp", started)


# pytest entry points, on the ROWS = 8 build of the math array tests, which has no
# coverage (the math array's coverage is measured at ROWS = 2)

def _run_clamp(testcase, run_name):
    from mxu_runner import BUILD_ROOT, run

    run_dir = BUILD_ROOT / f"math_array_r8_{run_name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    run(toplevel="mxu_math_array",
        sources=array_sources(),
        test_module="tests.unit.math.test_math_clamp",
        test_dir=run_dir,
        build_name="math_array_r8",
        parameters={"ROWS": 8},
        testcase=[testcase],
        coverage=False)


def test_math_forwarded_clamp():
    _run_clamp("forwarded_fp16_clamp", "clamp")


def test_math_forwarded_carry_clamp():
    _run_clamp("forwarded_fp16_carry_clamp", "carry_clamp")

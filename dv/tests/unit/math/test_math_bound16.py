import json
import os
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import numpy as np

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import cocotb  # noqa: E402
from tests.unit.math.test_math_array import (ACC_BF16, ACC_BLOCKS, ACC_FP16, COLS, EXP8, FP16, KDIM,  # noqa: E402
                                             MATMUL, PHASE_SHIFT, TRUNCATION, Instruction, MathGenerators, arith,
                                             array_sources, start)

BLOCKS = 10000
SHARDS = 4
CASES = (("bf16", "nearest"), ("bf16", "stochastic"), ("fp16", "nearest"), ("fp16", "stochastic"))
ACC = {"bf16": ACC_BF16, "fp16": ACC_FP16}
OPND = {"bf16": EXP8, "fp16": FP16}
# significant bits, exponent bias and smallest normal magnitude of each slot format
PRECISION = {"bf16": 8, "fp16": 11}
SLOT_BIAS = {"bf16": 127, "fp16": 15}
FLUSH_LIMIT = {"bf16": 2.0 ** -126, "fp16": 2.0 ** -14}
FP16_LOW, FP16_HIGH = 14, 20


def significand(words):
    return 1024 + ((words >> 8) & 0x3FF)


def narrow_data(rng, blocks, fmt):
    """Operands, Dst slots and per-block truncation rows of one case.

    EXP8 blocks alternate between BF16 and TF32 significands, with exponent windows of random
    width up to 40 as in the FP32 test. FP16 operand exponents stay in 14 to 20, so that every
    lane exponent is 1 or more in phase 3 and no sum reaches the clamp.
    """
    if fmt == "bf16":
        spread = rng.integers(0, 41, blocks)
        low = rng.integers(87, 128, blocks)
        bias = 127
        short = np.arange(blocks) % 2 == 0
    else:
        spread = rng.integers(0, FP16_HIGH - FP16_LOW + 1, blocks)
        low = FP16_LOW + rng.integers(0, FP16_HIGH - FP16_LOW + 1, blocks) % (FP16_HIGH - FP16_LOW + 1 - spread)
        bias = 15
        short = np.zeros(blocks, dtype=bool)

    def words(shape):
        width = spread[:, None, None] + 1
        exp = low[:, None, None] + np.floor(rng.random((blocks,) + shape) * width).astype(np.int64)
        man = rng.integers(0, 1024, (blocks,) + shape)
        man = np.where(short[:, None, None], man & 0x3F8, man)
        return arith.make_operand(rng.integers(0, 2, (blocks,) + shape), man, exp)

    a_tile = words((KDIM, COLS))
    b_block = words((8, COLS))

    # dst of the products' size or a clear, with a random low half that the slot ignores
    clear = rng.random(blocks) < 0.5
    mid = low + spread - bias
    shape = (blocks, 8, COLS)
    sign = rng.integers(0, 2, shape)
    if fmt == "bf16":
        d_exp = np.clip(mid[:, None, None] + 127 + rng.integers(-20, 21, shape), 1, 254)
        high = sign << 15 | d_exp << 7 | rng.integers(0, 1 << 7, shape)
    else:
        d_exp = np.clip(mid[:, None, None] + 15 + rng.integers(-6, 7, shape), 1, 29)
        high = sign << 15 | d_exp << 10 | rng.integers(0, 1 << 10, shape)
    dst = high << 16 | rng.integers(0, 1 << 16, shape)
    dst = np.where(clear[:, None, None], 0, dst)
    rows = np.where(short, 0, 1)
    delta = np.array([TRUNCATION["bf16"], TRUNCATION["fp16"]])[rows].T
    return a_tile, b_block, dst, clear, delta


def products(a_tile, b_block, opnd_fmt):
    """Exact products x_k of every datum, shape (blocks, 8, 16, 16) with k last."""
    a = arith.operand_value(a_tile, opnd_fmt)
    b = arith.operand_value(b_block, opnd_fmt)
    return b[:, :, None, :] * np.swapaxes(a, -1, -2)[:, None, :, :]


def partial_sums(a_tile, b_block, opnd_fmt):
    """Exact sums of the partial products that passes 1 to 4 add, shape (4, blocks, 8, 16)."""
    bias = 127 if opnd_fmt == EXP8 else 15
    a_sig = np.swapaxes(significand(a_tile), -1, -2)[:, None, :, :]
    b_sig = significand(b_block)[:, :, None, :]
    a_hi, a_lo = a_sig & ~0x3F, a_sig & 0x3E
    b_hi, b_lo = b_sig & ~0xF, b_sig & 0xF
    exp_sum = (np.swapaxes(a_tile, -1, -2) & 0xFF)[:, None, :, :] + (b_block & 0xFF)[:, :, None, :]
    scale = np.ldexp(1.0, (exp_sum - 2 * bias - 20).astype(np.int32))
    negative = ((np.swapaxes(a_tile, -1, -2) >> 18)[:, None, :, :] ^ (b_block >> 18)[:, :, None, :]) & 1
    signed = np.where(negative == 1, -scale, scale)
    return np.stack([(part * signed).sum(axis=-1)
                     for part in (a_hi * b_hi, a_lo * b_hi, a_hi * b_lo, a_lo * b_lo)])


def narrow_bounds(a_tile, b_block, dst, fmt, mode, delta):
    """Bounds after 1 to 4 passes and the rounding bound of each pass's unrounded sum, each (4, blocks, 8, 16)."""
    opnd_fmt = OPND[fmt]
    total = np.abs(products(a_tile, b_block, opnd_fmt)).sum(axis=-1)
    d = np.abs(arith.slot_value(dst, ACC[fmt]))

    bias = 127 if opnd_fmt == EXP8 else 15
    a_exp = (np.swapaxes(a_tile, -1, -2) & 0xFF)[:, None, :, :]
    b_exp = (b_block & 0xFF)[:, :, None, :]
    exp_sum = a_exp + b_exp - 2 * bias
    scale = [np.ldexp(1.0, exp_sum[..., lane * 8:(lane + 1) * 8].max(axis=-1).astype(np.int32))
             for lane in range(2)]

    align_bits = 23 if mode == "stochastic" else 10
    final_unit = 2.0 ** (1 - PRECISION[fmt]) if mode == "stochastic" else 2.0 ** -PRECISION[fmt]
    bounds = []
    unrounded = []
    accumulated = np.zeros_like(total)
    reference = 17 * 2.0 ** -53 * (d + total)
    for phase in range(4):
        step = 2.0 ** -PHASE_SHIFT[phase]
        lane_align = 3.5 * 2.0 ** -10 * step * (scale[0] + scale[1])
        dst_in = d + total + accumulated
        common = np.maximum(np.maximum(scale[0], scale[1]) * step, dst_in)
        combine_align = 1.5 * 2.0 ** -align_bits * common
        final = final_unit * (dst_in + lane_align + combine_align)
        unrounded.append(accumulated + lane_align + combine_align)
        accumulated = accumulated + lane_align + combine_align + final
        bounds.append(delta[phase][:, None, None] * total + accumulated + reference)
    return np.stack(bounds), np.stack(unrounded), reference


def flush_free(a_tile, b_block, dst, fmt, unrounded, reference):
    """Whether no pass up to each count can flush, shape (4, blocks, 8, 16).

    Every term, lane sum and result is a multiple of the finest grid among the datum's
    products and Dst value, since each rounding is to a power of two. A datum whose grid is
    at least the flush limit never flushes. Otherwise pass p can flush only when the exact
    sum of d and the partial products up to p lies within the bound of the unrounded sum
    of that pass from the flush limit.
    """
    opnd_fmt = OPND[fmt]
    limit = FLUSH_LIMIT[fmt]
    bias = 127 if opnd_fmt == EXP8 else 15
    exp_sum = (np.swapaxes(a_tile, -1, -2) & 0xFF)[:, None, :, :] + (b_block & 0xFF)[:, :, None, :]
    product_grid = np.ldexp(1.0, (exp_sum.min(axis=-1) - 2 * bias - 20).astype(np.int32))
    slot_exp = (dst >> 23) & 0xFF if fmt == "bf16" else (dst >> 26) & 0x1F
    dst_grid = np.where(dst >> 16 & 0x7FFF,
                        np.ldexp(1.0, (slot_exp - SLOT_BIAS[fmt] - PRECISION[fmt] + 1).astype(np.int32)), np.inf)
    coarse = np.minimum(product_grid, dst_grid) >= limit

    partial = np.cumsum(partial_sums(a_tile, b_block, opnd_fmt), axis=0) + arith.slot_value(dst, ACC[fmt])
    safe = coarse | (np.abs(partial) - unrounded - reference >= limit)
    return np.logical_and.accumulate(safe, axis=0)


def model_expectations(instructions, previous, generators, rows):
    """Sets the model's result of each instruction from the result of the pass before it (previous, an index).

    The R of each stochastic instruction comes from generators stepped in issue order, as
    the bench steps its own.
    """
    slots = [None] * len(instructions)
    for instruction in instructions:
        if instruction.seed is not None:
            generators.reseed(instruction.seed)
        instruction.random = generators.step() if instruction.stochastic else None
    chunk = 512
    for first in range(0, len(instructions), chunk):
        part = range(first, min(first + chunk, len(instructions)))
        for phase in range(4):
            indices = [n for n in part if instructions[n].phase == phase]
            batch = [instructions[n] for n in indices]
            dst = np.stack([np.zeros((rows, COLS), np.int64) if instructions[n].clear
                            else instructions[n].preload if previous[n] is None else slots[previous[n]]
                            for n in indices])
            random = np.stack([instruction.random for instruction in batch]) if batch[0].stochastic else None
            result = arith.apply_instruction(MATMUL, batch[0].opnd_fmt, batch[0].acc_fmt, phase, 0,
                                             np.stack([instruction.a_tile for instruction in batch]),
                                             np.stack([instruction.b_block for instruction in batch]), None, dst,
                                             random=random)
            for n, index in enumerate(indices):
                batch[n].expected_dst = dst[n]
                batch[n].expected = arith.BlockResult(result.slots[n], result.overflow[n], result.flush[n])
                slots[index] = result.slots[n]


async def bound16(dut, shard):
    """One shard of the 16-bit error-bound test, a quarter of its blocks over the four cases."""
    started = time.perf_counter()
    bench = await start(dut, 141 + shard)
    rows = bench.rows
    rng = np.random.default_rng(14200 + shard)
    per_case = int(os.environ.get("MXU_BOUND16_BLOCKS", BLOCKS)) // SHARDS // len(CASES)
    tiles_per_block = 8 // rows
    summary = {"blocks": 0, "worst": {}, "outside": 0, "datums": 0, "left_out": {}}
    sim_seconds = 0.0
    seeded = False
    generators = MathGenerators(rows)
    for fmt, mode in CASES:
        opnd_fmt = OPND[fmt]
        acc_fmt = ACC[fmt]
        a_tile, b_block, dst, clear, delta = narrow_data(rng, per_case, fmt)
        bounds, unrounded, reference = narrow_bounds(a_tile, b_block, dst, fmt, mode, delta)
        in_scope = flush_free(a_tile, b_block, dst, fmt, unrounded, reference)

        # one data block per accumulator block, its four passes interleaved with 63 others
        jobs = [(n, t) for n in range(per_case) for t in range(tiles_per_block)]
        group = 2 * ACC_BLOCKS
        instructions = []
        previous = []
        places = []
        for first in range(0, len(jobs), group):
            batch = jobs[first:first + group]
            for phase in range(4):
                for slot, (n, t) in enumerate(batch):
                    rows_of = slice(t * rows, (t + 1) * rows)
                    instruction = Instruction(
                        MATMUL, opnd_fmt, acc_fmt, phase, int(clear[n] and phase == 0),
                        slot // ACC_BLOCKS, slot % ACC_BLOCKS, a_tile[n], b_block[n, rows_of],
                        None, last=int(phase == 3), label=f"bound16 {fmt} {mode} {n} {t}",
                        preload=dst[n, rows_of] if phase == 0 else None)
                    instruction.stochastic = int(mode == "stochastic")
                    if mode == "stochastic" and not seeded:
                        instruction.seed = int(rng.integers(0, 1 << 32))
                        seeded = True
                    previous.append(len(instructions) - len(batch) if phase > 0 else None)
                    if phase > 0:
                        instruction.a_int = instructions[-len(batch)].a_int
                        instruction.b_int = instructions[-len(batch)].b_int
                        instruction.e_int = instructions[-len(batch)].e_int
                    instruction.prepare(bench.poison)
                    instructions.append(instruction)
                    places.append((phase, n, rows_of))
        model_expectations(instructions, previous, generators, rows)
        bench.submit(instructions)
        sim_started = time.perf_counter()
        await bench.run()
        bench.check_completed()
        sim_seconds += time.perf_counter() - sim_started

        exact = arith.slot_value(dst, acc_fmt) + products(a_tile, b_block, opnd_fmt).sum(axis=-1)
        engine_slots = np.zeros((4,) + exact.shape, dtype=np.int64)
        for instruction, (phase, n, rows_of) in zip(instructions, places):
            if instruction.observed is None:
                bench.fail(f"bound16: no result for {instruction.label} phase {phase}")
            else:
                engine_slots[phase, n, rows_of] = instruction.observed
        summary["blocks"] += per_case
        for passes in range(1, 5):
            key = f"{fmt} {mode} {passes}"
            scope = in_scope[passes - 1]
            engine = arith.slot_value(engine_slots[passes - 1], acc_fmt)
            error = np.abs(engine - exact)
            ratio = np.where(scope, error / bounds[passes - 1], 0.0)
            worst = float(np.nanmax(ratio))
            summary["worst"][key] = worst
            summary["left_out"][key] = int(np.count_nonzero(~scope))
            outside = np.argwhere(scope & ~(error <= bounds[passes - 1]))
            summary["outside"] += len(outside)
            summary["datums"] += int(np.count_nonzero(scope))
            dut._log.info(f"{key} pass{'es' if passes > 1 else ''}: worst error/bound {worst:.3f}, "
                          f"{len(outside)} of {int(np.count_nonzero(scope))} outside, "
                          f"{int(np.count_nonzero(~scope))} left out near the flush limit")
            for n, i, j in outside[:5]:
                bench.fail(f"bound16 {key} passes, block {n} row {i} col {j}: engine {engine[n, i, j]!r} "
                           f"exact {exact[n, i, j]!r} error {error[n, i, j]:.3e} "
                           f"bound {bounds[passes - 1][n, i, j]:.3e}")
            if len(outside) > 5:
                bench.failure_count += len(outside) - 5

    elapsed = time.perf_counter() - started
    summary["seconds"] = elapsed
    dut._log.info(f"bound16 shard {shard}: {summary['blocks']} blocks of 8x16 at ROWS={rows}, "
                  f"{elapsed:.1f} s ({sim_seconds:.1f} s of it simulating)")
    Path(f"bound16_{shard}.json").write_text(json.dumps(summary))
    bench.finish(f"bound16_{shard}", started)


def _bound16_test(shard):
    async def run_shard(dut):
        await bound16(dut, shard)

    run_shard.__doc__ = f"16-bit error-bound blocks, shard {shard} of {SHARDS}."
    return cocotb.test(name=f"bound16_{shard}")(run_shard)


for _shard in range(SHARDS):
    globals()[f"bound16_{_shard}"] = _bound16_test(_shard)


# pytest entry point, on the ROWS = 8 build of the math array tests

def _run(testcase, run_name):
    from mxu_runner import BUILD_ROOT, run

    run_dir = BUILD_ROOT / f"math_array_r8_{run_name}"
    run_dir.mkdir(parents=True, exist_ok=True)
    run(toplevel="mxu_math_array",
        sources=array_sources(),
        test_module="tests.unit.math.test_math_bound16",
        test_dir=run_dir,
        build_name="math_array_r8",
        parameters={"ROWS": 8},
        testcase=testcase,
        coverage=False)
    return run_dir


def test_math_error_bound_16bit():
    from mxu_runner import BUILD_ROOT, cores

    started = time.perf_counter()
    blocks = int(os.environ.get("MXU_BOUND16_BLOCKS", BLOCKS))
    errors = []

    # the first shard builds the model, and the others then run side by side on it
    def run_shard(shard):
        try:
            _run([f"bound16_{shard}"], f"bound16_{shard}")
        except BaseException as error:
            errors.append(f"shard {shard}: {error!r}")

    run_shard(0)
    with ThreadPoolExecutor(max_workers=max(1, min(SHARDS - 1, cores()))) as pool:
        list(pool.map(run_shard, range(1, SHARDS)))

    worst = {}
    left_out = {}
    outside = 0
    ran = 0
    for shard in range(SHARDS):
        path = BUILD_ROOT / f"math_array_r8_bound16_{shard}" / f"bound16_{shard}.json"
        if not path.exists():
            errors.append(f"shard {shard} left no summary")
            continue
        summary = json.loads(path.read_text())
        path.unlink()
        ran += summary["blocks"]
        outside += summary["outside"]
        for key, ratio in summary["worst"].items():
            worst[key] = max(worst.get(key, 0.0), ratio)
            left_out[key] = left_out.get(key, 0) + summary["left_out"][key]
    for key in sorted(worst):
        print(f"bound16 {key} pass(es): worst error/bound {worst[key]:.3f}, {left_out[key]} datums left out")
    print(f"bound16: {ran} blocks of 8x16 in {SHARDS} shards, {outside} datums outside the bound, "
          f"{time.perf_counter() - started:.1f} s")
    assert not errors, "\n".join(errors)
    assert ran == blocks // SHARDS // len(CASES) * len(CASES) * SHARDS, f"only {ran} blocks ran"

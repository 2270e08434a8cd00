import sys
from pathlib import Path

import cocotb
import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1]))

import mxu_streams as streams  # noqa: E402
from mxu_env import MxuEnv  # noqa: E402
from mxu_runner import run_top_level  # noqa: E402
from mxu_streams import Gemm, float_bits  # noqa: E402

mm = streams.mm
ROWS = streams.ROWS
SEED = 2313
SCALES = 0x30000
SCALE_BYTES = 0x4000


@cocotb.test()
async def fp8_scaled_steps(dut):
    """FP8 GEMMs of several k-steps and tiles, each row scaled by its own byte, checked against the model."""
    env = MxuEnv(dut, SEED, name="fp8_scaled_steps", rows=ROWS)
    await env.start()
    rng = env.np_rng

    # a distinct scale byte for every position, so a scale read from the wrong step shows
    await env.preload([(SCALES, rng.integers(110, 140, SCALE_BYTES).astype(np.uint8).tobytes())])
    shapes = ((mm.IN_E4M3, False), (mm.IN_E5M2, False), (mm.IN_E4M3, True), (mm.IN_E5M2, True))
    for index, (in_fmt, transpose) in enumerate(shapes):
        m_blocks, n_tiles, k_steps = int(rng.integers(1, 5)), int(rng.integers(2, 5)), int(rng.integers(2, 5))
        base = 0x8000 * index
        gemm = Gemm(ROWS * m_blocks, 16 * n_tiles, 16 * k_steps, in_fmt=in_fmt, passes=4, transpose=transpose,
                    a_addr=base, b_addr=base + 0x2000, c_addr=base + 0x4000, scale_addr=SCALES,
                    half=index % 2, acc_base=8 * index)
        a_bits = float_bits(rng, (gemm.k, gemm.n), in_fmt)
        b_bits = float_bits(rng, (gemm.m, gemm.k), in_fmt)
        env.log.info("fp8 gemm %d: format %d transpose %d m %d n %d k %d", index, in_fmt, transpose, gemm.m,
                     gemm.n, gemm.k)
        await env.preload([(gemm.a_addr, gemm.a_image(a_bits)), (gemm.b_addr, gemm.b_image(b_bits))])
        await env.run_stream(streams.gemm_stream(gemm, math_post=0, pack_wait=0))
        await env.check(f"fp8_scaled_steps_{index}", final=index == len(shapes) - 1)
    env.finish()


# pytest entry point, on the build of test_top

def test_fp8_scaled_steps():
    run_top_level("test_fp8_steps", "fp8_scaled_steps", SEED, ROWS)

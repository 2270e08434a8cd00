"""Gate-level run of the synthesized mxu_top at ROWS = 2, netlists named by MXU_GLS_NETLISTS."""

import os
import sys
from pathlib import Path

import cocotb

REPO = Path(__file__).resolve().parents[2]
TOP_TESTS = REPO / "dv" / "tests" / "top"
sys.path[:0] = [str(REPO / "dv"), str(TOP_TESTS)]

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import MxuEnv  # noqa: E402
from mxu_runner import run  # noqa: E402
from mxu_streams import Gemm, float_bits  # noqa: E402

mm = env_module.mm
ROWS = 2
SEED = 2101
AXI_OUT = 0x180000

# the stream builders count blocks of the build's own rows
streams.ROWS = ROWS


@cocotb.test()
async def gemm_bf16_gls(dut):
    env = MxuEnv(dut, SEED, name="gemm_bf16_gls", rows=ROWS)
    await env.start()
    gemm = Gemm(16, 32, 32, a_addr=0x00000, b_addr=0x04000, c_addr=0x08000)
    a_bits = float_bits(env.np_rng, (32, 32), mm.IN_BF16, spread=12)
    b_bits = float_bits(env.np_rng, (16, 32), mm.IN_BF16, spread=12)
    env.stage_axi(0x000000, gemm.a_image(a_bits))
    env.stage_axi(0x004000, gemm.b_image(b_bits))
    commands = streams.dma_gemm_stream(gemm, 0x000000, 0x004000, AXI_OUT)
    cycles = await env.run_stream(commands)
    env.log.info("gate-level gemm 16x32x32 BF16 end to end: %d cycles", cycles)
    env.compare("gemm_bf16_gls")
    env.finish()


def test_gemm_bf16_gls():
    netlists = os.environ.get("MXU_GLS_NETLISTS", "").split()
    assert netlists, "MXU_GLS_NETLISTS names no netlist"
    cells = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    # the library's flops are replaced by syn/gls/mxu_asap7_seq.sv
    combinational = [path for path in sorted(cells.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    sources = [
        REPO / "rtl" / "pkg" / "mxu_pkg.sv",
        *map(Path, netlists),
        *combinational,
        cells / "empty.v",
        REPO / "syn" / "gls" / "mxu_asap7_seq.sv",
        *sorted((REPO / "syn" / "macros").glob("*.sv")),
        TOP_TESTS / "mxu_tb_top.sv",
    ]
    run(
        toplevel="mxu_tb_top",
        sources=sources,
        test_module="test_gls_top",
        test_dir=Path(__file__).resolve().parent,
        build_name="mxu_top_gls",
        parameters={"ROWS": ROWS},
        defines={"MXU_GLS": 1},
        testcase="gemm_bf16_gls",
        seed=SEED,
        extra_args=["-Wno-PINNOTFOUND", "-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD", "-Wno-lint", "-Wno-style",
                    "-Wno-MULTIDRIVEN"],
    )

"""Gate-level GEMM at ROWS = 2 with the netlists named by MXU_GLS_NETLISTS in place of their RTL.

MXU_GLS_UNIT names the build. The RTL source of each netlist's top module is left out, and
every other unit stays RTL.
"""

import os
import re
import sys
import time
from collections import Counter
from pathlib import Path

import cocotb

REPO = Path(__file__).resolve().parents[2]
TOP_TESTS = REPO / "dv" / "tests" / "top"
sys.path[:0] = [str(REPO / "dv"), str(TOP_TESTS)]

import mxu_env as env_module  # noqa: E402
import mxu_streams as streams  # noqa: E402
from mxu_env import MxuEnv  # noqa: E402
from mxu_runner import BUILD_ROOT, read_filelist, run  # noqa: E402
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


MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(", re.M)
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\(", re.M)
PARAMETERIZED = re.compile(r"^(\s+)(\\\S+|\w+) #\(\n(?:\s+\.\w+\(.*\),?\n)+\s+\) ", re.M)


def netlist_modules(path):
    """{module: Counter of the modules and cells it instantiates} of one netlist."""
    text = Path(path).read_text()
    starts = list(MODULE.finditer(text))
    modules = {}
    for index, match in enumerate(starts):
        end = starts[index + 1].start() if index + 1 < len(starts) else len(text)
        body = text[match.end():end]
        modules[match.group(1)] = Counter(kind for kind, _ in INSTANCE.findall(body) if kind != "module")
    return modules


def cells(modules, name):
    """Cells and macros under module name, counting each instance of a submodule in full."""
    total = 0
    for kind, count in modules[name].items():
        if kind in modules:
            total += count * cells(modules, kind)
        elif kind.endswith("_ASAP7_75t_R") or kind.startswith("fake"):
            total += count
    return total


def without_parameters(path, folder):
    """A copy of a netlist in folder, its black boxes without the parameter values of the synthesis.

    syn/gls/param_check.py compares those values with the engine's. Verilator would refuse
    them, because they include local parameters and genvars.
    """
    text = Path(path).read_text()
    stripped = PARAMETERIZED.sub(lambda match: f"{match.group(1)}{match.group(2)} ", text)
    if stripped == text:
        return Path(path)
    folder.mkdir(parents=True, exist_ok=True)
    copy = folder / (Path(path).parent.parent.name + ".v")
    if not copy.exists() or copy.read_text() != stripped:
        copy.write_text(stripped)
    return copy


def test_gemm_bf16_gls():
    unit = os.environ.get("MXU_GLS_UNIT", "")
    netlists = os.environ.get("MXU_GLS_NETLISTS", "").split()
    assert unit and netlists, "MXU_GLS_UNIT and MXU_GLS_NETLISTS must name the build and its netlists"

    # a netlist's top module is the one whose name yosys did not derive from a parent's
    replaced = set()
    for path in netlists:
        modules = netlist_modules(path)
        tops = [name for name in modules if not name.startswith("\\")]
        assert len(tops) == 1, f"{path} has top modules {tops}, one expected"
        replaced.add(tops[0])
        print(f"netlist {tops[0]}: {path}, {cells(modules, tops[0])} cells")

    engine = list(dict.fromkeys(read_filelist("mxu.f")))
    rtl = [path for path in engine if not set(re.findall(r"^module\s+(\w+)", path.read_text(), re.M)) & replaced]
    dropped = len(engine) - len(rtl)
    assert dropped == len(replaced), f"{dropped} RTL files left out for the {len(replaced)} netlist modules"

    # Verilator gives every instance its own copy of a module's logic, which took the 96 lanes
    # and combiners past 8 GB, so each netlist module is verilated once as a hierarchical block
    folder = BUILD_ROOT / f"mxu_top_gls_{unit}-netlists"
    folder.mkdir(parents=True, exist_ok=True)
    blocks = folder / "hier_blocks.vlt"
    blocks.write_text("`verilator_config\n" + "".join(f'hier_block -module "{name}"\n' for name in sorted(replaced)))

    cell_models = Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    # the library's flops are replaced by syn/gls/mxu_asap7_seq.sv
    combinational = [path for path in sorted(cell_models.glob("*RVT*.v")) if "_SEQ_" not in path.name]
    sources = [
        *rtl,
        *(without_parameters(path, folder) for path in netlists),
        *combinational,
        cell_models / "empty.v",
        REPO / "syn" / "gls" / "mxu_asap7_seq.sv",
        *sorted((REPO / "syn" / "macros").glob("*.sv")),
        TOP_TESTS / "mxu_tb_top.sv",
    ]
    times = {}
    started = time.time()
    try:
        run(
            toplevel="mxu_tb_top",
            sources=sources,
            test_module="test_gls_top",
            test_dir=Path(__file__).resolve().parent,
            build_name=f"mxu_top_gls_{unit}",
            parameters={"ROWS": ROWS},
            defines={"MXU_GLS": 1},
            testcase="gemm_bf16_gls",
            seed=SEED,
            coverage=False,
            times=times,
            # the C++ compiler takes most of the build time, and the run is short
            extra_args=["-CFLAGS", "-O0", str(REPO / "syn" / "gls" / "netlist.vlt"), "--hierarchical", str(blocks),
                        "-Wno-SPECIFYIGN", "-Wno-TIMESCALEMOD",
                        "-Wno-lint", "-Wno-style", "-Wno-MULTIDRIVEN"],
        )
    finally:
        print(f"gate-level unit {unit}: build {times.get('build', float('nan')):.0f} s, "
              f"run {times.get('test', float('nan')):.0f} s, {time.time() - started:.0f} s wall")

"""Builds a Verilator model of one RTL top and runs cocotb tests against it."""

import os
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

# the runner compiles a model with at most four jobs; the top level has hundreds of files
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = os.cpu_count() or 4

REPO = Path(__file__).resolve().parents[1]
BUILD_ROOT = Path(os.environ.get("MXU_BUILD_DIR", REPO / "build"))
COVERAGE_DIR = BUILD_ROOT / "coverage"


def read_filelist(name):
    """Returns the source paths of rtl/<name>, expanding nested -f lines."""
    sources = []
    for line in (REPO / "rtl" / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir"):
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip().removeprefix("rtl/"))
        else:
            sources.append(REPO / line)
    return sources


def run(toplevel, sources, test_module, test_dir, build_name=None, parameters=None,
        defines=None, testcase=None, seed=12345, timeout_s=None, extra_args=(),
        coverage=True, coverage_off=(), public_modules=()):
    """Builds (once per build_name) and runs test_module; raises when a test fails.

    With MXU_COVERAGE=1 the model is built apart with line and user coverage, and the run
    writes COVERAGE_DIR/<build_name>-<test_module>[-<testcase>].dat. A build with
    coverage=False stays uninstrumented, and coverage_off names source globs that are
    measured by another testbench. public_modules are the modules whose signals the
    tests read besides the toplevel's.
    """
    name = build_name or toplevel
    coverage = coverage and os.environ.get("MXU_COVERAGE") == "1"
    build_dir = BUILD_ROOT / (f"{name}-coverage" if coverage else name)
    coverage_args = []
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed % 65536 + 1}"]
    if coverage:
        # toggle coverage stays off: it is not part of the sign-off figures
        build_dir.mkdir(parents=True, exist_ok=True)
        off = build_dir / "coverage_off.vlt"
        off.write_text("`verilator_config\n" + "".join(f'coverage_off -file "{glob}"\n' for glob in coverage_off))
        coverage_args = ["--coverage-line", "--coverage-user", str(off)]
        cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
        stem = "-".join([name, test_module, *cases])
        data = COVERAGE_DIR / f"{stem}.dat"
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    runner = get_runner("verilator")
    # the cocotb runner marks every signal public, which keeps Verilator from optimizing
    # the lanes; only the toplevel's ports are needed, so the rest is turned back off
    build_dir.mkdir(parents=True, exist_ok=True)
    public = build_dir / "public.vlt"
    public.write_text("`verilator_config\n" + "".join(f'public_flat_rw -module "{module}" -var "*"\n'
                                                      for module in (toplevel, *public_modules)))
    build_args = [
        "--no-public-flat-rw",
        str(public),
        "-Wno-fatal",
        "--assert",
        "-Wno-WIDTHTRUNC",
        "-Wno-WIDTHEXPAND",
        "-Wno-UNUSEDSIGNAL",
        "-Wno-UNUSEDPARAM",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-O2",
        "--threads", "1",
        *coverage_args,
        *extra_args,
    ]
    runner.build(
        sources=[str(s) for s in sources],
        includes=[str(REPO / "rtl" / "common")],
        hdl_toplevel=toplevel,
        parameters=parameters or {},
        defines=defines or {},
        build_args=build_args,
        build_dir=str(build_dir),
        always=False,
    )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        test_dir=str(test_dir),
        build_dir=str(build_dir),
        testcase=testcase,
        seed=seed,
        plusargs=plusargs,
        extra_env={"PYTHONPATH": os.pathsep.join([str(REPO / "dv"), str(test_dir)])},
    )
    from cocotb_tools.runner import get_results
    total, failed = get_results(results)
    assert failed == 0, f"{failed} of {total} cocotb tests failed in {test_module}"
    assert total > 0, f"no cocotb test ran in {test_module}"


def run_top_level(test_module, testcase, seed, rows):
    """Runs one test of a top-level module on the build that every top-level module shares."""
    top_dir = REPO / "dv" / "tests" / "top"
    sources = list(dict.fromkeys(read_filelist("mxu.f") + [top_dir / "mxu_cover.sv", top_dir / "mxu_tb_top.sv"]))
    # the lanes and combiners are measured by the math array testbench at ROWS = 2
    run(
        toplevel="mxu_tb_top",
        sources=sources,
        test_module=test_module,
        test_dir=top_dir,
        build_name="mxu_top_tb" if rows == 8 else f"mxu_top_tb_rows{rows}",
        parameters={"ROWS": rows},
        testcase=testcase,
        seed=seed,
        coverage_off=["*rtl/math/*"],
        public_modules=["mxu_cover"],
    )

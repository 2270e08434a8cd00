import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[3]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

from mxu_runner import BUILD_ROOT, REPO, read_filelist, run  # noqa: E402


def test_cmd():
    run_dir = BUILD_ROOT / "unit_cmd_run"
    run_dir.mkdir(parents=True, exist_ok=True)
    sources = [REPO / "rtl" / "pkg" / "mxu_pkg.sv",
               REPO / "rtl" / "common" / "mxu_ram_1r1w.sv",
               *read_filelist("cmd/cmd.f")]
    run(toplevel="mxu_cmd",
        sources=sources,
        test_module="tests.unit.cmd.cmd_tests",
        test_dir=run_dir,
        build_name="unit_cmd")

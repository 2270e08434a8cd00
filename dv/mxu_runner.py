"""Builds a Verilator model of one RTL top and runs cocotb tests against it."""

import argparse
import concurrent.futures
import fcntl
import os
import subprocess
import sys
import time
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

import cocotb_tools.runner

REPO = Path(__file__).resolve().parents[1]
BUILD_ROOT = Path(os.environ.get("MXU_BUILD_DIR", REPO / "build"))
COVERAGE_DIR = BUILD_ROOT / "coverage"


def cores():
    """The cores this process may run on, which is fewer than os.cpu_count() under taskset."""
    return len(os.sched_getaffinity(0))


# gcc at -O1 compiles the generated model about 2.5 times faster than Verilator's default
# -Os, which matters most for the mutants, each of which recompiles part of a model
OPT_FAST = os.environ.get("MXU_OPT_FAST", "-O1")

# under make -j the compilers take the job slots of the calling make, shared with every
# other build it runs, which keeps parallel builds from running out of memory
BUILD_JOBS = os.environ.get("MXU_BUILD_JOBS") or ("" if "jobserver-auth" in os.environ.get("MAKEFLAGS", "")
                                                  else str(cores()))


def probe_seed(seed):
    """seed, or the seed given in MXU_SEED, which replaces the fixed seed of every top-level test."""
    value = os.environ.get("MXU_SEED")
    return int(value) if value else seed


def probe_seeds(seeds):
    """A test's own list of seeds, or as many seeds derived from MXU_SEED."""
    value = os.environ.get("MXU_SEED")
    return [1000 * int(value) + index for index in range(len(seeds))] if value else list(seeds)


class Verilator(cocotb_tools.runner.Verilator):
    """The cocotb Verilator runner with the repository's paths given relative to the build folder.

    A model built from relative paths holds no trace of where the tree lies, so ccache
    serves its objects to a build of the same sources in another copy of the tree.
    """

    relative = False
    # variables of the test process that the caller's environment must not replace
    test_env = {}

    def _set_env_test(self):
        # the cocotb runner copies the caller's environment over the variables given to
        # test(), so a size that the caller has set for other tests would reach this one
        super()._set_env_test()
        self.env.update(self.test_env)

    def _build_command(self):
        verilate, compile_model = super()._build_command()
        if self.relative:
            verilate = [self._relative(word) for word in verilate]
        compile_model = [word for word in compile_model if not word.isdigit() and word != "-j"]
        compile_model[1:1] = ["-j", BUILD_JOBS] if BUILD_JOBS else []
        return [verilate, [*compile_model, f"OPT_FAST={OPT_FAST}"]]

    def _relative(self, word):
        prefix = "-I" if word.startswith("-I") else ""
        path = Path(word.removeprefix(prefix))
        if not path.is_absolute() or not any(path.resolve().is_relative_to(root) for root in (REPO, BUILD_ROOT)):
            return word
        return prefix + os.path.relpath(path.resolve(), self.build_dir)


class TestsFailed(AssertionError):
    """Some cocotb tests of one simulator run failed; failed holds their names."""

    def __init__(self, test_module, failed, total):
        super().__init__(f"{len(failed)} of {total} cocotb tests failed in {test_module}: {', '.join(failed)}")
        self.failed = failed


def cocotb_outcomes(results_xml):
    """{test name: passed} from a cocotb results file, or None when it is missing or unreadable.

    A skipped test did not pass.
    """
    try:
        root = ElementTree.parse(results_xml).getroot()
    except (OSError, ElementTree.ParseError):
        return None
    return {case.get("name"): all(case.find(tag) is None for tag in ("failure", "error", "skipped"))
            for case in root.iter("testcase")}


@contextmanager
def build_lock(build_dir):
    """Holds the build folder's lock, so that one of several parallel runs builds the model."""
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(lock, fcntl.LOCK_UN)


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
        coverage=True, coverage_off=(), public_modules=(), extra_env=None, times=None):
    """Builds (once per build_name) and runs test_module; raises TestsFailed when a test fails.

    With MXU_COVERAGE=1 the model is built apart with line and user coverage, and the run
    writes COVERAGE_DIR/<build_name>-<test_module>[-<testcase>].dat. A build with
    coverage=False stays uninstrumented, and coverage_off names source globs that are
    measured by another testbench. public_modules are the modules whose signals the
    tests read besides the toplevel's. extra_env is set in the simulation's environment
    over the caller's. A times dict receives the wall seconds of the build and of the test
    run.
    """
    name = build_name or toplevel
    coverage = coverage and os.environ.get("MXU_COVERAGE") == "1"
    build_dir = BUILD_ROOT / (f"{name}-coverage" if coverage else name)
    coverage_args = []
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed % 65536 + 1}"]
    cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
    stem = "-".join([name, test_module, *cases])
    if os.environ.get("MXU_SEED"):
        stem += f"-seed{seed}"
    configs = {}
    if coverage:
        # toggle coverage stays off: it is not part of the sign-off figures
        build_dir.mkdir(parents=True, exist_ok=True)
        off = build_dir / "coverage_off.vlt"
        configs[off] = "`verilator_config\n" + "".join(f'coverage_off -file "{glob}"\n' for glob in coverage_off)
        coverage_args = ["--coverage-line", "--coverage-user", str(off)]
        data = COVERAGE_DIR / f"{stem}.dat"
        COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
        data.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{data}")
    runner = Verilator()
    # the coverage report locates its points by the absolute paths of the sources
    runner.relative = not coverage
    runner.test_env = dict(extra_env or {})
    # the cocotb runner marks every signal public, which keeps Verilator from optimizing
    # the lanes; only the toplevel's ports are needed, so the rest is turned back off
    build_dir.mkdir(parents=True, exist_ok=True)
    public = build_dir / "public.vlt"
    configs[public] = "`verilator_config\n" + "".join(f'public_flat_rw -module "{module}" -var "*"\n'
                                                       for module in (toplevel, *public_modules))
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
    times = {} if times is None else times
    started = time.time()
    with build_lock(build_dir):
        # a configuration file rewritten with the same text would make a model in use look stale
        for path, text in configs.items():
            if not path.exists() or path.read_text() != text:
                path.write_text(text)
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
    times["build"] = time.time() - started
    started = time.time()
    # under pytest the cocotb runner exits on a failed test, so the outcome of each test is
    # read back from a results file of this run's own
    results = build_dir / "results" / f"{stem}.xml"
    results.parent.mkdir(parents=True, exist_ok=True)
    results.unlink(missing_ok=True)
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            test_dir=str(test_dir),
            build_dir=str(build_dir),
            testcase=testcase,
            seed=seed,
            plusargs=plusargs,
            results_xml=str(results),
            extra_env={"PYTHONPATH": os.pathsep.join([str(REPO / "dv"), str(test_dir)]), **(extra_env or {})},
        )
    except SystemExit:
        outcomes = cocotb_outcomes(results)
        if not outcomes or all(outcomes.values()):
            raise
        raise TestsFailed(test_module, [case for case, passed in outcomes.items() if not passed], len(outcomes))
    finally:
        times["test"] = time.time() - started
    outcomes = cocotb_outcomes(results)
    assert outcomes, f"no cocotb test ran in {test_module}, or its results file {results} is unreadable"
    failed = [case for case, passed in outcomes.items() if not passed]
    if failed:
        raise TestsFailed(test_module, failed, len(outcomes))


def run_top_level(test_module, testcase, seed, rows):
    """Runs one test of a top-level module on the build that every top-level module shares.

    The simulation's MXU_TOP_ROWS is the ROWS of the model it runs on, whatever the caller's
    environment holds.
    """
    seed = probe_seed(seed)
    top_dir = REPO / "dv" / "tests" / "top"
    sources = list(dict.fromkeys(read_filelist("mxu.f") + [top_dir / "mxu_cover.sv", top_dir / "mxu_tb_top.sv"]))
    build_name = "mxu_top_tb" if rows == 8 else f"mxu_top_tb_rows{rows}"
    # MXU_UNPACK_WR_ROWS and MXU_UNPACK_BUF_BEATS build the unpackers at the sizes of their
    # layout build
    defines = {}
    for name, suffix in (("WR_ROWS", "wr"), ("BUF_BEATS", "bb")):
        value = os.environ.get(f"MXU_UNPACK_{name}")
        if value:
            defines[f"MXU_UNPACK_{name}"] = int(value)
            build_name += f"_{suffix}{int(value)}"
    # the lanes and combiners are measured by the math array testbench at ROWS = 2, and the
    # coverage figures of the other units are those of the ROWS = 8 build alone
    run(
        toplevel="mxu_tb_top",
        sources=sources,
        test_module=test_module,
        test_dir=top_dir,
        build_name=build_name,
        parameters={"ROWS": rows},
        defines=defines,
        testcase=testcase,
        seed=seed,
        coverage=rows == 8,
        coverage_off=["*rtl/math/*"],
        public_modules=["mxu_cover"],
        extra_env={"MXU_TOP_ROWS": str(rows)},
    )


# parallel test runs

def collect(paths):
    """The pytest node ids under paths, one per test."""
    command = [sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider", *paths]
    listing = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    nodes = [line.strip() for line in listing.stdout.splitlines() if "::" in line]
    if listing.returncode != 0 or not nodes:
        sys.exit(f"pytest could not collect {' '.join(paths)}:\n{listing.stdout}{listing.stderr}")
    return nodes


def plan(nodes):
    """[[item, ...], ...] per testbench folder; an item is a node id or a whole test file.

    A test that builds a Verilator model runs in a pytest process of its own, so that the
    tests of one build run side by side. The tests of a file that simulates nothing share
    one process.
    """
    folders = {}
    for node in nodes:
        path = node.split("::")[0]
        items = folders.setdefault(str(Path(path).parent), [])
        item = node if "mxu_runner" in (REPO / path).read_text() else path
        if item not in items:
            items.append(item)
    return sorted(folders.values(), key=len, reverse=True)


def seed_list(text):
    """[seed, ...] from a list such as 1-40 or 3,7,20-29."""
    seeds = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def outcome(returncode, report):
    """(verdict, expected failures) of one pytest process from its exit code and JUnit report.

    The verdict is PASS, XFAIL or FAIL. A process passes only with exit code 0 and a readable
    report in which every test passed or, for XFAIL, failed as expected. A skipped test, a
    missing or unreadable report and a report without tests are failures.
    """
    if returncode != 0:
        return "FAIL", []
    try:
        cases = list(ElementTree.parse(report).getroot().iter("testcase"))
    except (OSError, ElementTree.ParseError):
        return "FAIL", []
    expected = []
    for case in cases:
        marks = [child for child in case if child.tag in ("failure", "error", "skipped")]
        if not marks:
            continue
        if len(marks) == 1 and marks[0].tag == "skipped" and marks[0].get("type") == "pytest.xfail":
            expected.append(case.get("name"))
        else:
            return "FAIL", []
    if not cases:
        return "FAIL", []
    return ("XFAIL" if expected else "PASS"), expected


def run_item(item, logs):
    """(verdict, expected failures, wall seconds, processor seconds, log) of one pytest process.

    An item may end in @<seed>, which runs it with MXU_SEED set to that seed.
    """
    path, _, seed = item.partition("@")
    log = logs / (item.replace("/", ".").replace("::", "-").replace("[", "-").replace("]", "").replace("@", "-seed")
                  + ".log")
    report = log.with_suffix(".xml")
    report.unlink(missing_ok=True)
    # every expected failure is strict, so a test that passes against its mark fails
    command = [sys.executable, "-m", "pytest", "-q", "-rfEsxX", "-p", "no:cacheprovider", "-o", "xfail_strict=true",
               f"--junitxml={report}", path]
    environment = {**os.environ, "MXU_SEED": seed} if seed else None
    started = time.time()
    with log.open("w") as out:
        process = subprocess.Popen(command, cwd=REPO, stdout=out, stderr=subprocess.STDOUT, env=environment)
        _, status, usage = os.wait4(process.pid, 0)
        process.returncode = os.waitstatus_to_exitcode(status)
    verdict, expected = outcome(process.returncode, report)
    return (verdict, expected, time.time() - started, usage.ru_utime + usage.ru_stime, log)


def main():
    parser = argparse.ArgumentParser(description="Runs pytest tests side by side, one process per simulated test.")
    parser.add_argument("paths", nargs="+", help="test folders or files, relative to the repository")
    parser.add_argument("--jobs", type=int, default=cores(), help="pytest processes at a time")
    parser.add_argument("--times", type=Path, help="file for each test's wall-clock and processor seconds")
    parser.add_argument("--seeds", type=seed_list, default=[],
                        help="run every test once per seed with MXU_SEED set, e.g. 1-40 or 3,7,20-29")
    args = parser.parse_args()

    folders = plan(collect(args.paths))
    if args.seeds:
        folders = [[f"{item}@{seed}" for seed in args.seeds for item in items] for items in folders]
    logs = BUILD_ROOT / "test-logs"
    logs.mkdir(parents=True, exist_ok=True)

    # the first test of a folder runs alone and builds its models, which the others then share
    ready = [items[0] for items in folders]
    waiting = {items[0]: items[1:] for items in folders}
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        running = {}
        while ready or running:
            while ready and len(running) < max(1, args.jobs):
                item = ready.pop(0)
                running[pool.submit(run_item, item, logs)] = item
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                item = running.pop(future)
                results[item] = future.result()
                verdict, expected, wall, processor, log = results[item]
                # a whole file names its expected failures
                names = f" ({', '.join(expected)})" if verdict == "XFAIL" and "::" not in item else ""
                print(f"{verdict} {item}{names}: {wall:.0f} s wall, {processor:.0f} s processor", flush=True)
                if verdict == "FAIL":
                    print("".join(log.read_text(errors="replace").splitlines(keepends=True)[-40:]), flush=True)
                ready += waiting.pop(item, [])

    lines = [f"{item} {wall:.0f} s wall, {processor:.0f} s processor"
             for item, (_, _, wall, processor, _) in sorted(results.items(), key=lambda entry: -entry[1][3])]
    if args.times:
        args.times.write_text("\n".join(lines) + "\n")
    verdicts = [result[0] for result in results.values()]
    failed = len(results) - verdicts.count("PASS") - verdicts.count("XFAIL")
    print(f"{verdicts.count('PASS')} passed, {verdicts.count('XFAIL')} expected failures (doc/known_issues.rst), "
          f"{failed} failed, {sum(result[3] for result in results.values()):.0f} s processor")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Runs the planted faults of mutants.tsv in copies of the repository.

A snapshot of the tree is taken into <work>/source, and each parallel job copies it to
<work>/job<n>. A job writes one row's fault into its copy, never into the tree it is run
from, runs the row's test with the models built in <work>/job<n>/build, puts the line
back and takes the next row. The rows of one job thus share one copy, and ccache, when
it is installed, compiles only the objects that the fault changed. A failing test kills
the mutant (the testbench's cycle watchdog counts, as a failed check). The old text of a
row is found by its tokens, so whitespace and line breaks do not count, and it must occur
exactly once in the file. A mutant that does not build, whose old text is not found
exactly once, whose test cannot be collected or which runs past the wall-clock limit is
not killed. Before the mutants, each test file's mapped tests are run once on the
unmodified copy, and the mutants of a test that fails there are not run. A row marked
equivalent is proved again on the snapshot with equiv.py's register cut instead of
being tested. The exit status is non-zero when a selected row is neither killed nor
marked equivalent or waived in the table, or when an equivalent row's proof fails.
"""

import argparse
import concurrent.futures
import difflib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
COLUMNS = ("id", "unit", "class", "file", "line", "old", "new", "test", "status")
SETTLED = ("equivalent", "waived")
COPY_IGNORE = shutil.ignore_patterns(".git", "build", "__pycache__", "*.result.xml", "results.xml",
                                     "sim_build", ".pytest_cache")

KILLED = "killed"
SURVIVED = "survived"
NO_BUILD = "no build"
LINE_GONE = "line gone"
TIMEOUT = "timeout"
NOT_RUN = "not run"
BASELINE_FAILS = "baseline fails"
NOT_PROVED = "not proved"

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table(path):
    lines = path.read_text().splitlines()
    if not lines or tuple(lines[0].split("\t")) != COLUMNS:
        raise SystemExit(f"{path}: header is not {' '.join(COLUMNS)}")
    rows = []
    for line in lines[1:]:
        if line.strip():
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                raise SystemExit(f"{path}: row has {len(fields)} fields: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def write_status(path, results):
    lines = path.read_text().splitlines()
    out = [lines[0]]
    for line in lines[1:]:
        fields = line.split("\t")
        if fields and fields[0] in results and not fields[-1].startswith(SETTLED):
            fields[-1] = results[fields[0]]
        out.append("\t".join(fields))
    path.write_text("\n".join(out) + "\n")


def relocate(path, placed):
    """Moves the line, old and new text of the found rows to the files as they are now.

    Only the whitespace of the text changes, and a match that now spans several lines
    keeps its text as drawn.
    """
    lines = path.read_text().splitlines()
    out = [lines[0]]
    for line in lines[1:]:
        fields = dict(zip(COLUMNS, line.split("\t")))
        if fields.get("id") in placed:
            number, old, new = placed[fields["id"]]
            fields["line"] = str(number)
            if "\n" not in old and "\n" not in new:
                fields["old"], fields["new"] = old, new
            line = "\t".join(fields[column] for column in COLUMNS)
        out.append(line)
    path.write_text("\n".join(out) + "\n")


def make_copy(source, target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(source, target, ignore=COPY_IGNORE, symlinks=True)


TOKEN = re.compile(r"""
    (?P<skip>\s+|//[^\n]*|/\*.*?\*/)
  | (?P<token>"(?:\\.|[^"\\])*"
  | \d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+
  | '[01xXzZ]
  | [A-Za-z_$`][\w$]*
  | \d[\d_]*(?:\.\d+)?
  | <<<|>>>|<<=|>>=|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+:|-:|::|\*\*|->
  | .)
""", re.VERBOSE | re.DOTALL)


def tokens(text):
    """[(text, start, end)] of the tokens of text, without whitespace and comments."""
    return [(match.group("token"), match.start(), match.end()) for match in TOKEN.finditer(text)
            if match.group("token") is not None]


def locate(text, old):
    """(start, end) token span of the one place in text whose tokens are those of old, else None.

    Whitespace and line breaks do not count, so a row still matches after the file is
    reformatted. Two or more places count as none.
    """
    wanted = [token for token, _, _ in tokens(old)]
    found = tokens(text)
    words = [token for token, _, _ in found]
    places = [index for index in range(len(words) - len(wanted) + 1)
              if words[index:index + len(wanted)] == wanted] if wanted else []
    if len(places) != 1:
        return None
    return places[0], places[0] + len(wanted)


def mutated_text(text, row):
    """(text with the row's fault, first line of the match, old text, new text), or None.

    The fault is the token difference between the row's old and new text. It is written
    into text in place of the differing tokens, so the formatting around it is kept.
    """
    span = locate(text, row["old"])
    if span is None:
        return None
    found = tokens(text)[span[0]:span[1]]
    old = tokens(row["old"])
    new = tokens(row["new"])
    matcher = difflib.SequenceMatcher(a=[t for t, _, _ in old], b=[t for t, _, _ in new], autojunk=False)

    def bounds(items, first, last, whole):
        start = items[first - 1][2] if first else whole[0]
        end = items[last][1] if last < len(items) else whole[1]
        return start, end

    edits = []
    for kind, a_first, a_last, b_first, b_last in matcher.get_opcodes():
        if kind == "equal":
            continue
        text_start, text_end = bounds(found, a_first, a_last, (found[0][1], found[-1][2]))
        new_start, new_end = bounds(new, b_first, b_last, (new[0][1], new[-1][2]))
        edits.append((text_start, text_end, row["new"][new_start:new_end]))
    result = text
    for start, end, replacement in reversed(edits):
        result = result[:start] + replacement + result[end:]
    first_line = text.count("\n", 0, found[0][1]) + 1
    old_text = text[found[0][1]:found[-1][2]]
    shift = sum(len(replacement) - (end - start) for start, end, replacement in edits)
    new_text = result[found[0][1]:found[-1][2] + shift]
    if [t for t, _, _ in tokens(new_text)] != [t for t, _, _ in new]:
        raise SystemExit(f"{row['id']}: the fault could not be placed token for token")
    return result, first_line, old_text, new_text


def model_built(build_dir, since):
    """True when a Verilator executable was linked under build_dir after since."""
    for makefile in build_dir.rglob("Vtop.mk"):
        for candidate in makefile.parent.iterdir():
            if candidate.is_file() and os.access(candidate, os.X_OK) and candidate.stat().st_mtime >= since \
                    and candidate.suffix not in (".o", ".a", ".so", ".sh", ".py"):
                return True
    return False


def run_tests(copy, tests, log, timeout, python, extra_env):
    """({test: outcome}, seconds) of one pytest run; outcome is passed, failed, no build, timeout or error."""
    env = dict(os.environ, MXU_BUILD_DIR=str(copy / "build"), PYTHONDONTWRITEBYTECODE="1", **extra_env)
    env.update(settings(tests[0]))
    report = log.with_suffix(".xml")
    report.unlink(missing_ok=True)
    command = [python, "-m", "pytest", "-q", "-s", "-p", "no:cacheprovider", f"--junitxml={report}",
               *(node(test) for test in tests)]
    started = time.time()
    with log.open("w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        # a process group for the time-out, in the caller's session, because with the kernel's
        # autogroup scheduling a session of its own takes a full share of the machine despite nice
        process = subprocess.Popen(command, cwd=copy, env=env, stdout=out, stderr=subprocess.STDOUT,
                                   process_group=0)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return {test: TIMEOUT for test in tests}, time.time() - started
    seconds = time.time() - started
    if code == 0:
        return {test: "passed" for test in tests}, seconds
    if code != 1:
        return {test: "error" for test in tests}, seconds
    if not model_built(copy / "build", started):
        return {test: NO_BUILD for test in tests}, seconds
    failing = set()
    if report.exists():
        for case in ET.parse(report).iter("testcase"):
            if any(child.tag in ("failure", "error") for child in case):
                failing.add(case.get("name"))
    else:
        failing = {short(test) for test in tests}
    return {test: "failed" if short(test) in failing else "passed" for test in tests}, seconds


def settings(test):
    """The NAME=VALUE words in front of a row's test, the environment of its run."""
    return dict(word.split("=", 1) for word in test.split()[:-1])


def node(test):
    return test.split()[-1]


def test_file(test):
    """The settings and file of a test, which share one baseline run and one build."""
    return test.split("::")[0]


def short(test):
    return test.split("::")[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=REPO / "build" / "mutants",
                        help="folder for the copies, logs and builds")
    parser.add_argument("--jobs", type=int, default=3, help="mutants run in parallel")
    parser.add_argument("--units", nargs="*", help="run only the rows of these units")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--timeout", type=float, default=3600, help="wall-clock limit of one test run, seconds")
    parser.add_argument("--no-baseline", action="store_true",
                        help="skip the run of each mapped test on the unmodified copy")
    parser.add_argument("--check", action="store_true", help="only check that every old text is on its line")
    parser.add_argument("--relocate", action="store_true",
                        help="move each found row's line number, old and new text to the current file")
    parser.add_argument("--record", action="store_true", help="write the results into the status column")
    parser.add_argument("--prove", action="store_true", help="only prove the equivalent rows again")
    parser.add_argument("--no-prove", action="store_true", help="do not prove the equivalent rows again")
    parser.add_argument("--keep", action="store_true", help="keep the copies and their builds")
    parser.add_argument("--no-ccache", action="store_true", help="compile every model in full")
    parser.add_argument("--env", action="append", default=[], metavar="NAME=VALUE",
                        help="extra environment for the test runs")
    parser.add_argument("--python", default=sys.executable)
    args = parser.parse_args()

    started = time.time()
    rows = read_table(args.table)
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("no rows selected", file=sys.stderr)
        return 1
    extra_env = dict(item.split("=", 1) for item in args.env)
    work = args.work.resolve()
    if work.is_relative_to(REPO) and not work.is_relative_to(REPO / "build"):
        print(f"{work}: the work folder must lie outside the repository or under build/", file=sys.stderr)
        return 1
    work.mkdir(parents=True, exist_ok=True)

    # one snapshot of the tree, so that the baseline and every mutant see the same sources
    source = work / "source"
    make_copy(REPO, source)

    results = {}
    seconds = {}
    gone = []
    placed = {}
    for row in rows:
        path = source / row["file"]
        place = mutated_text(path.read_text(), row) if path.exists() else None
        if place is None:
            results[row["id"]] = LINE_GONE
            gone.append(row["id"])
        else:
            placed[row["id"]] = place[1:]
    if args.check or args.relocate:
        for row in rows:
            if row["id"] in placed:
                line, old, new = placed[row["id"]]
                moved = f" (recorded {row['line']})" if str(line) != row["line"] else ""
                say(f"{row['id']} {row['file']}:{line}{moved}: {' '.join(old.split())}")
            else:
                say(f"{row['id']} {row['file']}: line gone")
        if args.relocate:
            relocate(args.table, placed)
        return 1 if gone else 0

    pending = [row for row in rows if row["id"] not in results and not row["status"].startswith(SETTLED)]
    for row in rows:
        if row["status"].startswith(SETTLED) and row["id"] not in results:
            results[row["id"]] = row["status"]

    # an equivalent row is proved again on the snapshot, so the claim follows the RTL
    proofs = [] if args.no_prove else [row for row in rows if row["status"].startswith("equivalent")
                                       and row["id"] not in gone]
    if args.prove:
        pending = []
        rows = proofs
    if args.prove and not proofs:
        print("no equivalent rows selected", file=sys.stderr)
        return 1

    # the tests of one file share one baseline run and one model build
    groups = {}
    for row in pending:
        tests_of_file = groups.setdefault(test_file(row["test"]), [])
        if row["test"] not in tests_of_file:
            tests_of_file.append(row["test"])

    # ccache serves the objects that a one-line fault leaves unchanged; the generated C++
    # holds the source paths, so each job keeps one copy and runs its rows one after another
    environment = dict(extra_env)
    if shutil.which("ccache") and not args.no_ccache:
        environment.update(OBJCACHE="ccache", CCACHE_DIR=str(work / "ccache"), CCACHE_MAXSIZE="8G",
                           CCACHE_NOHASHDIR="1")
    else:
        say("ccache not used: every mutant compiles its model in full")

    baseline = {name: concurrent.futures.Future() for name in groups}
    # the test files of one folder and settings share a model, so one baseline of each
    # builds first and ccache serves that model to the others
    def build_of(name):
        return tuple(settings(name).items()), str(Path(node(name)).parent)

    firsts = {build_of(name): name for name in sorted(groups, reverse=True)}
    order = sorted(groups, key=lambda name: (firsts[build_of(name)] != name, name))
    queue = [("baseline", name) for name in order] + [("mutant", row) for row in pending]
    queue_changed = threading.Condition()

    def baseline_done(_):
        with queue_changed:
            queue_changed.notify_all()

    for future in baseline.values():
        future.add_done_callback(baseline_done)

    # a job takes no item that would wait on a baseline still running in another job, because
    # a baseline started before its build's first one has finished compiles the model in full
    # instead of from the cache, and a row whose baseline is still running blocks the job
    def ready(item):
        kind, value = item
        if kind == "baseline":
            return firsts[build_of(value)] == value or baseline[firsts[build_of(value)]].done()
        return baseline[test_file(value["test"])].done()

    def next_job(built):
        """The next ready baseline, else the next ready row whose model the job has built, else any ready row."""
        with queue_changed:
            while queue:
                choices = [index for index, item in enumerate(queue) if ready(item)]
                baselines = [index for index in choices if queue[index][0] == "baseline"]
                own = [index for index in choices if queue[index][0] == "mutant"
                       and test_file(queue[index][1]["test"]) in built]
                if choices:
                    return queue.pop((baselines or own or choices)[0])
                queue_changed.wait()
            return None

    def run_baseline(copy, name):
        tests = groups[name]
        if args.no_baseline:
            return {test: "passed" for test in tests}
        log = work / ("baseline-" + re.sub(r"[^\w.-]+", "_", name) + ".log")
        outcomes, took = run_tests(copy, tests, log, args.timeout * len(tests), args.python, environment)
        for test in tests:
            say(f"baseline {short(test)}: {outcomes[test]} ({took:.0f} s for {len(tests)} tests)")
        return outcomes

    def run_mutant(copy, row):
        if baseline[test_file(row["test"])].result()[row["test"]] != "passed":
            return BASELINE_FAILS, 0.0
        path = copy / row["file"]
        original = path.read_text()
        placed = mutated_text(original, row)
        if placed is None:
            return LINE_GONE, 0.0
        path.write_text(placed[0])
        try:
            outcomes, took = run_tests(copy, [row["test"]], work / f"{row['id']}.log", args.timeout,
                                       args.python, environment)
        finally:
            path.write_text(original)
        outcome = outcomes[row["test"]]
        result = {"failed": KILLED, "passed": SURVIVED, "error": NOT_RUN}.get(outcome, outcome)
        say(f"{row['id']} {row['file']}:{placed[1]} {short(row['test'])}: {result} in {took:.0f} s")
        return result, took

    def worker(number):
        copy = work / f"job{number}"
        make_copy(source, copy)
        built = set()
        while (job := next_job(built)) is not None:
            kind, item = job
            if kind == "baseline":
                try:
                    baseline[item].set_result(run_baseline(copy, item))
                except BaseException as error:
                    baseline[item].set_exception(error)
                    raise
                built.add(item)
            else:
                results[item["id"]], seconds[item["id"]] = run_mutant(copy, item)
                built.add(test_file(item["test"]))
        if not args.keep:
            shutil.rmtree(copy, ignore_errors=True)

    def run_proof(row):
        import equiv
        took = time.time()
        outcome = equiv.prove(row, work / "equiv", args.timeout, 1, cuts=True, repo=source)
        seconds[row["id"]] = time.time() - took
        results[row["id"]] = "equivalent" if outcome.startswith("equivalent") else NOT_PROVED
        say(f"{row['id']} {row['file']}: {outcome} in {seconds[row['id']]:.0f} s")

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_proof, row) for row in proofs]
        if pending:
            jobs += [pool.submit(worker, number) for number in range(max(1, args.jobs))]
        for job in jobs:
            job.result()
    print(f"total {time.time() - started:.0f} s on {args.jobs} jobs")

    # summary
    print()
    print(f"{'id':5} {'unit':7} {'class':8} {'test':28} {'result':15} {'seconds':>7}  line")
    for row in rows:
        result = results[row["id"]]
        took = f"{seconds[row['id']]:.0f}" if row["id"] in seconds else "-"
        print(f"{row['id']:5} {row['unit']:7} {row['class']:8} {short(row['test']):28} {result:15} {took:>7}  "
              f"{row['file']}:{row['line']}")
    if args.record:
        write_status(args.table, {key: value for key, value in results.items()
                                  if not value.startswith(SETTLED) and value != NOT_PROVED})
    killed = sum(1 for value in results.values() if value == KILLED)
    failed = sum(1 for value in results.values() if value != KILLED and not value.startswith(SETTLED))
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

"""Merges the coverage of the test runs and checks the RTL's line and branch figures."""

import argparse
import fnmatch
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
BUILD_ROOT = Path(os.environ.get("MXU_BUILD_DIR", REPO / "build"))
EXCLUSIONS = REPO / "dv" / "coverage_exclusions.txt"
# the test plan's cover points, bound into mxu_top by the top-level testbench
PLAN_COVERS = REPO / "dv" / "tests" / "top" / "mxu_cover.sv"
PROCEDURAL = re.compile(r"^\s*(always|always_comb|always_ff|always_latch|initial)\b", re.M)


def read_filelist(path):
    files = []
    for line in path.read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir"):
            continue
        if line.startswith("-f "):
            files += read_filelist(REPO / line[3:].strip())
        else:
            files.append(line)
    return files


def read_points(data):
    """Yields (fields, count) for every point of a Verilator coverage file."""
    for line in data.read_text(errors="replace").splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        yield fields, int(match.group(2))


def relative(path):
    try:
        return Path(path).resolve().relative_to(REPO).as_posix()
    except ValueError:
        return path


class Exclusion:
    def __init__(self, text, number):
        self.text = text
        self.used = False
        self.first, self.last, self.regex = None, None, None
        match = re.match(r"^(\S*?):/(.*?)/\s+(.*)$", text)
        if match:
            self.pattern, self.reason = match.group(1), match.group(3)
            self.regex = re.compile(match.group(2))
        else:
            where, self.reason = (text.split(None, 1) + [""])[:2]
            self.pattern = where
            match = re.match(r"^(.*):(\d+)(?:-(\d+))?$", where)
            if match:
                self.pattern = match.group(1)
                self.first = int(match.group(2))
                self.last = int(match.group(3) or match.group(2))
        self.reason = self.reason.strip()
        if not self.reason:
            raise ValueError(f"{EXCLUSIONS.name}:{number}: exclusion without a reason")

    def matches(self, file, line, source):
        if not fnmatch.fnmatch(file, self.pattern):
            return False
        if self.first is not None and not self.first <= line <= self.last:
            return False
        if self.regex is not None and not self.regex.search(source):
            return False
        self.used = True
        return True


def read_exclusions():
    entries = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if line and not line.startswith("#"):
            entries.append(Exclusion(line, number))
    return entries


def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}% ({hit}/{total})" if total else "     - (0/0)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", type=Path, default=BUILD_ROOT / "coverage",
                        help="folder holding the runs' .dat files")
    parser.add_argument("--min", type=float, default=90.0,
                        help="line and branch target for every unit and the whole RTL, percent")
    args = parser.parse_args()

    runs = sorted(p for p in args.dir.glob("*.dat") if p.name != "merged.dat")
    if not runs:
        sys.exit(f"no coverage data in {args.dir}; run the tests with MXU_COVERAGE=1")
    tool = shutil.which("verilator_coverage")
    if not tool:
        sys.exit("verilator_coverage not found")

    # merge and annotate
    merged = args.dir / "merged.dat"
    annotated = args.dir / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run([tool, "--write", str(merged), *map(str, runs)], check=True)
    subprocess.run([tool, "--annotate", str(annotated), "--annotate-all", "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    # one entry per source location, hit when any instance or run reached it
    points = {}
    for fields, count in read_points(merged):
        kind = fields.get("page", "").split("/")[0]
        key = (relative(fields["f"]), int(fields["l"]), fields.get("n", ""), kind,
               fields.get("o", ""))
        points[key] = points.get(key, 0) + count

    try:
        exclusions = read_exclusions()
    except ValueError as error:
        sys.exit(str(error))
    sources = {}
    line_hit, line_all = defaultdict(int), defaultdict(int)
    branch_hit, branch_all = defaultdict(int), defaultdict(int)
    block_hit, block_all = defaultdict(int), defaultdict(int)
    covers = {}
    uncovered, excluded = [], []
    for (file, line, _, kind, comment), count in sorted(points.items()):
        if kind == "v_user":
            name = comment.rsplit(".", 1)[-1] or f"{file}:{line}"
            covers[(file, line, name)] = covers.get((file, line, name), 0) + count
            if count == 0:
                uncovered.append(f"{file}:{line} cover {comment}")
            continue
        if kind not in ("v_line", "v_branch") or not file.startswith("rtl/"):
            continue
        if file not in sources:
            sources[file] = (REPO / file).read_text().splitlines()
        text = sources[file][line - 1] if line <= len(sources[file]) else ""
        rule = next((x for x in exclusions if x.matches(file, line, text)), None)
        if rule:
            excluded.append(f"{file}:{line} {comment} ({rule.reason})")
            continue
        line_all[file] += 1
        line_hit[file] += count > 0
        if kind == "v_branch":
            branch_all[file] += 1
            branch_hit[file] += count > 0
        else:
            block_all[file] += 1
            block_hit[file] += count > 0
        if count == 0:
            uncovered.append(f"{file}:{line} {comment}")

    # shipped files that carry procedural code but no point in any run
    missing = [f for f in dict.fromkeys(read_filelist(REPO / "rtl" / "mxu.f"))
               if f not in line_all and PROCEDURAL.search((REPO / f).read_text())]

    rows = []
    units = sorted({f.split("/")[1] for f in line_all})
    for unit in units:
        files = [f for f in line_all if f.split("/")[1] == unit]
        rows.append((unit, *(sum(counts[f] for f in files) for counts in
                             (line_hit, line_all, branch_hit, branch_all, block_hit, block_all))))
    total = tuple(sum(counts.values()) for counts in
                  (line_hit, line_all, branch_hit, branch_all, block_hit, block_all))
    rows.append(("measured" if missing else "total", *total))

    report = [f"{'unit':<10}{'line':>22}{'branch':>22}{'blocks':>22}"]
    for unit, lh, la, bh, ba, kh, ka in rows:
        report.append(f"{unit:<10}{percent(lh, la):>22}{percent(bh, ba):>22}{percent(kh, ka):>22}")
    missed = [key for key, count in covers.items() if count == 0]
    report.append(f"cover points hit: {len(covers) - len(missed)} of {len(covers)}")
    report.append(f"runs merged: {len(runs)}, points excluded: {len(excluded)}")
    for file in missing:
        report.append(f"not measured: {file}")
    print("\n".join(report))

    (args.dir / "summary.txt").write_text("\n".join(report) + "\n")
    (args.dir / "covers.txt").write_text("".join(f"{name:<28}{count:>10}  {file}:{line}\n"
                                                 for (file, line, name), count in sorted(covers.items())))
    (args.dir / "uncovered.txt").write_text("\n".join(uncovered) + "\n")
    (args.dir / "excluded.txt").write_text("\n".join(excluded) + "\n")
    print(f"annotated sources in {annotated}, uncovered points in {args.dir / 'uncovered.txt'}, "
          f"cover point counts in {args.dir / 'covers.txt'}")

    failed = False
    stale = [x.text for x in exclusions
             if not x.used and any(fnmatch.fnmatch(f, x.pattern) for f in line_all)]
    for text in stale:
        print(f"exclusion matches no point: {text}")
        failed = True
    if missing:
        print(f"{len(missing)} RTL files were not measured, so the total is incomplete")
        failed = True
    counted = {name for _, _, name in covers}
    for name in sorted(set(re.findall(r"(?:MXU_COVER\(|^\s*)(cov_\w+)\s*[,:]", PLAN_COVERS.read_text(), re.M)) - counted):
        print(f"cover point in no run: {name} ({relative(PLAN_COVERS)})")
        failed = True
    for file, line, name in sorted(missed):
        print(f"cover point never hit: {name} ({file}:{line})")
        failed = True
    for name, hit, count in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        if not count or 100.0 * hit / count < args.min:
            print(f"{name} coverage below {args.min}%")
            failed = True
    for unit, lh, la, bh, ba, _, _ in rows[:-1]:
        for name, hit, count in (("line", lh, la), ("branch", bh, ba)):
            if count and 100.0 * hit / count < args.min:
                print(f"{unit}: {name} coverage below {args.min}%")
                failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

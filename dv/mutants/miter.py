#!/usr/bin/env python3
"""Searches for an input sequence on which a combiner row's fault changes the combiner's result.

The miter dv/mutants/mxu_combine_miter.sv feeds the original mxu_combine and a copy with
the row's fault (every module of the faulty file renamed with a _mutant suffix) from the
same two lanes, and asserts that their valid, result and status flags agree. SymbiYosys
runs it as a bounded model check from reset. A failed assertion is a difference in the
Yosys model of the pair, and its trace is written as a VCD. The solver chooses every bit
the model leaves undefined on its own in each copy, so a trace counts only once it is
replayed on the RTL or turned into a test. Passing the bound shows no difference within
it and is not a proof, so it is reported as undecided.
"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

from run import TABLE, mutated_text, read_table

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
SOURCES = ["rtl/pkg/mxu_pkg.sv", "rtl/math/mxu_math_pkg.sv", "rtl/math/mxu_lane.sv",
           "rtl/math/mxu_combine_align.sv", "rtl/math/mxu_combine_accum.sv",
           "rtl/math/mxu_combine_round.sv", "rtl/math/mxu_combine.sv"]
COMBINE = "rtl/math/mxu_combine.sv"


def renamed(text, names):
    for name in names:
        text = re.sub(rf"\b{name}\b", f"{name}_mutant", text)
    return text


def gate_sources(row, folder):
    """Copies of the faulty file and of mxu_combine with their modules renamed."""
    if row["file"] not in SOURCES:
        raise SystemExit(f"{row['id']}: {row['file']} is not a file of the combiner")
    original = (REPO / row["file"]).read_text()
    placed = mutated_text(original, row)
    if placed is None:
        raise SystemExit(f"{row['id']}: line gone")
    names = re.findall(r"^\s*module\s+(\w+)", original, re.MULTILINE)
    copies = {row["file"]: renamed(placed[0], names + ["mxu_combine"])}
    if row["file"] != COMBINE:
        copies[COMBINE] = renamed((REPO / COMBINE).read_text(), names + ["mxu_combine"])
    paths = []
    for source, text in copies.items():
        path = folder / ("mutant_" + Path(source).name)
        path.write_text(text)
        paths.append(path)
    return paths


def gold_sources(folder):
    paths = []
    for source in SOURCES:
        path = folder / Path(source).name
        path.write_text((REPO / source).read_text())
        paths.append(path)
    return paths


def job_text(sources, depth):
    files = "\n".join(str(path) for path in sources)
    names = " ".join(path.name for path in sources)
    return ("[options]\nmode bmc\n"
            f"depth {depth}\n\n"
            "[engines]\nsmtbmc bitwuzla\n\n"
            "[script]\n"
            f"read_slang -DSYNTHESIS -I. {names} --top mxu_combine_miter\n"
            "prep -flatten -top mxu_combine_miter\n\n"
            f"[files]\n{REPO / 'rtl/common/mxu_assert.svh'}\n{files}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=REPO / "build" / "miter")
    parser.add_argument("--depth", type=int, default=14, help="cycles from reset")
    parser.add_argument("--timeout", type=float, default=1800)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = 0
    for identifier in args.ids:
        row = rows.get(identifier)
        if row is None:
            print(f"{identifier}: no such row")
            failed += 1
            continue
        folder = args.work.resolve() / identifier
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        sources = gold_sources(folder) + gate_sources(row, folder) \
            + [HERE / "mxu_combine_miter.sv"]
        job = folder / "miter.sby"
        job.write_text(job_text(sources, args.depth))
        log = folder / "sby.log"
        with log.open("w") as out:
            try:
                subprocess.run(["sby", "-f", str(job)], cwd=folder, stdout=out, stderr=subprocess.STDOUT,
                               timeout=args.timeout)
            except subprocess.TimeoutExpired:
                print(f"{identifier}: timeout, undecided")
                failed += 1
                continue
        text = log.read_text()
        if "DONE (FAIL" in text:
            traces = sorted(folder.glob("miter/engine_*/trace*.vcd"))
            print(f"{identifier}: the results differ in the Yosys model, trace {traces[0] if traces else log}")
        elif "DONE (PASS" in text:
            print(f"{identifier}: no difference within {args.depth} cycles, undecided")
            failed += 1
        else:
            print(f"{identifier}: error, log {log}")
            failed += 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

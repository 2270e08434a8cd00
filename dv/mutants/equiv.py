#!/usr/bin/env python3
"""Proves with eqy that a row's fault leaves the module that holds it unchanged.

The gold design is the module as it is in the tree and the gate design is the same
module with the row's fault written in by run.py's rules. Both are read with
SYNTHESIS defined, so the proof covers the logic that is taped out and not the
assertions. The module is taken at its default parameters, and the modules it
instantiates are black boxes, which holds because the fault lies in the module's own
lines. A row passes when every
partition that eqy forms is proved equal, and any other end (a failed or unknown
partition, a tool error, a time-out) is a failure.
"""

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

from run import TABLE, mutated_text, read_table

REPO = Path(__file__).resolve().parents[2]


def read_filelist(path):
    """Source paths of a .f file under rtl/, nested -f lines expanded, relative to the repository."""
    sources = []
    for line in (REPO / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir"):
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip())
        else:
            sources.append(line)
    return sources


def module_at(text, offset):
    """Name of the module whose body holds the character offset."""
    names = [match.group(1) for match in re.finditer(r"^\s*module\s+(\w+)", text[:offset], re.MULTILINE)]
    if not names:
        raise SystemExit("no module above the fault")
    return names[-1]


def design_script(sources, module):
    files = " ".join(str(source) for source in sources)
    # the instances below the module are the same on both sides, so they stay black boxes
    return (f"read_slang --keep-hierarchy -DSYNTHESIS -I {REPO / 'rtl' / 'common'} {files} --top {module}\n"
            f"hierarchy -top {module}\n"
            f"blackbox * {module} %d\n"
            f"prep -top {module}\n"
            "memory_map\nopt_clean\n")


def prove(row, work, timeout, jobs, passes=False):
    path = REPO / row["file"]
    original = path.read_text()
    placed = mutated_text(original, row)
    if placed is None:
        return "line gone"
    mutated, line, _, _ = placed
    offset = len("\n".join(original.split("\n")[:line - 1]))
    module = module_at(original, offset)

    folder = work / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    gate_file = folder / Path(row["file"]).name
    gate_file.write_text(mutated)
    gold = [REPO / source for source in read_filelist("rtl/mxu.f")]
    gate = [gate_file if source == path else source for source in gold]
    if path not in gold:
        raise SystemExit(f"{row['file']} is not in rtl/mxu.f")

    # the signal the faulty line assigns differs by construction, so it is no match point;
    # its readers are compared instead (a port is always compared)
    target = re.match(r"\s*(?:assign\s+)?([A-Za-z_]\w*)", row["old"])
    unmatched = ""
    if target and not target.group(1).endswith("_o"):
        unmatched = f"[match {module}]\ngold-nomatch {target.group(1)}\ngate-nomatch {target.group(1)}\n\n"

    if passes:
        return prove_with_passes(folder, module, gold, gate, target, timeout)

    config = folder / "equiv.eqy"
    config.write_text(
        "[gold]\n" + design_script(gold, module) + "\n"
        "[gate]\n" + design_script(gate, module) + "\n"
        + unmatched +
        "[strategy sat]\n"
        "use sat\n"
        "depth 5\n\n"
        "[strategy sby]\n"
        "use sby\n"
        "depth 10\n"
        "engine smtbmc bitwuzla\n"
    )
    log = folder / "eqy.log"
    with log.open("w") as out:
        try:
            code = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(folder / "eqy"), str(config)], cwd=folder,
                                  stdout=out, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return f"timeout ({module})"
    text = log.read_text()
    if code == 0 and re.search(r"Successfully proved designs equivalent", text):
        return f"equivalent ({module})"
    return f"not proved ({module}, log {log})"


def prove_with_passes(folder, module, gold, gate, target, timeout):
    """The same pair proved by Yosys's equiv passes on the whole module, without partitions."""
    blacklist = folder / "blacklist.txt"
    blacklist.write_text(f"{target.group(1)}\n" if target and not target.group(1).endswith("_o") else "")

    def side(sources, name):
        return design_script(sources, module).replace("memory_map\n", "memory_map\nasync2sync\n") + f"rename {module} {name}\n"

    script = folder / "equiv.ys"
    script.write_text(side(gold, "gold") + "design -stash gold\n" + side(gate, "gate")
                      + "design -copy-from gold -as gold gold\n"
                      + f"equiv_make -blacklist {blacklist} gold gate equiv\n"
                      + "hierarchy -top equiv\nequiv_simple -seq 2\nequiv_induct -seq 2\nequiv_status -assert\n")
    log = folder / "equiv.log"
    try:
        code = subprocess.run(["yosys", "-ql", str(log), str(script)], cwd=folder, stdout=subprocess.DEVNULL,
                              stderr=subprocess.STDOUT, timeout=timeout).returncode
    except subprocess.TimeoutExpired:
        return f"timeout ({module})"
    if code == 0 and "Executing EQUIV_STATUS pass" in log.read_text():
        return f"equivalent ({module}, equiv passes)"
    return f"not proved ({module}, log {log})"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=REPO / "build" / "equiv")
    parser.add_argument("--timeout", type=float, default=1800)
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved in parallel")
    parser.add_argument("--passes", action="store_true",
                        help="prove with equiv_make, equiv_simple and equiv_induct instead of eqy's partitions")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = 0
    for identifier in args.ids:
        if identifier not in rows:
            print(f"{identifier}: no such row")
            failed += 1
            continue
        result = prove(rows[identifier], args.work.resolve(), args.timeout, args.jobs, args.passes)
        print(f"{identifier} {rows[identifier]['file']}: {result}")
        failed += not result.startswith("equivalent")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

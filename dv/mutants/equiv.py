#!/usr/bin/env python3
"""Proves with eqy that a row's fault leaves the module that holds it unchanged.

The gold design is the module as it is in the tree and the gate design is the same
module with the row's fault written in by run.py's rules. Both are read with
SYNTHESIS defined, so the proof covers the logic that is taped out and not the
assertions. The module is taken at its default parameters, and the modules it
instantiates are black boxes, which holds because the fault lies in the module's own
lines. A module with a type parameter is elaborated as the one instance in its parent
instead, at the parent's default parameters. A row passes when every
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
REGISTERS = ("$dff", "$adff", "$aldff")


def read_filelist(path, repo=REPO):
    """Source paths of a .f file under rtl/, nested -f lines expanded, relative to the repository."""
    sources = []
    for line in (repo / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("+incdir"):
            continue
        if line.startswith("-f "):
            sources += read_filelist(line[3:].strip(), repo)
        else:
            sources.append(line)
    return sources


def module_at(text, offset):
    """Name of the module whose body holds the character offset."""
    names = [match.group(1) for match in re.finditer(r"^\s*module\s+(\w+)", text[:offset], re.MULTILINE)]
    if not names:
        raise SystemExit("no module above the fault")
    return names[-1]


def elaboration(module, sources):
    """(top module for read_slang, name that the module's netlist gets, description).

    A type parameter usually has a placeholder default that the module's body cannot use,
    so such a module is elaborated inside the one module that instantiates it, and
    read_slang names its netlist after the instance's path.
    """
    texts = {source: source.read_text() for source in sources}
    header = re.search(rf"^\s*module\s+{module}\b(.*?)\);", "\n".join(texts.values()), re.MULTILINE | re.DOTALL)
    if not header or not re.search(r"\bparameter\s+type\b", header.group(1)):
        return module, module, module
    instances = []
    for text in texts.values():
        for match in re.finditer(rf"^\s*{module}\b(?:\s*#\s*\(.*?\))?\s*(\w+)\s*\(", text, re.MULTILINE | re.DOTALL):
            instances.append((module_at(text, match.start()), match.group(1)))
    if len(instances) != 1:
        raise SystemExit(f"{module} has a type parameter and {len(instances)} instances, not one")
    parent, instance = instances[0]
    return parent, f"{module}${parent}.{instance}", f"{module} in {parent}"


def design_script(sources, module, repo=REPO, top=None, netlist=None):
    files = " ".join(str(source) for source in sources)
    include = repo / "rtl" / "common"
    # a netlist named after an instance path is renamed, as eqy cannot parse such a name
    rename = f"hierarchy -top {netlist}\nrename {netlist} {module}\n" if netlist and netlist != module else ""
    # the instances below the module are the same on both sides, so they stay black boxes
    return (f"read_slang --keep-hierarchy -DSYNTHESIS -I {include} {files} --top {top or module}\n"
            + rename +
            f"hierarchy -top {module}\n"
            f"blackbox * {module} %d\n"
            f"prep -top {module}\n"
            "memory_map\nopt_clean\n")


def prove(row, work, timeout, jobs, passes=False, cuts=False, repo=REPO):
    path = repo / row["file"]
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
    gold = [repo / source for source in read_filelist("rtl/mxu.f", repo)]
    gate = [gate_file if source == path else source for source in gold]
    if path not in gold:
        raise SystemExit(f"{row['file']} is not in rtl/mxu.f")
    top, netlist, label = elaboration(module, gold)
    elaborate = (top, netlist)

    # the signal the faulty line assigns differs by construction, so it is no match point;
    # its readers are compared instead (a port is always compared)
    target = re.match(r"\s*(?:assign\s+)?([A-Za-z_]\w*)", row["old"])
    unmatched = ""
    if target and not target.group(1).endswith("_o"):
        unmatched = f"[match {module}]\ngold-nomatch {target.group(1)}\ngate-nomatch {target.group(1)}\n\n"

    if passes:
        return prove_with_passes(folder, module, gold, gate, target, timeout, elaborate, label, repo)
    if cuts:
        return prove_with_cuts(folder, module, gold, gate, timeout, elaborate, label, repo)

    config = folder / "equiv.eqy"
    config.write_text(
        "[gold]\n" + design_script(gold, module, repo, *elaborate) + "\n"
        "[gate]\n" + design_script(gate, module, repo, *elaborate) + "\n"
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
            return f"timeout ({label})"
    text = log.read_text()
    if code == 0 and re.search(r"Successfully proved designs equivalent", text):
        return f"equivalent ({label})"
    return f"not proved ({label}, log {log})"


def prove_with_passes(folder, module, gold, gate, target, timeout, elaborate, label, repo=REPO):
    """The same pair proved by Yosys's equiv passes on the whole module, without partitions."""
    blacklist = folder / "blacklist.txt"
    blacklist.write_text(f"{target.group(1)}\n" if target and not target.group(1).endswith("_o") else "")

    def side(sources, name):
        text = design_script(sources, module, repo, *elaborate).replace("memory_map\n", "memory_map\nasync2sync\n")
        return text + f"rename {module} {name}\n"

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
        return f"timeout ({label})"
    if code == 0 and "Executing EQUIV_STATUS pass" in log.read_text():
        return f"equivalent ({label}, equiv passes)"
    return f"not proved ({label}, log {log})"


def cut_registers(text, module):
    """(the module with every register cut into an input (Q) and an output (D) port, signatures).

    A port is named after the register's Q signal, which is a name from the source, so the
    two sides of a pair get the same names. The signature of a register holds its type,
    parameters and other pins (clock, reset and reset value), which must be the same on
    both sides. Any other stateful cell, or an instance, is refused.
    """
    lines = text.split("\n")
    begin = lines.index(f"module \\{module}")
    end = lines.index("end", begin)
    body = lines[begin + 1:end]
    kept = []
    wires = []
    links = []
    signatures = {}
    index = 0
    while index < len(body):
        cell = re.match(r"\s*cell (\S+) (\S+)$", body[index])
        if cell and cell.group(1) not in REGISTERS:
            if not cell.group(1).startswith("$") or re.search(r"ff|latch|mem", cell.group(1)):
                raise SystemExit(f"{cell.group(1)} {cell.group(2)} left in {module}")
        if not cell or cell.group(1) not in REGISTERS:
            kept.append(body[index])
            index += 1
            continue
        fields = []
        index += 1
        while body[index].strip() != "end":
            fields.append(body[index].strip())
            index += 1
        index += 1
        pins = dict(re.match(r"connect \\(\w+) (.*)$", field).groups() for field in fields
                    if field.startswith("connect"))
        width = next(int(field.split()[-1]) for field in fields if field.startswith("parameter \\WIDTH"))
        name = re.sub(r"\W+", "_", pins["Q"]).strip("_")
        if name in signatures or "$" in pins["Q"]:
            raise SystemExit(f"register {pins['Q']} of {module} has no name of its own")
        signatures[name] = (cell.group(1), tuple(sorted(field for field in fields if not field.startswith("attribute")
                                                        and not re.match(r"connect \\[DQ] ", field))))
        wires.append((name, width))
        links.append(f"  connect {pins['Q']} \\cut_q_{name}")
        links.append(f"  connect \\cut_d_{name} {pins['D']}")
    number = 100000
    declared = []
    for name, width in wires:
        declared.append(f"  wire width {width} input {number} \\cut_q_{name}")
        declared.append(f"  wire width {width} output {number + 1} \\cut_d_{name}")
        number += 2
    return "\n".join(lines[:begin + 1] + declared + kept + links + lines[end:]), signatures


def prove_with_cuts(folder, module, gold, gate, timeout, elaborate, label, repo=REPO):
    """The pair cut at every register and instance, and the logic between proved equal by ABC.

    Each register pair becomes one shared input (its Q) and two compared outputs (its D),
    and so does each instance below the module. The two sides' logic is then combinational,
    and ABC proves that every compared output agrees for every input and register value.
    As the registers reset to the same values, the two modules stay equal from reset on.
    """
    log = folder / "cut.log"
    sides = {}
    signatures = {}
    for name, sources in (("gold", gold), ("gate", gate)):
        script = folder / f"{name}.ys"
        dump = folder / f"{name}.il"
        script.write_text(design_script(sources, module, repo, *elaborate)
                          + f"dffunmap\nexpose -evert {module}/c:* {module}/t:$* %d\nopt_clean\n"
                          + f"select {module}\nwrite_rtlil -selected {dump}\n")
        try:
            code = subprocess.run(["yosys", "-ql", str(folder / f"{name}.log"), str(script)], cwd=folder,
                                  stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT, timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return f"timeout ({label})"
        if code != 0:
            return f"not proved ({label}, log {folder / f'{name}.log'})"
        sides[name] = folder / f"{name}_cut.il"
        text, signatures[name] = cut_registers(dump.read_text(), module)
        sides[name].write_text(text.replace(f"module \\{module}", f"module \\{name}"))
    if signatures["gold"] != signatures["gate"]:
        return f"not proved ({label}, the registers differ)"
    miter = folder / "miter.ys"
    aiger = folder / "miter.aig"
    miter.write_text(f"read_rtlil {sides['gold']}\nread_rtlil {sides['gate']}\n"
                     "miter -equiv -flatten gold gate miter\nhierarchy -top miter\n"
                     # the cells that the two sides share are merged first, which leaves ABC the cone of the fault
                     "opt_merge -share_all\nopt_expr\nopt_clean\n"
                     "select -assert-none miter/t:$*dff* miter/t:$*latch* miter/t:$mem*\n"
                     f"techmap\nsetundef -undriven -anyseq\naigmap\nwrite_aiger {aiger}\n")
    try:
        code = subprocess.run(["yosys", "-ql", str(log), str(miter)], cwd=folder, stdout=subprocess.DEVNULL,
                              stderr=subprocess.STDOUT, timeout=timeout).returncode
        if code != 0:
            return f"not proved ({label}, log {log})"
        result = subprocess.run(["yosys-abc", "-c", f"read_aiger {aiger}; strash; iprove"], cwd=folder,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return f"timeout ({label})"
    (folder / "abc.log").write_text(result.stdout + result.stderr)
    # iprove prints UNSATISFIABLE when no input sets the miter's output
    if result.returncode == 0 and re.search(r"^UNSATISFIABLE\b", result.stdout, re.MULTILINE):
        return f"equivalent ({label}, register cut)"
    return f"not proved ({label}, log {folder / 'abc.log'})"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--work", type=Path, default=REPO / "build" / "equiv")
    parser.add_argument("--timeout", type=float, default=1800)
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved in parallel")
    parser.add_argument("--passes", action="store_true",
                        help="prove with equiv_make, equiv_simple and equiv_induct instead of eqy's partitions")
    parser.add_argument("--cut", action="store_true",
                        help="cut both sides at their registers and instances and prove the logic between with ABC")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    failed = 0
    for identifier in args.ids:
        if identifier not in rows:
            print(f"{identifier}: no such row")
            failed += 1
            continue
        result = prove(rows[identifier], args.work.resolve(), args.timeout, args.jobs, args.passes, args.cut)
        print(f"{identifier} {rows[identifier]['file']}: {result}")
        failed += not result.startswith("equivalent")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

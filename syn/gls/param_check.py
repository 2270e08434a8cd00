"""Checks that netlists fit the engine: param_check.py --rows N [--netlist PATH]... MODULE:PARAMS...

A netlist has no parameters, so the RTL parent's parameter overrides on it are waived in the
simulator. This check elaborates mxu_top at N rows and each MODULE alone with the top
parameters of its synthesis (PARAMS, name value pairs as in syn/flow.mk), both with slang,
and fails unless every instance of MODULE in the engine has exactly the parameter values of
the module synthesized alone. A black box in a netlist carries the parameter values of its
synthesis, which the simulator build drops, and each must equal the value at every instance
of that module in the engine.
"""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]


def elaborate(arguments, top):
    """The AST of top as JSON, from slang run with arguments in the repository."""
    with tempfile.TemporaryDirectory() as folder:
        output = Path(folder) / "ast.json"
        command = ["slang", "-q", *arguments, "--top", top, "--ast-json", str(output)]
        result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
        if result.returncode != 0 or not output.exists():
            sys.exit(f"slang failed on {top}:\n{result.stdout}{result.stderr}")
        return json.loads(output.read_text())


def walk(node, path=""):
    """(hierarchical name, body) of every instance under node, in the order of the dump."""
    if isinstance(node, dict):
        if node.get("kind") == "Instance":
            path = f"{path}.{node['name']}" if path else node["name"]
            yield path, node["body"]
        for value in node.values():
            yield from walk(value, path)
    elif isinstance(node, list):
        for value in node:
            yield from walk(value, path)


def instances(tree):
    """(hierarchical name, body) of every instance of tree.

    slang dumps the body that instances with the same parameters share once, and names it by
    its address ("address module") at every later instance.
    """
    bodies = {}
    found = []
    for path, body in walk(tree):
        if isinstance(body, dict):
            bodies[str(body["addr"])] = body
        else:
            body = bodies[body.split()[0]]
        found.append((path, body))
    return found


def parameters(body):
    return {member["name"]: member.get("value") for member in body.get("members", [])
            if member.get("kind") == "Parameter"}


# yosys writes a parameterized instance as "  module #(\n    .NAME(VALUE),\n  ) name ("
BLACK_BOX = re.compile(r"^\s+(\\\S+|\w+) #\(\n((?:\s+\.\w+\(.*\),?\n)+)\s+\) ", re.M)
VALUE = re.compile(r"^(\d+)'s?([bdh])([0-9a-fA-F_]+)$")


def number(value):
    """A sized literal as an integer, anything else unchanged."""
    match = VALUE.match(str(value))
    if not match:
        return value
    return int(match.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(2)])


def black_boxes(path):
    """(module, {parameter: value}) of every parameterized instance in a netlist."""
    for match in BLACK_BOX.finditer(Path(path).read_text()):
        pairs = re.findall(r"\.(\w+)\((.*)\)", match.group(2))
        yield match.group(1), {name: number(value) for name, value in pairs}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rows", type=int, required=True)
    parser.add_argument("--netlist", action="append", default=[])
    parser.add_argument("builds", nargs="+", help="MODULE:PARAMS")
    args = parser.parse_args()

    engine = instances(elaborate(["-f", "rtl/mxu.f", "-G", f"ROWS={args.rows}"], "mxu_top"))
    errors = 0
    for build in args.builds:
        module, _, pairs = build.partition(":")
        words = pairs.split()
        if len(words) % 2:
            sys.exit(f"{build}: parameters must come in name value pairs")
        overrides = [f"-G{name}={value}" for name, value in zip(words[::2], words[1::2])]
        files = subprocess.run([str(REPO / "syn" / "files.sh"), module], capture_output=True, text=True,
                               check=True).stdout.split()
        # the RAM wrappers instantiate the macros, whose models stand in for the flow's black boxes
        files += [str(path) for path in sorted((REPO / "syn" / "macros").glob("*.sv"))]
        alone = instances(elaborate(["-I", "rtl/common", "-D", "MXU_ASAP7_MACROS", *files, *overrides], module))
        expected = parameters(alone[0][1])
        found = [(path, body) for path, body in engine if body["name"] == module]
        if not found:
            print(f"ERROR {module} has no instance in mxu_top")
            errors += 1
        for path, body in found:
            actual = parameters(body)
            for name in sorted(set(expected) | set(actual)):
                if expected.get(name) != actual.get(name):
                    print(f"ERROR {path}.{name} is {actual.get(name)} in the engine, "
                          f"{expected.get(name)} in the netlist")
                    errors += 1
        overridable = [member["name"] for member in alone[0][1].get("members", [])
                       if member.get("kind") == "Parameter" and not member.get("isLocal")]
        shown = ", ".join(f"{name} = {expected[name]}" for name in overridable) or "no parameters"
        print(f"{module}: {len(found)} in mxu_top at ROWS = {args.rows}, {shown}")
    # yosys also lists the genvars of a black box, which are no parameters of the module
    for path in args.netlist:
        checked = 0
        skipped = set()
        for module, values in black_boxes(path):
            found = [(instance, body) for instance, body in engine if body["name"] == module]
            if not found:
                print(f"ERROR {module}, a black box of {path}, has no instance in mxu_top")
                errors += 1
            for instance, body in found:
                actual = {name: number(value) for name, value in parameters(body).items()}
                skipped |= {f"{module}.{name}" for name in values if name not in actual}
                for name, value in values.items():
                    if name in actual and actual[name] != value:
                        print(f"ERROR {instance}.{name} is {actual[name]} in the engine, {value} at a "
                              f"black box of {path}")
                        errors += 1
            checked += 1
        print(f"{path}: {checked} parameterized black boxes"
              + (f", not parameters in the RTL: {' '.join(sorted(skipped))}" if skipped else ""))
    print(f"{'FAIL' if errors else 'PASS'}: {errors} parameter mismatches")
    return 1 if errors else 0


sys.exit(main())

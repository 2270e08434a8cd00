"""Checks that synthesized netlists link: link_check.py NETLIST...

Every module is defined once, every instantiated module other than a library cell or a
macro is defined, and every instance connects exactly the ports of its module.
"""

import re
import sys
from collections import defaultdict

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(([^;]*)\);", re.M)
# yosys writes one named connection a line
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(?:#\((?:.|\n)*?\n\s*\)\s*)?(\\\S+|\w+)\s*\(\n((?:\s+\.\w+\(.*\),?\n)+)\s*\);",
                      re.M)
CONNECTION = re.compile(r"^\s+\.(\w+)\(", re.M)


def leaf(name):
    return name.endswith("_ASAP7_75t_R") or name.startswith("fake")


def main():
    sources = defaultdict(list)
    ports = {}
    uses = defaultdict(set)
    for path in sys.argv[1:]:
        text = open(path).read()
        for match in MODULE.finditer(text):
            name = match.group(1).lstrip("\\")
            sources[name].append(path)
            ports[name] = {port.strip() for port in match.group(2).split(",")}
        for match in INSTANCE.finditer(text):
            name = match.group(1).lstrip("\\")
            if not leaf(name):
                uses[name].add(frozenset(CONNECTION.findall(match.group(3))))

    errors = []
    for name, paths in sorted(sources.items()):
        if len(paths) > 1:
            errors.append(f"{name} is defined {len(paths)} times: {' '.join(paths)}")
    for name, connections in sorted(uses.items()):
        if name not in ports:
            errors.append(f"{name} is instantiated but not defined")
            continue
        for connected in connections:
            for port in sorted(connected - ports[name]):
                errors.append(f"{name} has no port {port}")
            for port in sorted(ports[name] - connected):
                errors.append(f"{name} port {port} is not connected")

    if not uses:
        errors.append("no instance of a netlist module found")
    for error in errors:
        print("ERROR", error)
    print(f"{'FAIL' if errors else 'PASS'}: {len(sources)} modules, {len(uses)} instantiated, {len(errors)} errors")
    return 1 if errors else 0


sys.exit(main())

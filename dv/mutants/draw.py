#!/usr/bin/env python3
"""Draws RTL lines with shuf and appends one planted fault per line to mutants.tsv.

The rows are deliberate test bugs. run.py applies each to a copy of the repository,
and the RTL under rtl/ never carries them.

Candidate lines are taken from every .sv file under rtl/ except rtl/pkg and rtl/common, or with
--since only from the lines added or changed since a git revision.
Only logic that is taped out is drawn: comments, preprocessor lines, assertion macros,
everything between `ifndef SYNTHESIS and its `endif, module headers, declarations
(ports, nets, parameters, typedefs), loop headers, reset conditions, conditions on
parameters alone and the arguments of elaboration checks and messages are skipped. A line is a
candidate when at least one operator below applies to it.

A line is control when one of its signal names (parameters in capitals do not count)
contains one of CONTROL_STEMS (valid, ready, busy, state, count, ...) or, split at
underscores, has one of CONTROL_WORDS (en, ptr, req, gnt, last, ...) as a whole word.
Every other line is datapath.

shuf orders the candidate lines with a random source derived from the seed. The first
lines of that order not yet in the table fill ceil(count/2) control and floor(count/2)
datapath rows. The operator of a row is picked from those in OPERATORS that apply to
its line, and the site within the line, by a generator seeded with the seed, the file
and the line number. Existing rows are never rewritten and a drawn line is never drawn
again.
"""

import argparse
import hashlib
import math
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ("id", "unit", "class", "file", "line", "old", "new", "test", "status")
SKIPPED_DIRS = ("rtl/pkg", "rtl/common")

CONTROL_WORDS = {
    "en", "run", "err", "pop", "ack", "sem", "irq", "cnt", "ptr", "req", "gnt", "push", "load", "hold",
    "fire", "take", "step", "pass", "last", "first", "full", "empty", "free", "wait", "left", "head",
    "sel", "bad", "rst",
}
CONTROL_STEMS = (
    "valid", "ready", "busy", "done", "state", "count", "grant", "pending", "stall", "hazard", "release",
    "halt", "issue", "idle", "sticky", "flight", "outstanding", "complete", "error", "start", "enable",
    "refuse", "advance", "accept", "quiet", "credit", "write",
)

UNIT_TESTS = {
    "cmd": "dv/tests/unit/cmd/test_cmd.py::test_cmd",
    "spad": "dv/tests/unit/spad/test_spad.py::test_spad",
    "math": "dv/tests/unit/math/test_math_array.py::test_math_array_r8",
}
TOP = "dv/tests/top/test_top.py::"
FILE_TESTS = {
    "rtl/csr/mxu_csr.sv": TOP + "test_registers",
    "rtl/csr/mxu_csr_regs.sv": TOP + "test_registers",
    "rtl/csr/mxu_csr_status.sv": TOP + "test_registers",
    "rtl/csr/mxu_csr_perf.sv": TOP + "test_gemm_64_bf16",
    "rtl/csr/mxu_dma_err_log.sv": TOP + "test_dma_errors",
    "rtl/unpack/mxu_unpack_conv.sv": TOP + "test_formats",
    "rtl/pack/mxu_pack_conv.sv": TOP + "test_formats",
    "rtl/top/mxu_top.sv": TOP + "test_gemm_64_bf16",
}
UNIT_TOP_TESTS = {
    "dma": TOP + "test_dma_errors",
}
DEFAULT_TOP_TEST = TOP + "test_gemm_random"
ELEMENTWISE_TEST = TOP + "test_elementwise"

DECLARATION_WORDS = {
    "input", "output", "inout", "logic", "wire", "reg", "bit", "int", "integer", "localparam",
    "parameter", "typedef", "genvar", "import", "module", "endmodule", "package", "endpackage",
    "function", "endfunction", "task", "endtask", "struct", "enum", "union",
}

SYSTEM_TASKS = r"\$(error|fatal|warning|info|display)\b"

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<sized>\d+\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-F_xXzZ?]+)
  | (?P<fill>'[01xXzZ](?![\w']))
  | (?P<cast>\d+'\()
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<ident>[$`]?[A-Za-z_][\w$]*)
  | (?P<string>"[^"]*")
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|->|::|\+:|-:|\+\+|--|[-+*/%&|^~!<>?:=()\[\]{},;.#@'])
  | (?P<other>.)
""", re.VERBOSE)


def tokens(text):
    """(kind, text, start) of each token, whitespace dropped."""
    found = []
    for match in TOKEN.finditer(text):
        kind = match.lastgroup
        if kind != "space":
            found.append((kind, match.group(), match.start()))
    return found


def strip_comment(text):
    return re.sub(r"//.*", "", text).rstrip()


def logic_lines(path):
    """Yields (line number, code) of the lines that hold taped-out logic."""
    lines = path.read_text().splitlines()
    stack = []
    in_header = False
    in_typedef = 0
    in_block_comment = False
    in_call = 0
    in_declaration = False
    for number, raw in enumerate(lines, start=1):
        code = raw
        if in_block_comment:
            if "*/" not in code:
                continue
            code = code.split("*/", 1)[1]
            in_block_comment = False
        if "/*" in code:
            head, _, tail = code.partition("/*")
            in_block_comment = "*/" not in tail
            code = head + (tail.split("*/", 1)[1] if "*/" in tail else "")
        code = strip_comment(code)
        stripped = code.strip()

        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append(word == "ifndef" and name == "SYNTHESIS")
            elif word == "else" and stack:
                stack[-1] = False
            elif word == "endif" and stack:
                stack.pop()
            continue
        if in_call or stripped.startswith("`") or re.search(SYSTEM_TASKS, stripped):
            in_call = max(0, in_call + stripped.count("(") - stripped.count(")"))
            continue
        if in_declaration:
            in_declaration = not stripped.endswith(";")
            continue
        if any(stack) or not stripped:
            continue

        if re.match(r"(module|package|interface)\b", stripped):
            in_header = stripped.startswith("module") and not stripped.endswith(";")
            continue
        if in_header:
            if re.match(r"\)\s*;", stripped):
                in_header = False
            continue
        if in_typedef or re.match(r"typedef\b", stripped):
            in_typedef += stripped.count("{") - stripped.count("}")
            continue

        first = re.match(r"[\w$]+", stripped)
        first_word = first.group() if first else ""
        if first_word in DECLARATION_WORDS:
            in_declaration = not stripped.endswith((";", ",", "(", ")"))
            continue
        if re.match(r"[\w:]+(\s*\[[^\]]*\])*\s+[\w\[\]:\s,-]+;$", stripped) and not re.match(
                r"(assign|return|end|else|begin|default)\b", stripped):
            continue
        if re.match(r"for\s*\(", stripped) or re.match(r"if\s*\(\s*!\s*rst_ni\s*\)", stripped):
            continue
        if re.match(r"(end\s+)?(else\s+)?if\b", stripped) and all(name.isupper() for name in identifiers(code)):
            continue
        if re.match(r"(end|begin|else|endcase|endgenerate|generate|always\w*|initial)\b\s*"
                    r"(begin)?\s*(:\s*\w+)?$", stripped):
            continue
        yield number, code


KEYWORDS = {
    "if", "else", "begin", "end", "assign", "case", "casez", "unique", "priority", "default", "return",
    "inside", "signed", "unsigned", "automatic", "for", "int", "logic", "always_comb", "always_ff",
    "posedge", "negedge", "or", "and", "not", "endcase",
}


def identifiers(code):
    return [text for kind, text, _ in tokens(code)
            if kind == "ident" and text[0] not in "$`" and text not in KEYWORDS]


def is_control(code):
    for name in identifiers(code):
        if name.isupper():
            continue
        words = name.lower().split("_")
        if len(words) > 1 and words[-1] in ("i", "o", "d", "q", "n", "ni"):
            words = words[:-1]
        if CONTROL_WORDS.intersection(words) or any(stem in name.lower() for stem in CONTROL_STEMS):
            return True
    return False


def depth_map(toks):
    """Paren and bracket depth before each token."""
    depths = []
    paren = bracket = 0
    for _, text, _ in toks:
        depths.append((paren, bracket))
        if text in "({":
            paren += 1
        elif text in ")}":
            paren -= 1
        elif text == "[":
            bracket += 1
        elif text == "]":
            bracket -= 1
    return depths


def assignment_index(toks, depths):
    """Index of the token that assigns the line's lvalue (= or <=), or None."""
    for index, (kind, text, _) in enumerate(toks):
        if depths[index] != (0, 0):
            continue
        if text in ("=", "<="):
            head = toks[:index]
            if all(k in ("ident", "number", "sized") or t in (".", "[", "]", ":", "+:", "-:", "'")
                   or depths[h][1] > 0 for h, (k, t, _) in enumerate(head)):
                return index
            return None
        if kind == "op" and text not in (".", "[", "]"):
            if text in ("(", ")") or text in ("?", ":"):
                return None
    return None


def literal_plus_one(text):
    """The sized or plain literal incremented, or None when it would overflow its width."""
    match = re.fullmatch(r"(\d+)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        value = int(digits.replace("_", ""), radix) + 1
        if value >= 1 << int(width) or int(width) == 1:
            return None
        shown = {2: format(value, "b"), 8: format(value, "o"), 10: str(value),
                 16: format(value, "x")}[radix]
        if digits.isupper():
            shown = shown.upper()
        return f"{width}'{signed}{base}{shown}"
    if re.fullmatch(r"\d[\d_]*", text):
        return str(int(text.replace("_", "")) + 1)
    return None


def matching_close(toks, start):
    """Index of the bracket that closes the one at start."""
    level = 0
    for index in range(start, len(toks)):
        if toks[index][1] == "[":
            level += 1
        elif toks[index][1] == "]":
            level -= 1
            if level == 0:
                return index
    return None


def ternary_arms(toks, depths, question):
    """(then start, colon, else start, else end) token indices of a ternary, or None."""
    level, bracket_level = depths[question]
    colon = None
    for index in range(question + 1, len(toks)):
        paren, bracket = depths[index]
        text = toks[index][1]
        if paren == level and bracket == bracket_level:
            if text in ("?", ";", ",", ")", "}", "]"):
                return None
            if text == ":":
                colon = index
                break
    if colon is None or colon == question + 1:
        return None
    end = len(toks)
    for index in range(colon + 1, len(toks)):
        paren, bracket = depths[index]
        if paren == level and bracket == bracket_level and toks[index][1] in (";", ",", ")", "}", "]", "?", ":"):
            end = index
            break
    if end in (colon + 1, len(toks)):
        return None
    for first, last in ((question + 1, colon), (colon + 1, end)):
        if depths[first] != depths[last]:
            return None
    return question + 1, colon, colon + 1, end


def sites(code):
    """{operator: [(start, end, replacement), ...]} over the character spans of code."""
    toks = tokens(code)
    depths = depth_map(toks)
    assign = assignment_index(toks, depths)
    found = {}

    def add(name, start, end, replacement):
        found.setdefault(name, []).append((start, end, replacement))

    for index, (kind, text, start) in enumerate(toks):
        end = start + len(text)
        previous = toks[index - 1][1] if index else ""
        if text == "==":
            add("eq_ne", start, end, "!=")
        elif text == "!=":
            add("eq_ne", start, end, "==")
        elif text in ("<", "<=", ">", ">=") and index != assign:
            if text == "<" and previous == "#":
                continue
            add("relation", start, end, {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[text])
        elif text == "&&":
            add("and_or", start, end, "||")
        elif text == "||":
            add("and_or", start, end, "&&")
        elif text in ("&", "|") and index > 0 and (toks[index - 1][0] in ("ident", "number", "sized")
                                                   or previous in (")", "]", "}")):
            add("bitwise", start, end, "|" if text == "&" else "&")
        elif text in ("+", "-") and index > 0 and (toks[index - 1][0] in ("ident", "number", "sized")
                                                   or previous in (")", "]")) \
                and depths[index][1] == 0:
            add("plus_minus", start, end, "-" if text == "+" else "+")
        elif text in ("!", "~"):
            add("not_drop", start, end, "")
        elif kind == "sized" and re.fullmatch(r"1\s*'[bBdDhH][01]", text):
            add("bit_flip", start, end, text[:-1] + ("1" if text[-1] == "0" else "0"))
        elif kind == "fill":
            if text in ("'0", "'1"):
                add("bit_flip", start, end, "'1" if text == "'0" else "'0")
        elif kind in ("sized", "number") and depths[index][1] == 0:
            following = toks[index + 1][1] if index + 1 < len(toks) else ""
            if previous in ("#",) or following == "'":
                continue
            bumped = literal_plus_one(text)
            if bumped:
                add("const_inc", start, end, bumped)
        elif text == "[" and index > 0 and (toks[index - 1][0] == "ident" or previous == "]") \
                and (assign is None or index > assign):
            close = matching_close(toks, index)
            if close is None or close == index + 1:
                continue
            inner = toks[index + 1:close]
            if any(t in (":", "+:", "-:") for _, t, _ in inner):
                continue
            body = code[toks[index + 1][2]:toks[close][2]]
            if all(k == "number" for k, _, _ in inner) and len(inner) == 1:
                replacement = str(int(inner[0][1].replace("_", "")) + 1)
            else:
                replacement = f"{body.strip()} + 1"
            add("index_inc", toks[index + 1][2], toks[close][2], replacement)
        elif text == "?":
            arms = ternary_arms(toks, depths, index)
            if arms:
                then_start, colon, else_start, else_end = arms
                first_char = toks[then_start][2]
                last_char = toks[else_end - 1][2] + len(toks[else_end - 1][1])
                then_text = code[first_char:toks[colon][2]].strip()
                else_text = code[toks[else_start][2]:last_char].strip()
                add("ternary_swap", first_char, last_char, f"{else_text} : {then_text}")
    return found


OPERATORS = ("eq_ne", "relation", "and_or", "bitwise", "plus_minus", "not_drop", "bit_flip",
             "const_inc", "index_inc", "ternary_swap")


def unit_of(relative):
    return relative.split("/")[1]


def test_for(relative, code):
    unit = unit_of(relative)
    if unit in UNIT_TESTS:
        return UNIT_TESTS[unit]
    if relative in FILE_TESTS:
        return FILE_TESTS[relative]
    if unit == "seq" and re.search(r"\belw\b|elw_|_elw", code):
        return ELEMENTWISE_TEST
    return UNIT_TOP_TESTS.get(unit, DEFAULT_TOP_TEST)


def changed_lines(revision):
    """{file: set of line numbers} of the RTL lines added or changed since a git revision."""
    diff = subprocess.run(["git", "diff", "-U0", "--no-color", revision, "--", "rtl"], cwd=REPO,
                          capture_output=True, text=True, check=True).stdout
    changed = {}
    current = None
    for line in diff.splitlines():
        if line.startswith("+++ "):
            current = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and current:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            first, length = int(match.group(1)), int(match.group(2) or 1)
            changed.setdefault(current, set()).update(range(first, first + length))
    return changed


def candidates(since=None):
    changed = changed_lines(since) if since else None
    found = {}
    for path in sorted((REPO / "rtl").rglob("*.sv")):
        relative = path.relative_to(REPO).as_posix()
        if relative.startswith(SKIPPED_DIRS):
            continue
        if changed is not None and relative not in changed:
            continue
        for number, code in logic_lines(path):
            if changed is not None and number not in changed[relative]:
                continue
            if sites(code):
                found[f"{relative}:{number}"] = code
    return found


def random_source(seed, size=1 << 20):
    """A deterministic byte stream for shuf --random-source."""
    chunks = []
    counter = 0
    while sum(len(c) for c in chunks) < size:
        chunks.append(hashlib.sha256(f"mutants:{seed}:{counter}".encode()).digest())
        counter += 1
    return b"".join(chunks)


def shuffled(keys, seed):
    with tempfile.NamedTemporaryFile() as source:
        source.write(random_source(seed))
        source.flush()
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input="\n".join(keys) + "\n",
                                capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table(path):
    if not path.exists():
        return []
    rows = []
    for line in path.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def mutate(code, seed, key):
    """(operator, mutated line) for one line, or None when no operator applies."""
    found = sites(code)
    generator = random.Random(f"{seed}:{key}")
    names = [name for name in OPERATORS if name in found]
    if not names:
        return None
    name = generator.choice(names)
    start, end, replacement = generator.choice(found[name])
    mutated = code[:start] + replacement + code[end:]
    mutated = re.sub(r"\s+;", ";", mutated) if name == "not_drop" else mutated
    return name, mutated


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and exit")
    parser.add_argument("--since", metavar="REVISION",
                        help="draw only from lines added or changed since this git revision")
    args = parser.parse_args()

    pool = candidates(args.since)
    if args.list:
        for key, code in pool.items():
            print(f"{'control ' if is_control(code) else 'datapath'} {key}: {code.strip()}")
        return 0

    rows = read_table(args.table)
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    quota = {"control": math.ceil(args.count / 2), "datapath": args.count // 2}

    added = []
    for key in shuffled(sorted(pool), args.seed):
        if key in taken:
            continue
        code = pool[key]
        kind = "control" if is_control(code) else "datapath"
        if quota[kind] == 0:
            continue
        relative, number = key.rsplit(":", 1)
        _, mutated = mutate(code, args.seed, key)
        added.append({
            "id": f"M{next_id:03d}", "unit": unit_of(relative), "class": kind, "file": relative,
            "line": number, "old": code.strip(), "new": mutated.strip(), "test": test_for(relative, code),
            "status": "new",
        })
        next_id += 1
        quota[kind] -= 1
        if not any(quota.values()):
            break
    if any(quota.values()):
        print(f"not enough candidate lines: {quota} left", file=sys.stderr)
        return 1

    write_header = not args.table.exists()
    with args.table.open("a") as table:
        if write_header:
            table.write("\t".join(COLUMNS) + "\n")
        for row in added:
            table.write("\t".join(row[c] for c in COLUMNS) + "\n")
    for row in added:
        print(f"{row['id']} {row['class']:8} {row['file']}:{row['line']}  {row['old']}  ->  {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

"""Prints the gate-level reset testbench of one unit: reset_tb.py NETLIST UNIT [--registers=FILE] CHECK...

An output is checked whole, or as port/N, the top bit (valid flag) of each of N elements.
A check input=VALUE holds that input at VALUE, and every other input is held at zero.
With --registers, the unit's APB completer then reads every register word of FILE (name,
offset, words, value per line) and compares it whole, unknown bits included.
"""

import re
import sys
from collections import Counter

RESET_CYCLES = 4
CHECK_CYCLES = 32
APB_TIMEOUT = 16
APB_PORTS = ("psel_i", "penable_i", "pwrite_i", "paddr_i", "prdata_o", "pready_o", "pslverr_o")


def ports(netlist, unit):
    text = open(netlist).read()
    start = re.search(r"^module\s+\\?%s\s*\(" % re.escape(unit), text, re.M)
    if not start:
        sys.exit(f"no module {unit} in {netlist}")
    body = text[start.end():text.index("endmodule", start.end())]
    found = {}
    for direction, msb, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):0\]\s+)?(\w+);", body, re.M):
        found[name] = (direction, int(msb or 0) + 1)
    return found


def registers(path):
    """[(label, offset, value)] of every word of a register file, value None for the cycle counter."""
    rows = []
    for number, line in enumerate(open(path), 1):
        fields = line.split("#")[0].split()
        if not fields:
            continue
        if len(fields) != 4:
            sys.exit(f"{path}:{number}: expected name, offset, words and value")
        rows.append((fields[0], int(fields[1], 0), int(fields[2], 0), fields[3]))
    if not rows:
        sys.exit(f"{path} lists no register")

    # a register of several words, on one line or more, is labelled by word index
    base = {}
    size = Counter()
    for name, offset, count, _ in rows:
        base.setdefault(name, offset)
        size[name] += count
    words = []
    for name, offset, count, value in rows:
        for index in range(count):
            address = offset + 4 * index
            label = f"{name}[{(address - base[name]) // 4}]" if size[name] > 1 else name
            words.append((label, address, None if value == "cycles" else int(value, 0)))
    return words


def register_reads(words):
    """Lines of the APB read task and of the reads of every register word."""
    lines = ["  task automatic read_register(input string label, input logic [11:0] offset, input logic cycles,",
             "                                input logic [31:0] expected);",
             "    int unsigned waited = 0;",
             "    @(negedge clk);",
             "    psel_i = 1'b1;",
             "    pwrite_i = 1'b0;",
             "    paddr_i = offset;",
             "    @(negedge clk);",
             "    penable_i = 1'b1;",
             "    #0.1;",
             f"    while (!pready_o && waited < {APB_TIMEOUT}) begin",
             "      @(negedge clk);",
             "      #0.1;",
             "      waited++;",
             "    end",
             "    if (pready_o !== 1'b1) begin",
             '      $display("ERROR %0t: read of %s not answered", $time, label);',
             "      errors++;",
             "    end else if (pslverr_o !== 1'b0) begin",
             '      $display("ERROR %0t: read of %s answered PSLVERR %b", $time, label, pslverr_o);',
             "      errors++;",
             "    end else if (cycles ? ($isunknown(prdata_o) || prdata_o == 0 || prdata_o > edges)",
             "                        : prdata_o !== expected) begin",
             "      if (cycles) begin",
             '        $display("ERROR %0t: %s reads %h, %0d cycles after reset", $time, label, prdata_o, edges);',
             "      end else begin",
             '        $display("ERROR %0t: %s reads %h, reset value %h", $time, label, prdata_o, expected);',
             "      end",
             "      errors++;",
             "    end",
             "    @(posedge clk);",
             "    #0.1;",
             "    psel_i = 1'b0;",
             "    penable_i = 1'b0;",
             "  endtask", ""]
    reads = [f"    read_register(\"{label}\", 12'h{offset:03x}, 1'b{int(value is None)}, "
             f"32'h{value or 0:08x});" for label, offset, value in words]
    return lines, reads


def main():
    arguments = sys.argv[1:]
    register_file = None
    for argument in list(arguments):
        if argument.startswith("--registers="):
            register_file = argument.partition("=")[2]
            arguments.remove(argument)
    netlist, unit, checks = arguments[0], arguments[1], arguments[2:]
    found = ports(netlist, unit)
    for name in ("clk_i", "rst_ni"):
        if found.get(name, ("", 0))[0] != "input":
            sys.exit(f"{unit} has no input {name}")
    words = []
    if register_file:
        for name in APB_PORTS:
            if name not in found:
                sys.exit(f"{unit} has no APB port {name}")
        words = registers(register_file)

    # control bits, each as an expression over the output nets
    controls = []
    held = {}
    for check in checks:
        name, equals, value = check.partition("=")
        if equals:
            if found.get(name, ("", 0))[0] != "input":
                sys.exit(f"{unit} has no input {name}")
            held[name] = int(value, 0)
            continue
        name, _, count = check.partition("/")
        if found.get(name, ("", 0))[0] != "output":
            sys.exit(f"{unit} has no output {name}")
        width = found[name][1]
        if not count:
            controls.append((name, name))
            continue
        count = int(count)
        if width % count:
            sys.exit(f"{name} ({width} bits) does not split into {count} elements")
        for element in range(count):
            controls.append((f"{name}[{element}]", f"{name}[{width // count * (element + 1) - 1}]"))

    lines = ["`timescale 1ns / 1ps", "", f"module {unit}_gls_tb;", ""]
    lines += ["  logic clk = 1'b0;", "  logic rst_n = 1'b1;", "  int unsigned errors = 0;", ""]
    for name, (direction, width) in found.items():
        if name in ("clk_i", "rst_ni"):
            continue
        if direction == "input":
            lines.append(f"  logic [{width - 1}:0] {name} = {width}'h{held.get(name, 0):x};")
        else:
            lines.append(f"  logic [{width - 1}:0] {name};")
    connections = [f"    .{name}({ {'clk_i': 'clk', 'rst_ni': 'rst_n'}.get(name, name)})" for name in found]
    lines += ["", f"  {unit} u_dut (", ",\n".join(connections), "  );", ""]
    lines += ["  always #1.25 clk = !clk;", ""]
    reads = []
    if words:
        lines += ["  // rising edges since the release of reset", "  int unsigned edges = 0;",
                  "  always @(posedge clk) if (rst_n) edges++;", ""]
        task, reads = register_reads(words)
        lines += task
    lines += ["  task automatic check_known();"]
    for label, expression in controls:
        lines += [f"    if ($isunknown({expression})) begin",
                  f'      $display("ERROR %0t: {label} is unknown", $time);',
                  "      errors++;", "    end"]
    lines += ["  endtask", ""]
    every = ", ".join(expression for _, expression in controls)
    lines += ["  initial begin",
              "    // the flops start unknown, otherwise the run proves nothing",
              "    #0.5;",
              f"    if (!$isunknown({{{every}}})) begin",
              '      $display("ERROR: every control output is known before reset");',
              "      errors++;", "    end",
              "    rst_n = 1'b0;",
              f"    repeat ({RESET_CYCLES}) @(posedge clk);",
              "    @(negedge clk);",
              "    rst_n = 1'b1;",
              f"    repeat ({CHECK_CYCLES}) begin",
              "      @(negedge clk);",
              "      check_known();",
              "    end",
              *reads,
              "    if (errors == 0) begin",
              f'      $display("PASS {unit}: {len(controls)} control outputs known after reset'
              + (f', {len(words)} register words read their reset value' if words else '') + '");',
              "    end else begin",
              f'      $display("FAIL {unit}: %0d errors", errors);',
              "    end",
              "    $finish;",
              "  end", "", "endmodule"]
    print("\n".join(lines))


main()

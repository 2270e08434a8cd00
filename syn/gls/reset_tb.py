"""Prints the gate-level reset testbench of one unit: reset_tb.py NETLIST UNIT CHECK...

An output is checked whole, or as port/N, the top bit (valid flag) of each of N elements.
A check input=VALUE holds that input at VALUE, and every other input is held at zero.
"""

import re
import sys

RESET_CYCLES = 4
CHECK_CYCLES = 32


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


def main():
    netlist, unit, checks = sys.argv[1], sys.argv[2], sys.argv[3:]
    found = ports(netlist, unit)
    for name in ("clk_i", "rst_ni"):
        if found.get(name, ("", 0))[0] != "input":
            sys.exit(f"{unit} has no input {name}")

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
              "    if (errors == 0) begin",
              f'      $display("PASS {unit}: {len(controls)} control outputs known after reset");',
              "    end else begin",
              f'      $display("FAIL {unit}: %0d errors", errors);',
              "    end",
              "    $finish;",
              "  end", "", "endmodule"]
    print("\n".join(lines))


main()

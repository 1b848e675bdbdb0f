#!/usr/bin/env python3
"""Write the reset testbench of a synthesized netlist from its top's ports and its control list."""

import argparse
import re
import sys
from pathlib import Path

PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CLOCK = "clk_i"
RESET = "rst_ni"


class SetupError(Exception):
    pass


def top_ports(netlist, top):
    """Direction and width of every port of the top module, in file order."""
    ports = {}
    inside = False
    with netlist.open() as text:
        for line in text:
            if not inside:
                inside = re.match(r"^module\s+" + re.escape(top) + r"\s*\(", line) is not None
                continue
            if line.strip() == "endmodule":
                break
            match = PORT_LINE.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports[name] = (direction, width)
    if not inside:
        raise SetupError(f"no module {top} in {netlist}")
    if not ports:
        raise SetupError(f"module {top} in {netlist} has no ports")
    return ports


def control_list(path):
    """Control outputs and their level during reset, None where reset sets no level."""
    controls = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 2 or fields[1] not in ("0", "1", "-"):
            raise SetupError(f"{path}:{number}: expected an output and its level in reset (0, 1 or -)")
        controls[fields[0]] = None if fields[1] == "-" else fields[1]
    if not controls:
        raise SetupError(f"{path} lists no control output")
    return controls


def stub(unit, ports, bench):
    """A black box filled with outputs tied low, which notes the inputs left unknown after reset."""
    lines = ["", f"module {unit} ("]
    lines.append(",\n".join(f"    {name}" for name in ports))
    lines.append(");")
    for name, (direction, width) in ports.items():
        lines.append(f"  {direction} [{width - 1}:0] {name};")
    for name, (direction, width) in ports.items():
        if direction == "output":
            lines.append(f"  assign {name} = {width}'d0;")
    lines += ["", f"  always @({bench}.done) begin"]
    for name, (direction, _) in ports.items():
        if direction == "input":
            lines += [
                f"    if (^{name} === 1'bx)",
                f"      $display(\"NOTE %m input {name} has unknown bits after reset\");",
            ]
    lines += ["  end", "endmodule"]
    return "\n".join(lines) + "\n"


def testbench(label, top, ports, controls, reset_cycles, cycles):
    lines = [
        "`timescale 1ns / 1ps",
        "",
        f"module tb_{label};",
        "  reg clk;",
        "  reg rst_n;",
        "  integer cycle;",
        "  integer errors;",
        "  integer reset_errors;",
        "  reg in_reset;",
        "  reg released;",
        "  event done;",
        "",
    ]
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    for name in inputs:
        if name not in (CLOCK, RESET):
            lines.append(f"  wire [{ports[name][1] - 1}:0] {name} = {ports[name][1]}'d0;")
    for name in outputs:
        lines.append(f"  wire [{ports[name][1] - 1}:0] {name};")
    lines += ["", f"  {top} u_dut ("]
    connections = []
    for name in ports:
        signal = {CLOCK: "clk", RESET: "rst_n"}.get(name, name)
        connections.append(f"      .{name}({signal})")
    lines.append(",\n".join(connections))
    lines += ["  );", ""]

    lines += [
        "  // Clock",
        "  initial clk = 1'b0;",
        "  always #1 clk = ~clk;",
        "",
        "  // Control outputs sampled in the middle of each cycle",
        "  always @(negedge clk) begin",
    ]
    for name, level in controls.items():
        width = ports[name][1]
        lines += [
            f"    if (released && ^{name} === 1'bx) begin",
            "      errors = errors + 1;",
            "      if (errors <= 20)",
            f"        $display(\"ERROR {name} is %b in cycle %0d after reset\", {name}, cycle);",
            "    end",
        ]
        if level is not None:
            lines += [
                f"    if (in_reset && {name} !== {{{width}{{1'b{level}}}}}) begin",
                "      reset_errors = reset_errors + 1;",
                "      if (reset_errors <= 20)",
                f"        $display(\"ERROR {name} is %b in reset, expected {level}\", {name});",
                "    end",
            ]
    lines += ["  end", ""]

    data = [name for name in outputs if name not in controls]
    lines += [
        "  // Unknown bits of the other outputs are reported, not checked",
        "  task report_data;",
        "    begin",
    ]
    for name in data:
        lines += [
            f"      if (^{name} === 1'bx)",
            f"        $display(\"NOTE {name} has unknown bits after %0d cycles\", cycle);",
        ]
    lines += ["    end", "  endtask", ""]

    lines += [
        "  initial begin",
        "    errors = 0;",
        "    reset_errors = 0;",
        "    cycle = 0;",
        "    in_reset = 1'b0;",
        "    released = 1'b0;",
        "    rst_n = 1'b1;",
        "",
        "    // Flops and RAMs start unknown, then reset is asserted between clock edges",
        "    repeat (2) @(posedge clk);",
        "    #0.5 rst_n = 1'b0;",
        "    @(posedge clk);",
        "    in_reset = 1'b1;",
        f"    repeat ({reset_cycles}) @(posedge clk);",
        "    #0.5 rst_n = 1'b1;",
        "    in_reset = 1'b0;",
        "    released = 1'b1;",
        "    $display(\"reset released at %0t\", $time);",
        "    $fflush;",
        "",
        f"    repeat ({cycles}) begin",
        "      @(posedge clk);",
        "      cycle = cycle + 1;",
        "      if (cycle % 100 == 0) begin",
        "        $display(\"cycle %0d after reset\", cycle);",
        "        $fflush;",
        "      end",
        "    end",
        "    @(negedge clk);",
        "    report_data;",
        "    -> done;",
        "    #0.1;",
        "",
        "    if (errors == 0 && reset_errors == 0)",
        f"      $display(\"PASS {label}: {len(controls)} control outputs known in each of %0d cycles after reset"
        " and at their reset levels during it\", cycle);",
        "    else",
        f"      $display(\"FAIL {label}: %0d unknown control samples after reset, %0d wrong levels in reset\","
        " errors, reset_errors);",
        "    $fflush;",
        "    $finish;",
        "  end",
        "",
        "endmodule",
    ]
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--controls", type=Path, required=True, help="control outputs, one a line")
    parser.add_argument("--reset-cycles", type=int, default=4)
    parser.add_argument("--cycles", type=int, required=True, help="cycles simulated after reset")
    parser.add_argument("--label", help="name of the check in its result line, gls_<top> by default")
    parser.add_argument("--stub", help="black-box unit of the netlist to fill with tied-off outputs")
    parser.add_argument("--stub-netlist", type=Path, help="netlist that gives the stub's ports")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    try:
        ports = top_ports(args.netlist, args.top)
        controls = control_list(args.controls)
        for name in (CLOCK, RESET):
            if ports.get(name, ("", 0))[0] != "input":
                raise SetupError(f"{args.top} has no input {name}")
        for name in controls:
            if ports.get(name, ("", 0))[0] != "output":
                raise SetupError(f"{name} of {args.controls} is no output of {args.top}")
        if args.cycles < 1:
            raise SetupError("no cycle to simulate after reset")
        if (args.stub is None) != (args.stub_netlist is None):
            raise SetupError("--stub and --stub-netlist go together")
        stub_ports = top_ports(args.stub_netlist, args.stub) if args.stub else None
    except (SetupError, OSError) as error:
        print(f"gls_tb {args.top}: {error}", file=sys.stderr)
        return 1

    label = args.label or f"gls_{args.top}"
    text = testbench(label, args.top, ports, controls, args.reset_cycles, args.cycles)
    if stub_ports:
        text += stub(args.stub, stub_ports, f"tb_{label}")
    args.output.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())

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
    """Control outputs and their level during reset, None where reset sets no level, and the ports
    marked x, which may be unknown after reset."""
    controls = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#")[0].strip()
        if not line:
            continue
        fields = line.split()
        if len(fields) != 2 or fields[1] not in ("0", "1", "-", "x"):
            raise SetupError(f"{path}:{number}: expected an output and its level in reset (0, 1 or -)"
                             " or a port that may be unknown (x)")
        controls[fields[0]] = None if fields[1] == "-" else fields[1]
    unknown = [name for name, level in controls.items() if level == "x"]
    for name in unknown:
        del controls[name]
    if not controls:
        raise SetupError(f"{path} lists no control output")
    return controls, unknown


def stub(unit, ports, unknown, bench):
    """A black box whose outputs marked x are unknown and whose other outputs are tied low. It
    fails on an input unknown after reset that the unit's list does not mark x."""
    lines = ["", f"module {unit} ("]
    lines.append(",\n".join(f"    {name}" for name in ports))
    lines.append(");")
    for name, (direction, width) in ports.items():
        lines.append(f"  {direction} [{width - 1}:0] {name};")
    for name, (direction, width) in ports.items():
        if direction == "output":
            value = f"{{{width}{{1'bx}}}}" if name in unknown else f"{width}'d0"
            lines.append(f"  assign {name} = {value};")
    # An input that the unit's own check did not hold unknown breaks the composition of the checks
    lines += ["", f"  always @(negedge {bench}.clk) begin"]
    for name, (direction, _) in ports.items():
        if direction == "input" and name not in unknown:
            lines += [
                f"    if ({bench}.released && ^{name} === 1'bx) begin",
                f"      {bench}.data_errors = {bench}.data_errors + 1;",
                f"      if ({bench}.data_errors <= 20)",
                f"        $display(\"ERROR %m input {name} is unknown in cycle %0d after reset, its own check"
                f" held it known\", {bench}.cycle);",
                "    end",
            ]
    lines += ["  end", "endmodule"]
    return "\n".join(lines) + "\n"


def testbench(label, top, ports, controls, unknown, reset_cycles, cycles):
    lines = [
        "`timescale 1ns / 1ps",
        "",
        f"module tb_{label};",
        "  reg clk;",
        "  reg rst_n;",
        "  integer cycle;",
        "  integer errors;",
        "  integer reset_errors;",
        "  integer data_errors;",
        "  reg in_reset;",
        "  reg released;",
        "  event done;",
        "",
    ]
    inputs = [name for name, (direction, _) in ports.items() if direction == "input"]
    outputs = [name for name, (direction, _) in ports.items() if direction == "output"]
    for name in inputs:
        if name not in (CLOCK, RESET):
            value = f"{{{ports[name][1]}{{1'bx}}}}" if name in unknown else f"{ports[name][1]}'d0"
            lines.append(f"  wire [{ports[name][1] - 1}:0] {name} = {value};")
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

    data = [name for name in outputs if name not in controls and name not in unknown]
    lines += [
        "  // Other outputs must be known at the end, except those marked x",
        "  task check_data;",
        "    begin",
    ]
    for name in data:
        lines += [
            f"      if (^{name} === 1'bx) begin",
            "        data_errors = data_errors + 1;",
            f"        $display(\"ERROR {name} has unknown bits after %0d cycles\", cycle);",
            "      end",
        ]
    lines += ["    end", "  endtask", ""]

    lines += [
        "  initial begin",
        "    errors = 0;",
        "    reset_errors = 0;",
        "    data_errors = 0;",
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
        "    check_data;",
        "    -> done;",
        "    #0.1;",
        "",
        "    if (errors == 0 && reset_errors == 0 && data_errors == 0)",
        f"      $display(\"PASS {label}: {len(controls)} control outputs known in each of %0d cycles after reset"
        f" and at their reset levels during it, {len(data)} other outputs known at the end\", cycle);",
        "    else",
        f"      $display(\"FAIL {label}: %0d unknown control samples after reset, %0d wrong levels in reset,"
        " %0d unknown samples of other ports\", errors, reset_errors, data_errors);",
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
    parser.add_argument("--stub-controls", type=Path, help="control list of the stub's unit")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    try:
        ports = top_ports(args.netlist, args.top)
        controls, unknown = control_list(args.controls)
        for name in (CLOCK, RESET):
            if ports.get(name, ("", 0))[0] != "input":
                raise SetupError(f"{args.top} has no input {name}")
        for name in controls:
            if ports.get(name, ("", 0))[0] != "output":
                raise SetupError(f"{name} of {args.controls} is no output of {args.top}")
        for name in unknown:
            if name not in ports or name in (CLOCK, RESET):
                raise SetupError(f"{name} of {args.controls} is no data port of {args.top}")
        if args.cycles < 1:
            raise SetupError("no cycle to simulate after reset")
        if not (args.stub is None) == (args.stub_netlist is None) == (args.stub_controls is None):
            raise SetupError("--stub, --stub-netlist and --stub-controls go together")
        stub_ports = top_ports(args.stub_netlist, args.stub) if args.stub else None
        stub_unknown = control_list(args.stub_controls)[1] if args.stub else None
    except (SetupError, OSError) as error:
        print(f"gls_tb {args.top}: {error}", file=sys.stderr)
        return 1

    label = args.label or f"gls_{args.top}"
    text = testbench(label, args.top, ports, controls, unknown, args.reset_cycles, args.cycles)
    if stub_ports:
        text += stub(args.stub, stub_ports, stub_unknown, f"tb_{label}")
    args.output.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())

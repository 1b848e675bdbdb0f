#!/usr/bin/env python3
"""Write an abstract LEF view of one module of a mapped netlist, for timing it by its model."""

import argparse
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\\\S+|\w+)\s*;")
DIRECTIONS = {"input": "INPUT", "output": "OUTPUT", "inout": "INOUT"}

# Pins sit along the bottom edge, one pitch apart. Their places do not matter before floorplan.
PIN_PITCH = 0.144
PIN_SIZE = 0.072
LAYER = "M4"


class NetlistError(Exception):
    pass


def read_ports(path, module):
    ports = []
    inside = False
    for line in path.read_text().splitlines():
        match = MODULE_LINE.match(line)
        if match:
            inside = match.group(1).lstrip("\\") == module
            continue
        if not inside:
            continue
        if line.strip() == "endmodule":
            break
        match = PORT_LINE.match(line)
        if match:
            direction, msb, lsb, name = match.groups()
            name = name.lstrip("\\")
            if msb is None:
                ports.append((name, direction))
            else:
                step = 1 if int(lsb) >= int(msb) else -1
                for bit in range(int(msb), int(lsb) + step, step):
                    ports.append((f"{name}[{bit}]", direction))
    if not ports:
        raise NetlistError(f"no ports of module {module} in {path}")
    return ports


def write_lef(ports, module, clock, output):
    width = max(100.0, round(PIN_PITCH * (len(ports) + 2), 3))
    height = 100.0
    lines = [
        "VERSION 5.8 ;",
        'BUSBITCHARS "[]" ;',
        'DIVIDERCHAR "/" ;',
        f"MACRO {module}",
        "  CLASS BLOCK ;",
        "  ORIGIN 0 0 ;",
        f"  SIZE {width:.3f} BY {height:.3f} ;",
    ]
    for index, (name, direction) in enumerate(ports):
        left = PIN_PITCH * (index + 1)
        lines += [
            f"  PIN {name}",
            f"    DIRECTION {DIRECTIONS[direction]} ;",
            f"    USE {'CLOCK' if name == clock else 'SIGNAL'} ;",
            "    PORT",
            f"      LAYER {LAYER} ;",
            f"        RECT {left:.3f} 0.000 {left + PIN_SIZE:.3f} {PIN_SIZE:.3f} ;",
            "    END",
            f"  END {name}",
        ]
    lines += [f"END {module}", "", "END LIBRARY", ""]
    output.write_text("\n".join(lines))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--module", required=True)
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()
    try:
        ports = read_ports(args.netlist, args.module)
    except (NetlistError, OSError) as error:
        print(f"block_lef {args.module}: {error}", file=sys.stderr)
        return 1
    write_lef(ports, args.module, args.clock, args.output)
    print(f"block_lef {args.module}: {len(ports)} pins")
    return 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Complete a netlist whose shared units were black boxes with their mapped modules from another run."""

import argparse
import re
import sys
from pathlib import Path

MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
INSTANCE_LINE = re.compile(r"^\s+(\\\S+|\w+)\s+(\\\S+|\w+)\s*\($")
KEYWORDS = {"input", "output", "inout", "wire", "reg", "assign", "module", "endmodule", "always"}


class NetlistError(Exception):
    pass


def bare(name):
    return name[1:] if name.startswith("\\") else name


def drop_parameters(text, units):
    """Parameter values on black-box instances, which the mapped modules no longer take."""
    for unit in units:
        pattern = re.compile(r"^(\s+)" + re.escape(unit) + r" #\(\n(?:\s+\.\w+\([^()\n]*\),?\n)*"
                             r"\s+\) (\\\S+|\w+)\s+\($", re.MULTILINE)
        text = pattern.sub(lambda match: f"{match.group(1)}{unit} {match.group(2)} (", text)
    return text


def read_modules(path, units=()):
    """Module name to its lines, in file order."""
    modules = {}
    current = None
    lines = []
    for line in drop_parameters(path.read_text(), units).splitlines():
        match = MODULE_LINE.match(line)
        if match:
            if current is not None:
                raise NetlistError(f"module {current} in {path} has no endmodule")
            current = bare(match.group(1))
            lines = [line]
        elif current is not None:
            lines.append(line)
            if line.strip() == "endmodule":
                modules[current] = lines
                current = None
    if current is not None:
        raise NetlistError(f"module {current} in {path} has no endmodule")
    if not modules:
        raise NetlistError(f"no module in {path}")
    return modules


def instances(lines):
    """Cell type of every instance in a module body."""
    types = []
    for line in lines[1:]:
        match = INSTANCE_LINE.match(line)
        if match and match.group(1) not in KEYWORDS:
            types.append(bare(match.group(1)))
    return types


def subtree(modules, root):
    """The root module and every module below it."""
    order = []
    pending = [root]
    while pending:
        name = pending.pop()
        if name in order:
            continue
        order.append(name)
        pending.extend(t for t in instances(modules[name]) if t in modules)
    return order


def leaf_counts(modules, top):
    """Leaf cells and macros of the whole hierarchy below top."""
    memo = {}

    def count(name):
        if name not in memo:
            cells = macros = 0
            for cell_type in instances(modules[name]):
                if cell_type in modules:
                    sub_cells, sub_macros = count(cell_type)
                    cells += sub_cells
                    macros += sub_macros
                else:
                    cells += 1
                    macros += cell_type.startswith("fake")
            memo[name] = (cells, macros)
        return memo[name]

    return count(top)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True, help="netlist with black boxes")
    parser.add_argument("--source", type=Path, required=True, help="netlist that maps the units")
    parser.add_argument("--top", required=True)
    parser.add_argument("--unit", action="append", required=True, help="black-boxed unit")
    parser.add_argument("--output", type=Path, required=True)
    parser.add_argument("--stat", type=Path, required=True, help="cell and macro counts written here")
    args = parser.parse_args()

    try:
        modules = read_modules(args.netlist, args.unit)
        source = read_modules(args.source)
        if args.top not in modules:
            raise NetlistError(f"no module {args.top} in {args.netlist}")

        added = []
        for unit in args.unit:
            if unit in modules:
                raise NetlistError(f"{unit} is already defined in {args.netlist}")
            # Instance caching names a module after its unit and first instance path
            mapped = [name for name in source if name.split("$")[0] == unit]
            if len(mapped) != 1:
                raise NetlistError(f"{len(mapped)} modules of {unit} in {args.source}, expected one")
            for name in subtree(source, mapped[0]):
                if name in modules and name != mapped[0]:
                    raise NetlistError(f"module {name} is in both netlists")
                lines = list(source[name])
                if name == mapped[0]:
                    lines[0] = MODULE_LINE.sub(f"module {unit}(", lines[0], count=1)
                modules[unit if name == mapped[0] else name] = lines
                added.append(name)

        used = {t for name in subtree(modules, args.top) for t in instances(modules[name])}
        missing = sorted(set(args.unit) - used)
        if missing:
            raise NetlistError(f"no instance of {' '.join(missing)} below {args.top}")
        unparsed = re.compile(r"^\s+(" + "|".join(map(re.escape, args.unit)) + r")\s+#")
        if any(unparsed.match(line) for lines in modules.values() for line in lines):
            raise NetlistError("an instance of a black box keeps parameters that were not dropped")
        cells, macros = leaf_counts(modules, args.top)
    except (NetlistError, OSError) as error:
        print(f"assemble {args.top}: {error}", file=sys.stderr)
        return 1

    with args.output.open("w") as output:
        for lines in modules.values():
            output.write("\n".join(lines) + "\n")
    # Same layout as the hierarchy totals of the Yosys report, which syn/timing.tcl reads
    args.stat.write_text(f"=== design hierarchy ===\n\n   {cells} - cells\n   {macros} - fake_macros\n")
    print(f"assemble {args.top}: {len(added)} modules of {' '.join(args.unit)} taken from "
          f"{args.source.name}, {cells} cells and {macros} macros")
    return 0


if __name__ == "__main__":
    sys.exit(main())

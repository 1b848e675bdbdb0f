"""Merge Verilator coverage data files and print line, branch and toggle coverage per RTL unit."""

import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
# Code that Verilator gives line or branch points
PROCEDURAL = re.compile(r"\balways|\binitial\b|\bif\b|\bcase\b|\?")


def keys(text):
    fields = {}
    for part in text.split("\x01"):
        if "\x02" in part:
            key, value = part.split("\x02", 1)
            fields[key] = value
    return fields


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ranges(numbers):
    spans = []
    for number in sorted(numbers):
        if spans and spans[-1][1] == number - 1:
            spans[-1][1] = number
        else:
            spans.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in spans)


def percent(hit, total):
    return 100.0 * hit / total if total else None


def shown(value):
    return "-" if value is None else f"{value:.1f}%"


def wiring_only(path):
    text = re.sub(r"//.*", "", pathlib.Path(path).read_text(errors="replace"))
    return not PROCEDURAL.search(re.sub(r"/\*.*?\*/", "", text, flags=re.S))


def read_waivers(path, units):
    # Lines left out of a unit's count, each range with its reason
    waived = collections.defaultdict(set)
    if not path.exists():
        raise SystemExit(f"coverage: FAIL waiver file {path} not found")
    for line in path.read_text().split("\n"):
        if not line or line.startswith("#") or line.startswith("file\t"):
            continue
        fields = line.split("\t")
        if len(fields) < 3 or not fields[2].strip():
            raise SystemExit(f"coverage: FAIL waiver without a reason: {line!r}")
        if fields[0] not in units:
            raise SystemExit(f"coverage: FAIL waiver for a file outside the design: {line!r}")
        try:
            waived[fields[0]] |= line_set(fields[1])
        except ValueError:
            raise SystemExit(f"coverage: FAIL waiver with bad line numbers: {line!r}")
    return waived


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--expect", nargs="*", default=[],
                        help="names of the data files that the runs must have written")
    parser.add_argument("--known", nargs="*", default=[],
                        help="names of the data files of known failures, which may be missing")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--sources", nargs="+", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    units = [path for path in dict.fromkeys(args.sources) if path.endswith(".sv")]
    waived = read_waivers(pathlib.Path(args.waivers), set(units))

    data = pathlib.Path(args.data)
    files = sorted(data.glob("*.dat"))
    missing = [name for name in args.expect if not (data / f"{name}.dat").exists()]
    for name in args.known:
        if not (data / f"{name}.dat").exists():
            print(f"coverage: note: no data file {name}.dat from a known failure")
    if not files:
        print(f"coverage: FAIL no data files in {data}")
        return 1
    merged = pathlib.Path(args.merged)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)

    # Annotated sources for reading, with the counts of every instance apart
    annotated = merged.parent / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--filter-type", "line", "--annotate-all",
                    "--annotate-min", "1", "--annotate", str(annotated), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Points straight from the merged data. Verilator counts the arms of an if or case with a
    # body of their own as lines, each over the span of its body, and marks as branches the
    # arms of a conditional operator and the empty arm of an if without an else. A point counts
    # as hit when any instance of its module hit it. Per instance, a parameter can make an arm
    # unreachable (a pointer of a one-entry FIFO never wraps), which says nothing about the
    # code. A line is covered when every point over it is.
    toggle_hits = collections.defaultdict(dict)
    branch_hits = collections.defaultdict(dict)
    line_hits = collections.defaultdict(dict)
    line_spans = {}
    for line in merged.read_text(errors="replace").split("\n"):
        if not line.startswith("C "):
            continue
        match = POINT.match(line)
        if not match:
            print(f"coverage: FAIL unparsed line in {merged}: {line[:80]!r}")
            return 1
        fields = keys(match.group(1))
        name = fields.get("f", "")
        hit = int(match.group(2)) > 0
        kind = fields.get("t", "")
        page = fields.get("page", "")
        point = (fields.get("l", "0"), fields.get("n", ""), fields.get("o", ""))
        if kind == "toggle" or page.startswith("v_toggle"):
            toggle_hits[name][point] = toggle_hits[name].get(point, False) or hit
        elif kind == "branch" or page.startswith("v_branch"):
            branch_hits[name][point] = branch_hits[name].get(point, False) or hit
        elif kind == "line" or page.startswith("v_line"):
            line_hits[name][point] = line_hits[name].get(point, False) or hit
            line_spans[(name,) + point] = line_set(fields.get("S", point[0]))

    print(f"coverage: {len(files)} data files merged into {merged}")
    print(f"{'unit':<32} {'lines':>6} {'hit':>6} {'waived':>6} {'line %':>7} {'branches':>8} "
          f"{'branch %':>8} {'toggles':>8} {'toggle %':>8}  uncovered lines; uncovered branches")
    failed = [f"no data file {name}.dat in {data}" for name in missing]
    notes = []
    for unit in units:
        covered = {}
        for point, reached in line_hits.get(unit, {}).items():
            for number in line_spans[(unit,) + point]:
                covered[number] = covered.get(number, True) and reached
        total = hit = excluded = 0
        uncovered = []
        for number in sorted(covered):
            if number in waived[unit]:
                excluded += 1
                if covered[number]:
                    notes.append(f"{unit} line {number} is waived but was hit")
                continue
            total += 1
            if covered[number]:
                hit += 1
            else:
                uncovered.append(number)
        branch_total = branch_hit = 0
        branch_missed = set()
        for (number, _, _), reached in branch_hits.get(unit, {}).items():
            if int(number) in waived[unit]:
                continue
            branch_total += 1
            branch_hit += reached
            if not reached:
                branch_missed.add(int(number))
        toggle_total = len(toggle_hits.get(unit, {}))
        toggle_hit = sum(toggle_hits.get(unit, {}).values())
        line_percent = percent(hit, total)
        branch_percent = percent(branch_hit, branch_total)
        toggle_percent = percent(toggle_hit, toggle_total)
        print(f"{unit:<32} {total or '-':>6} {hit if total else '-':>6} {excluded:>6} "
              f"{shown(line_percent):>7} {branch_total or '-':>8} {shown(branch_percent):>8} "
              f"{toggle_total or '-':>8} {shown(toggle_percent):>8}  {ranges(uncovered)}"
              f"{'; ' + ranges(branch_missed) if branch_missed else ''}")

        # A package, whose functions Verilator does not instrument, and a module of wires and
        # instances have no line or branch point. Any other unit without them was never
        # simulated.
        if total == 0 and branch_total == 0:
            if not excluded and not unit.endswith("_pkg.sv") and not wiring_only(unit):
                failed.append(f"{unit} has no coverage data")
            continue
        if line_percent is not None and line_percent < args.minimum:
            failed.append(f"{unit} {line_percent:.1f}% of lines, below {args.minimum:g}%")
        if branch_percent is not None and branch_percent < args.minimum:
            failed.append(f"{unit} {branch_percent:.1f}% of branches, below {args.minimum:g}%")
    for line in notes:
        print(f"coverage: note: {line}")
    for line in failed:
        print(f"coverage: FAIL {line}")
    failed_units = {line.split()[0] for line in failed if line.startswith("rtl/")}
    print(f"coverage: {len(units) - len(failed_units)} units passed, {len(failed_units)} failed"
          f"{f', {len(missing)} data files missing' if missing else ''}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

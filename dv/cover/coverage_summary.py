"""Merge Verilator coverage data files and print line and toggle coverage per RTL unit."""

import argparse
import collections
import pathlib
import re
import shutil
import subprocess
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
ANNOTATED = re.compile(r"^([ %])(\d{6}) ")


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


def read_waivers(path):
    # Lines left out of a unit's count, each range with its reason
    waived = collections.defaultdict(set)
    if not path.exists():
        return waived
    for line in path.read_text().split("\n"):
        if not line or line.startswith("#") or line.startswith("file\t"):
            continue
        fields = line.split("\t")
        if len(fields) < 3 or not fields[2].strip():
            raise SystemExit(f"coverage: waiver without a reason: {line!r}")
        waived[fields[0]] |= line_set(fields[1])
    return waived


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--sources", nargs="+", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    args = parser.parse_args()

    files = sorted(pathlib.Path(args.data).glob("*.dat"))
    if not files:
        print(f"coverage: FAIL no data files in {args.data}")
        return 1
    merged = pathlib.Path(args.merged)
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(f) for f in files],
                   check=True)

    # Lines from the annotated sources: a line with a count below 1 is uncovered
    annotated = merged.parent / "annotated"
    shutil.rmtree(annotated, ignore_errors=True)
    subprocess.run(["verilator_coverage", "--filter-type", "line", "--annotate-all",
                    "--annotate-min", "1", "--annotate", str(annotated), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)

    # Toggle points straight from the merged data
    toggles = collections.defaultdict(lambda: [0, 0])
    for line in merged.read_text(errors="replace").split("\n"):
        match = POINT.match(line)
        if not match:
            continue
        fields = keys(match.group(1))
        if fields.get("t") == "toggle" or fields.get("page", "").startswith("v_toggle"):
            entry = toggles[fields.get("f", "")]
            entry[0] += 1
            entry[1] += int(match.group(2)) > 0

    waived = read_waivers(pathlib.Path(args.waivers))
    units = [path for path in dict.fromkeys(args.sources) if path.endswith(".sv")]
    print(f"coverage: {len(files)} data files merged into {merged}")
    print(f"{'unit':<28} {'lines':>6} {'hit':>6} {'excl':>5} {'line %':>7} "
          f"{'toggles':>8} {'toggle %':>8}  uncovered lines")
    failed = []
    for unit in units:
        source = annotated / unit
        if not source.exists():
            source = annotated / pathlib.Path(unit).name
        total = hit = excluded = 0
        uncovered = []
        if source.exists():
            # The annotated copy begins with a title line of its own
            lines = source.read_text(errors="replace").split("\n")[1:]
            for number, text in enumerate(lines, 1):
                match = ANNOTATED.match(text)
                if not match:
                    continue
                if number in waived[unit]:
                    excluded += 1
                    continue
                total += 1
                if match.group(1) == "%":
                    uncovered.append(number)
                else:
                    hit += 1
        toggle_total, toggle_hit = toggles.get(unit, [0, 0])
        if total == 0:
            # A unit with no line point is wiring, or a package. One with no point at all was
            # never simulated, unless it is a package.
            print(f"{unit:<28} {'-':>6} {'-':>6} {excluded:>5} {'-':>7} {toggle_total:>8} "
                  f"{(100.0 * toggle_hit / toggle_total if toggle_total else 0):>7.1f}%")
            if toggle_total == 0 and not unit.endswith("_pkg.sv"):
                failed.append(f"{unit} has no coverage data")
            continue
        percent = 100.0 * hit / total
        toggle_percent = 100.0 * toggle_hit / toggle_total if toggle_total else 0.0
        ranges = []
        for number in uncovered:
            if ranges and ranges[-1][1] == number - 1:
                ranges[-1][1] = number
            else:
                ranges.append([number, number])
        listed = ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)
        print(f"{unit:<28} {total:>6} {hit:>6} {excluded:>5} {percent:>6.1f}% {toggle_total:>8} "
              f"{toggle_percent:>7.1f}%  {listed}")
        if percent < args.minimum:
            failed.append(f"{unit} {percent:.1f}% of lines, below {args.minimum:g}%")
    for line in failed:
        print(f"coverage: FAIL {line}")
    print(f"coverage: {len(units) - len(failed)} units passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

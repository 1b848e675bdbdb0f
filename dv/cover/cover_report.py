"""Sum the COVER lines of the top-level test logs and check the required cover points."""

import argparse
import collections
import fnmatch
import pathlib
import re
import sys

COVER = re.compile(r"^COVER (\S+) (\d+)$")


def read_points(path):
    points = []
    for line in pathlib.Path(path).read_text().split("\n"):
        if not line or line.startswith("#") or line.startswith("point\t"):
            continue
        fields = line.split("\t")
        if len(fields) < 2:
            raise SystemExit(f"cover: bad line in {path}: {line!r}")
        points.append((fields[0], fields[1].split(), fields[2] if len(fields) > 2 else ""))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--logs", nargs="+", required=True, help="log folders of the test lists")
    parser.add_argument("--tests", required=True, help="the tests of the lists being run")
    parser.add_argument("--points", required=True)
    args = parser.parse_args()

    # A test ran in this run when its status file exists; its log must then hold COVER lines
    totals = collections.Counter()
    hit_by = collections.defaultdict(set)
    ran = set()
    broken = []
    for name in args.tests.split():
        for folder in args.logs:
            log = pathlib.Path(folder) / f"{name}.log"
            if not (pathlib.Path(folder) / f"{name}.status").exists() or not log.exists():
                continue
            ran.add(name)
            lines = [COVER.match(line) for line in log.read_text(errors="replace").split("\n")]
            lines = [match for match in lines if match]
            passed = re.search(rf"^PASS {re.escape(name)} ", log.read_text(errors="replace"), re.M)
            if not lines and passed:
                broken.append(name)
            for match in lines:
                totals[match.group(1)] += int(match.group(2))
                if int(match.group(2)):
                    hit_by[match.group(1)].add(name)

    names = sorted(totals)
    width = max([len(name) for name in names] + [10])
    print(f"cover: {len(ran)} tests ran, {len(names)} cover points")
    for name in names:
        tests = ", ".join(sorted(hit_by[name])[:4]) + (" ..." if len(hit_by[name]) > 4 else "")
        print(f"COVERED {name:<{width}} {totals[name]:>12}  {tests}")

    failed = []
    missing = []
    known = []
    for pattern, tests, note in read_points(args.points):
        # "any:" asks for a hit in at least one of the bins the pattern matches
        anyof = pattern.startswith("any:")
        pattern = pattern[4:] if anyof else pattern
        bins = [name for name in names if fnmatch.fnmatchcase(name, pattern)]
        if not bins and "*" not in pattern and "?" not in pattern:
            bins = [pattern]
        if anyof:
            bins = [pattern] if not any(totals[name] for name in bins) else []
        for name in bins:
            if totals[name]:
                continue
            absent = [test for test in tests if test not in ran]
            line = f"{name}: no hit; should be reached by {' '.join(tests)}"
            if note:
                line += f" ({note})"
            if absent:
                missing.append(line + f"; not run: {' '.join(absent)}")
            elif note.startswith("known:"):
                known.append(line)
            else:
                failed.append(line)
    for line in missing:
        print(f"cover: unhit, not every test for it ran: {line}")
    for line in known:
        print(f"cover: known unhit: {line}")
    for line in failed:
        print(f"cover: FAIL {line}")
    for name in broken:
        print(f"cover: FAIL {name} passed but printed no COVER line")
    print(f"cover: {len(failed) + len(broken)} required points failed, {len(known)} known unhit, "
          f"{len(missing)} unhit with a test outside the lists run")
    return 1 if failed or broken else 0


if __name__ == "__main__":
    sys.exit(main())

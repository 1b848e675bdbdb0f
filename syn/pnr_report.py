#!/usr/bin/env python3
"""Sum up the final reports of one layout from the OpenROAD flow."""

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    value = metrics[key]
    if not isinstance(value, (int, float)) or isinstance(value, bool):
        raise ReportError(f"{key} in {path} is not a number: {value!r}")
    return value


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}") from error


CORNER_LINE = re.compile(
    r"^(setup|hold) (\w+) worst slack (-?[\d.]+) ps, total negative slack (-?[\d.]+) ps, "
    r"failing endpoints (\d+)$")


ROUTING_LINE = re.compile(r"^routing (\d+) of (\d+) nets unrouted$")


def read_corners(path, corners):
    slacks = {}
    unrouted = None
    for line in read_text(path).splitlines():
        routing = ROUTING_LINE.match(line.strip())
        if routing:
            unrouted = int(routing.group(1)), int(routing.group(2))
            continue
        match = CORNER_LINE.match(line.strip())
        if not match:
            raise ReportError(f"cannot parse line of {path}: {line!r}")
        check, corner, worst, total, count = match.groups()
        worst, total, count = float(worst), float(total), int(count)
        # The worst slack is printed to 0.1 ps, so a failing endpoint can show as -0.0
        if (count > 0 and worst > 0) or (count == 0 and worst < 0):
            raise ReportError(f"worst {check} slack {worst} ps at {corner} does not agree with "
                              f"{count} failing endpoints in {path}")
        slacks[check, corner] = (worst, total, count)
    for corner in corners:
        for check in ("setup", "hold"):
            if (check, corner) not in slacks:
                raise ReportError(f"no {check} slack at {corner} in {path}")
    if unrouted is None or unrouted[1] == 0:
        raise ReportError(f"no count of routed nets in {path}")
    return slacks, unrouted


# A violation in the router's report starts with its type, followed by its layer and box
def count_drc(path):
    text = read_text(path)
    count = len(re.findall(r"^\s*violation type:", text, re.MULTILINE))
    if count == 0 and text.strip():
        raise ReportError(f"cannot parse {path}")
    return count


def summarize(work, platform, design, variant):
    logs = work / "logs" / platform / design / variant
    reports = work / "reports" / platform / design / variant

    final_json = logs / "6_report.json"
    final = read_metrics(final_json)
    route_json = logs / "5_2_route.json"
    route = read_metrics(route_json)
    slacks, (unrouted, nets) = read_corners(reports / "6_corners.rpt", ("WC", "BC"))
    drc = count_drc(reports / "5_route_drc.rpt")
    drc_metric = metric(route, route_json, "detailedroute__route__drc_errors")
    if drc != drc_metric:
        raise ReportError(f"router report lists {drc} violations, its metrics {drc_metric}")

    die = metric(final, final_json, "finish__design__die__area")
    core = metric(final, final_json, "finish__design__core__area")
    utilization = metric(final, final_json, "finish__design__instance__utilization")
    cells = metric(final, final_json, "finish__design__instance__count__stdcell")
    macros = metric(final, final_json, "finish__design__instance__count__macros")

    rows = [
        ("Die area", f"{die:,.1f} um^2"),
        ("Core area", f"{core:,.1f} um^2"),
        ("Utilization", f"{100 * utilization:.1f}%"),
        ("Standard cells", f"{cells:,}"),
        ("Macros", f"{macros:,}"),
    ]
    for check, corner in (("setup", "WC"), ("hold", "BC"), ("setup", "BC"), ("hold", "WC")):
        worst, total, count = slacks[check, corner]
        rows.append((f"{check.capitalize()} WNS at {corner}", f"{worst:+.1f} ps"))
        if (check, corner) == ("setup", "WC"):
            rows.append(("Setup TNS at WC", f"{total:.1f} ps ({count} endpoints)"))
    rows.append(("Routing DRC violations", f"{drc}"))
    rows.append(("Unrouted nets", f"{unrouted} of {nets:,}"))

    print(f"pnr {design}:")
    for name, value in rows:
        print(f"  {name:<24} {value}")

    misses = [f"{check} at {corner}" for (check, corner), (worst, _, count) in sorted(slacks.items())
              if worst < 0 or count > 0]
    if drc:
        misses.append("routing DRC")
    if unrouted:
        misses.append("unrouted nets")
    return misses


def main():
    if len(sys.argv) != 5:
        print("usage: pnr_report.py WORK_HOME PLATFORM DESIGN VARIANT", file=sys.stderr)
        return 2
    work, platform, design, variant = sys.argv[1:]
    try:
        misses = summarize(Path(work), platform, design, variant)
    except ReportError as error:
        print(f"pnr {design}: {error}", file=sys.stderr)
        return 1
    if misses:
        print(f"pnr {design}: FAIL ({', '.join(misses)})")
        return 1
    print(f"pnr {design}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())

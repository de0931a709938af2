#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^slack (\w+) (setup|hold) (-?\d+(?:\.\d+)?)$")
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")


class Miss(Exception):
    pass


def metric(path, key):
    try:
        data = json.loads(path.read_text())
    except (OSError, ValueError) as err:
        raise Miss(f"{path}: {err}")
    if key not in data:
        raise Miss(f"{path}: no {key}")
    return data[key]


def corners(path):
    try:
        lines = path.read_text().splitlines()
    except OSError as err:
        raise Miss(str(err))
    slack = {}
    unrouted = None
    for line in lines:
        match = SLACK_LINE.match(line)
        if match:
            slack[(match[1], match[2])] = float(match[3])
            continue
        match = UNROUTED_LINE.match(line)
        if match:
            unrouted = int(match[1])
            continue
        raise Miss(f"{path}: cannot read '{line}'")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Miss(f"{path}: no {check} slack at {corner}")
    if unrouted is None:
        raise Miss(f"{path}: no unrouted count")
    return slack, unrouted


def check_unit(work, unit):
    logs = work / "logs/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    cells = int(metric(logs / "6_report.json", "finish__design__instance__count"))
    for kind in ("fill_cell", "tap_cell"):
        cells -= int(metric(logs / "6_report.json", f"finish__design__instance__count__class:{kind}"))
    area = float(metric(logs / "6_report.json", "finish__design__instance__area"))
    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    slack, unrouted = corners(reports / "6_corners.rpt")
    try:
        equal = int((work / unit / "eq/exit_code").read_text().strip())
    except (OSError, ValueError) as err:
        raise Miss(f"equivalence: {err}")
    figures = [str(cells), f"{area:.0f}"]
    figures += [f"{slack[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
    figures += [str(drc), str(unrouted), "equal" if equal == 0 else f"exit {equal}"]
    misses = [f"{check} slack {slack[(corner, check)]} ps at {corner}"
              for corner in CORNERS for check in CHECKS if slack[(corner, check)] < 0]
    if drc:
        misses.append(f"{drc} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if equal:
        misses.append(f"equivalence exit {equal}")
    return figures, misses


def main():
    work = Path(sys.argv[1])
    units = sys.argv[2:]
    if not units:
        print("usage: pnr_check.py BUILD_PNR UNIT..", file=sys.stderr)
        return 2
    print("| Unit | Cells | Area (um2) | WC setup (ps) | WC hold (ps) | BC setup (ps) | BC hold (ps) "
          "| DRC | Unrouted | Equivalence | Result |")
    print("|---|---|---|---|---|---|---|---|---|---|---|")
    failed = 0
    for unit in units:
        try:
            figures, misses = check_unit(work, unit)
        except Miss as err:
            figures, misses = ["-"] * 9, [f"not checked: {err}"]
        result = "pass" if not misses else "FAIL: " + ", ".join(misses)
        failed += bool(misses)
        print(f"| {unit} | " + " | ".join(figures) + f" | {result} |")
    print(f"{len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
SLACK_LINE = re.compile(r"^slack (\w+) (setup|hold) (-?\d+(?:\.\d+)?)$")
UNROUTED_LINE = re.compile(r"^unrouted (\d+)$")
LATENCY_LINE = re.compile(r"^latency (\w+) (-?\d+(?:\.\d+)?) (-?\d+(?:\.\d+)?)$")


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
    latency = {}
    unrouted = None
    for line in lines:
        match = LATENCY_LINE.match(line)
        if match:
            latency[match[1]] = (float(match[2]), float(match[3]))
            continue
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
        if corner not in latency:
            raise Miss(f"{path}: no port clock latency at {corner}")
        for check in CHECKS:
            if (corner, check) not in slack:
                raise Miss(f"{path}: no {check} slack at {corner}")
    if unrouted is None:
        raise Miss(f"{path}: no unrouted count")
    return slack, unrouted


def check_unit(work, unit):
    logs = work / "logs/asap7" / unit / "base"
    reports = work / "reports/asap7" / unit / "base"
    figures = []
    misses = []

    def figure(read, text):
        try:
            value = read()
        except Miss as err:
            figures.append("-")
            misses.append(f"not read: {err}")
            return None
        figures.append(text(value))
        return value

    def cells():
        count = int(metric(logs / "6_report.json", "finish__design__instance__count"))
        for kind in ("fill_cell", "tap_cell"):
            count -= int(metric(logs / "6_report.json", f"finish__design__instance__count__class:{kind}"))
        return count

    def equal():
        try:
            return int((work / unit / "eq/exit_code").read_text().strip())
        except (OSError, ValueError) as err:
            raise Miss(f"equivalence: {err}")

    figure(cells, str)
    figure(lambda: float(metric(logs / "6_report.json", "finish__design__instance__area")), lambda v: f"{v:.0f}")
    timing = figure(lambda: corners(reports / "6_corners.rpt"), lambda v: "")
    figures.pop()
    if timing:
        slack, unrouted = timing
        figures += [f"{slack[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
        misses += [f"{check} slack {slack[(corner, check)]} ps at {corner}"
                   for corner in CORNERS for check in CHECKS if slack[(corner, check)] < 0]
    else:
        unrouted = None
        figures += ["-"] * len(CORNERS) * len(CHECKS)
    drc = figure(lambda: int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")), str)
    if drc:
        misses.append(f"{drc} DRC violations")
    figures.append("-" if unrouted is None else str(unrouted))
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    code = figure(equal, lambda v: "equal" if v == 0 else f"exit {v}")
    if code:
        misses.append(f"equivalence exit {code}")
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
        figures, misses = check_unit(work, unit)
        result = "pass" if not misses else "FAIL: " + ", ".join(misses)
        failed += bool(misses)
        print(f"| {unit} | " + " | ".join(figures) + f" | {result} |")
    print(f"{len(units) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

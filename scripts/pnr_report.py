#!/usr/bin/env python3

import re
import sys
from pathlib import Path

SIGNOFF_LINE = re.compile(
    r"^(?:slack (WC|BC) (max|min) (-?\d+(?:\.\d+)?|none)"
    r"|(recovery|removal) (WC|BC) (-?\d+(?:\.\d+)?|none)"
    r"|(cells|macros|unrouted|reset_ports) (\d+)"
    r"|(cell_area|macro_area) (\d+(?:\.\d+)?))$"
)
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)\.$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = SIGNOFF_LINE.match(line.strip())
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        (corner, delay, slack, reset_check, reset_corner, reset_slack, count_key, count, area_key,
         area) = match.groups()
        if corner:
            key, value = f"slack {corner} {delay}", None if slack == "none" else float(slack)
        elif reset_check:
            key = f"{reset_check} {reset_corner}"
            value = None if reset_slack == "none" else float(reset_slack)
        elif count_key:
            key, value = count_key, int(count)
        else:
            key, value = area_key, float(area)
        if key in figures:
            raise ReportError(f"{path}:{number}: second '{key}' line")
        figures[key] = value
    return figures


def read_route_violations(log_path, drc_path):
    if not log_path.is_file():
        raise ReportError(f"missing log {log_path}")
    counts = []
    for line in log_path.read_text(errors="replace").splitlines():
        if "Number of violations" in line:
            match = ROUTE_VIOLATIONS.search(line.strip())
            if not match:
                raise ReportError(f"{log_path}: cannot parse '{line.strip()}'")
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{log_path}: no violation count from the detailed router")

    # the final marker file, where written, must agree with the router's last count
    if drc_path.is_file():
        markers = sum(1 for line in drc_path.read_text().splitlines()
                      if line.startswith("violation type:"))
        if markers != counts[-1]:
            raise ReportError(f"{drc_path} lists {markers} violations, the router log {counts[-1]}")
    return counts[-1]


def main():
    if len(sys.argv) != 3:
        print("usage: pnr_report.py <work folder> <design>", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    design = sys.argv[2]
    reports = work / "reports" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"

    try:
        figures = read_signoff(reports / "6_signoff.rpt")
        violations = read_route_violations(logs / "5_2_route.log", reports / "5_route_drc.rpt")
        required = ["slack WC max", "slack BC min", "slack BC max", "slack WC min",
                    "recovery WC", "recovery BC", "removal WC", "removal BC", "reset_ports",
                    "cells", "cell_area", "macros", "macro_area", "unrouted"]
        missing = [key for key in required if key not in figures]
        if missing:
            raise ReportError(f"6_signoff.rpt has no {', '.join(missing)}")
    except ReportError as error:
        print(f"pnr {design}: FAIL ({error})")
        return 1

    def slack_row(name, key):
        slack = figures[key]
        figure = "no path" if slack is None else f"{slack:+.2f}"
        return (name, figure, slack is not None and slack >= 0)

    # recovery and removal may have no path only in a design without a reset port
    def reset_row(name, key):
        if figures[key] is None and figures["reset_ports"] == 0:
            return (name, "no reset port", True)
        return slack_row(name, key)

    area = figures["cell_area"] + figures["macro_area"]
    rows = [
        ("unrouted nets", str(figures["unrouted"]), figures["unrouted"] == 0),
        ("router DRC violations", str(violations), violations == 0),
        slack_row("setup WNS at WC (ps)", "slack WC max"),
        slack_row("hold WNS at BC (ps)", "slack BC min"),
        slack_row("setup WNS at BC (ps)", "slack BC max"),
        slack_row("hold WNS at WC (ps)", "slack WC min"),
        reset_row("recovery WNS at WC (ps)", "recovery WC"),
        reset_row("recovery WNS at BC (ps)", "recovery BC"),
        reset_row("removal WNS at WC (ps)", "removal WC"),
        reset_row("removal WNS at BC (ps)", "removal BC"),
        ("standard cells", f"{figures['cells']} (+{figures['macros']} macros)",
         figures["cells"] > 0),
        ("area (um^2)", f"{area:.1f} (macros {figures['macro_area']:.1f})", area > 0),
    ]

    print(f"pnr {design}")
    for name, figure, passed in rows:
        print(f"  {name:<24} {figure:<28} {'pass' if passed else 'FAIL'}")
    passed = all(row[2] for row in rows)
    print(f"pnr {design}: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Tables the layouts of make pnr from the flow's reports, by unit and corner."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
ENDPOINT = re.compile(r"^(\S+) \(([^)]*)\)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+)\s+(-?\d+\.\d+) \((MET|VIOLATED)\)$")
SKIPPED = (
    re.compile(r"^$"),
    re.compile(r"^(max|min)_delay/(setup|hold) group \S+$"),
    re.compile(r"^\s+Required\s+Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)


class ReportError(Exception):
    pass


def read_sections(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    sections = {}
    title = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("== "):
            title = line[3:].strip()
            if title in sections:
                raise ReportError(f"{path}:{number}: section '{title}' twice")
            sections[title] = []
        elif title is None:
            raise ReportError(f"{path}:{number}: text before the first section")
        else:
            sections[title].append((number, line))
    if "end" not in sections:
        raise ReportError(f"{path} ends early (no end section)")
    return sections


def slacks(path, sections, title, allow_empty):
    if title not in sections:
        raise ReportError(f"{path}: section '{title}' is missing")
    values = []
    empty = False
    for number, line in sections[title]:
        match = ENDPOINT.match(line)
        if match:
            values.append(float(match.group(5)))
        elif line.strip() == "No paths found.":
            empty = True
        elif not any(pattern.match(line) for pattern in SKIPPED):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if not values and not (allow_empty and empty):
        raise ReportError(f"{path}: section '{title}' has no endpoint")
    return values


def routing(path, sections):
    if "routing" not in sections:
        raise ReportError(f"{path}: section 'routing' is missing")
    figures = {}
    for number, line in sections["routing"]:
        match = re.match(r"^(nets|unrouted) (\d+)$", line)
        if match:
            figures[match.group(1)] = int(match.group(2))
        elif not line.startswith("unrouted net "):
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    if set(figures) != {"nets", "unrouted"}:
        raise ReportError(f"{path}: the routing section lacks a count")
    return figures["unrouted"]


def clock_period(path, sections):
    if "clock" not in sections:
        raise ReportError(f"{path}: section 'clock' is missing")
    periods = {}
    for number, line in sections["clock"]:
        match = re.match(r"^clock (\S+) period (\d+\.\d+)$", line)
        if not match:
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
        periods[match.group(1)] = float(match.group(2))
    if set(periods) != {"clk"}:
        raise ReportError(f"{path}: clocks {sorted(periods)}, not clk alone")
    return periods["clk"]


def metric(path, name):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    if name not in metrics:
        raise ReportError(f"{path}: no {name}")
    return metrics[name]


def unit_rows(build, unit, period):
    base = build / unit / "flow"
    reports = base / "reports" / PLATFORM / unit / "base"
    logs = base / "logs" / PLATFORM / unit / "base"
    checks = reports / "6_checks.rpt"
    sections = read_sections(checks)

    timed = clock_period(checks, sections)
    if abs(timed - period) > 0.00005:
        raise ReportError(f"{checks}: timed at a period of {timed} ns, not {period} ns")
    unrouted = routing(checks, sections)
    drc = int(metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    if not (reports / "5_route_drc.rpt").is_file():
        raise ReportError(f"{reports / '5_route_drc.rpt'} is missing")
    finish = logs / "6_report.json"
    cells = int(metric(finish, "finish__design__instance__count__stdcell"))
    macros = int(metric(finish, "finish__design__instance__count__macros"))
    area = float(metric(finish, "finish__design__instance__area__stdcell")) + float(
        metric(finish, "finish__design__instance__area__macros"))

    status = build / unit / "status"
    if not status.is_file():
        raise ReportError(f"{status} is missing")
    equivalence = status.read_text().split("\n", 1)[0].strip()
    if equivalence not in ("passed", "failed"):
        raise ReportError(f"{status}: cannot read '{equivalence}'")

    rows = []
    for corner in CORNERS:
        row = {"unit": unit, "corner": corner, "unrouted": unrouted, "drc": drc,
               "cells": cells, "macros": macros, "area": area, "equivalence": equivalence}
        for check in ("setup", "hold"):
            worst = slacks(checks, sections, f"corner {corner} {check} worst", False)
            failing = slacks(checks, sections, f"corner {corner} {check} failing", True)
            row[f"{check}_wns"] = min(worst)
            row[f"{check}_tns"] = sum(value for value in failing if value < 0)
            row[f"{check}_failing"] = sum(1 for value in failing if value < 0)
        row["passed"] = (unrouted == 0 and drc == 0 and row["setup_wns"] >= 0
                         and row["hold_wns"] >= 0 and equivalence == "passed")
        rows.append(row)
    return rows


COLUMNS = (
    ("Unit", lambda r: r["unit"]),
    ("Corner", lambda r: r["corner"]),
    ("Unrouted", lambda r: str(r["unrouted"])),
    ("DRC", lambda r: str(r["drc"])),
    ("Setup WNS", lambda r: f"{r['setup_wns']:.3f}"),
    ("Setup TNS", lambda r: f"{r['setup_tns']:.3f}"),
    ("Hold WNS", lambda r: f"{r['hold_wns']:.3f}"),
    ("Hold TNS", lambda r: f"{r['hold_tns']:.3f}"),
    ("Cells", lambda r: f"{r['cells']:,}"),
    ("Macros", lambda r: str(r["macros"])),
    ("Area", lambda r: f"{r['area']:,.0f}"),
    ("Equivalence", lambda r: r["equivalence"]),
    ("Result", lambda r: "PASS" if r["passed"] else "FAIL"),
)


def table(rows):
    cells = [[name for name, _ in COLUMNS]] + [[value(row) for _, value in COLUMNS] for row in rows]
    widths = [max(len(line[i]) for line in cells) for i in range(len(COLUMNS))]
    rule = " ".join("=" * width for width in widths)
    lines = [rule, " ".join(text.ljust(width) for text, width in zip(cells[0], widths)).rstrip(), rule]
    lines += [" ".join(text.ljust(width) for text, width in zip(line, widths)).rstrip() for line in cells[1:]]
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--period", type=float, required=True, help="the stated clock period in ns")
    parser.add_argument("build", type=Path, help="folder of the layouts, one subfolder a unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in args.units:
        try:
            rows += unit_rows(args.build, unit, args.period)
        except ReportError as error:
            errors.append(f"{unit}: {error}")
    if rows:
        print(table(rows))
    for error in errors:
        print(f"pnr report: {error}", file=sys.stderr)
    if errors:
        return 2
    return 0 if all(row["passed"] for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())

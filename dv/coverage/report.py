#!/usr/bin/env python3
"""Merge the coverage of the Verilator runs and report it per RTL unit.

Each RUN argument is a path without extension: RUN.rc is the run's result
(0 passed) and RUN.dat its coverage. A run that failed, or left no coverage,
fails the report unless it is a known failure. Line and branch figures are
given per folder of rtl/. Every cover point declared in the --points file is
listed with its hits, summed over the Verilator data and the "cover point"
lines of the simulator logs in --logs. A point that nothing hits fails the
report unless it is a known miss, or a point that a run of make long must hit
itself (--long), which that run checks.
"""

import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
BRANCH_KINDS = ("if", "else", "elsif", "case")


def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def read_points(path):
    points = []
    with open(path, errors="replace") as handle:
        for line in handle:
            if not line.startswith("C '"):
                continue
            end = line.rindex("'")
            fields = parse_point(line[3:end])
            fields["count"] = int(line[end + 1:].strip())
            points.append(fields)
    return points


def point_kind(fields):
    page = fields.get("page", "")
    kind = fields.get("t", "") or page.split("/")[0].replace("v_", "")
    if kind in ("line", "block"):
        return "line"
    if kind in ("branch", "user"):
        return kind
    if kind.startswith("covergroup") or page.startswith("v_user"):
        return "user"
    return "other"


def point_lines(fields):
    lines = set()
    spans = fields.get("S", "")
    for span in filter(None, spans.split(",")):
        if "-" in span:
            low, high = span.split("-", 1)
            lines.update(range(int(low), int(high) + 1))
        else:
            lines.add(int(span))
    if not lines and fields.get("l"):
        lines.add(int(fields["l"]))
    return lines


def synthesis_off_lines(path):
    """Lines between `ifndef SYNTHESIS and its `endif, both included."""
    lines = set()
    depth = 0
    start = None
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            word = text.strip().split()
            if not word:
                continue
            if word[0] in ("`ifdef", "`ifndef"):
                if start is None and word[0] == "`ifndef" and word[1:2] == ["SYNTHESIS"]:
                    start = number
                    depth = 0
                elif start is not None:
                    depth += 1
            elif word[0] == "`endif" and start is not None:
                if depth == 0:
                    lines.update(range(start, number + 1))
                    start = None
                else:
                    depth -= 1
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            parts = text.split(None, 1)
            if len(parts) < 2:
                sys.exit(f"coverage: {path}:{number}: an exclusion needs a reason")
            where, reason = parts
            pattern, _, span = where.partition(":")
            rules.append({"pattern": pattern, "span": span, "reason": reason, "count": 0})
    return rules


def excluded(rules, path, lines, cache={}):
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["pattern"]):
            continue
        span = rule["span"]
        if span == "synthesis-off":
            if path not in cache:
                cache[path] = synthesis_off_lines(path)
            hit = bool(lines) and lines <= cache[path]
        elif span:
            low, _, high = span.partition("-")
            hit = any(int(low) <= n <= int(high or low) for n in lines)
        else:
            hit = True
        if hit:
            rule["count"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known-miss", default="")
    parser.add_argument("--long", default="", help="points that a run of make long must hit")
    parser.add_argument("--known-fail", default="")
    parser.add_argument("--points", required=True)
    parser.add_argument("--logs", default="")
    parser.add_argument("runs", nargs="+")
    args = parser.parse_args()

    root = os.getcwd()
    known_miss = set(args.known_miss.split())
    long_points = set(args.long.split())
    known_fail = set(args.known_fail.split())
    errors = []

    # runs and their data
    data = []
    for run in args.runs:
        name = os.path.basename(run)
        try:
            with open(run + ".rc") as handle:
                rc = handle.read().strip()
        except OSError:
            rc = "none"
        if rc != "0" and name not in known_fail:
            errors.append(f"{name}: run failed (rc {rc}), see {run}.log")
        if os.path.isfile(run + ".dat"):
            data.append(run + ".dat")
        elif name not in known_fail:
            errors.append(f"{name}: no coverage data {run}.dat")
    if not data:
        errors.append("no coverage data at all")
        for error in errors:
            print(f"coverage: {error}")
        return 1

    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + data, check=True)
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotated"),
                    "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

    rules = read_exclusions(args.exclusions)
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    covers = defaultdict(int)
    for fields in read_points(merged):
        path = os.path.relpath(os.path.realpath(fields.get("f", "")), root)
        kind = point_kind(fields)
        if kind == "user":
            if path.startswith("dv/"):
                covers[fields.get("o") or fields.get("h", "?")] += fields["count"]
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        lines = point_lines(fields)
        if excluded(rules, path, lines):
            continue
        unit = path.split("/")[1]

        # a line is hit when any block or branch arm that holds it ran, in any instance
        for number in lines:
            key = (unit, path, number)
            line_hits[key] = max(line_hits[key], fields["count"])

        # a branch arm is counted once over all instances
        if kind == "branch":
            key = (unit, path, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
            branch_hits[key] += fields["count"]

    lines_by_unit = defaultdict(lambda: [0, 0])
    line_misses = defaultdict(list)
    for (unit, path, number), count in sorted(line_hits.items()):
        lines_by_unit[unit][1] += 1
        if count > 0:
            lines_by_unit[unit][0] += 1
        else:
            line_misses[unit].append(f"{path}:{number}")

    branch = defaultdict(lambda: [0, 0])
    branch_misses = defaultdict(list)
    for (unit, path, number, _, comment), count in sorted(branch_hits.items()):
        branch[unit][1] += 1
        if count > 0:
            branch[unit][0] += 1
        else:
            branch_misses[unit].append(f"{path}:{number} {comment}")

    def percent(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 0.0

    # misses, for the annotated sources in OUT/annotated
    with open(os.path.join(args.out, "misses.txt"), "w") as handle:
        for unit in sorted(set(line_misses) | set(branch_misses)):
            for item in line_misses[unit]:
                handle.write(f"line   {item}\n")
            for item in branch_misses[unit]:
                handle.write(f"branch {item}\n")

    # table
    units = sorted(set(lines_by_unit) | set(branch))
    total_lines = [sum(lines_by_unit[u][i] for u in units) for i in (0, 1)]
    total_branch = [sum(branch[u][i] for u in units) for i in (0, 1)]
    print(f"coverage of rtl/ from {len(data)} runs (target {TARGET:.0f} % of lines and of branches)")
    print(f"{'unit':<10} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    for unit in units + ["all"]:
        lines = total_lines if unit == "all" else lines_by_unit[unit]
        branches = total_branch if unit == "all" else branch[unit]
        flag = "" if percent(lines) >= TARGET and percent(branches) >= TARGET else "  below target"
        if flag:
            errors.append(f"{unit} below the target of {TARGET:.0f} % of lines and of branches")
        print(f"{unit:<10} {lines[0]:>7}/{lines[1]:<7} {percent(lines):6.1f} "
              f"{branches[0]:>7}/{branches[1]:<7} {percent(branches):6.1f}{flag}")
    print(f"uncovered lines and branches: {os.path.join(args.out, 'misses.txt')}")

    # exclusions
    print("exclusions (dv/coverage/exclusions.txt):")
    for rule in rules:
        where = rule["pattern"] + (":" + rule["span"] if rule["span"] else "")
        print(f"  {where}: {rule['count']} points, {rule['reason']}")

    # cover points, declared in the cover module, hit in the coverage data or in
    # the hits that the simulator runs print
    with open(args.points) as handle:
        declared = re.findall(r"^\s*(c_\w+)\s*:", handle.read(), re.M)
    if not declared:
        errors.append(f"no cover points declared in {args.points}")
    logs = 0
    if args.logs and os.path.isdir(args.logs):
        for name in sorted(os.listdir(args.logs)):
            if not name.endswith(".log"):
                continue
            with open(os.path.join(args.logs, name), errors="replace") as handle:
                found = False
                for line in handle:
                    match = re.match(r"cover point (c_\w+) hits (\d+)\s*$", line)
                    if match:
                        covers[match.group(1)] += int(match.group(2))
                        found = True
                logs += found
    print(f"cover points of the test plan (Verilator runs and {logs} simulator logs in {args.logs or '-'}):")
    for label in sorted(set(covers) - set(declared)):
        errors.append(f"cover point {label} in the data is not declared in {args.points}")
    for label in declared:
        covers.setdefault(label, 0)
    for label in declared:
        hits = covers[label]
        if hits > 0:
            state = "FIXED (a known miss that was hit)" if label in known_miss else "hit"
        elif label in known_miss:
            state = "KNOWN miss"
        elif label in long_points:
            state = "hit in make long, which fails on a miss"
        else:
            state = "MISSED"
            errors.append(f"cover point {label} not hit")
        print(f"  {label:<40} {hits:>10}  {state}")
    for label in sorted(known_miss - set(declared)):
        errors.append(f"known miss {label} is no cover point")
    for label in sorted(long_points - set(declared)):
        errors.append(f"point {label} required of make long is no cover point")

    for error in errors:
        print(f"coverage: {error}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())

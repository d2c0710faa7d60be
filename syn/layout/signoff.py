#!/usr/bin/env python3
"""Tables the KLayout DRC and LVS runs of the routed units."""

import argparse
import re
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter
from pathlib import Path

LVS_MATCH = "Congratulations! Netlists match."
LVS_MISMATCH = "ERROR : Netlists don't match"


class ReportError(Exception):
    pass


def drc_counts(folder):
    databases = sorted(folder.glob("*.lyrdb"))
    if not databases:
        raise ReportError(f"{folder}: no DRC result database")
    counts = Counter()
    for database in databases:
        try:
            root = ElementTree.parse(database).getroot()
        except ElementTree.ParseError as error:
            raise ReportError(f"{database}: {error}") from error
        items = root.find("items")
        if root.tag != "report-database" or items is None or root.find("categories") is None:
            raise ReportError(f"{database}: not a result database with categories and items")
        for item in items.iter("item"):
            category = item.findtext("category")
            if not category:
                raise ReportError(f"{database}: an item without a category")
            counts[category.strip().strip("'")] += 1
    return counts


def exit_code(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    text = path.read_text().strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: cannot read '{text}'")
    return int(text)


def lvs_result(folder):
    logs = sorted(folder.glob("*.log"))
    matched = [log for log in logs if LVS_MATCH in log.read_text(errors="replace")]
    differing = [log for log in logs if LVS_MISMATCH in log.read_text(errors="replace")]
    if matched and differing:
        raise ReportError(f"{folder}: the LVS logs say both match and mismatch")
    if matched:
        return "match"
    if differing:
        return "mismatch"
    raise ReportError(f"{folder}: no LVS log gives a result")


def unit_row(build, unit):
    signoff = build / unit / "signoff"
    if not signoff.is_dir():
        raise ReportError(f"{signoff} is missing")
    counts = drc_counts(signoff / "drc")
    drc_rc = exit_code(signoff / "drc" / "rc")
    if drc_rc not in (0, 1) or (drc_rc == 0) != (sum(counts.values()) == 0):
        raise ReportError(f"DRC exit {drc_rc} does not fit its {sum(counts.values())} violations")
    density = drc_counts(signoff / "density")
    density_rc = exit_code(signoff / "density" / "rc")
    if density_rc not in (0, 1) or (density_rc == 0) != (sum(density.values()) == 0):
        raise ReportError(f"density exit {density_rc} does not fit its {sum(density.values())} violations")
    lvs = lvs_result(signoff / "lvs")
    lvs_rc = exit_code(signoff / "lvs" / "rc")
    if lvs_rc != 0 and lvs == "match":
        raise ReportError(f"LVS matched but exited {lvs_rc}")
    # Density is tabled but does not decide the result. The unit layouts carry
    # no fill, and the density rules hold for the chip.
    rules = ", ".join(f"{rule} {count}" for rule, count in counts.most_common())
    return {"unit": unit, "drc": sum(counts.values()), "rules": rules or "-",
            "density": sum(density.values()), "lvs": lvs, "passed": not counts and lvs == "match"}


COLUMNS = (
    ("Unit", lambda r: r["unit"]),
    ("DRC", lambda r: f"{r['drc']:,}"),
    ("Rules violated", lambda r: r["rules"]),
    ("Density", lambda r: str(r["density"])),
    ("LVS", lambda r: r["lvs"]),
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
    parser.add_argument("build", type=Path, help="folder of the layouts, one subfolder a unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    errors = []
    for unit in args.units:
        try:
            rows.append(unit_row(args.build, unit))
        except ReportError as error:
            errors.append(f"{unit}: {error}")
    if rows:
        print(table(rows))
    for error in errors:
        print(f"signoff report: {error}", file=sys.stderr)
    if errors:
        return 2
    return 0 if all(row["passed"] for row in rows) else 1


if __name__ == "__main__":
    sys.exit(main())

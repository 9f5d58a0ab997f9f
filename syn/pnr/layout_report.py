#!/usr/bin/env python3
"""Print the figures of every routed unit from its layout reports."""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def worst_slack(path):
    text = read(path)
    if "No paths found" in text:
        raise ReportError(f"no timed path in {path}")
    slacks = re.findall(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((?:MET|VIOLATED)\)", text, re.M)
    if not slacks:
        raise ReportError(f"no slack line in {path}")
    return min(float(slack) for slack in slacks)


def summary(path):
    figures = {}
    for line in read(path).splitlines():
        match = re.fullmatch(r"(cells|nets|unrouted) (\d+)", line.strip())
        if not match:
            raise ReportError(f"unparsed line in {path}: {line!r}")
        figures[match.group(1)] = int(match.group(2))
    for key in ("cells", "nets", "unrouted"):
        if key not in figures:
            raise ReportError(f"no {key} in {path}")
    return figures


def area(path):
    match = re.search(r"Design area (\d+(?:\.\d+)?) um\^2", read(path))
    if not match:
        raise ReportError(f"no design area in {path}")
    return float(match.group(1))


def drc_count(path):
    # The router writes one block per violation, each opening with its type.
    text = read(path)
    count = 0
    for line in text.splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace():
            raise ReportError(f"unparsed line in {path}: {line!r}")
    return count


def equivalence(unit_dir):
    status = read(unit_dir / "equiv.status").strip()
    if not status.isdigit():
        raise ReportError(f"unparsed equivalence status in {unit_dir}")
    return "pass" if status == "0" else f"exit {status}"


def seconds(path):
    text = read(path).strip()
    if not text.isdigit():
        raise ReportError(f"unparsed time in {path}")
    return int(text)


def unit_row(build_dir, unit):
    unit_dir = build_dir / unit
    reports = unit_dir / "reports" / "asap7" / unit / "base"
    figures = summary(reports / "6_unit_summary.rpt")
    row = {
        "unit": unit,
        "cells": figures["cells"],
        "area": area(reports / "6_area.rpt"),
        "drc": drc_count(reports / "5_route_drc.rpt"),
        "routed": f"{figures['nets'] - figures['unrouted']}/{figures['nets']}",
        "unrouted": figures["unrouted"],
        "equiv": equivalence(unit_dir),
        "time": seconds(unit_dir / "synth.seconds")
        + seconds(unit_dir / "flow.seconds")
        + seconds(unit_dir / "equiv.seconds"),
    }
    for corner in CORNERS:
        row[f"{corner} setup"] = worst_slack(reports / f"6_setup_{corner}.rpt")
        row[f"{corner} hold"] = worst_slack(reports / f"6_hold_{corner}.rpt")
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: layout_report.py BUILD_DIR UNIT...")
    build_dir = Path(sys.argv[1])
    columns = ["unit", "cells", "area"]
    columns += [f"{c} {s}" for c in CORNERS for s in ("setup", "hold")]
    columns += ["drc", "routed", "equiv", "time"]
    print(" | ".join(columns))
    failed = False
    for unit in sys.argv[2:]:
        try:
            row = unit_row(build_dir, unit)
        except ReportError as error:
            print(f"{unit}: {error}")
            failed = True
            continue
        cells = []
        for column in columns:
            value = row[column]
            cells.append(f"{value:.1f}" if isinstance(value, float) else str(value))
        print(" | ".join(cells))
        slacks = [row[c] for c in columns if c.endswith(("setup", "hold"))]
        if min(slacks) < 0 or row["drc"] or row["unrouted"] or row["equiv"] != "pass":
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

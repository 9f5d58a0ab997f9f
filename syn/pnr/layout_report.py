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


def sdc_lines(path):
    # Continued lines are joined first.
    return read(path).replace("\\\n", " ").splitlines()


def port_delays(reports):
    """Count the ports that lack a minimum or a maximum delay."""
    ports = {}
    for line in read(reports / "6_ports.rpt").splitlines():
        match = re.fullmatch(r"(input|output|inout) (\S+)", line.strip())
        if not match:
            raise ReportError(f"unparsed line in {reports / '6_ports.rpt'}: {line!r}")
        ports[match.group(2)] = match.group(1)
    if not ports:
        raise ReportError(f"no ports in {reports / '6_ports.rpt'}")
    clocks = set()
    delays = {}
    for line in sdc_lines(reports / "6_port_delays.sdc"):
        line = " ".join(line.split())
        if line.startswith("create_clock"):
            clocks.update(re.findall(r"\[get_ports \{([^}]+)\}\]", line))
            continue
        match = re.match(r"set_(input|output)_delay \S+ .*\[get_ports \{([^}]+)\}\]$", line)
        if not match:
            continue
        kinds = {kind for kind in ("min", "max") if f" -{kind} " in f" {line} "} or {"min", "max"}
        for port in match.group(2).split():
            delays.setdefault((match.group(1), port), set()).update(kinds)
    missing = 0
    for port, direction in ports.items():
        if port in clocks:
            continue
        kinds = set()
        for side in ("input", "output"):
            if direction in (side, "inout"):
                kinds |= delays.get((side, port), set())
        if kinds != {"min", "max"}:
            missing += 1
    return len(ports) - len(clocks & set(ports)), missing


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
        "ports": port_delays(reports),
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
    columns += ["drc", "routed", "port delays", "equiv", "time"]
    print(" | ".join(columns))
    failed = False
    for unit in sys.argv[2:]:
        try:
            row = unit_row(build_dir, unit)
        except ReportError as error:
            print(f"{unit}: {error}")
            failed = True
            continue
        ports, missing = row["ports"]
        row["port delays"] = f"{ports - missing}/{ports}"
        cells = []
        for column in columns:
            value = row[column]
            cells.append(f"{value:.1f}" if isinstance(value, float) else str(value))
        print(" | ".join(cells))
        slacks = [row[c] for c in columns if c.endswith(("setup", "hold"))]
        if min(slacks) < 0 or row["drc"] or row["unrouted"] or missing or row["equiv"] != "pass":
            failed = True
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()

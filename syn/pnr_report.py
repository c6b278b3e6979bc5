#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
AREA = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
ROUTE_VIOLATIONS = re.compile(r"^\[INFO DRT-0199\]\s+Number of violations = ([0-9]+)\.$")
DRC_LINE = re.compile(r"^(violation type: .+|\s+srcs: .*|\s+bbox = .+|\s+comment: .*)$")


class ReportError(Exception):
    pass


def text(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text().splitlines()


def corners(path):
    """The per-corner slacks, nets, cells and macros that syn/pnr_corners.tcl writes."""
    values = {}
    for line in text(path):
        fields = line.split()
        if len(fields) == 6 and fields[0] == "slack" and fields[1] in CORNERS and fields[2] in CHECKS:
            values[(fields[1], fields[2])] = float(fields[3])
            values[(fields[1], fields[2], "path")] = (fields[4], fields[5])
        elif len(fields) == 2 and fields[0] in ("nets", "unrouted", "cells", "macros") and fields[1].isdigit():
            values[fields[0]] = int(fields[1])
        else:
            raise ReportError(f"{path}: unparsed line {line!r}")
    needed = [(corner, check) for corner in CORNERS for check in CHECKS] + ["nets", "unrouted", "cells", "macros"]
    missing = [str(key) for key in needed if key not in values]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return values


def area(path):
    found = [AREA.match(line) for line in text(path)]
    found = [match for match in found if match]
    if not found:
        raise ReportError(f"{path}: no design area line")
    return float(found[-1].group(1)), float(found[-1].group(2))


def drc(report, log):
    """Violations in the router's DRC report, which must agree with the count in its log."""
    count = 0
    for line in text(report):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{report}: unparsed line {line!r}")
        count += line.startswith("violation type:")
    counts = [ROUTE_VIOLATIONS.match(line) for line in text(log)]
    counts = [int(match.group(1)) for match in counts if match]
    if not counts:
        raise ReportError(f"{log}: no violation count")
    if counts[-1] != count:
        raise ReportError(f"{report}: {count} violations, but the router log ends with {counts[-1]}")
    return count


def unit_row(work):
    unit = work.name
    reports = work / "reports" / "asap7" / unit / "base"
    logs = work / "logs" / "asap7" / unit / "base"
    values = corners(reports / "6_bgl_corners.rpt")
    values["area"], values["utilization"] = area(logs / "6_report.log")
    values["drc"] = drc(reports / "5_route_drc.rpt", logs / "5_2_route.log")
    problems = []
    for corner in CORNERS:
        for check in CHECKS:
            if values[(corner, check)] < 0:
                start, end = values[(corner, check, "path")]
                problems.append(f"{corner} {check} {values[(corner, check)]:.1f} ps from {start} to {end}")
    if values["drc"]:
        problems.append(f"{values['drc']} DRC violations")
    if values["unrouted"]:
        problems.append(f"{values['unrouted']} unrouted nets")
    return unit, values, problems


def main(works):
    header = ["unit", "cells", "area um2", "util %", "WC setup", "WC hold", "BC setup", "BC hold",
              "nets", "unrouted", "DRC", "macros"]
    rows = []
    failures = []
    for work in map(Path, works):
        try:
            unit, values, problems = unit_row(work)
        except ReportError as error:
            rows.append([work.name, "no result"] + [""] * (len(header) - 2))
            failures.append(f"{work.name}: {error}")
            continue
        rows.append([unit, str(values["cells"]), f"{values['area']:.0f}", f"{values['utilization']:.0f}"]
                    + [f"{values[(corner, check)]:.1f}" for corner in CORNERS for check in CHECKS]
                    + [str(values[key]) for key in ("nets", "unrouted", "drc", "macros")])
        failures += [f"{unit}: {problem}" for problem in problems]
    widths = [max(len(row[column]) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures or not rows else 0


if __name__ == "__main__":
    if len(sys.argv) < 2:
        sys.exit("usage: pnr_report.py build/pnr/<unit> ...")
    sys.exit(main(sys.argv[1:]))

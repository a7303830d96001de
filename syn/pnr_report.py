#!/usr/bin/env python3
"""Layout figures from the flow's final reports. Fails on a report or section it cannot read."""

import json
import re
import sys
from pathlib import Path


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def find(pattern, text, what, flags=re.MULTILINE):
    match = re.search(pattern, text, flags)
    if not match:
        fail(f"no {what} found")
    return match


def report(work, design):
    logs = work / "logs" / "asap7" / design / "base"
    reports = work / "reports" / "asap7" / design / "base"

    # Setup and hold per corner
    corners = {}
    for line in read(reports / "6_corners.rpt").splitlines():
        fields = line.split()
        if len(fields) != 10 or fields[0] != "corner":
            fail(f"unparsed line in 6_corners.rpt: {line!r}")
        corners[fields[1]] = dict(zip(fields[2::2], (float(value) for value in fields[3::2])))
    for corner in ("WC", "BC"):
        if corner not in corners:
            fail(f"corner {corner} missing from 6_corners.rpt")

    # Power per corner
    finish = read(reports / "6_finish.rpt")
    power_start = find(r"^finish report_power$", finish, "power report").end()
    power = {}
    for corner in ("WC", "BC"):
        section = find(rf"^Corner: {corner}\n(.*?)^Total +\S+ +\S+ +\S+ +(\S+)", finish[power_start:],
                       f"power section of corner {corner}", re.MULTILINE | re.DOTALL)
        power[corner] = float(section.group(2))

    # Cells, area and utilisation
    final_log = read(logs / "6_report.log")
    cell_report = find(r"^Cell type report:.*?\n((?:  .*\n)+)", final_log, "cell type report")
    cell_rows = {}
    for row in cell_report.group(1).splitlines():
        match = re.match(r"\s+(.*?)\s+(\d+)\s+([\d.]+)$", row)
        if not match:
            fail(f"unparsed cell type row: {row!r}")
        cell_rows[match.group(1)] = int(match.group(2))
    if "Total" not in cell_rows:
        fail("no total in the cell type report")
    cells = cell_rows["Total"] - cell_rows.get("Fill cell", 0) - cell_rows.get("Tap cell", 0)
    area = find(r"^Design area ([\d.]+) um\^2 ([\d.]+)% utilization\.", final_log, "design area")

    # DRC after detailed routing
    route_metrics = json.loads(read(logs / "5_2_route.json"))
    if "detailedroute__route__drc_errors" not in route_metrics:
        fail("no DRC count in 5_2_route.json")
    drc = int(route_metrics["detailedroute__route__drc_errors"])
    drc_listed = read(reports / "5_route_drc.rpt").count("violation type:")
    if drc_listed != drc:
        fail(f"DRC count {drc} differs from the {drc_listed} violations in 5_route_drc.rpt")

    print(f"{'corner':8}{'setup WNS (ps)':>16}{'setup TNS (ps)':>16}{'hold WNS (ps)':>16}{'hold TNS (ps)':>16}"
          f"{'power (W)':>12}")
    for corner in ("WC", "BC"):
        figures = corners[corner]
        print(f"{corner:8}{figures['setup_wns']:16.1f}{figures['setup_tns']:16.1f}{figures['hold_wns']:16.1f}"
              f"{figures['hold_tns']:16.1f}{power[corner]:12.3e}")
    print(f"cells (without fill and tap cells) {cells}")
    print(f"design area {area.group(1)} um^2, utilisation {area.group(2)}%")
    print(f"DRC violations {drc}")

    misses = [f"{corner} {check} slack" for corner in ("WC", "BC") for check in ("setup", "hold")
              if corners[corner][f"{check}_wns"] < 0]
    if drc:
        misses.append("DRC")
    print("target met" if not misses else f"target missed: {', '.join(misses)}")
    return not misses


work = Path(sys.argv[1])
unread = []
missed = []
for design in sys.argv[2:]:
    print(f"== {design}")
    try:
        if not report(work, design):
            missed.append(design)
    except ReportError as error:
        print(f"pnr-report: {error}")
        unread.append(design)
if unread:
    print(f"pnr-report: no complete figures for {' '.join(unread)}")
if missed:
    print(f"pnr-report: target missed by {' '.join(missed)}")
sys.exit(1 if unread or missed else 0)

#!/usr/bin/env python3
# ============================================================================
# summary.py : layout figures of every unit of the node
# ============================================================================

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
NUMBER = r"-?\d+(?:\.\d+)?"
# Timing gives a slack of this size or more, in ps, where no path is timed
UNTIMED = 1e20
# The stated clock, in ps
PERIOD = 3125.0


class ReportError(Exception):
    pass


def read_file(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def field(text, pattern, path):
    match = re.search(pattern, text, re.MULTILINE)
    if match is None:
        raise ReportError(f"no '{pattern}' in {path}")
    return match.group(1)


def metric(path, key):
    try:
        metrics = json.loads(read_file(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"cannot parse {path}: {error}")
    if key not in metrics:
        raise ReportError(f"no metric {key} in {path}")
    value = metrics[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)) or value != value:
        raise ReportError(f"metric {key} in {path} is not a number: {value!r}")
    return value


def drc_count(path):
    # The router writes one entry per violation, each opening with its type
    text = read_file(path)
    return len(re.findall(r"^\s*violation type:", text, re.MULTILINE))


def unit_figures(build, unit):
    flow = build / unit
    reports = flow / "reports" / "asap7" / unit / "base"
    logs = flow / "logs" / "asap7" / unit / "base"
    unit_report = reports / "6_unit.rpt"
    text = read_file(unit_report)

    period = float(field(text, rf"^period ({NUMBER})$", unit_report))
    if period != PERIOD:
        raise ReportError(f"clock period {period} ps in {unit_report}, not {PERIOD}")

    figures = {
        "cells": int(field(text, r"^cells (\d+)$", unit_report)),
        "area": float(field(text, rf"^area ({NUMBER})$", unit_report)),
        "utilization": float(field(text, rf"^utilization ({NUMBER})$", unit_report)),
        "routed": field(text, r"^routed (\d)$", unit_report) == "1",
        "drc": max(drc_count(reports / "5_route_drc.rpt"),
                   metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")),
    }
    # A slack printed as -0.0 is negative by less than the printed digit. A
    # corner where no path was timed has no slack to pass on.
    for corner in CORNERS:
        for check in CHECKS:
            pattern = rf"^slack {check}\s+{corner}\s+(\S+)$"
            value = field(text, pattern, unit_report)
            if not re.fullmatch(NUMBER, value) or abs(float(value)) >= UNTIMED:
                raise ReportError(f"{check} slack '{value}' at {corner} in {unit_report}")
            figures[f"{check}_{corner}"] = float(value)
            figures[f"{check}_{corner}_negative"] = value.startswith("-")

    # The per-corner figures must agree with the flow's own worst slack
    final_metrics = logs / "6_report.json"
    for check in CHECKS:
        worst = metric(final_metrics, f"finish__timing__{check}__ws")
        per_corner = min(figures[f"{check}_{corner}"] for corner in CORNERS)
        if abs(per_corner - worst) > 0.5:
            raise ReportError(f"{check} slack {per_corner:.1f} per corner, "
                              f"{worst:.1f} in {final_metrics}")

    figures["die"] = float(metric(final_metrics, "finish__design__die__area"))
    figures["macros"] = int(metric(final_metrics, "finish__design__instance__count__macros"))

    equivalence = flow / "equivalence.txt"
    figures["equivalence"] = read_file(equivalence).strip()

    # Macros are black boxes in the equivalence check. A proof counts only if
    # it compared the pins of every macro that the layout holds.
    boxes = flow / "equivalence_boxes.txt"
    if figures["macros"] > 0 or boxes.is_file():
        text = read_file(boxes).strip()
        if not text.isdigit():
            raise ReportError(f"no box count in {boxes}")
        figures["boxes"] = int(text)
    else:
        figures["boxes"] = 0
    return figures


def failures(unit, figures):
    found = []
    if not figures["routed"]:
        found.append(f"{unit}: nets left unrouted")
    if figures["drc"] != 0:
        found.append(f"{unit}: {figures['drc']} routing DRC violations")
    for corner in CORNERS:
        for check in CHECKS:
            slack = figures[f"{check}_{corner}"]
            if figures[f"{check}_{corner}_negative"]:
                found.append(f"{unit}: {check} slack {slack:.1f} ps at {corner}")
    if figures["equivalence"] != "proved":
        found.append(f"{unit}: equivalence {figures['equivalence']}")
    elif figures["boxes"] != figures["macros"]:
        found.append(f"{unit}: equivalence compared {figures['boxes']} of "
                     f"{figures['macros']} macros")
    return found


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: summary.py BUILD_DIR UNIT...")
    build = Path(sys.argv[1])
    units = sys.argv[2:]

    header = ("Unit", "Cells", "Macros", "Area um2", "Die um2", "Util %", "Setup WC",
              "Hold WC", "Setup BC", "Hold BC", "DRC", "Routed", "Equivalence")
    rows = []
    problems = []
    for unit in units:
        try:
            figures = unit_figures(build, unit)
        except ReportError as error:
            problems.append(f"{unit}: {error}")
            continue
        rows.append((unit, str(figures["cells"]), str(figures["macros"]),
                     f"{figures['area']:.1f}", f"{figures['die']:.1f}",
                     f"{figures['utilization']:.1f}",
                     f"{figures['setup_WC']:.1f}", f"{figures['hold_WC']:.1f}",
                     f"{figures['setup_BC']:.1f}", f"{figures['hold_BC']:.1f}",
                     str(figures["drc"]), "yes" if figures["routed"] else "no",
                     figures["equivalence"]))
        problems.extend(failures(unit, figures))

    widths = [max(len(row[i]) for row in [header] + rows) for i in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    print("Slack in ps; cells and area exclude tap and filler cells, and area "
          "includes macros.")

    if problems:
        print()
        for problem in problems:
            print(f"FAIL {problem}")
        sys.exit(1)


if __name__ == "__main__":
    main()

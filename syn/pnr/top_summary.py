#!/usr/bin/env python3
# ============================================================================
# top_summary.py : slack between units of an assembled block
# ============================================================================

import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
# The stated clock, in ps
PERIOD = 3125.0
# Timing gives a slack of this size or more, in ps, where no path is timed
UNTIMED = 1e20


def slack_value(word):
    # A slack printed as -0.0 is negative by less than the printed digit, so
    # the sign of the text decides, and the value is kept below zero.
    value = float(word)
    if word.startswith("-") and value == 0:
        value = -1e-3
    return value


class ReportError(Exception):
    pass


def read_corner(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "end":
        raise ReportError(f"{path} is cut short")
    corner = {"insertion": {}, "pairs": {}, "paths": [], "searched": {}, "overall": {}}
    for line in lines:
        words = line.split()
        kind = words[0]
        if kind in ("corner", "period", "wire_load", "top_nets", "cells", "instances",
                    "unannotated"):
            corner[kind] = words[1]
        elif kind == "insertion":
            unit, instances, pins = words[1], int(words[2]), int(words[3])
            median = None if words[6] == "-" else float(words[6])
            corner["insertion"][unit] = (instances, pins, median)
        elif kind == "pair":
            check, source, sink, slack = words[1], words[2], words[3], slack_value(words[4])
            corner["pairs"][(check, source, sink)] = (slack, words[5], words[6], words[7])
        elif kind == "path":
            corner["paths"].append({
                "check": words[1], "slack": slack_value(words[3]), "source": words[4],
                "sink": words[5], "start": words[6], "end": words[7], "through": words[8]})
        elif kind == "overall":
            corner["overall"][words[1]] = slack_value(words[2])
        elif kind == "searched":
            corner["searched"][(words[1], words[2])] = int(words[3])
        elif kind == "end":
            pass
        else:
            raise ReportError(f"unknown line in {path}: {line}")
    for key in ("corner", "period", "wire_load", "cells", "instances", "unannotated"):
        if key not in corner:
            raise ReportError(f"no {key} in {path}")
    if float(corner["period"]) != PERIOD:
        raise ReportError(f"clock period {corner['period']} ps in {path}, not {PERIOD}")
    if corner["unannotated"] != "0":
        raise ReportError(f"{corner['unannotated']} drivers without parasitics in {path}")
    for check in CHECKS:
        if check not in corner["overall"]:
            raise ReportError(f"no overall {check} slack in {path}")
        value = corner["overall"][check]
        if value != value or abs(value) >= UNTIMED:
            raise ReportError(f"overall {check} slack {value} in {path}: no path timed")
    if not corner["searched"]:
        raise ReportError(f"no path search in {path}")
    # A unit without registers starts no path of its own
    for (check, source), count in corner["searched"].items():
        registers = corner["insertion"].get(source, (0, 1, None))[1]
        if count == 0 and registers > 0:
            raise ReportError(f"no {check} endpoint found from {source} in {path}")
    return corner


def unit_slack(unit_build, unit, check, corner_name):
    report = unit_build / unit / "reports" / "asap7" / unit / "base" / "6_unit.rpt"
    if not report.is_file():
        raise ReportError(f"missing unit report {report}")
    match = re.search(rf"^slack {check}\s+{corner_name}\s+([-\d.]+)$", report.read_text(),
                      re.MULTILINE)
    if match is None:
        raise ReportError(f"no {check} slack at {corner_name} in {report}")
    return float(match.group(1))


def balancing(corner):
    # A top tree balanced to the units' insertion delays adds to each unit's
    # clock pin the difference between the largest median and its own. The
    # block's ports keep the constraints' ideal clock.
    medians = {unit: median for unit, (_, _, median) in corner["insertion"].items()
               if median is not None}
    largest = max(medians.values())
    added = {unit: largest - median for unit, median in medians.items()}
    added["ports"] = 0.0
    return added


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    lines = []
    for row in [header] + rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return "\n".join(lines)


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: top_summary.py TOP_DIR UNIT_BUILD CORNER...")
    top_dir = Path(sys.argv[1])
    unit_build = Path(sys.argv[2])
    corner_names = sys.argv[3:]
    corners = {name: read_corner(top_dir / f"{name}.txt") for name in corner_names}
    for name, corner in corners.items():
        if corner["corner"] != name:
            raise ReportError(f"{name}.txt holds corner {corner['corner']}")

    parameters = (top_dir / "parameters.txt").read_text().splitlines()
    if not parameters or "unit instances" not in parameters[-1]:
        raise ReportError("no parameter check in parameters.txt")
    differing = [line for line in parameters if " differs: " in line]

    first = corners[corner_names[0]]
    print(f"Cells {first['cells']}, unit instances {first['instances']}, "
          f"lumped wire load {first['wire_load']} fF on each of {first['top_nets']} "
          f"nets between units")
    print(parameters[-1])
    for line in differing:
        print(f"  {line}")
    print()

    # Insertion delays
    units = sorted(first["insertion"])
    added = {name: balancing(corner) for name, corner in corners.items()}
    rows = []
    for unit in units:
        row = [unit, first["insertion"][unit][0]]
        for name in corner_names:
            median = corners[name]["insertion"][unit][2]
            row += ["-" if median is None else f"{median:.1f}",
                    f"{added[name].get(unit, 0.0):.1f}" if median is not None else "-"]
        rows.append(row)
    header = ["Unit", "Instances"]
    for name in corner_names:
        header += [f"Clock {name}", f"Added {name}"]
    print("Median clock arrival at the registers of each unit, and the latency that a")
    print("top tree balanced to the largest adds at its clock pin, in ps:")
    print(table(header, rows))
    print()

    # Pairs of units
    problems = [f"not timed at the parameters of its layout: {line.split()[0]}"
                for line in differing]
    for check in CHECKS:
        keys = sorted({key[1:] for corner in corners.values() for key in corner["pairs"]
                       if key[0] == check})
        rows = []
        for source, sink in keys:
            row = [source, sink]
            for name in corner_names:
                pair = corners[name]["pairs"].get((check, source, sink))
                row.append("-" if pair is None else f"{pair[0]:.1f}")
            for name in corner_names:
                pair = corners[name]["pairs"].get((check, source, sink))
                if pair is None or source not in added[name] or sink not in added[name]:
                    row.append("-")
                    continue
                shift = added[name][sink] - added[name][source]
                balanced = pair[0] + shift if check == "setup" else pair[0] - shift
                row.append(f"{balanced:.1f}")
            for name in corner_names:
                budget = [unit_slack(unit_build, unit, check, name)
                          for unit in (source, sink) if unit != "ports"]
                row.append(f"{min(budget):.1f}" if budget else "-")
            rows.append(row)
            for name in corner_names:
                pair = corners[name]["pairs"].get((check, source, sink))
                if pair is not None and pair[0] < 0:
                    problems.append(f"{check} slack {pair[0]:.1f} ps at {name} from "
                                    f"{source} to {sink}")
        header = ["From", "To"] + [f"{name}" for name in corner_names] \
            + [f"Balanced {name}" for name in corner_names] \
            + [f"Unit {name}" for name in corner_names]
        print(f"Worst {check} slack of paths between units, in ps, with the clock at every")
        print("unit pin at once, with a balanced top tree, and the least slack that the")
        print("two units reach alone against their budgets:")
        print(table(header, rows))
        print()

    # All paths
    for name, corner in corners.items():
        for check in CHECKS:
            slack = corner["overall"][check]
            if slack < 0:
                problems.append(f"{check} slack {slack:.1f} ps at {name} over all paths "
                                f"of the block")
    print("Worst slack of all paths of the block, inside units too, in ps:")
    print(table(["Check"] + corner_names,
                [[check] + [f"{corners[name]['overall'][check]:.1f}" for name in corner_names]
                 for check in CHECKS]))
    print()

    # Ten worst paths
    for check in CHECKS:
        paths = [dict(path, corner=name) for name, corner in corners.items()
                 for path in corner["paths"] if path["check"] == check]
        paths.sort(key=lambda path: path["slack"])
        rows = [[rank + 1, path["corner"], f"{path['slack']:.1f}", path["through"],
                 path["start"], path["end"]] for rank, path in enumerate(paths[:10])]
        print(f"Ten worst {check} paths between units over both corners, in ps:")
        print(table(["Rank", "Corner", "Slack", "Units", "Startpoint", "Endpoint"], rows))
        print()

    if problems:
        for problem in problems:
            print(f"FAIL {problem}")
        sys.exit(1)


if __name__ == "__main__":
    try:
        main()
    except (ReportError, OSError, ValueError, IndexError) as error:
        sys.exit(f"top_summary.py: {error}")

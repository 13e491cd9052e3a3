#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : figures and checks of one synthesis run
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"

# Lines of results.rpt, as label and value pattern; the first five are needed
RESULT_LINES = {
    "cells": r"\d+",
    "registers": r"\d+",
    "area": NUMBER,
    "worst slack": NUMBER,
    "total negative slack": NUMBER,
    "cpu": NUMBER + r" s",
    "peak memory": r"\d+ MB",
}
RESULT_NEEDED = ("cells", "registers", "area", "worst slack", "total negative slack")

# The tool adds this note to results.rpt when a slack is negative
RESULT_NOTES = (r"slacks are by ideal clocks and wires by fan-out alone, .*",)

# Slack and area figures agree to the last printed digit of the reports
TOLERANCE = 0.001


class ReportError(Exception):
    pass


def read_report(path):
    if not path.is_file():
        raise ReportError(f"{path} is missing")
    return path.read_text()


def labelled_lines(path, patterns, needed, notes=()):
    """Value of every line of a report of 'label value' lines. A line that
    matches no label or note, or a label given twice, is an error."""
    values = {}
    for number, line in enumerate(read_report(path).splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        if any(re.fullmatch(note, line.strip()) for note in notes):
            continue
        for label, pattern in patterns.items():
            match = re.fullmatch(rf"{label}\s+({pattern})", line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
        if label in values:
            raise ReportError(f"{path}:{number}: second '{label}' line")
        values[label] = match.group(1)
    for label in needed:
        if label not in values:
            raise ReportError(f"no '{label}' in {path}")
    return values


def path_blocks(path):
    """Endpoint, slack and startpoint of every path of a report of paths. Each
    path opens with its endpoint and slack, names its startpoint next and
    closes with the same slack."""
    blocks = []
    for number, line in enumerate(read_report(path).splitlines(), 1):
        if line.startswith("Endpoint"):
            match = re.fullmatch(rf"Endpoint (\S+), slack ({NUMBER})", line)
            if not match:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            blocks.append({"end": match.group(1), "slack": match.group(2),
                           "start": None, "closing": None, "line": number})
        elif not blocks:
            if line.strip():
                raise ReportError(f"{path}:{number}: line before the first path")
        elif line.startswith("Startpoint"):
            match = re.match(r"Startpoint (\S+),", line)
            if not match or blocks[-1]["start"] is not None:
                raise ReportError(f"{path}:{number}: cannot parse '{line}'")
            blocks[-1]["start"] = match.group(1)
        elif re.search(r"\bslack\b", line):
            match = re.fullmatch(rf"\s*({NUMBER})\s+slack \((met|violated)\)", line)
            if not match or blocks[-1]["closing"] is not None:
                raise ReportError(f"{path}:{number}: cannot parse '{line.strip()}'")
            blocks[-1]["closing"] = match.group(1)
    if not blocks:
        raise ReportError(f"no paths in {path}")
    for block in blocks:
        if block["start"] is None or block["closing"] is None:
            raise ReportError(f"{path}:{block['line']}: path without startpoint or slack")
        if abs(float(block["closing"]) - float(block["slack"])) > TOLERANCE:
            raise ReportError(f"{path}:{block['line']}: slack {block['slack']} in the "
                              f"header, {block['closing']} at the end")
    return blocks


def negative(value):
    # A slack printed as -0.0000 is negative by less than the last digit
    return value.startswith("-")


def agree(first, second):
    return abs(float(first) - float(second)) <= TOLERANCE


def unit_of(point):
    """Instance path of a path end, without the register or pin name."""
    name = point.split("/")[0] if point.count("/") == 1 else point.rsplit("/", 1)[0]
    name = re.sub(r"\$_\w+$", "", name)
    name = re.sub(r"\[\d+\]$", "", name)
    parts = name.split(".")
    return ".".join(parts[:-1]) if len(parts) > 1 else "(top)"


class Run:
    def __init__(self, folder):
        self.folder = folder
        self.problems = []

    def attempt(self, function, *args):
        try:
            return function(*args)
        except ReportError as error:
            self.problems.append(str(error))
            return None

    def fail(self, text):
        self.problems.append(text)


# ----------------------------------------------------------------------------
# Reports of one run
# ----------------------------------------------------------------------------
def check_results(run, expected_macros):
    folder = run.folder
    results = run.attempt(labelled_lines, folder / "results.rpt", RESULT_LINES, RESULT_NEEDED,
                          RESULT_NOTES)
    macros = run.attempt(labelled_lines, folder / "macros.rpt",
                         {"macros": r"\d+", "macro area": NUMBER}, ("macros", "macro area"))
    wns = run.attempt(labelled_lines, folder / "wns.rpt", {"wns": NUMBER}, ("wns",))
    tns = run.attempt(labelled_lines, folder / "tns.rpt", {"tns": NUMBER}, ("tns",))
    area = run.attempt(labelled_lines, folder / "area.rpt", {"area": NUMBER}, ("area",))
    cells = run.attempt(read_report, folder / "cells.rpt")
    netlists = [path for path in folder.glob("*.v") if path.stat().st_size > 0]
    if len(netlists) != 1:
        run.fail(f"{len(netlists)} netlists in {folder}, expected one")

    figures = {}
    if results:
        worst = results["worst slack"]
        total = results["total negative slack"]
        figures.update({
            "cells": results["cells"],
            "registers": results["registers"],
            "area_um2": results["area"],
            "worst_slack_ps": worst,
            "tns_ps": total,
        })
        if negative(worst):
            run.fail(f"worst slack {worst} ps is negative")
        if float(total) != 0.0:
            run.fail(f"total negative slack {total} ps")
        if wns and not agree(wns["wns"], min(float(worst), 0.0)):
            run.fail(f"wns.rpt gives {wns['wns']}, results.rpt a worst slack of {worst}")
        if tns and not agree(tns["tns"], total):
            run.fail(f"tns.rpt gives {tns['tns']}, results.rpt {total}")
        if area and not agree(area["area"], results["area"]):
            run.fail(f"area.rpt gives {area['area']}, results.rpt {results['area']}")
        if cells is not None:
            match = re.search(rf"^\s*(\d+)\s+({NUMBER})\s+cells$", cells, re.MULTILINE)
            if not match:
                run.fail(f"no cell total in {folder / 'cells.rpt'}")
            elif match.group(1) != results["cells"]:
                run.fail(f"cells.rpt gives {match.group(1)} cells, results.rpt {results['cells']}")

    if macros:
        figures["macros"] = macros["macros"]
        figures["macro_area_um2"] = macros["macro area"]
        if results:
            figures["area_no_macros_um2"] = \
                f"{float(results['area']) - float(macros['macro area']):.3f}"
        if int(macros["macros"]) != expected_macros:
            run.fail(f"{macros['macros']} macros, expected {expected_macros}")
    return figures


def check_paths(run, worst):
    blocks = run.attempt(path_blocks, run.folder / "timing_paths.rpt")
    if blocks and worst is not None:
        least = min(blocks, key=lambda block: float(block["slack"]))["slack"]
        if not agree(least, worst):
            run.fail(f"worst path of timing_paths.rpt has slack {least}, "
                     f"results.rpt {worst}")
    return blocks


def check_groups(run):
    """Name and worst path of every group listed in groups.txt."""
    rows = []
    listing = run.attempt(read_report, run.folder / "groups.txt")
    if listing is None:
        return rows
    lines = [line for line in listing.splitlines() if line.strip()]
    if not lines:
        run.fail(f"no groups in {run.folder / 'groups.txt'}")
    for line in lines:
        match = re.fullmatch(r"(\d+) (\S.*)", line)
        if not match:
            run.fail(f"{run.folder / 'groups.txt'}: cannot parse '{line}'")
            continue
        index, name = match.groups()
        blocks = run.attempt(path_blocks, run.folder / f"group_{index}.rpt")
        if blocks:
            rows.append((name, blocks[0]))
            if negative(blocks[0]["slack"]):
                run.fail(f"group '{name}': slack {blocks[0]['slack']} ps is negative")
    return rows


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def print_summary(folder, figures, blocks, groups, rows):
    print(f"{'top':<20}{folder.name}")
    for name, value in figures.items():
        print(f"{name:<20}{value}")
    if blocks:
        print("")
        print(f"{'slack_ps':>10}  {'from':<40}  to")
        for block in blocks[:10]:
            print(f"{float(block['slack']):>10.1f}  {unit_of(block['start']):<40}  "
                  f"{unit_of(block['end'])}   ({block['start']} -> {block['end']})")
    if groups:
        print("")
        print("Worst path of each group")
        print(f"{'slack_ps':>10}  {'group':<36}  path")
        for name, block in rows:
            print(f"{float(block['slack']):>10.1f}  {name:<36}  "
                  f"{block['start']} -> {block['end']}")


def main():
    parser = argparse.ArgumentParser(description="Summary of one synthesis run")
    parser.add_argument("--macros", type=int, required=True,
                        help="number of macros the netlist must hold")
    parser.add_argument("--groups", action="store_true",
                        help="also report the worst path of each group of groups.txt")
    parser.add_argument("folder", type=Path)
    args = parser.parse_args()

    run = Run(args.folder)
    if not args.folder.is_dir():
        run.fail(f"{args.folder} is missing")
        figures, blocks, rows = {}, None, []
    else:
        figures = check_results(run, args.macros)
        blocks = check_paths(run, figures.get("worst_slack_ps"))
        rows = check_groups(run) if args.groups else []

    print_summary(args.folder, figures, blocks, args.groups, rows)
    print("")
    if run.problems:
        for problem in run.problems:
            print(f"FAIL {problem}")
        return 1
    print("PASS worst slack, reports and macro count")
    return 0


if __name__ == "__main__":
    sys.exit(main())

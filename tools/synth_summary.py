#!/usr/bin/env python3
# ============================================================================
# synth_summary.py : summary of the synthesis tool's reports
# ============================================================================
"""Reads results.rpt and timing_paths.rpt of one synthesis run and prints the
figures and the ten worst paths. Any missing file or figure is an error."""

import re
import sys
from pathlib import Path

FIGURES = {
    "cells": r"^cells\s+(\d+)",
    "registers": r"^registers\s+(\d+)",
    "area_um2": r"^area\s+([\d.]+)",
    "worst_slack_ps": r"^worst slack\s+(-?[\d.]+)",
    "tns_ps": r"^total negative slack\s+(-?[\d.]+)",
}


def unit_of(point):
    """Instance path of a path end, without the register or pin name."""
    name = point.split("/")[0] if point.count("/") == 1 else point.rsplit("/", 1)[0]
    name = re.sub(r"\$_\w+$", "", name)
    name = re.sub(r"\[\d+\]$", "", name)
    parts = re.split(r"[.]", name)
    return ".".join(parts[:-1]) if len(parts) > 1 else "(top)"


def main():
    folder = Path(sys.argv[1])
    results = folder / "results.rpt"
    paths = folder / "timing_paths.rpt"
    for path in (results, paths):
        if not path.exists():
            sys.exit(f"synth summary: {path} is missing")

    text = results.read_text()
    figures = {}
    for name, pattern in FIGURES.items():
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            sys.exit(f"synth summary: no '{name}' in {results}")
        figures[name] = match.group(1)

    blocks = re.findall(
        r"^Endpoint (\S+), slack (-?[\d.]+)\nStartpoint (\S+),", paths.read_text(), re.MULTILINE
    )
    if not blocks:
        sys.exit(f"synth summary: no paths in {paths}")

    print(f"top                 {folder.name}")
    for name, value in figures.items():
        print(f"{name:<20}{value}")
    print("")
    print(f"{'slack_ps':>10}  {'from':<40}  to")
    for end, slack, start in blocks[:10]:
        print(f"{float(slack):>10.1f}  {unit_of(start):<40}  {unit_of(end)}   ({start} -> {end})")
    return 0


if __name__ == "__main__":
    sys.exit(main())

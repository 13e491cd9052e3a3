#!/usr/bin/env python3
# ============================================================================
# summary.py : one line per formal proof, fails on any non-pass
# ============================================================================

import re
import sys
from pathlib import Path


def engine_of(config):
    """First engine line and the depth option of a copied .sby file."""
    section = None
    engine = "-"
    depth = None
    for line in config.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line.strip("[]")
        elif section == "engines" and line and engine == "-":
            engine = line
        elif section == "options" and line.startswith("depth "):
            depth = int(line.split()[1])
    return engine, depth


def judge(run_dir, exit_code):
    """Status and depth text of one proof run."""
    log_file = run_dir / "logfile.txt"
    if exit_code == 124:
        return "TIMEOUT", "-"
    if not log_file.is_file():
        return "ERROR", "-"
    log = log_file.read_text()
    done = re.search(r"DONE \((\w+), rc=(\d+)\)", log)
    if done is None:
        return "ERROR", "-"
    status = done.group(1)
    if status != "PASS" or exit_code != 0:
        return ("FAIL" if status in ("FAIL", "PASS") else status), "-"
    if "successful proof by k-induction" in log:
        return "PASS", "full"
    if re.search(r"engine_\d+ \(abc pdr\) returned PASS", log):
        return "PASS", "full"
    # A bounded run passes its depth only, and every proof must close in full
    steps = re.findall(r"Checking assertions in step (\d+)", log)
    if steps:
        return "BOUNDED", f"{max(int(step) for step in steps) + 1} cycles"
    return "ERROR", "-"


def main():
    build_dir = Path(sys.argv[1])
    proofs = sys.argv[2:]
    failed = 0
    print(f"{'proof':<24} {'engine':<18} {'depth':<10} {'result':<8} {'seconds':>7}")
    for proof in proofs:
        run_dir = build_dir / proof
        result_file = build_dir / f"{proof}.result"
        engine = "-"
        seconds = "-"
        if not result_file.is_file():
            status, depth = "ERROR", "-"
        else:
            exit_code, seconds = result_file.read_text().split()
            status, depth = judge(run_dir, int(exit_code))
            config = run_dir / "config.sby"
            if config.is_file():
                engine, induction_depth = engine_of(config)
                if depth == "full" and engine.startswith("smtbmc"):
                    depth = f"full k={induction_depth}"
        if status != "PASS":
            failed += 1
        print(f"{proof:<24} {engine:<18} {depth:<10} {status:<8} {seconds:>7}")
    if failed:
        print(f"formal: {failed} of {len(proofs)} proofs did not pass")
        sys.exit(1)
    print(f"formal: all {len(proofs)} proofs passed")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# =============================================================================
# results.py : run status and summary of the cocotb runs
# =============================================================================

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ElementTree

# Messages of the assertion macros and of the simulators' own checks
LOG_PATTERNS = [
    re.compile(r"assertion \S+ failed", re.IGNORECASE),
    re.compile(r"^%Error", re.MULTILINE),
    re.compile(r"Assertion failed", re.IGNORECASE),
    re.compile(r"^ERROR: ", re.MULTILINE),
]


def read_cases(path):
    """Returns [(name, ok, problem)] from a JUnit results file."""
    cases = []
    for case in ElementTree.parse(path).iter("testcase"):
        problem = None
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is not None:
                text = (node.get("message") or node.text or "").strip()
                problem = "%s: %s" % (tag, text[:800])
        if case.find("skipped") is not None and problem is None:
            problem = "skipped"
        cases.append((case.get("name", "?"), problem is None, problem))
    return cases


def results_problems(folder):
    """Cases of the folder's results file, and problems with the file itself."""
    results = os.path.join(folder, "results.xml")
    if not os.path.exists(results):
        return [], ["no results file"]
    try:
        cases = read_cases(results)
    except ElementTree.ParseError as exc:
        return [], ["unreadable results file: %s" % exc]
    if not cases:
        return [], ["no test ran"]
    return cases, []


def run_problems(run_dir):
    """Cases and run-level problems of one simulation folder."""
    cases, problems = results_problems(run_dir)

    log = os.path.join(run_dir, "sim.log")
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            text = handle.read()
        for pattern in LOG_PATTERNS:
            hit = pattern.search(text)
            if hit:
                start = text.rfind("\n", 0, hit.start()) + 1
                end = text.find("\n", hit.end())
                problems.append("simulator log: %s" % text[start:end].strip()[:800])
                break

    rc_path = os.path.join(run_dir, "sim.rc")
    if not os.path.exists(rc_path):
        problems.append("simulator did not run")
    else:
        with open(rc_path) as handle:
            rc = handle.read().strip()
        if rc != "0":
            problems.append("simulator exit code %s" % (rc or "missing"))
    return cases, problems


# -----------------------------------------------------------------------------
# Status of one run
# -----------------------------------------------------------------------------
def run_status(run_dir):
    cases, problems = run_problems(run_dir)
    name = os.path.basename(run_dir.rstrip("/"))
    lines = ["FAIL %s" % problem for problem in problems]
    lines += ["FAIL %s %s" % (case, problem) for case, ok, problem in cases if not ok]
    with open(os.path.join(run_dir, "status"), "w") as handle:
        handle.write("\n".join(lines or ["PASS"]) + "\n")

    seconds = ""
    seconds_path = os.path.join(run_dir, "seconds")
    if os.path.exists(seconds_path):
        with open(seconds_path) as handle:
            seconds = "%ss" % handle.read().strip()
    print("%-44s %-5s %6s" % (name, "FAIL" if lines else "PASS", seconds))
    for line in lines:
        print("    " + line)


# -----------------------------------------------------------------------------
# Summary over runs and pytest folders
# -----------------------------------------------------------------------------
def summary(run_dirs, pytest_dirs, known):
    """Counts test cases, or one failure for a run with a run-level problem.

    A known issue is named by run or by run/case.
    """
    passed = failed = known_failed = 0

    def count(folder, cases, problems, simulated):
        nonlocal passed, failed, known_failed
        run = os.path.basename(folder.rstrip("/"))
        if problems:
            if simulated and run in known:
                known_failed += 1
                print("known issue: %s" % run)
            else:
                failed += 1
                print("failed: %s: %s" % (run, "; ".join(problems)))
            return
        for case, ok, problem in cases:
            name = "%s/%s" % (run, case)
            if ok:
                passed += 1
            elif simulated and (run in known or name in known):
                known_failed += 1
                print("known issue: %s" % name)
            else:
                failed += 1
                print("failed: %s: %s" % (name, problem))

    for folder in pytest_dirs:
        cases, problems = results_problems(folder)
        count(folder, cases, problems, False)
    for folder in run_dirs:
        cases, problems = run_problems(folder)
        count(folder, cases, problems, True)

    if known_failed:
        print("%d known issues failed, each listed in the known issues of its test document" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--status", action="store_true", help="decide each run folder")
    parser.add_argument("--summary", action="store_true", help="count cases over the folders")
    parser.add_argument("--known", default="", help="runs or run/case names")
    parser.add_argument("--pytest", action="append", default=[], help="folder of a pytest run")
    parser.add_argument("paths", nargs="*")
    args = parser.parse_args()
    if not args.paths and not args.pytest:
        parser.error("no folders given")
    if args.status:
        for path in args.paths:
            run_status(path)
        return 0
    return summary(args.paths, args.pytest, set(args.known.split()))


if __name__ == "__main__":
    sys.exit(main())

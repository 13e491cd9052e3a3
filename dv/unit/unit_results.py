#!/usr/bin/env python3
# =============================================================================
# unit_results.py : unit test status and summary from results files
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
                problem = "%s: %s" % (tag, text[:300])
        if case.find("skipped") is not None and problem is None:
            problem = "skipped"
        cases.append((case.get("name", "?"), problem is None, problem))
    return cases


def run_problems(run_dir):
    """Run-level problems: missing or unreadable results, simulator errors."""
    problems = []
    results = os.path.join(run_dir, "results.xml")
    cases = []
    if not os.path.exists(results):
        problems.append("no results file")
    else:
        try:
            cases = read_cases(results)
        except ElementTree.ParseError as exc:
            problems.append("unreadable results file: %s" % exc)
        if not cases and not problems:
            problems.append("no test ran")
    log = os.path.join(run_dir, "sim.log")
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            text = handle.read()
        for pattern in LOG_PATTERNS:
            hit = pattern.search(text)
            if hit:
                start = text.rfind("\n", 0, hit.start()) + 1
                end = text.find("\n", hit.end())
                problems.append("simulator log: %s" % text[start:end].strip()[:300])
                break
    rc_path = os.path.join(run_dir, "sim.rc")
    if not os.path.exists(rc_path):
        problems.append("simulator did not run")
    else:
        rc = open(rc_path).read().strip()
        if rc != "0":
            problems.append("simulator exit code %s" % rc)
    return cases, problems


def run_status(run_dir):
    cases, problems = run_problems(run_dir)
    name = os.path.basename(run_dir.rstrip("/"))
    lines = ["FAIL %s" % p for p in problems]
    lines += ["FAIL %s %s" % (case, problem) for case, ok, problem in cases if not ok]
    with open(os.path.join(run_dir, "status"), "w") as handle:
        handle.write("\n".join(lines or ["PASS"]) + "\n")
    seconds = ""
    seconds_path = os.path.join(run_dir, "seconds")
    if os.path.exists(seconds_path):
        seconds = "%ss" % open(seconds_path).read().strip()
    print("%-28s %-5s %6s" % (name, "FAIL" if lines else "PASS", seconds))
    for line in lines:
        print("    " + line)


def summary(paths, known):
    passed = failed = known_failed = 0
    for path in paths:
        run = os.path.basename(path.rstrip("/"))
        cases, problems = run_problems(path)
        if problems:
            failed += 1
            print("failed: %s: %s" % (run, "; ".join(problems)))
        for case, ok, problem in cases:
            name = "%s/%s" % (run, case)
            if ok:
                passed += 1
            elif name in known:
                known_failed += 1
                print("known issue: %s" % name)
            else:
                failed += 1
                print("failed: %s: %s" % (name, problem))
    if known_failed:
        print("%d known issues failed, as listed in the unit test section" % known_failed)
    print("%d passed, %d failed" % (passed, failed))
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--status", action="store_true")
    parser.add_argument("--summary", action="store_true")
    parser.add_argument("--known", default="")
    parser.add_argument("paths", nargs="+")
    args = parser.parse_args()
    if args.status:
        for path in args.paths:
            run_status(path)
        return 0
    return summary(args.paths, set(args.known.split()))


if __name__ == "__main__":
    sys.exit(main())

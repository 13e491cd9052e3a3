#!/usr/bin/env python3
# =============================================================================
# results.py : run status and regression summary from results files
# =============================================================================

import argparse
import os
import re
import sys
import xml.etree.ElementTree as ElementTree

# Messages of the assertion macros and of the simulators' own checks
ASSERTION_PATTERNS = [
    re.compile(r"assertion \S+ failed", re.IGNORECASE),
    re.compile(r"^%Error", re.MULTILINE),
    re.compile(r"Assertion failed", re.IGNORECASE),
    re.compile(r"^ERROR: ", re.MULTILINE),
]


def read_cases(path):
    """Returns [(name, ok, message)] from a JUnit results file."""
    tree = ElementTree.parse(path)
    cases = []
    for case in tree.iter("testcase"):
        name = case.get("name", "?")
        problem = None
        for tag in ("failure", "error"):
            node = case.find(tag)
            if node is not None:
                problem = "%s: %s" % (tag, (node.get("message") or node.text or "").strip()[:800])
        if case.find("skipped") is not None and problem is None:
            problem = "skipped"
        cases.append((name, problem is None, problem))
    return cases


def run_status(run_dir):
    """Decides one run folder and writes its status file."""
    results = os.path.join(run_dir, "results.xml")
    lines = []
    ok = True
    if not os.path.exists(results):
        ok = False
        lines.append("FAIL no results file")
        cases = []
    else:
        try:
            cases = read_cases(results)
        except ElementTree.ParseError as exc:
            cases = []
            ok = False
            lines.append("FAIL unreadable results file: %s" % exc)
    if os.path.exists(results) and not cases and ok:
        ok = False
        lines.append("FAIL no test ran")
    for name, case_ok, problem in cases:
        if not case_ok:
            ok = False
            lines.append("FAIL %s %s" % (name, problem))

    log = os.path.join(run_dir, "sim.log")
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            text = handle.read()
        for pattern in ASSERTION_PATTERNS:
            hit = pattern.search(text)
            if hit:
                ok = False
                start = text.rfind("\n", 0, hit.start()) + 1
                end = text.find("\n", hit.end())
                lines.append("FAIL simulator log: %s" % text[start:end].strip()[:800])
                break
    rc_path = os.path.join(run_dir, "sim.rc")
    if os.path.exists(rc_path):
        rc = open(rc_path).read().strip()
        if rc != "0":
            ok = False
            lines.append("FAIL simulator exit code %s" % rc)

    status = ["PASS"] if ok else lines
    with open(os.path.join(run_dir, "status"), "w") as handle:
        handle.write("\n".join(status) + "\n")
    name = os.path.basename(run_dir.rstrip("/"))
    print("%-44s %s" % (name, "PASS" if ok else "FAIL"))
    for line in lines if not ok else []:
        print("    " + line)


def summary(paths, known):
    passed = failed = known_failed = 0
    for path in paths:
        name = os.path.basename(path.rstrip("/"))
        status_file = os.path.join(path, "status")
        results = os.path.join(path, "results.xml")
        if os.path.exists(status_file):
            text = open(status_file).read().split("\n")
            ok = text[0] == "PASS"
            if ok:
                passed += 1
            elif name in known:
                known_failed += 1
                print("known issue: %s" % name)
            else:
                failed += 1
                print("failed: %s: %s" % (name, "; ".join(t for t in text if t)))
        elif os.path.exists(results):
            try:
                cases = read_cases(results)
            except ElementTree.ParseError:
                cases = []
            if not cases:
                failed += 1
                print("failed: %s: no test cases" % name)
            for case, case_ok, problem in cases:
                if case_ok:
                    passed += 1
                else:
                    failed += 1
                    print("failed: %s %s: %s" % (name, case, problem))
        else:
            failed += 1
            print("failed: %s: no results" % name)
    if known_failed:
        print("%d known issues failed, as listed in the test plan" % known_failed)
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

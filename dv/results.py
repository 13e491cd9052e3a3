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

# -----------------------------------------------------------------------------
# Stage and job times
# -----------------------------------------------------------------------------
CLOCK = re.compile(r"(\d+)m([\d.]+)s")


def job_times(folder):
    """(wall, cpu) seconds of one run folder, or None without a times file.

    The times file is the shell's times output after the simulator, whose
    second line holds the user and system time of the waited-for children.
    """
    try:
        with open(os.path.join(folder, "times")) as handle:
            lines = handle.read().splitlines()
        with open(os.path.join(folder, "seconds")) as handle:
            wall = float(handle.read().split()[0])
    except (OSError, IndexError, ValueError):
        return None
    clocks = CLOCK.findall(lines[1]) if len(lines) > 1 else []
    if len(clocks) != 2:
        return None
    cpu = sum(int(minutes) * 60 + float(seconds) for minutes, seconds in clocks)
    return wall, cpu


def stage_times(stage_dir, stages):
    """Table of the CI stages: result, wall and CPU minutes, summary line.

    Each stage leaves NAME.rc, NAME.time (start, end, real, user, system) and
    NAME.log. A stage without its rc or time file fails.
    """
    failed = []
    starts, ends, cpu_total = [], [], 0.0
    print("%-12s %-6s %9s %9s  %s" % ("stage", "result", "wall min", "CPU min", "last line"))
    for stage in stages:
        base = os.path.join(stage_dir, stage)
        try:
            with open(base + ".rc") as handle:
                code = int(handle.read().split()[0])
            with open(base + ".time") as handle:
                start, end, _real, user, system = (float(x) for x in handle.read().split()[:5])
        except (OSError, IndexError, ValueError):
            failed.append(stage)
            print("%-12s %-6s %9s %9s  %s" % (stage, "FAIL", "-", "-", "no exit code or time record"))
            continue
        last = ""
        try:
            with open(base + ".log", errors="replace") as handle:
                lines = [line.rstrip() for line in handle if line.strip()]
            last = lines[-1][:70] if lines else ""
        except OSError:
            pass
        starts.append(start)
        ends.append(end)
        cpu_total += user + system
        result = "pass" if code == 0 else "FAIL"
        if code:
            failed.append(stage)
        print("%-12s %-6s %9.1f %9.1f  %s" % (stage, result, (end - start) / 60,
                                              (user + system) / 60, last))
    if starts:
        print("%-12s %-6s %9.1f %9.1f" % ("ci", "FAIL" if failed else "pass",
                                          (max(ends) - min(starts)) / 60, cpu_total / 60))
    for stage in failed:
        print("ci: stage %s failed, log %s.log" % (stage, os.path.join(stage_dir, stage)))
        try:
            with open(os.path.join(stage_dir, stage + ".log"), errors="replace") as handle:
                for line in handle.readlines()[-15:]:
                    print("  " + line.rstrip())
        except OSError:
            pass
    return 1 if failed else 0


def list_jobs(roots, limit):
    """The simulation runs under the roots, longest processor time first."""
    jobs = []
    for root in roots:
        for folder, _dirs, files in os.walk(root):
            if "times" in files:
                measured = job_times(folder)
                if measured:
                    jobs.append((measured[1], measured[0], os.path.relpath(folder, root), root))
    jobs.sort(reverse=True)
    print("%9s %9s  %s" % ("CPU s", "wall s", "run"))
    for cpu, wall, name, root in jobs[:limit]:
        print("%9.0f %9.0f  %s" % (cpu, wall, os.path.join(os.path.basename(root.rstrip("/")), name)))
    print("%d runs, %.0f CPU s in all" % (len(jobs), sum(job[0] for job in jobs)))
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--status", action="store_true", help="decide each run folder")
    parser.add_argument("--summary", action="store_true", help="count cases over the folders")
    parser.add_argument("--known", default="", help="runs or run/case names")
    parser.add_argument("--pytest", action="append", default=[], help="folder of a pytest run")
    parser.add_argument("--stages", metavar="DIR", help="table of the CI stages in DIR")
    parser.add_argument("--jobs", action="store_true", help="runs under the folders by processor time")
    parser.add_argument("--limit", type=int, default=25, help="runs listed by --jobs")
    parser.add_argument("paths", nargs="*")
    args = parser.parse_args()
    if args.stages:
        return stage_times(args.stages, args.paths)
    if args.jobs:
        return list_jobs(args.paths, args.limit)
    if not args.paths and not args.pytest:
        parser.error("no folders given")
    if args.status:
        for path in args.paths:
            run_status(path)
        return 0
    return summary(args.paths, args.pytest, set(args.known.split()))


if __name__ == "__main__":
    sys.exit(main())

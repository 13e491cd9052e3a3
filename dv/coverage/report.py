#!/usr/bin/env python3
# =============================================================================
# report.py : per-file line, branch and cover-point coverage
# =============================================================================

import argparse
import fnmatch
import os
import re
import sys
from collections import defaultdict

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0

# Comments of Verilator's line points that mark one arm of a decision
ARM_COMMENTS = {"if", "else", "elsif", "case"}
BLOCK_COMMENTS = {"block"}
# Comments of Verilator's branch points: the arms of an if without else and of ?:
BRANCH_COMMENTS = {"if", "else", "cond_then", "cond_else"}

RECORD = re.compile(r"^C '((?:\x01[^\x02]+\x02[^\x01']*)+)' (\d+)$")
SPAN = re.compile(r"^\d+(-\d+)?$")
TOOL_SUMMARY = re.compile(r"^\s*(line|branch|user)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)\s*$")


class ParseError(Exception):
    pass


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
class Point:
    def __init__(self, path, line, column, kind, comment, span, hier):
        self.path = path
        self.line = line
        self.column = column
        self.kind = kind
        self.comment = comment
        self.span = span
        self.hiers = {hier}
        self.count = 0
        self.excluded = None

    @property
    def lines(self):
        if not self.span:
            return [self.line]
        result = []
        for part in self.span.split(","):
            if not SPAN.match(part):
                raise ParseError("%s:%d: span %r" % (self.path, self.line, self.span))
            low, _, high = part.partition("-")
            result.extend(range(int(low), int(high or low) + 1))
        return result

    @property
    def is_branch(self):
        if self.kind == "branch":
            return True
        return self.kind == "line" and self.comment in ARM_COMMENTS


def read_data(path):
    """Returns the points of a merged coverage file and the raw record
    totals per type, failing on any line that is not a record."""
    points = {}
    raw = defaultdict(lambda: [0, 0])
    with open(path, errors="strict") as handle:
        text = handle.read()
    lines = text.split("\n")
    if not lines or lines[0] != "# SystemC::Coverage-3":
        raise ParseError("%s: no coverage header" % path)
    for number, text_line in enumerate(lines[1:], start=2):
        if not text_line:
            continue
        match = RECORD.match(text_line)
        if not match:
            raise ParseError("%s:%d: unparsed line %r" % (path, number, text_line[:120]))
        keys = {}
        for field in match.group(1).split("\x01")[1:]:
            name, _, value = field.partition("\x02")
            keys[name] = value
        for name in ("f", "l", "t", "o", "page"):
            if name not in keys:
                raise ParseError("%s:%d: record without key %r" % (path, number, name))
        kind = keys["t"]
        comment = keys["o"]
        if kind == "line" and comment not in ARM_COMMENTS | BLOCK_COMMENTS:
            raise ParseError("%s:%d: line point of unknown kind %r" % (path, number, comment))
        if kind == "branch" and comment not in BRANCH_COMMENTS:
            raise ParseError("%s:%d: branch point of unknown kind %r" % (path, number, comment))
        if kind not in ("line", "branch", "user"):
            raise ParseError("%s:%d: point type %r not measured" % (path, number, kind))
        count = int(match.group(2))
        raw[kind][1] += 1
        raw[kind][0] += 1 if count else 0

        # Points of one source location are merged over instances and builds
        hier = keys.get("h", "")
        key = (keys["f"], int(keys["l"]), keys.get("n", ""), kind, comment, keys.get("S", ""))
        point = points.get(key)
        if point is None:
            point = Point(keys["f"], int(keys["l"]), keys.get("n", ""), kind, comment,
                          keys.get("S", ""), hier)
            points[key] = point
        point.hiers.add(hier)
        point.count += count
    return list(points.values()), raw


def tool_summary(log_path):
    """Totals that the coverage tool printed when it annotated the merged file."""
    totals = {}
    with open(log_path) as handle:
        for text_line in handle:
            match = TOOL_SUMMARY.match(text_line)
            if match:
                totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return totals


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
class Exclusion:
    """Points of one file, or of every file for '*', whose line holds TEXT,
    or lie from a line holding START to the next line holding END for
    'START .. END'. '(no points)' states that a file has none."""

    def __init__(self, number, file_name, text, reason):
        self.number = number
        self.file_name = file_name
        self.text = text
        self.reason = reason
        self.points = 0
        self.start, _, self.end = text.partition(" .. ")
        self.no_points = text == "(no points)"

    def lines(self, source):
        """Line numbers of one file that the exclusion covers."""
        result = set()
        inside = False
        for number, text_line in enumerate(source, start=1):
            if not inside and self.start in text_line:
                result.add(number)
                inside = bool(self.end)
            elif inside:
                result.add(number)
                if self.end in text_line:
                    inside = False
        if inside:
            raise ParseError("exclusion on line %d: no end %r" % (self.number, self.end))
        return result


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, text_line in enumerate(handle, start=1):
            stripped = text_line.strip()
            if not stripped or stripped.startswith("#"):
                continue
            fields = [field.strip() for field in stripped.split("|")]
            if len(fields) != 3 or not all(fields):
                raise ParseError("%s:%d: expected FILE | TEXT | REASON" % (path, number))
            exclusions.append(Exclusion(number, *fields))
    return exclusions


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="merged coverage file")
    parser.add_argument("--rtl", required=True, help="RTL folder")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--tool-log", required=True, help="output of the annotation step")
    parser.add_argument("--runs", nargs="*", default=[], help="run folders")
    parser.add_argument("--out", required=True, help="report folder")
    parser.add_argument("--files", default="*.sv", help="RTL files judged, as a shell pattern")
    parser.add_argument("--covers", choices=("required", "listed"), default="required",
                        help="whether a missed cover point fails")
    args = parser.parse_args()

    problems = []

    # Every run must have left its coverage file
    for run in args.runs:
        if not os.path.exists(os.path.join(run, "coverage.dat")):
            problems.append("run %s left no coverage.dat" % run)
    if not args.runs:
        problems.append("no runs given")

    try:
        points, raw = read_data(args.data)
        exclusions = read_exclusions(args.exclusions)
        totals = tool_summary(args.tool_log)
    except (OSError, ParseError, UnicodeDecodeError) as exc:
        print("coverage: %s" % exc)
        return 1

    # Record totals must agree with the coverage tool's own summary
    for kind in ("line", "branch", "user"):
        if kind not in totals:
            problems.append("coverage tool printed no %s total" % kind)
        elif tuple(raw[kind]) != totals[kind]:
            problems.append("%s points: %d/%d read, tool reports %d/%d"
                            % (kind, raw[kind][0], raw[kind][1], *totals[kind]))

    # Points of the RTL only
    all_files = sorted(name for name in os.listdir(args.rtl) if name.endswith(".sv"))
    rtl_files = [name for name in all_files if fnmatch.fnmatch(name, args.files)]
    sources = {}
    for name in all_files:
        with open(os.path.join(args.rtl, name)) as handle:
            sources[name] = handle.read().split("\n")
    rtl_root = os.path.realpath(args.rtl)
    by_file = defaultdict(list)
    for point in points:
        real = os.path.realpath(point.path)
        if os.path.dirname(real) != rtl_root:
            continue
        name = os.path.basename(real)
        if name not in sources:
            problems.append("points in %s, which is not an RTL source" % point.path)
            continue
        if name in rtl_files:
            by_file[name].append(point)

    # Exclusions of the files judged
    exclusions = [exclusion for exclusion in exclusions
                  if exclusion.file_name == "*" or exclusion.file_name not in sources
                  or exclusion.file_name in rtl_files]

    # Exclusions by source text of the point's own line
    for exclusion in exclusions:
        if exclusion.file_name != "*" and exclusion.file_name not in sources:
            problems.append("exclusion on line %d names no RTL file" % exclusion.number)
        if exclusion.no_points:
            if by_file.get(exclusion.file_name):
                problems.append("exclusion on line %d: %s has coverage points"
                                % (exclusion.number, exclusion.file_name))
            else:
                exclusion.points = 1
    for name, file_points in by_file.items():
        covered = []
        for exclusion in exclusions:
            if exclusion.file_name in ("*", name) and not exclusion.no_points:
                try:
                    covered.append((exclusion, exclusion.lines(sources[name])))
                except ParseError as exc:
                    problems.append(str(exc))
        for point in file_points:
            if point.line < 1 or point.line > len(sources[name]):
                problems.append("%s:%d: point beyond the end of the file" % (name, point.line))
                continue
            for exclusion, lines in covered:
                if point.line in lines:
                    point.excluded = exclusion
                    exclusion.points += 1
                    break
    for exclusion in exclusions:
        if exclusion.points == 0:
            problems.append("exclusion on line %d matches no point" % exclusion.number)

    # Lines and branches per file
    rows = []
    holes = []
    covers = []
    total = [0, 0, 0, 0, 0]
    for name in rtl_files:
        file_points = by_file.get(name, [])
        line_state = {}
        branches = [0, 0]
        excluded = 0
        for point in file_points:
            if point.kind == "user":
                covers.append((name, point))
                continue
            if point.excluded:
                excluded += 1
                continue
            if point.kind == "line":
                for number in point.lines:
                    line_state[number] = line_state.get(number, True) and point.count > 0
            if point.is_branch:
                branches[1] += 1
                if point.count:
                    branches[0] += 1
                else:
                    holes.append("%s:%d: branch %s never taken: %s"
                                 % (name, point.line, point.comment,
                                    sources[name][point.line - 1].strip()))
        lines_hit = sum(1 for state in line_state.values() if state)
        for number in sorted(line_state):
            if not line_state[number]:
                holes.append("%s:%d: line never run: %s"
                             % (name, number, sources[name][number - 1].strip()))
        if not file_points and not any(exclusion.no_points and exclusion.file_name == name
                                       for exclusion in exclusions):
            problems.append("%s has no coverage points" % name)
        rows.append((name, lines_hit, len(line_state), branches[0], branches[1], excluded))
        for index, value in enumerate((lines_hit, len(line_state), branches[0], branches[1],
                                       excluded)):
            total[index] += value

    # Per-file table
    out = []
    out.append("%-22s %15s %8s %15s %8s %9s" % ("File", "Lines", "%", "Branches", "%",
                                                 "Excluded"))
    for name, lines_hit, lines_total, branch_hit, branch_total, excluded in rows:
        line_pct = percent(lines_hit, lines_total)
        branch_pct = percent(branch_hit, branch_total)
        flag = ""
        if line_pct < LINE_LIMIT or branch_pct < BRANCH_LIMIT:
            flag = "  below %d%%" % LINE_LIMIT
            problems.append("%s below %d%%" % (name, LINE_LIMIT))
        out.append("%-22s %7d / %5d %7.1f%% %7d / %5d %7.1f%% %9d%s"
                   % (name, lines_hit, lines_total, line_pct, branch_hit, branch_total,
                      branch_pct, excluded, flag))
    out.append("%-22s %7d / %5d %7.1f%% %7d / %5d %7.1f%% %9d"
               % ("Total", total[0], total[1], percent(total[0], total[1]), total[2], total[3],
                  percent(total[2], total[3]), total[4]))
    if percent(total[0], total[1]) < LINE_LIMIT or percent(total[2], total[3]) < BRANCH_LIMIT:
        problems.append("total below %d%%" % LINE_LIMIT)

    # Cover points
    out.append("")
    out.append("%-22s %-32s %12s %10s" % ("File", "Cover point", "Count", "Result"))
    missed = 0
    for name, point in sorted(covers, key=lambda item: (item[0], item[1].line)):
        result = "hit" if point.count else "MISSED"
        if point.excluded:
            result = "excluded"
            if point.count:
                problems.append("excluded cover point %s was hit" % point.comment)
        elif not point.count:
            missed += 1
        out.append("%-22s %-32s %12d %10s" % (name, point.comment, point.count, result))
    excluded_covers = sum(1 for _, point in covers if point.excluded)
    out.append("%d of %d cover points hit, %d excluded"
               % (len(covers) - missed - excluded_covers, len(covers) - excluded_covers,
                  excluded_covers))
    if not covers:
        problems.append("no cover points found")
    if missed and args.covers == "required":
        problems.append("%d cover points missed" % missed)

    # Exclusions applied
    out.append("")
    for exclusion in exclusions:
        if exclusion.no_points:
            out.append("no points             %-18s %s" % (exclusion.file_name, exclusion.reason))
        else:
            out.append("excluded %4d points  %-18s %s" % (exclusion.points, exclusion.file_name,
                                                          exclusion.reason))

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "summary.txt"), "w") as handle:
        handle.write("\n".join(out) + "\n")
    with open(os.path.join(args.out, "holes.txt"), "w") as handle:
        handle.write("\n".join(holes) + "\n")

    print("\n".join(out))
    print("%d uncovered lines and branches listed in %s"
          % (len(holes), os.path.join(args.out, "holes.txt")))
    for problem in problems:
        print("coverage: FAIL %s" % problem)
    if not problems:
        print("coverage: PASS")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# usage: dv/coverage_report.py BUILD

import collections
import glob
import os
import re
import sys

LIMIT = 90.0
WAIVERS = "dv/coverage_waivers.txt"
TEST_PLAN = "doc/test_plan.rst"
COVER_NAME = re.compile(r"\bcover_[a-z0-9_]+\b")
# a cover point, or the module after a list of them, in the plan's tables
COVER_OR_MODULE = re.compile(r"\b(cover_[a-z0-9_]+)\b|\((mth_[a-z0-9_]+)\)")


def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, count = line[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            points.append((fields, int(count)))
    return points


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


# assertion-only code is excluded as a whole, every other exclusion is listed
def assertion_lines(path):
    lines = set()
    depth = 0
    with open(path, encoding="utf-8") as source:
        for number, text in enumerate(source, 1):
            code = text.strip()
            if code.startswith("`ifndef SYNTHESIS"):
                depth = 1
            elif depth and code.startswith(("`ifdef", "`ifndef")):
                depth += 1
            elif depth and code.startswith("`endif"):
                depth -= 1
                if depth == 0:
                    lines.add(number)
            if depth:
                lines.add(number)
    return lines


def read_waivers():
    waivers = []
    with open(WAIVERS, encoding="utf-8") as table:
        for text in table:
            if not text.strip() or text.startswith("#"):
                continue
            path, first, last, reason = (field.strip() for field in text.split("|"))
            waivers.append([path, first, last, reason, 0])
    return waivers


def waived_lines(waivers):
    lines = collections.defaultdict(set)
    for waiver in waivers:
        path, first, last = waiver[:3]
        with open(path, encoding="utf-8") as source:
            text = source.read().splitlines()
        # "a >> b" is the first line holding b after the one line holding a
        anchor, *steps = first.split(" >> ")
        starts = [number for number, line in enumerate(text, 1) if anchor in line]
        if len(starts) != 1:
            sys.exit(f"coverage: waiver start '{anchor}' found {len(starts)} times in {path}")
        for step in steps:
            starts = [next((number for number in range(starts[0], len(text) + 1)
                            if step in text[number - 1]), None)]
            if starts[0] is None:
                sys.exit(f"coverage: waiver start '{first}' not found in {path}")
        end = next((number for number in range(starts[0], len(text) + 1)
                    if last in text[number - 1]), None)
        if end is None:
            sys.exit(f"coverage: waiver end '{last}' not found in {path}")
        lines[path].update(range(starts[0], end + 1))
        waiver[4] = end - starts[0] + 1
    return lines


def plan_cover_points():
    named, open_points = [], set()
    in_open = False
    with open(TEST_PLAN, encoding="utf-8") as plan:
        previous = ""
        for text in plan:
            if re.match(r"^[-=~]{4,}\s*$", text):
                in_open = previous.strip().lower().startswith("open cover points")
            for name in COVER_NAME.findall(text):
                if name not in named:
                    named.append(name)
                if in_open:
                    open_points.add(name)
            previous = text
    return named, open_points


# cases and cover points of each row of the plan's tables
def plan_rows():
    rows, cells = [], []
    with open(TEST_PLAN, encoding="utf-8") as plan:
        for text in plan:
            if text.startswith("   * - "):
                cells = [text[7:]]
                rows.append(cells)
            elif text.startswith("     - ") and cells:
                cells.append(text[7:])
            elif text.startswith("       ") and cells:
                cells[-1] += text
            elif not text.strip():
                cells = []
    return [(set(re.findall(r"``([a-z0-9_]+)``", row[1])), row_points(row[2]))
            for row in rows if len(row) == 3]


# (name, module) of each cover point of a cell, the module being the one in
# parentheses after it, or None when the cell names none
def row_points(cell):
    points, waiting = [], []
    for name, module in COVER_OR_MODULE.findall(cell):
        if name:
            waiting.append(name)
        else:
            points += [(point, module) for point in waiting]
            waiting = []
    return points + [(point, None) for point in waiting]


def module_of(path):
    return os.path.splitext(os.path.basename(path))[0]


def case_of_runs(build):
    cases = {}
    for log in glob.glob(os.path.join(build, "logs", "*.log")):
        case = os.path.basename(log)[:-4]
        with open(log, encoding="utf-8", errors="replace") as text:
            for line in text:
                if line.startswith("coverage data: "):
                    cases[os.path.normpath(line.split(": ", 1)[1].strip())] = case
    return cases


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    build = sys.argv[1]
    waivers = read_waivers()
    waived = waived_lines(waivers)
    excluded = {}

    # line and branch points of rtl/, summed over builds and instances
    line_points = collections.defaultdict(int)
    branch_points = collections.defaultdict(int)
    cover_hits = collections.defaultdict(int)
    for fields, count in read_points(os.path.join(build, "merged.dat")):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        # the proofs' own cover statements, bound into some builds, are not the plan's
        if kind == "user" and path.startswith("rtl/"):
            cover_hits[(fields.get("o", ""), module_of(path))] += count
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        if path not in excluded:
            excluded[path] = assertion_lines(path) | waived.get(path, set())
        first = int(fields.get("l", "0"))
        if first in excluded[path]:
            continue
        key = (path, first, fields.get("n", ""), fields.get("o", ""))
        if kind == "line":
            line_points[key + (fields.get("S", ""),)] += count
        else:
            branch_points[key] += count

    # a line is covered when every point on it was hit
    line_state = collections.defaultdict(lambda: True)
    for (path, first, _, _, span), count in line_points.items():
        for line in span_lines(span, first) - excluded[path]:
            line_state[(path, line)] = line_state[(path, line)] and count > 0
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), hit in line_state.items():
        per_file[path][0] += hit
        per_file[path][1] += 1
    for (path, _, _, _), count in branch_points.items():
        per_file[path][2] += count > 0
        per_file[path][3] += 1

    print(f"{'file':28} {'lines':>16} {'branches':>16}")
    totals = [0, 0, 0, 0]
    for path in sorted(per_file):
        figures = per_file[path]
        totals = [total + figure for total, figure in zip(totals, figures)]
        print(f"{path:28} {percent(figures[0], figures[1]):6.1f}% {figures[0]:4}/{figures[1]:<4} "
              f"{percent(figures[2], figures[3]):6.1f}% {figures[2]:4}/{figures[3]:<4}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':28} {line_total:6.1f}% {totals[0]:4}/{totals[1]:<4} "
          f"{branch_total:6.1f}% {totals[2]:4}/{totals[3]:<4}")
    for path, first, last, reason, count in waivers:
        print(f"waived: {path} '{first}' to '{last}', {count} lines: {reason}")

    # cover points, with the cases that hit each
    cases = case_of_runs(build)
    hit_by = collections.defaultdict(set)
    for data in glob.glob(os.path.join(build, "data", "*.dat")):
        case = cases.get(os.path.normpath(data), os.path.basename(data))
        for fields, count in read_points(data):
            if fields.get("t") == "user" and fields.get("f", "").startswith("rtl/") and count:
                hit_by[(fields.get("o", ""), module_of(fields.get("f", "")))].add(case)
    named, open_points = plan_cover_points()
    in_rtl = {name for name, _ in cover_hits}
    points = set(cover_hits) | {(name, "") for name in named if name not in in_rtl}
    failed = []
    print("cover points:")
    for name, module in sorted(points):
        count = cover_hits.get((name, module), 0)
        cases = hit_by[(name, module)]
        where = ", ".join(sorted(cases)[:4]) + (" ..." if len(cases) > 4 else "")
        state = "open" if name in open_points else ("" if name in named else "not in plan")
        if name not in in_rtl:
            state = "missing from the RTL"
        print(f"  {name:34} {module:18} {count:10} {state:12} {where}")
        if name in named and name not in open_points and count == 0:
            failed.append(f"{name} ({module})" if module else name)

    # a cover point should be hit by one of the cases named with it
    for plan_cases, row in plan_rows():
        for name, module in row:
            cases = set().union(*(hit_by[point] for point in cover_hits
                                  if point[0] == name and module in (None, point[1])))
            if cases and not cases & plan_cases:
                print(f"plan: {name} is not hit by its cases {' '.join(sorted(plan_cases))}")

    # failed cases still count, and make test is the gate for them
    failed_cases = []
    for result in sorted(glob.glob(os.path.join(build, "results", "*"))):
        with open(result, encoding="utf-8") as text:
            if text.read().strip() != "pass":
                failed_cases.append(os.path.basename(result))
    if failed_cases:
        print("cases that failed in this run: " + " ".join(failed_cases))

    status = 0
    if line_total < LIMIT or branch_total < LIMIT:
        print(f"coverage: FAILED, lines {line_total:.1f}% and branches {branch_total:.1f}% "
              f"against {LIMIT:.0f}%")
        status = 1
    if failed:
        print("coverage: FAILED, cover points of the test plan never hit: " + " ".join(failed))
        status = 1
    if status == 0:
        print(f"coverage: lines {line_total:.1f}%, branches {branch_total:.1f}%, "
              f"{len(named) - len(open_points)} cover points of the test plan hit, "
              f"{len(open_points)} open")
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Coverage summary of the RTL"""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged", help="merged coverage data")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--scope", default="rtl/")
    parser.add_argument("--out", required=True, help="folder for the reports")
    parser.add_argument("--areas", type=int, default=10)
    parser.add_argument("--plan-covers", default="dv/tb/tb_evb_cover.sv",
                        help="source of the test plan's cover points")
    parser.add_argument("--no-plan-covers", action="store_true",
                        help="the data holds no top-level run, so skip the plan's points")
    return parser.parse_args()


# Read the points of a coverage data file as (fields, count)
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for line in data:
            if not line.startswith("C '"):
                continue
            key, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in key[3:].split("\x01"):
                name, _, value = item.partition("\x02")
                if name:
                    fields[name] = value
            points.append((fields, int(count)))
    return points


# Expand a line set such as 54-60,63,85-87
def line_set(text, default):
    lines = set()
    for part in filter(None, (text or "").split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {default}


# Read the exclusions as (file pattern, selector, reason), and the cover
# points that may stay unhit as (name pattern, reason)
def read_exclusions(path):
    rules = []
    cover_rules = []
    with open(path, encoding="utf-8") as listing:
        for number, line in enumerate(listing, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            parts = line.split(None, 2)
            if len(parts) < 3:
                sys.exit(f"{path}:{number}: an exclusion needs a file, lines and a reason")
            where = f"{path}:{number}"
            if parts[0] == "cover":
                cover_rules.append({"name": parts[1], "reason": parts[2], "where": where})
                continue
            rules.append({"file": parts[0], "select": parts[1], "reason": parts[2],
                          "where": where, "lines": 0, "branches": 0})
    return rules, cover_rules


# Find the reason a cover point may stay unhit
def cover_reason(name, cover_rules):
    for rule in cover_rules:
        if fnmatch.fnmatch(name, rule["name"]):
            return rule["reason"]
    return None


# Pick the lines of one source file that a selector names
def selected_lines(select, source):
    if select == "*":
        return set(range(1, len(source) + 1))
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", select)
    if match:
        return set(range(int(match[1]), int(match[2] or match[1]) + 1))
    match = re.fullmatch(r"/(.+)/,/(.+)/", select)
    if match:
        start, end = re.compile(match[1]), re.compile(match[2])
        lines, inside = set(), False
        for number, text in enumerate(source, 1):
            if inside or start.search(text):
                lines.add(number)
                inside = not (inside and end.search(text))
        return lines
    match = re.fullmatch(r"/(.+)/", select)
    if match:
        pattern = re.compile(match[1])
        return {n for n, text in enumerate(source, 1) if pattern.search(text)}
    sys.exit(f"unknown line selector {select}")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    args = parse_args()
    rules, cover_rules = read_exclusions(args.exclusions)

    # Collapse instances so that a point counts once per source position
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    plan_covers = defaultdict(int)
    bench_covers = defaultdict(int)
    for fields, count in read_points(args.merged):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user" and path == args.plan_covers:
            plan_covers[fields.get("o", "")] += count
            continue
        if kind == "covergroup" or (kind == "user" and not path.startswith(args.scope)):
            bench_covers[fields.get("h", "")] += count
            continue
        if not path.startswith(args.scope):
            continue
        line = int(fields.get("l", "0"))
        if kind == "user":
            covers[(path, line, fields.get("o", ""))] += count
            continue
        if kind not in ("line", "branch"):
            continue
        for number in line_set(fields.get("S"), line):
            lines[(path, number)] = max(lines[(path, number)], count)
        if kind == "branch":
            key = (path, line, int(fields.get("n", "0")), fields.get("o", ""))
            branches[key] += count
    if not lines:
        sys.exit(f"no coverage points under {args.scope} in {args.merged}")
    if not plan_covers and not args.no_plan_covers:
        sys.exit(f"no cover points of {args.plan_covers} in {args.merged}")

    # Apply the exclusions
    sources = {}
    for path in {key[0] for key in lines}:
        with open(path, encoding="utf-8", errors="replace") as source:
            sources[path] = source.read().splitlines()
    excluded = defaultdict(set)
    for rule in rules:
        for path, source in sources.items():
            if fnmatch.fnmatch(path, rule["file"]):
                chosen = selected_lines(rule["select"], source)
                rule["lines"] += sum((path, n) in lines for n in chosen)
                rule["branches"] += sum(1 for key in branches
                                        if key[0] == path and key[1] in chosen)
                excluded[path] |= chosen
    lines = {k: v for k, v in lines.items() if k[1] not in excluded[k[0]]}
    branches = {k: v for k, v in branches.items() if k[1] not in excluded[k[0]]}

    # Sum per file
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in lines.items():
        per_file[path][0] += count > 0
        per_file[path][1] += 1
    for (path, *_), count in branches.items():
        per_file[path][2] += count > 0
        per_file[path][3] += 1
    line_hit = sum(v[0] for v in per_file.values())
    line_total = sum(v[1] for v in per_file.values())
    branch_hit = sum(v[2] for v in per_file.values())
    branch_total = sum(v[3] for v in per_file.values())

    # Find the uncovered areas, runs of instrumented lines with a missed line
    # or branch
    missed_branches = defaultdict(int)
    for (path, line, *_), count in branches.items():
        missed_branches[(path, line)] += count == 0
    areas = []
    for path in sorted(per_file):
        numbers = sorted(n for (p, n) in lines if p == path)
        run = []
        for number in numbers + [None]:
            if number is not None and (lines[(path, number)] == 0
                                       or missed_branches[(path, number)]):
                run.append(number)
                continue
            if run:
                count = sum(lines[(path, n)] == 0 for n in run)
                missed = sum(missed_branches[(path, n)] for n in run)
                source = sources[path]
                text = source[run[0] - 1].strip() if run[0] <= len(source) else ""
                areas.append((count + missed, path, run[0], run[-1], count, missed, text))
                run = []
    areas.sort(key=lambda area: (-area[0], area[1], area[2]))

    # Write the reports
    report = []
    report.append(f"line coverage   {percent(line_hit, line_total):5.1f}% "
                  f"({line_hit}/{line_total}), target {LINE_TARGET:.0f}%")
    report.append(f"branch coverage {percent(branch_hit, branch_total):5.1f}% "
                  f"({branch_hit}/{branch_total}), target {BRANCH_TARGET:.0f}%")
    cover_hit = sum(count > 0 for count in covers.values())
    report.append(f"cover points    {cover_hit}/{len(covers)} hit in the RTL")
    plan_hit = sum(count > 0 for count in plan_covers.values())
    report.append(f"                {plan_hit}/{len(plan_covers)} of the test plan hit")
    bench_hit = sum(count > 0 for count in bench_covers.values())
    report.append(f"                {bench_hit}/{len(bench_covers)} hit in the checkers")
    report.append("")
    report.append(f"{'file':32} {'lines':>16} {'branches':>16}")
    weakest = sorted(per_file.items(),
                     key=lambda item: (min(percent(*item[1][0:2]), percent(*item[1][2:4])),
                                       item[0]))
    for path, (lh, lt, bh, bt) in weakest:
        report.append(f"{path:32} {percent(lh, lt):5.1f}% {lh:4}/{lt:<4} "
                      f"{percent(bh, bt):5.1f}% {bh:4}/{bt:<4}")
    report.append("")
    report.append("cover points")
    unexplained = []
    for (path, line, name), count in sorted(covers.items()):
        reason = None if count else cover_reason(name, cover_rules)
        label = "hit " if count else ("miss" if reason else "MISS")
        report.append(f"  {label} {count:>9}  {name} ({path}:{line})"
                      + (f", {reason}" if reason else ""))
        if not count and not reason:
            unexplained.append(name)
    report.append("")
    report.append("cover points of the test plan")
    for name, count in sorted(plan_covers.items()):
        reason = None if count else cover_reason(name, cover_rules)
        label = "hit " if count else ("miss" if reason else "MISS")
        report.append(f"  {label} {count:>9}  {name}" + (f", {reason}" if reason else ""))
        if not count and not reason:
            unexplained.append(name)
    report.append("")
    report.append("cover points of the checkers")
    for name, count in sorted(bench_covers.items()):
        report.append(f"  {'hit ' if count else 'miss'} {count:>9}  {name}")
    report.append("")
    report.append("exclusions (lines, branches left out)")
    for rule in rules:
        report.append(f"  {rule['file']} {rule['select']}: {rule['lines']} lines, "
                      f"{rule['branches']} branches, {rule['reason']}")
    with open(f"{args.out}/summary.txt", "w", encoding="utf-8") as summary:
        summary.write("\n".join(report) + "\n")
    with open(f"{args.out}/uncovered.txt", "w", encoding="utf-8") as listing:
        listing.write("size file:lines (uncovered lines, branches) first line\n")
        for size, path, first, last, count, missed, text in areas:
            listing.write(f"{size:4} {path}:{first}-{last} ({count}, {missed}) {text}\n")

    # Print the summary and the largest gaps
    print("\n".join(report))
    print("")
    print(f"largest uncovered areas (all {len(areas)} in {args.out}/uncovered.txt)")
    for size, path, first, last, count, missed, text in areas[:args.areas]:
        print(f"  {path}:{first}-{last}  {count} lines, {missed} branches  {text[:60]}")
    for rule in rules:
        if rule["lines"] == 0 and rule["branches"] == 0:
            print(f"warning: exclusion at {rule['where']} matches no coverage point")

    # Check the targets
    failures = []
    if percent(line_hit, line_total) < LINE_TARGET:
        failures.append(f"line coverage below {LINE_TARGET:.0f}%")
    if percent(branch_hit, branch_total) < BRANCH_TARGET:
        failures.append(f"branch coverage below {BRANCH_TARGET:.0f}%")
    for name in unexplained:
        failures.append(f"cover point {name} missed without a reason")
    for failure in failures:
        print(f"FAILED: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

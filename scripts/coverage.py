#!/usr/bin/env python3
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path


def read_points(path):
    points = []
    for text in Path(path).read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_span(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_exclusions(path):
    exclusions = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, 3)
        if len(parts) < 4:
            sys.exit(f"{path}:{number}: expected file, lines, kind and reason")
        name, span, kind, reason = parts
        exclusions.append((name, line_span(span), kind, reason))
    return exclusions


def excluded(exclusions, name, line, kind):
    return [
        index for index, (rule_name, lines, rule_kind, _) in enumerate(exclusions)
        if name == rule_name and line in lines and rule_kind in (kind, "all")
    ]


def in_scope(name):
    return (
        name.startswith("rtl/")
        and not name.startswith("rtl/macros/")
        and not name.endswith("_checker.sv")
        and not name.endswith("_bind.sv")
    )


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="merged coverage data file")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-module", required=True,
                        help="source of the test plan cover properties")
    parser.add_argument("--missing", action="append", default=[],
                        help="test whose data is missing because it failed")
    parser.add_argument("--goal", type=float, default=90.0)
    parser.add_argument("--list-missed", action="store_true")
    args = parser.parse_args()

    points = read_points(args.data)
    exclusions = read_exclusions(args.exclusions)

    # merge instances by source position
    lines = defaultdict(int)
    branches = defaultdict(int)
    raw_lines = defaultdict(int)
    raw_branches = defaultdict(int)
    users = defaultdict(int)
    excluded_count = {"line": 0, "branch": 0}
    rule_points = defaultdict(int)
    rule_hits = defaultdict(list)
    for point in points:
        name = point.get("f", "")
        kind = point.get("t", "")
        if kind == "user":
            users[point.get("o", "")] += point["count"]
            continue
        if not in_scope(name):
            continue
        if kind == "line":
            for line in line_span(point.get("S", point.get("l", ""))):
                raw_lines[(name, line)] += point["count"]
                rules = excluded(exclusions, name, line, "line")
                for index in rules:
                    rule_points[index] += 1
                    if point["count"]:
                        rule_hits[index].append(f"{name}:{line} line")
                if rules:
                    excluded_count["line"] += 1
                    continue
                lines[(name, line)] += point["count"]
        elif kind == "branch":
            line = int(point["l"])
            key = (name, line, point.get("n", ""), point.get("o", ""))
            raw_branches[key] += point["count"]
            rules = excluded(exclusions, name, line, point.get("o", ""))
            for index in rules:
                rule_points[index] += 1
                if point["count"]:
                    rule_hits[index].append(f"{name}:{line} {point.get('o', '')}")
            if rules:
                excluded_count["branch"] += 1
                continue
            key = (name, line, point.get("n", ""), point.get("o", ""))
            branches[key] += point["count"]

    # unit table
    table = defaultdict(lambda: [0, 0, 0, 0])
    for (name, _), count in lines.items():
        row = table[unit_of(name)]
        row[1] += 1
        row[0] += count > 0
    for (name, *_), count in branches.items():
        row = table[unit_of(name)]
        row[3] += 1
        row[2] += count > 0
    total = [sum(row[i] for row in table.values()) for i in range(4)]

    print(f"{'unit':8} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    for unit in sorted(table):
        row = table[unit]
        print(f"{unit:8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):6.1f}% "
              f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):7.1f}%")
    line_total = percent(total[0], total[1])
    branch_total = percent(total[2], total[3])
    print(f"{'total':8} {total[0]:>7}/{total[1]:<7} {line_total:6.1f}% "
          f"{total[2]:>7}/{total[3]:<7} {branch_total:7.1f}%")
    raw_line_hits = sum(count > 0 for count in raw_lines.values())
    raw_branch_hits = sum(count > 0 for count in raw_branches.values())
    print(f"{'no excl.':8} {raw_line_hits:>7}/{len(raw_lines):<7} "
          f"{percent(raw_line_hits, len(raw_lines)):6.1f}% "
          f"{raw_branch_hits:>7}/{len(raw_branches):<7} "
          f"{percent(raw_branch_hits, len(raw_branches)):7.1f}%")
    print(f"excluded: {excluded_count['line']} line points, "
          f"{excluded_count['branch']} branch points, {len(exclusions)} rules")

    if args.list_missed:
        for (name, line), count in sorted(lines.items()):
            if count == 0:
                print(f"missed line {name}:{line}")
        for (name, line, column, comment), count in sorted(branches.items()):
            if count == 0:
                print(f"missed branch {name}:{line}:{column} {comment}")

    # test plan cover points, by label in the cover module
    source = Path(args.cover_module).read_text()
    plan = re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", source, re.MULTILINE)
    missed = []
    for label in plan:
        hits = sum(count for comment, count in users.items()
                   if comment == label or comment.endswith("." + label))
        print(f"cover {label:32} {hits:>8}")
        if hits == 0:
            missed.append(label)
    if not plan:
        missed.append("(no cover points found)")

    # An exclusion must match points, and none of them may be hit, because either
    # means that its lines have moved or that its reason no longer holds.
    stale = []
    for index, (name, rule_lines, rule_kind, _) in enumerate(exclusions):
        first, last = min(rule_lines), max(rule_lines)
        span = f"{first}-{last}" if last > first else f"{first}"
        if not rule_points[index]:
            stale.append(f"{name} {span} {rule_kind}: no coverage point")
        for where in sorted(set(rule_hits[index])):
            stale.append(f"{name} {span} {rule_kind}: {where} hit")

    failed = False
    if stale:
        for text in stale:
            print(f"exclusion not valid: {text}")
        failed = True
    if args.missing:
        print("tests without data: " + " ".join(args.missing))
        failed = True
    if line_total < args.goal or branch_total < args.goal:
        print(f"line or branch coverage under {args.goal:.0f}%")
        failed = True
    if missed:
        print("cover points missed: " + " ".join(missed))
        failed = True
    print("coverage: FAIL" if failed else "coverage: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

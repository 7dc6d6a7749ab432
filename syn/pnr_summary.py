#!/usr/bin/env python3
"""Layout figures of one unit as a summary line, or of many units as one table."""

import argparse
import glob
import json
import math
import os
import re
import sys

SLACKS = ("setup_WC", "setup_BC", "hold_WC", "hold_BC")
COUNTS = ("cells", "macros", "nets", "unrouted")
# sta reports this slack when a corner has no path of the check
NO_PATH_SLACK = 1e29


def find_one(flow, pattern):
    paths = sorted(glob.glob(os.path.join(flow, pattern)))
    return paths[0] if paths else None


def route_drc_count(flow, failures):
    path = find_one(flow, "logs/*/*/*/5_2_route.json")
    if path is None:
        failures.append("no detailed-route metrics (5_2_route.json)")
        return None
    try:
        metrics = json.load(open(path))
    except ValueError:
        failures.append("unparsed %s" % path)
        return None
    for key, value in metrics.items():
        if key.endswith("route__drc_errors"):
            try:
                return int(value)
            except (TypeError, ValueError):
                break
    failures.append("no DRC count in %s" % path)
    return None


# wall time and peak memory of the flow steps whose logs match the pattern
def step_figures(pattern):
    seconds = 0.0
    peak = 0
    for path in glob.glob(pattern):
        for line in open(path, errors="replace"):
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(memory))
    return seconds, peak


def run_figures(flow, failures):
    path = os.path.join(flow, "seconds.txt")
    if not os.path.exists(path):
        failures.append("no seconds.txt")
        seconds = "unknown"
    else:
        seconds = open(path).read().strip() + "s"
    peak_path = os.path.join(flow, "peak_kb.txt")
    peak = re.findall(r"^(\d+)$", open(peak_path).read(), re.M) if os.path.exists(peak_path) else []
    run = "time=%s peak=%s" % (seconds, "%.1fGB" % (int(peak[-1]) / 1e6) if peak else "unknown")
    # a rerun redoes only stale steps, so the steps' own logs give the whole flow
    step_seconds, step_peak = step_figures(os.path.join(flow, "logs/*/*/*/*.log"))
    run += " steps=%.0fs step_peak=%.1fGB" % (step_seconds, step_peak / 1e6)
    return run


# The figures of syn/pnr_report.tcl, each field checked, so that a field the report
# lost never reads as zero.
def report_figures(flow, failures):
    path = find_one(flow, "reports/*/*/*/pnr_summary.txt")
    if path is None:
        failures.append("no final report (pnr_summary.txt)")
        return {}
    figures = {}
    for item in open(path).read().split():
        if "=" not in item:
            failures.append("unparsed %r in %s" % (item, path))
            continue
        key, value = item.split("=", 1)
        figures[key] = value
    parsed = {}
    for key in COUNTS:
        try:
            parsed[key] = int(figures[key])
        except KeyError:
            failures.append("no %s in %s" % (key, path))
        except ValueError:
            failures.append("unparsed %s=%s in %s" % (key, figures[key], path))
    for key in SLACKS + ("area",):
        try:
            value = float(figures[key])
        except KeyError:
            failures.append("no %s in %s" % (key, path))
            continue
        except ValueError:
            failures.append("unparsed %s=%s in %s" % (key, figures[key], path))
            continue
        if math.isnan(value) or abs(value) >= NO_PATH_SLACK:
            failures.append("%s=%s is no figure" % (key, figures[key]))
            continue
        parsed[key] = value
    return parsed


def summarize(args):
    failures = []
    run = run_figures(args.flow, failures)
    if args.status != 0:
        failures.append("flow stopped with status %d, see %s/flow.log" % (args.status, args.flow))
    figures = report_figures(args.flow, failures)
    drc = route_drc_count(args.flow, failures)
    if drc is not None:
        figures["drc"] = drc

    for key in SLACKS:
        if key in figures and figures[key] < 0:
            failures.append("%s below zero" % key)
    if figures.get("unrouted", 0) != 0:
        failures.append("unrouted nets")
    if figures.get("drc", 0) != 0:
        failures.append("DRC violations")

    text = " ".join("%s=%s" % (key, format_value(figures[key]))
                    for key in COUNTS + SLACKS + ("area", "drc") if key in figures)
    verdict = "FAIL" if failures else "PASS"
    line = " ".join(filter(None, [verdict, args.unit, "z=%d" % args.size, text, run]))
    if failures:
        line += " failed: " + "; ".join(failures)
    print(line)
    return 1 if failures else 0


def format_value(value):
    return "%.1f" % value if isinstance(value, float) else str(value)


TABLE_COLUMNS = ("Unit", "Z", "Routed nets", "DRC", "Setup WC / BC (ps)", "Hold WC / BC (ps)",
                 "Cells", "Macros", "Area (um2)", "Result")


# The verdict, the figures and the failure reason of a one-line summary, or the failure
# when the file is missing or unparsed. The reason is split off first, so that its text
# is never read as figures.
def read_summary(name, path):
    if not os.path.exists(path):
        return None, "FAIL %s: no summary at %s" % (name, path)
    lines = [line for line in open(path).read().splitlines() if line.strip()]
    if len(lines) != 1:
        return None, "FAIL %s: %d lines in %s, one expected" % (name, len(lines), path)
    text, _, reason = lines[0].partition(" failed: ")
    fields = text.split()
    if len(fields) < 2 or fields[0] not in ("PASS", "FAIL") or fields[1] != name:
        return None, "FAIL %s: unparsed summary %s" % (name, path)
    figures = dict(item.split("=", 1) for item in fields[2:] if "=" in item)
    return (fields[0], figures, reason), None


def table_row(unit, path):
    summary, failure = read_summary(unit, path)
    if summary is None:
        return None, failure
    verdict, figures, reason = summary
    missing = [key for key in ("z",) + COUNTS + SLACKS + ("area", "drc") if key not in figures]
    if missing:
        reason = reason or "no " + ", ".join(missing)
        return None, "FAIL %s: %s" % (unit, reason)

    def value(key):
        return figures[key]

    row = (unit, value("z"), "%s unrouted of %s" % (value("unrouted"), value("nets")), value("drc"),
           "%s / %s" % (value("setup_WC"), value("setup_BC")), "%s / %s" % (value("hold_WC"), value("hold_BC")),
           value("cells"), value("macros"), value("area"), verdict)
    return row, "FAIL %s: %s" % (unit, reason) if verdict == "FAIL" else None


# one table over the summaries of entries NAME=PATH, the last column of a row its verdict
def print_table(entries, table_row, columns, tool, noun):
    rows = []
    failures = []
    for entry in entries:
        name, path = entry.split("=", 1)
        row, failure = table_row(name, path)
        if row:
            rows.append(row)
        if failure:
            failures.append(failure)
    if rows:
        widths = [max(len(str(row[i])) for row in [columns] + rows) for i in range(len(columns))]
        for row in [columns] + rows:
            print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    for failure in failures:
        print(failure)
    passed = sum(1 for row in rows if row[-1] == "PASS")
    print("%s: %d of %d %s pass" % (tool, passed, len(entries), noun))
    return 1 if failures or passed != len(entries) else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit")
    parser.add_argument("--size", type=int)
    parser.add_argument("--flow")
    parser.add_argument("--status", type=int)
    parser.add_argument("--table", nargs="+", metavar="UNIT=SUMMARY",
                        help="one table over the summary lines of these units")
    args = parser.parse_args()
    if args.table:
        return print_table(args.table, table_row, TABLE_COLUMNS, "pnr", "units")
    if None in (args.unit, args.size, args.flow, args.status):
        parser.error("--unit, --size, --flow and --status are needed without --table")
    return summarize(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Print one line of layout figures for a unit and PASS or FAIL against the layout criteria."""

import argparse
import glob
import json
import os
import re


def find_one(flow, pattern):
    paths = sorted(glob.glob(os.path.join(flow, pattern)))
    return paths[0] if paths else None


def route_drc_count(flow):
    path = find_one(flow, "logs/*/*/*/5_2_route.json")
    if path:
        metrics = json.load(open(path))
        for key, value in metrics.items():
            if key.endswith("route__drc_errors"):
                return int(value)
    return None


def step_figures(flow):
    seconds = 0.0
    peak = 0
    for path in glob.glob(os.path.join(flow, "logs/*/*/*/*.log")):
        for line in open(path, errors="replace"):
            match = re.match(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB", line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak = max(peak, int(memory))
    return seconds, peak


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True)
    parser.add_argument("--status", type=int, required=True)
    args = parser.parse_args()

    seconds = open(os.path.join(args.flow, "seconds.txt")).read().strip()
    peak_path = os.path.join(args.flow, "peak_kb.txt")
    peak = re.findall(r"^(\d+)$", open(peak_path).read(), re.M) if os.path.exists(peak_path) else []
    run = "time=%ss peak=%.1fGB" % (seconds, int(peak[-1]) / 1e6 if peak else float("nan"))
    # a rerun redoes only stale steps, so the steps' own logs give the whole flow
    step_seconds, step_peak = step_figures(args.flow)
    run += " steps=%.0fs step_peak=%.1fGB" % (step_seconds, step_peak / 1e6)

    summary = find_one(args.flow, "reports/*/*/*/pnr_summary.txt")
    if args.status != 0 or summary is None:
        print("FAIL %s flow stopped (status %d, see %s/flow.log) %s" % (args.unit, args.status, args.flow, run))
        return

    figures = dict(item.split("=", 1) for item in open(summary).read().split())
    drc = route_drc_count(args.flow)
    failures = []
    for key, value in figures.items():
        if key.startswith(("setup_", "hold_")) and float(value) < 0:
            failures.append(key)
    if int(figures["unrouted"]) != 0:
        failures.append("unrouted")
    if drc is None or drc != 0:
        failures.append("drc")
    verdict = "FAIL" if failures else "PASS"
    text = " ".join("%s=%s" % item for item in figures.items())
    print("%s %s %s drc=%s %s%s" % (verdict, args.unit, text, "unknown" if drc is None else drc, run,
                                     " failed: " + ",".join(failures) if failures else ""))


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Synthesis and floorplan figures of one layout part as a summary line, or of many parts as one table."""

import argparse
import glob
import json
import os
import re
import sys

from pnr_summary import NO_PATH_SLACK, print_table, read_summary, step_figures

# cells that one layout takes
CELL_LIMIT = 40000


def find_one(flow, pattern, failures):
    paths = sorted(glob.glob(os.path.join(flow, pattern)))
    if len(paths) != 1:
        failures.append("%d files match %s, one expected" % (len(paths), pattern))
        return None
    return paths[0]


# The last cell count of the report is that of the whole design, followed by one line
# for each cell type. Types outside the standard-cell library are macros and blocks.
def synthesis_figures(flow, failures):
    path = find_one(flow, "reports/*/*/*/synth_stat.txt", failures)
    if path is None:
        return {}
    lines = open(path).read().splitlines()
    starts = [i for i, line in enumerate(lines) if re.match(r"^\s+\d+\s+\S+\s+cells$", line)]
    if not starts:
        failures.append("no cell count in %s" % path)
        return {}
    total = int(lines[starts[-1]].split()[0])
    macros = {}
    for line in lines[starts[-1] + 1:]:
        fields = line.split()
        if len(fields) != 3 or not fields[0].isdigit() or fields[2] == "submodules":
            break
        if "_ASAP7_" not in fields[2]:
            macros[fields[2]] = int(fields[0])
    return {"cells": total - sum(macros.values()), "macros": macros}


def floorplan_figures(flow, failures):
    figures = {}
    path = find_one(flow, "logs/*/*/*/2_1_floorplan.json", failures)
    if path is None:
        return figures
    try:
        metrics = json.load(open(path))
    except ValueError:
        failures.append("unparsed %s" % path)
        return figures
    keys = {
        "fp_cells": "floorplan__design__instance__count__stdcell",
        "fp_macros": "floorplan__design__instance__count__macros",
        "util": "floorplan__design__instance__utilization",
        "die": "floorplan__design__die__area",
        "setup": "floorplan__timing__setup__ws",
        "hold": "floorplan__timing__hold__ws",
    }
    for name, key in keys.items():
        if key not in metrics:
            failures.append("no %s in %s" % (key, path))
            continue
        value = float(metrics[key])
        if name in ("setup", "hold") and abs(value) >= NO_PATH_SLACK:
            failures.append("%s slack %s is no figure" % (name, metrics[key]))
            continue
        figures[name] = value
    # The parent's results hold links to those of its blocks, so the floorplan is
    # looked for under the folder names of the part's own log.
    platform, nickname, variant = os.path.relpath(os.path.dirname(path), os.path.join(flow, "logs")).split(os.sep)
    if not os.path.exists(os.path.join(flow, "results", platform, nickname, variant, "2_floorplan.odb")):
        failures.append("no 2_floorplan.odb")
    # a rerun redoes only stale steps, so the steps' own logs give the whole run
    seconds, peak = step_figures(os.path.join(os.path.dirname(path), "*.log"))
    figures["steps"] = "steps=%.0fs step_peak=%.1fGB" % (seconds, peak / 1e6)
    return figures


def run_figures(flow, stem, failures):
    texts = []
    for name, unit in (("seconds", "s"), ("peak_kb", "")):
        path = os.path.join(flow, "%s%s.txt" % (stem, name))
        values = re.findall(r"^(\d+)$", open(path).read(), re.M) if os.path.exists(path) else []
        if not values:
            failures.append("no %s" % os.path.basename(path))
            texts.append("unknown")
        elif name == "peak_kb":
            texts.append("%.1fGB" % (int(values[-1]) / 1e6))
        else:
            texts.append(values[-1] + unit)
    return "time=%s peak=%s" % tuple(texts)


def summarize(args):
    failures = []
    if args.status != 0:
        failures.append("flow stopped with status %d, see %s/%sflow.log" % (args.status, args.flow, args.stem))
    synthesis = synthesis_figures(args.flow, failures)
    floorplan = floorplan_figures(args.flow, failures)
    run = run_figures(args.flow, args.stem, failures)
    if synthesis.get("cells", 0) >= CELL_LIMIT:
        failures.append("%d cells, not under %d" % (synthesis["cells"], CELL_LIMIT))

    fields = []
    if "cells" in synthesis:
        fields.append("cells=%d" % synthesis["cells"])
        fields.append("macros=%d" % sum(synthesis["macros"].values()))
        fields.append("types=" + (",".join("%sx%d" % item for item in sorted(synthesis["macros"].items())) or "-"))
    for name in ("fp_cells", "fp_macros"):
        if name in floorplan:
            fields.append("%s=%d" % (name, floorplan[name]))
    if "die" in floorplan:
        fields.append("die=%.0f" % floorplan["die"])
    if "util" in floorplan:
        fields.append("util=%.1f" % (100 * floorplan["util"]))
    for name in ("setup", "hold"):
        if name in floorplan:
            fields.append("%s=%.1f" % (name, floorplan[name]))
    if "steps" in floorplan:
        run += " " + floorplan["steps"]
    verdict = "FAIL" if failures else "PASS"
    line = " ".join([verdict, args.part, "z=%d" % args.size] + fields + [run])
    if failures:
        line += " failed: " + "; ".join(failures)
    print(line)
    return 1 if failures else 0


TABLE_COLUMNS = ("Part", "Z", "Cells", "Macros", "Floorplan cells", "Die (um2)", "Utilization (%)",
                 "Setup / hold (ps)", "Run time, peak", "Step time, peak", "Result")


def table_row(part, path):
    summary, failure = read_summary(part, path)
    if summary is None:
        return None, failure
    verdict, figures, reason = summary

    def value(key):
        return figures.get(key, "-")

    macros = value("macros")
    if value("types") not in ("-", ""):
        macros += " (%s)" % value("types").replace(",", ", ")
    row = (part, value("z"), value("cells"), macros, value("fp_cells"), value("die"), value("util"),
           "%s / %s" % (value("setup"), value("hold")), "%s, %s" % (value("time"), value("peak")),
           "%s, %s" % (value("steps"), value("step_peak")), verdict)
    return row, "FAIL %s: %s" % (part, reason) if verdict == "FAIL" else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--part")
    parser.add_argument("--size", type=int)
    parser.add_argument("--flow")
    parser.add_argument("--status", type=int)
    parser.add_argument("--stem", default="", help="prefix of the run's log, time and peak files")
    parser.add_argument("--table", nargs="+", metavar="PART=SUMMARY",
                        help="one table over the summary lines of these parts")
    args = parser.parse_args()
    if args.table:
        return print_table(args.table, table_row, TABLE_COLUMNS, "floorplan", "parts")
    if None in (args.part, args.size, args.flow, args.status):
        parser.error("--part, --size, --flow and --status are needed without --table")
    return summarize(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
"""Loads of every flop of the min-sum core, from a Yosys netlist in JSON."""

import argparse
import json
import re
import sys
from collections import Counter

FLOP = re.compile(r"^\$_(S?DFFE?|DFFSRE?|ALDFFE?|SDFFCE|DLATCH)_")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist", help="write_json of the flattened core")
    parser.add_argument("--top", required=True)
    parser.add_argument("--limit", type=int, default=64)
    parser.add_argument("--show", type=int, default=40, help="flops listed, most loads first")
    args = parser.parse_args()

    module = json.load(open(args.netlist))["modules"][args.top]
    names = {}
    for name, net in module["netnames"].items():
        for bit in net["bits"]:
            if isinstance(bit, int) and (bit not in names or names[bit].startswith("$")):
                names[bit] = f"{name}[{net['bits'].index(bit)}]" if len(net["bits"]) > 1 else name

    # a load is a cell input or a port of the module
    loads = Counter()
    for cell in module["cells"].values():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port, "input") != "output":
                for bit in bits:
                    loads[bit] += 1
    for port in module["ports"].values():
        if port["direction"] == "output":
            for bit in port["bits"]:
                loads[bit] += 1

    flops = []
    for name, cell in module["cells"].items():
        if not FLOP.match(cell["type"]):
            continue
        for bit in cell["connections"].get("Q", []):
            flops.append((loads[bit], names.get(bit, name)))
    flops.sort(reverse=True)

    over = [f for f in flops if f[0] > args.limit]
    print(f"{len(flops)} flops, {len(over)} over {args.limit} loads, most {flops[0][0] if flops else 0}")
    for count, name in flops[:args.show]:
        print(f"{count:6d}  {name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

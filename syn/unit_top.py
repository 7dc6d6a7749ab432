#!/usr/bin/env python3
"""Flat-port top for one unit of tvn_top, so that the unit can be laid out alone."""

import argparse
import re
import sys

TOP_PARAMS = ("Z", "EnableBitFlip", "EnableTracker", "EnableStats")


def parse_portlists(path):
    units = {}
    ports = None
    for line in open(path):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "module":
            ports = []
            units[fields[1]] = ports
        elif fields[0] in ("input", "output", "inout") and ports is not None:
            width = int(re.match(r"\[(\d+):0\]", fields[1]).group(1)) + 1
            ports.append((fields[0], width, fields[2]))
    return units


def strip_comments(text):
    return re.sub(r"//[^\n]*", "", text)


def parse_top(path, unit):
    text = strip_comments(open(path).read())
    declared = {}
    for match in re.finditer(r"\b(tvn_\w+_if)\s*(?:#\s*\(((?:[^()]|\([^()]*\))*)\))?\s*(\w+)\s*\(\s*\)\s*;", text):
        declared[match.group(3)] = (match.group(1), match.group(2) or "")
    pattern = r"\b%s\s*(?:#\s*\(((?:[^()]|\([^()]*\))*)\))?\s*(u_\w+)\s*\(((?:[^()]|\([^()]*\))*)\)\s*;" % unit
    match = re.search(pattern, text)
    if not match:
        sys.exit("unit %s is not instantiated in %s" % (unit, path))
    params = re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(1) or "")
    connections = re.findall(r"\.(\w+)\s*\(([^()]*)\)", match.group(3))
    return declared, match.group(2), params, connections


def substitute(expression, values):
    return re.sub(r"\b(%s)\b" % "|".join(values), lambda m: values[m.group(1)], expression.strip())


def interface_lines(interfaces, values):
    lines = []
    for port, (kind, param_text) in interfaces.items():
        overrides = re.findall(r"\.(\w+)\s*\(([^()]*)\)", param_text)
        if overrides:
            text = ", ".join(".%s(%s)" % (name, substitute(value, values)) for name, value in overrides)
            lines.append("  %s #(%s) %s ();" % (kind, text, port))
        else:
            lines.append("  %s %s ();" % (kind, port))
    return lines


def instance_lines(unit, instance, params, bindings, values):
    if params:
        lines = ["  %s #(" % unit]
        lines.append(",\n".join("      .%s(%s)" % (name, substitute(value, values)) for name, value in params))
        lines.append("  ) %s (" % instance)
    else:
        lines = ["  %s %s (" % (unit, instance)]
    lines.append(",\n".join(bindings))
    lines.append("  );")
    return lines


# The unit keeps its instance name, so its portlist reads like one from tvn_top.
# Ports outside the interfaces are left open, since their widths are the unit's own.
def write_shell(args, values, instance, params, connections, interfaces):
    bindings = []
    for port, _signal in connections:
        bindings.append("      .%s(%s)" % (port, port if port in interfaces else ""))
    lines = ["module %s_shell;" % args.unit]
    lines.extend(interface_lines(interfaces, values))
    lines.append("")
    lines.extend(instance_lines(args.unit, instance, params, bindings, values))
    lines.append("endmodule")
    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--top", required=True, help="tvn_top source")
    parser.add_argument("--ports", help="Yosys portlist of the unit instances")
    parser.add_argument("--shell", action="store_true",
                        help="write the unit and its interfaces alone, for a portlist at a size tvn_top rejects")
    parser.add_argument("--param", action="append", default=[], help="top parameter, NAME=VALUE")
    parser.add_argument("--output", required=True)
    parser.add_argument("--nets", help="Tcl list of each flat port and its net in tvn_top, for the SDC")
    args = parser.parse_args()

    values = {"Z": "512", "EnableBitFlip": "1'b1", "EnableTracker": "1'b1", "EnableStats": "1'b1"}
    for item in args.param:
        name, value = item.split("=", 1)
        if name not in TOP_PARAMS:
            sys.exit("unknown top parameter %s" % name)
        values[name] = value

    declared, instance, params, connections = parse_top(args.top, args.unit)
    interfaces = {}
    interface_signals = {}
    for port, signal in connections:
        signal = signal.strip()
        if signal in declared:
            interfaces[port] = declared[signal]
            interface_signals[port] = signal

    if args.shell:
        write_shell(args, values, instance, params, connections, interfaces)
        return
    if args.ports is None:
        sys.exit("--ports is needed without --shell")

    # slang gives a top-level interface port its default parameters, so widths come
    # from the unit instance inside tvn_top at the layout size
    units = parse_portlists(args.ports)
    module = [name for name in units if name.startswith(args.unit + "$") and name.endswith("." + instance)]
    if len(module) != 1:
        sys.exit("no single portlist for %s.%s" % (args.unit, instance))
    ports = units[module[0]]

    flat_names = set()
    nets = []
    header = []
    assigns = []
    for direction, width, name in ports:
        flat = name.replace(".", "_")
        if flat in flat_names:
            sys.exit("port name %s is used twice" % flat)
        flat_names.add(flat)
        range_text = "" if width == 1 else "[%d:0] " % (width - 1)
        header.append("    %s logic %s%s" % (direction, range_text, flat))
        if "." in name:
            port, member = name.split(".", 1)
            if port not in interfaces:
                sys.exit("port %s of %s is not an interface of tvn_top" % (port, args.unit))
            nets.append("%s %s.%s" % (flat, interface_signals[port], member))
            # a concatenation on the left takes the bits, so enum members need no cast
            if direction == "input":
                assigns.append("  assign {%s.%s} = %s;" % (port, member, flat))
            else:
                assigns.append("  assign %s = %s.%s;" % (flat, port, member))

    plain_ports = {name for _, _, name in ports if "." not in name}
    lines = ["module %s_flat (" % args.unit, ",\n".join(header), ");", ""]
    lines.extend(interface_lines(interfaces, values))
    lines.append("")
    lines.extend(assigns)
    lines.append("")
    bindings = []
    for port, signal in connections:
        if port in interfaces:
            bindings.append("      .%s(%s)" % (port, port))
        elif port in plain_ports:
            bindings.append("      .%s(%s)" % (port, port))
        else:
            sys.exit("port %s of %s has no flat port" % (port, args.unit))
    lines.extend(instance_lines(args.unit, "u_unit", params, bindings, values))
    lines.append("endmodule")

    with open(args.output, "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # ports outside the interfaces are ports of tvn_top and have no entry
    if args.nets:
        with open(args.nets, "w") as handle:
            handle.write("set unit_port_nets {\n%s\n}\n" % "\n".join("  " + net for net in nets))


if __name__ == "__main__":
    main()

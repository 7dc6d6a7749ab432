#!/usr/bin/env python3
import re
import sys

ROWS = 8
COLS = 72
INFO_COLS = 64


def read_shifts(package_path):
    text = open(package_path).read()
    body = text[text.index("BaseShift"):]
    body = body[body.index("'{") + 2:body.index("};")]
    values = [int(v) for v in re.findall(r"-?\d+", body)]
    if len(values) != ROWS * COLS:
        sys.exit(f"{package_path}: expected {ROWS * COLS} shifts, found {len(values)}")
    return [values[r * COLS:(r + 1) * COLS] for r in range(ROWS)]


def write_header(shifts, path):
    lines = ["static const int tvn_base_shift[8][72] = {"]
    for row in shifts:
        lines.append("  {" + ", ".join(str(v) for v in row) + "},")
    lines.append("};")
    with open(path, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    write_header(read_shifts(sys.argv[1]), sys.argv[2])

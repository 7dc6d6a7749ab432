#!/usr/bin/env python3
"""Order the blocks of every layer for the min-sum core and write its schedule ROM."""
import argparse
import pathlib
import random
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
CODE_PKG = ROOT / "rtl" / "common" / "tvn_code_pkg.sv"
OUT_PKG = ROOT / "rtl" / "ms" / "tvn_ms_schedule_pkg.sv"
SEED = 20261221

# pipeline of tvn_ms in cycles after the APP read of a block, kept equal to the RTL
Q_WRITE = 3  # q buffer write
MIN_VISIBLE = 4  # offset minimum of a layer visible after its last read
MIN_USE = 1  # phase two uses the minimum this many cycles after its q read
APP_WRITE_AFTER_Q_READ = 4  # q read to APP and edge-sign write
DECISION_USE = 3  # stop rule reads the satisfied flag of a layer after its q read


def parse_matrix(path):
    text = path.read_text()
    body = text[text.index("BaseShift"):]
    rows = re.findall(r"'\{([-0-9,\s]+)\}", body)
    matrix = [[int(x) for x in row.split(",")] for row in rows]
    if len(matrix) != 8 or any(len(r) != 72 for r in matrix):
        sys.exit("gen_schedule: unexpected base matrix shape")
    return matrix


class Layout:
    def __init__(self, matrix, max_span):
        self.matrix = matrix
        self.rows = len(matrix)
        self.blocks = [[c for c, s in enumerate(r) if s >= 0] for r in matrix]
        self.max_degree = max(len(b) for b in self.blocks)
        self.max_span = max_span
        self.phase_two_delay = max(max_span + MIN_VISIBLE - MIN_USE - 1, max_span + Q_WRITE)
        self.lag = self.phase_two_delay + APP_WRITE_AFTER_Q_READ
        # edge-sign address within the bank of the column parity
        self.edge_addr = {}
        count = [0, 0]
        for r, cols in enumerate(self.blocks):
            for c in cols:
                self.edge_addr[(r, c)] = count[c & 1]
                count[c & 1] += 1
        self.edge_depth = max(count)
        self.col_rows = {c: [r for r in range(self.rows) if matrix[r][c] >= 0]
                         for c in range(len(matrix[0]))}

    def chain(self, row, col):
        """Consecutive layers after row that also hold col."""
        count = 0
        while count < self.rows - 1 and self.matrix[(row + count + 1) % self.rows][col] >= 0:
            count += 1
        return count

    def next_use(self, row, col):
        rows = self.col_rows[col]
        later = [r for r in rows if r > row]
        return (later[0] - row) if later else (rows[0] + self.rows - row)


def order_layer(layout, row, start, last_read, schedule, leading, noise):
    """Place the blocks of one layer from cycle start; None when it needs an idle."""
    lag = layout.lag
    pending = list(layout.blocks[row])
    placed = []
    t = start + leading
    while pending:
        write = schedule.get(t - lag)
        write_bank = None if write is None else write[1] & 1
        eligible = [c for c in pending
                    if last_read.get(c, -10**9) + lag < t and (c & 1) != write_bank]
        if not eligible:
            return None
        # read first what the next layers need soonest
        col = min(eligible, key=lambda c: (layout.next_use(row, c) - layout.chain(row, c) + noise[c], c))
        placed.append((t, col))
        pending.remove(col)
        t += 1
    return placed


def build(layout, iterations, rng):
    """Schedule iterations back to back and return each one as a ROM."""
    schedule = {}
    last_read = {}
    t = 0
    per_iteration = []
    for _ in range(iterations):
        rom = []
        for row in range(layout.rows):
            noise = {c: rng.random() * 2.5 for c in layout.blocks[row]}
            for leading in range(0, 4 * layout.lag):
                placed = order_layer(layout, row, t, last_read, schedule, leading, noise)
                if placed is not None:
                    break
            else:
                sys.exit(f"gen_schedule: layer {row} cannot be placed")
            rom.extend([None] * leading)
            for when, col in placed:
                schedule[when] = (row, col)
                last_read[col] = when
                rom.append((row, col))
            t = placed[-1][0] + 1
        per_iteration.append(rom)
    return per_iteration


def entries(layout, rom):
    out = []
    for item in rom:
        if item is None:
            out.append(None)
            continue
        row, col = item
        cols = layout.blocks[row]
        position = cols.index(col)
        order = [c for r, c in (x for x in rom if x is not None) if r == row]
        out.append(dict(row=row, col=col, position=position,
                        shift=layout.matrix[row][col],
                        edge=layout.edge_addr[(row, col)],
                        first=order[0] == col, last=order[-1] == col))
    return out


def check(layout, rom, repeats):
    """Cycle model of the core: run the ROM repeats times back to back.

    Returns a list of (ROM index, message) for every violation.
    """
    lag = layout.lag
    p2 = layout.phase_two_delay
    length = len(rom)
    reads = {}
    for rep in range(repeats):
        for i, item in enumerate(rom):
            if item is not None:
                reads[rep * length + i] = (rep * layout.rows + item[0], item[0], item[1], i)
    errors = []
    last_read = {}
    layers = {}
    for t in range(repeats * length + lag + 1):
        read = reads.get(t)
        write = reads.get(t - lag)
        q_write = reads.get(t - Q_WRITE)
        q_read = reads.get(t - p2)
        if read is not None:
            seq, row, col, index = read
            if col in last_read and last_read[col] + lag >= t:
                errors.append((index, f"cycle {t}: column {col} read in layer {row} "
                                      f"before its write at {last_read[col] + lag}"))
            if write is not None and (col & 1) == (write[2] & 1):
                errors.append((index, f"cycle {t}: APP and edge-sign read and write share bank {col & 1}"))
            last_read[col] = t
            layers.setdefault(seq, []).append(t)
        if q_write is not None and q_read is not None and q_write[0] % 3 == q_read[0] % 3:
            errors.append((q_write[3], f"cycle {t}: q buffer write and read share bank {q_write[0] % 3}"))
    # q entries and minimum buffers must live until phase two has used them
    for seq, times in layers.items():
        first, last = min(times), max(times)
        index = reads[first][3]
        if last - first + 1 > layout.max_span:
            errors.append((index, f"layer sequence {seq}: span {last - first + 1} over {layout.max_span}"))
        if first + p2 + MIN_USE < last + MIN_VISIBLE:
            errors.append((index, f"layer sequence {seq}: phase two starts before its minimum is ready"))
        later = layers.get(seq + 3)
        if later and min(later) + Q_WRITE <= last + p2:
            errors.append((index, f"layer sequence {seq}: q bank rewritten before phase two read it"))
        later = layers.get(seq + 2)
        if later and max(later) + MIN_VISIBLE <= last + p2 + max(MIN_USE, DECISION_USE):
            errors.append((index, f"layer sequence {seq}: minimum buffer reused before phase two ended"))
    return errors


def repair(layout, rom):
    """Add idle cycles ahead of a layer until the ROM holds when run back to back."""
    rom = list(rom)
    for _ in range(400):
        errors = check(layout, rom, 3)
        if not errors:
            return rom
        index = min(e[0] for e in errors)
        row = rom[index][0]
        while index > 0 and rom[index - 1] is not None and rom[index - 1][0] == row:
            index -= 1
        rom.insert(index, None)
    return None


def emit(layout, rom, path):
    shift_width = 9
    lines = []
    add = lines.append
    add("// Generated by scripts/gen_schedule.py from tvn_code_pkg. Do not edit.")
    add("package tvn_ms_schedule_pkg;")
    add("")
    add(f"  localparam int unsigned ScheduleLength = {len(rom)};")
    add(f"  localparam int unsigned IdleCycles = {sum(1 for e in rom if e is None)};")
    add(f"  localparam int unsigned MaxDegree = {layout.max_degree};")
    add(f"  localparam int unsigned MaxSpan = {layout.max_span};")
    add(f"  localparam int unsigned PhaseTwoDelay = {layout.phase_two_delay};")
    add(f"  localparam int unsigned ReadToWriteLag = {layout.lag};")
    add(f"  localparam int unsigned EdgeBankDepth = {layout.edge_depth};")
    add("")
    add("  localparam int unsigned ScheduleIndexWidth = $clog2(ScheduleLength);")
    add("  localparam int unsigned PositionWidth = $clog2(MaxDegree);")
    add("  localparam int unsigned EdgeAddrWidth = $clog2(EdgeBankDepth);")
    add(f"  localparam int unsigned ShiftWidth = {shift_width};")
    add("")
    add("  typedef struct packed {")
    add("    logic valid;")
    add("    logic first;")
    add("    logic last;")
    add("    logic [2:0] row;")
    add("    logic [6:0] col;")
    add("    logic [PositionWidth-1:0] position;")
    add("    logic [ShiftWidth-1:0] shift;")
    add("    logic [EdgeAddrWidth-1:0] edge_addr;")
    add("  } schedule_entry_t;")
    add("")
    add("  // shifts at circulant size 512, taken modulo Z by the core")
    add("  localparam schedule_entry_t Schedule[ScheduleLength] = '{")
    body = []
    for e in rom:
        if e is None:
            body.append("      '{1'b0, 1'b0, 1'b0, 3'd0, 7'd0, 0, 0, 0}")
        else:
            body.append(
                f"      '{{1'b1, 1'b{int(e['first'])}, 1'b{int(e['last'])}, 3'd{e['row']}, "
                f"7'd{e['col']}, {e['position']}, {e['shift']}, {e['edge']}}}")
    add(",\n".join(body))
    add("  };")
    add("")
    add("endpackage")
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--slack", type=int, default=0,
                        help="idle cycles allowed inside a layer beyond the largest degree")
    parser.add_argument("--tries", type=int, default=60,
                        help="random block orders tried before the shortest is kept")
    parser.add_argument("--check-only", action="store_true")
    parser.add_argument("--output", type=pathlib.Path, default=OUT_PKG)
    args = parser.parse_args()

    matrix = parse_matrix(CODE_PKG)
    degree = max(sum(1 for s in r if s >= 0) for r in matrix)
    layout = Layout(matrix, degree + args.slack)

    # the greedy order drifts from one iteration to the next, so each candidate
    # is repaired into a ROM that holds back to back and the shortest is kept
    rng = random.Random(SEED)
    candidates = []
    for _ in range(args.tries):
        candidates += [repair(layout, rom) for rom in build(layout, 4, rng)[1:]]
    candidates = [rom for rom in candidates if rom is not None]
    if not candidates:
        sys.exit("gen_schedule: no candidate order could be repaired")
    rom = min(candidates, key=len)
    for r in range(layout.rows):
        if sorted(c for x in rom if x is not None and x[0] == r for c in [x[1]]) != layout.blocks[r]:
            sys.exit(f"gen_schedule: layer {r} is missing blocks")
    errors = check(layout, rom, 1) + check(layout, rom, 4)
    for _, message in errors[:20]:
        print("gen_schedule: " + message, file=sys.stderr)
    if errors:
        sys.exit(f"gen_schedule: {len(errors)} violations")

    idle = sum(1 for x in rom if x is None)
    print(f"read-to-write lag P = {layout.lag} cycles, phase two delay = {layout.phase_two_delay}")
    print(f"iteration length = {len(rom)} cycles ({len(rom) - idle} blocks, {idle} idle)")
    if not args.check_only:
        emit(layout, entries(layout, rom), args.output)
        print(f"wrote {args.output}")


if __name__ == "__main__":
    main()

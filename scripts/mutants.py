#!/usr/bin/env python3
"""One-line RTL faults: draw lines into the table once, or run the table."""
import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
# survivors listed with a reason, in the known issues of the README
KNOWN = "dv/mutants/known_survivors.tsv"
# rows that left the table because they did not build or their line was gone
RETIRED = "dv/mutants/retired.tsv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ 1", " - 1"),
    (r" - 1", " + 1"),
    (r" >= ", " > "),
    (r" > ", " >= "),
    (r" < ", " <= "),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
]

CONTROL = re.compile(r"valid|ready|state|busy|free|grant|kill|gen|count|pending|last|full|empty")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|input|output|localparam|parameter|typedef|assert|cover|\.|\)|$)")


def candidates(unit_dirs):
    rows = []
    for unit, path in unit_dirs:
        for name in sorted(os.listdir(path)):
            if not name.endswith(".sv") or "checker" in name or name.endswith("_pkg.sv"):
                continue
            file = os.path.join(path, name)
            with open(file) as f:
                for number, text in enumerate(f, 1):
                    if SKIP.match(text):
                        continue
                    for pattern, replacement in OPERATORS:
                        if re.search(pattern, text):
                            new = re.sub(pattern, replacement, text, count=1)
                            kind = "control" if CONTROL.search(text) else "data"
                            rows.append((unit, kind, file, number, text.rstrip("\n"), new.rstrip("\n")))
                            break
    return rows


def shuf(lines, seed):
    source = f"/tmp/mutant-seed-{seed}"
    with open(source, "wb") as f:
        f.write((str(seed) * 100000).encode())
    out = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(lines),
                         capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def draw(args):
    units = [u.split("=") for u in args.units]
    tests = {u: t for u, _, t in units}
    rows = candidates([(u, p) for u, p, _ in units])
    keyed = {f"{r[2]}:{r[3]}": r for r in rows}
    order = shuf(sorted(keyed), args.seed)
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as f:
            existing = list(csv.DictReader(f, delimiter="\t"))
    retired = []
    if os.path.exists(RETIRED):
        with open(RETIRED) as f:
            retired = list(csv.DictReader(f, delimiter="\t"))
    taken = {f"{r['file']}:{r['line']}" for r in existing + retired}
    numbers = [int(r["id"][1:]) for r in existing + retired]
    want = {"control": args.count // 2, "data": args.count - args.count // 2}
    per_unit = {}
    picked = []
    limit = -(-args.count // len(units)) + 1
    for key in order:
        unit, kind, file, line, old, new = keyed[key]
        if key in taken or want[kind] == 0 or per_unit.get(unit, 0) >= limit:
            continue
        want[kind] -= 1
        per_unit[unit] = per_unit.get(unit, 0) + 1
        picked.append(dict(id=f"m{max(numbers, default=0) + len(picked) + 1:02d}", unit=unit, kind=kind, file=file,
                           line=line, old=old.strip(), new=new.strip(), test=tests[unit]))
    with open(TABLE, "w", newline="") as f:
        writer = csv.DictWriter(f, FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(existing + picked)
    print(f"{len(picked)} rows added to {TABLE}")


def run_one(row):
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    # the committed tree, so that work in progress never decides a verdict
    os.makedirs(work)
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
    target = os.path.join(work, row["file"])
    with open(target) as f:
        lines = f.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # the line may have moved; take it only where the text is unique
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            shutil.rmtree(work, ignore_errors=True)
            return row, "gone", f"line gone: {row['file']}:{number}"
        number = matches[0]
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"])
    with open(target, "w") as f:
        f.writelines(lines)
    # a wall-clock limit keeps a hung run from stopping the table; it is never a kill
    process = subprocess.Popen(["make", "--no-print-directory", "-C", work, f"test-{row['test']}"],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    try:
        log, _ = process.communicate(timeout=1500)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        shutil.rmtree(work, ignore_errors=True)
        return row, "timeout", "ran past the wall-clock limit (not a kill)"
    result = process
    shutil.rmtree(work, ignore_errors=True)
    if "%Error" in log and "Exiting due to" in log:
        return row, "nobuild", "does not build"
    if result.returncode != 0:
        return row, "killed", f"killed by {row['test']}"
    return row, "survived", f"SURVIVED {row['file']}:{number}"


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    with open(TABLE) as f:
        rows = [r for r in csv.DictReader(f, delimiter="\t")
                if (not args.units or r["unit"] in args.units) and (not args.ids or r["id"] in args.ids)]
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as f:
            known = {r["id"]: r["reason"] for r in csv.DictReader(f, delimiter="\t")}
    killed = failed = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict, text in pool.map(run_one, rows):
            if verdict == "killed":
                killed += 1
            elif verdict == "survived" and row["id"] in known:
                text += f" (known survivor: {known[row['id']]})"
            else:
                failed += 1
            print(f"{row['id']} {row['unit']} {text}", flush=True)
    print(f"{killed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", type=int, default=20261220)
    d.add_argument("--count", type=int, default=30)
    d.add_argument("units", nargs="+", help="unit=rtl/folder=test")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    r.add_argument("--ids", nargs="*", default=[])
    r.add_argument("units", nargs="*")
    a = parser.parse_args()
    if a.command == "draw":
        sys.exit(draw(a))
    sys.exit(run(a))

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
import threading
import time

TABLE = "dv/mutants/table.tsv"
# survivors proved equivalent, each with its reason and eqy proof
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
        writer = csv.DictWriter(f, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(existing + picked)
    print(f"{len(picked)} rows added to {TABLE}")


def locate(lines, row):
    """Line of the row's text: exact, and the one nearest the recorded line when it occurs more than once."""
    recorded = int(row["line"])
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None, "gone", f"line gone: text of {row['file']}:{recorded} not found"
    distance = min(abs(m - recorded) for m in matches)
    nearest = [m for m in matches if abs(m - recorded) == distance]
    if len(nearest) > 1:
        return None, "ambiguous", (f"text of {row['file']}:{recorded} found at lines {nearest[0]} and {nearest[1]}, "
                                   "both as near, so the row cannot be placed")
    return nearest[0], "", ""


def mutate(tree, row):
    """Applies the row to a copy of the sources; returns the line used, or None, the verdict and the reason."""
    target = os.path.join(tree, row["file"])
    if not os.path.exists(target):
        return None, "gone", f"line gone: {row['file']} not found"
    with open(target) as f:
        lines = f.readlines()
    number, verdict, reason = locate(lines, row)
    if number is None:
        return None, verdict, reason
    lines[number - 1] = lines[number - 1].replace(row["old"], row["new"], 1)
    with open(target, "w") as f:
        f.writelines(lines)
    return number, "", ""


# Rough build seconds of each test in an eight-job run, so that the longest rows start first
# and none is left alone at the end. The order changes no verdict; a test not listed goes first.
BUILD_COST = {
    "sched_unit_z64": 260, "seq_unit": 250, "syn_unit_z64": 185, "ms_z64": 180, "ctx_unit_z64": 165,
    "bf_z64": 125, "out_unit_z64": 115, "stats_unit": 70, "regs_unit": 65, "asm_z64": 45,
    "llr_unit": 25, "formal-tvn_bf_popcount": 2,
}


def cost(test):
    return BUILD_COST.get(test, 1000)


# compiler cache of the tree, which the copies share, so that a copy compiles only the files
# that its fault changes
CACHE = os.path.abspath(os.path.join("build", "ccache"))


def make(work, target, limit, usage=None):
    """Runs one make; adds its processor seconds, children included, to usage["cpu"]."""
    # every worker holds one core, so each make runs one job at a time
    command = ["make", "--no-print-directory", "-C", work, "JOBS=1", f"CCACHE_DIR={CACHE}", target]
    process = subprocess.Popen(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               start_new_session=True)
    lock = threading.Lock()
    state = {"finished": False, "expired": False}

    # A run that ends as the limit falls due is not a time-out. The timer kills only under
    # the lock, while make has neither been marked finished nor exited.
    def expire():
        with lock:
            if state["finished"]:
                return
            if os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOHANG | os.WNOWAIT) is not None:
                return
            try:
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                return
            state["expired"] = True

    timer = threading.Timer(limit, expire)
    timer.start()
    log = process.stdout.read()
    process.stdout.close()

    # make is reaped only after the timer can no longer fire, so that its group id is never reused under it
    os.waitid(os.P_PID, process.pid, os.WEXITED | os.WNOWAIT)
    with lock:
        state["finished"] = True
    timer.cancel()
    _, status, resources = os.wait4(process.pid, 0)
    process.returncode = os.waitstatus_to_exitcode(status)
    if usage is not None:
        usage["cpu"] = usage.get("cpu", 0) + resources.ru_utime + resources.ru_stime
    if state["expired"]:
        return None, ""
    return process.returncode, log


BASELINE = {}
BASELINE_LOCK = threading.Lock()
# baselines run in the working tree when it holds exactly the commit; its builds are made
# one at a time there, because the tests share some of them
IN_PLACE = {"on": False}
WORKING_TREE_LOCK = threading.Lock()


def tree_is_committed():
    """True when the working tree holds exactly the commit, untracked files included."""
    status = subprocess.run(["git", "status", "--porcelain"], capture_output=True, text=True)
    return status.returncode == 0 and status.stdout.strip() == ""


def baseline(test, base, limit):
    """Builds and runs a test once without any mutant, so that a kill or a failed build is the mutant's own.

    When the working tree is the commit, its own builds are used (after make test they are up to
    date), which saves a build of every test; otherwise a copy of the commit is built."""
    with BASELINE_LOCK:
        if test not in BASELINE:
            BASELINE[test] = threading.Lock()
        lock = BASELINE[test]
    with lock:
        done = BASELINE.get(f"{test}:result")
        if done is None:
            in_place = IN_PLACE["on"]
            work = "." if in_place else os.path.join("build", "mutants", f"baseline-{test}")
            if not in_place:
                shutil.rmtree(work, ignore_errors=True)
                shutil.copytree(base, work, symlinks=True)
            if in_place:
                with WORKING_TREE_LOCK:
                    status, _ = make(work, f"build-{test}", limit)
            else:
                status, _ = make(work, f"build-{test}", limit)
            if status == 0:
                status, _ = make(work, f"test-{test}", limit)
                done = "pass" if status == 0 else "test fails without a mutant"
            else:
                done = "does not build without a mutant"
            if not in_place:
                shutil.rmtree(work, ignore_errors=True)
            BASELINE[f"{test}:result"] = done
        return done


def run_one(row, base, limit):
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(base, work, symlinks=True)
    started = time.monotonic()
    number, verdict, reason = mutate(work, row)
    if number is None:
        shutil.rmtree(work, ignore_errors=True)
        return dict(row=row, verdict=verdict, line=None, text=reason, seconds=0)
    moved = f", line {row['line']} now {number}" if number != int(row["line"]) else ""

    # a wall-clock limit keeps a hung run from stopping the table; it is never a kill
    build_usage, test_usage = {}, {}
    status, log = make(work, f"build-{row['test']}", limit, build_usage)
    built = time.monotonic()
    if status is None:
        verdict, text = "timeout", "build ran past the wall-clock limit (not a kill)"
    elif status != 0 and "no build list for test" in log:
        verdict, text = "error", f"no build list for test {row['test']}"
    elif status != 0:
        verdict, text = "nobuild", "does not build"
    else:
        status, log = make(work, f"test-{row['test']}", limit, test_usage)
        if status is None:
            verdict, text = "timeout", "test ran past the wall-clock limit (not a kill)"
        elif status != 0:
            verdict, text = "killed", f"killed by {row['test']}"
        else:
            verdict, text = "survived", f"SURVIVED {row['test']}"
    finished = time.monotonic()
    shutil.rmtree(work, ignore_errors=True)
    if verdict in ("killed", "nobuild"):
        unmutated = baseline(row["test"], base, limit)
        if unmutated != "pass":
            verdict, text = "baseline", f"no verdict, {row['test']} {unmutated}"
    timing = (f"build {built - started:.0f} s, cpu {build_usage.get('cpu', 0):.0f} s, "
              f"test {finished - built:.0f} s, cpu {test_usage.get('cpu', 0):.0f} s")
    return dict(row=row, verdict=verdict, line=number, text=f"{text}{moved} ({timing})",
                seconds=finished - started)


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as f:
        return list(csv.DictReader(f, delimiter="\t"))


def write_table(path, fields, rows):
    with open(path, "w", newline="") as f:
        writer = csv.DictWriter(f, fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def committed_tree(destination, commit="HEAD"):
    shutil.rmtree(destination, ignore_errors=True)
    os.makedirs(destination)
    archive = subprocess.run(["git", "archive", commit], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", destination], input=archive, check=True)


def run(args):
    from concurrent.futures import ThreadPoolExecutor
    table = read_table(TABLE)
    rows = [r for r in table
            if (not args.units or r["unit"] in args.units) and (not args.ids or r["id"] in args.ids)]
    known = {r["id"]: r for r in read_table(KNOWN)}

    # the committed tree, so that work in progress never decides a verdict
    base = os.path.join("build", "mutants", "base")
    committed_tree(base)
    IN_PLACE["on"] = tree_is_committed()

    started = time.monotonic()
    results = []
    killed = failed = waived = 0
    # the unmutated run of each test starts ahead of the rows, because every kill waits for it
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        tests = sorted({r["test"] for r in rows}, key=cost, reverse=True)
        for test in tests:
            pool.submit(baseline, test, base, args.limit)
        order = sorted(rows, key=lambda r: cost(r["test"]), reverse=True)
        futures = {r["id"]: pool.submit(run_one, r, base, args.limit) for r in order}
        for row in rows:
            result = futures[row["id"]].result()
            row, verdict, text = result["row"], result["verdict"], result["text"]
            if verdict == "killed":
                killed += 1
            elif verdict == "survived" and row["id"] in known:
                waived += 1
                text += f" (known survivor: {known[row['id']]['reason']})"
            else:
                failed += 1
            results.append(result)
            print(f"{row['id']} {row['unit']} {text}", flush=True)
    shutil.rmtree(base, ignore_errors=True)
    minutes = (time.monotonic() - started) / 60
    print(f"{killed} killed, {waived} known survivors, {failed} failed, "
          f"{len(rows)} mutants in {minutes:.1f} min with {args.jobs} jobs")
    if args.update:
        update(table, results)
    return 0 if failed == 0 else 1


def update(table, results):
    """Writes moved lines back and sends rows that do not build or whose line is gone to the retired list."""
    by_id = {r["row"]["id"]: r for r in results}
    kept = []
    retired = read_table(RETIRED)
    for row in table:
        result = by_id.get(row["id"])
        if result and result["verdict"] in ("nobuild", "gone"):
            reason = "does not build" if result["verdict"] == "nobuild" else result["text"]
            retired.append(dict(row, reason=reason))
            print(f"{row['id']} retired: {reason}")
            continue
        if result and result["line"] is not None and result["line"] != int(row["line"]):
            row = dict(row, line=str(result["line"]))
        kept.append(row)
    write_table(TABLE, FIELDS, kept)
    write_table(RETIRED, FIELDS + ["reason"], retired)


def prove(args):
    """Runs the eqy proof of each known survivor that names one, against the commit it names."""
    table = {r["id"]: r for r in read_table(TABLE)}
    proofs = [r for r in read_table(KNOWN) if r.get("proof") and (not args.ids or r["id"] in args.ids)]
    failed = 0
    for known in proofs:
        row = table[known["id"]]
        work = os.path.abspath(os.path.join("build", "mutant-proofs", row["id"]))
        shutil.rmtree(work, ignore_errors=True)
        committed_tree(os.path.join(work, "gold"), known["commit"])
        shutil.copytree(os.path.join(work, "gold"), os.path.join(work, "gate"), symlinks=True)
        number, _, reason = mutate(os.path.join(work, "gate"), row)
        if number is None:
            print(f"{row['id']} FAIL {reason} at {known['commit']}")
            failed += 1
            continue
        config = os.path.abspath(known["proof"])
        started = time.monotonic()
        with open(os.path.join(work, "eqy.log"), "w") as log:
            status = subprocess.run(["eqy", "-f", "-j", str(args.jobs), "-d", "run", config],
                                    cwd=work, stdout=log, stderr=subprocess.STDOUT).returncode
        seconds = time.monotonic() - started
        where = f"{row['file']}:{number} at {known['commit'][:7]}"
        if status == 0:
            print(f"{row['id']} PASS equivalent, {where} ({known['proof']}, {seconds:.0f} s)")
        else:
            print(f"{row['id']} FAIL not proved, {where} (see {work}/eqy.log)")
            failed += 1
    print(f"mutant proofs: {len(proofs) - failed} of {len(proofs)} proved")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--seed", type=int, default=20261220)
    d.add_argument("--count", type=int, default=30)
    d.add_argument("units", nargs="+", help="unit=rtl/folder=test")
    r = sub.add_parser("run")
    r.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    r.add_argument("--limit", type=int, default=3600, help="wall-clock limit of a build or a test, in seconds")
    r.add_argument("--update", action="store_true",
                   help="write moved lines to the table and retire rows that do not build or whose line is gone")
    r.add_argument("--ids", nargs="*", default=[])
    r.add_argument("units", nargs="*")
    p = sub.add_parser("prove")
    p.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    p.add_argument("--ids", nargs="*", default=[])
    a = parser.parse_args()
    if a.command == "draw":
        sys.exit(draw(a))
    if a.command == "prove":
        sys.exit(prove(a))
    sys.exit(run(a))

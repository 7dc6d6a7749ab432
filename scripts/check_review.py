#!/usr/bin/env python3
"""Every row of the design reviews must name a test or run that exists and runs."""
import re
import subprocess
import sys

REVIEW = "doc/design_review.rst"
SECTIONS = ("First review", "Second review", "Review of the soft path")


def review_rows(text):
    rows = {}
    for index, section in enumerate(SECTIONS):
        start = text.index(f"\n{section}\n")
        end = text.index(f"\n{SECTIONS[index + 1]}\n") if index + 1 < len(SECTIONS) else len(text)
        body = text[start:end]
        table = body.index(".. list-table::")
        after = re.search(r"\n(?=\S)", body[table:])
        if after:
            body = body[:table + after.start()]
        for chunk in re.split(r"\n   \* - ", body)[1:]:
            cells = [" ".join(cell.split()) for cell in re.split(r"\n     - ", "- " + chunk)]
            cells[0] = cells[0][2:]
            if cells[0] == "No.":
                continue
            rows[f"{section} {cells[0]}"] = cells[-1]
    return rows


def make_targets():
    database = subprocess.run(["make", "-pRrq", "-f", "Makefile", ":"], capture_output=True, text=True).stdout
    targets = set()
    patterns = []
    for line in database.splitlines():
        match = re.match(r"^([A-Za-z0-9_./%-]+):(?!=)", line)
        if match:
            name = match.group(1)
            if "%" in name:
                patterns.append(re.compile("^" + re.escape(name).replace("%", ".+") + "$"))
            else:
                targets.add(name)
    return targets, patterns


def main():
    with open(REVIEW) as f:
        rows = review_rows(f.read())
    tests = subprocess.run(["make", "--no-print-directory", "-s", "list-tests"], capture_output=True,
                           text=True, check=True).stdout.split()
    targets, patterns = make_targets()

    def target_exists(name):
        return name in targets or any(p.match(name) for p in patterns)

    failed = 0
    for key, cell in rows.items():
        problems = []
        names = re.findall(r"``([^`]+)``", cell)
        if not names:
            problems.append("names no test or run")
        for name in names:
            if name.startswith("make "):
                for target in name.split()[1:]:
                    if not target_exists(target):
                        problems.append(f"no make target {target}")
            elif name not in tests:
                problems.append(f"{name} is not a test of make test")
        if problems:
            failed += 1
            print(f"FAIL {key}: {'; '.join(problems)}")
        else:
            print(f"PASS {key}: {', '.join(names)}")
    print(f"review_table: {len(rows) - failed} of {len(rows)} rows name a test or run that runs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

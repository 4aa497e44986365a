#!/usr/bin/env python3
# ==============================================================================
# mutants.py
# Draws, applies and runs the one-line RTL mutants
# ==============================================================================
"""Mutant table handling.

draw UNIT...   add rows for the named units to dv/mutants/mutants.tsv
run            apply every enabled row to a copy of the tree and run its test
"""

import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "enabled.txt")
WORK = os.path.join(ROOT, "build", "mutants")
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
PER_UNIT = 3

# Fault operators, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r" < ", " >= "),
    (r" > ", " <= "),
    (r" >= ", " < "),
    (r"\+ 1'b1", "- 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL = re.compile(r"valid|ready|state|busy|done|last|full|empty|req|grant|pend|stop|pause|abort|count|ptr|_q <=")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|localparam|parameter|import|typedef|`)")


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or not line.strip():
                    continue
                rows.append(dict(zip(COLUMNS, line.rstrip("\n").split("\t"))))
    return rows


def write_table(rows):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL,\n")
        handle.write("# never to the product. Columns: " + " ".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def candidates(unit):
    found = []
    unit_dir = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(unit_dir)):
        if not name.endswith(".sv") or name.endswith("_chk.sv"):
            continue
        path = os.path.join("rtl", unit, name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if SKIP.match(text):
                    continue
                code = text.split("//")[0]
                for pattern, replacement in OPERATORS:
                    if re.search(pattern, code):
                        kind = "control" if CONTROL.search(code) else "data"
                        found.append((path, number, text.rstrip("\n"), pattern, replacement, kind))
                        break
    return found


def shuf(lines):
    result = subprocess.run(["shuf"], input="\n".join(lines) + "\n", capture_output=True,
                            text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def draw(units, test_of):
    rows = read_table()
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for index, unit in enumerate(units):
        pool = candidates(unit)
        keyed = {f"{p}:{n}": (p, n, t, pat, rep, k) for p, n, t, pat, rep, k in pool}
        order = shuf(list(keyed))
        want_control = 2 if index % 2 == 0 else 1
        picked = [keyed[k] for k in order if keyed[k][5] == "control"][:want_control]
        picked += [keyed[k] for k in order if keyed[k][5] == "data"][:PER_UNIT - len(picked)]
        for path, number, text, pattern, replacement, kind in picked:
            new = re.sub(pattern, replacement, text.split("//")[0], count=1).rstrip()
            rows.append({"id": next_id, "unit": unit, "kind": kind, "file": path,
                         "line": number, "old": text.strip(), "new": new.strip(),
                         "test": test_of[unit]})
            next_id += 1
    write_table(rows)


def run_one(row):
    copy = os.path.join(WORK, f"m{int(row['id']):02d}")
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return row, "LINE GONE"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    env = dict(os.environ, BUILD_DIR=os.path.join(copy, "build"))
    build = subprocess.run(["make", "-s", f"{row['test']}-build"], cwd=copy, env=env,
                           capture_output=True, text=True)
    if build.returncode != 0:
        return row, "NO BUILD"
    try:
        test = subprocess.run(["make", "-s", row["test"]], cwd=copy, env=env,
                              capture_output=True, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return row, "TIMED OUT"
    shutil.rmtree(copy, ignore_errors=True)
    return row, "KILLED" if test.returncode != 0 else "SURVIVED"


def run():
    rows = read_table()
    if not rows:
        print("mutant table is empty")
        return 1
    enabled = set()
    if os.path.exists(ENABLED):
        enabled = {l.split("#")[0].strip() for l in open(ENABLED)} - {""}
    active = [r for r in rows if r["unit"] in enabled]
    waived = {}
    for row in rows:
        if row["unit"] not in enabled:
            print(f"mutant {row['id']:>2} {row['unit']:<6} not run: unit tests not yet passing")
    os.makedirs(WORK, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, os.cpu_count() // 2)) as pool:
        results = list(pool.map(run_one, active))
    killed = 0
    failed = 0
    for row, verdict in results:
        print(f"mutant {row['id']:>2} {row['unit']:<6} {row['test']:<24} {verdict}")
        if verdict == "KILLED":
            killed += 1
        elif row["id"] not in waived:
            failed += 1
    print(f"{killed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    if len(sys.argv) < 2:
        print(__doc__)
        return 2
    if sys.argv[1] == "run":
        return run()
    if sys.argv[1] == "draw":
        test_of = dict(arg.split("=") for arg in sys.argv[2:])
        draw(list(test_of), test_of)
        return 0
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())

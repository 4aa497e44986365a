#!/usr/bin/env python3
# ==============================================================================
# mutants.py
# Draws, applies and runs the one-line RTL mutants
# ==============================================================================
"""Mutant table handling.

draw [--since REV] UNIT[/FILE[:FIRST-LAST]]=TEST...
               add rows to dv/mutants/mutants.tsv; a named file gets one
               control and one data row, drawn from its lines FIRST to LAST
               when they are given, --since keeps the draw to lines added or
               changed after that revision, and a line that already has a
               row is not drawn again
check [--update]
               find each row's old text in its file: at its line, moved to
               one other line (--update writes the new line number), or gone
               or found more than once, which fails
run [ID...]    apply every enabled row, or the named rows, to a copy of the
               tree and run its test, or its equivalence proof when the row
               is listed in dv/mutants/equivalent.txt; each test is first run
               on a clean copy, and the rows of a test that fails there are
               not run and fail; MRN_MUTANT_JOBS rows run at once (two by
               default); the last line gives the killed, proved, known
               surviving and unexpected counts
"""

import difflib
import os
import re
import shutil
import signal
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "enabled.txt")
EQUIVALENT = os.path.join(ROOT, "dv", "mutants", "equivalent.txt")
SURVIVORS = os.path.join(ROOT, "dv", "mutants", "survivors.txt")
EQUIV_DIR = os.path.join(ROOT, "dv", "mutants", "equiv")
WORK = os.path.join(ROOT, "build", "mutants")
PROOF_TIMEOUT = 600
TEST_TIMEOUT = 900
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]
PER_UNIT = 3
JOBS = int(os.environ.get("MRN_MUTANT_JOBS", "2"))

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
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|localparam|parameter|import|typedef|`|logic\b|wire\b|input\b|output\b)")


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
    # notes below the two header lines are kept
    notes = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            notes = [line for line in handle if line.startswith("#")][2:]
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs: one-line faults applied to a copy of the RTL,\n")
        handle.write("# never to the product. Columns: " + " ".join(COLUMNS) + "\n")
        handle.writelines(notes)
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def read_reasons(path):
    """Lines "id: reason"; a repeated or malformed line stops the run."""
    reasons = {}
    if not os.path.exists(path):
        return reasons
    with open(path) as handle:
        for number, line in enumerate(handle, start=1):
            text = line.split("#")[0].strip()
            if not text:
                continue
            match = re.match(r"^(\d+):\s*(\S.*)$", text)
            if not match or match.group(1) in reasons:
                sys.exit(f"{os.path.relpath(path, ROOT)}:{number}: expected one \"id: reason\" line per row")
            reasons[match.group(1)] = match.group(2)
    return reasons


def changed_lines(path, since):
    """Line numbers of the file that were added or changed after a revision."""
    diff = subprocess.run(["git", "diff", "-U0", since, "--", path], cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        start = int(match.group(1))
        count = int(match.group(2)) if match.group(2) is not None else 1
        lines.update(range(start, start + count))
    return lines


def candidates(unit, only=None, since=None, span=None):
    found = []
    unit_dir = os.path.join(ROOT, "rtl", unit)
    for name in sorted(os.listdir(unit_dir)):
        if not name.endswith(".sv") or name.endswith(("_chk.sv", "_prop.sv", "_bind.sv")):
            continue
        if only and name != only + ".sv":
            continue
        path = os.path.join("rtl", unit, name)
        fresh = changed_lines(path, since) if since else None
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                if SKIP.match(text):
                    continue
                if fresh is not None and number not in fresh:
                    continue
                if span and not span[0] <= number <= span[1]:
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


def draw(specs, since=None):
    rows = read_table()
    next_id = max([int(r["id"]) for r in rows] + [0]) + 1
    for index, (spec, test) in enumerate(specs):
        unit, _, only = spec.partition("/")
        only, _, lines = only.partition(":")
        span = tuple(int(n) for n in lines.split("-")) if lines else None

        # a line that already has a row, from an earlier draw or an earlier
        # spec of this one, is not drawn again
        taken = {f"{r['file']}:{r['line']}" for r in rows}
        pool = [c for c in candidates(unit, only or None, since, span)
                if f"{c[0]}:{c[1]}" not in taken]
        keyed = {f"{p}:{n}": (p, n, t, pat, rep, k) for p, n, t, pat, rep, k in pool}
        order = shuf(list(keyed))
        want_control = 1 if only else (2 if index % 2 == 0 else 1)
        want_total = 2 if only else PER_UNIT
        picked = [keyed[k] for k in order if keyed[k][5] == "control"][:want_control]
        picked += [keyed[k] for k in order if keyed[k][5] == "data"][:want_total - len(picked)]
        if not picked:
            sys.exit(f"no candidate line for {spec}")
        for path, number, text, pattern, replacement, kind in picked:
            new = re.sub(pattern, replacement, text.split("//")[0], count=1).rstrip()
            rows.append({"id": next_id, "unit": unit, "kind": kind, "file": path,
                         "line": number, "old": text.strip(), "new": new.strip(),
                         "test": test})
            next_id += 1
    write_table(rows)


def locate(lines, row):
    """Line number of the row's old text, at its own line or, when it moved,
    at the one line that holds it; 0 when it is gone, -1 when it is found on
    several lines."""
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1].strip() == row["old"]:
        return number
    matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
    if len(matches) > 1:
        return -1
    return matches[0] if matches else 0


def line_map(path, since):
    """Old line number to new for the lines of a file that are unchanged
    since a revision."""
    old = subprocess.run(["git", "show", f"{since}:{path}"], cwd=ROOT,
                         capture_output=True, text=True)
    if old.returncode != 0:
        return {}
    with open(os.path.join(ROOT, path)) as handle:
        new = handle.read().splitlines()
    matcher = difflib.SequenceMatcher(None, old.stdout.splitlines(), new, autojunk=False)
    mapping = {}
    for start_old, start_new, size in matcher.get_matching_blocks():
        for offset in range(size):
            mapping[start_old + offset + 1] = start_new + offset + 1
    return mapping


def check(update):
    """Follow each row to its line. A line that only moved is found through
    the file's diff since the table was last committed, or else by its text
    when that occurs once in the file."""
    since = subprocess.run(["git", "log", "-1", "--format=%H", "--", TABLE], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    rows = read_table()
    maps = {}
    moved = 0
    lost = 0
    for row in rows:
        path = os.path.join(ROOT, row["file"])
        number = 0
        if os.path.exists(path):
            with open(path) as handle:
                lines = handle.readlines()
            if since and row["file"] not in maps:
                maps[row["file"]] = line_map(row["file"], since)
            mapped = maps.get(row["file"], {}).get(int(row["line"]), 0)
            if mapped and lines[mapped - 1].strip() == row["old"]:
                number = mapped
            else:
                number = locate(lines, row)
        if number == int(row["line"]):
            continue
        if number > 0:
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} moved to line {number}")
            row["line"] = number
            moved += 1
        else:
            how = "found on several lines" if number < 0 else "text gone"
            print(f"mutant {row['id']:>3} {row['file']}:{row['line']} {how}: {row['old']}")
            lost += 1
    if update and moved:
        write_table(rows)
    print(f"{len(rows)} rows, {len(rows) - moved - lost} in place, {moved} moved, {lost} not found")
    return 1 if lost else 0


def mutate(lines, row):
    """Apply the row to its line. A line that only moved is found again by its
    text when that text occurs exactly once in the file."""
    number = locate(lines, row)
    if number <= 0:
        return None
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines = list(lines)
    lines[number - 1] = indent + row["new"] + "\n"
    return lines


def prove_one(row):
    """Run the row's equivalence proof against a mutated, renamed copy."""
    ident = row["id"]
    job = os.path.join(EQUIV_DIR, ident, f"{ident}.sby")
    if not os.path.exists(job):
        return row, "NO PROOF"
    work = os.path.join(WORK, f"e{int(ident):02d}")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    with open(os.path.join(ROOT, row["file"])) as handle:
        lines = mutate(handle.readlines(), row)
    if lines is None:
        return row, "LINE GONE"

    # the mutated copy is renamed so that the miter holds both modules
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    pattern = re.compile(rf"^module\s+{module}\b")
    renamed = 0
    for index, text in enumerate(lines):
        if pattern.match(text):
            lines[index] = pattern.sub(f"module {module}_mut", text, count=1)
            renamed += 1
    if renamed != 1:
        return row, "NO MODULE"
    mutant = os.path.join(work, "mutant.sv")
    with open(mutant, "w") as handle:
        handle.writelines(lines)

    # A proof file with tasks, one per build, passes only when every task
    # passes, and each task has the time limit.
    env = dict(os.environ, MRN_ROOT=ROOT, MRN_MUTANT=mutant)
    try:
        listing = subprocess.run(["sby", "--dumptasks", job], cwd=work, env=env,
                                 capture_output=True, text=True)
    except OSError:
        return row, "NO PROVER"
    if listing.returncode != 0:
        return row, "PROOF UNDECIDED"
    verdict = "PROVED"
    for task in listing.stdout.split() or [None]:
        name = f"run_{task}" if task else "run"
        command = ["sby", "-f", "-d", os.path.join(work, name), job] + ([task] if task else [])
        returncode, output = run_group(command, work, env, PROOF_TIMEOUT)
        if returncode is None:
            return row, "PROOF TIMED OUT"
        with open(os.path.join(work, f"{name}.log"), "w") as handle:
            handle.write(output)
        done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
        if done and done[-1][0] == "FAIL":
            return row, "NOT EQUIVALENT"
        if not (returncode == 0 and done and done[-1] == ("PASS", "0")):
            verdict = "PROOF UNDECIDED"
    return row, verdict


def run_group(command, cwd, env, timeout):
    """Run a command and give its return code, None after a time-out, and its
    output. A time-out also ends the tools that the command started."""
    process = subprocess.Popen(command, cwd=cwd, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True)
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        kill_tree(process.pid)
        output, _ = process.communicate()
        return None, output
    return process.returncode, output


def kill_tree(pid):
    """End a process and every process below it. The prover starts its
    solvers in process groups of their own, so the tree is walked."""
    children = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                parent = int(handle.read().rsplit(")", 1)[1].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(entry))
    pending = [pid]
    tree = []
    while pending:
        current = pending.pop()
        tree.append(current)
        pending.extend(children.get(current, []))
    for member in tree:
        try:
            os.kill(member, signal.SIGKILL)
        except OSError:
            pass


def run_one(row):
    copy = os.path.join(WORK, f"m{int(row['id']):02d}")
    try:
        return row, run_copy(row, copy)
    finally:
        shutil.rmtree(copy, ignore_errors=True)


def run_baseline(test):
    """Verdict of a test on an unpatched copy of the tree."""
    copy = os.path.join(WORK, f"base-{test}")
    try:
        return test, run_copy(None, copy, test)
    finally:
        shutil.rmtree(copy, ignore_errors=True)


def run_copy(row, copy, test=None):
    """Verdict of the row's test on a patched copy of the tree, or of the
    named test on a clean copy when there is no row."""
    test = test or row["test"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    if row is not None:
        path = os.path.join(copy, row["file"])
        with open(path) as handle:
            lines = mutate(handle.readlines(), row)
        if lines is None:
            return "LINE GONE"
        with open(path, "w") as handle:
            handle.writelines(lines)
    env = dict(os.environ, BUILD_DIR=os.path.join(copy, "build"))
    build, _ = run_group(["make", "-s", f"{test}-build"], copy, env, TEST_TIMEOUT)
    if build != 0:
        return "NO BUILD"
    result, output = run_group(["make", "-s", test], copy, env, TEST_TIMEOUT)
    if result is None:
        return "TIMED OUT"
    if result != 0 and "NO VERDICT" in output:
        return "PROOF UNDECIDED"
    return "KILLED" if result != 0 else "SURVIVED"


def run(wanted):
    rows = read_table()
    if not rows:
        print("mutant table is empty")
        return 1
    enabled = set()
    if os.path.exists(ENABLED):
        enabled = {l.split("#")[0].strip() for l in open(ENABLED)} - {""}
    equivalent = read_reasons(EQUIVALENT)
    survivors = read_reasons(SURVIVORS)
    known = {r["id"] for r in rows}
    for ident in sorted(set(equivalent) | set(survivors) | set(wanted), key=int):
        if ident not in known:
            print(f"mutant {ident} is listed but not in the table")
            return 1
    for ident in sorted(set(equivalent) & set(survivors), key=int):
        print(f"mutant {ident} is listed as both equivalent and survivor")
        return 1
    if wanted:
        rows = [r for r in rows if r["id"] in wanted]
    active = [r for r in rows if r["unit"] in enabled]
    for row in rows:
        if row["unit"] not in enabled:
            print(f"mutant {row['id']:>2} {row['unit']:<6} not run: unit tests not yet passing")
    os.makedirs(WORK, exist_ok=True)

    # A test that fails on the clean tree would kill every row, so each test
    # is run once unpatched first, and its rows are not run when it fails.
    tests = sorted({r["test"] for r in active if r["id"] not in equivalent})
    broken = {}
    with ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
        for test, verdict in pool.map(run_baseline, tests):
            if verdict != "SURVIVED":
                how = {"NO BUILD": "does not build", "TIMED OUT": "times out"}.get(verdict, "fails")
                broken[test] = "NO BUILD" if verdict == "NO BUILD" else "TEST FAILS UNPATCHED"
                print(f"{test} {how} on the clean tree, its rows are not run")

    def one(row):
        if row["id"] in equivalent:
            return prove_one(row)
        if row["test"] in broken:
            return row, broken[row["test"]]
        return run_one(row)

    killed = 0
    proved = 0
    unexpected = 0
    surviving = 0
    with ThreadPoolExecutor(max_workers=max(1, JOBS)) as pool:
        results = [pool.submit(one, row) for row in active]
        for future in as_completed(results):
            row, verdict = future.result()
            how = "proof" if row["id"] in equivalent else row["test"]
            note = ""
            if verdict in ("KILLED", "PROVED"):
                if verdict == "KILLED":
                    killed += 1
                else:
                    proved += 1
                if row["id"] in survivors:
                    note = "  (listed in survivors.txt, remove it)"
            elif row["id"] in survivors and verdict == "SURVIVED":
                surviving += 1
                note = f"  KNOWN SURVIVOR: {survivors[row['id']]}"
            else:
                unexpected += 1
            print(f"mutant {row['id']:>3} {row['unit']:<6} {how:<24} {verdict}{note}", flush=True)
    print(f"{len(active)} rows run: {killed} killed, {proved} proved equivalent, "
          f"{surviving} known survivors, {unexpected} unexpected")
    return 1 if unexpected else 0


def main():
    if len(sys.argv) < 2:
        print(__doc__)
        return 2
    if sys.argv[1] == "run":
        return run(set(sys.argv[2:]))
    if sys.argv[1] == "check":
        return check("--update" in sys.argv[2:])
    if sys.argv[1] == "draw":
        args = sys.argv[2:]
        since = None
        if args[:1] == ["--since"]:
            since = args[1]
            args = args[2:]
        draw([tuple(arg.split("=", 1)) for arg in args], since)
        return 0
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())

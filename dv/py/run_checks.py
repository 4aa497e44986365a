#!/usr/bin/env python3
# ==============================================================================
# run_checks.py
# Runs the Python reference checks and sums their results
# ==============================================================================

import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
TOTAL = re.compile(r"^(\d+) passed, (\d+) failed")
CHECKS = ["check_encoder.py", "check_construction.py", "sc_ref.py", "list_ref.py", "fl_cascl.py"]


def main():
    scripts = [os.path.join(HERE, name) for name in CHECKS]
    if not scripts:
        print("no Python checks found")
        print("0 passed, 1 failed")
        return 1
    passed = 0
    failed = 0
    for script in scripts:
        name = os.path.basename(script)
        result = subprocess.run([sys.executable, script], capture_output=True, text=True)
        lines = [l for l in result.stdout.splitlines() if TOTAL.match(l)]
        if not lines:
            print(f"{name}: no result line, exit {result.returncode}")
            print(result.stdout[-2000:], result.stderr[-2000:])
            failed += 1
            continue
        counts = TOTAL.match(lines[-1])
        passed += int(counts.group(1))
        failed += int(counts.group(2))
        if result.returncode != 0 and int(counts.group(2)) == 0:
            failed += 1
        print(f"{name}: {lines[-1]}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

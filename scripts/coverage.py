#!/usr/bin/env python3
# ==============================================================================
# coverage.py
# Line, branch and cover-point totals of a coverage file
# ==============================================================================

import argparse
import fnmatch
import re
import sys
from collections import defaultdict

POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path):
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                sys.exit(f"coverage: {path}:{number}: line not understood")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            pattern, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: {path}:{number}: exclusion without a reason")
            rules.append(pattern)
    return rules


def excluded(rules, name, line):
    for rule in rules:
        if rule.startswith("cover:"):
            if fnmatch.fnmatch(name, rule):
                return True
            continue
        pattern, _, where = rule.partition(":")
        if fnmatch.fnmatch(name, pattern) and (not where or where == line):
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--root", default="rtl/")
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    known = set(read_exclusions(args.known))
    code = defaultdict(int)
    bins = defaultdict(int)
    for fields, count in read_points(args.data):
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind in ("line", "branch"):
            start = name.find(args.root)
            if start < 0:
                continue
            name = name[start:]
            if excluded(rules, name, fields.get("l", "")):
                continue
            key = (kind, name, fields.get("l"), fields.get("n"), fields.get("o"))
            code[key] += count
        elif kind == "covergroup":
            key = (fields.get("page"), fields.get("h"))
            if not excluded(rules, "cover:" + key[1], ""):
                bins[key] += count

    if not code:
        sys.exit("coverage: no line or branch points under " + args.root)

    failed = False
    for kind in ("line", "branch"):
        keys = [key for key in code if key[0] == kind]
        hit = sum(1 for key in keys if code[key] > 0)
        share = 100.0 * hit / len(keys) if keys else 0.0
        met = share >= args.min
        verdict = "met" if met else ("MISSED, a known issue" if kind in known else "MISSED")
        failed |= (not met and kind not in known) or (met and kind in known)
        print(f"coverage {kind}: {hit} of {len(keys)} points, {share:.1f} % "
              f"(limit {args.min:.0f} %, {verdict})")
        if met and kind in known:
            print(f"coverage {kind}: met, so its known-issue line must go")

    missing = sorted(key[1] for key, count in bins.items() if count == 0)
    print(f"coverage cover points: {len(bins) - len(missing)} of {len(bins)} bins hit")
    for name in missing:
        print(f"  bin not hit: {name}")
    if missing and "cover" in known:
        print("coverage cover points: bins missed, a known issue")
    failed |= (bool(missing) and "cover" not in known) or not bins

    per_file = defaultdict(lambda: [0, 0])
    for key, count in code.items():
        per_file[key[1]][1] += 1
        per_file[key[1]][0] += count > 0
    print("lowest files:")
    for name, (hit, total) in sorted(per_file.items(), key=lambda item: item[1][0] / item[1][1])[:10]:
        print(f"  {name}: {hit} of {total}")

    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

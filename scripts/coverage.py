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
BUILDS = ("large", "small")

# Generate indices of the engines, so a cover point of either engine counts once
ENGINE = re.compile(r"g_engine(\[\d+\]|__BRA__\d+__KET__)")

# Verilator writes the cover properties of a generate loop as one point with
# this index, so their bins cannot be told apart.
MERGED = "__BRA__*__KET__"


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


# Lines are "[build] pattern reason"; a line without a build holds for both.
def read_rules(path, build):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            scope, _, rest = line.partition(" ")
            if scope in BUILDS:
                line = rest.strip()
            else:
                scope = None
            pattern, _, reason = line.partition(" ")
            if not reason.strip():
                sys.exit(f"coverage: {path}:{number}: line without a reason")
            if scope is None or scope == build:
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
    parser.add_argument("--build", required=True, choices=BUILDS)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--min", type=float, required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--root", default="rtl/")
    args = parser.parse_args()

    rules = read_rules(args.exclude, args.build)
    known = set(read_rules(args.known, args.build))
    for rule in known:
        if rule not in ("line", "branch") and not rule.startswith("cover:"):
            sys.exit(f"coverage: {args.known}: {rule} is not line, branch or cover:<bin>")
    code = defaultdict(int)
    bins = defaultdict(int)
    merged = set()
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
        elif kind == "user" or fields.get("page", "").startswith("v_user"):
            if MERGED in fields.get("h", ""):
                merged.add(fields.get("h"))
            name = ENGINE.sub("g_engine", fields.get("h", "")) + "." + fields.get("o", "")
            if not excluded(rules, "cover:" + name, ""):
                bins[("property", name)] += count

    if not code:
        sys.exit("coverage: no line or branch points under " + args.root)
    if not any(key[0] == "property" for key in bins):
        sys.exit("coverage: no cover properties in " + args.data)
    for name in sorted(merged):
        print(f"coverage {args.build}: cover properties of a generate loop merged into {name}")

    failed = False
    for kind in ("line", "branch"):
        keys = [key for key in code if key[0] == kind]
        hit = sum(1 for key in keys if code[key] > 0)
        share = 100.0 * hit / len(keys) if keys else 0.0
        met = share >= args.min
        verdict = "met" if met else ("MISSED, a known issue" if kind in known else "MISSED")
        failed |= (not met and kind not in known) or (met and kind in known)
        print(f"coverage {args.build} {kind}: {hit} of {len(keys)} points, {share:.1f} % "
              f"(limit {args.min:.0f} %, {verdict})")
        if met and kind in known:
            print(f"coverage {args.build} {kind}: met, so its known-issue line must go")

    # Each missed bin must be listed for the build, and each listed bin missed.
    known_bins = sorted(rule for rule in known if rule.startswith("cover:"))
    missing = sorted(key[1] for key, count in bins.items() if count == 0)
    hit_names = sorted(key[1] for key, count in bins.items() if count > 0)
    properties = [key for key in bins if key[0] == "property"]
    print(f"coverage {args.build} cover points: {len(bins) - len(missing)} of {len(bins)} bins "
          f"hit, {len(properties)} of them cover properties")
    for name in missing:
        if any(fnmatch.fnmatch("cover:" + name, rule) for rule in known_bins):
            print(f"  bin not hit, a known issue: {name}")
        else:
            print(f"  bin not hit: {name}")
            failed = True
    for rule in known_bins:
        met = [name for name in hit_names if fnmatch.fnmatch("cover:" + name, rule)]
        for name in met:
            print(f"  bin hit, so its known-issue line must go: {name}")
        if not met and not any(fnmatch.fnmatch("cover:" + name, rule) for name in missing):
            print(f"  known-issue line matches no bin: {rule}")
        failed |= bool(met) or not any(fnmatch.fnmatch("cover:" + name, rule)
                                       for name in missing)
    failed |= bool(merged) or not bins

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

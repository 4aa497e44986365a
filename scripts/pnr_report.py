#!/usr/bin/env python3
# ==============================================================================
# pnr_report.py
# One table row of a unit's layout run
# ==============================================================================

import argparse
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
VARIANT = "base"

UNIT_FIELDS = {
    "setup slow": float,
    "setup fast": float,
    "hold slow": float,
    "hold fast": float,
    "tns setup": float,
    "tns hold": float,
    "design area": float,
    "utilization": float,
    "cells": int,
    "macros": int,
    "unrouted nets": int,
    "open supplies": int,
}
SECTIONS = ("slack", "area", "routing", "power")

COLUMNS = (
    ("unit", "<", ""),
    ("build", "<", ""),
    ("setup slow", ">", ".3f"),
    ("setup fast", ">", ".3f"),
    ("hold slow", ">", ".3f"),
    ("hold fast", ">", ".3f"),
    ("tns setup", ">", ".3f"),
    ("tns hold", ">", ".3f"),
    ("design area", ">", ".0f"),
    ("utilization", ">", ".1f"),
    ("cells", ">", "d"),
    ("macros", ">", "d"),
    ("unrouted nets", ">", "d"),
    ("open supplies", ">", "d"),
    ("drc", ">", "d"),
    ("antenna", ">", "d"),
    ("minutes", ">", ".1f"),
)
WIDTH = 10


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    return path.read_text()


# ------------------------------------------------------------------------------
# Readers
# ------------------------------------------------------------------------------
def unit_report(path):
    values = {}
    sections = set()
    for number, line in enumerate(read(path).splitlines(), 1):
        if not line.strip():
            continue
        heading = re.fullmatch(r"==== (\w+)", line)
        if heading:
            sections.add(heading.group(1))
            continue
        match = re.fullmatch(r"(\S+(?: \S+)*?)\s{2,}(\S+)", line.rstrip())
        if not match or match.group(1) not in UNIT_FIELDS:
            raise ReportError(f"{path}:{number}: line not understood: {line!r}")
        name, text = match.groups()
        try:
            values[name] = UNIT_FIELDS[name](text)
        except ValueError:
            raise ReportError(f"{path}:{number}: {name}: value not understood: {text!r}")
    for section in SECTIONS:
        if section not in sections:
            raise ReportError(f"{path}: section {section} missing")
    for name in UNIT_FIELDS:
        if name not in values:
            raise ReportError(f"{path}: {name} missing")
    return values


def drc_count(report, log):
    # The router writes one entry a violation, and an empty file for none
    entries = read(report).count("violation type:")
    counts = re.findall(r"Number of violations = (\d+)", read(log))
    if not counts:
        raise ReportError(f"{log}: no violation count of the router")
    if int(counts[-1]) != entries:
        raise ReportError(f"{log}: {counts[-1]} violations, {report} lists {entries}")
    return entries


def antenna_count(log):
    nets = re.findall(r"Found (\d+) net violations", read(log))
    pins = re.findall(r"Found (\d+) pin violations", read(log))
    if not nets or not pins:
        raise ReportError(f"{log}: no antenna check after routing")
    return int(nets[-1]) + int(pins[-1])


def run_minutes(work):
    stamps = []
    for name in ("start.txt", "end.txt"):
        text = read(work / name).strip()
        if not text.isdigit():
            raise ReportError(f"{work / name}: time not understood: {text!r}")
        stamps.append(int(text))
    return (stamps[1] - stamps[0]) / 60.0


# ------------------------------------------------------------------------------
# Row
# ------------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description="Prints one row of a layout run.")
    parser.add_argument("work", type=Path, help="WORK_HOME of the run")
    parser.add_argument("unit")
    parser.add_argument("build")
    parser.add_argument("--header", action="store_true")
    args = parser.parse_args()

    reports = args.work / "reports" / PLATFORM / args.unit / VARIANT
    logs = args.work / "logs" / PLATFORM / args.unit / VARIANT
    try:
        row = unit_report(reports / "6_unit.rpt")
        row["drc"] = drc_count(reports / "5_route_drc.rpt", logs / "5_2_route.log")
        row["antenna"] = antenna_count(logs / "5_2_route.log")
        row["minutes"] = run_minutes(args.work)
    except ReportError as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return 1
    row["unit"] = args.unit
    row["build"] = args.build

    if args.header:
        print(" ".join(f"{name:{align}{max(WIDTH, len(name))}}" for name, align, _ in COLUMNS))
    print(" ".join(f"{row[name]:{align}{max(WIDTH, len(name))}{kind}}" for name, align, kind in COLUMNS))

    failures = [f"{name} {row[name]}" for name in ("unrouted nets", "open supplies", "drc") if row[name] != 0]
    failures += [f"{name} {row[name]:.3f}" for name in ("setup slow", "setup fast", "hold slow", "hold fast")
                 if row[name] < 0]
    if failures:
        print(f"pnr_report: {args.unit} not closed: {', '.join(failures)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

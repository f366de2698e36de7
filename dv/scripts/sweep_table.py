#!/usr/bin/env python3
import argparse
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("--sizes", nargs="+", required=True)
parser.add_argument("--runs", nargs="+", required=True)
parser.add_argument("--log", default="build/test/lane{size}_{run}.log")
args = parser.parse_args()

MEASURE = re.compile(r"^MEASURE (\S+) stalls (\d+) cycles (\d+) refused (\d+)$")

cells = {}
problems = []
for run in args.runs:
    for size in args.sizes:
        path = args.log.format(size=size, run=run)
        try:
            with open(path) as handle:
                lines = handle.read().splitlines()
        except OSError:
            problems.append(f"{path}: missing")
            continue
        found = [MEASURE.match(line) for line in lines]
        found = [match for match in found if match]
        if len(found) != 1:
            problems.append(f"{path}: {len(found)} MEASURE lines")
            continue
        if not any(line.startswith("TEST PASSED:") for line in lines):
            problems.append(f"{path}: run failed")
            continue
        stalls, cycles = int(found[0][2]), int(found[0][3])
        if cycles <= 0:
            problems.append(f"{path}: no cycles measured")
            continue
        cells[run, size] = (stalls, cycles)

header = ["trace"] + [f"LANE_W={size}" for size in args.sizes]
print("retire stall cycles in percent of the cycles to the last commit")
print("  ".join(f"{text:>14}" for text in header))
for run in args.runs:
    row = [run]
    for size in args.sizes:
        if (run, size) in cells:
            stalls, cycles = cells[run, size]
            row.append(f"{100.0 * stalls / cycles:.3f} ({stalls})")
        else:
            row.append("-")
    print("  ".join(f"{text:>14}" for text in row))
for text in problems:
    print(f"error: {text}")
sys.exit(1 if problems else 0)

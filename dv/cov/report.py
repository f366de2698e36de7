#!/usr/bin/env python3
import argparse
import glob
import re
import sys
from collections import defaultdict

parser = argparse.ArgumentParser()
parser.add_argument("merged")
parser.add_argument("--exclusions", default="dv/cov/exclusions.txt")
parser.add_argument("--logs", default="build/cov/run")
parser.add_argument("--goal", type=float, default=90.0)
parser.add_argument("--missed", default="build/cov/missed.txt")
args = parser.parse_args()


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# EXCLUSIONS
exclusions = []
with open(args.exclusions) as handle:
    for number, text in enumerate(handle, 1):
        if not text.strip():
            continue
        fields = text.split(None, 2)
        match = re.fullmatch(r"(\d+)-(\d+)", fields[1]) if len(fields) == 3 else None
        if not match:
            sys.exit(f"{args.exclusions}:{number}: expected 'file first-last reason'")
        exclusions.append([fields[0], int(match[1]), int(match[2]), fields[2].strip(), 0])


def excluded(path, line):
    for item in exclusions:
        if item[0] == path and item[1] <= line <= item[2]:
            item[4] += 1
            return True
    return False


# POINTS
# One point per source position and kind, hit when any instance hit it.
points = {}
user = {}
with open(args.merged) as handle:
    for text in handle:
        match = re.match(r"C '(.*)' (\d+)$", text.rstrip("\n"))
        if not match:
            continue
        keys = dict(item.split("\x02", 1) for item in match[1].split("\x01") if "\x02" in item)
        count = int(match[2])
        kind = keys.get("page", "").split("/")[0]
        path = keys.get("f", "")
        line = int(keys.get("l", 0))
        if kind == "v_user":
            name = keys.get("o") or f"{path}:{line}"
            where = f"{path}:{line}"
            user[where, name] = user.get((where, name), 0) + count
            continue
        if kind not in ("v_line", "v_branch") or not re.fullmatch(r"rtl/[^/]+\.v", path):
            continue
        if excluded(path, line):
            continue
        key = (path, line, keys.get("n", ""), kind, keys.get("o", ""))
        lines = span_lines(keys.get("S"), line)
        old = points.get(key, (0, set()))
        points[key] = (old[0] + count, old[1] | lines)

# SOURCE LINES
# A line is covered when every statement point that spans it was hit.
line_hit = defaultdict(lambda: True)
branch = defaultdict(lambda: [0, 0])
missed_branch = defaultdict(list)
for (path, line, _, kind, comment), (count, lines) in points.items():
    if kind == "v_line":
        for number in lines:
            line_hit[path, number] &= count > 0
    else:
        branch[path][1] += 1
        if count:
            branch[path][0] += 1
        else:
            missed_branch[path].append(f"{line}({comment})")

per_file = defaultdict(lambda: [0, 0])
missed_lines = defaultdict(list)
for (path, number), hit in line_hit.items():
    per_file[path][1] += 1
    if hit:
        per_file[path][0] += 1
    else:
        missed_lines[path].append(number)


def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ",".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def percent(pair):
    return 100.0 * pair[0] / pair[1] if pair[1] else 100.0


# TABLE
files = sorted(set(per_file) | set(branch) | set(glob.glob("rtl/*.v")))
print(f"{'file':<22} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
total_lines = [0, 0]
total_branches = [0, 0]
for path in files:
    lines, branches = per_file[path], branch[path]
    for total, pair in ((total_lines, lines), (total_branches, branches)):
        total[0] += pair[0]
        total[1] += pair[1]
    print(f"{path:<22} {lines[0]:>6}/{lines[1]:<6} {percent(lines):>6.1f}  "
          f"{branches[0]:>6}/{branches[1]:<6} {percent(branches):>6.1f}")
print(f"{'total':<22} {total_lines[0]:>6}/{total_lines[1]:<6} {percent(total_lines):>6.1f}  "
      f"{total_branches[0]:>6}/{total_branches[1]:<6} {percent(total_branches):>6.1f}")

print("\nexclusions:")
for path, first, last, reason, removed in exclusions:
    print(f"  {path} {first}-{last}: {removed} points removed ({reason})")

with open(args.missed, "w") as handle:
    for path in files:
        if missed_lines[path] or missed_branch[path]:
            handle.write(f"{path}\n  lines {ranges(missed_lines[path])}\n")
            handle.write(f"  branches {' '.join(missed_branch[path])}\n")
print(f"\nuncovered lines and branches: {args.missed}")

# COVER POINTS
print("\nassertion cover properties:")
for (where, name), count in sorted(user.items()):
    print(f"  {'hit' if count else 'NOT HIT':<8} {count:>8}  {name} ({where})")
if not user:
    print("  none reported")

declared = set()
for source in glob.glob("dv/tb/*.svh"):
    with open(source) as handle:
        for text in handle:
            if re.search(r"\b(hit|require)\(", text):
                declared.update(re.findall(r'"([a-z0-9_]+)"', text))
hits = defaultdict(int)
for log in glob.glob(f"{args.logs}/*.log"):
    with open(log) as handle:
        for text in handle:
            match = re.match(r"\s+cover (\S+) (\d+)$", text)
            if match:
                hits[match[1]] += int(match[2])
print("\ntestbench cover points:")
for name in sorted(declared | set(hits)):
    print(f"  {'hit' if hits[name] else 'NOT HIT':<8} {hits[name]:>8}  {name}")

# No points at all means the RTL was not measured.
failed = (not total_lines[1] or not total_branches[1] or percent(total_lines) < args.goal or
          percent(total_branches) < args.goal)
print(f"\nline {percent(total_lines):.1f}%, branch {percent(total_branches):.1f}%, goal {args.goal:.0f}%: "
      f"{'FAILED' if failed else 'met'}")
sys.exit(1 if failed else 0)

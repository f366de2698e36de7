#!/usr/bin/env python3
import argparse
import glob
import re
import sys
from collections import defaultdict

# BLOCKS
# file list and testbench of each block
BLOCKS = {
    "bpu": ("rtl/pn_bpu.f", "dv/tb"),
    "itp": ("rtl/pn_itp.f", "dv/tb_itp"),
    "mdp": ("rtl/pn_mdp.f", "dv/tb_mdp"),
}

parser = argparse.ArgumentParser()
parser.add_argument("merged")
parser.add_argument("--block", choices=sorted(BLOCKS), default="bpu")
parser.add_argument("--exclusions", default="dv/cov/exclusions.txt")
parser.add_argument("--logs", default="build/cov/run")
parser.add_argument("--goal", type=float, default=90.0)
parser.add_argument("--missed", default="build/cov/missed.txt")
parser.add_argument("--require-covers", action="store_true",
                    help="fail on every missed cover point that is not waived")
args = parser.parse_args()

UNITS = ("bpu", "req", "wgt", "sum", "trk", "rcv", "trn", "csr", "rst",
         "itp", "ireq", "itab", "itrk", "ircv", "iupd", "icsr",
         "mdp", "mreq", "mtab", "mtrk", "mtrn", "mcsr")
STAGE = re.compile(r"^(p\d|t\d|q|d)$")
MEASURES = ("line", "branch", "toggle")


def span_lines(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def file_list(name):
    files = set()
    with open(name) as handle:
        for text in handle:
            fields = text.split()
            if len(fields) == 2 and fields[0] == "-f":
                files |= file_list(fields[1])
            elif len(fields) == 1 and fields[0].endswith(".v"):
                files.add(fields[0])
    return files


BLOCK_FILES = file_list(BLOCKS[args.block][0])

# EXCLUSIONS
# A line 'block name' gives the lines after it to that block.
ranges_out = []
toggle_rules = []
constants = []
waivers = {}
with open(args.exclusions) as handle:
    block = None
    for number, text in enumerate(handle, 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        if text.startswith("block "):
            block = text.split()[1]
            if block not in BLOCKS:
                sys.exit(f"{args.exclusions}:{number}: unknown block {block}")
            continue
        if block is None:
            sys.exit(f"{args.exclusions}:{number}: exclusion before the first 'block' line")
        if block != args.block:
            continue
        if text.startswith("const "):
            fields = text.split(None, 4)
            match = re.fullmatch(r"(\d+)-(\d*)", fields[3]) if len(fields) == 5 else None
            if not match:
                sys.exit(f"{args.exclusions}:{number}: expected 'const file net first-[last] reason'")
            last = int(match[2]) if match[2] else 1 << 30
            constants.append([fields[1], fields[2], int(match[1]), last, fields[4].strip(), 0])
            continue
        fields = text.split(None, 2)
        if len(fields) == 3 and fields[0] == "cover":
            waivers[fields[1]] = fields[2].strip()
            continue
        if len(fields) == 3 and fields[0] == "toggle":
            words = set(fields[1].split(","))
            if not all(re.fullmatch(r"[a-z]+", word) for word in words):
                sys.exit(f"{args.exclusions}:{number}: toggle words must be lower-case letters")
            toggle_rules.append([words, fields[2].strip(), set(), 0])
            continue
        match = re.fullmatch(r"(\d+)-(\d+)", fields[1]) if len(fields) == 3 else None
        if not match:
            sys.exit(f"{args.exclusions}:{number}: expected 'file first-last reason', "
                     "'toggle words reason' or 'cover name reason'")
        ranges_out.append([fields[0], int(match[1]), int(match[2]), fields[2].strip(), 0])


def excluded(path, line):
    for item in ranges_out:
        if item[0] == path and item[1] <= line <= item[2]:
            item[4] += 1
            return True
    return False


def name_words(net):
    """Words of a net's own name, without scope, unit prefix, stage suffix or digits."""
    words = net.split(".")[-1].split("_")
    if words[0] == "pn":
        words = words[1:]
        if words and words[0] in UNITS:
            words = words[1:]
    return {re.sub(r"\d+$", "", word) for word in words if not STAGE.match(word)}


# POINTS
# Hits merged over instances
points = {}
toggles = {}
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
        if kind not in ("v_line", "v_branch", "v_toggle") or path not in BLOCK_FILES:
            continue
        if excluded(path, line):
            continue
        if kind == "v_toggle":
            point = re.fullmatch(r"(.+?)((?:\[\d+\])*):(0->1|1->0)", keys.get("o", ""))
            if not point:
                sys.exit(f"{args.merged}: unparsed toggle point {keys.get('o')!r}")
            key = (path, point[1], point[2], point[3])
            toggles[key] = toggles.get(key, 0) + count
            continue
        key = (path, line, keys.get("n", ""), kind, keys.get("o", ""))
        lines = span_lines(keys.get("S"), line)
        old = points.get(key, (0, set()))
        points[key] = (old[0] + count, old[1] | lines)

# SOURCE LINES
# A line is covered when every statement point that spans it was hit.
line_hit = defaultdict(lambda: True)
score = {measure: defaultdict(lambda: [0, 0]) for measure in MEASURES}
missed = {measure: defaultdict(list) for measure in MEASURES}
for (path, line, _, kind, comment), (count, lines) in points.items():
    if kind == "v_line":
        for number in lines:
            line_hit[path, number] &= count > 0
    else:
        score["branch"][path][1] += 1
        if count:
            score["branch"][path][0] += 1
        else:
            missed["branch"][path].append(f"{line}({comment})")

for (path, number), hit in line_hit.items():
    score["line"][path][1] += 1
    if hit:
        score["line"][path][0] += 1
    else:
        missed["line"][path].append(number)

# TOGGLE
# Nets of one or two bits are flags and always count.
width = defaultdict(int)
for path, net, bits, _ in toggles:
    indices = re.findall(r"\[(\d+)\]", bits)
    width[path, net] = max(width[path, net], int(indices[-1]) + 1 if indices else 1)

data_nets = set()
for path, net in width:
    if width[path, net] <= 2:
        continue
    words = name_words(net)
    for rule in toggle_rules:
        if words & rule[0]:
            rule[2].add((path, net))
            data_nets.add((path, net))
            break


def constant(path, net, bits):
    indices = re.findall(r"\[(\d+)\]", bits)
    bit = int(indices[-1]) if indices else 0
    for item in constants:
        if item[0] == path and item[1] == net and item[2] <= bit <= item[3]:
            item[5] += 1
            return True
    return False


net_missed = defaultdict(list)
for (path, net, bits, direction), count in toggles.items():
    if (path, net) in data_nets:
        for rule in toggle_rules:
            if (path, net) in rule[2]:
                rule[3] += 1
        continue
    if constant(path, net, bits):
        continue
    score["toggle"][path][1] += 1
    if count:
        score["toggle"][path][0] += 1
    else:
        net_missed[path, net].append(f"{bits}{direction}")
for (path, net), holes in sorted(net_missed.items()):
    missed["toggle"][path].append(f"{net} {' '.join(sorted(holes))}")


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


def cell(pair):
    if not pair[1]:
        return f"{'none':>13} {'':>6}"
    return f"{pair[0]:>6}/{pair[1]:<6} {percent(pair):>6.1f}"


# TABLE
files = sorted(BLOCK_FILES)
print(f"{'unit':<22} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}  {'toggles':>13} {'%':>6}")
total = {measure: [0, 0] for measure in MEASURES}
short = []
for path in files:
    row = []
    for measure in MEASURES:
        pair = score[measure][path]
        total[measure][0] += pair[0]
        total[measure][1] += pair[1]
        row.append(cell(pair))
        if pair[1] and percent(pair) < args.goal:
            short.append(f"{path} {measure} {percent(pair):.1f}%")
    print(f"{path:<22} " + "  ".join(row))
print(f"{'total':<22} " + "  ".join(cell(total[measure]) for measure in MEASURES))

print("\nexclusions:")
for path, first, last, reason, removed in ranges_out:
    print(f"  {path} {first}-{last}: {removed} points removed ({reason})")
for words, reason, nets, removed in toggle_rules:
    print(f"  toggle {','.join(sorted(words))}: {len(nets)} nets, {removed} points removed ({reason})")
for path, net, first, last, reason, removed in constants:
    bits = f"{first}-{last if last < 1 << 30 else ''}"
    print(f"  const {path} {net} {bits}: {removed} points removed ({reason})")

with open(args.missed, "w") as handle:
    for path in files:
        if any(missed[measure][path] for measure in MEASURES):
            handle.write(f"{path}\n  lines {ranges(missed['line'][path])}\n")
            handle.write(f"  branches {' '.join(missed['branch'][path])}\n")
            handle.write("  toggles\n")
            for text in missed["toggle"][path]:
                handle.write(f"    {text}\n")
    handle.write("\ndata nets left out of toggle coverage:\n")
    for path, net in sorted(data_nets):
        handle.write(f"  {path} {net} ({width[path, net]} bits)\n")
print(f"\nuncovered lines, branches and toggles, and the data nets: {args.missed}")

# COVER POINTS
# A waiver names a testbench cover, or a checker's cover as file:label.
def cover_state(key, count):
    if key in waivers:
        seen.add(key)
        return "waived" if not count else "hit"
    if not count and args.require_covers:
        failed_covers.append(f"cover point missed: {key}")
    return "hit" if count else "NOT HIT"


seen = set()
failed_covers = []
print("\nassertion cover properties:")
for (where, name), count in sorted(user.items()):
    state = cover_state(f"{where.rsplit(':', 1)[0]}:{name}", count)
    print(f"  {state:<8} {count:>8}  {name} ({where})")
if not user:
    print("  none reported")
    if args.require_covers:
        failed_covers.append("no assertion cover properties")

declared = set()
for source in glob.glob(f"{BLOCKS[args.block][1]}/*.svh"):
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
    print(f"  {cover_state(name, hits[name]):<8} {hits[name]:>8}  {name}")

if waivers:
    print("\ncover points waived:")
    for key, reason in waivers.items():
        print(f"  {key} ({reason})")
        if key not in seen:
            failed_covers.append(f"waiver of an unknown cover point: {key}")

# No points of a measure at all means the RTL was not measured.
for measure in MEASURES:
    if not total[measure][1]:
        short.append(f"no {measure} points")
print()
for text in short:
    print(f"below goal: {text}")
for text in failed_covers:
    print(text)
print(f"line {percent(total['line']):.1f}%, branch {percent(total['branch']):.1f}%, "
      f"toggle {percent(total['toggle']):.1f}%, goal {args.goal:.0f}% in every unit"
      f"{' and every cover point' if args.require_covers else ''}: {'FAILED' if short or failed_covers else 'met'}")
sys.exit(1 if short or failed_covers else 0)

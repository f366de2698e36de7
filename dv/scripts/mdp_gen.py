#!/usr/bin/env python3
import argparse
import random
import re
import sys

PC_MASK = (1 << 39) - 1
ADDR_MASK = (1 << 64) - 1
SIZES = (1, 2, 4, 8)
ELEMENT = 8
DATA_BASE = 0x1_0000_0000
REGION = 1 << 24
HEADROOM = 0x1000
STACK_TOP = 0x3f_ffff_f000
WINDOW = 64
PATTERNS = ("distance", "alternate", "readers", "independent")
DEFAULT_WEIGHTS = {"distance": 2, "alternate": 1, "readers": 1, "independent": 2}
THROUGHPUT_WEIGHTS = {"distance": 1, "alternate": 0, "readers": 0, "independent": 19}
THROUGHPUT_OPS = 260000


# STATIC OPS
# The address of an op in pass i is base + stride * (i - lag) + offset. A
# spread op takes a fixed permutation of i in its place.
class Op:
    def __init__(self, kind, size, base, stride, offset=0, lag=0, spread=None):
        self.kind = kind
        self.size = size
        self.base = base
        self.stride = stride
        self.offset = offset
        self.lag = lag
        self.spread = spread
        self.pc = None

    def address(self, step):
        if self.spread is not None:
            step = (step * self.spread[0] + self.spread[1]) % self.spread[2]
        return (self.base + self.stride * (step - self.lag) + self.offset) & ADDR_MASK


class Body:
    def __init__(self, rng):
        self.rng = rng
        self.regions = 0
        self.spills = 0
        self.slots = []
        self.after = []

    def region(self):
        self.regions += 1
        return DATA_BASE + self.regions * REGION + HEADROOM

    def spill_slot(self):
        self.spills += 1
        return STACK_TOP - ELEMENT * self.spills

    # Sizes and offsets inside one 8-byte element, so that a load always
    # overlaps its store. Most loads match the store exactly.
    def store_shape(self):
        size = self.rng.choice((8, 8, 8, 4, 4, 2, 1))
        return size, size * self.rng.randrange(ELEMENT // size)

    def load_shape(self, size, offset):
        if self.rng.random() < 0.7:
            return size, offset
        while True:
            load_size = self.rng.choice(SIZES)
            load_offset = load_size * self.rng.randrange(ELEMENT // load_size)
            if load_offset < offset + size and offset < load_offset + load_size:
                return load_size, load_offset

    def element_stream(self):
        return self.region(), ELEMENT * self.rng.choice((1, 1, 2, 4))

    def lag(self, max_lag):
        return self.rng.randint(0, max_lag)

    # A load of lag 0 must follow its store in the pass.
    def add(self, store_slot, loads):
        self.slots.append(store_slot)
        for load in loads:
            self.slots.append([load])
            if load.lag == 0:
                self.after.append((store_slot, self.slots[-1]))

    # PATTERNS
    # A quarter of the pairs are a spill and its fill.
    def distance(self, max_lag):
        if self.rng.random() < 0.25:
            base, stride, lag = self.spill_slot(), 0, 0
            size, offset, load_size, load_offset = 8, 0, 8, 0
        else:
            base, stride = self.element_stream()
            lag = self.lag(max_lag)
            size, offset = self.store_shape()
            load_size, load_offset = self.load_shape(size, offset)
        store = Op("S", size, base, stride, offset)
        load = Op("L", load_size, base, stride, load_offset, lag)
        self.add([store], [load])
        return 2, 1

    # The two stores share a slot, the first running in even passes and the
    # second in odd ones. About a third of the pairs write a scalar.
    def alternate(self, max_lag):
        if self.rng.random() < 0.3:
            base, stride, lag = self.region(), 0, 0
        else:
            base, stride = self.element_stream()
            lag = self.lag(max_lag)
        size, offset = self.store_shape()
        load_size, load_offset = self.load_shape(size, offset)
        first = Op("S", size, base, stride, offset)
        second = Op("S", size, base, stride, offset)
        load = Op("L", load_size, base, stride, load_offset, lag)
        self.add([first, second], [load])
        return 2, 1

    def readers(self, max_lag):
        base, stride = self.element_stream()
        size, offset = self.store_shape()
        loads = []
        for _ in range(self.rng.randint(2, 4)):
            load_size, load_offset = self.load_shape(size, offset)
            loads.append(Op("L", load_size, base, stride, load_offset, self.lag(max_lag)))
        self.add([Op("S", size, base, stride, offset)], loads)
        return 1 + len(loads), 1

    def independent(self, kind):
        size = self.rng.choice((8, 8, 4, 4, 2, 1))
        op = Op(kind, size, self.region(), size * self.rng.choice((1, 1, 2, 8)))
        if kind == "L" and self.rng.random() < 0.3:
            op.stride = size
            op.spread = (2 * self.rng.randrange(1, 2048) + 1, self.rng.randrange(4096), 4096)
        self.slots.append([op])

    # LAYOUT
    def place(self, code_base):
        self.rng.shuffle(self.slots)
        for store_slot, load_slot in self.after:
            first = self.slots.index(store_slot)
            second = self.slots.index(load_slot)
            if second < first:
                self.slots[first], self.slots[second] = load_slot, store_slot
        pc = code_base
        for slot in self.slots:
            for op in slot:
                pc += 4 * self.rng.randint(1, 4)
                op.pc = pc
        return pc


def build(args, weights, rng):
    body = Body(rng)
    total = sum(weights.values())
    stores_wanted = round(args.body * args.store_share)
    used = 0
    stores = 0
    for pattern in PATTERNS[:-1]:
        share = args.body * weights[pattern] / total
        count = 0
        while count < share - 0.5:
            ops, pattern_stores = getattr(body, pattern)(args.max_lag)
            count += ops
            stores += pattern_stores
        used += count
    free = args.body - used
    if not 0 <= stores_wanted - stores <= free:
        sys.exit(f"the weights give {stores} stores and {used} ops of {args.body} in dependent"
                 f" patterns, so a store share of {args.store_share} cannot be met")
    for n in range(free):
        body.independent("S" if n < stores_wanted - stores else "L")
    code_base = 0x10000 + 0x1000 * rng.randrange(64)
    code_end = body.place(code_base)
    return body, code_base, code_end


def generate(args, weights):
    rng = random.Random(args.seed)
    body, code_base, code_end = build(args, weights, rng)
    records = []
    step = 0
    while len(records) < args.ops:
        for slot in body.slots:
            op = slot[0] if len(slot) == 1 else slot[step % 2]
            records.append((op.kind, op.pc, op.address(step), op.size))
            if len(records) == args.ops:
                break
        step += 1

    stores = sum(kind == "S" for kind, _, _, _ in records)
    load_pcs = len({pc for kind, pc, _, _ in records if kind == "L"})
    store_pcs = len({pc for kind, pc, _, _ in records if kind == "S"})
    options = " ".join(f"--{pattern} {weights[pattern]}" for pattern in PATTERNS)
    with open(args.out, "w") as out:
        out.write(f"# mdp_gen.py --seed {args.seed} --ops {args.ops} --body {args.body}"
                  f" --store-share {args.store_share} --max-lag {args.max_lag} {options}\n")
        out.write(f"# ops {len(records)} loads {len(records) - stores} stores {stores}"
                  f" load_pcs {load_pcs} store_pcs {store_pcs}\n")
        out.write(f"# body of {args.body} ops at {load_pcs + store_pcs} PCs, code {code_base:x}"
                  f" to {code_end:x}, {step} passes\n")
        for kind, pc, address, size in records:
            out.write(f"{kind} {pc & PC_MASK:x} {address:x} {size}\n")
    print(f"{args.out}: {len(records)} ops, {len(records) - stores} loads at {load_pcs} PCs,"
          f" {stores} stores at {store_pcs} PCs, {step} passes of a {args.body}-op body")


# SELF-CHECK
# A load aliases when it overlaps one of the last WINDOW stores before it, and
# the youngest such store names its store PC.
RECORD = re.compile(r"([LS]) ([0-9a-f]{1,10}) ([0-9a-f]{1,16}) ([1248])\n?")
COUNTS = re.compile(r"# (?:.* )?ops (\d+) loads (\d+) stores (\d+)( |$)")


def parse(path):
    records = []
    counts = None
    try:
        trace = open(path)
    except OSError as error:
        sys.exit(f"{path}: {error.strerror}")
    with trace:
        for number, line in enumerate(trace, 1):
            if line.startswith("#"):
                match = COUNTS.match(line)
                if match:
                    counts = dict(zip(("ops", "loads", "stores"), map(int, match.groups()[:3])))
                continue
            match = RECORD.fullmatch(line)
            pc = int(match.group(2), 16) if match else 0
            if not match or pc > PC_MASK or pc & 1:
                sys.exit(f"{path} line {number}: bad record '{line.rstrip()}'")
            records.append((match.group(1), pc, int(match.group(3), 16), int(match.group(4))))
    return records, counts


def check(args):
    records, counts = parse(args.check)
    stores = sum(kind == "S" for kind, _, _, _ in records)
    loads = len(records) - stores
    found = {"ops": len(records), "loads": loads, "stores": stores}
    failures = []
    if counts is None:
        failures.append("no count line in the header")
    elif counts != found:
        failures.append(f"header counts {counts} but the file holds {found}")
    if len(records) < args.min_ops:
        failures.append(f"{len(records)} ops, under {args.min_ops}")

    last = {}
    aliasing = 0
    partners = {}
    seen = 0
    for kind, pc, address, size in records:
        if kind == "S":
            for byte in range(address, address + size):
                last[byte] = (seen, pc)
            seen += 1
            continue
        youngest = max((last[b] for b in range(address, address + size) if b in last), default=None)
        if youngest is not None and youngest[0] >= seen - WINDOW:
            aliasing += 1
            partners.setdefault(pc, set()).add(youngest[1])

    share = stores / len(records) if records else 0.0
    alias = 100 * aliasing / loads if loads else 0.0
    spread = [sum(len(s) == n for s in partners.values()) for n in (1, 2)]
    print(f"{args.check}: {len(records)} ops, {loads} loads, {stores} stores ({100 * share:.2f}%),"
          f" {len({pc for _, pc, _, _ in records})} PCs, {aliasing} loads ({alias:.2f}%) overlap"
          f" one of the last {WINDOW} stores, load PCs aliasing one store PC {spread[0]},"
          f" two {spread[1]}, more {len(partners) - sum(spread)}")
    if args.store_share is not None and abs(share - args.store_share) > args.tolerance:
        failures.append(f"store share {share:.4f}, not within {args.tolerance} of {args.store_share}")
    if args.min_alias is not None and alias < args.min_alias:
        failures.append(f"{alias:.2f}% of loads alias, under {args.min_alias}%")
    if args.max_alias is not None and alias > args.max_alias:
        failures.append(f"{alias:.2f}% of loads alias, over {args.max_alias}%")
    if failures:
        sys.exit(f"{args.check}: " + "; ".join(failures))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ops", type=int)
    parser.add_argument("--body", type=int, default=40)
    parser.add_argument("--store-share", type=float)
    parser.add_argument("--max-lag", type=int, default=2)
    for pattern in PATTERNS:
        parser.add_argument(f"--{pattern}", type=int, metavar="WEIGHT")
    parser.add_argument("--throughput", action="store_true")
    parser.add_argument("--check", metavar="TRACE")
    parser.add_argument("--tolerance", type=float, default=0.02)
    parser.add_argument("--min-ops", type=int, default=1)
    parser.add_argument("--min-alias", type=float, metavar="PERCENT")
    parser.add_argument("--max-alias", type=float, metavar="PERCENT")
    args = parser.parse_args()

    if args.check:
        check(args)
        return
    if args.out is None:
        parser.error("give an output file or --check TRACE")
    preset = THROUGHPUT_WEIGHTS if args.throughput else DEFAULT_WEIGHTS
    weights = {p: preset[p] if getattr(args, p) is None else getattr(args, p) for p in PATTERNS}
    if args.ops is None:
        args.ops = THROUGHPUT_OPS if args.throughput else 60000
    if args.store_share is None:
        args.store_share = 0.35
    if args.ops < 1 or not 8 <= args.body <= 256 or not 0 <= args.max_lag <= 8:
        parser.error("--ops must be positive, --body 8 to 256 and --max-lag 0 to 8")
    if not 0.0 <= args.store_share <= 1.0:
        parser.error("--store-share must be 0 to 1")
    if min(weights.values()) < 0 or sum(weights.values()) == 0:
        parser.error("pattern weights must be non-negative and not all zero")
    generate(args, weights)


if __name__ == "__main__":
    main()

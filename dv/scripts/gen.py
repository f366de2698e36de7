#!/usr/bin/env python3
import argparse
import random

BLOCK = 32
HISTORY = 31


def write_trace(path, header, records):
    with open(path, "w") as out:
        for line in header:
            out.write(f"# {line}\n")
        for pc, outcome in records:
            out.write(f"{pc:x} {outcome}\n")


# THRESHOLD TRACE
# Sites run in a fixed order, so the branch j places before a site is always
# the same site and each (site, distance) pair owns one weight of the path
# predictor. A few input sites are coin flips and feed the others.
def threshold(args):
    rng = random.Random(args.seed)
    pcs = []
    pc = args.base
    for _ in range(args.sites):
        pc += 2 * rng.randint(2, 6)
        pcs.append(pc)

    inputs = set(rng.sample(range(args.sites), args.inputs))
    rules = {}
    for site in range(args.sites):
        if site in inputs:
            continue
        count = rng.randint(1, args.terms)
        distances = rng.sample(range(1, HISTORY + 1), count)
        weights = [rng.choice((-1, 1)) * rng.choice((1, 1, 2, 3, 4, 6, 8)) for _ in distances]
        bias = rng.randint(-sum(abs(w) for w in weights) // 2, sum(abs(w) for w in weights) // 2)
        rules[site] = (bias, list(zip(distances, weights)))

    # signed outcomes, newest last
    history = [rng.choice((-1, 1)) for _ in range(HISTORY)]
    records = []
    site = 0
    while len(records) < args.branches:
        if site in inputs:
            outcome = int(rng.random() < 0.5)
        else:
            bias, terms = rules[site]
            score = 2 * bias + 1 + sum(2 * w * history[-d] for d, w in terms)
            outcome = int(score > 0)
        records.append((pcs[site], outcome))
        history = history[1:] + [1 if outcome else -1]
        site = (site + 1) % args.sites

    header = [f"threshold seed {args.seed} sites {args.sites} inputs {args.inputs}"
              f" terms up to {args.terms} branches {args.branches}",
              "inputs are coin flips; every other site is a weighted threshold of earlier outcomes"]
    write_trace(args.out, header, records)


# THROUGHPUT TRACE
# Loops of ten to thirty consecutive 32-byte blocks each run a few times. Block
# k holds two branches when floor(3(k+1)/10) > floor(3k/10), which spreads the
# two-branch blocks evenly. The ring is sized for the mean rate, and a cluster
# of them would stall fetch on a full ring.
def throughput(args):
    rng = random.Random(args.seed)
    tenths = round(10 * args.two)
    records = []
    blocks = 0
    two = 0
    while len(records) < args.branches:
        start = rng.randrange((args.footprint - 30) // 10) * 10
        length = 10 * rng.randint(1, 3)
        turns = rng.randint(2, 40)
        for turn in range(turns):
            for k in range(start, start + length):
                address = args.base + BLOCK * k
                first = (k * 7) % 12
                second = first + 1 + (k * 5) % (15 - first)
                leaves = k == start + length - 1
                last = int(leaves or rng.random() < 0.5)
                if (tenths * (k + 1)) // 10 > (tenths * k) // 10:
                    records.append((address + 2 * first, 0))
                    records.append((address + 2 * second, last))
                    two += 1
                else:
                    records.append((address + 2 * first, last))
                blocks += 1
                if len(records) >= args.branches:
                    break
            if len(records) >= args.branches:
                break
    if len(records) > args.branches:
        records = records[:args.branches]
        two -= 1

    header = [f"throughput seed {args.seed} footprint {args.footprint} blocks"
              f" branches {len(records)} blocks {blocks} two-branch {two}"]
    write_trace(args.out, header, records)


# WALK TRACE
# Fetch walks a static image of 32-byte blocks in loops of 10, 20 or 30
# consecutive blocks, each run 2 to 40 times. A loop may start at any block and
# wraps from the last block of the image to the first. Each image block keeps
# its own two slot offsets, slot 0 in the first half of the block and slot 1 in
# the second. Whether a walked block holds one branch or two follows from its
# place in the walk, so one image block can hold either on different visits.
def walk(args):
    if args.base % 4096 or args.blocks < 30:
        raise SystemExit("walk: the base must be 4 KiB aligned and the image at least 30 blocks")
    rng = random.Random(args.seed)
    offsets = [(rng.randint(0, 7), rng.randint(8, 15)) for _ in range(args.blocks)]
    hundredths = round(100 * args.two)
    records = []
    walked = 0
    two = 0
    loops = 0
    while len(records) < args.branches:
        start = rng.randrange(args.blocks)
        length = 10 * rng.randint(1, 3)
        turns = rng.randint(2, 40)
        loops += 1
        for turn in range(turns):
            for step in range(length):
                block = (start + step) % args.blocks
                address = args.base + BLOCK * block
                first, second = offsets[block]
                if args.placement == "random":
                    pair = rng.random() < args.two
                else:
                    pair = hundredths * (walked + 1) // 100 > hundredths * walked // 100
                pair = pair and len(records) + 2 <= args.branches

                # only the back edge is taken
                last = int(step == length - 1)
                if pair:
                    records.append((address + 2 * first, 0))
                    records.append((address + 2 * second, last))
                    two += 1
                else:
                    records.append((address + 2 * first, last))
                walked += 1
                if len(records) >= args.branches:
                    break
            if len(records) >= args.branches:
                break

    header = [f"walk seed {args.seed} image {args.blocks} blocks at {args.base:#x}"
              f" placement {args.placement} two {args.two} branches {args.branches}",
              f"blocks {walked} two-branch {two} loops {loops}"]
    write_trace(args.out, header, records)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("threshold")
    command.add_argument("--seed", type=int, default=1)
    command.add_argument("--sites", type=int, default=64)
    command.add_argument("--inputs", type=int, default=2)
    command.add_argument("--terms", type=int, default=24)
    command.add_argument("--branches", type=int, default=100000)
    command.add_argument("--base", type=lambda text: int(text, 0), default=0x20400)
    command.add_argument("out")
    command.set_defaults(run=threshold)

    command = commands.add_parser("throughput")
    command.add_argument("--seed", type=int, default=1)
    command.add_argument("--branches", type=int, default=200000)
    command.add_argument("--two", type=float, default=0.3)
    command.add_argument("--footprint", type=int, default=2048)
    command.add_argument("--base", type=lambda text: int(text, 0), default=0x40000)
    command.add_argument("out")
    command.set_defaults(run=throughput)

    command = commands.add_parser("walk")
    command.add_argument("--seed", type=int, default=1)
    command.add_argument("--branches", type=int, default=200000)
    command.add_argument("--two", type=float, default=0.3)
    command.add_argument("--placement", choices=("random", "even"), default="random")
    command.add_argument("--blocks", type=int, default=4096)
    command.add_argument("--base", type=lambda text: int(text, 0), default=0x80000)
    command.add_argument("out")
    command.set_defaults(run=walk)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()

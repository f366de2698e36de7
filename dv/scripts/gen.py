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

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()

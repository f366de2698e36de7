#!/usr/bin/env python3
import argparse
import random
import sys

BLOCK = 32
ADDR_MASK = (1 << 39) - 1
MAX_LENGTH = 256
MAX_HISTORY = 8


def aligned_up(value, align):
    return (value + align - 1) // align * align


# CODE IMAGE
# Handlers are at least 32 bytes long and end in their dispatch jump, so no two
# jump sites share a fetch block. The loop head is drawn for both variants, so
# one seed gives both the same loop.
class Image:
    def __init__(self, rng, handlers, calls, dispatch):
        self.base = 0x10000 + 0x1000 * rng.randrange(64)
        pc = self.base + 4 * rng.randint(8, 24)

        # central dispatch loop head
        central = pc + 4 * rng.randint(2, 6)
        self.dispatch = None
        if dispatch == "central":
            self.dispatch = central
            pc = aligned_up(central + 4, BLOCK)

        # handlers back to back
        self.entry = []
        self.jump = []
        for _ in range(handlers):
            size = 4 * rng.randint(8, 48)
            self.entry.append(pc)
            self.jump.append(pc + size - 4)
            pc += size

        # call sites in runtime routines
        self.call = []
        for _ in range(calls):
            pc = aligned_up(pc, BLOCK)
            self.call.append(pc + 4 * rng.randint(2, 6))
            pc += 4 * rng.randint(10, 20)

        # helpers of each call site, a few shared among opcodes
        pc = aligned_up(pc, 0x100)
        self.helper = []
        for _ in range(calls):
            pool = []
            for _ in range(rng.randint(2, max(2, handlers // 2))):
                pool.append(pc)
                pc += 4 * rng.randint(6, 40)
            self.helper.append(pool)
        self.end = pc


# BYTECODE LOOP
# Every handler appears once, and the rest are drawn with weights that fall off
# with rank, as opcode frequencies do in real bytecode.
def bytecode(rng, handlers, length, order):
    weights = [1.0 / (rank + 1) ** 0.8 for rank in range(handlers)]
    loop = order[:] if length >= handlers else rng.sample(order, length)
    loop += rng.choices(order, weights, k=max(0, length - handlers))
    rng.shuffle(loop)
    return loop


# CALLS
# Each call site picks its helper from a table indexed by the opcode.
def call_plan(rng, handlers, image):
    plan = []
    sites = len(image.call)
    for _ in range(handlers):
        draw = rng.random()
        count = 0 if sites == 0 or draw < 0.65 else 1 if draw < 0.95 or sites == 1 else 2
        plan.append([(site, rng.choice(image.helper[site]))
                     for site in sorted(rng.sample(range(sites), count))])
    return plan


def one_pass(loop, image, plan):
    records = []
    for pos, opcode in enumerate(loop):
        for site, helper in plan[opcode]:
            records.append((image.call[site], helper))
        jump = image.dispatch if image.dispatch is not None else image.jump[opcode]
        records.append((jump, image.entry[loop[(pos + 1) % len(loop)]]))
    return records


# Every branch of the repeated pass must follow from its pc and the last
# MAX_HISTORY targets, or the loop is drawn again.
def learnable(records):
    count = len(records)
    follows = {}
    for n, (pc, target) in enumerate(records):
        context = (pc,) + tuple(records[(n - d) % count][1] for d in range(1, MAX_HISTORY + 1))
        follows.setdefault(context, set()).add(target)
    return all(len(targets) == 1 for targets in follows.values())


def generate(args):
    rng = random.Random(args.seed)
    image = Image(rng, args.handlers, args.calls, args.dispatch)
    plan = call_plan(rng, args.handlers, image)
    order = list(range(args.handlers))
    rng.shuffle(order)
    for _ in range(100):
        loop = bytecode(rng, args.handlers, args.length, order)
        records = one_pass(loop, image, plan)
        if learnable(records):
            break
    else:
        sys.exit("no learnable loop found for these parameters")
    trace = [records[n % len(records)] for n in range(args.branches)]

    calls = sum(1 for pc, _ in trace if pc in image.call)
    sites = len({pc for pc, _ in trace})
    targets = len({target for _, target in trace})
    with open(args.out, "w") as out:
        out.write(f"# itp_gen.py --seed {args.seed} --handlers {args.handlers}"
                  f" --length {args.length} --dispatch {args.dispatch} --calls {args.calls}"
                  f" --branches {args.branches}\n")
        out.write(f"# indirect {len(trace)} calls {calls} sites {sites} targets {targets}"
                  f" code {image.base:x} to {image.end:x}\n")
        for pc, target in trace:
            out.write(f"{pc & ADDR_MASK:x} {target & ADDR_MASK:x}\n")
    print(f"{args.out}: {len(trace)} indirect branches ({calls} calls), {sites} sites,"
          f" {targets} targets, {len(loop)} opcodes over {args.handlers} handlers")


# SELF-CHECK
# A branch is determined by (pc, last k targets) when every branch of the trace
# with that context went to one target. Only branches after the warm-up count.
def read_trace(path):
    records = []
    with open(path) as trace:
        for line in trace:
            if line.startswith("#") or not line.strip():
                continue
            pc, target = line.split()
            records.append((int(pc, 16), int(target, 16)))
    return records


def check(args):
    records = read_trace(args.check)
    measured = len(records) - args.warmup
    if measured <= 0:
        sys.exit(f"{args.check}: {len(records)} branches, none after a warm-up of {args.warmup}")

    fractions = []
    for k in range(1, MAX_HISTORY + 1):
        contexts = []
        follows = {}
        for n, (pc, target) in enumerate(records):
            context = (pc,) + tuple(t for _, t in records[max(0, n - k):n])
            contexts.append(context)
            follows.setdefault(context, set()).add(target)
        determined = sum(1 for n in range(args.warmup, len(records))
                         if len(follows[contexts[n]]) == 1)
        fractions.append(determined / measured)

    print(f"{args.check}: {measured} branches after {args.warmup},"
          " determined by pc and last k targets: "
          + " ".join(f"k={k} {100 * f:.2f}%" for k, f in enumerate(fractions, 1)))
    if args.min is not None and 100 * fractions[-1] < args.min:
        sys.exit(f"{args.check}: {100 * fractions[-1]:.2f}% determined with k={MAX_HISTORY},"
                 f" under {args.min}%")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", nargs="?")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--handlers", type=int, default=24)
    parser.add_argument("--length", type=int, default=128)
    parser.add_argument("--dispatch", choices=("threaded", "central"), default="threaded")
    parser.add_argument("--calls", type=int, default=2)
    parser.add_argument("--branches", type=int, default=100000)
    parser.add_argument("--check", metavar="TRACE")
    parser.add_argument("--warmup", type=int, default=10000)
    parser.add_argument("--min", type=float, metavar="PERCENT")
    args = parser.parse_args()

    if args.check:
        check(args)
        return
    if args.out is None:
        parser.error("give an output file or --check TRACE")
    if not 16 <= args.handlers <= 32:
        parser.error("--handlers must be 16 to 32")
    if not 1 <= args.length <= MAX_LENGTH:
        parser.error(f"--length must be 1 to {MAX_LENGTH}")
    if not 0 <= args.calls <= 8 or args.branches < 1:
        parser.error("--calls must be 0 to 8 and --branches positive")
    generate(args)


if __name__ == "__main__":
    main()

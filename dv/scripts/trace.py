#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"}
DISASM = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s+(.*)$")
EXEC = re.compile(r"^Trace \d+: \S+ \[[0-9a-f]+/([0-9a-f]+)/")


def branch_sites(elf, objdump):
    listing = subprocess.run([objdump, "-d", "-M", "no-aliases", elf],
                             check=True, capture_output=True, text=True).stdout
    sites = {}
    for line in listing.splitlines():
        match = DISASM.match(line)
        if not match or match.group(3) not in BRANCHES:
            continue
        pc = int(match.group(1), 16)
        size = len(match.group(2)) // 2
        target = int(match.group(4).split(",")[-1].split()[0], 16)
        sites[pc] = (pc + size, target)
    return sites


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("out")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    args = parser.parse_args()

    sites = branch_sites(args.elf, args.objdump)
    run = subprocess.Popen([args.qemu, "-one-insn-per-tb", "-d", "exec,nochain", args.elf],
                           stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)

    # OUTCOMES FROM THE NEXT PC
    records = []
    pending = None
    insns = 0
    for line in run.stderr:
        match = EXEC.match(line)
        if not match:
            continue
        pc = int(match.group(1), 16)
        insns += 1
        if pending is not None:
            branch_pc, (fall, target) = pending
            if pc == fall and pc != target:
                records.append((branch_pc, 0))
            elif pc == target:
                records.append((branch_pc, 1))
            else:
                sys.exit(f"{args.elf}: branch at {branch_pc:x} went to {pc:x}")
        pending = (pc, sites[pc]) if pc in sites else None
    if run.wait() != 0:
        sys.exit(f"{args.elf}: program exited with {run.returncode}")
    if pending is not None:
        sys.exit(f"{args.elf}: trace ends on a branch")

    taken = sum(outcome for _, outcome in records)
    with open(args.out, "w") as out:
        out.write(f"# {args.elf}\n")
        out.write(f"# instructions {insns} branches {len(records)} taken {taken}"
                  f" sites {len({pc for pc, _ in records})}\n")
        for pc, outcome in records:
            out.write(f"{pc & ((1 << 39) - 1):x} {outcome}\n")
    print(f"{args.out}: {insns} instructions, {len(records)} branches, {taken} taken")


if __name__ == "__main__":
    main()

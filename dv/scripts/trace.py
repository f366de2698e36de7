#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys

BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"}
JUMPS = {"jalr", "c.jr", "c.jalr"}
LINK = {"ra", "t0", "x1", "x5"}
DISASM = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s+(.*)$")
EXEC = re.compile(r"^Trace \d+: \S+ \[[0-9a-f]+/([0-9a-f]+)/")


def disassemble(elf, objdump):
    return subprocess.run([objdump, "-d", "-M", "no-aliases", elf],
                          check=True, capture_output=True, text=True).stdout


def branch_sites(listing):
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


# A JALR with rd = x0 and rs1 = x1 or x5 is a return and is left to the return
# stack. Every other JALR is an indirect jump (rd = x0) or call.
def indirect_sites(listing):
    sites = {}
    for line in listing.splitlines():
        match = DISASM.match(line)
        if not match or match.group(3) not in JUMPS:
            continue
        operands = match.group(4).split("#")[0].strip()
        if match.group(3) == "jalr":
            rd, address = operands.split(",")
            rs1 = address[address.index("(") + 1:address.index(")")]
        else:
            rd = "ra" if match.group(3) == "c.jalr" else "zero"
            rs1 = operands
        call = rd not in ("zero", "x0")
        if not call and rs1 in LINK:
            continue
        sites[int(match.group(1), 16)] = call
    return sites


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("out", nargs="?")
    parser.add_argument("--indirect", metavar="OUT")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    args = parser.parse_args()
    if args.out is None and args.indirect is None:
        parser.error("give an output file, --indirect or both")

    listing = disassemble(args.elf, args.objdump)
    sites = branch_sites(listing)
    jumps = indirect_sites(listing) if args.indirect else {}
    run = subprocess.Popen([args.qemu, "-one-insn-per-tb", "-d", "exec,nochain", args.elf],
                           stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)

    # OUTCOMES FROM THE NEXT PC
    records = []
    pending = None
    insns = 0
    indirect = []
    pending_jump = None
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
        if pending_jump is not None:
            indirect.append((pending_jump, pc))
        pending_jump = pc if pc in jumps else None
    if run.wait() != 0:
        sys.exit(f"{args.elf}: program exited with {run.returncode}")
    if pending is not None:
        sys.exit(f"{args.elf}: trace ends on a branch")
    if pending_jump is not None:
        sys.exit(f"{args.elf}: trace ends on an indirect branch")

    if args.indirect:
        write_indirect(args, insns, indirect, jumps)
    if args.out is None:
        return

    taken = sum(outcome for _, outcome in records)
    with open(args.out, "w") as out:
        out.write(f"# {args.elf}\n")
        out.write(f"# instructions {insns} branches {len(records)} taken {taken}"
                  f" sites {len({pc for pc, _ in records})}\n")
        for pc, outcome in records:
            out.write(f"{pc & ((1 << 39) - 1):x} {outcome}\n")
    print(f"{args.out}: {insns} instructions, {len(records)} branches, {taken} taken")


def write_indirect(args, insns, records, jumps):
    mask = (1 << 39) - 1
    calls = sum(jumps[pc] for pc, _ in records)
    sites = len({pc for pc, _ in records})
    targets = len({target for _, target in records})
    with open(args.indirect, "w") as out:
        out.write(f"# {args.elf}\n")
        out.write(f"# instructions {insns} indirect {len(records)} calls {calls}"
                  f" sites {sites} targets {targets}\n")
        for pc, target in records:
            out.write(f"{pc & mask:x} {target & mask:x}\n")
    print(f"{args.indirect}: {insns} instructions, {len(records)} indirect branches"
          f" ({calls} calls), {sites} sites, {targets} targets")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

BRANCHES = {"beq", "bne", "blt", "bge", "bltu", "bgeu", "c.beqz", "c.bnez"}
JUMPS = {"jalr", "c.jr", "c.jalr"}
LINK = {"ra", "t0", "x1", "x5"}
DISASM = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]+)\s+(\S+)\s+(.*)$")
EXEC = re.compile(r"^Trace \d+: \S+ \[[0-9a-f]+/([0-9a-f]+)/")
PLAIN = re.compile(r"^(c\.)?f?([ls])([bhwd])u?(sp)?$")
ATOMIC = re.compile(r"^(lr|sc|amo[a-z]+)\.([wd])(\.(aq|rl|aqrl))?$")
BASE = re.compile(r"(-?\w*)\((\w+)\)")
SIZES = {"b": 1, "h": 2, "w": 4, "d": 8}
ABI = ["zero", "ra", "sp", "gp", "tp", "t0", "t1", "t2", "s0", "s1"] \
    + [f"a{n}" for n in range(8)] + [f"s{n}" for n in range(2, 12)] + [f"t{n}" for n in range(3, 7)]
RESERVED_VA = "0x100000000"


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


# An AMO or SC writes memory and is kept as a store. LR is a load.
def memory_sites(listing):
    sites = {}
    for line in listing.splitlines():
        match = DISASM.match(line)
        if not match:
            continue
        plain = PLAIN.match(match.group(3))
        atomic = ATOMIC.match(match.group(3))
        if plain:
            kind = "L" if plain.group(2) == "l" else "S"
            size = SIZES[plain.group(3)]
        elif atomic:
            kind = "L" if atomic.group(1) == "lr" else "S"
            size = SIZES[atomic.group(2)]
        else:
            continue
        base = BASE.search(match.group(4).split("#")[0])
        reg = base.group(2)
        number = int(reg[1:]) if re.fullmatch(r"x\d+", reg) else 8 if reg == "fp" else ABI.index(reg)
        offset = int(base.group(1), 0) if base.group(1) not in ("", "-") else 0
        sites[int(match.group(1), 16)] = (kind, size, f"x{number}/", offset)
    return sites


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("elf")
    parser.add_argument("out", nargs="?")
    parser.add_argument("--indirect", metavar="OUT")
    parser.add_argument("--memory", metavar="OUT")
    parser.add_argument("--qemu", default="qemu-riscv64")
    parser.add_argument("--objdump", default="riscv64-unknown-elf-objdump")
    args = parser.parse_args()
    if args.out is None and args.indirect is None and args.memory is None:
        parser.error("give an output file, --indirect, --memory or several")

    listing = disassemble(args.elf, args.objdump)
    sites = branch_sites(listing)
    jumps = indirect_sites(listing) if args.indirect else {}
    accesses = memory_sites(listing) if args.memory else {}
    command = [args.qemu, "-one-insn-per-tb", "-d", "exec,nochain", args.elf]
    folder = None
    environment = None
    if args.memory:
        # The stack address follows the guest address space, the environment
        # and the program path, so all three are fixed to keep the data
        # addresses the same from run to run. The register dump goes to a log
        # file on stderr, because a log file is buffered and plain stderr is
        # not.
        qemu = shutil.which(args.qemu)
        if qemu is None:
            sys.exit(f"{args.qemu}: not found")
        folder, name = os.path.split(os.path.abspath(args.elf))
        command = [os.path.abspath(qemu), "-R", RESERVED_VA, "-one-insn-per-tb",
                   "-d", "cpu,exec,nochain", "-D", "/dev/stderr", name]
        environment = {}
    run = subprocess.Popen(command, cwd=folder, env=environment, stdout=subprocess.DEVNULL,
                           stderr=subprocess.PIPE, text=True)

    # OUTCOMES FROM THE NEXT PC
    records = []
    pending = None
    insns = 0
    indirect = []
    pending_jump = None
    memory = []
    access = None
    for line in run.stderr:
        if access is not None and line.startswith(" x") and access[2] in line:
            kind, size, reg, offset = access
            fields = line.split()
            value = next(int(v, 16) for r, v in zip(fields[::2], fields[1::2]) if r.startswith(reg))
            memory.append((kind, pc, (value + offset) & ((1 << 64) - 1), size))
            access = None
            continue
        match = EXEC.match(line)
        if not match:
            continue
        if access is not None:
            sys.exit(f"{args.elf}: no register dump for the access at {pc:x}")
        pc = int(match.group(1), 16)
        access = accesses.get(pc)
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
    if access is not None:
        sys.exit(f"{args.elf}: no register dump for the access at {pc:x}")
    if pending is not None:
        sys.exit(f"{args.elf}: trace ends on a branch")
    if pending_jump is not None:
        sys.exit(f"{args.elf}: trace ends on an indirect branch")

    if args.indirect:
        write_indirect(args, insns, indirect, jumps)
    if args.memory:
        write_memory(args, insns, memory)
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


def write_memory(args, insns, records):
    mask = (1 << 39) - 1
    stores = sum(kind == "S" for kind, _, _, _ in records)
    load_pcs = len({pc for kind, pc, _, _ in records if kind == "L"})
    store_pcs = len({pc for kind, pc, _, _ in records if kind == "S"})
    with open(args.memory, "w") as out:
        out.write(f"# {args.elf}\n")
        out.write(f"# instructions {insns} ops {len(records)} loads {len(records) - stores}"
                  f" stores {stores} load_pcs {load_pcs} store_pcs {store_pcs}\n")
        for kind, pc, address, size in records:
            out.write(f"{kind} {pc & mask:x} {address:x} {size}\n")
    print(f"{args.memory}: {insns} instructions, {len(records)} memory ops,"
          f" {len(records) - stores} loads at {load_pcs} PCs, {stores} stores at {store_pcs} PCs")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
import argparse
import re
import subprocess
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
COLUMNS = ["id", "file", "line", "operator", "old", "new", "test", "waiver"]

# OPERATORS
# First match on a line
OPERATORS = [
    ("invert_condition", re.compile(r"\bif \((.*)\)(\s*begin)?\s*$"),
     lambda m: f"if (!({m.group(1)})){m.group(2) or ''}"),
    ("swap_logical", re.compile(r"&&|\|\|"),
     lambda m: "||" if m.group(0) == "&&" else "&&"),
    ("swap_bitwise", re.compile(r"(?<=\s)[&|](?=\s)"),
     lambda m: "|" if m.group(0) == "&" else "&"),
    ("equal_to_unequal", re.compile(r"==|!="),
     lambda m: "!=" if m.group(0) == "==" else "=="),
    ("off_by_one", re.compile(r"(?<=[+\-<>=] )(\d+)\b(?!')(?!\)\s*\{)"),
     lambda m: str(int(m.group(1)) + 1)),
    ("drop_term", re.compile(r" [&|^+] ~?[A-Za-z_][\w]*(\[[^\]]*\])?(?=[\s;)}])"),
     lambda m: ""),
    ("stuck_bit", re.compile(r"(?<!\{)1'b[01]"),
     lambda m: "1'b1" if m.group(0) == "1'b0" else "1'b0"),
]

CONTROL = re.compile(
    r"\bif \(|\bcase\b|\?|==|!=|&&|\|\||valid|ready|fire|kill|stall|flush|"
    r"redirect|restore|sweep|full|empty|take|done|head|tail|occ|level|live|"
    r"room|enable|busy|state|hit|write|sel\b|_en\b")
SKIP = re.compile(
    r"^\s*(//|/\*|\*|`|module\b|endmodule|input\b|output\b|inout\b|parameter\b|"
    r"localparam\b|for\s*\(|genvar\b|integer\b|function\b|end|begin\s*$|else\s*$|"
    r"default\s*:)|\$|assert|assume|cover|rst_n")


# Lines that only load a constant, such as reset values, are left out.
CONSTANT_LOAD = re.compile(r"<=\s*(\{+[^;]*\{1'b[01]\}\}+|\d*'[bdh][\w]+|[A-Z_0-9]+)\s*;")


def candidates(path):
    """Lines of a file that an operator applies to, outside macro-only code."""
    found = []
    depth = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        stripped = text.strip()
        if stripped.startswith("`ifdef PN_ASAP7") or stripped.startswith("`ifndef"):
            depth += 1
        elif stripped.startswith("`endif") and depth:
            depth -= 1
        if depth or not stripped or SKIP.search(stripped) or CONSTANT_LOAD.search(stripped):
            continue
        code = stripped.split("//")[0].rstrip()
        if any(pattern.search(code) for _, pattern, _ in OPERATORS):
            found.append((str(path), number, code))
    return found


def shuffled(items, count, seed):
    """Pick count items with shuf and a fixed random source."""
    if not items or count <= 0:
        return []
    keys = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = (f"pinite-{seed}\n" * 200000).encode()
    source_file = Path("/tmp") / f"pinite-shuf-{seed}"
    source_file.write_bytes(source)
    picked = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source_file}"],
        input=keys, capture_output=True, text=True, check=True).stdout.split()
    source_file.unlink()
    return [items[int(k)] for k in picked]


def mutate(code, seed):
    applicable = [(name, pattern, rewrite) for name, pattern, rewrite in OPERATORS
                  if pattern.search(code)]
    name, pattern, rewrite = shuffled(applicable, 1, seed)[0]
    return name, pattern.sub(rewrite, code, count=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--top-up", action="store_true",
                        help="add rows for files drawn before, on lines not yet drawn")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        rows = [line.split("\t") for line in TABLE.read_text().splitlines()
                if line and not line.startswith("#") and not line.startswith("id\t")]
    drawn = {row[1] for row in rows}
    if drawn & set(args.files) and not args.top_up:
        raise SystemExit(f"already drawn: {sorted(drawn & set(args.files))}")
    seed = f"{args.unit}-top-up-{len(rows)}" if args.top_up else args.unit

    taken = {(row[1], row[4]) for row in rows}
    pool = [c for f in args.files for c in candidates(f) if (c[0], c[2]) not in taken]
    control = [c for c in pool if CONTROL.search(c[2])]
    data = [c for c in pool if not CONTROL.search(c[2])]
    control_count = (args.count + 1) // 2
    picked = shuffled(control, control_count, f"{seed}-control")
    picked += shuffled(data, args.count - len(picked), f"{seed}-data")
    if len(picked) < args.count:
        rest = [c for c in control if c not in picked]
        picked += shuffled(rest, args.count - len(picked), f"{seed}-rest")

    next_id = 1 + max((int(row[0][1:]) for row in rows), default=0)
    lines = []
    for offset, (path, number, code) in enumerate(sorted(picked)):
        mutant_id = f"M{next_id + offset:02d}"
        operator, new = mutate(code, mutant_id)
        lines.append("\t".join([mutant_id, path, str(number), operator, code, new,
                                args.test, ""]))

    if not TABLE.exists():
        TABLE.write_text(
            "# Deliberate test bugs: each row is a one-line fault that the named\n"
            "# test must catch. Rows leave only when they no longer build or their\n"
            "# line is gone; later draws only add rows.\n"
            + "\t".join(COLUMNS) + "\n")
    with TABLE.open("a") as table:
        for line in lines:
            table.write(line + "\n")
            print(line)


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
"""Draw one-line RTL faults per unit and append them to the mutant table."""

import argparse
import os
import random
import re
import subprocess
import sys

# Fixed operator list, tried in this order of preference after a seeded shuffle
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    ("&&", "||"),
    ("||", "&&"),
    (" & ", " | "),
    (" | ", " & "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("'0", "'1"),
    ("!(", "("),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*count\w*|\w*full\w*|"
                     r"\w*empty\w*|\w*busy\w*|\w*pending\w*|\w*grant\w*|\w*enable\w*|\w*_en\w*|"
                     r"\w*armed\w*|\w*last\w*|\w*done\w*)\b")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|parameter|localparam|input|output|logic|"
                  r"typedef|assert|assume|cover|\w+\s*:\s*assert|function|endfunction|"
                  r"begin|end\b|else\s*$|\)|\(|\.|default:\s*$)")


def candidates(path):
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            line = text.rstrip("\n")
            code = line.split("//", 1)[0]
            if not code.strip() or SKIP.match(code) or "CTR_ASSERT" in code or "$" in code:
                continue
            # Nonblocking assignments are not comparisons
            body = re.sub(r"^\s*[\w\.\[\]:\s]+<=", "", code)
            ops = [(old, new) for old, new in OPERATORS if old in body]
            if ops:
                rows.append((path, number, line, ops, bool(CONTROL.search(code))))
    return rows


def shuf(items, count, seed):
    """Pick count items with shuf and a fixed random source."""
    if not items or count <= 0:
        return []
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = f"/tmp/ctr_shuf_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write(random.Random(seed).randbytes(1 << 16))
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in out]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that must catch the faults")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = []
    for path in args.files:
        rows += candidates(path)
    control = [r for r in rows if r[4]]
    data = [r for r in rows if not r[4]]
    half = args.count // 2
    picked = shuf(control, args.count - half, args.seed) + shuf(data, half, args.seed + 1)
    if len(picked) < args.count:
        sys.exit(f"only {len(picked)} candidate lines for {args.unit}")

    existing = 0
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            existing = sum(1 for line in handle if line.startswith("M"))
    rng = random.Random(args.seed)
    with open(args.table, "a", encoding="utf-8") as handle:
        if handle.tell() == 0:
            handle.write("id\tunit\tkind\tfile\tline\told\tnew\ttest\tverdict\n")
        for index, (path, number, line, ops, is_control) in enumerate(picked):
            old_op, new_op = rng.choice(ops)
            new = line.replace(old_op, new_op, 1)
            kind = "control" if is_control else "data"
            handle.write(f"M{existing + index + 1:02d}\t{args.unit}\t{kind}\t{path}\t{number}\t"
                         f"{line.strip()}\t{new.strip()}\t{args.test}\t\n")
    print(f"{args.unit}: {len(picked)} faults appended to {args.table}")


if __name__ == "__main__":
    main()

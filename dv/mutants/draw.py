#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""

import argparse
import random
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Fixed share of faults per unit, half on control lines: 30 over the first ten
# units, and the scrub's share drawn when its own tests first passed
SHARE = {
    "arb": 4, "lkp": 3, "csr": 3, "cmdq": 3, "check": 3,
    "shadow": 2, "trie": 3, "free": 3, "plan": 2, "shuf": 4,
    "scrub": 4,
}

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1\b(?!')", "+ 2"),
    (r"- 1\b(?!')", "- 2"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
]

CONTROL = re.compile(r"\bif \(|\bcase\b|state|valid|ready|busy|done|enable|grant")
SKIP = re.compile(r"^\s*(//|import|module|endmodule|localparam|parameter|input|output|logic|typedef|`)")


def changed_lines(path, revision):
    # List the line numbers that differ from the given revision
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path.relative_to(ROOT).as_posix()],
                          cwd=ROOT, capture_output=True, text=True, check=True).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first = int(start)
        numbers.update(range(first, first + (1 if count == "" else int(count))))
    return numbers


def candidates(unit, revision=None):
    files = sorted(ROOT.glob(f"rtl/atc_{unit}.sv")) + sorted(ROOT.glob(f"rtl/atc_{unit}_*.sv"))
    control, data = [], []
    for path in files:
        changed = changed_lines(path, revision) if revision else None
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if changed is not None and number not in changed:
                continue
            if SKIP.match(text) or "<=" not in text and "=" not in text and "if (" not in text:
                continue
            if not any(re.search(pattern, text) for pattern, _ in OPERATORS):
                continue
            entry = (path.relative_to(ROOT).as_posix(), number, text)
            (control if CONTROL.search(text) else data).append(entry)
    return control, data


def shuffled(entries, seed):
    # Draw with shuf from a fixed random source so the draw repeats
    lines = "\n".join(f"{index}" for index in range(len(entries)))
    source = ROOT / "build" / "mutants" / f"random-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    result = subprocess.run(["shuf", f"--random-source={source}"], input=lines,
                            capture_output=True, text=True, check=True)
    return [entries[int(index)] for index in result.stdout.split()]


def drawn_lines(rows, unit):
    # Mark each row's line where it stands now, also when its text has moved
    drawn = set()
    for row in rows:
        _, row_unit, path, line, _, old = row.split("\t")[:6]
        if row_unit != unit:
            continue
        drawn.add((path, int(line)))
        source = ROOT / path
        if not source.is_file():
            continue
        matches = [index for index, text in enumerate(source.read_text().splitlines(), 1) if text.strip() == old]
        if matches:
            drawn.add((path, min(matches, key=lambda match: abs(match - int(line)))))
    return drawn


def mutate(text):
    for pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit", choices=sorted(SHARE))
    parser.add_argument("--test", required=True, help="make target that must catch the faults")
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--top-up", type=int, default=0,
                        help="draw this many more faults for a unit whose row left the table")
    parser.add_argument("--kind", choices=["control", "data"],
                        help="with --top-up or --further, draw only lines of this kind")
    parser.add_argument("--further", type=int, default=0,
                        help="draw this many more faults for a unit, from the lines not drawn before")
    parser.add_argument("--changed-since", metavar="REVISION",
                        help="with --further, draw only from lines that differ from this git revision")
    args = parser.parse_args()
    if args.further and not args.kind:
        parser.error("--further needs --kind")
    if args.changed_since and not args.further:
        parser.error("--changed-since needs --further")

    rows = TABLE.read_text().splitlines(True) if TABLE.exists() else [HEADER]
    drawn = drawn_lines(rows[1:], args.unit)
    if drawn and not (args.top_up or args.further):
        sys.exit(f"faults for {args.unit} were drawn already")
    control, data = candidates(args.unit, args.changed_since)
    if args.further:
        # Add rows of one kind from the lines not drawn before, in the seeded order
        pool = shuffled(control if args.kind == "control" else data, args.seed)
        fresh = [entry for entry in pool if (entry[0], entry[1]) not in drawn]
        if len(fresh) < args.further:
            sys.exit(f"only {len(fresh)} {args.kind} lines of {args.unit} are left to draw")
        picked = fresh[: args.further]
    elif args.top_up:
        # Replace lost rows from the lines not drawn before, control lines first
        pools = {"control": shuffled(control, args.seed), "data": shuffled(data, args.seed)}
        ordered = pools[args.kind] if args.kind else pools["control"] + pools["data"]
        fresh = [entry for entry in ordered if (entry[0], entry[1]) not in drawn]
        picked = fresh[: args.top_up]
    else:
        share = SHARE[args.unit]
        picked = shuffled(control, args.seed)[: (share + 1) // 2] + shuffled(data, args.seed)[: share // 2]
    next_id = 1 + max((int(row.split("\t")[0][1:]) for row in rows[1:]), default=0)
    for path, number, text in picked:
        new = mutate(text)
        kind = "control" if CONTROL.search(text) else "data"
        rows.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new.strip()}\t{args.test}\n")
        print(f"drew M{next_id:02d} {path}:{number} ({kind})")
        next_id += 1
    TABLE.write_text("".join(rows))


if __name__ == "__main__":
    main()

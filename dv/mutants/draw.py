#!/usr/bin/env python3
"""Draw mutant lines of one unit with shuf and append them to the table."""
import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

# Fixed operator list: (pattern, replacement)
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r" \^ ", " & "),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|enable|flush|credit|pnum|last|sop|eop|\bif\b|case|grant|busy|"
    r"timeout|tag|link|stall|hold|done|pending|fire|select")
SKIP = re.compile(r"^\s*(//|.*rst_n|import|module|endmodule|package|localparam|parameter|typedef|input|output|"
                  r"assert|assume|cover|\)|\(|`)")

HEADER = ("# Deliberate test bugs: each row is one planted fault, applied only to a copy of the RTL.\n"
          "id\tunit\tfile\tline\tkind\told\tnew\ttest\twaiver\n")


def candidates(files):
    rows = []
    for path in files:
        in_reset = False
        for number, text in enumerate(open(path), 1):
            body = text.rstrip("\n")
            # Skip reset values: a register loaded before it is read makes them equivalent mutants
            if re.search(r"!\s*rst_n", body):
                in_reset = True
                continue
            if in_reset:
                in_reset = not re.match(r"\s*end\b", body)
                continue
            if SKIP.match(body) or "//" in body:
                continue
            operators = [op for op in OPERATORS if re.search(op[0], body)]
            if operators:
                kind = "control" if CONTROL_WORDS.search(body) else "data"
                rows.append((path, number, kind, body, operators))
    return rows


def shuf_pick(lines, count, seed):
    # Feed shuf a fixed byte stream so the draw repeats
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as items:
        source.write(stream)
        source.flush()
        items.write("\n".join(lines) + "\n")
        items.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}", items.name],
                                capture_output=True, text=True, check=True)
    return [int(x) for x in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    args = parser.parse_args()

    if not os.path.exists(args.table):
        open(args.table, "w").write(HEADER)
    existing = [l.split("\t") for l in open(args.table).read().splitlines()
                if l.strip() and not l.startswith("#")][1:]
    taken = {(r[2], r[3]) for r in existing}
    next_id = max((int(r[0][1:]) for r in existing), default=0) + 1

    rows = [r for r in candidates(args.files) if (r[0], str(r[1])) not in taken]
    rng = random.Random(args.seed)
    added = []
    for kind, count in (("control", args.control), ("data", args.data)):
        pool = [r for r in rows if r[2] == kind]
        if len(pool) < count:
            sys.exit(f"draw: {args.unit} has {len(pool)} {kind} lines, {count} wanted")
        for index in shuf_pick([str(i) for i in range(len(pool))], count, f"{args.seed}:{args.unit}:{kind}"):
            path, number, _, body, operators = pool[index]
            pattern, replacement = rng.choice(operators)
            matches = list(re.finditer(pattern, body))
            match = rng.choice(matches)
            new = body[:match.start()] + replacement + body[match.end():]
            added.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{body.strip()}\t"
                         f"{new.strip()}\t{args.test}\t\n")
            next_id += 1

    with open(args.table, "a") as table:
        table.writelines(added)
    for row in added:
        print("draw: " + row.rstrip().replace("\t", " | "))


if __name__ == "__main__":
    main()

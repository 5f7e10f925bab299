#!/usr/bin/env python3
# ============================================================================
# draw.py : draw RTL lines for planted faults and append them to the table
# ============================================================================
# Usage: draw.py UNIT:TEST:GLOB[,GLOB]... [--count N]
# Lines are drawn with shuf from a fixed random source, half from control
# logic and half from datapath logic, and each gets the first operator of the
# fixed list that applies to it. Rows are only ever appended.
import glob
import os
import re
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
SEED_TEXT = "nootka-mc-mutant-draw"
HEADER = ("# Deliberate test bugs. Each row is a one-line fault planted in a copy of\n"
          "# the RTL by dv/mutants/run.py, never in the product; the named test must fail.\n"
          "id\tunit\tkind\tfile\tline\told\tnew\ttest\tstatus\n")

# ---------------------------------------------------------------- operators
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" < ", " >= "),
    (r" >= ", " < "),
    (r" \+ 1", " - 1"),
    (r" - 1", " + 1"),
    (r"\bif \(", "if (!"),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"~", ""),
]
CONTROL = re.compile(r"\bif \(|\bcase\b|valid|ready|state|grant|credit|_en\b|_en_|hold|busy|full|empty")
SKIP = re.compile(r"^\s*(//|localparam|parameter|input|output|wire|reg|`|module|endmodule|genvar)")


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            if replacement == "if (!":
                return re.sub(r"\bif \((.*)\) begin", r"if (!(\1)) begin", text, count=1)
            return re.sub(pattern, replacement, text, count=1)
    return None


def candidates(patterns):
    rows = []
    paths = sorted({p for pattern in patterns.split(",") for p in glob.glob(pattern)})
    for path in paths:
        if True:
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    text = text.rstrip("\n")
                    if SKIP.match(text) or not text.strip():
                        continue
                    new = mutate(text)
                    if new and new != text:
                        kind = "control" if CONTROL.search(text) else "data"
                        rows.append((kind, path, number, text, new))
    return rows


def shuffle(lines):
    seed = subprocess.run(["bash", "-c", f"yes {SEED_TEXT} | head -c 65536"],
                          capture_output=True).stdout
    with open("/tmp/nk_mutant_seed", "wb") as handle:
        handle.write(seed)
    result = subprocess.run(["shuf", "--random-source=/tmp/nk_mutant_seed"],
                            input="\n".join(lines), capture_output=True, text=True)
    return result.stdout.splitlines()


def main():
    args = sys.argv[1:]
    count = 30
    if "--count" in args:
        at = args.index("--count")
        count = int(args[at + 1])
        del args[at:at + 2]
    units = {a.split(":")[0]: a.split(":")[1:] for a in args}
    existing = set()
    next_id = 1
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            for line in handle:
                if line.startswith("#") or line.startswith("id\t"):
                    continue
                fields = line.rstrip("\n").split("\t")
                existing.add((fields[3], fields[5]))
                next_id = max(next_id, int(fields[0][1:]) + 1)
    else:
        with open(TABLE, "w") as handle:
            handle.write(HEADER)
    pool = {"control": [], "data": []}
    for unit, (test, patterns) in sorted(units.items()):
        for kind, path, number, old, new in candidates(patterns):
            if (path, old) not in existing:
                pool[kind].append("\t".join([unit, kind, path, str(number), old, new, test]))
    picked = []
    for kind in ("control", "data"):
        picked += shuffle(sorted(pool[kind]))[: count // 2]
    with open(TABLE, "a") as handle:
        for row in picked:
            handle.write(f"M{next_id:02d}\t{row}\tdrawn\n")
            next_id += 1
    print(f"{len(picked)} rows appended to {TABLE}")


if __name__ == "__main__":
    main()

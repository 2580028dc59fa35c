#!/usr/bin/env python3
# Mutant draw

import argparse
import csv
import pathlib
import random
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status"]

SKIP = re.compile(
    r"^\s*($|//|/\*|\*|`|module\b|endmodule|import\b|input\b|output\b|inout\b|logic\b|"
    r"localparam\b|parameter\b|typedef\b|end\b|begin\b|else\s*(begin)?\s*$|endcase|"
    r"endfunction|function\b|return\b|generate|endgenerate|genvar\b|default:\s*$|\)|\(|"
    r"assert\b|assume\b|cover\b|property\b|kgw_\w+\s*(#|\w+\s*\()|\.\w+\(.*\),?\s*$)"
)
CONTROL = re.compile(r"\bif\b|\bcase\b|state|valid|ready|enable|grant|request|pause|&&|\|\||==|!=")

# Fixed operator list
OPERATORS = [
    ("eq_to_ne", r" == ", " != "),
    ("ne_to_eq", r" != ", " == "),
    ("and_to_or", r" && ", " || "),
    ("or_to_and", r" \|\| ", " && "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("ge_to_gt", r" >= ", " > "),
    ("plus_to_minus", r" \+ ", " - "),
    ("minus_to_plus", r" - ", " + "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
    ("bitand_to_bitor", r" & ", " | "),
    ("bitor_to_bitand", r" \| ", " & "),
    ("invert_if", r"\bif \(", "if (!"),
]


def candidates(units):
    rows = []
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_chk.sv"):
                continue
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                if SKIP.match(text):
                    continue
                usable = [op for op in OPERATORS if re.search(op[1], text)]
                if not usable:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((unit, path.relative_to(ROOT).as_posix(), number, kind, text))
    return rows


def shuffled(lines, seed):
    # Draw with shuf so the draw can be repeated from the seed alone
    source = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return source.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="khondalite")
    parser.add_argument("--test", nargs="*", default=[], help="unit=test pairs")
    args = parser.parse_args()
    tests = dict(pair.split("=", 1) for pair in args.test)

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in existing}

    # Draw half control and half data lines
    pool = [row for row in candidates(args.units) if (row[1], str(row[2])) not in taken]
    keys = [f"{row[1]}:{row[2]}" for row in pool]
    order = shuffled(keys, args.seed)
    index = {key: row for key, row in zip(keys, pool)}
    wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    picked = []
    for key in order:
        row = index[key]
        if wanted[row[3]] > 0:
            wanted[row[3]] -= 1
            picked.append(row)
    if any(wanted.values()):
        sys.exit(f"not enough candidate lines: {wanted}")

    # Pick each fault from the fixed list
    chooser = random.Random(args.seed)
    next_id = 1 + max([int(row["id"]) for row in existing] or [0])
    for unit, path, number, kind, text in picked:
        usable = [op for op in OPERATORS if re.search(op[1], text)]
        name, pattern, replacement = chooser.choice(usable)
        spans = [m.span() for m in re.finditer(pattern, text)]
        start, end = chooser.choice(spans)
        mutated = text[:start] + replacement + text[end:]
        if name == "invert_if":
            mutated = invert_condition(text, start)
        existing.append({
            "id": str(next_id), "unit": unit, "file": path, "line": str(number), "kind": kind,
            "operator": name, "old": text.strip(), "new": mutated.strip(),
            "test": tests.get(unit, ""), "status": "drawn"})
        print(f"drew {next_id}: {path}:{number} {name}")
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(existing)


def invert_condition(text, start):
    # Wrap the whole if condition in a negation
    open_at = text.index("(", start)
    depth = 0
    for position in range(open_at, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return text[:open_at] + "(!(" + text[open_at + 1:position] + "))" + text[position + 1:]
    return text


if __name__ == "__main__":
    main()

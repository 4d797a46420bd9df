#!/usr/bin/env python3
"""Draw mutant lines once with shuf and append them to the mutant table.

Deliberate test bugs: every row of mutants.tsv is a fault planted on purpose in a copy of the RTL.
"""
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
HEADER = "id\tunit\tclass\tfile\tline\told\tnew\ttest\n"

# unit -> (file globs, test that should catch its faults)
UNITS = {
    "up": (["rtl/cht_up_*.sv"], "unit:up"),
    "tag": (["rtl/cht_tag_*.sv"], "unit:tag"),
    "mshr": (["rtl/cht_mshr*.sv"], "unit:mshr"),
    "dp": (["rtl/cht_data_path.sv", "rtl/cht_dp_*.sv"], "unit:dp"),
    "salt": (["rtl/cht_salt_*.sv", "rtl/cht_hash.sv", "rtl/cht_dom_alloc.sv"], "unit:salt"),
    "regs": (["rtl/cht_apb_regs.sv"], "unit:salt"),
}

# fixed operator list, tried in this order
OPERATORS = [
    ("eq", r"==", "!="),
    ("ne", r"!=", "=="),
    ("and", r"&&", "||"),
    ("or", r"\|\|", "&&"),
    ("lt", r"(?<![<=!])<(?![<=])", "<="),
    ("ge", r">=", ">"),
    ("inc", r"\+ 1'b1", "- 1'b1"),
    ("one", r"1'b1", "1'b0"),
    ("zero", r"1'b0", "1'b1"),
    ("not", r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|issue|grant|hold|due|busy|full|empty|pop|push|wake|free|done)\b|_valid|_ready|_state")


def candidate_lines(unit):
    globs, _ = UNITS[unit]
    rows = []
    for pattern in globs:
        for path in sorted(ROOT.glob(pattern)):
            in_checks = False
            for number, text in enumerate(path.read_text().splitlines(), start=1):
                stripped = text.strip()
                if stripped.startswith("`ifndef SYNTHESIS"):
                    in_checks = True
                if in_checks or not stripped or stripped.startswith("//"):
                    continue
                if re.match(r"(input|output|logic|localparam|parameter|typedef|import|module|function|end|assert)\b", stripped):
                    continue
                if any(re.search(op[1], text) for op in OPERATORS):
                    kind = "control" if CONTROL.search(text) else "data"
                    rows.append((str(path.relative_to(ROOT)), number, kind, text))
    return rows


def shuf_pick(items, count, seed):
    if not items:
        return []
    listing = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = hashlib.sha256(seed.encode()).digest() * 4096
    with open("/tmp/cht_mutant_random", "wb") as handle:
        handle.write(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/cht_mutant_random"],
                         input=listing, capture_output=True, text=True, check=True).stdout
    return [items[int(x)] for x in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--per-unit", type=int, default=5)
    parser.add_argument("--seed", default="chartreuse-mutants-1")
    args = parser.parse_args()

    existing = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[3], r.split("\t")[4]) for r in existing}
    next_id = max([int(r.split("\t")[0][1:]) for r in existing] + [0]) + 1
    rows = []
    for unit in args.units:
        lines = [r for r in candidate_lines(unit) if (r[0], str(r[1])) not in taken]
        half = args.per_unit // 2
        control = shuf_pick([r for r in lines if r[2] == "control"], args.per_unit - half, args.seed + unit + "c")
        data = shuf_pick([r for r in lines if r[2] == "data"], half, args.seed + unit + "d")
        for path, number, kind, text in control + data:
            applicable = [op for op in OPERATORS if re.search(op[1], text)]
            name, pattern, replacement = shuf_pick(applicable, 1, f"{args.seed}{path}{number}")[0]
            mutated = re.sub(pattern, replacement, text, count=1)
            rows.append(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t{mutated.strip()}\t{UNITS[unit][1]}")
            next_id += 1
    with open(TABLE, "a" if TABLE.exists() else "w") as handle:
        if not existing:
            handle.write(HEADER)
        for row in rows:
            handle.write(row + "\n")
    print(f"added {len(rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())

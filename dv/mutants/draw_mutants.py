#!/usr/bin/env python3
# ============================================================================
# draw_mutants.py
# Draw mutant lines across the units and pick faults
# ============================================================================
"""Draws one-line RTL faults and appends them to the mutant table.

Candidate lines of each unit are listed in file order, split into control
and data lines, and shuffled by shuf with a fixed random source. The first
operator of OPERATORS that occurs on a drawn line gives its fault. Rows are
only ever added: lines already in the table are skipped.
"""

import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver", "proof"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r">>>", ">>"),
    (r"<<<", ">>>"),
    (r"(?<![<>])<<(?![<=])", ">>"),
    (r"(?<![&])&(?![&])", "|"),
    (r"(?<![|])\|(?![|])", "&"),
    (r"\^", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_WORDS = re.compile(
    r"\b\w*(valid|first|last|count|cnt|state|busy|ready|pending|enable|en|"
    r"start|done|swap|mode|select|sel|phase_idx|wr|rd|load|clear|reset|hold|"
    r"freeze|flag|clamp|slip|commit|apply|boundary|tick|update)\w*\b",
    re.IGNORECASE,
)


def candidate_lines(path):
    """Lines of code that carry an operator, with their class."""
    out = []
    in_block_comment = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_block_comment:
            if "*/" in stripped:
                in_block_comment = False
            continue
        if stripped.startswith("/*"):
            in_block_comment = "*/" not in stripped
            continue
        code = stripped.split("//")[0].strip()
        if not code or code.startswith(("import", "module", "endmodule", "package",
                                        "localparam", "parameter", "typedef",
                                        "input", "output", "`", "assert", "cover")):
            continue
        # generate conditions are fixed at elaboration
        if re.search(r"begin\s*:\s*g_", code):
            continue
        if not re.search(r"=|\bif\b|\?|\bcase\b", code):
            continue
        if mutate(code) is None:
            continue
        cls = "control" if CONTROL_WORDS.search(code) else "data"
        out.append((number, cls, text))
    return out


def masked(code):
    """The code with index and range expressions blanked, so that widths
    and bit selects are never mutated."""
    out = []
    depth = 0
    for ch in code:
        if ch == "[":
            depth += 1
        elif ch == "]":
            depth -= 1
            out.append(ch)
            continue
        out.append("#" if depth > 0 else ch)
    return "".join(out)


def mutate(code):
    mask = masked(code)
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, mask)
        if not match:
            continue
        return code[: match.start()] + replacement + code[match.end():]
    return None


def shuffled(items, seed):
    """Order items with shuf and a fixed random source."""
    source = ROOT / "build/mutants/random_source"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items)))
    order = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                           capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit name, as in the Makefile")
    parser.add_argument("--files", nargs="+", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True, help="test that should catch them")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as f:
            rows = list(csv.DictReader(f, delimiter="\t"))
    taken = {(r["file"], r["line"]) for r in rows}

    pool = {"control": [], "data": []}
    for name in args.files:
        path = ROOT / name
        for number, cls, text in candidate_lines(path):
            if (name, str(number)) not in taken:
                pool[cls].append((name, number, cls, text))

    control_count = (args.count + 1) // 2
    drawn = shuffled(pool["control"], args.seed)[:control_count]
    drawn += shuffled(pool["data"], args.seed)[: args.count - len(drawn)]

    next_id = 1 + max([int(r["id"][1:]) for r in rows] or [0])
    for name, number, cls, text in drawn:
        code = text.split("//")[0].rstrip()
        new = text.replace(code.strip(), mutate(code.strip()), 1)
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": name,
                     "line": str(number), "class": cls, "old": text.strip(),
                     "new": new.strip(), "test": args.test, "waiver": "", "proof": ""})
        next_id += 1

    with TABLE.open("w", newline="") as f:
        writer = csv.DictWriter(f, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(drawn)} rows added for {args.unit}")


if __name__ == "__main__":
    main()

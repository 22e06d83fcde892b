#!/usr/bin/env python3
# ============================================================================
# run_mutants.py
# Apply each mutant to a copy and run its test
# ============================================================================
"""Runs the mutant table against the units that have joined.

Each row is applied to its own copy of the tree. A copy that fails to build
is reported as not built (no kill). A copy whose test fails is killed. A
wall-clock time-out, and a test that died of the host (a full disk, a kill
for memory), are reported as such and are no kill. A survivor whose row
carries a proof command is then proved equivalent if that command exits 0.
Any other survivor fails the run unless its row carries a waiver. Prints one
line per mutant and a total.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
JOINED = ROOT / "dv/mutants/joined.txt"
HOST_FAULTS = ("No space left on device", "Cannot allocate memory", "virtual memory exhausted")


def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in ("rtl", "dv", "include", "doc", "Makefile", "tools"):
        src = ROOT / name
        if src.is_dir():
            shutil.copytree(src, dest / name)
        elif src.exists():
            shutil.copy2(src, dest / name)


def unit_files(unit):
    """Source files of a unit's file list, nested lists followed, as paths
    relative to the tree."""
    names = []
    words = (ROOT / "rtl" / f"{unit}.f").read_text().split()
    for index, word in enumerate(words):
        if word == "-f":
            names += unit_files(pathlib.Path(words[index + 1]).stem)
        elif word.endswith(".sv"):
            names.append(word)
    return names


def apply(row, tree):
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line may have moved with edits above it: take its one exact copy
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return False
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run_row(row, build, timeout):
    tree = build / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        return row, "line-gone", ""
    unit_list = tree / "rtl" / f"{row['unit']}.f"
    lint = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-f", str(unit_list)], cwd=tree, capture_output=True, text=True)
    if lint.returncode != 0:
        return row, "not-built", lint.stderr[-400:]
    command = row["test"].replace("{build}", str(tree / "build"))
    try:
        result = subprocess.run(["bash", "-c", command], cwd=tree, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "timeout", ""
    if result.returncode != 0:
        # A test that died of the host (full disk, killed for memory) is no kill
        output = result.stdout + result.stderr
        if result.returncode in (137, -9) or any(text in output for text in HOST_FAULTS):
            return row, "host-error", output[-400:]
        return row, "killed", ""
    if row.get("proof", "").strip():
        return prove(row, tree, timeout)
    return row, "survived", result.stdout[-400:]


def prove(row, tree, timeout):
    # The proof runs in the original tree, because it compares the original
    # module with a mutated copy that it writes itself
    command = row["proof"].replace("{build}", str(tree / "build"))
    try:
        result = subprocess.run(["bash", "-c", command], cwd=ROOT, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "survived", "proof timed out"
    detail = (result.stdout + result.stderr)[-400:]
    if result.returncode != 0:
        return row, "survived", detail
    return row, "proved equivalent", detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    args = parser.parse_args()

    joined = set(JOINED.read_text().split()) if JOINED.exists() else set()
    with TABLE.open() as f:
        rows = [r for r in csv.DictReader(f, delimiter="\t")]
    rows = [r for r in rows if r["unit"] in joined]
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if not rows:
        print("no mutant rows for the joined units")
        return 1

    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    bad = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, r, build, args.timeout) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail = future.result()
            waived = row.get("waiver", "").strip()
            ok = outcome in ("killed", "proved equivalent") or (outcome == "survived" and waived)
            bad += 0 if ok else 1
            note = f" (waived: {waived})" if waived and outcome == "survived" else ""
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{note}")
            if detail and (outcome == "proved equivalent" or not ok):
                print("    " + detail.strip().replace("\n", "\n    "))
    print(f"{len(rows) - bad} of {len(rows)} mutants killed, proved equivalent or waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run_plants.py
# Run each planted test bug on its own copy
# ============================================================================
"""Runs the deliberate test bugs of the plant table against their checks.

A plant is every row of the table with one id, each row one line edit, and
all of them go into one copy of the tree. The copies, the clean results and
the outcome of a run are those of the mutant runner (run_mutants.py): a plant
is caught only when the clean result of its test passed and the run on the
copy failed on a testbench check. A plant that its test did not catch is
linted with its unit, so a copy that does not build is told apart. A plant
not caught, a copy that does not build and every other error fail the run.
"""

import argparse
import collections
import concurrent.futures
import csv
import os
import pathlib
import sys

sys.dont_write_bytecode = True
import clean_record  # noqa: E402
import run_mutants as mutants  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/plants.tsv"


def run_plant(rows, build, timeout, clean):
    """Applies every row of a plant to its own copy and runs its test.
    Returns (id, outcome, detail, times)."""
    times = mutants.Times()
    plant = rows[0]["id"]
    tree = build / plant
    mutants.copy_tree(tree)
    for row in rows:
        if not mutants.apply(row, tree):
            mutants.release(tree, True)
            return plant, "error", f"line {row['file']}:{row['line']} not found", times
    passed, detail, _, _, coverage = clean.result()
    if not passed:
        mutants.release(tree, True)
        return plant, "error", "the clean result of its test failed: " + detail, times

    command = rows[0]["test"].replace("{build}", str(tree / "build"))
    status, output = mutants.run_test(command, tree, timeout, times, "test", stop_on_check=True,
                                      coverage=tree / "build" / "coverage" if coverage else None)
    kind, detail = mutants.classify(status, output) if status != 0 else ("pass", "")
    if kind == "check":
        # The lines that the test printed up to its first failed check
        lines = output.splitlines()
        marker = next(i for i, line in enumerate(lines) if line.startswith(mutants.CHECK_MARKER))
        mutants.release(tree, False)
        return plant, "caught", "\n".join(lines[max(0, marker - 5):marker + 1]), times

    unit_list = tree / "rtl" / f"{rows[0]['unit']}.f"
    lint, lint_output = mutants.run_test(f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style "
                                         f"-f {unit_list}", tree, timeout, times, "lint",
                                         slot=False)
    mutants.release(tree, True)
    if lint != 0:
        return plant, "error", "the copy does not build\n" + lint_output[-400:], times
    if kind == "error":
        return plant, "error", detail + "\n" + output[-400:], times
    return plant, "not caught", output[-400:], times


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/plants")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall seconds of a test run")
    parser.add_argument("--only", nargs="*", help="plant ids to run")
    parser.add_argument("--unit-records", metavar="FOLDER",
                        help="take the clean results of unit tests from the records of the "
                             "unit checks in FOLDER, instead of running them")
    args = parser.parse_args()

    plants = collections.OrderedDict()
    with TABLE.open() as f:
        for row in csv.DictReader(f, delimiter="\t"):
            plants.setdefault(row["id"], []).append(row)
    if args.only:
        plants = collections.OrderedDict((k, v) for k, v in plants.items() if k in args.only)
    if not plants:
        print("no plants to run")
        return 1
    for plant, rows in plants.items():
        if len({(row["unit"], row["test"]) for row in rows}) != 1:
            print(f"{plant}: its rows name more than one unit or test")
            return 1

    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    commands = list(dict.fromkeys(rows[0]["test"] for rows in plants.values()))
    digest = clean_record.tree_digest()
    records, unreadable = (mutants.read_records(ROOT / args.unit_records)
                           if args.unit_records else ([], []))
    counts = collections.Counter()
    totals = mutants.Times()
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        clean = {}
        for index, command in enumerate(commands):
            result = (mutants.unit_clean(command, records, unreadable, digest)
                      if args.unit_records else None)
            if result is None:
                clean[command] = pool.submit(mutants.run_clean, command, build / f"clean{index}",
                                             args.timeout)
            else:
                clean[command] = concurrent.futures.Future()
                clean[command].set_result(result)
        futures = [pool.submit(run_plant, rows, build, args.timeout, clean[rows[0]["test"]])
                   for rows in plants.values()]
        for index, command in enumerate(commands):
            passed, detail, _, times, _ = clean[command].result()
            for kind in times.cpu:
                totals.add(kind, times.cpu[kind], times.wall[kind])
            source = times.text() if times.cpu else f"from {detail}" if passed else "records"
            print(f"clean{index} {'passed' if passed else 'FAILED'} ({source}): {command}")
            if not passed:
                print("    " + detail.strip().replace("\n", "\n    "))
        for future in concurrent.futures.as_completed(futures):
            plant, outcome, detail, times = future.result()
            counts[outcome] += 1
            for kind in times.cpu:
                totals.add(kind, times.cpu[kind], times.wall[kind])
            rows = plants[plant]
            bug = rows[0]["deliberate_test_bug"]
            print(f"{plant} {rows[0]['unit']} {bug}: {outcome} ({times.text()})")
            if detail:
                print("    " + detail.strip().replace("\n", "\n    "))
    minutes = ", ".join(f"{kind} {totals.cpu[kind] / 60:.1f} min" for kind in totals.cpu)
    print(f"processor time: {minutes or 'none'}")
    changed = clean_record.tree_digest() != digest
    if changed:
        print("the tree changed during the run, so its copies may differ from each other")
    print(f"{counts['caught']} of {len(plants)} plants caught ({counts['not caught']} not caught, "
          f"{counts['error']} errors)")
    return 0 if counts["caught"] == len(plants) and not changed else 1


if __name__ == "__main__":
    sys.exit(main())

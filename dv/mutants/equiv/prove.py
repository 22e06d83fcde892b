#!/usr/bin/env python3
# ============================================================================
# prove.py
# Prove a mutant equivalent to the original module
# ============================================================================
"""Proves one row of the mutant table equivalent with eqy.

The module that holds the mutated line is compared with its mutated copy, at
the parameters given with -G. A control copy, in which the same comparison is
replaced by its complement, is compared too and must be refuted, so a flow
that passes everything cannot pass. Exits 0 only when the mutant is proved
and the control is refuted.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.dont_write_bytecode = True
sys.path.insert(0, str(HERE.parent))
from run_mutants import TABLE, apply, unit_files  # noqa: E402

COMPLEMENT = {">=": "<", "<=": ">", ">": "<=", "<": ">="}
NOT_EQUIVALENT = re.compile(r"Could not prove equivalence of partition .*: "
                            r"partitions not equivalent")


def control_text(old, new):
    """The new line with its changed comparison replaced by the complement."""
    pairs = enumerate(zip(old, new))
    split = next((i for i, (a, b) in pairs if a != b), min(len(old), len(new)))
    for match in re.finditer(r"[<>]=?", new):
        if match.start() <= split <= match.end():
            return new[:match.start()] + COMPLEMENT[match.group()] + new[match.end():]
    return None


def run_eqy(name, wanted, row, new, params, work, jobs):
    tree = work / name
    if tree.exists():
        shutil.rmtree(tree)
    (tree / row["file"]).parent.mkdir(parents=True)
    shutil.copy2(ROOT / row["file"], tree / row["file"])
    if not apply(dict(row, new=new), tree):
        print(f"{row['id']}: line not found in {row['file']}")
        return None

    gold = [ROOT / name for name in unit_files(row["unit"])]
    gate = [tree / row["file"] if path == ROOT / row["file"] else path for path in gold]
    top = pathlib.Path(row["file"]).stem
    template = (HERE / "equiv.eqy").read_text()
    config = tree / f"{name}.eqy"
    config.write_text(template.format(top=top,
                                      params=" ".join(f"-G {p}" for p in params),
                                      gold=" ".join(str(p) for p in gold),
                                      gate=" ".join(str(p) for p in gate)))

    # A control is refuted by its first partition found not equivalent, so
    # its run ends there instead of proving every other partition
    start = time.monotonic()
    process = subprocess.Popen(["eqy", "-f", "-j", str(jobs), "-d", str(tree / "eqy"), str(config)],
                               cwd=tree, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True,
                               env=dict(os.environ, TMPDIR="/tmp"))
    lines = []
    refuted = False
    for line in process.stdout:
        lines.append(line)
        if wanted == "refuted" and NOT_EQUIVALENT.search(line):
            refuted = True
            os.killpg(process.pid, signal.SIGKILL)
    returncode = process.wait()
    seconds = time.monotonic() - start
    output = "".join(lines)
    (tree / "eqy.log").write_text(output)
    if returncode == 0 and "DONE (PASS" in output:
        verdict = "proved"
    elif refuted or ("DONE (FAIL" in output and "partitions not equivalent" in output):
        verdict = "refuted"
    else:
        verdict = "error"
    # A refuted control's killed solvers can still be closing their status
    # files while the folder is removed, which is no part of the verdict
    if verdict == wanted:
        shutil.rmtree(tree / "eqy", ignore_errors=True)
    return verdict, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("build")
    parser.add_argument("-G", dest="params", action="append", default=[],
                        help="NAME=VALUE parameter of the module")
    parser.add_argument("--jobs", type=int, default=4, help="partitions run at once, each proof")
    args = parser.parse_args()

    with TABLE.open() as f:
        rows = [r for r in csv.DictReader(f, delimiter="\t") if r["id"] == args.mutant]
    if len(rows) != 1:
        print(f"{args.mutant}: not one row in the table")
        return 1
    row = rows[0]

    # The parser ignores an override of an unknown name, so every parameter
    # must be named and no other
    source = (ROOT / row["file"]).read_text()
    declared = set(re.findall(r"^\s*parameter\s+(?:\w+\s+)*?(\w+)\s*=", source, re.MULTILINE))
    given = {param.split("=")[0] for param in args.params}
    if given != declared:
        print(f"{args.mutant}: parameters given {sorted(given)}, declared {sorted(declared)}")
        return 1

    control = control_text(row["old"], row["new"])
    if control is None:
        print(f"{args.mutant}: no comparison changed, so no control can be made")
        return 1

    work = pathlib.Path(args.build).resolve() / "equiv" / args.mutant
    work.mkdir(parents=True, exist_ok=True)
    runs = (("mutant", row["new"], "proved"), ("control", control, "refuted"))
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        futures = [pool.submit(run_eqy, name, wanted, row, new, args.params, work, args.jobs)
                   for name, new, wanted in runs]
        outcomes = [future.result() for future in futures]

    status = 0
    for (name, new, wanted), outcome in zip(runs, outcomes):
        if outcome is None:
            return 1
        verdict, seconds = outcome
        print(f"{args.mutant} {name}: {verdict} in {seconds:.0f} s ({new})")
        if verdict != wanted:
            print(f"    see {work / name / 'eqy.log'}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# prove.py
# Prove a mutant equivalent to the original module
# ============================================================================
"""Proves one row of the mutant table equivalent with eqy.

The module that holds the mutated line is compared with its mutated copy, at
the parameters given with -G. A module whose sizes come from package
constants is reduced with -P, which sets a package constant in both copies.
A control copy, in which the same comparison is replaced by its complement,
is compared too and must be refuted, so a flow that passes everything cannot
pass. A row without such a comparison takes its control edit from CONTROLS.
Exits 0 only when the mutant is proved and the control is refuted.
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
from run_mutants import TABLE, apply, edit, unit_files  # noqa: E402

COMPLEMENT = {">=": "<", "<=": ">", ">": "<=", "<": ">="}
# Control edits applied to both copies, for rows whose edit is no comparison.
# M42's extra pass of the candidate loop writes past the last lane. The
# control moves that write onto lane 1, where it replaces the candidate with
# the symbol of lane 0, so the extra pass shows.
CONTROLS = {
    "M42": ("rtl/pilot/bmj_pilot_scan.sv",
            "cand_sym_s1[j] = in_sym[symbol];",
            "cand_sym_s1[(j == CAND_LANES) ? 1 : j] = in_sym[symbol];"),
}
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


def set_constant(path, name, value):
    """Sets the value of the one package constant NAME in a file."""
    text = path.read_text()
    pattern = rf"(^\s*localparam\s+int\s+{name}\s*=\s*)[^;]+;"
    text, count = re.subn(pattern, rf"\g<1>{value};", text, flags=re.MULTILINE)
    if count != 1:
        return False
    path.write_text(text)
    return True


def constant_files(names, constants):
    """The unit file that declares each package constant, or None for a
    constant declared in none or in more than one."""
    found = {}
    for constant in constants:
        pattern = rf"^\s*localparam\s+int\s+{constant}\s*="
        owners = [name for name in names
                  if re.search(pattern, (ROOT / name).read_text(), re.MULTILINE)]
        found[constant] = owners[0] if len(owners) == 1 else None
    return found


def run_eqy(name, wanted, row, new, params, constants, control, work, jobs, options):
    tree = work / name
    if tree.exists():
        shutil.rmtree(tree)
    names = unit_files(row["unit"])
    owners = constant_files(names, constants)
    edited = sorted({row["file"]} | set(owners.values()) | ({control[0]} if control else set()))

    # Each copy gets its own edited files and shares the others
    copies = {}
    for side in ("gold", "gate"):
        for file in edited:
            (tree / side / file).parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(ROOT / file, tree / side / file)
        for constant, value in constants.items():
            if not set_constant(tree / side / owners[constant], constant, value):
                print(f"{row['id']}: constant {constant} not set in {owners[constant]}")
                return None
        if control and not edit(tree / side / control[0], control[1], control[2]):
            print(f"{row['id']}: control line not found in {control[0]}")
            return None
        copies[side] = [tree / side / file if file in edited else ROOT / file for file in names]
    if not apply(dict(row, new=new), tree / "gate"):
        print(f"{row['id']}: line not found in {row['file']}")
        return None

    gold, gate = copies["gold"], copies["gate"]
    top = pathlib.Path(row["file"]).stem
    template = (HERE / "equiv.eqy").read_text()
    config = tree / f"{name}.eqy"
    config.write_text(template.format(top=top,
                                      params=" ".join([f"-G {p}" for p in params] + options),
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
    parser.add_argument("-P", dest="constants", action="append", default=[],
                        help="NAME=VALUE package constant, set in both copies")
    parser.add_argument("--slang", dest="options", action="append", default=[],
                        help="option of the SystemVerilog reader, given as --slang=OPTION")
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

    constants = dict(constant.split("=", 1) for constant in args.constants)
    owners = constant_files(unit_files(row["unit"]), constants)
    missing = sorted(name for name, owner in owners.items() if owner is None)
    if missing:
        print(f"{args.mutant}: constants not declared once in the unit: {missing}")
        return 1

    # A row's own control edit goes into both copies, with the mutant line
    if args.mutant in CONTROLS:
        control_edit = CONTROLS[args.mutant]
        control = row["new"]
        control_note = control_edit[2]
    else:
        control_edit = None
        control = control_text(row["old"], row["new"])
        control_note = control
        if control is None:
            print(f"{args.mutant}: no comparison changed, so no control can be made")
            return 1

    work = pathlib.Path(args.build).resolve() / "equiv" / args.mutant
    work.mkdir(parents=True, exist_ok=True)
    runs = (("mutant", row["new"], "proved", None, row["new"]),
            ("control", control, "refuted", control_edit, control_note))
    with concurrent.futures.ThreadPoolExecutor(max_workers=2) as pool:
        futures = [pool.submit(run_eqy, name, wanted, row, new, args.params, constants, edit_line,
                               work, args.jobs, args.options)
                   for name, new, wanted, edit_line, _ in runs]
        outcomes = [future.result() for future in futures]

    status = 0
    size = " ".join(f"{name}={value}" for name, value in constants.items())
    for (name, new, wanted, _, note), outcome in zip(runs, outcomes):
        if outcome is None:
            return 1
        verdict, seconds = outcome
        print(f"{args.mutant} {name}: {verdict} in {seconds:.0f} s ({note})"
              + (f" at {size}" if size else ""))
        if verdict != wanted:
            print(f"    see {work / name / 'eqy.log'}")
            status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())

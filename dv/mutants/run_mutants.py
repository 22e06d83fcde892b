#!/usr/bin/env python3
# ============================================================================
# run_mutants.py
# Apply each mutant to a copy and run its test
# ============================================================================
"""Runs the mutant table against the units that have joined.

Each distinct test command of the table needs a clean result, from one run
on an unmutated copy of the tree. With --unit-records, a command that runs a
unit script takes it instead from the record of the unit check that ran the
same script on this tree (clean_record.py), and its mutants are built with
coverage where that check was. A missing record, a record of another tree or
of other settings, and a failed check are each a failed clean result. Each
row is then applied to its own copy. A mutant is killed only when the clean
result of its test passed and the mutant's run failed on a testbench check,
which the unit scripts mark with a line starting with CHECK_MARKER. The run
of a mutant ends at that line. Any other failure is an error: a copy that
does not build, a crash, a host fault, a wall-clock time-out, a failure
without the marker, or a clean result that did not pass. A survivor whose
row carries a proof command is then proved equivalent if that command exits
0. Errors, and survivors without a waiver, fail the run, and so does a
change of the tree during it. Prints one line per mutant with the processor
and wall time of its runs, and a total.

A copy is deleted once its result is recorded. A copy whose mutant was not
killed or proved keeps its logs and test outputs, without Verilator's
objects, archives, generated C++ and precompiled headers.

Under make -j the runner takes a job slot from make's job server for every
test beyond its first, so the whole build stays within one job limit.
"""

import argparse
import collections
import concurrent.futures
import csv
import json
import os
import pathlib
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

sys.dont_write_bytecode = True
import clean_record  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.tsv"
JOINED = ROOT / "dv/mutants/joined.txt"
CHECK_MARKER = "TB CHECK FAILED"
# Status of a mutant run that was ended at its first failed testbench check
CHECK_STOP = "stopped at a failed check"
HOST_FAULTS = ("No space left on device", "Cannot allocate memory", "virtual memory exhausted")
# A Python exception is a crash of the test, even where it exits as a check would
CRASH_TEXT = ("Traceback (most recent call last)",)


# ----------------------------------------------------------------------------
# Job slots
# ----------------------------------------------------------------------------
class Slots:
    """Job slots of make's job server, or of the pool alone without one."""

    def __init__(self):
        self.read_fd = self.write_fd = None
        self.own_free = True
        self.lock = threading.Lock()
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR)
            else:
                read_fd, write_fd = (int(fd) for fd in auth.split(","))
                os.fstat(read_fd)
                os.fstat(write_fd)
                self.read_fd, self.write_fd = read_fd, write_fd
        except (OSError, ValueError):
            self.read_fd = self.write_fd = None

    def acquire(self):
        # The runner's own slot first, then one token per further test
        with self.lock:
            if self.own_free:
                self.own_free = False
                return None
        if self.read_fd is None:
            return None
        return os.read(self.read_fd, 1)

    def release(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


SLOTS = Slots()


class Times:
    """Processor and wall seconds of the runs of one row, by kind of run."""

    def __init__(self):
        self.cpu = collections.Counter()
        self.wall = collections.Counter()

    def add(self, kind, cpu, wall):
        self.cpu[kind] += cpu
        self.wall[kind] += wall

    def text(self):
        return ", ".join(f"{kind} {self.cpu[kind]:.0f} s cpu {self.wall[kind]:.0f} s wall"
                         for kind in self.cpu)


def session_seconds(session):
    """Processor seconds of the live processes of a session other than its
    leader, with their reaped children."""
    ticks = os.sysconf("SC_CLK_TCK")
    total = 0
    for entry in os.listdir("/proc"):
        if not entry.isdigit() or int(entry) == session:
            continue
        try:
            text = pathlib.Path("/proc", entry, "stat").read_text()
        except OSError:
            continue
        fields = text[text.rindex(")") + 2:].split()
        if int(fields[3]) == session:
            total += sum(int(value) for value in fields[11:15])
    return total / ticks


def run_test(command, tree, timeout, times=None, kind="test", slot=True, stop_on_check=False,
             coverage=None):
    """Runs a test command in a tree on one job slot. Returns (status,
    output), with status None on a time-out and CHECK_STOP where the run was
    ended at its first failed testbench check. The processor time of the
    command and of every process under it is added to times. The unit
    scripts build with coverage into the folder coverage, and without it
    where that is None."""
    environment = dict(os.environ)
    environment.pop("BMJ_COVERAGE", None)
    if coverage is not None:
        environment["BMJ_COVERAGE"] = str(coverage)
    token = SLOTS.acquire() if slot else None
    start = time.monotonic()
    lines = []
    ended = {"seconds": 0.0, "why": None}
    lock = threading.Lock()

    def end(why):
        # Stop every process of the session before reading their times, so
        # none is reaped in between and counted twice
        with lock:
            if ended["why"]:
                return
            ended["why"] = why
            try:
                os.killpg(process.pid, signal.SIGSTOP)
                ended["seconds"] = session_seconds(process.pid)
                os.killpg(process.pid, signal.SIGKILL)
            except ProcessLookupError:
                pass

    try:
        # A new session, so a time-out or a stop ends every process of the test
        process = subprocess.Popen(["bash", "-c", command], cwd=tree, env=environment,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        timer = threading.Timer(timeout, end, ("timeout",))
        timer.start()
        for raw in process.stdout:
            line = raw.decode(errors="replace")
            lines.append(line)
            if stop_on_check and line.startswith(CHECK_MARKER):
                end("check")
        _, wait_status, usage = os.wait4(process.pid, 0)
        timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(wait_status)
        process.stdout.close()
    finally:
        if slot:
            SLOTS.release(token)
    if times is not None:
        times.add(kind, usage.ru_utime + usage.ru_stime + ended["seconds"],
                  time.monotonic() - start)
    text = "".join(lines)
    if ended["why"] == "timeout":
        return None, text
    if ended["why"] == "check":
        return CHECK_STOP, text
    return process.returncode, text


def classify(status, output):
    """Outcome of a failed test run: a testbench check or an error."""
    if status is None:
        return "error", "wall-clock time-out"
    if status == CHECK_STOP:
        status = 1
    elif status < 0 or status >= 128:
        return "error", f"exit status {status}, killed by a signal"
    for text in HOST_FAULTS:
        if text in output:
            return "error", f"host fault: {text}"
    for text in CRASH_TEXT:
        if text in output:
            return "error", "the test crashed"
    if not any(line.startswith(CHECK_MARKER) for line in output.splitlines()):
        return "error", f"exit status {status} without a failed testbench check"
    return "check", ""


# ----------------------------------------------------------------------------
# Copies
# ----------------------------------------------------------------------------
def copy_tree(dest):
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    for name in clean_record.COPIED:
        src = ROOT / name
        if src.is_dir():
            shutil.copytree(src, dest / name)
        elif src.exists():
            shutil.copy2(src, dest / name)


def copy_kilobytes(tree):
    total = 0
    for path in tree.rglob("*"):
        try:
            if path.is_file() and not path.is_symlink():
                total += path.stat().st_blocks // 2
        except OSError:
            pass
    return total


INTERMEDIATES = ("*.o", "*.a", "*.gch", "*.cpp", "*.h", "*.d")


def release(tree, keep_logs):
    """Deletes a copy, or only the Verilator intermediates in it where its
    logs stay. Returns its size before, in kB."""
    kilobytes = copy_kilobytes(tree) if tree.exists() else 0
    if not keep_logs:
        shutil.rmtree(tree, ignore_errors=True)
        return kilobytes
    # Verilator object folders are the ones that hold a *__ver.d file
    for marker in list(tree.rglob("*__ver.d")):
        for pattern in INTERMEDIATES:
            for path in marker.parent.glob(pattern):
                path.unlink(missing_ok=True)
    return kilobytes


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


def edit(path, old, new):
    """Replaces the one line whose text is old, keeping its indent."""
    lines = path.read_text().splitlines(keepends=True)
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        return False
    indent = lines[matches[0]][: len(lines[matches[0]]) - len(lines[matches[0]].lstrip())]
    lines[matches[0]] = indent + new + "\n"
    path.write_text("".join(lines))
    return True


# ----------------------------------------------------------------------------
# Clean runs and mutants
# ----------------------------------------------------------------------------
def run_clean(command, tree, timeout):
    """Runs one test command on an unmutated copy. Returns (passed, detail,
    size of the copy in kB, times, coverage of the mutant runs)."""
    times = Times()
    copy_tree(tree)
    status, output = run_test(command.replace("{build}", str(tree / "build")), tree, timeout,
                              times, "clean")
    if status == 0:
        return True, "", release(tree, False), times, False
    kind, detail = classify(status, output)
    if kind == "check":
        detail = f"exit status {status} on a testbench check"
    return False, detail + "\n" + output[-400:], release(tree, True), times, False


def read_records(folder):
    """Unit check records of a folder, with the names of those that do not
    parse."""
    records, unreadable = [], []
    for path in sorted(pathlib.Path(folder).glob("*.json")):
        try:
            record = json.loads(path.read_text())
            record["command"] = list(record["command"])
            records.append(record)
        except (OSError, ValueError, KeyError, TypeError):
            unreadable.append(path.name)
    return records, unreadable


def unit_clean(command, records, unreadable, digest):
    """Clean result of a unit test command from the unit check records, as
    run_clean returns it, or None where the command runs no unit script."""
    assigned, words = clean_record.split_command(shlex.split(command))
    test = clean_record.unit_test(words)
    if test is None:
        return None

    def failed(detail):
        return False, detail, 0, Times(), False

    script, arguments = test
    ran = " ".join((script,) + arguments)
    matches = [r for r in records if clean_record.unit_test(r["command"]) == test]
    if not matches:
        note = f" ({', '.join(unreadable)} did not parse)" if unreadable else ""
        return failed(f"no unit check record of {ran}{note}")
    if len(matches) > 1:
        return failed(f"{', '.join(r.get('check', '?') for r in matches)} all ran {ran}")
    record = matches[0]
    check = record.get("check", "?")
    if record.get("status") != "PASS":
        return failed(f"{check} did not pass (status {record.get('status')})")
    if record.get("digest_start") != digest or record.get("digest_end") != digest:
        return failed(f"{check} ran on another tree, or the tree changed during it")

    # Every setting of the mutant's run must be one that the check ran, or
    # hold only parts that the check's setting holds
    settings = clean_record.script_settings(script, assigned, os.environ)
    unknown = sorted(set(assigned) - set(settings))
    if unknown:
        return failed(f"{script} takes no default for {', '.join(unknown)}")
    for name, value in settings.items():
        checked = record.get("settings", {}).get(name)
        if checked is None or not set(value.split()) <= set(checked.split()):
            return failed(f"{check} ran {name}={checked!r}, which does not hold {value!r}")
    return True, check, 0, Times(), bool(record.get("coverage"))


def run_and_release(row, build, timeouts, clean):
    """Runs one row, then deletes its copy. Returns (row, outcome, detail,
    size of the copy in kB, times)."""
    times = Times()
    row, outcome, detail = run_row(row, build, timeouts, clean, times)
    kept = outcome not in ("killed", "proved equivalent")
    return row, outcome, detail, release(build / row["id"], kept), times


def run_row(row, build, timeouts, clean, times):
    timeout, proof_timeout = timeouts
    tree = build / row["id"]
    copy_tree(tree)
    if not apply(row, tree):
        return row, "line-gone", ""
    passed, detail, _, _, coverage = clean.result()
    if not passed:
        return row, "error", "the clean result of its test failed: " + detail

    # Coverage data of a mutant stays in its own copy
    command = row["test"].replace("{build}", str(tree / "build"))
    status, output = run_test(command, tree, timeout, times, "test", stop_on_check=True,
                              coverage=tree / "build" / "coverage" if coverage else None)
    kind, detail = classify(status, output) if status != 0 else ("pass", "")
    if kind == "check":
        return row, "killed", ""

    # A mutant that its test did not kill is linted with its unit, so one
    # that does not build is reported as such
    unit_list = tree / "rtl" / f"{row['unit']}.f"
    lint, lint_output = run_test(f"verilator --lint-only -Wno-fatal -Wno-lint -Wno-style "
                                 f"-f {unit_list}", tree, timeout, times, "lint", slot=False)
    if lint != 0:
        return row, "error", "the mutant does not build\n" + lint_output[-400:]
    if kind == "error":
        return row, "error", detail + "\n" + output[-400:]
    if row.get("proof", "").strip():
        return prove(row, tree, proof_timeout, times)
    return row, "survived", output[-400:]


def prove(row, tree, timeout, times):
    # The proof runs in the original tree, because it compares the original
    # module with a mutated copy that it writes itself
    command = row["proof"].replace("{build}", str(tree / "build"))
    status, output = run_test(command, ROOT, timeout, times, "proof")
    if status is None:
        return row, "survived", "proof timed out"
    if status != 0:
        return row, "survived", output[-400:]
    return row, "proved equivalent", output[-400:]


def main():
    sys.stdout.reconfigure(line_buffering=True)
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200, help="wall seconds of a test run")
    parser.add_argument("--proof-timeout", type=int, default=3600,
                        help="wall seconds of a proof with its controls")
    parser.add_argument("--only", nargs="*", help="mutant ids to run")
    parser.add_argument("--unit-records", metavar="FOLDER",
                        help="take the clean results of unit tests from the records of the "
                             "unit checks in FOLDER, instead of running them")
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
    commands = list(dict.fromkeys(r["test"] for r in rows))
    counts = collections.Counter()
    bad = 0
    digest = clean_record.tree_digest()
    records, unreadable = read_records(ROOT / args.unit_records) if args.unit_records else ([], [])
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(args.jobs, 1)) as pool:
        # Clean runs are queued first, so no mutant waits on one that has no thread
        clean = {}
        for index, command in enumerate(commands):
            result = unit_clean(command, records, unreadable, digest) if args.unit_records else None
            if result is None:
                clean[command] = pool.submit(run_clean, command, build / f"clean{index}",
                                             args.timeout)
            else:
                clean[command] = concurrent.futures.Future()
                clean[command].set_result(result)
        timeouts = (args.timeout, args.proof_timeout)
        futures = [pool.submit(run_and_release, r, build, timeouts, clean[r["test"]])
                   for r in rows]
        sizes = []
        totals = Times()
        for index, command in enumerate(commands):
            passed, detail, kilobytes, times, _ = clean[command].result()
            if "clean" in times.cpu:
                sizes.append(kilobytes)
                totals.add("clean", times.cpu["clean"], times.wall["clean"])
                source = times.text()
            else:
                source = f"from {detail}" if passed else "from the unit check records"
            print(f"clean{index} {'passed' if passed else 'FAILED'} ({source}): {command}")
            if not passed:
                print("    " + detail.strip().replace("\n", "\n    "))
        for future in concurrent.futures.as_completed(futures):
            row, outcome, detail, kilobytes, times = future.result()
            sizes.append(kilobytes)
            for kind in times.cpu:
                totals.add(kind, times.cpu[kind], times.wall[kind])
            waived = row.get("waiver", "").strip()
            if outcome == "survived" and waived:
                counts["waived"] += 1
            else:
                counts[outcome] += 1
            ok = outcome in ("killed", "proved equivalent") or (outcome == "survived" and waived)
            bad += 0 if ok else 1
            note = f" (waived: {waived})" if waived and outcome == "survived" else ""
            print(f"{row['id']} {row['unit']} {row['file']}:{row['line']} {outcome}{note} "
                  f"({times.text()})")
            if detail and (outcome == "proved equivalent" or not ok):
                print("    " + detail.strip().replace("\n", "\n    "))
    print(f"copies: {len(sizes)}, the largest {max(sizes, default=0) / 1024:.0f} MB before it was "
          f"deleted, {copy_kilobytes(build) / 1024:.0f} MB kept")
    minutes = ", ".join(f"{kind} {totals.cpu[kind] / 60:.1f} min" for kind in totals.cpu)
    print(f"processor time: {minutes or 'none'}")
    changed = clean_record.tree_digest() != digest
    if changed:
        print("the tree changed during the run, so its copies may differ from each other")
    print(f"{len(rows) - bad} of {len(rows)} mutants killed, proved equivalent or waived "
          f"({counts['killed']} killed, {counts['proved equivalent']} proved, "
          f"{counts['waived']} waived, {counts['survived']} survived, "
          f"{counts['error'] + counts['line-gone']} errors)")
    return 1 if bad or changed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# summary.py
# Count check results against the known-issues list
# ============================================================================
"""Prints the closing lines of a run. A listed known issue that fails is
reported but not counted as failed. A missing results file is a failure, and
so is every check named with --expect that recorded no result. A failed check
whose log reports a full disk says so on its line. The size of the build
folder is printed before the count, its peak too where --peak names the
file that the disk watch wrote."""

import argparse
import os
import pathlib
import re
import shutil
import sys

FULL_DISK = "No space left on device"


def gigabytes(kilobytes):
    return f"{kilobytes / 1048576:.2f} GB"


def folder_kilobytes(path):
    total = 0
    for folder, _, files in os.walk(path):
        for name in files:
            try:
                total += os.lstat(os.path.join(folder, name)).st_blocks * 512
            except OSError:
                pass
    return total // 1024


def disk_full(logs, name, note):
    if "disk-full" in note:
        return True
    log = logs / f"{name}.log"
    try:
        return FULL_DISK in log.read_text(errors="replace")
    except OSError:
        return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("results")
    parser.add_argument("known")
    parser.add_argument("--expect", default="", help="check names that must have a result")
    parser.add_argument("--peak", help="file with the peak size of the build folder in kB")
    args = parser.parse_args()

    results = pathlib.Path(args.results)
    build = results.parent
    logs = build / "logs"
    known_file = pathlib.Path(args.known)

    # Rows of the known-issues table whose first column names a check
    known = set()
    if known_file.exists():
        for line in known_file.read_text().splitlines():
            match = re.match(r"^``([\w.-]+)``\s", line)
            if match:
                known.add(match.group(1))

    passed = failed = expected = 0
    seen = set()
    if results.exists():
        for line in results.read_text().splitlines():
            parts = line.split()
            if len(parts) < 2:
                continue
            status, name = parts[0], parts[1]
            seen.add(name)
            full = " (no space left on device)" if disk_full(logs, name, line) else ""
            if status == "PASS":
                passed += 1
            elif name in known:
                expected += 1
                print(f"known issue, failing as listed: {name}{full}")
            else:
                failed += 1
                print(f"failed: {name}{full}")
    for name in args.expect.split():
        if name not in seen:
            failed += 1
            full = ", no space left on device" if disk_full(logs, name, "") else ""
            print(f"failed: {name} (no result recorded{full})")
    if passed + failed + expected == 0:
        print("no check ran")
        failed = 1
    if expected:
        print(f"{expected} known issues failed as listed")

    # Disk use of the build folder. The watch samples every ten seconds, so
    # the final size bounds the peak from below.
    final = folder_kilobytes(build) if build.is_dir() else 0
    sizes = [f"final {gigabytes(final)}"] if build.is_dir() else ["absent"]
    if args.peak:
        try:
            peak = max(int(pathlib.Path(args.peak).read_text().split()[0]), final)
            sizes.insert(0, f"peak {gigabytes(peak)}")
        except (OSError, ValueError, IndexError):
            sizes.insert(0, "peak not recorded")
    free = shutil.disk_usage(build if build.is_dir() else ".").free
    print(f"build folder: {', '.join(sizes)}; {free / 2**30:.1f} GB free on its disk")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

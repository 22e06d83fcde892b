#!/usr/bin/env python3
# ============================================================================
# summary.py
# Count check results against the known-issues list
# ============================================================================
"""Prints the closing line of a run. A listed known issue that fails is
reported but not counted as failed. A missing results file is a failure."""

import pathlib
import re
import sys

results = pathlib.Path(sys.argv[1])
known_file = pathlib.Path(sys.argv[2])
# Rows of the known-issues table whose first column names a check
known = set()
if known_file.exists():
    for line in known_file.read_text().splitlines():
        match = re.match(r"^``([\w.-]+)``\s", line)
        if match:
            known.add(match.group(1))

passed = failed = expected = 0
if results.exists():
    for line in results.read_text().splitlines():
        parts = line.split()
        if len(parts) < 2:
            continue
        status, name = parts[0], parts[1]
        if status == "PASS":
            passed += 1
        elif name in known:
            expected += 1
            print(f"known issue, failing as listed: {name}")
        else:
            failed += 1
            print(f"failed: {name}")
if passed + failed + expected == 0:
    print("no check ran")
    failed = 1
if expected:
    print(f"{expected} known issues failed as listed")
print(f"{passed} passed, {failed} failed")
sys.exit(1 if failed else 0)

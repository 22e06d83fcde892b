#!/usr/bin/env python3
# ============================================================================
# clean_record.py
# Unit check records that stand for clean runs
# ============================================================================
"""A check started with BMJ_CHECK_RECORD=FILE writes FILE: its command, the
settings that its unit script takes, whether it built with coverage, its
result, and a digest of the tree before and after it. The mutant runner takes
a passing record whose digests equal its own as the clean run of that test.

Usage: clean_record.py start FILE CHECK COMMAND...
       clean_record.py finish FILE PASS|FAIL"""

import hashlib
import json
import os
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]

# The parts of the tree that a mutant copy holds, so the digest covers them
COPIED = ("rtl", "dv", "include", "doc", "Makefile", "tools")

ASSIGNMENT = re.compile(r"([A-Za-z_]\w*)=(.*)", re.S)
UNIT_SCRIPT = re.compile(r"dv/unit/\w+/run\.sh")
# Environment variables that a unit script reads with a default
SCRIPT_DEFAULT = re.compile(r"\$\{([A-Z_][A-Z0-9_]*):-([^}]*)\}")


def tree_digest(root=ROOT):
    """SHA-256 over the names and contents of the copied files. Python
    bytecode is left out, because a test run may write it into dv/."""
    files = []
    for name in COPIED:
        path = root / name
        if path.is_dir():
            files += [item for item in path.rglob("*")
                      if item.is_file() and "__pycache__" not in item.parts and item.suffix != ".pyc"]
        elif path.is_file():
            files.append(path)
    digest = hashlib.sha256()
    for relative in sorted(str(item.relative_to(root)) for item in files):
        digest.update(relative.encode() + b"\0")
        digest.update(hashlib.sha256((root / relative).read_bytes()).digest())
    return digest.hexdigest()


def split_command(words):
    """Environment assignments ahead of a command, and the command."""
    words = list(words)
    if words and words[0] == "env":
        words = words[1:]
    assigned = {}
    while words and ASSIGNMENT.fullmatch(words[0]):
        name, value = ASSIGNMENT.fullmatch(words[0]).groups()
        assigned[name] = value
        words = words[1:]
    return assigned, words


def unit_test(words):
    """(script, arguments after the build folder) of a command that runs a
    unit script, or None."""
    if len(words) >= 3 and words[0] == "bash" and UNIT_SCRIPT.fullmatch(words[1]):
        return words[1], tuple(words[3:])
    return None


def script_settings(script, assigned, environment):
    """Values that the defaulted variables of a script take. A default that
    names another variable is kept as written, so it matches nothing."""
    settings = {}
    for name, default in SCRIPT_DEFAULT.findall((ROOT / script).read_text()):
        if name in assigned:
            value = assigned[name]
        elif environment.get(name):
            value = environment[name]
        else:
            value = default.strip("\"'")
        settings.setdefault(name, value)
    return settings


def write(path, record):
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(json.dumps(record, indent=1) + "\n")


def start(path, check, words):
    assigned, command = split_command(words)
    test = unit_test(command)
    record = {
        "check": check,
        "command": command,
        "settings": script_settings(test[0], assigned, os.environ) if test else {},
        "coverage": bool(os.environ.get("BMJ_COVERAGE")),
        "status": "running",
        "digest_start": tree_digest(),
    }
    write(path, record)


def finish(path, status):
    record = json.loads(path.read_text())
    record["status"] = status
    record["digest_end"] = tree_digest()
    write(path, record)


def main():
    if len(sys.argv) >= 5 and sys.argv[1] == "start":
        start(pathlib.Path(sys.argv[2]), sys.argv[3], sys.argv[4:])
    elif len(sys.argv) == 4 and sys.argv[1] == "finish" and sys.argv[3] in ("PASS", "FAIL"):
        finish(pathlib.Path(sys.argv[2]), sys.argv[3])
    else:
        print(__doc__.split("Usage: ")[1], file=sys.stderr)
        return 2
    return 0


if __name__ == "__main__":
    sys.exit(main())

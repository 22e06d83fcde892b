#!/usr/bin/env python3
# ============================================================================
# report.py
# Line and branch coverage figures from Verilator data
# ============================================================================
"""Reads the coverage files that the unit scripts wrote, applies the
exclusion list and prints line and branch coverage of the RTL per unit
folder, per file, per test script and in total.

A coverage point is counted once per source position: the counts of every
instance and every run are summed, so a point is covered when any instance
reached it in any run. Line and branch are Verilator's own point types.
Verilator 5.052 gives line points to statement blocks, case items and some
if arms (the first arm of an else-if chain, for one), and branch points to
the other if and else arms and to the conditional operator, so decisions
are spread over both figures. Toggle, expression and user points are
left out. The exit status is non-zero when an input is missing or
unreadable, the merged file disagrees with the runs, an exclusion is
malformed or matches nothing, or the total is under the target for lines or
for branches.

Skeleton files come from builds of the top level that were never run. Their
points enter the figures with a count of zero, so RTL that no unit test
builds still counts as uncovered and the total covers the whole RTL.
"""

import argparse
import collections
import pathlib
import re
import sys

KINDS = ("line", "branch")


# ----------------------------------------------------------------------------
# Coverage files
# ----------------------------------------------------------------------------
def read_points(path):
    """Returns a list of (fields, count) from one Verilator coverage file."""
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a Verilator coverage file")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def source_key(root, fields):
    """(file, line, column, kind, comment), or None outside rtl/."""
    name = fields.get("f", "")
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            name = str(path.resolve().relative_to(root))
        except ValueError:
            return None
    name = name.lstrip("./") if name.startswith("./") else name
    if not name.startswith("rtl/") or name.startswith("rtl/chk/"):
        return None
    kind = fields.get("t", "")
    if kind not in KINDS:
        return None
    return (name, int(fields.get("l", "0")), int(fields.get("n", "0")), kind, fields.get("o", ""))


def merge(root, files, zero=False):
    """Sums counts per source point. Returns ({key: count}, {key: lines}, instances)."""
    counts = collections.defaultdict(int)
    spans = {}
    instances = collections.defaultdict(int)
    for path in files:
        for fields, count in read_points(path):
            key = source_key(root, fields)
            if key is None:
                continue
            count = 0 if zero else count
            counts[key] += count
            spans[key] = fields.get("S", str(key[1]))
            instances[(key, fields.get("h", ""))] += count
    return counts, spans, instances


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions(path):
    """Each entry is 'file | kind | pattern | reason'. Kind is line, branch,
    a point comment (if, else, cond_then, cond_else, case, block) or '*'.
    Pattern is a regular expression searched in the point's source line,
    'function:NAME' for every point from the header of function NAME to its
    endfunction, or '*' for the whole file."""
    entries = []
    errors = []
    for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), start=1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        parts = [part.strip() for part in text.split(" | ")]
        if len(parts) != 4 or not all(parts):
            errors.append(f"{path}:{number}: expected 'file | kind | pattern | reason'")
            continue
        file_name, kind, pattern, reason = parts
        if len(reason.split()) < 3:
            errors.append(f"{path}:{number}: reason too short")
            continue
        try:
            regex = None if pattern == "*" or pattern.startswith("function:") else re.compile(pattern)
        except re.error as error:
            errors.append(f"{path}:{number}: bad pattern: {error}")
            continue
        entries.append({"line": number, "file": file_name, "kind": kind, "pattern": pattern,
                        "regex": regex, "reason": reason, "hits": 0})
    return entries, errors


def function_span(source, name):
    """First and last line (1-based) of function NAME, or None."""
    header = re.compile(r"\bfunction\b.*\b" + re.escape(name) + r"\s*\(")
    for index, text in enumerate(source):
        if header.search(text):
            for last in range(index, len(source)):
                if re.search(r"\bendfunction\b", source[last]):
                    return index + 1, last + 1
    return None


def excluded(entry, key, source):
    name, line, _, kind, comment = key
    if entry["file"] != name:
        return False
    if entry["kind"] not in ("*", kind, comment):
        return False
    if entry["pattern"] == "*":
        return True
    if entry["pattern"].startswith("function:"):
        span = function_span(source, entry["pattern"][len("function:"):])
        return span is not None and span[0] <= line <= span[1]
    text = source[line - 1] if 0 < line <= len(source) else ""
    return entry["regex"].search(text) is not None


# ----------------------------------------------------------------------------
# Figures
# ----------------------------------------------------------------------------
def percent(hit, total):
    return f"{100.0 * hit / total:6.2f}%" if total else "    n/a"


def tally(keys, counts):
    figures = {kind: [0, 0] for kind in KINDS}
    for key in keys:
        figures[key[3]][1] += 1
        if counts[key] > 0:
            figures[key[3]][0] += 1
    return figures


def row(label, figures, width=44):
    line_hit, line_total = figures["line"]
    branch_hit, branch_total = figures["branch"]
    return (f"{label:<{width}} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total)}"
            f"   {branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total)}")


def header(label, width=44):
    return f"{label:<{width}} {'lines':>21}   {'branches':>21}"


def holes(keys, counts, spans, source_of, gap=3):
    """Groups missed points of one file into runs of nearby lines."""
    by_file = collections.defaultdict(list)
    for key in keys:
        if counts[key] == 0:
            by_file[key[0]].append(key)
    areas = []
    for name, missed in by_file.items():
        missed.sort(key=lambda key: (key[1], key[2]))
        group = [missed[0]]
        for key in missed[1:]:
            if key[1] - group[-1][1] <= gap:
                group.append(key)
            else:
                areas.append((name, group))
                group = [key]
        areas.append((name, group))
    areas.sort(key=lambda area: (-len(area[1]), area[0], area[1][0][1]))
    result = []
    for name, group in areas:
        first = group[0][1]
        last = max(int(re.split(r"[-,]", spans[key])[-1] or key[1]) for key in group)
        source = source_of(name)
        text = source[first - 1].strip() if 0 < first <= len(source) else ""
        result.append((len(group), name, first, max(last, group[-1][1]), text))
    return result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", required=True, help="repository root")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--target", type=float, required=True, help="percent, lines and branches")
    parser.add_argument("--unit", action="append", default=[], metavar="NAME=DIR",
                        help="a test script's coverage folder (repeatable)")
    parser.add_argument("--skeleton", action="append", default=[], metavar="FILE",
                        help="coverage file of a top-level build that was not run (repeatable)")
    parser.add_argument("--merged", help="the merged file, checked against this script's own merge")
    parser.add_argument("--builds", help="folder searched for the unit builds' file lists")
    parser.add_argument("--report", help="also write the report here")
    parser.add_argument("--holes", type=int, default=25, help="uncovered areas to list")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    out = []
    failures = []

    # Inputs
    unit_files = {}
    for item in args.unit:
        name, _, folder = item.partition("=")
        folder = pathlib.Path(folder)
        files = sorted(folder.glob("*.dat"))
        if not files:
            failures.append(f"test {name}: no coverage files in its folder")
        runs = folder / "runs.txt"
        if runs.exists():
            for text in runs.read_text().splitlines():
                if not text.startswith("ok "):
                    failures.append(f"test {name}: run without coverage data: {text}")
        else:
            failures.append(f"test {name}: no run record")
        unit_files[name] = files
    if not unit_files:
        failures.append("no test folders given")

    sources = {}

    def source_of(name):
        if name not in sources:
            path = root / name
            sources[name] = path.read_text(errors="replace").splitlines() if path.exists() else []
        return sources[name]

    try:
        every_file = [path for files in unit_files.values() for path in files]
        unit_counts, spans, unit_instances = merge(root, every_file)
        per_test = {name: merge(root, files)[0] for name, files in unit_files.items()}
        for path in args.skeleton:
            if not pathlib.Path(path).is_file():
                raise OSError(f"no skeleton coverage file {path}")
        skeleton_counts, skeleton_spans, _ = merge(root, args.skeleton, zero=True)
    except (OSError, ValueError) as error:
        print(f"FAIL coverage: {error}")
        return 1
    counts = collections.defaultdict(int, unit_counts)
    for key in skeleton_counts:
        counts[key] += 0
        spans.setdefault(key, skeleton_spans[key])

    # The tool's merge and this one must agree on which points were reached
    if args.merged:
        try:
            tool_counts = merge(root, [args.merged])[0]
        except (OSError, ValueError) as error:
            print(f"FAIL coverage: {error}")
            return 1
        mine = {key for key, count in counts.items() if count > 0}
        theirs = {key for key, count in tool_counts.items() if count > 0}
        if mine != theirs or set(tool_counts) != set(counts):
            failures.append(f"merged file disagrees with the runs: {len(mine ^ theirs)} points reached "
                            f"differently, {len(set(tool_counts) ^ set(counts))} points listed differently")

    # Files that the unit builds read
    read_by_units = set()
    if args.builds:
        for listing in pathlib.Path(args.builds).rglob("*__verFiles.dat"):
            for text in listing.read_text(errors="replace").splitlines():
                match = re.search(r'"([^"]+)"\s*$', text)
                if match:
                    path = pathlib.Path(match.group(1))
                    path = path if path.is_absolute() else root / path
                    try:
                        read_by_units.add(str(path.resolve().relative_to(root)))
                    except ValueError:
                        pass

    entries, errors = read_exclusions(args.exclusions)
    failures += errors
    for entry in entries:
        if not (root / entry["file"]).exists():
            failures.append(f"exclusion line {entry['line']}: no file {entry['file']}")

    # Apply exclusions
    kept = []
    dropped = collections.defaultdict(int)
    for key in counts:
        source = source_of(key[0])
        match = next((entry for entry in entries if excluded(entry, key, source)), None)
        if match is None:
            kept.append(key)
        else:
            match["hits"] += 1
            dropped[key[3]] += 1
    for entry in entries:
        if entry["hits"] == 0 and entry["pattern"] != "*":
            failures.append(f"exclusion line {entry['line']} matches no coverage point: "
                            f"{entry['file']} | {entry['kind']} | {entry['pattern']}")
    whole_files = {entry["file"] for entry in entries if entry["pattern"] == "*" and entry["kind"] == "*"}

    # Per unit folder and per file
    by_file = collections.defaultdict(list)
    for key in kept:
        by_file[key[0]].append(key)
    by_unit = collections.defaultdict(list)
    for name, keys in by_file.items():
        by_unit[name.split("/")[1]].extend(keys)

    unit_files_built = {key[0] for key in unit_counts}
    out.append("Line and branch coverage of rtl/ (not rtl/chk/), counts from the unit tests")
    out.append(f"Runs: {sum(len(files) for files in unit_files.values())} unit test runs, "
               f"{len(args.skeleton)} unrun top-level builds for the point list")
    out.append("")
    out.append(header("RTL unit folder"))
    for unit in sorted(by_unit):
        out.append(row(f"rtl/{unit}/", tally(by_unit[unit], counts)))
    total = tally(kept, counts)
    out.append(row("TOTAL (whole RTL, the target applies)", total))
    out.append(row("TOTAL over points the unit builds hold", tally([key for key in kept if key in unit_counts], counts)))
    out.append("")

    out.append(header("RTL file (* no unit test builds it)"))
    for name in sorted(by_file):
        mark = "" if name in unit_files_built else " *"
        out.append(row(name + mark, tally(by_file[name], counts), width=44))
    out.append("")

    out.append(header("Test script (its own runs alone)"))
    for name, test_counts in per_test.items():
        keys = [key for key in kept if key in test_counts]
        alone = {key: test_counts[key] for key in keys}
        out.append(row(f"dv/unit/{name} ({len(unit_files[name])} runs)", tally(keys, alone)))
    out.append("")

    # Per instance, for comparison
    instance_figures = {kind: [0, 0] for kind in KINDS}
    kept_set = set(kept)
    for (key, _), count in unit_instances.items():
        if key in kept_set:
            instance_figures[key[3]][1] += 1
            instance_figures[key[3]][0] += count > 0
    out.append(row("Unit builds counted per instance (information)", instance_figures))
    out.append("")

    # Exclusions and files outside the measure
    out.append(f"Excluded points: {dropped['line']} line, {dropped['branch']} branch "
               f"({len(entries)} exclusions, see the exclusion list for reasons)")
    measured = set(by_file) | {key[0] for key in counts}
    unmeasured = []
    for path in sorted((root / "rtl").rglob("*.sv")):
        name = str(path.relative_to(root))
        if name.startswith("rtl/chk/") or name in measured or name in whole_files:
            continue
        text = path.read_text(errors="replace")
        built = "read by a unit build" if name in read_by_units else "not read by any unit build"
        if re.search(r"\b(always|always_ff|always_comb|function)\b", text):
            unmeasured.append(f"  {name}: {built}, has procedural code or functions but no point")
        else:
            unmeasured.append(f"  {name}: {built}, declarations and plain assignments only")
    out.append("RTL files with no coverage points in this measure:")
    out.extend(unmeasured or ["  none"])
    out.append("")

    out.append("Largest uncovered areas (missed points, file:lines, first source line):")
    for size, name, first, last, text in holes(kept, counts, spans, source_of)[:args.holes]:
        out.append(f"  {size:4d}  {name}:{first}-{last}  {text[:70]}")
    out.append("")

    # Every missed point. An if arm that ends in a return inside a function
    # is never counted by Verilator 5.052 even when it runs, so such a point
    # stays in the figures as missed but is marked.
    def ends_in_return(key):
        if key[4] not in ("if", "elsif", "else"):
            return False
        source = source_of(key[0])
        lines = []
        for part in spans[key].split(","):
            low, _, high = part.partition("-")
            if low.isdigit():
                lines.extend(range(int(low), int(high or low) + 1))
        return any(re.search(r"\breturn\b", source[line - 1])
                   for line in lines if line != key[1] and 0 < line <= len(source))

    missed = sorted((key for key in kept if counts[key] == 0), key=lambda key: (key[0], key[1], key[2]))
    unmeasurable = [key for key in missed if ends_in_return(key)]
    out.append(f"Missed points ({len(missed)}; R marks an if arm ending in a return, "
               f"{len(unmeasurable)} of them, which Verilator never counts):")
    for key in missed:
        text = source_of(key[0])[key[1] - 1].strip() if key[1] <= len(source_of(key[0])) else ""
        mark = "R" if key in unmeasurable else " "
        out.append(f"  {mark} {key[3]:<6} {key[4]:<9} {key[0]}:{key[1]}  {text[:60]}")
    out.append("")

    for kind in KINDS:
        hit, count = total[kind]
        if count == 0:
            failures.append(f"no {kind} points measured")
        elif 100.0 * hit / count < args.target:
            failures.append(f"{kind} coverage {100.0 * hit / count:.2f}% is under the {args.target:g}% target")
    for failure in failures:
        out.append(f"FAIL {failure}")
    out.append(f"coverage report: {'FAIL' if failures else 'PASS'}")

    text = "\n".join(out) + "\n"
    sys.stdout.write(text)
    if args.report:
        pathlib.Path(args.report).write_text(text)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# check_header.py
# Register header against the interface specification
# ============================================================================
"""Compare the software register header with the register tables of the
interface specification, together with the registers and events that the
pilot unit's changes to the interface add, and optionally write the header's
constants as a SystemVerilog include for the register block testbench.

Every difference, and every line of either source that cannot be parsed,
is an error and gives a non-zero exit status.
"""

import argparse
import math
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
DOC = ROOT / "doc" / "interface.rst"
HEADER = ROOT / "include" / "bmj_cde_regs.h"
PREFIX = "BMJ_CDE_"
CH_PREFIX = PREFIX + "CH_"
WORD_BITS = 32
BUILDS = ("LARGE", "SMALL")


class CheckError(Exception):
    pass


# ----------------------------------------------------------------------------
# Specification tables
# ----------------------------------------------------------------------------
def simple_tables(lines):
    """Yield (header, rows) of every reStructuredText simple table."""
    rule = re.compile(r"^=+( +=+)+\s*$")
    i = 0
    while i < len(lines):
        if not rule.match(lines[i]):
            i += 1
            continue
        spans = [(m.start(), m.end()) for m in re.finditer(r"=+", lines[i])]
        if i + 2 >= len(lines) or lines[i + 2] != lines[i]:
            raise CheckError(f"table at line {i + 1} has no header rule")
        body = []
        j = i + 3
        while j < len(lines) and lines[j] != lines[i]:
            body.append(lines[j])
            j += 1
        if j >= len(lines):
            raise CheckError(f"table at line {i + 1} is not closed")

        def cut(text):
            cells = []
            for k, (start, _) in enumerate(spans):
                end = spans[k + 1][0] if k + 1 < len(spans) else len(text)
                cells.append(text[start:end].strip())
            return cells

        rows = []
        for text in body:
            if not text.strip():
                continue
            cells = cut(text)
            if cells[0] == "" and rows:
                rows[-1] = [a + (" " + b if b else "") for a, b in zip(rows[-1], cells)]
            elif cells[0] == "":
                raise CheckError(f"continuation row without a row: {text!r}")
            else:
                rows.append(cells)
        yield cut(lines[i + 1]), rows
        i = j + 1


def untick(text):
    return text.replace("``", "")


def parse_int(text, where):
    text = untick(text).strip()
    try:
        return int(text, 0)
    except ValueError as exc:
        raise CheckError(f"{where}: not a number: {text!r}") from exc


def field_name(text, where):
    """Name of a field from the words that follow its bit range."""
    text = text.strip()
    m = re.match(r"``([A-Z][A-Z0-9_]*)``", text)
    if m:
        return m.group(1)
    m = re.match(r"log2\(``([A-Z][A-Z0-9_]*)``\)", text)
    if m:
        return "LOG2_" + m.group(1)
    m = re.match(r"([A-Z][A-Z0-9_]*)\b", text)
    if m and not re.match(r"[A-Z][a-z]", text):
        return m.group(1)
    if re.match(r"[a-z]", text):
        return "VALUE"
    raise CheckError(f"{where}: cannot name field from {text!r}")


def parse_fields(text, where):
    fields = {}
    items = re.findall(r"\[(\d+)(?::(\d+))?\]\s*([^\[]*)", text)
    for high, low, rest in items:
        high = int(high)
        low = int(low) if low else high
        if high < low or high >= WORD_BITS:
            raise CheckError(f"{where}: bad bit range [{high}:{low}]")
        name = field_name(rest, where)
        if name in fields:
            raise CheckError(f"{where}: field {name} twice")
        mask = ((1 << (high - low + 1)) - 1) << low
        for other in fields.values():
            if other["mask"] & mask:
                raise CheckError(f"{where}: field {name} overlaps another field")
        values = {}
        m = re.match(r"[^(]*\(((?:\d+ [A-Za-z0-9]+(?:, )?)+)\)", rest)
        if m:
            for pair in m.group(1).split(","):
                number, label = pair.split()
                values[label.upper()] = int(number)
        fields[name] = {"shift": low, "mask": mask, "values": values}
    return fields


def read_spec(path):
    text = path.read_text()
    lines = text.splitlines()
    spec = {"global": None, "channel": None, "events": None, "events2": None, "builds": None}
    for header, rows in simple_tables(lines):
        key = [untick(h) for h in header]
        if key == ["Offset", "Name", "Type", "Reset", "Fields"]:
            slot = "global" if spec["global"] is None else "channel"
            if spec[slot] is not None:
                raise CheckError("more than two register tables")
            spec[slot] = rows
        elif key == ["e", "Event"]:
            slot = "events" if spec["events"] is None else "events2"
            if spec[slot] is not None:
                raise CheckError("more than two interrupt event tables")
            spec[slot] = rows
        elif key == ["Parameter", "Large build", "Small build"]:
            spec["builds"] = rows
    for name, value in spec.items():
        if value is None:
            raise CheckError(f"specification has no {name} table")

    m = re.search(r"Access types: (.*?)\.\n", text.replace("\n\n", "\n\n"), re.S)
    if not m:
        raise CheckError("specification lists no access types")
    spec["access"] = re.findall(r"\b(RW|RO|WO|W1C)\b", m.group(1))

    m = re.search(r"page at ``(0x[0-9A-Fa-f]+) \* \(c \+ 1\)``", text)
    if not m:
        raise CheckError("specification gives no channel page address")
    spec["ch_stride"] = int(m.group(1), 16)
    m = re.search(r"Page 0 \(``(0x[0-9A-Fa-f]+)`` to", text)
    if not m:
        raise CheckError("specification gives no global page address")
    spec["global_base"] = int(m.group(1), 16)

    m = re.search(r"``FFT_SCALE`` puts.*?``(0x[0-9A-Fa-f]+)`` in the large build and\s+"
                  r"``(0x[0-9A-Fa-f]+)`` in the small build", text, re.S)
    if not m:
        raise CheckError("specification gives no FFT_SCALE reset values")
    spec["fft_scale"] = {"LARGE": int(m.group(1), 16), "SMALL": int(m.group(2), 16)}

    m = re.search(r"Bit ``(\d+)c \+ e``", text)
    if not m:
        raise CheckError("specification gives no interrupt bit layout")
    spec["irq_stride"] = int(m.group(1))
    return spec


def build_parameters(rows):
    params = {"LARGE": {}, "SMALL": {}}
    for cells in rows:
        m = re.match(r"``([A-Z_]+)``", cells[0])
        if not m:
            continue
        params["LARGE"][m.group(1)] = parse_int(cells[1], cells[0])
        params["SMALL"][m.group(1)] = parse_int(cells[2], cells[0])
    for build in BUILDS:
        if "FFT_POINTS" not in params[build] or "NUM_CHANNELS" not in params[build]:
            raise CheckError("build table lacks NUM_CHANNELS or FFT_POINTS")
    return params


def build_reset(name, fields, spec, params):
    """Reset values per build of a register whose table entry says build."""
    if name == "FFT_SCALE":
        return spec["fft_scale"]
    if name in params["LARGE"]:
        return {b: params[b][name] for b in BUILDS}
    if name == "LATENCY":
        return None
    if fields:
        values = {}
        for build in BUILDS:
            word = 0
            for fname, field in fields.items():
                source = fname[5:] if fname.startswith("LOG2_") else fname
                if source not in params[build]:
                    raise CheckError(f"{name}.{fname}: no build parameter {source}")
                value = params[build][source]
                if fname.startswith("LOG2_"):
                    value = int(math.log2(value))
                if (value << field["shift"]) & ~field["mask"]:
                    raise CheckError(f"{name}.{fname}: {value} does not fit")
                word |= value << field["shift"]
            values[build] = word
        return values
    raise CheckError(f"{name}: cannot derive a build reset value")


def expected_macros(spec):
    params = build_parameters(spec["builds"])
    want = {}
    functions = {}
    registers = {}

    want[PREFIX + "GLOBAL_BASE"] = spec["global_base"]
    want[PREFIX + "CH_STRIDE"] = spec["ch_stride"]
    functions[PREFIX + "CH_BASE"] = (1, lambda c: spec["ch_stride"] * (c + 1))
    for access in spec["access"]:
        want[PREFIX + "ACCESS_" + access] = ("ACCESS", access)

    for table, prefix in (("global", PREFIX), ("channel", CH_PREFIX)):
        offsets = set()
        for cells in spec[table]:
            offset_text, name_text, access, reset_text, fields_text = cells
            name = untick(name_text)
            where = f"{table} {name}"
            if not re.fullmatch(r"[A-Z][A-Z0-9_]*", name):
                raise CheckError(f"{where}: bad register name")
            if access not in spec["access"]:
                raise CheckError(f"{where}: unknown type {access}")
            offset = parse_int(offset_text, where)
            if offset % 4 or offset in offsets or offset >= spec["ch_stride"]:
                raise CheckError(f"{where}: bad offset {offset:#x}")
            offsets.add(offset)
            fields = parse_fields(fields_text, where)
            base = prefix + name
            registers[base] = table
            want[base + "_OFFSET"] = offset
            want[base + "_ACCESS"] = ("ACCESS", access)
            if reset_text == "build":
                values = build_reset(name, fields, spec, params)
                if values is not None:
                    for build in BUILDS:
                        want[f"{base}_RESET_{build}"] = values[build]
            else:
                reset = parse_int(reset_text, where)
                used = 0
                for field in fields.values():
                    used |= field["mask"]
                if fields and reset & ~used:
                    raise CheckError(f"{where}: reset {reset:#x} sets bits outside its fields")
                want[base + "_RESET"] = reset
            for fname, field in fields.items():
                want[f"{base}_{fname}_SHIFT"] = field["shift"]
                want[f"{base}_{fname}_MASK"] = field["mask"]
                for label, value in field["values"].items():
                    want[f"{base}_{fname}_{label}"] = value

    stride = spec["irq_stride"]
    want[PREFIX + "IRQ_CH_STRIDE"] = stride
    functions[PREFIX + "IRQ_BIT"] = (2, lambda c, e: stride * c + e)
    events = {}
    for prefix, table in (("IRQ_EVT_", "events"), ("IRQ2_EVT_", "events2")):
        events[PREFIX + prefix] = set()
        for cells in spec[table]:
            number = parse_int(cells[0], "event table")
            if number >= stride:
                raise CheckError(f"event {number} does not fit the interrupt stride")
            if "Reserved" not in cells[1]:
                events[PREFIX + prefix].add(number)
    return want, functions, events


# ----------------------------------------------------------------------------
# Header
# ----------------------------------------------------------------------------
def read_header(path):
    objects = {}
    functions = {}
    guard = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        where = f"{path.name}:{number}"
        text = line.strip()
        if not text or text.startswith("//"):
            continue
        m = re.fullmatch(r"#ifndef ([A-Z0-9_]+)", text)
        if m and guard is None:
            guard = m.group(1)
            continue
        if text == f"#define {guard}" or text == f"#endif  // {guard}" or text == "#endif":
            continue
        m = re.fullmatch(r"#define ([A-Z0-9_]+)\(([a-z, ]+)\)\s+(.+)", text)
        if m:
            args = [a.strip() for a in m.group(2).split(",")]
            functions[m.group(1)] = (args, m.group(3))
            continue
        m = re.fullmatch(r"#define ([A-Z0-9_]+)\s+(0x[0-9A-F]+u|\d+u|[A-Z0-9_]+)", text)
        if m:
            if m.group(1) in objects:
                raise CheckError(f"{where}: {m.group(1)} defined twice")
            objects[m.group(1)] = m.group(2)
            continue
        raise CheckError(f"{where}: cannot parse {line!r}")
    if guard is None:
        raise CheckError("header has no include guard")
    return objects, functions


def resolve(objects, name, depth=0):
    text = objects[name]
    if depth > 4:
        raise CheckError(f"{name}: macro chain too deep")
    if text[0].isdigit():
        return int(text.rstrip("u"), 0)
    if text not in objects:
        raise CheckError(f"{name}: refers to undefined {text}")
    return resolve(objects, text, depth + 1)


def eval_function(objects, args, body, values):
    expression = body
    for arg, value in zip(args, values):
        expression = re.sub(rf"\b{arg}\b", str(value), expression)
    for name in sorted(objects, key=len, reverse=True):
        expression = re.sub(rf"\b{name}\b", str(resolve(objects, name)), expression)
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)u\b", r"\1", expression)
    if not re.fullmatch(r"[0-9xA-Fa-f()+* ]+", expression):
        raise CheckError(f"cannot evaluate {body!r}")
    return eval(expression)  # arithmetic only, checked above


def compare(spec, objects, functions):
    want, want_functions, events = expected_macros(spec)
    errors = []

    access_names = {n: v for n, v in objects.items() if n.startswith(PREFIX + "ACCESS_")}
    access_values = {}
    for name in access_names:
        access_values[resolve(objects, name)] = name[len(PREFIX + "ACCESS_"):]
    if len(access_values) != len(access_names):
        errors.append("access type codes are not distinct")

    event_names = set()
    for prefix, numbers in events.items():
        names = {n for n in objects if n.startswith(prefix)}
        have_events = {resolve(objects, n) for n in names}
        if have_events != numbers or len(names) != len(numbers):
            errors.append(f"{prefix}* events {sorted(have_events)} differ from {sorted(numbers)}")
        event_names |= names

    for name, value in want.items():
        if name not in objects:
            errors.append(f"missing {name}")
            continue
        have = resolve(objects, name)
        if isinstance(value, tuple):
            if name.startswith(PREFIX + "ACCESS_"):
                continue
            have_type = access_values.get(have)
            if have_type != value[1]:
                errors.append(f"{name}: type {have_type} differs from {value[1]}")
        elif have != value:
            errors.append(f"{name}: {have:#x} differs from {value:#x}")
    for name in objects:
        if name not in want and name not in event_names:
            errors.append(f"{name} is not in the specification")

    for name, (arity, reference) in want_functions.items():
        if name not in functions:
            errors.append(f"missing {name}()")
            continue
        args, body = functions[name]
        if len(args) != arity:
            errors.append(f"{name}() takes {len(args)} arguments")
            continue
        for c in range(4):
            for e in range(8 if arity == 2 else 1):
                values = (c, e)[:arity]
                if eval_function(objects, args, body, values) != reference(*values):
                    errors.append(f"{name}({', '.join(map(str, values))}) differs")
    for name in functions:
        if name not in want_functions:
            errors.append(f"{name}() is not in the specification")
    return errors


# ----------------------------------------------------------------------------
# SystemVerilog constants
# ----------------------------------------------------------------------------
def write_svh(path, objects):
    out = [
        "// " + "=" * 76,
        f"// {path.name}",
        "// Register header constants, written by check_header.py",
        "// " + "=" * 76,
        "",
    ]
    for name in objects:
        out.append(f"localparam logic [31:0] {name} = 32'h{resolve(objects, name):08X};")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--doc", type=pathlib.Path, default=DOC)
    parser.add_argument("--header", type=pathlib.Path, default=HEADER)
    parser.add_argument("--svh", type=pathlib.Path, help="write constants here when they match")
    args = parser.parse_args()
    try:
        spec = read_spec(args.doc)
        objects, functions = read_header(args.header)
        errors = compare(spec, objects, functions)
    except (CheckError, OSError) as exc:
        print(f"check_header: FAIL: {exc}")
        return 1
    for error in errors:
        print(f"check_header: {error}")
    if errors:
        print(f"check_header: FAIL: {len(errors)} differences")
        return 1
    registers = sum(1 for n in objects if n.endswith("_OFFSET"))
    print(f"check_header: PASS: {registers} registers, {len(objects)} constants match")
    if args.svh:
        write_svh(args.svh, objects)
    return 0


if __name__ == "__main__":
    sys.exit(main())

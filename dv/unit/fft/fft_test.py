#!/usr/bin/env python3
# ============================================================================
# fft_test.py
# FFT unit vectors and their check against NumPy
# ============================================================================

import argparse
import json
import os
import sys

import numpy as np

import fft_model as model

SIZES = [(256, 256), (1024, 256), (1024, 32), (256, 32)]
CHAIN_POINTS = [256, 1024]
IN_LANES = 128
FFT_LANES = 256

# Limits of the specification (FFT section, quantization)
SQNR_LIMIT_DB = {"forward": 50.0, "inverse": 50.0, "roundtrip": 47.0, "chain": 47.0}
NOMINAL_RMS = 1024.0
RESET_CLOCKS = 3


# ----------------------------------------------------------------------------
# Helpers
# ----------------------------------------------------------------------------
def quantize(values):
    real = np.clip(np.round(values.real), model.SAMPLE_MIN, model.SAMPLE_MAX)
    imag = np.clip(np.round(values.imag), model.SAMPLE_MIN, model.SAMPLE_MAX)
    return real + 1j * imag


def gaussian(rng, shape, rms):
    return quantize((rng.normal(size=shape) + 1j * rng.normal(size=shape)) * rms)


def pack(values):
    real = np.asarray(values.real, dtype=np.int64) & 0xFFFF
    imag = np.asarray(values.imag, dtype=np.int64) & 0xFFFF
    return (real << 16) | imag


def unpack(words):
    words = np.asarray(words, dtype=np.int64)
    real = (words >> 16) & 0xFFFF
    imag = words & 0xFFFF
    real = np.where(real >= 0x8000, real - 0x10000, real)
    imag = np.where(imag >= 0x8000, imag - 0x10000, imag)
    return real + 1j * imag


def write_line(handle, fields, data):
    text = " ".join(f"{value:x}" for value in fields)
    words = " ".join(f"{word:08x}" for word in pack(data))
    handle.write(f"{text} {words}\n")


def sqnr_db(reference, measured):
    noise = np.sum(np.abs(measured - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    if noise == 0.0:
        return float("inf")
    return 10.0 * np.log10(signal / noise)


def all_shifts(points):
    return (1 << model.log2(points)) - 1


# ----------------------------------------------------------------------------
# Unit vectors
# ----------------------------------------------------------------------------
def unit_tests(points, inverse, rng):
    """Returns a list of (name, blocks, schedules); blocks in position order."""
    default = model.INVERSE_SCHEDULE[points] if inverse else model.FORWARD_SCHEDULE[points]
    full = all_shifts(points)
    tests = []

    count = 12
    tests.append(("random", gaussian(rng, (count, points), NOMINAL_RMS), [default] * count))

    schedules = rng.integers(0, 1 << model.log2(points), size=12)
    levels = 2.0 ** rng.uniform(6, 13, size=12)
    blocks = np.array([gaussian(rng, points, level) for level in levels])
    tests.append(("schedule", blocks, list(schedules)))

    blocks = []
    schedules = []
    for index in range(4):
        block = np.zeros(points, dtype=complex)
        block[rng.integers(points)] = [32767 - 32768j, -32768 + 32767j, 32767 + 32767j,
                                       -32768 - 32768j][index]
        blocks.append(block)
        schedules.append(default if index < 2 else full)
    tests.append(("impulse", np.array(blocks), schedules))

    blocks = []
    positions = np.arange(points)
    for index in range(4):
        bin_index = rng.integers(points)
        tone = np.exp(2j * np.pi * bin_index * positions / points)
        if index % 2 == 1:
            tone = tone.real + 0j
        blocks.append(quantize(tone * 20000.0))
    tests.append(("tone", np.array(blocks), [full] * 4))

    blocks = quantize(rng.choice([32767.0, -32768.0], size=(4, points))
                      + 1j * rng.choice([32767.0, -32768.0], size=(4, points)))
    tests.append(("fullscale", blocks, [full] * 4))

    # Saturating and clean blocks back to back, then one that saturates
    # only in the last stage
    blocks = []
    schedules = []
    for index in range(6):
        if index % 2 == 0:
            blocks.append(np.full(points, 32767.0 + 0j))
            schedules.append(0)
        else:
            blocks.append(gaussian(rng, points, 64.0))
            schedules.append(default)
    last_bits = model.log2(points) - 1
    bin_index = rng.integers(points)
    blocks.append(quantize(np.exp(2j * np.pi * bin_index * positions / points) * 20000.0))
    schedules.append(full & ~(1 << last_bits))
    tests.append(("saturation", np.array(blocks), schedules))

    if inverse:
        # Spectra go in digit order: position p holds bin perm(p)
        order = model.digit_order(points)
        tests = [(name, blocks[:, order], schedules) for name, blocks, schedules in tests]
    return tests


def roundtrip_tests(points, rng):
    forward = model.FORWARD_SCHEDULE[points]
    inverse = model.INVERSE_SCHEDULE[points]
    full = all_shifts(points)
    swapped = (forward ^ full, inverse ^ full)
    tests = [
        ("roundtrip", gaussian(rng, (12, points), NOMINAL_RMS), [forward] * 12, [inverse] * 12),
        ("roundtrip_swapped", gaussian(rng, (4, points), NOMINAL_RMS), [swapped[0]] * 4,
         [swapped[1]] * 4),
        ("roundtrip_loud", gaussian(rng, (4, points), 4096.0), [forward] * 4, [inverse] * 4),
    ]
    return tests


def write_stream(path, lanes, entries, rng):
    """entries: list of (test, block, schedule, ischedule). Returns per-block
    metadata with the cycle of the first word."""
    clocks = entries[0][1].shape[0] // lanes
    cycle = 0
    meta = []
    valid_marks = []
    with open(path, "w", encoding="ascii") as handle:
        for index, (test, block, schedule, ischedule) in enumerate(entries):
            # Idle clocks carry loud garbage that must not reach any block
            gap = 0 if test == "saturation" else int(rng.choice([0, 0, 1, 2, 3]))
            if index == 0:
                gap = 2
            for _ in range(gap):
                garbage = quantize(rng.uniform(-32768, 32767, lanes)
                                   + 1j * rng.uniform(-32768, 32767, lanes))
                write_line(handle, [0, 0, int(rng.integers(1024)), 0], garbage)
                valid_marks.append(0)
                cycle += 1
            meta.append({"test": test, "cycle": cycle})
            for clock in range(clocks):
                valid = int(rng.random() < 0.9)
                write_line(handle, [valid, int(clock == 0), int(schedule), int(ischedule)],
                           block[clock * lanes:(clock + 1) * lanes])
                valid_marks.append(valid)
                cycle += 1
    return meta, valid_marks


def generate(directory):
    os.makedirs(directory, exist_ok=True)
    manifest = {"units": {}, "chains": {}}
    for points, lanes in SIZES:
        prefix = os.path.join(directory, f"p{points}_l{lanes}")
        unit = {}
        for kind, inverse in (("fwd", False), ("inv", True)):
            rng = np.random.default_rng(1000 * points + lanes + (7 if inverse else 3))
            entries = []
            blocks_all = []
            schedules_all = []
            for name, blocks, schedules in unit_tests(points, inverse, rng):
                for block, schedule in zip(blocks, schedules):
                    entries.append((name, block, schedule, 0))
                    blocks_all.append(block)
                    schedules_all.append(int(schedule))
            meta, marks = write_stream(f"{prefix}_{kind}.in", lanes, entries, rng)
            np.save(f"{prefix}_{kind}_blocks.npy", np.array(blocks_all))
            unit[kind] = {"meta": meta, "schedules": schedules_all, "valid": marks}

        rng = np.random.default_rng(1000 * points + lanes + 11)
        entries = []
        blocks_all = []
        forward_all = []
        inverse_all = []
        for name, blocks, forwards, inverses in roundtrip_tests(points, rng):
            for block, forward, inverse in zip(blocks, forwards, inverses):
                entries.append((name, block, forward, inverse))
                blocks_all.append(block)
                forward_all.append(int(forward))
                inverse_all.append(int(inverse))
        meta, marks = write_stream(f"{prefix}_rt.in", lanes, entries, rng)
        np.save(f"{prefix}_rt_blocks.npy", np.array(blocks_all))
        unit["rt"] = {"meta": meta, "schedules": forward_all, "ischedules": inverse_all,
                      "valid": marks}
        manifest["units"][f"{points}_{lanes}"] = unit

    for points in CHAIN_POINTS:
        manifest["chains"][str(points)] = generate_chain(directory, points)

    with open(os.path.join(directory, "manifest.json"), "w", encoding="ascii") as handle:
        json.dump(manifest, handle)


# ----------------------------------------------------------------------------
# Chain vectors
# ----------------------------------------------------------------------------
def generate_chain(directory, points):
    """Two segments with a reset of the whole chain between them. The first
    segment ends in mid-block for N = 1024, so blocks are in flight."""
    rng = np.random.default_rng(77 + points)
    clocks = points // FFT_LANES
    forward = model.FORWARD_SCHEDULE[points]
    inverse = model.INVERSE_SCHEDULE[points]
    full = all_shifts(points)
    lengths = [64 * clocks, 24 * clocks] if points == 256 else \
        [24 * clocks - clocks // 2, 12 * clocks]
    segments = []
    cycle = 0
    with open(os.path.join(directory, f"chain_p{points}.in"), "w", encoding="ascii") as handle:
        for number, words in enumerate(lengths):
            if number > 0:
                for _ in range(RESET_CLOCKS):
                    zeros = " ".join(["00000000"] * (2 * IN_LANES))
                    handle.write(f"0 0 0 0 0 1 {zeros}\n")
                    cycle += 1
            valid = (rng.random(words) < 0.8).astype(int)
            data_x = gaussian(rng, (words, IN_LANES), NOMINAL_RMS) * valid[:, None]
            data_y = gaussian(rng, (words, IN_LANES), NOMINAL_RMS) * valid[:, None]
            mu = rng.integers(0, 1 << 12, size=words)
            schedules = []
            for word in range(words):
                # Every third block takes the complementary unit-gain schedules
                block = word // clocks
                schedule = (forward ^ full, inverse ^ full) if block % 3 == 2 else \
                    (forward, inverse)
                schedules.append(schedule)
                fields = [int(valid[word]), int(word % clocks == 0), schedule[0], schedule[1],
                          int(mu[word]), 0]
                words_x = " ".join(f"{value:08x}" for value in pack(data_x[word]))
                words_y = " ".join(f"{value:08x}" for value in pack(data_y[word]))
                text = " ".join(f"{value:x}" for value in fields)
                handle.write(f"{text} {words_x} {words_y}\n")
            np.save(os.path.join(directory, f"chain_p{points}_s{number}_x.npy"), data_x)
            np.save(os.path.join(directory, f"chain_p{points}_s{number}_y.npy"), data_y)
            segments.append({"start": cycle, "valid": valid.tolist(), "mu": mu.tolist(),
                             "schedules": schedules})
            cycle += words
    return {"segments": segments}


# ----------------------------------------------------------------------------
# Output parsing
# ----------------------------------------------------------------------------
def read_output(path, control_fields):
    with open(path, encoding="ascii") as handle:
        header = handle.readline().split()
        if len(header) != 2 or header[0] != "latency":
            raise ValueError(f"{path}: bad header")
        latency = int(header[1])
        rows = []
        words = []
        unknown = []
        for line in handle:
            fields = line.split()
            # An unknown control field is an error; unknown data is kept as
            # a mask so that only data inside a block counts against it.
            rows.append([int(value) for value in fields[:control_fields]])
            data = fields[control_fields:]
            flags = [not all(digit in "0123456789abcdefABCDEF" for digit in value)
                     for value in data]
            words.append([0 if flag else int(value, 16) for value, flag in zip(data, flags)])
            unknown.append(flags)
    return (latency, np.array(rows, dtype=np.int64), unpack(np.array(words, dtype=np.int64)),
            np.array(unknown, dtype=bool))


class Report:
    def __init__(self):
        self.failures = 0
        self.lines = []

    def result(self, name, passed, text):
        status = "PASS" if passed else "FAIL"
        if not passed:
            self.failures += 1
        line = f"{status} {name}: {text}"
        self.lines.append(line)
        print(line, flush=True)


def output_blocks(rows, data, unknown, clocks, lanes):
    """Block starts (cycles), position-order data of every output block and
    whether any of its samples was unknown."""
    firsts = np.nonzero(rows[:, 2] == 1)[0]
    blocks = []
    ovf = []
    undefined = []
    for start in firsts:
        if start + clocks > len(rows):
            break
        blocks.append(data[start:start + clocks].reshape(clocks * lanes))
        undefined.append(bool(np.any(unknown[start:start + clocks])))
        # ovf anywhere else in the block window is caught by the testbench
        ovf.append(int(rows[start + clocks - 1, 3]))
    return firsts[:len(blocks)], np.array(blocks), np.array(ovf), np.array(undefined)


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def check_stream(report, label, path, meta, valid_marks, reference, must, may, bound, limit,
                 exact, exact_ovf):
    """Compares one recorded stream with its reference, test by test, and
    with the bit-exact model."""
    latency, rows, data, unknown = read_output(path, 4)
    lanes = data.shape[1]
    points = reference.shape[1]
    clocks = points // lanes
    starts, blocks, ovf, undefined = output_blocks(rows, data, unknown, clocks, lanes)

    # Marks and latency
    in_starts = np.array([entry["cycle"] for entry in meta])
    marks_ok = len(starts) == len(in_starts) and np.all(starts - in_starts == latency)
    out_valid = rows[:, 1]
    expected_valid = np.zeros(len(rows), dtype=np.int64)
    count = min(len(valid_marks), len(rows) - latency)
    expected_valid[latency:latency + count] = valid_marks[:count]
    marks_ok = marks_ok and np.array_equal(out_valid, expected_valid)
    measured = (starts - in_starts).tolist() if len(starts) == len(in_starts) else "block count"
    report.result(f"{label} latency", bool(marks_ok),
                  f"fft_latency()={latency}, measured {sorted(set(measured)) if isinstance(measured, list) else measured}, {len(starts)}/{len(in_starts)} blocks, valid marks {'kept' if marks_ok else 'WRONG'}")
    if len(starts) != len(in_starts):
        return

    names = [entry["test"] for entry in meta]
    for test in dict.fromkeys(names):
        index = np.array([position for position, name in enumerate(names) if name == test])
        clean = index[~may[index]]
        certain = index[must[index]]
        unsure = index[may[index] & ~must[index]]
        ovf_ok = bool(np.all(ovf[clean] == 0) and np.all(ovf[certain] == 1))
        known = not np.any(undefined[index])
        matching = int(np.sum(np.all(blocks[index] == exact[index], axis=1)
                              & (ovf[index] == exact_ovf[index])))
        error = np.abs(blocks[clean] - reference[clean])
        bound_ok = bool(np.all(error <= bound[clean, None] + 1e-9)) if len(clean) else True
        parts = [f"{len(index)} blocks", f"ovf {int(np.sum(ovf[index]))} set",
                 f"must {len(certain)}", f"clean {len(clean)}", f"undecided {len(unsure)}"]
        parts.append(f"bit-exact {matching}/{len(index)}")
        passed = ovf_ok and bound_ok and known and matching == len(index)
        if len(clean):
            worst = float(np.max(error))
            parts.append(f"max err {worst:.2f} (bound {float(np.min(bound[clean])):.1f})")
            if limit is not None and test.startswith(("random", "roundtrip")):
                value = sqnr_db(reference[clean], blocks[clean])
                parts.append(f"SQNR {value:.1f} dB (limit {limit:.0f})")
                passed = passed and value >= limit
        if not ovf_ok:
            parts.append("ovf WRONG")
        if not bound_ok:
            parts.append("error bound EXCEEDED")
        if not known:
            parts.append("UNKNOWN samples")
        report.result(f"{label} {test}", passed, ", ".join(parts))


def check_units(report, directory, manifest):
    for points, lanes in SIZES:
        prefix = os.path.join(directory, f"p{points}_l{lanes}")
        unit = manifest["units"][f"{points}_{lanes}"]
        for kind, inverse in (("fwd", False), ("inv", True)):
            blocks = np.load(f"{prefix}_{kind}_blocks.npy")
            schedules = np.array(unit[kind]["schedules"])
            if inverse:
                reference = model.inverse_reference(blocks, schedules)
            else:
                reference = model.forward_reference(blocks, schedules)
            modelled, must, may, bound = model.run_model(blocks, schedules, inverse)
            exact, exact_ovf = model.run_fixed(blocks, schedules, inverse)
            agree = np.max(np.abs(modelled - reference)) < 1e-6 * (1 + np.max(np.abs(reference)))
            report.result(f"p{points}_l{lanes} {kind} stage model", bool(agree),
                          "stage model agrees with numpy.fft" if agree else "stage model WRONG")
            limit = SQNR_LIMIT_DB["inverse" if inverse else "forward"]
            check_stream(report, f"p{points}_l{lanes} {kind}", f"{prefix}_{kind}.out",
                         unit[kind]["meta"], unit[kind]["valid"], reference, must, may, bound,
                         limit, exact, exact_ovf)

        # Round trip: forward then inverse, error carried between the two
        blocks = np.load(f"{prefix}_rt_blocks.npy")
        forwards = np.array(unit["rt"]["schedules"])
        inverses = np.array(unit["rt"]["ischedules"])
        spectra, must_f, may_f, bound_f = model.run_model(blocks, forwards, False)
        _, must_i, may_i, bound_i = model.run_model(spectra, inverses, True, bound_f)
        reference = model.inverse_reference(model.forward_reference(blocks, forwards), inverses)
        middle, ovf_f = model.run_fixed(blocks, forwards, False)
        exact, ovf_i = model.run_fixed(middle, inverses, True)
        check_stream(report, f"p{points}_l{lanes} rt", f"{prefix}_rt.out", unit["rt"]["meta"],
                     unit["rt"]["valid"], reference, must_f | must_i, may_f | may_i, bound_i,
                     SQNR_LIMIT_DB["roundtrip"], exact, ovf_i)


def check_chain(report, directory, manifest, points):
    chain = manifest["chains"][str(points)]
    segments = chain["segments"]
    clocks = points // FFT_LANES
    path = os.path.join(directory, f"chain_p{points}.out")
    latency, rows, data, unknown = read_output(path, 8)
    reset_start = segments[1]["start"] - RESET_CLOCKS
    expected_rows = np.zeros(len(rows), dtype=bool)

    for number, segment in enumerate(segments):
        label = f"chain N={points} segment {number}"
        data_x = np.load(os.path.join(directory, f"chain_p{points}_s{number}_x.npy"))
        data_y = np.load(os.path.join(directory, f"chain_p{points}_s{number}_y.npy"))
        words = len(data_x)

        # Word w leaves at start + w + latency, unless the reset came first
        out_cycles = segment["start"] + np.arange(words) + latency
        if number == 0:
            kept = int(np.sum(out_cycles < reset_start))
        else:
            kept = words
        if kept == 0 or out_cycles[kept - 1] >= len(rows):
            report.result(label, False, "output shorter than the input")
            continue
        expected_rows[out_cycles[:kept]] = True
        out = rows[out_cycles[:kept]]
        side_ok = True
        for word in range(kept):
            expected = [segment["valid"][word], int(word % clocks == 0),
                        segment["schedules"][word][0], segment["schedules"][word][1],
                        segment["mu"][word]]
            if list(out[word, 1:6]) != expected:
                side_ok = False
                break
        out_x = data[out_cycles[:kept], :IN_LANES]
        out_y = data[out_cycles[:kept], IN_LANES:]
        data_x = data_x[:kept]
        y_exact = bool(np.array_equal(out_y, data_y[:kept]))
        known = not np.any(unknown[out_cycles[:kept]])

        # Blocks of the segment as the framing defines them, zeros before it
        count = (kept + clocks - 1) // clocks
        full_x = np.load(os.path.join(directory, f"chain_p{points}_s{number}_x.npy"))
        stream = np.concatenate([np.zeros(points // 4, dtype=complex), full_x.reshape(-1),
                                 np.zeros(points, dtype=complex)])
        framed = np.array([stream[(points // 2) * block:(points // 2) * block + points]
                           for block in range(count)])
        forwards = np.array([segment["schedules"][block * clocks][0] for block in range(count)])
        inverses = np.array([segment["schedules"][block * clocks][1] for block in range(count)])
        spectra, must_f, may_f, bound_f = model.run_model(framed, forwards, False)
        _, must_i, may_i, bound_i = model.run_model(spectra, inverses, True, bound_f)
        middle, _ = model.run_fixed(framed, forwards, False)
        exact, _ = model.run_fixed(middle, inverses, True)
        exact = exact[:, points // 4:3 * points // 4].reshape(count * clocks, IN_LANES)[:kept]
        bit_exact = bool(np.array_equal(out_x, exact))
        bound = np.repeat(bound_i, clocks)[:kept]
        bound_ok = bool(np.all(np.abs(out_x - data_x) <= bound[:, None] + 1e-9))
        clean = not np.any(may_f | may_i)
        value = sqnr_db(data_x, out_x)
        limit = SQNR_LIMIT_DB["chain"]
        passed = (side_ok and y_exact and bound_ok and clean and known and bit_exact
                  and value >= limit)
        report.result(label, passed,
                      f"{kept}/{words} words out, latency {latency}, sideband "
                      f"{'exact' if side_ok else 'WRONG'}, Y {'exact' if y_exact else 'WRONG'}, "
                      f"X SQNR {value:.1f} dB (limit {limit:.0f}), max err "
                      f"{float(np.max(np.abs(out_x - data_x))):.2f}, bound "
                      f"{'kept' if bound_ok else 'EXCEEDED'}, X bit-exact "
                      f"{'yes' if bit_exact else 'NO'}{'' if known else ', UNKNOWN samples'}")

    # Nothing else leaves: words in flight at the reset are dropped, and no
    # saturation is flagged at the nominal level
    stray = np.nonzero(~expected_rows & ((rows[:, 1] != 0) | (rows[:, 2] != 0)))[0]
    ovf_clean = not np.any(rows[:, 6]) and not np.any(rows[:, 7])
    report.result(f"chain N={points} reset", len(stray) == 0 and ovf_clean,
                  f"reset for {RESET_CLOCKS} clocks at cycle {reset_start}, "
                  f"{len(stray)} stray marked words, ovf {'none' if ovf_clean else 'SET'}")


def check(directory):
    report = Report()
    with open(os.path.join(directory, "manifest.json"), encoding="ascii") as handle:
        manifest = json.load(handle)
    try:
        check_units(report, directory, manifest)
        for points in CHAIN_POINTS:
            check_chain(report, directory, manifest, points)
    except (OSError, ValueError) as problem:
        report.result("output files", False, str(problem))
    print(f"{'PASS' if report.failures == 0 else 'FAIL'} fft unit: {len(report.lines)} checks,"
          f" {report.failures} failed", flush=True)
    return 1 if report.failures else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check"])
    parser.add_argument("directory")
    args = parser.parse_args()
    if args.action == "gen":
        generate(args.directory)
        return 0
    return check(args.directory)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# ted_level_test.py
# Timing detector open and closed loop at reduced input levels
# ============================================================================
"""gen DIR POINTS writes the stimulus of ted_test.py once per input level,
check DIR POINTS holds every level's open-loop log against the model and its
closed-loop log against the clock offset, with the tolerances of ted_test.py,
and prints the figures of each level."""

import os
import sys

import numpy as np

import front_common as fc
import ted_model as tm
import ted_test as tt

# Bins at the nominal level: 1024 rms per component at the ADC interface
# output, which the reset forward schedule (log2(N)/2 shifts) and the unit
# magnitude of the dispersion coefficients leave unchanged
FULL_BIN_RMS = 1024.0 * np.sqrt(2.0)

# Amplitude divisors. The first five must meet the tolerances, the rest are
# run to find where the detector stops meeting them and are only reported.
CHECKED = (1, 2, 4, 8, 16)
PROBED = (32, 64, 128)
LEVELS = CHECKED + PROBED


def level_dir(out_dir, divisor):
    return "%s/level_%d" % (out_dir, divisor)


def set_level(divisor):
    tt.BIN_SCALE = FULL_BIN_RMS / divisor


def gen(out_dir):
    for divisor in LEVELS:
        set_level(divisor)
        path = level_dir(out_dir, divisor)
        os.makedirs(path, exist_ok=True)
        tt.gen(path)


def model_dumps(records):
    """(last clock, model tau, applied tau, segment, correlation magnitude) of every dump."""
    averager = tm.Averager()
    dumps = []
    for rec in records:
        value = tm.block_sum(rec["x"], rec["y"], rec["window"])
        total = averager.block(value, rec["valid"], rec["avg_log2"])
        if total is not None:
            dumps.append((rec["clock"], tm.angle_to_tau(total.real, total.imag), rec["tau"],
                          rec["segment"], abs(total)))
    return dumps


def figures(path, lag):
    """Per-dump comparison of one level's log with the model."""
    lines, records = tt.build_open(np.random.default_rng(tt.SEED))
    with open(path + "/ted_open_out.txt") as handle:
        log = [list(map(int, line.split())) for line in handle if line.strip()]
    if len(log) != len(lines):
        return None
    out_tau = [row[2] for row in log]
    dumps = model_dumps(records)
    errors = []
    sign_flips = 0
    for clock, model_tau, _, _, _ in dumps:
        seen = out_tau[min(clock + lag, len(log) - 1)]
        errors.append(tt.wrap(seen - model_tau))
        if abs(model_tau) > tt.TAU_TOL_LSB and np.sign(seen) != np.sign(model_tau):
            sign_flips += 1
    errors = np.array(errors)
    segment_error = []
    for seg, params in enumerate(tt.SEGMENTS):
        picks = [i for i, d in enumerate(dumps) if d[3] == seg]
        seen = np.mean([out_tau[min(dumps[i][0] + lag, len(log) - 1)] for i in picks]) / 32768.0
        segment_error.append(seen - params[0])
    with open(path + "/ted_closed_out.txt") as handle:
        closed = [line.split() for line in handle if line.strip()]
    if len(closed) != tt.CL_BLOCKS:
        return None
    settled = closed[int(tt.CL_SETTLED * tt.CL_BLOCKS):]
    need = fc.SYNTH_MID + tt.CL_DRIFT * 2 ** 30 / 128
    word_error = np.mean([int(r[3]) for r in settled]) - need
    return dict(dumps=len(dumps), worst=int(np.abs(errors).max()), word_error=word_error,
                closed_tau=np.mean([int(r[2]) for r in settled]) / 32768.0,
                outside=int(np.count_nonzero(np.abs(errors) > tt.TAU_TOL_LSB)),
                sign_flips=sign_flips, segment_error=segment_error,
                smallest=min(d[4] for d in dumps))


def find_lag(path):
    """Clocks from a dump's last word to tau, fitted at the full level."""
    _, records = tt.build_open(np.random.default_rng(tt.SEED))
    with open(path + "/ted_open_out.txt") as handle:
        out_tau = [int(line.split()[2]) for line in handle if line.strip()]
    dumps = [(d[0], d[1], d[2]) for d in model_dumps(records)]
    best = None
    for lag in range(1, 100):
        expect = tt.expected_tau(dumps, lag, len(out_tau))
        bad = sum(abs(tt.wrap(out_tau[t] - expect[t])) > tt.TAU_TOL_LSB for t in range(len(out_tau)))
        if best is None or bad < best[1]:
            best = (lag, bad)
    return best[0]


def check(out_dir):
    failed = []
    rows = []
    lag = None
    for divisor in LEVELS:
        set_level(divisor)
        path = level_dir(out_dir, divisor)
        errors = []
        print("---- level 1/%d, bins at %.1f rms" % (divisor, tt.BIN_SCALE))
        tt.check_open(path, errors)
        tt.check_closed(path, errors)
        for line in errors[:5]:
            print("ERROR: " + line)
        if lag is None:
            lag = find_lag(path)
        result = figures(path, lag)
        if result is None:
            errors.append("log length")
            rows.append((divisor, None, errors))
        else:
            rows.append((divisor, result, errors))
        if errors and divisor in CHECKED:
            failed.append(divisor)

    print("level   bins rms  dumps  worst tau error  dumps over %d LSB  sign flips  "
          "worst segment mean error  smallest |sum|  settled tau  settled word - need  existing checks"
          % tt.TAU_TOL_LSB)
    for divisor, result, errors in rows:
        kind = "checked" if divisor in CHECKED else "probed"
        if result is None:
            print("1/%-4d  no usable log  %s" % (divisor, kind))
            continue
        print("1/%-4d  %8.1f  %5d  %11d LSB  %17d  %10d  %20.4f smp  %14.3g  %+7.4f smp  %19.1f  "
              "%s (%s)" % (divisor, FULL_BIN_RMS / divisor, result["dumps"], result["worst"], result["outside"],
                 result["sign_flips"], max(np.abs(result["segment_error"])), result["smallest"],
                 result["closed_tau"], result["word_error"],
                 "pass" if not errors else "fail, %d" % len(errors), kind))
    passing = [d for d, r, e in rows if r is not None and not e]
    floor = 1
    for divisor in LEVELS:
        if divisor not in passing:
            break
        floor = divisor
    print("lowest level meeting the tolerances, every higher level passing too: 1/%d" % floor)
    if failed:
        print("ted level N=%d: FAIL at %s" % (tt.POINTS, ", ".join("1/%d" % d for d in failed)))
        sys.exit(1)
    print("ted level N=%d: PASS" % tt.POINTS)
    sys.exit(0)


if __name__ == "__main__":
    if len(sys.argv) != 4 or sys.argv[1] not in ("gen", "check") or int(sys.argv[3]) not in tt.CL_BUILDS:
        print("usage: ted_level_test.py gen|check DIR POINTS (1024 or 256)")
        sys.exit(2)
    tt.configure(int(sys.argv[3]))
    if sys.argv[1] == "gen":
        gen(sys.argv[2])
    else:
        check(sys.argv[2])

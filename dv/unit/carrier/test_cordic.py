#!/usr/bin/env python3
# ============================================================================
# test_cordic.py
# Shared vectoring CORDIC against the exact angle
# ============================================================================

import sys

import numpy as np

import carrier_vectors as vectors
from carrier_vectors import check

SEED = 31
RANDOM = 4000
PAD = 30

# Users: frequency-offset unit, timing detector, dispersion estimator, then a
# wide angle whose working width passes the table fraction.
USERS = [
    dict(name="foe", in_w=27, angle_w=24, iterations=22, guard_w=2, angle_guard_w=0, latency=23),
    dict(name="ted", in_w=58, angle_w=16, iterations=17, guard_w=0, angle_guard_w=4, latency=18),
    dict(name="est", in_w=36, angle_w=16, iterations=18, guard_w=0, angle_guard_w=4, latency=19),
    dict(name="wide", in_w=27, angle_w=24, iterations=22, guard_w=0, angle_guard_w=4, latency=23),
]


def error_bound(user, magnitude):
    """Largest angle error in output LSB for an input of this magnitude.

    The last micro-rotation leaves at most atan(2^-(n-1)). Each micro-rotation
    truncates x and y by less than one working LSB (2^-guard_w of an input
    LSB), which turns the vector by at most 2 * sqrt(2) LSB over its length,
    at least the input magnitude. Every table entry is rounded by half an
    angle-register LSB, and the output by half an output LSB when there are
    guard bits, or by the truncation of one LSB when there are none.
    """
    turn = 2.0 ** user["angle_w"]
    n = user["iterations"]
    residual = np.arctan(2.0 ** -(n - 1)) / (2 * np.pi) * turn
    truncation = n * 2 * np.sqrt(2) * 2.0 ** -user["guard_w"] / magnitude / (2 * np.pi) * turn
    table = n * 0.5 * 2.0 ** -user["angle_guard_w"]
    output = 0.5 if user["angle_guard_w"] > 0 else 1.0
    return residual + truncation + table + output


def inputs(rng, width):
    """Random values over the whole range and over small magnitudes, then corners."""
    top = 2 ** (width - 1)
    scale = np.exp(rng.uniform(np.log(64.0), np.log(top), RANDOM))
    angle = rng.uniform(-np.pi, np.pi, RANDOM)
    re = np.clip(np.rint(scale * np.cos(angle)), -top, top - 1).astype(object)
    im = np.clip(np.rint(scale * np.sin(angle)), -top, top - 1).astype(object)
    corners = [(top - 1, 0), (-top, 0), (0, top - 1), (0, -top), (-top, -top), (-top, top - 1),
               (top - 1, top - 1), (top - 1, -top), (-1, 0), (1, 1), (-top, 1), (-top, -1),
               (0, 100000)]
    re = list(re) + [c[0] for c in corners]
    im = list(im) + [c[1] for c in corners]
    return [int(v) for v in re], [int(v) for v in im]


def main():
    build = sys.argv[1]
    binary = f"{build}/obj_cordic/tb_cordic"
    rng = np.random.default_rng(SEED)
    data = [inputs(rng, u["in_w"]) for u in USERS]
    count = len(data[0][0])

    # Gaps in the valid pattern check the valid pipeline
    valid = (rng.random(count) > 0.2).astype(int)
    valid[-1] = 1
    total = count + PAD
    in_path = vectors.work_path(build, "cordic.in")
    out_path = vectors.work_path(build, "cordic.out")
    with open(in_path, "w") as handle:
        for k in range(total):
            fields = [str(int(valid[k])) if k < count else "0"]
            for re, im in data:
                a, b = (re[k], im[k]) if k < count else (0, 0)
                fields += [f"{a & (2**64 - 1):016x}", f"{b & (2**64 - 1):016x}"]
            handle.write(" ".join(fields) + "\n")
    rows = vectors.run_tb(binary, in_path, out_path, SEED)
    check(len(rows) == total, f"cordic: {len(rows)} output lines for {total} inputs")

    failures = 0
    for u, user in enumerate(USERS):
        re, im = data[u]
        turn = 2 ** user["angle_w"]
        got_valid = np.array([int(row[0][len(USERS) - 1 - u]) for row in rows])
        expect_valid = np.zeros(total, dtype=int)
        expect_valid[user["latency"]:] = np.concatenate([valid, np.zeros(PAD, dtype=int)])[:total - user["latency"]]
        worst = 0.0
        worst_large = 0.0
        errors = []
        if not np.array_equal(got_valid, expect_valid):
            errors.append("out_valid is not in_valid delayed by %d clocks" % user["latency"])
        for k in range(count):
            if not valid[k]:
                continue
            angle = int(rows[k + user["latency"]][1 + u], 16) % turn
            exact = np.arctan2(float(im[k]), float(re[k])) / (2 * np.pi) * turn
            if re[k] == 0 and im[k] == 0:
                continue
            diff = (angle - exact + turn / 2) % turn - turn / 2
            bound = error_bound(user, np.hypot(float(re[k]), float(im[k])))
            worst = max(worst, abs(diff) / bound)
            if abs(re[k]) + abs(im[k]) >= 2 ** (user["in_w"] - 8):
                worst_large = max(worst_large, abs(diff))
            if abs(diff) > bound and len(errors) < 5:
                errors.append(f"input {k} ({re[k]}, {im[k]}): angle {angle}, exact {exact:.2f}, bound {bound:.2f}")
        last = int(rows[count - 1 + user["latency"]][1 + u], 16)
        print(f"{user['name']}: input ({re[-1]}, {im[-1]}) gives angle {last:#x} of turn {turn:#x}")
        print(f"{user['name']}: {int(valid.sum())} angles, worst error {worst:.2f} of the bound, "
              f"{worst_large:.2f} LSB of 2^-{user['angle_w']} turn at magnitudes from 2^{user['in_w'] - 8}, "
              f"latency {user['latency']}")
        for text in errors:
            print(f"FAIL {user['name']}: {text}")
        failures += len(errors)
    print(f"cordic: {'FAIL' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# cd_check.py
# Coefficient phase error and SQNR against the model
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

import cd_model

# ----------------------------------------------------------------------------
# Limits of the specification
# ----------------------------------------------------------------------------
PHASE_LIMIT = 1.45e-4        # turns, every coefficient
VECTOR_LIMIT = 9.0e-4        # |c - exact|, one is 1.0
BANK_SQNR_LIMIT = 65.0       # dB, every bank
MULT_SQNR_LIMIT = 60.0       # dB, multiplier output at the test level


def load_banks(path, points):
    size = points // 2 + 1
    banks = []
    for line_number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 2 + 2 * size:
            raise ValueError(f"{path.name} line {line_number}: {len(fields)} fields")
        values = np.array([int(v) for v in fields[2:]], dtype=np.float64)
        coef = (values[0::2] + 1j * values[1::2]) / cd_model.COEF_SCALE
        banks.append((int(fields[0]), int(fields[1]), coef))
    return banks


def edge_of_entry(entry, points):
    """A band edge value in Fs/1024 units that gives the dumped edge entry."""
    return entry * 1024 // points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", type=int, required=True)
    parser.add_argument("--disp-max", type=int, required=True)
    parser.add_argument("--dir", required=True)
    args = parser.parse_args()
    folder = pathlib.Path(args.dir)
    points = args.points
    failures = []

    # Banks read through the multiplier with a unit input
    banks = load_banks(folder / "banks.txt", points)
    if not banks:
        failures.append("no bank was dumped")
    worst_phase = 0.0
    worst_vector = 0.0
    worst_sqnr = np.inf
    seen = set()
    exact_mismatch = 0
    for disp, entry, coef in banks:
        edge = edge_of_entry(entry, points)
        fixed_re, fixed_im = cd_model.bank_fixed(disp, points, edge)
        hardware = np.round(coef * cd_model.COEF_SCALE)
        if np.any(hardware.real != fixed_re) or np.any(hardware.imag != fixed_im):
            exact_mismatch += 1
            failures.append(f"D {disp} E {entry}: bank differs from the fixed-point model")
        exact = cd_model.bank_coefficient(disp, points, edge)
        phase = np.angle(coef * np.conj(exact)) / (2 * np.pi)
        vector = np.abs(coef - exact)
        sqnr = 10 * np.log10(np.sum(np.abs(exact) ** 2) / max(np.sum(vector**2), 1e-30))
        seen.add((disp, entry))
        worst_phase = max(worst_phase, np.max(np.abs(phase)))
        worst_vector = max(worst_vector, np.max(vector))
        worst_sqnr = min(worst_sqnr, sqnr)
        if np.max(np.abs(phase)) > PHASE_LIMIT:
            failures.append(f"D {disp}: phase error {np.max(np.abs(phase)):.3e} turns")
        if np.max(vector) > VECTOR_LIMIT:
            failures.append(f"D {disp}: coefficient error {np.max(vector):.3e}")
        if sqnr < BANK_SQNR_LIMIT:
            failures.append(f"D {disp}: bank SQNR {sqnr:.2f} dB")

    # Every listed setting, and both limits at the reset edge and over the
    # full band, must have been installed
    required = set(cd_model.test_settings(args.disp_max, 0))
    listed = [int(v) for v in (folder / "disp_list.txt").read_text().split()[1:]]
    listed = set(zip(listed[0::2], listed[1::2]))
    for disp, edge in sorted(listed | required):
        if (disp, cd_model.edge_entry(edge, points)) not in seen:
            failures.append(f"D {disp} EDGE {edge}: no bank of this setting was observed")

    # Multiplier output against the exact product
    rows = np.loadtxt(folder / "mult.txt", dtype=np.int64, ndmin=2)
    if rows.shape[0] == 0:
        failures.append("no multiplier words were dumped")
        mult_sqnr = float("nan")
    else:
        settings = {(d, e) for d, e in rows[:, :2].tolist()}
        exact = {s: cd_model.bank_coefficient(s[0], points, edge_of_entry(s[1], points))
                 for s in settings}
        fixed = {s: cd_model.bank_fixed(s[0], points, edge_of_entry(s[1], points))
                 for s in settings}
        keys = [tuple(k) for k in rows[:, :2].tolist()]
        entries = rows[:, 2]
        y = rows[:, 3] + 1j * rows[:, 4]
        out = rows[:, 5] + 1j * rows[:, 6]
        ideal = y * np.array([exact[k][m] for k, m in zip(keys, entries)])
        mult_sqnr = 10 * np.log10(np.sum(np.abs(ideal) ** 2) / np.sum(np.abs(out - ideal) ** 2))
        c_re = np.array([fixed[k][0][m] for k, m in zip(keys, entries)])
        c_im = np.array([fixed[k][1][m] for k, m in zip(keys, entries)])
        want_re, want_im = cd_model.multiply_fixed(rows[:, 3], rows[:, 4], c_re, c_im)
        wrong = np.count_nonzero((want_re != rows[:, 5]) | (want_im != rows[:, 6]))
        if wrong:
            failures.append(f"{wrong} multiplier samples differ from the fixed-point model")
        if mult_sqnr < MULT_SQNR_LIMIT:
            failures.append(f"multiplier SQNR {mult_sqnr:.2f} dB")

    print(f"cd_check N={points}: {len(banks)} banks, {len(seen)} settings, "
          f"{rows.shape[0]} multiplier samples")
    print(f"cd_check N={points}: {len(banks) - exact_mismatch} of {len(banks)} banks equal "
          f"the fixed-point model")
    print(f"cd_check N={points}: worst phase error {worst_phase:.3e} turns "
          f"({worst_phase * 360:.4f} deg), limit {PHASE_LIMIT:.2e}")
    print(f"cd_check N={points}: worst coefficient error {worst_vector:.3e}, "
          f"limit {VECTOR_LIMIT:.1e}")
    print(f"cd_check N={points}: worst bank SQNR {worst_sqnr:.2f} dB, "
          f"limit {BANK_SQNR_LIMIT:.1f}")
    print(f"cd_check N={points}: multiplier SQNR {mult_sqnr:.2f} dB, "
          f"limit {MULT_SQNR_LIMIT:.1f}")
    for failure in failures[:20]:
        print(f"FAIL: {failure}")
    if failures:
        print(f"cd_check N={points}: FAIL, {len(failures)} failures")
        sys.exit(1)
    print(f"cd_check N={points}: PASS")


if __name__ == "__main__":
    main()

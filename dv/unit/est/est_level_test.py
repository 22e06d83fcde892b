#!/usr/bin/env python3
# ============================================================================
# est_level_test.py
# Estimator sweeps of two snapshots at reduced tap levels
# ============================================================================
"""gen writes two channel snapshots, each at the nominal tap level and at lower
levels, with the model's sweep of each. check holds every sweep against the
model with the tolerances of est_test.py, and every trial cost against the
stated integer arithmetic, and prints the figures of each level."""

import argparse
import json
import os
import sys

import numpy as np

import est_model as model
import est_test as et

# Nominal tap level per component, from the estimator's capture section
NOMINAL_RMS = 1024.0

# Amplitude divisors. The first five must meet the tolerances of the unit
# test, the rest are run to find where the result leaves the target and are
# only reported.
CHECKED = (1, 2, 4, 8, 16)
PROBED = (32, 64)
LEVELS = CHECKED + PROBED


def signals(disp_max):
    """Two accuracy corners of the unit test, each at its lowest Es/N0.

    A 16QAM dispersion midway between coarse steps, whose fine pass is not
    clipped, and QPSK at the negative limit and the negative capture edge."""
    return [dict(modulation="16qam", esn0=14.0, disp=-1750, offset=1.3e9),
            dict(modulation="qpsk", esn0=10.0, disp=-disp_max, offset=-2.0e9)]


def integer_costs(re, im, khat, disps, points):
    """Trial costs in the integer arithmetic that the estimator section states.

    Bit-exact transforms and coefficients, the inverse output rounded half up
    to 12 bits and saturated, and exact sums. Given the design's k-hat, which
    is held against the model on its own, the design's costs must equal these
    exactly, so a difference from the floating-point model that they share
    comes from the stated rounding."""
    # The saturation model holds the bit-exact spectra and trial inputs
    saturation = model.Saturation(points, model.capture(re, im), khat)
    blocks = saturation.count // 2
    schedules = [model.shift_schedule(points, True)] * saturation.count
    count = blocks * points // 4
    costs = {}
    for disp in disps:
        time, _ = model.fft_model.run_fixed(saturation.trial_input(disp, khat), schedules, True)
        half = 1 << (model.OUT_SHIFT - 1)
        real = np.clip((np.real(time).astype(np.int64) + half) >> model.OUT_SHIFT, -model.OUT_LIMIT,
                       model.OUT_LIMIT)
        imag = np.clip((np.imag(time).astype(np.int64) + half) >> model.OUT_SHIFT, -model.OUT_LIMIT,
                       model.OUT_LIMIT)
        middle = slice(points // 4, 3 * points // 4)
        power = real[:, middle] ** 2 + imag[:, middle] ** 2
        power = power[:blocks] + power[blocks:]
        phases = []
        for parity in range(2):
            p = [int(v) for v in power[:, parity::2].ravel()]
            phases.append(count * sum(v * v for v in p) - sum(p) ** 2)
        costs[disp] = min(phases)
    return costs


def generate(args):
    os.makedirs(args.dir, exist_ok=True)
    estimator = model.Estimator(args.points, args.disp_max)
    cases = []
    for number, signal in enumerate(signals(args.disp_max)):
        for divisor in LEVELS:
            # One generator seed for every level, so only the scale differs
            rng = np.random.default_rng([args.seed, number])
            re, im = model.channel(rng, signal["modulation"], signal["esn0"], signal["disp"],
                                   signal["offset"], level=NOMINAL_RMS / divisor)
            et.write_case(os.path.join(args.dir, "case_%03d.hex" % len(cases)), re, im)
            result = estimator.sweep(re, im)
            cases.append(dict(signal, signal=number, divisor=divisor, model_disp=result["disp"],
                              model_khat=result["khat"],
                              model_costs={str(d): c for d, c in
                                           list(result["coarse"].items()) + list(result["fine"].items())}))
            print("signal %d level 1/%d: tap rms %.1f, capture rms %.2f codes, model result %d ps/nm, "
                  "k-hat %d" % (number, divisor, np.sqrt(np.mean(re.astype(float) ** 2)),
                                np.sqrt(np.mean(np.real(model.capture(re, im)) ** 2)) / 32,
                                result["disp"], et.signed16(result["khat"])))
    with open(os.path.join(args.dir, "cases.json"), "w") as handle:
        json.dump(dict(points=args.points, disp_max=args.disp_max, lanes=model.EST_LANES, cases=cases),
                  handle)


def discordant(design, reference):
    """Trial pairs that the design orders the other way from the model."""
    count = 0
    for i in range(len(design)):
        for j in range(i + 1, len(design)):
            if (design[i] - design[j]) * (reference[i] - reference[j]) < 0:
                count += 1
    return count


def check(args):
    with open(os.path.join(args.dir, "cases.json")) as handle:
        setup = json.load(handle)
    cases = setup["cases"]
    rows = et.read_results(os.path.join(args.dir, "results.txt"))
    sweeps = [s for s in et.split_sweeps(os.path.join(args.dir, "cost.txt"), setup["disp_max"])
              if any(f for _, f, _ in s[1])]
    checker = et.Checker()
    checker.expect(len(rows) == len(cases), "%d results for %d levels" % (len(rows), len(cases)))
    checker.expect(len(sweeps) == len(rows), "%d sweeps dumped, %d results" % (len(sweeps), len(rows)))

    # The sweep rule, result cost and sweep time, as the unit test checks them
    et.check_sweeps(checker, setup, rows, os.path.join(args.dir, "cost.txt"), False)
    for row in rows:
        checker.expect(row["cycles"] <= et.SWEEP_LIMIT and row["cycles"] == row["measured"],
                       "case %d: %d clocks, %d measured" % (row["case"], row["cycles"], row["measured"]))

    print("signal  level  result  error  model  k-hat  model k-hat  worst cost diff  integer differs  "
          "coarse pairs reversed  coarse minimum  verdict")
    failed = []
    for row, (_, trials) in zip(rows, sweeps):
        case = cases[row["case"]]
        costs = case["model_costs"]
        relative = max(abs(c - costs[str(d)]) / costs[str(d)] for d, _, c in trials if str(d) in costs)
        re, im = et.read_case(os.path.join(args.dir, "case_%03d.hex" % row["case"]))
        integer = integer_costs(re, im, row["freq"] & 0xFFFF, sorted(set(d for d, _, _ in trials)),
                            setup["points"])
        integer_differ = sum(c != integer[d] for d, _, c in trials)
        checker.expect(integer_differ == 0, "signal %d level 1/%d: %d trial costs differ from the integer "
                       "arithmetic" % (case["signal"], case["divisor"], integer_differ))
        coarse = [(d, c) for d, f, c in trials if not f]
        design = [c for _, c in coarse]
        reference = [costs[str(d)] for d, _ in coarse]
        reversed_pairs = discordant(design, reference)
        design_min = coarse[int(np.argmin(design))][0]
        model_min = coarse[int(np.argmin(reference))][0]
        khat_error = et.signed16(row["freq"] - case["model_khat"])
        problems = []
        if abs(row["disp"] - case["disp"]) > et.DISP_TOLERANCE:
            problems.append("result %d off the applied %d" % (row["disp"], case["disp"]))
        if abs(row["disp"] - case["model_disp"]) > et.MODEL_TOLERANCE:
            problems.append("result %d off the model %d" % (row["disp"], case["model_disp"]))
        if abs(khat_error) > et.KHAT_TOLERANCE:
            problems.append("k-hat %d off the model %d" % (et.signed16(row["freq"]),
                                                           et.signed16(case["model_khat"])))
        if relative > et.COST_TOLERANCE:
            problems.append("trial cost off the model by %.4f" % relative)
        verdict = ("pass" if not problems else "fail") + \
            (" (checked)" if case["divisor"] in CHECKED else " (probed)")
        print("%6d  1/%-3d  %6d  %5d  %5d  %5d  %11d  %15.4f  %7d of %3d  %14d of %d  %6d (model %d)  %s"
              % (case["signal"], case["divisor"], row["disp"], row["disp"] - case["disp"],
                 case["model_disp"], et.signed16(row["freq"]), et.signed16(case["model_khat"]),
                 relative, integer_differ, len(trials), reversed_pairs, len(coarse) * (len(coarse) - 1) // 2,
                 design_min, model_min, verdict))
        for text in problems:
            print("%s signal %d level 1/%d: %s" % ("FAIL" if case["divisor"] in CHECKED else "probe",
                                                  case["signal"], case["divisor"], text))
        if problems:
            failed.append(case["divisor"])
    floor = 1
    for divisor in LEVELS:
        if divisor in failed:
            break
        floor = divisor
    print("lowest level meeting the tolerances, every higher level passing too: 1/%d" % floor)
    if checker.failures or any(divisor in CHECKED for divisor in failed):
        print("est level: FAIL")
        return 1
    print("est level: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--dir", required=True)
    parser.add_argument("--points", type=int, default=256)
    parser.add_argument("--disp-max", type=int, default=12000)
    parser.add_argument("--seed", type=int, default=17)
    args = parser.parse_args()
    if args.command == "gen":
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# est_test.py
# Estimator test vectors and result checks
# ============================================================================
"""gen writes snapshot cases and model expectations; check compares the dumps."""

import argparse
import json
import os
import sys

import numpy as np

import est_model as model

DISP_TOLERANCE = 100          # ps/nm, accuracy target
MODEL_TOLERANCE = 40          # ps/nm, design against the model on one snapshot
KHAT_TOLERANCE = 16           # 2**-16 turn, design centroid against the model
COEF_PHASE_LIMIT = 1.5e-4     # turn
COEF_ERROR_LIMIT = 1.0e-3     # |c - H|, one is 1.0
COST_TOLERANCE = 0.02         # relative, design trial cost against the model
SWEEP_LIMIT = 333000


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def directed_cases(disp_max):
    """Accuracy corners of the unit test: zero, both limits, midway, capture edge."""
    mid = 3 * model.COARSE_STEP + model.COARSE_STEP // 2
    return [
        dict(modulation="qpsk", esn0=10.0, disp=0, offset=0.0),
        dict(modulation="16qam", esn0=14.0, disp=disp_max, offset=2.0e9),
        dict(modulation="qpsk", esn0=10.0, disp=-disp_max, offset=-2.0e9),
        dict(modulation="16qam", esn0=14.0, disp=-mid, offset=1.3e9),
        dict(modulation="qpsk", esn0=12.0, disp=mid + 2 * model.COARSE_STEP, offset=-0.7e9),
    ]


def saturation_cases():
    """Tone snapshots around the transforms' full scale, no accuracy expected.

    A tone of amplitude a on a bin leaves the forward transform at 16 a in the
    small build, so 2600 saturates it and the pair below stays under it. Two
    tones half the band apart meet in the first inverse stage, and the trial
    phases decide how their sum lines up, so the louder pair saturates the
    inverse transform in some trials and the quieter pair never can.
    """
    return [
        dict(kind="tones", tones=[(40, 2600.0)], noise=40.0, expect_forward=True),
        dict(kind="tones", tones=[(40, 1800.0), (168, 1300.0)], noise=40.0, expect_forward=False,
             expect_inverse=True),
        dict(kind="tones", tones=[(40, 900.0), (168, 650.0)], noise=40.0, expect_forward=False,
             expect_inverse=False),
    ]


def corner_cases(rng, disp_max):
    """Corners of the specification, each at the lowest Es/N0 of its modulation.

    Zero, both limits, a value midway between coarse steps each way, and an
    offset at each capture edge with a random dispersion.
    """
    step = model.COARSE_STEP
    mid = step * int(rng.integers(1, disp_max // step)) - step // 2
    return [
        dict(modulation="qpsk", esn0=10.0, disp=0, offset=float(rng.uniform(-2.0e9, 2.0e9))),
        dict(modulation="16qam", esn0=14.0, disp=0, offset=0.0),
        dict(modulation="qpsk", esn0=10.0, disp=disp_max, offset=2.0e9),
        dict(modulation="16qam", esn0=14.0, disp=disp_max, offset=-2.0e9),
        dict(modulation="16qam", esn0=14.0, disp=-disp_max, offset=2.0e9),
        dict(modulation="qpsk", esn0=10.0, disp=-disp_max, offset=-2.0e9),
        dict(modulation="qpsk", esn0=10.0, disp=mid, offset=float(rng.uniform(-2.0e9, 2.0e9))),
        dict(modulation="16qam", esn0=14.0, disp=-mid, offset=float(rng.uniform(-2.0e9, 2.0e9))),
        dict(modulation="qpsk", esn0=10.0, disp=int(rng.integers(-disp_max, disp_max + 1)),
             offset=2.0e9),
        dict(modulation="16qam", esn0=14.0, disp=int(rng.integers(-disp_max, disp_max + 1)),
             offset=-2.0e9),
    ]


def random_cases(rng, count, disp_max):
    cases = []
    for index in range(count):
        modulation = "qpsk" if index % 2 == 0 else "16qam"
        floor = 10.0 if modulation == "qpsk" else 14.0
        cases.append(dict(modulation=modulation, esn0=float(rng.uniform(floor, floor + 4.0)),
                          disp=int(rng.integers(-disp_max, disp_max + 1)),
                          offset=float(rng.uniform(-2.0e9, 2.0e9))))
    return cases


def write_case(path, re, im):
    with open(path, "w") as handle:
        for word in range(model.CAPTURE_WORDS):
            for pol in range(2):
                for s in range(model.LANES):
                    n = word * model.LANES + s
                    value = ((int(re[pol, n]) & 0xFFFF) << 16) | (int(im[pol, n]) & 0xFFFF)
                    handle.write("%08x\n" % value)


def trial_cases(args):
    """One part of a trial set, the same whatever the number of parts.

    The whole set is drawn from the seed, and every trial draws its snapshot
    from a generator of its own, seeded by the set's seed and its number.
    """
    rng = np.random.default_rng(args.seed)
    cases = corner_cases(rng, args.disp_max) if args.corners else []
    cases += random_cases(rng, args.trials - len(cases), args.disp_max)
    first = args.part * args.trials // args.parts
    last = (args.part + 1) * args.trials // args.parts
    chosen = cases[first:last]
    for offset, case in enumerate(chosen):
        case["trial"] = first + offset
        case["seed"] = args.seed
    return chosen


def generate(args):
    os.makedirs(args.dir, exist_ok=True)
    rng = np.random.default_rng(args.seed)
    if args.trials:
        cases = trial_cases(args)
    else:
        cases = directed_cases(args.disp_max)
        if args.case is not None:
            cases = [cases[args.case]]
        elif args.saturation:
            cases += saturation_cases()
    estimator = model.Estimator(args.points, args.disp_max)
    for index, case in enumerate(cases):
        source = rng
        if "trial" in case:
            source = np.random.default_rng([case["seed"], case["trial"]])
        if case.get("kind") == "tones":
            re, im = model.tone_snapshot(source, case["tones"], case["noise"], args.points)
        else:
            re, im = model.channel(source, case["modulation"], case["esn0"], case["disp"],
                                   case["offset"])
        write_case(os.path.join(args.dir, "case_%03d.hex" % index), re, im)
        if args.with_model and "disp" in case:
            result = estimator.sweep(re, im)
            case["model_disp"] = result["disp"]
            case["model_khat"] = result["khat"]
            case["model_costs"] = {str(d): c for d, c in
                                   list(result["coarse"].items()) + list(result["fine"].items())}
        elif args.with_model:
            samples = model.capture(re, im)
            case["model_khat"] = estimator.khat(estimator.spectra(samples))
    with open(os.path.join(args.dir, "cases.json"), "w") as handle:
        json.dump(dict(points=args.points, disp_max=args.disp_max, lanes=args.lanes, cases=cases),
                  handle)
    print("est vectors: %d cases in %s" % (len(cases), args.dir))


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
class Checker:
    def __init__(self):
        self.failures = 0

    def expect(self, condition, message):
        if not condition:
            print("FAIL " + message)
            self.failures += 1


def read_results(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == "result":
                (channel, case, disp, cost, freq, cycles, measured, fft_ovf,
                 ifft_ovf) = map(int, fields[1:])
                rows.append(dict(channel=channel, case=case, disp=disp, cost=cost, freq=freq,
                                 cycles=cycles, measured=measured, fft_ovf=fft_ovf,
                                 ifft_ovf=ifft_ovf))
    return rows


def signed16(value):
    value &= 0xFFFF
    return value - 65536 if value >= 32768 else value


def check_results(checker, setup, rows, expected_count, compare_model):
    cases = setup["cases"]
    checker.expect(len(rows) == expected_count,
                   "%d results, expected %d" % (len(rows), expected_count))
    errors = []
    for row in rows:
        case = cases[row["case"]]
        checker.expect(row["cycles"] <= SWEEP_LIMIT, "case %d: %d clocks" % (row["case"], row["cycles"]))
        checker.expect(row["cycles"] == row["measured"], "case %d: cycle count" % row["case"])
        if "disp" not in case:
            continue
        error = row["disp"] - case["disp"]
        errors.append((error, case))
        if abs(error) > DISP_TOLERANCE:
            name = "case %d" % row["case"]
            if "trial" in case:
                name = "trial %d of seed %d" % (case["trial"], case["seed"])
            print("MISS %s: %s %.1f dB, D %d, offset %.3f GHz, estimate %d (error %d)" %
                  (name, case["modulation"], case["esn0"], case["disp"],
                   case["offset"] / 1e9, row["disp"], error))
        if compare_model:
            checker.expect(abs(row["disp"] - case["model_disp"]) <= MODEL_TOLERANCE,
                           "case %d: design %d, model %d" % (row["case"], row["disp"], case["model_disp"]))
            khat_error = signed16(row["freq"] - case["model_khat"])
            checker.expect(abs(khat_error) <= KHAT_TOLERANCE,
                           "case %d: k-hat %d, model %d" % (row["case"], signed16(row["freq"]),
                                                            signed16(case["model_khat"])))
    return errors


def check_coefficients(checker, setup, path):
    points = setup["points"]
    bins = model.lane_bins(points, setup.get("lanes", model.EST_LANES))
    table = model.sincos_table()
    data = np.loadtxt(path, dtype=np.int64, ndmin=2)
    checker.expect(len(data) > 0, "no coefficients dumped")
    if len(data) == 0:
        return
    disp, khat, clock, lane = data[:, 1], data[:, 2], data[:, 3], data[:, 4]
    coef = (data[:, 5] + 1j * data[:, 6]) / 16384.0
    k = bins[clock, lane]
    u = (k * (65536 // points) - khat) & 0xFFFF
    u = np.where(u >= 32768, u - 65536, u)
    phase = model.K1024 * disp * (u.astype(float) * 1024 / 65536) ** 2
    ideal = np.exp(-2j * np.pi * phase)
    error = np.abs(coef - ideal)
    phase_error = np.abs(np.angle(coef * np.conj(ideal))) / (2 * np.pi)
    exact = np.array([model.fixed_coefficient(int(d), np.array([uu]), table)[0]
                      for d, uu in zip(disp[::97], u[::97])])
    mismatch = np.count_nonzero(exact != data[::97, 5] + 1j * data[::97, 6])
    print("coefficients: %d checked, max |c - H| %.3e, max phase error %.3e turn, "
          "%d of %d sampled differ from the fixed-point formula" %
          (len(data), error.max(), phase_error.max(), mismatch, len(exact)))
    checker.expect(error.max() <= COEF_ERROR_LIMIT, "coefficient error %.3e" % error.max())
    checker.expect(phase_error.max() <= COEF_PHASE_LIMIT, "coefficient phase %.3e" % phase_error.max())
    checker.expect(mismatch == 0, "coefficients differ from the fixed-point formula")


def read_events(directory):
    """Grants and resets of granted channels, as (cost lines before it, kind, channel)."""
    path = os.path.join(directory, "events.txt")
    events = []
    if os.path.exists(path):
        with open(path) as handle:
            for order, line in enumerate(handle):
                kind, channel, lines = line.split()
                events.append((int(lines), order, kind, int(channel)))
    return [(lines, kind, channel) for lines, _, kind, channel in sorted(events)]


def split_sweeps(path, disp_max, events=()):
    """Trial sequences per channel in the order they ended, cut where a coarse pass starts.

    Where the testbench lists its grants and aborts, a grant also ends the
    channel's last sweep, and an abort drops the sweep under way and every
    trial of its channel up to the next grant.
    """
    sweeps = []
    current = {}
    last_line = {}
    pending = list(events)
    dropped = set()

    def close(channel):
        if channel in current:
            sweeps.append((last_line[channel], channel, current.pop(channel)))

    with open(path) as handle:
        for number, line in enumerate(handle):
            while pending and pending[0][0] <= number:
                _, kind, channel = pending.pop(0)
                if kind == "grant":
                    close(channel)
                    dropped.discard(channel)
                else:
                    current.pop(channel, None)
                    dropped.add(channel)
            channel, disp, fine, cost = map(int, line.split())
            if channel in dropped:
                continue
            if not fine and disp == -disp_max:
                close(channel)
                current[channel] = []
            current.setdefault(channel, []).append((disp, fine, cost))
            last_line[channel] = number
    for _, kind, channel in pending:
        if kind == "abort":
            current.pop(channel, None)
    for channel in list(current):
        close(channel)
    return [(channel, trials) for _, channel, trials in sorted(sweeps)]


def check_sweeps(checker, setup, rows, path, compare_model):
    disp_max = setup["disp_max"]
    coarse_expected = list(range(-disp_max, disp_max + 1, model.COARSE_STEP))
    events = read_events(os.path.dirname(path))
    complete = [s for s in split_sweeps(path, disp_max, events) if any(f for _, f, _ in s[1])]
    checker.expect(len(complete) == len(rows),
                   "%d complete sweeps dumped, %d results" % (len(complete), len(rows)))
    worst = 0.0
    for (channel, trials), row in zip(complete, rows):
        coarse = [(d, c) for d, f, c in trials if not f]
        fine = [(d, c) for d, f, c in trials if f]
        checker.expect([d for d, _ in coarse] == coarse_expected, "coarse trial sequence")
        centre = coarse[int(np.argmin([c for _, c in coarse]))][0]
        low = max(centre - model.FINE_SPAN, -disp_max)
        high = min(centre + model.FINE_SPAN, disp_max)
        checker.expect([d for d, _ in fine] == list(range(low, high + 1, model.FINE_STEP)),
                       "fine trial sequence around %d" % centre)
        best_index = int(np.argmin([c for _, c in fine]))
        best = fine[best_index][0]
        checker.expect(best == row["disp"], "result %d, fine minimum %d" % (row["disp"], best))
        reported = min(fine[best_index][1] >> 24, 0xFFFFFFFF)
        checker.expect(reported == row["cost"], "result cost %d, expected %d" % (row["cost"], reported))
        if compare_model and "model_costs" in setup["cases"][row["case"]]:
            costs = setup["cases"][row["case"]]["model_costs"]
            for d, c in coarse + fine:
                if str(d) in costs:
                    worst = max(worst, abs(c - costs[str(d)]) / costs[str(d)])
    if compare_model:
        print("trial costs: largest relative difference from the model %.4f" % worst)
        checker.expect(worst <= COST_TOLERANCE, "trial cost off the model by %.4f" % worst)


def read_case(path):
    """Tap samples of a case file, as the testbench plays them."""
    with open(path) as handle:
        words = np.array([int(line, 16) for line in handle if line.strip()], dtype=np.int64)
    words = words.reshape(model.CAPTURE_WORDS, 2, model.LANES)
    re = (words >> 16) & 0xFFFF
    im = words & 0xFFFF
    re = np.where(re >= 32768, re - 65536, re).transpose(1, 0, 2).reshape(2, -1)
    im = np.where(im >= 32768, im - 65536, im).transpose(1, 0, 2).reshape(2, -1)
    return re, im


def check_saturation(checker, setup, rows, directory):
    """Saturated block counts of every sweep against the model's bounds.

    The forward count is exact. The inverse count must lie between the blocks
    that must and the blocks that may saturate in the trials that the sweep
    ran, which check_sweeps has already held against the sweep rule.
    """
    points = setup["points"]
    disp_max = setup["disp_max"]
    complete = [s for s in split_sweeps(os.path.join(directory, "cost.txt"), disp_max,
                                        read_events(directory))
                if any(f for _, f, _ in s[1])]
    if len(complete) != len(rows):
        checker.expect(False, "saturation: %d sweeps dumped, %d results" % (len(complete), len(rows)))
        return
    models = {}
    for (channel, trials), row in zip(complete, rows):
        index = row["case"]
        case = setup["cases"][index]
        if index not in models:
            re, im = read_case(os.path.join(directory, "case_%03d.hex" % index))
            models[index] = model.Saturation(points, model.capture(re, im), case["model_khat"])
        saturation = models[index]
        must = 0
        may = 0
        coarse_must = 0
        for disp, fine, _ in trials:
            trial_must, trial_may = saturation.trial(disp)
            must += trial_must
            may += trial_may
            if not fine:
                coarse_must += trial_must
        print("saturation: case %d channel %d forward %d (model %d), inverse %d (model %d to %d)" %
              (index, channel, row["fft_ovf"], saturation.forward, row["ifft_ovf"], must, may))
        checker.expect(row["fft_ovf"] == saturation.forward,
                       "case %d: %d forward blocks saturated, model %d" %
                       (index, row["fft_ovf"], saturation.forward))
        checker.expect(must <= row["ifft_ovf"] <= may,
                       "case %d: %d inverse blocks saturated, model %d to %d" %
                       (index, row["ifft_ovf"], must, may))
        # Cases built to saturate, or not, must be decided by the model alone
        if "expect_forward" in case:
            checker.expect((saturation.forward > 0) == case["expect_forward"],
                           "case %d: model forward saturation is not the case's" % index)
        if "expect_inverse" in case:
            decided = coarse_must > 0 if case["expect_inverse"] else saturation.inverse_clear
            checker.expect(decided, "case %d: model does not decide the inverse saturation" % index)


def check_trial_set(checker, setup, cases, total):
    """The trial set against the specification's conditions and corners."""
    disp_max = setup["disp_max"]
    floors = {"qpsk": 10.0, "16qam": 14.0}
    trials = sorted(case["trial"] for case in cases if "trial" in case)
    checker.expect(trials == list(range(total)), "trials %d, expected 0 to %d once each" %
                   (len(trials), total - 1))
    for case in cases:
        checker.expect(case["esn0"] >= floors[case["modulation"]],
                       "trial %d: %s at %.1f dB" % (case["trial"], case["modulation"], case["esn0"]))
        checker.expect(abs(case["offset"]) <= 2.0e9 and abs(case["disp"]) <= disp_max,
                       "trial %d: outside the range" % case["trial"])
    disps = set(case["disp"] for case in cases)
    offsets = set(case["offset"] for case in cases)
    midway = [d for d in disps if d % model.COARSE_STEP == model.COARSE_STEP // 2]
    checker.expect({0, disp_max, -disp_max} <= disps, "zero or a limit missing from the trials")
    checker.expect(any(d > 0 for d in midway) and any(d < 0 for d in midway),
                   "no value midway between coarse steps of each sign")
    checker.expect({2.0e9, -2.0e9} <= offsets, "no trial at each capture edge")
    checker.expect(len(set(case["modulation"] for case in cases)) == 2, "one modulation only")


def is_corner(case, disp_max):
    return (abs(case["disp"]) in (0, disp_max) or abs(case["offset"]) == 2.0e9
            or case["disp"] % model.COARSE_STEP == model.COARSE_STEP // 2)


def check(args):
    checker = Checker()
    errors = []
    all_cases = []
    for directory in args.dir:
        with open(os.path.join(directory, "cases.json")) as handle:
            setup = json.load(handle)
        rows = read_results(os.path.join(directory, "results.txt"))
        expected = args.expect if args.expect else len(setup["cases"])
        errors += check_results(checker, setup, rows, expected, args.with_model)
        all_cases += setup["cases"]
        cycles = sorted(set(r["cycles"] for r in rows))
        lanes = setup.get("lanes", model.EST_LANES)
        print("sweep clocks from grant to done: %s (passes alone %d at %d lanes, limit %d)" %
              (cycles, model.sweep_clocks_passes(setup["points"], setup["disp_max"], lanes), lanes,
               SWEEP_LIMIT))
        if args.coefficients:
            check_coefficients(checker, setup, os.path.join(directory, "coef.txt"))
        check_sweeps(checker, setup, rows, os.path.join(directory, "cost.txt"), args.with_model)
        if args.with_model:
            check_saturation(checker, setup, rows, directory)
    total = len(errors)
    hits = sum(abs(error) <= DISP_TOLERANCE for error, _ in errors)
    print("accuracy: %d of %d within +-%d ps/nm" % (hits, total, DISP_TOLERANCE))
    if errors:
        corners = [abs(error) for error, case in errors if is_corner(case, setup["disp_max"])]
        print("largest error %d ps/nm, mean error %.1f ps/nm, largest at a corner %s" %
              (max(abs(error) for error, _ in errors), np.mean([error for error, _ in errors]),
               "%d ps/nm of %d" % (max(corners), len(corners)) if corners else "none run"))
    if args.trial_set:
        check_trial_set(checker, setup, all_cases, args.trial_set)
        checker.expect(total == args.trial_set, "%d trial results, expected %d" %
                       (total, args.trial_set))
    if args.min_hit_rate is not None:
        needed = int(np.ceil(args.min_hit_rate * total - 1e-9))
        checker.expect(total > 0 and hits >= needed,
                       "%d of %d hits, at least %d needed" % (hits, total, needed))
    else:
        checker.expect(hits == total, "directed accuracy cases missed")
    if checker.failures:
        print("est check: FAIL (%d)" % checker.failures)
        return 1
    print("est check: PASS")
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["gen", "check"])
    parser.add_argument("--dir", required=True, action="append")
    parser.add_argument("--points", type=int, default=256)
    parser.add_argument("--disp-max", type=int, default=12000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trials", type=int, default=0)
    parser.add_argument("--part", type=int, default=0)
    parser.add_argument("--parts", type=int, default=1)
    parser.add_argument("--case", type=int, default=None)
    parser.add_argument("--lanes", type=int, default=model.EST_LANES)
    parser.add_argument("--trial-set", type=int, default=0)
    parser.add_argument("--with-model", action="store_true")
    parser.add_argument("--coefficients", action="store_true")
    parser.add_argument("--saturation", action="store_true")
    parser.add_argument("--corners", action="store_true")
    parser.add_argument("--expect", type=int, default=0)
    parser.add_argument("--min-hit-rate", type=float, default=None)
    args = parser.parse_args()
    if args.command == "gen":
        args.dir = args.dir[0]
        generate(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# sweep_check.py
# Estimator model run on a captured snapshot
# ============================================================================
"""Compare one sweep result read over APB with the estimator model.

The snapshot file holds the 64 tap words that the capture took, one line per
word, each the 128 samples of the word as X real, X imaginary, Y real and Y
imaginary in turn. Only the low 16 bits of each value are used, as a signed
number, because the simulator may print a packed signed field with its upper
bits filled.
"""

import argparse
import os
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "unit", "est"))
import est_model as model  # noqa: E402

# Tolerances of the estimator's own unit test, and the accuracy target
DISP_TOLERANCE = 100
MODEL_TOLERANCE = 40
KHAT_TOLERANCE = 16
COST_TOLERANCE = 0.02


def read_snapshot(path):
    rows = []
    with open(path) as f:
        for line in f:
            values = [int(v) for v in line.split()]
            if len(values) != 4 * model.LANES:
                raise ValueError("snapshot line with %d values" % len(values))
            word = np.array(values, dtype=np.int64) & 0xFFFF
            word = np.where(word >= 0x8000, word - 0x10000, word)
            rows.append(word.reshape(model.LANES, 4))
    if len(rows) != model.CAPTURE_WORDS:
        raise ValueError("snapshot has %d words, not %d" % (len(rows), model.CAPTURE_WORDS))
    words = np.concatenate(rows, axis=0)
    re = np.stack([words[:, 0], words[:, 2]])
    im = np.stack([words[:, 1], words[:, 3]])
    return re, im


def signed16(value):
    value &= 0xFFFF
    return value - 65536 if value >= 32768 else value


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("snapshot")
    parser.add_argument("--points", type=int, required=True)
    parser.add_argument("--disp-max", type=int, required=True)
    parser.add_argument("--applied", type=int, required=True)
    parser.add_argument("--disp", type=int, required=True)
    parser.add_argument("--freq", type=int, required=True)
    parser.add_argument("--cost", type=int, required=True)
    args = parser.parse_args()

    re, im = read_snapshot(args.snapshot)
    estimator = model.Estimator(args.points, args.disp_max)
    result = estimator.sweep(re, im)
    khat = signed16(result["khat"])

    # Cost of the design's own result on the model's spectra and offset
    spectra = estimator.spectra(model.capture(re, im))
    model_cost = estimator.cost(spectra, args.disp, result["khat"]) / 2 ** 24
    cost_error = abs(args.cost - model_cost) / max(model_cost, 1.0)

    failures = []
    if abs(args.disp - args.applied) > DISP_TOLERANCE:
        failures.append("result %d ps/nm is more than %d from the applied %d" %
                        (args.disp, DISP_TOLERANCE, args.applied))
    if abs(args.disp - result["disp"]) > MODEL_TOLERANCE:
        failures.append("result %d ps/nm is more than %d from the model's %d" %
                        (args.disp, MODEL_TOLERANCE, result["disp"]))
    if abs(args.freq - khat) > KHAT_TOLERANCE:
        failures.append("offset estimate %d is more than %d from the model's %d" %
                        (args.freq, KHAT_TOLERANCE, khat))
    if cost_error > COST_TOLERANCE:
        failures.append("cost %d differs from the model's %.1f by %.2f %%" %
                        (args.cost, model_cost, 100 * cost_error))

    print("sweep_check: applied %d, design %d, model %d ps/nm; offset design %d, model %d; "
          "cost design %d, model %.1f" % (args.applied, args.disp, result["disp"], args.freq, khat,
                                          args.cost, model_cost))
    for failure in failures:
        print("sweep_check: FAIL " + failure)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

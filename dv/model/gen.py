#!/usr/bin/env python3
# ============================================================================
# gen.py
# Scenario vectors and model results from a definition
# ============================================================================

import argparse
import json
import multiprocessing
import os
import sys
import time

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel as ch  # noqa: E402
import receiver as rx  # noqa: E402
import scenario as scn  # noqa: E402
import score  # noqa: E402


def xy_phase_at_dd(res, chan, span_words=256):
    """Phase of the Y equalizer output less that of X, against the transmitted symbols, over
    the span_words words before decision-directed updates start, in degrees folded into the
    quarter turn of the constellation (-45 to 45). Returns (degrees, first DD word)."""
    dd = np.nonzero(res["mode_trace"] == rx.EQ_DD)[0]
    if dd.size == 0:
        raise RuntimeError("the model never reaches decision-directed mode")
    start = int(dd[0]) * rx.UPDATE_WORDS
    first = start - span_words
    if first < 0:
        raise RuntimeError("decision-directed mode starts before word %d" % span_words)
    y = res["y"][:, ch.SYMS * first:ch.SYMS * start]
    gains = []
    for pol in range(2):
        q, delay, _, _ = score.align_polarization(y[pol], ch.SYMS * first, chan["tx"], chan["tx_k0"])
        lo = ch.SYMS * first - delay - chan["tx_k0"]
        t = chan["tx"][q, lo:lo + y.shape[1]]
        gains.append(np.sum((y[pol] * np.conj(t)).reshape(-1, ch.SYMS), axis=1))
    degrees = float(np.degrees(np.angle(np.sum(gains[1] * np.conj(gains[0])))))
    return (degrees + 45.0) % 90.0 - 45.0, start


def build(definition, folder, write_vectors=True):
    start = time.time()
    p = scn.resolve(definition)
    rng = np.random.default_rng(int(p["seed"]) + 0x5EED)
    clocks = p["clocks"]
    skew = [int(s) for s in p["lane_skew"]]

    # Channel and ADC
    if p["pattern"]:
        codes, marks = ch.pattern_codes(clocks)
        codes = ch.rotate_pattern(codes, p["pattern_steps"])
        wave = ch.pattern_wave(codes)
        chan = {"tx": np.zeros((2, 1), dtype=complex), "tx_k0": 0,
                "tx_mod": np.zeros(1, dtype=np.int8), "signal_power": 0.0}
        if any(skew):
            raise ValueError("the pattern scenario has no lane skew")
    else:
        chan = ch.generate(p, rng)
        wave = chan["wave"]
        marks = None
    codes = ch.adc_words_fixed(wave, p["phi_init_q30"], skew, clocks)
    if p["pattern"]:
        expect, _ = ch.pattern_codes(clocks)
        expect = ch.rotate_pattern(expect, p["pattern_steps"])
        if not np.array_equal(codes, expect):
            raise RuntimeError("pattern waveform does not reproduce its codes")

    # Receiver
    s = rx.decode_registers(p["regs"])
    if p["adc_source"]:
        adc = ch.AdcModel(wave, p["phi_init_q30"], skew)
        res = rx.run(s, p["fft_points"], clocks, adc_model=adc,
                     mod_change_clock=p["mod_change_clock"], mod_after=p["mod_after"])
    else:
        res = rx.run(s, p["fft_points"], clocks, adc_words=codes,
                     mod_change_clock=p["mod_change_clock"], mod_after=p["mod_after"])

    results = {"name": p["name"], "slips": int(res["slips"]), "windows": []}
    slip_words = np.array(res["slip_symbols"], dtype=np.int64) // ch.SYMS
    window_slips = [int(np.count_nonzero((slip_words >= first) & (slip_words <= last)))
                    for first, last in p["score_windows"]]
    if p["pattern"]:
        bad = score.check_pattern(res["z"], None, clocks, marks)
        results["pattern_mismatches"] = bad
        if bad:
            raise RuntimeError("the model loses the pattern in %d half words" % bad)
    else:
        snrs = score.windows_snr(res["z"], p["score_windows"], chan["tx"], chan["tx_k0"])
        for (first, last), (snr, detail), slips in zip(p["score_windows"], snrs, window_slips):
            results["windows"].append({"first": first, "last": last, "snr_db": float(snr),
                                       "slips": slips, "align": detail})

    if p["xy_phase_dd"]:
        degrees, dd_word = xy_phase_at_dd(res, chan)
        results["xy_phase_dd_deg"] = degrees
        results["dd_word"] = dd_word
        target = float(p["xy_phase_dd"]["deg"])
        if abs((degrees - target + 45.0) % 90.0 - 45.0) > float(p["xy_phase_dd"]["limit_deg"]):
            raise RuntimeError("X/Y phase %.1f degrees at DD start (word %d), stated %.1f within %.1f"
                               % (degrees, dd_word, target, float(p["xy_phase_dd"]["limit_deg"])))

    if p["drift"]:
        figures, failures = scn.check_drift(p, res["synth"], res["tau"])
        results["drift"] = figures
        if failures:
            raise RuntimeError("the model misses its own timing loop limits: " + ", ".join(failures))

    if write_vectors:
        os.makedirs(folder, exist_ok=True)
        with open(os.path.join(folder, "config.txt"), "w") as f:
            f.write("\n".join(scn.config_lines(p, wave.shape[0], window_slips, res["slips"])) + "\n")
        scn.write_adc_hex(os.path.join(folder, "adc.hex"), codes)
        scn.write_wave_hex(os.path.join(folder, "wave.hex"), wave)
        if marks is not None:
            with open(os.path.join(folder, "pattern.hex"), "w") as f:
                f.write("".join("%02x\n" % m for m in marks))
        np.savez_compressed(os.path.join(folder, "tx.npz"), tx=chan["tx"], tx_k0=chan["tx_k0"],
                            tx_mod=chan["tx_mod"])
        np.savez_compressed(os.path.join(folder, "model.npz"), z=res["z"], tau=res["tau"],
                            mu=res["mu"], synth=res["synth"], foe_step=res["foe_step"],
                            slip_symbols=np.array(res["slip_symbols"], dtype=np.int64))
        re, im = rx.soft_symbols(res["z"], s["fec_scale"])
        scn.write_soft(os.path.join(folder, "model_soft.txt"), re, im)
        rows = ["windows %d" % len(results["windows"])]
        for k, w in enumerate(results["windows"]):
            rows += ["snr_mdb_%d %d" % (k, int(round(w["snr_db"] * 1000))), "slips_%d %d" % (k, w["slips"])]
        rows.append("slips %d" % results["slips"])
        theory = p["esn0_db"] if p["esn0_db"] is not None else 0.0
        rows.append("snr_theory_mdb %d" % int(round(theory * 1000)))
        with open(os.path.join(folder, "model.txt"), "w") as f:
            f.write("\n".join(rows) + "\n")
        resolved = {k: v for k, v in p.items() if k not in ("jones", "regs")}
        resolved["registers_written"] = {k: "0x%08X" % (v & 0xFFFFFFFF) for k, v in p["regs"].items()}
        with open(os.path.join(folder, "scenario.json"), "w") as f:
            json.dump(resolved, f, indent=2, default=float)
    results["seconds"] = time.time() - start
    results["esn0_db"] = p["esn0_db"]
    return results, res


def describe(results):
    parts = ["%-16s" % results["name"]]
    for w in results["windows"]:
        parts.append("words %d-%d %.2f dB, %d slips" % (w["first"], w["last"], w["snr_db"], w["slips"]))
    if "xy_phase_dd_deg" in results:
        parts.append("X/Y phase %.1f deg at DD start (word %d)"
                     % (results["xy_phase_dd_deg"], results["dd_word"]))
    if "drift" in results:
        d = results["drift"]
        parts.append("word 0x%04X to 0x%04X, settled within %d (means %.0f), tau within %.0f (mean %.0f)"
                     % (d["lowest"], d["highest"], d["word_worst"], d["mean_worst"], d["tau_worst"],
                        d["tau_mean"]))
    if "pattern_mismatches" in results:
        parts.append("pattern mismatches %d" % results["pattern_mismatches"])
    parts.append("slips in run %d" % results["slips"])
    parts.append("(%.0f s)" % results["seconds"])
    return "  ".join(parts)


def job(args):
    path, outroot = args
    definition = scn.load(path)
    folder = os.path.join(outroot, definition["name"])
    try:
        results, _ = build(definition, folder)
    except Exception as exc:  # one broken scenario must not hide the others
        return {"name": definition["name"], "error": "%s: %s" % (type(exc).__name__, exc)}
    return results


def main():
    ap = argparse.ArgumentParser(description="Write scenario vectors and model results")
    ap.add_argument("cases", nargs="+", help="scenario definitions (.json)")
    ap.add_argument("--out", required=True, help="output folder; one subfolder per scenario")
    ap.add_argument("--jobs", type=int, default=2)
    args = ap.parse_args()
    work = [(path, args.out) for path in args.cases]
    if args.jobs > 1 and len(work) > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(job, work)
    else:
        results = [job(w) for w in work]
    failed = 0
    for r in results:
        if "error" in r:
            failed += 1
            print("%-16s  FAIL  %s" % (r["name"], r["error"]))
        else:
            print(describe(r))
    with open(os.path.join(args.out, "model_summary.json"), "w") as f:
        json.dump(results, f, indent=2)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

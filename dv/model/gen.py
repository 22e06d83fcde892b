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
import dbp  # noqa: E402
import fiber  # noqa: E402
import pilot  # noqa: E402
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


def build(definition, folder, write_vectors=True, record=None):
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

    # Receiver, and the one of compensation alone for a plain channel
    s = scn.model_settings(p, rx.decode_registers(p["regs"]))
    step = {} if record is None else record

    def receive(nonlinear, settings=None):
        settings = settings or s
        if p["adc_source"]:
            adc = ch.AdcModel(wave, p["phi_init_q30"], skew)
            return rx.run(settings, p["fft_points"], clocks, adc_model=adc,
                          mod_change_clock=p["mod_change_clock"], mod_after=p["mod_after"], nonlinear=nonlinear)
        return rx.run(settings, p["fft_points"], clocks, adc_words=codes, mod_change_clock=p["mod_change_clock"],
                      mod_after=p["mod_after"], nonlinear=nonlinear)

    res = receive(nonlinear_step(p, step) if p["dbp_used"] else None)
    plain = receive(None) if p["dbp_plain_channel"] >= 0 else None

    results = {"name": p["name"], "slips": int(res["slips"]), "windows": []}
    window_slips = slips_in_windows(res, p["score_windows"])
    if plain is not None:
        # Zero only where both receivers count zero, as every channel is held to it
        plain_slips = slips_in_windows(plain, p["score_windows"])
        window_slips = [0 if a == 0 and b == 0 else max(a, b) for a, b in zip(window_slips, plain_slips)]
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
        if plain is not None:
            snrs = score.windows_snr(plain["z"], p["score_windows"], chan["tx"], chan["tx_k0"])
            for w, (snr, _) in zip(results["windows"], snrs):
                w["plain_snr_db"] = float(snr)
                w["gain_db"] = w["snr_db"] - float(snr)
    if p.get("pilot_schedule") and not p["pattern"]:
        results["pilot"] = pilot_results(p, res, chan)
    if p.get("pilot_foe_check"):
        # The model's own frequency step must keep the specified residual in every window
        foe_steps = np.asarray(res["foe_step"]) / (2 * np.pi) * 2 ** 16
        expected = scn.foe_step_expected(p)
        limit = scn.foe_step_limit(p)
        worst = max(float(np.max(np.abs(foe_steps[first:last + 1] - expected)))
                    for first, last in p["score_windows"])
        results["foe_step_error"] = worst
        if worst > limit:
            raise RuntimeError("the model's frequency step is %.1f from %d in the windows, limit %d"
                               % (worst, expected, limit))
    if p.get("blind_reference"):
        # The same receiver without the pilot unit must slip where the scenario is scored,
        # or the scenario shows nothing of pilot mode
        blind = receive(None, dict(s, pilot_schedule=None))
        results["blind_slips"] = slips_in_windows(blind, p["score_windows"])
        if sum(results["blind_slips"]) == 0:
            raise RuntimeError("the receiver without pilots counts no slip in the scoring windows")
    if p["link"]:
        results["link"] = chan["link"]
    if step:
        results["q_peak"] = step["q_peak"]
        if step["q_peak"] >= 1.0:
            raise RuntimeError("the filtered intensity reaches the unit's saturation")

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
        extra = {}
        if plain is not None:
            extra = {"z_plain": plain["z"], "slip_symbols_plain": np.array(plain["slip_symbols"], dtype=np.int64)}
        if res.get("pilot") is not None:
            extra["pilot_locked"] = np.asarray(res["pilot"].locked, dtype=bool)
        np.savez_compressed(os.path.join(folder, "model.npz"), z=res["z"], tau=res["tau"],
                            mu=res["mu"], synth=res["synth"], foe_step=res["foe_step"],
                            slip_symbols=np.array(res["slip_symbols"], dtype=np.int64), **extra)
        re, im = rx.soft_symbols(res["z"], s["fec_scale"])
        scn.write_soft(os.path.join(folder, "model_soft.txt"), re, im)
        if plain is not None:
            re, im = rx.soft_symbols(plain["z"], s["fec_scale"])
            scn.write_soft(os.path.join(folder, "model_soft_plain.txt"), re, im)
        rows = ["windows %d" % len(results["windows"])]
        for k, w in enumerate(results["windows"]):
            rows += ["snr_mdb_%d %d" % (k, int(round(w["snr_db"] * 1000))), "slips_%d %d" % (k, w["slips"])]
        rows.append("slips %d" % results["slips"])
        theory = p["esn0_db"] if p["esn0_db"] is not None else 0.0
        if p["link"] and p["esn0_db"] is None:
            theory = chan["link"]["ase_snr_db"]
        rows.append("snr_theory_mdb %d" % int(round(theory * 1000)))
        rows += dbp_result_rows(p, results)
        rows += pilot_result_rows(results)
        rows += ["blind_slips_%d %d" % (k, n) for k, n in enumerate(results.get("blind_slips", []))]
        with open(os.path.join(folder, "model.txt"), "w") as f:
            f.write("\n".join(rows) + "\n")
        resolved = {k: v for k, v in p.items() if k not in ("jones", "regs")}
        resolved["registers_written"] = {k: "0x%08X" % (v & 0xFFFFFFFF) for k, v in p["regs"].items()}
        with open(os.path.join(folder, "scenario.json"), "w") as f:
            json.dump(resolved, f, indent=2, default=float)
    results["seconds"] = time.time() - start
    results["esn0_db"] = p["esn0_db"]
    return results, res


def slips_in_windows(res, windows):
    slip_words = np.array(res["slip_symbols"], dtype=np.int64) // ch.SYMS
    return [int(np.count_nonzero((slip_words >= first) & (slip_words <= last))) for first, last in windows]


def pilot_results(p, res, chan):
    """The pilot unit's lock of each output polarization against the transmitter: the
    position, shift and sequence that the output's alignment in the last window implies,
    and the locked words whose quadrant is not the transmitted one."""
    unit = res["pilot"]
    first, last = p["score_windows"][-1]
    _, starts, sequences = p["pilot_segments"][-1]
    period = p["pilot_period"]
    receiver_sequences = list(p["pilot_schedule"][-1][1]["sequences"])
    rows = []
    for pol in range(2):
        status = unit.status(pol)
        lock = unit.first_lock_word(pol)
        tx_pol, delay, _ = score.word_quadrants(res["z"][pol], first, last, chan["tx"], chan["tx_k0"])
        position, shift = pilot.expected_lock(starts[tx_pol], delay, period)
        sequence = receiver_sequences.index(sequences[tx_pol]) if sequences[tx_pol] in receiver_sequences else -1
        row = {"state": status["state"], "lock_word": lock, "losses": status["losses"],
               "expect": [position, shift, sequence], "turned_words": -1, "match": 0}
        if "position" in status:
            row["found"] = [status["position"], status["shift"], status["sequence"]]
            row["exchanged"] = status["exchanged"]
            row["match"] = int(row["found"] == row["expect"] and status["state"] == "LOCKED")
        if lock >= 0 and lock <= last:
            _, _, quadrants = score.word_quadrants(res["z"][pol], lock, last, chan["tx"], chan["tx_k0"])
            locked = unit.locked[pol, lock:last + 1]
            row["turned_words"] = int(np.count_nonzero(quadrants[locked] != 0))
        rows.append(row)
    return rows


def pilot_result_rows(results):
    rows = []
    for pol, r in enumerate(results.get("pilot", [])):
        found = r.get("found", [-1, -1, -1])
        rows += ["pilot_lock_word_%d %d" % (pol, r["lock_word"]),
                 "pilot_position_%d %d" % (pol, found[0]),
                 "pilot_shift_%d %d" % (pol, found[1]),
                 "pilot_sequence_%d %d" % (pol, found[2]),
                 "pilot_exchanged_%d %d" % (pol, r.get("exchanged", -1)),
                 "pilot_losses_%d %d" % (pol, r["losses"]),
                 "pilot_turned_words_%d %d" % (pol, r["turned_words"]),
                 "pilot_match_%d %d" % (pol, r["match"])]
    return rows


def nonlinear_step(p, record):
    """The backpropagation unit of the model, with the scenario's settings per word."""
    en, xi, taps = dbp.schedule(p["regs"], p["clocks"], p["dbp_on_clock"], p["dbp_scale_clock"])

    def step(x, y):
        ox, oy, peak = dbp.apply(x, y, en, xi, taps)
        record["q_peak"] = peak
        record["mean_intensity"] = float(np.mean(np.abs(x) ** 2 + np.abs(y) ** 2))
        return ox, oy
    return step


def dbp_result_rows(p, results):
    """model.txt keys of a scenario with a plain channel: the plain receiver's SNR, the
    gain and the gain floor."""
    if p["dbp_plain_channel"] < 0:
        return []
    rows = []
    for k, w in enumerate(results["windows"]):
        rows += ["snr_plain_mdb_%d %d" % (k, int(round(w["plain_snr_db"] * 1000))),
                 "dbp_gain_mdb_%d %d" % (k, int(round(w["gain_db"] * 1000)))]
    floor = p["dbp_min_gain_db"]
    rows.append("dbp_min_gain_mdb %d" % (-1 if floor is None else int(round(floor * 1000))))
    return rows


def describe(results):
    parts = ["%-16s" % results["name"]]
    for w in results["windows"]:
        parts.append("words %d-%d %.2f dB, %d slips" % (w["first"], w["last"], w["snr_db"], w["slips"]))
        if "gain_db" in w:
            parts.append("compensation alone %.2f dB, gain %.2f dB" % (w["plain_snr_db"], w["gain_db"]))
    if "link" in results:
        parts.append("link %.0f s, ASE limit %.2f dB, ideal compensation %.2f dB"
                     % (results["link"]["seconds"], results["link"]["ase_snr_db"], results["link"]["ideal_cdc_db"]))
    if "xy_phase_dd_deg" in results:
        parts.append("X/Y phase %.1f deg at DD start (word %d)"
                     % (results["xy_phase_dd_deg"], results["dd_word"]))
    if "drift" in results:
        d = results["drift"]
        parts.append("word 0x%04X to 0x%04X, settled within %d (means %.0f), tau within %.0f (mean %.0f)"
                     % (d["lowest"], d["highest"], d["word_worst"], d["mean_worst"], d["tau_worst"],
                        d["tau_mean"]))
    for pol, r in enumerate(results.get("pilot", [])):
        parts.append("pilot %d: %s from word %d, found %s expected %s, %d losses, %d turned words"
                     % (pol, r["state"], r["lock_word"], r.get("found"), r["expect"], r["losses"],
                        r["turned_words"]))
    if "pattern_mismatches" in results:
        parts.append("pattern mismatches %d" % results["pattern_mismatches"])
    parts.append("slips in run %d" % results["slips"])
    parts.append("(%.0f s)" % results["seconds"])
    return "  ".join(parts)


# ----------------------------------------------------------------------------
# Backpropagation settings and the link's step check
# ----------------------------------------------------------------------------
def tune(definition, scales=(0.6, 0.7, 0.8, 0.9, 1.0, 1.1, 1.2)):
    """Taps and XI of the highest model SNR for a link scenario.

    The taps and xi come from a least-squares fit of each symbol's phase error to the
    intensity around it after ideal compensation. The model's own receiver then
    picks the scale of XI that gives its highest SNR in the first window."""
    p = scn.resolve(definition)
    if not p["link"]:
        raise ValueError("tuning needs a link")
    run = fiber.run_link(p["link"], p["seed"], p["modulation"])
    x2 = fiber.ideal_samples(run["field"], p["link"])
    h, xi_norm = fiber.regressed_taps(x2, run["symbols"])
    taps = dbp.quantize_taps(h)

    # Mean intensity at the discard output, which sets XI's scale
    record = {}
    probe = dict(definition, dbp={}, registers=dict(definition.get("registers", {}), DBP_CTRL=1, DBP_XI=0))
    build(probe, None, write_vectors=False, record=record)
    mean = record["mean_intensity"]

    rows = []
    for scale in scales:
        xi = int(round(scale * xi_norm * dbp.XI_ONE / mean))
        regs = dict(definition.get("registers", {}), DBP_CTRL=1, DBP_XI=xi)
        regs.update(dbp.encode_taps(taps))
        trial = dict(definition, dbp={}, registers=regs)
        results, _ = build(trial, None, write_vectors=False)
        snr = results["windows"][0]["snr_db"]
        rows.append((snr, xi))
        print("XI %6d (scale %.2f): model %.2f dB" % (xi, scale, snr), flush=True)
    snr, xi = max(rows)
    print("taps %s, mean intensity %.0f squared codes, ideal xi %.4f turns" % (taps.tolist(), mean, xi_norm))
    regs = {"DBP_XI": xi}
    regs.update({k: "0x%08X" % v for k, v in dbp.encode_taps(taps).items()})
    print(json.dumps(regs))
    return regs


def step_check(definition):
    """Ideal SNR with the link's steps and with half steps, compensation alone and
    with the best nonlinear step."""
    p = scn.resolve(definition)
    if not p["link"]:
        raise ValueError("the step check needs a link")
    link = p["link"]
    coarse = fiber.run_link(link, p["seed"], p["modulation"])
    x2 = fiber.ideal_samples(coarse["field"], link)
    h, xi_norm = fiber.regressed_taps(x2, coarse["symbols"])
    out = fiber.step_check(link, p["seed"], p["modulation"], h, xi_norm)
    print("%-16s %d spans, %d steps per span: compensation alone %.3f / %.3f dB (shift %.3f dB), "
          "backpropagation %.3f / %.3f dB (shift %.3f dB), field error %.1f dB, link %.0f s / %.0f s"
          % (p["name"], link["spans"], link["steps_per_span"], out["cdc_coarse"], out["cdc_fine"],
             out["cdc_shift_db"], out["dbp_coarse"], out["dbp_fine"], out["dbp_shift_db"],
             out["field_error_db"], out["seconds_coarse"], out["seconds_fine"]))
    return out


def launch_sweep(definition, powers):
    """Ideal SNR of compensation alone at each launch power, to find the link's
    linear optimum."""
    p = scn.resolve(definition)
    if not p["link"]:
        raise ValueError("the launch sweep needs a link")
    rows = []
    for power in powers:
        link = dict(p["link"], launch_dbm=power)
        run = fiber.run_link(link, p["seed"], p["modulation"])
        snr = fiber.ideal_snr_db(fiber.ideal_samples(run["field"], link), run["symbols"])
        rows.append((snr, power))
        print("%-16s %+5.1f dBm: compensation alone %.2f dB, ASE limit %.2f dB"
              % (p["name"], power, snr, fiber.ase_snr_db(link)), flush=True)
    snr, power = max(rows)
    print("%-16s linear optimum %+.1f dBm at %.2f dB" % (p["name"], power, snr))
    return power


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
    ap.add_argument("--out", help="output folder; one subfolder per scenario")
    ap.add_argument("--jobs", type=int, default=2)
    ap.add_argument("--step-check", action="store_true",
                    help="propagate each link with its steps and with half steps and compare")
    ap.add_argument("--tune", action="store_true", help="print the backpropagation registers of best SNR")
    ap.add_argument("--launch-sweep", metavar="LOW:HIGH:STEP",
                    help="ideal SNR of compensation alone over launch powers in dBm")
    args = ap.parse_args()
    if args.step_check or args.tune or args.launch_sweep:
        failed = 0
        for path in args.cases:
            if args.launch_sweep:
                low, high, step = (float(v) for v in args.launch_sweep.split(":"))
                launch_sweep(scn.load(path), np.arange(low, high + step / 2, step))
            elif args.tune:
                tune(scn.load(path))
            else:
                out = step_check(scn.load(path))
                failed += not (out["cdc_shift_db"] < fiber.STEP_SHIFT_LIMIT_DB
                               and out["dbp_shift_db"] < fiber.STEP_SHIFT_LIMIT_DB)
        return 1 if failed else 0
    if not args.out:
        ap.error("--out is needed to write scenarios")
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

#!/usr/bin/env python3
# ============================================================================
# score.py
# Soft-symbol SNR against the model, penalty check
# ============================================================================

import json
import os
import re
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import scenario as scn  # noqa: E402
from channel import SYMS  # noqa: E402

PENALTY_LIMIT_DB = 0.3
DELAY_SEARCH = 512
LINE_RE = re.compile(r"^[0-9a-fA-F]{256} [0-9a-fA-F]{256}$")
MARK_RE = re.compile(r"^[0-9a-fA-F]{16} [0-9a-fA-F]{16} [0-9a-fA-F]{16} [0-9a-fA-F]{16}$")
PILOT_GAP = 24
SEQUENCE_LENGTH = 64


class ScoreError(Exception):
    pass


# ----------------------------------------------------------------------------
# Alignment and SNR
# ----------------------------------------------------------------------------
def align_polarization(z, first_symbol, tx, tx_k0):
    """Best transmitted polarization, delay and quadrant for one output stream.

    z holds output symbols first_symbol onward. Output symbol s is compared with
    transmitted symbol s - delay. The correlation magnitude is summed word by word,
    so cycle slips inside the window do not hide the alignment. Returns
    (tx_pol, delay, quadrant of the first word, metric).
    """
    words = z.size // SYMS
    if words == 0:
        raise ScoreError("window shorter than one word")
    zw = z[:words * SYMS].reshape(words, SYMS)
    span = SYMS + 2 * DELAY_SEARCH
    size = 1
    while size < span + SYMS:
        size *= 2
    zf = np.conj(np.fft.fft(zw, size, axis=1))
    znorm = np.sqrt(np.sum(np.abs(zw) ** 2, axis=1))
    best = None
    for q in range(2):
        lo = first_symbol - DELAY_SEARCH - tx_k0
        hi = lo + words * SYMS + 2 * DELAY_SEARCH
        if lo < 0 or hi > tx.shape[1]:
            raise ScoreError("window lies outside the transmitted symbols")
        starts = lo + SYMS * np.arange(words)
        seg = tx[q][starts[:, None] + np.arange(span)[None, :]]
        corr = np.fft.ifft(np.fft.fft(seg, size, axis=1) * zf, axis=1)[:, :2 * DELAY_SEARCH + 1]
        # corr[w, m] = sum_i seg[w, i + m] conj(z[w, i]); delay = DELAY_SEARCH - m
        tnorm = np.sqrt(np.mean(np.abs(seg) ** 2, axis=1) * SYMS)
        metric = np.sum(np.abs(corr), axis=0) / np.sum(znorm * tnorm)
        m = int(np.argmax(metric))
        if best is None or metric[m] > best[3]:
            quadrant = int(np.round(np.angle(np.conj(corr[0, m])) / (np.pi / 2))) % 4
            best = (q, DELAY_SEARCH - m, quadrant, float(metric[m]))
    return best


def resolve_quadrants(z, t):
    # Quadrant per word of 64 symbols, so a cycle slip costs at most one word
    n = z.size - z.size % SYMS
    if n == 0:
        raise ScoreError("window shorter than one word")
    corr = np.sum((t[:n] * np.conj(z[:n])).reshape(-1, SYMS), axis=1)
    quadrant = np.round(np.angle(corr) / (np.pi / 2))
    rot = np.repeat(np.exp(1j * quadrant * np.pi / 2), SYMS)
    out = z.copy()
    out[:n] = z[:n] * rot
    return out


def window_snr(z, first_symbol, tx, tx_k0):
    """SNR in dB of both output polarizations pooled; z is [2, n]."""
    sig = 0.0
    err = 0.0
    used = []
    detail = []
    for p in range(2):
        q, delay, quadrant, metric = align_polarization(z[p], first_symbol, tx, tx_k0)
        used.append(q)
        start = first_symbol - delay - tx_k0
        t = tx[q, start:start + z.shape[1]]
        zr = resolve_quadrants(z[p], t)
        if not np.any(zr):
            raise ScoreError("output polarization %d is all zero" % p)
        # Regress the output on the transmitted symbols, so the SNR is unbiased
        a = np.real(np.sum(np.conj(t) * zr)) / np.sum(np.abs(t) ** 2)
        sig += a * a * np.sum(np.abs(t) ** 2)
        err += np.sum(np.abs(zr - a * t) ** 2)
        detail.append({"tx_pol": q, "delay": delay, "quadrant": quadrant, "metric": float(metric)})
    if used[0] == used[1]:
        raise ScoreError("both outputs align to transmitted polarization %d" % used[0])
    if err == 0:
        return np.inf, detail
    return 10 * np.log10(sig / err), detail


def quadrant_changes(z, first, last, tx, tx_k0):
    """Words over first..last whose quadrant differs from the previous word's, both
    output polarizations summed. Without a slip the quadrant never changes."""
    lo = SYMS * first
    hi = SYMS * (last + 1)
    if lo < 0 or hi > z.shape[1] or hi <= lo:
        raise ScoreError("words %d..%d outside the run" % (first, last))
    changes = 0
    for p in range(2):
        q, delay, _, _ = align_polarization(z[p, lo:hi], lo, tx, tx_k0)
        start = lo - delay - tx_k0
        t = tx[q, start:start + hi - lo]
        corr = np.sum((t * np.conj(z[p, lo:hi])).reshape(-1, SYMS), axis=1)
        quadrant = np.round(np.angle(corr) / (np.pi / 2)).astype(np.int64) % 4
        changes += int(np.count_nonzero(np.diff(quadrant)))
    return changes


def word_quadrants(z, first, last, tx, tx_k0):
    """Quadrant of every word first..last of one output polarization against its aligned
    transmitted symbols, 0 at the transmitted phase. Returns (tx_pol, delay, quadrants)."""
    lo = SYMS * first
    hi = SYMS * (last + 1)
    if lo < 0 or hi > z.size or hi <= lo:
        raise ScoreError("words %d..%d outside the run" % (first, last))
    q, delay, _, _ = align_polarization(z[lo:hi], lo, tx, tx_k0)
    start = lo - delay - tx_k0
    t = tx[q, start:start + hi - lo]
    corr = np.sum((t * np.conj(z[lo:hi])).reshape(-1, SYMS), axis=1)
    return q, delay, np.round(np.angle(corr) / (np.pi / 2)).astype(np.int64) % 4


def windows_snr(z, windows, tx, tx_k0):
    out = []
    for first, last in windows:
        lo = SYMS * first
        hi = SYMS * (last + 1)
        if lo < 0 or hi > z.shape[1] or hi <= lo:
            raise ScoreError("window %d..%d outside the run" % (first, last))
        out.append(window_snr(z[:, lo:hi], lo, tx, tx_k0))
    return out


# ----------------------------------------------------------------------------
# Dump reading
# ----------------------------------------------------------------------------
def read_dump(path, clocks):
    if not os.path.isfile(path):
        raise ScoreError("dump %s is missing" % path)
    x = []
    y = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            text = line.rstrip("\n")
            if not LINE_RE.match(text):
                raise ScoreError("dump line %d does not parse" % number)
            xs, ys = scn.parse_soft_line(text)
            x.append(xs)
            y.append(ys)
    if not x:
        raise ScoreError("dump %s is empty" % path)
    if len(x) != clocks:
        raise ScoreError("dump has %d words, the scenario %d" % (len(x), clocks))
    return np.stack([np.concatenate(x), np.concatenate(y)])


def read_marks(folder):
    marks = []
    with open(os.path.join(folder, "pattern.hex")) as f:
        for number, line in enumerate(f, 1):
            if not re.match(r"^[0-9a-f]{2}$", line.rstrip("\n")):
                raise ScoreError("pattern.hex line %d does not parse" % number)
            marks.append(int(line, 16))
    return marks


def check_pattern(z, folder, clocks, marks=None):
    if marks is None:
        marks = read_marks(folder)
    if len(marks) != clocks:
        raise ScoreError("pattern.hex has %d lines" % len(marks))
    bad = 0
    for j, mark in enumerate(marks):
        for pol in range(2):
            for half, sl in enumerate((slice(8, 24), slice(40, 56))):
                seg = z[pol, SYMS * j:SYMS * j + SYMS][sl]
                shift = 4 * pol + 2 * half
                for comp, bit in ((seg.real, (mark >> shift) & 1), (seg.imag, (mark >> (shift + 1)) & 1)):
                    ok = np.all(comp > 0) if bit == 0 else np.all(comp < 0)
                    if not ok:
                        bad += 1
                        if bad <= 10:
                            print("pattern mismatch: word %d pol %d half %d" % (j, pol, half))
    return bad


# ----------------------------------------------------------------------------
# Scenario reading
# ----------------------------------------------------------------------------
def load_scenario(folder):
    cfg = scn.read_keys(os.path.join(folder, "config.txt"))
    tx = np.load(os.path.join(folder, "tx.npz"))
    model = np.load(os.path.join(folder, "model.npz"))
    windows = [(cfg["score_first_%d" % k], cfg["score_last_%d" % k]) for k in range(cfg["score_windows"])]
    if not windows:
        raise ScoreError("scenario has no scoring window")
    return cfg, tx, model, windows


def model_symbols(cfg, model, channel):
    """The plain channel is held to the receiver of compensation alone, every other
    channel to the model's receiver with backpropagation as configured."""
    plain = cfg.get("dbp_plain_channel", -1)
    if plain >= 0 and channel is None:
        raise ScoreError("the scenario has a plain channel, so the channel must be given")
    if plain >= 0 and channel == plain:
        return model["z_plain"]
    return model["z"]


def score_dump(dump, cfg, tx, reference_z, windows):
    z = read_dump(dump, cfg["clocks"]).astype(complex)
    design = windows_snr(z, windows, tx["tx"], int(tx["tx_k0"]))
    reference = windows_snr(reference_z, windows, tx["tx"], int(tx["tx_k0"]))
    return design, reference, z


def quadrant_check(cfg, tx, model, channel, windows, z):
    """A backpropagation change must not turn the output by a quarter: from the first
    window's first word to the last window's last word the quadrant holds wherever
    the model counts no slip. Returns True on a failure."""
    if cfg.get("dbp_on_clock", -1) < 0 and cfg.get("dbp_scale_clock", -1) < 0:
        return False
    first = windows[0][0]
    last = windows[-1][1]
    plain = cfg.get("dbp_plain_channel", -1)
    key = "slip_symbols_plain" if plain >= 0 and channel == plain else "slip_symbols"
    words = np.asarray(model[key]) // SYMS
    slips = int(np.count_nonzero((words >= first) & (words <= last)))
    reference = model_symbols(cfg, model, channel)
    design_changes = quadrant_changes(z, first, last, tx["tx"], int(tx["tx_k0"]))
    model_changes = quadrant_changes(reference, first, last, tx["tx"], int(tx["tx_k0"]))
    failed = slips == 0 and design_changes > 0
    print("quadrant over words %d-%d: model %d changes and %d slips, design %d changes %s"
          % (first, last, model_changes, slips, design_changes, "FAIL" if failed else "pass"))
    return failed


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main_channel(dump, folder, channel):
    try:
        cfg = scn.read_keys(os.path.join(folder, "config.txt"))
        if cfg["pattern"]:
            z = read_dump(dump, cfg["clocks"])
            bad = check_pattern(z, folder, cfg["clocks"])
            print("pattern: %d words, %d mismatching half words" % (cfg["clocks"], bad))
            return 0 if bad == 0 else 1
        cfg, tx, model, windows = load_scenario(folder)
        design, reference, z = score_dump(dump, cfg, tx, model_symbols(cfg, model, channel), windows)
        failed = quadrant_check(cfg, tx, model, channel, windows, z)
    except (ScoreError, OSError, KeyError, ValueError) as exc:
        print("score: FAIL: %s" % exc)
        return 1

    for k, ((first, last), (d_snr, d_det), (m_snr, _)) in enumerate(zip(windows, design, reference)):
        penalty = m_snr - d_snr
        verdict = "pass" if penalty <= PENALTY_LIMIT_DB else "FAIL"
        failed |= penalty > PENALTY_LIMIT_DB or not np.isfinite(penalty)
        print("window %d words %d-%d: model %.2f dB, design %.2f dB, penalty %.2f dB (limit %.1f) %s"
              % (k, first, last, m_snr, d_snr, penalty, PENALTY_LIMIT_DB, verdict))
        for p, det in enumerate(d_det):
            print("  design pol %d: tx pol %d, delay %d, quadrant %d" % (p, det["tx_pol"], det["delay"], det["quadrant"]))
    return 1 if failed else 0


def main_gain(plain_dump, dumps, folder):
    """Penalty of the plain channel and of every backpropagation channel, the model's
    gain against its floor and each design gain against the model's."""
    try:
        cfg, tx, model, windows = load_scenario(folder)
        plain = cfg["dbp_plain_channel"]
        if plain < 0:
            raise ScoreError("the scenario has no plain channel")
        floor_mdb = scn.read_keys(os.path.join(folder, "model.txt"))["dbp_min_gain_mdb"]
        plain_scores = score_dump(plain_dump, cfg, tx, model["z_plain"], windows)
        dbp_scores = [score_dump(d, cfg, tx, model["z"], windows) for d in dumps]
    except (ScoreError, OSError, KeyError, ValueError) as exc:
        print("score: FAIL: %s" % exc)
        return 1

    failed = False
    p_design, p_model, _ = plain_scores
    for k, (first, last) in enumerate(windows):
        pd_snr = p_design[k][0]
        pm_snr = p_model[k][0]
        plain_penalty = pm_snr - pd_snr
        print("window %d words %d-%d: compensation alone: model %.2f dB, design %.2f dB, penalty %.2f dB"
              % (k, first, last, pm_snr, pd_snr, plain_penalty))
        failed |= not plain_penalty <= PENALTY_LIMIT_DB
        for i, (design, model_snr, _) in enumerate(dbp_scores):
            bd_snr = design[k][0]
            bm_snr = model_snr[k][0]
            model_gain = bm_snr - pm_snr
            design_gain = bd_snr - pd_snr
            penalty = bm_snr - bd_snr
            print("  backpropagation dump %d: model %.2f dB, design %.2f dB, penalty %.2f dB" % (i, bm_snr, bd_snr, penalty))
            print("  gain: model %.2f dB, design %.2f dB, design limit %.2f dB" % (model_gain, design_gain,
                                                                                   model_gain - PENALTY_LIMIT_DB))
            failed |= not penalty <= PENALTY_LIMIT_DB
            failed |= not design_gain >= model_gain - PENALTY_LIMIT_DB
            if floor_mdb >= 0:
                floor = floor_mdb / 1000.0
                verdict = "pass" if model_gain >= floor else "FAIL"
                print("  model gain %.2f dB against the floor of %.2f dB %s" % (model_gain, floor, verdict))
                failed |= not model_gain >= floor
    print("gain check %s" % ("FAIL" if failed else "pass"))
    return 1 if failed else 0


# ----------------------------------------------------------------------------
# Pilot marks
# ----------------------------------------------------------------------------
def read_marks_dump(path, clocks):
    """Pilot dump: per output word the masks and starts of X and Y, [2, 2, clocks, 64] bits."""
    if not os.path.isfile(path):
        raise ScoreError("pilot dump %s is missing" % path)
    rows = []
    with open(path) as f:
        for number, line in enumerate(f, 1):
            text = line.rstrip("\n")
            if not MARK_RE.match(text):
                raise ScoreError("pilot dump line %d does not parse" % number)
            rows.append([int(v, 16) for v in text.split(" ")])
    if len(rows) != clocks:
        raise ScoreError("pilot dump has %d lines, scenario has %d words" % (len(rows), clocks))
    bits = np.array([[(v >> i) & 1 for i in range(SYMS)] for row in rows for v in row], dtype=bool)
    return bits.reshape(clocks, 2, 2, SYMS).transpose(1, 2, 0, 3)


def pilot_settings(cfg):
    """Restart words of the pilot settings with their enable, spacing and dwell."""
    keys = ("enable", "period", "dwell", "threshold", "half_window")
    rows = [(0, tuple(cfg["pilot_" + k] for k in keys))]
    for i in range(cfg["pilot_changes"]):
        rows.append((cfg["pilot_change_%d_clock" % i], tuple(cfg["pilot_change_%d_%s" % (i, k)] for k in keys)))
    restarts = []
    previous = None
    for word, fields in rows:
        if fields != previous:
            restarts.append((word, fields[0], fields[1], fields[2]))
        previous = fields
    return restarts


def expected_marks(segments, tx_pol, delay, words, period):
    """Mask and start bits where the output's aligned transmitted symbols are pilots."""
    n = np.arange(words * SYMS)
    k = n - delay
    mask = np.zeros(n.size, dtype=bool)
    start = np.zeros(n.size, dtype=bool)
    for index, (first, starts, _) in enumerate(segments):
        last = segments[index + 1][0] if index + 1 < len(segments) else 1 << 62
        inside = (k >= first) & (k < last)
        offset = k - int(starts[tx_pol])
        pilot = inside & (offset % period == 0)
        mask |= pilot
        start |= pilot & ((offset // period) % SEQUENCE_LENGTH == 0)
    return mask.reshape(words, SYMS), start.reshape(words, SYMS)


def aligned_quadrant(z, word, tx_pol, delay, tx, tx_k0):
    """Quadrant of one word against its transmitted symbols at a known alignment."""
    lo = SYMS * word
    start = lo - delay - tx_k0
    if start < 0 or start + SYMS > tx.shape[1]:
        raise ScoreError("word %d has no transmitted symbols at delay %d" % (word, delay))
    corr = np.sum(tx[tx_pol, start:start + SYMS] * np.conj(z[lo:lo + SYMS]))
    return int(np.round(np.angle(corr) / (np.pi / 2))) % 4


def main_pilot(marks_dump, dump, folder):
    """Pilot masks and starts of a locked output against the transmitter, the phase of
    the locked words, and the first lock against the model and the specified bound."""
    try:
        cfg, tx, model, windows = load_scenario(folder)
        results = scn.read_keys(os.path.join(folder, "model.txt"))
        with open(os.path.join(folder, "scenario.json")) as f:
            resolved = json.load(f)
        segments = [(int(a), [int(v) for v in b], c) for a, b, c in resolved["pilot_segments"]]
        period = int(resolved["pilot_period"])
        send = bool(resolved["pilot_send"])
        clocks = cfg["clocks"]
        marks = read_marks_dump(marks_dump, clocks)
        z = read_dump(dump, clocks).astype(complex)
        restarts = pilot_settings(cfg)
    except (ScoreError, OSError, KeyError, ValueError) as exc:
        print("score: FAIL: %s" % exc)
        return 1

    failed = False
    first, last = windows[-1]
    enabled = [r for r in restarts if r[1]]
    for pol in range(2):
        mask = marks[pol, 0]
        start = marks[pol, 1]
        locked = np.nonzero(mask.any(axis=1))[0]
        model_lock = results["pilot_lock_word_%d" % pol]
        name = "XY"[pol]
        if locked.size == 0:
            verdict = "pass" if model_lock < 0 else "FAIL"
            failed |= model_lock >= 0
            print("pilot %s: never locked, model lock word %d %s" % (name, model_lock, verdict))
            continue
        if not send:
            print("pilot %s: locked at word %d on a link without pilots FAIL" % (name, locked[0]))
            failed = True
            continue
        tx_pol, delay, quadrants = word_quadrants(z[pol], first, last, tx["tx"], int(tx["tx_k0"]))
        expect_mask, expect_start = expected_marks(segments, tx_pol, delay, clocks, period)

        # Where the transmitter changes its pilots under a lock, the lock holds until the
        # frame that fails, so its words up to the loss are left out of every check
        stale = np.zeros(clocks, dtype=bool)
        for first_symbol, _, _ in segments[1:]:
            w = max((first_symbol + delay) // SYMS - 1, 0)
            while w < clocks and (mask[w].any() or w <= (first_symbol + delay) // SYMS):
                stale[w] = True
                w += 1
        if stale.any():
            print("pilot %s: %d words from the pilot change to the loss left out" % (name, np.count_nonzero(stale)))
        locked = locked[~stale[locked]]
        wrong_mask = [int(w) for w in locked if not np.array_equal(mask[w], expect_mask[w])]
        wrong_start = [int(w) for w in locked if not np.array_equal(start[w], expect_start[w])]
        print("pilot %s: tx pol %d, delay %d, %d locked words, masks wrong in %d, starts wrong in %d"
              % (name, tx_pol, delay, locked.size, len(wrong_mask), len(wrong_start)))
        if wrong_mask or wrong_start:
            failed = True
            print("  first wrong words: mask %s, start %s FAIL" % (wrong_mask[:5], wrong_start[:5]))

        # Locked words of the last window keep the transmitted phase
        inside = locked[(locked >= first) & (locked <= last)]
        turned = int(np.count_nonzero(quadrants[inside - first] != 0))
        model_turned = results["pilot_turned_words_%d" % pol]
        verdict = "pass" if turned == 0 else "FAIL"
        failed |= verdict == "FAIL"
        print("  locked words of words %d-%d turned off the transmitted phase: design %d, model %d %s"
              % (first, last, turned, model_turned, verdict))

        # The two words before each restart leave as if no COMMIT had been made, so
        # their lock and phase follow the model's receiver and the transmitter
        if "pilot_locked" in model:
            model_locked = np.asarray(model["pilot_locked"])[pol]
            for word, _, _, _ in restarts[1:]:
                for w in (word - 2, word - 1):
                    design_locked = bool(mask[w].any())
                    if design_locked != bool(model_locked[w]):
                        print("  word %d before the restart at %d: design locked %d, model %d FAIL"
                              % (w, word, design_locked, model_locked[w]))
                        failed = True
                    elif design_locked:
                        q = aligned_quadrant(z[pol], w, tx_pol, delay, tx["tx"], int(tx["tx_k0"]))
                        if q != 0:
                            print("  word %d before the restart at %d: turned by %d quarters FAIL" % (w, word, q))
                            failed = True
            both = np.count_nonzero(mask.any(axis=1) == model_locked)
            print("  locked flag of %d of %d words as the model's" % (both, clocks))

        # First lock after the last enabling restart before it
        before = [r for r in enabled if r[0] <= locked[0]]
        if not before:
            print("  locked at word %d before pilot mode was enabled FAIL" % locked[0])
            failed = True
            continue
        word, _, spacing, dwell = before[-1]
        first_scan = word + 2 * PILOT_GAP + dwell * spacing ** 2 + spacing - 1
        bound = word + 2 * dwell * spacing ** 2 + 2 * spacing + 3 * PILOT_GAP
        verdict = "pass" if locked[0] <= bound else "FAIL"
        failed |= verdict == "FAIL"
        print("  first lock at word %d, %d words after the restart at %d; first-scan figure %d, bound %d, "
              "model %d %s" % (locked[0], locked[0] - word, word, first_scan, bound, model_lock, verdict))
    print("pilot check %s" % ("FAIL" if failed else "pass"))
    return 1 if failed else 0


def main(argv):
    args = argv[1:]
    if args and args[0] == "--pilot":
        if len(args) != 4:
            print("usage: score.py --pilot PILOT_DUMP DUMP SCENARIO_FOLDER")
            return 1
        return main_pilot(args[1], args[2], args[3])
    if args and args[0] == "--gain":
        if len(args) < 4:
            print("usage: score.py --gain PLAIN_DUMP DUMP [DUMP ...] SCENARIO_FOLDER")
            return 1
        return main_gain(args[1], args[2:-1], args[-1])
    if len(args) not in (2, 3):
        print("usage: score.py DUMP SCENARIO_FOLDER [CHANNEL]")
        return 1
    channel = None
    if len(args) == 3:
        try:
            channel = int(args[2])
        except ValueError:
            print("score: FAIL: channel %s is not a number" % args[2])
            return 1
    return main_channel(args[0], args[1], channel)


if __name__ == "__main__":
    sys.exit(main(sys.argv))

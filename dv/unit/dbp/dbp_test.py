#!/usr/bin/env python3
# ============================================================================
# dbp_test.py
# Backpropagation stimulus, expected results and checks
# ============================================================================
"""gen DIR [--samples N] [CASE ...] writes each case's stimulus into
DIR/CASE, and check DIR [--samples N] [CASE ...] compares the testbench's
dump with the model. N is the unit's SAMPLES, 128 unless given.

Line t of a stimulus file is driven in the clock before rising edge t, and
record t of the dump is what the unit drives in that same clock, so word w
leaves in record w + LATENCY. A line with the reset holds rst_n low from
that falling edge to the next one."""

import pathlib
import re
import sys

import numpy as np

import dbp_model as dm

SEED = 20261221
LATENCY = dm.LATENCY
SAMPLES = dm.SAMPLES
NOMINAL_LEVEL = 1024.0          # per component, so |x|^2 + |y|^2 averages 2^22
FLUSH_WORDS = LATENCY + 4
LAG_SEARCH = 40

# Checks
SQNR_MIN_DB = 50.0
PHI_BINS = 16
PHI_BIN_SAMPLES = 1000
# The 50 dB figure holds for every PHI, so a rotation error that is the same
# for every sample of one phase is at most 10^(-50/20) radians. The phase
# check allows 1.5 times that, plus the output rounding of the sample.
PHASE_TOLERANCE = 1.5 * 10 ** (-SQNR_MIN_DB / 20)
PHASE_MIN_MAGNITUDE = 1024.0

SIDE_FIELDS = (("valid", 1), ("first", 1), ("fft_shift", 10), ("ifft_shift", 10),
               ("modulation", 1), ("mu", 12), ("grad_pos", 4))
SIDE_W = sum(width for _, width in SIDE_FIELDS)
UNKNOWN_DIGITS = re.compile("[xXzZ]")
DEFAULT_TAPS = [1 << dm.TAP_FRAC] + [0] * (dm.TAPS - 1)


# ----------------------------------------------------------------------------
# Stimulus streams
# ----------------------------------------------------------------------------
def config(en, xi, taps=None):
    return {"en": int(en), "xi": int(xi), "taps": list(DEFAULT_TAPS if taps is None else taps)}


class Stream:
    """Words of one case. Settings change only on the first word of a block."""

    def __init__(self, rng, block_words):
        self.rng = rng
        self.block_words = block_words
        self.words = []

    def side_fields(self):
        return {"fft_shift": int(self.rng.integers(0, 1 << 10)),
                "ifft_shift": int(self.rng.integers(0, 1 << 10)),
                "modulation": int(self.rng.integers(0, 2)),
                "mu": int(self.rng.integers(-(1 << 11), 1 << 11)),
                "grad_pos": int(self.rng.integers(0, 16))}

    def reset(self, clocks, block_words=None):
        """Reset lines with garbage on every input, then block 0 starts."""
        for _ in range(clocks):
            side = self.side_fields()
            self.words.append({"in_reset": 1, "valid": 0, "first": int(self.rng.integers(0, 2)),
                               **side, **config(self.rng.integers(0, 2),
                                                self.rng.integers(dm.XI_MIN, dm.XI_MAX + 1),
                                                random_taps(self.rng, dm.TAP_MIN, dm.TAP_MAX)),
                               "x": garbage(self.rng), "y": garbage(self.rng)})
        if block_words is not None:
            self.block_words = block_words

    def block(self, cfg, data, valid=None):
        """One block: data is a list of (x, y) per word, valid one flag per word."""
        if len(data) != self.block_words:
            raise ValueError("a block holds %d words" % self.block_words)
        side = self.side_fields()
        for index, (x, y) in enumerate(data):
            flag = 1 if valid is None else int(valid[index])
            self.words.append({"in_reset": 0, "valid": flag, "first": int(index == 0),
                               **side, **cfg, "x": x, "y": y})

    def orphans(self, cfg, data):
        """Words after a reset before the first flag of block 0, in no block."""
        side = self.side_fields()
        for x, y in data:
            self.words.append({"in_reset": 0, "valid": 1, "first": 0, **side, **cfg,
                               "x": x, "y": y})

    def flush(self):
        """Idle blocks with the unit disabled, so the last words leave."""
        while len([w for w in self.words[-FLUSH_WORDS:] if w.get("flush")]) < FLUSH_WORDS:
            side = self.side_fields()
            for index in range(self.block_words):
                self.words.append({"in_reset": 0, "valid": 0, "first": int(index == 0),
                                   "flush": 1, **side, **config(0, 0),
                                   "x": garbage(self.rng), "y": garbage(self.rng)})

    def arrays(self):
        words = self.words
        stim = {key: np.array([w[key] for w in words], np.int64)
                for key in ("in_reset", "valid", "first", "fft_shift", "ifft_shift",
                            "modulation", "mu", "en", "xi")}
        stim["grad_pos"] = np.array([w.get("grad_pos", 0) for w in words], np.int64)
        stim["taps"] = np.array([w["taps"] for w in words], np.int64)
        stim["x"] = np.array([w["x"] for w in words])
        stim["y"] = np.array([w["y"] for w in words])
        stim["block_words"] = np.array(self.block_words)
        return stim


def cpx(re, im):
    return (np.clip(np.round(re), dm.SAMPLE_MIN, dm.SAMPLE_MAX).astype(np.int64)
            + 1j * np.clip(np.round(im), dm.SAMPLE_MIN, dm.SAMPLE_MAX).astype(np.int64))


def gaussian(rng, level=NOMINAL_LEVEL):
    return cpx(rng.normal(0, level, SAMPLES), rng.normal(0, level, SAMPLES))


def garbage(rng):
    return cpx(rng.integers(dm.SAMPLE_MIN, dm.SAMPLE_MAX + 1, SAMPLES),
               rng.integers(dm.SAMPLE_MIN, dm.SAMPLE_MAX + 1, SAMPLES))


def corners(rng):
    """Full-scale components, the rotation's saturation and the bypass of -32768."""
    values = np.array([dm.SAMPLE_MIN, dm.SAMPLE_MAX, dm.SAMPLE_MIN + 1, 0])
    return cpx(rng.choice(values, SAMPLES), rng.choice(values, SAMPLES))


def random_taps(rng, low, high):
    return [int(v) for v in rng.integers(low, high + 1, dm.TAPS)]


def lowpass_taps(rng):
    """A Gaussian window of random width with unit sum, and a little noise."""
    width = rng.uniform(0.4, 6.0)
    k = np.arange(dm.TAPS)
    h = np.exp(-(k / width) ** 2)
    h = h / (h[0] + 2 * h[1:].sum())
    taps = np.round(h * (1 << dm.TAP_FRAC) + rng.normal(0, 200, dm.TAPS))
    return [int(v) for v in np.clip(taps, dm.TAP_MIN, dm.TAP_MAX)]


def gaussian_words(rng, count, level=NOMINAL_LEVEL):
    return [(gaussian(rng, level), gaussian(rng, level)) for _ in range(count)]


def valid_flags(rng, count, fraction):
    return [int(rng.random() < fraction) for _ in range(count)]


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def case_nominal(rng):
    """Random settings per block at the nominal level, with power steps."""
    s = Stream(rng, 4)
    s.reset(3)
    for number in range(260):
        level = NOMINAL_LEVEL * (1.0, 1.41, 0.71, 1.0)[(number // 60) % 4]
        xi = int(rng.integers(-16384, 16385)) if rng.random() < 0.7 else \
            int(rng.integers(dm.XI_MIN, dm.XI_MAX + 1))
        cfg = config(rng.random() < 0.85, xi, lowpass_taps(rng))
        s.block(cfg, gaussian_words(rng, 4, level), valid_flags(rng, 4, 0.85))
    return s


def case_limits(rng):
    """Each tap alone at its limits, all taps at their limits, XI at its limits."""
    s = Stream(rng, 1)
    s.reset(3)
    settings = []
    for xi in (dm.XI_MAX, dm.XI_MIN):
        for k in range(dm.TAPS):
            for tap in (dm.TAP_MAX, dm.TAP_MIN):
                taps = [0] * dm.TAPS
                taps[k] = tap
                settings.append(config(1, xi, taps))
        settings.append(config(1, xi, [dm.TAP_MAX] * dm.TAPS))
        settings.append(config(1, xi, [dm.TAP_MIN] * dm.TAPS))
        settings.append(config(1, xi))
    settings += [config(1, 1), config(1, -1), config(1, 0)]
    for cfg in settings:
        for _ in range(6):
            s.block(cfg, gaussian_words(rng, 1), [int(rng.random() < 0.9)])
    return s


def spike_word(rng, position, level=256.0):
    """A quiet word with one sample at p = 2^20, far past saturation."""
    x, y = gaussian(rng, level), gaussian(rng, level)
    x[position % SAMPLES] = 16384 + 16384j
    y[position % SAMPLES] = -16384 + 16384j
    return x, y


def quiet(rng, count):
    return gaussian_words(rng, count, 256.0)


def sat_blocks(s, rng):
    b = s.block_words
    last = SAMPLES - 1
    one = 1 << dm.TAP_FRAC
    tap1 = [0, one] + [0] * (dm.TAPS - 2)
    zero = [0] * dm.TAPS
    for _ in range(2):
        # Saturation in a valid word, enabled: one pulse
        s.block(config(1, 3000), quiet(rng, b - 1) + [spike_word(rng, 40)])
        s.block(config(1, 3000), quiet(rng, b))
        # In a word whose valid mark is low: p is zero there, no pulse
        flags = [1] * b
        flags[0] = 0
        s.block(config(1, 3000), [spike_word(rng, 40)] + quiet(rng, b - 1), flags)
        # Disabled: no pulse
        s.block(config(0, 3000), [spike_word(rng, 70)] + quiet(rng, b - 1))
        s.block(config(1, -3000), quiet(rng, b))
        # The filter reaches into the next block, whose taps count
        s.block(config(1, 2000, zero), quiet(rng, b - 1) + [spike_word(rng, last)])
        s.block(config(1, 2000, tap1), quiet(rng, b))
        # and into the previous block
        s.block(config(1, 2000, tap1), quiet(rng, b))
        s.block(config(1, 2000, zero), [spike_word(rng, 0)] + quiet(rng, b - 1))
        # Saturation only in an invalid word, which does not count
        flags = [1] * b
        flags[0] = 0
        s.block(config(1, 2000, zero), quiet(rng, b - 1) + [spike_word(rng, last)])
        s.block(config(1, 2000, tap1), quiet(rng, b), flags)
        # Negative saturation, all taps at their most negative
        s.block(config(1, 500, [dm.TAP_MIN] * dm.TAPS), gaussian_words(rng, b))
        s.block(config(1, 500), quiet(rng, b))
        # Mixed valid marks, saturation in the last valid word only
        flags = [1] * b
        flags[-1] = 0
        data = quiet(rng, b)
        data[max(b - 2, 0)] = spike_word(rng, 5)
        s.block(config(1, 700), data, flags)
        s.block(config(1, 700), quiet(rng, b))


def case_saturation(rng):
    """q saturation and the pulse per block, at four and one words a block."""
    s = Stream(rng, 4)
    s.reset(3)
    sat_blocks(s, rng)
    s.reset(3, block_words=1)
    s.orphans(config(1, 3000), [spike_word(rng, 20), spike_word(rng, 90)])
    sat_blocks(s, rng)
    return s


def enable_blocks(s, rng, count):
    b = s.block_words
    for _ in range(count):
        kind = rng.integers(0, 3)
        if kind == 0:
            data = gaussian_words(rng, b)
        elif kind == 1:
            data = [(corners(rng), corners(rng)) for _ in range(b)]
        else:
            data = [(garbage(rng), garbage(rng)) for _ in range(b)]
        cfg = config(rng.random() < 0.5, int(rng.integers(dm.XI_MIN, dm.XI_MAX + 1)),
                     lowpass_taps(rng))
        s.block(cfg, data, valid_flags(rng, b, 0.75))


def case_enable(rng):
    """The enable toggled per block, bypass of every word, full-scale samples."""
    s = Stream(rng, 4)
    s.reset(3)
    enable_blocks(s, rng, 60)
    s.reset(2, block_words=1)
    enable_blocks(s, rng, 160)
    return s


def case_reset(rng):
    """Channel resets in mid-traffic, one, three and twenty clocks long."""
    s = Stream(rng, 4)
    s.reset(3)
    cfg = config(1, 40000, lowpass_taps(rng))
    for clocks, blocks in ((1, 40), (3, 30), (20, 30), (2, 25)):
        for _ in range(blocks):
            s.block(cfg, gaussian_words(rng, 4), valid_flags(rng, 4, 0.9))
        # A saturated block cut by the reset, then a partial block
        s.block(cfg, [spike_word(rng, 9)] + gaussian_words(rng, 3))
        part = gaussian_words(rng, 4)[:int(rng.integers(1, 4))]
        side = s.side_fields()
        for index, (x, y) in enumerate(part):
            s.words.append({"in_reset": 0, "valid": 1, "first": int(index == 0), **side,
                            **cfg, "x": x, "y": y})
        s.reset(clocks)
        cfg = config(1, int(rng.integers(dm.XI_MIN, dm.XI_MAX + 1)), lowpass_taps(rng))
    for _ in range(20):
        s.block(cfg, gaussian_words(rng, 4), valid_flags(rng, 4, 0.9))
    return s


def case_invalid(rng):
    """Runs of invalid words with full-scale garbage, which must act as zeros."""
    s = Stream(rng, 1)
    s.reset(3)
    cfg = config(1, 60000, lowpass_taps(rng))
    for number in range(90):
        for _ in range(int(rng.integers(1, 6))):
            s.block(cfg, gaussian_words(rng, 1), [1])
        for _ in range(int(rng.integers(1, 4 if number % 5 else 24))):
            s.block(cfg, [(garbage(rng), garbage(rng))], [0])
        if number % 30 == 29:
            cfg = config(1, int(rng.integers(dm.XI_MIN, dm.XI_MAX + 1)), lowpass_taps(rng))
    return s


def case_mean_range(rng):
    """q held at each saturation limit until the mean nears the ends of its range."""
    s = Stream(rng, 4)
    s.reset(3)
    for taps in ([dm.TAP_MAX] * dm.TAPS, [dm.TAP_MIN] * dm.TAPS):
        for _ in range(600):
            cfg = config(1, int(rng.integers(-2048, 2049)), taps)
            s.block(cfg, gaussian_words(rng, 4, 2 * NOMINAL_LEVEL), valid_flags(rng, 4, 0.95))
    return s


CASES = {
    "nominal": case_nominal,
    "limits": case_limits,
    "saturation": case_saturation,
    "enable": case_enable,
    "reset": case_reset,
    "invalid": case_invalid,
    "mean_range": case_mean_range,
}


# ----------------------------------------------------------------------------
# Files
# ----------------------------------------------------------------------------
def pack_word(samples):
    """Hex of a cpx_t [127:0] word, sample 127 first."""
    parts = np.empty((SAMPLES, 2), ">i2")
    parts[:, 0] = samples.real.astype(np.int64)
    parts[:, 1] = samples.imag.astype(np.int64)
    return parts[::-1].tobytes().hex()


def unpack_word(text):
    parts = np.frombuffer(bytes.fromhex(text), ">i2").reshape(SAMPLES, 2)[::-1].astype(np.int64)
    return parts[:, 0] + 1j * parts[:, 1]


def pack_side(word):
    value = 0
    for name, width in SIDE_FIELDS:
        value = (value << width) | (int(word[name]) & ((1 << width) - 1))
    return value


def unpack_side(value):
    fields = {}
    for name, width in reversed(SIDE_FIELDS):
        raw = value & ((1 << width) - 1)
        fields[name] = raw - (1 << width) if name == "mu" and raw >> (width - 1) else raw
        value >>= width
    return fields


def pack_cfg(en, xi, taps):
    value = (int(en) << 18) | (int(xi) & 0x3FFFF)
    for k in reversed(range(dm.TAPS)):
        value = (value << 16) | (int(taps[k]) & 0xFFFF)
    return value


def write_case(folder, stim):
    folder.mkdir(parents=True, exist_ok=True)
    words = len(stim["valid"])
    with open(folder / "dbp_in.txt", "w") as f:
        for w in range(words):
            side = pack_side({name: stim[name][w] for name, _ in SIDE_FIELDS})
            cfg = pack_cfg(stim["en"][w], stim["xi"][w], stim["taps"][w])
            f.write("%09x %041x %d %s %s\n" % (side, cfg, 0 if stim["in_reset"][w] else 1,
                                               pack_word(stim["x"][w]), pack_word(stim["y"][w])))
    (folder / "dbp_args.txt").write_text("+words=%d\n" % words)
    np.savez_compressed(folder / "stimulus.npz", **stim)


def read_dump(folder, words):
    side = np.zeros(words, np.int64)
    sat = np.zeros(words, np.int64)
    out_x = np.zeros((words, SAMPLES), np.complex128)
    out_y = np.zeros((words, SAMPLES), np.complex128)
    lines = (folder / "dbp_out.txt").read_text().splitlines()
    if len(lines) != words:
        raise ValueError("%d records for %d words" % (len(lines), words))
    for t, line in enumerate(lines):
        fields = line.split()
        if len(fields) != 4:
            raise ValueError("record %d: %d fields" % (t, len(fields)))
        side[t] = int(fields[0], 16)
        sat[t] = int(fields[1], 16)
        # A netlist run from unknown state shows unknown data until the first
        # word has crossed the unit, and no check reads those records
        if t < LATENCY:
            fields[2:] = [UNKNOWN_DIGITS.sub("0", field) for field in fields[2:]]
        out_x[t] = unpack_word(fields[2])
        out_y[t] = unpack_word(fields[3])
    return side, sat, out_x, out_y


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
class Result:
    def __init__(self, case):
        self.case = case
        self.failures = []
        self.notes = []
        self.phase_bins = 0

    def check(self, name, ok, text):
        line = "%s %s: %s" % (self.case, name, text)
        if ok:
            self.notes.append("  pass " + line)
        else:
            self.failures.append("  FAIL " + line)


def sqnr_db(ref, out):
    noise = np.sum(np.abs(out - ref) ** 2)
    power = np.sum(np.abs(ref) ** 2)
    if noise == 0:
        return np.inf
    return 10 * np.log10(power / noise)


def discarded_words(in_reset, words):
    """Words that a reset line meets between their entry and their record."""
    out = np.zeros(words, bool)
    lines = np.flatnonzero(in_reset)
    for w in range(words):
        t = w + LATENCY
        out[w] = bool(np.any((lines >= w) & (lines <= t - 1)))
    return out


def check_case(case, folder):
    stim = dict(np.load(folder / "stimulus.npz"))
    words = len(stim["valid"])
    if stim["x"].shape[1] != SAMPLES:
        raise ValueError("stimulus of %d samples a word, %d expected" % (stim["x"].shape[1],
                                                                     SAMPLES))
    exp = dm.run(stim)
    side, sat, out_x, out_y = read_dump(folder, words)
    r = Result(case)

    in_side = np.array([pack_side({name: stim[name][w] for name, _ in SIDE_FIELDS})
                        for w in range(words)], np.int64)
    lost = discarded_words(stim["in_reset"], words)
    valid = (stim["valid"] == 1) & (stim["in_reset"] == 0)
    leaving = np.arange(words - LATENCY)           # words with a record
    kept = leaving[~lost[leaving]]
    dropped = leaving[lost[leaving]]
    records_kept = kept + LATENCY
    records_dropped = dropped + LATENCY

    # Sideband and latency
    mismatch = np.flatnonzero(side[records_kept] != in_side[kept])
    r.check("sideband", mismatch.size == 0,
            "%d of %d words at %d clocks%s" % (kept.size - mismatch.size, kept.size, LATENCY,
                                               first_word(kept, mismatch, in_side, side)))
    valid_seen = (side >> (SIDE_W - 1)) & 1
    dropped_valid = np.flatnonzero(valid_seen[records_dropped] != 0)
    r.check("reset_valid", dropped_valid.size == 0,
            "%d words met by a reset leave invalid%s" % (
                dropped.size, "" if dropped_valid.size == 0 else
                ", word %d leaves valid" % dropped[dropped_valid[0]]))
    early = np.flatnonzero(valid_seen[:LATENCY] != 0)
    r.check("start_valid", early.size == 0, "no valid mark in the first %d records" % LATENCY)
    lags = lag_matches(in_side, side, kept)
    r.check("latency", lags == [LATENCY], "sideband matches at lags %s" % lags)

    # Saturation event
    known = kept[exp["event_known"][kept]]
    wrong = np.flatnonzero(sat[known + LATENCY] != exp["event"][known])
    r.check("out_sat", wrong.size == 0,
            "%d pulses expected, %d records right of %d%s" % (
                int(exp["event"][known].sum()), known.size - wrong.size, known.size,
                "" if wrong.size == 0 else ", word %d expected %d, seen %d" % (
                    known[wrong[0]], exp["event"][known[wrong[0]]], sat[known[wrong[0]] + LATENCY])))
    stray = np.flatnonzero(sat[records_dropped] != 0)
    r.check("out_sat_reset", stray.size == 0, "no pulse for %d words met by a reset" % dropped.size)

    # Bypass
    bypass = kept[stim["en"][kept] == 0]
    diff = np.flatnonzero(np.any(out_x[bypass + LATENCY] != stim["x"][bypass], axis=1)
                          | np.any(out_y[bypass + LATENCY] != stim["y"][bypass], axis=1))
    r.check("bypass", diff.size == 0,
            "%d disabled words bit for bit (%d invalid)%s" % (
                bypass.size - diff.size, int(np.sum(~valid[bypass])),
                "" if diff.size == 0 else ", word %d differs" % bypass[diff[0]]))

    # Rotation
    turned = kept[(stim["en"][kept] == 1) & valid[kept]]
    if turned.size:
        ref = np.concatenate([exp["out_x"][turned].reshape(-1), exp["out_y"][turned].reshape(-1)])
        got = np.concatenate([out_x[turned + LATENCY].reshape(-1),
                              out_y[turned + LATENCY].reshape(-1)])
        source = np.concatenate([stim["x"][turned].reshape(-1), stim["y"][turned].reshape(-1)])
        phi = np.concatenate([exp["phi"][turned].reshape(-1)] * 2)
        total = sqnr_db(ref, got)
        r.check("sqnr", total >= SQNR_MIN_DB,
                "%.1f dB over %d enabled valid words (limit %.0f dB)" % (total, turned.size,
                                                                         SQNR_MIN_DB))
        check_phi_bins(r, ref, got, phi)
        check_phase(r, source, ref, got, phi, turned)
    return r, exp, stim, sat


def first_word(kept, mismatch, in_side, side):
    if mismatch.size == 0:
        return ""
    w = kept[mismatch[0]]
    return ", word %d: expected %s, seen %s" % (w, unpack_side(in_side[w]),
                                                unpack_side(side[w + LATENCY]))


def lag_matches(in_side, side, kept):
    """Lags at which every kept word's sideband is found in the dump."""
    words = len(in_side)
    matches = []
    for lag in range(LAG_SEARCH + 1):
        sel = kept[kept + lag < words]
        if sel.size and np.all(side[sel + lag] == in_side[sel]):
            matches.append(lag)
    return matches


def check_phi_bins(r, ref, got, phi):
    """SQNR in each sixteenth of the turn with enough samples."""
    worst = np.inf
    checked = 0
    for b in range(PHI_BINS):
        sel = (phi >> (dm.PHASE_W - 4)) == b
        if np.count_nonzero(sel) < PHI_BIN_SAMPLES:
            continue
        checked += 1
        worst = min(worst, sqnr_db(ref[sel], got[sel]))
    text = "%d of %d phase bins held %d samples" % (checked, PHI_BINS, PHI_BIN_SAMPLES)
    if checked:
        text += ", worst %.1f dB" % worst
    r.check("sqnr_per_phase", checked == 0 or worst >= SQNR_MIN_DB, text)
    r.phase_bins = checked


def check_phase(r, source, ref, got, phi, turned):
    """The phase of out over in on large samples against PHI."""
    magnitude = np.abs(source)
    clipped = (np.abs(ref.real) >= dm.SAMPLE_MAX) | (np.abs(ref.imag) >= dm.SAMPLE_MAX)
    sel = (magnitude >= PHASE_MIN_MAGNITUDE) & ~clipped
    seen = np.angle(got[sel] * np.conj(source[sel]))
    expected = 2 * np.pi * phi[sel] / dm.TURN
    error = np.angle(np.exp(1j * (seen - expected)))
    limit = PHASE_TOLERANCE + 1.0 / magnitude[sel]
    bad = np.flatnonzero(np.abs(error) > limit)
    text = "%d large samples, largest error %.2e rad" % (sel.sum(), np.abs(error).max()
                                                         if sel.any() else 0.0)
    if bad.size:
        index = np.flatnonzero(sel)[bad[0]]
        word = turned[(index % (turned.size * SAMPLES)) // SAMPLES]
        text += ", %d over the limit, first word %d sample %d: PHI %d, seen %.0f" % (
            bad.size, word, index % SAMPLES, phi[index],
            (seen[bad[0]] / (2 * np.pi) * dm.TURN) % dm.TURN)
    r.check("phase", sel.sum() > 0 and bad.size == 0, text)


# ----------------------------------------------------------------------------
# Case content
# ----------------------------------------------------------------------------
# Each case must have produced what it was written for, so that a check
# above can fail on it. The counts are taken from the model.
def check_content(r, case, exp, stim, sat):
    valid = (stim["valid"] == 1) & (stim["in_reset"] == 0)
    enabled = (stim["en"] == 1) & valid
    sat_words = exp["saturated"].any(axis=1) & valid
    if case == "nominal" and SAMPLES == dm.SAMPLES:
        r.check("content", r.phase_bins == PHI_BINS,
                "%d of %d phase bins checked" % (r.phase_bins, PHI_BINS))
    if case == "limits":
        phi = exp["phi"][enabled]
        r.check("content", np.unique(phi >> 12).size == 16 and sat_words.any(),
                "PHI in all sixteenths of the turn, %d saturated words" % sat_words.sum())
    if case == "saturation":
        pulses = int(exp["event"].sum())
        silent = int(np.sum(sat_words & (stim["en"] == 0)))
        r.check("content", pulses >= 12 and silent > 0 and np.any(exp["q"] == dm.Q_MIN),
                "%d pulses, %d saturated disabled words, negative saturation" % (pulses, silent))
    if case == "reset":
        r.check("content", int(stim["in_reset"].sum()) > 3 and np.any(exp["qbar_after"] != 0),
                "%d reset lines" % stim["in_reset"].sum())
    if case == "invalid":
        r.check("content", int(np.sum(~valid)) > 100, "%d invalid words" % np.sum(~valid))
    if case == "mean_range":
        qbar = exp["qbar_after"]
        r.check("content", qbar.max() > 1 << 26 and qbar.min() < -(1 << 26),
                "QBAR from %d to %d, 2^27 is %d" % (qbar.min(), qbar.max(), 1 << 27))
    if case == "enable":
        r.check("content", np.any(stim["en"] == 0) and np.any(enabled),
                "%d enabled and %d disabled words" % (enabled.sum(), np.sum(stim["en"] == 0)))


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------
def main():
    global SAMPLES
    args = sys.argv[1:]
    if len(args) >= 4 and args[2] == "--samples":
        SAMPLES = int(args[3])
        args = args[:2] + args[4:]
    if len(args) < 2 or args[0] not in ("gen", "check"):
        print("usage: dbp_test.py gen|check DIR [--samples N] [CASE ...]", file=sys.stderr)
        return 2
    root = pathlib.Path(args[1])
    names = args[2:] or list(CASES)
    for name in names:
        if name not in CASES:
            print("unknown case %s" % name, file=sys.stderr)
            return 2
    if args[0] == "gen":
        for index, name in enumerate(CASES):
            if name in names:
                stream = CASES[name](np.random.default_rng(SEED + index))
                stream.flush()
                write_case(root / name, stream.arrays())
        return 0
    # A dump that cannot be read is an error of the run, not a failed check
    failed = False
    broken = False
    for name in names:
        try:
            r, exp, stim, sat = check_case(name, root / name)
            check_content(r, name, exp, stim, sat)
        except (OSError, ValueError) as error:
            print("  ERROR %s: %s" % (name, error))
            broken = True
            continue
        print("\n".join(r.notes + r.failures))
        failed = failed or bool(r.failures)
    print("dbp check: %s" % ("ERROR" if broken else "FAIL" if failed else "PASS"))
    return 2 if broken else 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

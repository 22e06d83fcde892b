#!/usr/bin/env python3
# ============================================================================
# scan_cases.py
# Stimulus and expected results of the pilot scan testbench
# ============================================================================
# Usage: scan_cases.py OUT_DIR [--quick]
#
# Writes OUT_DIR/stimulus.txt and OUT_DIR/expected.txt. Every expected value
# comes from the scan of the pilot unit reference model, fed with the same
# words. Stimulus records:
#   C spacing seq_x seq_y          settings of the words that follow
#   W flags position slot n s...   one word, n candidate symbols in lane order
#   X cycles                       reset held for that many clocks
# flags: 0 valid, 1 scan, 2 dwell first, 3 dwell last, 4 scan first, 5 scan last.
# Expected records, by the clock of the word at the scan's input:
#   D clock magnitude sum winner   result of a dwell whose last word was at clock
#   R clock pass sequence shift position   result of a scan

import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import pilot_ref as ref  # noqa: E402
import pilot_stim as stim  # noqa: E402

SEQ_X, SEQ_Y = stim.reset_sequences()
SYMBOLS = ref.SYMBOLS
FLAG_VALID = 1
FLAG_SCAN = 2
FLAG_DWELL_FIRST = 4
FLAG_DWELL_LAST = 8
FLAG_SCAN_FIRST = 16
FLAG_SCAN_LAST = 32

# Clocks from a word at the input to its dwell result and its scan result
DWELL_RESULT_DELAY = 11
SCAN_RESULT_DELAY = 13

# rms noise of each component at Es/N0 = 10 dB, unit signal power
NOISE_10DB = math.sqrt(0.5 / 10.0)


def spacing_code(p):
    return int(math.log2(p)) - 4


def pack_symbol(re, im):
    return ((int(re) & 0xFFFF) << 16) | (int(im) & 0xFFFF)


class Bench:
    """Words in clock order and the results that the model expects."""

    def __init__(self, rng):
        self.rng = rng
        self.clock = 0
        self.lines = []
        self.dwells = []
        self.scans = []
        self.settings = None
        self.names = []

    def _settings(self, p, seq_x, seq_y):
        key = (spacing_code(p), seq_x, seq_y)
        if key != self.settings:
            self.lines.append("C %x %032x %032x" % key)
            self.settings = key

    def idle(self, count):
        """Words outside a scan, with random marks that must be ignored."""
        for _ in range(count):
            flags = int(self.rng.integers(0, 64)) & ~FLAG_SCAN
            self.lines.append("W %x %x %x 0" % (flags, int(self.rng.integers(0, 64)),
                                                 int(self.rng.integers(0, 64))))
            self.clock += 1

    def reset(self, cycles):
        """Reset for some clocks, dropping every result still in flight."""
        self.lines.append("X %d" % cycles)
        self.dwells = [d for d in self.dwells if d[0] + DWELL_RESULT_DELAY < self.clock]
        self.scans = [s for s in self.scans if s[0] + SCAN_RESULT_DELAY < self.clock]
        self.clock += cycles
        self.settings = None

    def scan(self, name, p, d, symbols, valid=None, seq_x=SEQ_X, seq_y=SEQ_Y, stop=None):
        """One scan from the next clock on.

        symbols(v, k) gives the 64 (re, im) symbols of word k of the scan,
        clock v. valid(k) marks word k valid. stop ends the scan after that
        many words, as an abandoned scan. Returns the model's result."""
        cfg = ref.PilotCfg.make(spacing_p=p, dwell_d=d, seq_x=seq_x, seq_y=seq_y)
        self._settings(p, seq_x, seq_y)
        start = self.clock
        model = ref._Scan(start, cfg)
        dwell_words = d * p
        words = dwell_words * p
        per_word = SYMBOLS // p
        self.names.append(name)
        for k in range(words if stop is None else stop):
            v = self.clock
            dwell = k // dwell_words
            flags = FLAG_SCAN
            is_valid = True if valid is None else bool(valid(k))
            if is_valid:
                flags |= FLAG_VALID
            if k % dwell_words == 0:
                flags |= FLAG_DWELL_FIRST
            if k % dwell_words == dwell_words - 1:
                flags |= FLAG_DWELL_LAST
            if dwell == 0:
                flags |= FLAG_SCAN_FIRST
            if k == words - 1:
                flags |= FLAG_SCAN_LAST
            re, im = symbols(v, k)
            re = np.asarray(re, np.int64)
            im = np.asarray(im, np.int64)
            slot = (v * per_word) % ref.SEQ_LENGTH
            lanes = [pack_symbol(re[dwell + t * p], im[dwell + t * p]) for t in range(per_word)]
            self.lines.append("W %x %x %x %d %s" % (flags, dwell, slot, per_word,
                                                     " ".join("%08x" % s for s in lanes)))
            before = len(model.dwells)
            model.feed(v, re, im, is_valid)
            if len(model.dwells) > before:
                result = model.dwells[-1]
                self.dwells.append((v, result.magnitude, result.total, result.winner))
            self.clock += 1
        if stop is not None:
            return None
        result = model.result()
        self.scans.append((self.clock - 1, int(result.passed), result.sequence, result.shift,
                           result.position))
        return result

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        (out / "stimulus.txt").write_text("\n".join(self.lines) + "\nE\n")
        records = ["D %d %x %x %x" % item for item in self.dwells]
        records += ["R %d %d %d %x %x" % item for item in self.scans]
        (out / "expected.txt").write_text("\n".join(records) + "\nE\n")


# ----------------------------------------------------------------------------
# Symbol sources
# ----------------------------------------------------------------------------
def received(rng, p, d, position, sequence, shift, start, noise=NOISE_10DB, gain=1.0,
             offset=1e-5, pilots=True):
    """Symbols of a scan on a link with pilots at one position.

    The pilot in slot m of the unit carries symbol (m + shift) of the
    sequence, for a scan whose first word is at clock start."""
    words = d * p * p
    per_word = SYMBOLS // p
    tracks = []
    if pilots:
        tracks.append(stim.PilotTrack(p, position, sequence,
                                      (shift + start * per_word) % ref.SEQ_LENGTH))
    tx, _, _ = stim.transmit(rng, words, tracks)
    rx = stim.channel(rng, tx, phase=float(rng.random()), offset=offset, noise=noise, gain=gain)
    re, im = stim.quantize(rx)
    return re.reshape(words, SYMBOLS), im.reshape(words, SYMBOLS)


def from_arrays(re, im):
    return lambda v, k: (re[k], im[k])


def candidates(p, d, values):
    """Words whose candidates in dwell order are values[dwell][u], zero elsewhere."""
    per_word = SYMBOLS // p

    def symbols(v, k):
        re = np.zeros(SYMBOLS, np.int64)
        im = np.zeros(SYMBOLS, np.int64)
        dwell = k // (d * p)
        row = values.get(dwell)
        if row is not None:
            first = (k % (d * p)) * per_word
            for t in range(per_word):
                re[dwell + t * p] = row[first + t][0]
                im[dwell + t * p] = row[first + t][1]
        return re, im
    return symbols


def turns_of(sequence):
    """Quarter turns of conj(d[i]) of a sequence, independent of the model's tables."""
    out = []
    for i in range(ref.SEQ_LENGTH):
        now = (sequence >> (2 * i)) & 3
        before = (sequence >> (2 * ((i - 1) % ref.SEQ_LENGTH))) & 3
        quadrant = [0, 1, 3, 2]
        out.append((quadrant[before] - quadrant[now]) % 4)
    return out


def turn(value, quarter):
    re, im = value
    for _ in range(quarter % 4):
        re, im = -im, re
    return re, im


# ----------------------------------------------------------------------------
# Directed dwell contents
# ----------------------------------------------------------------------------
def placed_products(count, products):
    """Candidates whose differential products are exactly the given values.

    Each product sits on a triplet (4096, x, 0): the product of x with 4096
    is x exactly, and the zeros make the products around it zero. Returns
    the candidates and the index of each product's candidate."""
    row = [(0, 0)] * count
    where = []
    for k, value in enumerate(products):
        row[3 * k] = (4096, 0)
        row[3 * k + 1] = value
        where.append(3 * k + 1)
    return row, where


def dwell_slots(start, p, d, dwell, count):
    """Slots of the candidates of one dwell of a scan that starts at clock start."""
    per_word = SYMBOLS // p
    return [(per_word * (start + dwell * d * p) + u) % ref.SEQ_LENGTH for u in range(count)]


REAL_OF_TURN = np.array([1, 0, -1, 0], np.int64)
IMAG_OF_TURN = np.array([0, 1, 0, -1], np.int64)


def correlators(row, slots, turns):
    """Correlators of a row of candidates, written from the unit document
    for the search of directed cases. Returns real and imaginary parts, each
    of shape (2, 64)."""
    acc_re = np.zeros((2, ref.SEQ_LENGTH), np.int64)
    acc_im = np.zeros((2, ref.SEQ_LENGTH), np.int64)
    shifts = np.arange(ref.SEQ_LENGTH)
    for u in range(1, len(row)):
        ar, ai = row[u]
        br, bi = row[u - 1]
        cr = max(-32768, min(32767, (ar * br + ai * bi + 2048) >> 12))
        ci = max(-32768, min(32767, (ai * br - ar * bi + 2048) >> 12))
        if cr == 0 and ci == 0:
            continue
        t = turns[:, (slots[u] + shifts) % ref.SEQ_LENGTH]
        acc_re += cr * REAL_OF_TURN[t] - ci * IMAG_OF_TURN[t]
        acc_im += cr * IMAG_OF_TURN[t] + ci * REAL_OF_TURN[t]
    return acc_re, acc_im


def magnitudes(acc_re, acc_im):
    a = np.abs(acc_re)
    b = np.abs(acc_im)
    return np.maximum(a, b) + (3 * np.minimum(a, b)) // 8


def dwell_scores(row, slots, turns):
    return magnitudes(*correlators(row, slots, turns)).reshape(-1)


def peak_row(rng, slots, turns, target):
    """A dwell whose best correlator gives 128 * mag - 5 * S = target.

    Aligned products make one correlator stand out, and a grid over a change
    of the last product finds the exact balance."""
    count = len(slots)
    limit = count // 3
    extras = np.arange(-400, 401)
    for attempt in range(400):
        aligned = int(rng.integers(limit // 3, limit + 1))
        level = int(rng.integers(500, 3000))
        q = int(rng.integers(0, 2))
        s = int(rng.integers(0, ref.SEQ_LENGTH))
        products = [turn((level, 0), -int(turns[q][(slots[3 * k + 1] + s) % ref.SEQ_LENGTH]))
                    for k in range(aligned)]
        row, where = placed_products(count, products)
        base_re, base_im = correlators(row, slots, turns)
        base = magnitudes(base_re, base_im)
        balance = ref.PEAK_CORRELATORS * int(base.max()) - ref.PILOT_PEAK_FACTOR * int(base.sum())
        if abs(balance - target) > 40 * level:
            continue
        t = turns[:, (slots[where[-1]] + np.arange(ref.SEQ_LENGTH)) % ref.SEQ_LENGTH]
        c0 = REAL_OF_TURN[t].reshape(-1)
        c1 = IMAG_OF_TURN[t].reshape(-1)
        base_re = base_re.reshape(-1)
        base_im = base_im.reshape(-1)
        for ex in extras:
            acc_re = base_re[None, :] + ex * c0[None, :] - extras[:, None] * c1[None, :]
            acc_im = base_im[None, :] + ex * c1[None, :] + extras[:, None] * c0[None, :]
            mags = magnitudes(acc_re, acc_im)
            diff = ref.PEAK_CORRELATORS * mags.max(axis=1) - ref.PILOT_PEAK_FACTOR * mags.sum(axis=1)
            hits = np.flatnonzero(diff == target)
            if len(hits):
                ey = int(extras[hits[0]])
                last = products[-1]
                row[where[-1]] = (last[0] + int(ex), last[1] + ey)
                return row
    raise RuntimeError("no dwell found for the peak test at %d" % target)


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
def expect(result, name, passed=None, position=None, sequence=None, shift=None):
    """Checks that a stimulus does what its case intends, by the model."""
    wanted = dict(passed=passed, position=position, sequence=sequence, shift=shift)
    for key, value in wanted.items():
        if value is not None and getattr(result, key) != value:
            raise RuntimeError("case %s: model gives %s = %s, the case intends %s"
                               % (name, key, getattr(result, key), value))


def link_scans(bench, rng, p, d, positions, noise=NOISE_10DB):
    for o in positions:
        q = int(rng.integers(0, 2))
        shift = int(rng.integers(0, ref.SEQ_LENGTH))
        if o == 0:
            shift = 0
        elif o == p - 1:
            shift = ref.SEQ_LENGTH - 1
        sequence = SEQ_Y if q else SEQ_X
        name = "link P%d D%d position %d sequence %d shift %d" % (p, d, o, q, shift)
        re, im = received(rng, p, d, o, sequence, shift, bench.clock, noise=noise)
        result = bench.scan(name, p, d, from_arrays(re, im))
        expect(result, name, True, o, q, shift)
        bench.idle(int(rng.integers(0, 4)))


def build(quick):
    rng = np.random.default_rng(20261221)
    bench = Bench(rng)
    bench.idle(3)

    # Every position at each spacing, both sequences, shifts 0 and 63 among them
    link_scans(bench, rng, 16, 1, range(16))
    link_scans(bench, rng, 32, 1, range(32) if not quick else [0, 7, 31])
    link_scans(bench, rng, 64, 1, range(64) if not quick else [0, 40, 63])

    # Longer dwells, and full-scale pilots whose correlators reach the widths
    link_scans(bench, rng, 32, 2, [int(rng.integers(0, 32))])
    name = "full-scale pilots P16 D8"
    re, im = received(rng, 16, 8, 9, SEQ_Y, 33, bench.clock, noise=0.0, gain=7.9, offset=0.0)
    result = bench.scan(name, 16, 8, from_arrays(re, im))
    expect(result, name, True, 9, 1, 33)
    if max(int(np.abs(re).max()), int(np.abs(im).max())) < 32000 or result.magnitude < (1 << 23):
        raise RuntimeError("case %s does not reach full scale" % name)

    # Invalid words inside dwells
    for p, d, fraction in ((16, 2, 0.25), (32, 2, 0.3)):
        o = int(rng.integers(0, p))
        shift = int(rng.integers(0, ref.SEQ_LENGTH))
        flags = rng.random(d * p * p) >= fraction
        name = "invalid words P%d D%d" % (p, d)
        re, im = received(rng, p, d, o, SEQ_X, shift, bench.clock)
        result = bench.scan(name, p, d, from_arrays(re, im), valid=lambda k, f=flags: f[k])
        expect(result, name, True, o, 0, shift)
        bench.idle(2)

    # Links without pilots
    for p in (16, 64):
        name = "no pilots P%d" % p
        re, im = received(rng, p, 1, 0, SEQ_X, 0, bench.clock, pilots=False)
        result = bench.scan(name, p, 1, from_arrays(re, im))
        expect(result, name, passed=False)
        bench.idle(1)

    # Other sequences, taken from the stimulus random stream
    seq_x = int(rng.integers(0, 1 << 62)) << 66 | int(rng.integers(0, 1 << 62)) << 2 | 1
    seq_y = int(rng.integers(0, 1 << 62)) << 66 | int(rng.integers(0, 1 << 62)) << 2 | 2
    name = "other sequences P16"
    re, im = received(rng, 16, 1, 5, seq_y, 12, bench.clock, noise=0.1)
    result = bench.scan(name, 16, 1, from_arrays(re, im), seq_x=seq_x, seq_y=seq_y)
    expect(result, name, True, 5, 1, 12)

    # Products at both saturation limits of C and just inside them. With the
    # reference 4096 + 4096j, C is (ar + ai, ai - ar) exactly.
    row = [(0, 0)] * 64
    values = [(16384, 16384), (-16384, -16385), (-16384, 16384), (16384, -16385),
              (16383, 16384), (-16384, -16384), (16384, -16384), (-16385, 16384)]
    for k, value in enumerate(values):
        row[3 * k] = (4096, 4096)
        row[3 * k + 1] = value
    bench.scan("saturation limits", 16, 1, candidates(16, 1, {4: row}))
    bench.idle(1)

    # Ties: all zero, the 128 correlators of one product, and equal dwells
    name = "all zero"
    result = bench.scan(name, 16, 1, candidates(16, 1, {}))
    expect(result, name, False, 0, 0, 0)
    bench.idle(2)
    name = "one product in dwell 6"
    row, _ = placed_products(64, [(-3000, 1234)])
    result = bench.scan(name, 16, 1, candidates(16, 1, {6: row}))
    expect(result, name, False, 6, 0, 0)
    tie_scans(bench, rng)

    # Peak test at its boundary, one dwell of P = 16 and D = 2 at position 11
    turns = np.array([turns_of(SEQ_X), turns_of(SEQ_Y)])
    for target in (0, 1, -1, 2):
        slots = dwell_slots(bench.clock, 16, 2, 11, 128)
        row = peak_row(rng, slots, turns, target)
        name = "peak test 128 mag - 5 S = %d" % target
        result = bench.scan(name, 16, 2, candidates(16, 2, {11: row}))
        expect(result, name, passed=target > 0, position=11)
        if 128 * result.magnitude - 5 * result.total != target:
            raise RuntimeError("case %s: model gives %d" % (name,
                               128 * result.magnitude - 5 * result.total))

    # Abandoned scans, the second starting at once, then back-to-back scans
    re, im = received(rng, 16, 1, 3, SEQ_X, 5, bench.clock)
    bench.scan("abandoned in dwell 5", 16, 1, from_arrays(re, im), stop=5 * 16 + 7)
    bench.idle(2)
    re, im = received(rng, 32, 1, 30, SEQ_Y, 40, bench.clock)
    bench.scan("abandoned at its last word", 32, 1, from_arrays(re, im), stop=32 * 32 - 1)
    link_scans(bench, rng, 16, 1, [14])
    re, im = received(rng, 16, 1, 2, SEQ_Y, 9, bench.clock)
    result = bench.scan("back to back 1", 16, 1, from_arrays(re, im))
    expect(result, "back to back 1", True, 2, 1, 9)
    re, im = received(rng, 16, 1, 13, SEQ_X, 60, bench.clock)
    result = bench.scan("back to back 2", 16, 1, from_arrays(re, im))
    expect(result, "back to back 2", True, 13, 0, 60)

    # Reset in mid-dwell and between a scan's last word and its result, each
    # followed by a scan that starts in the first clock after the release
    re, im = received(rng, 16, 1, 4, SEQ_X, 4, bench.clock)
    bench.scan("reset in dwell 9", 16, 1, from_arrays(re, im), stop=9 * 16 + 3)
    bench.reset(3)
    link_scans(bench, rng, 16, 1, [8])
    re, im = received(rng, 16, 1, 1, SEQ_Y, 17, bench.clock)
    bench.scan("reset before its result", 16, 1, from_arrays(re, im))
    bench.reset(1)
    link_scans(bench, rng, 16, 1, [15])
    bench.idle(20)
    return bench


def tie_scans(bench, rng):
    """Winner ties between correlators at a nonzero index, and between dwells."""
    turns = np.array([turns_of(SEQ_X), turns_of(SEQ_Y)])
    slots = dwell_slots(bench.clock, 16, 1, 2, 64)
    for attempt in range(10000):
        products = [(int(rng.integers(-3, 4)) * 1000, int(rng.integers(-3, 4)) * 1000)
                    for _ in range(3)]
        row, _ = placed_products(64, products)
        mags = dwell_scores(row, slots, turns)
        top = np.flatnonzero(mags == mags.max())
        if mags.max() > 0 and len(top) >= 2 and top[0] > 0:
            break
    else:
        raise RuntimeError("no tie between correlators found")
    name = "tie between correlators %s" % list(top[:4])
    result = bench.scan(name, 16, 1, candidates(16, 1, {2: row}))
    expect(result, name, position=2, sequence=int(top[0]) // 64, shift=int(top[0]) % 64)

    # Dwells 3 and 7 hold the same products, so their winners tie and the
    # earlier dwell stays the best
    row = placed_products(64, [(5000, -700), (-2500, 2500), (300, 4000), (1000, 1000)])[0]
    weak = placed_products(64, [(1000, 0), (0, 900)])[0]
    name = "tie between dwells 3 and 7"
    result = bench.scan(name, 16, 1, candidates(16, 1, {1: weak, 3: row, 7: row, 12: weak}))
    expect(result, name, position=3)
    if result.dwells[3].magnitude != result.dwells[7].magnitude:
        raise RuntimeError("case %s: dwells 3 and 7 do not tie" % name)
    bench.idle(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--quick", action="store_true")
    args = parser.parse_args()
    bench = build(args.quick)
    bench.write(args.out)
    print("scan_cases: %d scans, %d results, %d dwells, %d clocks"
          % (len(bench.names), len(bench.scans), len(bench.dwells), bench.clock))


if __name__ == "__main__":
    main()

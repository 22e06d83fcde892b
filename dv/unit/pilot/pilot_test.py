#!/usr/bin/env python3
# ============================================================================
# pilot_test.py
# Pilot unit test scenarios, vectors and cover check
# ============================================================================
"""Usage: pilot_test.py list --set unit|long
       pilot_test.py gen --scenario NAME --dir BUILD
       pilot_test.py cover --set unit|long --dir BUILD [--source tb|model]"""

import argparse
import inspect
import math
import pathlib
import re
import sys
from dataclasses import dataclass, field, replace
from typing import Callable, List

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import pilot_ref as ref  # noqa: E402
import pilot_stim as stim  # noqa: E402

SYMBOLS = ref.SYMBOLS
LAT = ref.LAT_PILOT
GAP = 24
SEQ_X, SEQ_Y = stim.reset_sequences()

# Sideband packing of side_t, most significant field first
SIDE_FIELDS = (("valid", 1), ("first", 1), ("fft_shift", 10), ("ifft_shift", 10),
               ("modulation", 1), ("mu", 12), ("grad_pos", 4))
SIDE_W = sum(width for _, width in SIDE_FIELDS)
INFO_W = ref.INFO_BITS
CFG_W = ref.CFG_BITS


class ScenarioError(Exception):
    pass


def claim(condition, message):
    if not condition:
        raise ScenarioError(message)


# ----------------------------------------------------------------------------
# Stimulus segments
# ----------------------------------------------------------------------------
@dataclass
class Segment:
    """Words driven after a reset of reset_clocks clocks. The model runs each
    segment from its own reset, and the words still in the unit at the next
    reset never leave."""
    reset_clocks: int
    words: List[ref.InWord]
    checks: List[Callable] = field(default_factory=list)


def acquisition(restart, cfg):
    return restart + 2 * GAP + cfg.d * cfg.p ** 2 + cfg.p - 1


def reach(p, m):
    """Residual offset in turns per symbol at which every pilot fails."""
    return 1.0 / (2 * max(m + 1, 2) * p)


def side_words(rng, valid):
    sides = []
    for v in valid:
        value = 0
        for name, width in SIDE_FIELDS:
            item = int(v) if name == "valid" else int(rng.integers(0, 1 << width))
            value = (value << width) | item
        sides.append(value)
    return sides


def stream(seed, cfgs, count, tracks_x, tracks_y, modulation="qpsk", phase=(0.1, -0.3),
           offset=0.0, noise=0.0, valid=None, extra=None, level=1.0):
    """Input words of a link with pilots, and the transmitted symbols."""
    rng = np.random.default_rng(seed)
    tx_x, _, _ = stim.transmit(rng, count, tracks_x, modulation)
    tx_y, _, _ = stim.transmit(rng, count, tracks_y, modulation)
    if extra is not None:
        extra(tx_x, tx_y)
    rx_x = stim.channel(rng, tx_x, phase[0], offset, noise, level)
    rx_y = stim.channel(rng, tx_y, phase[1], offset, noise, level)
    if valid is None:
        valid = np.ones(count, bool)
    if isinstance(cfgs, list) and len(cfgs) < count:
        cfgs = cfgs + [cfgs[-1]] * (count - len(cfgs))
    words = stim.make_words(rx_x, rx_y, cfgs, valid, rng.integers(0, ref.TURN, count * SYMBOLS))
    for word, side in zip(words, side_words(rng, valid)):
        word.side = side
    return words


def random_stream(seed, cfgs, count, valid_fraction=1.0, full_scale=True):
    rng = np.random.default_rng(seed)
    if isinstance(cfgs, ref.PilotCfg):
        cfgs = [cfgs] * count
    words = []
    low, high = (ref.SAMPLE_MIN, ref.SAMPLE_MAX) if full_scale else (-20000, 20000)
    valid = rng.random(count) < valid_fraction
    for w, side in enumerate(side_words(rng, valid)):
        sym = rng.integers(low, high + 1, (4, SYMBOLS))
        words.append(ref.InWord.make((sym[0], sym[1]), (sym[2], sym[3]), valid=valid[w],
                                     cfg=cfgs[w], phase=rng.integers(0, ref.TURN, SYMBOLS),
                                     side=side))
    return words


def schedule(stages):
    """Settings per word from (cfg, words) stages."""
    cfgs = []
    for cfg, count in stages:
        cfgs += [cfg] * count
    return cfgs


def first(out, pol, state, start=0):
    for o in out[start:]:
        if o.info[pol].state == state:
            return o.word
    return None


def locks_at(pol, word, cfg_note=""):
    def check(out):
        got = first(out, pol, ref.PILOT_LOCKED, max(0, word - 1))
        claim(got == word and out[word - 1].info[pol].state != ref.PILOT_LOCKED,
              f"pol {pol} first LOCKED word {got}, expected {word} {cfg_note}")
    return check


def never_locks(pol, start, stop):
    def check(out):
        claim(all(o.info[pol].state != ref.PILOT_LOCKED for o in out[start:stop]),
              f"pol {pol} locked between words {start} and {stop}")
    return check


def state_at(pol, word, state):
    def check(out):
        claim(out[word].info[pol].state == state,
              f"pol {pol} word {word} state {out[word].info[pol].state}, expected {state}")
    return check


# ----------------------------------------------------------------------------
# Scenarios, pass-through
# ----------------------------------------------------------------------------
def sc_passthrough():
    """Pilot mode off, then on without pilots: every word bit for bit."""
    off = ref.PilotCfg.make(en=0, spacing_p=16, dwell_d=1, half_window=1)
    on = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1)
    cfgs = schedule([(off, 60), (on, 400), (off, 30), (on, 60)])
    words = random_stream(31, cfgs, len(cfgs), valid_fraction=0.7)

    def unchanged(out):
        for o in out:
            w = words[o.word]
            claim(np.array_equal(o.x_re, w.x_re) and np.array_equal(o.y_im, w.y_im)
                  and np.array_equal(o.phase[0], w.phase) and np.array_equal(o.phase[1], w.phase),
                  f"word {o.word} changed")
        claim({o.info[0].state for o in out} == {ref.PILOT_OFF, ref.PILOT_SEARCH}, "states")
    return [Segment(4, words, [unchanged])]


# ----------------------------------------------------------------------------
# Scenarios, lock at every spacing and half-window
# ----------------------------------------------------------------------------
def lock_ladder(seed, p, half_windows, positions, shifts, modulation="ps16", noise=0.05,
                tail=40, spacing_codes=None, dwell=1, threshold=8):
    """One lock for each M in turn, each M a restart of both polarizations."""
    stages = []
    checks = []
    start = 0
    for index, m in enumerate(half_windows):
        cfg = ref.PilotCfg.make(spacing_p=p, dwell_d=dwell, half_window=m, threshold=threshold)
        if spacing_codes is not None:
            cfg = replace(cfg, spacing=spacing_codes[index])
        lock = acquisition(start, cfg)
        checks += [locks_at(0, lock, f"M {m}"), locks_at(1, lock, f"M {m}")]
        count = lock - start + tail
        stages.append((cfg, count))
        start += count
    cfgs = schedule(stages)
    # Residual at a third of the reach of the widest window, so every M holds its lock
    offset = 0.3 * reach(p, max(cfg.m for cfg, _ in stages))
    tracks_x = [stim.PilotTrack(p, positions[0], SEQ_X, shifts[0])]
    tracks_y = [stim.PilotTrack(p, positions[1], SEQ_Y, shifts[1])]
    words = stream(seed, cfgs, len(cfgs) + 2, tracks_x, tracks_y, modulation,
                   phase=(0.37, -0.21), offset=offset, noise=noise)
    return [Segment(3, words, checks)]


def sc_lock_p16():
    # First and last symbol of the word, frame start on the third pilot of a word
    return lock_ladder(41, 16, range(8), (0, 15), (2, 61))


def sc_lock_p32():
    return lock_ladder(42, 32, range(4), (31, 0), (63, 1))


def sc_lock_p64():
    # A spacing code of 3 acts as 2, and an M of 5 acts as the clamp of 1
    return lock_ladder(43, 64, (0, 5), (63, 0), (33, 0), spacing_codes=(2, 3))


def sc_lock_p64_d2():
    return lock_ladder(44, 64, (1,), (17, 40), (5, 60), dwell=2)


def sc_lock_p16_d8():
    return lock_ladder(45, 16, (3,), (9, 4), (13, 50), dwell=8, noise=0.155)


def sc_shifts():
    """Every shift of both sequences at P = 16, eight locks a segment."""
    segments = []
    for group in range(8):
        stages = []
        checks = []
        tracks_x = []
        tracks_y = []
        start = 0
        for k in range(8):
            shift = 8 * group + k
            cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1,
                                    threshold=8 if k % 2 else 9)
            lock = acquisition(start, cfg)
            tracks_x.append(stim.PilotTrack(16, (shift * 7) % 16, SEQ_X, shift, start_word=start))
            tracks_y.append(stim.PilotTrack(16, (shift * 5 + 3) % 16, SEQ_Y, 63 - shift,
                                            start_word=start))
            checks += [locks_at(0, lock), locks_at(1, lock)]
            stages.append((cfg, lock - start + 4))
            start += lock - start + 4
        cfgs = schedule(stages)
        words = stream(50 + group, cfgs, len(cfgs) + 2, tracks_x, tracks_y, "qpsk", noise=0.05)
        segments.append(Segment(2, words, checks))
    return segments


# ----------------------------------------------------------------------------
# Scenarios, scan
# ----------------------------------------------------------------------------
def sc_exchanged():
    """Exchanged outputs, then equal sequences that tie between correlators."""
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=3, threshold=8)
    same = replace(cfg, seq_y=SEQ_X)
    lock = acquisition(0, cfg)
    change = lock + 30
    relock = acquisition(change, same)
    cfgs = schedule([(cfg, change), (same, relock - change + 30)])
    tracks_x = [stim.PilotTrack(16, 2, SEQ_Y, 5), stim.PilotTrack(16, 7, SEQ_X, 12, change)]
    tracks_y = [stim.PilotTrack(16, 2, SEQ_X, 5), stim.PilotTrack(16, 7, SEQ_X, 12, change)]
    words = stream(61, cfgs, len(cfgs) + 2, tracks_x, tracks_y, "ps16", noise=0.05)

    def check(out):
        info = out[lock].info
        claim(info[0].sequence == 1 and info[1].sequence == 0, "outputs not exchanged")
        info = out[relock].info
        claim(info[0].sequence == 0 and info[1].sequence == 0, "tie not to the X sequence")
    return [Segment(2, words, [locks_at(0, lock), locks_at(1, lock), locks_at(0, relock),
                               locks_at(1, relock), check])]


def sc_dwell_tie():
    """The same pilots at positions 3 and 9 tie, and invalid words sit in dwells."""
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1)
    tracks = [stim.PilotTrack(16, 3, SEQ_X, 12)]

    def copy(tx_x, tx_y):
        for tx in (tx_x, tx_y):
            span = np.arange(len(tx) // 16) * 16
            tx[span + 9] = tx[span + 3]

    count = acquisition(0, cfg) + 30
    words = stream(62, cfg, count + 2, tracks, tracks, "qpsk", phase=(0.2, 0.2), extra=copy)

    def check(out, model=None):
        scan = model.scans(0)[0]
        claim(scan.dwells[3].magnitude == scan.dwells[9].magnitude, "dwells do not tie")
        claim(out[acquisition(0, cfg)].info[0].position == 3, "tie not to the first dwell")

    # A tenth of the words invalid, in the dwells and under the lock
    lock = acquisition(0, cfg)
    valid = np.random.default_rng(63).random(lock + 32) > 0.1
    tracks_x = [stim.PilotTrack(16, 9, SEQ_X, 33)]
    tracks_y = [stim.PilotTrack(16, 1, SEQ_Y, 2)]
    gaps = stream(63, cfg, lock + 32, tracks_x, tracks_y, "ps16", valid=valid, noise=0.05)
    return [Segment(5, words, [check]), Segment(1, gaps, [locks_at(0, lock), locks_at(1, lock)])]


# A dwell of controlled differential products: a chain of candidates matched
# to the X sequence, then two products of a reference and a value between zeros
PEAK_CHAIN = 20
PEAK_SHIFT = 5
PEAK_REFERENCE = 4096
PEAK_LEVEL = 1024


def dwell_slot(cfg, start, u):
    per_word = SYMBOLS // cfg.p
    return ((start + u // per_word) * per_word + u % per_word) % 64


def crafted_candidates(cfg, start, tune):
    points = ref.sequence_points(cfg.seq_x)
    candidates = []
    for u in range(PEAK_CHAIN + 1):
        a, b = points[(dwell_slot(cfg, start, u) + PEAK_SHIFT) % 64]
        candidates.append((PEAK_LEVEL * a, PEAK_LEVEL * b))
    for value in tune:
        candidates += [(0, 0), (PEAK_REFERENCE, 0), (value, 0)]
    return candidates + [(0, 0)] * (64 - len(candidates))


def peak_search(cfg, start, target):
    """Values of the two controlled products for which 128 mag - 5 S of the
    dwell equals target, by exhaustive search."""
    rows = np.zeros((64, 2 * 64), complex)
    for q in range(2):
        d = ref.differential(ref.sequence_points(cfg.sequence(q)))
        for u in range(64):
            for s in range(64):
                dr, di = d[(dwell_slot(cfg, start, u) + s) % 64]
                rows[u, 64 * q + s] = complex(dr, -di)
    products = []
    candidates = crafted_candidates(cfg, start, (0, 0))
    for u in range(1, 64):
        (ar, ai), (br, bi) = candidates[u], candidates[u - 1]
        products.append(complex((ar * br + ai * bi + 2048) >> 12, (ai * br - ar * bi + 2048) >> 12))
    base = sum(c * rows[u + 1] for u, c in enumerate(products))
    first = PEAK_CHAIN + 3
    second = PEAK_CHAIN + 6
    grid = np.arange(-600, 601)
    for t1 in grid:
        acc = base[None, :] + t1 * rows[first][None, :] + grid[:, None] * rows[second][None, :]
        re_part = np.abs(acc.real).astype(np.int64)
        im_part = np.abs(acc.imag).astype(np.int64)
        mag = np.maximum(re_part, im_part) + 3 * np.minimum(re_part, im_part) // 8
        measure = 128 * mag.max(axis=1) - 5 * mag.sum(axis=1)
        hits = np.nonzero(measure == target)[0]
        if hits.size:
            return int(t1), int(grid[hits[0]])
    raise ScenarioError(f"no dwell found with 128 mag - 5 S = {target}")


def sc_peak_boundary():
    """The peak test at equality fails, and one step above it passes."""
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=8)
    segments = []
    for target, passes in ((0, False), (1, True)):
        count = GAP + cfg.p ** 2 + GAP + cfg.p + 8
        rng = np.random.default_rng(70 + target)
        valid = np.ones(count + 2, bool)
        candidates = crafted_candidates(cfg, GAP, peak_search(cfg, GAP, target))
        re = np.zeros((cfg.p, SYMBOLS), np.int64)
        im = np.zeros((cfg.p, SYMBOLS), np.int64)
        for u, (cr, ci) in enumerate(candidates):
            re[u // 4, (u % 4) * cfg.p] = cr
            im[u // 4, (u % 4) * cfg.p] = ci
        words = []
        for w, side in enumerate(side_words(rng, valid)):
            x_re = np.zeros(SYMBOLS, np.int64)
            x_im = np.zeros(SYMBOLS, np.int64)
            if GAP <= w < GAP + cfg.p:
                x_re, x_im = re[w - GAP], im[w - GAP]
            y = rng.integers(-3000, 3001, (2, SYMBOLS))
            words.append(ref.InWord.make((x_re, x_im), (y[0], y[1]), cfg=cfg,
                                         phase=rng.integers(0, ref.TURN, SYMBOLS), side=side))
        judged = GAP + cfg.p ** 2 - 1 + GAP

        def check(out, model=None, passes=passes, judged=judged, target=target):
            scan = model.scans(0)[0]
            claim(128 * scan.magnitude - 5 * scan.total == target and scan.position == 0,
                  f"dwell measure {128 * scan.magnitude - 5 * scan.total}, expected {target}")
            claim(out[judged].info[0].state == (ref.PILOT_VERIFY if passes else ref.PILOT_SEARCH),
                  f"peak test at {target} above equality: state {out[judged].info[0].state}")
            claim(out[judged - 1].info[0].state == ref.PILOT_SEARCH, "state before judgement")
        segments.append(Segment(3, words, [check]))
    return segments


# ----------------------------------------------------------------------------
# Scenarios, pilot errors
# ----------------------------------------------------------------------------
# Noiseless QPSK at zero phase gives every pilot product exactly (2 L, 0)
EXACT_LEVEL = 2896


def exact_pilots(cfg, count, position, shift, valid=None, seed=80):
    """Words of noiseless QPSK at zero phase on both outputs, and a hook to
    replace the pilot product of pilot k of X."""
    rng = np.random.default_rng(seed)
    points = ref.sequence_points(SEQ_X)
    x = rng.choice([-EXACT_LEVEL, EXACT_LEVEL], (2, count * SYMBOLS))
    y = rng.choice([-EXACT_LEVEL, EXACT_LEVEL], (2, count * SYMBOLS))
    for n in range(position, count * SYMBOLS, cfg.p):
        a, b = points[((n - position) // cfg.p + shift) % 64]
        x[0, n], x[1, n] = a * EXACT_LEVEL, b * EXACT_LEVEL
    points_y = ref.sequence_points(SEQ_Y)
    for n in range(position, count * SYMBOLS, cfg.p):
        a, b = points_y[((n - position) // cfg.p + shift) % 64]
        y[0, n], y[1, n] = a * EXACT_LEVEL, b * EXACT_LEVEL

    def set_product(k, zr, zi):
        """Received pilot k of X for the pilot product (zr, zi)."""
        n = position + k * cfg.p
        a, b = points[(k + shift) % 64]
        claim((zr + zi) % 2 == 0, "pilot product of odd parity")
        x[0, n] = (a * zr - b * zi) // 2
        x[1, n] = (b * zr + a * zi) // 2

    def build(cfgs):
        if valid is None:
            marks = np.ones(count, bool)
        else:
            marks = valid
        words = []
        phases = rng.integers(0, ref.TURN, (count, SYMBOLS))
        for w, side in enumerate(side_words(rng, marks)):
            span = slice(w * SYMBOLS, (w + 1) * SYMBOLS)
            words.append(ref.InWord.make((x[0, span], x[1, span]), (y[0, span], y[1, span]),
                                         valid=marks[w], cfg=cfgs[w] if isinstance(cfgs, list)
                                         else cfgs, phase=phases[w], side=side))
        return words
    return set_product, build


_CORDIC_PRODUCTS = {}


def cordic_products(radius=2 * EXACT_LEVEL):
    """A pilot product of even parity for every angle that the CORDIC gives at
    this radius. The CORDIC output does not take every value."""
    if not _CORDIC_PRODUCTS:
        steps = 2 * ref.TURN
        for k in range(steps):
            angle = 2.0 * math.pi * k / steps
            zr = int(round(radius * math.cos(angle)))
            zi = int(round(radius * math.sin(angle)))
            if (zr + zi) % 2:
                zi += 1
            _CORDIC_PRODUCTS.setdefault(ref.cordic_angle(zr, zi), (zr, zi))
    return _CORDIC_PRODUCTS


def angle_pair(differences):
    """Products b and t whose CORDIC angles differ by one of differences, t
    minus b, modulo a turn, with b as near zero as the CORDIC allows."""
    products = cordic_products()
    for difference in differences:
        pairs = [angle for angle in products if (angle + difference) % ref.TURN in products]
        if pairs:
            angle = min(pairs, key=lambda a: abs(ref.wrap16(a)))
            return products[angle], products[(angle + difference) % ref.TURN]
    raise ScenarioError(f"no pair of pilot products at differences {differences}")


def frame_errors(out, pol, start, p):
    return sum(len([f for f in o.pilot_errors[pol] if f[0]]) for o in out[start:start + p])


def sc_quadrant_boundary():
    """Both quadrant tests and the step test exactly at their limits."""
    segments = []
    # M of 1: a product 45 degrees off its estimate fails, one step inside passes
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=8)
    lock = acquisition(0, cfg)
    count = lock + 4 * cfg.p + 4
    set_product, build = exact_pilots(cfg, count, 5, 20)
    first_pilot = (lock + 5) * 4
    set_product(first_pilot + 1, 1000, 1000)
    set_product(first_pilot + 41, 1002, 1000)
    words = build(cfg)

    def check_m1(out):
        claim(sum(o.info[0].errors for o in out[lock:]) == 1, "M 1: errors at the limit")
        claim(out[lock + 5].info[0].errors == 1, "M 1: product at 45 degrees passed")
        claim(out[lock + 15].info[0].errors == 0, "M 1: product inside the limit failed")
    segments.append(Segment(2, words, [locks_at(0, lock), check_m1]))

    # M of 0: a pilot exactly a sixteenth turn from the mean of its neighbours fails
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=0, threshold=8)
    lock = acquisition(0, cfg)
    count = lock + 4 * cfg.p + 4
    set_product, build = exact_pilots(cfg, count, 11, 40, seed=81)
    planted = []
    for word, differences in ((lock + 5, (1 << 13, -(1 << 13))),
                              (lock + 15, ((1 << 13) - 1, 1 - (1 << 13)))):
        k = 4 * word + 1
        neighbour, pilot = angle_pair(differences)
        set_product(k - 1, *neighbour)
        set_product(k + 1, *neighbour)
        set_product(k, *pilot)
        planted.append(word)

    def check_m0(out):
        claim(out[planted[0]].pilot_errors[0][1][1], "M 0: pilot at the limit passed")
        claim(not out[planted[1]].pilot_errors[0][1][1], "M 0: pilot inside the limit failed")
    segments.append(Segment(2, build(cfg), [locks_at(0, lock), check_m0]))

    # Step test alone: the next word is invalid, so the last pilot of a word has no
    # M = 0 estimate, and its step from the pilot before decides
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=0, threshold=8)
    lock = acquisition(0, cfg)
    count = lock + 4 * cfg.p + 4
    valid = np.ones(count, bool)
    valid[lock + 6] = False
    valid[lock + 26] = False
    set_product, build = exact_pilots(cfg, count, 2, 9, valid=valid, seed=82)
    for word, differences in ((lock + 5, (24577, -24577)), (lock + 25, (24576, -24576))):
        k = 4 * word + 3
        before, pilot = angle_pair(differences)
        set_product(k - 1, *before)
        set_product(k, *pilot)

    def check_step(out):
        flags = out[lock + 5].pilot_errors[0]
        claim(flags[3] == (True, False, True), f"step beyond the limit: {flags[3]}")
        flags = out[lock + 25].pilot_errors[0]
        claim(flags[3] == (False, False, False), f"step at the limit: {flags[3]}")
    segments.append(Segment(2, build(cfg), [locks_at(0, lock), check_step]))
    return segments


def flips(cfg, count, position, shift, flipped, seed):
    set_product, build = exact_pilots(cfg, count, position, shift, seed=seed)
    for k in flipped:
        set_product(k, -2 * EXACT_LEVEL, 0)
    return build(cfg)


def sc_thresholds():
    """THRESHOLD 15 passes 15 errors and loses lock at 16, THRESHOLD 0 at one."""
    segments = []
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=3, threshold=15)
    lock = acquisition(0, cfg)
    verify = lock - cfg.p
    count = lock + 6 * cfg.p
    frame2 = verify + 2 * cfg.p
    frame4 = verify + 4 * cfg.p
    flipped = [4 * w + 1 for w in range(frame2, frame2 + 15)]
    flipped += [4 * w + 2 for w in range(frame4, frame4 + 16)]
    words = flips(cfg, count, 6, 33, flipped, 83)

    def check15(out):
        claim(frame_errors(out, 0, frame2, cfg.p) == 15, "frame of 15 errors")
        claim(out[frame2 + cfg.p].info[0].state == ref.PILOT_LOCKED, "15 errors lost lock")
        claim(frame_errors(out, 0, frame4, cfg.p) == 16, "frame of 16 errors")
        claim(out[frame4 + cfg.p].info[0].loss == 1, "16 errors kept lock")
    segments.append(Segment(2, words, [locks_at(0, lock), check15]))

    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=3, threshold=0)
    lock = acquisition(0, cfg)
    count = lock + 4 * cfg.p
    frame = lock + cfg.p
    words = flips(cfg, count, 14, 3, [4 * (frame + 7)], 84)

    def check0(out):
        claim(out[frame].info[0].state == ref.PILOT_LOCKED, "no error lost lock")
        claim(out[frame + cfg.p].info[0].loss == 1, "one error kept lock at THRESHOLD 0")
    segments.append(Segment(2, words, [locks_at(0, lock), check0]))
    return segments


def sc_ramps():
    """Residual at 0.9 and 1.1 of the reach, M of 0 and 1."""
    segments = []
    for m in (1, 0):
        for fraction in (0.9, 1.1):
            cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=m, threshold=8)
            lock = acquisition(0, cfg)
            tracks_x = [stim.PilotTrack(16, 1, SEQ_X, 44)]
            tracks_y = [stim.PilotTrack(16, 2, SEQ_Y, 45)]
            words = stream(90 + m, cfg, lock + 2 * cfg.p + 3, tracks_x, tracks_y, "qpsk",
                           offset=fraction * reach(16, m))
            end = lock + 2 * cfg.p
            checks = ([locks_at(0, lock), locks_at(1, lock)] if fraction < 1
                      else [never_locks(0, 0, end), never_locks(1, 0, end),
                            state_at(0, lock - cfg.p, ref.PILOT_VERIFY)])
            segments.append(Segment(1, words, checks))
    return segments


def sc_invalid_runs():
    """Runs of invalid words under a lock leave windows empty."""
    segments = []
    for m, p in ((1, 16), (0, 32)):
        cfg = ref.PilotCfg.make(spacing_p=p, dwell_d=1, half_window=m, threshold=15)
        lock = acquisition(0, cfg)
        count = lock + 80
        valid = np.ones(count + 2, bool)
        for start, length in ((lock + 5, 1), (lock + 12, 2), (lock + 20, 3), (lock + 30, 5)):
            valid[start:start + length] = False
        tracks_x = [stim.PilotTrack(p, 9, SEQ_X, 33)]
        tracks_y = [stim.PilotTrack(p, 1, SEQ_Y, 2)]
        words = stream(95 + m, cfg, count + 2, tracks_x, tracks_y, "ps16", noise=0.05,
                       valid=valid, offset=0.2 * reach(p, m))
        segments.append(Segment(2, words, [locks_at(0, lock), locks_at(1, lock)]))
    return segments


def sc_pilots_stop():
    """Pilots stop under a lock, and before a verify frame."""
    segments = []
    for m, stop_after in ((1, 40), (0, -16)):
        cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=m, threshold=15)
        lock = acquisition(0, cfg)
        stop = lock + stop_after
        tracks_x = [stim.PilotTrack(16, 6, SEQ_X, 20)]
        tracks_y = [stim.PilotTrack(16, 13, SEQ_Y, 7)]

        def silence(tx_x, tx_y, stop=stop):
            for tx in (tx_x, tx_y):
                n = np.arange(stop * SYMBOLS, len(tx))
                tx[n] = stim.data_symbols(np.random.default_rng(stop), n.size, "ps16")

        words = stream(100 + m, cfg, lock + 6 * cfg.p, tracks_x, tracks_y, "ps16",
                       extra=silence, noise=0.05)
        if stop_after > 0:
            def check(out):
                losses = [o.word for o in out if o.info[0].loss]
                claim(len(losses) == 1, f"loss words {losses}")
                held = [o.word for o in out if o.source[0] == ref.SOURCE_HELD]
                claim(held and held[0] == losses[0], "held source after the loss")
            checks = [locks_at(0, lock), check]
        else:
            checks = [never_locks(0, 0, len(words) - 2), state_at(0, lock - 16, ref.PILOT_VERIFY)]
        segments.append(Segment(2, words, checks))
    return segments


# ----------------------------------------------------------------------------
# Scenarios, states, settings and reset
# ----------------------------------------------------------------------------
def change_link(seed, cfgs, count, change_word=10 ** 6):
    tracks_x = [stim.PilotTrack(16, 6, SEQ_X, 20),
                stim.PilotTrack(16, 6, SEQ_X, 52, start_word=change_word)]
    tracks_y = [stim.PilotTrack(16, 13, SEQ_Y, 7)]
    return stream(seed, cfgs, count, tracks_x, tracks_y, "ps16", phase=(0.3, 0.6),
                  offset=0.0005, noise=0.05)


def sc_restarts():
    """A restart in every state, a restart with a frame end, a lock loss with
    the held angle, and a restart in the word of a loss."""
    base = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    other = replace(base, threshold=5)
    off = replace(base, en=0)
    verify = acquisition(0, base) - base.p
    segments = []
    # In the first gap, mid-scan, in the gap after the scan, in VERIFY, at its
    # judgement, and to OFF in VERIFY
    for restart, after in ((10, other), (150, other), (290, other), (verify + 5, other),
                           (verify + base.p, other), (verify + 7, off)):
        cfgs = schedule([(base, restart), (after, 400)])
        words = change_link(110 + restart % 7, cfgs, restart + 400)
        if after.en:
            checks = [state_at(0, restart, ref.PILOT_SEARCH),
                      locks_at(0, acquisition(restart, after))]
        else:
            checks = [state_at(0, restart - 1, ref.PILOT_VERIFY),
                      state_at(0, restart, ref.PILOT_OFF)]
        segments.append(Segment(1, words, checks))

    # LOCKED to OFF and back, and a restart on the word that ends a frame
    lock = acquisition(0, base)
    frame_end = lock + 3 * base.p
    relock = acquisition(frame_end, other)
    off_word = relock + 20
    cfgs = schedule([(base, frame_end), (other, off_word - frame_end), (off, 20), (other, 400)])
    words = change_link(117, cfgs, len(cfgs))
    segments.append(Segment(2, words, [state_at(0, frame_end - 1, ref.PILOT_LOCKED),
                                       state_at(0, frame_end, ref.PILOT_SEARCH),
                                       state_at(1, off_word - 1, ref.PILOT_LOCKED),
                                       state_at(1, off_word, ref.PILOT_OFF),
                                       state_at(0, off_word + 20, ref.PILOT_SEARCH),
                                       locks_at(1, acquisition(off_word + 20, other))]))

    # A loss with the held angle, then a restart in the word of the second loss
    probe = ref.PilotRef().run(change_link(118, base, 900, change_word=400))
    loss = [o.word for o in probe if o.info[0].loss][0]

    def held(out, loss=loss):
        claim(out[loss].info[0].loss == 1 and out[loss].source[0] == ref.SOURCE_HELD, "loss")
        claim(np.all(out[loss + 3].angle[0] == out[loss - 1].angle[0][63]), "held angle")
    segments.append(Segment(2, change_link(118, base, 900, change_word=400), [held]))
    cfgs = schedule([(base, loss), (replace(base, seq_y=SEQ_X), 900 - loss)])

    def restart_wins(out, loss=loss):
        claim(out[loss].restart and out[loss].info[0].loss == 0, "loss beside a restart")
    segments.append(Segment(2, change_link(118, cfgs, 900, change_word=400), [restart_wins]))
    return segments


def sc_settings():
    """Every field changed under a lock, the two words before each change on
    the old settings."""
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=8)
    steps = [cfg,
             replace(cfg, threshold=9),
             replace(cfg, threshold=9, dwell=1),
             replace(cfg, threshold=9, dwell=1, seq_x=SEQ_Y),
             replace(cfg, threshold=9, dwell=1, seq_x=SEQ_Y, seq_y=SEQ_X),
             replace(cfg, threshold=9, dwell=1, seq_x=SEQ_Y, seq_y=SEQ_X, half_window=2),
             replace(cfg, en=0, threshold=9, dwell=1, seq_x=SEQ_Y, seq_y=SEQ_X, half_window=2),
             replace(cfg, threshold=9, dwell=1, seq_x=SEQ_Y, seq_y=SEQ_X, half_window=2),
             replace(cfg, spacing=1, threshold=9, dwell=1, seq_x=SEQ_Y, seq_y=SEQ_X,
                     half_window=2)]
    stages = []
    checks = []
    start = 0
    for index, step in enumerate(steps):
        if index == len(steps) - 1:
            length = 60
        elif step.en:
            lock = acquisition(start, step)
            # X carries no pilots of either sequence while both hold the Y sequence
            checks.append(locks_at(1, lock))
            if index != 3:
                checks.append(locks_at(0, lock))
            length = lock - start + 20
        else:
            length = 30
        stages.append((step, length))
        start += length
    cfgs = schedule(stages)
    change = start - 60
    tracks_x = [stim.PilotTrack(16, 4, SEQ_X, 9), stim.PilotTrack(32, 20, SEQ_X, 9, change)]
    tracks_y = [stim.PilotTrack(16, 12, SEQ_Y, 22), stim.PilotTrack(32, 12, SEQ_Y, 22, change)]
    words = stream(120, cfgs, len(cfgs) + 2, tracks_x, tracks_y, "ps16", noise=0.05,
                   offset=0.0004)
    return [Segment(2, words, checks)]


def sc_resets():
    """Reset in every state and for one clock, a word in the first clock after."""
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    off = replace(cfg, en=0)
    lock = acquisition(0, cfg)
    segments = []
    # Reset in LOCKED, VERIFY, SEARCH, OFF, and one with en set in the first word
    for index, (cfgs, length, state) in enumerate((
            (cfg, lock + 50, ref.PILOT_LOCKED), (cfg, lock - 5 + LAT, ref.PILOT_VERIFY),
            (cfg, 200 + LAT, ref.PILOT_SEARCH), (off, 100, ref.PILOT_OFF),
            (cfg, lock + 40, ref.PILOT_LOCKED))):
        words = change_link(130 + index, cfgs, length)
        last = length - LAT - 1
        segments.append(Segment((1, 3, 1, 7, 2)[index], words, [state_at(0, last, state)]))
    return segments


def sc_random():
    """Random settings, changed at random words, on a link with pilots at
    P = 16 and random invalid words, cut by resets of random length."""
    rng = np.random.default_rng(140)
    segments = []
    for index in range(3):
        stages = []
        length = 0
        while length < 1500:
            p = int(rng.choice([16, 16, 16, 16, 32]))
            cfg = ref.PilotCfg.make(en=int(rng.random() < 0.9), spacing_p=p,
                                    dwell_d=int(rng.integers(1, 3)),
                                    half_window=int(rng.integers(0, 8)),
                                    threshold=int(rng.integers(0, 16)))
            # Mostly long enough to lock where the settings fit the link
            if p == 16 and cfg.en:
                count = acquisition(0, cfg) + int(rng.integers(-100, 300))
            else:
                count = int(rng.integers(20, 300))
            stages.append((cfg, count))
            length += count
        cfgs = schedule(stages)
        valid = rng.random(length + 2) > 0.05
        tracks_x = [stim.PilotTrack(16, int(rng.integers(0, 16)), SEQ_X, int(rng.integers(0, 64)))]
        tracks_y = [stim.PilotTrack(16, int(rng.integers(0, 16)), SEQ_Y, int(rng.integers(0, 64)))]
        words = stream(141 + index, cfgs, length + 2, tracks_x, tracks_y, "ps16", noise=0.08,
                       valid=valid, phase=tuple(rng.random(2)), offset=0.0003)
        segments.append(Segment(int(rng.integers(1, 6)), words, [locks_somewhere]))
    return segments


def locks_somewhere(out):
    claim(any(o.info[pol].state == ref.PILOT_LOCKED for o in out for pol in (0, 1)),
          "no lock in the segment")


# ----------------------------------------------------------------------------
# Sets
# ----------------------------------------------------------------------------
SCENARIOS = {
    "passthrough": sc_passthrough,
    "lock_p16": sc_lock_p16,
    "lock_p32": sc_lock_p32,
    "lock_p64": sc_lock_p64,
    "exchanged": sc_exchanged,
    "dwell_tie": sc_dwell_tie,
    "peak_boundary": sc_peak_boundary,
    "quadrant_boundary": sc_quadrant_boundary,
    "thresholds": sc_thresholds,
    "ramps": sc_ramps,
    "invalid_runs": sc_invalid_runs,
    "pilots_stop": sc_pilots_stop,
    "restarts": sc_restarts,
    "settings": sc_settings,
    "resets": sc_resets,
    "shifts": sc_shifts,
    "lock_p64_d2": sc_lock_p64_d2,
    "lock_p16_d8": sc_lock_p16_d8,
    "random": sc_random,
}

# Short scenarios first, so a failure shows early
SETS = {
    "unit": ("passthrough", "resets", "peak_boundary", "quadrant_boundary", "thresholds",
             "exchanged", "dwell_tie", "ramps", "invalid_runs", "pilots_stop", "restarts",
             "lock_p16", "settings", "random", "lock_p32", "lock_p64"),
    "long": ("shifts", "lock_p64_d2", "lock_p16_d8"),
}


# ----------------------------------------------------------------------------
# Vector files
# ----------------------------------------------------------------------------
def pack_cpx(re, im):
    pairs = np.empty(2 * SYMBOLS, np.uint16)
    pairs[0::2] = (np.asarray(re)[::-1] & 0xFFFF).astype(np.uint16)
    pairs[1::2] = (np.asarray(im)[::-1] & 0xFFFF).astype(np.uint16)
    return pairs.astype(">u2").tobytes().hex()


def pack_phase(*phases):
    """theta_t [..][63:0], the last given polarization in the top bits."""
    parts = [np.asarray(p)[::-1].astype(">u2").tobytes().hex() for p in reversed(phases)]
    return "".join(parts)


def pack_info(infos):
    return f"{(infos[1].pack() << INFO_W) | infos[0].pack():0{(2 * INFO_W + 3) // 4}x}"


ZERO_FIELDS = " ".join(["0" * ((SIDE_W + 3) // 4), "0" * 512, "0" * 512, "0" * 512,
                        "0" * ((2 * INFO_W + 3) // 4)])


def generate(name, folder):
    segments = SCENARIOS[name]()
    stim_lines = []
    resets = []
    expected = {}
    compared = [[] for _ in segments]
    for index, segment in enumerate(segments):
        claim(segment.reset_clocks >= 1, "a segment starts with a reset")
        # Words driven in reset carry pilot mode and must be ignored
        noise = random_stream(1000 + index, ref.PilotCfg.make(), segment.reset_clocks)
        for word in noise:
            resets.append(True)
            stim_lines.append((0, word))
        base = len(stim_lines)
        for word in segment.words:
            resets.append(False)
            stim_lines.append((1, word))
        model = ref.PilotRef()
        out = model.run(segment.words)
        for check in segment.checks:
            if "model" in inspect.signature(check).parameters:
                check(out, model=model)
            else:
                check(out)
        for o in out:
            o.word_phase = segment.words[o.word].phase
            expected[base + o.word + LAT] = (index, o)
    count = len(stim_lines)
    folder = pathlib.Path(folder)
    with open(folder / f"{name}.stim", "w") as handle:
        handle.write(f"pilot_tb {SIDE_W} {CFG_W} {INFO_W} {LAT} {count}\n")
        for rst_n, word in stim_lines:
            handle.write(f"{rst_n} {word.cfg.pack():0{(CFG_W + 3) // 4}x} "
                         f"{word.side:0{(SIDE_W + 3) // 4}x} {pack_cpx(word.x_re, word.x_im)} "
                         f"{pack_cpx(word.y_re, word.y_im)} {pack_phase(word.phase)}\n")
    full = flush = 0
    with open(folder / f"{name}.exp", "w") as handle:
        for m in range(count):
            window = resets[max(0, m - LAT):m]
            if any(window):
                mode = "R"
                flush += 1
            elif m < LAT:
                mode = "N"
            else:
                mode = "F"
            if mode == "F":
                claim(m in expected, f"line {m} has no model output")
                segment_index, o = expected[m]
                compared[segment_index].append(o)
                handle.write(f"F {segment_index} {o.word} {o.side:0{(SIDE_W + 3) // 4}x} "
                             f"{pack_cpx(o.x_re, o.x_im)} {pack_cpx(o.y_re, o.y_im)} "
                             f"{pack_phase(o.phase[0], o.phase[1])} {pack_info(o.info)}\n")
                full += 1
            else:
                handle.write(f"{mode} 0 0 {ZERO_FIELDS}\n")
    print(f"{name}: {len(segments)} segments, {count} clocks, {full} words compared, "
          f"{flush} clocks in or after reset")
    cover_counts = dict.fromkeys(COVER_BINS, 0)
    for segment, outs in zip(segments, compared):
        for key, value in model_cover(outs, [word.cfg for word in segment.words]).items():
            cover_counts[key] += value
    for key, value in cover_counts.items():
        print(f"model cover {key} {value}")


# ----------------------------------------------------------------------------
# Cover points of the unit
# ----------------------------------------------------------------------------
STATE_NAMES = ("off", "search", "verify", "locked")
LEGAL = [("off", "off"), ("off", "search"), ("search", "off"), ("search", "search"),
         ("search", "verify"), ("verify", "off"), ("verify", "search"), ("verify", "verify"),
         ("verify", "locked"), ("locked", "off"), ("locked", "search"), ("locked", "locked")]
COVER_BINS = ([f"state_{s}" for s in STATE_NAMES]
              + [f"transition_{a}_to_{b}" for a, b in LEGAL]
              + [f"locked_p{p}_m_{end}" for p in (16, 32, 64) for end in ("zero", "clamp")]
              + ["exchanged_x", "exchanged_y", "lock_loss", "held_source", "locked_errors",
                 "lock_first_word", "invalid_locked_word"])


def model_cover(out, cfgs):
    """The testbench's cover counts of one segment, from the model's words."""
    counts = dict.fromkeys(COVER_BINS, 0)
    previous = [None, None]
    for o in out:
        cfg = cfgs[o.word]
        clamp = 128 // cfg.p - 1
        for pol in (0, 1):
            info = o.info[pol]
            name = STATE_NAMES[info.state]
            counts[f"state_{name}"] += 1
            if previous[pol] is not None:
                key = f"transition_{previous[pol]}_to_{name}"
                claim(key in counts, f"word {o.word} pol {pol}: {key} is not a legal transition")
                counts[key] += 1
            previous[pol] = name
            if info.state == ref.PILOT_LOCKED:
                if cfg.m == 0:
                    counts[f"locked_p{cfg.p}_m_zero"] += 1
                if cfg.m == clamp:
                    counts[f"locked_p{cfg.p}_m_clamp"] += 1
                counts["locked_errors"] += info.errors != 0
                counts["lock_first_word"] += info.change
                counts["invalid_locked_word"] += not o.valid
            if info.state in (ref.PILOT_VERIFY, ref.PILOT_LOCKED) and info.sequence != pol:
                counts["exchanged_x" if pol == 0 else "exchanged_y"] += 1
            counts["lock_loss"] += info.loss
            if (info.state in (ref.PILOT_SEARCH, ref.PILOT_VERIFY)
                    and not np.array_equal(o.phase[pol], o.word_phase)):
                counts["held_source"] += 1
    return counts


def read_counts(path, pattern):
    counts = {}
    for line in path.read_text().splitlines():
        match = re.match(pattern, line)
        if match:
            counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    return counts


def cover(set_name, folder, source):
    """Sums the cover counts of every scenario of a set, from the testbench's
    simulation logs or from the model's generator logs, and fails on a missing
    log, an unknown bin or a bin never hit."""
    totals = dict.fromkeys(COVER_BINS, 0)
    failures = []
    suffix, pattern = {"tb": (".sim.log", r"^tb_pilot: cover (\S+) (\d+)$"),
                       "model": (".gen.log", r"^model cover (\S+) (\d+)$")}[source]
    for name in SETS[set_name]:
        path = pathlib.Path(folder) / f"{name}{suffix}"
        if not path.is_file():
            failures.append(f"{name}: no log {path.name}")
            continue
        counts = read_counts(path, pattern)
        if set(counts) != set(COVER_BINS):
            failures.append(f"{name}: cover bins {sorted(set(counts) ^ set(COVER_BINS))} "
                            "missing or unknown")
        for key, count in counts.items():
            if key in totals:
                totals[key] += count
    for name, count in totals.items():
        print(f"cover {name:<32} {count}")
        if count == 0:
            failures.append(f"cover bin {name} never hit")
    for failure in failures:
        print(f"FAIL {failure}")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Pilot unit test vectors")
    parser.add_argument("command", choices=("list", "gen", "cover"))
    parser.add_argument("--set", default="unit", choices=sorted(SETS))
    parser.add_argument("--scenario")
    parser.add_argument("--dir", default=".")
    parser.add_argument("--source", default="tb", choices=("tb", "model"),
                        help="cover counts of the testbench or of the model")
    args = parser.parse_args()
    if args.command == "list":
        print(" ".join(SETS[args.set]))
        return 0
    if args.command == "cover":
        return cover(args.set, args.dir, args.source)
    if args.scenario not in SCENARIOS:
        print(f"unknown scenario {args.scenario}")
        return 1
    try:
        generate(args.scenario, args.dir)
    except ScenarioError as error:
        print(f"FAIL {args.scenario}: the model does not meet the scenario's aim: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

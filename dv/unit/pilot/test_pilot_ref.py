#!/usr/bin/env python3
# ============================================================================
# test_pilot_ref.py
# Self-tests of the pilot unit reference model
# ============================================================================
# Usage: python3 dv/unit/pilot/test_pilot_ref.py [TEST...]

import math
import pathlib
import re
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import pilot_ref as ref  # noqa: E402
import pilot_stim as stim  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[3]
SEQ_X, SEQ_Y = stim.reset_sequences()

# Tolerances
CORDIC_NOMINAL_DEG = 0.07
ANGLE_ERROR_RAD = 0.0025    # CORDIC, table angle and table rounding together
ROUNDING_LSB = 2.0          # input and output rounding

# Gap and acquisition figures, kept apart from the model's own constants
GAP = 24


def acquisition_word(restart, cfg):
    return restart + 2 * GAP + cfg.d * cfg.p ** 2 + cfg.p - 1


def acquisition_bound(settled, cfg):
    return settled + 2 * cfg.d * cfg.p ** 2 + 2 * cfg.p + 3 * GAP


class CheckFailure(Exception):
    pass


def check(condition, message):
    if not condition:
        raise CheckFailure(message)


# ----------------------------------------------------------------------------
# Scenario helpers
# ----------------------------------------------------------------------------
def scenario(seed, cfgs, words, tracks_x, tracks_y, modulation="qpsk", phase=(0.1, -0.3),
             offset=0.0, noise=0.0, valid=None, in_phase=True, extra=None):
    rng = np.random.default_rng(seed)
    tx_x, pilot_x, index_x = stim.transmit(rng, words, tracks_x, modulation)
    tx_y, pilot_y, index_y = stim.transmit(rng, words, tracks_y, modulation)
    if extra is not None:
        extra(tx_x, tx_y)
    rx_x = stim.channel(rng, tx_x, phase[0], offset, noise)
    rx_y = stim.channel(rng, tx_y, phase[1], offset, noise)
    phase_in = rng.integers(0, ref.TURN, len(tx_x)) if in_phase else None
    word_list = stim.make_words(rx_x, rx_y, cfgs, valid, phase_in)
    model = ref.PilotRef()
    out = model.run(word_list)
    return dict(model=model, out=out, words=word_list, tx=(tx_x, tx_y), pilot=(pilot_x, pilot_y),
                index=(index_x, index_y), phase=phase, offset=offset)


def first_word(out, pol, state, start=0):
    for o in out[start:]:
        if o.info[pol].state == state:
            return o.word
    return None


def expected_symbols(case, pol, w):
    return case["tx"][pol][w * ref.SYMBOLS:(w + 1) * ref.SYMBOLS] * stim.UNIT_LEVEL


def output_symbols(o, pol):
    if pol == 0:
        return o.x_re + 1j * o.x_im
    return o.y_re + 1j * o.y_im


def check_rotated(case, pol, w):
    o = case["out"][w]
    tx = expected_symbols(case, pol, w)
    error = np.abs(output_symbols(o, pol) - tx)
    limit = np.abs(tx) * ANGLE_ERROR_RAD + ROUNDING_LSB
    worst = int(np.argmax(error - limit))
    check(np.all(error <= limit),
          f"word {w} pol {pol}: symbol {worst} off by {error[worst]:.2f} "
          f"(limit {limit[worst]:.2f})")


def check_unchanged(case, pol, w):
    o = case["out"][w]
    word = case["words"][w]
    re_in, im_in = word.symbols(pol)
    re_out, im_out = (o.x_re, o.x_im) if pol == 0 else (o.y_re, o.y_im)
    check(np.array_equal(re_in, re_out) and np.array_equal(im_in, im_out),
          f"word {w} pol {pol}: symbols changed")
    check(np.array_equal(o.phase[pol], word.phase), f"word {w} pol {pol}: phase changed")


def check_masks(case, pol, w):
    o = case["out"][w]
    span = slice(w * ref.SYMBOLS, (w + 1) * ref.SYMBOLS)
    pilots = case["pilot"][pol][span]
    index = case["index"][pol][span]
    mask = sum(1 << i for i in range(ref.SYMBOLS) if pilots[i])
    start = sum(1 << i for i in range(ref.SYMBOLS) if pilots[i] and index[i] == 0)
    if not o.valid or o.info[pol].state != ref.PILOT_LOCKED:
        mask = start = 0
    check(o.mask[pol] == mask, f"word {w} pol {pol}: mask {o.mask[pol]:016x} != {mask:016x}")
    check(o.start[pol] == start, f"word {w} pol {pol}: start {o.start[pol]:016x} != {start:016x}")


def check_interpolation(o, pol, spacing):
    """Table angles of a LOCKED word recomputed from its pilot phases."""
    pilots = o.pilots[pol]
    n = o.word * ref.SYMBOLS + np.arange(ref.SYMBOLS)
    where = np.array([p[0] for p in pilots])
    theta = np.array([p[1] for p in pilots])
    k = np.searchsorted(where, n, side="right") - 1
    step = (theta[k + 1] - theta[k] + 32768) % 65536 - 32768
    phi = (theta[k] + np.floor_divide((n - where[k]) * step + spacing // 2, spacing)) % 65536
    angle = np.floor_divide(phi + 8, 16) % 4096
    check(np.array_equal(angle, o.angle[pol]), f"word {o.word} pol {pol}: interpolation")


def table_angle_of(turns):
    return int(math.floor((turns % 1.0) * ref.TABLE_SIZE + 0.5)) % ref.TABLE_SIZE


def angle_distance(a, b):
    d = (a - b) % ref.TABLE_SIZE
    return min(d, ref.TABLE_SIZE - d)


# ----------------------------------------------------------------------------
# Constants and arithmetic
# ----------------------------------------------------------------------------
def test_atan_table():
    text = (ROOT / "rtl/pkg/bmj_pkg.sv").read_text()
    block = re.search(r"ATAN_TURNS\s*=\s*\{([^}]*)\}", text)
    check(block is not None, "ATAN_TURNS not found in bmj_pkg")
    values = [int(v) for v in re.findall(r"\d+'d(\d+)", block.group(1))]
    # The first entry of a packed array literal is the highest index
    values = values[::-1]
    check(values == ref.ATAN_TURNS[:len(values)], "ATAN_TURNS differs from round(atan(2^-i))")
    check(ref.CORDIC_STEPS[0] == 1 << 17, "first CORDIC step is not an eighth turn")


def test_cordic_nominal():
    worst = 0.0
    levels = (4096 * math.sqrt(1.8) * math.sqrt(2.0), 4096 * math.sqrt(2.0))
    for level in levels:
        for k in range(4096):
            angle = 2.0 * math.pi * (k + 0.37) / 4096
            wr = int(round(level * math.cos(angle)))
            wi = int(round(level * math.sin(angle)))
            got = ref.cordic_angle(wr, wi)
            true = math.atan2(wi, wr) / (2.0 * math.pi) * ref.TURN
            error = abs(((got - true + ref.HALF_TURN) % ref.TURN) - ref.HALF_TURN)
            worst = max(worst, error * 360.0 / ref.TURN)
    check(worst <= CORDIC_NOMINAL_DEG, f"CORDIC error {worst:.4f} deg at nominal level")
    print(f"    CORDIC worst error at nominal level {worst:.4f} deg")


def test_rotation():
    rng = np.random.default_rng(3)
    re_in = rng.integers(-32768, 32768, 2000)
    im_in = rng.integers(-32768, 32768, 2000)
    re_in[:4] = [-32768, 32767, -32768, 32767]
    im_in[:4] = [-32768, -32768, 32767, 32767]
    out = ref.rotate(re_in, im_in, np.zeros(2000, np.int64))
    check(np.array_equal(out[0], re_in) and np.array_equal(out[1], im_in),
          "angle zero is not exact")
    out = ref.rotate(re_in, im_in, np.full(2000, 1024))
    check(np.array_equal(out[0], im_in) and np.array_equal(out[1], np.minimum(-re_in, 32767)),
          "quarter turn is not an exchange")
    angle = rng.integers(0, 4096, 2000)
    small_re = re_in // 2
    small_im = im_in // 2
    out = ref.rotate(small_re, small_im, angle)
    exact = (small_re + 1j * small_im) * np.exp(-2j * math.pi * angle / 4096)
    error = np.maximum(np.abs(out[0] - exact.real), np.abs(out[1] - exact.imag))
    check(error.max() <= 1.5, f"rotation off by {error.max():.2f} LSB")


def test_sequences():
    for regs in (ref.SEQ_X_RESET, ref.SEQ_Y_RESET):
        check(regs[0] & 3 == 0, "sequence does not start with 1 + j")

    def diff(regs):
        p = []
        for word in regs:
            for k in range(16):
                bits = (word >> (2 * k)) & 3
                p.append(complex(1 - 2 * (bits & 1), 1 - 2 * (bits >> 1)))
        p = np.array(p)
        return p * np.conj(np.roll(p, 1)) / 2

    dx = diff(ref.SEQ_X_RESET)
    dy = diff(ref.SEQ_Y_RESET)
    auto_x = max(abs(np.sum(dx * np.conj(np.roll(dx, -s)))) for s in range(1, 64))
    auto_y = max(abs(np.sum(dy * np.conj(np.roll(dy, -s)))) for s in range(1, 64))
    cross = max(abs(np.sum(dx * np.conj(np.roll(dy, -s)))) for s in range(64))
    check(round(auto_x, 1) == 10.0 and round(auto_y, 1) == 8.9 and round(cross, 1) == 10.0,
          f"correlations {auto_x:.2f} {auto_y:.2f} {cross:.2f}")


def test_ctrl_clamp():
    reset = ref.PilotCfg.from_registers(ref.CTRL_RESET)
    check((reset.en, reset.p, reset.d, reset.m, reset.threshold) == (0, 32, 2, 1, 8),
          "PILOT_CTRL reset fields")
    value = ref.ctrl_write(ref.CTRL_RESET, 0x00087721)
    check((value >> 12) & 7 == 1 and (value >> 4) & 3 == 2, f"M not clamped at P64: {value:08x}")
    value = ref.ctrl_write(0x00083110, 0x00000030, 0x1)
    check((value >> 4) & 3 == 2, "SPACING 3 not stored as 2")
    check((value >> 12) & 7 == 1, "a write of SPACING alone did not lower M")
    value = ref.ctrl_write(0x00000001, 0x00007000, 0x2)
    check((value >> 12) & 7 == 7, "M 7 at P16 changed")
    value = ref.ctrl_write(0x00007021, 0x00000000, 0x0)
    check(value == 0x00001021, f"zero strobes left {value:08x}")
    cfg = ref.PilotCfg.from_registers(ref.ctrl_write(ref.CTRL_RESET, 0x00087711))
    check(cfg.m == 3 and cfg.p == 32 and cfg.d == 8, "settings from PILOT_CTRL")
    value = ref.ctrl_write(0, 0x007F0000)
    check(value == 0x000F0000, f"THRESHOLD is not 4 bits: {value:08x}")
    value = ref.ctrl_write(0, 0xFFFFFFFF)
    check(value == 0x000F1721, f"reserved bits or clamps: {value:08x}")
    check(ref.PilotCfg.make(threshold=15).pack() >> 256 == 0x101F, "pilot_cfg_t order")
    check(ref.PilotInfo(state=3, loss=1).pack() == (3 << 26) | 1, "pilot_info_t order")
    check(ref.CFG_BITS == 269 and ref.INFO_BITS == 28, "structure widths")


# ----------------------------------------------------------------------------
# Pass-through
# ----------------------------------------------------------------------------
def test_passthrough_off():
    rng = np.random.default_rng(4)
    cfg = ref.PilotCfg.from_registers(ref.CTRL_RESET)
    words = stim.random_words(rng, 300, cfg, valid_fraction=0.7, level=32768)
    out = ref.PilotRef().run(words)
    check(len(out) == 298, "outputs of the last two words given early")
    for o in out:
        for pol in (0, 1):
            w = words[o.word]
            re_in, im_in = w.symbols(pol)
            re_out, im_out = (o.x_re, o.x_im) if pol == 0 else (o.y_re, o.y_im)
            check(np.array_equal(re_in, re_out) and np.array_equal(im_in, im_out),
                  f"word {o.word} changed")
            check(np.array_equal(o.phase[pol], w.phase), f"word {o.word} phase changed")
            check(o.info[pol] == ref.PilotInfo(), f"word {o.word} description not zero")
        check(o.status == 0 and o.errors == 0 and o.losses == 0 and not o.lock_event,
              f"word {o.word} status")
        check(o.side == o.word, "sideband not passed")


def test_passthrough_search():
    rng = np.random.default_rng(5)
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=2)
    words = stim.random_words(rng, 700, cfg, valid_fraction=0.8)
    model = ref.PilotRef()
    out = model.run(words)
    for o in out:
        for pol in (0, 1):
            check(o.info[pol].state == ref.PILOT_SEARCH, f"word {o.word} not SEARCH")
            check(o.info[pol].change == 0, f"word {o.word} change set")
            re_in, im_in = words[o.word].symbols(pol)
            re_out, im_out = (o.x_re, o.x_im) if pol == 0 else (o.y_re, o.y_im)
            check(np.array_equal(re_in, re_out) and np.array_equal(im_in, im_out),
                  f"word {o.word} changed")
    # Scans start at G and follow one another at e + G
    scans = model.scans(0)
    starts = [s.start for s in scans]
    check(starts == [GAP, GAP + 256 - 1 + GAP], f"scan starts {starts}")
    check(all(not s.passed for s in scans), "a scan of random words passed")


def test_no_pilots():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1)
    case = scenario(6, cfg, 1000, [], [], modulation="ps16")
    for o in case["out"]:
        for pol in (0, 1):
            check(o.info[pol].state == ref.PILOT_SEARCH, f"word {o.word} left SEARCH")
            check_unchanged(case, pol, o.word)
    ratios = [128 * s.magnitude / s.total for s in case["model"].scans(0) + case["model"].scans(1)]
    check(len(ratios) == 6, f"{len(ratios)} scans")
    print("    ratio of best to mean without pilots " + " ".join(f"{r:.2f}" for r in ratios))


# ----------------------------------------------------------------------------
# Acquisition and tracking
# ----------------------------------------------------------------------------
def check_lock_case(case, cfg, expect, restart=0):
    """expect is per polarization (position, sequence, shift)."""
    out = case["out"]
    lock = acquisition_word(restart, cfg)
    for pol in (0, 1):
        got = first_word(out, pol, ref.PILOT_LOCKED, restart)
        check(got == lock, f"pol {pol} first LOCKED word {got}, expected {lock}")
        verify = first_word(out, pol, ref.PILOT_VERIFY, restart)
        check(verify == lock - cfg.p, f"pol {pol} first VERIFY word {verify}")
        position, sequence, shift = expect[pol]
        for w in range(restart, lock):
            check_unchanged(case, pol, w)
        info = out[lock].info[pol]
        check(info.change == 1 and info.loss == 0, f"pol {pol} first lock flags")
        check((info.position, info.sequence, info.shift) == expect[pol],
              f"pol {pol} candidate {(info.position, info.sequence, info.shift)}")
        check(info.spacing == cfg.spacing_code, "spacing field")
        check(out[lock].lock_event, "no lock event")
        status = out[lock].status >> (16 * pol)
        check(status & 3 == 3 and (status >> 2) & 1 == sequence
              and (status >> 3) & 1 == int(sequence != pol)
              and (status >> 4) & 63 == position and (status >> 10) & 63 == shift,
              f"pol {pol} status {out[lock].status:08x}")
        starts = 0
        for w in range(lock, len(out)):
            o = out[w]
            starts += o.start[pol] != 0
            check(o.info[pol].state == ref.PILOT_LOCKED, f"pol {pol} word {w} left LOCKED")
            check(o.info[pol].errors == 0, f"pol {pol} word {w} has pilot errors")
            check_rotated(case, pol, w)
            check_masks(case, pol, w)
            check_interpolation(o, pol, cfg.p)
            if w > lock:
                check(o.info[pol].change == 0, f"pol {pol} word {w} change set")
        span = slice(lock * ref.SYMBOLS, len(out) * ref.SYMBOLS)
        valid_symbols = np.repeat([o.valid for o in out[lock:]], ref.SYMBOLS)
        opening = case["pilot"][pol][span] & (case["index"][pol][span] == 0) & valid_symbols
        if opening.any():
            check(starts > 0, f"pol {pol}: no sequence start marked")
    return lock


def test_lock_qpsk_p16():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    tracks_x = [stim.PilotTrack(16, 0, SEQ_X, 17)]
    tracks_y = [stim.PilotTrack(16, 15, SEQ_Y, 40)]
    case = scenario(7, cfg, 420, tracks_x, tracks_y, "qpsk")
    lock = check_lock_case(case, cfg, [(0, 0, 17), (15, 1, 40)])
    for pol, turns in enumerate(case["phase"]):
        got = int(case["out"][lock].angle[pol][0])
        check(angle_distance(got, table_angle_of(turns)) <= 1, f"pol {pol} angle {got}")
        removed = (case["out"][lock].phase[pol] - case["words"][lock].phase) % ref.TURN
        check(np.all(removed == 16 * case["out"][lock].angle[pol]), "out_phase")


def test_lock_ps16_p32_offset():
    cfg = ref.PilotCfg.make(spacing_p=32, dwell_d=1, half_window=1, threshold=8)
    tracks_x = [stim.PilotTrack(32, 31, SEQ_X, 3)]
    tracks_y = [stim.PilotTrack(32, 6, SEQ_Y, 63)]
    offset = 0.5 / (4 * 32)
    case = scenario(8, cfg, 1200, tracks_x, tracks_y, "ps16", phase=(0.45, 0.8), offset=offset)
    check_lock_case(case, cfg, [(31, 0, 3), (6, 1, 63)])


def test_lock_ps16_p64_edge_offset():
    cfg = ref.PilotCfg.make(spacing_p=64, dwell_d=1, half_window=1, threshold=8)
    tracks_x = [stim.PilotTrack(64, 63, SEQ_X, 0)]
    tracks_y = [stim.PilotTrack(64, 0, SEQ_Y, 31)]
    offset = -0.9 / (4 * 64)
    case = scenario(9, cfg, 4300, tracks_x, tracks_y, "ps16", phase=(0.9, 0.05), offset=offset)
    check_lock_case(case, cfg, [(63, 0, 0), (0, 1, 31)])


def test_m0_ramp():
    # With M = 0 the estimate from both neighbours wraps once a pilot step passes a quarter turn
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=0, threshold=8)
    tracks_x = [stim.PilotTrack(16, 4, SEQ_X, 9)]
    tracks_y = [stim.PilotTrack(16, 12, SEQ_Y, 22)]
    case = scenario(10, cfg, 420, tracks_x, tracks_y, "qpsk", offset=80.0 / 360 / 16)
    check_lock_case(case, cfg, [(4, 0, 9), (12, 1, 22)])
    case = scenario(10, cfg, 420, tracks_x, tracks_y, "qpsk", offset=100.0 / 360 / 16)
    verify = acquisition_word(0, cfg) - cfg.p
    for pol in (0, 1):
        check(first_word(case["out"], pol, ref.PILOT_LOCKED) is None, "locked at 100 degrees")
        check(case["out"][verify].info[pol].state == ref.PILOT_VERIFY, "no verify frame")
        frame = case["out"][verify:verify + cfg.p]
        quadrant = sum(sum(f[1] for f in o.pilot_errors[pol]) for o in frame)
        steps = sum(sum(f[2] for f in o.pilot_errors[pol]) for o in frame)
        # The first pilot of the frame has no tracked pilot before it
        check(quadrant == 63 and steps == 0, f"pol {pol} quadrant {quadrant}, steps {steps}")
        after = case["out"][verify + cfg.p].info[pol]
        check(after.state == ref.PILOT_SEARCH and after.loss == 0, "failed verify frame")


def test_step_limit():
    # Every third word invalid, so with M = 0 only the step test takes part
    for degrees, fails in ((130.0, False), (140.0, True)):
        cfg = ref.PilotCfg.make(spacing_p=64, dwell_d=1, half_window=0, threshold=8)
        lock = acquisition_word(0, cfg)
        valid = np.arange(lock + 70) % 3 != 2
        tracks_x = [stim.PilotTrack(64, 40, SEQ_X, 30)]
        tracks_y = [stim.PilotTrack(64, 41, SEQ_Y, 31)]
        case = scenario(19, cfg, lock + 70, tracks_x, tracks_y, "qpsk",
                        offset=degrees / 360 / 64, valid=valid)
        verify = lock - cfg.p
        frame = case["out"][verify:lock]
        tested = sum(1 for w in range(verify + 1, lock) if valid[w] and valid[w - 1])
        steps = sum(sum(f[2] for f in o.pilot_errors[0]) for o in frame)
        quadrant = sum(sum(f[1] for f in o.pilot_errors[0]) for o in frame)
        check(quadrant == 0, f"{degrees} deg: quadrant test took part")
        check(steps == (tested if fails else 0), f"{degrees} deg: {steps} step errors of {tested}")
        got = first_word(case["out"], 0, ref.PILOT_LOCKED)
        check((got is None) == fails, f"{degrees} deg: lock at {got}")


def test_exchanged():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=3, threshold=8)
    tracks_x = [stim.PilotTrack(16, 2, SEQ_Y, 5)]
    tracks_y = [stim.PilotTrack(16, 2, SEQ_X, 5)]
    case = scenario(11, cfg, 400, tracks_x, tracks_y, "ps16")
    lock = check_lock_case(case, cfg, [(2, 1, 5), (2, 0, 5)])
    status = case["out"][lock].status
    check((status >> 3) & 1 and (status >> 19) & 1, f"exchanged bits {status:08x}")


def test_same_sequences_tie():
    # With both sequences equal every correlator pair ties and X wins
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, seq_y=SEQ_X)
    tracks = [stim.PilotTrack(16, 7, SEQ_X, 12)]
    case = scenario(12, cfg, 400, tracks, tracks, "qpsk")
    check_lock_case(case, cfg, [(7, 0, 12), (7, 0, 12)])
    check((case["out"][-1].status >> 19) & 1 == 1, "Y not reported exchanged")


def test_dwell_tie():
    # The same pilots at positions 3 and 9 tie exactly, and the earlier dwell stays best
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1)
    tracks = [stim.PilotTrack(16, 3, SEQ_X, 12)]

    def copy(tx_x, tx_y):
        for tx in (tx_x, tx_y):
            span = np.arange(len(tx) // 16) * 16
            tx[span + 9] = tx[span + 3]

    case = scenario(20, cfg, 340, tracks, tracks, "qpsk", phase=(0.2, 0.2), extra=copy)
    scan = case["model"].scans(0)[0]
    check(scan.dwells[3].magnitude == scan.dwells[9].magnitude, "dwells do not tie")
    check(scan.position == 3, f"best position {scan.position}")
    check(first_word(case["out"], 0, ref.PILOT_VERIFY) == acquisition_word(0, cfg) - 16,
          "no verify frame")


def test_invalid_words():
    # With M = 0 a pilot of an invalid word takes the phase of the pilot before it
    for m in (0, 2):
        cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=m, threshold=8)
        tracks_x = [stim.PilotTrack(16, 9, SEQ_X, 33)]
        tracks_y = [stim.PilotTrack(16, 1, SEQ_Y, 2)]
        rng = np.random.default_rng(13)
        valid = rng.random(420) > 0.1
        case = scenario(13, cfg, 420, tracks_x, tracks_y, "ps16", valid=valid)
        check_lock_case(case, cfg, [(9, 0, 33), (1, 1, 2)])
        for o in case["out"]:
            if not o.valid:
                check(o.mask == (0, 0) and o.errors == 0, f"invalid word {o.word} mask or errors")


def test_lone_pilots():
    # From the verify frame on only every other word is valid, so every window holds one pilot
    cfg = ref.PilotCfg.make(spacing_p=64, dwell_d=1, half_window=1, threshold=0)
    lock = acquisition_word(0, cfg)
    valid = np.ones(lock + 80, bool)
    valid[lock - 64::2] = False
    tracks_x = [stim.PilotTrack(64, 17, SEQ_X, 3)]
    tracks_y = [stim.PilotTrack(64, 18, SEQ_Y, 4)]
    case = scenario(21, cfg, lock + 80, tracks_x, tracks_y, "qpsk", valid=valid)
    check_lock_case(case, cfg, [(17, 0, 3), (18, 1, 4)])


def dwell_reference(words, pol, start, cfg, dwell, points):
    """Correlator magnitudes of one dwell, computed apart from the model."""
    per_word = ref.SYMBOLS // cfg.p
    symbols = []
    for w in range(start + dwell * cfg.d * cfg.p, start + (dwell + 1) * cfg.d * cfg.p):
        re_in, im_in = words[w].symbols(pol)
        for t in range(per_word):
            i = dwell + t * cfg.p
            symbols.append((int(re_in[i]), int(im_in[i]), words[w].valid,
                            (w * per_word + t) % 64))
    diff = []
    for q in (0, 1):
        p = [complex(*points[q][i]) for i in range(64)]
        diff.append([p[i] * p[i - 1].conjugate() / 2 for i in range(64)])
    acc = np.zeros((2, 64), complex)
    for u in range(1, len(symbols)):
        ar, ai, a_valid, slot = symbols[u]
        br, bi, b_valid, _ = symbols[u - 1]
        if not (a_valid and b_valid):
            continue
        product = complex(ar, ai) * complex(br, -bi)
        c = complex(max(-32768, min(32767, math.floor((product.real + 2048) / 4096))),
                    max(-32768, min(32767, math.floor((product.imag + 2048) / 4096))))
        for q in (0, 1):
            for s in range(64):
                acc[q, s] += c * diff[q][(slot + s) % 64].conjugate()
    high = np.maximum(np.abs(acc.real), np.abs(acc.imag)).astype(np.int64).reshape(-1)
    low = np.minimum(np.abs(acc.real), np.abs(acc.imag)).astype(np.int64).reshape(-1)
    magnitude = high + (3 * low) // 8
    winner = int(np.argmax(magnitude))
    return int(magnitude[winner]), int(magnitude.sum()), winner


def test_scan_dwells():
    # Noisy PS-16QAM with garbage in invalid words, every dwell recomputed
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=2, half_window=1, threshold=8)
    rng = np.random.default_rng(22)
    valid = rng.random(600) > 0.15
    tracks_x = [stim.PilotTrack(16, 5, SEQ_X, 27)]
    tracks_y = [stim.PilotTrack(16, 10, SEQ_X, 28)]
    case = scenario(22, cfg, 600, tracks_x, tracks_y, "ps16", noise=0.2, valid=valid)
    for w, word in enumerate(case["words"]):
        if not valid[w]:
            for array in (word.x_re, word.x_im, word.y_re, word.y_im):
                array[:] = rng.integers(-32768, 32768, 64)
    model = ref.PilotRef()
    model.run(case["words"])
    points = [ref.sequence_points(SEQ_X), ref.sequence_points(SEQ_Y)]
    for pol in (0, 1):
        scan = model.scans(pol)[0]
        check(scan.start == GAP and len(scan.dwells) == 16, "scan extent")
        best = None
        for dwell in range(16):
            expected = dwell_reference(case["words"], pol, GAP, cfg, dwell, points)
            got = scan.dwells[dwell]
            check((got.magnitude, got.total, got.winner) == expected,
                  f"pol {pol} dwell {dwell}: {(got.magnitude, got.total, got.winner)} "
                  f"!= {expected}")
            if best is None or expected[0] > best[0]:
                best = expected + (dwell,)
        check((scan.position, 64 * scan.sequence + scan.shift) == (best[3], best[2]),
              "best candidate")
        check(scan.passed == (128 * best[0] > 5 * best[1]), "peak test")
    check(model.scans(0)[0].passed and (model.scans(0)[0].position, model.scans(0)[0].shift)
          == (5, 27), "X scan missed its pilots")


def test_settled_late():
    # Pilots appear only from word 500, in the middle of the second scan
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1)
    tracks_x = [stim.PilotTrack(16, 3, SEQ_X, 8, start_word=500)]
    tracks_y = [stim.PilotTrack(16, 11, SEQ_Y, 60, start_word=500)]
    case = scenario(14, cfg, 1200, tracks_x, tracks_y, "ps16")
    for pol in (0, 1):
        got = first_word(case["out"], pol, ref.PILOT_LOCKED)
        check(got is not None and got <= acquisition_bound(500, cfg),
              f"pol {pol} locked at {got}, bound {acquisition_bound(500, cfg)}")


# ----------------------------------------------------------------------------
# Errors, lock loss and restart
# ----------------------------------------------------------------------------
def test_flipped_pilot():
    # One pilot turned by half a turn: errors by the leave-one-out rules
    expected = {0: 3, 1: 3, 2: 1, 3: 1}
    for m, count in expected.items():
        cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=m, threshold=8)
        tracks_x = [stim.PilotTrack(16, 5, SEQ_X, 1)]
        tracks_y = [stim.PilotTrack(16, 5, SEQ_Y, 1)]
        flip = 360 * 64 + 16 * 2 + 5

        def corrupt(tx_x, tx_y):
            tx_x[flip] = -tx_x[flip]

        case = scenario(15, cfg, 380, tracks_x, tracks_y, "qpsk", extra=corrupt)
        lock = acquisition_word(0, cfg)
        check(first_word(case["out"], 0, ref.PILOT_LOCKED) == lock, f"M {m}: no lock")
        errors = sum(o.info[0].errors for o in case["out"])
        check(errors == count, f"M {m}: {errors} pilot errors, expected {count}")
        total = sum(o.errors for o in case["out"])
        check(total == count, f"M {m}: counted errors {total}")


def quadrant_sum(m, step):
    return sum(math.cos(l * step) for l in range(1, m + 1))


def reach(p, m):
    """Residual offset in turns per symbol at which the pilot errors fail every pilot."""
    return 1.0 / (2 * max(m + 1, 2) * p)


def test_quadrant_reach():
    # Noiseless ramps at 0.9 and 1.1 of the reach Rs / (2K), K = max(M + 1, 2) P. The
    # leave-one-out estimate of a pilot in a full window is a real multiple of the pilot,
    # positive while the cosine sum is, and at M = 0 the neighbours' mean wraps at a
    # quarter turn per pilot.
    cases = [(16, 1, 0.9), (16, 1, 1.1), (16, 2, 0.9), (16, 2, 1.1), (16, 3, 0.9),
             (16, 3, 1.1), (32, 3, 0.9), (32, 3, 1.1), (16, 7, 0.9), (16, 7, 1.1),
             (64, 1, 0.9), (64, 1, 1.1), (32, 0, 0.9), (32, 0, 1.1)]
    for p, m, fraction in cases:
        offset = fraction * reach(p, m)
        step = 2.0 * math.pi * offset * p
        if m:
            positive = quadrant_sum(m, step) > 0.05
            negative = quadrant_sum(m, step) < -0.05
        else:
            positive = step < 0.95 * math.pi / 2
            negative = step > 1.05 * math.pi / 2
        check(positive or negative, "case too close to the edge")
        cfg = ref.PilotCfg.make(spacing_p=p, dwell_d=1, half_window=m, threshold=8)
        lock = acquisition_word(0, cfg)
        tracks_x = [stim.PilotTrack(p, 1, SEQ_X, 44)]
        tracks_y = [stim.PilotTrack(p, 2, SEQ_Y, 45)]
        case = scenario(16, cfg, lock + 2 * p + 3, tracks_x, tracks_y, "qpsk", offset=offset)
        got = first_word(case["out"], 0, ref.PILOT_LOCKED)
        if positive:
            check(got == lock, f"P {p} M {m} at {fraction} of the reach: no lock")
        else:
            check(got is None, f"P {p} M {m} at {fraction} of the reach: locked")
            errors = sum(sum(f[1] for f in o.pilot_errors[0])
                         for o in case["out"][lock - p:lock])
            check(errors >= 64 - 2 * max(m, 1), f"P {p} M {m}: only {errors} quadrant failures")
        print(f"    P {p:2d} M {m} residual {fraction:.1f} of Rs/(2K): "
              f"{'locked' if got else 'no lock'}")


def test_specified_residual():
    # PS-16QAM at Es/N0 = 10 dB and the largest residual that the unit is specified for,
    # Rs / (4K), half the reach: a clean lock at the reset THRESHOLD
    for p, m in ((16, 1), (16, 7), (32, 0), (32, 1), (32, 3), (64, 1)):
        cfg = ref.PilotCfg.make(spacing_p=p, dwell_d=1, half_window=m, threshold=8)
        lock = acquisition_word(0, cfg)
        tracks_x = [stim.PilotTrack(p, 3, SEQ_X, 10)]
        tracks_y = [stim.PilotTrack(p, p - 2, SEQ_Y, 50)]
        case = scenario(24, cfg, lock + 2 * p + 3, tracks_x, tracks_y, "ps16",
                        offset=-0.5 * reach(p, m), noise=0.155)
        out = case["out"]
        errors = [sum(len([f for f in o.pilot_errors[pol] if f[0]]) for o in out[lock - p:lock])
                  for pol in (0, 1)]
        for pol in (0, 1):
            check(first_word(out, pol, ref.PILOT_LOCKED) == lock, f"P {p} M {m} pol {pol}: no lock")
        check(max(errors) <= 2, f"P {p} M {m}: verify frame errors {errors}")
        print(f"    P {p:2d} M {m}: verify frame errors {errors[0]} and {errors[1]}")


def sequence_change_case(cfgs, change_word, words=900):
    tracks_x = [stim.PilotTrack(16, 6, SEQ_X, 20),
                stim.PilotTrack(16, 6, SEQ_X, 52, start_word=change_word)]
    tracks_y = [stim.PilotTrack(16, 13, SEQ_Y, 7)]
    return scenario(17, cfgs, words, tracks_x, tracks_y, "ps16", phase=(0.3, 0.6))


def test_sequence_change():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    change = 400
    case = sequence_change_case(cfg, change)
    out = case["out"]
    lock = acquisition_word(0, cfg)
    losses = [o.word for o in out if o.info[0].loss]
    check(len(losses) == 1, f"loss words {losses}")
    loss = losses[0]
    check((loss - lock) % cfg.p == 0 and change < loss <= change + 2 * cfg.p,
          f"loss at word {loss}")
    check(out[loss].loss_event and out[loss].losses == 1, "loss event")
    check(out[loss].info[0].state == ref.PILOT_SEARCH and out[loss].info[0].change == 1,
          "loss word description")
    check(out[loss].status & 0xFFFF == ref.PILOT_SEARCH, f"status {out[loss].status:08x}")
    errors = sum(o.info[0].errors for o in out[change:loss])
    check(errors > 0, "no pilot errors before the loss")
    held = int(out[loss - 1].angle[0][63])
    relock = acquisition_word(loss, cfg)
    turn = np.exp(-2j * math.pi * held / ref.TABLE_SIZE)
    for w in range(loss, relock):
        check(out[w].source[0] == ref.SOURCE_HELD, f"word {w} source")
        check(np.all(out[w].angle[0] == held), f"word {w} not turned by the held angle")
        word = case["words"][w]
        exact = (word.x_re + 1j * word.x_im) * turn
        error = np.maximum(np.abs(out[w].x_re - exact.real), np.abs(out[w].x_im - exact.imag))
        check(error.max() <= 1.5, f"word {w} held rotation off by {error.max():.2f}")
        check(out[w].info[0].change == int(w == loss), f"word {w} change flag")
    check(first_word(out, 0, ref.PILOT_LOCKED, loss) == relock, "relock word")
    info = out[relock].info[0]
    check(info.shift == 52 and info.change == 1 and out[relock].lock_event, "relock")
    for w in range(relock, len(out)):
        check_rotated(case, 0, w)
        check_masks(case, 0, w)
    check(all(o.info[1].state == ref.PILOT_LOCKED for o in out[lock:]), "Y lost lock")


def test_restart():
    base = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    other = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=5)
    restart = 380
    cfgs = [base] * restart + [other] * 520
    plain = sequence_change_case(base, 10 ** 6)
    case = sequence_change_case(cfgs, 10 ** 6)
    for w in range(restart):
        a = plain["out"][w]
        b = case["out"][w]
        for pol in (0, 1):
            check(np.array_equal(a.x_re, b.x_re) and np.array_equal(a.y_im, b.y_im)
                  and a.info == b.info and np.array_equal(a.phase[pol], b.phase[pol]),
                  f"word {w} differs before the restart")
    out = case["out"]
    check(out[restart].restart and not out[restart - 1].restart, "restart word")
    for pol in (0, 1):
        check(out[restart - 1].info[pol].state == ref.PILOT_LOCKED, "not locked before")
        info = out[restart].info[pol]
        check(info.state == ref.PILOT_SEARCH and info.change == 1 and info.loss == 0,
              f"pol {pol} restart word description")
    check(not any(o.loss_event for o in out), "restart flagged a loss")
    relock = acquisition_word(restart, other)
    for pol in (0, 1):
        for w in range(restart, relock):
            check_unchanged(case, pol, w)
        check(first_word(out, pol, ref.PILOT_LOCKED, restart) == relock, "relock word")


def test_restart_with_loss():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    first = sequence_change_case(cfg, 400)
    loss = [o.word for o in first["out"] if o.info[0].loss][0]
    other = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4, seq_y=SEQ_X)
    cfgs = [cfg] * loss + [other] * (900 - loss)
    case = sequence_change_case(cfgs, 400)
    o = case["out"][loss]
    check(o.restart and o.info[0].loss == 0 and not o.loss_event, "loss and restart together")
    check(o.info[0].state == ref.PILOT_SEARCH and o.source[0] == ref.SOURCE_ZERO,
          "restart did not win")
    check_unchanged(case, 0, loss)


def test_enable_off_on():
    on = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    off = ref.PilotCfg(**{**on.__dict__, "en": 0})
    cfgs = [on] * 360 + [off] * 40 + [on] * 500
    case = sequence_change_case(cfgs, 10 ** 6)
    out = case["out"]
    for pol in (0, 1):
        check(out[359].info[pol].state == ref.PILOT_LOCKED, "not locked before")
        check(all(out[w].info[pol].state == ref.PILOT_OFF for w in range(360, 400)), "not OFF")
        check(out[360].info[pol].change == 1 and out[361].info[pol].change == 0, "OFF change")
        check(out[400].info[pol].state == ref.PILOT_SEARCH, "not SEARCH after enable")
        for w in range(360, acquisition_word(400, on)):
            check_unchanged(case, pol, w)
        check(first_word(out, pol, ref.PILOT_LOCKED, 400) == acquisition_word(400, on),
              "relock after enable")


def test_pilots_stop():
    # At the largest THRESHOLD a lock whose pilots stop is lost, and a candidate whose
    # pilots stop before its verify frame is not locked
    for m in (0, 1, 7):
        cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=m, threshold=15)
        lock = acquisition_word(0, cfg)
        for stop, locks in ((lock + 40, True), (lock - cfg.p, False)):
            tracks_x = [stim.PilotTrack(16, 6, SEQ_X, 20)]
            tracks_y = [stim.PilotTrack(16, 13, SEQ_Y, 7)]

            def silence(tx_x, tx_y):
                # Data in place of every pilot from the stop on
                for tx in (tx_x, tx_y):
                    n = np.arange(stop * ref.SYMBOLS, len(tx))
                    tx[n] = stim.data_symbols(np.random.default_rng(stop), n.size, "ps16")

            case = scenario(23, cfg, lock + 4 * cfg.p, tracks_x, tracks_y, "ps16", extra=silence)
            out = case["out"]
            for pol in (0, 1):
                got = first_word(out, pol, ref.PILOT_LOCKED)
                check((got == lock) == locks, f"M {m} stop {stop} pol {pol}: lock at {got}")
                frames = [sum(o.info[pol].errors for o in out[w:w + cfg.p])
                          for w in range(lock, len(out) - cfg.p + 1, cfg.p)] if locks else []
                if locks:
                    losses = [o.word for o in out if o.info[pol].loss]
                    check(len(losses) == 1 and stop < losses[0] <= stop + 2 * cfg.p,
                          f"M {m} pol {pol}: loss words {losses}")
                    check(max(frames) > 15, f"M {m} pol {pol}: frame errors {frames}")
                else:
                    check(out[lock].info[pol].state == ref.PILOT_SEARCH, "verify frame passed")
        print(f"    M {m}: lock lost after the pilots stop, false verify frame failed")


def test_threshold_zero():
    cfg = ref.PilotCfg.make(spacing_p=32, dwell_d=2, half_window=3, threshold=0)
    tracks_x = [stim.PilotTrack(32, 16, SEQ_X, 61)]
    tracks_y = [stim.PilotTrack(32, 17, SEQ_Y, 62)]
    case = scenario(18, cfg, acquisition_word(0, cfg) + 100, tracks_x, tracks_y, "qpsk")
    check_lock_case(case, cfg, [(16, 0, 61), (17, 1, 62)])


def test_reset():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    case = sequence_change_case(cfg, 10 ** 6, words=900)
    model = case["model"]
    check(first_word(case["out"], 0, ref.PILOT_LOCKED) == acquisition_word(0, cfg),
          "no lock before the reset")
    model.reset()
    out = model.run(case["words"][450:900])
    check(out[0].word == 0 and out[0].restart, "word numbering after reset")
    for pol in (0, 1):
        check(out[0].info[pol].state == ref.PILOT_SEARCH and out[0].info[pol].change == 0,
              "word 0 after reset")
        check(first_word(out, pol, ref.PILOT_LOCKED) == acquisition_word(0, cfg),
              "lock after reset")
    # The slots restart with the word count, so the shift seen changes by 4 per word of offset
    check(out[-1].info[0].shift == (20 + 450 * 4) % 64, f"shift {out[-1].info[0].shift}")


def test_restart_states():
    cfg = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    other = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=6)
    verify = acquisition_word(0, cfg) - cfg.p
    # In the first gap, mid-scan, in the gap after the scan, in VERIFY and at its judgement
    for restart in (10, 150, 290, verify + 5, verify + cfg.p):
        cfgs = [cfg] * restart + [other] * (restart + 400)
        case = sequence_change_case(cfgs, 10 ** 6, words=restart + 400)
        out = case["out"]
        for pol in (0, 1):
            check(out[restart].info[pol].state == ref.PILOT_SEARCH, f"restart {restart}")
            got = first_word(out, pol, ref.PILOT_LOCKED)
            check(got == acquisition_word(restart, other), f"restart {restart}: lock {got}")
        check(not any(o.lock_event for o in out[:acquisition_word(restart, other)]),
              f"restart {restart}: lock event")


def test_restart_grid():
    # A new spacing restarts both; the two words before keep the old grid
    base = ref.PilotCfg.make(spacing_p=16, dwell_d=1, half_window=1, threshold=4)
    other = ref.PilotCfg.make(spacing_p=32, dwell_d=1, half_window=3, threshold=4)
    restart = 383
    plain = sequence_change_case(base, 10 ** 6, words=700)
    case = sequence_change_case([base] * restart + [other] * 317, 10 ** 6, words=700)
    for w in range(restart):
        a = plain["out"][w]
        b = case["out"][w]
        check(np.array_equal(a.x_re, b.x_re) and np.array_equal(a.y_re, b.y_re)
              and a.info == b.info, f"word {w} differs before the restart")
    for pol in (0, 1):
        check(case["out"][restart - 1].info[pol].state == ref.PILOT_LOCKED, "not locked")
        for w in range(restart, 698):
            check_unchanged(case, pol, w)


def test_unclamped_input():
    # M above 128 / P - 1 and a spacing code of 3 at the unit input act as the register
    # would store them, and a restart compares the fields as they arrive
    wide = ref.PilotCfg.make(spacing_p=64, dwell_d=1, half_window=7)
    check(wide.m == 1, "M not clamped at the unit")
    odd = ref.PilotCfg(**{**wide.__dict__, "spacing": 3})
    check(odd.p == 64 and odd.spacing_code == 2 and odd.m == 1, "spacing code 3")
    other = ref.PilotCfg(**{**wide.__dict__, "half_window": 5})
    rng = np.random.default_rng(25)
    words = stim.random_words(rng, 24, [wide] * 8 + [other] * 8 + [odd] * 8)
    out = ref.PilotRef().run(words)
    check([o.word for o in out if o.restart] == [0, 8, 16], "restarts on raw fields")


TESTS = [name for name in list(globals()) if name.startswith("test_")]


def main(argv):
    selected = argv or TESTS
    failed = 0
    for name in selected:
        if name not in TESTS:
            print(f"FAIL {name}: unknown test")
            failed += 1
            continue
        start = time.time()
        try:
            globals()[name]()
        except CheckFailure as error:
            print(f"FAIL {name}: {error}")
            failed += 1
            continue
        except Exception as error:  # a crash is a failure, never a skip
            print(f"FAIL {name}: {type(error).__name__}: {error}")
            failed += 1
            continue
        print(f"PASS {name} ({time.time() - start:.1f} s)")
    print(f"{len(selected) - failed} of {len(selected)} passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

#!/usr/bin/env python3
# ============================================================================
# pilot_figures.py
# Ring-select residual and pilot scan peak statistics
# ============================================================================
"""Prints the Monte Carlo figures of the pilot unit's specification.

Run from any folder: python3 dv/model/pilot_figures.py [residual | check | weights | scan |
errors | equalizer]
With no argument every section but equalizer is printed. Seeds are fixed. A run
takes a few minutes, and the equalizer section, which runs the whole receiver
model on 32 scenarios, about ten more on two cores.
"""

import multiprocessing
import os
import sys
import tempfile

import numpy as np

RS = 64 * 1e9 / 3.0
SYM_UNIT = 4096
RING_EDGE_LOW = 2145
RING_EDGE_HIGH = 5615
INNER_SHIFT = 8
CORNER_SHIFT = 13
SHAPING_3_2_BITS = 0.2207
SHAPINGS = ((3.2, 0.2207), (3.6, 0.1420), (4.0, 0.0))
AVG_LOG2 = (6, 8, 10, 12)
# Window span K = max(M + 1, 2) * P, the symbols over which the pilot errors reach
SPANS = (32, 64, 128)
PAIRS_PER_WORD = 64
PEAK_FACTOR = 5
SCAN_SEED = 7
RESIDUAL_SEED = 3
ERRORS_SEED = 11
ERRORS_FRAMES = 2000
QUADRANT_LIMIT = np.pi / 4
STEP_LIMIT = 0.75 * np.pi
THRESHOLD_MAX = 15

# Reset values of PILOT_SEQ_X0 to X3 and Y0 to Y3
RESET_SEQ_X = (0x8E889CE8, 0x7AE60C8B, 0x5DF5A324, 0xCB5AA493)
RESET_SEQ_Y = (0x846E45A8, 0x71FDDEB8, 0x26044573, 0xEAF558AC)

LEVELS = np.array([-3, -1, 1, 3])
POINTS = (LEVELS[:, None] + 1j * LEVELS[None, :]).ravel() / np.sqrt(10.0)
ENERGY = np.abs(POINTS) ** 2
CORNER = 3 * (1 + 1j) / np.sqrt(10.0)


def weights(nu):
    w = np.exp(-nu * 10.0 * ENERGY)
    return w / w.sum()


def sequence(words):
    p = []
    for value in words:
        for i in range(16):
            code = (value >> (2 * i)) & 3
            p.append((1 - 2 * (code & 1)) + 1j * (1 - 2 * (code >> 1)))
    return np.array(p)


def stream(rng, count, nu, spacing, snr_db, pilots=None, offset=0):
    if nu is None:
        s = 1j ** rng.integers(0, 4, count) * (1 + 1j) / np.sqrt(2.0)
        spacing = None
    else:
        s = POINTS[rng.choice(16, count, p=weights(nu))]
    if spacing:
        index = np.arange(offset, count, spacing)
        if pilots is None:
            s[index] = 1j ** rng.integers(0, 4, index.size) * CORNER
        else:
            s[index] = pilots[(np.arange(index.size) + rng.integers(0, 64)) % 64] * CORNER / (1 + 1j)
    power = np.mean(np.abs(s) ** 2)
    noise = rng.normal(size=count) + 1j * rng.normal(size=count)
    return s + noise * np.sqrt(power / 2 * 10 ** (-snr_db / 10))


# ----------------------------------------------------------------------------
# Fourth-power estimator, blind and ring select
# ----------------------------------------------------------------------------
def round_shift(x, shift):
    return np.floor((x + 2.0 ** (shift - 1)) / 2.0 ** shift)


def saturate(x):
    return np.clip(x, -32768, 32767)


def fourth_power(re, im, ring, corner_shift=CORNER_SHIFT):
    re2 = saturate(round_shift(re * re - im * im, 12))
    im2 = saturate(round_shift(2 * re * im, 12))
    a = re2 * re2 - im2 * im2
    b = 2 * re2 * im2
    outer = saturate(round_shift(a, corner_shift)) + 1j * saturate(round_shift(b, corner_shift))
    if not ring:
        return outer
    inner = saturate(round_shift(a, INNER_SHIFT)) + 1j * saturate(round_shift(b, INNER_SHIFT))
    power = np.floor((re * re + im * im) / 4096)
    return np.where(power < RING_EDGE_LOW, inner, np.where(power >= RING_EDGE_HIGH, outer, 0))


def pair_statistics(rng, nu, spacing, snr_db, ring, count=8_000_000, corner_shift=CORNER_SHIFT):
    y = stream(rng, count, nu, spacing, snr_db) * SYM_UNIT * np.exp(1j * rng.uniform(0, 2 * np.pi))
    z4 = fourth_power(np.round(y.real), np.round(y.imag), ring, corner_shift)
    c = z4[1::2] * np.conj(z4[0::2]) / 4096
    mean = c.mean()
    return mean, float(np.mean(np.abs(c - mean) ** 2))


def residual_mhz(mean, variance, avg_log2):
    pairs = PAIRS_PER_WORD * 2 ** avg_log2
    angle = np.sqrt(variance / (2 * pairs)) / abs(mean)
    return angle / (2 * np.pi * 4) * RS / 1e6


def smallest_average(mean, variance, span):
    for avg_log2 in range(16):
        if 4 * residual_mhz(mean, variance, avg_log2) <= RS / (4 * span) / 1e6:
            return avg_log2
    return -1


def print_residual():
    rng = np.random.default_rng(RESIDUAL_SEED)
    print("Rms residual offset in MHz, PS-16QAM at 3.2 bits with pilots every 64 symbols")
    print("Es/N0  Mode    Pair SNR   " + "  ".join("AVG_LOG2 %2d" % a for a in AVG_LOG2))
    for snr_db in (10, 14, 18):
        for ring in (False, True):
            mean, variance = pair_statistics(rng, SHAPING_3_2_BITS, 64, snr_db, ring)
            cells = "  ".join("%11.1f" % residual_mhz(mean, variance, a) for a in AVG_LOG2)
            print("%2d dB  %-6s  %.2e   %s" % (snr_db, "ring" if ring else "blind",
                                             abs(mean) ** 2 / variance, cells))
    print("Uniform 16QAM for comparison")
    for snr_db in (10, 18):
        for ring in (False, True):
            mean, variance = pair_statistics(rng, 0.0, None, snr_db, ring)
            cells = "  ".join("%11.1f" % residual_mhz(mean, variance, a) for a in AVG_LOG2)
            print("%2d dB  %-6s  %.2e   %s" % (snr_db, "ring" if ring else "blind",
                                             abs(mean) ** 2 / variance, cells))
    print("Smallest AVG_LOG2 with four times the rms residual within Rs/(4K),")
    print("pilots every 64 symbols, -1 where 15 is not enough")
    print("Entropy  Es/N0  Mode    " + "  ".join("K = %d" % k for k in SPANS))
    for bits, nu in SHAPINGS:
        for snr_db in (10, 14, 18):
            for ring in (False, True):
                mean, variance = pair_statistics(rng, nu, 64, snr_db, ring)
                values = [smallest_average(mean, variance, k) for k in SPANS]
                print("%.1f      %2d dB  %-6s  %s" % (bits, snr_db, "ring" if ring else "blind",
                                                   "  ".join("%6d" % v for v in values)))
    for snr_db in (10, 14, 18):
        mean, variance = pair_statistics(rng, None, None, snr_db, False)
        values = [smallest_average(mean, variance, k) for k in SPANS]
        print("QPSK     %2d dB  blind   %s" % (snr_db, "  ".join("%6d" % v for v in values)))


def print_check(updates=300, snr_db=10, avg_log2=6):
    rng = np.random.default_rng(RESIDUAL_SEED)
    pairs = PAIRS_PER_WORD * 2 ** avg_log2
    angles = []
    for _ in range(updates):
        y = stream(rng, 2 * pairs, SHAPING_3_2_BITS, 64, snr_db) * SYM_UNIT
        y = y * np.exp(1j * rng.uniform(0, 2 * np.pi))
        z4 = fourth_power(np.round(y.real), np.round(y.imag), True)
        angles.append(np.angle((z4[1::2] * np.conj(z4[0::2]) / 4096).sum()))
    error = np.angle(np.exp(1j * np.array(angles)))
    direct = np.sqrt(np.mean(error ** 2)) / (2 * np.pi * 4) * RS / 1e6
    mean, variance = pair_statistics(rng, SHAPING_3_2_BITS, 64, snr_db, True)
    print("Ring select, %d dB, AVG_LOG2 %d: %d whole periods %.1f MHz rms, pair statistics %.1f MHz"
          % (snr_db, avg_log2, updates, direct, residual_mhz(mean, variance, avg_log2)))


def print_weights():
    rng = np.random.default_rng(RESIDUAL_SEED)
    print("Ring select, rms residual in MHz at AVG_LOG2 6 for corner shifts 13 (weight 2^-5")
    print("against the inner ring) and 14 (2^-6), pilots every 64 symbols")
    print("Entropy  Es/N0   Shift 13   Shift 14")
    for bits, nu in SHAPINGS:
        for snr_db in (10, 14, 18):
            cells = []
            for corner_shift in (13, 14):
                mean, variance = pair_statistics(rng, nu, 64, snr_db, True, 2_000_000, corner_shift)
                cells.append("%9.1f" % residual_mhz(mean, variance, 6))
            print("%.1f      %2d dB  %s" % (bits, snr_db, "  ".join(cells)))


# ----------------------------------------------------------------------------
# Pilot scan in floating point
# ----------------------------------------------------------------------------
def magnitude(a):
    x = np.abs(a.real)
    y = np.abs(a.imag)
    return np.maximum(x, y) + 0.375 * np.minimum(x, y)


def scan_ratio(rng, spacing, dwell, snr_db, with_pilots, offset_turns):
    px = sequence(RESET_SEQ_X)
    py = sequence(RESET_SEQ_Y)
    position = int(rng.integers(0, spacing))
    count = 64 * spacing * (spacing * dwell + 1)
    r = stream(rng, count, SHAPING_3_2_BITS, spacing if with_pilots else None, snr_db, px, position)
    r = r * np.exp(1j * (2 * np.pi * offset_turns * np.arange(count) + rng.uniform(0, 2 * np.pi)))
    diff = [p * np.conj(np.roll(p, 1)) / 2 for p in (px, py)]
    slots = np.arange(1, 64 * dwell)
    best = (-1.0, 0.0)
    for o in range(spacing):
        first = o * dwell * spacing * 64
        candidates = r[first + o:first + dwell * spacing * 64:spacing]
        c = candidates[1:] * np.conj(candidates[:-1])
        acc = np.array([(c * np.conj(d[(slots + s) % 64])).sum() for d in diff for s in range(64)])
        m = magnitude(acc)
        if m.max() > best[0]:
            best = (m.max(), m.mean())
    return best[0] / best[1]


def print_scan():
    rng = np.random.default_rng(SCAN_SEED)
    cases = (
        ("pilots", 16, 1, 4, True, 0.0, 40),
        ("pilots", 64, 1, 4, True, 1 / (4 * 64), 15),
        ("pilots", 32, 2, 10, True, 0.0, 15),
        ("none", 16, 1, 10, False, 0.0, 40),
        ("none", 64, 4, 10, False, 0.0, 15),
    )
    print("Best candidate over the mean of its dwell, PS-16QAM at 3.2 bits")
    print("Link    P   D  Es/N0  Offset     Scans  Smallest  Mean   Largest")
    for name, spacing, dwell, snr_db, pilots, offset, scans in cases:
        ratios = [scan_ratio(rng, spacing, dwell, snr_db, pilots, offset) for _ in range(scans)]
        print("%-6s  %2d  %d  %2d dB  %-9s  %5d  %8.2f  %5.2f  %7.2f" % (
            name, spacing, dwell, snr_db, ("Rs/%d" % round(1 / offset)) if offset else "0", scans,
            min(ratios), float(np.mean(ratios)), max(ratios)))
    print("Peak factor of the specification: %d" % PEAK_FACTOR)


# ----------------------------------------------------------------------------
# Pilot errors of a frame in floating point
# ----------------------------------------------------------------------------
def wrap(phase):
    return (phase + np.pi) % (2 * np.pi) - np.pi


def frame_errors(rng, spacing, half, snr_db, with_pilots, offset_turns):
    """Pilot errors of each frame of 64 tracked pilots, the true candidate where pilots are
    sent and a false one on data alone, PS-16QAM at 3.2 bits."""
    count = 64 * ERRORS_FRAMES + 2 * half + 2
    p = weights(SHAPING_3_2_BITS)
    expected = 1j ** rng.integers(0, 4, count) * (1 + 1j) / np.sqrt(2.0)
    if with_pilots:
        power = (1 - 1 / spacing) * float((p * ENERGY).sum()) + abs(CORNER) ** 2 / spacing
        turns = rng.uniform() + offset_turns * spacing * np.arange(count)
        r = abs(CORNER) * expected * np.exp(2j * np.pi * turns)
    else:
        power = float((p * ENERGY).sum())
        r = POINTS[rng.choice(16, count, p=p)]
    noise = rng.normal(size=count) + 1j * rng.normal(size=count)
    z = (r + noise * np.sqrt(power / 2 * 10 ** (-snr_db / 10))) * np.conj(expected)
    window = np.convolve(z, np.ones(2 * half + 1), mode="same")
    theta = np.angle(window)
    k = np.arange(half + 1, half + 1 + 64 * ERRORS_FRAMES)
    if half > 0:
        v = z[k] * np.conj(window[k] - z[k])
        quadrant = v.real <= np.abs(v.imag)
    else:
        estimate = theta[k - 1] + wrap(theta[k + 1] - theta[k - 1]) / 2
        quadrant = np.abs(wrap(theta[k] - estimate)) >= QUADRANT_LIMIT
    step = np.abs(wrap(theta[k] - theta[k - 1])) > STEP_LIMIT
    return (quadrant | step).reshape(ERRORS_FRAMES, 64).sum(axis=1)


def print_errors(snr_db=10):
    rng = np.random.default_rng(ERRORS_SEED)
    print("Pilot errors per frame of 64 pilots, PS-16QAM at 3.2 bits, Es/N0 %d dB, %d frames"
          % (snr_db, ERRORS_FRAMES))
    print(" P  M  K     True, offset 0      True, Rs/(4K)       False candidate")
    print("             mean  largest       mean  largest       mean  smallest  at most %d"
          % THRESHOLD_MAX)
    for spacing, half in ((32, 0), (32, 1), (32, 3), (16, 7), (64, 1)):
        span = max(half + 1, 2) * spacing
        still = frame_errors(rng, spacing, half, snr_db, True, 0.0)
        edge = frame_errors(rng, spacing, half, snr_db, True, 1 / (4 * span))
        false = frame_errors(rng, spacing, half, snr_db, False, 0.0)
        print("%2d  %d  %3d  %6.2f  %7d     %6.2f  %7d     %6.2f  %8d  %9d" % (
            spacing, half, span, still.mean(), still.max(), edge.mean(), edge.max(),
            false.mean(), false.min(), np.count_nonzero(false <= THRESHOLD_MAX)))


# ----------------------------------------------------------------------------
# Blind equalizer start on shaped 16QAM
# ----------------------------------------------------------------------------
EQUALIZER_SEEDS = range(2101, 2109)
EQUALIZER_CASES = ((3.2, None), (3.6, None), (4.0, None), (3.2, 3000))


def equalizer_snr(case):
    """SNR of words 4000 to 5990 of a 16QAM scenario with a random rotation, shaped from
    word 0 or after a uniform start, or None where the outputs are not separated, and the
    largest frequency estimate errors in MHz before decision-directed mode and in it."""
    import gen
    import receiver
    import score
    seed, entropy, start = case
    definition = {
        "name": "equalizer", "seed": seed, "clocks": 6000, "modulation": "16qam",
        "esn0_db": 18.0, "disp_ps_nm": 6000, "freq_offset_hz": 1e9,
        "score_windows": [[4000, 5990]],
        "receiver_options": {"cma_radius": "auto", "grad_advance": 1, "foe_ring_select": 1},
        "registers": {"ADC_LOOP": "0x00070868", "FOE_CTRL": "0x0000010A", "BPS_CTRL": "0x00001C0F",
                      "MIMO_CTRL": "0x00066600", "MIMO_UPDATES": "0x00400060"}}
    if entropy < 4.0:
        definition["shaping"] = {"entropy": entropy, "from_clock": start}
    try:
        with tempfile.TemporaryDirectory() as folder:
            results, res = gen.build(definition, os.path.join(folder, "equalizer"), write_vectors=False)
    except score.ScoreError:
        return None, None, None
    snr = results["windows"][0]["snr_db"]

    # Each estimate lands a few words after its period, which is 1024 words at AVG_LOG2 10
    step = res["foe_step"]
    first_dd = int(np.argmax(res["mode_trace"] == receiver.EQ_DD)) * receiver.UPDATE_WORDS
    lands = np.nonzero(np.diff(step))[0] + 1
    error = np.abs(step[lands] / (2 * np.pi) * RS - definition["freq_offset_hz"]) / 1e6
    before = error[lands <= first_dd]
    during = error[lands >= first_dd + 2 * 1024]
    return (snr if snr > 0 else None, float(before.max()) if before.size else None,
            float(during.max()) if during.size else None)


def print_equalizer():
    sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
    cases = [(seed, entropy, start) for entropy, start in EQUALIZER_CASES for seed in EQUALIZER_SEEDS]
    with multiprocessing.Pool(2) as pool:
        outcomes = pool.map(equalizer_snr, cases)
    snrs = [o[0] for o in outcomes]
    print("SNR in dB of words 4000 to 5990, 16QAM at Es/N0 18 dB, random rotation, CMA radius of")
    print("the symbols that CMA sees, '-' where the outputs are not separated or the SNR is below")
    print("10 dB")
    print("Entropy  Start        " + "  ".join("%6d" % seed for seed in EQUALIZER_SEEDS) + "  Above 10 dB")
    for i, (entropy, start) in enumerate(EQUALIZER_CASES):
        row = snrs[i * len(EQUALIZER_SEEDS):(i + 1) * len(EQUALIZER_SEEDS)]
        cells = "  ".join("%6s" % ("-" if v is None or v < 10 else "%.2f" % v) for v in row)
        good = sum(1 for v in row if v is not None and v >= 10)
        label = "uniform" if entropy >= 4.0 else "to word %d" % start if start else "shaped"
        print("%.1f      %-12s%s  %d of %d" % (entropy, label, cells, good, len(row)))
    print("Largest frequency estimate error in MHz of the separated cases, before decision-directed")
    print("mode and from its second period on")
    for i, (entropy, start) in enumerate(EQUALIZER_CASES):
        rows = outcomes[i * len(EQUALIZER_SEEDS):(i + 1) * len(EQUALIZER_SEEDS)]
        kept = [o for o in rows if o[0] is not None and o[0] >= 10]
        before = max((o[1] for o in kept if o[1] is not None), default=float("nan"))
        during = max((o[2] for o in kept if o[2] is not None), default=float("nan"))
        label = "uniform" if entropy >= 4.0 else "to word %d" % start if start else "shaped"
        print("%.1f      %-12s%8.1f  %8.1f" % (entropy, label, before, during))


def main():
    which = sys.argv[1] if len(sys.argv) > 1 else "all"
    if which in ("all", "residual"):
        print_residual()
    if which in ("all", "check"):
        print_check()
    if which in ("all", "weights"):
        print_weights()
    if which in ("all", "scan"):
        print_scan()
    if which in ("all", "errors"):
        print_errors()
    if which == "equalizer":
        print_equalizer()


if __name__ == "__main__":
    main()

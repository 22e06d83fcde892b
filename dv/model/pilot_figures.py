#!/usr/bin/env python3
# ============================================================================
# pilot_figures.py
# Ring-select residual and pilot scan peak statistics
# ============================================================================
"""Prints the Monte Carlo figures of the pilot unit's specification.

Run from any folder: python3 dv/model/pilot_figures.py [residual | check | scan]
With no argument both are printed. Seeds are fixed, and a run takes a few
minutes.
"""

import sys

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
SPACINGS = (16, 32, 64)
PAIRS_PER_WORD = 64
PEAK_FACTOR = 5
SCAN_SEED = 7
RESIDUAL_SEED = 3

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


def fourth_power(re, im, ring):
    re2 = saturate(round_shift(re * re - im * im, 12))
    im2 = saturate(round_shift(2 * re * im, 12))
    a = re2 * re2 - im2 * im2
    b = 2 * re2 * im2
    outer = saturate(round_shift(a, CORNER_SHIFT)) + 1j * saturate(round_shift(b, CORNER_SHIFT))
    if not ring:
        return outer
    inner = saturate(round_shift(a, INNER_SHIFT)) + 1j * saturate(round_shift(b, INNER_SHIFT))
    power = np.floor((re * re + im * im) / 4096)
    return np.where(power < RING_EDGE_LOW, inner, np.where(power >= RING_EDGE_HIGH, outer, 0))


def pair_statistics(rng, nu, spacing, snr_db, ring, count=8_000_000):
    y = stream(rng, count, nu, spacing, snr_db) * SYM_UNIT * np.exp(1j * rng.uniform(0, 2 * np.pi))
    z4 = fourth_power(np.round(y.real), np.round(y.imag), ring)
    c = z4[1::2] * np.conj(z4[0::2]) / 4096
    mean = c.mean()
    return mean, float(np.mean(np.abs(c - mean) ** 2))


def residual_mhz(mean, variance, avg_log2):
    pairs = PAIRS_PER_WORD * 2 ** avg_log2
    angle = np.sqrt(variance / (2 * pairs)) / abs(mean)
    return angle / (2 * np.pi * 4) * RS / 1e6


def smallest_average(mean, variance, spacing):
    for avg_log2 in range(16):
        if 4 * residual_mhz(mean, variance, avg_log2) <= RS / (4 * spacing) / 1e6:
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
    print("Smallest AVG_LOG2 with four times the rms residual within Rs/(4P),")
    print("pilots every 64 symbols, -1 where 15 is not enough")
    print("Entropy  Es/N0  Mode    " + "  ".join("P = %d" % p for p in SPACINGS))
    for bits, nu in SHAPINGS:
        for snr_db in (10, 14, 18):
            for ring in (False, True):
                mean, variance = pair_statistics(rng, nu, 64, snr_db, ring)
                values = [smallest_average(mean, variance, p) for p in SPACINGS]
                print("%.1f      %2d dB  %-6s  %s" % (bits, snr_db, "ring" if ring else "blind",
                                                   "  ".join("%6d" % v for v in values)))
    for snr_db in (10, 14, 18):
        mean, variance = pair_statistics(rng, None, None, snr_db, False)
        values = [smallest_average(mean, variance, p) for p in SPACINGS]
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


def main():
    which = sys.argv[1] if len(sys.argv) > 1 else "all"
    if which in ("all", "residual"):
        print_residual()
    if which in ("all", "check"):
        print_check()
    if which in ("all", "scan"):
        print_scan()


if __name__ == "__main__":
    main()

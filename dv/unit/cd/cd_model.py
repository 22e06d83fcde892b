#!/usr/bin/env python3
# ============================================================================
# cd_model.py
# Dispersion coefficient model and test tables
# ============================================================================

import argparse
import pathlib

import numpy as np

# ----------------------------------------------------------------------------
# Physical constants and sample rate
# ----------------------------------------------------------------------------
WAVELENGTH = 1550e-9          # m
LIGHT_SPEED = 299792458.0     # m/s
SAMPLE_RATE = 128 * 1e9 / 3   # 128 samples per 3.000 ns clock
PS_PER_NM = 1e-3              # s/m
COEF_SCALE = 1 << 14          # Q1.14
FFT_LANES = 256
SEED = 20250611


def bin_frequency(points):
    """Frequency in Hz of every FFT bin k."""
    k = np.arange(points)
    return np.where(k < points // 2, k, k - points) * SAMPLE_RATE / points


EDGE_RESET = 308            # CD_BAND.EDGE, Fs/1024 units
EDGE_LOW = 128
EDGE_HIGH = 512


def edge_entry(edge, points):
    """Bank entry of the band edge: EDGE limited to 128 .. 512, scaled to N points."""
    return min(max(int(edge), EDGE_LOW), EDGE_HIGH) * points // 1024


def band_square(points, edge):
    """m^2 - 2 r^2 with r = max(0, m - E) for every bin k, m = min(k, N - k)."""
    k = np.arange(points, dtype=np.int64)
    m = np.minimum(k, points - k)
    r = np.maximum(0, m - edge_entry(edge, points))
    return m * m - 2 * r * r


def coefficient(disp, points, edge=EDGE_RESET):
    """Exact band-limited coefficient for every bin k.

    Up to the edge this is exp(-j*pi*lambda^2*D*f^2/c). Past it the phase
    follows K*D*(m^2 - 2 r^2) turns, so the group delay falls back.
    """
    step = WAVELENGTH**2 * PS_PER_NM * (SAMPLE_RATE / points) ** 2 / (2 * LIGHT_SPEED)
    return np.exp(-2j * np.pi * step * disp * band_square(points, edge))


def bank_coefficient(disp, points, edge=EDGE_RESET):
    """Coefficients indexed by bank entry m = min(k, N - k), m = 0 .. N/2."""
    return coefficient(disp, points, edge)[: points // 2 + 1]


def ideal_response(disp, freq):
    """Dispersion compensation exp(-j*pi*lambda^2*D*f^2/c) at any frequency."""
    return np.exp(-1j * np.pi * WAVELENGTH**2 * disp * PS_PER_NM * freq**2 / LIGHT_SPEED)


# ----------------------------------------------------------------------------
# Fixed-point generator and multiplier of the specification
# ----------------------------------------------------------------------------
PHASE_FRAC = 34
TABLE_BITS = 12
SCALE_FRAC = 50


def beta_scale():
    """Phase step per ps/nm per bin squared at 1024 points, 2**-50 turns."""
    step = WAVELENGTH**2 * PS_PER_NM * (SAMPLE_RATE / 1024) ** 2 / (2 * LIGHT_SPEED)
    return int(np.floor(step * 2**SCALE_FRAC + 0.5))


def table(address):
    angle = 2 * np.pi * address / (1 << TABLE_BITS)
    return (np.floor(COEF_SCALE * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(COEF_SCALE * np.sin(angle) + 0.5).astype(np.int64))


def bank_fixed(disp, points, edge=EDGE_RESET):
    """Bank entries as Q1.14 integers (re, im), entries m = 0 .. N/2."""
    shift = SCALE_FRAC - PHASE_FRAC - 2 * (10 - int(np.log2(points)))
    beta = (disp * beta_scale() + (1 << (shift - 1))) >> shift
    square = band_square(points, edge)[: points // 2 + 1]
    phase = (np.int64(beta) * square) % (1 << PHASE_FRAC)
    drop = PHASE_FRAC - TABLE_BITS
    angle = ((phase >> drop) + ((phase >> (drop - 1)) & 1)) % (1 << TABLE_BITS)
    quadrant = angle >> (TABLE_BITS - 2)
    cosine, sine = table(angle % (1 << (TABLE_BITS - 2)))
    re = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [cosine, -sine, -cosine], sine)
    im = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [-sine, -cosine, sine], cosine)
    return re, im


def multiply_fixed(y_re, y_im, c_re, c_im):
    """Product rounded half up to the sample grid and saturated to 16 bits."""
    half = 1 << 13
    re = (y_re * c_re - y_im * c_im + half) >> 14
    im = (y_re * c_im + y_im * c_re + half) >> 14
    return np.clip(re, -32768, 32767), np.clip(im, -32768, 32767)


def digit_order_bins(points):
    """Bin held at digit-order position p = c*256 + l (bit reversal)."""
    bits = int(np.log2(points))
    positions = np.arange(points)
    bins = np.zeros(points, dtype=np.int64)
    for b in range(bits):
        bins |= ((positions >> b) & 1) << (bits - 1 - b)
    return bins


def bank_map(points):
    bins = digit_order_bins(points)
    return np.minimum(bins, points - bins)


def test_settings(disp_max, count, seed=SEED):
    """Fixed list of (dispersion, band edge).

    Zero, both limits and one ps/nm each way at the reset edge, both limits
    over the full band, then random values with random edges that include
    edges outside the field's range.
    """
    rng = np.random.default_rng(seed + disp_max)
    values = [(d, EDGE_RESET) for d in (0, disp_max, -disp_max, 1, -1)]
    values += [(disp_max, EDGE_HIGH), (-disp_max, EDGE_HIGH)]
    for _ in range(count):
        values.append((int(rng.integers(-disp_max, disp_max + 1)), int(rng.integers(64, 700))))
    return values


# ----------------------------------------------------------------------------
# Table files for the testbench
# ----------------------------------------------------------------------------
def write_tables(points, disp_max, count, out):
    out.mkdir(parents=True, exist_ok=True)
    values = test_settings(disp_max, count)

    with open(out / "disp_list.txt", "w") as f:
        f.write(f"{len(values)}\n")
        for disp, edge in values:
            f.write(f"{disp} {edge}\n")

    with open(out / "coef_table.txt", "w") as f:
        for disp, edge in values:
            c = bank_coefficient(disp, points, edge) * COEF_SCALE
            for z in c:
                f.write(f"{z.real:.9f} {z.imag:.9f}\n")

    with open(out / "bank_map.txt", "w") as f:
        for m in bank_map(points):
            f.write(f"{m}\n")


# ----------------------------------------------------------------------------
# Error of the fixed-point generator over every dispersion value
# ----------------------------------------------------------------------------
def sweep(points, disp_max, edge):
    worst_phase = 0.0
    worst_vector = 0.0
    worst_sqnr = np.inf
    noise = 0.0
    for disp in range(-disp_max, disp_max + 1):
        re, im = bank_fixed(disp, points, edge)
        coef = (re + 1j * im) / COEF_SCALE
        exact = bank_coefficient(disp, points, edge)
        error = coef - exact
        phase = np.abs(np.angle(coef * np.conj(exact))) / (2 * np.pi)
        power = np.sum(np.abs(error) ** 2)
        noise += power
        worst_phase = max(worst_phase, phase.max())
        worst_vector = max(worst_vector, np.abs(error).max())
        worst_sqnr = min(worst_sqnr, 10 * np.log10(exact.size / power) if power else np.inf)
    mean_sqnr = 10 * np.log10((2 * disp_max + 1) * (points // 2 + 1) / noise)
    print(f"N={points} D=+-{disp_max} EDGE={edge}: worst phase {worst_phase:.4e} turns, "
          f"worst |error| {worst_vector:.4e}, worst bank SQNR {worst_sqnr:.2f} dB, "
          f"mean SQNR {mean_sqnr:.2f} dB")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--points", type=int, required=True)
    parser.add_argument("--disp-max", type=int, required=True)
    parser.add_argument("--random", type=int, default=12)
    parser.add_argument("--out")
    parser.add_argument("--sweep", action="store_true")
    parser.add_argument("--edge", type=int, default=EDGE_RESET)
    args = parser.parse_args()
    if args.sweep:
        sweep(args.points, args.disp_max, args.edge)
    else:
        write_tables(args.points, args.disp_max, args.random, pathlib.Path(args.out))


if __name__ == "__main__":
    main()

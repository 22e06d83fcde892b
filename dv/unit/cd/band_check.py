#!/usr/bin/env python3
# ============================================================================
# band_check.py
# Overlap-save tone response of the generated banks
# ============================================================================

import argparse
import pathlib
import sys

import numpy as np

import cd_check
import cd_model

# ----------------------------------------------------------------------------
# Limit and tones
# ----------------------------------------------------------------------------
# Round trip of framer, FFT, IFFT and discard at unit gain, from the FFT
# unit's quantization limits
SQNR_LIMIT = 47.0            # dB
TONES = 48                   # per sign of frequency
LOWEST = 0.01                # fraction of the sample rate
OFF_BIN = 0.37               # tones sit this far between bins
BLOCKS = 24
BUILDS = ((256, 12000), (1024, 50000))


def overlap_save(points, coefficient, signal):
    """Kept half blocks of a 50% overlap-save filter, floating point."""
    half = points // 2
    quarter = points // 4
    out = []
    kept = []
    for block in range(1, BLOCKS + 1):
        low = block * half - quarter
        segment = signal[low:low + points]
        filtered = np.fft.ifft(np.fft.fft(segment) * coefficient)
        out.append(filtered[quarter:quarter + half])
        kept.append(segment[quarter:quarter + half])
    return np.concatenate(out), np.concatenate(kept)


def tone_sqnr(points, bank, disp, freq):
    """SQNR of one complex tone against the ideal compensation at its frequency."""
    k = np.arange(points)
    coefficient = bank[np.minimum(k, points - k)]
    n = np.arange((BLOCKS + 2) * points)
    tone = np.exp(2j * np.pi * freq / cd_model.SAMPLE_RATE * n)
    out, kept = overlap_save(points, coefficient, tone)
    error = out - cd_model.ideal_response(disp, freq) * kept
    return 10 * np.log10(np.sum(np.abs(kept) ** 2) / np.sum(np.abs(error) ** 2))


def tone_frequencies(points, entry):
    """Tones from LOWEST to just inside the edge, each OFF_BIN between bins."""
    bins = np.linspace(LOWEST * points, entry - 1, TONES)
    bins = np.floor(bins) + OFF_BIN
    bins = bins[bins < entry]
    freq = bins * cd_model.SAMPLE_RATE / points
    return np.concatenate([freq, -freq])


def measure(points, disp, entry, coef):
    """Worst tone SQNR inside the edge entry, and its frequency."""
    freq = tone_frequencies(points, entry)
    sqnr = np.array([tone_sqnr(points, coef, disp, f) for f in freq])
    worst = int(np.argmin(sqnr))
    return sqnr[worst], freq[worst] / cd_model.SAMPLE_RATE


def check_build(folder, points, disp_max):
    """Failures of one build; the tone figures are printed."""
    reset_entry = cd_model.edge_entry(cd_model.EDGE_RESET, points)
    full_entry = points // 2
    banks = cd_check.load_banks(folder / "banks.txt", points)
    first = {}
    for disp, entry, coef in banks:
        first.setdefault((disp, entry), coef)

    # Both limits at the reset edge are checked; the full band is reported
    # beside them, measured over the same tones
    failures = []
    for disp in (disp_max, -disp_max):
        for entry, checked in ((reset_entry, True), (full_entry, False)):
            if (disp, entry) not in first:
                failures.append(f"N={points} D {disp} E {entry}: no bank of this setting was dumped")
                continue
            sqnr, where = measure(points, disp, reset_entry, first[(disp, entry)])
            label = "reset edge" if checked else "full band"
            print(f"band_check N={points}: D {disp}, {label} (E {entry}): worst tone "
                  f"{sqnr:.1f} dB at {where:+.4f} Fs, limit {SQNR_LIMIT:.1f}"
                  f"{'' if checked else ', not checked'}")
            if checked and sqnr < SQNR_LIMIT:
                failures.append(f"N={points} D {disp}: tone at {where:+.4f} Fs gives {sqnr:.1f} dB")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="build folder of the dispersion unit run")
    args = parser.parse_args()
    folder = pathlib.Path(args.build)
    failures = []
    for points, disp_max in BUILDS:
        failures += check_build(folder / f"n{points}", points, disp_max)
    for failure in failures:
        print(f"FAIL: {failure}")
    if failures:
        print("band_check: FAIL")
        sys.exit(1)
    print("band_check: PASS")


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# est_model.py
# Channel model and dispersion estimator reference model
# ============================================================================
"""Written from the dispersion estimator section of the datapath specification."""

import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "fft"))
import fft_model  # noqa: E402

# ----------------------------------------------------------------------------
# Constants
# ----------------------------------------------------------------------------
LAMBDA = 1550e-9
C_LIGHT = 299792458.0
FS = 128 / 3.0e-9                    # samples per second per polarization
SPS = 2
CAPTURE_WORDS = 64
LANES = 128
SNAPSHOT = CAPTURE_WORDS * LANES     # samples per polarization
EST_LANES = 32
CAPTURE_SHIFT = 5
OUT_SHIFT = 4
OUT_LIMIT = 2047
COARSE_STEP = 500
FINE_STEP = 20
FINE_SPAN = 500
BETA_SCALE = 7832312                 # round(K1024 * 2**50)
K1024 = LAMBDA ** 2 * 1e-3 * (FS / 1024) ** 2 / (2 * C_LIGHT)
ROLLOFF = 0.2


def perm_bin(position, log2n):
    value = 0
    for b in range(log2n):
        value |= ((position >> b) & 1) << (log2n - 1 - b)
    return value


def lane_bins(points, lanes=EST_LANES):
    """Bin of (clock, lane) in the digit order of a points-point block."""
    log2n = points.bit_length() - 1
    clocks = points // lanes
    return np.array([[perm_bin(c * lanes + l, log2n) for l in range(lanes)]
                     for c in range(clocks)])


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------
def constellation(modulation):
    if modulation == "qpsk":
        points = np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / np.sqrt(2)
    else:
        levels = np.array([-3, -1, 1, 3])
        points = (levels[:, None] + 1j * levels[None, :]).ravel() / np.sqrt(10)
    return points


def rrc_response(freq, symbol_rate, rolloff):
    """Root-raised-cosine amplitude response at frequencies freq."""
    f = np.abs(freq)
    low = symbol_rate * (1 - rolloff) / 2
    high = symbol_rate * (1 + rolloff) / 2
    response = np.zeros_like(f)
    response[f <= low] = 1.0
    edge = (f > low) & (f <= high)
    response[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / (rolloff * symbol_rate) * (f[edge] - low))))
    return response


def channel(rng, modulation, esn0_db, disp, offset_hz, length=4 * SNAPSHOT, level=1024.0):
    """Tap samples of both polarizations as int16, scaled like the ADC interface output."""
    symbols = rng.choice(constellation(modulation), size=(2, length // SPS))
    upsampled = np.zeros((2, length), dtype=complex)
    upsampled[:, ::SPS] = symbols
    freq = np.fft.fftfreq(length, 1 / FS)
    spectrum = np.fft.fft(upsampled, axis=1) * rrc_response(freq, FS / SPS, ROLLOFF)
    # Dispersion acts on the optical field, before the receiver's offset
    spectrum *= np.exp(1j * np.pi * LAMBDA ** 2 * disp * 1e-3 * freq ** 2 / C_LIGHT)
    field = np.fft.ifft(spectrum, axis=1)

    # Random unitary polarization rotation
    theta, phi, psi = rng.uniform(0, 2 * np.pi, 3)
    jones = np.array([[np.cos(theta) * np.exp(1j * phi), -np.sin(theta) * np.exp(-1j * psi)],
                      [np.sin(theta) * np.exp(1j * psi), np.cos(theta) * np.exp(-1j * phi)]])
    field = jones @ field

    n = np.arange(length)
    field *= np.exp(1j * (2 * np.pi * offset_hz / FS * n + rng.uniform(0, 2 * np.pi)))

    signal_power = np.mean(np.abs(field) ** 2)
    noise_power = signal_power * SPS / 10 ** (esn0_db / 10)
    noise = (rng.standard_normal((2, length)) + 1j * rng.standard_normal((2, length)))
    field = field + noise * np.sqrt(noise_power / 2)

    scale = level * np.sqrt(2) / np.sqrt(np.mean(np.abs(field) ** 2, axis=1, keepdims=True))
    field *= scale
    start = length // 2 - SNAPSHOT // 2
    window = field[:, start:start + SNAPSHOT]
    re = np.clip(np.round(window.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(window.imag), -32768, 32767).astype(np.int64)
    return re, im


# ----------------------------------------------------------------------------
# Estimator
# ----------------------------------------------------------------------------
def capture(re, im):
    """Tap samples to the 8-bit capture format, rounded half up and saturated."""
    half = 1 << (CAPTURE_SHIFT - 1)
    short_re = np.clip((re + half) >> CAPTURE_SHIFT, -128, 127)
    short_im = np.clip((im + half) >> CAPTURE_SHIFT, -128, 127)
    return (short_re + 1j * short_im) * (1 << CAPTURE_SHIFT)


def offset_units(points, khat):
    """Signed offset u of every natural-order bin from k-hat, 2**-16 turn each."""
    k = np.arange(points)
    u = (k * (65536 // points) - khat) & 0xFFFF
    return np.where(u >= 32768, u - 65536, u)


def ideal_coefficient(disp, u):
    """exp(-j beta (k - khat)^2) with beta = K * D, k - khat = u N / 2**16 bins."""
    phase = K1024 * disp * (u.astype(float) * 1024 / 65536) ** 2
    return np.exp(-2j * np.pi * phase)


def fixed_coefficient(disp, u, table):
    """Coefficient as the specification's fixed-point formula gives it."""
    product = disp * BETA_SCALE
    beta = (product + (1 << 15)) >> 16
    square = u.astype(np.int64) ** 2
    low = square & 0xFFFF
    high = square >> 16
    mask = (1 << 46) - 1
    full = ((beta * high) << 16) + beta * low + (1 << 33)
    phase = (full & mask) >> 34
    quadrant = phase >> 10
    address = phase & 0x3FF
    cos = table[address, 0]
    sin = table[address, 1]
    coef = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                     [cos - 1j * sin, -sin - 1j * cos, -cos + 1j * sin, sin + 1j * cos])
    return coef


def sincos_table():
    a = np.arange(1024)
    cos = np.floor(16384 * np.cos(2 * np.pi * a / 4096) + 0.5).astype(np.int64)
    sin = np.floor(16384 * np.sin(2 * np.pi * a / 4096) + 0.5).astype(np.int64)
    return np.stack([cos, sin], axis=1)


class Estimator:
    """Floating-point estimator: blocks, centroid, trials and sweep."""

    def __init__(self, points, disp_max):
        self.points = points
        self.disp_max = disp_max
        self.log2n = points.bit_length() - 1
        self.blocks = 2 * SNAPSHOT // points - 1
        self.count = self.blocks * points // 4

    def spectra(self, samples):
        n = self.points
        half = self.log2n // 2
        blocks = np.stack([samples[:, b * n // 2:b * n // 2 + n] for b in range(self.blocks)], axis=1)
        return np.fft.fft(blocks, axis=2) / 2 ** half

    def khat(self, spectra):
        n = self.points
        weight = np.exp(2j * np.pi * np.arange(n) / n)
        centroid = np.sum(np.abs(spectra) ** 2 * weight)
        turns = np.angle(centroid) / (2 * np.pi)
        return int(np.round(turns * 65536)) & 0xFFFF

    def cost(self, spectra, disp, khat):
        n = self.points
        half = self.log2n - self.log2n // 2
        coef = ideal_coefficient(disp, offset_units(n, khat))
        time = np.fft.ifft(spectra * coef, axis=2) * n / 2 ** half
        middle = time[:, :, n // 4:3 * n // 4] / 2 ** OUT_SHIFT
        power = np.sum(np.abs(middle) ** 2, axis=0)
        costs = []
        for parity in range(2):
            p = power[:, parity::2].ravel()
            costs.append(self.count * np.sum(p ** 2) - np.sum(p) ** 2)
        return min(costs)

    def sweep(self, re, im):
        samples = capture(re, im)
        spectra = self.spectra(samples)
        khat = self.khat(spectra)
        coarse = list(range(-self.disp_max, self.disp_max + 1, COARSE_STEP))
        coarse_costs = [self.cost(spectra, d, khat) for d in coarse]
        centre = coarse[int(np.argmin(coarse_costs))]
        low = max(centre - FINE_SPAN, -self.disp_max)
        high = min(centre + FINE_SPAN, self.disp_max)
        fine = list(range(low, high + 1, FINE_STEP))
        fine_costs = [self.cost(spectra, d, khat) for d in fine]
        best = fine[int(np.argmin(fine_costs))]
        return {"disp": best, "khat": khat, "coarse": dict(zip(coarse, coarse_costs)),
                "fine": dict(zip(fine, fine_costs))}


# ----------------------------------------------------------------------------
# Transform saturation
# ----------------------------------------------------------------------------
# The estimator's transforms run the default schedules of the datapath. A
# trial's inverse input depends on k-hat, which the design finds to within a
# few units of the model, so a trial block is judged at k-hat values spread
# around the model's and with the input scaled by 1 -+ LEVEL_MARGIN. In the
# small build a step of KHAT_STEP moves no coefficient by more than 2 degrees.
KHAT_SPREAD = 16
KHAT_STEP = 4
LEVEL_MARGIN = 0.02
PRODUCT_FRAC = 14


def shift_schedule(points, inverse):
    log2n = points.bit_length() - 1
    return sum(1 << s for s in range(log2n) if s % 2 == int(inverse))


def snapshot_blocks(samples, points):
    """The overlapping blocks of both polarizations, natural order."""
    count = 2 * SNAPSHOT // points - 1
    return np.concatenate([np.stack([samples[pol, b * points // 2:b * points // 2 + points]
                                     for b in range(count)]) for pol in range(2)])


def round_product(value):
    return np.clip((value + (1 << (PRODUCT_FRAC - 1))) >> PRODUCT_FRAC, -32768, 32767)


class Saturation:
    """Saturated blocks of the snapshot transform and of each trial."""

    def __init__(self, points, samples, khat):
        self.points = points
        self.khat = khat
        self.table = sincos_table()
        self.bins = fft_model.digit_order(points)
        blocks = snapshot_blocks(samples, points)
        self.count = len(blocks)
        self.forward_schedules = [shift_schedule(points, False)] * self.count
        self.inverse_schedules = [shift_schedule(points, True)] * self.count
        self.spectra, flags = fft_model.run_fixed(blocks, self.forward_schedules, False)
        self.forward = int(np.count_nonzero(flags))
        self.inverse_clear = self.inverse_bound() < fft_model.SAMPLE_MAX
        self.cache = {}

    def inverse_bound(self):
        """Largest magnitude any inverse stage can reach, whatever the coefficients."""
        magnitude = np.abs(self.spectra) * (1 + 2.0 ** -PRODUCT_FRAC) + fft_model.ROUND_ERROR
        positions = np.arange(self.points)
        largest = 0.0
        for kind, index in fft_model.operations(self.points, True):
            if kind == "bfly":
                span = fft_model.stage_span(self.points, index, True)
                first = positions[(positions & span) == 0]
                shift = (self.inverse_schedules[0] >> index) & 1
                total = (magnitude[:, first] + magnitude[:, first + span]) * 2.0 ** -shift \
                    + shift * fft_model.ROUND_ERROR
                magnitude = magnitude.copy()
                magnitude[:, first] = total
                magnitude[:, first + span] = total
            else:
                magnitude = magnitude * (1 + 2 * fft_model.TWIDDLE_ERROR) + fft_model.ROUND_ERROR
            largest = max(largest, float(magnitude.max()))
        return largest

    def trial_input(self, disp, khat):
        u = offset_units(self.points, khat & 0xFFFF)[self.bins]
        coef = fixed_coefficient(disp, u, self.table)
        coef_re = np.real(coef).astype(np.int64)
        coef_im = np.imag(coef).astype(np.int64)
        data_re = np.real(self.spectra).astype(np.int64)
        data_im = np.imag(self.spectra).astype(np.int64)
        return (round_product(data_re * coef_re - data_im * coef_im)
                + 1j * round_product(data_re * coef_im + data_im * coef_re))

    def trial(self, disp):
        """(blocks that must saturate, blocks that may) in the trial at disp."""
        if self.inverse_clear:
            return 0, 0
        if disp not in self.cache:
            must = np.ones(self.count, dtype=bool)
            may = np.zeros(self.count, dtype=bool)
            for offset in range(-KHAT_SPREAD, KHAT_SPREAD + 1, KHAT_STEP):
                data = self.trial_input(disp, self.khat + offset)
                _, low, _, _ = fft_model.run_model(data * (1 - LEVEL_MARGIN),
                                                   self.inverse_schedules, True)
                _, _, high, _ = fft_model.run_model(data * (1 + LEVEL_MARGIN),
                                                    self.inverse_schedules, True)
                must &= low
                may |= high
            self.cache[disp] = (int(np.count_nonzero(must)), int(np.count_nonzero(may)))
        return self.cache[disp]


def tone_snapshot(rng, tones, noise, points):
    """Tap samples of tones on bins of a points-point block, plus Gaussian noise."""
    n = np.arange(SNAPSHOT)
    field = np.zeros((2, SNAPSHOT), dtype=complex)
    for bin_index, amplitude in tones:
        for pol in range(2):
            phase = rng.uniform(0, 2 * np.pi)
            field[pol] += amplitude * np.exp(2j * np.pi * bin_index * n / points + 1j * phase)
    field += noise * (rng.standard_normal(field.shape) + 1j * rng.standard_normal(field.shape))
    re = np.clip(np.round(field.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.round(field.imag), -32768, 32767).astype(np.int64)
    return re, im


def sweep_clocks_passes(points, disp_max, lanes=EST_LANES):
    """Clocks of the passes alone: the snapshot transform and every trial."""
    rows = 2 * (2 * SNAPSHOT // points - 1) * points // lanes
    coarse = 2 * disp_max // COARSE_STEP + 1
    fine = 2 * FINE_SPAN // FINE_STEP + 1
    return rows * (1 + coarse + fine)

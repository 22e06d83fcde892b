# ============================================================================
# ted_model.py
# Model of the Godard timing-error detector
# ============================================================================
"""Detector model written from the specification.

For every block whose words were all valid, the detector sums
X[k] conj(X[k + N/2]) + Y[k] conj(Y[k + N/2]) over the window of bins
k = N/4 - floor(W/2) to N/4 - floor(W/2) + W - 1. It adds 2^A such block
sums and takes the angle of the total. Angle pi is one sample, so tau is the
angle scaled by 2^15 / pi, and mu = -tau / 16 rounded."""

import math

import numpy as np

MU_MAX = (1 << 11) - 1


def window_bins(points, window):
    low = points // 4 - window // 2
    return np.arange(low, low + window)


def block_sum(bins_x, bins_y, window):
    """Exact integer correlation sum of one block (natural-order bins)."""
    points = len(bins_x)
    ks = window_bins(points, window)
    total = 0
    # Integer bins, so every partial sum is exact in double precision
    for bins in (bins_x, bins_y):
        total += np.sum(bins[ks] * np.conj(bins[ks + points // 2]))
    return complex(total)


def angle_to_tau(re, im):
    """Angle in units of 2^15 per half turn, wrapped to 16 bits."""
    tau = int(round(math.atan2(im, re) / math.pi * 32768))
    return ((tau + 32768) % 65536) - 32768


def tau_to_mu(tau):
    mu = -((tau + 8) >> 4)
    return min(mu, MU_MAX)


class Averager:
    """Adds valid block sums and dumps every 2^A of them."""

    def __init__(self):
        self.count = 0
        self.acc = 0

    def block(self, value, valid, avg_log2):
        if not valid:
            return None
        self.acc = value if self.count == 0 else self.acc + value
        if self.count >= (1 << avg_log2) - 1:
            self.count = 0
            return self.acc
        self.count += 1
        return None

# ============================================================================
# farrow_model.py
# Bit-exact model of the Farrow interpolator
# ============================================================================
"""Fixed-point Farrow model written from the specification.

Output sample n of a word is x(n + mu): a cubic polynomial in mu whose
branch filters span samples n-2 to n+2, with the branch coefficients and
rounding steps given in the specification."""

import numpy as np

MU_FRAC = 11
MU_LIMIT = 1 << (MU_FRAC - 1)
COEF = {"c11": 12830, "c12": -2723, "c20": -21407, "c21": 11637, "c22": -959,
        "c31": -5073, "c32": 3040}
COEF_FRAC = 14
BRANCH_FRAC = 2
POW_FRAC = 16
TERM_FRAC = BRANCH_FRAC + POW_FRAC


def clamp_mu(mu):
    """Clamped delay and whether it was clamped."""
    clamped = max(-MU_LIMIT, min(MU_LIMIT, int(mu)))
    return clamped, clamped != int(mu)


def mu_powers(mu):
    """mu, mu^2 and mu^3 with 16 fraction bits, rounded as the hardware does."""
    square = mu * mu
    mu1 = mu << (POW_FRAC - MU_FRAC)
    mu2 = (square + (1 << 5)) >> 6
    mu3 = (square * mu + (1 << 16)) >> 17
    return mu1, mu2, mu3


def farrow_stream(stream, word_mu, lanes=128):
    """Interpolate one real stream, word by word, with each word's clamped mu.

    stream holds every input sample in time order. Samples outside it count as
    zero. Returns the output stream."""
    x = np.asarray(stream, dtype=np.int64)
    pad = np.concatenate([np.zeros(2, np.int64), x, np.zeros(2, np.int64)])
    xm2, xm1, x0, xp1, xp2 = (pad[k:k + len(x)] for k in range(5))
    d1 = xp1 - xm1
    d2 = xp2 - xm2
    s1 = xp1 + xm1
    s2 = xp2 + xm2
    half = 1 << (COEF_FRAC - BRANCH_FRAC - 1)
    drop = COEF_FRAC - BRANCH_FRAC
    b1 = (COEF["c11"] * d1 + COEF["c12"] * d2 + half) >> drop
    b2 = (COEF["c20"] * x0 + COEF["c21"] * s1 + COEF["c22"] * s2 + half) >> drop
    b3 = (COEF["c31"] * d1 + COEF["c32"] * d2 + half) >> drop
    mu1 = np.repeat([mu_powers(m)[0] for m in word_mu], lanes)
    mu2 = np.repeat([mu_powers(m)[1] for m in word_mu], lanes)
    mu3 = np.repeat([mu_powers(m)[2] for m in word_mu], lanes)
    acc = (x0 << TERM_FRAC) + (1 << (TERM_FRAC - 1)) + b1 * mu1 + b2 * mu2 + b3 * mu3
    return np.clip(acc >> TERM_FRAC, -32768, 32767)

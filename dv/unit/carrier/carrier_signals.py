# ============================================================================
# carrier_signals.py
# Seeded symbol streams for the carrier unit tests
# ============================================================================

import numpy as np

SYMS = 64
SYM_UNIT = 4096.0
SYMBOL_RATE = 128 * 333.333333e6 / 2


def constellation(rng, modulation, count):
    if modulation == 0:
        lv = np.array([-1.0, 1.0]) / np.sqrt(2.0)
    else:
        lv = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(10.0)
    return (rng.choice(lv, count) + 1j * rng.choice(lv, count)) * SYM_UNIT


def awgn(rng, count, es_n0_db):
    sigma = SYM_UNIT * np.sqrt(0.5 * 10.0 ** (-es_n0_db / 10.0))
    return sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))


def wiener(rng, count, linewidth_hz):
    variance = 2 * np.pi * linewidth_hz / SYMBOL_RATE
    return np.cumsum(rng.standard_normal(count) * np.sqrt(variance))


def stream(rng, clocks, modulation, es_n0_db, phase, invalid=()):
    """Two polarizations [clocks, 64] with a given carrier phase per symbol.

    phase: array of clocks*64 radians (same for both polarizations unless a
    pair is given). Invalid clocks carry zeros.
    """
    count = clocks * SYMS
    phases = phase if isinstance(phase, tuple) else (phase, phase)
    pols = []
    truth = []
    for p in range(2):
        data = constellation(rng, modulation, count)
        sig = data * np.exp(1j * phases[p]) + awgn(rng, count, es_n0_db)
        sig = sig.reshape(clocks, SYMS)
        for c in invalid:
            sig[c] = 0
        pols.append(sig)
        truth.append(data.reshape(clocks, SYMS))
    return pols[0], pols[1], truth[0], truth[1]


def quantize(values):
    re = np.clip(np.rint(values.real), -32768, 32767).astype(np.int64)
    im = np.clip(np.rint(values.imag), -32768, 32767).astype(np.int64)
    return re, im

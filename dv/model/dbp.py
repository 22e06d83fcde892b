# ============================================================================
# dbp.py
# Backpropagation registers and nonlinear step in floating point
# ============================================================================

import numpy as np
import scipy.signal as ssig

from channel import LANES

# ----------------------------------------------------------------------------
# Registers
# ----------------------------------------------------------------------------
REGISTER_ORDER = ["DBP_CTRL", "DBP_XI", "DBP_TAP01", "DBP_TAP23", "DBP_TAP45", "DBP_TAP67",
                  "DBP_TAP8"]

REGISTER_RESET = {
    "DBP_CTRL":  0,
    "DBP_XI":    0,
    "DBP_TAP01": 0x00004000,
    "DBP_TAP23": 0,
    "DBP_TAP45": 0,
    "DBP_TAP67": 0,
    "DBP_TAP8":  0,
}

TAPS = 9
TAP_ONE = 1 << 14                # TAPk = h[k] * 2^14
XI_ONE = 2.0 ** 38               # XI = xi in turns per squared code * 2^38
XI_BITS = 18
QBAR_WORDS = 1024                # time constant of the running mean, valid words
QBAR_LAG = 8                     # words between a mean update and the phase that uses it
Q_LIMIT = 2.0 ** 27              # saturation of q, squared codes


def signed(value, bits):
    v = int(value) & ((1 << bits) - 1)
    return v - (1 << bits) if v >= 1 << (bits - 1) else v


def decode(regs):
    """Backpropagation registers to the enable, XI and the nine integer taps."""
    taps = []
    for name in REGISTER_ORDER[2:]:
        taps += [signed(regs[name], 16), signed(int(regs[name]) >> 16, 16)]
    return {
        "en": int(regs["DBP_CTRL"]) & 1,
        "xi": signed(regs["DBP_XI"], XI_BITS),
        "taps": np.array(taps[:TAPS], dtype=np.int64),
    }


def encode_taps(taps):
    """Nine integer taps to DBP_TAP01 .. DBP_TAP8."""
    taps = [int(t) for t in taps]
    if len(taps) != TAPS or max(abs(t) for t in taps) >= 1 << 15:
        raise ValueError("nine signed 16-bit taps expected")
    pairs = taps + [0]
    out = {}
    for i, name in enumerate(REGISTER_ORDER[2:]):
        out[name] = (pairs[2 * i] & 0xFFFF) | ((pairs[2 * i + 1] & 0xFFFF) << 16)
    return out


def quantize_taps(h):
    """Real taps h[0..8] to integers whose symmetric sum is exactly 2^14, so the
    filter keeps the mean intensity."""
    taps = np.round(np.asarray(h, dtype=float) * TAP_ONE).astype(np.int64)
    taps[0] += TAP_ONE - (taps[0] + 2 * np.sum(taps[1:]))
    return taps


# ----------------------------------------------------------------------------
# Settings per word
# ----------------------------------------------------------------------------
def schedule(regs, clocks, on_clock=-1, scale_clock=-1, plain=False):
    """Enable and XI of every input word. From on_clock the enable is set, from
    scale_clock XI is four times its register value; the plain receiver never
    enables the unit."""
    d = decode(regs)
    en = np.full(clocks, d["en"], dtype=np.int8)
    xi = np.full(clocks, d["xi"], dtype=np.int64)
    if on_clock >= 0:
        en[on_clock:] = 1
    if scale_clock >= 0:
        xi[scale_clock:] = 4 * d["xi"]
    if plain:
        en[:] = 0
    return en, xi, d["taps"]


# ----------------------------------------------------------------------------
# Nonlinear step
# ----------------------------------------------------------------------------
def intensity_filter(p, taps):
    # q[n] = sum h[|k|] p[n - k], zeros outside the record like invalid words
    h = np.concatenate([taps[:0:-1], taps]) / float(TAP_ONE)
    return np.convolve(p, h, mode="same")


def running_mean(q, clocks):
    """QBAR seen by each word: the mean of q over words, with a time constant of
    1,024 words, after the update of word w - 8 and of no later word."""
    word_mean = q[:clocks * LANES].reshape(clocks, LANES).mean(axis=1)
    a = 1.0 / QBAR_WORDS
    after = ssig.lfilter([a], [1.0, -(1.0 - a)], word_mean)
    used = np.zeros(clocks)
    used[QBAR_LAG:] = after[:clocks - QBAR_LAG]
    return used


def apply(x, y, en, xi, taps):
    """The unit's formula in floating point on the discard output x, y (codes).

    Returns the rotated x, y and the largest |q| over the saturation limit."""
    clocks = en.size
    p = np.abs(x) ** 2 + np.abs(y) ** 2
    q = intensity_filter(p, taps)
    qbar = np.repeat(running_mean(q, clocks), LANES)
    turns = np.repeat(xi / XI_ONE, LANES) * (q - qbar)
    rot = np.where(np.repeat(en, LANES) == 1, np.exp(2j * np.pi * turns), 1.0)
    return x * rot, y * rot, float(np.max(np.abs(q)) / Q_LIMIT)

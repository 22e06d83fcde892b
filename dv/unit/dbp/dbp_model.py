# ============================================================================
# dbp_model.py
# Reference model of the backpropagation unit
# ============================================================================
"""Integer model of the backpropagation unit, written from its unit document.

The intensity, the filter with its saturation, the running mean and the
phase are exact integers. The rotation is the exact one in floating point,
saturated to the output range, and the saturation event is given per block.
Arrays are indexed [word, sample], sample 0 the earliest of its word, and
a word holds SAMPLES samples or, at a reduced width, as many as the arrays.
"""

import numpy as np

SAMPLES = 128
TAPS = 9
REACH = TAPS - 1
INTENSITY_SHIFT = 10
TAP_FRAC = 14
Q_MIN = -(1 << 17)
Q_MAX = (1 << 17) - 1
QBAR_W = 28
QBAR_SHIFT = 10
MEAN_LAG = 8
D_SCALE = 16
D_SHIFT = 6
PHI_SHIFT = 16
PHASE_W = 16
TURN = 1 << PHASE_W
XI_MIN = -(1 << 17)
XI_MAX = (1 << 17) - 1
TAP_MIN = -(1 << 15)
TAP_MAX = (1 << 15) - 1
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1
LATENCY = 14


# ----------------------------------------------------------------------------
# Integer steps
# ----------------------------------------------------------------------------
def intensity(x, y, valid):
    """p per sample, zero in every word whose valid mark is low."""
    power = (x.real.astype(np.int64) ** 2 + x.imag.astype(np.int64) ** 2
             + y.real.astype(np.int64) ** 2 + y.imag.astype(np.int64) ** 2)
    p = power >> INTENSITY_SHIFT
    return np.where(np.asarray(valid, bool)[:, None], p, 0)


def filter_intensity(p, taps):
    """s, q and the saturation flag of every sample.

    taps is [word, k], the taps of the word that holds the sample. Samples
    before the first word and after the last are zero."""
    words, samples = p.shape
    stream = np.concatenate([np.zeros(REACH, np.int64), p.reshape(-1),
                             np.zeros(REACH, np.int64)])
    count = words * samples
    taps_per_sample = np.repeat(np.asarray(taps, np.int64), samples, axis=0)
    s = taps_per_sample[:, 0] * stream[REACH:REACH + count]
    for k in range(1, TAPS):
        pair = stream[REACH - k:REACH - k + count] + stream[REACH + k:REACH + k + count]
        s = s + taps_per_sample[:, k] * pair
    scaled = s >> TAP_FRAC
    saturated = (scaled < Q_MIN) | (scaled > Q_MAX)
    q = np.clip(scaled, Q_MIN, Q_MAX)
    return (s.reshape(words, samples), q.reshape(words, samples),
            saturated.reshape(words, samples))


def running_mean(q, valid, in_reset):
    """QBAR used by the phase of every word.

    A word whose line holds the reset clears the mean and updates nothing.
    Word w is turned by the mean after the updates of the valid words that
    entered at w - MEAN_LAG or earlier and after the last reset. The word
    sum is scaled to the word mean in units of 2^-10 of q, which is 8 times
    the sum at 128 samples a word."""
    words, samples = q.shape
    scale = (1 << QBAR_SHIFT) // samples
    after = np.zeros(words, np.int64)
    qbar = 0
    sums = q.sum(axis=1)
    for w in range(words):
        if in_reset[w]:
            qbar = 0
        elif valid[w]:
            qbar = qbar + ((scale * int(sums[w]) - qbar) >> QBAR_SHIFT)
            if not -(1 << (QBAR_W - 1)) <= qbar < 1 << (QBAR_W - 1):
                raise ValueError("QBAR %d of word %d outside its %d bits" % (qbar, w, QBAR_W))
        after[w] = qbar
    used = np.zeros(words, np.int64)
    last_reset = -1 << 40
    for w in range(words):
        if in_reset[w]:
            last_reset = w
        source = w - MEAN_LAG
        if source >= 0 and source > last_reset:
            used[w] = after[source]
    return used, after


def phase(q, qbar, xi):
    """d and PHI of every sample, PHI in units of 2^-16 turns."""
    d = D_SCALE * q - (np.asarray(qbar, np.int64)[:, None] >> D_SHIFT)
    phi = ((np.asarray(xi, np.int64)[:, None] * d) >> PHI_SHIFT) & (TURN - 1)
    return d, phi


def rotate(x, phi):
    """Exact rotation, saturated per component to the output range."""
    turned = x.astype(np.complex128) * np.exp(2j * np.pi * phi / TURN)
    return (np.clip(turned.real, SAMPLE_MIN, SAMPLE_MAX)
            + 1j * np.clip(turned.imag, SAMPLE_MIN, SAMPLE_MAX))


# ----------------------------------------------------------------------------
# Blocks
# ----------------------------------------------------------------------------
def block_events(first, valid, enable, saturated, in_reset):
    """Expected out_sat of every word, as the word leaves, and whether it is known.

    A block opens with a word whose first flag is set, and words after a
    reset before such a word belong to no block. A word is the last of its
    block when the next word is out of reset and has its first flag set, and
    the enable of that last word decides the event. A word followed by a
    reset line ends no block, so its pulse is not known. Only valid words
    count."""
    words = len(first)
    event = np.zeros(words, bool)
    known = np.ones(words, bool)
    open_block = False
    hit = False
    for w in range(words):
        if in_reset[w]:
            open_block = False
            hit = False
            known[w] = False
            continue
        if first[w]:
            open_block = True
            hit = False
        hit = hit or (bool(valid[w]) and bool(saturated[w].any()))
        nxt = w + 1
        if nxt >= words or in_reset[nxt]:
            known[w] = False
            continue
        if first[nxt]:
            event[w] = open_block and hit and bool(enable[w])
    return event, known


# ----------------------------------------------------------------------------
# Whole stream
# ----------------------------------------------------------------------------
def run(stim):
    """Expected results of a stimulus dictionary (see dbp_test.py)."""
    valid = np.asarray(stim["valid"], bool) & ~np.asarray(stim["in_reset"], bool)
    p = intensity(stim["x"], stim["y"], valid)
    s, q, saturated = filter_intensity(p, stim["taps"])
    qbar, qbar_after = running_mean(q, valid, stim["in_reset"])
    d, phi = phase(q, qbar, stim["xi"])
    event, event_known = block_events(stim["first"], valid, stim["en"], saturated,
                                      stim["in_reset"])
    return {"p": p, "s": s, "q": q, "saturated": saturated, "qbar": qbar,
            "qbar_after": qbar_after, "d": d, "phi": phi,
            "out_x": rotate(stim["x"], phi), "out_y": rotate(stim["y"], phi),
            "event": event, "event_known": event_known}

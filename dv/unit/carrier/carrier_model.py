# ============================================================================
# carrier_model.py
# Floating-point models of frequency and phase recovery
# ============================================================================
"""Written from the carrier section of the datapath specification.

Every model works in floating point on the integer symbols that the
testbench drives. Phases are in radians unless a name says otherwise.
"""

import numpy as np

SYMS = 64
SYM_UNIT = 4096.0
TURN16 = 65536.0

# Frequency offset estimator
FOE_PAIR_STRIDE = 2
FOE_UPDATE_DELAY = 38      # clocks from the last word of a period to the first word derotated with it
FOE_STATUS_DELAY = 37      # clocks from that word to the step status
FOE_ENABLE_SAMPLE = 35     # clocks from that word to the clock that samples foe_en
FOE_LATENCY = 12

# Phase search
BPS_TEST_PHASES = 32
BPS_STEP = np.pi / 64
BPS_LATENCY = 32
GRAD_SYMS = 4
GRAD_STRIDE = 16

FEC_LATENCY = 3


def wrap(angle):
    return (angle + np.pi) % (2 * np.pi) - np.pi


def levels(modulation):
    if modulation == 0:
        return np.array([-1.0, 1.0]) * SYM_UNIT / np.sqrt(2.0)
    return np.array([-3.0, -1.0, 1.0, 3.0]) * SYM_UNIT / np.sqrt(10.0)


# ----------------------------------------------------------------------------
# Frequency offset
# ----------------------------------------------------------------------------
def foe_word_correlation(x, y):
    """Sum over both polarizations of z4[8k+1] * conj(z4[8k])."""
    total = 0.0 + 0.0j
    for pol in (x, y):
        quartic = pol.astype(complex) ** 4
        prev = quartic[0::FOE_PAIR_STRIDE]
        cur = quartic[1::FOE_PAIR_STRIDE]
        total += np.sum(cur * np.conj(prev))
    return total


def foe_model(x, y, valid, avg_log2, foe_en):
    """Step per symbol and symbol phases of every clock.

    x, y: complex [clocks, 64]; valid, avg_log2, foe_en: per clock.
    Returns (step[clock], phase[clock, 64], estimates list of (clock, step)).
    """
    clocks = x.shape[0]
    acc = 0.0 + 0.0j
    count = 0
    schedule = {}
    estimates = []
    for c in range(clocks):
        if not valid[c]:
            continue
        acc += foe_word_correlation(x[c], y[c])
        count += 1
        if count >= (1 << int(avg_log2[c])):
            estimate = np.angle(acc) / 4.0
            sample = c + FOE_ENABLE_SAMPLE
            enabled = foe_en[min(sample, clocks - 1)]
            if enabled:
                schedule[c + FOE_UPDATE_DELAY] = estimate
                estimates.append((c, estimate))
            acc = 0.0 + 0.0j
            count = 0
    step = np.zeros(clocks)
    phase = np.zeros((clocks, SYMS))
    current = 0.0
    word_phase = 0.0
    for c in range(clocks):
        if c in schedule:
            current = schedule[c]
        step[c] = current
        phase[c] = word_phase + np.arange(SYMS) * current
        word_phase += SYMS * current
    return step, phase, estimates


def foe_residual_step(x, y, valid):
    """Fourth-power step estimate of already derotated words, radians."""
    total = 0.0 + 0.0j
    for c in range(x.shape[0]):
        if valid[c]:
            total += foe_word_correlation(x[c], y[c])
    return np.angle(total) / 4.0


# ----------------------------------------------------------------------------
# Phase search
# ----------------------------------------------------------------------------
def bps_distances(symbols, modulation):
    """Distances [symbols, 32] to the nearest point at every test phase."""
    phases = (np.arange(BPS_TEST_PHASES) - BPS_TEST_PHASES // 2) * BPS_STEP
    rotated = symbols[:, None] * np.exp(-1j * phases)[None, :]
    dist = np.zeros(rotated.shape)
    for mod in (0, 1):
        rows = modulation == mod
        if not np.any(rows):
            continue
        lv = levels(mod)
        part = rotated[rows]
        dist[rows] = (np.min((part.real[..., None] - lv) ** 2, axis=-1)
                      + np.min((part.imag[..., None] - lv) ** 2, axis=-1))
    return dist


def bps_search(symbols, modulation, valid, half_window, slip_threshold):
    """One polarization over a stream of words.

    symbols: complex [clocks, 64]; modulation, valid, half_window,
    slip_threshold per clock. Returns a dict with search index b (phase
    b*pi/64), quadrant, slips per clock and the total search phase.
    """
    clocks = symbols.shape[0]
    flat = symbols.reshape(-1)
    sym_mod = np.repeat(modulation, SYMS)
    sym_valid = np.repeat(valid, SYMS).astype(bool)
    dist = bps_distances(flat, sym_mod)
    dist[~sym_valid] = 0.0
    cumulative = np.vstack([np.zeros((1, BPS_TEST_PHASES)), np.cumsum(dist, axis=0)])
    total = len(flat)
    search = np.zeros(total, dtype=np.int64)
    for n in range(total):
        w = int(half_window[n // SYMS])
        lo = max(0, n - w)
        hi = min(total, n + w + 1)
        sums = cumulative[hi] - cumulative[lo]
        search[n] = int(np.argmin(sums)) - BPS_TEST_PHASES // 2

    held = 0
    quadrant = 0
    out_search = np.zeros(total, dtype=np.int64)
    out_quadrant = np.zeros(total, dtype=np.int64)
    slips = np.zeros(clocks, dtype=np.int64)
    for n in range(total):
        c = n // SYMS
        if sym_valid[n]:
            jump = search[n] - held
            if jump < -16:
                turn, rest = 1, jump + 32
            elif jump > 16:
                turn, rest = -1, jump - 32
            else:
                turn, rest = 0, jump
            quadrant = (quadrant + turn) % 4
            if 2 * abs(rest) > int(slip_threshold[c]):
                slips[c] += 1
            held = search[n]
        out_search[n] = held
        out_quadrant[n] = quadrant
    total_phase = out_search * BPS_STEP + out_quadrant * np.pi / 2
    return {
        "search": out_search.reshape(clocks, SYMS),
        "quadrant": out_quadrant.reshape(clocks, SYMS),
        "slips": slips,
        "phase": total_phase.reshape(clocks, SYMS),
    }


def decide(values, modulation):
    lv = levels(modulation)
    out = np.zeros(values.shape)
    for axis in ("real", "imag"):
        comp = getattr(values, axis)
        idx = np.argmin(np.abs(comp[..., None] - lv), axis=-1)
        if axis == "real":
            out = lv[idx].astype(complex)
        else:
            out = out + 1j * lv[idx]
    return out


# ----------------------------------------------------------------------------
# FEC framer
# ----------------------------------------------------------------------------
def fec_soft(values, scale):
    """saturate8(round_half_up(value * scale / 2**12)) with a saturation mask."""
    exact = np.floor(values.astype(np.float64) * float(scale) / 4096.0 + 0.5)
    saturated = (exact > 127) | (exact < -128)
    return np.clip(exact, -128, 127).astype(np.int64), saturated

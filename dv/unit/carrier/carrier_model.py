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


# Ring select classes of 16QAM symbols, in units where a unit-power point is 4096
FOE_RING_INNER_BELOW = 2145
FOE_RING_CORNER_FROM = 5615


def round_shift(value, shift):
    """floor((value + 2**(shift-1)) / 2**shift) on int64 arrays."""
    return (value + (1 << (shift - 1))) >> shift


def sat16(value):
    return np.clip(value, -32768, 32767)


def foe_quartic_fixed(re, im, ring, inner_below=FOE_RING_INNER_BELOW,
                      corner_from=FOE_RING_CORNER_FROM, inner_shift=8):
    """Fixed-point fourth powers of a word of one polarization, int64 arrays.

    ring applies the ring-select classes: the inner ring shifts its last
    squaring by 2^8, the corners by 2^13 and the middle ring gives zero. The
    edges and the inner shift can be moved to show what a test would miss."""
    re = re.astype(np.int64)
    im = im.astype(np.int64)
    re2 = sat16(round_shift(re * re - im * im, 12))
    im2 = sat16(round_shift(2 * re * im, 12))
    shift = np.full(re.shape, 13)
    keep = np.ones(re.shape, dtype=bool)
    if ring:
        power = (re * re + im * im) >> 12
        shift = np.where(power < inner_below, inner_shift, 13)
        keep = (power < inner_below) | (power >= corner_from)
    re4 = np.where(keep, sat16((re2 * re2 - im2 * im2 + (1 << (shift - 1))) >> shift), 0)
    im4 = np.where(keep, sat16((2 * re2 * im2 + (1 << (shift - 1))) >> shift), 0)
    return re4, im4


def foe_word_correlation_fixed(x, y, ring, **variant):
    """Exact sum over both polarizations of c = z4[2k+1] * conj(z4[2k]) / 2^12."""
    total_re = 0
    total_im = 0
    for pol in (x, y):
        re4, im4 = foe_quartic_fixed(np.rint(pol.real), np.rint(pol.imag), ring, **variant)
        a_re, a_im = re4[1::FOE_PAIR_STRIDE], im4[1::FOE_PAIR_STRIDE]
        b_re, b_im = re4[0::FOE_PAIR_STRIDE], im4[0::FOE_PAIR_STRIDE]
        total_re += int(np.sum(round_shift(a_re * b_re + a_im * b_im, 12)))
        total_im += int(np.sum(round_shift(a_im * b_re - a_re * b_im, 12)))
    return complex(total_re, total_im)


def foe_model(x, y, valid, avg_log2, foe_en, ring_select=None, modulation=None, variant=None):
    """Step per symbol and symbol phases of every clock.

    x, y: complex [clocks, 64]; valid, avg_log2, foe_en: per clock.
    With ring_select and modulation given per clock, the correlation is
    formed in fixed point, with the ring-select classes on the 16QAM words
    whose ring_select is high in the clock that they are at the input.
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
        if ring_select is None:
            acc += foe_word_correlation(x[c], y[c])
        else:
            acc += foe_word_correlation_fixed(x[c], y[c], bool(ring_select[c]) and modulation[c] == 1,
                                              **(variant or {}))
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


def bps_search(symbols, modulation, valid, half_window, slip_threshold, locked=None, change=None,
               carry_quadrant=False, restart_estimate=False, gap_flags_ignored=False):
    """One polarization over a stream of words.

    symbols: complex [clocks, 64]; modulation, valid, half_window,
    slip_threshold per clock, and the pilot lock and change flags of the
    polarization per clock. A locked word has quadrant zero, takes no
    quarter turn and counts no slip, and its estimates still become b_prev.
    A valid word's slips count only when neither it nor the next clock word
    has its change flag set and no invalid word since the previous valid
    word had one. carry_quadrant keeps the quadrant of the last unlocked
    word through a lock, restart_estimate unwraps the first word after a
    lock from estimate zero, and gap_flags_ignored leaves out the change
    flags of a gap, faults that a test must tell apart.
    Returns a dict with search index b (phase b*pi/64), quadrant, slips per
    clock and the total search phase.
    """
    if locked is None:
        locked = np.zeros(symbols.shape[0], dtype=np.int64)
    if change is None:
        change = np.zeros(symbols.shape[0], dtype=np.int64)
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

    # Words whose slips count
    counted = np.zeros(clocks, dtype=bool)
    gap_change = False
    for c in range(clocks):
        if valid[c]:
            next_change = c + 1 < clocks and change[c + 1]
            counted[c] = not (locked[c] or change[c] or next_change) \
                and (gap_flags_ignored or not gap_change)
            gap_change = False
        elif change[c]:
            gap_change = True

    held = 0
    quadrant = 0
    out_search = np.zeros(total, dtype=np.int64)
    out_quadrant = np.zeros(total, dtype=np.int64)
    slips = np.zeros(clocks, dtype=np.int64)
    for n in range(total):
        c = n // SYMS
        if restart_estimate and c > 0 and locked[c - 1] and not locked[c] and n % SYMS == 0:
            held = 0
        if locked[c]:
            if not carry_quadrant:
                quadrant = 0
            if sym_valid[n]:
                held = search[n]
            out_search[n] = held
            out_quadrant[n] = 0
            continue
        if sym_valid[n]:
            jump = search[n] - held
            if jump < -16:
                turn, rest = 1, jump + 32
            elif jump > 16:
                turn, rest = -1, jump - 32
            else:
                turn, rest = 0, jump
            quadrant = (quadrant + turn) % 4
            if 2 * abs(rest) > int(slip_threshold[c]) and counted[c]:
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


def fec_pilot_marks(info, valid):
    """Pilot mask and sequence-start mark of one polarization's word, as
    64-bit integers with bit i for symbol i, from its pilot description."""
    mask = 0
    start = 0
    if not valid or info["state"] != 3:
        return mask, start
    spacing = 16 << info["spacing"]
    for i in range(SYMS):
        if i % spacing == info["position"]:
            mask |= 1 << i
            if (info["index"] + (i - info["position"]) // spacing) % 64 == 0:
                start |= 1 << i
    return mask, start

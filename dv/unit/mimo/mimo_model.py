# ============================================================================
# mimo_model.py
# Equalizer reference model from the unit specification
# ============================================================================

import numpy as np

# ----------------------------------------------------------------------------
# Constants of the specification
# ----------------------------------------------------------------------------
LANES = 128
SYMS = 64
TAPS = 15
CENTER = 7
GRAD_SYMS = 4
GRAD_STRIDE = 16
LAT_MIMO = 6
LAT_GRAD_RET = 68           # LAT_FOE + LAT_PILOT + LAT_BPS
UPD_WORDS = 16
D_UPD = 84
GUARD_UPDATES = 32
TAP_INIT = 11585            # Q4.12
TAP_FRAC = 12
TAP_ACC_FRAC = 25
TAP_ACC_W = 29
SYM_UNIT = 4096
STEP_BASE = 25              # tap step is 2**-(mu + 25) per unit of e * conj(x)
MAG_CLAMP = 8.0
TAP_VISIBLE = D_UPD - 5     # tap register change seen this many clocks after the word

CMA, RDE, DD = 0, 1, 2
QPSK, QAM16 = 0, 1

RINGS = np.array([0.2, 1.0, 1.8])
EDGES = ((np.sqrt(0.2) + 1) / 2) ** 2, ((1 + np.sqrt(1.8)) / 2) ** 2

# Integer forms
R2_CMA_Q12 = {QPSK: 4096, QAM16: 5407}
RINGS_Q12 = (819, 4096, 7373)
EDGES_Q12 = (2145, 5615)

# Paths: 0 xx, 1 xy, 2 yx, 3 yy (output, input)
PATH_OUT = (0, 0, 1, 1)
PATH_IN = (0, 1, 0, 1)


def grad_symbols(position, update_symbols=GRAD_SYMS):
    """Outputs of the word at a place of its update period that feed the
    gradient, u * T + (position mod T) with T = SYMS / update_symbols."""
    stride = SYMS // update_symbols
    return np.arange(update_symbols) * stride + (int(position) % stride)


def grad_entries(update_symbols=GRAD_SYMS):
    """Carrier return entries that a gradient width reads."""
    return np.arange(update_symbols) * (GRAD_SYMS // update_symbols)


def spike_taps():
    taps = np.zeros((4, TAPS), dtype=complex)
    taps[0, CENTER] = TAP_INIT / 2**TAP_FRAC
    taps[3, CENTER] = TAP_INIT / 2**TAP_FRAC
    return taps


def guard_rows(taps):
    """Y row from the X row: yy[k] = conj(xx[14-k]), yx[k] = -conj(xy[14-k])."""
    out = taps.copy()
    out[3] = np.conj(taps[0][::-1])
    out[2] = -np.conj(taps[1][::-1])
    return out


def windows(words, cycle):
    """Sample windows of the 64 outputs of the word that entered at cycle.

    words is (cycles, 2, 128) complex. Row i, column k holds sample 2i+k-7
    of the centre word, taken from the neighbouring words at the edges.
    """
    n = words.shape[0]
    prev = words[cycle - 1] if cycle >= 1 else np.zeros((2, LANES), words.dtype)
    nxt = words[cycle + 1] if cycle + 1 < n else np.zeros((2, LANES), words.dtype)
    span = np.concatenate([prev[:, LANES - CENTER:], words[cycle], nxt[:, :TAPS - CENTER - 2]],
                          axis=1)
    index = 2 * np.arange(SYMS)[:, None] + np.arange(TAPS)[None, :]
    return span[:, index]              # (2, 64, 15)


# ----------------------------------------------------------------------------
# Control: periods, modes and update timing
# ----------------------------------------------------------------------------
def control(ctrl):
    """Replays the period and mode rules on the per-clock control arrays.

    ctrl holds per input clock: valid, modulation, reinit, freeze, force_en,
    force_mode, mu_cma, mu_rde, mu_dd, cma_updates, rde_updates. Output word
    of input clock c leaves at c + LAT_MIMO. Returns per output clock the
    expected out_mode, out_updates and out_side.grad_pos, the periods, and
    the reinit times. grad_pos is the word's place in its period, and for a
    word that is not valid the place that the next valid word takes.
    """
    n = len(ctrl["valid"])
    total = n + LAT_MIMO
    mode_at = np.zeros(total, dtype=int)
    updates_at = np.zeros(total, dtype=int)
    grad_pos_at = np.zeros(total, dtype=int)
    periods = []
    restarts = [int(c) + LAT_MIMO for c in np.nonzero(ctrl["reinit"])[0]]
    restart_set = set(restarts)

    word = 0
    mode = CMA
    mode_updates = 0
    words = []
    for t in range(total):
        if t in restart_set:
            word, mode, mode_updates, words = 0, CMA, 0, []
        mode_at[t] = mode
        grad_pos_at[t] = word
        c_in = t - LAT_MIMO
        cfg_c = min(t, n - 1)
        if c_in < 0 or not ctrl["valid"][c_in]:
            continue
        words.append(c_in)
        if word < UPD_WORDS - 1:
            word += 1
            continue
        apply = not ctrl["freeze"][cfg_c]
        updates_next = min(mode_updates + 1, 0xFFFF) if apply else mode_updates
        guard = mode == CMA and apply and updates_next == GUARD_UPDATES
        step = (ctrl["mu_cma"], ctrl["mu_rde"], ctrl["mu_dd"])[min(mode, DD)][cfg_c]
        if ctrl["force_en"][cfg_c]:
            nxt = int(ctrl["force_mode"][cfg_c])
            nxt = nxt if nxt in (CMA, RDE) else DD
        elif mode == CMA and updates_next >= ctrl["cma_updates"][cfg_c]:
            nxt = RDE if ctrl["modulation"][c_in] == QAM16 else DD
        elif mode == RDE and updates_next >= ctrl["rde_updates"][cfg_c]:
            nxt = DD
        else:
            nxt = mode
        periods.append(dict(t_last=t, words=words, mode=mode, apply=apply, guard=guard,
                            step=int(step), effective=t + D_UPD))
        mode_updates = 0 if nxt != mode else updates_next
        mode = nxt
        word = 0
        words = []

    # A reinit drops every update that had not reached the taps
    for period in periods:
        period["cancelled"] = any(
            period["t_last"] < r and period["effective"] >= r for r in restarts)

    landed = np.zeros(total, dtype=int)
    events = sorted([(p["effective"], 1) for p in periods
                     if p["apply"] and not p["cancelled"]] + [(r, 0) for r in restarts])
    count = 0
    e = 0
    for t in range(total):
        while e < len(events) and events[e][0] == t:
            count = 0 if events[e][1] == 0 else min(count + 1, 0xFFFF)
            e += 1
        landed[t] = count
    updates_at[:] = landed
    return dict(mode_at=mode_at, updates_at=updates_at, grad_pos_at=grad_pos_at, periods=periods,
                restarts=restarts)


# ----------------------------------------------------------------------------
# Floating-point equalizer
# ----------------------------------------------------------------------------
def cma_radius_of(ctrl, c_in):
    """CMA radius register of the word of input clock c_in, read in the clock
    in which its return is sampled at in_grad."""
    radius = ctrl["cma_radius"]
    return int(radius[min(c_in + LAT_MIMO + LAT_GRAD_RET, len(radius) - 1)])


def float_errors(y, mode, modulation, dec, theta, cma_radius=R2_CMA_Q12[QAM16]):
    """Errors of the gradient symbols of one polarization, symbol units."""
    if mode == DD:
        return dec * np.exp(2j * np.pi * theta / 65536.0) - y
    power = np.minimum(np.abs(y / SYM_UNIT) ** 2, MAG_CLAMP)
    if modulation == QPSK:
        radius = np.full_like(power, 1.0)
    elif mode == CMA:
        radius = np.full_like(power, cma_radius / SYM_UNIT)
    else:
        radius = np.where(power < EDGES[0], RINGS[0], np.where(power < EDGES[1], RINGS[1], RINGS[2]))
    return y * (radius - power)


def run_float(words, ctrl, records, plan, guard=True, update_symbols=GRAD_SYMS):
    """Floating-point equalizer. words (cycles, 2, 128) complex inputs,
    records per input clock (dec (2,4) complex, theta (2,4)). Returns the
    output symbols per output clock (cycles + LAT_MIMO, 2, 64)."""
    n = words.shape[0]
    total = n + LAT_MIMO
    out = np.zeros((total, 2, SYMS), dtype=complex)
    latest = spike_taps()
    pending = [(0, latest.copy())]
    period_by_last = {p["t_last"]: p for p in plan["periods"]}
    restart_set = set(plan["restarts"])
    entries = grad_entries(update_symbols)
    store = {}
    for t in range(LAT_MIMO, total):
        c_in = t - LAT_MIMO
        if t in restart_set:
            latest = spike_taps()
            pending = [(e, tp) for e, tp in pending if e < t] + [(t, latest.copy())]
        while len(pending) > 1 and pending[1][0] <= t:
            pending.pop(0)
        taps = pending[0][1]
        win = windows(words, c_in)
        y = np.stack([win[0] @ taps[0] + win[1] @ taps[1], win[0] @ taps[2] + win[1] @ taps[3]])
        out[t] = y
        if ctrl["valid"][c_in]:
            grad_index = grad_symbols(plan["grad_pos_at"][t], update_symbols)
            store[c_in] = (y[:, grad_index], win[:, grad_index, :])
        period = period_by_last.get(t)
        if period is None:
            continue
        total_grad = np.zeros((4, TAPS), dtype=complex)
        for w in period["words"]:
            y_g, win_g = store.pop(w)
            dec, theta = records[w]
            for o in range(2):
                e = float_errors(y_g[o], period["mode"], ctrl["modulation"][w], dec[o][entries],
                                 theta[o][entries], cma_radius_of(ctrl, w))
                for path in range(4):
                    if PATH_OUT[path] == o:
                        total_grad[path] += e @ np.conj(win_g[PATH_IN[path]])
        if not period["apply"]:
            continue
        new = latest + total_grad * 2.0 ** -(period["step"] + STEP_BASE)
        if period["guard"] and guard:
            new = guard_rows(new)
        latest = new
        pending.append((period["effective"], new.copy()))
    return out


# ----------------------------------------------------------------------------
# Fixed-point rules of the specification
# ----------------------------------------------------------------------------
def sat(value, bits):
    hi = (1 << (bits - 1)) - 1
    return np.clip(value, -hi - 1, hi)


def cos_table():
    a = np.arange(1024)
    angle = 2 * np.pi * a / 4096
    return (np.floor(16384 * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(16384 * np.sin(angle) + 0.5).astype(np.int64))


_COS, _SIN = cos_table()


def fixed_rotation(theta):
    phase = ((theta.astype(np.int64) + 8) >> 4) & 4095
    quadrant = phase >> 10
    a = phase & 1023
    c, s = _COS[a], _SIN[a]
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c, -s, -c], s)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s, c, -s], -c)
    return cos, sin


def fixed_errors(y_re, y_im, mode, modulation, dec_re, dec_im, theta, return_valid,
                 cma_radius=R2_CMA_Q12[QAM16]):
    """Integer errors of the gradient symbols; all arguments int64 arrays.
    cma_radius is the CMA radius register of 16QAM words, Q.12."""
    if mode == DD:
        if not return_valid:
            return np.zeros_like(y_re), np.zeros_like(y_im)
        cos, sin = fixed_rotation(theta)
        t_re = sat((dec_re * cos - dec_im * sin + 8192) >> 14, 16)
        t_im = sat((dec_re * sin + dec_im * cos + 8192) >> 14, 16)
        return sat(t_re - y_re, 16), sat(t_im - y_im, 16)
    magnitude = np.minimum((y_re * y_re + y_im * y_im) >> 12, 32768)
    if modulation == QPSK:
        radius = np.full_like(magnitude, R2_CMA_Q12[QPSK])
    elif mode == CMA:
        radius = np.full_like(magnitude, int(cma_radius))
    else:
        radius = np.where(magnitude < EDGES_Q12[0], RINGS_Q12[0],
                          np.where(magnitude < EDGES_Q12[1], RINGS_Q12[1], RINGS_Q12[2]))
    q = radius - magnitude
    return sat((y_re * q + 2048) >> 12, 16), sat((y_im * q + 2048) >> 12, 16)


def fixed_filter(win_re, win_im, taps_re, taps_im):
    """Bit-exact outputs of one word. win (2, 64, 15) int64, taps (4, 15) int64 Q4.12."""
    out_re = np.zeros((2, SYMS), dtype=np.int64)
    out_im = np.zeros((2, SYMS), dtype=np.int64)
    for o in range(2):
        acc_re = np.zeros(SYMS, dtype=np.int64)
        acc_im = np.zeros(SYMS, dtype=np.int64)
        for p in range(2):
            h_re, h_im = taps_re[2 * o + p], taps_im[2 * o + p]
            acc_re += win_re[p] @ h_re - win_im[p] @ h_im
            acc_im += win_im[p] @ h_re + win_re[p] @ h_im
        out_re[o] = sat((acc_re + 2048) >> 12, 16)
        out_im[o] = sat((acc_im + 2048) >> 12, 16)
    return out_re, out_im


def fixed_update(old_re, old_im, grad_re, grad_im, step, guard):
    """New tap registers (Q4.25, 29 bits) from the period sum."""
    new_re = sat(old_re + (grad_re >> step), TAP_ACC_W)
    new_im = sat(old_im + (grad_im >> step), TAP_ACC_W)
    if guard:
        hi = (1 << (TAP_ACC_W - 1)) - 1
        neg = lambda v: np.where(v == -hi - 1, hi, -v)
        new_re[3], new_im[3] = new_re[0][::-1].copy(), neg(new_im[0][::-1])
        new_re[2], new_im[2] = neg(new_re[1][::-1]), new_im[1][::-1].copy()
    return new_re, new_im

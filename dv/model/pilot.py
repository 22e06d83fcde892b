# ============================================================================
# pilot.py
# Shaped 16QAM, pilots and pilot-aided carrier recovery
# ============================================================================

import functools

import numpy as np

import channel as ch

# ----------------------------------------------------------------------------
# Shaping
# ----------------------------------------------------------------------------
GRID_LEVELS = np.array([-3.0, -1.0, 1.0, 3.0])
GRID_SCALE = np.sqrt(10.0)
GRID = (GRID_LEVELS[:, None] + 1j * GRID_LEVELS[None, :]).ravel()
ENTROPY_MIN = 3.2
ENTROPY_MAX = 4.0
MB_PARAMETER_MAX = 2.0


def mb_probabilities(nu):
    """Maxwell-Boltzmann weights exp(-nu |a|^2) of the 16 points a of the integer grid."""
    weight = np.exp(-float(nu) * np.abs(GRID) ** 2)
    return weight / np.sum(weight)


def entropy_bits(nu):
    p = mb_probabilities(nu)
    return float(-np.sum(p * np.log2(p)))


def mb_parameter(entropy):
    """The MB parameter nu of a given entropy in bits per symbol, by bisection."""
    entropy = float(entropy)
    if not entropy_bits(MB_PARAMETER_MAX) < entropy <= ENTROPY_MAX:
        raise ValueError("entropy %.3f bits outside the shaping range" % entropy)
    if entropy == ENTROPY_MAX:
        return 0.0
    low, high = 0.0, MB_PARAMETER_MAX
    for _ in range(60):
        mid = 0.5 * (low + high)
        if entropy_bits(mid) > entropy:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def shaped_probabilities(entropy):
    return mb_probabilities(mb_parameter(entropy))


def shaped_symbols(rng, count, entropy):
    """PS-16QAM symbols on the uniform 16QAM grid of unit average power, so that the
    receiver's decisions and ring edges hold. Their own mean power is below one."""
    index = rng.choice(GRID.size, size=count, p=shaped_probabilities(entropy))
    return GRID[index] / GRID_SCALE


def moments(probabilities, points):
    """E|s|^2, E|s|^4 and E[s^4] of a discrete distribution."""
    e2 = float(np.sum(probabilities * np.abs(points) ** 2))
    e4 = float(np.sum(probabilities * np.abs(points) ** 4))
    c4 = complex(np.sum(probabilities * points ** 4))
    return e2, e4, c4


def fourth_power_ratio(entropy):
    """|E[s^4]| / E[|s|^2]^2, the strength of the fourth-power tone."""
    e2, _, c4 = moments(shaped_probabilities(entropy), GRID / GRID_SCALE)
    return abs(c4) / e2 ** 2


def cma_radius(modulation, entropy=ENTROPY_MAX, period=None):
    """Godard radius E|s|^4 / E|s|^2 of the transmitted stream on the uniform grid's
    scale, with one pilot in every period symbols where a period is given."""
    if modulation == ch.MOD_QPSK:
        return 1.0
    e2, e4, _ = moments(shaped_probabilities(entropy), GRID / GRID_SCALE)
    if period:
        share = 1.0 / period
        corner = pilot_amplitude(ch.MOD_16QAM) ** 2
        e2 = (1.0 - share) * e2 + share * corner
        e4 = (1.0 - share) * e4 + share * corner ** 2
    return e4 / e2


# ----------------------------------------------------------------------------
# Pilot sequences
# ----------------------------------------------------------------------------
SEQUENCE_LENGTH = 64
SEQUENCE_BITS = 2 * SEQUENCE_LENGTH
PERIODS = (16, 32, 64)

# Reset values of PILOT_SEQ_X3..X0 and PILOT_SEQ_Y3..Y0. Their differential sequences have
# periodic autocorrelation sidelobes of 10.0 and 8.9 and a cross-correlation of at most 10.0
# against a peak of 64.
DEFAULT_SEQUENCES = (0xCB5AA4935DF5A3247AE60C8B8E889CE8, 0xEAF558AC2604457371FDDEB8846E45A8)


def sequence_points(value):
    """64 unit QPSK points of a 128-bit sequence. Bit 2m is the sign of I of
    symbol m and bit 2m+1 the sign of Q, a set bit negative."""
    value = int(value)
    if not 0 <= value < 1 << SEQUENCE_BITS:
        raise ValueError("a pilot sequence has 128 bits")
    return _points(value).copy()


@functools.lru_cache(maxsize=64)
def _points(value):
    i_bit = np.array([(value >> (2 * k)) & 1 for k in range(SEQUENCE_LENGTH)])
    q_bit = np.array([(value >> (2 * k + 1)) & 1 for k in range(SEQUENCE_LENGTH)])
    return ((1 - 2 * i_bit) + 1j * (1 - 2 * q_bit)) / np.sqrt(2.0)


def sequence_words(value):
    """The four 32-bit words of a sequence, bits 31:0 first."""
    return [(int(value) >> (32 * i)) & 0xFFFFFFFF for i in range(SEQUENCE_BITS // 32)]


def differential(points):
    """d[m] = p[m] conj(p[m-1]) with m - 1 taken modulo the sequence length."""
    return points * np.conj(np.roll(points, 1))


def correlation_figures(sequences):
    """Largest periodic autocorrelation sidelobe of each differential sequence and the
    largest periodic cross-correlation between them, against the peak of 64."""
    dx, dy = (differential(sequence_points(v)) for v in sequences)
    fx = np.fft.fft(dx)
    fy = np.fft.fft(dy)
    auto_x = np.abs(np.fft.ifft(fx * np.conj(fx)))
    auto_y = np.abs(np.fft.ifft(fy * np.conj(fy)))
    cross = np.abs(np.fft.ifft(fx * np.conj(fy)))
    return {"peak": float(auto_x[0]), "auto_x": float(np.max(auto_x[1:])),
            "auto_y": float(np.max(auto_y[1:])), "cross": float(np.max(cross))}


# ----------------------------------------------------------------------------
# Transmitter
# ----------------------------------------------------------------------------
def pilot_amplitude(modulation):
    """Magnitude of the pilots: the QPSK points, or the outer corners of 16QAM."""
    return 1.0 if modulation == ch.MOD_QPSK else 3.0 * np.sqrt(2.0) / GRID_SCALE


def insert_pilots(sym, k_index, modulation_of, period, segments):
    """Overwrite one symbol in every period with a pilot, per polarization.

    segments is a list of (first symbol, starts, sequences), each in force from its
    first symbol. Polarization q has pilot frame starts[q] (0 to 64 * period - 1): the
    symbol k with (k - starts[q]) mod period = 0 carries element
    ((k - starts[q]) div period) mod 64 of sequences[q]. Returns the pilot mask."""
    mask = np.zeros(sym.shape, dtype=bool)
    amplitude = np.array([pilot_amplitude(m) for m in (ch.MOD_QPSK, ch.MOD_16QAM)])[modulation_of]
    bounds = [int(seg[0]) for seg in segments[1:]] + [None]
    for (first, starts, sequences), last in zip(segments, bounds):
        span = k_index >= int(first)
        if last is not None:
            span &= k_index < last
        for pol in range(2):
            m = k_index - int(starts[pol])
            sel = span & (m % period == 0)
            element = (m[sel] // period) % SEQUENCE_LENGTH
            sym[pol, sel] = amplitude[sel] * sequence_points(sequences[pol])[element]
            mask[pol, sel] = True
    return mask


def expected_lock(start, delay, period):
    """Position and shift at which a receiver locks when its output symbol n carries
    transmitted symbol n - delay of a polarization with pilot frame start start."""
    a = int(start) + int(delay)
    return a % period, (-(a // period)) % SEQUENCE_LENGTH


# ----------------------------------------------------------------------------
# Receiver settings
# ----------------------------------------------------------------------------
STATE_OFF = 0
STATE_SEARCH = 1
STATE_VERIFY = 2
STATE_LOCKED = 3
STATE_NAMES = ("OFF", "SEARCH", "VERIFY", "LOCKED")

LOOK_AHEAD_SYMBOLS = 128
PILOT_GAP = 24
PEAK_RATIO = 5.0
STEP_LIMIT = 0.75 * np.pi
THRESHOLD_MAX = 15


def receiver_settings(enable=1, period=32, half_window=1, dwell=1, threshold=8,
                      peak_ratio=PEAK_RATIO, step_limit=STEP_LIMIT, sequences=DEFAULT_SEQUENCES,
                      bps_pilot_mode=1):
    """Settings of the pilot unit. The half window M is clamped to 128/P - 1, so that
    (M + 1) P stays within the look-ahead, as the register write does."""
    period = int(period)
    if period not in PERIODS:
        raise ValueError("pilot period %d not in %s" % (period, PERIODS))
    if not 1 <= int(dwell) <= 8:
        raise ValueError("dwell of %d frames outside 1 to 8" % int(dwell))
    if int(half_window) < 0:
        raise ValueError("negative pilot half window")
    if not 0 <= int(threshold) <= THRESHOLD_MAX:
        raise ValueError("pilot error threshold %d outside 0 to %d" % (int(threshold), THRESHOLD_MAX))
    return {
        "enable": int(bool(enable)),
        "period": period,
        "half_window": min(int(half_window), LOOK_AHEAD_SYMBOLS // period - 1),
        "half_window_written": int(half_window),
        "dwell": int(dwell),
        "threshold": int(threshold),
        "peak_ratio": float(peak_ratio),
        "step_limit": float(step_limit),
        "sequences": tuple(int(v) for v in sequences),
        "bps_pilot_mode": int(bool(bps_pilot_mode)),
    }


def _pilot_fields(settings):
    return None if settings is None else {k: v for k, v in settings.items() if k != "half_window_written"}


def offset_reach(period, half_window):
    """Residual frequency offset, as a fraction of the symbol rate, at which the pilot errors
    fail every pilot: the leave-one-out estimate turns over at a step of pi / (M + 1) per
    pilot, and at M = 0 the neighbours' mean wraps at a quarter turn."""
    return 1.0 / (2 * max(int(half_window) + 1, 2) * int(period))


def wrap(phase):
    return (phase + np.pi) % (2 * np.pi) - np.pi


def magnitude(value):
    """The scan's magnitude, max plus three eighths of min of the component magnitudes."""
    x = np.abs(np.real(value))
    y = np.abs(np.imag(value))
    return np.maximum(x, y) + 0.375 * np.minimum(x, y)


# ----------------------------------------------------------------------------
# Pilot unit
# ----------------------------------------------------------------------------
class _Polarization:
    def __init__(self):
        self.state = STATE_OFF
        self.ever_locked = False
        self.held = 0.0
        self.scan_start = None
        self.position = 0
        self.dwell_start = 0
        self.acc = np.zeros((2, SEQUENCE_LENGTH), dtype=complex)
        self.best = None
        self.pending = None
        self.candidate = None
        self.frame_start = 0
        self.errors = 0
        self.losses = 0


class PilotUnit:
    """Pilot-aided carrier phase of both output polarizations, one word at a time.

    v is the derotated symbol array [2, words * 64], which the caller fills at least two
    words ahead of the word asked for. schedule lists (word, settings or None), the
    settings in force from that word at the rotation stage. A change of any field restarts
    acquisition. phase[q, n] is the phase that the unit removes from symbol n,
    locked[q, w] the lock flag that travels with word w, and fine[q, w] that flag where
    the phase search runs in pilot mode. The states follow the unit's rules word by word:
    a scan starts PILOT_GAP words after a restart or a failed frame, and its best candidate
    is judged PILOT_GAP words after its last word."""

    def __init__(self, v, schedule, words):
        self.v = v
        self.symbols = v.shape[1]
        self.schedule = sorted(((int(w), s) for w, s in schedule), key=lambda e: e[0])
        self.next_change = 0
        self.settings = None
        self.phase = np.zeros((2, self.symbols))
        self.locked = np.zeros((2, words), dtype=bool)
        self.fine = np.zeros((2, words), dtype=bool)
        self.state_trace = np.zeros((2, words), dtype=np.int8)
        self.frame_errors = [[], []]
        self.events = []
        self.pols = [_Polarization(), _Polarization()]

    # Settings and restarts
    def _apply_schedule(self, w):
        while self.next_change < len(self.schedule) and self.schedule[self.next_change][0] <= w:
            settings = self.schedule[self.next_change][1]
            self.next_change += 1
            if _pilot_fields(settings) == _pilot_fields(self.settings):
                continue
            self.settings = settings
            for pol in range(2):
                self._restart(pol, w)

    def _enabled(self):
        return self.settings is not None and self.settings["enable"]

    def _restart(self, pol, w):
        st = self.pols[pol]
        st.ever_locked = False
        st.held = 0.0
        st.state = STATE_SEARCH if self._enabled() else STATE_OFF
        st.scan_start = w + PILOT_GAP if self._enabled() else None
        st.pending = None
        st.candidate = None
        st.errors = 0

    def _search_again(self, pol, w):
        st = self.pols[pol]
        st.state = STATE_SEARCH
        st.scan_start = w + PILOT_GAP
        st.candidate = None
        st.errors = 0

    # Pilots around a word for one candidate
    def _pilots(self, pol, w, candidate):
        """Theta and the error count of the candidate's pilots for word w. Returns
        (theta of pilots k_lo .. k_hi, k_lo, errors of the word's own pilots). Pilots in
        words before the candidate's first word are not tracked and add nothing."""
        s = self.settings
        period = s["period"]
        half = s["half_window"]
        position = candidate["position"]
        shift = candidate["shift"]
        n0 = ch.SYMS * w
        k_lo = (n0 - position) // period
        k_in = -((position - n0) // period)
        k_last = (n0 + ch.SYMS - 1 - position) // period
        k_hi = k_last + 1
        k_from = min(k_lo, k_in - 1)
        k = np.arange(k_from - half, k_hi + half + 1)
        n = position + k * period
        tracked = (n >= ch.SYMS * candidate["first_word"]) & (n < self.symbols)
        points = sequence_points(s["sequences"][candidate["sequence"]])
        r = np.where(tracked, self.v[pol, np.clip(n, 0, self.symbols - 1)], 0.0)
        z = r * np.conj(points[(k + shift) % SEQUENCE_LENGTH])
        window = np.convolve(z, np.ones(2 * half + 1), mode="valid")
        theta = np.angle(window)
        # window[j] is centered on pilot k_from + j, tracked[j + half] says whether it is tracked

        own = np.arange(k_in, k_last + 1) - k_from
        here = tracked[own + half]
        before = tracked[own + half - 1]
        if half > 0:
            estimate = np.angle(window[own] - z[own + half])
            quadrant = here & (np.abs(wrap(np.angle(z[own + half]) - estimate)) > np.pi / 4)
        else:
            after = tracked[own + half + 1]
            estimate = theta[own - 1] + wrap(theta[own + 1] - theta[own - 1]) / 2.0
            quadrant = here & before & after & (np.abs(wrap(theta[own] - estimate)) > np.pi / 4)
        step = here & before & (np.abs(wrap(theta[own] - theta[own - 1])) > s["step_limit"])
        errors = int(np.count_nonzero(quadrant | step))
        return theta[k_lo - k_from:], k_lo, errors

    def _track(self, theta, k_lo, position, w):
        period = self.settings["period"]
        n = ch.SYMS * w + np.arange(ch.SYMS)
        k = (n - position) // period
        j = k - k_lo
        slope = wrap(theta[j + 1] - theta[j]) / period
        return theta[j] + (n - position - k * period) * slope

    # Acquisition of one word at the current candidate position
    def _accumulate(self, pol, w):
        s = self.settings
        st = self.pols[pol]
        period = s["period"]
        if w == st.scan_start:
            st.position = 0
            st.dwell_start = w
            st.acc[:] = 0
            st.best = None
        n = ch.SYMS * w + (st.position - ch.SYMS * w) % period + period * np.arange(ch.SYMS // period)
        prev = n - period
        use = prev >= ch.SYMS * st.dwell_start
        if np.any(use):
            c = self.v[pol, n[use]] * np.conj(self.v[pol, prev[use]])
            k = n[use] // period
            index = (k[:, None] + np.arange(SEQUENCE_LENGTH)[None, :]) % SEQUENCE_LENGTH
            for q in range(2):
                d = differential(sequence_points(s["sequences"][q]))
                st.acc[q] += c @ np.conj(d[index])

        if w != st.dwell_start + s["dwell"] * period - 1:
            return
        mags = magnitude(st.acc)
        q, shift = np.unravel_index(int(np.argmax(mags)), mags.shape)
        peak = float(mags[q, shift])
        ratio = peak / float(np.mean(mags)) if np.mean(mags) > 0 else 0.0
        if st.best is None or peak > st.best["peak"]:
            st.best = {"peak": peak, "ratio": ratio, "position": st.position,
                       "shift": int(shift), "sequence": int(q)}
        st.acc[:] = 0
        st.position += 1
        st.dwell_start = w + 1
        if st.position == period:
            st.pending = (w + PILOT_GAP, dict(st.best))
            st.scan_start = None
            self.events.append((w, pol, "scan", dict(st.best)))

    # Decisions that take effect at word w
    def _decide(self, pol, w):
        s = self.settings
        st = self.pols[pol]
        if st.pending is not None and st.pending[0] == w:
            best = st.pending[1]
            st.pending = None
            if best["ratio"] > s["peak_ratio"]:
                st.candidate = dict(best, first_word=w)
                st.state = STATE_VERIFY
                st.frame_start = w
                st.errors = 0
                self.events.append((w, pol, "verify", dict(st.candidate)))
            else:
                st.scan_start = w
            return
        if st.state not in (STATE_VERIFY, STATE_LOCKED) or w != st.frame_start + s["period"]:
            return
        self.frame_errors[pol].append((st.frame_start, st.state, st.errors))
        if st.errors <= s["threshold"]:
            if st.state == STATE_VERIFY:
                st.ever_locked = True
                info = dict(st.candidate, errors=st.errors, exchanged=int(st.candidate["sequence"] != pol))
                self.events.append((w, pol, "lock", info))
            st.state = STATE_LOCKED
            st.frame_start = w
            st.errors = 0
        elif st.state == STATE_VERIFY:
            self.events.append((w, pol, "verify_fail", {"errors": st.errors}))
            self._search_again(pol, w)
        else:
            st.losses += 1
            self.events.append((w, pol, "loss", {"errors": st.errors}))
            self._search_again(pol, w)

    def word(self, w):
        """Phase and lock flag of word w, then the unit's pilot work on word w."""
        self._apply_schedule(w)
        sl = slice(ch.SYMS * w, ch.SYMS * w + ch.SYMS)
        for pol in range(2):
            st = self.pols[pol]
            if self._enabled():
                self._decide(pol, w)
            self.state_trace[pol, w] = st.state
            self.locked[pol, w] = st.state == STATE_LOCKED
            self.fine[pol, w] = self.locked[pol, w] and self.settings["bps_pilot_mode"]
            if st.state in (STATE_VERIFY, STATE_LOCKED):
                theta, k_lo, errors = self._pilots(pol, w, st.candidate)
                if st.state == STATE_LOCKED:
                    self.phase[pol, sl] = self._track(theta, k_lo, st.candidate["position"], w)
                    st.held = float(self.phase[pol, ch.SYMS * w + ch.SYMS - 1])
                elif st.ever_locked:
                    self.phase[pol, sl] = st.held
                st.errors += errors
            else:
                if st.ever_locked:
                    self.phase[pol, sl] = st.held
                if st.state == STATE_SEARCH and st.scan_start is not None and w >= st.scan_start:
                    self._accumulate(pol, w)

    def status(self, pol):
        """Final state, candidate, exchanged flag and lock losses of one polarization."""
        st = self.pols[pol]
        c = st.candidate if st.state in (STATE_VERIFY, STATE_LOCKED) else None
        out = {"state": STATE_NAMES[st.state], "losses": st.losses}
        if c is not None:
            out.update(position=c["position"], shift=c["shift"], sequence=c["sequence"],
                       exchanged=int(c["sequence"] != pol))
        return out

    def first_lock_word(self, pol, after=0):
        words = [w for w, q, name, _ in self.events if q == pol and name == "lock" and w >= after]
        return words[0] if words else -1


def acquisition_word(restart, settings):
    """First LOCKED word after a restart whose first scan finds the pilots."""
    period = settings["period"]
    return restart + 2 * PILOT_GAP + settings["dwell"] * period * period + period - 1

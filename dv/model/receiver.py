# ============================================================================
# receiver.py
# Floating-point receiver: front end to soft symbols
# ============================================================================

import collections

import numpy as np

import pilot
from channel import LANES, SYMS, FS, SYNTH_MID, MOD_QPSK, MOD_16QAM, cd_phase_constant, decide

# ----------------------------------------------------------------------------
# Model constants
# ----------------------------------------------------------------------------
# ADC interface: loop statistics subset and the delay from a word to its update
LOOP_SUBSET = np.array([4 * m + (m % 2) for m in range(32)])
ADC_LOOP_DELAY = 14
# Timing detector: ADC word to synthesizer word, and detector result to Farrow delay
TED_LOOP_DELAY = 60
TED_RESULT_CLOCKS = 29
# Farrow coefficients, 14 fraction bits
FARROW_C11 = 12830 / 16384.0
FARROW_C12 = -2723 / 16384.0
FARROW_C20 = -21407 / 16384.0
FARROW_C21 = 11637 / 16384.0
FARROW_C22 = -959 / 16384.0
FARROW_C31 = -5073 / 16384.0
FARROW_C32 = 3040 / 16384.0
# Frequency estimator: last word of a period to the first word derotated with its step
FOE_DELAY = 38
# MIMO block update: gradient symbols per word, words per update, update delay.
# The delay counts the pilot unit's 24 clocks on the decision return path.
GRAD_SYMS = 4
GRAD_STRIDE = SYMS // GRAD_SYMS
UPDATE_WORDS = 16
UPDATE_DELAY = 84
GUARD_UPDATES = 32
# Normalized step 2^-(mu + STEP_OFFSET) per gradient symbol, unit-power input and output
STEP_OFFSET = 4
POWER_LIMIT = 8.0
RING_EDGES = (0.5236, 1.3708)
# CMA radius of QPSK, and the reset value of CMA_RADIUS (Q.12) for 16QAM
CMA_RADIUS_QPSK = 1.0
CMA_RADIUS_RESET = 5407
CMA_RADIUS_UNIT = 4096
# Ring select of the frequency estimator: corner terms shifted down to the inner ring's weight
FOE_CORNER_SHIFT = 5
# Words between the filtering of a word and its phase search: the pilot unit's look-ahead
# of two words and the one word that the search window reaches into
PILOT_LAG = 2
SEARCH_LAG = PILOT_LAG + 1
MIMO_TAPS = 15
MIMO_CENTER = MIMO_TAPS // 2
BPS_PHASES = 32
SYM_UNIT = 4096
MU_FRAC = 11
MU_LIMIT = 0.5

EQ_CMA = 0
EQ_RDE = 1
EQ_DD = 2


def field(value, low, width, signed=False):
    v = (int(value) >> low) & ((1 << width) - 1)
    if signed and v >= 1 << (width - 1):
        v -= 1 << width
    return v


def decode_registers(regs):
    """Register values (name -> int) to model settings."""
    s = {}
    s["disp_ps_nm"] = field(regs["DISP"], 0, 18, signed=True)
    s["cd_edge"] = field(regs["CD_BAND"], 0, 10)
    s["modulation"] = field(regs["MODE"], 0, 1)
    s["deskew"] = [field(regs["DESKEW"], 8 * lane, 7) for lane in range(4)]
    a = regs["ADC_LOOP"]
    s["dc_shift"] = field(a, 0, 4)
    s["gain_shift"] = field(a, 4, 4)
    s["iq_shift"] = field(a, 8, 4)
    s["dc_en"] = field(a, 16, 1)
    s["gain_en"] = field(a, 17, 1)
    s["iq_en"] = field(a, 18, 1)
    s["gain_target"] = field(regs["GAIN_TARGET"], 0, 16)
    t = regs["TED_CTRL"]
    s["ted_window"] = field(t, 0, 8)
    s["ted_avg_log2"] = field(t, 8, 4)
    s["ted_kp_shift"] = field(t, 12, 4)
    s["ted_ki_shift"] = field(t, 16, 4)
    s["ted_ff_en"] = field(t, 24, 1)
    s["ted_loop_en"] = field(t, 25, 1)
    f = regs["FARROW_CTRL"]
    s["farrow_force_mu"] = field(f, 0, 12, signed=True)
    s["farrow_force_en"] = field(f, 16, 1)
    m = regs["MIMO_CTRL"]
    s["mimo_force_mode"] = field(m, 0, 2)
    s["mimo_force_en"] = field(m, 4, 1)
    s["mimo_freeze"] = field(m, 5, 1)
    s["mimo_mu_cma"] = field(m, 8, 4)
    s["mimo_mu_rde"] = field(m, 12, 4)
    s["mimo_mu_dd"] = field(m, 16, 4)
    s["mimo_cma_updates"] = field(regs["MIMO_UPDATES"], 0, 16)
    s["mimo_rde_updates"] = field(regs["MIMO_UPDATES"], 16, 16)
    s["foe_avg_log2"] = field(regs["FOE_CTRL"], 0, 4)
    s["foe_en"] = field(regs["FOE_CTRL"], 8, 1)
    s["bps_half_window"] = field(regs["BPS_CTRL"], 0, 4)
    s["bps_slip_threshold"] = field(regs["BPS_CTRL"], 8, 8)
    s["fec_scale"] = field(regs["FEC_SCALE"], 0, 16)
    s.update(OPTION_DEFAULTS)
    s["mimo_cma_radius"] = field(regs.get("CMA_RADIUS", CMA_RADIUS_RESET), 0, 16) / CMA_RADIUS_UNIT
    s["foe_ring_select"] = field(regs.get("FOE_CTRL", 0), 12, 1)
    return s


# Settings of the pilot feature, in the model's units rather than register fields.
# The gradient positions and the update delay are the design's. Other values serve
# model studies only, and no scenario folder is written with them.
OPTION_DEFAULTS = {
    "mimo_cma_radius": CMA_RADIUS_RESET / CMA_RADIUS_UNIT,
    "mimo_grad_advance": 1,
    "mimo_update_delay": UPDATE_DELAY,
    "foe_ring_select": 0,
    "foe_corner_shift": FOE_CORNER_SHIFT,
    "pilot_schedule": None,
}


# ----------------------------------------------------------------------------
# ADC lane interface
# ----------------------------------------------------------------------------
class AdcInterface:
    """Deskew, DC removal, gain and Gram-Schmidt I/Q correction, loops once per word."""

    def __init__(self, s):
        self.s = s
        self.history = np.zeros((4, LANES))
        self.dc = np.zeros(4)
        self.gain = np.full(2, 16.0)
        self.rho = np.zeros(2)
        self.beta = np.ones(2)
        self.target = s["gain_target"] * 1024.0
        self.pending = collections.deque()
        self.word_count = 0

    def word(self, codes):
        s = self.s
        raw = np.asarray(codes, dtype=float)
        both = np.concatenate([self.history, raw], axis=1)
        lanes = np.empty((4, LANES))
        for lane in range(4):
            d = s["deskew"][lane]
            lanes[lane] = both[lane, LANES - d:2 * LANES - d]
        self.history = raw

        # Updates land a fixed number of words after the word that caused them
        while self.pending and self.pending[0][0] <= self.word_count:
            _, kind, index, delta = self.pending.popleft()
            state = getattr(self, kind)
            state[index] += delta
        self.dc = np.clip(self.dc, -128.0, 128.0)
        self.gain = np.clip(self.gain, 1.0 / 16, 256.0)
        self.rho = np.clip(self.rho, -1.5, 1.5)
        self.beta = np.clip(self.beta, 0.25, 4.0)

        due = self.word_count + ADC_LOOP_DELAY
        out = []
        for pol in range(2):
            ci = lanes[2 * pol] - self.dc[2 * pol]
            cq = lanes[2 * pol + 1] - self.dc[2 * pol + 1]
            i = self.gain[pol] * ci
            q = self.beta[pol] * (self.gain[pol] * cq - self.rho[pol] * i)
            out.append(i + 1j * q)
            si = i[LOOP_SUBSET]
            sq = q[LOOP_SUBSET]
            if s["gain_en"]:
                delta = self.gain[pol] * (self.target - np.mean(si * si + sq * sq)) * 2.0 ** -(22 + s["gain_shift"])
                self.pending.append((due, "gain", pol, delta))
            if s["iq_en"]:
                self.pending.append((due, "rho", pol, np.mean(si * sq) * 2.0 ** -(20 + s["iq_shift"])))
                self.pending.append((due, "beta", pol, np.mean(si * si - sq * sq) * 2.0 ** -(21 + s["iq_shift"])))
        if s["dc_en"]:
            for lane in range(4):
                delta = (np.mean(lanes[lane]) - self.dc[lane]) * 2.0 ** -s["dc_shift"]
                self.pending.append((due, "dc", lane, delta))
        self.word_count += 1
        return out[0], out[1]


# ----------------------------------------------------------------------------
# Overlap-save dispersion compensation and Godard timing detector
# ----------------------------------------------------------------------------
EDGE_LOW = 128
EDGE_HIGH = 512


def cd_band_coefficient(points, disp_ps_nm, edge):
    """Compensation of every bin k. Past the band edge entry E the phase
    follows m^2 - 2 (m - E)^2 in place of m^2, m = min(k, N - k)."""
    k = np.arange(points)
    m = np.minimum(k, points - k)
    entry = min(max(edge, EDGE_LOW), EDGE_HIGH) * points // 1024
    r = np.maximum(0, m - entry)
    square = (m * m - 2 * r * r).astype(float)
    return np.exp(-1j * cd_phase_constant() * disp_ps_nm * 1e-3 * (FS / points) ** 2 * square)


class FrequencyDomain:
    def __init__(self, s, points, capacity):
        self.s = s
        self.n = points
        self.half = points // 2
        self.quarter = points // 4
        self.coef = cd_band_coefficient(points, s["disp_ps_nm"], s["cd_edge"])
        self.capacity = capacity
        self.x = np.zeros(capacity + points, dtype=complex)
        self.y = np.zeros(capacity + points, dtype=complex)
        self.out_x = np.zeros(capacity + points, dtype=complex)
        self.out_y = np.zeros(capacity + points, dtype=complex)
        self.filled = 0
        self.block = 0
        width = s["ted_window"]
        self.ted_bins = self.quarter - width // 2 + np.arange(width)
        self.ted_sum = 0.0 + 0.0j
        self.ted_blocks = 0
        self.tau = []

    def push(self, x, y):
        self.x[self.filled:self.filled + LANES] = x
        self.y[self.filled:self.filled + LANES] = y
        self.filled += LANES

    def ready(self, flush=False):
        # After the last word the input continues as zeros, like invalid words
        last = self.half * self.block + 3 * self.quarter - 1
        start = self.half * self.block
        if start >= self.capacity:
            return False
        return flush or last < self.filled

    def process(self):
        """One block: transform and compensate. Returns the timing phase in samples when an
        averaging period ends with this block, else None."""
        b = self.block
        lo = self.half * b - self.quarter
        hi = lo + self.n
        seg = np.zeros((2, self.n), dtype=complex)
        src_lo = max(lo, 0)
        seg[0, src_lo - lo:] = self.x[src_lo:hi]
        seg[1, src_lo - lo:] = self.y[src_lo:hi]
        spec = np.fft.fft(seg, axis=1) * self.coef[None, :]

        k = self.ted_bins
        self.ted_sum += np.sum(spec[:, k] * np.conj(spec[:, k + self.half]))
        self.ted_blocks += 1
        tau = None
        if self.ted_blocks == 1 << self.s["ted_avg_log2"]:
            tau = float(np.angle(self.ted_sum)) / np.pi
            self.tau.append(tau)
            self.ted_sum = 0.0 + 0.0j
            self.ted_blocks = 0

        back = np.fft.ifft(spec, axis=1)
        start = self.half * b
        self.out_x[start:start + self.half] = back[0, self.quarter:self.quarter + self.half]
        self.out_y[start:start + self.half] = back[1, self.quarter:self.quarter + self.half]
        self.block += 1
        return tau


class TimingLoop:
    """Proportional-integral filter from the timing phase to the synthesizer word."""

    def __init__(self, s):
        self.s = s
        self.integral = 0.0
        self.word = SYNTH_MID
        self.pending = collections.deque()

    def update(self, tau_samples, now_word):
        s = self.s
        if not s["ted_loop_en"]:
            return
        tau = tau_samples * (1 << 15)
        self.integral = float(np.clip(self.integral + tau * 2.0 ** -s["ted_ki_shift"], -32768, 32768))
        word = int(np.clip(SYNTH_MID + np.floor(tau * 2.0 ** -s["ted_kp_shift"] + self.integral + 0.5), 0, 0xFFFF))
        self.pending.append((now_word + TED_LOOP_DELAY, word))

    def word_for(self, c):
        while self.pending and self.pending[0][0] <= c:
            self.word = self.pending.popleft()[1]
        return self.word


# ----------------------------------------------------------------------------
# Farrow interpolator
# ----------------------------------------------------------------------------
def farrow(x, mu):
    """y[n] = x(n + mu[n]), five-sample cubic Farrow structure."""
    xp = np.concatenate([np.zeros(2, dtype=complex), x, np.zeros(2, dtype=complex)])
    m2, m1, c0, p1, p2 = (xp[0:-4], xp[1:-3], xp[2:-2], xp[3:-1], xp[4:])
    b1 = FARROW_C11 * (p1 - m1) + FARROW_C12 * (p2 - m2)
    b2 = FARROW_C20 * c0 + FARROW_C21 * (p1 + m1) + FARROW_C22 * (p2 + m2)
    b3 = FARROW_C31 * (p1 - m1) + FARROW_C32 * (p2 - m2)
    return c0 + mu * (b1 + mu * (b2 + mu * b3))


# ----------------------------------------------------------------------------
# Back end: MIMO, frequency offset, phase search
# ----------------------------------------------------------------------------
class BackEnd:
    def __init__(self, s, symbols, modulation_of_word):
        self.s = s
        self.mod_word = modulation_of_word
        self.h = np.zeros((2, 2, MIMO_TAPS), dtype=complex)
        self.h[0, 0, MIMO_CENTER] = 1.0
        self.h[1, 1, MIMO_CENTER] = 1.0
        self.pending = collections.deque()
        self.updates = 0
        self.count = 0
        self.mode = EQ_CMA
        self.grad = np.zeros_like(self.h)
        self.grad_words = 0
        self.y = np.zeros((2, symbols), dtype=complex)
        self.z = np.zeros((2, symbols), dtype=complex)
        self.theta = np.zeros((2, symbols))
        self.foe_rot = np.zeros((2, symbols), dtype=complex)
        self.foe_step = 0.0
        self.foe_phase = 0.0
        self.foe_acc = 0.0 + 0.0j
        self.foe_words = 0
        self.foe_pending = collections.deque()
        self.foe_trace = []
        self.bps_prev = np.zeros(2)
        self.bps_quadrant = np.zeros(2)
        self.slips = 0
        self.slip_symbols = []
        self.mode_trace = []
        half = np.pi / 4
        self.test_phase = -half + np.arange(BPS_PHASES) * (np.pi / 2 / BPS_PHASES)
        self.test_rot = np.exp(-1j * self.test_phase)
        self.pilot = None
        if s.get("pilot_schedule"):
            self.v = np.zeros((2, symbols), dtype=complex)
            self.pilot = pilot.PilotUnit(self.v, s["pilot_schedule"], symbols // SYMS)

    def step_size(self, mode):
        s = self.s
        shift = {EQ_CMA: s["mimo_mu_cma"], EQ_RDE: s["mimo_mu_rde"], EQ_DD: s["mimo_mu_dd"]}[mode]
        return 2.0 ** -(shift + STEP_OFFSET)

    # Filtering of one word with the taps in force
    def filter_word(self, c, wx, wy):
        while self.pending and self.pending[0][0] <= c:
            self.h = self.pending.popleft()[1]
        h = self.h
        yx = wx @ h[0, 0] + wy @ h[0, 1]
        yy = wx @ h[1, 0] + wy @ h[1, 1]
        sl = slice(SYMS * c, SYMS * c + SYMS)
        self.y[0, sl] = yx
        self.y[1, sl] = yy

        # Derotation, symbol i of the word at phase_word + i * step
        rot = self.foe_phase + self.foe_step * np.arange(SYMS)
        self.foe_rot[:, sl] = np.exp(-1j * rot)[None, :]
        self.theta[:, sl] = rot[None, :]
        self.foe_phase = self.foe_phase + SYMS * self.foe_step
        if self.pilot is not None:
            self.v[:, sl] = self.y[:, sl] * self.foe_rot[:, sl]

        # Fourth-power estimate on the pairs (2k, 2k+1), averaged over 2^avg words
        while self.foe_pending and self.foe_pending[0][0] <= c + 1:
            self.foe_step = self.foe_pending.popleft()[1]
        ring_select = self.s.get("foe_ring_select") and self.mod_word[c] == MOD_16QAM
        for yp in (yx, yy):
            yp = np.clip(yp.real, -8, 8) + 1j * np.clip(yp.imag, -8, 8)
            p4 = yp ** 4
            if ring_select:
                # Only the inner ring and the corners lie on the diagonals
                power = np.abs(yp) ** 2
                corner = 2.0 ** -self.s["foe_corner_shift"]
                weight = np.where(power < RING_EDGES[0], 1.0, np.where(power >= RING_EDGES[1], corner, 0.0))
                p4 = p4 * weight
            self.foe_acc += np.sum(p4[1::2] * np.conj(p4[0::2]))
        self.foe_words += 1
        if self.foe_words == 1 << self.s["foe_avg_log2"]:
            if self.s["foe_en"] and self.foe_acc != 0:
                self.foe_pending.append((c + FOE_DELAY, float(np.angle(self.foe_acc)) / 4.0))
            self.foe_acc = 0.0 + 0.0j
            self.foe_words = 0
        self.foe_trace.append(self.foe_step)

    # Phase search of one word, needs the next word's symbols for its window
    def search_word(self, c):
        s = self.s
        w = s["bps_half_window"]
        mod = self.mod_word[c]
        lo = SYMS * c
        hi = lo + SYMS
        total = self.y.shape[1]
        ext_lo = max(lo - w, 0)
        ext_hi = min(hi + w, total)
        v = self.y[:, ext_lo:ext_hi] * self.foe_rot[:, ext_lo:ext_hi]
        unit = self.pilot
        if unit is not None:
            v = v * np.exp(-1j * unit.phase[:, ext_lo:ext_hi])
        # Distance for every test phase, then sliding window sums
        trial = v[:, :, None] * self.test_rot[None, None, :]
        dist = np.abs(trial - decide(trial, mod)) ** 2
        cum = np.concatenate([np.zeros((2, 1, BPS_PHASES)), np.cumsum(dist, axis=1)], axis=1)
        idx = np.arange(lo, hi) - ext_lo
        a = np.clip(idx - w, 0, dist.shape[1])
        b = np.clip(idx + w + 1, 0, dist.shape[1])
        window = cum[:, b, :] - cum[:, a, :]
        best = np.argmin(window, axis=2)
        est = self.test_phase[best]

        quarter = np.pi / 2
        thr = s["bps_slip_threshold"] / 256.0 * 2 * np.pi
        for pol in range(2):
            locked, quiet = self.pilot_flags(pol, c)
            if locked:
                # Pilot mode: the pilot phase is absolute, so no quadrant is kept or counted
                self.bps_prev[pol] = est[pol, -1]
                self.bps_quadrant[pol] = 0
                self.theta[pol, lo:hi] += unit.phase[pol, lo:hi] + est[pol]
                continue
            prev = np.concatenate([[self.bps_prev[pol]], est[pol, :-1]])
            step = np.round((prev - est[pol]) / quarter)
            jump = est[pol] + quarter * step - prev
            slip = np.nonzero(np.abs(jump) > thr)[0]
            if not quiet:
                self.slips += slip.size
                self.slip_symbols.extend((lo + slip).tolist())
            quad = self.bps_quadrant[pol] + np.cumsum(step)
            self.bps_prev[pol] = est[pol, -1]
            self.bps_quadrant[pol] = quad[-1]
            self.theta[pol, lo:hi] += est[pol] + quarter * quad
            if unit is not None:
                self.theta[pol, lo:hi] += unit.phase[pol, lo:hi]
        self.z[:, lo:hi] = self.y[:, lo:hi] * np.exp(-1j * self.theta[:, lo:hi])

    def pilot_flags(self, pol, c):
        """Pilot mode of the phase search for word c: locked, and quiet where the
        search window spans a change of the lock flag, so that no slip is counted."""
        unit = self.pilot
        if unit is None:
            return False, False
        flags = unit.fine[pol]
        locked = bool(flags[c])
        quiet = c > 0 and flags[c - 1] != locked
        if self.s["bps_half_window"] > 0 and c + 1 < flags.size:
            quiet = quiet or flags[c + 1] != locked
        return locked, quiet

    # Gradient of one word's update symbols, after its carrier returns
    def gradient_word(self, c, wx, wy):
        s = self.s
        mode = self.mode
        mod = self.mod_word[c]
        # Word j of the update period, counting valid words, takes outputs 16 g + j
        pos = np.arange(GRAD_SYMS) * GRAD_STRIDE
        if s["mimo_grad_advance"]:
            pos = pos + self.grad_words % GRAD_STRIDE
        k = SYMS * c + pos
        err = np.empty((2, GRAD_SYMS), dtype=complex)
        for pol in range(2):
            yk = self.y[pol, k]
            power = np.minimum(np.abs(yk) ** 2, POWER_LIMIT)
            if mode == EQ_CMA:
                r2 = s["mimo_cma_radius"] if mod == MOD_16QAM else CMA_RADIUS_QPSK
                err[pol] = yk * (r2 - power)
            elif mode == EQ_RDE:
                if mod == MOD_16QAM:
                    r2 = np.where(power < RING_EDGES[0], 0.2, np.where(power < RING_EDGES[1], 1.0, 1.8))
                else:
                    r2 = 1.0
                err[pol] = yk * (r2 - power)
            else:
                d = decide(self.z[pol, k], mod)
                err[pol] = d * np.exp(1j * self.theta[pol, k]) - yk
        for out in range(2):
            self.grad[out, 0] += err[out] @ np.conj(wx[pos])
            self.grad[out, 1] += err[out] @ np.conj(wy[pos])
        self.grad_words += 1
        if self.grad_words < UPDATE_WORDS:
            return

        # End of a period: update, guard and mode sequencing
        apply = not s["mimo_freeze"]
        if apply:
            base = self.pending[-1][1] if self.pending else self.h
            new = base + self.step_size(mode) * self.grad
            count = self.count + 1
            if mode == EQ_CMA and count == GUARD_UPDATES:
                new[1, 1] = np.conj(new[0, 0][::-1])
                new[1, 0] = -np.conj(new[0, 1][::-1])
            self.pending.append((c + s["mimo_update_delay"], new))
            self.updates += 1
        else:
            count = self.count
        self.mode_trace.append(mode)
        self.grad[:] = 0
        self.grad_words = 0
        if s["mimo_force_en"]:
            following = EQ_DD if s["mimo_force_mode"] == 3 else s["mimo_force_mode"]
        elif mode == EQ_CMA and count >= s["mimo_cma_updates"]:
            following = EQ_RDE if mod == MOD_16QAM else EQ_DD
        elif mode == EQ_RDE and count >= s["mimo_rde_updates"]:
            following = EQ_DD
        else:
            following = mode
        self.count = 0 if following != mode else min(count, 65535)
        self.mode = following


# ----------------------------------------------------------------------------
# Whole receiver
# ----------------------------------------------------------------------------
def modulation_per_word(s, clocks, mod_change_clock, mod_after):
    mod = np.full(clocks, s["modulation"], dtype=np.int8)
    if mod_change_clock >= 0:
        mod[mod_change_clock:] = mod_after
    return mod


def run(s, fft_points, clocks, adc_words=None, adc_model=None,
        mod_change_clock=-1, mod_after=MOD_QPSK, nonlinear=None):
    """Run the receiver on fixed ADC words or on an ADC model in closed loop.
    nonlinear, where given, maps the discard output (x, y) to the Farrow input."""
    adcif = AdcInterface(s)
    fd = FrequencyDomain(s, fft_points, clocks * LANES)
    loop = TimingLoop(s)
    mu_block = []
    synth = np.empty(clocks, dtype=np.int64)

    # The detector's newest result becomes the delay of the blocks that reach it later
    block_words = fft_points // (2 * LANES)
    ff_delay = -(-(block_words + TED_RESULT_CLOCKS) // block_words)
    pending_mu = collections.deque()
    state = {"mu": 0.0}

    def next_block_mu(b):
        while pending_mu and pending_mu[0][0] <= b:
            state["mu"] = pending_mu.popleft()[1]
        if s["farrow_force_en"]:
            mu = s["farrow_force_mu"] / float(1 << MU_FRAC)
        elif s["ted_ff_en"]:
            mu = state["mu"]
        else:
            mu = 0.0
        return float(np.clip(mu, -MU_LIMIT, MU_LIMIT))

    def block_done(tau, c):
        b = fd.block - 1
        mu_block.append(next_block_mu(b))
        if tau is not None:
            pending_mu.append((b + ff_delay, -tau))
            loop.update(tau, c)

    # Front end, word by word because of the synthesizer loop
    for c in range(clocks):
        word = loop.word_for(c)
        synth[c] = word
        codes = adc_model.next_word(word) if adc_model is not None else adc_words[c]
        x, y = adcif.word(codes)
        fd.push(x, y)
        while fd.ready():
            block_done(fd.process(), c)

    while fd.ready(flush=True):
        block_done(fd.process(), clocks)

    half = fft_points // 2
    mu_arr = np.array(mu_block)
    mu_sample = np.repeat(mu_arr, half)[:clocks * LANES]
    level = np.sqrt(s["gain_target"] * 1024.0)
    dx = fd.out_x[:clocks * LANES]
    dy = fd.out_y[:clocks * LANES]
    if nonlinear is not None:
        dx, dy = nonlinear(dx, dy)
    fx = farrow(dx, mu_sample) / level
    fy = farrow(dy, mu_sample) / level

    # Back end, word by word with a one-word lag for the phase window
    mod_word = modulation_per_word(s, clocks, mod_change_clock, mod_after)
    be = BackEnd(s, clocks * SYMS, mod_word)
    pad = MIMO_CENTER
    xp = np.concatenate([np.zeros(pad, dtype=complex), fx, np.zeros(pad + 1, dtype=complex)])
    yp = np.concatenate([np.zeros(pad, dtype=complex), fy, np.zeros(pad + 1, dtype=complex)])
    wins_x = np.lib.stride_tricks.sliding_window_view(xp, MIMO_TAPS)[::2]
    wins_y = np.lib.stride_tricks.sliding_window_view(yp, MIMO_TAPS)[::2]

    def windows(c):
        sl = slice(SYMS * c, SYMS * c + SYMS)
        return wins_x[sl], wins_y[sl]

    # The taps of an update land after the lag, so the lag changes no result
    if s["mimo_update_delay"] <= SEARCH_LAG:
        raise ValueError("an update delay of %d words is within the phase search's lag" % s["mimo_update_delay"])

    def behind(c):
        if be.pilot is not None and 0 <= c - PILOT_LAG < clocks:
            be.pilot.word(c - PILOT_LAG)
        d = c - SEARCH_LAG
        if 0 <= d < clocks:
            be.search_word(d)
            if d < clocks - 1:
                px, py = windows(d)
                be.gradient_word(d, px, py)

    for c in range(clocks):
        wx, wy = windows(c)
        be.filter_word(c, wx, wy)
        behind(c)
    for c in range(clocks, clocks + SEARCH_LAG):
        behind(c)

    return {
        "z": be.z,
        "y": be.y,
        "theta": be.theta,
        "slips": be.slips,
        "slip_symbols": be.slip_symbols,
        "tau": np.array(fd.tau),
        "mu": mu_arr,
        "synth": synth,
        "foe_step": np.array(be.foe_trace),
        "mode_trace": np.array(be.mode_trace),
        "taps": be.h,
        "mod_word": mod_word,
        "pilot": be.pilot,
    }


def soft_symbols(z, fec_scale):
    """8-bit soft symbols from unit-power symbols, as the FEC output framer scales them."""
    v = z * (SYM_UNIT * fec_scale / 4096.0)
    re = np.clip(np.floor(v.real + 0.5), -128, 127).astype(np.int64)
    im = np.clip(np.floor(v.imag + 0.5), -128, 127).astype(np.int64)
    return re, im

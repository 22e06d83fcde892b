# ============================================================================
# channel.py
# Dual-polarization optical channel and ADC model
# ============================================================================

import numpy as np
import scipy.fft as sfft
import scipy.signal as ssig

import fiber
import pilot

# ----------------------------------------------------------------------------
# Rates and constants
# ----------------------------------------------------------------------------
CLOCK_HZ = 1e9 / 3.0
LANES = 128
SYMS = 64
FS = LANES * CLOCK_HZ            # ADC samples per second per polarization
RS = SYMS * CLOCK_HZ             # symbols per second
TS = 1.0 / FS
ROLLOFF = 0.2
PULSE_SPAN = 32                  # symbols either side of the pulse center
SCORE_SPARE = 640                # transmitted symbols beyond the record at each end
TX_OS = 8                        # transmitter grid, points per symbol
WAVE_OS = 4                      # waveform points per ADC sample
WAVE_PAD = 1024                  # waveform index of analog time 0
WAVE_TAIL = 1024                 # points kept after the last ADC sample
WAVE_UNIT = 128                  # waveform units per ADC code step
WAVE_BAND = 0.35                 # front-end band limit, fraction of FS
LAMBDA = 1550e-9
LIGHT = 299792458.0
ADC_MIN = -128
ADC_MAX = 127
Q30 = float(1 << 30)
SYNTH_MID = 0x8000


def cd_phase_constant():
    # pi * lambda^2 / c, to be multiplied by D in s/m and f^2
    return np.pi * LAMBDA ** 2 / LIGHT


def cd_response(freq_hz, disp_ps_nm, sign=+1.0):
    # Channel applies sign +1, the receiver's compensation sign -1
    return np.exp(sign * 1j * cd_phase_constant() * disp_ps_nm * 1e-3 * freq_hz ** 2)


# ----------------------------------------------------------------------------
# Constellations
# ----------------------------------------------------------------------------
MOD_QPSK = 0
MOD_16QAM = 1


def constellation(modulation):
    if modulation == MOD_QPSK:
        levels = np.array([-1.0, 1.0])
        scale = np.sqrt(2.0)
    else:
        levels = np.array([-3.0, -1.0, 1.0, 3.0])
        scale = np.sqrt(10.0)
    points = (levels[:, None] + 1j * levels[None, :]).ravel() / scale
    return points


def decide(z, modulation):
    # Nearest constellation point, unit average power
    if modulation == MOD_QPSK:
        return (np.sign(z.real) + 1j * np.sign(z.imag)) / np.sqrt(2.0)
    scale = np.sqrt(10.0)
    re = np.clip(2.0 * np.floor(z.real * scale / 2.0) + 1.0, -3.0, 3.0)
    im = np.clip(2.0 * np.floor(z.imag * scale / 2.0) + 1.0, -3.0, 3.0)
    return (re + 1j * im) / scale


# ----------------------------------------------------------------------------
# Pulse and interpolation
# ----------------------------------------------------------------------------
def rrc_taps(rolloff=ROLLOFF, os=TX_OS, span=PULSE_SPAN):
    t = np.arange(-span * os, span * os + 1) / os
    h = np.empty_like(t)
    b = rolloff
    for i, ti in enumerate(t):
        if abs(ti) < 1e-12:
            h[i] = 1.0 - b + 4.0 * b / np.pi
        elif abs(abs(ti) - 1.0 / (4.0 * b)) < 1e-12:
            h[i] = b / np.sqrt(2.0) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * b))
                                       + (1 - 2 / np.pi) * np.cos(np.pi / (4 * b)))
        else:
            h[i] = ((np.sin(np.pi * ti * (1 - b)) + 4 * b * ti * np.cos(np.pi * ti * (1 + b)))
                    / (np.pi * ti * (1 - (4 * b * ti) ** 2)))
    # Unit symbol energy gives unit waveform power for unit-power symbols
    return h / np.sqrt(np.sum(h ** 2) / os)


def lagrange6(x, pos):
    # Six-point Lagrange interpolation of x at fractional indices pos
    base = np.floor(pos).astype(np.int64)
    f = pos - base
    nodes = np.arange(-2, 4)
    out = np.zeros(pos.shape, dtype=x.dtype)
    for j in nodes:
        c = np.ones_like(f)
        for m in nodes:
            if m != j:
                c = c * (f - m) / (j - m)
        out = out + c * x[base + j]
    return out


def cubic_weights(f):
    a = -f * (f - 1.0) * (f - 2.0) / 6.0
    b = (f + 1.0) * (f - 1.0) * (f - 2.0) / 2.0
    d = -(f + 1.0) * f * (f - 2.0) / 2.0
    e = (f + 1.0) * f * (f - 1.0) / 6.0
    return a, b, d, e


def fractional_delay_real(x, delay_points):
    # Delay a real band-limited sequence by a fraction of a point
    spec = np.fft.rfft(x)
    freq = np.fft.rfftfreq(x.size)
    return np.fft.irfft(spec * np.exp(-2j * np.pi * freq * delay_points), n=x.size)


# ----------------------------------------------------------------------------
# Random polarization rotation
# ----------------------------------------------------------------------------
def haar_unitary(rng):
    z = (rng.standard_normal((2, 2)) + 1j * rng.standard_normal((2, 2))) / np.sqrt(2.0)
    q, r = np.linalg.qr(z)
    d = np.diag(r)
    return q * (d / np.abs(d))


# ----------------------------------------------------------------------------
# Channel
# ----------------------------------------------------------------------------
def transmit_symbols(rng, count, modulation_of, entropy=None, shaped=None):
    # modulation_of: per-symbol modulation array; entropy, where given, shapes 16QAM, and
    # shaped, where given, marks the symbols that are shaped (the rest are uniform)
    sym = np.empty((2, count), dtype=complex)
    for pol in range(2):
        for mod in (MOD_QPSK, MOD_16QAM):
            sel = modulation_of == mod
            if mod == MOD_16QAM and entropy is not None:
                if shaped is not None:
                    start = sel & ~shaped
                    pts = constellation(mod)
                    sym[pol, start] = pts[rng.integers(0, pts.size, np.count_nonzero(start))]
                    sel = sel & shaped
                sym[pol, sel] = pilot.shaped_symbols(rng, np.count_nonzero(sel), entropy)
                continue
            pts = constellation(mod)
            sym[pol, sel] = pts[rng.integers(0, pts.size, np.count_nonzero(sel))]
    return sym


def generate(p, rng):
    """Build the analog waveform of a scenario. p is the resolved scenario dict.

    Returns a dict with the int16 waveform [points, 4], the transmitted symbols
    and their index range, and the values drawn.
    """
    clocks = p["clocks"]
    adc_samples = clocks * LANES
    points = WAVE_PAD + WAVE_OS * adc_samples + WAVE_TAIL

    # Extension absorbs the circular dispersion and band-limit filters
    spread = cd_phase_constant() * abs(p["disp_ps_nm"]) * 1e-3 * FS * (RS * (1 + ROLLOFF) + 2 * abs(p["freq_offset_hz"])) / np.pi
    spread_points = WAVE_OS * (int(spread) + 512)
    total = sfft.next_fast_len(points + 2 * spread_points)
    ext = (total - points) // 2

    # Transmitter time of every waveform point, in symbols
    eps = p["clock_ppm"] * 1e-6
    u0 = p["timing_offset_sym"]
    m = np.arange(total) - ext
    u = (m - WAVE_PAD) / (TX_OS * 1.0)          # nominal receiver time, symbols
    q = (u - u0) * (1.0 + eps)                  # transmitter symbol time
    # Spare symbols either side keep the scoring delay search inside the record
    k_min = int(np.floor(q[0])) - PULSE_SPAN - SCORE_SPARE
    k_max = int(np.ceil(q[-1])) + PULSE_SPAN + SCORE_SPARE
    count = k_max - k_min + 1
    k_index = np.arange(k_min, k_max + 1)

    # Modulation per symbol: a change at word m maps to symbol 64 m
    modulation_of = np.full(count, p["modulation"], dtype=np.int8)
    if p["mod_change_clock"] >= 0:
        modulation_of[k_index >= SYMS * p["mod_change_clock"]] = p["mod_after"]
    dt = TS / WAVE_OS
    t = (m - WAVE_PAD) * dt
    freq = sfft.fftfreq(total, dt)

    # The fiber link propagates a periodic pattern and applies the dispersion itself
    pilot_mask = None
    if p["link"]:
        sym, sig, link_info = fiber.received_field(p, q, k_index)
    else:
        shaped = None
        if p.get("shaping_from_clock") is not None:
            shaped = k_index >= SYMS * p["shaping_from_clock"]
        sym = transmit_symbols(rng, count, modulation_of, p.get("entropy"), shaped)
        if p.get("pilot_send"):
            pilot_mask = pilot.insert_pilots(sym, k_index, modulation_of, p["pilot_period"],
                                             p["pilot_segments"])

        # Pulse shaping on the transmitter grid, then onto the receiver grid
        h = rrc_taps()
        centre = PULSE_SPAN * TX_OS
        pos = (q - k_min) * TX_OS + centre
        sig = np.empty((2, total), dtype=complex)
        for pol in range(2):
            shaped = ssig.upfirdn(h, sym[pol], up=TX_OS)
            sig[pol] = lagrange6(shaped, pos)

        # Transmitter laser phase noise
        if p["tx_linewidth_hz"] > 0:
            steps = rng.standard_normal(total) * np.sqrt(2 * np.pi * p["tx_linewidth_hz"] * dt)
            sig = sig * np.exp(1j * np.cumsum(steps))[None, :]

        # Chromatic dispersion
        if p["disp_ps_nm"] != 0:
            hcd = cd_response(freq, p["disp_ps_nm"], +1.0)
            sig = sfft.ifft(sfft.fft(sig, axis=1) * hcd[None, :], axis=1)

    # Transmitted Y phase against X, which the phase-blind CMA and RDE stages keep
    if p["tx_y_phase_deg"] != 0:
        sig[1] = sig[1] * np.exp(1j * np.deg2rad(p["tx_y_phase_deg"]))

    # Polarization rotation
    jones = np.array(p["jones"], dtype=complex)
    sig = jones @ sig

    # Receiver local oscillator: offset, phase noise, forced phase step
    lo_phase = 2 * np.pi * p["freq_offset_hz"] * t + p["carrier_phase_rad"]
    if p["lo_linewidth_hz"] > 0:
        steps = rng.standard_normal(total) * np.sqrt(2 * np.pi * p["lo_linewidth_hz"] * dt)
        lo_phase = lo_phase + np.cumsum(steps)
    if p["phase_step_clock"] >= 0:
        lo_phase = lo_phase + np.where(t >= p["phase_step_clock"] * LANES * TS,
                                       np.deg2rad(p["phase_step_deg"]), 0.0)
    sig = sig * np.exp(1j * lo_phase)[None, :]

    # Additive noise at Es/N0, white over the front-end band
    core = slice(ext, ext + points)
    power = np.mean(np.abs(sig[:, core]) ** 2)   # per polarization
    band = np.abs(freq) < WAVE_BAND * FS
    if p["esn0_db"] is not None:
        esn0 = 10 ** (p["esn0_db"] / 10.0)
        inband = power * (2 * WAVE_BAND) * (FS / RS) / esn0
        noise = rng.standard_normal((2, total)) + 1j * rng.standard_normal((2, total))
        noise = noise * np.sqrt(inband / (2.0 * 2 * WAVE_BAND / WAVE_OS))
        sig = sig + noise
    sig = sfft.ifft(sfft.fft(sig, axis=1) * band[None, :], axis=1)

    # Front end: I/Q gain, quadrature error, I/Q time skew
    comps = np.empty((4, total))
    for pol in range(2):
        gain = 10 ** (p["iq_gain_db"][pol] / 20.0)
        phase = np.deg2rad(p["iq_phase_deg"][pol])
        ci = sig[pol].real * np.sqrt(gain)
        cq = (sig[pol].imag * np.cos(phase) + sig[pol].real * np.sin(phase)) / np.sqrt(gain)
        if p["iq_skew_ps"][pol] != 0:
            cq = fractional_delay_real(cq, p["iq_skew_ps"][pol] * 1e-12 / dt)
        comps[2 * pol] = ci
        comps[2 * pol + 1] = cq
    comps = comps[:, core]

    # ADC loading and offsets in code units
    rms = np.sqrt(np.mean(comps ** 2))
    scale = p["adc_loading_rms"] / rms
    dc = np.array(p["dc_offset_codes"], dtype=float)
    analog = comps * scale + dc[:, None]
    wave = np.clip(np.round(analog * WAVE_UNIT), -32768, 32767).astype(np.int16)

    return {
        "wave": wave.T.copy(),
        "tx": sym,
        "tx_k0": k_min,
        "tx_mod": modulation_of,
        "signal_power": power,
        "link": link_info if p["link"] else None,
        "pilot_mask": pilot_mask,
    }


# ----------------------------------------------------------------------------
# Pattern waveform
# ----------------------------------------------------------------------------
PATTERN_LEVEL = 64


def pattern_codes(clocks):
    # Codes [clocks, 4, 128] and marks, section on the pattern scenario
    marks = (np.arange(clocks) % 256).astype(np.int64)
    codes = np.zeros((clocks, 4, LANES), dtype=np.int64)
    for pol in range(2):
        for half in range(2):
            bit_i = (marks >> (4 * pol + 2 * half)) & 1
            bit_q = (marks >> (4 * pol + 2 * half + 1)) & 1
            sl = slice(64 * half, 64 * half + 64)
            codes[:, 2 * pol, sl] = np.where(bit_i == 0, PATTERN_LEVEL, -PATTERN_LEVEL)[:, None]
            codes[:, 2 * pol + 1, sl] = np.where(bit_q == 0, PATTERN_LEVEL, -PATTERN_LEVEL)[:, None]
    return codes, marks


def rotate_pattern(codes, steps):
    """Carrier steps of the pattern. Each step [word, x, y] turns X by x and Y by y test
    phases of the phase search (pi/64 each) from sample 64 of the word on, added to the
    earlier steps, and the codes are rounded half up."""
    clocks = codes.shape[0]
    phase = np.zeros((2, clocks * LANES))
    for word, x, y in sorted(steps):
        start = int(word) * LANES + LANES // 2
        phase[0, start:] += int(x)
        phase[1, start:] += int(y)
    out = codes.copy()
    flat = codes.reshape(clocks, 2, 2, LANES).transpose(1, 2, 0, 3).reshape(2, 2, clocks * LANES)
    for pol in range(2):
        value = (flat[pol, 0] + 1j * flat[pol, 1]) * np.exp(1j * np.pi / 64 * phase[pol])
        turned = np.stack([np.floor(value.real + 0.5), np.floor(value.imag + 0.5)]).astype(np.int64)
        out[:, 2 * pol:2 * pol + 2, :] = turned.reshape(2, clocks, LANES).transpose(1, 0, 2)
    return out


def pattern_wave(codes):
    # Zero-order hold, so every ADC sample at phase zero reads its code
    clocks = codes.shape[0]
    flat = codes.transpose(1, 0, 2).reshape(4, clocks * LANES) * WAVE_UNIT
    held = np.repeat(flat, WAVE_OS, axis=1)
    wave = np.zeros((4, WAVE_PAD + held.shape[1] + WAVE_TAIL), dtype=np.int64)
    wave[:, :WAVE_PAD] = flat[:, :1]
    wave[:, WAVE_PAD:WAVE_PAD + held.shape[1]] = held
    wave[:, WAVE_PAD + held.shape[1]:] = flat[:, -1:]
    return wave.T.astype(np.int16)


# ----------------------------------------------------------------------------
# ADC model
# ----------------------------------------------------------------------------
class AdcModel:
    """The testbench's ADC model, sample for sample."""

    def __init__(self, wave, phi_init_q30, skew):
        self.wave = wave.astype(np.float64)
        self.phi_q30 = int(phi_init_q30)
        self.phi_init_q30 = int(phi_init_q30)
        self.skew = [int(s) for s in skew]
        self.word = 0
        self.history = None

    def sample_component(self, comp, n, phi_q30):
        p = WAVE_PAD + WAVE_OS * (n + phi_q30 * 2.0 ** -30)
        i = np.floor(p).astype(np.int64)
        f = p - i
        if np.any(i - 1 < 0) or np.any(i + 2 >= self.wave.shape[0]):
            raise ValueError("ADC model ran off the waveform")
        a, b, d, e = cubic_weights(f)
        w = self.wave[:, comp]
        v = a * w[i - 1] + b * w[i] + d * w[i + 1] + e * w[i + 2]
        return np.clip(np.floor(v / WAVE_UNIT + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)

    def sample_word(self, phi_q30):
        n = self.word * LANES + np.arange(LANES)
        return np.stack([self.sample_component(c, n, phi_q30) for c in range(4)])

    def next_word(self, synth_word):
        """Port word for this clock, then advance the phase with the word in force."""
        if self.history is None:
            n = -LANES + np.arange(LANES)
            self.history = np.stack([self.sample_component(c, n, self.phi_init_q30) for c in range(4)])
        current = self.sample_word(self.phi_q30)
        both = np.concatenate([self.history, current], axis=1)
        out = np.empty((4, LANES), dtype=np.int64)
        for lane in range(4):
            out[lane] = both[lane, LANES - self.skew[lane]:2 * LANES - self.skew[lane]]
        self.history = current
        self.phi_q30 -= 128 * (int(synth_word) - SYNTH_MID)
        self.word += 1
        return out


def adc_words_fixed(wave, phi_init_q30, skew, clocks):
    # All words with the synthesizer word at mid-scale, vectorized
    n = np.arange(-LANES, clocks * LANES)
    p = WAVE_PAD + WAVE_OS * (n + phi_init_q30 * 2.0 ** -30)
    i = np.floor(p).astype(np.int64)
    f = p - i
    if i[0] - 1 < 0 or i[-1] + 2 >= wave.shape[0]:
        raise ValueError("ADC model ran off the waveform")
    a, b, d, e = cubic_weights(f)
    out = np.empty((clocks, 4, LANES), dtype=np.int64)
    for comp in range(4):
        w = wave[:, comp].astype(np.float64)
        v = a * w[i - 1] + b * w[i] + d * w[i + 1] + e * w[i + 2]
        code = np.clip(np.floor(v / WAVE_UNIT + 0.5), ADC_MIN, ADC_MAX).astype(np.int64)
        start = LANES - skew[comp]
        out[:, comp, :] = code[start:start + clocks * LANES].reshape(clocks, LANES)
    return out

# ============================================================================
# fiber.py
# Fiber link by split-step propagation of the Manakov equation
# ============================================================================

import time

import numpy as np
import scipy.fft as sfft

import channel as ch

# ----------------------------------------------------------------------------
# Link constants
# ----------------------------------------------------------------------------
PLANCK = 6.62607015e-34
MANAKOV = 8.0 / 9.0
FFT_WORKERS = 2
RESAMPLE_OS = 8                  # points per symbol of the resampling grid
RESAMPLE_BAND = 0.45             # band kept before resampling, fraction of FS
STEP_SHIFT_LIMIT_DB = 0.05       # SNR change allowed when the steps are halved

# Standard single-mode fiber and amplifiers, unless the definition says otherwise
LINK_DEFAULTS = {
    "spans":          1,
    "span_km":        80.0,
    "alpha_db_km":    0.2,
    "d_ps_nm_km":     17.0,
    "gamma_w_km":     1.3,
    "nf_db":          5.0,
    "launch_dbm":     0.0,
    "steps_per_span": 32,
    "pattern_log2":   16,
    "os":             4,
}


def resolve_link(definition):
    link = dict(LINK_DEFAULTS)
    for key, value in definition.items():
        if key not in link:
            raise ValueError("unknown link setting " + key)
        link[key] = value
    link["spans"] = int(link["spans"])
    link["steps_per_span"] = int(link["steps_per_span"])
    link["pattern_log2"] = int(link["pattern_log2"])
    link["os"] = int(link["os"])
    if link["os"] < 4 or link["os"] % 2:
        raise ValueError("the link needs an even number of points per symbol, four or more")
    if link["spans"] < 1 or link["steps_per_span"] < 1:
        raise ValueError("the link needs one span and one step or more")
    link["disp_ps_nm"] = link["spans"] * link["span_km"] * link["d_ps_nm_km"]
    return link


def link_rng(seed):
    # Own stream, so the receiver-side draws do not depend on the link
    return np.random.default_rng([int(seed), 0x11A4])


# ----------------------------------------------------------------------------
# Periodic launch field
# ----------------------------------------------------------------------------
def rrc_spectrum(freq_hz):
    # Root-raised-cosine amplitude, 1 in the flat band
    f = np.abs(freq_hz) / ch.RS
    lo = (1.0 - ch.ROLLOFF) / 2.0
    hi = (1.0 + ch.ROLLOFF) / 2.0
    edge = np.cos(np.pi / (2.0 * ch.ROLLOFF) * (f - lo))
    return np.where(f <= lo, 1.0, np.where(f < hi, edge, 0.0))


def launch_field(symbols, os):
    """Periodic pulse-shaped field at os points per symbol, unit power per
    polarization for unit-power symbols, symbol k centred on point os * k."""
    n = symbols.shape[1] * os
    up = np.zeros((2, n), dtype=complex)
    up[:, ::os] = symbols
    freq = sfft.fftfreq(n, 1.0 / (os * ch.RS))
    shape = os * rrc_spectrum(freq)
    return sfft.ifft(sfft.fft(up, axis=1, workers=FFT_WORKERS) * shape[None, :], axis=1,
                     workers=FFT_WORKERS)


# ----------------------------------------------------------------------------
# Split-step propagation
# ----------------------------------------------------------------------------
def step_edges(link, steps):
    """Step boundaries in km with equal effective length per step, so every step
    adds the same nonlinear phase."""
    alpha = link["alpha_db_km"] * np.log(10.0) / 10.0
    span = link["span_km"]
    frac = np.arange(steps + 1) / steps
    return -np.log(1.0 - frac * (1.0 - np.exp(-alpha * span))) / alpha


def ase_density(link):
    # ASE per polarization per hertz at one amplifier output: n_sp * h * nu * (G - 1)
    gain = 10 ** (link["alpha_db_km"] * link["span_km"] / 10.0)
    nf = 10 ** (link["nf_db"] / 10.0)
    return (nf * gain - 1.0) / 2.0 * PLANCK * ch.LIGHT / ch.LAMBDA


def propagate(field, link, rng, step_factor=1, noise=True):
    """Propagate a periodic field [2, n] in sqrt(W) over the spans, each followed
    by an amplifier that restores the span loss and adds its ASE.

    The linear step uses the channel's dispersion response, and the nonlinear step
    the matching Kerr phase, -8/9 * gamma * (|x|^2 + |y|^2) per unit length. Steps
    are symmetric (half linear, nonlinear, half linear) with the half steps between
    nonlinear steps merged."""
    os = link["os"]
    n = field.shape[1]
    fs = os * ch.RS
    freq = sfft.fftfreq(n, 1.0 / fs)
    alpha = link["alpha_db_km"] * np.log(10.0) / 10.0
    gamma = link["gamma_w_km"]
    edges = step_edges(link, link["steps_per_span"] * step_factor)
    length = np.diff(edges)
    beta = ch.cd_phase_constant() * link["d_ps_nm_km"] * 1e-3 * freq ** 2
    sigma = np.sqrt(ase_density(link) * fs / 2.0)
    gain = np.exp(alpha * link["span_km"] / 2.0)

    def linear(a, km):
        spec = sfft.fft(a, axis=1, workers=FFT_WORKERS)
        spec *= np.exp(1j * beta * km - alpha / 2.0 * km)[None, :]
        return sfft.ifft(spec, axis=1, workers=FFT_WORKERS)

    a = field.copy()
    for _ in range(link["spans"]):
        pending = 0.0
        for h in length:
            a = linear(a, pending + h / 2.0)
            # Power at mid-step times the step's own effective length
            leff = 2.0 * np.sinh(alpha * h / 2.0) / alpha
            power = np.abs(a[0]) ** 2 + np.abs(a[1]) ** 2
            a *= np.exp(-1j * MANAKOV * gamma * leff * power)[None, :]
            pending = h / 2.0
        a = linear(a, pending) * gain
        if noise:
            a += sigma * (rng.standard_normal((2, n)) + 1j * rng.standard_normal((2, n)))
    return a


def compensate(field, link):
    # Ideal linear compensation of the link's dispersion
    n = field.shape[1]
    freq = sfft.fftfreq(n, 1.0 / (link["os"] * ch.RS))
    h = ch.cd_response(freq, link["disp_ps_nm"], -1.0)
    return sfft.ifft(sfft.fft(field, axis=1, workers=FFT_WORKERS) * h[None, :], axis=1,
                     workers=FFT_WORKERS)


# ----------------------------------------------------------------------------
# Link run and received field on the receiver grid
# ----------------------------------------------------------------------------
def pattern_symbols(rng, link, modulation):
    count = 1 << link["pattern_log2"]
    pts = ch.constellation(modulation)
    return pts[rng.integers(0, pts.size, (2, count))]


def run_link(link, seed, modulation, step_factor=1, noise=True):
    """Pattern symbols [2, P] and the received periodic field [2, P * os] in
    sqrt(W), before any receiver-side impairment."""
    start = time.time()
    rng = link_rng(seed)
    sym = pattern_symbols(rng, link, modulation)
    power = 1e-3 * 10 ** (link["launch_dbm"] / 10.0)
    field = launch_field(sym, link["os"]) * np.sqrt(power / 2.0)
    out = propagate(field, link, rng, step_factor, noise)
    return {"symbols": sym, "field": out, "launch_w": power, "seconds": time.time() - start}


def ase_snr_db(link):
    # Es/N0 per polarization from the ASE of every amplifier, the linear limit of the link
    power = 1e-3 * 10 ** (link["launch_dbm"] / 10.0)
    return 10 * np.log10(power / 2.0 / (link["spans"] * ase_density(link) * ch.RS))


def on_grid(field, os, position):
    """Band-limited value of a periodic field at fractional symbol positions.

    The field is low-passed to RESAMPLE_BAND * FS, brought to RESAMPLE_OS points per
    symbol exactly by zero padding, then interpolated with six-point Lagrange."""
    n = field.shape[1]
    period = n // os
    freq = sfft.fftfreq(n, 1.0 / (os * ch.RS))
    spec = sfft.fft(field, axis=1, workers=FFT_WORKERS)
    spec[:, np.abs(freq) >= RESAMPLE_BAND * ch.FS] = 0
    m = period * RESAMPLE_OS
    wide = np.zeros((2, m), dtype=complex)
    half = n // 2
    wide[:, :half] = spec[:, :half]
    wide[:, m - half:] = spec[:, half:]
    fine = sfft.ifft(wide, axis=1, workers=FFT_WORKERS) * (m / n)
    pos = np.mod(position * RESAMPLE_OS, m)
    base = np.floor(pos).astype(np.int64)
    f = pos - base
    out = np.zeros((2, position.size), dtype=complex)
    nodes = np.arange(-2, 4)
    for j in nodes:
        c = np.ones_like(f)
        for k in nodes:
            if k != j:
                c = c * (f - k) / (j - k)
        out += c[None, :] * fine[:, np.mod(base + j, m)]
    return out


def received_field(p, q, k_index):
    """Transmitted symbols k_index and the received field at transmitter symbol times q,
    scaled to unit power per polarization at launch."""
    link = p["link"]
    run = run_link(link, p["seed"], p["modulation"])
    period = run["symbols"].shape[1]
    sym = run["symbols"][:, np.mod(k_index, period)]
    sig = on_grid(run["field"], link["os"], q) / np.sqrt(run["launch_w"] / 2.0)
    x2 = ideal_samples(run["field"], link)
    info = {
        "seconds": run["seconds"],
        "ase_snr_db": ase_snr_db(link),
        "ideal_cdc_db": ideal_snr_db(x2, run["symbols"]),
    }
    return sym, sig, info


# ----------------------------------------------------------------------------
# Ideal receiver of the periodic field
# ----------------------------------------------------------------------------
def ideal_samples(field, link):
    """Compensated field at two samples per symbol, band-limited like the
    receiver's front end."""
    os = link["os"]
    comp = compensate(field, link)
    freq = sfft.fftfreq(comp.shape[1], 1.0 / (os * ch.RS))
    spec = sfft.fft(comp, axis=1, workers=FFT_WORKERS)
    spec[:, np.abs(freq) >= ch.WAVE_BAND * ch.FS] = 0
    return sfft.ifft(spec, axis=1, workers=FFT_WORKERS)[:, ::os // 2]


def nonlinear_step(x2, taps, xi_norm):
    """The unit's formula on two-sample-per-symbol samples: q is the filtered
    intensity over its mean, the phase xi_norm * (q - mean q) in turns."""
    p = np.abs(x2[0]) ** 2 + np.abs(x2[1]) ** 2
    p = p / np.mean(p)
    q = taps[0] * p
    for k in range(1, taps.size):
        q += taps[k] * (np.roll(p, k) + np.roll(p, -k))
    phi = xi_norm * (q - np.mean(q))
    return x2 * np.exp(2j * np.pi * phi)[None, :]


def ideal_snr_db(x2, symbols):
    """Matched filter, symbol sampling and one complex gain per polarization; SNR of
    both polarizations pooled."""
    n = x2.shape[1]
    freq = sfft.fftfreq(n, 1.0 / (2 * ch.RS))
    z = sfft.ifft(sfft.fft(x2, axis=1) * rrc_spectrum(freq)[None, :], axis=1)[:, ::2]
    sig = 0.0
    err = 0.0
    for pol in range(2):
        t = symbols[pol]
        a = np.sum(np.conj(t) * z[pol]) / np.sum(np.abs(t) ** 2)
        sig += np.abs(a) ** 2 * np.sum(np.abs(t) ** 2)
        err += np.sum(np.abs(z[pol] - a * t) ** 2)
    return 10 * np.log10(sig / err)


def gaussian_taps(width):
    # Nine taps h[0..8] of a Gaussian of the given width in samples, summing to one over -8..8
    k = np.arange(9, dtype=float)
    if width <= 0:
        h = (k == 0).astype(float)
    else:
        h = np.exp(-0.5 * (k / width) ** 2)
    return h / (h[0] + 2 * np.sum(h[1:]))


def step_check(link, seed, modulation, taps, xi_norm):
    """Ideal SNR with the definition's steps and with half steps, compensation alone
    and with the nonlinear step, and the field error between the two."""
    coarse = run_link(link, seed, modulation, 1)
    fine = run_link(link, seed, modulation, 2)
    out = {"seconds_coarse": coarse["seconds"], "seconds_fine": fine["seconds"]}
    diff = coarse["field"] - fine["field"]
    out["field_error_db"] = 10 * np.log10(np.sum(np.abs(diff) ** 2) / np.sum(np.abs(fine["field"]) ** 2))
    for name, run in (("coarse", coarse), ("fine", fine)):
        x2 = ideal_samples(run["field"], link)
        out["cdc_" + name] = ideal_snr_db(x2, run["symbols"])
        out["dbp_" + name] = ideal_snr_db(nonlinear_step(x2, taps, xi_norm), run["symbols"])
    out["cdc_shift_db"] = abs(out["cdc_coarse"] - out["cdc_fine"])
    out["dbp_shift_db"] = abs(out["dbp_coarse"] - out["dbp_fine"])
    return out


def regressed_taps(x2, symbols):
    """Filter taps h[0..8] and xi that best predict each symbol's phase error from the
    intensity around it, by least squares; h sums to one over -8..8."""
    n = x2.shape[1]
    freq = sfft.fftfreq(n, 1.0 / (2 * ch.RS))
    z = sfft.ifft(sfft.fft(x2, axis=1) * rrc_spectrum(freq)[None, :], axis=1)[:, ::2]
    p = np.abs(x2[0]) ** 2 + np.abs(x2[1]) ** 2
    p = p / np.mean(p)
    centre = np.arange(0, n, 2)
    rows = []
    targets = []
    weights = []
    for pol in range(2):
        t = symbols[pol]
        a = np.sum(np.conj(t) * z[pol]) / np.sum(np.abs(t) ** 2)
        ratio = z[pol] / (a * t)
        targets.append(np.angle(ratio) / (2 * np.pi))
        weights.append(np.abs(t) ** 2)
    feats = np.empty((centre.size, 10))
    feats[:, 0] = p[centre]
    for k in range(1, 9):
        feats[:, k] = np.roll(p, -k)[centre] + np.roll(p, k)[centre]
    feats[:, 9] = 1.0
    a_mat = np.concatenate([feats, feats])
    b_vec = np.concatenate(targets)
    w = np.sqrt(np.concatenate(weights))
    coef = np.linalg.lstsq(a_mat * w[:, None], b_vec * w, rcond=None)[0]
    # The step turns by xi times the filtered intensity, against the predicted error
    c = -coef[:9]
    xi = c[0] + 2 * np.sum(c[1:])
    return c / xi, float(xi)

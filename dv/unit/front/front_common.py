# ============================================================================
# front_common.py
# Signals, packing and file helpers for the front-end tests
# ============================================================================
"""Shared pieces of the ADC interface, timing detector and Farrow tests."""

import numpy as np

LANES = 128
FFT_LANES = 256
SAMPLE_W = 16
MU_W = 12
MU_FRAC = 11
MU_LIMIT = 1 << (MU_FRAC - 1)
PHASE_W = 16
SYNTH_MID = 0x8000

# side_t field widths, most significant first
SIDE_FIELDS = (("valid", 1), ("first", 1), ("fft_shift", 10), ("ifft_shift", 10),
               ("modulation", 1), ("mu", 12), ("grad_pos", 4))
SIDE_W = sum(w for _, w in SIDE_FIELDS)


def pack_side(fields):
    """Pack a dict of side_t fields into an integer."""
    value = 0
    for name, width in SIDE_FIELDS:
        value = (value << width) | (int(fields.get(name, 0)) & ((1 << width) - 1))
    return value


def unpack_side(value):
    """Split a side_t integer into its fields (mu signed)."""
    fields = {}
    shift = SIDE_W
    for name, width in SIDE_FIELDS:
        shift -= width
        fields[name] = (value >> shift) & ((1 << width) - 1)
    if fields["mu"] >= 1 << (MU_W - 1):
        fields["mu"] -= 1 << MU_W
    return fields


def random_side(rng, valid, first, mu):
    """A side_t with random pass-through fields."""
    # The gradient place reuses bits of a shift field, so the draws of the
    # other fields stay those of the stimulus before the field existed
    fields = {"valid": valid, "first": first,
              "fft_shift": rng.integers(0, 1024), "ifft_shift": rng.integers(0, 1024),
              "modulation": rng.integers(0, 2), "mu": mu}
    fields["grad_pos"] = int(fields["ifft_shift"]) >> 6
    return pack_side(fields)


def pack_cpx_word(re, im):
    """cpx_t [n-1:0] as hex, element n-1 first, re above im."""
    n = len(re)
    words = [((int(re[j]) & 0xFFFF) << 16) | (int(im[j]) & 0xFFFF) for j in range(n)]
    return "".join("%08x" % w for w in reversed(words))


UNKNOWN = -99999


def unpack_cpx_word(text, n):
    """Inverse of pack_cpx_word, returns signed re and im arrays.

    A component with an unknown digit (x or z from a four-state simulator)
    reads as UNKNOWN, which matches no expected sample."""
    text = text.rjust(8 * n, "0")
    re = np.zeros(n, dtype=np.int64)
    im = np.zeros(n, dtype=np.int64)
    for j in range(n):
        chunk = text[8 * (n - 1 - j):8 * (n - j)]
        for half, target in ((chunk[:4], re), (chunk[4:], im)):
            try:
                value = int(half, 16)
                target[j] = value - 0x10000 if value >= 0x8000 else value
            except ValueError:
                target[j] = UNKNOWN
    return re, im


def pack_codes(codes):
    """logic [n-1:0][7:0] as hex, element n-1 first."""
    return "".join("%02x" % (int(c) & 0xFF) for c in reversed(codes))


def rrc_response(freq, beta):
    """Root-raised-cosine amplitude at 2 samples per symbol, freq in cycles per sample."""
    af = np.abs(freq) / 0.5
    resp = np.zeros_like(af)
    resp[af <= (1 - beta) / 2] = 1.0
    edge = (af > (1 - beta) / 2) & (af <= (1 + beta) / 2)
    resp[edge] = np.sqrt(0.5 * (1 + np.cos(np.pi / beta * (af[edge] - (1 - beta) / 2))))
    return resp


def qam_symbols(rng, count, order):
    """Unit-power QPSK (order 4) or 16QAM symbols."""
    if order == 4:
        levels = np.array([-1.0, 1.0])
    else:
        levels = np.array([-3.0, -1.0, 1.0, 3.0])
    sym = rng.choice(levels, count) + 1j * rng.choice(levels, count)
    return sym / np.sqrt(np.mean(np.abs(levels) ** 2) * 2)


def shaped_signal(rng, samples, beta=0.1, order=4):
    """Periodic band-limited signal at 2 samples per symbol, unit power.

    Returns the time samples and the spectrum, so that an exact fractional
    delay can be applied in the frequency domain."""
    up = np.zeros(samples, dtype=complex)
    up[::2] = qam_symbols(rng, samples // 2, order)
    freq = np.fft.fftfreq(samples)
    spec = np.fft.fft(up) * rrc_response(freq, beta)
    sig = np.fft.ifft(spec)
    scale = 1.0 / np.sqrt(np.mean(np.abs(sig) ** 2))
    return sig * scale, spec * scale, freq


def delayed(spec, freq, tau):
    """Signal sampled tau samples late: x(n) = s(n + tau)."""
    return np.fft.ifft(spec * np.exp(2j * np.pi * freq * tau))


def perm_bin(position, log2_points):
    """Bit reversal of a position over log2_points bits."""
    result = 0
    for b in range(log2_points):
        result |= ((position >> b) & 1) << (log2_points - 1 - b)
    return result


def sat(values, width):
    """Saturate integers to a signed width."""
    top = (1 << (width - 1)) - 1
    return np.clip(values, -top - 1, top)


def sqnr_db(reference, actual):
    """Signal to error power ratio in dB."""
    err = np.mean(np.abs(actual - reference) ** 2)
    return 10 * np.log10(np.mean(np.abs(reference) ** 2) / max(err, 1e-30))

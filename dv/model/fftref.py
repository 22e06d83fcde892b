# ============================================================================
# fftref.py
# Exact transforms in the datapath's digit order
# ============================================================================

import numpy as np


def perm_bin(position, log2_points):
    # Bit reversal of the position over log2_points bits
    position = np.asarray(position, dtype=np.int64)
    out = np.zeros_like(position)
    for b in range(log2_points):
        out |= ((position >> b) & 1) << (log2_points - 1 - b)
    return out


def log2_exact(points):
    log2n = int(points).bit_length() - 1
    if (1 << log2n) != points:
        raise ValueError("transform size must be a power of two")
    return log2n


def shift_count(shift_mask):
    return bin(int(shift_mask)).count("1")


def forward(block, shift_mask):
    """Natural-order input, digit-order output, scaled by 2^-popcount(shift)."""
    block = np.asarray(block, dtype=complex)
    n = block.shape[-1]
    spec = np.fft.fft(block, axis=-1) * 2.0 ** -shift_count(shift_mask)
    return spec[..., perm_bin(np.arange(n), log2_exact(n))]


def inverse(digits, shift_mask):
    """Digit-order input, natural-order output, unnormalized inverse DFT."""
    digits = np.asarray(digits, dtype=complex)
    n = digits.shape[-1]
    spec = np.empty_like(digits)
    spec[..., perm_bin(np.arange(n), log2_exact(n))] = digits
    return np.fft.ifft(spec, axis=-1) * n * 2.0 ** -shift_count(shift_mask)


def sqnr_db(reference, measured):
    err = np.sum(np.abs(measured - reference) ** 2)
    sig = np.sum(np.abs(reference) ** 2)
    if err == 0:
        return np.inf
    return 10 * np.log10(sig / err)

# ============================================================================
# fft_model.py
# FFT reference, stage model and error bound
# ============================================================================

import numpy as np

SAMPLE_MAX = 32767
SAMPLE_MIN = -32768
TWIDDLE_FRAC = 14
ROUND_ERROR = 0.5 * np.sqrt(2.0)  # one rounding of both components
TWIDDLE_ERROR = 0.5 * np.sqrt(2.0) * 2.0 ** -TWIDDLE_FRAC

FORWARD_SCHEDULE = {256: 0x055, 1024: 0x155}
INVERSE_SCHEDULE = {256: 0x0AA, 1024: 0x2AA}


def log2(value):
    return int(value).bit_length() - 1


def digit_order(points):
    """Bin held at each position of the forward output (bit reversal)."""
    bits = log2(points)
    positions = np.arange(points)
    bins = np.zeros(points, dtype=np.int64)
    for index in range(bits):
        bins |= ((positions >> index) & 1) << (bits - 1 - index)
    return bins


# ----------------------------------------------------------------------------
# Reference (NumPy)
# ----------------------------------------------------------------------------
def schedule_gain(schedules):
    shifts = np.array([bin(int(value)).count("1") for value in schedules])
    return 2.0 ** -shifts


def forward_reference(blocks, schedules):
    """Natural-order blocks in, scaled spectra in position (digit) order out."""
    points = blocks.shape[1]
    spectra = np.fft.fft(blocks, axis=1) * schedule_gain(schedules)[:, None]
    return spectra[:, digit_order(points)]


def inverse_reference(positions, schedules):
    """Digit-order spectra in, unnormalized inverse DFT in natural order out."""
    points = positions.shape[1]
    spectra = np.zeros_like(positions, dtype=complex)
    spectra[:, digit_order(points)] = positions
    return np.fft.ifft(spectra, axis=1) * points * schedule_gain(schedules)[:, None]


# ----------------------------------------------------------------------------
# Stage model
# ----------------------------------------------------------------------------
# The transform as the specification describes it: radix-2 stages in data
# order, with the -j (forward) or +j (inverse) factor inside every other stage
# and a twiddle multiply between radix-2^2 pairs. It runs in floating point
# and gives each stage's exact values, which decide whether a block must, may
# or cannot saturate, and a rigorous bound on the fixed-point error.
def stage_span(points, stage, inverse):
    return (1 << stage) if inverse else points >> (stage + 1)


def stage_rotates(stage, inverse):
    return stage % 2 == 1 if inverse else stage % 2 == 0


def twiddles(points, pair, inverse):
    group_bits = log2(points) - 2 * pair
    positions = np.arange(points)
    bit_a = (positions >> (group_bits - 1)) & 1
    bit_b = (positions >> (group_bits - 2)) & 1
    rest = positions & ((1 << (group_bits - 2)) - 1)
    exponent = (bit_a + 2 * bit_b) * rest
    sign = 1.0 if inverse else -1.0
    return np.exp(sign * 2j * np.pi * exponent / (1 << group_bits))


def operations(points, inverse):
    bits = log2(points)
    ops = []
    for stage in range(bits):
        ops.append(("bfly", stage))
        if stage % 2 == 1 and stage <= bits - 3:
            pair = (bits - 3 - stage) // 2 if inverse else stage // 2
            ops.append(("twiddle", pair))
    return ops


def run_model(blocks, schedules, inverse, error_in=None):
    """Returns (output, must_saturate, may_saturate, error_bound) per block."""
    data = np.array(blocks, dtype=complex)
    count, points = data.shape
    error = np.zeros(count) if error_in is None else np.array(error_in, dtype=float)
    must = np.zeros(count, dtype=bool)
    may = np.zeros(count, dtype=bool)
    schedules = np.asarray(schedules, dtype=np.int64)
    positions = np.arange(points)

    for kind, index in operations(points, inverse):
        if kind == "bfly":
            span = stage_span(points, index, inverse)
            first = positions[(positions & span) == 0]
            second = first + span
            upper = data[:, first]
            lower = data[:, second]
            rotate = np.zeros(first.shape, dtype=bool)
            if stage_rotates(index, inverse):
                rotate = ((first >> (log2(span) - 1)) & 1) == 1
            if inverse:
                lower = np.where(rotate, 1j * lower, lower)
                total = upper + lower
                difference = upper - lower
            else:
                total = upper + lower
                difference = np.where(rotate, -1j * (upper - lower), upper - lower)
            shift = (schedules >> index) & 1
            scale = 2.0 ** -shift
            data[:, first] = total * scale[:, None]
            data[:, second] = difference * scale[:, None]
            error = 2.0 * error * scale + shift * ROUND_ERROR
        else:
            largest = np.max(np.abs(data), axis=1)
            data = data * twiddles(points, index, inverse)[None, :]
            error = error * (1.0 + TWIDDLE_ERROR) + largest * TWIDDLE_ERROR + ROUND_ERROR

        high = np.maximum(np.max(data.real, axis=1), np.max(data.imag, axis=1))
        low = np.minimum(np.min(data.real, axis=1), np.min(data.imag, axis=1))
        must |= (high - error > SAMPLE_MAX) | (low + error < SAMPLE_MIN)
        may |= (high + error > SAMPLE_MAX) | (low - error < SAMPLE_MIN)

    return data, must, may, error


# ----------------------------------------------------------------------------
# Bit-exact model
# ----------------------------------------------------------------------------
# The same stages in integer arithmetic, with the rounding, saturation and
# twiddle table that the specification states.
TABLE_POINTS = 1024
_TABLE = np.exp(-2j * np.pi * np.arange(TABLE_POINTS) / TABLE_POINTS) * (1 << TWIDDLE_FRAC)
TABLE_RE = np.round(_TABLE.real).astype(np.int64)
TABLE_IM = np.round(_TABLE.imag).astype(np.int64)


def _saturate(value):
    clipped = np.clip(value, SAMPLE_MIN, SAMPLE_MAX)
    return clipped, np.any(clipped != value, axis=1)


def _shift_round(value, shift):
    """Right shift by one where shift is set, round half to even."""
    halved = value >> 1
    rounded = halved + ((value & 1) & (halved & 1))
    return np.where(shift[:, None] == 1, rounded, value)


def _twiddle_round(value):
    shifted = value >> TWIDDLE_FRAC
    fraction = value & ((1 << TWIDDLE_FRAC) - 1)
    half = 1 << (TWIDDLE_FRAC - 1)
    up = (fraction > half) | ((fraction == half) & ((shifted & 1) == 1))
    return shifted + up


def twiddle_integers(points, pair, inverse):
    group_bits = log2(points) - 2 * pair
    positions = np.arange(points)
    bit_a = (positions >> (group_bits - 1)) & 1
    bit_b = (positions >> (group_bits - 2)) & 1
    rest = positions & ((1 << (group_bits - 2)) - 1)
    index = ((bit_a + 2 * bit_b) * rest * (1 << (2 * pair)) * (TABLE_POINTS // points)) \
        % TABLE_POINTS
    imag = -TABLE_IM[index] if inverse else TABLE_IM[index]
    return TABLE_RE[index], imag


def run_fixed(blocks, schedules, inverse):
    """Returns (output, saturated) per block for integer complex input."""
    real = np.real(blocks).astype(np.int64)
    imag = np.imag(blocks).astype(np.int64)
    count, points = real.shape
    saturated = np.zeros(count, dtype=bool)
    schedules = np.asarray(schedules, dtype=np.int64)
    positions = np.arange(points)

    for kind, index in operations(points, inverse):
        if kind == "bfly":
            span = stage_span(points, index, inverse)
            first = positions[(positions & span) == 0]
            second = first + span
            u_re, u_im = real[:, first], imag[:, first]
            v_re, v_im = real[:, second], imag[:, second]
            rotate = np.zeros(first.shape, dtype=bool)
            if stage_rotates(index, inverse):
                rotate = ((first >> (log2(span) - 1)) & 1) == 1
            if inverse:
                v_re, v_im = np.where(rotate, -v_im, v_re), np.where(rotate, v_re, v_im)
                sum_re, sum_im = u_re + v_re, u_im + v_im
                diff_re, diff_im = u_re - v_re, u_im - v_im
            else:
                sum_re, sum_im = u_re + v_re, u_im + v_im
                diff_re = np.where(rotate, u_im - v_im, u_re - v_re)
                diff_im = np.where(rotate, v_re - u_re, u_im - v_im)
            shift = (schedules >> index) & 1
            outputs = []
            for value in (sum_re, sum_im, diff_re, diff_im):
                clipped, flag = _saturate(_shift_round(value, shift))
                saturated |= flag
                outputs.append(clipped)
            real[:, first], imag[:, first] = outputs[0], outputs[1]
            real[:, second], imag[:, second] = outputs[2], outputs[3]
        else:
            w_re, w_im = twiddle_integers(points, index, inverse)
            product_re = real * w_re - imag * w_im
            product_im = real * w_im + imag * w_re
            real, flag_re = _saturate(_twiddle_round(product_re))
            imag, flag_im = _saturate(_twiddle_round(product_im))
            saturated |= flag_re | flag_im

    return real + 1j * imag, saturated

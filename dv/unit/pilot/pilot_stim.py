# ============================================================================
# pilot_stim.py
# Pilot transmitter and channel for the pilot unit tests
# ============================================================================

import math

import numpy as np

import pilot_ref as ref

SYMBOLS = ref.SYMBOLS
UNIT_LEVEL = 4096.0
GRID = np.array([-3.0, -1.0, 1.0, 3.0]) / math.sqrt(10.0)
QPSK_LEVEL = 1.0 / math.sqrt(2.0)
CORNER_LEVEL = 3.0 / math.sqrt(10.0)
NU_3P2 = 0.2207


def reset_sequences():
    return (ref.sequence_from_registers(ref.SEQ_X_RESET),
            ref.sequence_from_registers(ref.SEQ_Y_RESET))


def data_symbols(rng, count, modulation, nu=NU_3P2):
    """Data on the grid of unit mean power of uniform 16QAM, or QPSK."""
    if modulation == "qpsk":
        re = rng.choice([-1.0, 1.0], count) * QPSK_LEVEL
        im = rng.choice([-1.0, 1.0], count) * QPSK_LEVEL
        return re + 1j * im
    points = np.array([a + 1j * b for a in GRID for b in GRID])
    nu = 0.0 if modulation == "16qam" else nu
    weights = np.exp(-nu * 10.0 * np.abs(points) ** 2)
    weights /= weights.sum()
    return rng.choice(points, count, p=weights)


class PilotTrack:
    """Where one polarization carries its pilots from a given word on."""

    def __init__(self, spacing, position, sequence, shift, start_word=0):
        self.spacing = spacing
        self.position = position
        self.points = ref.sequence_points(sequence)
        self.shift = shift
        self.start_word = start_word


def transmit(rng, words, tracks, modulation="ps16", nu=NU_3P2):
    """Transmitted symbols of one polarization, its pilot flags and sequence indices.

    tracks lists PilotTrack items in order of start_word. Symbols before the
    first track's start carry data only. An empty list gives a stream
    without pilots."""
    count = words * SYMBOLS
    tx = data_symbols(rng, count, modulation, nu)
    pilot = np.zeros(count, bool)
    seq_index = np.full(count, -1, np.int64)
    level = QPSK_LEVEL if modulation == "qpsk" else CORNER_LEVEL
    for k, track in enumerate(tracks):
        stop = tracks[k + 1].start_word if k + 1 < len(tracks) else words
        stop = min(stop, words)
        for n in range(min(track.start_word, words) * SYMBOLS, stop * SYMBOLS):
            if (n % SYMBOLS) % track.spacing != track.position:
                continue
            slot = ((n - track.position) // track.spacing) % ref.SEQ_LENGTH
            index = (slot + track.shift) % ref.SEQ_LENGTH
            sr, si = track.points[index]
            tx[n] = (sr + 1j * si) * level
            pilot[n] = True
            seq_index[n] = index
    return tx, pilot, seq_index


def channel(rng, tx, phase=0.0, offset=0.0, noise=0.0, gain=1.0):
    """Received symbols at the unit's scale.

    phase is in turns, offset in turns per symbol and noise the rms of each
    component relative to the unit level."""
    n = np.arange(len(tx))
    rotation = np.exp(2j * math.pi * (phase + offset * n))
    rx = tx * gain * rotation * UNIT_LEVEL
    if noise:
        rx = rx + (rng.normal(0.0, noise, len(tx)) + 1j * rng.normal(0.0, noise, len(tx))) \
            * UNIT_LEVEL
    return rx


def quantize(rx):
    re = np.clip(np.floor(rx.real + 0.5), ref.SAMPLE_MIN, ref.SAMPLE_MAX).astype(np.int64)
    im = np.clip(np.floor(rx.imag + 0.5), ref.SAMPLE_MIN, ref.SAMPLE_MAX).astype(np.int64)
    return re, im


def make_words(rx_x, rx_y, cfgs, valid=None, phase=None):
    """Input words from received streams. cfgs is one setting or one per word."""
    x_re, x_im = quantize(rx_x)
    y_re, y_im = quantize(rx_y)
    count = len(x_re) // SYMBOLS
    if isinstance(cfgs, ref.PilotCfg):
        cfgs = [cfgs] * count
    words = []
    for w in range(count):
        span = slice(w * SYMBOLS, (w + 1) * SYMBOLS)
        word_phase = None if phase is None else phase[span]
        words.append(ref.InWord.make((x_re[span], x_im[span]), (y_re[span], y_im[span]),
                                     valid=True if valid is None else valid[w], cfg=cfgs[w],
                                     phase=word_phase, side=w))
    return words


def random_words(rng, count, cfgs, valid_fraction=1.0, level=20000):
    """Words of uniform random symbols and phases, for pass-through checks."""
    if isinstance(cfgs, ref.PilotCfg):
        cfgs = [cfgs] * count
    words = []
    for w in range(count):
        sym = rng.integers(-level, level + 1, (4, SYMBOLS))
        words.append(ref.InWord.make((sym[0], sym[1]), (sym[2], sym[3]),
                                     valid=rng.random() < valid_fraction, cfg=cfgs[w],
                                     phase=rng.integers(0, ref.TURN, SYMBOLS), side=w))
    return words

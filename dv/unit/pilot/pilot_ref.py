# ============================================================================
# pilot_ref.py
# Reference model of the pilot unit
# ============================================================================
"""Integer model of bmj_pilot, written from its unit document alone.

Words are numbered from the unit's reset. The output of word w is given
once words w + 1 and w + 2 have been pushed, because its phases come from
pilots up to two words later. The unit itself gives it LAT_PILOT clocks
after word w entered.
"""

import math
from dataclasses import dataclass
from typing import Any, List, Tuple

import numpy as np

SYMBOLS = 64
SEQ_LENGTH = 64
LAT_PILOT = 24
PILOT_GAP = 24
PILOT_PEAK_FACTOR = 5
PEAK_CORRELATORS = 128

PHASE_W = 16
TURN = 1 << PHASE_W
HALF_TURN = TURN >> 1
SAMPLE_MIN = -(1 << 15)
SAMPLE_MAX = (1 << 15) - 1

# Scan
PRODUCT_SHIFT = 12
CORRELATOR_W = 26
MAGNITUDE_W = 25
DWELL_SUM_W = 32

# CORDIC
CORDIC_ITERATIONS = 11
CORDIC_GUARD = 2
CORDIC_XY_W = 26
CORDIC_Z_W = 20
CORDIC_ANGLE_SHIFT = CORDIC_Z_W - PHASE_W
ATAN_FRAC = 24

# Pilot tests
QUADRANT_LIMIT = 1 << 13
STEP_LIMIT = 24576

# Rotation
TABLE_BITS = 12
TABLE_SIZE = 1 << TABLE_BITS
QUARTER_BITS = TABLE_BITS - 2
TABLE_FRAC = 14
TABLE_ANGLE_SHIFT = PHASE_W - TABLE_BITS

# States
PILOT_OFF = 0
PILOT_SEARCH = 1
PILOT_VERIFY = 2
PILOT_LOCKED = 3
STATE_NAMES = ("OFF", "SEARCH", "VERIFY", "LOCKED")

# Phase sources
SOURCE_ZERO = 0
SOURCE_HELD = 1
SOURCE_PILOT = 2

# Register fields
CTRL_EN_BIT = 0
CTRL_SPACING_LSB = 4
CTRL_DWELL_LSB = 8
CTRL_HALF_WINDOW_LSB = 12
CTRL_THRESHOLD_LSB = 16
CTRL_MASK = 0x000F7731
CTRL_RESET = 0x00081110
SEQ_X_RESET = (0x8E889CE8, 0x7AE60C8B, 0x5DF5A324, 0xCB5AA493)
SEQ_Y_RESET = (0x846E45A8, 0x71FDDEB8, 0x26044573, 0xEAF558AC)


# ----------------------------------------------------------------------------
# Integer helpers
# ----------------------------------------------------------------------------
def wrap16(value):
    return ((value + HALF_TURN) % TURN) - HALF_TURN


def sat16(value):
    return max(SAMPLE_MIN, min(SAMPLE_MAX, value))


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def atan_turns():
    """atan(2^-i) in turns times 2^24, rounded to nearest."""
    return [int(math.floor(math.atan(2.0 ** -i) / (2.0 * math.pi) * (1 << ATAN_FRAC) + 0.5))
            for i in range(22)]


ATAN_TURNS = atan_turns()
CORDIC_STEPS = [(ATAN_TURNS[i] + 8) >> 4 for i in range(CORDIC_ITERATIONS)]


def cordic_angle(wr, wi):
    """Angle of wr + j wi in turns times 2^16, as the unit's CORDIC gives it."""
    x = wr << CORDIC_GUARD
    y = wi << CORDIC_GUARD
    z = 8
    if wr < 0:
        x, y = -x, -y
        z = (1 << (CORDIC_Z_W - 1)) + 8
    for i in range(CORDIC_ITERATIONS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_STEPS[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_STEPS[i]
        z %= 1 << CORDIC_Z_W
        assert fits_signed(x, CORDIC_XY_W) and fits_signed(y, CORDIC_XY_W)
    return z >> CORDIC_ANGLE_SHIFT


def _table():
    scale = 1 << TABLE_FRAC
    cosine = np.zeros(1 << QUARTER_BITS, np.int64)
    sine = np.zeros(1 << QUARTER_BITS, np.int64)
    for e in range(1 << QUARTER_BITS):
        angle = 2.0 * math.pi * e / TABLE_SIZE
        cosine[e] = int(math.floor(scale * math.cos(angle) + 0.5))
        sine[e] = int(math.floor(scale * math.sin(angle) + 0.5))
    return cosine, sine


TABLE_COS, TABLE_SIN = _table()


def rotate(re, im, angle):
    """Symbols turned by minus the 12-bit table angle, rounded and saturated."""
    angle = np.asarray(angle, np.int64) % TABLE_SIZE
    quadrant = angle >> QUARTER_BITS
    ct = TABLE_COS[angle & ((1 << QUARTER_BITS) - 1)]
    st = TABLE_SIN[angle & ((1 << QUARTER_BITS) - 1)]
    cosine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [ct, -st, -ct], st)
    sine = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [st, ct, -st], -ct)
    re = np.asarray(re, np.int64)
    im = np.asarray(im, np.int64)
    half = 1 << (TABLE_FRAC - 1)
    out_re = (re * cosine + im * sine + half) >> TABLE_FRAC
    out_im = (im * cosine - re * sine + half) >> TABLE_FRAC
    return (np.clip(out_re, SAMPLE_MIN, SAMPLE_MAX), np.clip(out_im, SAMPLE_MIN, SAMPLE_MAX))


# ----------------------------------------------------------------------------
# Settings and registers
# ----------------------------------------------------------------------------
def sequence_from_registers(registers):
    value = 0
    for r, word in enumerate(registers):
        value |= (word & 0xFFFFFFFF) << (32 * r)
    return value


def sequence_points(sequence):
    """p[i] of a 128-bit sequence as (real sign, imaginary sign) pairs."""
    points = []
    for i in range(SEQ_LENGTH):
        bits = (sequence >> (2 * i)) & 3
        points.append((1 - 2 * (bits & 1), 1 - 2 * (bits >> 1)))
    return points


def differential(points):
    """d[i] = p[i] conj(p[i - 1]) / 2 as integer (real, imaginary) pairs."""
    out = []
    for i in range(SEQ_LENGTH):
        ar, ai = points[i]
        br, bi = points[(i - 1) % SEQ_LENGTH]
        out.append(((ar * br + ai * bi) // 2, (ai * br - ar * bi) // 2))
    return out


def ctrl_write(stored, wdata, strobe=0xF):
    """PILOT_CTRL after a write: bytes merged, SPACING 3 stored as 2, M clamped."""
    value = stored
    for byte in range(4):
        if (strobe >> byte) & 1:
            value = (value & ~(0xFF << (8 * byte))) | (wdata & (0xFF << (8 * byte)))
    value &= CTRL_MASK
    spacing = (value >> CTRL_SPACING_LSB) & 3
    if spacing == 3:
        spacing = 2
        value = (value & ~(3 << CTRL_SPACING_LSB)) | (spacing << CTRL_SPACING_LSB)
    limit = (128 >> (4 + spacing)) - 1
    half_window = (value >> CTRL_HALF_WINDOW_LSB) & 7
    if half_window > limit:
        value = (value & ~(7 << CTRL_HALF_WINDOW_LSB)) | (limit << CTRL_HALF_WINDOW_LSB)
    return value


@dataclass(frozen=True)
class PilotCfg:
    """pilot_cfg_t of one word."""
    en: int = 0
    spacing: int = 0
    dwell: int = 0
    half_window: int = 0
    threshold: int = 0
    seq_x: int = 0
    seq_y: int = 0

    @classmethod
    def from_registers(cls, ctrl, seq_x=SEQ_X_RESET, seq_y=SEQ_Y_RESET):
        return cls(en=(ctrl >> CTRL_EN_BIT) & 1,
                   spacing=(ctrl >> CTRL_SPACING_LSB) & 3,
                   dwell=(ctrl >> CTRL_DWELL_LSB) & 7,
                   half_window=(ctrl >> CTRL_HALF_WINDOW_LSB) & 7,
                   threshold=(ctrl >> CTRL_THRESHOLD_LSB) & 0xF,
                   seq_x=sequence_from_registers(seq_x),
                   seq_y=sequence_from_registers(seq_y))

    @classmethod
    def make(cls, en=1, spacing_p=16, dwell_d=1, half_window=1, threshold=8,
             seq_x=None, seq_y=None):
        if not 0 <= threshold <= 15:
            raise ValueError("THRESHOLD is a 4-bit field")
        return cls(en=en, spacing=int(math.log2(spacing_p)) - 4, dwell=dwell_d - 1,
                   half_window=half_window, threshold=threshold,
                   seq_x=sequence_from_registers(SEQ_X_RESET) if seq_x is None else seq_x,
                   seq_y=sequence_from_registers(SEQ_Y_RESET) if seq_y is None else seq_y)

    # A spacing code of 3 acts as 2, as the register stores it
    @property
    def p(self):
        return 16 << min(self.spacing, 2)

    @property
    def spacing_code(self):
        return min(self.spacing, 2)

    @property
    def d(self):
        return self.dwell + 1

    # The unit clamps M itself, so an unclamped input acts as the register value
    @property
    def m(self):
        return min(self.half_window, 128 // self.p - 1)

    def sequence(self, q):
        return self.seq_y if q else self.seq_x

    def pack(self):
        """pilot_cfg_t, the first field in the most significant bits."""
        value = self.en & 1
        value = (value << 2) | (self.spacing & 3)
        value = (value << 3) | (self.dwell & 7)
        value = (value << 3) | (self.half_window & 7)
        value = (value << 4) | (self.threshold & 0xF)
        value = (value << 128) | (self.seq_x & ((1 << 128) - 1))
        value = (value << 128) | (self.seq_y & ((1 << 128) - 1))
        return value


ZERO_CFG = PilotCfg()


# ----------------------------------------------------------------------------
# Words
# ----------------------------------------------------------------------------
@dataclass
class InWord:
    """One input clock word: both polarizations, phases, valid mark, settings."""
    x_re: np.ndarray
    x_im: np.ndarray
    y_re: np.ndarray
    y_im: np.ndarray
    phase: np.ndarray
    valid: bool
    cfg: PilotCfg
    side: Any = None

    @classmethod
    def make(cls, x, y, valid=True, cfg=ZERO_CFG, phase=None, side=None):
        """x and y are complex or (re, im) integer sequences of 64 symbols."""
        def split(value):
            if isinstance(value, tuple):
                return np.asarray(value[0], np.int64), np.asarray(value[1], np.int64)
            value = np.asarray(value)
            return (np.asarray(np.real(value), np.int64), np.asarray(np.imag(value), np.int64))
        x_re, x_im = split(x)
        y_re, y_im = split(y)
        if phase is None:
            phase = np.zeros(SYMBOLS, np.int64)
        return cls(x_re, x_im, y_re, y_im, np.asarray(phase, np.int64) % TURN, bool(valid), cfg,
                   side)

    def symbols(self, pol):
        return (self.x_re, self.x_im) if pol == 0 else (self.y_re, self.y_im)


# Widths of the packed structures
CFG_BITS = 1 + 2 + 3 + 3 + 4 + 2 * 2 * SEQ_LENGTH
INFO_BITS = 2 + 1 + 1 + 6 + 6 + 2 + 6 + 3 + 1


@dataclass
class PilotInfo:
    """pilot_info_t of one polarization."""
    state: int = PILOT_OFF
    change: int = 0
    sequence: int = 0
    position: int = 0
    shift: int = 0
    spacing: int = 0
    index: int = 0
    errors: int = 0
    loss: int = 0

    def pack(self):
        """pilot_info_t, fields in table order with state in the top bits."""
        value = self.state
        for width, item in ((1, self.change), (1, self.sequence), (6, self.position),
                            (6, self.shift), (2, self.spacing), (6, self.index),
                            (3, self.errors), (1, self.loss)):
            value = (value << width) | item
        return value


@dataclass
class OutWord:
    """Everything the unit and the channel derive for one word."""
    word: int
    x_re: np.ndarray
    x_im: np.ndarray
    y_re: np.ndarray
    y_im: np.ndarray
    # One phase per polarization, [0] X and [1] Y, because each has its own pilot phase
    phase: Tuple[np.ndarray, np.ndarray]
    valid: bool
    side: Any
    info: Tuple[PilotInfo, PilotInfo]
    angle: Tuple[np.ndarray, np.ndarray]
    source: Tuple[int, int]
    mask: Tuple[int, int]
    start: Tuple[int, int]
    status: int
    errors: int
    losses: int
    lock_event: bool
    loss_event: bool
    pilot_errors: Tuple[list, list]
    pilots: Tuple[list, list]
    restart: bool


def pilot_mask(info, valid):
    """Pilot mask and sequence-start mark of the framer for one polarization."""
    mask = 0
    start = 0
    if not valid or info.state != PILOT_LOCKED:
        return 0, 0
    spacing = 16 << info.spacing
    for i in range(info.position, SYMBOLS, spacing):
        mask |= 1 << i
        if (info.index + (i - info.position) // spacing) % SEQ_LENGTH == 0:
            start |= 1 << i
    return mask, start


def pilot_status(info_x, info_y):
    """PILOT_STATUS for the word at the soft-symbol ports."""
    value = 0
    for info, base, own in ((info_x, 0, 0), (info_y, 16, 1)):
        shown = info.state in (PILOT_VERIFY, PILOT_LOCKED)
        exchanged = int(shown and info.sequence != own)
        value |= info.state << base
        value |= (info.sequence if shown else 0) << (base + 2)
        value |= exchanged << (base + 3)
        value |= (info.position if shown else 0) << (base + 4)
        value |= (info.shift if shown else 0) << (base + 10)
    return value


# ----------------------------------------------------------------------------
# Scan
# ----------------------------------------------------------------------------
@dataclass
class DwellResult:
    index: int
    position: int
    magnitude: int
    total: int
    winner: int


@dataclass
class ScanResult:
    start: int
    end: int
    passed: bool
    position: int
    sequence: int
    shift: int
    magnitude: int
    total: int
    dwells: List[DwellResult]


class _Scan:
    def __init__(self, start, cfg):
        self.start = start
        self.cfg = cfg
        self.p = cfg.p
        self.dwell_words = cfg.d * cfg.p
        self.end = start + cfg.d * cfg.p * cfg.p - 1
        # conj(d) of both sequences, [q][i]
        self.conj_re = np.zeros((2, SEQ_LENGTH), np.int64)
        self.conj_im = np.zeros((2, SEQ_LENGTH), np.int64)
        for q in range(2):
            for i, (dr, di) in enumerate(differential(sequence_points(cfg.sequence(q)))):
                self.conj_re[q, i] = dr
                self.conj_im[q, i] = -di
        self.acc_re = np.zeros((2, SEQ_LENGTH), np.int64)
        self.acc_im = np.zeros((2, SEQ_LENGTH), np.int64)
        self.previous = None
        self.best = None
        self.dwells = []

    def feed(self, v, re, im, valid):
        offset = v - self.start
        dwell = offset // self.dwell_words
        if offset % self.dwell_words == 0:
            self.acc_re[:] = 0
            self.acc_im[:] = 0
            self.previous = None
        position = dwell
        per_word = SYMBOLS // self.p
        for t in range(per_word):
            i = position + t * self.p
            slot = (v * per_word + t) % SEQ_LENGTH
            symbol = (int(re[i]), int(im[i]), valid)
            if self.previous is not None and valid and self.previous[2]:
                self._add(symbol, self.previous, slot)
            self.previous = symbol
        if offset % self.dwell_words == self.dwell_words - 1:
            self._close(dwell)

    def _add(self, a, b, slot):
        ar, ai, _ = a
        br, bi, _ = b
        cr = ar * br + ai * bi
        ci = ai * br - ar * bi
        assert fits_signed(cr, 33) and fits_signed(ci, 33)
        half = 1 << (PRODUCT_SHIFT - 1)
        c_re = sat16((cr + half) >> PRODUCT_SHIFT)
        c_im = sat16((ci + half) >> PRODUCT_SHIFT)
        dr = np.roll(self.conj_re, -slot, axis=1)
        di = np.roll(self.conj_im, -slot, axis=1)
        self.acc_re += c_re * dr - c_im * di
        self.acc_im += c_re * di + c_im * dr

    def _close(self, dwell):
        assert np.all(np.abs(self.acc_re) < (1 << (CORRELATOR_W - 1)))
        assert np.all(np.abs(self.acc_im) < (1 << (CORRELATOR_W - 1)))
        high = np.maximum(np.abs(self.acc_re), np.abs(self.acc_im)).reshape(-1)
        low = np.minimum(np.abs(self.acc_re), np.abs(self.acc_im)).reshape(-1)
        magnitude = high + (3 * low) // 8
        total = int(magnitude.sum())
        assert int(magnitude.max()) < (1 << MAGNITUDE_W) and total < (1 << DWELL_SUM_W)
        winner = int(np.argmax(magnitude))
        result = DwellResult(dwell, dwell, int(magnitude[winner]), total, winner)
        self.dwells.append(result)
        if self.best is None or result.magnitude > self.best.magnitude:
            self.best = result

    def result(self):
        best = self.best
        passed = PEAK_CORRELATORS * best.magnitude > PILOT_PEAK_FACTOR * best.total
        return ScanResult(self.start, self.end, passed, best.position, best.winner // SEQ_LENGTH,
                          best.winner % SEQ_LENGTH, best.magnitude, best.total, list(self.dwells))


# ----------------------------------------------------------------------------
# Tracked candidate
# ----------------------------------------------------------------------------
class _Candidate:
    def __init__(self, scan, c, cfg, words, pol):
        self.position = scan.position
        self.sequence = scan.sequence
        self.shift = scan.shift
        self.cfg = cfg
        self.p = cfg.p
        self.m = cfg.m
        self.threshold = cfg.threshold
        self.log2p = self.p.bit_length() - 1
        self.c = c
        self.judge = c + self.p
        self.frame_errors = 0
        self.points = sequence_points(cfg.sequence(self.sequence))
        self.words = words
        self.pol = pol
        self.last_angle = 0
        self.first_pilot = self.pilot_of(SYMBOLS * c + self.position)
        self.theta = {}
        self.theta_done = self.first_pilot - 1

    def pilot_of(self, n):
        return (n - self.position) // self.p

    def symbol_of(self, g):
        return self.position + g * self.p

    def tracked(self, g):
        return self.symbol_of(g) // SYMBOLS >= self.c

    def z(self, g):
        """Pilot product and whether the pilot is valid and tracked."""
        n = self.symbol_of(g)
        u = n // SYMBOLS
        if u < self.c:
            return 0, 0, False
        word = self.words[u]
        if not word.valid:
            return 0, 0, False
        re, im = word.symbols(self.pol)
        rr = int(re[n % SYMBOLS])
        ri = int(im[n % SYMBOLS])
        a, b = self.points[(g + self.shift) % SEQ_LENGTH]
        return rr * a + ri * b, ri * a - rr * b, True

    def window(self, g):
        wr = wi = count = 0
        for l in range(g - self.m, g + self.m + 1):
            zr, zi, ok = self.z(l)
            wr += zr
            wi += zi
            count += ok
        assert fits_signed(wr, 22) and fits_signed(wi, 22) and count < 16
        return wr, wi, count

    def theta_of(self, g):
        while self.theta_done < g:
            k = self.theta_done + 1
            wr, wi, count = self.window(k)
            if count >= 1:
                value = cordic_angle(wr, wi)
            elif k > self.first_pilot:
                value = self.theta[k - 1]
            else:
                value = 0
            self.theta[k] = value
            self.theta_done = k
            self.theta.pop(k - 256, None)
        return self.theta[g]

    def valid_tracked(self, g):
        return self.z(g)[2]

    def pilot_error(self, g):
        zr, zi, ok = self.z(g)
        quadrant = False
        if self.m >= 1:
            wr, wi, count = self.window(g)
            if ok and count >= 2:
                er = wr - zr
                ei = wi - zi
                vr = zr * er + zi * ei
                vi = zi * er - zr * ei
                quadrant = vr <= abs(vi)
        elif self.valid_tracked(g - 1) and ok and self.valid_tracked(g + 1):
            before = self.theta_of(g - 1)
            after = self.theta_of(g + 1)
            estimate = (before + (wrap16(after - before) >> 1)) % TURN
            quadrant = abs(wrap16(self.theta_of(g) - estimate)) >= QUADRANT_LIMIT
        step = False
        if self.valid_tracked(g - 1) and ok:
            step = abs(wrap16(self.theta_of(g) - self.theta_of(g - 1))) > STEP_LIMIT
        return quadrant or step, quadrant, step

    def word_errors(self, v):
        flags = []
        for g in range(self.pilot_of(SYMBOLS * v + self.position),
                       self.pilot_of(SYMBOLS * v + SYMBOLS - 1) + 1):
            flags.append(self.pilot_error(g))
        return flags

    def word_angles(self, v):
        angles = np.zeros(SYMBOLS, np.int64)
        for i in range(SYMBOLS):
            n = SYMBOLS * v + i
            k = self.pilot_of(n)
            offset = n - self.symbol_of(k)
            base = self.theta_of(k)
            delta = wrap16(self.theta_of(k + 1) - base)
            product = offset * delta
            assert fits_signed(product, 22)
            phi = (base + ((product + self.p // 2) >> self.log2p)) % TURN
            angles[i] = ((phi + (1 << (TABLE_ANGLE_SHIFT - 1))) >> TABLE_ANGLE_SHIFT) % TABLE_SIZE
        return angles

    def word_pilots(self, v):
        """(symbol number, theta) of the pilots that the word's symbols lie between."""
        first = self.pilot_of(SYMBOLS * v)
        last = self.pilot_of(SYMBOLS * v + SYMBOLS - 1) + 1
        return [(self.symbol_of(g), self.theta_of(g)) for g in range(first, last + 1)]

    def index(self, v):
        return (v * (SYMBOLS // self.p) + self.shift) % SEQ_LENGTH


# ----------------------------------------------------------------------------
# One polarization
# ----------------------------------------------------------------------------
class _Polarization:
    def __init__(self, pol, words):
        self.pol = pol
        self.words = words
        self.state = PILOT_OFF
        self.source = SOURCE_ZERO
        self.lost = False
        self.held = 0
        self.cfg = ZERO_CFG
        self.scan = None
        self.scan_next = None
        self.pending = None
        self.candidate = None
        self.scans = []
        self.events = []

    def _drop(self):
        self.scan = None
        self.scan_next = None
        self.pending = None
        self.candidate = None
        self.lost = False
        self.held = 0

    def step(self, v, restart, cfg):
        word = self.words[v]
        previous_state = self.state
        previous_source = self.source
        loss = False

        # States
        if restart:
            self._drop()
            self.cfg = cfg
            if cfg.en:
                state = PILOT_SEARCH
                self.scan_next = v + PILOT_GAP
            else:
                state = PILOT_OFF
            if previous_state in (PILOT_VERIFY, PILOT_LOCKED):
                self.events.append((v, "restart", STATE_NAMES[previous_state]))
        else:
            state = previous_state
            if self.pending is not None and self.pending.end + PILOT_GAP == v:
                result = self.pending
                self.pending = None
                if result.passed:
                    state = PILOT_VERIFY
                    self.candidate = _Candidate(result, v, self.cfg, self.words, self.pol)
                    self.events.append((v, "verify", result.position, result.sequence,
                                        result.shift))
                else:
                    self.scan_next = v
            elif self.candidate is not None and v == self.candidate.judge:
                candidate = self.candidate
                if candidate.frame_errors <= candidate.threshold:
                    state = PILOT_LOCKED
                    candidate.frame_errors = 0
                    candidate.judge += candidate.p
                else:
                    if previous_state == PILOT_LOCKED:
                        loss = True
                        self.lost = True
                        self.held = candidate.last_angle
                    self.events.append((v, "fail", STATE_NAMES[previous_state],
                                        candidate.frame_errors))
                    state = PILOT_SEARCH
                    self.candidate = None
                    self.scan_next = v + PILOT_GAP

        # Scan
        if self.scan_next == v:
            self.scan = _Scan(v, self.cfg)
            self.scan_next = None
        if self.scan is not None:
            re, im = word.symbols(self.pol)
            self.scan.feed(v, re, im, word.valid)
            if v == self.scan.end:
                self.pending = self.scan.result()
                self.scans.append(self.pending)
                self.scan = None

        # Tracking
        flags = []
        if state in (PILOT_VERIFY, PILOT_LOCKED):
            candidate = self.candidate
            candidate.theta_of(candidate.pilot_of(SYMBOLS * v + SYMBOLS - 1) + 1)
            flags = candidate.word_errors(v)
        word_errors = sum(flag[0] for flag in flags)
        if state in (PILOT_VERIFY, PILOT_LOCKED):
            self.candidate.frame_errors += word_errors

        # Phase source
        pilots = []
        if state == PILOT_LOCKED:
            source = SOURCE_PILOT
            angles = self.candidate.word_angles(v)
            pilots = self.candidate.word_pilots(v)
            self.candidate.last_angle = int(angles[SYMBOLS - 1])
        elif self.lost:
            source = SOURCE_HELD
            angles = np.full(SYMBOLS, self.held, np.int64)
        else:
            source = SOURCE_ZERO
            angles = np.zeros(SYMBOLS, np.int64)
        self.state = state
        self.source = source

        # Description
        info = PilotInfo(state=state, change=int(source != previous_source), loss=int(loss))
        if state in (PILOT_VERIFY, PILOT_LOCKED):
            candidate = self.candidate
            info.sequence = candidate.sequence
            info.position = candidate.position
            info.shift = candidate.shift
            info.spacing = candidate.cfg.spacing_code
            info.index = candidate.index(v)
        if state == PILOT_LOCKED:
            info.errors = word_errors
        return info, angles, source, flags, pilots


# ----------------------------------------------------------------------------
# Unit
# ----------------------------------------------------------------------------
class PilotRef:
    """Model of bmj_pilot from its reset on."""

    LOOKAHEAD = 2

    def __init__(self):
        self.reset()

    def reset(self):
        self.words = {}
        self.pushed = 0
        self.done = 0
        self.previous_cfg = ZERO_CFG
        self.pols = [_Polarization(0, self.words), _Polarization(1, self.words)]

    def push(self, word):
        """Takes the next input word and returns the outputs that are now known."""
        self.words[self.pushed] = word
        self.pushed += 1
        out = []
        while self.done + self.LOOKAHEAD < self.pushed:
            out.append(self._process(self.done))
            self.words.pop(self.done - 4, None)
            self.done += 1
        return out

    def run(self, words):
        out = []
        for word in words:
            out.extend(self.push(word))
        return out

    def _process(self, v):
        word = self.words[v]
        restart = word.cfg != self.previous_cfg
        self.previous_cfg = word.cfg
        results = [pol.step(v, restart, word.cfg) for pol in self.pols]
        infos = tuple(result[0] for result in results)
        angles = tuple(result[1] for result in results)
        x_re, x_im = rotate(word.x_re, word.x_im, angles[0])
        y_re, y_im = rotate(word.y_re, word.y_im, angles[1])
        phases = tuple((word.phase + (angle << TABLE_ANGLE_SHIFT)) % TURN for angle in angles)
        masks = [pilot_mask(info, word.valid) for info in infos]
        return OutWord(
            word=v, x_re=x_re, x_im=x_im, y_re=y_re, y_im=y_im, phase=phases, valid=word.valid,
            side=word.side, info=infos, angle=angles,
            source=tuple(result[2] for result in results),
            mask=(masks[0][0], masks[1][0]), start=(masks[0][1], masks[1][1]),
            status=pilot_status(*infos),
            errors=infos[0].errors + infos[1].errors,
            losses=infos[0].loss + infos[1].loss,
            lock_event=any(info.state == PILOT_LOCKED and info.change for info in infos),
            loss_event=any(info.loss for info in infos),
            pilot_errors=tuple(result[3] for result in results),
            pilots=tuple(result[4] for result in results),
            restart=restart)

    def scans(self, pol):
        return self.pols[pol].scans

    def events(self, pol):
        return self.pols[pol].events


def after_reset():
    """Valid mark and descriptions of the LAT_PILOT words that leave after a reset ends.
    They entered before the reset ended, so their symbols, phases and other sideband
    fields are undefined."""
    return [(False, (PilotInfo(), PilotInfo())) for _ in range(LAT_PILOT)]


def acquisition_word(restart, cfg):
    """First LOCKED word after a restart whose first scan finds the pilots."""
    return restart + 2 * PILOT_GAP + cfg.d * cfg.p * cfg.p + cfg.p - 1


def acquisition_bound(settled, cfg):
    """Latest first LOCKED word after the equalizer settles at word settled."""
    return settled + 2 * cfg.d * cfg.p * cfg.p + 2 * cfg.p + 3 * PILOT_GAP

#!/usr/bin/env python3
# ============================================================================
# pilot_tables.py
# Shaping, CMA radius and pilot sequence tables
# ============================================================================
"""Prints the tables of the pilot unit's specification.

Run from any folder: python3 dv/model/pilot_tables.py [shaping | sequences]
With no argument both tables are printed. The sequence search takes about
half a minute and gives the same pair on every run.
"""

import sys

import numpy as np

SEQ_LENGTH = 64
SPACINGS = (16, 32, 64)
ENTROPIES = [3.2 + 0.1 * k for k in range(9)]
RADIUS_FRAC = 12
SEARCH_SEED = 20240611
SEARCH_STARTS = 8
SEARCH_STEPS = 40000

# ----------------------------------------------------------------------------
# Constellation on the uniform 16QAM grid
# ----------------------------------------------------------------------------
LEVELS = np.array([-3, -1, 1, 3])
POINTS = (LEVELS[:, None] + 1j * LEVELS[None, :]).ravel() / np.sqrt(10.0)
ENERGY = np.abs(POINTS) ** 2
CORNER_ENERGY = 1.8


def weights(nu):
    w = np.exp(-nu * 10.0 * ENERGY)
    return w / w.sum()


def entropy(p):
    return float(-(p * np.log2(p)).sum())


def shaping_for(bits):
    if bits >= 4.0 - 1e-9:
        return 0.0
    low, high = 0.0, 2.0
    for _ in range(80):
        mid = 0.5 * (low + high)
        if entropy(weights(mid)) > bits:
            low = mid
        else:
            high = mid
    return 0.5 * (low + high)


def stream_moments(p, spacing):
    share = 0.0 if spacing is None else 1.0 / spacing
    m2 = (1 - share) * float((p * ENERGY).sum()) + share * CORNER_ENERGY
    m4 = (1 - share) * float((p * ENERGY ** 2).sum()) + share * CORNER_ENERGY ** 2
    return m2, m4


def print_shaping():
    print("Entropy  nu       E|s|^2   Tone    R2 none       R2 P=16       R2 P=32       R2 P=64")
    for bits in ENTROPIES:
        nu = shaping_for(bits)
        p = weights(nu)
        m2 = float((p * ENERGY).sum())
        tone = abs(float((p * POINTS ** 4).sum().real)) / m2 ** 2
        cells = []
        for spacing in (None,) + SPACINGS:
            s2, s4 = stream_moments(p, spacing)
            r2 = s4 / s2
            cells.append("%.4f %5d" % (r2, int(np.floor(r2 * 2 ** RADIUS_FRAC + 0.5))))
        print("%.1f      %.4f   %.4f   %.3f   %s" % (bits, nu, m2, tone, "   ".join(cells)))


# ----------------------------------------------------------------------------
# Sequence pair with low differential correlation
# ----------------------------------------------------------------------------
def correlations(ex, ey):
    fx = np.fft.fft(1j ** ex)
    fy = np.fft.fft(1j ** ey)
    auto_x = np.abs(np.fft.ifft(fx * np.conj(fx)))[1:]
    auto_y = np.abs(np.fft.ifft(fy * np.conj(fy)))[1:]
    cross = np.abs(np.fft.ifft(fx * np.conj(fy)))
    return auto_x, auto_y, cross


def cost(ex, ey):
    values = np.concatenate(correlations(ex, ey))
    return 1000.0 * values.max() + float((values ** 4).sum()) / 1000.0


def anneal(rng):
    ex = rng.integers(0, 4, SEQ_LENGTH)
    ey = rng.integers(0, 4, SEQ_LENGTH)
    # The quarter turns of a periodic differential sequence add up to whole turns
    ex[-1] = (-ex[:-1].sum()) % 4
    ey[-1] = (-ey[:-1].sum()) % 4
    current = cost(ex, ey)
    temperature = 50.0
    for _ in range(SEARCH_STEPS):
        ax = ex.copy()
        ay = ey.copy()
        target = ax if rng.random() < 0.5 else ay
        i, j = rng.choice(SEQ_LENGTH, 2, replace=False)
        turn = rng.integers(1, 4)
        target[i] = (target[i] + turn) % 4
        target[j] = (target[j] - turn) % 4
        trial = cost(ax, ay)
        if trial < current or rng.random() < np.exp((current - trial) / temperature):
            ex, ey, current = ax, ay, trial
        temperature *= 0.9997
    return current, ex, ey


def symbols_from_turns(turns):
    p = np.empty(SEQ_LENGTH, dtype=complex)
    p[0] = 1 + 1j
    for i in range(1, SEQ_LENGTH):
        p[i] = p[i - 1] * 1j ** turns[i]
    return p


def register_words(p):
    words = []
    for r in range(SEQ_LENGTH // 16):
        value = 0
        for i in range(16):
            s = p[16 * r + i]
            value |= (int(s.real < 0) | (int(s.imag < 0) << 1)) << (2 * i)
        words.append(value)
    return words


def print_sequences():
    rng = np.random.default_rng(SEARCH_SEED)
    best = None
    for _ in range(SEARCH_STARTS):
        result = anneal(rng)
        if best is None or result[0] < best[0]:
            best = result
    _, ex, ey = best
    px = symbols_from_turns(ex)
    py = symbols_from_turns(ey)
    # The closing turn from symbol 63 back to symbol 0 must come out of the sum rule
    dx = np.round(np.angle(px * np.conj(np.roll(px, 1))) / (np.pi / 2)).astype(int) % 4
    dy = np.round(np.angle(py * np.conj(np.roll(py, 1))) / (np.pi / 2)).astype(int) % 4
    if not (np.array_equal(dx, ex) and np.array_equal(dy, ey)):
        raise SystemExit("pilot_tables: sequences do not close on themselves")
    auto_x, auto_y, cross = correlations(dx, dy)
    print("Largest periodic correlation of the differential sequences, peak 64:")
    print("  auto X %.2f  auto Y %.2f  cross %.2f" % (auto_x.max(), auto_y.max(), cross.max()))
    for name, p in (("X", px), ("Y", py)):
        for r, value in enumerate(register_words(p)):
            print("PILOT_SEQ_%s%d  0x%08X" % (name, r, value))


def main():
    which = sys.argv[1] if len(sys.argv) > 1 else "all"
    if which in ("all", "shaping"):
        print_shaping()
    if which in ("all", "sequences"):
        print_sequences()


if __name__ == "__main__":
    main()

#!/usr/bin/env python3
# ============================================================================
# ted_test.py
# Timing detector stimulus, expected results and checks
# ============================================================================
"""gen DIR writes the open-loop stimulus and the closed-loop base spectra,
check DIR checks both testbench logs.

Open loop: a shaped dual-polarization signal at two samples per symbol, with
polarization rotation and noise, is delayed by a known fraction of a sample
in the frequency domain, cut into overlap-save blocks, transformed and sent
in digit order. tau must follow the model and the applied delay, mu must be
-tau/16 from the next block boundary (0 with feed-forward off) and the word
must stay at mid-scale with the loop off.

Closed loop: the testbench moves the sampling phase with a fixed clock offset
and with the synthesizer word, delays it by the upstream latency and rotates
the base spectra by it. tau must settle near zero and the word must settle
at the offset's value without saturating."""

import sys

import numpy as np

import front_common as fc
import ted_model as tm

SEED = 23
POINTS = 1024
LOG2_POINTS = 10
BLOCK_CLOCKS = 4
BIN_SCALE = 2500.0
SNR_DB = 20.0
FLUSH_CLOCKS = 48

# TED_CTRL layout: [7:0] window, [11:8] avg_log2, [15:12] kp, [19:16] ki, [24] ff_en, [25] loop_en
DEFAULT_CTRL = 0x030A4410

# (tau in samples, window, avg_log2, ff_en, blocks, invalid word fraction)
SEGMENTS = [
    (0.30, 64, 0, 1, 24, 0.0),
    (-0.45, 32, 2, 1, 32, 0.0),
    (0.80, 48, 1, 1, 16, 0.0),
    (-0.90, 64, 0, 0, 12, 0.0),
    (0.10, 16, 3, 1, 48, 0.05),
]

TAU_TOL_LSB = 2          # RTL against the model, 2^-15 sample
TAU_MEAN_TOL = 0.03      # mean of a segment's dumps against the applied delay, samples
TAU_DUMP_TOL = 0.1       # every dump against the applied delay, samples

# Closed loop, blocks and upstream delay in blocks per build (same time in clocks)
CL_BASE_BLOCKS = 32
CL_BLOCKS = 12000
CL_UPSTREAM = 12
CL_BUILDS = {1024: (12000, 12), 256: (48000, 48)}
CL_DRIFT = 3.58e-4       # samples per clock word from the clock offset
CL_PHI0 = 0.30
CL_SETTLED = 0.6         # settled part starts at this fraction of the run
CL_TAU_MEAN_MAX = 0.02   # samples
CL_PHI_MAX = 0.05        # samples
CL_WORD_TOL = 0.05       # relative to the offset's word


def configure(points):
    global POINTS, LOG2_POINTS, BLOCK_CLOCKS, CL_BLOCKS, CL_UPSTREAM
    POINTS = points
    LOG2_POINTS = points.bit_length() - 1
    BLOCK_CLOCKS = points // fc.FFT_LANES
    CL_BLOCKS, CL_UPSTREAM = CL_BUILDS[points]


def ctrl(window, avg_log2, kp, ki, ff_en, loop_en):
    return window | (avg_log2 << 8) | (kp << 12) | (ki << 16) | (ff_en << 24) | (loop_en << 25)


def make_signal(rng, samples):
    """Dual-polarization signal with a random rotation and noise."""
    sx, spec_x, freq = fc.shaped_signal(rng, samples, order=16)
    sy, spec_y, _ = fc.shaped_signal(rng, samples, order=4)
    theta, phase = rng.uniform(0, np.pi), rng.uniform(0, 2 * np.pi)
    rot = np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phase)],
                    [np.sin(theta) * np.exp(1j * phase), np.cos(theta)]])
    spec = rot @ np.stack([spec_x, spec_y])
    sigma = np.sqrt(10 ** (-SNR_DB / 10) / 2)
    noise = rng.normal(0, sigma, (2, samples)) + 1j * rng.normal(0, sigma, (2, samples))
    spec = spec + np.fft.fft(noise, axis=1)
    return spec, freq


def block_spectra(spec, freq, tau, blocks):
    """Overlap-save blocks of the signal delayed by tau, as integer bins."""
    half = POINTS // 2
    out = []
    for pol in range(2):
        sig = fc.delayed(spec[pol], freq, tau)
        length = len(sig)
        rows = []
        for b in range(blocks):
            idx = (half * b - POINTS // 4 + np.arange(POINTS)) % length
            bins = np.fft.fft(sig[idx]) * BIN_SCALE / np.sqrt(POINTS)
            re = fc.sat(np.round(bins.real).astype(np.int64), 16)
            im = fc.sat(np.round(bins.imag).astype(np.int64), 16)
            rows.append(re + 1j * im)
        out.append(rows)
    return out


def digit_order(bins, clock):
    positions = clock * fc.FFT_LANES + np.arange(fc.FFT_LANES)
    return bins[[fc.perm_bin(int(p), LOG2_POINTS) for p in positions]]


def build_open(rng):
    """Blocks, per-clock lines and per-block records of the open-loop run."""
    lines = []
    records = []
    for seg, (tau, window, avg_log2, ff_en, blocks, invalid) in enumerate(SEGMENTS):
        # Windows are for the large build, the band edge spans a quarter as many bins small
        window = max(8, window * POINTS // 1024)
        spec, freq = make_signal(rng, POINTS * (blocks + 2))
        xs, ys = block_spectra(spec, freq, tau, blocks)
        cfg = ctrl(window, avg_log2, 4, 10, ff_en, 0)
        for b in range(blocks):
            valid_words = (rng.random(BLOCK_CLOCKS) >= invalid).astype(int)
            records.append({"segment": seg, "clock": len(lines) + BLOCK_CLOCKS - 1,
                            "valid": bool(valid_words.all()), "x": xs[b], "y": ys[b],
                            "window": window, "avg_log2": avg_log2, "tau": tau})
            for c in range(BLOCK_CLOCKS):
                bx = digit_order(xs[b], c)
                by = digit_order(ys[b], c)
                lines.append((int(valid_words[c]), int(c == 0), cfg,
                              fc.pack_cpx_word(bx.real, bx.imag), fc.pack_cpx_word(by.real, by.imag)))
    zero = fc.pack_cpx_word(np.zeros(fc.FFT_LANES), np.zeros(fc.FFT_LANES))
    last_cfg = lines[-1][2]
    for c in range(FLUSH_CLOCKS):
        lines.append((0, int(c % BLOCK_CLOCKS == 0), last_cfg, zero, zero))
    return lines, records


def gen(out_dir):
    rng = np.random.default_rng(SEED)
    lines, _ = build_open(rng)
    with open(out_dir + "/ted_in.txt", "w") as handle:
        for valid, first, cfg, x, y in lines:
            handle.write("%d %d %08x %s %s\n" % (valid, first, cfg, x, y))

    # Closed loop base spectra, natural order, tau = 0
    spec, freq = make_signal(rng, POINTS * (CL_BASE_BLOCKS + 2))
    xs, ys = block_spectra(spec, freq, 0.0, CL_BASE_BLOCKS)
    with open(out_dir + "/ted_base.txt", "w") as handle:
        for b in range(CL_BASE_BLOCKS):
            for k in range(POINTS):
                handle.write("%d %d %d %d\n" % (xs[b][k].real, xs[b][k].imag, ys[b][k].real, ys[b][k].imag))
    with open(out_dir + "/ted_closed_args.txt", "w") as handle:
        handle.write("+base_blocks=%d +blocks=%d +upstream=%d +drift=%.9e +phi0=%.6f +ctrl=%08x\n"
                     % (CL_BASE_BLOCKS, CL_BLOCKS, CL_UPSTREAM, CL_DRIFT, CL_PHI0, DEFAULT_CTRL))


def check_open(out_dir, errors):
    rng = np.random.default_rng(SEED)
    lines, records = build_open(rng)
    with open(out_dir + "/ted_open_out.txt") as handle:
        log = [list(map(int, line.split())) for line in handle if line.strip()]
    if len(log) != len(lines):
        errors.append("open loop: %d log lines for %d clocks" % (len(log), len(lines)))
        return
    first = [row[0] for row in log]
    out_mu = [row[1] for row in log]
    out_tau = [row[2] for row in log]
    out_word = [row[3] for row in log]

    # Model dumps
    averager = tm.Averager()
    dumps = []
    for rec in records:
        value = tm.block_sum(rec["x"], rec["y"], rec["window"])
        total = averager.block(value, rec["valid"], rec["avg_log2"])
        if total is not None:
            dumps.append((rec["clock"], tm.angle_to_tau(total.real, total.imag), rec["tau"]))

    # Latency from the last word of a dump to tau, the one lag that fits every clock
    best = None
    for lag in range(1, 100):
        expect = expected_tau(dumps, lag, len(log))
        bad = sum(abs(wrap(out_tau[t] - expect[t])) > TAU_TOL_LSB for t in range(len(log)))
        if best is None or bad < best[1]:
            best = (lag, bad, expect)
    lag, bad, expect = best
    print("open loop: %d dumps, tau follows the model %d clocks after a dump's last word, "
          "%d clocks outside %d LSB" % (len(dumps), lag, bad, TAU_TOL_LSB))
    if bad:
        t = next(t for t in range(len(log)) if abs(wrap(out_tau[t] - expect[t])) > TAU_TOL_LSB)
        errors.append("open loop clock %d: tau %d, model %d" % (t, out_tau[t], expect[t]))

    # Model against the applied delay
    print("segment  applied tau  model tau (mean of dumps)  RTL tau at the segment end")
    for seg, params in enumerate(SEGMENTS):
        seg_dumps = [d for d in dumps if records_segment(records, d[0]) == seg]
        est = np.mean([d[1] for d in seg_dumps]) / 32768.0
        end_clock = max(d[0] for d in seg_dumps) + lag
        print("%7d  %11.3f  %25.4f  %26.4f" % (seg, params[0], est, out_tau[min(end_clock, len(log) - 1)] / 32768.0))
        if abs(est - params[0]) > TAU_MEAN_TOL:
            errors.append("segment %d: mean model tau %.4f against applied %.4f" % (seg, est, params[0]))
        for d in seg_dumps:
            if abs(d[1] / 32768.0 - params[0]) > TAU_DUMP_TOL:
                errors.append("segment %d: model tau %.4f against applied %.4f"
                              % (seg, d[1] / 32768.0, params[0]))
                break

    # mu from the next block boundary, 0 with feed-forward off
    mu_bad = 0
    for t in range(len(log) - 1):
        cfg = lines[t][2]
        if first[t]:
            want = tm.tau_to_mu(out_tau[t]) if (cfg >> 24) & 1 else 0
        else:
            want = out_mu[t]
        if out_mu[t + 1] != want:
            mu_bad += 1
            if mu_bad == 1:
                errors.append("open loop clock %d: mu %d, expected %d" % (t + 1, out_mu[t + 1], want))
    words = set(out_word)
    print("open loop: mu mismatches %d, synthesizer words seen %s" % (mu_bad, sorted(words)))
    if words != {fc.SYNTH_MID}:
        errors.append("open loop: synthesizer word left mid-scale with the loop off")


def records_segment(records, clock):
    for rec in records:
        if rec["clock"] == clock:
            return rec["segment"]
    return -1


def wrap(delta):
    return ((delta + 32768) % 65536) - 32768


def expected_tau(dumps, lag, length):
    expect = [0] * length
    value = 0
    index = 0
    for t in range(length):
        while index < len(dumps) and dumps[index][0] + lag <= t:
            value = dumps[index][1]
            index += 1
        expect[t] = value
    return expect


def check_closed(out_dir, errors):
    with open(out_dir + "/ted_closed_out.txt") as handle:
        rows = [line.split() for line in handle if line.strip()]
    if len(rows) != CL_BLOCKS:
        errors.append("closed loop: %d log lines for %d blocks" % (len(rows), CL_BLOCKS))
        return
    phi = np.array([float(r[1]) for r in rows])
    tau = np.array([int(r[2]) for r in rows]) / 32768.0
    word = np.array([int(r[3]) for r in rows])
    mu = np.array([int(r[4]) for r in rows]) / 2048.0
    settled = slice(int(CL_SETTLED * CL_BLOCKS), CL_BLOCKS)
    want_word = fc.SYNTH_MID + CL_DRIFT * 2 ** 30 / 128
    print("closed loop: %d blocks, drift %.3g samples per clock word, upstream delay %d blocks"
          % (CL_BLOCKS, CL_DRIFT, CL_UPSTREAM))
    for start in range(0, CL_BLOCKS, CL_BLOCKS // 12):
        print("  block %5d  phi %+.4f  tau %+.4f  mu %+.4f  word 0x%04x"
              % (start, phi[start], tau[start], mu[start], word[start]))
    print("settled: mean tau %+.5f, max |phi| %.4f, mean word %.1f (offset needs %.1f), "
          "word range 0x%04x..0x%04x" % (tau[settled].mean(), np.abs(phi[settled]).max(),
                                          word[settled].mean(), want_word, word.min(), word.max()))
    if word.min() == 0 or word.max() == 0xFFFF:
        errors.append("closed loop: synthesizer word saturated")
    if abs(tau[settled].mean()) > CL_TAU_MEAN_MAX:
        errors.append("closed loop: settled mean tau %.4f" % tau[settled].mean())
    if np.abs(phi[settled]).max() > CL_PHI_MAX:
        errors.append("closed loop: settled |phi| reaches %.4f" % np.abs(phi[settled]).max())
    if abs(word[settled].mean() - want_word) > CL_WORD_TOL * abs(want_word - fc.SYNTH_MID):
        errors.append("closed loop: settled word %.1f, offset needs %.1f" % (word[settled].mean(), want_word))


def check(out_dir):
    errors = []
    check_open(out_dir, errors)
    check_closed(out_dir, errors)
    for line in errors[:20]:
        print("ERROR: " + line)
    if errors:
        print("ted N=%d: FAIL (%d errors)" % (POINTS, len(errors)))
        sys.exit(1)
    print("ted N=%d: PASS" % POINTS)
    sys.exit(0)


if __name__ == "__main__":
    if len(sys.argv) != 4 or sys.argv[1] not in ("gen", "check") or int(sys.argv[3]) not in CL_BUILDS:
        print("usage: ted_test.py gen|check DIR POINTS (1024 or 256)")
        sys.exit(2)
    configure(int(sys.argv[3]))
    if sys.argv[1] == "gen":
        gen(sys.argv[2])
    else:
        check(sys.argv[2])

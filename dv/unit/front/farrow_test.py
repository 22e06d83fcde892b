#!/usr/bin/env python3
# ============================================================================
# farrow_test.py
# Farrow stimulus, expected results and checks
# ============================================================================
"""gen DIR writes the stimulus, check DIR compares the testbench output with
the bit-exact model and with an ideal fractional delay."""

import sys

import numpy as np

import front_common as fc
import farrow_model as fm

SEED = 41
WORDS_PER_SEGMENT = 32
BLOCK_WORDS = 4
LEAD_WORDS = 2
FLUSH_WORDS = 12
LATENCY = 8
SCALE = 6000.0
SQNR_MIN_DB = 40.0

# (mu on the sideband, force enable, forced mu, valid fraction)
SEGMENTS = [
    (0, 0, 0, 1.0),
    (512, 0, 0, 1.0),
    (-512, 0, 0, 1.0),
    (1024, 0, 0, 1.0),
    (-1024, 0, 0, 1.0),
    (758, 0, 0, 1.0),
    (-253, 0, 0, 1.0),
    (1536, 0, 0, 1.0),
    (-2048, 0, 0, 1.0),
    (-300, 1, 700, 1.0),
    (100, 1, -1300, 1.0),
    (614, 0, 0, 0.75),
]


def build():
    rng = np.random.default_rng(SEED)
    data_words = WORDS_PER_SEGMENT * len(SEGMENTS)
    samples = data_words * fc.LANES
    sig_x, spec_x, freq = fc.shaped_signal(rng, samples)
    sig_y, spec_y, _ = fc.shaped_signal(rng, samples, order=16)
    words = []
    for seg, (mu, force_en, force_mu, valid_frac) in enumerate(SEGMENTS):
        for w in range(WORDS_PER_SEGMENT):
            first = int(w % BLOCK_WORDS == 0)
            valid = int(rng.random() < valid_frac)
            words.append({"segment": seg, "mu": mu, "force_en": force_en, "force_mu": force_mu,
                          "valid": valid, "first": first})
    return rng, words, (sig_x, spec_x), (sig_y, spec_y), freq


def quantize(sig):
    return (np.round(sig.real * SCALE).astype(np.int64), np.round(sig.imag * SCALE).astype(np.int64))


def gen(out_dir):
    rng, words, (sig_x, _), (sig_y, _), _ = build()
    xr, xi = quantize(sig_x)
    yr, yi = quantize(sig_y)
    zero = np.zeros(fc.LANES, np.int64)
    lines = []
    idle = {"mu": 0, "force_en": 0, "force_mu": 0, "valid": 0, "first": 0}
    stream = [idle] * LEAD_WORDS + words + [idle] * FLUSH_WORDS
    for index, word in enumerate(stream):
        data_index = index - LEAD_WORDS
        if 0 <= data_index < len(words):
            sl = slice(data_index * fc.LANES, (data_index + 1) * fc.LANES)
            parts = (xr[sl], xi[sl], yr[sl], yi[sl])
        else:
            parts = (zero, zero, zero, zero)
        side = fc.random_side(rng, word["valid"], word["first"], word["mu"])
        cfg = (word["force_en"] << 12) | (word["force_mu"] & 0xFFF)
        lines.append("%09x %04x %s %s" % (side, cfg, fc.pack_cpx_word(parts[0], parts[1]),
                                          fc.pack_cpx_word(parts[2], parts[3])))
    with open(out_dir + "/farrow_in.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_lines(path, fields):
    with open(path) as handle:
        return [line.split() for line in handle if len(line.split()) == fields]


def check(out_dir):
    _, words, (sig_x, spec_x), (sig_y, spec_y), freq = build()
    inputs = read_lines(out_dir + "/farrow_in.txt", 4)
    outputs = read_lines(out_dir + "/farrow_out.txt", 4)
    errors = []
    if len(outputs) != len(inputs):
        errors.append("output has %d words, input %d" % (len(outputs), len(inputs)))
        report(errors)

    # Sideband, clamp pulse and word count
    in_side = [int(f[0], 16) for f in inputs]
    out_side = [int(f[0], 16) for f in outputs]
    out_clamp = [int(f[1], 16) for f in outputs]
    word_mu = []
    expect_clamp = []
    for line, side in zip(inputs, in_side):
        cfg = int(line[1], 16)
        fields = fc.unpack_side(side)
        force_mu = cfg & 0xFFF
        force_mu = force_mu - 4096 if force_mu >= 2048 else force_mu
        select = force_mu if cfg >> 12 else fields["mu"]
        mu, clamped = fm.clamp_mu(select)
        word_mu.append(mu)
        expect_clamp.append(int(clamped and fields["first"] and fields["valid"]))
    for t in range(len(outputs)):
        want_side = in_side[t - LATENCY] if t >= LATENCY else 0
        want_clamp = expect_clamp[t - LATENCY] if t >= LATENCY else 0
        if out_side[t] != want_side:
            errors.append("clock %d: side %09x, expected %09x" % (t, out_side[t], want_side))
        if out_clamp[t] != want_clamp:
            errors.append("clock %d: clamp %d, expected %d" % (t, out_clamp[t], want_clamp))
    valid_in = sum(fc.unpack_side(s)["valid"] for s in in_side)
    valid_out = sum(fc.unpack_side(s)["valid"] for s in out_side)
    clamps = sum(out_clamp)
    if valid_in != valid_out:
        errors.append("valid words in %d, out %d" % (valid_in, valid_out))

    # Bit-exact data against the model
    def stream(column, part):
        values = [fc.unpack_cpx_word(f[column], fc.LANES)[part] for f in inputs]
        return np.concatenate(values)

    count = len(inputs)
    got = {}
    for name, column, part in (("xr", 2, 0), ("xi", 2, 1), ("yr", 3, 0), ("yi", 3, 1)):
        expect = fm.farrow_stream(stream(column, part), word_mu)
        actual = np.concatenate([fc.unpack_cpx_word(outputs[t][column], fc.LANES)[part]
                                 for t in range(LATENCY, count)])
        expect = expect[:len(actual)]
        # The first words after reset come from uninitialized data registers
        skip = LEAD_WORDS * fc.LANES
        bad = np.nonzero(actual[skip:] != expect[skip:])[0]
        if len(bad):
            first_bad = bad[0] + skip
            errors.append("%s: %d samples differ from the model, first at word %d sample %d "
                          "(%d, expected %d)" % (name, len(bad), first_bad // fc.LANES,
                                                 first_bad % fc.LANES, actual[first_bad],
                                                 expect[first_bad]))
        got[name] = actual

    # Ideal fractional delay of the band-limited signal, per segment
    out_x = (got["xr"] + 1j * got["xi"]) / SCALE
    out_y = (got["yr"] + 1j * got["yi"]) / SCALE
    print("segment  mu(sample)  clamped  SQNR X (dB)  SQNR Y (dB)")
    for seg, (mu, force_en, force_mu, _) in enumerate(SEGMENTS):
        applied, _ = fm.clamp_mu(force_mu if force_en else mu)
        ideal_x = fc.delayed(spec_x, freq, applied / 2048.0)
        ideal_y = fc.delayed(spec_y, freq, applied / 2048.0)
        start = (LEAD_WORDS + seg * WORDS_PER_SEGMENT) * fc.LANES + 2
        stop = (LEAD_WORDS + (seg + 1) * WORDS_PER_SEGMENT) * fc.LANES - 2
        ref = slice(start - LEAD_WORDS * fc.LANES, stop - LEAD_WORDS * fc.LANES)
        sx = fc.sqnr_db(ideal_x[ref], out_x[start:stop])
        sy = fc.sqnr_db(ideal_y[ref], out_y[start:stop])
        print("%7d  %10.4f  %7s  %11.1f  %11.1f" % (seg, applied / 2048.0,
                                                    "yes" if applied != (force_mu if force_en else mu) else "no",
                                                    sx, sy))
        if min(sx, sy) < SQNR_MIN_DB:
            errors.append("segment %d: SQNR %.1f dB below %.1f dB" % (seg, min(sx, sy), SQNR_MIN_DB))
    print("valid words in %d, out %d, clamp pulses %d (expected %d)"
          % (valid_in, valid_out, clamps, sum(expect_clamp)))
    report(errors)


def report(errors):
    for line in errors[:20]:
        print("ERROR: " + line)
    if errors:
        print("farrow: FAIL (%d errors)" % len(errors))
        sys.exit(1)
    print("farrow: PASS")
    sys.exit(0)


if __name__ == "__main__":
    if len(sys.argv) != 3 or sys.argv[1] not in ("gen", "check"):
        print("usage: farrow_test.py gen|check DIR")
        sys.exit(2)
    if sys.argv[1] == "gen":
        gen(sys.argv[2])
    else:
        check(sys.argv[2])

#!/usr/bin/env python3
# ============================================================================
# adc_test.py
# ADC interface stimulus, expected results and checks
# ============================================================================
"""gen DIR writes the stimulus, check DIR checks the testbench output.

Phase A runs with every loop off and random lane deskews: each output sample
must be exactly 16 times the deskewed code, with rejected words entering as
zeros. Phase B applies DC offsets, gain imbalance between and within the
polarizations, quadrature skew and lane skew to a shaped signal, lets the
loops converge, sends a burst of rejected words carrying random codes, and
checks that the corrections hold across it.

gen-reset DIR and check-reset DIR run a separate phase with the loops off in
which the channel is reset twice while accepted words keep arriving: for six
words, then for one.

gen-loop-reset DIR and check-loop-reset DIR converge the loops away from their
reset states, reset the unit in several ways and check that the words after
each release leave exactly as from the reset state.

gen-deskew DIR and check-deskew DIR repeat phase A with fixed deskews of 16
samples and more, for a build narrower than 128 samples a clock. Every mode
takes the samples per clock of the build as an optional last argument."""

import os
import sys

import numpy as np

import front_common as fc

SEED = int(os.environ.get("ADC_SEED", "17"))
SAMPLES = fc.LANES
LATENCY = 10
LEAD_WORDS = 12

# Phase A
A_WORDS = 400
A_INVALID = 0.1

# Phase B
B_CONVERGE = 8500
B_BURST = 300
B_AFTER = 6100
B_MEASURE = 6000         # level windows before and after the burst
B_EDGE = 200             # hold windows next to the burst
B_DESKEW = (5, 93, 127, 40)
B_AMPL = (30.0, 35.0)                 # rms code per component, X and Y
B_Q_GAIN = (0.85, 1.15)               # Q lane gain relative to I
B_Q_SKEW_DEG = (8.0, -5.0)            # quadrature phase error
B_DC = (6.0, -4.0, -9.0, 3.0)         # codes, XI XQ YI YQ
B_TARGET = 2048
B_SHIFT = {"dc": 9, "gain": 7, "iq": 8}

# Checks on phase B
DC_MAX = 0.01            # |mean| relative to the component rms
POWER_TOL = 0.03         # mean |s|^2 relative to gain_target * 2^10
SKEW_MAX = 0.01          # Q leakage of I and I leakage of Q, radians
BALANCE_TOL = 0.01       # Q gain over I gain, minus one
SNR_MIN_DB = 32.0        # residual of the fit, 8-bit codes near 30 rms
HOLD_TOL = 0.01          # scale and DC change across the rejected burst


# Deskew phases, delays of a word and more at 16 samples a clock
D_DESKEWS = ((16, 20, 127, 93), (31, 32, 47, 111), (112, 64, 17, 126))

# Reset phase
R_DESKEW = (37, 5, 127, 90)
R_WORDS = 200
R_HOLDS = ((LEAD_WORDS + 60, 6), (LEAD_WORDS + 130, 1))    # first word in reset, words held


def cfg_line(deskew, dc_en, gain_en, iq_en, shifts, target):
    packed = 0
    for lane in range(4):
        packed |= (deskew[lane] & 0x7F) << (7 * lane)
    return "C %07x %d %d %d %x %x %x %04x" % (packed, dc_en, gain_en, iq_en, shifts["dc"],
                                            shifts["gain"], shifts["iq"], target)


def data_line(rng, lanes_codes, valid, first):
    side = fc.random_side(rng, valid, first, rng.integers(-2048, 2048))
    text = "".join(fc.pack_codes(lanes_codes[lane]) for lane in reversed(range(4)))
    return "D %09x %s" % (side, text), side


def phase_a(rng, deskew=None):
    if deskew is None:
        deskew = [int(v) for v in rng.integers(0, 128, 4)]
        deskew[0] = 0
        deskew[int(rng.integers(1, 4))] = 127
    deskew = list(deskew)
    lines = ["R", cfg_line(deskew, 0, 0, 0, {"dc": 3, "gain": 3, "iq": 3}, B_TARGET)]
    codes = rng.integers(-128, 128, (A_WORDS + LEAD_WORDS, 4, SAMPLES))
    valid = (rng.random(A_WORDS + LEAD_WORDS) > A_INVALID).astype(int)
    valid[:LEAD_WORDS] = 0
    for w in range(A_WORDS + LEAD_WORDS):
        line, _ = data_line(rng, codes[w], valid[w], int(w % 4 == 0))
        lines.append(line)
    return lines, {"deskew": deskew, "codes": codes, "valid": valid}


def phase_b_signal(rng, words=LEAD_WORDS + B_CONVERGE + B_BURST + B_AFTER):
    samples = words * SAMPLES + 256
    truth = []
    lanes = np.zeros((4, samples))
    for pol in range(2):
        sig, _, _ = fc.shaped_signal(rng, samples, order=16 if pol else 4)
        truth.append(sig)
        amp = B_AMPL[pol] * np.sqrt(2)
        skew = np.deg2rad(B_Q_SKEW_DEG[pol])
        lanes[2 * pol] = amp * sig.real + B_DC[2 * pol]
        lanes[2 * pol + 1] = amp * B_Q_GAIN[pol] * (np.cos(skew) * sig.imag + np.sin(skew) * sig.real) \
            + B_DC[2 * pol + 1]
    codes_stream = np.clip(np.round(lanes), -128, 127).astype(int)
    return words, truth, codes_stream


def phase_b(rng):
    words, truth, stream = phase_b_signal(rng)
    lines = ["R", cfg_line(B_DESKEW, 1, 1, 1, B_SHIFT, B_TARGET)]
    valid = np.ones(words, int)
    valid[:LEAD_WORDS] = 0
    valid[LEAD_WORDS + B_CONVERGE:LEAD_WORDS + B_CONVERGE + B_BURST] = 0
    for w in range(words):
        codes = np.zeros((4, SAMPLES), int)
        for lane in range(4):
            # Lane l arrives early by its deskew, so the delay lines it up
            start = w * SAMPLES + B_DESKEW[lane]
            codes[lane] = stream[lane, start:start + SAMPLES]
        if not valid[w]:
            codes = rng.integers(-128, 128, (4, SAMPLES))
        line, _ = data_line(rng, codes, valid[w], int(w % 4 == 0))
        lines.append(line)
    return lines, {"valid": valid, "truth": truth}


def phase_reset(rng):
    """Valid words throughout, with the reset held over the words of R_HOLDS."""
    lines = ["R", cfg_line(R_DESKEW, 0, 0, 0, {"dc": 3, "gain": 3, "iq": 3}, B_TARGET)]
    words = LEAD_WORDS + R_WORDS
    codes = rng.integers(-128, 128, (words, 4, SAMPLES))
    valid = np.ones(words, int)
    valid[:LEAD_WORDS] = 0
    in_reset = np.zeros(words, bool)
    holds = dict(R_HOLDS)
    for w in range(words):
        if w in holds:
            lines.append("H %d" % holds[w])
            in_reset[w:w + holds[w]] = True
        line, _ = data_line(rng, codes[w], valid[w], int(w % 4 == 0))
        lines.append(line)
    return lines, {"codes": codes, "valid": valid, "in_reset": in_reset}

# Loop reset phase: converge, reset, then words that hold the loops still
L_DESKEW = (37, 5, 127, 90)
L_SHIFT = {"dc": 6, "gain": 6, "iq": 6}
L_CONVERGE = 1200
L_AFTER = 150
L_FIT_WORDS = 300
L_LEVEL = 64
# Reset variants: name, idle words before, stopped clock, rising edges in reset,
# configuration change in reset
L_VARIANTS = (("alone", 40, False, 3, False),
              ("traffic, several clocks", 0, False, 6, False),
              ("traffic, one clock", 0, False, 1, False),
              ("traffic, change in reset", 0, False, 2, True),
              ("clock stopped, one edge", 0, True, 1, False),
              ("clock stopped, five edges", 0, True, 5, False))
# Converged states must be this far from the reset states
L_AWAY = {"gain": 0.2, "rho": 0.05, "beta": 0.05, "dc": 2.0}


def hold_pattern(count):
    """Deskewed lane streams on which every loop update is zero.

    From the reset state a code c leaves as 16 c, so codes of +-64 on every
    lane give I^2 + Q^2 = 2^21 = gain_target * 2^10 at the default target and
    I^2 = Q^2 at every sample. Each lane is a period-4 square wave with zero
    mean over any whole word, and Q trails I by one sample, so I * Q
    alternates in sign with the sample parity and sums to zero over the
    statistics positions, which hold as many even as odd samples."""
    base = np.array([1, 1, -1, -1])
    lag = np.array([-1, 1, 1, -1])
    reps = -(-count // 4)
    i_lane = np.tile(base, reps)[:count]
    q_lane = np.tile(lag, reps)[:count]
    return L_LEVEL * np.stack([i_lane, q_lane, -q_lane, i_lane])


def phase_loop_reset(rng):
    """Per variant: converge on an impaired signal, reset, then hold words."""
    lines = ["R", cfg_line(L_DESKEW, 1, 1, 1, L_SHIFT, B_TARGET)]
    segments = []
    words = LEAD_WORDS
    for _, idle, _, edges, _ in L_VARIANTS:
        segments.append((words, idle, edges))
        words += L_CONVERGE + idle + edges + L_AFTER

    # Rejected words at the end carry the last hold words to the output
    words += LATENCY + 2
    stream_words = words + 2
    _, truth, impaired = phase_b_signal(rng, stream_words)
    hold = hold_pattern(stream_words * SAMPLES + 128)

    valid = np.ones(words, int)
    valid[:LEAD_WORDS] = 0
    in_reset = np.zeros(words, bool)
    source = np.zeros(words, int)      # 0 idle, 1 impaired, 2 hold pattern
    raw = np.zeros((words, 4, SAMPLES), int)
    for w in range(words):
        for lane in range(4):
            start = w * SAMPLES + L_DESKEW[lane]
            raw[w, lane] = impaired[lane, start:start + SAMPLES]
    valid[-(LATENCY + 2):] = 0
    marks = {}
    for (start, idle, edges), variant in zip(segments, L_VARIANTS):
        stop = start + L_CONVERGE
        source[start:stop] = 1
        valid[stop:stop + idle] = 0
        raw[stop:stop + idle] = rng.integers(-128, 128, (idle, 4, SAMPLES))
        reset_at = stop + idle
        in_reset[reset_at:reset_at + edges] = True
        after = reset_at + edges + L_AFTER
        source[reset_at:after] = 2
        for w in range(reset_at, after):
            for lane in range(4):
                begin = w * SAMPLES + L_DESKEW[lane]
                raw[w, lane] = hold[lane, begin:begin + SAMPLES]
        marks[reset_at] = variant
    starts = {start for start, _, _ in segments}
    for w in range(words):
        if w in starts:
            lines.append(cfg_line(L_DESKEW, 1, 1, 1, L_SHIFT, B_TARGET))
        stopped = False
        if w in marks:
            _, _, stopped, edges, change = marks[w]
            if not stopped:
                lines.append("H %d" % edges)
            if change:
                lines.append(cfg_line(L_DESKEW, 1, 1, 1, {"dc": 7, "gain": 8, "iq": 7}, B_TARGET))
        line, _ = data_line(rng, raw[w], valid[w], int(w % 4 == 0))
        lines.append(line)

        # The stopped clock comes after the word line, because that word is
        # taken at the first rising edge after the clock restarts
        if stopped:
            lines.append("S 203")
            if edges > 1:
                lines.append("H %d" % (edges - 1))
    return lines, {"codes": raw, "valid": valid, "in_reset": in_reset, "source": source,
                   "segments": segments, "truth": truth}


def check_reset(phase_in, phase_out, info, errors):
    """Words in reset are not accepted and enter as zeros, words in flight are dropped.

    Word k is taken at the rising edge after its line. A reset asserted after
    output line r drops every word whose output line falls after r, so the
    words k with r - LATENCY < k < r never reach the output. Their data and the
    data of the word after each of them are not specified and are skipped."""
    words = len(phase_in)
    if len(phase_out) != words:
        errors.append("reset phase: %d output words for %d input words" % (len(phase_out), words))
        return
    in_reset = info["in_reset"]
    accepted = (info["valid"] == 1) & ~in_reset
    starts = [w for w in range(words) if in_reset[w] and (w == 0 or not in_reset[w - 1])]
    dropped = np.zeros(words, bool)
    for r in starts:
        dropped[max(0, r - LATENCY + 1):r] = True
    skip = dropped | np.concatenate([[False], dropped[:-1]])

    # Sideband: exact for words that reach the output, valid low for the rest
    side_errors = 0
    for t in range(LATENCY, words):
        k = t - LATENCY
        got = int(phase_out[t][0], 16)
        if accepted[k] and not dropped[k]:
            want = int(phase_in[k][0], 16)
            bad = got != want
        else:
            bad = fc.unpack_side(got)["valid"] != 0
        if bad:
            side_errors += 1
            if side_errors == 1:
                errors.append("reset phase output %d (input word %d): side %09x, accepted %d, dropped %d"
                              % (t, k, got, accepted[k], dropped[k]))

    # Data: 16 times the deskewed code, with every word not accepted as zeros
    codes = info["codes"] * accepted[:, None, None]
    stream = codes.transpose(1, 0, 2).reshape(4, -1)
    out = outputs_of(phase_out)
    counts = {"in reset": 0, "first accepted after reset": 0, "other": 0}
    first_bad = {}
    firsts = {w for w in range(1, words) if accepted[w] and in_reset[w - 1]}
    for lane in range(4):
        delayed = np.concatenate([np.zeros(R_DESKEW[lane], int), stream[lane]])[:stream.shape[1]]
        expect = 16 * delayed.reshape(words, SAMPLES)
        for t in range(LATENCY + 2, words):
            k = t - LATENCY
            if skip[k]:
                continue
            bad = np.flatnonzero(out[lane][t] != expect[k])
            if len(bad) == 0:
                continue
            kind = "in reset" if in_reset[k] else "first accepted after reset" if k in firsts else "other"
            counts[kind] += len(bad)
            if kind not in first_bad:
                j = bad[0]
                first_bad[kind] = ("word %d lane %d sample %d: %d, expected %d"
                                   % (k, lane, j, out[lane][t][j], expect[k][j]))
    for kind, count in counts.items():
        if count:
            errors.append("reset phase, %s: %d samples differ, first %s" % (kind, count, first_bad[kind]))
    print("reset phase: deskew %s, holds %s, %d words dropped in flight, sample mismatches %s"
          % (list(R_DESKEW), list(R_HOLDS), int(np.sum(dropped)), counts))


def fit_states(out, codes, words):
    """Loop states from an affine fit of the outputs on the deskewed codes.

    I = g (c_I - dc_I) and Q = beta g (c_Q - dc_Q) - beta rho g (c_I - dc_I),
    so the fit gives g, rho, beta and both DC levels of a polarization."""
    states = {}
    for pol in range(2):
        c_i = codes[words, 2 * pol].ravel().astype(float)
        c_q = codes[words, 2 * pol + 1].ravel().astype(float)
        o_i = out[2 * pol][words + LATENCY].ravel().astype(float)
        o_q = out[2 * pol + 1][words + LATENCY].ravel().astype(float)
        ones = np.ones(len(c_i))
        a_i, off_i = np.linalg.lstsq(np.stack([c_i, ones], 1), o_i, rcond=None)[0]
        b_q, b_i, off_q = np.linalg.lstsq(np.stack([c_q, c_i, ones], 1), o_q, rcond=None)[0]
        beta = b_q / a_i
        rho = -b_i / b_q
        dc_i = -off_i / a_i
        states[pol] = {"gain": a_i, "rho": rho, "beta": beta, "dc_i": dc_i,
                       "dc_q": rho * dc_i - off_q / b_q}
    return states


def check_loop_reset(phase_in, phase_out, info, errors):
    """Converged loops, reset in several ways, then words that hold the loops.

    Before each reset the loop states fitted from the outputs must lie away
    from the reset states. From the first word in reset to the end of the
    hold words the model is the reset state, so every word that is not
    dropped in flight must leave as 16 times its deskewed code, with the words
    taken in reset as zeros."""
    words = len(phase_in)
    if len(phase_out) != words:
        errors.append("loop reset phase: %d output words for %d input words" % (len(phase_out), words))
        return
    in_reset = info["in_reset"]
    accepted = (info["valid"] == 1) & ~in_reset
    starts = [w for w in range(1, words) if in_reset[w] and not in_reset[w - 1]]
    if len(starts) != len(L_VARIANTS):
        errors.append("loop reset phase: %d resets for %d variants" % (len(starts), len(L_VARIANTS)))
        return
    dropped = np.zeros(words, bool)
    for r in starts:
        dropped[max(0, r - LATENCY + 1):r] = True
    skip = dropped | np.concatenate([[False], dropped[:-1]])

    # Sideband of every word
    side_errors = 0
    for t in range(LATENCY, words):
        k = t - LATENCY
        got = int(phase_out[t][0], 16)
        if accepted[k] and not dropped[k]:
            bad = got != int(phase_in[k][0], 16)
        else:
            bad = fc.unpack_side(got)["valid"] != 0
        if bad:
            side_errors += 1
            if side_errors == 1:
                errors.append("loop reset phase output %d (input word %d): side %09x, accepted %d, dropped %d"
                              % (t, k, got, accepted[k], dropped[k]))

    out = outputs_of(phase_out)
    codes = info["codes"] * accepted[:, None, None]
    stream = codes.transpose(1, 0, 2).reshape(4, -1)
    expect = np.stack([16 * np.concatenate([np.zeros(L_DESKEW[lane], int), stream[lane]])
                       [:stream.shape[1]].reshape(words, SAMPLES) for lane in range(4)])
    deskewed = info["codes"].transpose(1, 0, 2).reshape(4, -1)
    deskewed = np.stack([np.concatenate([np.zeros(L_DESKEW[lane], int), deskewed[lane]])
                         [:deskewed.shape[1]].reshape(words, SAMPLES) for lane in range(4)], 1)

    print("loop reset phase: deskew %s, shifts %s, %d words" % (list(L_DESKEW), L_SHIFT, words))
    print("variant                       pol  gain    rho      beta    dc_i    dc_q   checked  mismatches")
    for (start, idle, edges), variant, r in zip(info["segments"], L_VARIANTS, starts):
        name = variant[0]
        fit_words = np.arange(start + L_CONVERGE - L_FIT_WORDS, start + L_CONVERGE)
        states = fit_states(out, deskewed, fit_words)

        # Words from the reset to the end of the hold words
        stop = r + edges + L_AFTER
        checked = [k for k in range(r, stop) if not skip[k]]
        mismatches = 0
        first_bad = None
        for k in checked:
            for lane in range(4):
                bad = np.flatnonzero(out[lane][k + LATENCY] != expect[lane][k])
                if len(bad) and first_bad is None:
                    j = bad[0]
                    where = "in reset" if in_reset[k] else "first clock after release" \
                        if in_reset[k - 1] else "%d words after release" % (k - r - edges)
                    first_bad = ("word %d (%s) lane %d sample %d: %d, expected %d"
                                 % (k, where, lane, j, out[lane][k + LATENCY][j], expect[lane][k][j]))
                mismatches += len(bad)
        if not accepted[r + edges]:
            errors.append("%s: the word in the first clock after release was not accepted" % name)
        for pol in range(2):
            m = states[pol]
            print("%-28s  %s   %6.2f  %+.4f  %.4f  %+6.2f  %+6.2f  %s"
                  % (name, "XY"[pol], m["gain"], m["rho"], m["beta"], m["dc_i"], m["dc_q"],
                     "%5d    %d" % (len(checked), mismatches) if pol == 0 else ""))
            away = {"gain": abs(m["gain"] / 16 - 1), "rho": abs(m["rho"]), "beta": abs(m["beta"] - 1),
                    "dc": min(abs(m["dc_i"]), abs(m["dc_q"]))}
            for loop, distance in away.items():
                if distance < L_AWAY[loop]:
                    errors.append("%s pol %s: %s loop only %.3f from its reset state before the reset"
                                  % (name, "XY"[pol], loop, distance))
        if mismatches:
            errors.append("%s: %d samples differ from the reset state, first %s" % (name, mismatches, first_bad))


def gen_single(out_dir, phase, seed_offset):
    lines, _ = phase(np.random.default_rng(SEED + seed_offset))
    with open(out_dir + "/adc_in.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")


def check_single_run(out_dir, phase, seed_offset, check_phase):
    _, info = phase(np.random.default_rng(SEED + seed_offset))
    ins = read_phases(out_dir + "/adc_in.txt")
    outs = read_outputs(out_dir + "/adc_out.txt")
    errors = []
    if len(ins) != 1 or len(outs) != 1:
        errors.append("expected one phase in and out, got %d and %d" % (len(ins), len(outs)))
        report(errors)
    check_phase(ins[0], outs[0], info, errors)
    report(errors)


def gen(out_dir):
    rng = np.random.default_rng(SEED)
    lines_a, _ = phase_a(rng)
    lines_b, _ = phase_b(rng)
    with open(out_dir + "/adc_in.txt", "w") as handle:
        handle.write("\n".join(lines_a + lines_b) + "\n")


def gen_deskew(out_dir):
    rng = np.random.default_rng(SEED + 2)
    lines = []
    for deskew in D_DESKEWS:
        lines += phase_a(rng, deskew)[0]
    with open(out_dir + "/adc_in.txt", "w") as handle:
        handle.write("\n".join(lines) + "\n")


def check_deskew(out_dir):
    rng = np.random.default_rng(SEED + 2)
    infos = [phase_a(rng, deskew)[1] for deskew in D_DESKEWS]
    ins = read_phases(out_dir + "/adc_in.txt")
    outs = read_outputs(out_dir + "/adc_out.txt")
    errors = []
    if len(ins) != len(infos) or len(outs) != len(infos):
        errors.append("expected %d phases in and out, got %d and %d" % (len(infos), len(ins), len(outs)))
        report(errors)
    print("samples per clock %d" % SAMPLES)
    for phase_in, phase_out, info in zip(ins, outs, infos):
        check_a(phase_in, phase_out, info["deskew"], errors)
    report(errors)


def read_phases(path):
    """Split a file of R, C and D lines into phases of D lines."""
    phases = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "R":
                phases.append([])
            elif fields[0] == "D":
                phases[-1].append(fields[1:])
    return phases


def read_outputs(path):
    phases = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "R":
                phases.append([])
            elif fields[0] == "O":
                phases[-1].append(fields[1:])
    return phases


def unpack_codes(text):
    raw = bytes.fromhex(text)
    values = np.frombuffer(raw, dtype=np.int8).astype(int)
    # Most significant byte first: lane 3 sample 127 down to lane 0 sample 0
    return values[::-1].reshape(4, SAMPLES)


def outputs_of(phase_out):
    x = np.array([fc.unpack_cpx_word(f[1], SAMPLES) for f in phase_out])
    y = np.array([fc.unpack_cpx_word(f[2], SAMPLES) for f in phase_out])
    # lanes XI, XQ, YI, YQ, each words x samples
    return np.stack([x[:, 0, :], x[:, 1, :], y[:, 0, :], y[:, 1, :]])


def check_side(name, phase_in, phase_out, errors):
    if len(phase_out) != len(phase_in):
        errors.append("%s: %d output words for %d input words" % (name, len(phase_out), len(phase_in)))
        return
    for t in range(len(phase_out)):
        want = int(phase_in[t - LATENCY][0], 16) if t >= LATENCY else 0
        got = int(phase_out[t][0], 16)
        if got != want:
            errors.append("%s clock %d: side %09x, expected %09x" % (name, t, got, want))
            return


def check_a(phase_in, phase_out, deskew, errors):
    check_side("phase A", phase_in, phase_out, errors)
    codes = np.array([unpack_codes(f[1]) for f in phase_in])           # words x lanes x samples
    valid = np.array([fc.unpack_side(int(f[0], 16))["valid"] for f in phase_in])
    codes = codes * valid[:, None, None]
    stream = codes.transpose(1, 0, 2).reshape(4, -1)
    out = outputs_of(phase_out)
    words = len(phase_in)
    mismatches = 0
    for lane in range(4):
        delayed = np.concatenate([np.zeros(deskew[lane], int), stream[lane]])[:stream.shape[1]]
        expect = 16 * delayed.reshape(words, SAMPLES)
        got = out[lane][LATENCY:]
        want = expect[:words - LATENCY]
        # The first words after the reset can hold samples of the phase before
        first_word = 1 + -(-127 // SAMPLES)
        bad = np.argwhere(got[first_word:] != want[first_word:])
        if len(bad):
            w, j = bad[0]
            errors.append("phase A lane %d deskew %d: %d samples differ, first word %d sample %d "
                          "(%d, expected %d)" % (lane, deskew[lane], len(bad), w + first_word, j,
                                                 got[w + first_word, j], want[w + first_word, j]))
        mismatches += len(bad)
    print("phase A: deskew %s, %d words, %d rejected, %d sample mismatches"
          % (deskew, words, int(np.sum(valid[LEAD_WORDS:] == 0)), mismatches))


def pol_metrics(i_out, q_out, truth):
    """Affine fit of the output to the transmitted signal.

    [i_out, q_out] = M [re, im] + offset. A perfect correction gives M = c I
    and no offset, so the fit separates the residual DC, gain imbalance and
    quadrature skew from the statistics of the data itself."""
    basis = np.stack([truth.real, truth.imag, np.ones(len(truth))], axis=1)
    fit_i = np.linalg.lstsq(basis, i_out, rcond=None)[0]
    fit_q = np.linalg.lstsq(basis, q_out, rcond=None)[0]
    scale = (fit_i[0] + fit_q[1]) / 2
    resid = np.concatenate([i_out - basis @ fit_i, q_out - basis @ fit_q])
    rms = scale / np.sqrt(2)
    return {
        "dc_i": fit_i[2] / rms, "dc_q": fit_q[2] / rms,
        "power": np.mean(i_out ** 2 + q_out ** 2) / (B_TARGET * 1024.0),
        "leak_i": fit_i[1] / fit_i[0],
        "skew": fit_q[0] / fit_q[1],
        "balance": fit_q[1] / fit_i[0],
        "snr": 10 * np.log10(scale ** 2 / np.mean(resid ** 2) / 2),
        "scale": scale,
    }


def check_b(phase_in, phase_out, truth, errors):
    check_side("phase B", phase_in, phase_out, errors)
    out = outputs_of(phase_out).astype(float)
    burst_start = LEAD_WORDS + B_CONVERGE
    burst_end = burst_start + B_BURST

    # The I/Q loops at shift 8 wander with a correlation time of about 256
    # words, so the levels are measured over windows of many such times, and
    # the hold across the burst over short windows next to it
    level_windows = {
        "converged": (burst_start - B_MEASURE, burst_start - 2),
        "after burst": (burst_end + 1, burst_end + B_MEASURE),
    }
    edge_windows = {
        "before burst, edge": (burst_start - B_EDGE, burst_start - 2),
        "after burst, edge": (burst_end + 1, burst_end + B_EDGE),
    }
    results = {}
    print("phase B window      pol  dc_i     dc_q     power   Q skew   I leak   Q/I     SNR(dB)")
    for name, (start, stop) in {**level_windows, **edge_windows}.items():
        for pol in range(2):
            # Output word t carries input word t - LATENCY
            sl = slice(start + LATENCY, stop + LATENCY)
            i_out = out[2 * pol][sl].ravel()
            q_out = out[2 * pol + 1][sl].ravel()
            ref = truth[pol][start * SAMPLES:stop * SAMPLES]
            m = pol_metrics(i_out, q_out, ref)
            results[(name, pol)] = m
            print("%-18s  %s   %+.4f  %+.4f  %.4f  %+.4f  %+.4f  %.4f  %.1f"
                  % (name, "XY"[pol], m["dc_i"], m["dc_q"], m["power"], m["skew"], m["leak_i"],
                     m["balance"], m["snr"]))
            if name not in level_windows:
                continue
            label = "phase B %s pol %s" % (name, "XY"[pol])
            if max(abs(m["dc_i"]), abs(m["dc_q"])) > DC_MAX:
                errors.append("%s: DC %.4f / %.4f above %.3f" % (label, m["dc_i"], m["dc_q"], DC_MAX))
            if abs(m["power"] - 1) > POWER_TOL:
                errors.append("%s: power %.4f of target" % (label, m["power"]))
            if max(abs(m["skew"]), abs(m["leak_i"])) > SKEW_MAX:
                errors.append("%s: quadrature skew %.4f, I leak %.4f" % (label, m["skew"], m["leak_i"]))
            if abs(m["balance"] - 1) > BALANCE_TOL:
                errors.append("%s: Q/I gain %.4f" % (label, m["balance"]))
            if m["snr"] < SNR_MIN_DB:
                errors.append("%s: SNR %.1f dB below %.1f" % (label, m["snr"], SNR_MIN_DB))
    for pol in range(2):
        before = results[("before burst, edge", pol)]
        after = results[("after burst, edge", pol)]
        ratio = after["scale"] / before["scale"]
        shift = max(abs(after["dc_i"] - before["dc_i"]), abs(after["dc_q"] - before["dc_q"]))
        print("pol %s across the rejected burst: scale ratio %.5f, DC change %.4f"
              % ("XY"[pol], ratio, shift))
        if abs(ratio - 1) > HOLD_TOL or shift > HOLD_TOL:
            errors.append("pol %s: correction moved across the rejected burst (scale %.4f, DC %.4f)"
                          % ("XY"[pol], ratio, shift))


def check(out_dir):
    print("phases A and B, seed %d" % SEED)
    rng = np.random.default_rng(SEED)
    _, info_a = phase_a(rng)
    _, info_b = phase_b(rng)
    ins = read_phases(out_dir + "/adc_in.txt")
    outs = read_outputs(out_dir + "/adc_out.txt")
    errors = []
    if len(ins) != 2 or len(outs) != 2:
        errors.append("expected two phases in and out, got %d and %d" % (len(ins), len(outs)))
        report(errors)
    check_a(ins[0], outs[0], info_a["deskew"], errors)
    check_b(ins[1], outs[1], info_b["truth"], errors)
    report(errors)


def report(errors):
    for line in errors[:20]:
        print("ERROR: " + line)
    if errors:
        print("adc_if: FAIL (%d errors)" % len(errors))
        sys.exit(1)
    print("adc_if: PASS")
    sys.exit(0)


if __name__ == "__main__":
    MODES = {"gen": gen, "check": check, "gen-reset": lambda d: gen_single(d, phase_reset, 1),
             "check-reset": lambda d: check_single_run(d, phase_reset, 1, check_reset),
             "gen-deskew": gen_deskew, "check-deskew": check_deskew,
             "gen-loop-reset": lambda d: gen_single(d, phase_loop_reset, 3),
             "check-loop-reset": lambda d: check_single_run(d, phase_loop_reset, 3, check_loop_reset)}
    if len(sys.argv) not in (3, 4) or sys.argv[1] not in MODES:
        print("usage: adc_test.py gen|check|gen-reset|check-reset|gen-deskew|check-deskew|"
              "gen-loop-reset|check-loop-reset DIR [SAMPLES]")
        sys.exit(2)
    if len(sys.argv) == 4:
        SAMPLES = int(sys.argv[3])
    MODES[sys.argv[1]](sys.argv[2])

#!/usr/bin/env python3
# ============================================================================
# test_foe.py
# Frequency-offset unit tests against the floating-point model
# ============================================================================

import sys

import numpy as np

import carrier_model as model
import carrier_signals as signals
import carrier_vectors as vectors
from carrier_vectors import check

TURN = 65536.0
PAD = model.FOE_LATENCY + 2
SIDE_VALID_BIT = vectors.SIDE_W - 1

# Tolerances
STEP_MODEL_DEG = 0.02        # RTL step against the model estimate
STEP_TRUE_DEG = 0.3          # RTL step against the applied offset
PHASE_ROUND_DEG = 360.0 / 1024 / 2 + 0.01
ROTATE_LSB = 3.0
DEROTATED_SLOPE_DEG = 0.004   # half a status LSB (0.0027 deg) plus fit error
DEROTATED_SPREAD_DEG = 0.4    # removed phase rounding and step resolution


# Ring-select edges and the faults that the edge words must show
RING_VARIANTS = {
    "inner edge one higher": dict(inner_below=model.FOE_RING_INNER_BELOW + 1),
    "inner edge one lower": dict(inner_below=model.FOE_RING_INNER_BELOW - 1),
    "corner edge one higher": dict(corner_from=model.FOE_RING_CORNER_FROM + 1),
    "corner edge one lower": dict(corner_from=model.FOE_RING_CORNER_FROM - 1),
    "inner shift of 2^13": dict(inner_shift=13),
    "no classes": dict(inner_below=0, corner_from=0),
}


def edge_point(power, angle):
    """Integer symbol with floor(|s|^2 / 2^12) equal to power, near an angle.
    The larger component is stepped and the smaller one solved, whose square
    moves in steps finer than the width of a power bin."""
    target = power * 4096 + 2048
    radius = np.sqrt(target)
    big, small = np.cos(angle), np.sin(angle)
    swap = abs(small) > abs(big)
    if swap:
        big, small = small, big
    base = int(np.rint(radius * big))
    for delta in sorted(range(-40, 41), key=abs):
        major = base + delta
        if major * major > target:
            continue
        minor = int(np.rint(np.sqrt(target - major * major))) * (1 if small >= 0 else -1)
        if (major * major + minor * minor) >> 12 == power:
            return (minor, major) if swap else (major, minor)
    raise RuntimeError(f"no symbol of power {power} near {angle:.3f} rad")


def edge_words(rng, clocks):
    """16QAM words of pairs on both sides of both ring edges. Each pair turns
    by its own class's step, so a symbol in the wrong class moves the
    estimate: inner 5, middle -20 and corner 10 degrees per symbol."""
    groups = ((model.FOE_RING_INNER_BELOW - 1, 5.0), (model.FOE_RING_INNER_BELOW, -20.0),
              (model.FOE_RING_CORNER_FROM - 1, -20.0), (model.FOE_RING_CORNER_FROM, 10.0))
    words = np.zeros((4, clocks, model.SYMS), dtype=np.int64)
    for c in range(clocks):
        for pol in range(2):
            for k in range(model.SYMS // 2):
                power, step = groups[(k + c + pol) % len(groups)]
                start = rng.uniform(-np.pi, np.pi)
                for j in range(2):
                    re, im = edge_point(power, start + j * np.radians(step))
                    words[2 * pol, c, 2 * k + j] = re
                    words[2 * pol + 1, c, 2 * k + j] = im
    return words[0], words[1], words[2], words[3]


def run_case(binary, build, name, seed, offset_hz, modulation, es_n0_db, clocks, avg_log2,
             foe_en=1, invalid=(), foe_en_off_at=None, capture=True, enable_spans=(),
             offset_change=None, ring=None, qpsk_words=(), directed=None):
    rng = np.random.default_rng(seed)
    count = clocks * model.SYMS
    step_true = 2 * np.pi * offset_hz / signals.SYMBOL_RATE
    start = rng.uniform(-np.pi, np.pi)
    phase = start + step_true * np.arange(count)
    if offset_change is not None:
        # The carrier frequency jumps at a clock, so a skipped estimate is visible
        change_clock, change_hz = offset_change
        change = change_clock * model.SYMS
        step_after = 2 * np.pi * change_hz / signals.SYMBOL_RATE
        phase[change:] = phase[change] + step_after * np.arange(count - change)
    x, y, _, _ = signals.stream(rng, clocks, modulation, es_n0_db, phase, invalid)
    modulations = np.full(clocks + PAD, modulation, dtype=np.int64)
    if len(qpsk_words):
        # QPSK words among 16QAM words, with the same carrier
        qx, qy, _, _ = signals.stream(rng, clocks, 0, es_n0_db, phase, invalid)
        for c in qpsk_words:
            x[c], y[c] = qx[c], qy[c]
            modulations[c] = 0
    x_re, x_im = signals.quantize(x)
    y_re, y_im = signals.quantize(y)
    if directed is not None:
        x_re, x_im, y_re, y_im = directed(rng, clocks)

    total = clocks + PAD
    valid = np.ones(total, dtype=np.int64)
    valid[clocks:] = 0
    for c in invalid:
        valid[c] = 0
    enable = np.full(total, foe_en, dtype=np.int64)
    if foe_en_off_at is not None:
        enable[foe_en_off_at:] = 0
    for span_start, span_stop, value in enable_spans:
        enable[span_start:span_stop] = value
    toggled = foe_en_off_at is not None or len(enable_spans) > 0
    avg = np.full(total, avg_log2, dtype=np.int64)
    ring_select = np.zeros(total, dtype=np.int64)
    if ring is not None:
        ring_select[:] = ring(total) if callable(ring) else ring
    cfg = [vectors.cfg_word(foe_en=int(enable[c]), foe_avg_log2=avg_log2, ring_select=int(ring_select[c]))
           for c in range(total)]
    side = [vectors.side_word(int(valid[c]), int(modulations[c]), first=c % 2, mu=(c * 37) & 0xFFF,
                              grad_pos=(c * 7) & 15)
            for c in range(total)]
    pad = np.zeros((PAD, model.SYMS), dtype=np.int64)
    x_re, x_im, y_re, y_im = (np.vstack([a, pad]) for a in (x_re, x_im, y_re, y_im))

    in_path = vectors.work_path(build, f"foe_{name}.in")
    out_path = vectors.work_path(build, f"foe_{name}.out")
    vectors.write_vectors(in_path, cfg, side, x_re, x_im, y_re, y_im)
    rows = vectors.run_tb(binary, in_path, out_path, seed)
    check(len(rows) == total, f"{name}: {len(rows)} output lines for {total} inputs")

    # Parse
    out_side = np.zeros(total, dtype=object)
    out_x = np.zeros((total, model.SYMS), dtype=complex)
    out_y = np.zeros((total, model.SYMS), dtype=complex)
    out_phase = np.zeros((total, model.SYMS))
    out_step = np.zeros(total)
    # Data registers are not reset, so a word that entered before the end of
    # reset has undefined data. Unknown data is accepted on such a word alone,
    # and only while its valid mark is low.
    for m, row in enumerate(rows):
        fields = [vectors.parse_hex(f) for f in row]
        check(fields[0] is not None and fields[4] is not None,
              f"{name}: unknown sideband or step bits on output line {m}")
        out_side[m] = fields[0]
        out_step[m] = vectors.signed(fields[4], 16)
        if any(f is None for f in fields[1:4]):
            check(m < model.FOE_LATENCY and not fields[0] >> SIDE_VALID_BIT & 1,
                  f"{name}: unknown data on output line {m}, sideband {fields[0]:09x}")
            continue
        re, im = vectors.split_cpx(fields[1], model.SYMS)
        out_x[m] = re + 1j * im
        re, im = vectors.split_cpx(fields[2], model.SYMS)
        out_y[m] = re + 1j * im
        out_phase[m] = vectors.split_unsigned(fields[3], model.SYMS, 16)

    # Latency and sideband
    lat = model.FOE_LATENCY
    for c in range(total - lat):
        check(out_side[c + lat] == side[c], f"{name}: sideband of input {c} not at output {c + lat}")
    for m in range(lat):
        check(out_side[m] == 0, f"{name}: output {m} valid before the latency")

    # Model
    xin = x_re + 1j * x_im
    yin = y_re + 1j * y_im
    deg = np.degrees
    if ring is None:
        m_step, m_phase, estimates = model.foe_model(xin, yin, valid, avg, enable)
    else:
        m_step, m_phase, estimates = model.foe_model(xin, yin, valid, avg, enable, ring_select, modulations)
        # The stimulus must tell the ring rules from their faults
        if directed is not None:
            for label, variant in RING_VARIANTS.items():
                _, _, other = model.foe_model(xin, yin, valid, avg, enable, ring_select, modulations,
                                              variant)
                apart = max(abs(deg(a[1] - b[1])) for a, b in zip(estimates, other))
                check(apart > 5 * STEP_MODEL_DEG,
                      f"{name}: stimulus does not tell the rules from {label} ({apart:.4f} deg)")
        if len(qpsk_words) or callable(ring):
            plain = np.zeros(total, dtype=np.int64)
            _, _, unclassed = model.foe_model(xin, yin, valid, avg, enable, plain, modulations)
            apart = max(abs(deg(a[1] - b[1])) for a, b in zip(estimates, unclassed))
            check(apart > 5 * STEP_MODEL_DEG,
                  f"{name}: ring select changes the model estimates by {apart:.4f} deg only")
        if len(qpsk_words):
            as_16qam = np.ones(total, dtype=np.int64)
            _, _, classed = model.foe_model(xin, yin, valid, avg, enable, ring_select, as_16qam)
            apart = max(abs(deg(a[1] - b[1])) for a, b in zip(estimates, classed))
            check(apart > 5 * STEP_MODEL_DEG,
                  f"{name}: classes on the QPSK words change the model estimates by {apart:.4f} deg only")
        if callable(ring):
            skewed = np.roll(ring_select, 1)
            _, _, late = model.foe_model(xin, yin, valid, avg, enable, skewed, modulations)
            apart = max(abs(deg(a[1] - b[1])) for a, b in zip(estimates, late))
            check(apart > 5 * STEP_MODEL_DEG,
                  f"{name}: a setting read a clock late changes the model estimates by {apart:.4f} deg only")
    worst_model = 0.0
    for c, estimate in estimates:
        line = c + model.FOE_STATUS_DELAY
        if line >= total:
            continue
        rtl = out_step[line] * 2 * np.pi / TURN
        worst_model = max(worst_model, abs(deg(rtl - estimate)))
        check(abs(deg(rtl - estimate)) <= STEP_MODEL_DEG,
              f"{name}: step status {deg(rtl):.4f} at line {line}, model {deg(estimate):.4f} deg/symbol")
    final_model = estimates[-1][1] if estimates else 0.0
    final_rtl = out_step[-1] * 2 * np.pi / TURN
    report = (f"{name}: true {deg(step_true):8.4f} model {deg(final_model):8.4f} "
              f"rtl {deg(final_rtl):8.4f} deg/symbol, estimates {len(estimates)}, "
              f"worst step difference {worst_model:.4f}")
    if capture and foe_en and not toggled:
        check(abs(deg(final_rtl - step_true)) <= STEP_TRUE_DEG, report + " (capture)")

    # The step status moves only where an estimate with foe_en high lands
    loads = {c + model.FOE_STATUS_DELAY for c, _ in estimates}
    for m in range(1, total):
        check(out_step[m] == out_step[m - 1] or m in loads,
              f"{name}: step status changed at line {m}, where no enabled estimate lands")
    check(out_step[0] == 0, f"{name}: step status {out_step[0]} after reset, expected 0")

    # Phase rule: within a word and word to word, with the model's step
    rtl_phase = out_phase * 2 * np.pi / TURN
    worst_in = 0.0
    worst_word = 0.0
    for c in range(clocks):
        row = rtl_phase[c + lat]
        rel = model.wrap(row - row[0] - np.arange(model.SYMS) * m_step[c])
        bound = np.radians(2 * PHASE_ROUND_DEG + np.arange(model.SYMS) * STEP_MODEL_DEG)
        worst_in = max(worst_in, np.max(np.abs(rel) - bound))
        check(np.all(np.abs(rel) <= bound), f"{name}: symbol phases of word {c} off the step rule")
        if c + 1 < clocks:
            nxt = rtl_phase[c + 1 + lat][0]
            delta = model.wrap(nxt - row[0] - model.SYMS * m_step[c])
            limit = np.radians(2 * PHASE_ROUND_DEG + model.SYMS * STEP_MODEL_DEG)
            worst_word = max(worst_word, abs(delta) - limit)
            check(abs(delta) <= limit, f"{name}: word phase {c} to {c + 1} off by {deg(delta):.3f} deg")
    check(np.all(rtl_phase[lat][0] == 0.0), f"{name}: first word phase not zero")

    # Derotation against the reported phase
    expect_x = xin[:total - lat] * np.exp(-1j * rtl_phase[lat:])
    expect_y = yin[:total - lat] * np.exp(-1j * rtl_phase[lat:])
    err = max(np.max(np.abs((out_x[lat:] - expect_x[:total - lat]).real)),
              np.max(np.abs((out_x[lat:] - expect_x[:total - lat]).imag)),
              np.max(np.abs((out_y[lat:] - expect_y[:total - lat]).real)),
              np.max(np.abs((out_y[lat:] - expect_y[:total - lat]).imag)))
    check(err <= ROTATE_LSB, f"{name}: derotation error {err:.2f} LSB")

    # Derotated phase against the applied carrier, after the first estimate
    if capture and foe_en and not toggled and estimates:
        settle = estimates[0][0] + model.FOE_UPDATE_DELAY
        last = min(clocks, estimates[1][0] + model.FOE_UPDATE_DELAY if len(estimates) > 1 else clocks)
        carrier = phase.reshape(clocks, model.SYMS)[settle:last]
        applied = rtl_phase[settle + lat:last + lat]
        left = np.unwrap((carrier - applied).reshape(-1))
        n = np.arange(left.size)
        applied_step = out_step[settle + lat] * 2 * np.pi / TURN
        slope, offset = np.polyfit(n, left, 1)
        spread = np.max(np.abs(left - (offset + slope * n)))
        report += f", derotated slope {deg(slope):+.4f} spread {deg(spread):.3f}"
        check(abs(deg(slope - (step_true - applied_step))) <= DEROTATED_SLOPE_DEG,
              f"{name}: derotated phase slope {deg(slope):.4f} deg/symbol, expected "
              f"{deg(step_true - applied_step):.4f}")
        check(deg(spread) <= DEROTATED_SPREAD_DEG, f"{name}: derotated phase off its line by {deg(spread):.3f} deg")

    # Frozen step
    if not foe_en and not toggled:
        check(np.all(out_step == 0) and np.all(out_phase[lat:] == 0), f"{name}: step moved while disabled")
        check(np.array_equal(out_x[lat:clocks + lat], xin[:clocks]), f"{name}: disabled unit changed data")
    if foe_en_off_at is not None:
        frozen = out_step[foe_en_off_at + model.FOE_UPDATE_DELAY:]
        check(np.all(frozen == frozen[0]), f"{name}: step changed after foe_en went low")
    print(report)


def main():
    build = sys.argv[1]
    binary = f"{build}/obj_foe/tb_foe"
    cases = [
        dict(name="0ghz_qpsk", seed=11, offset_hz=0.0, modulation=0, es_n0_db=16, clocks=560, avg_log2=8),
        dict(name="p1ghz_qpsk", seed=12, offset_hz=1.0e9, modulation=0, es_n0_db=16, clocks=560, avg_log2=8),
        dict(name="m1ghz_16qam", seed=13, offset_hz=-1.0e9, modulation=1, es_n0_db=20, clocks=4330, avg_log2=12,
             invalid=(20, 21, 57)),
        dict(name="p2ghz_16qam", seed=14, offset_hz=2.0e9, modulation=1, es_n0_db=20, clocks=4330, avg_log2=12),
        dict(name="m2ghz_qpsk", seed=15, offset_hz=-2.0e9, modulation=0, es_n0_db=16, clocks=560, avg_log2=8,
             invalid=(5, 90)),
        dict(name="p2p5ghz_qpsk", seed=16, offset_hz=2.5e9, modulation=0, es_n0_db=18, clocks=560, avg_log2=8),
        dict(name="fast_avg", seed=19, offset_hz=0.7e9, modulation=0, es_n0_db=14, clocks=100, avg_log2=0,
             capture=False),
        dict(name="disabled", seed=17, offset_hz=1.0e9, modulation=0, es_n0_db=14, clocks=120, avg_log2=2,
             foe_en=0),
        dict(name="freeze", seed=18, offset_hz=-1.5e9, modulation=0, es_n0_db=14, clocks=200, avg_log2=2,
             foe_en_off_at=100),
    ]

    # Toggled enable, with averaging periods of four words ending at clocks 4k + 3, so the
    # estimate of period k samples foe_en at clock 4k + 3 + FOE_ENABLE_SAMPLE
    def sample_clock(k):
        return 4 * k + 3 + model.FOE_ENABLE_SAMPLE

    cases += [
        # Off across a frequency jump, so the held step differs from the skipped estimates, then
        # off for exactly one sample clock, and off for the clock before another
        dict(name="toggle", seed=20, offset_hz=1.0e9, modulation=0, es_n0_db=14, clocks=260,
             avg_log2=2, offset_change=(100, -1.5e9),
             enable_spans=((60, 150, 0), (sample_clock(40), sample_clock(40) + 1, 0),
                           (sample_clock(42) - 1, sample_clock(42), 0))),
        # Off from reset, on for exactly one sample clock, on for the clock before another,
        # then on for good
        dict(name="enable_pulse", seed=21, offset_hz=1.5e9, modulation=0, es_n0_db=14, clocks=220,
             avg_log2=2, foe_en=0,
             enable_spans=((sample_clock(10), sample_clock(10) + 1, 1),
                           (sample_clock(14) - 1, sample_clock(14), 1), (150, None, 1))),
    ]
    # Ring select: QPSK estimated as without it, 16QAM symbols on both sides
    # of both ring edges, and the setting and the modulation changing word by
    # word with QPSK words among the 16QAM words
    live = np.random.default_rng(23)
    cases += [
        dict(name="ring_qpsk", seed=22, offset_hz=1.0e9, modulation=0, es_n0_db=16, clocks=560,
             avg_log2=8, ring=1),
        dict(name="ring_edges", seed=24, offset_hz=0.0, modulation=1, es_n0_db=20, clocks=40,
             avg_log2=2, ring=1, capture=False, directed=edge_words),
        dict(name="ring_live", seed=25, offset_hz=0.7e9, modulation=1, es_n0_db=20, clocks=200,
             avg_log2=2, capture=False, ring=lambda total: live.integers(0, 2, total),
             qpsk_words=tuple(range(5, 200, 7))),
    ]
    failures = 0
    for case in cases:
        try:
            run_case(binary, build, **case)
        except vectors.CheckFailure as err:
            failures += 1
            print(f"FAIL {err}")
    print(f"foe: {len(cases) - failures} of {len(cases)} cases passed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# mimo_test.py
# Equalizer unit test scenarios, stimulus and checks
# ============================================================================

import argparse
import json
import pathlib
import sys

import numpy as np

import mimo_model as m

# ----------------------------------------------------------------------------
# Scenarios
# ----------------------------------------------------------------------------
# Each scenario lists its signal and a control timeline of (clock, field, value)
DEFAULT_CFG = dict(freeze=0, force_en=0, force_mode=0, mu_cma=6, mu_rde=7, mu_dd=6,
                   cma_updates=100, rde_updates=100, cma_radius=m.R2_CMA_Q12[m.QAM16])

SCENARIOS = {
    # 16QAM through CMA, RDE and DD with the SNR comparison
    "qam16_sequence": dict(
        seed=11, modulation=m.QAM16, esn0_db=18.0, phase=0.6, cycles=16000, gap_rate=0.002,
        events=[], snr_words=3000),
    # QPSK from CMA straight to DD, with a CMA radius register that QPSK
    # words must not use
    "qpsk_sequence": dict(
        seed=12, modulation=m.QPSK, esn0_db=12.0, phase=-1.1, cycles=9000, gap_rate=0.002,
        events=[(0, "cma_radius", 3537)], snr_words=2500),
    # Forced DD from the start checks the sign of theta, then freeze,
    # forced RDE and CMA, release, reinit, and a second reinit. The CMA
    # radius changes twice in mid-period during the forced CMA, to the shaped
    # value of 3.2 bits at P = 16 and back.
    "controls": dict(
        seed=13, modulation=m.QAM16, esn0_db=18.0, phase=2.2, cycles=13000, gap_rate=0.01,
        events=[(0, "force_en", 1), (0, "force_mode", m.DD),
                (3500, "freeze", 1), (5000, "freeze", 0),
                (5000, "force_mode", m.RDE), (5800, "force_mode", m.CMA),
                (5907, "cma_radius", 4171), (6405, "cma_radius", m.R2_CMA_Q12[m.QAM16]),
                (6600, "force_en", 0), (6600, "cma_updates", 20), (6600, "rde_updates", 20),
                (6600, "mu_dd", 7),
                (8000, "reinit", 1), (8001, "reinit", 0),
                (8005, "reinit", 1), (8006, "reinit", 0),
                (8005, "cma_updates", 60), (8005, "rde_updates", 60), (8005, "mu_dd", 6)],
        snr_words=800, snr_end=3400, reinit_on_write=11000),
    # CMA alone across the guard update on a rotation near 45 degrees
    "guard": dict(
        seed=14, modulation=m.QPSK, esn0_db=14.0, phase=0.3, cycles=4000, gap_rate=0.0,
        events=[(0, "cma_updates", 5000)], snr_words=0,
        rotation=(1.001, -1.446, -2.884)),
    # The first sequence with one gradient symbol a clock, each step mu two
    # lower to give back the step per update
    "qam16_grad1": dict(
        seed=11, modulation=m.QAM16, esn0_db=18.0, phase=0.6, cycles=16000, gap_rate=0.002,
        events=[(0, "mu_cma", 4), (0, "mu_rde", 5), (0, "mu_dd", 4)], snr_words=3000,
        update_symbols=1),
    # The second sequence with two gradient symbols a clock, each step one lower
    "qpsk_grad2": dict(
        seed=12, modulation=m.QPSK, esn0_db=12.0, phase=-1.1, cycles=9000, gap_rate=0.002,
        events=[(0, "mu_cma", 5), (0, "mu_rde", 6), (0, "mu_dd", 5)], snr_words=2500,
        update_symbols=2),
}


# Scenario sets of run.sh in their run order. The short ones go first, so a
# failure shows early, and the two slots of the unit set end together.
SETS = {
    "unit": ("guard", "qpsk_sequence", "qam16_sequence", "controls"),
    "reduced": ("qam16_grad1", "qpsk_grad2"),
}


# ----------------------------------------------------------------------------
# Signal
# ----------------------------------------------------------------------------
def rrc(beta, span, sps):
    t = np.arange(-span * sps, span * sps + 1) / sps
    h = np.zeros_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            h[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(x) - 1 / (4 * beta)) < 1e-9:
            h[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        else:
            h[i] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
                np.pi * x * (1 - (4 * beta * x) ** 2))
    return h / np.sqrt(np.sum(h ** 2))


def constellation(modulation):
    if modulation == m.QPSK:
        return np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) / np.sqrt(2)
    levels = np.array([-3, -1, 1, 3])
    return (levels[:, None] + 1j * levels[None, :]).ravel() / np.sqrt(10)


def make_signal(rng, n_symbols, scenario):
    points = constellation(scenario["modulation"])
    symbols = points[rng.integers(0, len(points), size=(2, n_symbols))]
    up = np.zeros((2, 2 * n_symbols), dtype=complex)
    up[:, ::2] = symbols
    pulse = rrc(0.25, 10, 2) * np.sqrt(2)
    shaped = np.stack([np.convolve(up[p], pulse, mode="same") for p in range(2)])
    isi = np.array([0.12 - 0.08j, 1.0, 0.22 + 0.1j])
    shaped = np.stack([np.convolve(shaped[p], isi, mode="same") for p in range(2)])
    if "rotation" in scenario:
        alpha, beta, gamma = scenario["rotation"]
    else:
        alpha, beta, gamma = rng.uniform(0, np.pi / 2), rng.uniform(-np.pi, np.pi), rng.uniform(-np.pi, np.pi)
    jones = np.array([[np.cos(alpha) * np.exp(1j * beta), -np.sin(alpha) * np.exp(-1j * gamma)],
                      [np.sin(alpha) * np.exp(1j * gamma), np.cos(alpha) * np.exp(-1j * beta)]])
    if scenario.get("pdl", 0):
        # Polarization-dependent loss on the second principal state
        mixed = jones @ shaped
        mixed[1] *= scenario["pdl"]
        shaped = jones.conj().T @ mixed
    if scenario.get("dgd", 0):
        # Differential group delay between the principal states, in samples
        half = scenario["dgd"] // 2
        mixed = jones @ shaped
        mixed = np.stack([np.roll(mixed[0], half), np.roll(mixed[1], -half)])
        shaped = jones.conj().T @ mixed
        if "rotation2" in scenario:
            alpha, beta, gamma = scenario["rotation2"]
            jones = np.array([[np.cos(alpha) * np.exp(1j * beta), -np.sin(alpha) * np.exp(-1j * gamma)],
                              [np.sin(alpha) * np.exp(1j * gamma), np.cos(alpha) * np.exp(-1j * beta)]])
    received = jones @ shaped * np.exp(1j * scenario["phase"])
    power = np.mean(np.abs(received) ** 2)
    sigma2 = 2 * power / 10 ** (scenario["esn0_db"] / 10)
    received = received + np.sqrt(sigma2 / 2) * (rng.standard_normal(received.shape)
                                                 + 1j * rng.standard_normal(received.shape))
    scale = 1448.0 / np.sqrt(np.mean(np.abs(received) ** 2))
    quantized = np.clip(np.round(received.real * scale), -32768, 32767) + 1j * np.clip(
        np.round(received.imag * scale), -32768, 32767)
    return symbols, quantized


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
CTRL_FIELDS = ("reinit", "freeze", "force_en", "force_mode", "mu_cma", "mu_rde", "mu_dd",
               "cma_updates", "rde_updates", "cma_radius")


def build(name):
    scenario = SCENARIOS[name]
    rng = np.random.default_rng(scenario["seed"])
    cycles = scenario["cycles"]
    valid = np.ones(cycles, dtype=int)
    valid[:3] = 0
    gaps = rng.random(cycles) < scenario["gap_rate"]
    valid[gaps] = 0
    n_valid = int(valid.sum())
    symbols, samples = make_signal(rng, n_valid * m.SYMS, scenario)

    words = np.zeros((cycles, 2, m.LANES), dtype=complex)
    symbol_of = np.full(cycles, -1)
    index = np.cumsum(valid) - 1
    for c in np.nonzero(valid)[0]:
        j = index[c]
        words[c] = samples[:, j * m.LANES:(j + 1) * m.LANES]
        symbol_of[c] = j * m.SYMS

    ctrl = {k: np.zeros(cycles, dtype=int) for k in CTRL_FIELDS}
    for k, v in DEFAULT_CFG.items():
        ctrl[k][:] = v
    for clock, field, value in sorted(scenario["events"], key=lambda e: e[0]):
        ctrl[field][clock:] = value
    ctrl["valid"] = valid
    ctrl["modulation"] = np.full(cycles, scenario["modulation"])
    if "reinit_on_write" in scenario:
        # A reinit placed so that a tap write falls three clocks after it,
        # inside the window in which the write must be held
        plan = m.control(ctrl)
        write = min(p["t_last"] + m.TAP_VISIBLE - 1 for p in plan["periods"]
                    if p["apply"] and p["t_last"] > scenario["reinit_on_write"])
        ctrl["reinit"][write - 3] = 1

    # The carrier return holds the symbols 16 g + grad_pos of each word
    plan = m.control(ctrl)
    theta = int(round(scenario["phase"] / (2 * np.pi) * 65536)) % 65536
    records = {}
    dec_int = np.zeros((cycles, 2, m.GRAD_SYMS), dtype=complex)
    for c in np.nonzero(valid)[0]:
        position = plan["grad_pos_at"][c + m.LAT_MIMO]
        picks = symbol_of[c] + np.arange(m.GRAD_SYMS) * m.GRAD_STRIDE + position
        d = np.round(symbols[:, picks].real * m.SYM_UNIT) + 1j * np.round(symbols[:, picks].imag * m.SYM_UNIT)
        dec_int[c] = d
        records[c] = (d, np.full((2, m.GRAD_SYMS), theta))
    return dict(scenario=scenario, ctrl=ctrl, words=words, records=records, symbols=symbols,
                symbol_of=symbol_of, theta=theta, dec_int=dec_int)


def hex_words(values):
    re = np.asarray(values.real, dtype=np.int64) & 0xFFFF
    im = np.asarray(values.imag, dtype=np.int64) & 0xFFFF
    packed = ((re << 16) | im).astype(np.uint32)
    return packed[::-1].astype(">u4").tobytes().hex()


def write_stimulus(data, path):
    ctrl = data["ctrl"]
    cycles = len(ctrl["valid"])
    with open(path, "w") as f:
        for c in range(cycles):
            field = {k: int(v[c]) for k, v in ctrl.items()}
            word = (field["reinit"] | field["valid"] << 1 | field["modulation"] << 2
                    | field["freeze"] << 3 | field["force_en"] << 4 | field["force_mode"] << 5
                    | field["mu_cma"] << 7 | field["mu_rde"] << 11 | field["mu_dd"] << 15
                    | field["cma_updates"] << 19 | field["rde_updates"] << 35
                    | (c & 0xFFF) << 51 | int(c % 4 == 0) << 63)
            dec = data["dec_int"][c]
            theta = np.full(m.GRAD_SYMS, data["theta"] if ctrl["valid"][c] else 0)
            record = hex_words(dec[0]) + hex_words(dec[1])
            record += theta[::-1].astype(">u2").tobytes().hex() * 2
            f.write("%016x %s %s %s %04x\n" % (int(word), hex_words(data["words"][c, 0]),
                                                hex_words(data["words"][c, 1]), record,
                                                field["cma_radius"]))


# ----------------------------------------------------------------------------
# Simulation results
# ----------------------------------------------------------------------------
def parse_word(text, lanes):
    raw = np.frombuffer(bytes.fromhex(text), dtype=">u4")[::-1].astype(np.int64)
    re = ((raw >> 16) & 0xFFFF)
    im = raw & 0xFFFF
    re = np.where(re >= 32768, re - 65536, re)
    im = np.where(im >= 32768, im - 65536, im)
    return re[:lanes], im[:lanes]


def read_outputs(path):
    rows = []
    for line in open(path):
        cycle, valid, mode, updates, grad_pos, hx, hy = line.split()
        rows.append((int(cycle), int(valid), int(mode), int(updates), int(grad_pos), hx, hy))
    n = len(rows)
    out = dict(valid=np.zeros(n, int), mode=np.zeros(n, int), updates=np.zeros(n, int),
               grad_pos=np.zeros(n, int),
               re=np.zeros((n, 2, m.SYMS), np.int64), im=np.zeros((n, 2, m.SYMS), np.int64))
    for i, (cycle, valid, mode, updates, grad_pos, hx, hy) in enumerate(rows):
        assert cycle == i, "output log out of order"
        out["valid"][i], out["mode"][i], out["updates"][i] = valid, mode, updates
        out["grad_pos"][i] = grad_pos
        out["re"][i, 0], out["im"][i, 0] = parse_word(hx, m.SYMS)
        out["re"][i, 1], out["im"][i, 1] = parse_word(hy, m.SYMS)
    return out


def read_taps(path):
    changes = []
    mask = (1 << m.TAP_ACC_W) - 1
    for line in open(path):
        cycle, text = line.split()
        value = int(text, 16)
        re = np.zeros((4, m.TAPS), np.int64)
        im = np.zeros((4, m.TAPS), np.int64)
        for path_index in range(4):
            for k in range(m.TAPS):
                field = value >> (2 * m.TAP_ACC_W * (path_index * m.TAPS + k))
                im_v = field & mask
                re_v = (field >> m.TAP_ACC_W) & mask
                re[path_index, k] = re_v - (1 << m.TAP_ACC_W) if re_v >> (m.TAP_ACC_W - 1) else re_v
                im[path_index, k] = im_v - (1 << m.TAP_ACC_W) if im_v >> (m.TAP_ACC_W - 1) else im_v
        changes.append((int(cycle), re, im))
    return changes


def taps_at(changes, cycle):
    current = changes[0]
    for change in changes:
        if change[0] <= cycle:
            current = change
        else:
            break
    return current[1], current[2]


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
class Checker:
    def __init__(self, name):
        self.name = name
        self.failures = []
        self.notes = []

    def expect(self, condition, message):
        if not condition:
            self.failures.append(message)

    def note(self, message):
        self.notes.append(message)


def int_windows(data, c_in):
    win = m.windows(data["words"], c_in)
    return win.real.astype(np.int64), win.imag.astype(np.int64)


def snr_db(data, out_re, out_im, cycles):
    """SNR of y * exp(-j theta) against the sent symbols over output clocks."""
    rotation = np.exp(-2j * np.pi * data["theta"] / 65536)
    signal = 0.0
    noise = 0.0
    valid = data["ctrl"]["valid"]
    for t in cycles:
        c_in = t - m.LAT_MIMO
        base = data["symbol_of"][c_in]
        z = (out_re[t] + 1j * out_im[t]) / m.SYM_UNIT * rotation
        s = data["symbols"][:, base:base + m.SYMS]
        signal += np.sum(np.abs(s) ** 2)
        noise += np.sum(np.abs(z - s) ** 2)
    return 10 * np.log10(signal / noise)


def clean_cycles(data, first, last):
    """Output clocks of valid words whose neighbours are valid too."""
    valid = data["ctrl"]["valid"]
    cycles = []
    for t in range(first, last):
        c = t - m.LAT_MIMO
        if 1 <= c < len(valid) - 1 and valid[c - 1] and valid[c] and valid[c + 1]:
            cycles.append(t)
    return cycles


def check(name, data, out, changes, check):
    ctrl = data["ctrl"]
    cycles = len(ctrl["valid"])
    plan = m.control(ctrl)
    scenario = data["scenario"]

    # Control: modes and landed updates on every clock
    mode_bad = np.nonzero(out["mode"] != plan["mode_at"][:cycles])[0]
    check.expect(len(mode_bad) == 0, "out_mode differs from the model at %d clocks, first %s"
                 % (len(mode_bad), mode_bad[:5].tolist()))
    upd_bad = np.nonzero(out["updates"] != plan["updates_at"][:cycles])[0]
    check.expect(len(upd_bad) == 0, "out_updates differs from the model at %d clocks, first %s"
                 % (len(upd_bad), upd_bad[:5].tolist()))
    # Gradient position of every output word, valid or not, from the first
    # clock after reset. A word that is not valid and whose next valid word
    # comes after a reinit has no defined place, so it is not compared.
    undefined = set()
    for r in plan["restarts"]:
        t = r - 1
        while 0 <= t - m.LAT_MIMO < cycles and not ctrl["valid"][t - m.LAT_MIMO]:
            undefined.add(t)
            t -= 1
    compared = np.array([t not in undefined for t in range(cycles)])
    pos_bad = np.nonzero((out["grad_pos"] != plan["grad_pos_at"][:cycles]) & compared)[0]
    check.expect(len(pos_bad) == 0, "out_side.grad_pos differs from the model at %d clocks, first %s"
                 % (len(pos_bad), pos_bad[:5].tolist()))
    sequence = []
    for t in range(1, cycles):
        if out["mode"][t] != out["mode"][t - 1]:
            sequence.append((t, ["CMA", "RDE", "DD", "?"][out["mode"][t]], int(out["updates"][t])))
    check.note("mode changes (clock, mode, out_updates): %s" % sequence[:12])

    # Latency and filter: every output word bit-exact from the taps in the
    # register five clocks before it leaves and the input words around it
    filter_bad = 0
    for t in range(m.LAT_MIMO + 1, cycles):
        c_in = t - m.LAT_MIMO
        taps_re, taps_im = taps_at(changes, t - 5)
        win_re, win_im = int_windows(data, c_in)
        exp_re, exp_im = m.fixed_filter(win_re, win_im, taps_re >> 13, taps_im >> 13)
        if not (np.array_equal(exp_re, out["re"][t]) and np.array_equal(exp_im, out["im"][t])):
            filter_bad += 1
            if filter_bad <= 3:
                check.failures.append("output word at clock %d differs from the filter rule" % t)
    check.expect(filter_bad == 0, "%d output words differ from the filter rule" % filter_bad)

    # Tap registers: every change at the model's clock with the model's value
    expected = {}
    for r in plan["restarts"]:
        spike_re = np.zeros((4, m.TAPS), np.int64)
        spike_re[0, m.CENTER] = spike_re[3, m.CENTER] = m.TAP_INIT << 13
        expected[r - 5] = ("reinit", spike_re, np.zeros((4, m.TAPS), np.int64))
    width = scenario.get("update_symbols", m.GRAD_SYMS)
    entries = m.grad_entries(width)
    radii = set()
    for period in plan["periods"]:
        if not period["apply"] or period["cancelled"]:
            continue
        visible = period["t_last"] + m.TAP_VISIBLE
        if visible >= cycles:
            continue
        grad_re = np.zeros((4, m.TAPS), np.int64)
        grad_im = np.zeros((4, m.TAPS), np.int64)
        for w in period["words"]:
            t = w + m.LAT_MIMO
            grad_index = m.grad_symbols(plan["grad_pos_at"][t], width)
            win_re, win_im = int_windows(data, w)
            dec = data["dec_int"][w][:, entries]
            radius = m.cma_radius_of(ctrl, w)
            if period["mode"] == m.CMA:
                radii.add((int(ctrl["modulation"][w]), radius))
            for o in range(2):
                e_re, e_im = m.fixed_errors(out["re"][t, o, grad_index], out["im"][t, o, grad_index],
                                            period["mode"], ctrl["modulation"][w],
                                            dec[o].real.astype(np.int64), dec[o].imag.astype(np.int64),
                                            np.full(width, data["theta"]), True, radius)
                for path in range(4):
                    if m.PATH_OUT[path] != o:
                        continue
                    p = m.PATH_IN[path]
                    x_re = win_re[p][grad_index]
                    x_im = win_im[p][grad_index]
                    grad_re[path] += e_re @ x_re + e_im @ x_im
                    grad_im[path] += e_im @ x_re - e_re @ x_im
        old_re, old_im = taps_at(changes, visible - 1)
        new_re, new_im = m.fixed_update(old_re, old_im, grad_re, grad_im, period["step"], period["guard"])
        expected[visible] = ("guard" if period["guard"] else "update", new_re, new_im)
    logged = {c for c, _, _ in changes[1:]}
    update_bad = 0
    for visible, (kind, exp_re, exp_im) in sorted(expected.items()):
        if visible >= cycles:
            continue
        got_re, got_im = taps_at(changes, visible)
        ok = np.array_equal(got_re, exp_re) and np.array_equal(got_im, exp_im)
        if not ok:
            update_bad += 1
            if update_bad <= 3:
                check.failures.append("%s taps at clock %d differ from the update rule (max diff %d)"
                                      % (kind, visible, int(np.max(np.abs(got_re - exp_re)))))
    stray = sorted(c for c in logged if c not in expected)
    check.expect(update_bad == 0, "%d tap writes differ from the update rule" % update_bad)
    check.expect(not stray, "tap registers changed at unexpected clocks %s" % stray[:5])
    n_guard = sum(1 for k, _, _ in expected.values() if k == "guard")
    check.note("tap writes checked: %d, guard writes %d, reinit loads %d"
               % (len(expected), n_guard, len(plan["restarts"])))
    check.note("CMA words by (modulation, radius register): %s" % sorted(radii))

    # First update after each reinit lands D_UPD clocks after its last word
    for r in plan["restarts"]:
        after = [p for p in plan["periods"] if p["t_last"] >= r and p["apply"]]
        if not after or after[0]["t_last"] + m.TAP_VISIBLE >= cycles:
            continue
        first = after[0]
        loads = {q - 5 for q in plan["restarts"]}
        landed = min((c for c in logged if c > r - 5 and c not in loads), default=None)
        check.expect(landed == first["t_last"] + m.TAP_VISIBLE,
                     "first tap write after the reinit at clock %d at %s, expected %d"
                     % (r, landed, first["t_last"] + m.TAP_VISIBLE))
        check.note("reinit at output clock %d: first period ends %d, taps change at %s, word %d uses them"
                   % (r, first["t_last"], landed, first["t_last"] + m.D_UPD))

    # Floating-point model
    float_out = m.run_float(data["words"], ctrl, data["records"], plan, update_symbols=width)
    results = {}
    if scenario["snr_words"]:
        end = scenario.get("snr_end", cycles)
        window = clean_cycles(data, end - scenario["snr_words"], end)
        snr_rtl = snr_db(data, out["re"], out["im"], window)
        snr_float = snr_db(data, float_out.real, float_out.imag, window)
        results.update(snr_rtl=snr_rtl, snr_float=snr_float)
        check.note("DD SNR over %d words: design %.2f dB, float model %.2f dB, penalty %.2f dB"
                   % (len(window), snr_rtl, snr_float, snr_float - snr_rtl))
        check.expect(snr_float - snr_rtl <= 0.3, "SNR penalty %.2f dB over 0.3 dB" % (snr_float - snr_rtl))
        check.expect(snr_rtl > scenario["esn0_db"] - 3.0,
                     "design SNR %.2f dB is not converged" % snr_rtl)

    if name == "guard":
        guard_check(data, out, float_out, plan, check, results)
    return results


def separation(data, y, cycles, lags=3):
    """|correlation| of each output with each sent polarization, best symbol lag."""
    corr = np.zeros((2, 2))
    bases = np.array([data["symbol_of"][t - m.LAT_MIMO] for t in cycles])
    index = (bases[:, None] + np.arange(m.SYMS)[None, :]).ravel()
    n_symbols = data["symbols"].shape[1]
    for o in range(2):
        out = np.concatenate([y[t, o] for t in cycles])
        for p in range(2):
            best = 0.0
            for lag in range(-lags, lags + 1):
                pick = np.clip(index + lag, 0, n_symbols - 1)
                s = data["symbols"][p, pick]
                value = np.abs(np.vdot(s, out)) / np.sqrt(np.vdot(out, out).real * np.vdot(s, s).real)
                best = max(best, value)
            corr[o, p] = best
    return corr


def separated(corr):
    return min(corr[0, 0], corr[1, 1]) > 0.9 or min(corr[0, 1], corr[1, 0]) > 0.9


def guard_check(data, out, float_out, plan, check, results):
    cycles = len(data["ctrl"]["valid"])
    window = clean_cycles(data, cycles - 1000, cycles)
    design = separation(data, out["re"] + 1j * out["im"], window)
    guarded = separation(data, float_out, window)
    unguarded_out = m.run_float(data["words"], data["ctrl"], data["records"], plan, guard=False)
    unguarded = separation(data, unguarded_out, window)
    check.note("output/polarization correlation, design %s, model %s, model without guard %s"
               % (np.round(design, 2).tolist(), np.round(guarded, 2).tolist(),
                  np.round(unguarded, 2).tolist()))
    check.expect(separated(design), "design outputs do not carry both polarizations")
    check.expect(separated(guarded), "model outputs do not carry both polarizations")
    if separated(unguarded):
        check.note("the model without the guard separates this case as well")


# ----------------------------------------------------------------------------
# Model self-check
# ----------------------------------------------------------------------------
def selfcheck(name):
    """Checks the model on its own, with no design output: the places of the
    gradient symbols over each period and the floating-point convergence."""
    checker = Checker(name)
    data = build(name)
    ctrl = data["ctrl"]
    scenario = data["scenario"]
    plan = m.control(ctrl)
    cycles = len(ctrl["valid"])
    width = scenario.get("update_symbols", m.GRAD_SYMS)
    for period in plan["periods"]:
        places = [int(plan["grad_pos_at"][w + m.LAT_MIMO]) for w in period["words"]]
        checker.expect(places == list(range(len(places))),
                       "period ending %d takes places %s" % (period["t_last"], places))
        if len(places) == m.UPD_WORDS:
            used = np.concatenate([m.grad_symbols(j, width) for j in places])
            stride = m.SYMS // width
            checker.expect(sorted(used % stride) == sorted(list(range(stride)) * (len(used) // stride))
                           if stride <= m.UPD_WORDS else len(set(used)) == len(used),
                           "period ending %d uses symbols %s" % (period["t_last"], sorted(used)))
    for c in range(cycles - 1):
        t = c + m.LAT_MIMO
        if not ctrl["valid"][c] and t + 1 < len(plan["grad_pos_at"]) and t not in plan["restarts"]:
            following = t + 1
            while following < cycles and not ctrl["valid"][following - m.LAT_MIMO]:
                following += 1
            if following < cycles and not any(t < r <= following for r in plan["restarts"]):
                checker.expect(plan["grad_pos_at"][t] == plan["grad_pos_at"][following],
                               "word at %d that is not valid takes place %d, next valid word %d"
                               % (t, plan["grad_pos_at"][t], plan["grad_pos_at"][following]))
    for period in plan["periods"]:
        checker.expect(period["effective"] == period["t_last"] + 84, "update delay is not 84")
    float_out = m.run_float(data["words"], ctrl, data["records"], plan, update_symbols=width)
    if scenario["snr_words"]:
        end = scenario.get("snr_end", cycles)
        window = clean_cycles(data, end - scenario["snr_words"], end)
        snr = snr_db(data, float_out.real, float_out.imag, window)
        checker.note("float model SNR over %d words %.2f dB" % (len(window), snr))
        checker.expect(snr > scenario["esn0_db"] - 3.0, "float model SNR %.2f dB is not converged" % snr)
    else:
        window = clean_cycles(data, cycles - 1000, cycles)
        checker.expect(separated(separation(data, float_out, window)),
                       "float model outputs do not carry both polarizations")
    for note in checker.notes:
        print("%s: %s" % (name, note))
    for failure in checker.failures[:10]:
        print("%s: FAIL %s" % (name, failure))
    print("%s: model %s" % (name, "PASS" if not checker.failures else "FAIL"))
    return not checker.failures


# ----------------------------------------------------------------------------
# Entry
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["gen", "check", "list", "selfcheck"])
    parser.add_argument("--scenario")
    parser.add_argument("--dir", default=".")
    parser.add_argument("--set", choices=sorted(SETS))
    args = parser.parse_args()
    if args.action == "list" and args.set:
        print(" ".join("%s:%d" % (name, SCENARIOS[name].get("update_symbols", m.GRAD_SYMS))
                       for name in SETS[args.set]))
        return 0
    # The plain list keeps the package's own width, the one a netlist has
    if args.action == "list":
        print(" ".join(name for name, scenario in SCENARIOS.items()
                       if scenario.get("update_symbols", m.GRAD_SYMS) == m.GRAD_SYMS))
        return 0
    if args.action == "selfcheck":
        names = [args.scenario] if args.scenario else list(SCENARIOS)
        return 0 if all([selfcheck(name) for name in names]) else 1
    folder = pathlib.Path(args.dir)
    data = build(args.scenario)
    if args.action == "gen":
        write_stimulus(data, folder / ("%s.stim" % args.scenario))
        return 0
    checker = Checker(args.scenario)
    try:
        out = read_outputs(folder / ("%s.out" % args.scenario))
        changes = read_taps(folder / ("%s.taps" % args.scenario))
        checker.expect(len(out["valid"]) == len(data["ctrl"]["valid"]), "output log is short")
        results = check(args.scenario, data, out, changes, checker)
    except Exception as error:  # a crash of the checker is a failure
        checker.failures.append("checker error: %r" % (error,))
        results = {}
    for note in checker.notes:
        print("%s: %s" % (args.scenario, note))
    for failure in checker.failures:
        print("%s: FAIL %s" % (args.scenario, failure))
    print("%s: %s" % (args.scenario, "PASS" if not checker.failures else "FAIL"))
    (folder / ("%s.json" % args.scenario)).write_text(json.dumps(
        dict(failures=checker.failures, notes=checker.notes,
             results={k: float(v) for k, v in results.items()})))
    return 0 if not checker.failures else 1


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# test_model.py
# Self-tests of the channel and receiver model
# ============================================================================

import json
import os
import sys
import tempfile

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import channel as ch  # noqa: E402
import dbp  # noqa: E402
import fiber  # noqa: E402
import fftref  # noqa: E402
import gen  # noqa: E402
import pilot  # noqa: E402
import probe  # noqa: E402
import receiver as rx  # noqa: E402
import scenario as scn  # noqa: E402
import score  # noqa: E402

# Register values of the scenarios: faster ADC loops and MIMO steps than the reset values
SCENARIO_REGISTERS = {"ADC_LOOP": 0x00070868, "MIMO_CTRL": 0x00066600, "MIMO_UPDATES": 0x00300030}
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


def band_limited(rng, n, fraction):
    spec = np.fft.fft(rng.standard_normal(n) + 1j * rng.standard_normal(n))
    spec[np.abs(np.fft.fftfreq(n)) >= fraction / 2] = 0
    return np.fft.ifft(spec)


def settings(**regs):
    r = dict(scn.REGISTER_RESET)
    r["FFT_SCALE"] = scn.FFT_SCALE_RESET[256]
    r.update(regs)
    return rx.decode_registers(r)


# ----------------------------------------------------------------------------
# Transforms
# ----------------------------------------------------------------------------
def test_digit_order():
    for log2n in (4, 8, 10):
        n = 1 << log2n
        perm = fftref.perm_bin(np.arange(n), log2n)
        assert sorted(perm.tolist()) == list(range(n))
        assert perm[1] == n // 2 and perm[n // 2] == 1
        # Bins k and k + N/2 sit in adjacent positions 2j and 2j + 1
        assert np.all(perm[1::2] - perm[0::2] == n // 2)


def test_fft_reference():
    rng = np.random.default_rng(7)
    for n, fwd_mask, inv_mask in ((256, 0x55, 0xAA), (1024, 0x155, 0x2AA)):
        x = rng.standard_normal(n) + 1j * rng.standard_normal(n)
        spec = fftref.forward(x, fwd_mask)
        log2n = fftref.log2_exact(n)
        k = fftref.perm_bin(np.arange(n), log2n)
        direct = np.array([np.sum(x * np.exp(-2j * np.pi * kk * np.arange(n) / n)) for kk in k[:8]])
        assert np.allclose(spec[:8], direct * 2.0 ** -fftref.shift_count(fwd_mask))
        back = fftref.inverse(spec, inv_mask)
        assert np.allclose(back, x), "default schedules must give unity round trip"
        assert fftref.sqnr_db(x, back) > 200


# ----------------------------------------------------------------------------
# Dispersion compensation round trip
# ----------------------------------------------------------------------------
def cd_round_trip(points, disp):
    rng = np.random.default_rng(points)
    words = 64
    n = words * ch.LANES
    pad = 4096
    x = band_limited(rng, n + 2 * pad, 0.6)
    y = band_limited(rng, n + 2 * pad, 0.6)
    freq = np.fft.fftfreq(x.size, 1.0 / ch.FS)
    h = ch.cd_response(freq, disp, +1.0)
    xd = np.fft.ifft(np.fft.fft(x) * h)[pad:pad + n]
    yd = np.fft.ifft(np.fft.fft(y) * h)[pad:pad + n]
    s = settings(DISP=disp & 0x3FFFF)
    fd = rx.FrequencyDomain(s, points, n)
    for c in range(words):
        fd.push(xd[c * ch.LANES:(c + 1) * ch.LANES], yd[c * ch.LANES:(c + 1) * ch.LANES])
        while fd.ready():
            fd.process()
    lo, hi = points, n - points
    ref = x[pad + lo:pad + hi]
    got = fd.out_x[lo:hi]
    power = np.abs(fd.out_x[lo:hi]) ** 2 + np.abs(fd.out_y[lo:hi]) ** 2
    power_in = np.abs(x[pad + lo:pad + hi]) ** 2 + np.abs(y[pad + lo:pad + hi]) ** 2
    return fftref.sqnr_db(ref, got), fftref.sqnr_db(power_in, power)


def test_cd_round_trip():
    # Where the compensating response fits the discarded quarters, the round trip is exact
    for points, disp in ((256, 6000), (256, -6000), (1024, 25000), (1024, -25000)):
        sqnr, power = cd_round_trip(points, disp)
        assert sqnr > 45, "overlap-save round trip %d points, %d ps/nm: %.1f dB" % (points, disp, sqnr)
        assert power > 45
    # At the range ends the response at the reset band edge only just fits them; report the figure
    for points, disp in ((256, 12000), (1024, 50000)):
        sqnr, _ = cd_round_trip(points, disp)
        print("      round trip at %d ps/nm, %d points: %.1f dB" % (disp, points, sqnr))


def test_cd_framing_exact():
    # Block b holds samples (N/2)b - N/4 on; its middle half is the circular convolution
    points = 256
    rng = np.random.default_rng(11)
    words = 6
    x = rng.standard_normal(words * ch.LANES) + 1j * rng.standard_normal(words * ch.LANES)
    s = settings(DISP=12000)
    fd = rx.FrequencyDomain(s, points, x.size)
    for c in range(words):
        fd.push(x[c * ch.LANES:(c + 1) * ch.LANES], x[c * ch.LANES:(c + 1) * ch.LANES])
        while fd.ready():
            fd.process()
    g = np.fft.ifft(rx.cd_band_coefficient(points, 12000, scn.REGISTER_RESET["CD_BAND"]))
    padded = np.concatenate([np.zeros(points // 4, dtype=complex), x, np.zeros(points, dtype=complex)])
    for b in range(1, words - 1):
        block = padded[(points // 2) * b:(points // 2) * b + points]
        for n in (points // 4, points // 2, 3 * points // 4 - 1):
            direct = np.sum(block * g[(n - np.arange(points)) % points])
            assert abs(direct - fd.out_x[(points // 2) * b + n - points // 4]) < 1e-9


def test_cd_sign():
    # The receiver's own coefficient cancels the channel's, the opposite does not
    freq = np.linspace(-ch.FS / 2, ch.FS / 2, 101)
    assert np.allclose(ch.cd_response(freq, 9000, +1) * ch.cd_response(freq, 9000, -1), 1)
    assert not np.allclose(ch.cd_response(freq, 9000, +1) * ch.cd_response(freq, -9000, -1), 1)


# ----------------------------------------------------------------------------
# ADC model
# ----------------------------------------------------------------------------
def test_adc_model_matches_fixed_words():
    p = scn.resolve({"name": "t", "seed": 3, "clocks": 40, "score_windows": [],
                     "lane_skew": [0, 5, 17, 127], "esn0_db": 20.0, "disp_ps_nm": 2000,
                     "phi_init": 0.3})
    chan = ch.generate(p, np.random.default_rng(3))
    fixed = ch.adc_words_fixed(chan["wave"], p["phi_init_q30"], p["lane_skew"], 40)
    model = ch.AdcModel(chan["wave"], p["phi_init_q30"], p["lane_skew"])
    stepped = np.stack([model.next_word(ch.SYNTH_MID) for _ in range(40)])
    assert np.array_equal(fixed, stepped)
    # A word above mid-scale moves the phase down, so samples come earlier
    model = ch.AdcModel(chan["wave"], 0, [0, 0, 0, 0])
    model.next_word(ch.SYNTH_MID + 1000)
    assert model.phi_q30 == -128 * 1000


def test_adc_files_round_trip():
    rng = np.random.default_rng(5)
    codes = rng.integers(-128, 128, size=(3, 4, ch.LANES))
    wave = rng.integers(-32768, 32768, size=(10, 4)).astype(np.int16)
    with tempfile.TemporaryDirectory() as tmp:
        scn.write_adc_hex(os.path.join(tmp, "adc.hex"), codes)
        scn.write_wave_hex(os.path.join(tmp, "wave.hex"), wave)
        lines = open(os.path.join(tmp, "adc.hex")).read().split()
        assert len(lines) == 3 and all(len(line) == 1024 for line in lines)
        word = int(lines[1], 16)
        for lane in range(4):
            for sample in (0, 1, 77, 127):
                v = (word >> (1024 * lane + 8 * sample)) & 0xFF
                assert v - 256 * (v >= 128) == codes[1, lane, sample]
        rows = open(os.path.join(tmp, "wave.hex")).read().split()
        assert len(rows) == 10
        for m in (0, 9):
            v = int(rows[m], 16)
            for comp in range(4):
                u = (v >> (16 * comp)) & 0xFFFF
                assert u - 65536 * (u >= 32768) == wave[m, comp]


def test_soft_dump_round_trip():
    rng = np.random.default_rng(6)
    re = rng.integers(-127, 128, size=(2, 2 * ch.SYMS))
    im = rng.integers(-127, 128, size=(2, 2 * ch.SYMS))
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "soft.txt")
        scn.write_soft(path, re, im)
        z = score.read_dump(path, 2)
    assert np.array_equal(z.real, re) and np.array_equal(z.imag, im)
    # Symbol 63 of X is the first field's first four digits, I then Q
    line = scn.soft_line(re[0, :64], im[0, :64], re[1, :64], im[1, :64])
    assert int(line[0:2], 16) == re[0, 63] & 0xFF and int(line[2:4], 16) == im[0, 63] & 0xFF


# ----------------------------------------------------------------------------
# Receiver loops
# ----------------------------------------------------------------------------
def run_case(clocks, **kw):
    regs = dict(SCENARIO_REGISTERS)
    regs.update(kw.pop("registers", {}))
    definition = {"name": "t", "clocks": clocks, "score_windows": [[clocks - 600, clocks - 8]],
                  "registers": regs}
    definition.update(kw)
    p = scn.resolve(definition)
    chan = ch.generate(p, np.random.default_rng(p["seed"] + 1))
    codes = ch.adc_words_fixed(chan["wave"], 0, p["lane_skew"], clocks)
    s = rx.decode_registers(p["regs"])
    res = rx.run(s, p["fft_points"], clocks, adc_words=codes)
    (snr, detail), = score.windows_snr(res["z"], p["score_windows"], chan["tx"], chan["tx_k0"])
    return snr, detail, res, p


def test_mimo_convergence_and_snr_qpsk():
    snr, detail, res, p = run_case(2200, seed=21, modulation="qpsk", esn0_db=12.0, disp_ps_nm=8000)
    assert detail[0]["tx_pol"] != detail[1]["tx_pol"]
    assert res["mode_trace"][-1] == rx.EQ_DD
    # Within 0.6 dB of Es/N0 with 15 taps and block updates
    assert snr > 12.0 - 0.6, "QPSK SNR %.2f dB" % snr


def test_mimo_convergence_and_snr_16qam():
    snr, detail, res, p = run_case(4200, seed=22, modulation="16qam", esn0_db=18.0, disp_ps_nm=-6000,
                                   registers={"FOE_CTRL": 0x10A, "BPS_CTRL": 0x1C0F})
    assert detail[0]["tx_pol"] != detail[1]["tx_pol"]
    assert snr > 18.0 - 1.5, "16QAM SNR %.2f dB" % snr


def test_foe_capture():
    for offset in (2.0e9, -2.0e9):
        snr, detail, res, p = run_case(2000, seed=23, modulation="qpsk", esn0_db=12.0, disp_ps_nm=0,
                                       freq_offset_hz=offset, registers={"FOE_CTRL": 0x108})
        expected = 2 * np.pi * offset / ch.RS
        got = res["foe_step"][-1]
        # Within 0.3 degree per symbol of the applied offset
        assert abs(got - expected) < np.deg2rad(0.3), \
            "offset %.1f GHz: step %.4f, expected %.4f" % (offset / 1e9, got, expected)
        assert snr > 11.0


# ----------------------------------------------------------------------------
# Phase search and slip count
# ----------------------------------------------------------------------------
def bps_on_symbols(symbols_per_pol, half_window, threshold):
    clocks = symbols_per_pol.shape[1] // ch.SYMS
    s = settings(BPS_CTRL=(threshold << 8) | half_window, FOE_CTRL=0x6)
    be = rx.BackEnd(s, clocks * ch.SYMS, np.zeros(clocks, dtype=np.int8))
    be.y[:] = symbols_per_pol
    be.foe_rot[:] = 1.0
    for c in range(clocks):
        be.search_word(c)
    return be


def stepped_symbols(rng, clocks, step_deg, step_at, esn0_db=30.0):
    n = clocks * ch.SYMS
    pts = ch.constellation(ch.MOD_QPSK)
    tx = pts[rng.integers(0, 4, size=(2, n))]
    noise = (rng.standard_normal((2, n)) + 1j * rng.standard_normal((2, n))) * np.sqrt(0.5 * 10 ** (-esn0_db / 10))
    phase = np.where(np.arange(n) >= step_at, np.deg2rad(step_deg), 0.0) + 0.1
    return tx * np.exp(1j * phase)[None, :] + noise, tx


def test_bps_slip_on_forced_step():
    rng = np.random.default_rng(31)
    # A 42 degree step is one ambiguous jump per polarization with a single-symbol window
    y, _ = stepped_symbols(rng, 8, 42.0, 300)
    be = bps_on_symbols(y, 0, 0x1C)
    assert be.slips == 2, "slips %d" % be.slips
    assert all(s == 300 for s in be.slip_symbols)
    # A 30 degree step is tracked, not counted
    y, _ = stepped_symbols(rng, 8, 30.0, 300)
    assert bps_on_symbols(y, 0, 0x1C).slips == 0
    # A quarter-turn step is invisible to a four-fold search, so it is never counted
    y, tx = stepped_symbols(rng, 8, 90.0, 300)
    be = bps_on_symbols(y, 7, 0x1C)
    assert be.slips == 0
    z = be.z
    before = np.mean(z[:, 100:280] * np.conj(tx[:, 100:280]))
    after = np.mean(z[:, 320:480] * np.conj(tx[:, 320:480]))
    assert abs(np.angle(after / before) - np.pi / 2) < 0.1


def test_bps_tracks_phase_noise_without_slips():
    rng = np.random.default_rng(32)
    clocks = 40
    n = clocks * ch.SYMS
    pts = ch.constellation(ch.MOD_16QAM)
    tx = pts[rng.integers(0, 16, size=(2, n))]
    walk = np.cumsum(rng.standard_normal(n) * np.sqrt(2 * np.pi * 2e5 / ch.RS))
    noise = (rng.standard_normal((2, n)) + 1j * rng.standard_normal((2, n))) * np.sqrt(0.5 * 10 ** (-2.2))
    y = tx * np.exp(1j * walk)[None, :] + noise
    s = settings(BPS_CTRL=(0x1C << 8) | 15, FOE_CTRL=0x6, MODE=1)
    be = rx.BackEnd(s, n, np.ones(clocks, dtype=np.int8))
    be.y[:] = y
    be.foe_rot[:] = 1.0
    for c in range(clocks):
        be.search_word(c)
    assert be.slips == 0
    err = be.z * np.exp(1j * np.round(np.angle(np.mean(tx * np.conj(be.z))) / (np.pi / 2)) * np.pi / 2) - tx
    assert 10 * np.log10(np.mean(np.abs(tx) ** 2) / np.mean(np.abs(err) ** 2)) > 20.0


# ----------------------------------------------------------------------------
# Scoring
# ----------------------------------------------------------------------------
def test_score_rejects_bad_dumps():
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "d.txt")
        for text in ("", "zz\n", ("0" * 256 + " " + "0" * 255 + "\n")):
            with open(path, "w") as f:
                f.write(text)
            try:
                score.read_dump(path, 1)
            except score.ScoreError:
                continue
            raise AssertionError("dump %r was accepted" % text[:20])
        try:
            score.read_dump(os.path.join(tmp, "missing.txt"), 1)
        except score.ScoreError:
            pass
        else:
            raise AssertionError("missing dump was accepted")


def test_score_alignment():
    rng = np.random.default_rng(41)
    k0 = -700
    tx = ch.constellation(ch.MOD_16QAM)[rng.integers(0, 16, size=(2, 6000))]
    words = 60
    z = np.zeros((2, words * ch.SYMS), dtype=complex)
    s = np.arange(words * ch.SYMS)
    # Output X is transmitted Y delayed by 3 and turned a quarter, output Y is X delayed by 5
    z[0] = tx[1, s - 3 - k0] * 1j * 0.8
    z[1] = tx[0, s - 5 - k0] * -1 * 1.3
    noise = (rng.standard_normal(z.shape) + 1j * rng.standard_normal(z.shape)) * 0.01
    snr, detail = score.window_snr(z + noise * np.abs(z).mean(), 0, tx, k0)
    assert detail[0]["tx_pol"] == 1 and detail[0]["delay"] == 3
    assert detail[1]["tx_pol"] == 0 and detail[1]["delay"] == 5
    assert 30 < snr < 40
    # A quarter-turn slip every five words costs nothing but the alignment must hold
    slips = np.repeat(1j ** rng.integers(0, 4, size=words // 5), 5 * ch.SYMS)
    snr_slipped, detail = score.window_snr((z + noise * np.abs(z).mean()) * slips[None, :], 0, tx, k0)
    assert detail[0]["delay"] == 3 and detail[1]["delay"] == 5
    assert abs(snr_slipped - snr) < 0.01


def pack_cpx(values):
    pairs = np.stack([np.round(values.real), np.round(values.imag)], axis=1)[::-1]
    return np.clip(pairs, -32768, 32767).astype(">i2").tobytes().hex()


def test_probe_check():
    rng = np.random.default_rng(51)
    n = 256
    x = np.round((rng.standard_normal(n) + 1j * rng.standard_normal(n)) * 1000)
    spec = fftref.forward(x, 0x55)
    back = fftref.inverse(np.round(spec), 0xAA)
    good = ["F 85 %s %s" % (pack_cpx(x), pack_cpx(spec)), "I 170 %s %s" % (pack_cpx(np.round(spec)), pack_cpx(back))]
    bad_out = spec.copy()
    bad_out[3] += 2000
    with tempfile.TemporaryDirectory() as tmp:
        path = os.path.join(tmp, "probe.txt")
        open(path, "w").write("\n".join(good) + "\n")
        assert probe.main(["probe", path, "60"]) == 0
        open(path, "w").write("F 85 %s %s\n" % (pack_cpx(x), pack_cpx(bad_out)))
        assert probe.main(["probe", path, "60"]) == 1
        # Digit order matters: a natural-order output fails
        natural = np.fft.fft(x) * 2.0 ** -4
        open(path, "w").write("F 85 %s %s\n" % (pack_cpx(x), pack_cpx(natural)))
        assert probe.main(["probe", path, "20"]) == 1
        open(path, "w").write("")
        assert probe.main(["probe", path, "60"]) == 1
        open(path, "w").write("F 85 xyz 00\n")
        assert probe.main(["probe", path, "60"]) == 1


def test_pattern_scenario():
    cases = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    definition = scn.load(os.path.join(cases, "pattern.json"))
    definition["clocks"] = 300
    results, res = gen.build(definition, None, write_vectors=False)
    assert results["pattern_mismatches"] == 0
    # A one-word latency error must be seen
    z = np.roll(res["z"], ch.SYMS, axis=1)
    marks = (np.arange(300) % 256)
    assert score.check_pattern(z, None, 300, marks.tolist()) > 0


def test_slip_pattern():
    # One slip per step of 15 test phases and polarization, none for 12, marks kept
    cases = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")
    definition = scn.load(os.path.join(cases, "slip_pattern.json"))
    results, res = gen.build(definition, None, write_vectors=False)
    assert results["pattern_mismatches"] == 0
    words = sorted(int(k) // ch.SYMS for k in res["slip_symbols"])
    assert words == [200, 200, 300, 400, 500, 500, 700, 700]
    definition["pattern_steps"] = [[200, 16, 0]]
    try:
        gen.build(definition, None, write_vectors=False)
    except ValueError:
        pass
    else:
        raise AssertionError("a step of 16 test phases was accepted")


def test_score_end_to_end():
    # The model's own 8-bit output scores within a small penalty, and a noisier copy fails
    definition = {"name": "e2e", "seed": 61, "clocks": 1800, "modulation": "qpsk", "esn0_db": 14.0,
                  "disp_ps_nm": 4000, "score_windows": [[1200, 1790]], "registers": dict(SCENARIO_REGISTERS)}
    with tempfile.TemporaryDirectory() as tmp:
        folder = os.path.join(tmp, "e2e")
        gen.build(definition, folder)
        dump = os.path.join(folder, "model_soft.txt")
        assert score.main(["score", dump, folder]) == 0
        lines = open(dump).read().split("\n")
        rng = np.random.default_rng(62)
        noisy = []
        for line in lines[:-1]:
            x, y = scn.parse_soft_line(line)
            x = x + (rng.standard_normal(64) + 1j * rng.standard_normal(64)) * 12
            y = y + (rng.standard_normal(64) + 1j * rng.standard_normal(64)) * 12
            clip = lambda v: np.clip(np.round(v), -128, 127).astype(np.int64)
            noisy.append(scn.soft_line(clip(x.real), clip(x.imag), clip(y.real), clip(y.imag)))
        bad = os.path.join(tmp, "noisy.txt")
        open(bad, "w").write("\n".join(noisy) + "\n")
        assert score.main(["score", bad, folder]) == 1
        open(bad, "w").write("\n".join(noisy[:-1]) + "\n")
        assert score.main(["score", bad, folder]) == 1


def test_xy_phase_at_dd():
    # Without rotation the equalizer starts at its solution, so the outputs enter DD with the
    # transmitted phase between them, folded into a quarter turn
    for applied, expect in ((30.0, 30.0), (-70.0, 20.0)):
        definition = {"name": "xy", "seed": 63, "clocks": 2000, "modulation": "16qam", "esn0_db": 30.0,
                      "rotation": "identity", "tx_y_phase_deg": applied,
                      "xy_phase_dd": {"deg": expect, "limit_deg": 2.0},
                      "score_windows": [[1700, 1990]], "registers": dict(SCENARIO_REGISTERS)}
        results, _ = gen.build(definition, None, write_vectors=False)
        assert abs(results["xy_phase_dd_deg"] - expect) <= 2.0


# ----------------------------------------------------------------------------
# Backpropagation step
# ----------------------------------------------------------------------------
def dbp_integer_phase(xr, xq, yr, yq, valid, taps, xi):
    """PHI of every sample by the exact integer arithmetic of the unit's document."""
    words = valid.size
    p = (xr * xr + xq * xq + yr * yr + yq * yq) // (1 << 10)
    p = p * np.repeat(valid, ch.LANES)
    pad = np.concatenate([np.zeros(8, dtype=np.int64), p, np.zeros(8, dtype=np.int64)])
    n = p.size
    s = taps[0] * p
    for k in range(1, 9):
        s = s + taps[k] * (pad[8 - k:8 - k + n] + pad[8 + k:8 + k + n])
    q = np.clip(s // (1 << 14), -(1 << 17), (1 << 17) - 1)
    qbar = 0
    after = []
    for w in range(words):
        if valid[w]:
            total = int(np.sum(q[w * ch.LANES:(w + 1) * ch.LANES]))
            qbar = qbar + (8 * total - qbar) // (1 << 10)
        after.append(qbar)
    used = np.array([after[w - 8] if w >= 8 else 0 for w in range(words)], dtype=np.int64)
    d = 16 * q - np.repeat(used, ch.LANES) // (1 << 6)
    return (xi * d // (1 << 16)) % (1 << 16)


def test_dbp_matches_integer_arithmetic():
    rng = np.random.default_rng(71)
    words = 40
    n = words * ch.LANES
    comps = np.clip(np.round(rng.standard_normal((4, n)) * 1448 * (1 + 0.5 * np.sin(np.arange(n) / 37.0))),
                    -32768, 32767).astype(np.int64)
    taps = dbp.quantize_taps(fiber.gaussian_taps(2.5))
    for xi in (4096, -3000, 2 ** 17 - 1):
        valid = np.ones(words, dtype=np.int8)
        phi = dbp_integer_phase(*comps, valid, taps, xi)
        x = comps[0] + 1j * comps[1]
        y = comps[2] + 1j * comps[3]
        en = np.ones(words, dtype=np.int8)
        ox, oy, peak = dbp.apply(x, y, en, np.full(words, xi), taps)
        turns = np.angle(ox * np.conj(x)) / (2 * np.pi)
        same = np.angle(oy * np.conj(y)) / (2 * np.pi)
        diff = np.mod(turns - phi / 65536.0 + 0.5, 1.0) - 0.5
        # The floor of q (one unit of 2^10 squared codes) and of PHI bound the difference
        limit = 2.0 ** -15 + 3 * abs(xi) * 2.0 ** -28
        assert np.max(np.abs(diff)) < limit, "XI %d: phase off by %.2e turns" % (xi, np.max(np.abs(diff)))
        assert np.allclose(np.mod(turns - same + 0.5, 1.0) - 0.5, 0, atol=1e-9)
        assert peak < 1.0
    # Disabled words pass unchanged
    ox, oy, _ = dbp.apply(x, y, np.zeros(words, dtype=np.int8), np.full(words, 4096), taps)
    assert np.array_equal(ox, x) and np.array_equal(oy, y)


def test_dbp_registers():
    d = dbp.decode(dbp.REGISTER_RESET)
    assert d["en"] == 0 and d["xi"] == 0 and d["taps"].tolist() == [1 << 14] + [0] * 8
    taps = dbp.quantize_taps(fiber.gaussian_taps(3.0))
    assert taps[0] + 2 * np.sum(taps[1:]) == 1 << 14
    regs = dict(dbp.REGISTER_RESET, DBP_CTRL=1, DBP_XI=(-5000) & 0x3FFFF)
    regs.update(dbp.encode_taps(taps))
    d = dbp.decode(regs)
    assert d["en"] == 1 and d["xi"] == -5000 and np.array_equal(d["taps"], taps)
    en, xi, _ = dbp.schedule(dict(regs, DBP_CTRL=0), 100, on_clock=40, scale_clock=60)
    assert en[39] == 0 and en[40] == 1 and xi[59] == -5000 and xi[60] == -20000
    en, _, _ = dbp.schedule(regs, 100, plain=True)
    assert not np.any(en)


def test_dbp_definition_checks():
    base = {"name": "d", "seed": 1, "clocks": 1000, "score_windows": [[500, 990]],
            "registers": {"DBP_CTRL": 1, "DBP_XI": 4096}}
    p = scn.resolve(base)
    assert p["dbp_used"] and p["dbp_plain_channel"] == -1
    rows = scn.config_lines(p, 10, [0], 0)
    keys = [r.split()[0] for r in rows]
    at = keys.index("pattern")
    assert keys[at + 1:at + 4] == ["dbp_plain_channel", "dbp_on_clock", "dbp_scale_clock"]
    assert keys[-7:] == ["reg_" + name for name in dbp.REGISTER_ORDER]
    for bad in ({"dbp": {"on_clock": 100}},
                {"dbp": {"plain_channel": 2}},
                {"dbp": {"min_gain_db": 1.0}},
                {"build": "large", "dbp": {"on_clock": 102}, "registers": {"DBP_XI": 4096}},
                {"dbp": {"scale_clock": 100}, "registers": {"DBP_XI": 40000}},
                {"link": {"spans": 1}, "disp_ps_nm": 1000}):
        try:
            scn.resolve(dict(base, **bad))
        except ValueError:
            continue
        raise AssertionError("definition %s was accepted" % bad)


# ----------------------------------------------------------------------------
# Fiber link
# ----------------------------------------------------------------------------
def test_fiber_soliton():
    # A fundamental soliton of the Manakov equation keeps its shape over 40 dispersion
    # lengths, which fixes the sign and the 8/9 factor of the Kerr step
    link = fiber.resolve_link({"span_km": 200.0, "alpha_db_km": 1e-9, "steps_per_span": 200, "os": 8,
                               "pattern_log2": 8})
    n = 256 * 8
    t = (np.arange(n) - n // 2) / (8 * ch.RS)
    width = 10e-12
    beta2 = 17e-6 * ch.LAMBDA ** 2 / (2 * np.pi * ch.LIGHT) * 1e3
    peak = beta2 / (fiber.MANAKOV * link["gamma_w_km"] * width ** 2)
    a = np.zeros((2, n), dtype=complex)
    a[0] = np.sqrt(peak) / np.cosh(t / width)
    out = fiber.propagate(a, link, None, noise=False)
    assert np.max(np.abs(np.abs(out[0]) - np.abs(a[0]))) < 0.01 * np.sqrt(peak)
    weak = fiber.propagate(a * 1e-4, link, None, noise=False) * 1e4
    assert np.max(np.abs(np.abs(weak[0]) - np.abs(a[0]))) > 0.5 * np.sqrt(peak)


def test_fiber_linear_limits():
    # Without noise at low power ideal compensation returns the symbols; with noise
    # the SNR is the amplifiers' ASE limit
    link = fiber.resolve_link({"spans": 3, "launch_dbm": -20.0, "steps_per_span": 4, "pattern_log2": 13})
    run = fiber.run_link(link, 5, ch.MOD_16QAM, noise=False)
    assert fiber.ideal_snr_db(fiber.ideal_samples(run["field"], link), run["symbols"]) > 45.0
    run = fiber.run_link(link, 5, ch.MOD_16QAM)
    snr = fiber.ideal_snr_db(fiber.ideal_samples(run["field"], link), run["symbols"])
    assert abs(snr - fiber.ase_snr_db(link)) < 0.3, "%.2f dB against %.2f dB" % (snr, fiber.ase_snr_db(link))


def test_fiber_step_halving():
    # The steps of the nonlinear scenario, on a shorter pattern
    definition = scn.load(os.path.join(CASES, "dbp_nl.json"))
    link = fiber.resolve_link(dict(definition["link"], pattern_log2=13))
    out = fiber.step_check(link, 3, ch.MOD_16QAM, fiber.gaussian_taps(1.0), 0.07)
    assert out["cdc_shift_db"] < fiber.STEP_SHIFT_LIMIT_DB, out
    assert out["dbp_shift_db"] < fiber.STEP_SHIFT_LIMIT_DB, out


def test_dbp_gain_end_to_end():
    # The model gains on a nonlinear link, the model's own soft symbols pass the gain
    # check, and a design whose step does nothing fails it
    regs = dict(SCENARIO_REGISTERS, FOE_CTRL=0x10A, BPS_CTRL=0x1C0F, DBP_XI=4300)
    regs.update(dbp.encode_taps(dbp.quantize_taps(fiber.gaussian_taps(1.5))))
    definition = {"name": "nl", "seed": 81, "clocks": 4200, "modulation": "16qam", "esn0_db": None,
                  "link": {"spans": 1, "launch_dbm": 12.0, "steps_per_span": 8},
                  "dbp": {"plain_channel": 1, "min_gain_db": 1.0, "on_clock": 3400},
                  "score_windows": [[3600, 4190]], "registers": regs}
    with tempfile.TemporaryDirectory() as tmp:
        folder = os.path.join(tmp, "nl")
        results, _ = gen.build(definition, folder)
        assert results["windows"][0]["gain_db"] > 1.0, results["windows"][0]
        with_step = os.path.join(folder, "model_soft.txt")
        alone = os.path.join(folder, "model_soft_plain.txt")
        assert score.main(["score", with_step, folder, "0"]) == 0
        assert score.main(["score", alone, folder, "1"]) == 0
        assert score.main(["score", with_step, folder]) == 1
        assert score.main(["score", "--gain", alone, with_step, folder]) == 0
        assert score.main(["score", "--gain", alone, alone, folder]) == 1

        # A quarter turn from word 3900 on costs no SNR but fails the quadrant check
        lines = open(with_step).read().split("\n")[:-1]
        turned = []
        for j, line in enumerate(lines):
            x, y = scn.parse_soft_line(line)
            if j >= 3900:
                x = x * 1j
                y = y * 1j
            turned.append(scn.soft_line(x.real.astype(np.int64), x.imag.astype(np.int64),
                                        y.real.astype(np.int64), y.imag.astype(np.int64)))
        bad = os.path.join(tmp, "turned.txt")
        open(bad, "w").write("\n".join(turned) + "\n")
        assert score.main(["score", bad, folder, "0"]) == 1


# ----------------------------------------------------------------------------
# Shaping and pilots
# ----------------------------------------------------------------------------
def pilot_stream(rng, words, period, starts, esn0_db, entropy=3.2, delays=(0, 0), exchange=False,
                 linewidth_hz=0.0, freq_hz=0.0, send=True, segments=None):
    """Derotator output of a link with a perfect equalizer: output q carries transmitted
    polarization q (the other one where exchanged) delayed by delays[q] symbols, with a
    common carrier phase, offset and Wiener phase noise, at Es/N0 over the stream's power.
    Returns the output and the transmitted symbols aligned with it."""
    margin = 256
    n = words * ch.SYMS
    k_index = np.arange(-margin, n + margin)
    tx = np.stack([pilot.shaped_symbols(rng, k_index.size, entropy) for _ in range(2)])
    if send:
        segments = segments or [(-(1 << 62), starts, pilot.DEFAULT_SEQUENCES)]
        pilot.insert_pilots(tx, k_index, np.ones(k_index.size, dtype=np.int8), period, segments)
    sent = np.empty((2, n), dtype=complex)
    for q in range(2):
        sent[q] = tx[q ^ int(exchange), np.arange(n) - delays[q] + margin]
    phase = rng.uniform(-np.pi, np.pi) + 2 * np.pi * freq_hz / ch.RS * np.arange(n)
    if linewidth_hz > 0:
        phase = phase + np.cumsum(rng.standard_normal(n) * np.sqrt(2 * np.pi * linewidth_hz / ch.RS))
    out = sent * np.exp(1j * phase)[None, :]
    sigma = np.sqrt(np.mean(np.abs(out) ** 2) * 10 ** (-esn0_db / 10) / 2)
    return out + sigma * (rng.standard_normal(out.shape) + 1j * rng.standard_normal(out.shape)), sent


def run_pilot_unit(v, schedule):
    words = v.shape[1] // ch.SYMS
    unit = pilot.PilotUnit(v, schedule, words)
    for w in range(words):
        unit.word(w)
    return unit


def phase_search(y, schedule=None, mode=ch.MOD_16QAM):
    """The back end's phase search, and the pilot unit where a schedule is given, on
    derotated symbols."""
    words = y.shape[1] // ch.SYMS
    s = settings(BPS_CTRL=0x1C0F, FOE_CTRL=0x6, MODE=mode)
    s["pilot_schedule"] = schedule
    be = rx.BackEnd(s, y.shape[1], np.full(words, mode, dtype=np.int8))
    be.y[:] = y
    be.foe_rot[:] = 1.0
    if schedule:
        be.v[:] = y
    for w in range(words):
        if schedule:
            be.pilot.word(w)
        if w >= 1:
            be.search_word(w - 1)
    be.search_word(words - 1)
    return be


def word_quadrants(z, sent):
    corr = np.sum((sent * np.conj(z)).reshape(2, -1, ch.SYMS), axis=2)
    return np.round(np.angle(corr) / (np.pi / 2)).astype(np.int64) % 4


def test_shaping_entropy():
    rng = np.random.default_rng(91)
    previous = np.inf
    for target in (3.2, 3.4, 3.6, 3.8, 4.0):
        nu = pilot.mb_parameter(target)
        assert 0.0 <= nu < previous
        previous = nu
        assert abs(pilot.entropy_bits(nu) - target) < 0.01
        # The drawn symbols carry the same entropy
        symbols = pilot.shaped_symbols(rng, 200000, target)
        _, counts = np.unique(np.round(symbols * pilot.GRID_SCALE), return_counts=True)
        freq = counts / counts.sum()
        drawn = -np.sum(freq * np.log2(freq))
        assert abs(drawn - target) < 0.01, "entropy %.3f drawn for %.2f" % (drawn, target)
    for bad in (3.0, 4.1):
        try:
            scn.resolve({"name": "s", "seed": 1, "clocks": 100, "score_windows": [], "modulation": "16qam",
                         "shaping": {"entropy": bad}})
        except ValueError:
            continue
        raise AssertionError("entropy %.1f was accepted" % bad)


def test_shaping_fourth_power():
    shaped = pilot.fourth_power_ratio(3.2)
    uniform = pilot.fourth_power_ratio(4.0)
    assert abs(uniform - 0.68) < 0.005 and abs(shaped - 0.15) < 0.01, (uniform, shaped)
    assert shaped < uniform / 4
    rng = np.random.default_rng(92)
    s = pilot.shaped_symbols(rng, 400000, 3.2)
    drawn = abs(np.mean(s ** 4)) / np.mean(np.abs(s) ** 2) ** 2
    assert abs(drawn - shaped) < 0.01
    # Godard radius of the stream: uniform 16QAM, and shaped with one corner pilot in 32
    assert abs(pilot.cma_radius(ch.MOD_16QAM) - 1.32) < 1e-9
    e2, e4, _ = pilot.moments(pilot.shaped_probabilities(3.2), pilot.GRID / pilot.GRID_SCALE)
    expect = (31 * e4 + 1.8 ** 2) / (31 * e2 + 1.8)
    assert abs(pilot.cma_radius(ch.MOD_16QAM, 3.2, 32) - expect) < 1e-12
    print("      |E[s^4]|/E[|s|^2]^2 %.3f at 3.2 bits, %.3f uniform; CMA radius %.3f at 3.2 bits, P = 32"
          % (shaped, uniform, expect))


def test_pilot_insertion():
    figures = pilot.correlation_figures(pilot.DEFAULT_SEQUENCES)
    assert abs(figures["peak"] - 64) < 1e-9
    assert max(figures["auto_x"], figures["auto_y"], figures["cross"]) < 10.5, figures
    rng = np.random.default_rng(93)
    k_index = np.arange(-100, 9000)
    mod = np.where(k_index < 4000, ch.MOD_16QAM, ch.MOD_QPSK).astype(np.int8)
    sym = ch.transmit_symbols(rng, k_index.size, mod, 3.2)
    seq = list(pilot.DEFAULT_SEQUENCES)
    segments = [(-(1 << 62), [70, 1000], seq), (6400, [5, 9], seq[::-1])]
    mask = pilot.insert_pilots(sym, k_index, mod, 16, segments)
    for pol, (start, later) in enumerate(((70, 5), (1000, 9))):
        ks = k_index[mask[pol]]
        before = ks[ks < 6400]
        assert np.all((before - start) % 16 == 0) and np.all(np.diff(before) == 16)
        assert np.all((ks[ks >= 6400] - later) % 16 == 0)
        # Element ((k - start) / 16) mod 64 of the sequence, on the 16QAM corners, then QPSK
        k = 70 + 16 * 3 if pol == 0 else 1000 - 16 * 5
        value = sym[pol, k - k_index[0]]
        element = ((k - start) // 16) % 64
        assert np.isclose(value, np.sqrt(1.8) * pilot.sequence_points(seq[pol])[element])
        k = later + 16 * 400
        element = ((k - later) // 16) % 64
        assert np.isclose(sym[pol, k - k_index[0]], pilot.sequence_points(seq[1 - pol])[element])
    assert np.count_nonzero(mask) == sum(np.count_nonzero(mask[q]) for q in range(2))


def test_pilot_acquisition():
    # Outputs exchanged and a few symbols apart, laser phase noise and a small offset
    rng = np.random.default_rng(94)
    dwell = 1
    for period in pilot.PERIODS:
        settings = pilot.receiver_settings(period=period, dwell=dwell)
        bound = pilot.acquisition_word(0, settings)
        words = bound + 2 * period
        starts = [int(v) for v in rng.integers(0, 64 * period, 2)]
        delays = (3, -2)
        v, _ = pilot_stream(rng, words, period, starts, 18.0, delays=delays, exchange=True,
                            linewidth_hz=2e5, freq_hz=2e7)
        unit = run_pilot_unit(v, [(0, settings)])
        for q in range(2):
            status = unit.status(q)
            expect = pilot.expected_lock(starts[1 - q], delays[q], period)
            found = (status.get("position"), status.get("shift"))
            assert status["state"] == "LOCKED" and found == expect, (period, q, status, expect)
            assert status["sequence"] == 1 - q and status["exchanged"] == 1
            lock = unit.first_lock_word(q)
            assert lock == bound, "P = %d locked at word %d, not %d" % (period, lock, bound)
        print("      P = %d: locked at word %d and %d (acquisition word %d)"
              % (period, unit.first_lock_word(0), unit.first_lock_word(1), bound))


def test_pilot_no_lock_without_pilots():
    # Several scans of a link without pilots: no candidate passes the peak test, so none is
    # verified, the phase stays exactly zero and the receiver's symbols are those of the blind
    # receiver bit for bit
    rng = np.random.default_rng(95)
    period = 16
    scans = 6
    words = scans * (period * period + pilot.PILOT_GAP) + pilot.PILOT_GAP
    y, _ = pilot_stream(rng, words, period, [0, 0], 18.0, send=False, linewidth_hz=2e5)
    schedule = [(0, pilot.receiver_settings(period=period))]
    with_unit = phase_search(y, schedule)
    blind = phase_search(y)
    unit = with_unit.pilot
    ends = [info for _, _, name, info in unit.events if name == "scan"]
    assert len(ends) == 2 * scans
    assert not any(name == "verify" for _, _, name, _ in unit.events)
    assert not np.any(unit.state_trace >= pilot.STATE_VERIFY)
    assert not np.any(unit.phase)
    assert np.array_equal(with_unit.z, blind.z) and with_unit.slips == blind.slips
    ratio = max(info["ratio"] for info in ends)
    assert ratio < pilot.PEAK_RATIO
    print("      %d scans, none verified, highest peak over mean %.2f against %.1f"
          % (len(ends) // 2, ratio, pilot.PEAK_RATIO))


def test_pilot_sequence_change_at_m0():
    # The transmitter exchanges its sequences at word 700: a lock loss, the held phase, then
    # a new lock on the other sequence, reported as exchanged. With M = 0 the pilot error
    # leaves the pilot under test out, so the change is seen. The phase search takes over
    # from the held phase and counts no slip.
    rng = np.random.default_rng(96)
    period = 16
    words = 1400
    seq = list(pilot.DEFAULT_SEQUENCES)
    segments = [(-(1 << 62), [40, 300], seq), (700 * ch.SYMS, [40, 300], seq[::-1])]
    y, sent = pilot_stream(rng, words, period, None, 18.0, segments=segments, linewidth_hz=2e5)
    be = phase_search(y, [(0, pilot.receiver_settings(period=period, half_window=0))])
    unit = be.pilot
    first = max(unit.first_lock_word(q) for q in range(2))
    again = max(unit.first_lock_word(q, 700) for q in range(2))
    quadrants = word_quadrants(be.z, sent)
    assert not np.any(quadrants[:, first:700]) and not np.any(quadrants[:, again:])
    assert not any(n >= ch.SYMS * first for n in be.slip_symbols)
    # Until the failing frame ends the unit tracks the other polarization's pilots, so the
    # phase that it holds is not the transmitted one
    print("      loss at word %d, new lock at word %d, %d of %d words between off the transmitted phase"
          % (min(w for w, _, name, _ in unit.events if name == "loss"), again, np.count_nonzero(quadrants[:, 700:again]), 2 * (again - 700)))
    for q in range(2):
        names = [(w, name) for w, pol, name, _ in unit.events if pol == q and name in ("lock", "loss")]
        assert [name for _, name in names] == ["lock", "loss", "lock"], names
        loss = names[1][0]
        assert 700 < loss <= 700 + 2 * period
        status = unit.status(q)
        assert status["state"] == "LOCKED" and status["sequence"] == 1 - q and status["exchanged"] == 1
        assert status["losses"] == 1
        # Phase held from the loss to the new lock
        held = unit.phase[q, ch.SYMS * loss:ch.SYMS * names[2][0]]
        assert np.all(held == held[0]) and held[0] == unit.phase[q, ch.SYMS * loss - 1]


def test_pilot_phase_noise_slips():
    # PS-16QAM at Es/N0 = 10 dB with 200 kHz of laser linewidth: the blind phase search
    # slips, the pilot receiver keeps the transmitted phase in every locked word
    rng = np.random.default_rng(97)
    period = 16
    words = 800
    y, sent = pilot_stream(rng, words, period, [100, 600], 10.0, linewidth_hz=2e5)
    blind = phase_search(y)
    settings = pilot.receiver_settings(period=period, half_window=3)
    aided = phase_search(y, [(0, settings)])
    unit = aided.pilot
    lock = max(unit.first_lock_word(q) for q in range(2))
    assert lock == pilot.acquisition_word(0, settings)
    blind_slips = int(np.count_nonzero(np.diff(word_quadrants(blind.z, sent)[:, lock:], axis=1)))
    counted = sum(1 for n in blind.slip_symbols if n >= ch.SYMS * lock)
    assert blind_slips >= 1 and counted >= 1
    turned = word_quadrants(aided.z, sent)[:, lock:]
    assert not np.any(turned), "%d locked words off the transmitted phase" % np.count_nonzero(turned)
    assert np.all(unit.locked[:, lock:])
    assert all(unit.status(q)["losses"] == 0 for q in range(2))
    assert not any(n >= ch.SYMS * lock for n in aided.slip_symbols)
    err = aided.z[:, ch.SYMS * lock:] - sent[:, ch.SYMS * lock:]
    snr = 10 * np.log10(np.mean(np.abs(sent[:, ch.SYMS * lock:]) ** 2) / np.mean(np.abs(err) ** 2))
    print("      blind: %d slips, %d counted; pilots: locked at word %d, no slip, %.2f dB"
          % (blind_slips, counted, lock, snr))


def test_pilot_offset_reach():
    # The estimate that leaves pilot k out sums cos(m * a) over m = 1 to M for a phase step a
    # per pilot, which changes sign at a = pi / (M + 1), and at M = 0 the neighbours' mean
    # wraps at a = pi / 2. A residual offset below Rs / (2 K), K = max(M + 1, 2) P, locks, one
    # above it fails every pilot and never locks.
    rng = np.random.default_rng(100)
    for period, half in ((32, 3), (16, 7), (64, 1), (32, 0)):
        reach = ch.RS * pilot.offset_reach(period, half)
        for fraction, locks in ((0.9, True), (1.1, False)):
            words = period * period + 5 * period + 2 * pilot.PILOT_GAP
            v, _ = pilot_stream(rng, words, period, [10, 20], 18.0, freq_hz=fraction * reach)
            unit = run_pilot_unit(v, [(0, pilot.receiver_settings(period=period, half_window=half))])
            assert (unit.first_lock_word(0) > 0) == locks, (period, half, fraction)
            if locks:
                assert unit.status(0)["state"] == "LOCKED" and unit.status(0)["losses"] == 0
            else:
                assert min(errors for _, _, errors in unit.frame_errors[0]) > 60


def foe_residuals(y, ring_select, avg_log2):
    """Every step estimate of the frequency estimator on the equalizer output y, in Hz."""
    words = y.shape[1] // ch.SYMS
    s = settings(FOE_CTRL=0x100 | avg_log2, MODE=1)
    s["foe_ring_select"] = ring_select
    be = rx.BackEnd(s, y.shape[1], np.ones(words, dtype=np.int8))
    wx = np.zeros((ch.SYMS, rx.MIMO_TAPS), dtype=complex)
    wy = np.zeros_like(wx)
    steps = []
    for c in range(words):
        wx[:, rx.MIMO_CENTER] = y[0, ch.SYMS * c:ch.SYMS * c + ch.SYMS]
        wy[:, rx.MIMO_CENTER] = y[1, ch.SYMS * c:ch.SYMS * c + ch.SYMS]
        count = len(be.foe_pending)
        be.filter_word(c, wx, wy)
        if len(be.foe_pending) > count:
            steps.append(be.foe_pending[-1][1])
    return np.array(steps) / (2 * np.pi) * ch.RS


def test_foe_ring_select():
    # PS-16QAM at 3.2 bits with pilots at P = 64 and Es/N0 = 18 dB at both capture edges
    # The residual must stay within half the pilot errors' reach, Rs / (4 K), with K = 128
    rng = np.random.default_rng(98)
    limit = ch.RS / (4 * 128)
    for offset in (2e9, -2e9):
        y, _ = pilot_stream(rng, 4096, 64, [0, 0], 18.0, linewidth_hz=2e5, freq_hz=offset)
        ring = np.abs(foe_residuals(y, 1, 8) - offset)
        every = np.abs(foe_residuals(y, 0, 8) - offset)
        assert ring.size == 16 and np.max(ring) < limit, np.max(ring)
        # Over all symbols the estimate leaves the interpolation's reach
        assert np.max(every) > limit
        print("      %+.0f GHz: ring select within %.1f MHz (limit %.1f MHz), all symbols %.0f MHz"
              % (offset / 1e9, np.max(ring) / 1e6, limit / 1e6, np.max(every) / 1e6))


def write_marks(path, masks, starts):
    """Pilot dump lines from [2, words, 64] masks and starts."""
    def hex64(bits):
        return "%016x" % sum(1 << i for i in range(ch.SYMS) if bits[i])
    with open(path, "w") as f:
        for w in range(masks.shape[1]):
            f.write("%s %s %s %s\n" % (hex64(masks[0, w]), hex64(starts[0, w]), hex64(masks[1, w]),
                                         hex64(starts[1, w])))


def marks_check(folder, res, tmp):
    # The pilot check of score.py passes the model's own soft symbols with the marks of its
    # locked words, and fails them with a mask one symbol off or a start one pilot late
    with open(os.path.join(folder, "scenario.json")) as f:
        resolved = json.load(f)
    segments = [(int(a), [int(v) for v in b], c) for a, b, c in resolved["pilot_segments"]]
    tx = np.load(os.path.join(folder, "tx.npz"))
    words = res["z"].shape[1] // ch.SYMS
    cfg = scn.read_keys(os.path.join(folder, "config.txt"))
    first, last = cfg["score_first_0"], cfg["score_last_0"]
    soft = os.path.join(folder, "model_soft.txt")
    z = score.read_dump(soft, words).astype(complex)
    masks = np.zeros((2, words, ch.SYMS), dtype=bool)
    starts = np.zeros_like(masks)
    for q in range(2):
        tx_pol, delay, _ = score.word_quadrants(z[q], first, last, tx["tx"], int(tx["tx_k0"]))
        m, st = score.expected_marks(segments, tx_pol, delay, words, resolved["pilot_period"])
        locked = res["pilot"].locked[q]
        masks[q, locked] = m[locked]
        starts[q, locked] = st[locked]
    path = os.path.join(tmp, "marks.txt")
    write_marks(path, masks, starts)
    assert score.main_pilot(path, soft, folder) == 0
    shifted = np.roll(masks, 1, axis=2)
    write_marks(path, shifted, starts & shifted)
    assert score.main_pilot(path, soft, folder) == 1
    late = np.roll(starts, resolved["pilot_period"], axis=2)
    write_marks(path, masks, late)
    assert score.main_pilot(path, soft, folder) == 1


def test_pilot_scenario_end_to_end():
    # A definition asks for shaping, pilots and the receiver options. The symbols are uniform
    # until word 1100, after the equalizer has entered DD mode. Pilot mode is switched on at word
    # 1300, once the frequency estimator has averaged a whole period since, and both outputs
    # lock where the transmitter put their pilots
    definition = {"name": "ps", "seed": 99, "clocks": 1900, "modulation": "16qam", "esn0_db": 18.0,
                  "disp_ps_nm": 2000, "rotation": "identity", "freq_offset_hz": 3e8,
                  "shaping": {"entropy": 3.2, "from_clock": 1100},
                  "pilot": {"period": 16, "receiver": {"enable": 0, "half_window": 7},
                            "receiver_changes": [{"clock": 1300, "enable": 1}]},
                  "receiver_options": {"cma_radius": "auto", "grad_advance": 1, "foe_ring_select": 1},
                  "score_windows": [[1650, 1890]],
                  "registers": dict(SCENARIO_REGISTERS, FOE_CTRL=0x108, BPS_CTRL=0x1C0F,
                                    MIMO_UPDATES=0x00200020)}
    with tempfile.TemporaryDirectory() as tmp:
        folder = os.path.join(tmp, "ps")
        results, res = gen.build(definition, folder)
        config = scn.read_keys(os.path.join(folder, "config.txt"))
        model = scn.read_keys(os.path.join(folder, "model.txt"))
        marks_check(folder, res, tmp)
    assert config["pilot_period"] == 16 and config["pilot_enable"] == 0 and config["pilot_changes"] == 1
    assert config["pilot_change_0_clock"] == 1300 and config["pilot_change_0_enable"] == 1
    assert config["reg_FOE_CTRL"] & scn.FOE_RING_SELECT
    # The equalizer starts on uniform symbols, so its radius is that of uniform 16QAM with pilots
    assert config["reg_CMA_RADIUS"] == int(round(4096 * pilot.cma_radius(ch.MOD_16QAM, 4.0, 16))) == 5617
    seq = [(config["pilot_seq_x_%d" % i] & 0xFFFFFFFF) << (32 * i) for i in range(4)]
    assert sum(seq) == pilot.DEFAULT_SEQUENCES[0]
    unit = res["pilot"]
    assert not np.any(unit.phase[:, :ch.SYMS * 1300]) and not np.any(unit.locked[:, :1300])
    for q, row in enumerate(results["pilot"]):
        assert row["match"] == 1 and row["state"] == "LOCKED", row
        lock = pilot.acquisition_word(1300, pilot.receiver_settings(period=16, half_window=7))
        assert row["lock_word"] == lock and row["turned_words"] == 0 and row["losses"] == 0
        assert model["pilot_lock_word_%d" % q] == row["lock_word"] and model["pilot_match_%d" % q] == 1
    assert results["windows"][0]["slips"] == 0
    print("      locked at word %d, %.2f dB at Es/N0 18 dB" % (results["pilot"][0]["lock_word"],
                                                            results["windows"][0]["snr_db"]))


def test_pilot_alias_lock():
    # +2 GHz is exactly 3 Rs / 32, so before the frequency estimate the pilots at P = 32 turn by
    # whole turns between pilots. The unit verifies and locks on them while the symbols between
    # them spin, which no pilot test can see: pilot mode waits for the frequency estimate.
    rng = np.random.default_rng(101)
    period = 32
    settings = pilot.receiver_settings(period=period)
    words = pilot.acquisition_word(0, settings) + 3 * period
    starts = [100, 700]
    v, sent = pilot_stream(rng, words, period, starts, 18.0, freq_hz=3 * ch.RS / 32)
    unit = run_pilot_unit(v, [(0, settings)])
    lock = pilot.acquisition_word(0, settings)
    z = v * np.exp(-1j * unit.phase)
    n = np.arange(ch.SYMS * lock, ch.SYMS * words)
    for q in range(2):
        assert unit.first_lock_word(q) == lock and unit.status(q)["losses"] == 0
        found = (unit.status(q)["position"], unit.status(q)["shift"])
        assert found == pilot.expected_lock(starts[q], 0, period)
        data = n[(n - starts[q]) % period != 0]
        corr = abs(np.sum(sent[q, data] * np.conj(z[q, data]))) / np.sum(np.abs(sent[q, data]) ** 2)
        assert corr < 0.05, corr
    print("      locked at word %d with the data spinning" % lock)


def test_pilot_shaped_uniform_start():
    # A rotation on which CMA leaves shaped 16QAM at 3.2 bits mixed: with uniform symbols until
    # the equalizer is decision directed, both outputs separate and follow the shaped signal
    definition = {"name": "start", "seed": 2101, "clocks": 5000, "modulation": "16qam", "esn0_db": 18.0,
                  "disp_ps_nm": 6000, "freq_offset_hz": 1e9, "score_windows": [[4000, 4990]],
                  "shaping": {"entropy": 3.2, "from_clock": 3000},
                  "receiver_options": {"cma_radius": "auto", "grad_advance": 1, "foe_ring_select": 1},
                  "registers": dict(SCENARIO_REGISTERS, FOE_CTRL=0x10A, BPS_CTRL=0x1C0F,
                                    MIMO_UPDATES=0x00400060)}
    p = scn.resolve(definition)
    assert p["shaping_from_clock"] == 3000
    assert p["regs"]["CMA_RADIUS"] == 5407 and p["regs"]["FOE_CTRL"] & scn.FOE_RING_SELECT
    with tempfile.TemporaryDirectory() as tmp:
        results, res = gen.build(definition, os.path.join(tmp, "start"), write_vectors=False)
    # The mode trace has one entry per update period
    assert np.count_nonzero(res["mode_trace"] == rx.EQ_DD) > 0
    first_dd = int(np.argmax(res["mode_trace"] == rx.EQ_DD)) * rx.UPDATE_WORDS
    assert first_dd < 3000, first_dd
    snr = results["windows"][0]["snr_db"]
    assert snr > 13.0, snr
    print("      decision directed from word %d, shaped from word 3000, %.2f dB" % (first_dd, snr))


TESTS = [v for k, v in sorted(globals().items()) if k.startswith("test_") and callable(v)]


if __name__ == "__main__":
    failed = 0
    for t in TESTS:
        try:
            t()
            print("pass  " + t.__name__)
        except Exception as exc:  # report every failure, then exit non-zero
            failed += 1
            print("FAIL  %s: %s" % (t.__name__, exc))
    print("%d of %d model tests passed" % (len(TESTS) - failed, len(TESTS)))
    sys.exit(1 if failed else 0)

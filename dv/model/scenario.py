# ============================================================================
# scenario.py
# Scenario definitions, defaults and folder files
# ============================================================================

import json
import os

import numpy as np

import channel as ch
import dbp
import fiber

# ----------------------------------------------------------------------------
# Register reset values of a channel page
# ----------------------------------------------------------------------------
REGISTER_ORDER = [
    "DISP", "MODE", "DESKEW", "ADC_LOOP", "GAIN_TARGET", "FFT_SCALE", "TED_CTRL",
    "FARROW_CTRL", "MIMO_CTRL", "MIMO_UPDATES", "FOE_CTRL", "BPS_CTRL", "FEC_SCALE",
] + dbp.REGISTER_ORDER

REGISTER_RESET = {
    "DISP":         0,
    "MODE":         0,
    "DESKEW":       0,
    "ADC_LOOP":     0x00070AAA,
    "GAIN_TARGET":  0x00000800,
    "TED_CTRL":     0x030A4410,
    "FARROW_CTRL":  0,
    "MIMO_CTRL":    0x000AAA00,
    "MIMO_UPDATES": 0x01000100,
    "FOE_CTRL":     0x00000106,
    "BPS_CTRL":     0x00001C07,
    "FEC_SCALE":    0x00000060,
    "CD_BAND":      0x00000134,
}
REGISTER_RESET.update(dbp.REGISTER_RESET)

# Registers that the testbench leaves at their reset value
REGISTER_FIXED = ("CD_BAND",)

FFT_SCALE_RESET = {256: 0x00AA0055, 1024: 0x02AA0155}
DISP_MAX = {256: 12000, 1024: 50000}

BUILD_POINTS = {"small": 256, "large": 1024}
BUILD_CHANNELS = {256: 2, 1024: 4}

# ----------------------------------------------------------------------------
# Definition defaults
# ----------------------------------------------------------------------------
DEFAULTS = {
    "build": "small",
    "modulation": "qpsk",
    "esn0_db": 18.0,
    "disp_ps_nm": 0,
    "rotation": "random",
    "freq_offset_hz": 0.0,
    "tx_linewidth_hz": 0.0,
    "lo_linewidth_hz": 0.0,
    "clock_ppm": 0.0,
    "timing_offset_sym": "random",
    "carrier_phase_rad": "random",
    "adc_loading_rms": 32.0,
    "dc_offset_codes": [0.0, 0.0, 0.0, 0.0],
    "iq_gain_db": [0.0, 0.0],
    "iq_phase_deg": [0.0, 0.0],
    "iq_skew_ps": [0.0, 0.0],
    "lane_skew": [0, 0, 0, 0],
    "adc_source": 0,
    "phi_init": 0.0,
    "mod_change": None,
    "phase_step": None,
    "pattern": False,
    "pattern_steps": [],
    "registers": {},
    "lock": None,
    "link": None,
    "dbp": None,
}

# Backpropagation entry of a definition, see resolve_dbp
DBP_DEFAULTS = {
    "plain_channel": -1,
    "on_clock":      -1,
    "scale_clock":   -1,
    "min_gain_db":   None,
}

# Lock checks at the reset settings, definition field to config key and scale
LOCK_FIELDS = [
    ("poll_words",      "lock_poll_words",      1),
    ("window_words",    "lock_window_words",    1),
    ("block_words",     "lock_block_words",     1),
    ("dc_word",         "lock_dc_word",         1),
    ("dc_limit",        "lock_dc_limit_e4",     1e4),
    ("gain_word",       "lock_gain_word",       1),
    ("gain_limit",      "lock_gain_limit_e4",   1e4),
    ("iq_word",         "lock_iq_word",         1),
    ("iq_corr_limit",   "lock_iq_corr_e4",      1e4),
    ("iq_ratio_limit",  "lock_iq_ratio_e4",     1e4),
    ("timing_word",     "lock_timing_word",     1),
    ("mimo_word",       "lock_mimo_word",       1),
    ("foe_word",        "lock_foe_word",        1),
    ("output_word",     "lock_output_word",     1),
]

MODULATIONS = {"qpsk": ch.MOD_QPSK, "16qam": ch.MOD_16QAM}


def to_signed32(v):
    v = int(v) & 0xFFFFFFFF
    return v - (1 << 32) if v >= 1 << 31 else v


def resolve(definition):
    """Fill defaults and draw every random value, in a fixed order from the seed."""
    p = dict(DEFAULTS)
    p.update(definition)
    for key in ("name", "seed", "clocks", "score_windows"):
        if key not in p:
            raise ValueError("scenario lacks " + key)
    rng = np.random.default_rng(int(p["seed"]))
    p["fft_points"] = BUILD_POINTS[p["build"]]
    if p["link"]:
        resolve_link(p, definition)
    if abs(p["disp_ps_nm"]) > DISP_MAX[p["fft_points"]]:
        raise ValueError("dispersion beyond the build's range")
    p["modulation"] = MODULATIONS[p["modulation"]] if isinstance(p["modulation"], str) else int(p["modulation"])

    if p["rotation"] == "random":
        jones = ch.haar_unitary(rng)
    elif p["rotation"] == "identity":
        jones = np.eye(2, dtype=complex)
    else:
        jones = np.array([[complex(*e) for e in row] for row in p["rotation"]])
    p["jones"] = jones
    p["jones_text"] = [[[float(e.real), float(e.imag)] for e in row] for row in jones]
    if p["timing_offset_sym"] == "random":
        if p["adc_source"]:
            p["timing_offset_sym"] = float(rng.uniform(0.0, 1.0))
        else:
            # Without the synthesizer loop keep the sampling phase clear of the Farrow clamp:
            # the phase is phi - 2*offset - walk-off (mod 2 samples)
            target = float(rng.uniform(-0.3, 0.3))
            walk = ch.cd_phase_constant() / np.pi * p["disp_ps_nm"] * 1e-3 * p["freq_offset_hz"] * ch.FS
            p["timing_offset_sym"] = float(((float(p["phi_init"]) - target - walk) / 2.0) % 1.0)
            p["sampling_phase_target"] = target
    if p["carrier_phase_rad"] == "random":
        p["carrier_phase_rad"] = float(rng.uniform(-np.pi, np.pi))
    if p["dc_offset_codes"] == "random":
        p["dc_offset_codes"] = [float(v) for v in rng.uniform(-3.0, 3.0, 4)]

    block_words = p["fft_points"] // 256
    if p["mod_change"]:
        p["mod_change_clock"] = int(p["mod_change"]["clock"])
        p["mod_after"] = MODULATIONS[p["mod_change"]["to"]]
        if p["mod_change_clock"] % block_words:
            raise ValueError("modulation change off a block boundary")
    else:
        p["mod_change_clock"] = -1
        p["mod_after"] = p["modulation"]
    if p["phase_step"]:
        p["phase_step_clock"] = int(p["phase_step"]["clock"])
        p["phase_step_deg"] = float(p["phase_step"]["deg"])
    else:
        p["phase_step_clock"] = -1
        p["phase_step_deg"] = 0.0

    # A step of 16 test phases or more has no unique quarter turn
    if p["pattern_steps"] and not p["pattern"]:
        raise ValueError("carrier steps belong to the pattern scenario")
    for step in p["pattern_steps"]:
        if len(step) != 3 or max(abs(int(v)) for v in step[1:]) > 15:
            raise ValueError("pattern step %s is not [word, x, y] within 15 test phases" % step)

    skew = [int(s) for s in p["lane_skew"]]
    top = max(skew)
    deskew = 0
    for lane, s in enumerate(skew):
        deskew |= (top - s) << (8 * lane)
    regs = dict(REGISTER_RESET)
    regs["FFT_SCALE"] = FFT_SCALE_RESET[p["fft_points"]]
    regs["DISP"] = int(p["disp_ps_nm"])
    regs["MODE"] = p["modulation"]
    regs["DESKEW"] = deskew
    for name, value in p["registers"].items():
        if name not in regs:
            raise ValueError("unknown register " + name)
        if name in REGISTER_FIXED:
            raise ValueError("register " + name + " is not programmed by the testbench")
        regs[name] = int(value, 0) if isinstance(value, str) else int(value)
    p["regs"] = regs
    resolve_dbp(p)
    p["phi_init_q30"] = int(round(float(p["phi_init"]) * 2 ** 30))
    if p["lock"]:
        p["lock_keys"] = lock_keys(p)
    return p


def resolve_link(p, definition):
    """The link sets the dispersion, and its periodic pattern allows neither a
    modulation change nor transmitter phase noise."""
    p["link"] = fiber.resolve_link(p["link"])
    disp = p["link"]["disp_ps_nm"]
    if disp != int(disp):
        raise ValueError("the link's dispersion is not a whole number of ps/nm")
    if "disp_ps_nm" in definition and int(definition["disp_ps_nm"]) != int(disp):
        raise ValueError("disp_ps_nm differs from the link's dispersion")
    p["disp_ps_nm"] = int(disp)
    if p["mod_change"] or p["tx_linewidth_hz"] > 0:
        raise ValueError("a link scenario has no modulation change and no transmitter phase noise")


def resolve_dbp(p):
    """Plain channel, setting changes and gain floor of the backpropagation scenarios."""
    d = dict(DBP_DEFAULTS)
    for key, value in (p["dbp"] or {}).items():
        if key not in d:
            raise ValueError("unknown backpropagation setting " + key)
        d[key] = value
    block_words = p["fft_points"] // 256
    plain = int(d["plain_channel"])
    if plain >= BUILD_CHANNELS[p["fft_points"]]:
        raise ValueError("plain channel %d beyond the build's channels" % plain)
    for key in ("on_clock", "scale_clock"):
        clock = int(d[key])
        if clock >= 0 and (clock % block_words or clock >= p["clocks"]):
            raise ValueError("backpropagation %s off a block boundary or past the run" % key)
    if int(d["on_clock"]) >= 0 and int(d["on_clock"]) == int(d["scale_clock"]):
        raise ValueError("the backpropagation changes need words of their own")
    settings = dbp.decode(p["regs"])
    if int(d["on_clock"]) >= 0 and settings["en"]:
        raise ValueError("on_clock needs DBP_CTRL.EN clear at the start")
    if int(d["scale_clock"]) >= 0 and abs(4 * settings["xi"]) >= 1 << (dbp.XI_BITS - 1):
        raise ValueError("four times DBP_XI does not fit its field")
    if d["min_gain_db"] is not None and plain < 0:
        raise ValueError("a gain floor needs a plain channel")
    p["dbp_plain_channel"] = plain
    p["dbp_on_clock"] = int(d["on_clock"])
    p["dbp_scale_clock"] = int(d["scale_clock"])
    p["dbp_min_gain_db"] = d["min_gain_db"]
    p["dbp_used"] = bool(settings["en"]) or p["dbp_on_clock"] >= 0


def lock_keys(p):
    """Lock check keys. The expected synthesizer word and frequency step follow from the
    channel alone: the word holds the clock offset times 2^30 and the step is the offset
    over the symbol rate in turns times 2^16."""
    lock = p["lock"]
    if p["modulation"] != ch.MOD_QPSK or p["mod_change_clock"] >= 0:
        raise ValueError("the lock checks measure the output SNR of QPSK")
    rows = [(key, int(round(float(lock[name]) * scale))) for name, key, scale in LOCK_FIELDS]
    need = p["clock_ppm"] * 1e-6 * 2 ** 30
    rows += [
        ("lock_synth_need", int(round(need))),
        ("lock_synth_limit", int(round(abs(need) * float(lock["synth_limit"])))),
        ("lock_tau_limit", int(round(float(lock["tau_limit_samples"]) * 2 ** 15))),
        ("lock_foe_step", int(round(p["freq_offset_hz"] / ch.RS * 2 ** 16))),
        ("lock_foe_limit", int(round(float(lock["foe_limit_deg"]) / 360.0 * 2 ** 16))),
        ("lock_snr_mdb", int(round((p["esn0_db"] - float(lock["snr_margin_db"])) * 1000))),
    ]
    return rows


def load(path):
    with open(path) as f:
        definition = json.load(f)
    definition.setdefault("name", os.path.splitext(os.path.basename(path))[0])
    return definition


# ----------------------------------------------------------------------------
# Folder files
# ----------------------------------------------------------------------------
def config_lines(p, wave_points, expect_slips, run_slips):
    rows = [
        ("fft_points", p["fft_points"]),
        ("clocks", p["clocks"]),
        ("adc_source", p["adc_source"]),
        ("phi_init_q30", p["phi_init_q30"]),
        ("wave_os", ch.WAVE_OS),
        ("wave_pad", ch.WAVE_PAD),
        ("wave_points", wave_points),
    ]
    rows += [("skew_%d" % lane, int(s)) for lane, s in enumerate(p["lane_skew"])]
    rows += [("mod_change_clock", p["mod_change_clock"]), ("mod_after", p["mod_after"])]
    rows.append(("score_windows", len(p["score_windows"])))
    for k, (first, last) in enumerate(p["score_windows"]):
        rows += [("score_first_%d" % k, int(first)), ("score_last_%d" % k, int(last)),
                 ("expect_slips_%d" % k, int(expect_slips[k]))]
    rows.append(("expect_slips_run", int(run_slips)))
    rows.append(("pattern", int(bool(p["pattern"]))))
    rows += [("dbp_plain_channel", p["dbp_plain_channel"]), ("dbp_on_clock", p["dbp_on_clock"]),
             ("dbp_scale_clock", p["dbp_scale_clock"])]
    rows += p.get("lock_keys", [])
    rows += [("reg_" + name, to_signed32(p["regs"][name])) for name in REGISTER_ORDER]
    return ["%s %d" % (k, v) for k, v in rows]


def read_keys(path):
    """key value file, strict: every line two fields, integer value."""
    out = {}
    with open(path) as f:
        for number, line in enumerate(f, 1):
            parts = line.split()
            if len(parts) != 2:
                raise ValueError("%s line %d does not parse" % (path, number))
            out[parts[0]] = int(parts[1])
    return out


def write_adc_hex(path, codes):
    # codes [clocks, 4, 128], line = packed [3:0][127:0][7:0], MSB first
    raw = codes.astype(np.int64).astype(np.uint8)[:, ::-1, ::-1].reshape(codes.shape[0], -1)
    with open(path, "w") as f:
        for row in raw:
            f.write(row.tobytes().hex())
            f.write("\n")


def write_wave_hex(path, wave):
    # wave [points, 4] int16 in XI, XQ, YI, YQ; line {YQ, YI, XQ, XI}
    be = np.ascontiguousarray(wave[:, ::-1]).astype(">i2")
    text = be.tobytes().hex()
    width = 16
    with open(path, "w") as f:
        chunk = 1 << 16
        for start in range(0, wave.shape[0], chunk):
            stop = min(start + chunk, wave.shape[0])
            seg = text[start * width:stop * width]
            f.write("\n".join(seg[i:i + width] for i in range(0, len(seg), width)))
            f.write("\n")


def soft_line(x_re, x_im, y_re, y_im):
    def field(re, im):
        pair = np.stack([re, im], axis=1)[::-1].astype(np.int64).astype(np.uint8)
        return pair.tobytes().hex()
    return field(x_re, x_im) + " " + field(y_re, y_im)


def write_soft(path, re, im):
    # re, im [2, clocks*64]
    words = re.shape[1] // ch.SYMS
    with open(path, "w") as f:
        for j in range(words):
            sl = slice(ch.SYMS * j, ch.SYMS * j + ch.SYMS)
            f.write(soft_line(re[0, sl], im[0, sl], re[1, sl], im[1, sl]))
            f.write("\n")


def parse_soft_line(line):
    """One dump line to (x, y) complex arrays of 64 symbols; None if it does not parse."""
    parts = line.rstrip("\n").split(" ")
    if len(parts) != 2:
        return None
    out = []
    for field in parts:
        if len(field) != 256:
            return None
        try:
            raw = bytes.fromhex(field)
        except ValueError:
            return None
        v = np.frombuffer(raw, dtype=np.int8).astype(np.int64).reshape(64, 2)[::-1]
        out.append(v[:, 0] + 1j * v[:, 1])
    return out[0], out[1]

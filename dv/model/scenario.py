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
import pilot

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
    "CMA_RADIUS":   0x0000151F,
}
REGISTER_RESET.update(dbp.REGISTER_RESET)

# Registers of the pilot feature, written after the others where a definition uses it
PILOT_REGISTER_ORDER = ["CMA_RADIUS"]
FOE_RING_SELECT = 1 << 12
CMA_RADIUS_UNIT = 4096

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
    "tx_y_phase_deg": 0.0,
    "xy_phase_dd": None,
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
    "drift": None,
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

# Timing loop checks under clock drift, definition field to config key and scale
DRIFT_FIELDS = [
    ("settle_word",       "drift_settle_word",     1),
    ("word_limit",        "drift_word_limit",      1),
    ("mean_words",        "drift_mean_words",      1),
    ("mean_limit",        "drift_mean_limit",      1),
    ("poll_words",        "drift_poll_words",      1),
    ("tau_limit",         "drift_tau_limit",       2 ** 15),
    ("tau_mean_limit",    "drift_tau_mean_limit",  2 ** 15),
]

MODULATIONS = {"qpsk": ch.MOD_QPSK, "16qam": ch.MOD_16QAM}

# Pilot entry of a definition, see resolve_pilot
PILOT_DEFAULTS = {
    "period":           32,
    "send":             True,
    "start":            "random",
    "sequences":        None,
    "change":           None,
    "receiver":         {},
    "receiver_changes": [],
    "foe_check":        False,
}
PILOT_RECEIVER_FIELDS = ("enable", "period", "half_window", "dwell", "threshold", "peak_ratio",
                         "step_limit", "sequences", "bps_pilot_mode")
PILOT_CHANGE_FIELDS = ("enable", "period", "half_window", "dwell", "threshold")

# Receiver options of the pilot feature, definition field to model setting. The CMA
# radius and the ring select become register values. The others are model studies
# that the design does not offer, so a folder is written only at the design's values.
RECEIVER_OPTIONS = {
    "cma_radius":       "mimo_cma_radius",
    "grad_advance":     "mimo_grad_advance",
    "update_delay":     "mimo_update_delay",
    "foe_ring_select":  "foe_ring_select",
    "foe_corner_shift": "foe_corner_shift",
}
DESIGN_OPTIONS = {
    "mimo_grad_advance": 1,
    "mimo_update_delay": 84,
    "foe_corner_shift":  5,
}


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
    if p["drift"]:
        p["drift_keys"] = drift_keys(p)

    # Drawn last, so that a definition without them draws what it always did
    if any(p.get(key) for key in ("shaping", "pilot", "receiver_options")):
        resolve_pilot(p, rng)
    return p


def sequence_value(value):
    return int(value, 0) if isinstance(value, str) else int(value)


def pilot_starts(value, period, rng):
    frame = pilot.SEQUENCE_LENGTH * period
    if value == "random":
        return [int(v) for v in rng.integers(0, frame, 2)]
    starts = [int(v) for v in value]
    if len(starts) != 2 or min(starts) < 0 or max(starts) >= frame:
        raise ValueError("pilot frame starts %s outside 0 to %d" % (value, frame - 1))
    return starts


def resolve_pilot(p, rng):
    """Shaping, pilot transmitter and pilot unit settings, and the receiver options."""
    if p["link"]:
        raise ValueError("a link scenario has no shaping and no pilots")
    shaping = p.get("shaping") or {}
    p["entropy"] = None
    if shaping:
        if p["modulation"] != ch.MOD_16QAM and p["mod_after"] != ch.MOD_16QAM:
            raise ValueError("shaping needs 16QAM")
        entropy = float(shaping["entropy"])
        if not pilot.ENTROPY_MIN <= entropy <= pilot.ENTROPY_MAX:
            raise ValueError("entropy %.2f bits outside %.1f to %.1f" % (entropy, pilot.ENTROPY_MIN,
                                                                          pilot.ENTROPY_MAX))
        p["entropy"] = entropy
        p["mb_parameter"] = pilot.mb_parameter(entropy)
        if shaping.get("from_clock") is not None:
            clock = int(shaping["from_clock"])
            if not 0 < clock < p["clocks"]:
                raise ValueError("shaping start outside the run")
            p["shaping_from_clock"] = clock

    entry = p.get("pilot")
    p["pilot_schedule"] = None
    if entry:
        d = dict(PILOT_DEFAULTS)
        for key, value in entry.items():
            if key not in d:
                raise ValueError("unknown pilot setting " + key)
            d[key] = value
        period = int(d["period"])
        if period not in pilot.PERIODS:
            raise ValueError("pilot period %d not in %s" % (period, pilot.PERIODS))
        sequences = [sequence_value(v) for v in (d["sequences"] or pilot.DEFAULT_SEQUENCES)]
        starts = pilot_starts(d["start"], period, rng)
        segments = [(-(1 << 62), starts, sequences)]
        if d["change"]:
            change = dict(d["change"])
            clock = int(change["clock"])
            if not 0 < clock < p["clocks"]:
                raise ValueError("pilot sequence change outside the run")
            after = sequences[::-1] if change.get("swap") else [
                sequence_value(v) for v in change.get("sequences", sequences)]
            after_starts = pilot_starts(change["start"], period, rng) if change.get("start") else starts
            segments.append((ch.SYMS * clock, after_starts, after))
        p["pilot_send"] = bool(d["send"])
        p["pilot_period"] = period
        p["pilot_segments"] = segments

        receiver = {"period": period, "sequences": sequences}
        for key, value in d["receiver"].items():
            if key not in PILOT_RECEIVER_FIELDS:
                raise ValueError("unknown pilot receiver setting " + key)
            receiver[key] = [sequence_value(v) for v in value] if key == "sequences" else value
        schedule = [(0, pilot.receiver_settings(**receiver))]
        block_words = p["fft_points"] // 256
        for change in sorted(d["receiver_changes"], key=lambda e: int(e["clock"])):
            clock = int(change["clock"])
            if not 0 < clock < p["clocks"] or clock % block_words or clock <= schedule[-1][0]:
                raise ValueError("pilot receiver change at word %d off a block boundary or out of order"
                                 % clock)
            for key in change:
                if key != "clock" and key not in PILOT_CHANGE_FIELDS:
                    raise ValueError("pilot receiver change of " + key)
            receiver.update({k: v for k, v in change.items() if k != "clock"})
            schedule.append((clock, pilot.receiver_settings(**receiver)))
        p["pilot_schedule"] = schedule
        p["pilot_foe_check"] = bool(d["foe_check"])

    options = {}
    for key, value in (p.get("receiver_options") or {}).items():
        if key not in RECEIVER_OPTIONS:
            raise ValueError("unknown receiver option " + key)
        options[RECEIVER_OPTIONS[key]] = value
    if options.get("mimo_cma_radius") == "auto":
        sent = p["pilot_period"] if entry and p["pilot_send"] else None
        # The equalizer's CMA sees the uniform start where shaping starts later
        entropy = p["entropy"] if p["entropy"] and p.get("shaping_from_clock") is None else pilot.ENTROPY_MAX
        options["mimo_cma_radius"] = pilot.cma_radius(ch.MOD_16QAM, entropy, sent)
    radius = options.pop("mimo_cma_radius", None)
    if radius is not None:
        p["regs"]["CMA_RADIUS"] = int(round(float(radius) * CMA_RADIUS_UNIT))
    if options.pop("foe_ring_select", 0):
        p["regs"]["FOE_CTRL"] |= FOE_RING_SELECT
    p["model_options"] = options
    p["pilot_registers"] = True


def model_settings(p, s):
    """Model receiver settings s with the pilot unit and the receiver options of p."""
    s = dict(s)
    s.update(p.get("model_options", {}))
    if p.get("pilot_schedule"):
        s["pilot_schedule"] = p["pilot_schedule"]
    return s


def pilot_keys(p):
    """config.txt keys of the pilot unit: its settings from word 0 and every change."""
    if not p.get("pilot_schedule"):
        return []
    first = p["pilot_schedule"][0][1]
    rows = [("pilot_send", int(p["pilot_send"]))]
    rows += [("pilot_" + key, int(first[key])) for key in ("enable", "period", "dwell", "threshold")]
    rows.append(("pilot_half_window", first["half_window_written"]))
    for q, name in enumerate("xy"):
        rows += [("pilot_seq_%s_%d" % (name, i), to_signed32(v))
                 for i, v in enumerate(pilot.sequence_words(first["sequences"][q]))]
    changes = p["pilot_schedule"][1:]
    if p.get("pilot_foe_check"):
        rows += [("pilot_foe_step", foe_step_expected(p)), ("pilot_foe_limit", foe_step_limit(p))]
    rows.append(("pilot_changes", len(changes)))
    for i, (clock, s) in enumerate(changes):
        rows.append(("pilot_change_%d_clock" % i, clock))
        rows += [("pilot_change_%d_%s" % (i, key), int(s[key])) for key in ("enable", "period", "dwell",
                                                                           "threshold")]
        rows.append(("pilot_change_%d_half_window" % i, s["half_window_written"]))
    return rows


def foe_step_expected(p):
    """FOE_STEP of the channel's offset, turns per symbol times 2^16."""
    return int(round(p["freq_offset_hz"] / ch.RS * 2 ** 16))


def foe_step_limit(p):
    """The residual that the pilot unit is specified for, Rs / (4 K), as a FOE_STEP distance,
    with the window span K of the last settings."""
    last = p["pilot_schedule"][-1][1]
    return int(2 ** 16 * pilot.offset_reach(last["period"], last["half_window"]) / 2)


def check_design_options(p):
    """A folder for the testbench needs the receiver options that the design has."""
    for key, value in p.get("model_options", {}).items():
        if key in DESIGN_OPTIONS and int(value) != DESIGN_OPTIONS[key]:
            raise ValueError("receiver option %s = %s is a model study, the design has %d"
                             % (key, value, DESIGN_OPTIONS[key]))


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
        ("lock_synth_need", synth_need(p)),
        ("lock_synth_limit", int(round(abs(need) * float(lock["synth_limit"])))),
        ("lock_tau_limit", int(round(float(lock["tau_limit_samples"]) * 2 ** 15))),
        ("lock_foe_step", int(round(p["freq_offset_hz"] / ch.RS * 2 ** 16))),
        ("lock_foe_limit", int(round(float(lock["foe_limit_deg"]) / 360.0 * 2 ** 16))),
        ("lock_snr_mdb", int(round((p["esn0_db"] - float(lock["snr_margin_db"])) * 1000))),
    ]
    return rows


def synth_need(p):
    """Synthesizer word above 0x8000 that the clock offset needs."""
    return int(round(p["clock_ppm"] * 1e-6 * 2 ** 30))


def drift_keys(p):
    """Timing loop check keys. Tau limits are in samples, the word limits in word LSB."""
    if not p["adc_source"]:
        raise ValueError("the timing loop checks need the synthesizer loop (adc_source 1)")
    drift = p["drift"]
    rows = [(key, int(round(float(drift[name]) * scale))) for name, key, scale in DRIFT_FIELDS]
    rows.append(("drift_synth_need", synth_need(p)))
    return rows


def check_drift(p, synth, tau):
    """The model's own synthesizer words (one per word) and timing phases (in samples, one per
    update) against the drift keys, as the testbench applies them to the design. Returns the
    figures and the list of failures."""
    keys = dict(p["drift_keys"])
    settle = keys["drift_settle_word"]
    need = 0x8000 + keys["drift_synth_need"]
    deviation = synth[settle:].astype(np.int64) - need
    span = keys["drift_mean_words"]
    means = [float(np.mean(deviation[i:i + span])) for i in range(0, deviation.size - span + 1, span)]
    updates = tau.size
    settled_tau = tau[int(np.ceil(settle * updates / synth.size)):] * 2 ** 15
    figures = {
        "lowest": int(synth.min()), "highest": int(synth.max()),
        "word_worst": int(np.max(np.abs(deviation))),
        "mean_worst": float(np.max(np.abs(means))),
        "tau_worst": float(np.max(np.abs(settled_tau))),
        "tau_mean": float(np.mean(settled_tau)),
    }
    failures = []
    if figures["lowest"] == 0 or figures["highest"] == 0xFFFF:
        failures.append("word saturated")
    if figures["word_worst"] > keys["drift_word_limit"]:
        failures.append("word %d from the need" % figures["word_worst"])
    if figures["mean_worst"] > keys["drift_mean_limit"]:
        failures.append("mean word %.0f from the need" % figures["mean_worst"])
    if figures["tau_worst"] > keys["drift_tau_limit"]:
        failures.append("tau %.0f" % figures["tau_worst"])
    if abs(figures["tau_mean"]) > keys["drift_tau_mean_limit"]:
        failures.append("mean tau %.0f" % figures["tau_mean"])
    return figures, failures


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
    rows += p.get("drift_keys", [])
    rows += pilot_keys(p)
    check_design_options(p)
    order = REGISTER_ORDER + (PILOT_REGISTER_ORDER if p.get("pilot_registers") else [])
    rows += [("reg_" + name, to_signed32(p["regs"][name])) for name in order]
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

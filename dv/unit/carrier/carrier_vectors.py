# ============================================================================
# carrier_vectors.py
# Vector files and simulator runs for the carrier testbenches
# ============================================================================

import os
import pathlib
import subprocess

import numpy as np

SYMS = 64
GRAD_SYMS = 4
GRAD_STRIDE = 16
SIDE_W = 39
PILOT_INFO_W = 28

# Pilot states
PILOT_OFF, PILOT_SEARCH, PILOT_VERIFY, PILOT_LOCKED = range(4)
SYM_UNIT = 4096


class CheckFailure(Exception):
    pass


def check(condition, message):
    if not condition:
        raise CheckFailure(message)


def to_int16(values):
    values = np.asarray(np.rint(values), dtype=np.int64)
    return np.clip(values, -32768, 32767)


def cfg_word(foe_en=1, foe_avg_log2=4, half_window=7, slip_threshold=0x1C, fec_scale=0x60,
             ring_select=0):
    return ((ring_select & 1) << 33) | ((foe_en & 1) << 32) | ((foe_avg_log2 & 15) << 28) \
        | ((half_window & 15) << 24) | ((slip_threshold & 255) << 16) | (fec_scale & 0xFFFF)


def side_word(valid, modulation=0, first=0, mu=0, fft_shift=0, ifft_shift=0, grad_pos=0):
    return ((valid & 1) << 38) | ((first & 1) << 37) | ((fft_shift & 0x3FF) << 27) \
        | ((ifft_shift & 0x3FF) << 17) | ((modulation & 1) << 16) | ((mu & 0xFFF) << 4) \
        | (grad_pos & 0xF)


def side_valid(word):
    return (int(word) >> (SIDE_W - 1)) & 1


def side_grad_pos(word):
    return int(word) & 0xF


def pilot_info(state=0, change=0, sequence_id=0, position=0, shift=0, spacing=0, index=0,
               errors=0, loss=0):
    """pilot_info_t, state in the top bits."""
    return ((state & 3) << 26) | ((change & 1) << 25) | ((sequence_id & 1) << 24) \
        | ((position & 63) << 18) | ((shift & 63) << 12) | ((spacing & 3) << 10) \
        | ((index & 63) << 4) | ((errors & 7) << 1) | (loss & 1)


def info_fields(value):
    return dict(state=(value >> 26) & 3, change=(value >> 25) & 1, sequence_id=(value >> 24) & 1,
                position=(value >> 18) & 63, shift=(value >> 12) & 63, spacing=(value >> 10) & 3,
                index=(value >> 4) & 63, errors=(value >> 1) & 7, loss=value & 1)


def cpx_hex(re, im):
    """Hex of a cpx_t [63:0] word, element 63 first."""
    return "".join(f"{int(re[i]) & 0xFFFF:04x}{int(im[i]) & 0xFFFF:04x}"
                   for i in reversed(range(len(re))))


def phase_hex(phase):
    return "".join(f"{int(phase[i]) & 0xFFFF:04x}" for i in reversed(range(len(phase))))


def write_vectors(path, cfg, side, x_re, x_im, y_re, y_im, phase=None, info=None):
    """One line per clock. cfg and side are integer arrays, the rest [clocks, 64].
    phase is one array for both polarizations or a pair (X, Y), info a pair
    of per-clock pilot descriptions (X, Y)."""
    clocks = len(side)
    zero = np.zeros(SYMS, dtype=np.int64)
    if phase is None or not isinstance(phase, tuple):
        phase = (phase, phase)
    with open(path, "w") as handle:
        for c in range(clocks):
            ph = [p[c] if p is not None else zero for p in phase]
            inf = (int(info[0][c]), int(info[1][c])) if info is not None else (0, 0)
            handle.write(f"{int(cfg[c]):09x} {int(side[c]):010x} {cpx_hex(x_re[c], x_im[c])} "
                         f"{cpx_hex(y_re[c], y_im[c])} {phase_hex(ph[1])}{phase_hex(ph[0])} "
                         f"{(inf[1] << PILOT_INFO_W) | inf[0]:014x}\n")


def parse_hex(text):
    """Integer of a hex field; unknown bits are reported as None."""
    lowered = text.lower()
    if any(ch in lowered for ch in "xz"):
        return None
    return int(lowered, 16)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def split_cpx(value, count):
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    for i in range(count):
        word = (value >> (32 * i)) & 0xFFFFFFFF
        re[i] = signed(word >> 16, 16)
        im[i] = signed(word, 16)
    return re, im


def split_unsigned(value, count, width):
    return np.array([(value >> (width * i)) & ((1 << width) - 1) for i in range(count)], dtype=np.int64)


def run_tb(binary, in_path, out_path, seed=1):
    cmd = [str(binary), f"+in={in_path}", f"+out={out_path}", f"+verilator+seed+{seed}",
           "+verilator+rand+reset+2"]
    result = subprocess.run(cmd, capture_output=True, text=True, timeout=600)
    # A simulator killed by a signal crashed, which is no failed check
    if result.returncode < 0:
        raise RuntimeError(f"simulation crashed ({result.returncode}): {result.stderr[-2000:]}")
    if result.returncode != 0:
        raise CheckFailure(f"simulation failed ({result.returncode}): {result.stdout[-2000:]} {result.stderr[-2000:]}")
    lines = pathlib.Path(out_path).read_text().splitlines()
    return [line.split() for line in lines]


def work_path(build, name):
    folder = pathlib.Path(build) / "vectors"
    folder.mkdir(parents=True, exist_ok=True)
    return folder / name


def env_seed():
    return int(os.environ.get("CARRIER_SEED", "1"))

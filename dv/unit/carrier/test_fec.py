#!/usr/bin/env python3
# ============================================================================
# test_fec.py
# FEC framer scaling, rounding and saturation tests
# ============================================================================

import sys

import numpy as np

import carrier_model as model
import carrier_signals as signals
import carrier_vectors as vectors
from carrier_vectors import check

LAT = model.FEC_LATENCY
PAD = LAT + 2
DEFAULT_SCALE = 0x60


def split_soft(value):
    re = np.zeros(model.SYMS, dtype=np.int64)
    im = np.zeros(model.SYMS, dtype=np.int64)
    for i in range(model.SYMS):
        word = (value >> (16 * i)) & 0xFFFF
        re[i] = vectors.signed(word >> 8, 8)
        im[i] = vectors.signed(word, 8)
    return re, im


def run_case(binary, build, name, seed, scales, x_re, x_im, y_re, y_im, valid, info=None):
    clocks = len(valid)
    total = clocks + PAD
    if info is None:
        info = ([0] * clocks, [0] * clocks)
    info = tuple(list(words) + [0] * PAD for words in info)
    valid = np.concatenate([valid, np.zeros(PAD, dtype=np.int64)])
    scales = np.concatenate([scales, np.full(PAD, scales[-1])])
    pad = np.zeros((PAD, model.SYMS), dtype=np.int64)
    x_re, x_im, y_re, y_im = (np.vstack([a, pad]) for a in (x_re, x_im, y_re, y_im))
    cfg = [vectors.cfg_word(fec_scale=int(scales[c])) for c in range(total)]
    side = [vectors.side_word(int(valid[c]), 1) for c in range(total)]

    in_path = vectors.work_path(build, f"fec_{name}.in")
    out_path = vectors.work_path(build, f"fec_{name}.out")
    vectors.write_vectors(in_path, cfg, side, x_re, x_im, y_re, y_im, info=info)
    rows = vectors.run_tb(binary, in_path, out_path, seed)
    check(len(rows) == total, f"{name}: {len(rows)} output lines for {total} inputs")

    sats_total = 0
    for m, row in enumerate(rows):
        fields = [vectors.parse_hex(f) for f in row]
        check(all(f is not None for f in fields), f"{name}: unknown bits on output line {m}")
        c = m - LAT
        expect_valid = int(valid[c]) if c >= 0 else 0
        check(fields[0] == expect_valid, f"{name}: frame valid {fields[0]} at line {m}, expected {expect_valid}")
        if c < 0:
            check(fields[3] == 0, f"{name}: saturations counted before the latency")
            check(fields[4:8] == [0, 0, 0, 0], f"{name}: pilot marks at line {m}, before the latency")
            continue

        # Pilot masks and start marks from the description, which leaves with the word
        for p in range(2):
            description = vectors.info_fields(int(info[p][c]))
            want_mask, want_start = model.fec_pilot_marks(description, int(valid[c]))
            check(fields[4 + p] == want_mask,
                  f"{name}: pilot mask {'XY'[p]} of input {c} is {fields[4 + p]:016x}, expected "
                  f"{want_mask:016x} for {description}, valid {int(valid[c])}")
            check(fields[6 + p] == want_start,
                  f"{name}: start mark {'XY'[p]} of input {c} is {fields[6 + p]:016x}, expected "
                  f"{want_start:016x} for {description}, valid {int(valid[c])}")
        want_info = (int(info[1][c]) << vectors.PILOT_INFO_W) | int(info[0][c])
        check(fields[8] == want_info, f"{name}: out_pilot_info of input {c} is {fields[8]:014x}, "
              f"expected {want_info:014x}")
        count = 0
        for p, (re_in, im_in) in enumerate(((x_re[c], x_im[c]), (y_re[c], y_im[c]))):
            got_re, got_im = split_soft(fields[1 + p])
            want_re, sat_re = model.fec_soft(re_in, scales[c])
            want_im, sat_im = model.fec_soft(im_in, scales[c])
            check(np.array_equal(got_re, want_re) and np.array_equal(got_im, want_im),
                  f"{name}: soft symbols of input {c} differ from the model")
            count += int(sat_re.sum() + sat_im.sum())
        if not valid[c]:
            count = 0
        check(fields[3] == count, f"{name}: {fields[3]} saturations at line {m}, model {count}")
        sats_total += count
    return sats_total


def main():
    build = sys.argv[1]
    binary = f"{build}/obj_fec/tb_fec"
    rng = np.random.default_rng(31)
    failures = 0
    results = []

    def attempt(label, *args):
        nonlocal failures
        try:
            sats = run_case(binary, build, label, *args)
            results.append((label, sats))
            print(f"{label}: passed, {sats} saturated components")
        except vectors.CheckFailure as err:
            failures += 1
            print(f"FAIL {err}")

    # 16QAM at 18 dB with the default scale
    clocks = 200
    x, y, _, _ = signals.stream(rng, clocks, 1, 18.0, np.zeros(clocks * 64))
    x_re, x_im = signals.quantize(x)
    y_re, y_im = signals.quantize(y)
    valid = np.ones(clocks, dtype=np.int64)
    valid[[7, 8, 100]] = 0
    attempt("default_16qam", 31, np.full(clocks, DEFAULT_SCALE), x_re, x_im, y_re, y_im, valid)
    comps = np.concatenate([x_re[valid == 1].ravel(), x_im[valid == 1].ravel(),
                            y_re[valid == 1].ravel(), y_im[valid == 1].ravel()])
    soft, sat = model.fec_soft(comps, DEFAULT_SCALE)
    outer = model.fec_soft(np.array([3886]), DEFAULT_SCALE)[0][0]
    rate = sat.mean()
    print(f"default scale {DEFAULT_SCALE}: outer level at {outer}, saturated share {rate:.2e}")
    if not (outer >= 80 and rate < 1e-3):
        failures += 1
        print("FAIL default scale does not use the range without routine saturation")

    # Full-range components, random and changing scales
    clocks = 120
    full = lambda: rng.integers(-32768, 32768, (clocks, 64))
    scales = rng.integers(0, 65536, clocks)
    scales[:10] = [0, 1, 4096, 65535, 96, 2048, 128, 32768, 4095, 4097]
    edge = np.array([-32768, 32767, -1, 0, 1, 2, -2, 3, -3, 21, -21, 5419, -5419, 5440, -5440, 5397])
    xr = full()
    xr[:, :16] = edge
    valid = (rng.random(clocks) > 0.15).astype(np.int64)
    attempt("full_range", 32, scales, xr, full(), full(), full(), valid)

    # Ties at half an LSB: odd values with scale 2048 give k + 0.5
    clocks = 20
    ties = rng.integers(-255, 256, (clocks, 64)) * 2 + 1
    attempt("round_ties", 33, np.full(clocks, 2048), ties, -ties, ties + 2, ties - 2, np.ones(clocks, dtype=np.int64))

    # Pilot marks: every spacing and position locked and valid on both
    # polarizations in opposite orders, half of them with a sequence start
    # in the word, then states other than LOCKED and words that are not valid
    combos = [(spacing, position) for spacing in range(3) for position in range(16 << spacing)]
    marks = np.random.default_rng(34)
    info = ([], [])
    valid = []
    starts = 0
    for i in range(len(combos)):
        for p, (spacing, position) in enumerate((combos[i], combos[-1 - i])):
            pilots = 64 >> (4 + spacing)
            index = (-int(marks.integers(0, pilots))) % 64 if i % 2 == 0 else int(marks.integers(0, 64))
            info[p].append(vectors.pilot_info(
                state=vectors.PILOT_LOCKED, change=int(marks.integers(0, 2)),
                sequence_id=int(marks.integers(0, 2)), position=position,
                shift=int(marks.integers(0, 64)), spacing=spacing, index=index,
                errors=int(marks.integers(0, 8)), loss=int(marks.integers(0, 2))))
            starts += bool(model.fec_pilot_marks(vectors.info_fields(info[p][-1]), 1)[1])
        valid.append(1)
    for i in range(60):
        word_valid = int(marks.integers(0, 2))
        for p in range(2):
            spacing = int(marks.integers(0, 3))
            state = vectors.PILOT_LOCKED if not word_valid else int(marks.integers(0, 3))
            info[p].append(vectors.pilot_info(
                state=state, change=int(marks.integers(0, 2)), sequence_id=int(marks.integers(0, 2)),
                position=int(marks.integers(0, 16 << spacing)), shift=int(marks.integers(0, 64)),
                spacing=spacing, index=0, errors=int(marks.integers(0, 8)),
                loss=int(marks.integers(0, 2))))
        valid.append(word_valid)
    clocks = len(valid)
    if starts < len(combos):
        failures += 1
        print(f"FAIL pilot stimulus holds {starts} sequence starts, fewer than its {len(combos)} words")
    x_re, x_im, y_re, y_im = (rng.integers(-6000, 6000, (clocks, 64)) for _ in range(4))
    attempt("pilot_marks", 35, np.full(clocks, DEFAULT_SCALE), x_re, x_im, y_re, y_im,
            np.array(valid, dtype=np.int64), info)

    print("fec: all cases passed" if failures == 0 else f"fec: {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())

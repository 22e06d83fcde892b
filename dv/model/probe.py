#!/usr/bin/env python3
# ============================================================================
# probe.py
# Transform probe dump against the exact NumPy transform
# ============================================================================

import os
import re
import sys

import numpy as np

sys.dont_write_bytecode = True
sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import fftref  # noqa: E402

LINE_RE = re.compile(r"^([FI]) ([0-9]+) ([0-9a-fA-F]+) ([0-9a-fA-F]+)$")


class ProbeError(Exception):
    pass


def unpack_cpx(text):
    """Packed cpx_t [N-1:0] in hex, element N-1 first, to complex array index 0..N-1."""
    if len(text) % 8:
        raise ProbeError("field length %d is not a whole number of cpx_t" % len(text))
    raw = np.frombuffer(bytes.fromhex(text), dtype=">i2").astype(np.int64).reshape(-1, 2)[::-1]
    return raw[:, 0] + 1j * raw[:, 1]


def check_line(kind, shift, data_in, data_out):
    if data_in.size != data_out.size:
        raise ProbeError("input and output sizes differ")
    fftref.log2_exact(data_in.size)
    if kind == "F":
        ref = fftref.forward(data_in, shift)
    else:
        ref = fftref.inverse(data_in, shift)
    clipped = bool(np.any(np.abs(ref.real) > 32767) or np.any(np.abs(ref.imag) > 32767))
    return fftref.sqnr_db(ref, data_out), clipped


def main(argv):
    if len(argv) != 3:
        print("usage: probe.py DUMP MIN_SQNR_DB")
        return 1
    path, limit = argv[1], float(argv[2])
    if not os.path.isfile(path):
        print("probe: FAIL: dump %s is missing" % path)
        return 1
    results = []
    failed = 0
    with open(path) as f:
        for number, line in enumerate(f, 1):
            m = LINE_RE.match(line.rstrip("\n"))
            if not m:
                print("probe: FAIL: line %d does not parse" % number)
                return 1
            try:
                sqnr, clipped = check_line(m.group(1), int(m.group(2)),
                                           unpack_cpx(m.group(3)), unpack_cpx(m.group(4)))
            except (ProbeError, ValueError) as exc:
                print("probe: FAIL: line %d: %s" % (number, exc))
                return 1
            results.append(sqnr)
            if sqnr < limit:
                failed += 1
                print("line %d (%s, shift %s): SQNR %.1f dB below %.1f%s"
                      % (number, m.group(1), m.group(2), sqnr, limit,
                         ", reference exceeds 16 bits" if clipped else ""))
    if not results:
        print("probe: FAIL: dump %s is empty" % path)
        return 1
    finite = np.array([r for r in results if np.isfinite(r)])
    print("probe: %d blocks, minimum %.1f dB, mean %.1f dB, limit %.1f dB, %d below"
          % (len(results), min(results), finite.mean() if finite.size else np.inf, limit, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))

#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the FFT unit testbench
# ============================================================================

set -u

if [ $# -lt 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi

ROOT=$(cd "$(dirname "$0")/../../.." && pwd)
BUILD=$(mkdir -p "$1" && cd "$1" && pwd)
VECTORS="$BUILD/vectors"
JOBS=${JOBS:-2}
status=0

cd "$ROOT" || exit 2

# Coverage options when BMJ_COVERAGE is set
source "$ROOT/dv/coverage/hooks.sh"

# ----------------------------------------------------------------------------
# Vectors
# ----------------------------------------------------------------------------
rm -rf "$VECTORS"
if ! python3 dv/unit/fft/fft_test.py gen "$VECTORS"; then
  echo "FAIL fft vectors: generator failed"
  exit 1
fi

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# Loops over lanes stay loops, because unrolled 32-lane transforms give very
# large C++. Evaluation code is built at -O1 and settle code at -O0 to keep
# the compile short on two cores.
if ! verilator --binary --timing --assert -j "$JOBS" -Wno-fatal -Wno-lint -Wno-style \
  -fno-inline --unroll-count 4 --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
  -f rtl/fft.f -f dv/unit/fft/tb.f --top-module bmj_fft_tb "${cov_opts[@]}" \
  -Mdir "$BUILD/obj" -o bmj_fft_tb > "$BUILD/build.log" 2>&1; then
  echo "FAIL fft build: see $BUILD/build.log"
  exit 1
fi
cov_wrap "$BUILD/obj/bmj_fft_tb" || exit 1

# ----------------------------------------------------------------------------
# Simulation and checks
# ----------------------------------------------------------------------------
# Flops without a reset start from random values
"$BUILD/obj/bmj_fft_tb" +dir="$VECTORS" +verilator+rand+reset+2 +verilator+seed+7 \
  > "$BUILD/sim.log" 2>&1
sim_status=$?
grep -E "^SIM |%Error|Assertion failed" "$BUILD/sim.log" | head -20

# A failed check prints TB CHECK FAILED, which the mutant runner counts as a
# kill. An exit on a signal is a crash and prints no such line.
if [ $sim_status -ge 128 ]; then
  echo "FAIL fft simulation: exit status $sim_status, see $BUILD/sim.log"
  status=1
elif [ $sim_status -ne 0 ] || ! grep -q "^SIM marks and flags: 0 errors" "$BUILD/sim.log"; then
  echo "TB CHECK FAILED: fft simulation, see $BUILD/sim.log"
  status=1
fi

if ! python3 dv/unit/fft/fft_test.py check "$VECTORS"; then
  echo "TB CHECK FAILED: fft against the model"
  status=1
fi

exit $status

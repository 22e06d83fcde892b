#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the pilot scan testbench
# ============================================================================
set -euo pipefail

if [ $# -lt 1 ] || [ $# -gt 2 ]; then
  echo "usage: run.sh BUILD_DIR [quick]" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../../.." && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)
jobs=${JOBS:-2}
quick=()
if [ "${2:-}" = "quick" ]; then
  quick=(--quick)
fi

# Stimulus and expected results from the reference model
if ! python3 "$here/scan_cases.py" "$build" "${quick[@]}"; then
  echo "unit pilot scan: FAIL (stimulus)"
  exit 1
fi

if ! (cd "$root" && verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique -O3 \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2" \
  --top-module tb_pilot_scan -Mdir "$build/obj" -o tb_pilot_scan \
  rtl/pkg/bmj_pkg.sv rtl/pilot/bmj_pilot_pkg.sv rtl/pilot/bmj_pilot_scan_tree.sv \
  rtl/pilot/bmj_pilot_scan.sv rtl/chk/bmj_pilot_scan_chk.sv "$here/tb_pilot_scan.sv") \
  > "$build/build.log" 2>&1; then
  tail -40 "$build/build.log"
  echo "unit pilot scan: FAIL (build)"
  exit 1
fi

"$build/obj/tb_pilot_scan" +dir="$build" +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
  > "$build/sim.log" 2>&1 || true
grep "^tb_pilot_scan\|Assertion\|%Error" "$build/sim.log" | head -40
if ! grep -q "^tb_pilot_scan: PASS" "$build/sim.log" || grep -q "Assertion failed\|%Error" "$build/sim.log"; then
  tail -20 "$build/sim.log"
  echo "unit pilot scan: FAIL (simulation)"
  exit 1
fi
echo "unit pilot scan: PASS"

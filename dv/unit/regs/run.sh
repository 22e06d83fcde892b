#!/usr/bin/env bash
# ============================================================================
# run.sh
# Register block header check and unit testbench
# ============================================================================
# Usage: run.sh BUILD_DIR
set -euo pipefail

here="$(cd "$(dirname "$0")" && pwd)"
root="$(cd "$here/../../.." && pwd)"
build="$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)"
cd "$root"

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# Header against the specification, then its constants for the testbench
python3 "$here/check_header.py" --svh "$build/bmj_cde_regs.svh"

# pready reaches the reset only through flops
TMPDIR=/tmp yosys -q -l "$build/check_ready.log" -s "$here/check_ready.ys" > /dev/null ||
  { tail -n 5 "$build/check_ready.log"; echo "check_ready: FAIL"; exit 1; }
echo "check_ready: PASS"

sources=(
  rtl/pkg/bmj_pkg.sv
  rtl/regs/bmj_apb_regs_pkg.sv
  rtl/regs/bmj_apb_regs_counter.sv
  rtl/regs/bmj_apb_regs_shadow.sv
  rtl/regs/bmj_apb_regs_page.sv
  rtl/regs/bmj_apb_regs.sv
  rtl/chk/bmj_apb_regs_chk.sv
  dv/unit/regs/bmj_regs_tb_if.sv
  dv/unit/regs/bmj_regs_tb_pkg.sv
  dv/unit/regs/bmj_regs_tb.sv
)

compile() {
  local name=$1
  shift
  verilator --binary --timing --assert -j "${JOBS:-2}" -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/100ps \
    --top-module bmj_regs_tb -I"$build" -I"$here" --Mdir "$build/obj_$name" -o sim "$@" "${cov_opts[@]}" \
    "${sources[@]}" > "$build/compile_$name.log" 2>&1 ||
    { cat "$build/compile_$name.log"; echo "compile of $name failed"; return 1; }
  cov_wrap "$build/obj_$name/sim"
}

compile large &
large_pid=$!
compile small +define+BMJ_REGS_SMALL &
small_pid=$!
wait "$large_pid"
wait "$small_pid"

# Seeds run side by side. Counter saturation comes from the preload hook;
# +burst=8405100 saturates FEC_SATS from zero instead, in about two minutes.
runs=(
  "large +seed=1"
  "large +seed=2"
  "large +seed=3"
  "small +seed=1"
  "small +seed=2"
  "small +seed=3"
)
pids=()
for entry in "${runs[@]}"; do
  set -- $entry
  name=$1
  shift
  log="$build/run_${name}_${1#+}.log"
  "$build/obj_$name/sim" "$@" > "$log" 2>&1 &
  pids+=($!)
done

status=0
for index in "${!runs[@]}"; do
  set -- ${runs[$index]}
  log="$build/run_${1}_${2#+}.log"
  run_status=0
  wait "${pids[$index]}" || run_status=$?
  if [ $run_status -eq 0 ] && grep -q "register block test PASSED" "$log"; then
    grep "register block test\|commit phases\|event burst" "$log"
  else
    tail -n 30 "$log"
    # A simulator exit on a signal is a crash, anything else a failed check,
    # which the mutant runner counts as a kill
    if [ $run_status -lt 128 ]; then
      echo "TB CHECK FAILED: run ${runs[$index]}"
    else
      echo "run ${runs[$index]} failed with exit status $run_status"
    fi
    status=1
  fi
done
exit $status

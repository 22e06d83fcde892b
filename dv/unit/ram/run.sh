#!/usr/bin/env bash
# ============================================================================
# run.sh
# Builds and runs the RAM wrapper unit testbench
# ============================================================================
set -euo pipefail

build=${1:?usage: run.sh BUILD_FOLDER}
root=$(cd "$(dirname "$0")/../../.." && pwd)
mkdir -p "$build"
build=$(cd "$build" && pwd)
jobs=${JOBS:-2}
cd "$root"

# Coverage options when BMJ_COVERAGE is set
source "$root/dv/coverage/hooks.sh"

# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
# Unknown read data of the macro models becomes random values, so a wrapper
# that shows it fails the compare.
build_tb() {
  local name=$1
  shift
  verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique -f dv/unit/ram/tb.f --top-module tb_ram \
    --Mdir "$build/$name" -o tb_ram "$@" > "$build/$name.build.log" 2>&1 || {
    tail -40 "$build/$name.build.log"
    echo "ram: build of $name FAILED"
    exit 1
  }
}

build_tb obj "${cov_opts[@]}"
build_tb collision -GCOLLISION=1
cov_wrap "$build/obj/tb_ram"

# ----------------------------------------------------------------------------
# Random traffic at every size
# ----------------------------------------------------------------------------
status=0
for seed in 1 2; do
  "$build/obj/tb_ram" +seed=$seed +verilator+seed+$seed +verilator+rand+reset+2 \
    > "$build/seed$seed.log" 2>&1 || true
  grep "^tb_ram: \(PASS\|FAIL\)" "$build/seed$seed.log" || true
  if ! grep -q "^tb_ram: PASS" "$build/seed$seed.log"; then
    tail -20 "$build/seed$seed.log"
    status=1
  fi
done

# ----------------------------------------------------------------------------
# Checker test
# ----------------------------------------------------------------------------
# One read meets a write of its row. The run must stop on the checker.
if "$build/collision/tb_ram" +verilator+rand+reset+2 > "$build/collision.log" 2>&1; then
  echo "ram: the same-row collision ran to its end"
  status=1
elif ! grep -q "bmj_ram_chk: read and write of row" "$build/collision.log"; then
  tail -20 "$build/collision.log"
  echo "ram: the same-row collision stopped without the checker"
  status=1
else
  echo "ram: same-row collision caught by the checker"
fi

if [ $status -ne 0 ]; then
  echo "ram: FAILED"
  exit 1
fi
echo "ram: PASSED"

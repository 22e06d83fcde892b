#!/usr/bin/env bash
# ============================================================================
# synth_unit.sh
# Synthesize and time one unit of syn/units.txt
# ============================================================================
# Usage: tools/synth_unit.sh UNIT BUILD_DIR
# A word box=MODULE among the parameters keeps that module a black box.
# Needs WC_LIBS, BC_LIBS and LEFS in the environment (tools/synth.mk).
# Exits 1 if a tool fails or any slack of the data pins is negative. Paths
# through the set and clear pins count as data paths, and their worst slacks
# are also given on their own.
# Recovery and removal at the asynchronous pins are given in the summary but
# do not decide, because the reset has no buffer tree before layout.
# synth_result.txt gives the digest of the inputs (unit_digest.sh) and the
# status: pass, fail, or stale where an input changed during the run. A run
# ended by a signal fails.
set -euo pipefail
unit=$1
out=$2/$unit
export TMPDIR=/tmp

read -r _ top list params < <(awk -v u="$unit" '$1 == u' syn/units.txt)
if [ -z "${top:-}" ]; then
  echo "synth_unit.sh: no unit $unit in syn/units.txt" >&2
  exit 1
fi
digest=$(tools/unit_digest.sh synth "$unit")
rm -rf "$out"
mkdir -p "$out"

finish() {
  local status=$1 state=pass
  trap - EXIT
  [ "$status" = 0 ] && [ -z "$signal" ] || state=fail
  if [ "$(tools/unit_digest.sh synth "$unit" || true)" != "$digest" ]; then
    echo "synth_unit.sh: an input of $unit changed during the run" >&2
    state=stale
  fi
  printf 'digest %s\nstatus %s\n' "$digest" "$state" >"$out/synth_result.txt"
  [ "$state" = pass ] || exit 1
}
signal=
trap 'finish $?' EXIT
trap 'signal=HUP; exit 129' HUP
trap 'signal=INT; exit 130' INT
trap 'signal=TERM; exit 143' TERM

# ----------------------------------------------------------------------------
# Synthesis at the slow corner
# ----------------------------------------------------------------------------
words=(top="$top" list="$list" out="$out" sdc=syn/constraints.sdc sdc=syn/synth_reset.sdc)
for lib in $WC_LIBS; do words+=(lib="$lib"); done
for lef in $LEFS; do words+=(lef="$lef"); done
for param in ${params:-}; do
  case $param in
    box=*) words+=("$param") ;;
    *) words+=(param="$param") ;;
  esac
done
[ "${SYNTH_STAGES:-0}" = 1 ] && words+=(stages=1)
words+=(threads="${SYNTH_THREADS:-4}")

start=$(date +%s)
( ulimit -v $(( ${SYNTH_MAX_GB:-14} * 1024 * 1024 ))
  /usr/bin/time -f "%M" -o "$out/synth_rss_kb.txt" \
    gatesyn tools/synth.tcl "${words[@]}" 2>"$out/synth.log" )
synth_secs=$(( $(date +%s) - start ))

# ----------------------------------------------------------------------------
# Hold at the fast corner, setup at the slow corner
# ----------------------------------------------------------------------------
# gatesyn times setup only. laypnr runs the OpenROAD timing script on the
# netlist, one corner a run, under a memory limit.
cells=$(awk '$1 == "cells" {print $2}' "$out/results.txt")
sta_corner() {
  ( ulimit -v $(( ${STA_MAX_GB:-12} * 1024 * 1024 ))
    STA_NETLIST=$3 STA_TOP=$top STA_SDC=syn/constraints.sdc STA_OUT=$out \
      STA_CORNER=$1 STA_LIBS=$2 STA_THREADS=${SYNTH_THREADS:-4} laypnr -no_init -exit syn/sta.tcl >"$out/sta_$1.log" 2>&1 )
}
start=$(date +%s)
timing_failed=0
sta_corner fast "$BC_LIBS" "$out/netlist.v" ||
  { echo "timing of the fast corner failed" >>"$out/sta_fast.log"; timing_failed=1; }

# A hold miss is repaired as layout would, and the slow corner then times the
# padded netlist. The repair needs LEF views, which boxes lack, so it runs on
# a copy without the box instances. Timing reads a box as an empty cell, so
# the copy must give the same slack before the repair.
hold_before=$(awk '$1 == "worst_min_ps" {print $2}' "$out/sta_fast.txt" 2>/dev/null || true)
hold_buffers=0
slow_netlist=$out/netlist.v
if awk -v h="${hold_before:-0}" 'BEGIN {exit !(h < 0)}'; then
  boxes=$(tr ' ' '\n' <<<"${params:-}" | sed -n 's/^box=//p' | paste -sd '|')
  awk -v boxes="${boxes:-^$}" '
    skip { if ($0 ~ /^  \);/) skip = 0; next }
    $1 ~ ("^(" boxes ")(__[0-9a-f]+)?$") && $2 ~ /^[^ (]+$/ && $3 == "(" { skip = 1; next }
    { print }
  ' "$out/netlist.v" >"$out/netlist_repair.v"
  mv "$out/sta_fast.txt" "$out/sta_fast_before.txt"
  mv "$out/sta_fast.log" "$out/sta_fast_before.log"
  STA_REPAIR=1 STA_LEFS="$LEFS" sta_corner fast "$BC_LIBS" "$out/netlist_repair.v" ||
    { echo "hold repair at the fast corner failed" >>"$out/sta_fast.log"; timing_failed=1; }
  rm -f "$out/netlist_repair.v"
  copy_before=$(awk '$1 == "worst_min_before_repair_ps" {print $2}' "$out/sta_fast.txt" 2>/dev/null || true)
  hold_buffers=$(awk '$1 == "hold_buffers" {print $2}' "$out/sta_fast.txt" 2>/dev/null || true)
  if [ "${copy_before:-x}" != "$hold_before" ]; then
    echo "the copy without boxes gave hold ${copy_before:-?} ps before the repair, not $hold_before" \
      >>"$out/sta_fast.log"
    rm -f "$out/sta_fast.txt"
  fi
  slow_netlist=$out/netlist_hold.v
fi
sta_corner slow "$WC_LIBS" "$slow_netlist" ||
  { echo "timing of the slow corner failed" >>"$out/sta_slow.log"; timing_failed=1; }
sta_secs=$(( $(date +%s) - start ))

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
estimate=$(grep -o '\[FLOW-040\].*' "$out/synth.log" | head -1)
registers=$(awk '$1 == "registers" {print $2}' "$out/results.txt")
area=$(awk '$1 == "area" {print $2}' "$out/results.txt")
est_slack=$(sed -n 's/.*met with \([0-9.]*\) ps to spare.*/\1/p; s/.*missed by \([0-9.]*\) ps.*/-\1/p' \
  <<<"$estimate")
# A unit whose timed paths are bare wires gets no estimate
if grep -q 'no timed path has logic on it' <<<"$estimate"; then
  est_slack=none
fi
gs_setup=$(awk '$1 == "worst" && $2 == "slack" {print $3}' "$out/results.txt")
setup=$(awk '$1 == "worst_max_ps" {print $2}' "$out/sta_slow.txt" 2>/dev/null || true)
hold=$(awk '$1 == "worst_min_ps" {print $2}' "$out/sta_fast.txt" 2>/dev/null || true)
rss_mb=$(( $(cat "$out/synth_rss_kb.txt") / 1024 ))
port_slack() {
  awk -v key="$1" '$1 == key {print $2}' "$2" 2>/dev/null || true
}
in_setup=$(port_slack input_register_max_ps "$out/sta_slow.txt")
out_setup=$(port_slack register_output_max_ps "$out/sta_slow.txt")
thru_setup=$(port_slack input_output_max_ps "$out/sta_slow.txt")
in_hold=$(port_slack input_register_min_ps "$out/sta_fast.txt")
out_hold=$(port_slack register_output_min_ps "$out/sta_fast.txt")
recovery=$(port_slack async_max_ps "$out/sta_slow.txt")
removal=$(port_slack async_min_ps "$out/sta_fast.txt")
clear_setup=$(port_slack clear_max_ps "$out/sta_slow.txt")
clear_hold=$(port_slack clear_min_ps "$out/sta_fast.txt")

printf '%-11s %-15s %9s %8s %10s %8s %8s %8s %8s %6s %5s %6s %8s %8s %8s %8s %8s %8s %7s %8s %8s %8s %8s\n' \
  "$unit" "$top" "$cells" "$registers" "$area" "${est_slack:-?}" "${gs_setup:-?}" \
  "${setup:-?}" "${hold:-?}" "$synth_secs" "$sta_secs" "$rss_mb" "${in_setup:-?}" \
  "${out_setup:-?}" "${thru_setup:-?}" "${in_hold:-?}" "${out_hold:-?}" "${hold_before:-?}" \
  "${hold_buffers:-?}" "${recovery:-?}" "${removal:-?}" "${clear_setup:-?}" "${clear_hold:-?}" \
  | tee "$out/summary.txt"
echo "$estimate" >>"$out/summary.txt"

# A data slack that could not be read fails, as does a negative one, and so
# does a timing run that did not finish, even where it wrote its first lines.
# Recovery and removal are left to layout.
awk -v e="${est_slack:-x}" -v s="${setup:-x}" -v h="${hold:-x}" -v t="$timing_failed" \
  -v r="${recovery:-x}" -v m="${removal:-x}" 'BEGIN {
  number = "^-?[0-9.]+$"
  ok = (e ~ number || e == "none") && (h ~ number) && (s ~ number) && t == 0 &&
    (r ~ number || r == "none") && (m ~ number || m == "none")
  exit !(ok && (e == "none" || e >= 0) && h >= 0 && s >= 0)
}'

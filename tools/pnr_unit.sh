#!/usr/bin/env bash
# ============================================================================
# pnr_unit.sh
# Layout of one unit and equivalence of its routed netlist
# ============================================================================
# Usage: tools/pnr_unit.sh UNIT BUILD_DIR
# gatesyn builds the netlist, laypnr runs the stock OpenROAD-flow-scripts
# from floorplan to GDS with syn/config.mk, and eqcheck proves the routed
# netlist against the RTL. Exits 1 on any failed step or check.
# PNR_CORES sets the threads of the layout and the equivalence check
# (default 4, for a shared host).
# A unit named *_glue is a parent with its units as boxes: its layout takes
# the parent's own cells with the box pins as ports (glue_ports.py), and
# eqcheck proves the routed glue, joined again to the boxes, against the RTL.
# pnr_result.txt gives the digest of the inputs (unit_digest.sh) and the
# status: pass, fail, or stale where an input changed during the run. A run
# ended by a signal fails. BUILD_DIR may be relative or absolute. Only
# the routed netlist, the reports and the logs are kept, unless PNR_KEEP=1.
set -euo pipefail
unit=$1
build=$2
root=$PWD
[[ $build == /* ]] || build=$root/$build
out=$build/$unit
export TMPDIR=/tmp

read -r _ top list params < <(awk -v u="$unit" '$1 == u' syn/units.txt)
digest=$(tools/unit_digest.sh pnr "$unit")

finish() {
  local status=$1 state=pass
  trap - EXIT
  [ "$status" = 0 ] && [ -z "$signal" ] || state=fail
  if [ "$(tools/unit_digest.sh pnr "$unit" || true)" != "$digest" ]; then
    echo "pnr_unit.sh: an input of $unit changed during the run" >&2
    state=stale
  fi
  mkdir -p "$out"
  printf 'digest %s\nstatus %s\n' "$digest" "$state" >"$out/pnr_result.txt"

  # Stage databases, netlists and equivalence inputs
  if [ "${PNR_KEEP:-0}" != 1 ]; then
    rm -rf "$out/flow/objects" "$out/eq/in" "$out/stages" "$out"/netlist*.v "$out/glue.v"
    find "$out/flow/results" -type f ! -name '6_final.v' ! -name '6_final.sdc' -delete 2>/dev/null || true
  fi
  [ "$state" = pass ] || exit 1
}
signal=
trap 'finish $?' EXIT
trap 'signal=HUP; exit 129' HUP
trap 'signal=INT; exit 130' INT
trap 'signal=TERM; exit 143' TERM

# ----------------------------------------------------------------------------
# Synthesis with stages for the equivalence check
# ----------------------------------------------------------------------------
# A netlist that misses hold before layout is still laid out, because the
# layout's hold repair decides. A synthesis without a netlist fails.
start=$(date +%s)
synth_status=0
SYNTH_STAGES=1 tools/synth_unit.sh "$unit" "$build" || synth_status=$?
synth_secs=$(( $(date +%s) - start ))
if [ ! -s "$out/netlist.v" ] || [ ! -s "$out/results.txt" ]; then
  echo "pnr_unit.sh: synthesis of $unit wrote no netlist" >&2
  exit 1
fi

# ----------------------------------------------------------------------------
# Reference for the equivalence check
# ----------------------------------------------------------------------------
# eqcheck wants its inputs one folder below the folder it runs in.
eq=$out/eq
rm -rf "$eq"
mkdir -p "$eq/in"
ref_words=(--top "$top" --ignore-assertions -o "$eq/in/ref.v" --findings "$eq/in/ref.findings")
for param in ${params:-}; do
  case $param in
    box=*) ref_words+=(--blackbox "${param#box=}") ;;
    *) ref_words+=(-G "$param") ;;
  esac
done
[[ " ${params:-} " == *" box="* ]] && ref_words+=(--boxes-by-parameters)
for lib in $WC_LIBS; do ref_words+=(--lib "$lib"); done
gatesyn ref "${ref_words[@]}" $(grep -v '^\s*$' "$list") 2>"$eq/ref.log"

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------
# The netlist and constraints stand in for the flow's own synthesis, which
# make must then leave alone (-o). The flow's make gets none of the caller's
# make variables.
work=$out/flow
results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
rm -rf "$work"
mkdir -p "$results"
layout_netlist=$out/netlist.v
if [[ $unit == *_glue ]]; then
  python3 tools/glue_ports.py "$out/netlist.v" "$eq/in/ref.v.boxes" "$out/glue.v" \
    | tee "$out/glue_ports.txt"
  layout_netlist=$out/glue.v
fi
cp "$layout_netlist" "$results/1_2_yosys.v"
cp syn/constraints.sdc "$results/1_2_yosys.sdc"

start=$(date +%s)
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$work" -f "$FLOW_HOME/Makefile" \
  DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" \
  DESIGN_NAME="$top" VERILOG_FILES="$layout_netlist" \
  OPENROAD_EXE="$(command -v laypnr)" NUM_CORES="${PNR_CORES:-4}" \
  -o "$results/1_2_yosys.v" -o "$results/1_2_yosys.sdc" \
  finish >"$out/flow.log" 2>&1
pnr_secs=$(( $(date +%s) - start ))

# Wiring, design rules and both corners on the extracted parasitics
RESULTS=$results OUT=$out laypnr -exit tools/signoff.tcl >"$out/signoff.log" 2>&1

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
if [[ $unit == *_glue ]]; then
  python3 tools/glue_ports.py "$out/netlist.v" "$eq/in/ref.v.boxes" "$out/glue.v" \
    "$results/6_final.v" "$eq/in/net.v" >/dev/null
else
  cp "$results/6_final.v" "$eq/in/net.v"
fi
liberty=$(printf "'%s', " $WC_LIBS)
unit_lines=$(awk -v u="$unit" '!/^#/ && $1 == u {sub(/^[^ ]+ +/, ""); print}' tools/eq_units.txt)
cat >"$eq/job_standard.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${liberty%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
ignored_cells: ['TAPCELL*', 'FILLER*', 'DECAP*']
budget_wall_s: 3600
threads: ${PNR_CORES:-4}
report_json: 'report.json'
JOB

# A line of eq_units.txt takes the place of the standard line of its key
awk -v keys="$(sed 's/:.*//' <<<"$unit_lines" | xargs)" '
  BEGIN { count = split(keys, key, " "); for (i = 1; i <= count; i++) own[key[i]] = 1 }
  { name = $0; sub(/:.*/, "", name); if (!(name in own)) print }
' "$eq/job_standard.yaml" >"$eq/job.yaml"
[ -z "$unit_lines" ] || echo "$unit_lines" >>"$eq/job.yaml"
cp -r "$out/stages" "$eq/in/stages"
start=$(date +%s)
eq_status=0
(cd "$eq" && eqcheck --config job.yaml >eqcheck.log 2>&1) || eq_status=$?
eq_secs=$(( $(date +%s) - start ))

# ----------------------------------------------------------------------------
# Results
# ----------------------------------------------------------------------------
cells=$(awk '$1 == "cells" {print $2}' "$out/results.txt")
logs=$work/logs/asap7/$top/base
metric() {
  grep -ho "\"$1\": [0-9.e+-]*" "$2" | head -1 | awk '{print $2}'
}
{
  echo "unit $unit"
  echo "top $top"
  echo "parameters ${params:-none}"
  echo "cells_synthesized $cells"
  echo "synth_timing_exit $synth_status"
  echo "cells_routed $(metric 'finish__design__instance__count__stdcell' "$logs/6_report.json")"
  echo "repair_buffers $(metric 'finish__design__instance__count__class:timing_repair_buffer' \
    "$logs/6_report.json")"
  echo "die_area_um2 $(metric 'floorplan__design__die__area' "$logs/2_1_floorplan.json")"
  grep -ho 'cts_hold: minimum input delay.*' "$logs/4_1_cts.log" | sed 's/^cts_hold: /port_/' || true
  cat "$out/signoff.txt"
  echo "eqcheck_exit $eq_status"
  grep -o 'Verdict: [A-Z-]*' "$eq/eqcheck.log" | head -1 | sed 's/Verdict: /eqcheck_verdict /'
  echo "synth_s $synth_secs"
  echo "layout_s $pnr_secs"
  echo "eqcheck_s $eq_secs"
} | tee "$out/pnr_summary.txt"

# Every check must hold: no wiring or rule fault, no negative slack at
# either corner, and a proof of equivalence
awk '
  $1 ~ /_faults$/ && $2 != 0 { bad = 1 }
  $1 ~ /_ps$/ && $2 < 0     { bad = 1 }
  $1 == "eqcheck_exit" && $2 != 0 { bad = 1 }
  $1 ~ /_faults$|_ps$/ { seen++ }
  END { exit (bad || seen != 8) }
' "$out/pnr_summary.txt"

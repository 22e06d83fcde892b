#!/usr/bin/env bash
# ============================================================================
# unit_digest.sh
# Digest of the inputs of a unit's synthesis or layout
# ============================================================================
# Usage: tools/unit_digest.sh synth|pnr UNIT
# Only contents and library file names go in, never a path of the host, so
# that the same tree in another worktree gives the same digest. A missing
# input fails. Needs WC_LIBS, BC_LIBS and LEFS (tools/synth.mk).
set -euo pipefail
step=$1
unit=$2

row=$(awk -v u="$unit" '!/^#/ && $1 == u {$1 = $1; print}' syn/units.txt)
if [ -z "$row" ]; then
  echo "unit_digest.sh: no unit $unit in syn/units.txt" >&2
  exit 1
fi
read -r _ top list _ <<<"$row"

# A file list, then its sources in order, nested lists in place
list_files() {
  local line
  [ -f "$1" ] || { echo "unit_digest.sh: missing $1" >&2; exit 1; }
  echo "$1"
  while read -r line; do
    line=${line%%//*}
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ $line =~ ^-f[[:space:]]+([^[:space:]]+) ]]; then
      list_files "${BASH_REMATCH[1]}"
    else
      echo "$line"
    fi
  done <"$1"
}

scripts=(tools/synth_unit.sh tools/synth.tcl syn/sta.tcl syn/constraints.sdc syn/synth_reset.sdc)
case $step in
  synth) ;;
  pnr)
    # Only a glue row runs the glue netlist script
    scripts+=(tools/pnr_unit.sh tools/signoff.tcl)
    [[ $unit != *_glue ]] || scripts+=(tools/glue_ports.py)
    scripts+=(syn/cts_hold.tcl)
    ;;
  *)
    echo "unit_digest.sh: step $step is neither synth nor pnr" >&2
    exit 1
    ;;
esac
source_text=$(list_files "$list")
mapfile -t sources <<<"$source_text"

# The layout settings enter as make's definitions for this top, and the
# equivalence job as the unit's own lines, so that settings for another unit
# leave the digest alone
settings=
eq_lines=
if [ "$step" = pnr ]; then
  eq_lines=$(awk -v u="$unit" '!/^#/ && $1 == u {$1 = $1; print}' tools/eq_units.txt)
  # make finds no target in the file and exits 2 after printing
  settings=$({ make -pn -f syn/config.mk DESIGN_NAME="$top" DESIGN_CONFIG=syn/config.mk 2>/dev/null || true; } |
    awk '/^# makefile \(from .syn\/config\.mk/ {getline; print}' | sort)
  [ -n "$settings" ] || { echo "unit_digest.sh: syn/config.mk gave no settings" >&2; exit 1; }
fi

# ----------------------------------------------------------------------------
# Digest
# ----------------------------------------------------------------------------
digest=$(
  {
    echo "$step $row"
    echo "$settings"
    echo "$eq_lines"
    for file in $WC_LIBS $BC_LIBS $LEFS; do basename "$file"; done
    for file in "${scripts[@]}" "${sources[@]}"; do
      [ -f "$file" ] || { echo "unit_digest.sh: missing $file" >&2; exit 1; }
      sha256sum <"$file" | cut -c1-64
    done
  } | sha256sum | cut -c1-16
)
echo "$digest"

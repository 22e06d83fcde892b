#!/usr/bin/env bash
# ============================================================================
# gls_planted.sh
# Reset checks on copies with a planted missing reset
# ============================================================================
# Usage: tools/gls_planted.sh BUILD_DIR ID..
# Each ID names rows of dv/mutants/reset_plants.tsv, which are deliberate
# test bugs: line edits that take the reset off one control register. The
# edits go to copies in BUILD_DIR/ID, and the unit's reset check runs on the
# copy twice, with the random stimulus and with the earlier zero inputs.
# A plant is caught when the random check fails on the RTL and the netlist,
# and, where the unit has a reset test of its own, when that test fails on
# the copy too. The zero-input result is reported and does not decide.
# Exits 1 when a plant is not caught or a run cannot be judged.
set -euo pipefail
build=$(mkdir -p "$1" && cd "$1" && pwd)
shift
table=dv/mutants/reset_plants.tsv
source tools/gls_lib.sh
[ -f "$table" ] || fail "missing $table"
[ $# -gt 0 ] || fail "no plant named"

# judge LOG: pass, fail, or error when the log holds neither result
judge() {
  if grep -q "reset check PASSED" "$1" 2>/dev/null; then
    echo pass
  elif grep -q "reset check FAILED" "$1" 2>/dev/null; then
    echo fail
  else
    echo error
  fi
}

# unit_test UNIT DIR: the unit's own reset test as its unit script runs it,
# on the copy's file list, or nothing where the unit has none
unit_test() {
  case $1 in
    fec_framer)
      echo "CARRIER_PARTS=fec_reset CARRIER_JOBS=$gls_threads CARRIER_FILE_LIST=$2/files.f" \
        "bash dv/unit/carrier/run.sh $2/unit_test"
      ;;
  esac
}

# judge_unit LOG: pass, fail on a testbench check, or error
judge_unit() {
  if grep -q "^TB CHECK FAILED" "$1" 2>/dev/null; then
    echo fail
  elif grep -q "^carrier unit tests passed" "$1" 2>/dev/null; then
    echo pass
  else
    echo error
  fi
}

status=0
summary=()
for id in "$@"; do
  dir=$build/$id
  rm -rf "$dir"
  mkdir -p "$dir/src"

  # --------------------------------------------------------------------------
  # Copy and edits
  # --------------------------------------------------------------------------
  mapfile -t rows < <(awk -F'\t' -v id="$id" 'NR > 1 && $1 == id' "$table")
  [ "${#rows[@]}" -gt 0 ] || fail "no plant $id in $table"
  unit=$(cut -f2 <<<"${rows[0]}")
  declare -A copies=()
  for row in "${rows[@]}"; do
    IFS=$'\t' read -r _ row_unit file line old new <<<"$row"
    [ "$row_unit" = "$unit" ] || fail "plant $id names two units"
    [ -f "$file" ] || fail "plant $id: missing $file"
    copy=$dir/src/$(basename "$file")
    if [ -z "${copies[$file]:-}" ]; then
      cp "$file" "$copy"
      copies[$file]=$copy
    fi
    # The old text must stand on the line, indentation aside
    awk -v line="$line" -v old="$old" -v new="$new" '
      NR == line {
        text = $0
        sub(/^[ \t]+/, "", text)
        sub(/[ \t]+$/, "", text)
        if (text != old) {found = 1; exit 1}
        match($0, /^[ \t]*/)
        print substr($0, 1, RLENGTH) new
        edited = 1
        next
      }
      {print}
      END {if (!edited && !found) exit 2}' "$copy" >"$copy.tmp" ||
      fail "plant $id: line $line of $file does not read: $old"
    mv "$copy.tmp" "$copy"
  done

  # The unit's file list with the copies in place of the originals
  left=$(awk -v u="$unit" '!/^#/ && $1 == u {sub(/:.*/, ""); print}' tools/gls_units.txt)
  [ -n "$left" ] || fail "no unit $unit in tools/gls_units.txt"
  read -r _ _ list _ <<<"$left"
  if [ -z "${list:-}" ]; then
    list=$(awk -v u="$unit" '!/^#/ && $1 == u {print $3}' syn/units.txt)
    [ -n "$list" ] || fail "no unit $unit in syn/units.txt"
  fi
  gls_expand "$list" | while read -r source; do
    echo "${copies[$source]:-$source}"
  done >"$dir/files.f"
  for file in "${!copies[@]}"; do
    grep -q -x -F "${copies[$file]}" "$dir/files.f" || fail "plant $id: $file is not in $list"
  done
  (cd "$dir/src" && for file in "${!copies[@]}"; do
    diff -u "$OLDPWD/$file" "$(basename "$file")" || true
  done) >"$dir/plant.diff"
  unset copies

  # --------------------------------------------------------------------------
  # Checks
  # --------------------------------------------------------------------------
  for stimulus in random quiet; do
    GLS_STIMULUS=$stimulus GLS_FILE_LIST=$dir/files.f \
      tools/gls_unit.sh "$unit" "$dir/$stimulus" >"$dir/$stimulus.log" 2>&1 || true
    sed "s/^/  $stimulus: /" "$dir/$stimulus.log"
  done
  random_rtl=$(judge "$dir/random/$unit/reset_rtl.log")
  random_net=$(judge "$dir/random/$unit/reset_netlist.log")
  quiet_rtl=$(judge "$dir/quiet/$unit/reset_rtl.log")
  quiet_net=$(judge "$dir/quiet/$unit/reset_netlist.log")
  first=$(grep -m1 '^ERROR' "$dir/random/$unit/reset_netlist.log" 2>/dev/null || true)
  count=$(grep -m1 -o 'FAILED: .*' "$dir/random/$unit/reset_netlist.log" 2>/dev/null || true)
  command=$(unit_test "$unit" "$dir")
  own=none
  if [ -n "$command" ]; then
    bash -c "$command" >"$dir/unit_test.log" 2>&1 || true
    sed "s/^/  unit test: /" "$dir/unit_test.log"
    own=$(judge_unit "$dir/unit_test.log")
  fi
  if [ "$random_rtl" = fail ] && [ "$random_net" = fail ] && [[ $own =~ ^(fail|none)$ ]]; then
    outcome=caught
  else
    outcome="NOT CAUGHT"
    status=1
  fi
  for result in "$random_rtl" "$random_net" "$quiet_rtl" "$quiet_net" "$own"; do
    [ "$result" != error ] || { outcome="$outcome, a run could not be judged"; status=1; }
  done
  summary+=("$id $unit: $outcome; random stimulus RTL $random_rtl, netlist $random_net;"
    "  zero inputs RTL $quiet_rtl, netlist $quiet_net")
  [ -z "$count" ] || summary+=("  netlist ${count}")
  [ -z "$first" ] || summary+=("  first error on the netlist: ${first#ERROR }")
  if [ -n "$command" ]; then
    summary+=("  unit reset test: $own")
    # The first error of each seed, and how each run ended
    mapfile -t -O "${#summary[@]}" summary < <(awk '
      /^seed [0-9]+: ERROR/ {if (!first[$2]++) print "    " $0; next}
      /Assertion failed in|reset test |^TB CHECK FAILED/ {print "    " $0}' "$dir/unit_test.log")
  fi
done

printf '%s\n' "${summary[@]}"
exit $status

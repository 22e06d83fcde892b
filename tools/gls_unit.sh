#!/usr/bin/env bash
# ============================================================================
# gls_unit.sh
# Reset check of one unit's netlist from unknown state
# ============================================================================
# Usage: tools/gls_unit.sh UNIT BUILD_DIR
# The unit's row of tools/gls_units.txt names its control outputs. The same
# generated testbench runs on the RTL first, then on the netlist. A run of the
# netlist that never asserts reset is reported beside them.
# GLS_STIMULUS=quiet writes the earlier testbench, which holds every input at
# zero. GLS_FILE_LIST replaces the unit's file list, for a planted copy.
# Exits 1 when a tool, file or row is missing or either check fails.
set -euo pipefail
unit=$1
out=$(mkdir -p "$2/$unit" && cd "$2/$unit" && pwd)
source tools/gls_lib.sh

# ----------------------------------------------------------------------------
# Rows
# ----------------------------------------------------------------------------
row=$(awk -v u="$unit" '!/^#/ && $1 == u' tools/gls_units.txt)
[ -n "$row" ] || fail "no unit $unit in tools/gls_units.txt"
left=${row%%:*}
right=${row#*:}
read -r -a control <<<"$right"
[ "${control[0]:-skip}" != skip ] || fail "unit $unit has no reset check: ${right}"
read -r _ top list params <<<"$left"
if [ -z "${top:-}" ]; then
  read -r _ top list params < <(awk -v u="$unit" '$1 == u' syn/units.txt) || true
  [ -n "${top:-}" ] || fail "no unit $unit in syn/units.txt"
fi
case " ${params:-} " in
  *" box="*) fail "unit $unit keeps a black box" ;;
esac
read -r -a param_words <<<"${params:-}"
if [ -n "${GLS_FILE_LIST:-}" ]; then
  [ -f "$GLS_FILE_LIST" ] || fail "missing $GLS_FILE_LIST"
  list=$GLS_FILE_LIST
fi

# ----------------------------------------------------------------------------
# Netlist, shell and testbench
# ----------------------------------------------------------------------------
gates=${top}_gates_0
gls_synthesize "$out/netlist" "$top" "$list" "$gates" "${param_words[@]}"
mapfile -t sources < <(gls_expand "$list")
plain=()
for file in "${sources[@]}"; do [[ $file == [-+]* ]] || plain+=("$file"); done
defining=$(gls_defining_file "$top" "${plain[@]}")

variant="$gates,$out/netlist/gates.v"
for param in "${param_words[@]}"; do variant+=",$param"; done
python3 tools/gls_shell.py shell --module "$top" --rtl "$defining" --variant "$variant" \
  --out "$out/shell.sv" || fail "shell of $top"
control_args=()
for name in "${control[@]}"; do control_args+=(--control "$name"); done
param_args=()
for param in "${param_words[@]}"; do param_args+=(--param "$param"); done
python3 tools/gls_shell.py reset --module "$top" --gates "$gates" --netlist "$out/netlist/gates.v" \
  --stimulus "${GLS_STIMULUS:-random}" "${param_args[@]}" "${control_args[@]}" --out "$out/reset_tb.sv" ||
  fail "reset testbench of $top"

# RTL sources but the replaced module, then macro and cell models, netlist
# and shell
{
  for file in "${sources[@]}"; do [ "$file" = "$defining" ] || echo "$file"; done
  gls_expand rtl/macros.f
  printf '%s\n' "${gls_cell_args[@]}" | paste -d' ' - -
  echo "$out/netlist/gates.v"
  echo "$out/shell.sv"
} | awk '!seen[$0]++' >"$out/gates.f"
{
  gls_expand "$list"
  gls_expand rtl/macros.f
} | awk '!seen[$0]++' >"$out/rtl.f"

# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
status=0
gls_run "$out/reset_rtl.log" "reset check PASSED" -f "$out/rtl.f" "$out/reset_tb.sv" \
  --top bmj_gls_reset_tb
gls_run "$out/reset_netlist.log" "reset check PASSED" -f "$out/gates.f" "$out/reset_tb.sv" \
  --top bmj_gls_reset_tb

# Without reset the netlist is expected to keep some control output unknown
# or wrong, which shows that the check can fail. A unit whose control state
# is flushed by its inputs alone can pass, so this run is reported and does
# not decide.
"${gls_poppy[@]}" -f "$out/gates.f" "$out/reset_tb.sv" --top bmj_gls_reset_tb +no_reset \
  >"$out/no_reset.log" 2>&1 || true
if grep -q "reset check FAILED" "$out/no_reset.log"; then
  echo "without reset: $(grep -m1 -o 'FAILED: .*' "$out/no_reset.log")"
else
  echo "without reset: control outputs known all the same"
fi

echo "unit $unit: $(cat "$out/netlist/cells.txt") cells, reset check $([ $status = 0 ] && echo PASS || echo FAIL)"
exit $status

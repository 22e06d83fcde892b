#!/usr/bin/env bash
# ============================================================================
# gls_unit.sh
# Netlist simulation of one unit in Poppy
# ============================================================================
# Usage: tools/gls_unit.sh UNIT BUILD_DIR
# Needs WC_LIBS and LEFS in the environment (tools/synth.mk) and FLOW_HOME.
# Exits 1 when a tool, file or cell model is missing or any run fails.
set -euo pipefail
unit=$1
root=$(pwd)
out=$(mkdir -p "$2/$unit" && cd "$2/$unit" && pwd)
export TMPDIR=/tmp

fail() {
  echo "gls_unit.sh: $*" >&2
  exit 1
}

# ----------------------------------------------------------------------------
# Tools, libraries and cell models
# ----------------------------------------------------------------------------
for tool in gatesyn poppy python3; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -n "${WC_LIBS:-}" ] && [ -n "${LEFS:-}" ] || fail "WC_LIBS and LEFS not set (tools/synth.mk)"
for file in $WC_LIBS $LEFS; do
  [ -f "$file" ] || fail "missing $file"
done
cells=${FLOW_HOME:?FLOW_HOME not set}/platforms/asap7/verilog/stdcell
shopt -s nullglob
models=("$cells"/*RVT*.v "$cells/empty.v")
shopt -u nullglob
[ -f "$cells/empty.v" ] && [ "${#models[@]}" -ge 6 ] || fail "ASAP7 cell models missing in $cells"
cell_args=()
for model in "${models[@]}"; do cell_args+=(-v "$model"); done

# ----------------------------------------------------------------------------
# Unit row
# ----------------------------------------------------------------------------
read -r _ top list params < <(awk -v u="$unit" '$1 == u' syn/units.txt) || true
[ -n "${top:-}" ] || fail "no unit $unit in syn/units.txt"
case " ${params:-} " in
  *" box="*) fail "unit $unit keeps a black box" ;;
esac

# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------
# synthesize BUILD PARAMS..: netlist in $out/BUILD/gates.v, its module renamed
# so that the shell in the testbench folder can take the RTL module's name
synthesize() {
  local build=$1
  shift
  local dir=$out/$build
  local words start
  rm -rf "$dir"
  mkdir -p "$dir"
  words=(top="$top" list="$list" out="$dir/synth" sdc=syn/constraints.sdc)
  for lib in $WC_LIBS; do words+=(lib="$lib"); done
  for lef in $LEFS; do words+=(lef="$lef"); done
  for param in "$@"; do words+=(param="$param"); done
  start=$(date +%s)
  gatesyn tools/synth.tcl "${words[@]}" >"$dir/synth.log" 2>&1 ||
    { tail -20 "$dir/synth.log"; fail "synthesis of $unit $build failed"; }
  [ -s "$dir/synth/netlist.v" ] || fail "no netlist written for $unit $build"
  [ "$(grep -c '^module ' "$dir/synth/netlist.v")" = 1 ] || fail "netlist of $unit is not flat"
  sed "s/^module $top(/module ${top}_gates(/" "$dir/synth/netlist.v" >"$dir/gates.v"
  grep -q "^module ${top}_gates(" "$dir/gates.v" || fail "netlist module $top not found"
  echo "synthesis of $unit $build ($*): $(( $(date +%s) - start )) s," \
    "$(awk '$1 == "cells" {print $2}' "$dir/synth/results.txt") cells"
}

# simulate BUILD NAME PASS_TEXT POPPY_WORDS..: one run, passing when Poppy
# exits 0 and the log holds PASS_TEXT
simulate() {
  local build=$1 name=$2 text=$3
  shift 3
  local log=$out/$build/$name.log
  local start result
  start=$(date +%s)
  result=0
  poppy sim -nospecify --timescale 1ns/1ps "$@" >"$log" 2>&1 || result=$?
  if [ $result = 0 ] && grep -q "$text" "$log"; then
    echo "PASS $build $name, $(( $(date +%s) - start )) s: $(grep -m1 "$text" "$log")"
  else
    tail -n 30 "$log"
    echo "FAIL $build $name, exit $result, $(( $(date +%s) - start )) s"
    status=1
  fi
}

status=0

# ----------------------------------------------------------------------------
# Register block
# ----------------------------------------------------------------------------
# Built at the testbench's LATENCY, which the identification registers
# report. The testbench preloads counters by a force at the RTL's name, so
# the shell gets the D pins of every count flop, by channel, counter and bit.
regs_preload_map() {
  local dir=$out/$1
  awk '
    match($0, /\\g_page\[[0-9]+\]\.u_page\.g_counter\[[0-9]+\]\.u_counter\.count_count_q\[[0-9]+\][^ ]* /) {
      name = substr($0, RSTART, RLENGTH)
      split(name, part, /[][]/)
      key = part[2] " " part[4]
      flops[key] = flops[key] " " part[6] ":" name
    }
    END {
      for (key in flops) {
        split(key, ci, " ")
        target = "g_page[" ci[1] "].u_page.g_counter[" ci[2] "].u_counter.count_count_q"
        count = split(substr(flops[key], 2), list, " ")
        print "  initial begin"
        print "    forever begin"
        print "      @(" target ");"
        for (n = 1; n <= count; n++) {
          split(list[n], pair, ":")
          print "      force u_gates." pair[2] " .D = " target "[" pair[1] "];"
        }
        print "      @(posedge clk);"
        print "      #1;"
        for (n = 1; n <= count; n++) {
          split(list[n], pair, ":")
          print "      release u_gates." pair[2] " .D;"
        }
        print "    end"
        print "  end"
        counters++
        bits += count
      }
      print "  // " counters " counters, " bits " bits"
    }' "$dir/gates.v" >"$dir/bmj_apb_regs_preload.svh"
  tail -1 "$dir/bmj_apb_regs_preload.svh"
}

run_regs() {
  local build=$1 channels=$2 define=$3
  shift 3
  local dir=$out/$build
  synthesize "$build" "$@" LATENCY=137
  found=$(regs_preload_map "$build")
  [ "$found" = "  // $(( channels * 7 )) counters, $(( channels * 7 * 32 )) bits" ] ||
    fail "count flops of $build: $found"

  python3 dv/unit/regs/check_header.py --svh "$dir/bmj_cde_regs.svh" >"$dir/header.log" 2>&1 ||
    { cat "$dir/header.log"; fail "register header check failed"; }

  local rtl=(rtl/pkg/bmj_pkg.sv rtl/regs/bmj_apb_regs_counter.sv rtl/regs/bmj_apb_regs_page.sv
    rtl/regs/bmj_apb_regs.sv rtl/chk/bmj_apb_regs_chk.sv)
  local gates=(rtl/pkg/bmj_pkg.sv "${cell_args[@]}" "$dir/gates.v"
    dv/unit/regs/netlist/bmj_apb_regs.sv rtl/chk/bmj_apb_regs_chk.sv -I"$dir")
  local tb=(-I"$dir" -Idv/unit/regs $define dv/unit/regs/bmj_regs_tb_if.sv
    dv/unit/regs/bmj_regs_tb_pkg.sv dv/unit/regs/bmj_regs_tb.sv --top bmj_regs_tb)
  for seed in ${GLS_SEEDS:-1 2 3}; do
    simulate "$build" "unit_seed$seed" "register block test PASSED" \
      "${gates[@]}" "${tb[@]}" --seed "$seed" +seed="$seed"
  done

  local reset=(dv/unit/regs/bmj_regs_tb_reset.sv --top bmj_regs_tb_reset
    -GNUM_CHANNELS="$channels" "${@/#/-G}" -GLATENCY=137 --seed 1)
  simulate "$build" reset_rtl "reset test PASSED" "${rtl[@]}" "${reset[@]}"
  simulate "$build" reset_netlist "reset test PASSED" "${gates[@]}" "${reset[@]}"
}

# ----------------------------------------------------------------------------
# FEC output framer
# ----------------------------------------------------------------------------
# The vector test calls its testbench binary once a case, so the binary is a
# script that runs the netlist in Poppy
run_fec_framer() {
  local dir=$out/large
  synthesize large
  local rtl=("$root/rtl/pkg/bmj_pkg.sv" "$root/rtl/fec/bmj_fec_framer.sv")
  local gates=("$root/rtl/pkg/bmj_pkg.sv" "${cell_args[@]}" "$dir/gates.v"
    "$root/dv/unit/carrier/netlist/bmj_fec_framer.sv")
  local checker=("$root/rtl/chk/bmj_fec_framer_chk.sv")

  mkdir -p "$dir/obj_fec"
  {
    echo "#!/usr/bin/env bash"
    printf 'exec poppy sim -nospecify --timescale 1ns/1ps'
    printf ' %q' "${gates[@]}" "${checker[@]}" -I"$root/dv/unit/carrier" \
      "$root/dv/unit/carrier/tb_carrier_fec.sv" --top tb_carrier_fec
    echo ' "$@"'
  } >"$dir/obj_fec/tb_fec"
  chmod +x "$dir/obj_fec/tb_fec"
  local start result
  start=$(date +%s)
  result=0
  (cd dv/unit/carrier && python3 test_fec.py "$dir") >"$dir/unit.log" 2>&1 || result=$?
  if [ $result = 0 ] && grep -q "fec: all cases passed" "$dir/unit.log"; then
    echo "PASS large unit, $(( $(date +%s) - start )) s: $(grep -c ': passed' "$dir/unit.log") cases"
  else
    tail -n 30 "$dir/unit.log"
    echo "FAIL large unit, exit $result, $(( $(date +%s) - start )) s"
    status=1
  fi

  local reset=(dv/unit/carrier/tb_carrier_fec_reset.sv --top tb_carrier_fec_reset --seed 1)
  simulate large reset_rtl "reset test PASSED" "${rtl[@]}" "${checker[@]}" "${reset[@]}"
  simulate large reset_netlist "reset test PASSED" "${gates[@]}" "${checker[@]}" "${reset[@]}"
}

# ----------------------------------------------------------------------------
# Coefficient generator
# ----------------------------------------------------------------------------
# The unit testbench runs the generator with the multiplier, which stays RTL
run_cd_coef() {
  local dir=$out/large
  synthesize large $params
  local points disp_max
  points=$(sed -n 's/.*POINTS=\([0-9]*\).*/\1/p' <<<"$params")
  disp_max=$(sed -n 's/.*DISP_MAX=\([0-9]*\).*/\1/p' <<<"$params")
  local common=(rtl/pkg/bmj_pkg.sv rtl/cd/bmj_cd_pkg.sv)
  local rtl=("${common[@]}" rtl/cd/bmj_sincos_rom.sv rtl/cd/bmj_cd_coef.sv)
  local gates=("${common[@]}" "${cell_args[@]}" "$dir/gates.v" dv/unit/cd/netlist/bmj_cd_coef.sv)

  mkdir -p "$dir/tables"
  python3 dv/unit/cd/cd_model.py --points "$points" --disp-max "$disp_max" --out "$dir/tables" \
    >"$dir/model.log" 2>&1 || { cat "$dir/model.log"; fail "coefficient model failed"; }
  simulate large unit "tb_cd N=$points: PASS" "${gates[@]}" rtl/cd/bmj_cd_mult.sv \
    rtl/chk/bmj_cd_chk.sv dv/unit/cd/tb_cd.sv --top tb_cd -GPOINTS="$points" \
    -GDISP_MAX="$disp_max" -GSEED=12 --seed 12 +tables="$dir/tables" +out="$dir/tables"
  if ! python3 dv/unit/cd/cd_check.py --points "$points" --disp-max "$disp_max" \
    --dir "$dir/tables" >"$dir/check.log" 2>&1; then
    tail -n 20 "$dir/check.log"
    echo "FAIL large unit, coefficient check"
    status=1
  else
    echo "PASS large unit coefficient check: $(tail -1 "$dir/check.log")"
  fi

  local reset=(dv/unit/cd/tb_cd_reset.sv --top tb_cd_reset -GPOINTS="$points"
    -GDISP_MAX="$disp_max" --seed 1)
  simulate large reset_rtl "reset test PASSED" "${rtl[@]}" "${reset[@]}"
  simulate large reset_netlist "reset test PASSED" "${gates[@]}" "${reset[@]}"
}

case $unit in
  regs)
    run_regs large 4 "" $params
    run_regs small 2 +define+BMJ_REGS_SMALL NUM_CHANNELS=2 FFT_POINTS=256 DISP_MAX=12000
    ;;
  fec_framer) run_fec_framer ;;
  cd_coef) run_cd_coef ;;
  *) fail "no netlist testbench for unit $unit" ;;
esac

exit $status

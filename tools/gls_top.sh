#!/usr/bin/env bash
# ============================================================================
# gls_top.sh
# Small top in Poppy with unit netlists in place
# ============================================================================
# Usage: tools/gls_top.sh BUILD_DIR TEST...
# The register block, the coefficient generator and the FEC framer run as
# netlists, every other unit as RTL, because the whole top does not build.
# Needs WC_LIBS and LEFS in the environment (tools/synth.mk) and FLOW_HOME.
# Exits 1 when a tool, file or cell model is missing or any test fails.
set -euo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
[ $# -gt 0 ] || { echo "gls_top.sh: no test named" >&2; exit 1; }
export TMPDIR=/tmp

fail() {
  echo "gls_top.sh: $*" >&2
  exit 1
}

for tool in gatesyn poppy; do
  command -v "$tool" >/dev/null || fail "$tool not found"
done
[ -n "${WC_LIBS:-}" ] && [ -n "${LEFS:-}" ] || fail "WC_LIBS and LEFS not set (tools/synth.mk)"
cells=${FLOW_HOME:?FLOW_HOME not set}/platforms/asap7/verilog/stdcell
shopt -s nullglob
models=("$cells"/*RVT*.v "$cells/empty.v")
shopt -u nullglob
[ -f "$cells/empty.v" ] && [ "${#models[@]}" -ge 6 ] || fail "ASAP7 cell models missing in $cells"

# ----------------------------------------------------------------------------
# Small-build latency, which the register block reports
# ----------------------------------------------------------------------------
points=256
cat >"$out/latency_print.sv" <<EOF
module latency_print;
  initial \$display("latency %0d", bmj_build_pkg::latency($points));
endmodule
EOF
packages=$(grep '_pkg\.sv$' rtl/top.f)
# shellcheck disable=SC2086
latency=$(poppy sim $packages "$out/latency_print.sv" --top latency_print 2>&1 |
  sed -n 's/^latency \([0-9]*\)$/\1/p')
[ -n "$latency" ] || fail "small-build latency not read"

# ----------------------------------------------------------------------------
# Netlists at small-build size
# ----------------------------------------------------------------------------
synthesize() {
  local top=$1 list=$2
  shift 2
  local dir=$out/$top
  local words
  rm -rf "$dir"
  words=(top="$top" list="$list" out="$dir" sdc=syn/constraints.sdc)
  for lib in $WC_LIBS; do words+=(lib="$lib"); done
  for lef in $LEFS; do words+=(lef="$lef"); done
  for param in "$@"; do words+=(param="$param"); done
  gatesyn tools/synth.tcl "${words[@]}" >"$out/synth_$top.log" 2>&1 ||
    { tail -20 "$out/synth_$top.log"; fail "synthesis of $top failed"; }
  [ "$(grep -c '^module ' "$dir/netlist.v")" = 1 ] || fail "netlist of $top is not flat"
  sed "s/^module $top(/module ${top}_gates(/" "$dir/netlist.v" >"$dir/gates.v"
  grep -q "^module ${top}_gates(" "$dir/gates.v" || fail "netlist module $top not found"
  echo "synthesis of $top ($*): $(awk '$1 == "cells" {print $2}' "$dir/results.txt") cells"
}

synthesize bmj_apb_regs rtl/regs.f NUM_CHANNELS=2 FFT_POINTS=$points DISP_MAX=12000 \
  LATENCY="$latency"
synthesize bmj_cd_coef rtl/cd.f POINTS=$points DISP_MAX=12000
synthesize bmj_fec_framer rtl/carrier.f

# The register shell includes the preload list of its own testbench, which
# the top-level testbench does not use
: >"$out/bmj_apb_regs_preload.svh"

# ----------------------------------------------------------------------------
# File list and simulator command
# ----------------------------------------------------------------------------
{
  grep -v -e '^rtl/regs/' -e '^rtl/fec/bmj_fec_framer\.sv$' -e '^rtl/cd/bmj_cd_coef\.sv$' \
    rtl/top.f
  for model in "${models[@]}"; do echo "-v $model"; done
  for top in bmj_apb_regs bmj_cd_coef bmj_fec_framer; do echo "$out/$top/gates.v"; done
  echo dv/unit/regs/netlist/bmj_apb_regs.sv
  echo dv/unit/cd/netlist/bmj_cd_coef.sv
  echo dv/unit/carrier/netlist/bmj_fec_framer.sv
  echo "+incdir+$out"
} >"$out/top_gates.f"

cat >"$out/sim.sh" <<EOF
#!/usr/bin/env bash
points=\$1
seed=\$2
shift 2
exec poppy sim -nospecify --timescale 1ns/1ps -f $out/top_gates.f -f rtl/chk.f -f dv/tb.f \\
  --top bmj_tb -GFFT_POINTS="\$points" --seed "\$seed" "\$@"
EOF
chmod +x "$out/sim.sh"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
BMJ_TB_SIM=$out/sim.sh bash dv/tb/run.sh "$out/run" small "$@" | tee "$out/run.log"
grep -q "^$# passed, 0 failed$" "$out/run.log"

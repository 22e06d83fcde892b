#!/usr/bin/env bash
# ============================================================================
# gls_top.sh
# Small top in Poppy with unit netlists in place
# ============================================================================
# Usage: tools/gls_top.sh BUILD_DIR TEST...
# GLS_TOP_MODULES names the units that run as netlists, every instance of
# each at its own parameters. The rest of the top runs as RTL.
# Exits 1 when a tool, file or cell model is missing or any test fails.
set -euo pipefail
out=$(mkdir -p "$1" && cd "$1" && pwd)
shift
[ $# -gt 0 ] || { echo "gls_top.sh: no test named" >&2; exit 1; }
source tools/gls_lib.sh
modules=${GLS_TOP_MODULES:?GLS_TOP_MODULES not set}
points=256

# ----------------------------------------------------------------------------
# Netlists at small-build size
# ----------------------------------------------------------------------------
printf '%s\n' "-f rtl/top.f" "-f rtl/chk.f" "-f dv/tb.f" >"$out/sources.f"
gls_replace "$out/build" bmj_tb "$modules" "$out/sources.f" -- -GFFT_POINTS="$points"
cells=$(cat "$out"/build/*/*/cells.txt | awk '{sum += $1} END {print sum}')
echo "netlists in place: $modules"
echo "netlists: $cells cells in $(grep -c . "$out/build/params.txt") builds"
# Synthesis needs far less memory than the run, so GLS_TOP_BUILD_ONLY=1 stops
# here, and a later call takes the netlists from GLS_CACHE
if [ -n "${GLS_TOP_BUILD_ONLY:-}" ]; then
  echo "netlists built, no test run"
  exit 0
fi
gls_memory_check "$out/build"

# Each run appends its peak memory in kB to rss.txt
rm -f "$out/rss.txt"
cat >"$out/sim.sh" <<EOF
#!/usr/bin/env bash
points=\$1
seed=\$2
shift 2
exec /usr/bin/time -a -f "%M" -o $out/rss.txt $(printf '%q ' "${gls_poppy[@]}")\\
  -f $out/build/gates.f --top bmj_tb -GFFT_POINTS="\$points" --seed "\$seed" "\$@"
EOF
chmod +x "$out/sim.sh"

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
start=$(date +%s)
BMJ_TB_SIM=$out/sim.sh bash dv/tb/run.sh "$out/run" small "$@" | tee "$out/run.log"
peak=$(sort -n "$out/rss.txt" 2>/dev/null | tail -1)
echo "top-level tests: $(( $(date +%s) - start )) s, simulator peak $(( ${peak:-0} / 1024 )) MB"
grep -q "^$# passed, 0 failed$" "$out/run.log"

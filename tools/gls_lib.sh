# ============================================================================
# gls_lib.sh
# Shared steps of the netlist simulations
# ============================================================================
# Sourced by gls_unit.sh, gls_tb.sh and gls_top.sh from the repository root.
# Needs WC_LIBS and LEFS in the environment (tools/synth.mk) and FLOW_HOME.
# GLS_THREADS caps the threads of synthesis and simulation (2 by default).
# GLS_CACHE names a folder that keeps netlists between runs.

export TMPDIR=/tmp
gls_threads=${GLS_THREADS:-2}

fail() {
  echo "$(basename "$0"): $*" >&2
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
gls_cells=${FLOW_HOME:?FLOW_HOME not set}/platforms/asap7/verilog/stdcell
shopt -s nullglob
gls_models=("$gls_cells"/*RVT*.v "$gls_cells/empty.v")
shopt -u nullglob
[ -f "$gls_cells/empty.v" ] && [ "${#gls_models[@]}" -ge 6 ] ||
  fail "ASAP7 cell models missing in $gls_cells"
gls_cell_args=()
for model in "${gls_models[@]}"; do gls_cell_args+=(-v "$model"); done

# Zero-delay runs from unknown state, every thread count capped
gls_poppy=(poppy sim -nospecify --timescale 1ns/1ps --threads "$gls_threads"
  --build-threads "$gls_threads")

# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
# gls_expand LIST..: the files of the lists, nested lists in place, one a line
gls_expand() {
  local list line
  for list in "$@"; do
    while read -r line; do
      line=${line%%#*}
      line=${line%%//*}
      [ -n "${line// /}" ] || continue
      if [[ $line =~ ^-f[[:space:]]+([^[:space:]]+) ]]; then
        gls_expand "${BASH_REMATCH[1]}"
      else
        echo "$line"
      fi
    done <"$list"
  done
}

# gls_defining_file MODULE FILE..: the one source that declares MODULE
gls_defining_file() {
  local module=$1
  shift
  local found
  found=$(grep -l -E "^module[[:space:]]+$module([[:space:]]|$|\(|#)" "$@" 2>/dev/null | sort -u)
  [ "$(wc -l <<<"$found")" = 1 ] && [ -n "$found" ] || fail "module $module declared in: ${found:-no file}"
  echo "$found"
}

# gls_unit_list MODULE: the file list of MODULE in syn/units.txt, or else
# the block file list of rtl/ that holds it
gls_unit_list() {
  local module=$1 list file
  list=$(awk -v m="$module" '!/^#/ && $2 == m {print $3; exit}' syn/units.txt)
  if [ -n "$list" ]; then
    echo "$list"
    return 0
  fi
  for list in rtl/*.f; do
    case $list in rtl/top.f | rtl/chk.f | rtl/macros.f) continue ;; esac
    for file in $(gls_expand "$list" | grep -v '^[-+]'); do
      if grep -q -E "^module[[:space:]]+$module([[:space:]]|$|\(|#)" "$file" 2>/dev/null; then
        echo "$list"
        return 0
      fi
    done
  done
  fail "no file list of rtl/ holds $module"
}

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
# gls_cache_key TOP LIST PARAM..: digest of a netlist's inputs
gls_cache_key() {
  local top=$1 list=$2
  shift 2
  {
    echo "$top $(printf '%s\n' "$@" | sort | xargs) $WC_LIBS"
    gls_expand "$list" | grep -v '^[-+]' | xargs cat
    cat tools/synth.tcl syn/constraints.sdc
  } | md5sum | cut -c1-16
}

# gls_synthesize DIR TOP LIST NAME PARAM..: flat netlist of TOP in DIR/gates.v
# with its module renamed NAME, so that a shell can take the RTL module's name.
# Netlists are kept in GLS_CACHE, when it is set, under a digest of the top,
# the sorted parameters, the libraries and every source of LIST, so the reset
# check and the testbenches share one build and a changed source builds anew.
gls_synthesize() {
  local dir=$1 top=$2 list=$3 name=$4
  shift 4
  local words start cells memory sorted
  sorted=$(printf '%s\n' "$@" | sort | xargs)
  rm -rf "$dir"
  mkdir -p "$dir"

  # A routed netlist of the same top and parameters stands in when
  # GLS_ROUTED names a list of lines: TOP NAME=VALUE.. (sorted) : NETLIST
  if [ -n "${GLS_ROUTED:-}" ]; then
    local routed
    routed=$(awk -F' : ' -v key="$(xargs <<<"$top $sorted")" '
      {name = $1; gsub(/^ +| +$/, "", name); gsub(/ +/, " ", name)}
      name == key {print $2}' "$GLS_ROUTED")
    if [ -n "$routed" ]; then
      [ -s "$routed" ] || fail "routed netlist $routed missing"
      [ "$(grep -c '^module ' "$routed")" = 1 ] || fail "routed netlist $routed is not flat"
      sed "s/^module $top *(/module $name(/" "$routed" >"$dir/gates.v"
      grep -q "^module $name(" "$dir/gates.v" || fail "module $top not found in $routed"
      grep -c -E '^ *([A-Za-z0-9_]+_ASAP7_75t_R|fakeram[0-9a-z_]+|fakeregfile[0-9a-z_]+) ' \
        "$dir/gates.v" >"$dir/cells.txt" || true
      echo "routed netlist of $top ($*): $(cat "$dir/cells.txt") instances, $routed"
      return 0
    fi
  fi

  local cached=
  if [ -n "${GLS_CACHE:-}" ]; then
    cached=$GLS_CACHE/$top/$(gls_cache_key "$top" "$list" "$@")
    if [ -s "$cached/netlist.v" ] && [ -s "$cached/results.txt" ]; then
      sed "s/^module $top(/module $name(/" "$cached/netlist.v" >"$dir/gates.v"
      awk '$1 == "cells" {print $2}' "$cached/results.txt" >"$dir/cells.txt"
      echo "synthesis of $top ($*): $(cat "$dir/cells.txt") cells, netlist of an earlier run"
      return 0
    fi
  fi

  words=(threads="$gls_threads" top="$top" list="$list" out="$dir/synth" sdc=syn/constraints.sdc)
  for lib in $WC_LIBS; do words+=(lib="$lib"); done
  for lef in $LEFS; do words+=(lef="$lef"); done
  for param in "$@"; do words+=(param="$param"); done
  start=$(date +%s)
  # The whole MIMO and phase search pass 9 GB, so a cap (GLS_SYNTH_MAX_GB,
  # as in make synth) ends such a build before it takes the host's memory
  ( ulimit -v $(( ${GLS_SYNTH_MAX_GB:-14} * 1024 * 1024 ))
    gatesyn tools/gls_synth.tcl "${words[@]}" </dev/null >"$dir/synth.log" 2>&1 ) ||
    { tail -20 "$dir/synth.log"; fail "synthesis of $top ($*) failed"; }
  [ -s "$dir/synth/netlist.v" ] || fail "no netlist written for $top ($*)"
  [ "$(grep -c '^module ' "$dir/synth/netlist.v")" = 1 ] || fail "netlist of $top ($*) is not flat"
  sed "s/^module $top(/module $name(/" "$dir/synth/netlist.v" >"$dir/gates.v"
  grep -q "^module $name(" "$dir/gates.v" || fail "netlist module $top not found"
  cells=$(awk '$1 == "cells" {print $2}' "$dir/synth/results.txt")
  memory=$(awk '$1 == "peak" && $2 == "memory" {print $3, $4}' "$dir/synth/results.txt")
  echo "$cells" >"$dir/cells.txt"
  if [ -n "$cached" ]; then
    mkdir -p "$cached"
    cp "$dir/synth/netlist.v" "$dir/synth/results.txt" "$cached/"
  fi
  echo "synthesis of $top ($*): $cells cells, $(( $(date +%s) - start )) s, peak $memory"
}

# gls_memory_check DIR: fails when the netlists of DIR, counted once an
# instance, would need more memory than the host has free. The small top
# with 4.1 and 5.6 million netlist cells peaked at 7.1 and 8.9 GB in Poppy,
# which is 2.3 GB and 1.2 kB a cell; 1.3 kB is taken here.
gls_memory_check() {
  local dir=$1 cells need free
  cells=$(awk '{sum += $1 * $2} END {print sum + 0}' "$dir/instance_cells.txt")
  need=$(( (2300 + cells * 13 / 10000) / 1024 + 1 ))
  free=$(awk '/MemAvailable/ {print int($2 / 1048576)}' /proc/meminfo)
  echo "netlist instances: $cells cells, about $need GB in the simulator, $free GB free"
  [ "$need" -le "$free" ] || fail "netlists of $cells cells need about $need GB, $free GB free"
}

# gls_run LOG PASS_TEXT POPPY_WORDS..: one run, passing when Poppy exits 0 and
# the log holds PASS_TEXT. Sets status to 1 on a failure.
gls_run() {
  local log=$1 text=$2
  shift 2
  local start result
  start=$(date +%s)
  result=0
  /usr/bin/time -f "%M" -o "$log.rss" "${gls_poppy[@]}" "$@" >"$log" 2>&1 || result=$?
  local seconds=$(( $(date +%s) - start ))
  local peak=$(( $(tail -1 "$log.rss" 2>/dev/null || echo 0) / 1024 ))
  if [ $result = 0 ] && grep -q "$text" "$log"; then
    echo "PASS $(basename "$log" .log), $seconds s, $peak MB: $(grep -m1 "$text" "$log")"
  else
    tail -n 20 "$log"
    echo "FAIL $(basename "$log" .log), exit $result, $seconds s, $peak MB"
    status=1
  fi
}

# ----------------------------------------------------------------------------
# Netlists in place of RTL modules
# ----------------------------------------------------------------------------
# gls_replace DIR TOP "MODULES" FILE_LIST -- POPPY_WORDS..
# Probes the parameters of every instance of MODULES that TOP places,
# synthesizes one netlist for each set, writes a shell for each module and
# writes DIR/gates.f: cell models, netlists, shells and the sources of
# FILE_LIST without the replaced modules or the checkers that reach inside
# them. POPPY_WORDS (parameters and plusargs) serve the probe run.
gls_replace() {
  local dir=$1 top=$2 modules=$3 file_list=$4
  shift 5
  local sources=() keep=() module file defining probes=() variants
  mkdir -p "$dir"
  # Builds of an earlier call with other modules would count in the sums
  rm -rf "$dir"/*/
  mapfile -t sources < <(gls_expand "$file_list")
  local plain=()
  for file in "${sources[@]}"; do [[ $file == [-+]* ]] || plain+=("$file"); done

  # A module named in GLS_OBSERVE is built from its observing wrapper in
  # dv/unit/*/netlist, which takes the internal signals that a testbench
  # reads to ports, and its names file puts them back at the RTL's names in
  # the probe and the shell
  declare -A drop=() observed=()
  for module in $modules; do
    defining=$(gls_defining_file "$module" "${plain[@]}")
    drop[$defining]=1
    local probe_inside=()
    if [[ " ${GLS_OBSERVE:-} " == *" $module "* ]]; then
      local observe
      observe=$(ls dv/unit/*/netlist/"${module}"_observe.sv 2>/dev/null | head -1)
      [ -n "$observe" ] && [ -f "${observe%_observe.sv}_names.svh" ] ||
        fail "no observing wrapper and names file of $module in dv/unit/*/netlist"
      observed[$module]=$observe
      probe_inside=(--inside "${observe%_observe.sv}_names.svh")
    fi
    python3 tools/gls_shell.py probe --module "$module" --rtl "$defining" "${probe_inside[@]}" \
      --out "$dir/probe_$module.sv" || fail "probe of $module"
    probes+=("$dir/probe_$module.sv")
    # A checker bound to the module that connects names other than its
    # ports and parameters would read undeclared nets in the shell
    local names
    for file in $(grep -l -E "^bind[[:space:]]+$module\b" "${plain[@]}" 2>/dev/null || true); do
      if names=$(python3 tools/gls_shell.py bound --module "$module" --rtl "$defining" \
        --checker "$file"); then
        drop[$file]=1
        echo "checker $file left out: it connects $names inside $module"
      fi
    done
  done
  for file in "${sources[@]}"; do
    [ -n "${drop[$file]:-}" ] || keep+=("$file")
  done
  printf '%s\n' "${keep[@]}" >"$dir/rtl_kept.f"

  # Parameter sets, one line a set
  # The probes end the run after one time step and print at its end, which
  # comes also after a stop of the testbench at time zero
  "${gls_poppy[@]}" -f "$dir/rtl_kept.f" "${probes[@]}" --top "$top" "$@" >"$dir/probe.log" 2>&1 || true
  grep '^GLS_PARAMS ' "$dir/probe.log" | sed 's/ *$//' | sort >"$dir/instances.txt"
  sort -u "$dir/instances.txt" >"$dir/params.txt"
  : >"$dir/instance_cells.txt"
  for module in $modules; do
    grep -q -E "^GLS_PARAMS $module( |$)" "$dir/params.txt" ||
      { tail -20 "$dir/probe.log"; fail "no instance of $module found by the probe"; }
  done

  # Packages first, because the shells import them
  cp "$dir/rtl_kept.f" "$dir/gates.f"
  gls_expand rtl/macros.f >>"$dir/gates.f"
  printf '%s\n' "${gls_cell_args[@]}" | paste -d' ' - - >>"$dir/gates.f"
  for module in $modules; do
    defining=$(gls_defining_file "$module" "${plain[@]}")
    local list number=0 synth_top=$module inside=()
    list=$(gls_unit_list "$module")
    if [ -n "${observed[$module]:-}" ]; then
      mkdir -p "$dir/$module"
      printf '%s\n' "-f $list" "${observed[$module]}" >"$dir/$module/observe.f"
      synth_top=${module}_observe
      list=$dir/$module/observe.f
      inside=(--inside "${observed[$module]%_observe.sv}_names.svh")
      echo "$module built from ${observed[$module]}"
    fi
    variants=()
    while read -r _ _ params; do
      local name=${module}_gates_$number
      local build="$dir/$module/$number"
      # shellcheck disable=SC2086
      gls_synthesize "$build" "$synth_top" "$list" "$name" $params
      echo "$build/gates.v" >>"$dir/gates.f"
      echo "$(grep -c -x -F "GLS_PARAMS $module${params:+ $params}" "$dir/instances.txt") $(cat "$build/cells.txt")" \
        >>"$dir/instance_cells.txt"
      variants+=(--variant "$name,$build/gates.v,${params// /,}")
      number=$((number + 1))
    done < <(grep -E "^GLS_PARAMS $module( |$)" "$dir/params.txt")
    python3 tools/gls_shell.py shell --module "$module" --rtl "$defining" "${inside[@]}" \
      "${variants[@]}" --out "$dir/shell_$module.sv" || fail "shell of $module"
    echo "$dir/shell_$module.sv" >>"$dir/gates.f"
  done
  awk '!seen[$0]++' "$dir/gates.f" >"$dir/gates.f.tmp" && mv "$dir/gates.f.tmp" "$dir/gates.f"
}

#!/usr/bin/env bash
# ============================================================================
# gls_tb.sh
# One unit testbench with its units as netlists
# ============================================================================
# Usage: tools/gls_tb.sh TESTBENCH BUILD_DIR
# TESTBENCH is one of: fft cd adc farrow ted mimo fec foe bps regs est ram dbp
# pilot.
# The testbench runs in Poppy from its own sources, with every instance of
# the units that it tests replaced by a netlist built at that instance's
# parameters. Vectors and checks are the testbench's own.
# Exits 1 when a tool or file is missing or any run or check fails.
set -euo pipefail
name=$1
root=$(pwd)
out=$(mkdir -p "$2/$name" && cd "$2/$name" && pwd)
source tools/gls_lib.sh
status=0

# ----------------------------------------------------------------------------
# Steps
# ----------------------------------------------------------------------------
# prepare DIR TOP "MODULES" FILE.. -- POPPY_WORDS..: netlists and DIR/gates.f
# for a testbench made of the files given
prepare() {
  local dir=$1 top=$2 modules=$3
  shift 3
  local files=()
  while [ $# -gt 0 ] && [ "$1" != -- ]; do
    case $1 in
      *.f) files+=("-f $1") ;;
      *) files+=("$1") ;;
    esac
    shift
  done
  shift
  mkdir -p "$dir"
  printf '%s\n' "${files[@]}" >"$dir/sources.f"
  gls_replace "$dir" "$top" "$modules" "$dir/sources.f" -- "$@"
  echo "netlists: $(cat "$dir"/*/*/cells.txt | awk '{sum += $1} END {print sum}') cells in" \
    "$(grep -c . "$dir/params.txt") builds"
  gls_memory_check "$dir"
}

# binary PATH DIR TOP POPPY_WORDS..: an executable at PATH that runs the
# testbench in Poppy with its plusargs, for test scripts that call the
# testbench binary once a case
binary() {
  local path=$1 dir=$2 top=$3
  shift 3
  mkdir -p "$(dirname "$path")"
  {
    echo "#!/usr/bin/env bash"
    echo "cd $(printf '%q' "$root")"
    printf 'exec'
    printf ' %q' "${gls_poppy[@]}" -f "$dir/gates.f" --top "$top" "$@"
    echo ' "$@"'
  } >"$path"
  chmod +x "$path"
}

# check LABEL COMMAND..: a checking script of the testbench
check() {
  local label=$1
  shift
  local log
  log=$out/$(tr ' /' '__' <<<"$label").log
  if "$@" >"$log" 2>&1; then
    echo "PASS $label: $(tail -1 "$log")"
  else
    tail -n 20 "$log"
    echo "FAIL $label"
    status=1
  fi
}

# ----------------------------------------------------------------------------
# Testbenches
# ----------------------------------------------------------------------------
run_fft() {
  local vectors=$out/vectors
  rm -rf "$vectors"
  python3 dv/unit/fft/fft_test.py gen "$vectors" >"$out/gen.log" 2>&1 || fail "FFT vectors"
  prepare "$out/build" bmj_fft_tb "bmj_fft bmj_os_framer bmj_os_discard" \
    rtl/fft.f dv/unit/fft/tb.f -- +dir="$vectors"
  gls_run "$out/sim.log" "^SIM marks and flags: 0 errors" -f "$out/build/gates.f" \
    --top bmj_fft_tb +dir="$vectors"
  check "fft compare" python3 dv/unit/fft/fft_test.py check "$vectors"
}

run_cd() {
  local points disp_max seed dir
  for build in "256 12000 11" "1024 50000 12"; do
    read -r points disp_max seed <<<"$build"
    dir=$out/n$points
    mkdir -p "$dir"
    python3 dv/unit/cd/cd_model.py --points "$points" --disp-max "$disp_max" --out "$dir" \
      >"$dir/model.log" 2>&1 || fail "coefficient model"
    local words=(-GPOINTS="$points" -GDISP_MAX="$disp_max" -GSEED="$seed")
    prepare "$dir/build" tb_cd "bmj_cd_coef bmj_cd_mult" rtl/cd.f rtl/chk/bmj_cd_chk.sv \
      dv/unit/cd/tb_cd.sv -- "${words[@]}" +tables="$dir" +out="$dir"
    gls_run "$dir/sim.log" "tb_cd N=$points: PASS" -f "$dir/build/gates.f" --top tb_cd \
      "${words[@]}" +tables="$dir" +out="$dir"
    check "cd N=$points compare" python3 dv/unit/cd/cd_check.py --points "$points" \
      --disp-max "$disp_max" --dir "$dir"

    # Reset from unknown state, with the first bank written after it
    gls_run "$dir/reset.log" "reset test PASSED" -f "$dir/build/gates.f" \
      dv/unit/cd/tb_cd_reset.sv --top tb_cd_reset -GPOINTS="$points" -GDISP_MAX="$disp_max"
  done
}

run_adc() {
  local dir
  for part in adc adc_reset; do
    dir=$out/$part
    mkdir -p "$dir"
    local action=gen check_action=check
    [ $part = adc_reset ] && action=gen-reset check_action=check-reset
    python3 dv/unit/front/adc_test.py "$action" "$dir" >"$dir/gen.log" 2>&1 || fail "$part vectors"
    [ -f "$out/build/gates.f" ] ||
      prepare "$out/build" tb_adc_if bmj_adc_if rtl/front.f rtl/chk/bmj_adc_if_chk.sv \
        dv/unit/front/tb_adc_if.sv -- +dir="$dir"
    gls_run "$dir/sim.log" "" -f "$out/build/gates.f" --top tb_adc_if +dir="$dir"
    check "$part compare" python3 dv/unit/front/adc_test.py "$check_action" "$dir"
  done
}

run_farrow() {
  local dir=$out/farrow
  mkdir -p "$dir"
  python3 dv/unit/front/farrow_test.py gen "$dir" >"$dir/gen.log" 2>&1 || fail "Farrow vectors"
  prepare "$out/build" tb_farrow bmj_farrow rtl/front.f rtl/chk/bmj_farrow_chk.sv \
    dv/unit/front/tb_farrow.sv -- +dir="$dir"
  gls_run "$dir/sim.log" "" -f "$out/build/gates.f" --top tb_farrow +dir="$dir"
  check "farrow compare" python3 dv/unit/front/farrow_test.py check "$dir"
}

run_ted() {
  local points dir
  for points in ${GLS_TED_POINTS:-1024 256}; do
    dir=$out/ted$points
    mkdir -p "$dir"
    python3 dv/unit/front/ted_test.py gen "$dir" "$points" >"$dir/gen.log" 2>&1 ||
      fail "timing detector vectors"
    prepare "$dir/build" tb_ted bmj_ted rtl/front.f rtl/chk/bmj_ted_chk.sv \
      dv/unit/front/tb_ted.sv -- -GPOINTS="$points" +dir="$dir" +mode=open
    gls_run "$dir/open.log" "" -f "$dir/build/gates.f" --top tb_ted -GPOINTS="$points" \
      +dir="$dir" +mode=open
    local closed=()
    mapfile -t closed < <(tr -s ' \n' '\n' <"$dir/ted_closed_args.txt" | grep .)
    gls_run "$dir/closed.log" "" -f "$dir/build/gates.f" --top tb_ted -GPOINTS="$points" \
      +dir="$dir" +mode=closed "${closed[@]}"
    check "ted N=$points compare" python3 dv/unit/front/ted_test.py check "$dir" "$points"
  done
}

run_mimo() {
  local checkers=(rtl/chk/bmj_mimo_chk.sv rtl/chk/bmj_mimo_grad_delay_chk.sv rtl/chk/bmj_ram_chk.sv)
  local scenario first
  first=$(python3 dv/unit/mimo/mimo_test.py list | awk '{print $1; exit}')
  python3 dv/unit/mimo/mimo_test.py gen --scenario "$first" --dir "$out" >"$out/gen.log" 2>&1 ||
    fail "MIMO vectors"
  prepare "$out/build" tb_mimo bmj_mimo rtl/mimo.f "${checkers[@]}" dv/unit/mimo/tb_mimo.sv -- \
    +stim="$out/$first.stim" +out="$out/$first.out" +taps="$out/$first.taps"
  for scenario in ${GLS_MIMO_SCENARIOS:-$(python3 dv/unit/mimo/mimo_test.py list)}; do
    python3 dv/unit/mimo/mimo_test.py gen --scenario "$scenario" --dir "$out" \
      >"$out/gen_$scenario.log" 2>&1 || fail "MIMO vectors of $scenario"
    gls_run "$out/$scenario.log" "" -f "$out/build/gates.f" --top tb_mimo \
      +stim="$out/$scenario.stim" +out="$out/$scenario.out" +taps="$out/$scenario.taps"
    check "mimo $scenario compare" python3 dv/unit/mimo/mimo_test.py check --scenario "$scenario" \
      --dir "$out"
  done

  prepare "$out/delay" tb_mimo_grad_delay bmj_mimo_grad_delay rtl/mimo.f "${checkers[@]}" \
    dv/unit/mimo/tb_mimo_grad_delay.sv --
  gls_run "$out/grad_delay.log" "^tb_mimo_grad_delay: PASS$" -f "$out/delay/gates.f" \
    --top tb_mimo_grad_delay
}

# The backpropagation testbench runs as its own script does: every case at
# 128 samples, and every case but mean_range at 8, one netlist a width. Its
# comparison reads the data of a record only once a word can have reached
# the output, so the first LAT_DBP records may hold unknown data.
run_dbp() {
  local cases=${GLS_DBP_CASES:-nominal limits saturation enable reset invalid mean_range}
  local samples case first dir list args=()
  for samples in 128 8; do
    dir=$out/samples$samples
    list=$cases
    [ "$samples" = 128 ] || list=${cases//mean_range/}
    [ -n "${list// /}" ] || continue
    mkdir -p "$dir"
    # shellcheck disable=SC2086
    python3 dv/unit/dbp/dbp_test.py gen "$dir" --samples "$samples" $list >"$dir/gen.log" 2>&1 ||
      fail "backpropagation vectors at $samples samples"
    read -r first _ <<<"$list"
    mapfile -t args <"$dir/$first/dbp_args.txt"
    prepare "$dir/build" tb_dbp bmj_dbp rtl/dbp.f rtl/chk/bmj_dbp_chk.sv dv/unit/dbp/tb_dbp.sv -- \
      -GSAMPLES="$samples" +dir="$dir/$first" "${args[@]}"
    for case in $list; do
      mapfile -t args <"$dir/$case/dbp_args.txt"
      gls_run "$dir/$case/sim.log" "^tb_dbp: [0-9]* words" -f "$dir/build/gates.f" --top tb_dbp \
        -GSAMPLES="$samples" +dir="$dir/$case" "${args[@]}"
      check "dbp $case SAMPLES=$samples compare" python3 dv/unit/dbp/dbp_test.py check "$dir" \
        --samples "$samples" "$case"
    done
  done
}

# carrier PART MODULE PASS_TEXT: a carrier test script, which calls its
# testbench binary once a case
carrier() {
  local part=$1 module=$2 text=$3
  local here=dv/unit/carrier
  local files=(rtl/carrier.f rtl/chk/bmj_foe_chk.sv rtl/chk/bmj_bps_chk.sv
    rtl/chk/bmj_fec_framer_chk.sv "$here/tb_carrier_$part.sv")
  prepare "$out/build" "tb_carrier_$part" "$module" +incdir+"$here" "${files[@]}" -- \
    +gls_probe
  binary "$out/obj_$part/tb_$part" "$out/build" "tb_carrier_$part"
  local start=$(date +%s) result=0
  (cd "$here" && python3 "test_$part.py" "$out") >"$out/unit.log" 2>&1 || result=$?
  if [ $result = 0 ] && grep -q "$text" "$out/unit.log"; then
    local cases
    cases=$(grep -c ': passed' "$out/unit.log" || true)
    echo "PASS $part unit test, $(( $(date +%s) - start )) s: $(grep "$text" "$out/unit.log" | tail -1)" \
      "$([ "$cases" -gt 0 ] && echo "($cases cases)")"
  else
    tail -n 30 "$out/unit.log"
    echo "FAIL $part unit test, exit $result, $(( $(date +%s) - start )) s"
    status=1
  fi
}

run_fec() {
  carrier fec bmj_fec_framer "fec: all cases passed"
  gls_run "$out/reset.log" "reset test PASSED" -f "$out/build/gates.f" \
    dv/unit/carrier/tb_carrier_fec_reset.sv --top tb_carrier_fec_reset
}

run_foe() {
  carrier foe bmj_foe "^foe: \([0-9][0-9]*\) of \1 cases passed$"
}

run_bps() {
  carrier bps bmj_bps "^bps: \([0-9][0-9]*\) of \1 cases passed$"
}

# The estimator testbench and its checker read scheduler, capture and engine
# names inside the unit, which a flat netlist does not keep. The netlist is
# therefore built from bmj_est_observe, which takes those signals to ports,
# and a shell of the RTL name puts them back at the RTL's names
# (dv/unit/est/netlist). The testbench and checker run unchanged. A sweep
# takes some 14 minutes on the netlist, so GLS_EST_MODE=trials runs
# GLS_EST_CASES sweeps on one channel in place of the whole unit sequence
# (eight sweeps, then the scheduler sequence with three more).
run_est() {
  local dir=$out/small build=$out/build
  local params=(NUM_CHANNELS=2 FFT_POINTS=256 DISP_MAX=12000)
  local words=("${params[@]/#/-G}")
  local here=dv/unit/est/netlist
  mkdir -p "$dir" "$build"
  python3 dv/unit/est/est_test.py gen --dir "$dir" --points 256 --disp-max 12000 --seed 11 \
    --with-model --saturation >"$dir/gen.log" 2>&1 || fail "estimator vectors"

  gls_synthesize "$build/netlist" bmj_est_observe "$here/observe.f" bmj_est_observe_gates \
    "${params[@]}"
  local variant="bmj_est_observe_gates,$build/netlist/gates.v"
  for param in "${params[@]}"; do variant+=",$param"; done
  python3 tools/gls_shell.py shell --module bmj_est --rtl rtl/est/bmj_est.sv \
    --inside "$here/bmj_est_names.svh" --variant "$variant" --out "$build/shell_bmj_est.sv" ||
    fail "shell of bmj_est"
  echo "1 $(cat "$build/netlist/cells.txt")" >"$build/instance_cells.txt"
  {
    gls_expand rtl/est.f | grep -v -x -F rtl/est/bmj_est.sv
    printf '%s\n' "${gls_cell_args[@]}" | paste -d' ' - -
    echo "$build/netlist/gates.v"
    echo "$build/shell_bmj_est.sv"
    echo rtl/chk/bmj_est_chk.sv
    echo dv/unit/est/tb_est.sv
  } | awk '!seen[$0]++' >"$build/gates.f"
  echo "netlists: $(cat "$build/netlist/cells.txt") cells in 1 build (bmj_est_observe)"
  echo "checker rtl/chk/bmj_est_chk.sv bound to the shell, on the netlist's ports"
  gls_memory_check "$build"

  local mode=${GLS_EST_MODE:-unit} cases expect
  case $mode in
    unit) cases=${GLS_EST_CASES:-8} expect=$(( ${GLS_EST_CASES:-8} + 3 )) ;;
    trials) cases=${GLS_EST_CASES:-1} expect=${GLS_EST_CASES:-1} ;;
    *) fail "GLS_EST_MODE is unit or trials" ;;
  esac
  echo "estimator run: mode $mode, $cases cases, $expect results"
  gls_run "$dir/sim.log" "^tb_est: PASS" -f "$build/gates.f" --top tb_est "${words[@]}" \
    +dir="$dir" +mode="$mode" +cases="$cases"
  check "est compare" python3 dv/unit/est/est_test.py check --dir "$dir" --expect "$expect" \
    --with-model --coefficients
}

# The testbench reads the read-valid flag of each wrapper's output hold
run_ram() {
  GLS_OBSERVE="bmj_ram_sp bmj_ram_1r1w" prepare "$out/build" tb_ram "bmj_ram_sp bmj_ram_1r1w" \
    dv/unit/ram/tb.f -- +seed=1
  for seed in 1 2; do
    gls_run "$out/seed$seed.log" "^tb_ram: PASS" -f "$out/build/gates.f" --top tb_ram \
      +seed=$seed
  done
}

# The register testbench preloads counters by a force at the RTL's names, so
# its shell is kept in dv/unit/regs/netlist and maps those names onto the
# D pins of the count flops.
regs_preload_map() {
  local dir=$1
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
  local build channels define dir found
  for build in large small; do
    dir=$out/$build
    local params=(NUM_CHANNELS=4 FFT_POINTS=1024 DISP_MAX=50000 LATENCY=137)
    channels=4 define=
    if [ $build = small ]; then
      params=(NUM_CHANNELS=2 FFT_POINTS=256 DISP_MAX=12000 LATENCY=137)
      channels=2 define=+define+BMJ_REGS_SMALL
    fi
    gls_synthesize "$dir" bmj_apb_regs rtl/regs.f bmj_apb_regs_gates "${params[@]}"
    found=$(regs_preload_map "$dir")
    [ "$found" = "  // $(( channels * 10 )) counters, $(( channels * 10 * 32 )) bits" ] ||
      fail "count flops of $build: $found"
    python3 dv/unit/regs/check_header.py --svh "$dir/bmj_cde_regs.svh" >"$dir/header.log" 2>&1 ||
      { cat "$dir/header.log"; fail "register header check failed"; }

    local gates=(rtl/pkg/bmj_pkg.sv "${gls_cell_args[@]}" "$dir/gates.v"
      dv/unit/regs/netlist/bmj_apb_regs.sv rtl/chk/bmj_apb_regs_chk.sv -I"$dir")
    local tb=(-I"$dir" -Idv/unit/regs $define dv/unit/regs/bmj_regs_tb_if.sv
      dv/unit/regs/bmj_regs_tb_pkg.sv dv/unit/regs/bmj_regs_tb.sv --top bmj_regs_tb)
    for seed in ${GLS_SEEDS:-1 2 3}; do
      gls_run "$dir/seed$seed.log" "register block test PASSED" "${gates[@]}" "${tb[@]}" \
        --seed "$seed" +seed="$seed"
    done
    local reset=(dv/unit/regs/bmj_regs_tb_reset.sv --top bmj_regs_tb_reset
      -GNUM_CHANNELS="$channels" "${params[@]/#/-G}" --seed 1)
    gls_run "$dir/reset.log" "reset test PASSED" "${gates[@]}" "${reset[@]}"
  done
}

# The pilot testbench runs the scenarios of the unit set one after another,
# as its own script does, on one netlist of the whole unit, and the cover
# points are summed over them. GLS_PILOT_SCENARIOS runs a subset without the
# cover sum. The scan checker binds inside the unit, which the flat netlist
# does not keep, so it is left out.
run_pilot() {
  local here=dv/unit/pilot
  local checkers=(rtl/chk/bmj_pilot_chk.sv)
  local scenarios scenario first
  scenarios=${GLS_PILOT_SCENARIOS:-$(python3 "$here/pilot_test.py" list --set unit)}
  read -r first _ <<<"$scenarios"
  python3 "$here/pilot_test.py" gen --scenario "$first" --dir "$out" >"$out/$first.gen.log" 2>&1 ||
    fail "pilot vectors of $first"
  prepare "$out/build" tb_pilot bmj_pilot rtl/pilot.f "${checkers[@]}" "$here/tb_pilot.sv" -- \
    +stim="$out/$first.stim" +exp="$out/$first.exp"
  for scenario in $scenarios; do
    python3 "$here/pilot_test.py" gen --scenario "$scenario" --dir "$out" \
      >"$out/$scenario.gen.log" 2>&1 || fail "pilot vectors of $scenario"
    gls_run "$out/$scenario.sim.log" "^tb_pilot: PASS$" -f "$out/build/gates.f" --top tb_pilot \
      +stim="$out/$scenario.stim" +exp="$out/$scenario.exp"
    grep -h "words compared" "$out/$scenario.sim.log" || true
    rm -f "$out/$scenario.stim" "$out/$scenario.exp"
  done
  [ -z "${GLS_PILOT_SCENARIOS:-}" ] || return 0
  check "pilot cover points" python3 "$here/pilot_test.py" cover --set unit --dir "$out"
}

case $name in
  fft | cd | adc | farrow | ted | mimo | fec | foe | bps | regs | est | ram | dbp | pilot) "run_$name" ;;
  *) fail "no testbench $name (fft cd adc farrow ted mimo fec foe bps regs est ram dbp pilot)" ;;
esac

echo "testbench $name on netlists: $([ $status = 0 ] && echo PASS || echo FAIL)"
exit $status

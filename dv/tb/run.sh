#!/usr/bin/env bash
# ============================================================================
# run.sh
# Build and run the top-level testbench tests
# ============================================================================
#
# Usage: dv/tb/run.sh BUILD_DIR [small|large|long|loops|pilot|sweep|large_sweep|all] [TEST_NAME ...]
# Run from the repository root. Each build is compiled once into
# BUILD_DIR/<build>, scenarios are written into BUILD_DIR/scenarios, and every
# test leaves its log and dumps in BUILD_DIR/<build>/<test name>.
#
# With BMJ_TB_SIM set to a command, that command runs each test instead of
# the Verilator binary, as: $BMJ_TB_SIM FFT_POINTS SEED PLUSARGS...
# With BMJ_TB_REUSE set, the Verilator binary already in BUILD_DIR is run as it
# is, and a test fails when there is none.
# With BMJ_TB_COVERAGE set to a folder, the Verilator builds record the cover
# groups and cover properties, and every test writes its coverage data there as
# <build>-<test name>.dat. A test that leaves no data fails.

set -u

build_dir=${1:?usage: dv/tb/run.sh BUILD_DIR [small|large|long|loops|pilot|sweep|large_sweep|all] [TEST ...]}
which_builds=${2:-small}
shift $(( $# >= 2 ? 2 : 1 ))
only=("$@")
root=$(pwd)
jobs=${BMJ_TB_JOBS:-2}

# ----------------------------------------------------------------------------
# Test list: name, build, test, seed, scenario case, extra plusargs
# ----------------------------------------------------------------------------
tests=(
  "latency          small latency        1  -        -"
  "apb_regs         small apb_regs       2  -        -"
  "random_a         small random         3  -        -"
  "random_b         small random         4  -        -"
  "channel_reset_a  small channel_reset  5  -        -"
  "channel_reset_b  small channel_reset  6  -        -"
  "global_reset     small global_reset   7  -        -"
  "random_xinit     small random         8  -        +verilator+rand+reset+2,+verilator+seed+8"
  "unity            small unity          9  -        -"
  "pattern          small scenario       10 pattern  -"
  "idle_reset       small idle_reset     28 -        -"
  "stats            small stats          33 -        -"
  "slip_pattern     small slips          39 slip_pattern -"
  "apply_blocks     small apply_blocks   40 -        -"
  "gaps             small gaps           40 -        -"
  "dbp              small dbp            41 -        -"
  "pilot_regs       small pilot_regs     46 -        -"
  "latency_large    large latency        1  -        +CLOCKS=260"
  "random_large     large random         34 -        +CLOCKS=600"
  "apb_regs_large   large apb_regs       2  -        -"
  "channel_reset_large large channel_reset 5 -       -"
  "global_reset_large large global_reset 7  -        -"
  "random_xinit_large large random       8  -        +verilator+rand+reset+2,+verilator+seed+8"
  "unity_large      large unity          9  -        -"
  "idle_reset_large large idle_reset     28 -        -"
  "stats_large      large stats          33 -        -"
  "random_large_long large random        36 -        +CLOCKS=4000"
  "sweep            sweep sweep          29 sweep_qpsk   -"
  "sweep_all        sweep sweep_all      30 sweep_qpsk   +TIMEOUT_CLOCKS=700000"
  "sweep_large      large_sweep sweep    31 sweep_large  +TIMEOUT_CLOCKS=700000"
  "sweep_all_large  large_sweep sweep_all 32 sweep_large +TIMEOUT_CLOCKS=1600000"
  "mod_change       long  scenario       11 mod_change   -"
  "timing_drift     long  scenario       12 timing_drift -"
  "qam16_cd         long  scenario       13 qam16_cd     -"
  "qam16_xy_phase   long  scenario       41 qam16_xy_phase -"
  "zero_disp        long  scenario       14 zero_disp    -"
  "disp_max_neg     long  scenario       15 disp_max_neg -"
  "disp_max_pos     long  scenario       16 disp_max_pos -"
  "qpsk_fo_0        long  scenario       17 qpsk_fo_0    -"
  "qpsk_fo_p1       long  scenario       18 qpsk_fo_p1   -"
  "qpsk_fo_m1       long  scenario       19 qpsk_fo_m1   -"
  "qpsk_fo_p2       long  scenario       20 qpsk_fo_p2   -"
  "qpsk_fo_m2       long  scenario       21 qpsk_fo_m2   -"
  "qam16_fo_p2      long  scenario       22 qam16_fo_p2  -"
  "timing_drift_neg long  scenario       23 timing_drift_neg -"
  "phase_noise      long  scenario       24 phase_noise  -"
  "phase_step       long  scenario       25 phase_step   -"
  "adc_impair       long  scenario       26 adc_impair   -"
  "dbp_nl           long  scenario       41 dbp_nl       -"
  "dbp_xi_step      long  scenario       42 dbp_xi_step  -"
  "dbp_long         long  scenario       43 dbp_long     -"
  "qam16_cd_large   large scenario       27 qam16_cd_large -"
  "qam16_fo_p2_large large scenario      37 qam16_fo_p2_large -"
  "qam16_fo_m2_large large scenario      38 qam16_fo_m2_large -"
  "dbp_nl_large     large scenario       44 dbp_nl_large -"
  "dbp_long_large   large scenario       45 dbp_long_large -"
  "loops_reset      loops scenario       35 loops_reset  -"
  "ps_pilot_rot     pilot scenario       47 ps_pilot_rot -"
  "pilot_no_pilots  pilot scenario       48 pilot_no_pilots -"
  "pilot_commit     pilot scenario       49 pilot_commit -"
  "pilot_exchanged  pilot scenario       50 pilot_exchanged -"
  "pilot_seq_change pilot scenario       51 pilot_seq_change -"
  "pilot_phase_noise pilot scenario      52 pilot_phase_noise -"
  "pilot_phase_step pilot scenario       53 pilot_phase_step -"
  "pilot_p64        pilot scenario       54 pilot_p64    -"
  "ps_pilot_p16     pilot scenario       55 ps_pilot_p16 -"
  "ps_pilot_fo_p2   pilot scenario       56 ps_pilot_fo_p2 -"
  "ps_pilot_fo_m2   pilot scenario       57 ps_pilot_fo_m2 -"
  "pilot_p64_m0     pilot scenario       58 pilot_p64_m0 -"
  "pilot_word_edges pilot scenario       59 pilot_word_edges -"
  "pilot_reset      pilot pilot_reset    60 pilot_reset  -"
)

selected() {
  [ ${#only[@]} -eq 0 ] && return 0
  for name in "${only[@]}"; do [ "$name" = "$1" ] && return 0; done
  return 1
}

wanted_build() {
  [ "$which_builds" = all ] || [ "$which_builds" = "$1" ]
}

# Scenario runs of several thousand words use the small build
build_of() {
  case "$1" in
    long | sweep | loops | pilot) echo small ;;
    large_sweep) echo large ;;
    *) echo "$1" ;;
  esac
}

# ----------------------------------------------------------------------------
# Builds
# ----------------------------------------------------------------------------
compile() {
  local build=$1 points=$2
  local out="$build_dir/$build"
  local coverage=()
  [ -n "${BMJ_TB_COVERAGE:-}" ] && coverage=(--coverage-user)

  # The large build writes about 130 MB of C++ in over 800 files. Verilator
  # joins them into one file per build job by default, and a joined file of
  # over 20 MB did not compile in 25 minutes, so the files are compiled one by
  # one.
  local groups=()
  [ "$build" = large ] && groups=(--output-groups 0)
  mkdir -p "$out"
  echo "build $build: verilator into $out"

  # Loops kept as loops and modules not inlined keep the C++ small enough to
  # compile in minutes rather than half an hour
  verilator --binary --timing --assert -j "$jobs" "${groups[@]}" -Wno-fatal \
    --x-initial unique --x-assign unique \
    -fno-inline --unroll-count 4 -CFLAGS -O1 "${coverage[@]}" \
    -f rtl/top.f -f rtl/chk.f -f dv/tb.f --top bmj_tb -GFFT_POINTS="$points" \
    -Mdir "$out/obj" -o vsim > "$out/build.log" 2>&1
}

failed=0
passed=0
declare -A built
for entry in "${tests[@]}"; do
  read -r name group test seed scenario extra <<< "$entry"
  selected "$name" && wanted_build "$group" || continue
  build=$(build_of "$group")
  if [ -n "${BMJ_TB_SIM:-}" ]; then
    built[$build]=ok
  elif [ -n "${BMJ_TB_REUSE:-}" ]; then
    built[$build]=failed
    [ -x "$build_dir/$build/obj/vsim" ] && built[$build]=ok
  elif [ -z "${built[$build]:-}" ]; then
    points=256
    [ "$build" = large ] && points=1024
    if compile "$build" "$points"; then
      built[$build]=ok
    else
      built[$build]=failed
      echo "build $build failed, see $build_dir/$build/build.log"
    fi
  fi
  if [ "${built[$build]}" != ok ]; then
    echo "FAIL $name (no build)"
    failed=$((failed + 1))
    continue
  fi

  run_dir="$build_dir/$build/$name"
  mkdir -p "$run_dir"
  args=(+TEST="$test" +SEED="$seed" +ROOT="$root" +OUT="$run_dir")
  if [ "$scenario" != - ]; then
    scenario_dir="$build_dir/scenarios/$scenario"
    if [ ! -f "$scenario_dir/config.txt" ]; then
      python3 dv/model/gen.py --out "$build_dir/scenarios" "dv/tests/cases/$scenario.json" \
        > "$run_dir/gen.log" 2>&1
    fi
    args+=(+SCENARIO="$scenario_dir")
  fi
  if [ "$extra" != - ]; then
    # Several plusargs are joined with commas in the table
    IFS=',' read -r -a more <<< "$extra"
    args+=("${more[@]}")
  fi
  coverage_file=
  if [ -n "${BMJ_TB_COVERAGE:-}" ] && [ -z "${BMJ_TB_SIM:-}" ]; then
    mkdir -p "$BMJ_TB_COVERAGE"
    coverage_file="$BMJ_TB_COVERAGE/$build-$name.dat"
    rm -f "$coverage_file"
    args+=(+verilator+coverage+file+"$coverage_file")
  fi
  start=$(date +%s)
  if [ -n "${BMJ_TB_SIM:-}" ]; then
    points=256
    [ "$build" = large ] && points=1024
    $BMJ_TB_SIM "$points" "$seed" "${args[@]}" > "$run_dir/sim.log" 2>&1
  else
    "$build_dir/$build/obj/vsim" "${args[@]}" > "$run_dir/sim.log" 2>&1
  fi
  status=$?
  seconds=$(( $(date +%s) - start ))
  if [ -n "$coverage_file" ] && [ ! -s "$coverage_file" ]; then
    echo "no coverage data from $name" >> "$run_dir/sim.log"
    status=1
  fi
  if [ $status -eq 0 ] && grep -q "^TEST $test PASSED" "$run_dir/sim.log"; then
    echo "PASS $name (${seconds} s)"
    passed=$((passed + 1))
  else
    echo "FAIL $name (exit $status, ${seconds} s, $run_dir/sim.log)"
    grep -m 5 "ERROR\|%Error\|Assertion" "$run_dir/sim.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

#!/usr/bin/env bash
# ============================================================================
# sim_top.sh
# Top-level testbench in the simulator Poppy
# ============================================================================
# Called by dv/tb/run.sh through BMJ_TB_SIM as: sim_top.sh FFT_POINTS SEED PLUSARGS...
# Compiles and runs in one step, with the bound checkers.
set -u
points=$1
seed=$2
shift 2
# SIM_THREADS caps the simulator's threads, for runs that go side by side
threads=()
[ -n "${SIM_THREADS:-}" ] && threads=(--threads "$SIM_THREADS" --build-threads "$SIM_THREADS")
exec poppy sim "${threads[@]}" -f rtl/top.f -f rtl/chk.f -f dv/tb.f --top bmj_tb \
  -GFFT_POINTS="$points" --seed "$seed" "$@"

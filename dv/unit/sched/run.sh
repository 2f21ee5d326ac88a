#!/usr/bin/env bash
# Scheduler unit bench
set -euo pipefail
cd "$(dirname "$0")/../../.."

out=build/sched
plusargs=("$@")
sources=(rtl/pkg/aq_pkg.sv rtl/sched/aq_sched_pkg.sv rtl/sched/aq_sched_split_cnt.sv
  rtl/sched/aq_sched_pause.sv rtl/sched/aq_sched_refresh.sv rtl/sched/aq_sched_bank.sv
  rtl/sched/aq_sched_hold.sv rtl/sched/aq_sched_window.sv rtl/sched/aq_sched_maint.sv
  rtl/sched/aq_sched_col.sv rtl/sched/aq_sched_row.sv rtl/sched/aq_sched_run.sv
  rtl/sched/aq_sched.sv dv/unit/sched/tb_sched.sv)
seed=${AQ_INIT_SEED:-1}
status=0

for build in ${SCHED_BUILDS:-large small}; do
  define=()
  [ "$build" = small ] && define=(+define+AQ_BUILD_SMALL)
  dir="$out/$build"
  mkdir -p "$dir"
  echo "run: building the scheduler bench, $build build"
  if ! verilator --binary --timing --assert -O2 -j 2 -Wno-fatal -Wno-UNUSEDPARAM \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    --x-initial unique "${define[@]}" --top-module tb_sched -Mdir "$dir/obj" -o tb_sched "${sources[@]}" \
    >"$dir/build.log" 2>&1; then
    tail -30 "$dir/build.log"
    echo "run: scheduler bench did not build ($build)"
    exit 1
  fi
  echo "run: running the scheduler bench, $build build, initial state seed $seed"
  if ! "$dir/obj/tb_sched" +verilator+rand+reset+2 +verilator+seed+"$seed" "${plusargs[@]}" | tee "$dir/run.log"; then
    status=1
  fi
  grep -q " 0 failed" "$dir/run.log" || status=1
done

if [ "$status" -eq 0 ]; then
  echo "run: scheduler bench passed"
else
  echo "run: scheduler bench FAILED"
fi
exit "$status"

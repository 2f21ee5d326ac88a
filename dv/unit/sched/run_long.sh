#!/usr/bin/env bash
# Full-length pause, outside CI
set -euo pipefail
cd "$(dirname "$0")/../../.."

out=build/sched/long
mkdir -p "$out"
rtl=(rtl/pkg/aq_pkg.sv rtl/sched/aq_sched_pkg.sv rtl/sched/aq_sched_split_cnt.sv
  rtl/sched/aq_sched_pause.sv)
flags=(--cc --exe --build --assert -O3 -j 4 -Wno-fatal -Wno-UNUSEDPARAM -CFLAGS -O2)
status=0

# Build both drivers
echo "run: building the long pause drivers"
verilator "${flags[@]}" --top-module aq_sched -Mdir "$out/sched" -o sched_long "${rtl[@]}" \
  rtl/sched/aq_sched_refresh.sv rtl/sched/aq_sched_bank.sv rtl/sched/aq_sched_hold.sv \
  rtl/sched/aq_sched_window.sv rtl/sched/aq_sched_maint.sv rtl/sched/aq_sched_col.sv \
  rtl/sched/aq_sched_row.sv rtl/sched/aq_sched_run.sv rtl/sched/aq_sched.sv "$PWD/dv/unit/sched/long_main.cpp" >"$out/build_sched.log" 2>&1 || {
  tail -20 "$out/build_sched.log"
  exit 1
}
verilator "${flags[@]}" --top-module aq_sched_pause -Mdir "$out/pause" -o pause_long "${rtl[@]}" \
  "$PWD/dv/unit/sched/long_pause_main.cpp" >"$out/build_pause.log" 2>&1 || {
  tail -20 "$out/build_pause.log"
  exit 1
}

# A 2^24-cycle pause through the whole scheduler, then 2^32 cycles on the pause counter
echo "run: pause of 2^24 cycles through the scheduler"
"$out/sched/sched_long" +log2=24 | tee "$out/sched.log"
grep -q "^1 passed, 0 failed" "$out/sched.log" || status=1
echo "run: pause of 2^32 cycles on the pause counter"
"$out/pause/pause_long" | tee "$out/pause.log"
grep -q "^1 passed, 0 failed" "$out/pause.log" || status=1

if [ "$status" -eq 0 ]; then
  echo "run: long pause runs passed"
else
  echo "run: long pause runs FAILED"
fi
exit "$status"

#!/usr/bin/env bash
# Build and run the dispatcher bench in both builds
set -uo pipefail
cd "$(dirname "$0")/../../.."

sources=(
  rtl/pkg/aq_pkg.sv
  rtl/disp/aq_disp_reduce.sv
  rtl/disp/aq_disp.sv
  dv/unit/disp/tb_disp.sv
)

seed=${AQ_INIT_SEED:-1}
status=0
for build in ${BUILDS:-large small}; do
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  dir="build/disp/$build"
  mkdir -p "$dir"
  echo "disp: building the $build build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
      -CFLAGS -O1 --x-initial unique --top-module tb_disp $define -Mdir "$dir/obj" -o tb_disp \
      "${sources[@]}" >"$dir/build.log" 2>&1; then
    echo "disp: $build build FAILED to compile (log in $dir/build.log)"
    tail -20 "$dir/build.log"
    status=1
    continue
  fi
  echo "disp: running the $build build, initial state seed $seed"
  if ! "$dir/obj/tb_disp" +seed=1 +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$dir/run.log"; then
    status=1
  fi
  if ! grep -qE '^[0-9]+ passed, 0 failed' "$dir/run.log"; then
    status=1
  fi
done

p=$(grep -hE '^[0-9]+ passed, [0-9]+ failed' build/disp/*/run.log 2>/dev/null | awk '{s+=$1} END {print s+0}')
f=$(grep -hE '^[0-9]+ passed, [0-9]+ failed' build/disp/*/run.log 2>/dev/null | awk '{s+=$3} END {print s+0}')
[ "$status" -ne 0 ] && [ "$f" -eq 0 ] && f=1
echo "$p passed, $f failed"
exit "$status"

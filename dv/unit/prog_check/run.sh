#!/usr/bin/env bash
# Build and run the program store and checker bench in both builds
set -uo pipefail
cd "$(dirname "$0")/../../.."

sources=(
  rtl/pkg/aq_pkg.sv
  rtl/agen/aq_agen_pkg.sv
  rtl/models/fakeram_256x128.sv
  rtl/models/fakeram7_256x32.sv
  rtl/models/fakeram7_2048x39.sv
  rtl/common/aq_ram_tile_1rw.sv
  rtl/common/aq_ram_1rw.sv
  rtl/prog/aq_prog_mul.sv
  rtl/prog/aq_prog_geom.sv
  rtl/prog/aq_prog_sweep.sv
  rtl/prog/aq_prog_ops.sv
  rtl/prog/aq_prog_branch.sv
  rtl/prog/aq_prog_bound.sv
  rtl/prog/aq_prog_check.sv
  rtl/prog/aq_prog_store.sv
  dv/unit/prog_check/tb_prog_check.sv
)

seed=${AQ_INIT_SEED:-1}
status=0
for build in ${BUILDS:-large small}; do
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  dir="build/prog_check/$build"
  mkdir -p "$dir"
  echo "prog_check: building the $build build"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
      -CFLAGS -O1 \
      --x-initial unique --top-module tb_prog_check $define -Mdir "$dir/obj" -o tb_prog_check \
      "${sources[@]}" >"$dir/build.log" 2>&1; then
    echo "prog_check: $build build FAILED to compile (log in $dir/build.log)"
    tail -20 "$dir/build.log"
    status=1
    continue
  fi
  echo "prog_check: running the $build build, initial state seed $seed"
  if ! "$dir/obj/tb_prog_check" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed=1 | tee "$dir/run.log"; then
    status=1
  fi
  if ! grep -qE '^[0-9]+ passed, 0 failed' "$dir/run.log"; then
    status=1
  fi
done

p=$(grep -hE '^[0-9]+ passed, [0-9]+ failed' build/prog_check/*/run.log 2>/dev/null | awk '{s+=$1} END {print s+0}')
f=$(grep -hE '^[0-9]+ passed, [0-9]+ failed' build/prog_check/*/run.log 2>/dev/null | awk '{s+=$3} END {print s+0}')
[ "$status" -ne 0 ] && [ "$f" -eq 0 ] && f=1
echo "$p passed, $f failed"
exit "$status"

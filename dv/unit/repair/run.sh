#!/usr/bin/env bash
# Repair and fuse interface bench
set -euo pipefail
cd "$(dirname "$0")/../../.."

out=build/repair
sources=(rtl/pkg/aq_pkg.sv rtl/common/aq_ram_1rw.sv rtl/common/aq_ram_tile_1rw.sv
  rtl/models/fakeram_256x128.sv rtl/repair/aq_repair_merge.sv rtl/repair/aq_repair_chain.sv
  rtl/repair/aq_repair_fuse.sv rtl/repair/aq_repair_window.sv rtl/repair/aq_repair.sv dv/unit/repair/tb_repair.sv)
seed=${AQ_INIT_SEED:-1}
status=0

for build in ${REPAIR_BUILDS:-large small}; do
  define=()
  [ "$build" = small ] && define=(+define+AQ_BUILD_SMALL)
  dir="$out/$build"
  mkdir -p "$dir"
  echo "run: building the repair bench, $build build"
  if ! verilator --binary --timing --assert -O1 -Wno-fatal -Wno-UNUSEDPARAM "${define[@]}" \
    --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --top-module tb_repair -Mdir "$dir/obj" -o tb_repair "${sources[@]}" \
    >"$dir/build.log" 2>&1; then
    tail -30 "$dir/build.log"
    echo "run: repair bench did not build ($build)"
    exit 1
  fi
  echo "run: running the repair bench, $build build, initial state seed $seed"
  if ! "$dir/obj/tb_repair" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$dir/run.log"; then
    status=1
  fi
  grep -q " 0 failed" "$dir/run.log" || status=1
done

if [ "$status" -eq 0 ]; then
  echo "run: repair bench passed"
else
  echo "run: repair bench FAILED"
fi
exit "$status"

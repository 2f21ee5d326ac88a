#!/usr/bin/env bash
# Test access unit bench
set -euo pipefail
cd "$(dirname "$0")/../../.."

out=build/access
sources=(rtl/pkg/aq_pkg.sv rtl/common/aq_sync.sv rtl/common/aq_reset_sync.sv
  rtl/common/aq_ram_1rw.sv rtl/common/aq_ram_tile_1rw.sv rtl/models/fakeram_256x128.sv
  rtl/prog/aq_prog_store.sv rtl/access/aq_tap.sv rtl/access/aq_tap_cdc.sv rtl/access/aq_apb.sv
  rtl/access/aq_regs_cfg.sv rtl/access/aq_regs_access.sv rtl/access/aq_regs.sv rtl/access/aq_access.sv
  dv/unit/access/tb_access.sv)
seed=${AQ_INIT_SEED:-1}
status=0

for build in ${ACCESS_BUILDS:-large small}; do
  define=()
  [ "$build" = small ] && define=(+define+AQ_BUILD_SMALL)
  dir="$out/$build"
  mkdir -p "$dir"
  echo "run: building the access bench, $build build"
  if ! verilator --binary --timing --assert -O1 -Wno-fatal -Wno-UNUSEDPARAM -Wno-SYNCASYNCNET \
    --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    "${define[@]}" --top-module tb_access -Mdir "$dir/obj" -o tb_access "${sources[@]}" \
    >"$dir/build.log" 2>&1; then
    tail -30 "$dir/build.log"
    echo "run: access bench did not build ($build)"
    exit 1
  fi
  echo "run: running the access bench, $build build, initial state seed $seed"
  if ! "$dir/obj/tb_access" +verilator+rand+reset+2 +verilator+seed+"$seed" | tee "$dir/run.log"; then
    status=1
  fi
  grep -q " 0 failed" "$dir/run.log" || status=1
done

if [ "$status" -eq 0 ]; then
  echo "run: access bench passed"
else
  echo "run: access bench FAILED"
fi
exit "$status"

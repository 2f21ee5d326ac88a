#!/usr/bin/env bash
# Build and run the address generator bench in both builds
set -euo pipefail
cd "$(dirname "$0")/../../.."
seed=${AQ_INIT_SEED:-1}
status=0
for build in ${BUILDS:-large small}; do
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  out="build/agen/$build"
  mkdir -p "$out"
  echo "agen: building the $build build"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $define \
    --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --top-module tb_agen --Mdir "$out" -o tb_agen \
    rtl/pkg/aq_pkg.sv rtl/agen/aq_agen_pkg.sv rtl/agen/aq_agen_walk.sv rtl/agen/aq_agen.sv \
    dv/unit/agen/tb_agen.sv >"$out/build.log" 2>&1 || {
    echo "agen: build FAILED, see $out/build.log"
    tail -20 "$out/build.log"
    exit 1
  }
  echo "agen: running the $build build, initial state seed $seed"
  if ! "$out/tb_agen" +verilator+rand+reset+2 +verilator+seed+"$seed"; then
    echo "agen: $build build FAILED"
    status=1
  fi
done
exit "$status"

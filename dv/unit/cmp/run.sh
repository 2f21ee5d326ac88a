#!/bin/bash
# Build and run the comparator unit bench in both builds
set -uo pipefail
cd "$(dirname "$0")/../../.."
VERILATOR=${VERILATOR:-/usr/local/bin/verilator}
RTL="rtl/pkg/aq_pkg.sv rtl/models/fakeregfile_128x64.sv rtl/models/fakeregfile_64x64.sv
     rtl/common/aq_ram_1r1w.sv rtl/cmp/aq_cmp_pkg.sv rtl/cmp/aq_cmp_fifo.sv rtl/cmp/aq_cmp_diff.sv
     rtl/cmp/aq_cmp_head.sv rtl/cmp/aq_cmp_credit.sv rtl/cmp/aq_cmp.sv"
seed=${AQ_INIT_SEED:-1}
status=0
for build in ${BUILDS:-large small}; do
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  out="build/cmp/$build"
  mkdir -p "$out"
  echo "cmp: building the $build build"
  if ! $VERILATOR --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $define \
      --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module tb_cmp -Mdir "$out" -o tb_cmp $RTL dv/unit/aq_unit_pkg.sv \
      dv/unit/cmp/tb_cmp.sv \
      > "$out/build.log" 2>&1; then
    echo "cmp: $build build failed, see $out/build.log"
    tail -20 "$out/build.log"
    status=1
    continue
  fi
  echo "cmp: running the $build build, initial state seed $seed"
  if ! timeout 600 "$out/tb_cmp" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" | tee "$out/run.log"; then
    status=1
  fi
  if ! grep -q "^[0-9]* passed, 0 failed" "$out/run.log"; then
    status=1
  fi
done
if [ $status -eq 0 ]; then echo "cmp: PASS"; else echo "cmp: FAIL"; fi
exit $status

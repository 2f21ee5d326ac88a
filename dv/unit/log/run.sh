#!/bin/bash
# Build and run the fail logger unit bench in both builds
set -uo pipefail
cd "$(dirname "$0")/../../.."
VERILATOR=${VERILATOR:-/usr/local/bin/verilator}
RTL="rtl/pkg/aq_pkg.sv rtl/models/fakeregfile_128x64.sv rtl/models/fakeregfile_64x64.sv
     rtl/common/aq_ram_1r1w.sv rtl/cmp/aq_cmp_fifo.sv
     rtl/log/aq_log_counter.sv rtl/log/aq_log_hist.sv rtl/log/aq_log_fifo.sv rtl/log/aq_log.sv"
seed=${AQ_INIT_SEED:-1}
status=0
for build in ${BUILDS:-large small}; do
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  out="build/log/$build"
  mkdir -p "$out"
  echo "log: building the $build build"
  if ! $VERILATOR --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $define \
      --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module tb_log -Mdir "$out" -o tb_log $RTL dv/unit/log/tb_log.sv \
      > "$out/build.log" 2>&1; then
    echo "log: $build build failed, see $out/build.log"
    tail -20 "$out/build.log"
    status=1
    continue
  fi
  echo "log: running the $build build, initial state seed $seed"
  if ! timeout 600 "$out/tb_log" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" | tee "$out/run.log"; then
    status=1
  fi
  if ! grep -q "^[0-9]* passed, 0 failed" "$out/run.log"; then
    status=1
  fi
done
if [ $status -eq 0 ]; then echo "log: PASS"; else echo "log: FAIL"; fi
exit $status

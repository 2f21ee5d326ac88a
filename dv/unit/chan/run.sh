#!/bin/bash
# Build and run the channel engine bench in both builds
set -uo pipefail
cd "$(dirname "$0")/../../.."
VERILATOR=${VERILATOR:-/usr/local/bin/verilator}
seed=${AQ_INIT_SEED:-1}
status=0
for build in ${BUILDS:-large small}; do
  out="build/chan/$build"
  mkdir -p "$out"
  echo "chan: building the $build build"
  if ! $VERILATOR --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      --top-module tb_chan -Mdir "$out" -o tb_chan -f "rtl/aq_$build.f" -f rtl/aq_models.f \
      dv/tb/aq_ecc_code_pkg.sv dv/unit/aq_unit_pkg.sv dv/unit/chan/tb_chan.sv > "$out/build.log" 2>&1; then
    echo "chan: $build build failed, see $out/build.log"
    tail -20 "$out/build.log"
    status=1
    continue
  fi
  echo "chan: running the $build build, initial state seed $seed"
  if ! timeout 600 "$out/tb_chan" +verilator+rand+reset+2 +verilator+seed+"$seed" "$@" | tee "$out/run.log"; then
    status=1
  fi
  if ! grep -q "^[0-9]* passed, 0 failed" "$out/run.log"; then
    status=1
  fi
done
if [ $status -eq 0 ]; then echo "chan: PASS"; else echo "chan: FAIL"; fi
exit $status

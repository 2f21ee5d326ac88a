#!/usr/bin/env bash
# Build and run the data generator bench in both builds
set -euo pipefail
cd "$(dirname "$0")/../../.."
seed=${AQ_INIT_SEED:-1}
status=0
mkdir -p build/dgen
echo "dgen: checking the generated two-group table is current"
python3 scripts/gen_two_group.py build/dgen/aq_two_group_table.sv >/dev/null
if ! cmp -s build/dgen/aq_two_group_table.sv rtl/dgen/aq_two_group_table.sv; then
  echo "dgen: rtl/dgen/aq_two_group_table.sv differs from its generator output"
  exit 1
fi
for build in ${BUILDS:-large small}; do
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  out="build/dgen/$build"
  mkdir -p "$out"
  echo "dgen: checking the generated table is current"
  python3 rtl/dgen/gen_euler_rom.py "$out/aq_euler5_table.sv" >/dev/null
  if ! cmp -s "$out/aq_euler5_table.sv" rtl/dgen/aq_euler5_table.sv; then
    echo "dgen: rtl/dgen/aq_euler5_table.sv differs from its generator output"
    exit 1
  fi
  echo "dgen: building the $build build"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style $define \
    --x-initial unique --build-jobs 2 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --top-module tb_dgen --Mdir "$out" -o tb_dgen \
    rtl/pkg/aq_pkg.sv rtl/dgen/aq_dgen.sv rtl/dgen/aq_euler5_table.sv rtl/dgen/aq_euler_rom.sv \
    rtl/dgen/aq_two_group_table.sv dv/unit/dgen/tb_dgen.sv >"$out/build.log" 2>&1 || {
    echo "dgen: build FAILED, see $out/build.log"
    tail -20 "$out/build.log"
    exit 1
  }
  echo "dgen: running the $build build, initial state seed $seed"
  if ! "$out/tb_dgen" +verilator+rand+reset+2 +verilator+seed+"$seed"; then
    echo "dgen: $build build FAILED"
    status=1
  fi
done
exit "$status"

#!/bin/bash
# Build and run the testbench model self-test in both builds
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
status=0
init_seed=${AQ_INIT_SEED:-1}
for build in ${BUILDS:-large small}; do
  out=build/tb_selftest_$build
  define=""
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  mkdir -p "$out"
  echo "selftest: building the $build build"
  if ! verilator --binary --build-jobs 4 --timing --assert --x-initial unique -MAKEFLAGS "OPT_FAST=-O1" -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME \
      -Wno-TIMESCALEMOD -Wno-IMPLICITSTATIC -Wno-UNUSED -Wno-UNDRIVEN \
      $define --top-module aq_selftest_tb -Mdir "$out" -o aq_selftest \
      -Idv/tb rtl/pkg/aq_pkg.sv dv/tb/aq_fault_pkg.sv dv/tb/aq_ref_pkg.sv dv/tb/aq_prog_lib_pkg.sv \
      dv/tb/aq_array_model.sv dv/tb/aq_scoreboard.sv dv/tb/aq_apb_if.sv dv/tb/aq_jtag_if.sv \
      dv/tb/aq_apb_bfm_pkg.sv dv/tb/aq_jtag_bfm_pkg.sv \
      dv/tb/aq_rbb.c dv/tb/selftest/aq_st_apb_slave.sv dv/tb/selftest/aq_st_tap.sv \
      dv/tb/selftest/aq_selftest_tb.sv > "$out/build.log" 2>&1; then
    tail -30 "$out/build.log"
    echo "selftest: $build build failed"
    status=1
    continue
  fi
  echo "selftest: running the $build build, initial state from seed $init_seed"
  if ! timeout 300 "$out/aq_selftest" +seed=1 +verilator+rand+reset+2 "+verilator+seed+$init_seed" |
    tee "$out/run.log"; then
    status=1
  fi
  grep -q " 0 failed" "$out/run.log" || status=1
done
exit $status

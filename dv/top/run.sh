#!/bin/bash
# Top-level tests of both builds
set -u
cd "$(dirname "$0")/../.."

# The large build simulates about ten times slower, so it runs the tests that depend on the
# channel count and the small build runs the whole list. Each list file holds "build test" lines.
list_tests() {
  cat dv/top/lists/*.lst | awk -v b="$1" '$1 == b { print $2 }'
}
mapfile -t tests_large < <(list_tests large)
mapfile -t tests_small < <(list_tests small)
builds=${BUILDS:-"large small"}
passed=0
failed=0
failures=()

# Build the testbench against one file list
build() {
  local build=$1
  local list=rtl/aq_$build.f
  local out=build/top_$build
  if [ ! -f "$list" ]; then
    echo "top: $list is missing, so the $build build cannot be tested"
    return 1
  fi
  if ! grep -q "aq_top" "$list" && [ ! -f rtl/top/aq_top.sv ]; then
    echo "top: aq_top is missing from $list"
    return 1
  fi
  local models=""
  [ -f rtl/aq_models.f ] && models="-f rtl/aq_models.f"
  mkdir -p "$out"
  echo "top: building the $build build into $out"
  if ! verilator --binary --timing --assert --build-jobs "${BUILD_JOBS:-$(nproc)}" \
      -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
      -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -Wno-TIMESCALEMOD -Wno-IMPLICITSTATIC \
      -Wno-UNUSED -Wno-UNDRIVEN -Wno-PINCONNECTEMPTY \
      -f "$list" $models -Idv/tests -Idv/tb --top-module aq_tb -Mdir "$out" -o aq_tb \
      dv/tb/aq_fault_pkg.sv dv/tb/aq_ref_pkg.sv dv/tb/aq_prog_lib_pkg.sv \
      dv/tb/aq_array_model.sv dv/tb/aq_scoreboard.sv dv/tb/aq_apb_bfm.sv dv/tb/aq_jtag_bfm.sv \
      dv/tb/aq_chain_model.sv dv/tb/aq_fuse_model.sv dv/tb/aq_rbb.c dv/tb/aq_tb.sv \
      > "$out/build.log" 2>&1; then
    grep -E "%Error" "$out/build.log" | head -20
    echo "top: $build build failed, see $out/build.log"
    return 1
  fi
}

# Run one test, OpenOCD beside the simulation for the remote_bitbang test
run_one() {
  local build=$1
  local test=$2
  local out=build/top_$build
  local log=$out/$test.log
  local status=0
  if [ "$test" = openocd ]; then
    if ! command -v openocd > /dev/null; then
      echo "top: openocd is not on PATH"
      return 1
    fi
    timeout 300 "$out/aq_tb" +TEST=openocd +seed=1 > "$log" 2>&1 &
    local sim=$!
    for _ in $(seq 1 100); do
      grep -q "remote_bitbang listening" "$log" && break
      sleep 0.2
    done
    timeout 240 openocd -f dv/tests/cases/aq_openocd.tcl > "$out/openocd_client.log" 2>&1 || status=1
    wait $sim || status=1
    grep -q "OPENOCD PASS" "$out/openocd_client.log" || status=1
    cat "$out/openocd_client.log" >> "$log"
  else
    timeout 600 "$out/aq_tb" +TEST="$test" +seed=1 > "$log" 2>&1 || status=1
  fi
  grep -q "^1 passed, 0 failed" "$log" || status=1
  return $status
}

for build in $builds; do
  if ! build "$build"; then
    failed=$((failed + 1))
    failures+=("$build:build")
    continue
  fi
  if [ "$build" = large ]; then list=("${tests_large[@]}"); else list=("${tests_small[@]}"); fi
  for test in "${list[@]}"; do
    start=$(date +%s)
    if run_one "$build" "$test"; then
      passed=$((passed + 1))
      echo "top: $build $test passed ($(( $(date +%s) - start )) s)"
    else
      failed=$((failed + 1))
      failures+=("$build:$test")
      echo "top: $build $test FAILED ($(( $(date +%s) - start )) s), log build/top_$build/$test.log"
      grep -E "^ERROR|%Error|%Fatal" "build/top_$build/$test.log" | head -5
    fi
  done
done

[ ${#failures[@]} -gt 0 ] && echo "top: failing: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

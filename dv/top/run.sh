#!/bin/bash
# Top-level tests of both builds
set -u
cd "$(dirname "$0")/../.."

# The large build simulates about ten times slower, so it runs the tests that depend on the
# channel count and the small build runs the whole list. Each list file holds "build test" lines.
list_tests() {
  cat dv/top/lists/*.lst | awk -v b="$1" '$1 == b { print $2 }'
}

builds=${BUILDS:-"large small"}
cores=$(nproc)
jobs=${TOP_JOBS:-$cores}
opt=${TOP_OPT:--O1}
# Seed of the random initial state
# It must not be 0, because Verilator then draws a new seed on every run.
init_seed=${AQ_INIT_SEED:-1}
# C++ files compiled at a time in each build
build_jobs=${BUILD_JOBS:-4}

# Give the first build the cores first
# Its compile and its tests are the longest path of the run, so the other builds compile and
# run at a lower priority and take the cores it leaves.
read -r first_build _ <<<"$builds"
priority() {
  if [ "$1" = "$first_build" ]; then
    echo 0
  else
    echo 5
  fi
}

# The longest tests of the last release run, started first within their build
longest="algo_delta repair_retest storm algo_nltf algo_resistive_open march_all engine_reset"

# Build the testbench against one file list
build() {
  local build=$1
  local list=rtl/aq_$build.f
  local out=build/top_$build
  local start=$SECONDS
  if [ ! -f "$list" ]; then
    echo "top: $list is missing, so the $build build cannot be tested"
    return 1
  fi
  local models=""
  [ -f rtl/aq_models.f ] && models="-f rtl/aq_models.f"
  mkdir -p "$out"
  echo "top: building the $build build into $out ($build_jobs jobs, C++ $opt, random initial state)"
  # Compile file by file, so that dv/top/opt.mk leaves the test sequences unoptimized
  # shellcheck disable=SC2086
  if ! nice -n "$(priority "$build")" verilator --binary --timing --assert \
    --build-jobs "$build_jobs" --output-groups 0 --x-initial unique \
    -MAKEFLAGS "-f $PWD/dv/top/opt.mk AQ_OPT=$opt" \
    -Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -Wno-TIMESCALEMOD -Wno-IMPLICITSTATIC \
    -Wno-UNUSED -Wno-UNDRIVEN -Wno-PINCONNECTEMPTY \
    -f "$list" $models -Idv/tests -Idv/tb --top-module aq_tb -Mdir "$out" -o aq_tb \
    dv/tb/aq_fault_pkg.sv dv/tb/aq_ref_pkg.sv dv/tb/aq_prog_lib_pkg.sv \
    dv/tb/aq_array_model.sv dv/tb/aq_scoreboard.sv dv/tb/aq_apb_if.sv dv/tb/aq_jtag_if.sv \
    dv/tb/aq_apb_bfm_pkg.sv dv/tb/aq_jtag_bfm_pkg.sv \
    dv/tb/aq_chain_model.sv dv/tb/aq_fuse_model.sv dv/tb/aq_rbb.c dv/tb/aq_tb.sv \
    >"$out/build.log" 2>&1; then
    grep -E "%Error|error:|Error [0-9]" "$out/build.log" | head -20
    echo "top: $build build FAILED after $((SECONDS - start)) s, see $out/build.log"
    return 1
  fi
  # Split the time between Verilator and the C++ compiler
  local split
  split=$(grep -oE "Walltime [0-9.]+ s \(elab=[0-9.]+, cvt=[0-9.]+, bld=[0-9.]+\)" "$out/build.log" |
    tail -1 | awk -F'[=,)]' '{printf "verilated in %.0f s, C++ in %.0f s", $2 + $4, $6}')
  echo "top: $build build compiled in $((SECONDS - start)) s (${split:-no Verilator report})"
}

# Run one test, OpenOCD beside the simulation for the remote_bitbang test
run_one() {
  local build=$1
  local test=$2
  local out=build/top_$build
  local log=$out/$test.log
  local status=0
  local start=$SECONDS
  local init=(+verilator+rand+reset+2 "+verilator+seed+$init_seed")
  echo "top: $build $test started, initial state from seed $init_seed"
  if [ "$test" = openocd ]; then
    if ! command -v openocd >/dev/null; then
      echo "top: openocd is not on PATH"
      echo fail >"$out/$test.status"
      return 1
    fi
    nice -n "$(priority "$build")" timeout 300 "$out/aq_tb" +TEST=openocd +seed=1 "${init[@]}" >"$log" 2>&1 &
    local sim=$!
    for _ in $(seq 1 100); do
      grep -q "remote_bitbang listening" "$log" && break
      sleep 0.2
    done
    timeout 240 openocd -f dv/tests/cases/aq_openocd.tcl >"$out/openocd_client.log" 2>&1 || status=1
    wait $sim || status=1
    grep -q "OPENOCD PASS" "$out/openocd_client.log" || status=1
    cat "$out/openocd_client.log" >>"$log"
  else
    nice -n "$(priority "$build")" timeout "${TOP_TIMEOUT:-900}" "$out/aq_tb" +TEST="$test" +seed=1 \
      "${init[@]}" >"$log" 2>&1 || status=1
  fi
  grep -q "^1 passed, 0 failed" "$log" || status=1
  if [ "$status" -eq 0 ]; then
    echo pass >"$out/$test.status"
    echo "top: $build $test passed ($((SECONDS - start)) s)"
  else
    echo fail >"$out/$test.status"
    echo "top: $build $test FAILED ($((SECONDS - start)) s), log $log"
    grep -E "^ERROR|%Error|%Fatal" "$log" | head -5
  fi
  return "$status"
}

# Order the tests of one build, the longest known first, then the rest in list order
ordered_tests() {
  local build=$1
  local tests=()
  local test
  if [ -n "${TOP_TESTS:-}" ]; then
    read -r -a tests <<<"$TOP_TESTS"
  else
    mapfile -t tests < <(list_tests "$build")
  fi
  for test in $longest; do
    [[ " ${tests[*]} " == *" $test "* ]] && echo "$test"
  done
  for test in "${tests[@]}"; do
    [[ " $longest " == *" $test "* ]] || echo "$test"
  done
}

# Compile the builds side by side and run each build's tests as soon as it is built
# The biggest C++ compile of the large build took 2.8 GB and most take under 0.5 GB, so both builds
# fit in 24 GiB at four jobs each.
# Tests take the cores that the compilers leave, the large build's tests first whenever they are
# ready, because they run longest.
built=()
failures=()
pairs=()
declare -A build_of_pid ready
compiling=0
running=0
for build in $builds; do
  build "$build" &
  build_of_pid[$!]=$build
  compiling=$((compiling + 1))
done
while true; do
  # Start tests on the free cores
  for build in $builds; do
    read -r -a queue <<<"${ready[$build]:-}"
    while [ "${#queue[@]}" -gt 0 ] && [ $((running + compiling * build_jobs)) -lt "$jobs" ]; do
      run_one "$build" "${queue[0]}" &
      running=$((running + 1))
      queue=("${queue[@]:1}")
    done
    ready[$build]="${queue[*]}"
  done
  [ "$compiling" -eq 0 ] && [ "$running" -eq 0 ] && break

  # Wait for a build or a test to end
  finished=""
  wait -n -p finished
  status=$?
  if [ -n "$finished" ] && [ -n "${build_of_pid[$finished]:-}" ]; then
    build=${build_of_pid[$finished]}
    compiling=$((compiling - 1))
    if [ "$status" -eq 0 ]; then
      built+=("$build")
      rm -f "build/top_$build"/*.status
      mapfile -t tests < <(ordered_tests "$build")
      for test in "${tests[@]}"; do
        pairs+=("$build" "$test")
      done
      ready[$build]="${tests[*]}"
      echo "top: queued ${#tests[@]} tests of the $build build, $jobs at a time"
    else
      failures+=("$build:build")
    fi
  elif [ -n "$finished" ]; then
    running=$((running - 1))
  fi
done

# Tally in list order
# A failing test listed in dv/top/known_failures.txt ("build test<TAB>reason") is reported and
# kept apart, because it stands in the README's known-issues list.
known_file=dv/top/known_failures.txt
is_known() {
  [ -f "$known_file" ] && grep -v '^#' "$known_file" | cut -f1 | grep -qx "$1 $2"
}
passed=0
known=()
declare -A build_passed build_total
for ((i = 0; i < ${#pairs[@]}; i += 2)); do
  build=${pairs[i]}
  test=${pairs[i + 1]}
  build_total[$build]=$((${build_total[$build]:-0} + 1))
  if [ "$(cat "build/top_$build/$test.status" 2>/dev/null)" = pass ]; then
    passed=$((passed + 1))
    build_passed[$build]=$((${build_passed[$build]:-0} + 1))
    is_known "$build" "$test" && echo "top: $build $test passed although it is listed as a known failure"
  elif is_known "$build" "$test"; then
    known+=("$build:$test")
  else
    failures+=("$build:$test")
  fi
done
[ ${#known[@]} -gt 0 ] && echo "top: failing, listed known issues: ${known[*]}"
failed=${#failures[@]}
for build in "${built[@]}"; do
  echo "top: $build build, ${build_passed[$build]:-0} of ${build_total[$build]:-0} tests passed"
done

[ "$failed" -gt 0 ] && echo "top: failing: ${failures[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

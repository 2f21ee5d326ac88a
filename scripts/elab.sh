#!/usr/bin/env bash
# Elaborate both builds in Yosys and check the netlist structure
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab

# Elaborate one build
elaborate() {
  local build=$1
  local log="build/elab/${build}.log"
  echo "elab: yosys read_slang, $build build (log in $log)"
  # Macro models are read for their ports only and then blackboxed.
  if ! TMPDIR=/tmp yosys -q -l "$log" -p "
      read_slang --top aq_top --keep-hierarchy -DSYNTHESIS -f rtl/aq_${build}.f -f rtl/aq_models.f;
      blackbox fakeram* fakeregfile*;
      hierarchy -check -top aq_top;
      proc;
      opt_clean;
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
      flatten;
      opt_clean;
      check -assert;
      stat -top aq_top
    " >/dev/null; then
    echo "elab: FAILED on the $build build, see $log"
    return 1
  fi
  echo "elab: $build build has no latch, loop, undriven or multiply driven net"
}

# Run both builds at once
status=0
elaborate large &
large_pid=$!
elaborate small &
small_pid=$!
wait "$large_pid" || status=1
wait "$small_pid" || status=1
exit "$status"

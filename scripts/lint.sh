#!/usr/bin/env bash
# Lint both builds
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/lint

# Lint one build with both tools
lint_build() {
  local build=$1
  local status=0
  echo "lint: verilator -Wall, $build build"
  if ! verilator --lint-only -Wall --top-module aq_top rtl/lint.vlt \
    -f "rtl/aq_${build}.f" -f rtl/aq_models.f; then
    echo "lint: verilator FAILED on the $build build"
    status=1
  fi
  echo "lint: slang, $build build"
  if ! slang --quiet --top aq_top -f "rtl/aq_${build}.f" -f rtl/aq_models.f; then
    echo "lint: slang FAILED on the $build build"
    status=1
  fi
  return "$status"
}

# Run both builds at once and show their output in order
status=0
lint_build large >build/lint/large.log 2>&1 &
large_pid=$!
lint_build small >build/lint/small.log 2>&1 &
small_pid=$!
wait "$large_pid" || status=1
wait "$small_pid" || status=1
cat build/lint/large.log build/lint/small.log
if [ "$status" -eq 0 ]; then
  echo "lint: both builds clean"
fi
exit "$status"

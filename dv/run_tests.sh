#!/usr/bin/env bash
# Run every unit bench and the top-level suite
set -uo pipefail
cd "$(dirname "$0")/.."
known_file=dv/known_failures.txt
# Run up to four benches side by side, fewer on a machine with fewer cores
cores=$(nproc)
jobs="${TEST_JOBS:-$((cores < 4 ? cores : 4))}"
mkdir -p build/logs

# Refuse seed 0 of the random initial state, for which Verilator draws a new seed on every run
if [ "${AQ_INIT_SEED:-1}" = 0 ]; then
  echo "test: AQ_INIT_SEED must not be 0, because such a run cannot be repeated"
  exit 1
fi

# Build the small build's benches under the coverage wrapper, so that make coverage can report
# from this run's data instead of running the suite again (TEST_COVERAGE=0 leaves it out)
coverage=${TEST_COVERAGE:-1}
if [ "$coverage" != 0 ]; then
  rm -rf build/coverage/data
  tree=$(python3 scripts/coverage_wrap.py fingerprint .) || exit 1
  wrapper=$(python3 scripts/coverage_wrap.py install .) || exit 1
  PATH="$(dirname "$wrapper"):$PATH"
  export PATH
  export VERILATOR=$wrapper
  echo "test: small-build benches are built with coverage, data in build/coverage/data"
fi

# Collect the test list: the top-level suite of both builds first, because it runs longest and
# spreads its own tests over the cores, then the unit benches
names=(top)
scripts=(dv/top/run.sh)
for script in dv/unit/*/run.sh; do
  [ -f "$script" ] || continue
  names+=("unit_$(basename "$(dirname "$script")")")
  scripts+=("$script")
done

# Run them, a few at a time; each writes its own log and status file
run_one() {
  local name="$1"
  local script="$2"
  local log="build/logs/${name}.log"
  local start=$SECONDS
  echo "test: $name started"
  if AQ_COVERAGE_NAME=$name bash "$script" >"$log" 2>&1; then
    echo pass >"build/logs/${name}.status"
  else
    echo fail >"build/logs/${name}.status"
  fi
  echo "test: $name finished in $((SECONDS - start)) s ($(cat "build/logs/${name}.status"))"
}
export -f run_one
rm -f build/logs/*.status
for i in "${!names[@]}"; do
  printf '%s\0%s\0' "${names[$i]}" "${scripts[$i]}"
done | xargs -0 -n 2 -P "$jobs" bash -c 'run_one "$1" "$2"' _

# Summarize in list order
passed=0
failed=0
expected=0
for name in "${names[@]}"; do
  log="build/logs/${name}.log"
  status=$(cat "build/logs/${name}.status" 2>/dev/null || echo missing)
  summary=$(grep -E '[0-9]+ passed, [0-9]+ failed' "$log" 2>/dev/null | tail -1)
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "test: $name passed ($summary)"
  elif [ -f "$known_file" ] && grep -v '^#' "$known_file" | cut -f1 | grep -qx "$name"; then
    expected=$((expected + 1))
    echo "test: $name failed, a listed known issue ($summary; log in $log)"
  else
    failed=$((failed + 1))
    echo "test: $name FAILED ($summary; log in $log); last lines:"
    tail -15 "$log" 2>/dev/null
  fi
done

# Stamp the coverage data with the tree, whether the whole suite ran, and every result
if [ "$coverage" != 0 ]; then
  unit_incomplete=""
  top_incomplete=""
  for variable in BUILDS ACCESS_BUILDS RA_BUILDS REPAIR_BUILDS SCHED_BUILDS; do
    if [ -n "${!variable+set}" ] && ! grep -qw small <<<"${!variable}"; then
      unit_incomplete="$variable was set to ${!variable}"
    fi
  done
  if [ -n "${BUILDS+set}" ] && ! grep -qw small <<<"$BUILDS"; then
    top_incomplete="BUILDS was set to $BUILDS"
  fi
  [ -n "${TOP_TESTS:-}" ] && top_incomplete="TOP_TESTS was set to $TOP_TESTS"
  unit_results=()
  for name in "${names[@]}"; do
    [ "$name" = top ] && continue
    unit_results+=("$name=$(cat "build/logs/${name}.status" 2>/dev/null || echo missing)")
  done
  python3 scripts/coverage_wrap.py stamp . unit "$tree" "$unit_incomplete" "${unit_results[@]}"
  python3 scripts/coverage_wrap.py stamp . top "$tree" "$top_incomplete" \
    "top=$(cat build/logs/top.status 2>/dev/null || echo missing)"
fi

if [ "$expected" -gt 0 ]; then
  echo "test: $expected listed known issues failed as expected"
fi
echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]

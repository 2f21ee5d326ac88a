#!/usr/bin/env bash
# Run every unit bench and the top-level suite
set -uo pipefail
cd "$(dirname "$0")/.."
known_file=dv/known_failures.txt
jobs="${TEST_JOBS:-4}"
mkdir -p build/logs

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
  if bash "$script" >"$log" 2>&1; then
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
if [ "$expected" -gt 0 ]; then
  echo "test: $expected listed known issues failed as expected"
fi
echo "${passed} passed, ${failed} failed"
[ "$failed" -eq 0 ]

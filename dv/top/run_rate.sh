#!/bin/bash
# Command-rate figure of the tiled Type-1 test, outside the CI list because it runs long
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-small}
out=build/top_$build
tests=${RATE_TESTS:-"rate_8 rate_63 rate_refresh"}
jobs=${JOBS:-1}
init_seed=${AQ_INIT_SEED:-1}
if [ ! -x "$out/aq_tb" ]; then
  echo "rate: $out/aq_tb is missing, run dv/top/run.sh first"
  exit 1
fi

# Run one test and time it
run_one() {
  local test=$1
  local start=$SECONDS
  echo "rate: running $test on the $build build, initial state from seed $init_seed"
  timeout 14400 "$out/aq_tb" +TEST="$test" +seed=1 +verilator+rand+reset+2 \
    "+verilator+seed+$init_seed" >"$out/$test.log" 2>&1
  echo "rate: $test ended with status $? after $((SECONDS - start)) s"
}
export -f run_one
export out build init_seed

echo "rate: $build build, $jobs at a time"
printf '%s\n' $tests | xargs -P "$jobs" -I{} bash -c 'run_one {}'

# Check every channel of every test
# The run at latency 8 and 63 without refresh must keep 97 % of column slots and stay within 3 %
# of 194N on each channel. The refresh run is printed only, because refresh takes slots.
status=0
for test in $tests; do
  log=$out/$test.log
  grep -E "^RATE|^ERROR" "$log"
  if ! grep -q "^1 passed, 0 failed" "$log"; then
    echo "rate: $test FAILED, see $log"
    status=1
    continue
  fi
  channels=$(grep -m1 -oE "[0-9]+ channels of" "$log" | cut -d' ' -f1)
  if [ -z "$channels" ] || [ "$(grep -c "^RATE" "$log")" -ne "$channels" ]; then
    echo "rate: $test printed no RATE line for some of its channels"
    status=1
    continue
  fi
  [ "$test" = rate_refresh ] && continue
  if ! grep "^RATE" "$log" | awk -v test="$test" '
    $7 != 194 * 4096 || 100 * $7 / $11 < 97 || 100 * $11 / (194 * 4096) > 103 {
      print "rate: " test " " $2 " misses the target"
      missed = 1
    }
    END { exit missed }'; then
    status=1
  fi
done

if [ $status -eq 0 ]; then
  echo "rate: every channel at 97% of slots or more and within 3% of 194N"
else
  echo "rate: FAILED"
fi
exit $status

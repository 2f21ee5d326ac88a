#!/bin/bash
# Detection figure per algorithm and claimed fault class
set -u
cd "$(dirname "$0")/../.."
build=${BUILD:-small}
mats=${MATS:-data}
out=build/top_$build
if [ "$mats" != data ] && [ "$mats" != check ]; then
  echo "detect: MATS=$mats, expected data or check"
  exit 1
fi

# One small-build seed holds 1,024 faults and one large-build seed 2,048
# The check mats are few (7 or 8 a bank), so a check run places four faults in each of them,
# the density of the small build's data mats, and takes more seeds to reach 2,000 instances.
if [ "$mats" = check ]; then
  plusargs=+CHECK_MATS
  if [ "$build" = large ]; then
    seeds=${SEEDS:-3}
    count=${COUNT:-64}
  else
    seeds=${SEEDS:-10}
    count=${COUNT:-56}
  fi
else
  plusargs=""
  if [ "$build" = large ]; then
    seeds=${SEEDS:-1}
    count=${COUNT:-128}
  else
    seeds=${SEEDS:-2}
    count=${COUNT:-256}
  fi
fi
jobs=${JOBS:-2}
init_seed=${AQ_INIT_SEED:-1}
if [ ! -x "$out/aq_tb" ]; then
  echo "detect: $out/aq_tb is missing, run dv/top/run.sh first"
  exit 1
fi

# Algorithm and class pairs that the algorithms claim
if [ "$build" = large ]; then
  claims=${CLAIMS:-"tiled:snpsf tiled:pnpsf tiled:anpsf"}
else
  claims=${CLAIMS:-"march_c:saf march_c:tf march_c:cfin march_c:cfid march_a:saf march_a:tf
    march_a:cfin march_a:cfid march_b:saf march_b:tf march_b:cfin march_b:cfid
    tiled:snpsf tiled:pnpsf tiled:anpsf two_group:snpsf two_group:pnpsf two_group:anpsf
    delta:dsnpsf delta:dpnpsf delta:danpsf bit_line:bli nwsf:nwsf nwsf_multiple:nwsf
    nltf:nltfs nltf:nltfp nltf:nltfa resistive_open:ropen resistive_open_reads:ropen
    march_raw1:drdf march_raw1:ddrdf march_raw1:dirf
    march_raw:drdf march_raw:ddrdf march_raw:dirf
    march_md2:drdf march_md2:ddrdf march_md2:dirf march_md2:dtf march_md2:dwdf"}
fi

# Run one seed of one claim
run_one() {
  local algorithm=${1%%:*}
  local class=${1##*:}
  local seed=$2
  local log=$out/detect_${mats}_${algorithm}_${class}_$seed.log
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout 3600 "$out/aq_tb" +TEST=detect +ALG="$algorithm" +CLASS="$class" +COUNT="$count" \
    +seed="$seed" +verilator+rand+reset+2 "+verilator+seed+$init_seed" $plusargs > "$log" 2>&1
  local line
  line=$(grep "^DETECT" "$log")
  if [ -z "$line" ] || ! grep -q "^1 passed, 0 failed" "$log"; then
    echo "detect: $algorithm $class seed $seed FAILED after $((SECONDS - start)) s, see $log"
  else
    echo "detect: $algorithm $class seed $seed: $(echo "$line" | cut -d' ' -f4-) ($((SECONDS - start)) s)"
  fi
  grep "^MISS" "$log"
}
export -f run_one
export out count mats plusargs init_seed

echo "detect: $build build, faults in $mats mats, $seeds seeds of $count faults per channel, $jobs at a time, initial state from seed $init_seed"
# FIRST_SEED skips seeds whose logs are already in place
for seed in $(seq "${FIRST_SEED:-1}" "$seeds"); do
  for claim in $claims; do echo "$claim $seed"; done
done | xargs -P "$jobs" -L 1 bash -c 'run_one "$0" "$1"'

# Gather the table from the logs
status=0
printf '\nDetection, %s build, faults in %s mats\n' "$build" "$mats"
printf '%-12s %-8s %9s %9s %8s %6s\n' algorithm class detected injected percent misses
for claim in $claims; do
  algorithm=${claim%%:*}
  class=${claim##*:}
  detected=0
  total=0
  misses=0
  for seed in $(seq 1 "$seeds"); do
    log=$out/detect_${mats}_${algorithm}_${class}_$seed.log
    line=$(grep "^DETECT" "$log" 2>/dev/null)
    if [ -z "$line" ] || ! grep -q "^1 passed, 0 failed" "$log"; then
      status=1
      continue
    fi
    detected=$((detected + $(echo "$line" | awk '{print $4}')))
    total=$((total + $(echo "$line" | awk '{print $6}')))
    misses=$((misses + $(grep -c "^MISS" "$log")))
  done
  percent=$(awk -v d="$detected" -v t="$total" 'BEGIN { if (t) printf "%.2f", 100 * d / t; else print "0.00" }')
  printf '%-12s %-8s %9d %9d %7s%% %6d\n' "$algorithm" "$class" "$detected" "$total" "$percent" "$misses"
  if [ "$total" -lt 2000 ] || awk -v p="$percent" 'BEGIN { exit !(p < 99) }'; then
    status=1
  fi
done

if [ $status -eq 0 ]; then
  echo "detect: every claim at 99% or more of at least 2,000 instances"
else
  echo "detect: FAILED"
fi
exit $status

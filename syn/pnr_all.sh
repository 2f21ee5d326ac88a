#!/usr/bin/env bash
# Layout of every unit
set -uo pipefail
cd "$(dirname "$0")/.."
jobs="${AQ_PNR_JOBS:-3}"
logs=syn/build/pnr_logs
mkdir -p "$logs"

# Run the unit list, a few layouts at once
running=0
while read -r build top; do
  case "$build" in '' | '#'*) continue ;; esac
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  echo "pnr: starting $top of the $build build, log in $logs/${build}_${top}.log"
  (
    if AQ_BUILD="$build" AQ_TOP="$top" NUM_CORES="${NUM_CORES:-2}" bash syn/run.sh pnr >"$logs/${build}_${top}.log" 2>&1; then
      echo "pnr: $top of the $build build finished"
    else
      echo "pnr: $top of the $build build FAILED, see $logs/${build}_${top}.log"
    fi
  ) &
  running=$((running + 1))
done <syn/pnr_units.txt
wait

# Print the figures of every unit
python3 syn/pnr_report.py

#!/usr/bin/env bash
# Channel protocol model check
set -euo pipefail

out=build/model
model=model/chan_protocol.m
limit=300
mkdir -p "$out"

# Install the checker when missing
if ! command -v rumur >/dev/null; then
  echo "model: installing rumur"
  if [ "$(id -u)" -eq 0 ]; then
    apt-get install -y rumur >"$out/apt.log" 2>&1 || { apt-get update >>"$out/apt.log" 2>&1 && apt-get install -y rumur >>"$out/apt.log" 2>&1; }
  else
    sudo apt-get install -y rumur >"$out/apt.log" 2>&1 || { sudo apt-get update >>"$out/apt.log" 2>&1 && sudo apt-get install -y rumur >>"$out/apt.log" 2>&1; }
  fi
fi
command -v rumur >/dev/null || { echo "model: rumur is not available"; exit 1; }

# Build and run one configuration; $3 is the error expected, empty for none
check() {
  local name=$1 edit=$2 expect=$3
  local src="$out/$name.m"
  if [ -n "$edit" ]; then sed -e "$edit" "$model" >"$src"; else cp "$model" "$src"; fi
  rumur --deadlock-detection off --threads 2 "$src" -o "$out/$name.c" >"$out/$name.gen.log" 2>&1
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1
  local rc=0
  timeout "$limit" "$out/$name" >"$out/$name.log" 2>&1 || rc=$?
  if [ "$rc" -eq 124 ]; then
    echo "model $name: FAIL (time-out after ${limit}s)"
    return 1
  fi
  local states
  states=$(grep -Eo '[0-9]+ states' "$out/$name.log" | tail -1 || true)
  if [ -z "$expect" ]; then
    if [ "$rc" -eq 0 ] && grep -q 'No error found' "$out/$name.log"; then
      echo "model $name: pass ($states)"
      return 0
    fi
    echo "model $name: FAIL, see $out/$name.log"
    grep -m1 -A1 'error trace for the error' "$out/$name.log" || true
    return 1
  fi
  if [ "$rc" -ne 0 ] && grep -q "$expect" "$out/$name.log"; then
    echo "model $name: counterexample found as expected ($expect)"
    return 0
  fi
  echo "model $name: FAIL, expected a counterexample with \"$expect\""
  return 1
}

pass=0
fail=0
run() {
  if check "$@"; then pass=$((pass + 1)); else fail=$((fail + 1)); fi
}

echo "model: checking the protocol"
run chan_protocol "" ""

# Flip each decision and expect the failure it prevents
echo "model: checking each decision against its counterexample"
run no_write_hold 's/^  HOLD_WRITES: true;/  HOLD_WRITES: false;/' "re-read sees a write made after the failing read"
run pair_write_held 's/^  PAIR_WRITE_EXEMPT: true;/  PAIR_WRITE_EXEMPT: false;/' "pair split by the scheduler"
run pair_read_reread 's/^  PAIR_READ_REREAD: false;/  PAIR_READ_REREAD: true;/' "re-read sees a write made after the failing read"
run room_for_one "s/^  ROOM_FOR_TWO: true;/  ROOM_FOR_TWO: false;/; s/^  LAT: 2;/  LAT: 4;/" "read without credit"

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]

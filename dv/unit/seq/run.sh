#!/usr/bin/env bash
# Build and run the sequencer bench
set -uo pipefail
cd "$(dirname "$0")/../../.."

# Use the real ROM once it is in place, else the bench stand-in
rom=(rtl/dgen/aq_euler5_table.sv rtl/dgen/aq_euler_rom.sv)
if [ ! -f "${rom[0]}" ] || [ ! -f "${rom[1]}" ]; then
  echo "seq: Eulerian ROM not found in rtl/dgen, using the bench stand-in"
  rom=(dv/unit/seq/aq_euler_rom_stub.sv)
else
  echo "seq: using the Eulerian ROM in rtl/dgen"
fi

sources=(
  rtl/pkg/aq_pkg.sv
  rtl/common/aq_fifo.sv
  "${rom[@]}"
  rtl/dgen/aq_two_group_table.sv
  rtl/seq/aq_seq_fetch.sv
  rtl/seq/aq_seq_loops.sv
  rtl/seq/aq_seq_steps.sv
  rtl/seq/aq_seq_elem.sv
  rtl/seq/aq_seq.sv
  dv/unit/seq/tb_aq_seq.sv
)

agen_sources=(
  rtl/pkg/aq_pkg.sv
  rtl/agen/aq_agen_pkg.sv
  rtl/common/aq_fifo.sv
  "${rom[@]}"
  rtl/dgen/aq_two_group_table.sv
  rtl/seq/aq_seq_fetch.sv
  rtl/seq/aq_seq_loops.sv
  rtl/seq/aq_seq_steps.sv
  rtl/seq/aq_seq_elem.sv
  rtl/seq/aq_seq.sv
  rtl/agen/aq_agen_walk.sv
  rtl/agen/aq_agen.sv
  dv/unit/seq/tb_aq_seq_agen.sv
)

build_pair() {
  local build="$1"
  local define=""
  local dir="build/seq/agen_$build"
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  rm -rf "$dir"
  mkdir -p "$dir"
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 -CFLAGS -O0 \
    --x-initial unique --top-module tb_aq_seq_agen $define -Mdir "$dir/obj" -o tb_aq_seq_agen \
    "${agen_sources[@]}" >"$dir/build.log" 2>&1
}

build_one() {
  local build="$1"
  local define=""
  local dir="build/seq/$build"
  [ "$build" = small ] && define="+define+AQ_BUILD_SMALL"
  rm -rf "$dir"
  mkdir -p "$dir"
  # The bench runs in well under a second, so compile without C++ optimization
  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 4 -CFLAGS -O0 \
    --x-initial unique --top-module tb_aq_seq $define -Mdir "$dir/obj" -o tb_aq_seq \
    "${sources[@]}" >"$dir/build.log" 2>&1
}

# Build every binary in parallel
builds=${BUILDS:-large small}
echo "seq: building $builds"
declare -A bench_pid pair_pid bench_rc pair_rc
for build in $builds; do
  build_one "$build" &
  bench_pid[$build]=$!
  build_pair "$build" &
  pair_pid[$build]=$!
done
for build in $builds; do
  wait "${bench_pid[$build]}"
  bench_rc[$build]=$?
  wait "${pair_pid[$build]}"
  pair_rc[$build]=$?
done

seed=${AQ_INIT_SEED:-1}
status=0
passed=0
failed=0
for build in $builds; do
  dir="build/seq/$build"
  rc=${bench_rc[$build]}
  if [ "$rc" -ne 0 ]; then
    echo "seq: the $build build FAILED to compile (log in $dir/build.log)"
    tail -20 "$dir/build.log"
    status=1
    failed=$((failed + 1))
    continue
  fi
  for stimulus in 1 2 3; do
    echo "seq: running the $build build, stimulus seed $stimulus, initial state seed $seed"
    log="$dir/run_seed$stimulus.log"
    "$dir/obj/tb_aq_seq" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed=$stimulus 2>&1 |
      tee "$log" | grep -vE '^- '
    rc=${PIPESTATUS[0]}
    line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
    if [ -z "$line" ]; then
      echo "seq: the $build run with stimulus seed $stimulus ended without a result line"
      failed=$((failed + 1))
      status=1
      continue
    fi
    passed=$((passed + $(echo "$line" | awk '{print $1}')))
    failed=$((failed + $(echo "$line" | awk '{print $3}')))
    if [ "$rc" -ne 0 ] || ! echo "$line" | grep -q ', 0 failed'; then
      status=1
    fi
  done
done

# Smoke test with the address generator RTL
for build in $builds; do
  dir="build/seq/agen_$build"
  rc=${pair_rc[$build]}
  if [ "$rc" -ne 0 ]; then
    echo "seq: the $build smoke test with aq_agen FAILED to compile (log in $dir/build.log)"
    tail -20 "$dir/build.log"
    status=1
    failed=$((failed + 1))
    continue
  fi
  for ready in 100 60; do
    echo "seq: running the $build smoke test with aq_agen, ready $ready%, initial state seed $seed"
    log="$dir/run_ready$ready.log"
    "$dir/obj/tb_aq_seq_agen" +verilator+rand+reset+2 +verilator+seed+"$seed" +ready=$ready >"$log" 2>&1
    rc=$?
    grep -vE '^- ' "$log"
    if [ "$rc" -eq 0 ] && grep -q '^1 passed, 0 failed' "$log"; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      status=1
    fi
  done
done

echo "$passed passed, $failed failed"
exit "$status"

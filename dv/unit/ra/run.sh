#!/usr/bin/env bash
# Analyzer bench against the exhaustive solver
set -euo pipefail
cd "$(dirname "$0")/../../.."

maps="${RA_MAPS:-1000}"
builds="${RA_BUILDS:-large small}"
out="${RA_DIR:-build/ra}"
kinds="${RA_KINDS:-}"
budget="${RA_BUDGET:-}"
gen_options=()
sim_options=()
build_options=()
compare_options=()
seed=${AQ_INIT_SEED:-1}
if [ -n "$kinds" ]; then
  gen_options+=(--kinds "$kinds")
fi
if [ -n "${RA_NO_DIRECTED:-}" ]; then
  gen_options+=(--no-directed)
  sim_options+=(+reset_map=-1 +restart_map=-1)
fi
if [ -n "$budget" ]; then
  build_options+=(+define+RA_NODE_BUDGET="$budget")
  compare_options+=(--budget)
fi
mkdir -p "$out"
sources=(rtl/pkg/aq_pkg.sv rtl/common/aq_fifo.sv rtl/common/aq_ram_1rw.sv
  rtl/common/aq_ram_tile_1rw.sv rtl/models/fakeram_256x128.sv rtl/models/fakeram7_256x32.sv
  rtl/models/fakeram7_2048x39.sv rtl/models/fakeregfile_128x64.sv rtl/common/aq_ram_1r1w.sv
  rtl/cmp/aq_cmp_fifo.sv rtl/log/aq_log_counter.sv rtl/ra/aq_ra_store.sv rtl/ra/aq_ra_front.sv
  rtl/ra/aq_ra_alloc.sv rtl/ra/aq_ra.sv
  dv/unit/ra/tb_ra.sv)
status=0
total_passed=0
total_failed=0

# Add the last tally line of a log to the totals
tally() {
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$1" | tail -1 || true)
  if [ -z "$line" ]; then
    total_failed=$((total_failed + 1))
    return
  fi
  total_passed=$((total_passed + $(echo "$line" | cut -d' ' -f1)))
  total_failed=$((total_failed + $(echo "$line" | cut -d' ' -f3)))
}

echo "run: checking the solver against brute force"
python3 dv/ra/solver.py --self-test | tee "$out/solver_self_test.log" || status=1
tally "$out/solver_self_test.log"

for build in $builds; do
  if [ "$build" = small ]; then
    banks=8
    count=$((maps / 5))
    define=(+define+AQ_BUILD_SMALL)
  else
    banks=16
    count=$maps
    define=()
  fi
  dir="$out/$build"
  mkdir -p "$dir"

  echo "run: generating $count seeded maps for the $build build"
  python3 dv/ra/gen_maps.py --banks "$banks" --count "$count" --seed 1 "${gen_options[@]}" \
    --out "$dir/maps.txt" --labels "$dir/labels.txt"
  echo "run: solving the maps in the background"
  python3 dv/ra/solver.py "$dir/maps.txt" "$dir/expected.txt" >"$dir/solver.log" 2>&1 &
  solver_pid=$!

  echo "run: building the $build bench"
  verilator --binary --timing --assert -O3 -MAKEFLAGS OPT_FAST=-O2 -j "${BUILD_JOBS:-2}" -Wno-fatal -Wno-UNUSEDPARAM "${define[@]}" "${build_options[@]}" \
    --x-initial unique --top-module tb_ra -Mdir "$dir/obj" -o tb_ra "${sources[@]}" >"$dir/build.log" 2>&1 ||
    { tail -20 "$dir/build.log"; kill "$solver_pid" 2>/dev/null || true; exit 1; }

  echo "run: simulating the $build build, initial state seed $seed"
  sim_status=0
  "$dir/obj/tb_ra" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +maps="$dir/maps.txt" +out="$dir/results.txt" +window_every=7 "${sim_options[@]}" |
    tee "$dir/sim.log" || sim_status=1
  grep -q '^[0-9]* passed, 0 failed' "$dir/sim.log" || sim_status=1

  wait "$solver_pid" || { echo "run: solver failed"; cat "$dir/solver.log"; status=1; }
  tail -1 "$dir/solver.log"
  echo "run: comparing the $build build with the solver"
  python3 dv/unit/ra/compare.py --maps "$dir/maps.txt" --labels "$dir/labels.txt" \
    --expected "$dir/expected.txt" --results "$dir/results.txt" "${compare_options[@]}" |
    tee "$dir/compare.log" ||
    status=1
  [ "$sim_status" -eq 0 ] || { echo "run: $build bench FAILED"; status=1; }
  tally "$dir/sim.log"
  tally "$dir/compare.log"
done

echo "run: bench checks and solver comparisons of both builds"
echo "${total_passed} passed, ${total_failed} failed"
[ "$total_failed" -eq 0 ] || status=1
exit "$status"

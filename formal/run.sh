#!/usr/bin/env bash
# Formal proofs and their simulation runs
set -uo pipefail
cd "$(dirname "$0")/.."

build=build/formal
# Allow for a loaded machine: the scheduler proofs took about 250 s on one
proof_timeout=900
sim_timeout=120
passed=0
failed=0
mkdir -p "$build"

report() {
  echo "${passed} passed, ${failed} failed"
  if [ "$failed" -ne 0 ]; then
    exit 1
  fi
  exit 0
}

# Check the tools
for tool in sby yosys yosys-smtbmc bitwuzla yices-smt2 verilator; do
  if ! command -v "$tool" >/dev/null; then
    echo "formal: required tool $tool is missing"
    failed=$((failed + 1))
  fi
done
if [ "$failed" -ne 0 ]; then
  report
fi

# Run one proof in its own folder; the result goes to a file, because proofs run side by side
prove() {
  local name=$1
  local work="$build/$name"
  rm -rf "$work"
  mkdir -p "$work"
  echo "formal: proving $name"
  local start=$SECONDS
  (cd formal && timeout "$proof_timeout" sby -f --prefix "../$work/$name" "$name.sby") \
    >"$work/sby.log" 2>&1
  local rc=$?
  local seconds=$((SECONDS - start))

  # Accept only PASS from every task; an undecided or timed-out proof fails
  local done_lines
  done_lines=$(grep -E "DONE \(" "$work/sby.log" | sed -E 's/.*\[([^]]*)\] DONE \(([A-Z]*).*/\1 \2/')
  if [ "$rc" -eq 0 ] && [ -n "$done_lines" ] && ! echo "$done_lines" | grep -qv " PASS$"; then
    echo "formal: $name passed in ${seconds} s"
    echo pass >"$work/result"
  else
    {
      echo "formal: $name FAILED in ${seconds} s (sby exit $rc)"
      if [ -n "$done_lines" ]; then
        echo "$done_lines" | sed 's/^/formal:   /'
      fi
      grep -E "failed assertion|ERROR|Assert failed" "$work/sby.log" | head -5 | sed 's/^/formal:   /'
    } >"$work/failure"
    cat "$work/failure"
    echo fail >"$work/result"
  fi
}

# Build and run one harness with its random stimulus in Verilator
run_sim() {
  local name=$1
  shift
  local work="$build/sim_$name"
  rm -rf "$work"
  mkdir -p "$work"
  echo "formal: simulating $name"
  if ! verilator --binary --timing --assert -DAQ_BUILD_SMALL \
    --top-module "aq_${name}_formal_tb" -Mdir "$work" -o sim "$@" \
    "formal/aq_${name}_formal.sv" "formal/aq_${name}_formal_tb.sv" >"$work/build.log" 2>&1; then
    {
      echo "formal: $name simulation FAILED to build"
      grep -E "%Error|%Warning" "$work/build.log" | head -5 | sed 's/^/formal:   /'
    } >"$work/failure"
    cat "$work/failure"
    echo fail >"$work/result"
    return
  fi
  timeout "$sim_timeout" "$work/sim" >"$work/sim.log" 2>&1
  local rc=$?
  grep -E "^(fifo|disp|cmp|sched|ra_|log|tap)" "$work/sim.log" | sed 's/^/formal:   /'
  if [ "$rc" -eq 0 ] && grep -q "^1 passed, 0 failed" "$work/sim.log"; then
    echo "formal: $name simulation passed"
    echo pass >"$work/result"
  else
    {
      echo "formal: $name simulation FAILED (exit $rc)"
      grep -E "%Error|%Fatal" "$work/sim.log" | head -5 | sed 's/^/formal:   /'
    } >"$work/failure"
    cat "$work/failure"
    echo fail >"$work/result"
  fi
}

sched_units="rtl/sched/aq_sched_pkg.sv rtl/sched/aq_sched_split_cnt.sv
  rtl/sched/aq_sched_bank.sv rtl/sched/aq_sched_hold.sv rtl/sched/aq_sched_pause.sv
  rtl/sched/aq_sched_refresh.sv rtl/sched/aq_sched_window.sv rtl/sched/aq_sched_maint.sv
  rtl/sched/aq_sched_col.sv rtl/sched/aq_sched_row.sv rtl/sched/aq_sched_run.sv
  rtl/sched/aq_sched.sv"
cmp_units="rtl/models/fakeregfile_128x64.sv rtl/common/aq_ram_1r1w.sv rtl/cmp/aq_cmp_pkg.sv
  rtl/cmp/aq_cmp_fifo.sv rtl/cmp/aq_cmp_diff.sv rtl/cmp/aq_cmp_head.sv rtl/cmp/aq_cmp_credit.sv
  rtl/cmp/aq_cmp.sv"
disp_units="rtl/disp/aq_disp_reduce.sv rtl/disp/aq_disp.sv"
ra_units="rtl/common/aq_ram_1r1w.sv rtl/common/aq_ram_1rw.sv rtl/common/aq_ram_tile_1rw.sv
  rtl/models/fakeram_256x128.sv rtl/models/fakeram7_256x32.sv rtl/models/fakeram7_2048x39.sv
  rtl/cmp/aq_cmp_fifo.sv rtl/log/aq_log_counter.sv rtl/ra/aq_ra_store.sv rtl/ra/aq_ra_front.sv
  rtl/ra/aq_ra_alloc.sv rtl/ra/aq_ra.sv"
log_units="rtl/models/fakeregfile_64x64.sv rtl/models/fakeregfile_128x64.sv rtl/common/aq_ram_1r1w.sv rtl/cmp/aq_cmp_fifo.sv rtl/log/aq_log_counter.sv rtl/log/aq_log_fifo.sv rtl/log/aq_log_hist.sv rtl/log/aq_log.sv"

# List every proof and the concurrent forms of the same properties in Verilator
# The longest proofs start first. Each entry is a proof name or "sim" with its arguments.
# shellcheck disable=SC2086
steps=(
  "access_tap_cdc_time" "ra_input" "sched_timing" "ra_ecc_window" "access_tap_cdc" "log_count"
  "sim sched_timing rtl/pkg/aq_pkg.sv $sched_units"
  "sim ra_input rtl/pkg/aq_pkg.sv $ra_units"
  "sim ra_ecc_window rtl/pkg/aq_pkg.sv $ra_units"
  "sim cmp rtl/pkg/aq_pkg.sv $cmp_units"
  "sim log_count rtl/pkg/aq_pkg.sv $log_units"
  "sim tap_cdc rtl/pkg/aq_pkg.sv rtl/common/aq_sync.sv rtl/access/aq_tap_cdc.sv"
  "sim disp_gfail rtl/pkg/aq_pkg.sv $disp_units"
  "sim disp_hang rtl/pkg/aq_pkg.sv $disp_units"
  "sim fifo rtl/common/aq_fifo.sv"
)
longest=" ${steps[*]:0:6} "
for sby_file in formal/*.sby; do
  name=$(basename "$sby_file" .sby)
  [[ "$longest" == *" $name "* ]] || steps+=("$name")
done

# Keep only the named steps, if any are given
# A name selects both the proof and the simulation of that name. An unknown
# name counts as a failure, because a check that cannot run must not pass.
if [ "$#" -gt 0 ]; then
  declare -A wanted=()
  for name in "$@"; do
    if [ -z "$name" ]; then
      echo "formal: empty step name"
      failed=$((failed + 1))
      continue
    fi
    wanted[$name]=unknown
  done
  selected=()
  for step in "${steps[@]}"; do
    read -r -d "" -a words <<<"$step"
    name=${words[0]}
    [ "$name" = sim ] && name=${words[1]}
    if [ -n "${wanted[$name]:-}" ]; then
      selected+=("$step")
      wanted[$name]=known
    fi
  done
  for name in "$@"; do
    if [ -n "$name" ] && [ "${wanted[$name]}" = unknown ]; then
      echo "formal: unknown step $name"
      failed=$((failed + 1))
      wanted[$name]=reported
    fi
  done
  echo "formal: running ${#selected[@]} of ${#steps[@]} steps for $*"
  steps=("${selected[@]}")
fi

results=()
for step in "${steps[@]}"; do
  read -r -d "" -a words <<<"$step"
  if [ "${words[0]}" = sim ]; then
    results+=("$build/sim_${words[1]}")
  else
    results+=("$build/${words[0]}")
  fi
done
rm -f "${results[@]/%//result}"

# Run the steps a few at a time
jobs=${FORMAL_JOBS:-2}
running=0
for step in "${steps[@]}"; do
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
  read -r -d "" -a words <<<"$step"
  if [ "${words[0]}" = sim ]; then
    run_sim "${words[@]:1}" &
  else
    prove "${words[0]}" &
  fi
  running=$((running + 1))
done
wait

# Count every result; a missing one is a failure
for result in "${results[@]}"; do
  if [ "$(cat "$result/result" 2>/dev/null)" = pass ]; then
    passed=$((passed + 1))
  else
    [ -f "$result/result" ] || echo "formal: no result in $result"
    failed=$((failed + 1))
  fi
done

report

#!/usr/bin/env bash
# Netlist simulation of the small build
set -uo pipefail
cd "$(dirname "$0")/../.."
root="$PWD"

netlist="${AQ_GLS_NETLIST:-$root/syn/build/small_aq_top/results/asap7/aquileia/base/1_2_yosys.v}"
test="${GLS_TEST:-march_all}"
syndrome_test="${GLS_SYNDROME_TEST:-ecc_uncorrectable_double}"
steps="${GLS_STEPS:-reset march syndrome}"
out="$root/build/gls"
passed=0
failed=0

# Record one result
result() {
  if [ "$2" -eq 0 ]; then
    passed=$((passed + 1))
    echo "gls: $1 passed"
  else
    failed=$((failed + 1))
    echo "gls: $1 FAILED"
  fi
}

# Find the netlist and the cell models
if [ ! -f "$netlist" ]; then
  echo "gls: no netlist at $netlist, run AQ_BUILD=small make synth first"
  echo "0 passed, 1 failed"
  exit 1
fi
if [ -z "${FLOW_HOME:-}" ]; then
  echo "gls: FLOW_HOME is not set, so the ASAP7 cell models cannot be found"
  echo "0 passed, 1 failed"
  exit 1
fi
cells_dir="$FLOW_HOME/platforms/asap7/verilog/stdcell"
mapfile -t cells < <(ls "$cells_dir"/*RVT*.v "$cells_dir/empty.v" 2>/dev/null)
if [ "${#cells[@]}" -lt 6 ]; then
  echo "gls: the ASAP7 RVT cell models or empty.v are missing from $cells_dir"
  echo "0 passed, 1 failed"
  exit 1
fi
mapfile -t macros < <(cat rtl/aq_models.f)
mkdir -p "$out"
echo "gls: netlist $netlist"

# Warn when the netlist describes other RTL
netlist_rtl="$(dirname "$netlist")/../../../../rtl"
if [ -d "$netlist_rtl" ] && ! diff -rq "$netlist_rtl" rtl >/dev/null 2>&1; then
  echo "gls: WARNING the netlist was synthesized from RTL that differs from rtl/ now"
fi

# Refuse a netlist with initial values
# The flow drops register initial values silently, and the reset test
# must start from X, so any initial block or declaration assignment is an
# error here.
if grep -nE '^\s*initial\b|^\s*reg\b[^;]*=' "$netlist" | head -5 | grep .; then
  echo "gls: the netlist carries initial values"
  echo "0 passed, 1 failed"
  exit 1
fi

# Split the netlist at the channel engine
# The top-level testbench reads the dispatcher and the schedulers by their
# RTL instance paths. The netlist names each channel engine with an escaped
# identifier such as \g_chan[0].u_chan, so the top gets generate blocks of
# the RTL names that carry the same signals. The channel engine goes to a
# file of its own, with the scheduler's re-read pulse on an added port.
if ! python3 dv/gls/probes.py "$netlist" "$out/aq_top_gls.v" "$out/aq_chan_gls.v" \
  >"$out/probes.log" 2>&1; then
  cat "$out/probes.log"
  echo "gls: could not add the testbench probes to the netlist"
  echo "0 passed, 1 failed"
  exit 1
fi
cat "$out/probes.log"

# Run the reset test in Icarus
reset_test() {
  local start=$SECONDS
  local status=0
  echo "gls: reset test in Icarus, netlist from X"
  if ! iverilog -g2012 -DAQ_BUILD_SMALL -o "$out/reset.vvp" rtl/pkg/aq_pkg.sv \
    dv/gls/aq_gls_reset_tb.sv "$netlist" "${macros[@]}" "${cells[@]}" >"$out/reset_build.log" 2>&1; then
    grep -iE "error" "$out/reset_build.log" | head -20
    echo "gls: Icarus could not build the reset test, see $out/reset_build.log"
    status=1
  else
    echo "gls: reset test built in $((SECONDS - start)) s"
    timeout "${GLS_RESET_TIMEOUT:-3600}" stdbuf -oL vvp -n "$out/reset.vvp" | tee "$out/reset.log" |
      grep --line-buffered -E "^gls:|^ERROR"
    grep -q "^1 passed, 0 failed" "$out/reset.log" || status=1
  fi
  result "reset ($((SECONDS - start)) s, log $out/reset.log)" "$status"
}

# Build the top-level testbench on the netlist
# The channel engine is verilated once into a library that serves its four
# instances, because the whole netlist needed 6.8 GB in Verilator. Verilator
# builds no library with --timing when any source has a delay, and its own
# --hierarchical mode hands the block every file of the testbench, so the
# library is built apart from the channel engine's files alone. The C++
# files are compiled one by one, and the dataflow optimizer stays off to
# save memory. Against -O0, -O1 doubles the library's compile time but
# halves the run time of the test, which is the longer of the two.
# The march and syndrome steps share one build, which is tried once.
top_built=""
build_top() {
  local start=$SECONDS
  local opt="${GLS_OPT:--O1}"
  local tb=(dv/tb/aq_fault_pkg.sv dv/tb/aq_ref_pkg.sv dv/tb/aq_prog_lib_pkg.sv
    dv/tb/aq_array_model.sv dv/tb/aq_scoreboard.sv dv/tb/aq_apb_if.sv dv/tb/aq_jtag_if.sv
    dv/tb/aq_apb_bfm_pkg.sv dv/tb/aq_jtag_bfm_pkg.sv
    dv/tb/aq_chain_model.sv dv/tb/aq_fuse_model.sv dv/tb/aq_rbb.c dv/tb/aq_tb.sv)
  local waivers=(-Wno-fatal -Wno-WIDTH -Wno-DECLFILENAME -Wno-TIMESCALEMOD -Wno-IMPLICITSTATIC
    -Wno-UNUSED -Wno-UNDRIVEN -Wno-PINCONNECTEMPTY -Wno-SPECIFYIGN -Wno-MULTIDRIVEN)

  if [ -n "$top_built" ]; then
    [ "$top_built" = yes ]
    return
  fi
  top_built=no

  # Build the channel engine library
  echo "gls: building the channel engine library in Verilator"
  rm -rf "$out/chan" "$out/top"
  if ! verilator --cc --build --no-timing --lib-create aq_chan --build-jobs "${GLS_JOBS:-2}" \
    --output-groups 0 -fno-dfg -MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=-O0 OPT_GLOBAL=$opt" \
    "${waivers[@]}" --top-module aq_chan -Mdir "$out/chan" \
    "$out/aq_chan_gls.v" "${macros[@]}" "${cells[@]}" >"$out/chan_build.log" 2>&1; then
    grep -E "%Error|error:" "$out/chan_build.log" | head -20
    echo "gls: Verilator could not build the channel engine, see $out/chan_build.log"
    return 1
  fi
  echo "gls: channel engine library built in $((SECONDS - start)) s"

  # Build the testbench around it
  start=$SECONDS
  echo "gls: building the top-level testbench on the netlist in Verilator"
  if ! verilator --binary --timing --assert --build-jobs "${GLS_JOBS:-2}" --output-groups 0 -fno-dfg \
    -MAKEFLAGS "-f $root/dv/top/opt.mk AQ_OPT=$opt" "${waivers[@]}" \
    +define+AQ_BUILD_SMALL -Idv/tests -Idv/tb --top-module aq_tb -Mdir "$out/top" -o aq_tb \
    rtl/pkg/aq_pkg.sv "$out/aq_top_gls.v" "$out/chan/aq_chan.sv" "$out/chan/libaq_chan.a" \
    "${macros[@]}" "${cells[@]}" "${tb[@]}" >"$out/top_build.log" 2>&1; then
    grep -E "%Error|error:" "$out/top_build.log" | head -20
    echo "gls: Verilator could not build the testbench, see $out/top_build.log"
    return 1
  fi
  echo "gls: testbench built in $((SECONDS - start)) s"
  top_built=yes
}

# Run one top-level test against the scoreboard
run_top() {
  echo "gls: running $1"
  timeout "${GLS_TIMEOUT:-7200}" stdbuf -oL "$out/top/aq_tb" +TEST="$1" +seed=1 2>&1 |
    tee "$out/$1.log" | grep --line-buffered -E "^\[|^ERROR|^PASS|^FAIL|%Error|%Fatal"
  grep -q "^1 passed, 0 failed" "$out/$1.log"
}

# Run the march test
march_step() {
  local start
  local status=0
  if ! build_top; then
    result "$test (testbench not built)" 1
    return
  fi
  start=$SECONDS
  run_top "$test" || status=1
  result "$test ($((SECONDS - start)) s, log $out/$test.log)" "$status"
}

# Run the syndrome-logging test
# A test can pass with no CORRECTED or no UNCORRECTABLE event at all, so the
# step adds up the counts that the scoreboard checked on each channel and
# fails when either sum is 0.
syndrome_step() {
  local start
  local status=0
  local counts channels corrected uncorrectable
  if ! build_top; then
    result "$syndrome_test (testbench not built)" 1
    return
  fi
  start=$SECONDS
  run_top "$syndrome_test" || status=1

  # Add up the checked events of the channels
  counts="$(sed -nE 's/.* ([0-9]+) corrected, ([0-9]+) uncorrectable checked$/\1 \2/p' \
    "$out/$syndrome_test.log" | awk '{ c += $1; u += $2; n++ } END { print n + 0, c + 0, u + 0 }')"
  read -r channels corrected uncorrectable <<<"$counts"
  echo "gls: $syndrome_test checked $corrected CORRECTED and $uncorrectable UNCORRECTABLE events on $channels channels"
  if [ "$corrected" -eq 0 ] || [ "$uncorrectable" -eq 0 ]; then
    echo "gls: $syndrome_test must check both CORRECTED and UNCORRECTABLE events"
    status=1
  fi
  result "$syndrome_test ($((SECONDS - start)) s, log $out/$syndrome_test.log)" "$status"
}

for step in $steps; do
  case "$step" in
    reset) reset_test ;;
    march) march_step ;;
    syndrome) syndrome_step ;;
    *)
      echo "gls: unknown step $step (reset, march or syndrome)"
      result "$step" 1
      ;;
  esac
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

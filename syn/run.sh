#!/usr/bin/env bash
# OpenROAD flow runs
set -euo pipefail
cd "$(dirname "$0")/.."
root="$PWD"

# Pick the step and the block
# A layout takes one unit, because a channel engine or the top is far past
# the 40,000 cells that route in an hour or two.
step="${1:?usage: syn/run.sh synth|pnr|pnr-check|sta}"
top="${AQ_TOP:-aq_top}"
case "$step" in
  synth)
    build="${AQ_BUILD:-large}"
    target=synth
    ;;
  pnr | pnr-check)
    build="${AQ_BUILD:-small}"
    if [ -z "${AQ_TOP:-}" ]; then
      echo "syn: a layout needs AQ_TOP, one of the units in syn/pnr_units.txt"
      exit 1
    fi
    # Stop at an earlier flow stage for a short run (AQ_TARGET=place, grt, ...)
    target="${AQ_TARGET:-finish}"
    if [ "$step" = pnr-check ]; then
      target=
    fi
    ;;
  sta)
    build="${AQ_BUILD:-large}"
    target=
    ;;
  *)
    echo "syn: unknown step $step (synth, pnr, pnr-check or sta)"
    exit 1
    ;;
esac
cores="${NUM_CORES:-4}"
blackboxes="${AQ_BLACKBOX:-}"
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "syn: FLOW_HOME does not point to the OpenROAD flow"
  exit 1
fi
work="$root/syn/build/${build}_${top}"
if [ -n "$blackboxes" ]; then
  if [ "$step" = pnr ]; then
    echo "syn: a layout cannot take black boxes (AQ_BLACKBOX)"
    exit 1
  fi
  work="${work}_bb_${blackboxes// /_}"
fi
if [ "$step" = pnr ] || [ "$step" = pnr-check ]; then
  work="${work}_pnr"
fi
settings="$work/syn"
if [ "$step" = pnr-check ] && [ ! -f "$settings/config.mk" ]; then
  settings="$root/syn"
fi
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$settings/config.mk"
  AQ_SYN_DIR="$settings" AQ_BUILD="$build" DESIGN_NAME="$top"
  NUM_CORES="$cores" WORK_HOME="$work" AQ_FILE_LIST="$work/files.txt")

# Start from a netlist that was already synthesized
if [ -n "${AQ_NETLIST:-}" ]; then
  echo "syn: taking the netlist $AQ_NETLIST instead of synthesizing"
  flow+=(SYNTH_NETLIST_FILES="$AQ_NETLIST")
fi

# Leave modules out as black boxes
# Each black box is timed through a Liberty model that OpenSTA extracts
# from the netlist of the module's own run in the same build, so that run
# must come first. The flow's synth target also loads the netlist into
# OpenROAD, which needs a LEF view of every cell, so a run with black boxes
# stops at the netlist.
if [ -n "$blackboxes" ]; then
  models="$work/models"
  mkdir -p "$models"
  for corner in WC BC; do
    libs="$("${flow[@]}" -s "print-${corner}_LIB_FILES" 2>/dev/null | sed -n "s/^${corner}_LIB_FILES: //p")"
    corner_models=
    for module in $blackboxes; do
      source_run="$root/syn/build/${build}_${module}/results/asap7/aquileia/base"
      model="$models/${module}_${corner}.lib"
      if [ ! -f "$source_run/1_2_yosys.v" ]; then
        echo "syn: no netlist of $module in $source_run, run AQ_BUILD=$build AQ_TOP=$module make synth first"
        exit 1
      fi
      # Warn when the model would describe other RTL
      if [ "$corner" = WC ] && ! diff -rq "$root/syn/build/${build}_${module}/rtl" rtl >/dev/null 2>&1; then
        echo "syn: WARNING the $module run used RTL that differs from rtl/ now, rerun it for a current model"
      fi
      echo "syn: extracting the $corner model of $module from $source_run/1_2_yosys.v"
      rm -f "$model"
      if ! AQ_LIBS="$libs" AQ_CORNER="$corner" AQ_NETLIST="$source_run/1_2_yosys.v" \
        AQ_SDC="$source_run/1_synth.sdc" AQ_TOP="$module" AQ_MODEL="$model" \
        sta -no_splash -exit "$root/syn/model.tcl" >"$models/${module}_${corner}.txt" 2>&1 ||
        [ ! -s "$model" ]; then
        echo "syn: model extraction of $module at $corner FAILED, see $models/${module}_${corner}.txt"
        exit 1
      fi
      # Close the area statement, which OpenSTA writes without a semicolon
      sed -i 's/^\(\s*area : [0-9.]*\)\s*$/\1;/' "$model"
      corner_models="$corner_models $model"
    done
    flow+=("AQ_MODELS_${corner}=${corner_models# }")
  done
  flow+=(SYNTH_BLACKBOXES="$blackboxes")
  if [ "$target" = synth ]; then
    target="$work/results/asap7/aquileia/base/1_2_yosys.v"
  fi
fi

# Copy the RTL and the flow settings
# Work in rtl/ and syn/ goes on while a layout runs for hours, so the flow
# reads a copy with the original timestamps, taken when the run starts.
if [ "$step" != pnr-check ]; then
  mkdir -p "$work/syn"
  rm -rf "$work/rtl"
  cp -rp rtl "$work/rtl"
  cp -p syn/config.mk syn/constraint.sdc syn/*.tcl syn/*.sv "$work/syn/"
  dirty=
  if [ -n "$(git status --porcelain -- rtl syn 2>/dev/null | grep -v '^??' || true)" ]; then
    dirty=" with uncommitted changes in rtl/ or syn/"
  fi
  echo "$(git rev-parse --short HEAD 2>/dev/null || echo unknown)$dirty" >"$work/commit.txt"
  echo "syn: copied rtl/ and the flow settings of commit $(cat "$work/commit.txt")"

  # Write the file list without the macro models
  # The macros come from their LEF and Liberty views. The flow passes every
  # cell of ADDITIONAL_LIBS to slang as a blackbox, so rtl/aq_models.f is
  # never read here.
  grep -v '^+define' "rtl/aq_${build}.f" | grep -v '^\s*$' | sed "s|^|$work/|" >"$work/files.txt"
  for extra in ${AQ_EXTRA_FILES:-}; do
    echo "syn: adding $extra, which rtl/aq_${build}.f does not list"
    echo "$work/$extra" >>"$work/files.txt"
  done

  # Add the layout wrapper of a block that has one
  if [ -f "syn/$top.sv" ]; then
    echo "syn: adding the layout wrapper syn/$top.sv"
    echo "$settings/$top.sv" >>"$work/files.txt"
  fi
fi

# Clear the synthesis results of an earlier run
# The flow reruns synthesis only when a source or library is newer than its
# results, so a change to syn/config.mk or to the black boxes would
# otherwise leave the old netlist in place.
if [ "$step" = synth ]; then
  "${flow[@]}" clean_synth >/dev/null
fi

# Run the flow
if [ -n "$target" ]; then
  echo "syn: flow target $target, $top in the $build build, $cores cores, work in $work"
  "${flow[@]}" "$target"
fi

results="$work/results/asap7/aquileia/base"
reports="$work/reports/asap7/aquileia/base"
netlist="$results/1_2_yosys.v"
status=0

# Stop after a short run, which has no layout to check
if [ "$step" = pnr ] && [ "$target" != finish ]; then
  echo "syn: stopped after the flow target $target, so the layout is not checked"
  exit 0
fi

# Check the finished layout
if [ "$step" = pnr ] || [ "$step" = pnr-check ]; then
  if [ ! -f "$results/6_final.odb" ]; then
    echo "syn: no finished layout in $results"
    exit 1
  fi
  echo "syn: checking the layout, log in $work/logs/asap7/aquileia/base/aq_pnr_check.log"
  rm -f "$reports/aq_pnr.txt"
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_check.tcl" RUN_LOG_NAME_STEM=aq_pnr_check \
    AQ_CHECK_FILE="$reports/aq_pnr.txt" >/dev/null || echo "syn: layout check FAILED to run"
  if ! python3 syn/pnr_report.py --runs "$(dirname "$work")" "$build:$top"; then
    status=1
  fi
  exit "$status"
fi

if [ ! -f "$netlist" ]; then
  echo "syn: no netlist at $netlist"
  exit 1
fi

# Time the synthesized netlist at both corners
mkdir -p "$reports"
for corner in WC BC; do
  echo "syn: static timing of $netlist at $corner"
  libs="$("${flow[@]}" -s "print-${corner}_LIB_FILES" 2>/dev/null | sed -n "s/^${corner}_LIB_FILES: //p")"
  if ! AQ_LIBS="$libs" AQ_CORNER="$corner" AQ_NETLIST="$netlist" AQ_SDC="$results/1_synth.sdc" \
    AQ_TOP="$top" sta -no_splash -exit "$root/syn/sta.tcl" >"$reports/aq_sta_${corner}.txt" 2>&1; then
    echo "syn: timing at $corner FAILED, see $reports/aq_sta_${corner}.txt"
    status=1
  fi
  grep '^sta:\|^worst slack\|^tns\|^endpoints\|^reset stage\|^Error' "$reports/aq_sta_${corner}.txt" || true
done
echo "syn: counts in $reports/synth_stat.txt, paths in $reports/aq_sta_WC.txt and aq_sta_BC.txt"
exit "$status"

#!/usr/bin/env bash
# Line, branch and cover-point coverage of the unit and top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=$root/build/coverage
parts=${COVERAGE_PARTS:-}
reuse=${COVERAGE_REUSE:-auto}
unit_jobs=${COVERAGE_UNIT_JOBS:-4}
start=$SECONDS

fail() {
  echo "coverage: $1"
  echo "0 passed, 1 failed"
  exit 1
}

for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || fail "required tool $tool is missing"
done
case $reuse in
  auto | require | never) ;;
  *) fail "COVERAGE_REUSE is $reuse, not auto, require or never" ;;
esac
wrapper=$(python3 scripts/coverage_wrap.py install "$root") || fail "cannot write the Verilator wrapper"
tree=$(python3 scripts/coverage_wrap.py fingerprint "$root") || fail "cannot fingerprint the tree"

# Run every unit bench in the small build, a few at a time
run_unit() {
  local data=$out/data/unit
  local part_start=$SECONDS
  local benches=()
  local script
  local bench
  for script in dv/unit/*/run.sh; do
    benches+=("$(basename "$(dirname "$script")")")
  done

  # Rerun only the named benches, keeping the data and stamp of the others
  if [ -n "${COVERAGE_BENCHES:-}" ]; then
    read -r -a benches <<<"$COVERAGE_BENCHES"
    for bench in "${benches[@]}"; do
      [ -f "dv/unit/$bench/run.sh" ] || fail "there is no unit bench $bench"
      rm -f "$data/unit_${bench}__"*.dat
    done
  else
    rm -rf "$data"
  fi
  rm -rf "$out/unit"
  mkdir -p "$data" "$out/unit"
  echo "coverage: running the unit benches ${benches[*]} with coverage, $unit_jobs at a time"
  for bench in "${benches[@]}"; do
    printf '%s\0' "$bench"
  done | PATH="$(dirname "$wrapper"):$PATH" VERILATOR=$wrapper BUILDS=small ACCESS_BUILDS=small \
    RA_BUILDS=small REPAIR_BUILDS=small SCHED_BUILDS=small xargs -0 -n 1 -P "$unit_jobs" bash -c '
      bench=$1
      log='"$out"'/unit/$bench.log
      begin=$SECONDS
      if AQ_COVERAGE_NAME=unit_$bench bash dv/unit/$bench/run.sh >"$log" 2>&1; then
        echo pass >'"$out"'/unit/$bench.status
      else
        echo fail >'"$out"'/unit/$bench.status
      fi
      echo "coverage: unit_$bench $(cat '"$out"'/unit/$bench.status) in $((SECONDS - begin)) s"
    ' _

  # Record the results; a partial rerun keeps the tree of the run it completes
  local statuses=()
  for bench in "${benches[@]}"; do
    statuses+=("unit_$bench=$(cat "$out/unit/$bench.status" 2>/dev/null || echo missing)")
    if [ "$(cat "$out/unit/$bench.status" 2>/dev/null)" != pass ]; then
      echo "coverage: unit_$bench FAILED under coverage, see $out/unit/$bench.log"
    fi
  done
  if [ -n "${COVERAGE_BENCHES:-}" ]; then
    python3 scripts/coverage_wrap.py stamp "$root" unit keep "" "${statuses[@]}"
  else
    python3 scripts/coverage_wrap.py stamp "$root" unit "$tree" "" "${statuses[@]}"
  fi
  echo "coverage: unit benches took $((SECONDS - part_start)) s"
}

# Run the top-level suite of the small build from one coverage build
run_top() {
  local data=$out/data/top
  local part_start=$SECONDS
  local status=pass
  local incomplete=""
  [ -n "${TOP_TESTS:-}" ] && incomplete="TOP_TESTS was set to $TOP_TESTS"
  rm -rf "$data"
  mkdir -p "$data"
  echo "coverage: running the small build's top-level tests with coverage"
  PATH="$(dirname "$wrapper"):$PATH" AQ_COVERAGE_NAME=top BUILDS=small bash dv/top/run.sh \
    >"$out/top.log" 2>&1 || status=fail
  grep -E "^top: " "$out/top.log" | grep -vE " passed \([0-9]+ s\)$" | sed 's/^/coverage: /'
  if [ "$status" != pass ]; then
    echo "coverage: the top-level suite FAILED under coverage, see $out/top.log"
  fi
  python3 scripts/coverage_wrap.py stamp "$root" top "$tree" "$incomplete" "top=$status"
  echo "coverage: top-level tests took $((SECONDS - part_start)) s"
}

# Choose the parts to run: the named ones, or those without data from this tree
mkdir -p "$out"
if [ -n "$parts" ]; then
  for part in $parts; do
    case $part in
      unit | top) ;;
      *) fail "unknown part $part" ;;
    esac
  done
else
  for part in unit top; do
    [ "$reuse" = never ] && parts="$parts $part" && continue
    if python3 scripts/coverage_wrap.py check "$root" "$part" >"$out/$part.check"; then
      echo "coverage: using the $part data that make test or an earlier make coverage left"
      continue
    fi
    cat "$out/$part.check"
    if [ "$reuse" = require ]; then
      fail "COVERAGE_REUSE=require and the $part part has no usable data from this tree"
    fi
    echo "coverage: running the $part part again"
    parts="$parts $part"
  done
fi
for part in $parts; do
  case $part in
    unit) run_unit ;;
    top) run_top ;;
  esac
done

# Check that both parts hold data of this tree from passing runs
for part in unit top; do
  python3 scripts/coverage_wrap.py check "$root" "$part" || fail "the $part part cannot be used"
done

# Merge the data of both parts
files=()
for part in unit top; do
  mapfile -t found < <(find "$out/data/$part" -name '*.dat' -size +0 2>/dev/null | sort)
  [ "${#found[@]}" -gt 0 ] || fail "no $part coverage data in $out/data/$part"
  echo "coverage: $part part gave ${#found[@]} data files"
  files+=("${found[@]}")
done
if ! verilator_coverage -write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  fail "merging FAILED, see $out/merge.log"
fi
python3 scripts/coverage_report.py "$out/merged.dat" | tee "$out/report.txt"
report_rc=${PIPESTATUS[0]}
echo "coverage: finished in $((SECONDS - start)) s"
[ "$report_rc" -eq 0 ]

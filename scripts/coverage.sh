#!/usr/bin/env bash
# Line, branch and cover-point coverage of the unit and top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=$root/build/coverage
bin=$out/bin
export VERILATOR=$bin/verilator
parts=${COVERAGE_PARTS:-"unit top"}
unit_jobs=${COVERAGE_UNIT_JOBS:-4}
start=$SECONDS

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "coverage: required tool $tool is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
real_verilator=$(command -v verilator)
mkdir -p "$bin"

# Wrap Verilator so that every bench is built with coverage and its cover modules, and so that
# every run writes its own data file instead of overwriting ./coverage.dat
write_wrapper() {
  local data=$1
  cat >"$bin/verilator" <<EOF
#!/usr/bin/env bash
exec python3 "$root/scripts/coverage_wrap.py" "$real_verilator" "$root" "$data" "\$@"
EOF
  chmod +x "$bin/verilator"
}

# Every unit bench in the small build, a few at a time, each from its own build folder
run_unit() {
  local data=$out/data/unit
  local part_start=$SECONDS
  local benches=()
  local script
  local bench
  for script in dv/unit/*/run.sh; do
    benches+=("$(basename "$(dirname "$script")")")
  done
  # Rerun only the named benches, keeping the data of the others
  if [ -n "${COVERAGE_BENCHES:-}" ]; then
    read -r -a benches <<<"$COVERAGE_BENCHES"
    for bench in "${benches[@]}"; do
      rm -f "$data/build_${bench}_"*.dat "$out/unit/$bench.status"
    done
  else
    rm -rf "$data" "$out/unit"
  fi
  mkdir -p "$data" "$out/unit"
  write_wrapper "$data"
  echo "coverage: running the unit benches ${benches[*]} with coverage, $unit_jobs at a time"
  for bench in "${benches[@]}"; do
    printf '%s\0' "dv/unit/$bench/run.sh"
  done | PATH="$bin:$PATH" BUILDS=small ACCESS_BUILDS=small RA_BUILDS=small \
    REPAIR_BUILDS=small SCHED_BUILDS=small xargs -0 -n 1 -P "$unit_jobs" bash -c '
      bench=$(basename "$(dirname "$1")")
      log='"$out"'/unit/$bench.log
      begin=$SECONDS
      if bash "$1" >"$log" 2>&1; then
        echo pass >'"$out"'/unit/$bench.status
      else
        echo fail >'"$out"'/unit/$bench.status
      fi
      echo "coverage: unit_$bench $(cat '"$out"'/unit/$bench.status) in $((SECONDS - begin)) s"
    ' _
  local failed=0
  for bench in "${benches[@]}"; do
    if [ "$(cat "$out/unit/$bench.status" 2>/dev/null)" != pass ]; then
      echo "coverage: unit_$bench FAILED under coverage, see $out/unit/$bench.log"
      failed=1
    fi
  done
  echo "coverage: unit benches took $((SECONDS - part_start)) s"
  return "$failed"
}

# The top-level suite of the small build, from one coverage build
run_top() {
  local data=$out/data/top
  local part_start=$SECONDS
  rm -rf "$data"
  mkdir -p "$data"
  write_wrapper "$data"
  echo "coverage: running the small build's top-level tests with coverage"
  PATH="$bin:$PATH" BUILDS=small bash dv/top/run.sh >"$out/top.log" 2>&1
  local status=$?
  grep -E "^top: " "$out/top.log" | grep -vE " passed \([0-9]+ s\)$" | sed 's/^/coverage: /'
  if [ "$status" -ne 0 ]; then
    echo "coverage: the top-level suite FAILED under coverage, see $out/top.log"
  fi
  echo "coverage: top-level tests took $((SECONDS - part_start)) s"
  return "$status"
}

tests_rc=0
for part in $parts; do
  case $part in
    unit) run_unit || tests_rc=1 ;;
    top) run_top || tests_rc=1 ;;
    *)
      echo "coverage: unknown part $part"
      tests_rc=1
      ;;
  esac
done

# Merge the data of both parts; a part without data fails the run
files=()
for part in unit top; do
  mapfile -t found < <(find "$out/data/$part" -name '*.dat' -size +0 2>/dev/null | sort)
  if [ "${#found[@]}" -eq 0 ]; then
    echo "coverage: no $part coverage data in $out/data/$part"
    echo "0 passed, 1 failed"
    exit 1
  fi
  echo "coverage: $part part gave ${#found[@]} data files"
  files+=("${found[@]}")
done
if ! verilator_coverage -write "$out/merged.dat" "${files[@]}" >"$out/merge.log" 2>&1; then
  echo "coverage: merging FAILED, see $out/merge.log"
  echo "0 passed, 1 failed"
  exit 1
fi
python3 scripts/coverage_report.py "$out/merged.dat" | tee "$out/report.txt"
report_rc=${PIPESTATUS[0]}
echo "coverage: finished in $((SECONDS - start)) s"
[ "$tests_rc" -eq 0 ] && [ "$report_rc" -eq 0 ]

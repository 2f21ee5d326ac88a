#!/usr/bin/env bash
# Line, branch and cover-point coverage of the unit and top-level tests
set -uo pipefail
cd "$(dirname "$0")/.."
root=$(pwd)
out=$root/build/coverage
data=$out/data
bin=$out/bin
start=$SECONDS

for tool in verilator verilator_coverage python3; do
  if ! command -v "$tool" >/dev/null; then
    echo "coverage: required tool $tool is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
real_verilator=$(command -v verilator)

rm -rf "$out"
mkdir -p "$data" "$bin"

# Wrap Verilator so that every bench is built with coverage and its cover modules, and so that
# every run writes its own data file instead of overwriting ./coverage.dat
cat >"$bin/verilator" <<EOF
#!/usr/bin/env bash
exec python3 "$root/scripts/coverage_wrap.py" "$real_verilator" "$root" "$data" "\$@"
EOF
chmod +x "$bin/verilator"

# Run the whole test suite through the wrapper
echo "coverage: running the unit benches and the top-level tests with coverage"
PATH="$bin:$PATH" VERILATOR="$bin/verilator" bash dv/run_tests.sh \
  >"$out/tests.log" 2>&1
tests_rc=$?
grep -E "^test: " "$out/tests.log" | grep -E "finished|FAILED|known" | sed 's/^/coverage: /'
if [ "$tests_rc" -ne 0 ]; then
  echo "coverage: the test suite failed under coverage, see $out/tests.log"
fi

# Merge every run and report
mapfile -t files < <(find "$data" -name '*.dat' -size +0 | sort)
echo "coverage: merging ${#files[@]} data files"
if [ "${#files[@]}" -eq 0 ] || ! verilator_coverage -write "$out/merged.dat" "${files[@]}" \
  >"$out/merge.log" 2>&1; then
  echo "coverage: merging FAILED, see $out/merge.log"
  echo "0 passed, 1 failed"
  exit 1
fi
python3 scripts/coverage_report.py "$out/merged.dat" | tee "$out/report.txt"
report_rc=${PIPESTATUS[0]}
echo "coverage: finished in $((SECONDS - start)) s"
[ "$tests_rc" -eq 0 ] && [ "$report_rc" -eq 0 ]

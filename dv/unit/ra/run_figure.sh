#!/usr/bin/env bash
# Analyzer figure over all 10,000 seeded maps
set -u
cd "$(dirname "$0")/../../.."

mkdir -p build/ra/figure build/ra/budget
filter='^(run:|tb_ra:|compare: [0-9]+ of|compare: kind|compare: repairable|compare: minimum|compare: node|[0-9]+ passed)'

# Run every kind of map with the product's node budget
echo "run_figure: 10,000 seeded maps, large build"
RA_MAPS=10000 RA_BUILDS=large RA_DIR=build/ra/figure bash dv/unit/ra/run.sh 2>&1 |
  tee build/ra/figure.log |
  grep --line-buffered -E "$filter"
status=${PIPESTATUS[0]}

# Run the deep-search maps again with a budget they exceed
echo "run_figure: 1,000 deep-search maps with a node budget of 256, large build"
RA_MAPS=1000 RA_BUILDS=large RA_KINDS=deepsearch RA_NO_DIRECTED=1 RA_BUDGET=256 \
  RA_DIR=build/ra/budget bash dv/unit/ra/run.sh 2>&1 |
  tee build/ra/budget.log |
  grep --line-buffered -E "$filter"
[ "${PIPESTATUS[0]}" -eq 0 ] || status=1

[ "$status" -eq 0 ] || echo "run_figure: FAILED, logs in build/ra/figure.log and build/ra/budget.log"
exit "$status"

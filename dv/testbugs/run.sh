#!/bin/bash
# Deliberate test bugs
set -u
cd "$(dirname "$0")/../.."
root=$PWD

# Run every patch in dv/testbugs unless names are given
if [ $# -gt 0 ]; then
  names=("$@")
else
  names=()
  for patch in dv/testbugs/*.patch; do
    names+=("$(basename "$patch" .patch)")
  done
fi

# A test whose bug is caught must end with its own FAIL line, or a bench with a result line that
# counts failed tests. An RTL assertion, a build error or a wall-clock time-out ends the run
# without one and proves nothing.
caught=()
missed=()
undecided=()
for name in "${names[@]}"; do
  patch=dv/testbugs/$name.patch
  copy=build/testbugs/$name
  start=$SECONDS
  if [ ! -f "$patch" ]; then
    echo "testbugs: $name: $patch is missing"
    undecided+=("$name")
    continue
  fi

  # Copy the repository without its build products
  echo "testbugs: $name: copying the repository into $copy"
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -

  # Apply the bug to the copy alone
  # Fuzz is turned off, because a hunk whose neighbouring lines have changed could otherwise
  # land on the wrong line.
  echo "testbugs: $name: applying $patch"
  if ! patch -d "$copy" -p1 --quiet --fuzz=0 --no-backup-if-mismatch <"$patch"; then
    echo "testbugs: $name: the patch does not apply without fuzz"
    undecided+=("$name")
    continue
  fi

  # Run a unit bench (unit_<bench> or unit_<bench>_<bug>) in its small build, or one
  # top-level test
  if [[ $name == unit_* ]]; then
    bench=${name#unit_}
    while [ ! -d "dv/unit/$bench" ] && [[ $bench == *_* ]]; do
      bench=${bench%_*}
    done
    echo "testbugs: $name: building and running the $bench bench, log $copy/run.log"
    (cd "$copy" && BUILDS=small SCHED_BUILDS=small REPAIR_BUILDS=small ACCESS_BUILDS=small \
      "dv/unit/$bench/run.sh") >"$copy/run.log" 2>&1
    log=$copy/run.log
    failed_line="^[0-9]+ passed, [1-9][0-9]* failed"
    passed_line="^[0-9]+ passed, 0 failed"
    error_line="^ *FAIL"
  else
    # Run the test named by a "Test:" line above the diff, or the test of the patch's name
    test=$(sed -n '/^--- /q; s/^Test: *//p' "$patch" | head -1)
    test=${test:-$name}
    echo "testbugs: $name: building the small build and running $test, log $copy/run.log"
    (cd "$copy" && BUILDS=small TOP_TESTS=$test BUILD_JOBS=${BUILD_JOBS:-2} TOP_JOBS=1 \
      TOP_OPT=${TOP_OPT:--O0} dv/top/run.sh) >"$copy/run.log" 2>&1
    log=$copy/build/top_small/$test.log
    failed_line="^FAIL $test \("
    passed_line="^1 passed, 0 failed"
    error_line="^ERROR \["
  fi
  elapsed=$((SECONDS - start))

  # Decide from the test's own verdict
  if [ -f "$log" ] && grep -qE "$failed_line" "$log"; then
    echo "testbugs: $name: caught, the test failed as required ($elapsed s)"
    # Show the test's own failed checks, else the model messages before them
    if grep -qE "$error_line" "$log"; then
      grep -E "$error_line" "$log" | head -3 | sed "s/^/testbugs: $name:   /"
    else
      grep "^ERROR" "$log" | head -3 | sed "s/^/testbugs: $name:   /"
    fi
    caught+=("$name")
  elif [ -f "$log" ] && grep -qE "$passed_line" "$log"; then
    echo "testbugs: $name: NOT CAUGHT, the test passed with its bug ($elapsed s)"
    missed+=("$name")
  else
    echo "testbugs: $name: no verdict of the test ($elapsed s), see $copy/run.log"
    grep -hE "%Error|%Fatal|FAILED|error:" "$copy/run.log" "$log" 2>/dev/null | head -5 |
      sed "s/^/testbugs: $name:   /"
    undecided+=("$name")
  fi

  # Run each proof named by a "Proof:" line above the diff. Only a proof that
  # ends FAIL catches the bug, and an error, an undecided task or a time-out
  # gives no verdict.
  for proof in $(sed -n '/^--- /q; s/^Proof: *//p' "$patch"); do
    work=$copy/build/formal/$proof
    mkdir -p "$work"
    echo "testbugs: $name: proving $proof on the copy, log $work/sby.log"
    start=$SECONDS
    (cd "$copy/formal" && timeout "${PROOF_TIMEOUT:-900}" \
      sby -f --prefix "../build/formal/$proof/$proof" "$proof.sby") >"$work/sby.log" 2>&1
    rc=$?
    elapsed=$((SECONDS - start))
    verdicts=$(grep -E "DONE \(" "$work/sby.log" | sed -E 's/.*DONE \(([A-Z]*).*/\1/' | sort -u)
    if [ "$rc" -ne 124 ] && [ "$verdicts" = FAIL ]; then
      echo "testbugs: $name: caught by $proof, the proof failed as required ($elapsed s)"
      grep -E "Assert failed|failed assertion" "$work/sby.log" | head -3 | sed "s/^/testbugs: $name:   /"
      caught+=("$name:$proof")
    elif [ "$rc" -eq 0 ] && [ "$verdicts" = PASS ]; then
      echo "testbugs: $name: NOT CAUGHT, $proof passed with the bug ($elapsed s)"
      missed+=("$name:$proof")
    else
      echo "testbugs: $name: no verdict of $proof (sby exit $rc, $elapsed s), see $work/sby.log"
      undecided+=("$name:$proof")
    fi
  done
done

echo "testbugs: caught: ${caught[*]:-none}"
[ ${#missed[@]} -gt 0 ] && echo "testbugs: not caught: ${missed[*]}"
[ ${#undecided[@]} -gt 0 ] && echo "testbugs: no verdict: ${undecided[*]}"
[ ${#missed[@]} -eq 0 ] && [ ${#undecided[@]} -eq 0 ]

#!/usr/bin/env bash
# Run lint, elab, test, coverage, formal and mutants, and print one closing count over all of them.
set -uo pipefail
build=${BUILD:-build}
mkdir -p "$build"
passed=0
failed=0

# A stage that has no count of its own counts as one check
stage() {
  local name=$1
  shift
  if "$@"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name"
    failed=$((failed + 1))
  fi
}

# A stage with its own closing count adds that count
counted() {
  local name=$1
  shift
  local out=$build/ci_$name.log
  "$@" 2>&1 | tee "$out"
  local status=${PIPESTATUS[0]}
  local last
  last=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out" | tail -n 1)
  if [[ $last =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
    if [ "$status" -ne 0 ] && [ "${BASH_REMATCH[2]}" -eq 0 ]; then
      echo "FAIL $name: exit $status with no failed test"
      failed=$((failed + 1))
    fi
  else
    echo "FAIL $name: no closing count"
    failed=$((failed + 1))
  fi
}

stage lint make --no-print-directory BUILD="$build" lint
stage elab make --no-print-directory BUILD="$build" elab
export COVERAGE=1
counted test make --no-print-directory BUILD="$build" test
unset COVERAGE
counted coverage make --no-print-directory BUILD="$build" coverage
counted formal make --no-print-directory BUILD="$build" formal
counted mutants make --no-print-directory BUILD="$build" mutants

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

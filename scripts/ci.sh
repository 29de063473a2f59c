#!/usr/bin/env bash
# Run lint, elab, test, coverage, formal and mutants, and print one closing count over all of them.
set -uo pipefail
SECONDS=0
build=${BUILD:-build}
mkdir -p "$build"
passed=0
failed=0
declare -A pid status

# A background stage leaves its log, its exit status and its times. A stage
# that leaves no status crashed. Lint, elaboration and the proofs need no
# testbench, so they run beside the test stage's builds.
start() {
  local name=$1
  shift
  rm -f "$build/ci_$name.status" "$build/ci_$name.time"
  (
    SECONDS=0
    "$@" > "$build/ci_$name.log" 2>&1
    echo $? > "$build/ci_$name.status"
    wall=$SECONDS
    times > "$build/ci_$name.time"
    echo "$wall" >> "$build/ci_$name.time"
  ) &
  pid[$name]=$!
}

# Print a background stage's log, its wall time and the CPU time (user and
# system) of its processes
finish() {
  local name=$1
  wait "${pid[$name]}"
  cat "$build/ci_$name.log" 2> /dev/null
  status[$name]=$(cat "$build/ci_$name.status" 2> /dev/null || echo none)
  if [ -f "$build/ci_$name.time" ]; then
    awk -v name="$name" '
      NR == 2 {
        for (i = 1; i <= 2; i++) {
          split($i, part, "m")
          cpu += part[1] * 60 + part[2]
        }
      }
      NR == 3 { printf "time %s: %d s wall, %d s CPU\n", name, $1, cpu }
    ' "$build/ci_$name.time"
  fi
}

# A stage that has no count of its own counts as one check
stage() {
  local name=$1
  finish "$name"
  if [ "${status[$name]}" = 0 ]; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    echo "FAIL $name: exit status ${status[$name]}"
    failed=$((failed + 1))
  fi
}

# A stage with its own closing count adds that count
counted() {
  local name=$1
  local out=$build/ci_$name.log
  local last
  last=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$out" 2> /dev/null | tail -n 1)
  if [[ $last =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
    if [ "${status[$name]}" != 0 ] && [ "${BASH_REMATCH[2]}" -eq 0 ]; then
      echo "FAIL $name: exit status ${status[$name]} with no failed test"
      failed=$((failed + 1))
    fi
  else
    echo "FAIL $name: no closing count"
    failed=$((failed + 1))
  fi
}

# A foreground stage shows its output as it runs
run() {
  local name=$1
  shift
  "$@" 2>&1 | tee "$build/ci_$name.log"
  status[$name]=${PIPESTATUS[0]}
}

# The test stage's system builds are done when each build folder holds its status
builds_done() {
  local folder found=0
  for folder in "$build"/tb/s*/; do
    [ -d "$folder" ] || continue
    [ -f "$folder/build.status" ] || return 1
    found=1
  done
  [ $found = 1 ]
}

start lint make --no-print-directory BUILD="$build" lint
start elab make --no-print-directory BUILD="$build" elab
start formal make --no-print-directory BUILD="$build" formal
rm -f "$build"/tb/s*/build.status
COVERAGE=1 start test make --no-print-directory BUILD="$build" test

# The mutants start once the test stage's system builds are done, so that they
# share the cores with its tests and not with its builds.
while kill -0 "${pid[test]}" 2> /dev/null && ! builds_done; do
  sleep 5
done
start mutants make --no-print-directory BUILD="$build" mutants

stage lint
stage elab
finish test
counted test
run coverage make --no-print-directory BUILD="$build" coverage
counted coverage
finish formal
counted formal
finish mutants
counted mutants

# Every stage has been waited for, so the children's times cover the whole run.
# A pipe would run times in a subshell that has no children.
times > "$build/ci_total.time"
awk -v wall=$SECONDS '
  NR == 2 {
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      cpu += part[1] * 60 + part[2]
    }
    printf "time total: %d s wall, %d s CPU\n", wall, cpu
  }' "$build/ci_total.time"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

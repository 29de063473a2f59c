#!/usr/bin/env bash
# Run every unit and top-level test and print one closing count.
# A test named in dv/tests/cases/known_failures.txt that fails is reported as a
# known failure and does not count as failed; one that passes counts as passed.
set -uo pipefail
build=${1:-build}
mkdir -p "$build/test"
export OBJCACHE=${OBJCACHE:-$(command -v ccache || true)}
log=$build/test/results.txt
: > "$log"
known=dv/tests/cases/known_failures.txt

# Each runner prints PASS/FAIL lines and a closing count; a runner that cannot
# run, or whose closing count does not match its lines, is one failure.
run() {
  local name=$1
  shift
  local out=$build/test/$name.log
  "$@" > "$out" 2>&1
  local status=$?
  grep -E '^(PASS|FAIL) ' "$out" | sed "s/^/[$name] /" >> "$log"
  local passed failed lines
  passed=$(grep -cE '^PASS ' "$out")
  failed=$(grep -cE '^FAIL ' "$out")
  lines=$(tail -n 1 "$out")
  if ! [[ $lines =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]] ||
    [ "${BASH_REMATCH[1]}" != "$passed" ] || [ "${BASH_REMATCH[2]}" != "$failed" ] ||
    { [ "$failed" -eq 0 ] && [ $status -ne 0 ]; }; then
    echo "[$name] FAIL runner: exit $status, closing line '$lines', see $out" >> "$log"
  fi
}

# The unit tests build and run beside the system testbench builds. The four
# system builds share the cores, a quarter each.
source "$(dirname "$0")/build_slot.sh"
cores=$(nproc)
jobs=${JOBS:-$(build_jobs)}
(
  run alu bash dv/unit/alu/run.sh "$build/unit/alu"
  run tally env JOBS="$jobs" bash dv/unit/tally/run.sh "$build/unit/tally"
  for unit in ioshim arb arb_banks xmsg xmsg8 topology far far_reject reg group group4 csr csr8; do
    run "unit_$unit" env JOBS="$jobs" bash dv/unit/run_unit.sh "$unit" "$build/unit/$unit"
  done
  run unit_reg_macro env JOBS="$jobs" UNIT_MACROS=1 bash dv/unit/run_unit.sh reg "$build/unit/reg_macro"
) &
units=$!
run system env BUILD_DIR="$build/tb" JOBS="$jobs" TEST_JOBS="${TEST_JOBS:-$cores}" bash dv/run_tests.sh
wait "$units"

passed=0
failed=0
known_failed=0
while IFS= read -r line; do
  echo "$line"
  case "$line" in
    *"] PASS "*) passed=$((passed + 1)) ;;
    *"] FAIL "*)
      name=$(sed -E 's/^\[[^]]*\] FAIL ([^: ]+).*/\1/' <<< "$line")
      if [ -f "$known" ] && grep -qE "^$name( |$)" "$known"; then
        known_failed=$((known_failed + 1))
      else
        failed=$((failed + 1))
      fi
      ;;
  esac
done < "$log"
echo "$known_failed known failures (doc/known_issues.rst)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

#!/usr/bin/env bash
# Build the system testbench at 2 and 4 sockets and run a test list.
# Usage: dv/run_tests.sh [test list]
# Environment: BUILD_DIR (default build/tb), SOCKETS (default "2 4"), JOBS, TEST_JOBS, TEST_TIMEOUT,
# COVERAGE (1 builds with line, branch and cover-point coverage and keeps one data file per test)
set -u

repo="$(cd "$(dirname "$0")/.." && pwd)"
list="${1:-$repo/dv/tests/cases/system.list}"
build="${BUILD_DIR:-$repo/build/tb}"
jobs="${JOBS:-4}"
test_jobs="${TEST_JOBS:-1}"
timeout_s="${TEST_TIMEOUT:-120}"
mkdir -p "$build/coverage"
build="$(cd "$build" && pwd)"

passed=0
failed=0
declare -A built

# BUILD
# A socket field such as 2:far_off names a variant with one parameter changed.
variant_params() {
  case "$1" in
    "") ;;
    far_off) echo "-GFAR_ENABLE=0" ;;
    *) return 1 ;;
  esac
}

coverage=()
[[ "${COVERAGE:-0}" == 1 ]] && coverage=(--coverage-line --coverage-user)

build_one() {
  local config="$1"
  local sockets="${config%%:*}"
  local variant=""
  [[ "$config" == *:* ]] && variant="${config#*:}"
  local out="$build/s${config/:/_}"
  local params
  local checkers=()
  if ! params="$(variant_params "$variant")"; then
    echo "unknown build variant $variant" > "$out.error"
    return 1
  fi
  if compgen -G "$repo/dv/chk/*.sv" > /dev/null; then
    checkers=("$repo"/dv/chk/*.sv)
  fi
  mkdir -p "$out"
  # shellcheck disable=SC2086
  (cd "$repo" && verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 -j "$jobs" --x-assign unique --x-initial unique \
      -GNUM_SOCKETS="$sockets" $params "${coverage[@]}" --top-module tb_top \
      -Irtl -Idv/tb -Idv/unit/far \
      -F "${PLS_RTL:-$repo/rtl}/pls.f" "${checkers[@]}" -f dv/tb/tb.f \
      --Mdir "$out" -o tb_top) > "$out/build.log" 2>&1
}

# One build per socket count and variant that the list uses, all at once.
declare -A build_pid
configs=()
while read -r name sockets seed extra; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  [[ " ${SOCKETS:-2 4} " == *" ${sockets%%:*} "* ]] || continue
  [[ " ${configs[*]} " == *" $sockets "* ]] || configs+=("$sockets")
done < "$list"
for config in "${configs[@]}"; do
  build_one "$config" &
  build_pid[$config]=$!
done
for config in "${configs[@]}"; do
  if wait "${build_pid[$config]}"; then
    built[$config]=1
  else
    built[$config]=0
    echo "build $config failed, see $build/s${config/:/_}/build.log" >&2
  fi
done

# RUN
# Each test writes its verdict to a file, and the verdicts are printed in list order.
run_one() {
  local label="$1" sockets="$2" seed="$3" name="$4" extra="$5"
  local log="$build/$label.log"
  local status reason
  local data=()
  [[ "${COVERAGE:-0}" == 1 ]] && data=(+verilator+coverage+file+"$build/coverage/$label.dat")
  # shellcheck disable=SC2086
  timeout "$timeout_s" "$build/s${sockets/:/_}/tb_top" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +seed="$seed" +test="$name" ${extra:-} "${data[@]}" > "$log" 2>&1
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "FAIL $label: timed out after ${timeout_s}s"
  elif grep -q "^TEST PASSED" "$log" && ! grep -q "%Error\|ERROR:" "$log" && [[ $status -eq 0 ]]; then
    echo "PASS $label"
  else
    reason="$(grep -m1 "^TEST FAILED" "$log" | sed 's/^TEST FAILED [^:]*: //')"
    [[ -z "$reason" ]] && reason="$(grep -m1 "%Error\|ERROR:" "$log")"
    [[ -z "$reason" ]] && reason="exit status $status, no result line"
    echo "FAIL $label: $reason"
  fi > "$build/$label.result"
}

labels=()
while read -r name sockets seed extra; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  label="$name.s${sockets/:/.}.seed$seed"
  labels+=("$label")
  if [[ "${built[$sockets]:-0}" != 1 ]]; then
    echo "FAIL $label: testbench did not build for $sockets" > "$build/$label.result"
    continue
  fi
  while [[ $(jobs -rp | wc -l) -ge $test_jobs ]]; do
    wait -n
  done
  run_one "$label" "$sockets" "$seed" "$name" "${extra:-}" &
done < "$list"
wait

for label in "${labels[@]}"; do
  result="$(cat "$build/$label.result")"
  echo "$result"
  if [[ "$result" == PASS* ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

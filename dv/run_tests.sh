#!/usr/bin/env bash
# Build the system testbench at 2 and 4 sockets and run a test list.
# Usage: dv/run_tests.sh [test list]
# Environment: BUILD_DIR (default build/tb), SOCKETS (default "2 4"), JOBS, TEST_JOBS, TEST_TIMEOUT,
# COVERAGE (1 instruments the RTL of the plain two-socket build and keeps one data file per test),
# OPT_FAST (the compiler's optimization of the testbench's hot code for every build),
# TB_CXX (the C++ compiler of the builds, default clang++-14),
# TB_DIR (run the testbenches already built there instead of building), PLUSARGS (added to every test)
# A list line may name a build variant after its socket count, as in 4:reg_off,
# and a longer time limit in seconds as the option +time_limit=N. The variant
# groups straps the copies as two groups (4:groups, or 8:groups with the
# eight-socket define).
set -u

repo="$(cd "$(dirname "$0")/.." && pwd)"
list="${1:-$repo/dv/tests/cases/system.list}"
build="${BUILD_DIR:-$repo/build/tb}"
jobs="${JOBS:-4}"
test_jobs="${TEST_JOBS:-1}"
timeout_s="${TEST_TIMEOUT:-600}"
mkdir -p "$build/coverage"
build="$(cd "$build" && pwd)"
testbenches="$(cd "${TB_DIR:-$build}" && pwd)"

passed=0
failed=0
declare -A built

# BUILD
# Coverage is collected on the plain two-socket build only, because the
# instrumented four-socket build takes several times as long to compile.
coverage_target=2
covered() {
  [[ "${COVERAGE:-0}" == 1 && "$1" == "$coverage_target" ]]
}

source "$repo/scripts/build_slot.sh"

# Clang compiles the generated model in about half the processor time of GCC.
# It is slower than GCC on the testbench's coroutines, but those are a few
# percent of the code. Clang 14 needs C++20 for them, and it does not know
# some of GCC's warning options in Verilator's flags.
cxx="${TB_CXX:-clang++-14}"
compiler=(CXX="$cxx" LINK="$cxx")
if [[ "$cxx" == *clang* ]]; then
  compiler+=(CFG_CXXFLAGS_STD=-std=gnu++20 CFG_CXXFLAGS_COROUTINES= "USER_CPPFLAGS=-Wno-unknown-warning-option -Wno-parentheses-equality")
fi

# One build per socket count and variant named in the list
build_one() {
  local target="$1"
  local sockets="${target%%:*}"
  local variant=""
  local options=()
  local out="$build/s${target/:/_}"
  local opt_fast="${OPT_FAST:-${opt_default[$target]}}"
  local checkers=()
  local coverage=()
  covered "$target" && coverage=(--coverage-line --coverage-user "$repo/dv/tb/coverage.vlt")
  [[ "$target" == *:* ]] && variant="${target#*:}"
  case "$variant" in
    "") ;;
    far_off) options+=(-GFAR_ENABLE=0) ;;
    reg_off) options+=(-GREG_ENABLE=0) ;;
    groups) options+=(+define+TB_GROUPS) ;;
    *)
      echo "unknown build variant $variant" >&2
      return 1
      ;;
  esac
  [[ "$sockets" -gt 4 ]] && options+=(+define+PLS_MAX_SOCKETS=8)
  if compgen -G "$repo/dv/chk/*.sv" > /dev/null; then
    checkers=("$repo"/dv/chk/*.sv)
  fi
  mkdir -p "$out"
  if ! command -v "$cxx" > /dev/null; then
    echo "the C++ compiler $cxx is not on PATH" > "$out/build.log"
    return 1
  fi
  take_slot
  # Verilator writes the model and exits before the C++ compile, so its own
  # process does not hold about 1 GB for the length of the build.
  (cd "$repo" && verilator --cc --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style \
      -O2 -j "$jobs" --output-groups $((jobs * 6)) --x-assign unique --x-initial unique \
      -GNUM_SOCKETS="$sockets" "${options[@]}" "${coverage[@]}" --top-module tb_top \
      -Irtl -Idv/tb -Idv/unit/far \
      -F "${PLS_RTL:-$repo/rtl}/pls.f" "${checkers[@]}" -f dv/tb/tb.f \
      --Mdir "$out" -o tb_top &&
    make -C "$out" -f Vtb_top.mk -j "$jobs" OPT_FAST="$opt_fast" "${compiler[@]}") > "$out/build.log" 2>&1
}

targets=()
declare -A test_count
while read -r name target _; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  [[ " ${SOCKETS:-2 4} " == *" ${target%%:*} "* ]] || continue
  [[ " ${targets[*]} " == *" $target "* ]] || targets+=("$target")
  test_count[$target]=$((${test_count[$target]:-0} + 1))
done < "$list"

# A build for at most four tests compiles at -O1, which takes about three
# quarters of the compile time of -Os. The tests then run up to 1.5 times
# slower, which only pays off on a few tests.
declare -A opt_default
for target in "${targets[@]}"; do
  opt_default[$target]=-Os
  [[ ${test_count[$target]} -le 4 ]] && opt_default[$target]=-O1
done

# Processor time of a shell's finished children, from what times wrote to a
# file. Piped, times would run in a subshell and see no children.
children_cpu() {
  awk 'NR == 2 {
    for (i = 1; i <= 2; i++) {
      split($i, part, "m")
      cpu += part[1] * 60 + part[2]
    }
    printf "%.0f", cpu
  }' "$1"
}

# Each build leaves its exit status in its folder, so that its tests can start
# while the other builds go on.
declare -A build_pid
for target in "${targets[@]}"; do
  [[ -n "${TB_DIR:-}" ]] && break
  out="$build/s${target/:/_}"
  rm -f "$out/build.status"
  (
    SECONDS=0
    build_one "$target"
    status=$?
    times > "$out/build.times"
    echo "build $SECONDS s wall, $(children_cpu "$out/build.times") s CPU" > "$out/build.time"
    echo $status > "$out/build.status"
  ) &
  build_pid[$target]=$!
done

# RUN
# Each test writes its verdict to a file, and the verdicts are printed in list order.
run_one() {
  local label="$1" sockets="$2" seed="$3" name="$4" extra="$5"
  local log="$build/$label.log"
  local status reason
  local limit="$timeout_s"
  [[ "$extra" =~ \+time_limit=([0-9]+) ]] && limit="${BASH_REMATCH[1]}"
  local data=()
  covered "$sockets" && data=(+verilator+coverage+file+"$build/coverage/$label.dat")
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "$limit" "$testbenches/s${sockets/:/_}/tb_top" +verilator+rand+reset+2 \
      +verilator+seed+"$seed" +seed="$seed" +test="$name" ${extra:-} ${PLUSARGS:-} "${data[@]}" > "$log" 2>&1
  status=$?
  times > "$build/$label.times"
  echo "$label $((SECONDS - start)) s wall, $(children_cpu "$build/$label.times") s CPU" > "$build/$label.time"
  if [[ $status -eq 124 ]]; then
    echo "FAIL $label: timed out after ${limit}s"
  elif grep -q "^TEST PASSED" "$log" && ! grep -q "%Error\|ERROR:" "$log" && [[ $status -eq 0 ]]; then
    echo "PASS $label"
  else
    reason="$(grep -m1 "^TEST FAILED" "$log" | sed 's/^TEST FAILED [^:]*: //')"
    [[ -z "$reason" ]] && reason="$(grep -m1 "%Error\|ERROR:" "$log")"
    [[ -z "$reason" ]] && reason="exit status $status, no result line"
    echo "FAIL $label: $reason"
  fi > "$build/$label.result"
}

# A build that ended without leaving a status, such as a killed one, failed,
# and so does a target that was never built.
build_ready() {
  local target=$1
  local status_file="$testbenches/s${target/:/_}/build.status"
  [[ -n "${built[$target]:-}" ]] && return 0
  if [[ -n "${build_pid[$target]:-}" ]] && kill -0 "${build_pid[$target]}" 2> /dev/null; then
    return 1
  fi
  if [[ "$(cat "$status_file" 2> /dev/null)" == 0 ]]; then
    built[$target]=1
  else
    built[$target]=0
    echo "build $target failed, see $testbenches/s${target/:/_}/build.log" >&2
  fi
  return 0
}

labels=()
lines=()
while read -r name sockets seed extra; do
  [[ -z "${name:-}" || "$name" == \#* ]] && continue
  labels+=("$name.s${sockets/:/_}.seed$seed")
  lines+=("$name $sockets $seed ${extra:-}")
  rm -f "$build/$name.s${sockets/:/_}.seed$seed".{result,time,times}
done < "$list"

# With STOP_ON_FAIL=1, as in a mutant run, no test starts after one has failed
# other than by a time-out, because one failure decides the kill.
first_failure() {
  local label
  [[ "${STOP_ON_FAIL:-0}" == 1 ]] || return 1
  for label in "${labels[@]}"; do
    grep -s "^FAIL " "$build/$label.result" | grep -qv "timed out after" && return 0
  done
  return 1
}

# The 4-socket tests run longest, so they start first once their build is done.
pending=()
for i in "${!lines[@]}"; do
  read -r _ sockets _ <<< "${lines[$i]}"
  [[ "${sockets%%:*}" == 4 ]] && pending+=("$i")
done
for i in "${!lines[@]}"; do
  read -r _ sockets _ <<< "${lines[$i]}"
  [[ "${sockets%%:*}" != 4 ]] && pending+=("$i")
done

running=()
while [[ ${#pending[@]} -gt 0 ]]; do
  waiting=()
  for i in "${pending[@]}"; do
    read -r name sockets seed extra <<< "${lines[$i]}"
    label="${labels[$i]}"
    alive=()
    for pid in "${running[@]}"; do
      kill -0 "$pid" 2> /dev/null && alive+=("$pid")
    done
    running=("${alive[@]}")
    if ! build_ready "$sockets" || [[ ${#running[@]} -ge $test_jobs ]]; then
      waiting+=("$i")
    elif first_failure; then
      echo "FAIL $label: not run after an earlier failure" > "$build/$label.result"
    elif [[ "${built[$sockets]}" != 1 ]]; then
      echo "FAIL $label: testbench did not build for $sockets" > "$build/$label.result"
    else
      run_one "$label" "$sockets" "$seed" "$name" "${extra:-}" &
      running+=($!)
    fi
  done
  pending=("${waiting[@]}")
  [[ ${#pending[@]} -gt 0 ]] && { wait -n 2> /dev/null || sleep 1; }
done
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

# Test times, slowest first
for label in "${labels[@]}"; do
  cat "$build/$label.time" 2> /dev/null
done | sort -t, -k2 -rn > "$build/times.txt"

echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]

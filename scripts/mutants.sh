#!/usr/bin/env bash
# Run each mutant of the tables (the drawn mutants and the planted faults) against
# the test named in its row.
# Every row that scripts/mutant_switch.py can put behind its own plusarg
# (+mutant=ID) shares one switched copy of the RTL, built once per testbench. A
# switched row counts only if its testbench passes the row's tests with no
# plusarg. A unit row whose statement has no switch is applied to a copy of the
# RTL and its unit testbench is rebuilt, and so is every row run by the ALU or
# the tally script (alu:, tally:BODY). A system row must be switched.
# A mutant is killed when its test fails, its cycle watchdog included. A build
# error, a wall-clock time-out of the run or of a test, or a line that no longer
# matches is not a kill.
# A row whose test column starts with "waived:" or "equivalent:" is not run and
# counts as neither.
set -uo pipefail
out=${1:-build/mutants}
tables=${MUTANT_TABLE:-dv/mutants/mutants.tsv dv/mutants/planted.tsv}
limit=${MUTANT_TIMEOUT:-1500}
cores=$(nproc)
jobs=${MUTANT_JOBS:-$cores}
source "$(dirname "$0")/build_slot.sh"
build_jobs=$(build_jobs)
export OBJCACHE=${OBJCACHE:-$(command -v ccache || true)}
mkdir -p "$out"
switch=$out/switch

# ROWS
ids=()
declare -A row_of
for table in $tables; do
  if [ ! -f "$table" ]; then
    echo "FAIL mutant table $table is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
while IFS= read -r row; do
  IFS=$'\t' read -r id _ _ _ _ _ _ _ test <<< "$row"
  [[ $id == \#* || -z $id ]] && continue
  if [[ $test == waived:* || $test == equivalent:* ]]; then
    echo "$id ${test%%:*}: ${test#*:}"
    continue
  fi
  ids+=("$id")
  row_of[$id]=$row
done < <(for table in $tables; do cat "$table"; done)

# SWITCHED COPY
rm -rf "$switch"
mkdir -p "$switch"
# shellcheck disable=SC2086
python3 scripts/mutant_switch.py "$switch" $tables > "$switch/switch.log" 2>&1 ||
  echo "the switched copy could not be written, see $switch/switch.log" > "$switch/failed"

# How the switch script left a row: switched, gone, unswitched or missing
verdict() {
  local kind
  kind=$(awk -v id="$1" '$1 == id { print $2; exit }' "$switch/rows.txt" 2> /dev/null)
  echo "${kind:-missing}"
}

verdict_reason() {
  awk -v id="$1" '$1 == id { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$switch/rows.txt"
}

# Each switched testbench is built once and runs its rows' tests with no plusarg
prepare() {
  local name=$1 id test list
  if [ "$name" = system ]; then
    for id in "${ids[@]}"; do
      IFS=$'\t' read -r _ _ _ _ _ _ _ _ test <<< "${row_of[$id]}"
      [[ $test == system:* && $(verdict "$id") == switched ]] && echo "${test#system:}"
    done | sort -u > "$switch/system.lists"
    while read -r list; do
      grep -vE '^[[:space:]]*(#|$)' "dv/tests/cases/$list"
    done < "$switch/system.lists" | sort -u > "$switch/system.list"
    PLS_RTL=$switch/rtl SOCKETS=2 JOBS="$build_jobs" TEST_JOBS="$jobs" BUILD_DIR="$switch/system" \
      bash dv/run_tests.sh "$switch/system.list" > "$switch/system.log" 2>&1
  else
    PLS_RTL=$switch/rtl JOBS="$build_jobs" bash dv/unit/run_unit.sh "$name" "$switch/unit" \
      > "$switch/$name.log" 2>&1
  fi
  touch "$switch/$name.done"
}

# The reason the plain run keeps a switched row from counting, or nothing
plain_failure() {
  local runner=$1 name=$2 test sockets seed _
  if [ "$runner" = system ]; then
    while read -r test sockets seed _; do
      [[ -z ${test:-} || $test == \#* ]] && continue
      grep -qx "PASS $test.s$sockets.seed$seed" "$switch/system.log" ||
        { echo "the switched copy fails $test.s$sockets.seed$seed with no plusarg, see $switch/system.log"; return; }
    done < "dv/tests/cases/$name"
  elif grep -qE '^FAIL ' "$switch/$name.log" || ! grep -qE '^[1-9][0-9]* passed, 0 failed$' "$switch/$name.log"; then
    echo "the switched copy fails the $name unit tests with no plusarg, see $switch/$name.log"
  fi
}

# The testbench a row waits for, or nothing
needs() {
  local id=$1 test
  IFS=$'\t' read -r _ _ _ _ _ _ _ _ test <<< "${row_of[$id]}"
  [ "$(verdict "$id")" = switched ] || return
  case $test in
    system:*) echo system ;;
    unit:*) echo "${test#unit:}" ;;
  esac
}

run_one() {
  local id=$1
  local dir=$out/$id
  local unit file line class operator old new test kind reason cmd
  IFS=$'\t' read -r _ unit file line class operator old new test <<< "${row_of[$id]}"
  rm -rf "$dir"
  mkdir -p "$dir"

  local runner=${test%%:*}
  local name=${test#*:}
  kind=$(verdict "$id")
  if [ "$kind" = gone ]; then
    echo "FAIL $id: line gone, $(verdict_reason "$id")" > "$dir/result"
    return
  elif [ "$kind" = switched ]; then
    reason=$(plain_failure "$runner" "$name")
    if [ -n "$reason" ]; then
      echo "FAIL $id: $reason" > "$dir/result"
      return
    fi
    if [ "$runner" = system ]; then
      cmd=(env TB_DIR="$switch/system" BUILD_DIR="$dir/build" SOCKETS=2 bash dv/run_tests.sh "dv/tests/cases/$name")
    else
      cmd=(env TB_DIR="$switch/unit" bash dv/unit/run_unit.sh "$name" "$dir/build")
    fi
    cmd=(env PLUSARGS=+mutant="$id" STOP_ON_FAIL=1 "${cmd[@]}")
  elif [ "$runner" = system ]; then
    if [ -f "$switch/failed" ]; then
      echo "FAIL $id: $(cat "$switch/failed")" > "$dir/result"
    else
      echo "FAIL $id: $(verdict_reason "$id")" > "$dir/result"
    fi
    return
  else
    if ! bash scripts/mutant_apply.sh "$dir" "$file" "$line" "$old" "$new" > "$dir/apply.log"; then
      echo "FAIL $id: $(cat "$dir/apply.log")" > "$dir/result"
      return
    fi
    case $runner in
      unit) cmd=(env PLS_RTL="$dir/rtl" STOP_ON_FAIL=1 JOBS="$build_jobs" bash dv/unit/run_unit.sh "$name" "$dir/build") ;;
      alu) cmd=(env PLS_RTL="$dir/rtl" bash dv/unit/alu/run.sh "$dir/build") ;;
      tally) cmd=(env PLS_RTL="$dir/rtl" TALLY_BODIES="$name" JOBS="$build_jobs" bash dv/unit/tally/run.sh "$dir/build") ;;
      *)
        echo "FAIL $id: unknown runner '$runner'" > "$dir/result"
        return
        ;;
    esac
  fi

  timeout "$limit" "${cmd[@]}" > "$dir/run.log" 2>&1
  local status=$?
  if [ $status -eq 124 ]; then
    echo "FAIL $id: run timed out, not a kill" > "$dir/result"
  elif grep -qE '^FAIL .*(did not build|build failed|no body|no testbench)' "$dir/run.log"; then
    echo "FAIL $id: build error, not a kill" > "$dir/result"
  elif grep -E '^FAIL ' "$dir/run.log" | grep -qvE 'timed out after|time limit of'; then
    echo "PASS $id killed by $test" > "$dir/result"
  elif grep -qE '^FAIL ' "$dir/run.log"; then
    echo "FAIL $id: only wall-clock time-outs, not a kill" > "$dir/result"
  elif grep -qE '^PASS ' "$dir/run.log"; then
    echo "FAIL $id survived $test" > "$dir/result"
  else
    echo "FAIL $id: no test ran (crash), not a kill" > "$dir/result"
  fi
}

# QUEUE
# The switched testbenches build first, the system one longest. Rebuilt unit
# rows fill the cores until a switched testbench is ready.
queue=()
for id in "${ids[@]}"; do
  [ "$(needs "$id")" = system ] && { queue+=(prepare:system); break; }
done
for id in "${ids[@]}"; do
  need=$(needs "$id")
  [[ -n $need && " ${queue[*]} " != *" prepare:$need "* ]] && queue+=("prepare:$need")
done
for id in "${ids[@]}"; do
  [ -n "$(needs "$id")" ] && queue+=("$id")
done
for id in "${ids[@]}"; do
  [ -z "$(needs "$id")" ] && queue+=("$id")
done

ready() {
  local item=$1 need
  [[ $item == prepare:* ]] && return 0
  need=$(needs "$item")
  [ -z "$need" ] || [ -f "$switch/$need.done" ]
}

while [ ${#queue[@]} -gt 0 ]; do
  waiting=()
  for item in "${queue[@]}"; do
    if [ "$(jobs -rp | wc -l)" -lt "$jobs" ] && ready "$item"; then
      if [[ $item == prepare:* ]]; then
        prepare "${item#prepare:}" &
      else
        run_one "$item" &
      fi
    else
      waiting+=("$item")
    fi
  done
  queue=("${waiting[@]}")
  [ ${#queue[@]} -gt 0 ] && { wait -n 2> /dev/null || sleep 5; }
done
wait

killed=0
survived=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2> /dev/null || echo "FAIL $id: no result")
  echo "$result"
  case $result in
    PASS*) killed=$((killed + 1)) ;;
    *) survived=$((survived + 1)) ;;
  esac
done
echo "$killed passed, $survived failed"
[ "$survived" -eq 0 ]

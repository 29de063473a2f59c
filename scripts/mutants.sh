#!/usr/bin/env bash
# Apply each mutant of the tables (the drawn mutants and the planted faults) to a
# copy of the RTL and run the test named in its row.
# A mutant is killed when that test fails, its cycle watchdog included. A build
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

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! bash scripts/mutant_apply.sh "$dir" "$file" "$line" "$old" "$new" > "$dir/apply.log"; then
    echo "FAIL $id: $(cat "$dir/apply.log")" > "$dir/result"
    return
  fi

  local runner=${test%%:*}
  local name=${test#*:}
  local cmd
  case $runner in
    system)
      # The slot is taken before the time limit starts, so that the wait
      # behind other builds on the machine cannot time the row out.
      take_slot
      cmd=(env PLS_SLOT_HELD=1 STOP_ON_FAIL=1 SOCKETS=2 JOBS="$build_jobs" BUILD_DIR="$dir/build" bash dv/run_tests.sh "dv/tests/cases/$name")
      ;;
    unit) cmd=(env STOP_ON_FAIL=1 JOBS="$build_jobs" bash dv/unit/run_unit.sh "$name" "$dir/build") ;;
    alu) cmd=(bash dv/unit/alu/run.sh "$dir/build") ;;
    *)
      echo "FAIL $id: unknown runner '$runner'" > "$dir/result"
      return
      ;;
  esac
  PLS_RTL=$dir/rtl timeout "$limit" "${cmd[@]}" > "$dir/run.log" 2>&1
  local status=$?
  if [ $status -eq 124 ]; then
    echo "FAIL $id: run timed out, not a kill" > "$dir/result"
  elif grep -qE '^FAIL .*(did not build|build failed|no body)' "$dir/run.log"; then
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

ids=()
for table in $tables; do
  if [ ! -f "$table" ]; then
    echo "FAIL mutant table $table is missing"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
rows=()
while IFS= read -r row; do
  IFS=$'\t' read -r id _ _ _ _ _ _ _ test <<< "$row"
  [[ $id == \#* || -z $id ]] && continue
  if [[ $test == waived:* || $test == equivalent:* ]]; then
    echo "$id ${test%%:*}: ${test#*:}"
    continue
  fi
  ids+=("$id")
  rows+=("$row")
done < <(for table in $tables; do cat "$table"; done)

# The system rows rebuild the testbench and take longest, so they start first.
order=()
for row in "${rows[@]}"; do
  [[ $row == *$'\t'system:* ]] && order+=("$row")
done
for row in "${rows[@]}"; do
  [[ $row != *$'\t'system:* ]] && order+=("$row")
done
for row in "${order[@]}"; do
  IFS=$'\t' read -r id unit file line class operator old new test <<< "$row"
  run_one "$id" "$file" "$line" "$old" "$new" "$test" &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done
wait

killed=0
survived=0
for id in "${ids[@]}"; do
  result=$(cat "$out/$id/result" 2>/dev/null || echo "FAIL $id: no result")
  echo "$result"
  case $result in
    PASS*) killed=$((killed + 1)) ;;
    *) survived=$((survived + 1)) ;;
  esac
done
echo "$killed passed, $survived failed"
[ "$survived" -eq 0 ]

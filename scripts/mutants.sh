#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the RTL and run the test named in its row.
# A mutant is killed when that test fails, its cycle watchdog included. A build
# error, a time-out of the run or a line that no longer matches is not a kill.
set -uo pipefail
out=${1:-build/mutants}
table=dv/mutants/mutants.tsv
limit=${MUTANT_TIMEOUT:-600}
mkdir -p "$out"
killed=0
survived=0

while IFS=$'\t' read -r id unit file line class operator old new test; do
  [[ $id == \#* || -z $id ]] && continue
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  target=$dir/rtl/$(basename "$file")
  current=$(sed -n "${line}p" "$target" | sed -E 's/^[[:space:]]+//; s/[[:space:]]*\/\/.*$//; s/[[:space:]]+$//')
  if [ "$current" != "$old" ]; then
    echo "FAIL $id: line $line of $file no longer reads '$old'"
    survived=$((survived + 1))
    continue
  fi
  indent=$(sed -n "${line}p" "$target" | sed -E 's/^([[:space:]]*).*/\1/')
  NEW="$indent$new" LINE=$line perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$target"

  runner=${test%%:*}
  name=${test#*:}
  case $runner in
    system) cmd=(bash dv/run_tests.sh "$dir/build" "$name") ;;
    unit) cmd=(bash dv/unit/run_unit.sh "${name%%/*}" "$dir/build" "${name#*/}") ;;
    alu) cmd=(bash dv/unit/alu/run.sh "$dir/build") ;;
    *) echo "FAIL $id: unknown runner '$runner'"; survived=$((survived + 1)); continue ;;
  esac
  PLS_RTL=$dir/rtl timeout "$limit" "${cmd[@]}" > "$dir/run.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "FAIL $id: run timed out, not a kill"
    survived=$((survived + 1))
  elif grep -qE '^FAIL ' "$dir/run.log"; then
    echo "PASS $id killed by $test"
    killed=$((killed + 1))
  elif grep -qE '^PASS ' "$dir/run.log"; then
    echo "FAIL $id survived $test"
    survived=$((survived + 1))
  else
    echo "FAIL $id: no test ran (build error or crash), not a kill"
    survived=$((survived + 1))
  fi
done < "$table"

echo "$killed passed, $survived failed"
[ "$survived" -eq 0 ]

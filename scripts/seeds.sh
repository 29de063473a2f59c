#!/usr/bin/env bash
# Run the fixed seed list, then the stop, contention, reset and link-fault system
# tests on fresh seeds at two and four sockets. The list of what ran is kept in
# the build folder for reruns. SEED_COUNT=0 runs the fixed list alone.
set -euo pipefail
build=${1:-build}/seeds
count=${SEED_COUNT:-20}
mkdir -p "$build"
list=$build/seeds.list
grep -vE '^[[:space:]]*(#|$)' dv/tests/cases/seeds.list > "$list"

# Link faults cover the message types of the fixed list, dropped or duplicated.
fault_types=(0 2 3 4 5 10)
for name in traffic_quiesce contention reset_other reset_holder link_fault lock_mid_quiesce; do
  for sockets in 2 4; do
    [ "$count" -gt 0 ] || continue
    for seed in $(shuf -i 100000-999999 -n "$count"); do
      extra=""
      if [[ $name == link_fault ]]; then
        extra="+fault_type=${fault_types[seed % ${#fault_types[@]}]}"
        ((seed % 2)) && extra="$extra +fault_dup"
      fi
      echo "$name $sockets $seed $extra" >> "$list"
    done
  done
done

echo "seed list: $list"
BUILD_DIR=$build/tb TEST_JOBS=${TEST_JOBS:-2} JOBS=${JOBS:-2} bash dv/run_tests.sh "$list"

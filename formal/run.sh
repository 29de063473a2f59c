#!/usr/bin/env bash
# Run every SymbiYosys proof. Usage: formal/run.sh [BUILD_DIR]
set -uo pipefail
here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "${1:-/tmp/build_formal}" && cd "${1:-/tmp/build_formal}" && pwd)
export TMPDIR=/tmp

# PROOFS
# name, sby file, task, bound in cycles (0 for an unbounded proof)
proofs=(
  "arb_bound arb_bound.sby prove 0"
  "arb_pick arb_pick.sby - 0"
  "arb_banks_bound arb_banks_bound.sby - 0"
  "arb_banks_order arb_banks_order.sby prove 0"
  "arb_banks_cover arb_banks_order.sby cover 20"
  "seq_holder seq_holder.sby prove 0"
)
limit=${FORMAL_TIMEOUT:-900}

passed=0
failed=0
cd "$here" || exit 1
for entry in "${proofs[@]}"; do
  read -r name file task depth <<< "$entry"
  args=()
  [ "$task" != "-" ] && args=("$task")
  timeout "$limit" sby -f -d "$build/$name" "$file" "${args[@]}" > "$build/$name.log" 2>&1
  rc=$?
  status=$(cat "$build/$name/status" 2>/dev/null | awk '{print $1}')
  [ "$depth" -eq 0 ] && scope="unbounded" || scope="bounded, depth $depth"
  if [ $rc -eq 0 ] && [ "$status" = "PASS" ]; then
    echo "PASS $name ($scope)"
    passed=$((passed + 1))
  else
    if [ $rc -eq 124 ]; then
      reason="timed out after ${limit} s"
    else
      reason=$( (grep -m1 "failed assertion" "$build/$name.log" || grep -m1 -E "ERROR|Status returned" "$build/$name.log") | sed "s/^SBY [0-9:]* //")
      reason=${reason:-status ${status:-none}, rc $rc}
    fi
    echo "FAIL $name: $reason, see $build/$name.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

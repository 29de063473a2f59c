#!/usr/bin/env bash
# Build one unit testbench with Verilator and run its tests on fixed seeds.
# Usage: dv/unit/run_unit.sh UNIT [BUILD_DIR] [TEST]
# PLS_RTL names another RTL folder, such as a mutated copy, and OPT_FAST the
# compiler's optimization of the hot code (default -Os). UNIT_MACROS=1 builds
# the RAM wrapper on the register-file macro models instead of its array.
# TB_DIR names the BUILD_DIR of an earlier build whose testbench runs instead of
# a new build, and PLUSARGS is added to every test.
set -u

unit=${1:?usage: run_unit.sh UNIT [BUILD_DIR]}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${2:-$root/build/unit}
mkdir -p "$build"
build=$(cd "$build" && pwd)
work=$build/$unit
rtl=$(cd "${PLS_RTL:-$root/rtl}" && pwd)
time_limit=${UNIT_TIME_LIMIT:-300}
opt_fast=${OPT_FAST:--Os}

# A unit named after a build of another one shares its folder, RTL and checker,
# and its testbench where it names one
module=$unit
bench=$unit
defines=()
includes=()
case $unit in
  ioshim) tests="order drain_hold drain_push hold_debt link_order mmio reset_settle stamp_wrap" ;;
  arb) tests="order same_cycle deny eligible drop_init fairness non_master back_to_back" ;;
  arb_banks)
    tests="saturate stale_head stale_both mixed"
    module=arb
    defines=(+define+PLS_MAX_SOCKETS=8)
    ;;
  group)
    tests="broadcast grant upward collect stale room ack_first unlock_order depth member_init replay replay_answer replay_burst replay_round master_init upward_down init_offer init_wait member_down inactive random"
    defines=(+define+PLS_MAX_SOCKETS=8)
    ;;
  group4)
    tests="broadcast grant upward collect stale room ack_first unlock_order depth member_init replay replay_answer replay_burst replay_round master_init upward_down init_offer init_wait member_down inactive random"
    module=group
    ;;
  far) tests="ops errors random backpressure rate chain close same_cycle reset" ;;
  xmsg) tests="deliver loss dup replay credits broadcast idle_ack link_down per_source init_wait both_restart restart_answer wrap_restart init_fence init_ack_fields link_limit double_restart" ;;
  xmsg8)
    tests="deliver replay loss broadcast credits link_down unused_port restart_links restart_answer hold_init_ack double_restart"
    module=xmsg
    bench=xmsg
    defines=(+define+PLS_MAX_SOCKETS=8)
    ;;
  topology)
    tests="masters single route held"
    defines=(+define+PLS_MAX_SOCKETS=8)
    ;;
  reg) tests="refill debit charge eligibility collide reprogram share" ;;
  csr)
    tests="replay_links"
    includes=(-I"$root/dv/tb")
    ;;
  csr8)
    tests="replay_links"
    module=csr
    bench=csr
    includes=(-I"$root/dv/tb")
    defines=(+define+PLS_MAX_SOCKETS=8)
    ;;
  far_reject) tests="reject reset" ;;
  *) echo "FAIL $unit: unknown unit"; echo "0 passed, 1 failed"; exit 1 ;;
esac
seeds=${UNIT_SEEDS:-"1 2"}
[ -n "${3:-}" ] && tests=$3

passed=0
failed=0
report() {
  if [ "$1" = PASS ]; then
    echo "PASS $2"
    passed=$((passed + 1))
  else
    echo "FAIL $2: $3"
    failed=$((failed + 1))
    [[ -z "${first_failure:-}" && $3 != "time limit"* ]] && first_failure=$2
  fi
}
fail_all() {
  for t in $tests; do
    for s in $seeds; do report FAIL "$unit.$t.s$s" "$1"; done
  done
  echo "$passed passed, $failed failed"
  exit 1
}

# UNIT PRESENCE
# A file whose only statement is its port list has no logic yet.
tb_dir=$root/dv/unit/$module
unit_file=$rtl/pls_$module.sv
[ -f "$unit_file" ] || fail_all "missing $unit_file"
if sed -e 's://.*$::' "$unit_file" | tr -s ' \t' ' ' | grep -v '^ *$' | tr '\n' ' ' |
  sed -e 's/import [^;]*;//g' | grep -Eq '^[^;]*\) *; *endmodule *$'; then
  fail_all "pls_$module has no body yet"
fi

# BUILD
sources=("$rtl/pls_pkg.sv")
for f in "$rtl"/pls_*_pkg.sv; do [ -f "$f" ] && sources+=("$f"); done
for f in "$rtl"/pls_*_if.sv; do sources+=("$f"); done
sources+=("$unit_file")
if [ "${UNIT_MACROS:-0}" = 1 ]; then
  defines+=(+define+PLS_RAM_MACROS)
  sources+=("$root"/syn/models/*.sv)
fi
checker=$root/dv/chk/pls_${module}_chk.sv
[ -f "$checker" ] && sources+=("$checker")
sources+=("$tb_dir/tb_pls_$bench.sv")

mkdir -p "$work"
if [ -n "${TB_DIR:-}" ]; then
  binary=$TB_DIR/$unit/obj/tb_pls_$bench
  [ -x "$binary" ] || fail_all "no testbench at $binary"
else
  rm -rf "$work/obj"
  if ! verilator --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Werror-PINMISSING -O2 -j "${JOBS:-4}" \
    -MAKEFLAGS "OPT_FAST=$opt_fast" --top-module "tb_pls_$bench" --Mdir "$work/obj" -o "tb_pls_$bench" \
    -I"$rtl" -I"$tb_dir" "${includes[@]}" -y "$rtl" +libext+.sv "${defines[@]}" \
    "${sources[@]}" >"$work/build.log" 2>&1; then
    tail -n 20 "$work/build.log"
    fail_all "build failed, see $work/build.log"
  fi
  binary=$work/obj/tb_pls_$bench
  # A macro build without a macro model would test the array twice
  if [ "${UNIT_MACROS:-0}" = 1 ] && ! grep -q "u_macro" "$work"/obj/*.h; then
    fail_all "no register-file macro in the build"
  fi
fi

# RUN
# With STOP_ON_FAIL=1, as in a mutant run, the tests after the first failing
# one are not run, because one failure decides the kill.
for t in $tests; do
  for s in $seeds; do
    name=$unit.$t.s$s
    log=$work/$t.s$s.log
    if [ "${STOP_ON_FAIL:-0}" = 1 ] && [ -n "${first_failure:-}" ]; then
      report FAIL "$name" "not run after the failure of $first_failure"
      continue
    fi
    # shellcheck disable=SC2086
    timeout "$time_limit" "$binary" +test="$t" +seed="$s" +verilator+seed+"$s" \
      +verilator+rand+reset+2 ${PLUSARGS:-} >"$log" 2>&1
    rc=$?
    result=$(grep -m1 '^RESULT ' "$log")
    case $result in
      "RESULT PASS"*)
        if [ $rc -eq 0 ] && ! grep -q '%Error' "$log"; then
          report PASS "$name"
        else
          report FAIL "$name" "$(grep -m1 '%Error' "$log" || echo "exit code $rc")"
        fi
        ;;
      "RESULT FAIL"*) report FAIL "$name" "${result#RESULT FAIL: }" ;;
      *)
        if [ $rc -eq 124 ]; then
          report FAIL "$name" "time limit of ${time_limit}s"
        else
          report FAIL "$name" "no result, exit code $rc: $(grep -m1 -E '%Error|Assertion' "$log")"
        fi
        ;;
    esac
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]

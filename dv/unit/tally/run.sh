#!/usr/bin/env bash
# Build and run the tally unit test on the behavioural array and on the macro models.
# TALLY_BODIES picks one of them (array or macro).
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "${1:-$root/build/unit/tally}" && cd "${1:-$root/build/unit/tally}" && pwd)
rtl=${PLS_RTL:-$root/rtl}
rtl=$(cd "$rtl" && pwd)
models=$root/syn/models
seeds=${UNIT_SEEDS:-"1 2"}

passed=0
failed=0

for body in ${TALLY_BODIES:-array macro}; do
  out=$build/$body
  defines=()
  sources=("$rtl/pls_pkg.sv" "$rtl/pls_ram_1r1w.sv" "$rtl/pls_csr_tally.sv")
  if [ $body = macro ]; then
    defines=(+define+PLS_RAM_MACROS)
    sources+=("$models"/*.sv)
  fi
  sources+=("$root/dv/unit/tally/tb_pls_csr_tally.sv")

  rm -rf "$out"
  mkdir -p "$out"
  if ! verilator --binary --assert -Wno-fatal -j "${JOBS:-2}" "${defines[@]}" --top-module tb_pls_csr_tally \
    --Mdir "$out/obj" "${sources[@]}" > "$out/build.log" 2>&1; then
    for s in $seeds; do
      echo "FAIL tally.$body.s$s: build failed, see $out/build.log"
      failed=$((failed + 1))
    done
    continue
  fi

  # The macro build must hold the register-file models, or it would test the array twice
  if [ $body = macro ] && ! grep -q "u_macro" "$out"/obj/*.h; then
    for s in $seeds; do
      echo "FAIL tally.$body.s$s: no register-file macro in the build"
      failed=$((failed + 1))
    done
    continue
  fi

  for s in $seeds; do
    log=$out/run.s$s.log
    "$out/obj/Vtb_pls_csr_tally" +verilator+rand+reset+2 +seed="$s" > "$log" 2>&1
    status=$?
    if [ $status -eq 0 ] && grep -q '^RESULT PASS' "$log"; then
      echo "PASS tally.$body.s$s"
      passed=$((passed + 1))
    else
      echo "FAIL tally.$body.s$s: $(grep -m1 -E '^(FAIL|RESULT)' "$log" || echo "exit $status, no result line")"
      failed=$((failed + 1))
    fi
  done
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

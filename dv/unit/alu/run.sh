#!/usr/bin/env bash
# Build and run the ALU unit test against its integer model.
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "${1:-$root/build/unit/alu}" && cd "${1:-$root/build/unit/alu}" && pwd)
rtl=${PLS_RTL:-$root/rtl}
rtl=$(cd "$rtl" && pwd)

if ! verilator --binary --assert -Wno-fatal -j 4 --top-module tb_pls_alu --Mdir "$build/obj" \
  "$rtl/pls_pkg.sv" "$rtl/pls_alu.sv" "$root/dv/unit/alu/tb_pls_alu.sv" > "$build/build.log" 2>&1; then
  echo "FAIL alu: build failed, see $build/build.log"
  echo "0 passed, 1 failed"
  exit 1
fi
"$build/obj/Vtb_pls_alu" +verilator+rand+reset+2 > "$build/run.log" 2>&1
status=$?
if [ $status -eq 0 ] && grep -q '^RESULT PASS' "$build/run.log"; then
  echo "PASS alu"
  echo "1 passed, 0 failed"
else
  echo "FAIL alu: $(grep -m1 -E '^(FAIL|RESULT)' "$build/run.log")"
  echo "0 passed, 1 failed"
  exit 1
fi

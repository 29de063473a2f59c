#!/usr/bin/env bash
# Lint one shipped build with Verilator and slang.
set -euo pipefail
build=$1
shift
vparams=()
sparams=()
for p in "$@"; do
  vparams+=("-G$p")
  sparams+=("-G" "$p")
done
verilator --lint-only -Wall rtl/lint.vlt -F "${PLS_RTL:-rtl}/pls.f" --top-module pls_top "${vparams[@]}"
slang -q -F "${PLS_RTL:-rtl}/pls.f" --top pls_top "${sparams[@]}"
echo "lint $build: clean"

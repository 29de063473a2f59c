#!/usr/bin/env bash
# Lint one shipped build with Verilator and slang.
# Usage: lint.sh NAME [--top MODULE] [--define NAME=VALUE] [PARAM=VALUE ...]
set -euo pipefail
build=$1
shift
top=pls_top
vparams=()
sparams=()
while [ $# -gt 0 ]; do
  case $1 in
    --top)
      top=$2
      shift 2
      ;;
    --define)
      vparams+=("+define+$2")
      sparams+=("-D" "$2")
      shift 2
      ;;
    *)
      vparams+=("-G$1")
      sparams+=("-G" "$1")
      shift
      ;;
  esac
done
# A unit linted alone leaves its interface ports open, and rtl/lint_<unit>.vlt
# waives what that leaves undriven.
rtl=${PLS_RTL:-rtl}
waivers=("$rtl/lint.vlt")
[ -f "$rtl/lint_${top#pls_}.vlt" ] && waivers+=("$rtl/lint_${top#pls_}.vlt")
iface=()
[ "$top" != pls_top ] && iface=(--allow-toplevel-iface-ports)
verilator --lint-only -Wall "${waivers[@]}" -F "$rtl/pls.f" --top-module "$top" "${vparams[@]}"
slang -q "${iface[@]}" -F "$rtl/pls.f" --top "$top" "${sparams[@]}"
echo "lint $build: clean"

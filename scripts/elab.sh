#!/usr/bin/env bash
# Elaborate one build with Yosys. read_slang drives an undriven net with x, so
# any x constant left in the netlist is reported as an undriven net.
set -euo pipefail
build=$1
out=$2
shift 2
mkdir -p "$out"
sed -e "s|--top pls_top|--top pls_top $*|" -e "s|OUT.il|$out/$build.il|" scripts/elab.ys > "$out/$build.ys"
if ! yosys -q -l "$out/$build.log" -s "$out/$build.ys" > /dev/null; then
  echo "elab $build: FAILED, see $out/$build.log"
  exit 1
fi
undriven=$(grep -cE "[0-9]+'[01]*x" "$out/$build.il" || true)
if [ "$undriven" -ne 0 ]; then
  echo "elab $build: FAILED, $undriven undriven net connections:"
  grep -nE "[0-9]+'[01]*x" "$out/$build.il" | head -20
  exit 1
fi
echo "elab $build: clean"

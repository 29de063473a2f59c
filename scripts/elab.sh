#!/usr/bin/env bash
# Elaborate one build with Yosys. read_slang drives an undriven net with x, so a
# module-level connection of a net to an x constant is reported as undriven. An x
# on a cell input comes from proc's handling of indexed writes and is not one.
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
pattern="^  connect .*[0-9]+'[01]*x"
undriven=$(grep -cE "$pattern" "$out/$build.il" || true)
if [ "$undriven" -ne 0 ]; then
  echo "elab $build: FAILED, $undriven undriven net connections:"
  grep -nE "$pattern" "$out/$build.il" | head -20
  exit 1
fi
echo "elab $build: clean"

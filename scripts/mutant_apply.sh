#!/usr/bin/env bash
# Copy the RTL into DIR/rtl and apply one mutant row to the copy.
# Usage: scripts/mutant_apply.sh DIR FILE LINE OLD NEW
# Fails, leaving the copy unchanged, when the line no longer reads OLD.
set -euo pipefail
dir=$1
file=$2
line=$3
old=$4
new=$5
cp -r rtl "$dir/rtl"
target=$dir/rtl/$(basename "$file")
current=$(sed -n "${line}p" "$target" | sed -E 's/^[[:space:]]+//; s/[[:space:]]*\/\/.*$//; s/[[:space:]]+$//')
if [ "$current" != "$old" ]; then
  echo "line $line of $file no longer reads '$old'"
  exit 1
fi
indent=$(sed -n "${line}p" "$target" | sed -E 's/^([[:space:]]*).*/\1/')
NEW="$indent$new" LINE=$line perl -i -pe 'if ($. == $ENV{LINE}) { $_ = "$ENV{NEW}\n" }' "$target"

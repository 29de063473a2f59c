#!/usr/bin/env bash
# Prove one surviving mutant equivalent to the design with eqy, on the module
# that holds its line (a module with plain ports).
# Usage: [MACROS=1] scripts/mutant_eqy.sh ID TOP [BUILD_DIR]
set -euo pipefail
id=$1
top=$2
out=${3:-build/mutants_eqy}/$id
row=$(grep -P "^$id\t" dv/mutants/mutants.tsv)
IFS=$'\t' read -r _ _ file line _ _ old new _ <<< "$row"
rm -rf "$out"
mkdir -p "$out"
out=$(cd "$out" && pwd)
bash scripts/mutant_apply.sh "$out" "$file" "$line" "$old" "$new"
cp -r rtl "$out/gold"

# Extra sources go into both copies and their file lists
add_to_both() {
  local file
  for file in "$@"; do
    cp "$file" "$out/gold/"
    cp "$file" "$out/rtl/"
    basename "$file" >> "$out/gold/pls.f"
    basename "$file" >> "$out/rtl/pls.f"
  done
}

# Wrappers give a unit with interface ports the plain ports that eqy needs
add_to_both dv/mutants/eqy/*.sv

# MACROS=1 reads both copies with the RAM macros on and their behavioural models
defines=
if [ "${MACROS:-0}" = 1 ]; then
  defines="-D PLS_RAM_MACROS"
  add_to_both syn/models/*.sv
fi
sed -e "s|GOLD|$out/gold|" -e "s|GATE|$out/rtl|" -e "s|TOP|$top|g" -e "s|DEFINES|$defines|" \
  dv/mutants/eqy/unit.eqy.in > "$out/$id.eqy"
cd "$out"
if TMPDIR=/tmp eqy -f "$id.eqy" > eqy.log 2>&1 && grep -q "Successfully proved designs equivalent" eqy.log; then
  echo "PASS $id equivalent in $top"
else
  echo "FAIL $id not proved equivalent in $top, see $out/eqy.log"
  exit 1
fi

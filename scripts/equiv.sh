#!/usr/bin/env bash
# Prove with eqy that units built at four sockets or fewer are equivalent to
# their RTL of an earlier commit, through the flat-port wrappers of
# dv/mutants/eqy. Usage: scripts/equiv.sh [BUILD_DIR]
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(mkdir -p "${1:-/tmp/build_equiv}" && cd "${1:-/tmp/build_equiv}" && pwd)
export TMPDIR=/tmp
limit=${EQUIV_TIMEOUT:-1800}

# PROOFS
# name, wrapper module, NUM_SOCKETS (- for a unit without it), reference
# commit, define for the reference (- for none). A wrapper's own match rules,
# for state that moved between hierarchies, are read from <wrapper>.match.
# The messenger, stop controller and recovery unit changed behaviour with the
# restart rules of the master, and the register file when LINK_DOWN came to
# count only links that the messenger declares down, so their pairs against
# the commits before the group wiring were taken out.
proofs=(
  "arb_s4 pls_arb_eqy 4 a28f75b -"
  "arb_s2 pls_arb_eqy 2 a28f75b -"
)

passed=0
failed=0
for entry in "${proofs[@]}"; do
  read -r name top sockets commit define <<< "$entry"
  out=$build/$name
  param=
  [ "$sockets" != - ] && param="-G NUM_SOCKETS=$sockets"
  gold_define=
  [ "$define" != - ] && gold_define="-D $define"
  renames=
  [ -f "$root/dv/mutants/eqy/$top.match" ] && renames=$(grep -v '^#' "$root/dv/mutants/eqy/$top.match")
  rm -rf "$out"
  mkdir -p "$out/gold" "$out/gate"

  # Reference RTL from git, design RTL from the work tree, wrappers in both
  if ! git -C "$root" archive "$commit" rtl | tar -x -C "$out/gold" --strip-components=1; then
    echo "FAIL $name: commit $commit cannot be read"
    failed=$((failed + 1))
    continue
  fi
  cp "$root"/rtl/* "$out/gate/"
  for copy in gold gate; do
    cp "$root"/dv/mutants/eqy/*.sv "$out/$copy/"
    (cd "$root/dv/mutants/eqy" && ls ./*.sv) | sed 's|^\./||' >> "$out/$copy/pls.f"
  done

  cat > "$out/$name.eqy" << EOT
[gold]
read_slang $gold_define -F $out/gold/pls.f --top $top $param
prep -flatten -top $top
memory_map
opt_clean

[gate]
read_slang -F $out/gate/pls.f --top $top $param
prep -flatten -top $top
memory_map
opt_clean

# A net with two names in one design and two nets in the other would become
# two free cut points, so such names are left unmatched. Every reset below the
# wrapper is an alias of its reset or a gate of it, and the messenger's link
# restart was an alias of its link-down flag before the relay could restart a
# link.
[match *]
gold-nomatch *.rst_n
gate-nomatch *.rst_n
gold-nomatch *.go_down
gate-nomatch *.go_down
gold-nomatch *.restart
gate-nomatch *.restart
$renames

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
EOT

  (cd "$out" && timeout "$limit" eqy -j "${EQUIV_JOBS:-2}" -f "$name.eqy" > eqy.log 2>&1)
  rc=$?
  if [ $rc -eq 0 ] && grep -q "Successfully proved designs equivalent" "$out/eqy.log"; then
    echo "PASS $name ($top${param:+ at $sockets sockets} equivalent to $commit)"
    passed=$((passed + 1))
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name: timed out after $limit s, see $out/eqy.log"
    failed=$((failed + 1))
  else
    echo "FAIL $name: not proved, see $out/eqy.log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]

# Sourced by dv/run_tests.sh, scripts/test.sh and scripts/mutants.sh.

# Build slots shared by every run on the machine (PLS_BUILD_SLOTS, default 4).
# A slot is a lock file held for the length of one build, so parallel runs in
# other folders queue instead of filling the memory. A caller that holds a slot
# already sets PLS_SLOT_HELD=1.
take_slot() {
  local slots=${PLS_BUILD_SLOTS:-4} i
  [[ "${PLS_SLOT_HELD:-0}" == 1 ]] && return 0
  while true; do
    for ((i = 0; i < slots; i++)); do
      exec {slot_fd}> "${TMPDIR:-/tmp}/pls_build_slot.$i"
      flock -n "$slot_fd" && return 0
      exec {slot_fd}>&-
    done
    sleep 10
  done
}

# Compile jobs of one testbench build: a quarter of the cores and never more
# than two, because four builds of eight jobs fill 24 GB. The mutants use the
# same count, so that ccache finds the test stage's unit builds.
build_jobs() {
  local cores
  cores=$(nproc)
  echo $(((cores + 3) / 4 < 2 ? (cores + 3) / 4 : 2))
}

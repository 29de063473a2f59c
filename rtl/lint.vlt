`verilator_config

// Package constants serve the units, the testbench and the register map, and
// no single build uses every one.
lint_off -rule UNUSEDPARAM -file "*/pls_pkg.sv"

// is_rmw_node looks at the agent number only, because an executor of any socket
// is an executor. node_of takes agent numbers as integers from constants.
lint_off -rule UNUSEDSIGNAL -file "*/pls_pkg.sv" -match "*'node'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_pkg.sv" -match "*'agent'*"

// With FAR_ENABLE at 0 the far-atomics engine's home read and write-back
// inputs have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*hs_far_r*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*hs_far_wb_ready_i*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*hs_line_wanted*"


// The recovery unit's sticky error flag has no reader, because the register
// file keeps the log that software sees and raises the interrupt.
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*'err_valid'*"

// The group straps are read only with GROUP_ENABLE, and the link peers only
// above four sockets.
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*'socket_group_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*'group_master_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*'link_peer_i'*"

// PPROT is ignored by the register file.
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*'pprot_i'*"

// The register map's offsets and field positions are generated for every
// register, and the register file reads some of them only through its own
// decode.
lint_off -rule UNUSEDPARAM -file "*/pls_csr_map_pkg.sv"

// The executor's access timeout is a register here before the recovery unit
// reads it to derive the local watchdog limit.
lint_off -rule UNUSEDSIGNAL -file "*/pls_ras.sv" -match "*'timers'*"

// An arbiter bank reads clear when it drives its head straight to the pick and
// hold when it registers the head, so each build leaves one of them unread.
lint_off -rule UNUSEDSIGNAL -file "*/pls_arb_bank.sv" -match "*'clear'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_arb_bank.sv" -match "*'hold'*"

// The type of a queued replay report is read only by the relay. The recovery
// unit logs the report's epoch and socket, and judges replays from the
// delivery and the start of a replay round.
lint_off -rule UNUSEDSIGNAL -file "*/pls_linkstat_if.sv" -match "*'replay_type'*"

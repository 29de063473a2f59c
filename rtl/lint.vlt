`verilator_config

// Package constants serve the units, the testbench and the register map, and
// no single build uses every one.
lint_off -rule UNUSEDPARAM -file "*/pls_pkg.sv"

// is_rmw_node looks at the agent number only, because an executor of any socket
// is an executor. node_of takes agent numbers as integers from constants.
lint_off -rule UNUSEDSIGNAL -file "*/pls_pkg.sv" -match "*'node'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_pkg.sv" -match "*'agent'*"

// The regulator is not yet part of the block, so both settings of REG_ENABLE
// build the left-out behaviour.
lint_off -rule UNUSEDPARAM -file "*/pls_top.sv" -match "*_ENABLE*"

// With FAR_ENABLE at 0 the far-atomics engine's home read and write-back
// inputs have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*hs_far_r*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*hs_far_wb_ready_i*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*hs_line_wanted*"

// The error log has no reader until the register file is part of the block.
lint_off -rule PINCONNECTEMPTY -file "*/pls_top.sv" -match "*err_*"

// Until the register file is part of the block every APB access is refused
// without looking at its address, data or direction.
lint_off -rule UNUSEDSIGNAL -file "*/pls_top.sv" -match "*'p*_i'*"

// The regulator is not yet part of the block, so the sequencer's grant and
// tenure charges have no reader.
lint_off -rule UNUSEDSIGNAL -file "*/pls_budget_if.sv" -match "*'grant_*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_budget_if.sv" -match "*'tenure_*"

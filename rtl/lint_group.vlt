`verilator_config

// Linted alone, the relay's interface ports are open. Their inputs have no
// driver, and the message channel keeps the default flit type of one bit.
lint_off -rule UNDRIVEN -file "*/pls_msg_rx_if.sv"
lint_off -rule UNDRIVEN -file "*/pls_linkstat_if.sv"
lint_off -rule UNDRIVEN -file "*/pls_chan_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/pls_chan_if.sv"
lint_off -rule WIDTHTRUNC -file "*/pls_group.sv" -match "*'out_flit_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_group.sv" -match "*'out_flit_q'*"

// The relay reads neither the link-down events nor the queued replay reports.
lint_off -rule UNUSEDSIGNAL -file "*/pls_linkstat_if.sv" -match "*'link_down'*"
lint_off -rule UNUSEDSIGNAL -file "*/pls_linkstat_if.sv" -match "*'replay_*'*"

// The file list carries the packages of every unit, and the relay imports
// only pls_pkg.
lint_off -rule UNUSEDPARAM -file "*/pls_reg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pls_intake_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pls_far_pkg.sv"

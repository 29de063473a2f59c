pls_pkg.sv
pls_chan_if.sv
pls_msg_rx_if.sv
pls_grant_if.sv
pls_budget_if.sv
pls_arb_bank.sv
pls_arb.sv
../syn/pls_arb8_syn.sv

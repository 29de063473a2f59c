[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang pls_pkg.sv pls_chan_if.sv pls_msg_rx_if.sv pls_grant_if.sv pls_budget_if.sv pls_arb_bank.sv pls_arb.sv pls_arb_fv.sv --top pls_arb_fv -G NUM_SOCKETS=2 -G CLUSTERS=2
prep -top pls_arb_fv

[files]
../rtl/pls_pkg.sv
../rtl/pls_chan_if.sv
../rtl/pls_msg_rx_if.sv
../rtl/pls_grant_if.sv
../rtl/pls_budget_if.sv
../rtl/pls_arb_bank.sv
../rtl/pls_arb.sv
pls_arb_fv.sv

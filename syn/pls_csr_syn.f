pls_pkg.sv
pls_csr_map_pkg.sv
pls_reg_pkg.sv
pls_budget_if.sv
pls_regcfg_if.sv
pls_event_if.sv
pls_linkstat_if.sv
pls_ram_1r1w.sv
pls_csr_tally.sv
pls_csr.sv
../syn/pls_csr_syn.sv

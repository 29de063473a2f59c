pls_pkg.sv
pls_csr_map_pkg.sv
pls_reg_pkg.sv
pls_budget_if.sv
pls_regcfg_if.sv
pls_ram_1r1w.sv
pls_reg.sv
../syn/pls_reg_syn.sv

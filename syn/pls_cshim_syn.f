pls_pkg.sv
pls_chan_if.sv
pls_stop_if.sv
pls_ram_1r1w.sv
pls_fifo.sv
pls_cshim.sv
../syn/pls_cshim_syn.sv

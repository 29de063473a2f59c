pls_pkg.sv
pls_chan_if.sv
pls_stop_if.sv
pls_ram_1r1w.sv
pls_fifo.sv
pls_ioshim_tgt.sv
pls_ioshim.sv
../syn/pls_ioshim_syn.sv

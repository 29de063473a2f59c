pls_pkg.sv
pls_far_pkg.sv
pls_chan_if.sv
pls_far_if.sv
pls_fifo.sv
pls_ram_1r1w.sv
pls_alu.sv
pls_far_track.sv
pls_far_exec.sv
pls_far_rsp.sv
pls_far.sv
../syn/pls_far_syn.sv

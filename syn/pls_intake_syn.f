pls_pkg.sv
pls_intake_pkg.sv
pls_chan_if.sv
pls_msg_rx_if.sv
pls_linkstat_if.sv
pls_exec_if.sv
pls_event_if.sv
pls_intake_front_if.sv
pls_ram_1r1w.sv
pls_intake_front.sv
pls_intake.sv
../syn/pls_intake_syn.sv

pls_pkg.sv
pls_chan_if.sv
pls_msg_rx_if.sv
pls_linkstat_if.sv
pls_group_queue.sv
pls_group_collect.sv
pls_group_down.sv
pls_group_up.sv
pls_group.sv
../syn/pls_group_syn.sv

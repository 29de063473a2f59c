pls_pkg.sv
pls_chan_if.sv
pls_stop_if.sv
pls_msg_rx_if.sv
pls_grant_if.sv
pls_budget_if.sv
pls_holder_if.sv
pls_linkstat_if.sv
pls_restart_if.sv
pls_watch_if.sv
pls_localwd_if.sv
pls_event_if.sv
pls_ram_1r1w.sv
pls_fifo.sv
pls_quiesce_seq.sv
pls_quiesce_local.sv
pls_quiesce.sv
../syn/pls_quiesce_syn.sv

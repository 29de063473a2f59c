pls_pkg.sv
pls_chan_if.sv
pls_msg_rx_if.sv
pls_linkstat_if.sv
pls_restart_if.sv
pls_ram_1r1w.sv
pls_fifo.sv
pls_xmsg_tx.sv
pls_xmsg_rx.sv
pls_xmsg.sv
../syn/pls_xmsg8_syn.sv

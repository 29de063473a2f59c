pls_pkg.sv
pls_chan_if.sv
pls_msg_rx_if.sv
pls_exec_if.sv
pls_holder_if.sv
pls_event_if.sv
pls_rmw_access_if.sv
pls_alu.sv
pls_rmw_lanes.sv
pls_rmw_access.sv
pls_rmw.sv
../syn/pls_rmw_syn.sv

dv/tb/tb_socket_if.sv
dv/tb/tb_pkg.sv
dv/tb/tb_port_checks.sv
dv/tb/tb_abort_order.sv
dv/tb/tb_top.sv

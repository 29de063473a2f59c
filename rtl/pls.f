pls_pkg.sv
pls_csr_map_pkg.sv
pls_reg_pkg.sv
pls_far_pkg.sv
pls_intake_pkg.sv
pls_chan_if.sv
pls_stop_if.sv
pls_msg_rx_if.sv
pls_grant_if.sv
pls_budget_if.sv
pls_exec_if.sv
pls_holder_if.sv
pls_linkstat_if.sv
pls_restart_if.sv
pls_watch_if.sv
pls_localwd_if.sv
pls_event_if.sv
pls_regcfg_if.sv
pls_far_if.sv
pls_rmw_access_if.sv
pls_intake_front_if.sv
pls_fifo.sv
pls_cshim.sv
pls_ioshim_tgt.sv
pls_ioshim.sv
pls_intake_front.sv
pls_intake.sv
pls_xmsg_tx.sv
pls_xmsg_rx.sv
pls_xmsg.sv
pls_arb_bank.sv
pls_arb.sv
pls_quiesce_seq.sv
pls_quiesce_local.sv
pls_quiesce.sv
pls_rmw_lanes.sv
pls_rmw_access.sv
pls_rmw.sv
pls_ras.sv
pls_ram_1r1w.sv
pls_alu.sv
pls_far_reject.sv
pls_reg.sv
pls_csr_tally.sv
pls_csr.sv
pls_far_track.sv
pls_far_exec.sv
pls_far_rsp.sv
pls_far.sv
pls_group_queue.sv
pls_group_collect.sv
pls_group_down.sv
pls_group_up.sv
pls_group.sv
pls_topology.sv
pls_top.sv

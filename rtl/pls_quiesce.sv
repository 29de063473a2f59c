// Quiesce unit with the global sequencer and the local stop controller.
module pls_quiesce
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS  = 4,
    parameter bit          GROUP_ENABLE = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input socket_t        socket_id,
    input socket_t        master_socket,  // the system master
    // Read only with GROUP_ENABLE
    /* verilator lint_off UNUSEDSIGNAL */
    input socket_t        local_master,   // this copy's master
    input logic           relay_active,
    input socket_mask_t   children,
    input socket_mask_t   relays,
    input group_map_t     socket_group,
    input group_masters_t group_masters,
    /* verilator lint_on UNUSEDSIGNAL */
    input timer_cfg_t     timers,

    pls_msg_rx_if.consumer msg_rx,
    pls_chan_if.tx seq_msg_tx,  // msg_tx_t, StopReq, Grant, Flush, Abort, Resume
    pls_chan_if.tx local_msg_tx,  // msg_tx_t, StopAck, FlushAck, AbortAck
    pls_grant_if.seq grant,
    pls_budget_if.seq budget,
    pls_watch_if.seq watch,
    pls_linkstat_if.mon linkstat,
    pls_stop_if.ctrl agent_stop[NumStopAgents],
    pls_holder_if.local_ctrl holder,
    pls_localwd_if.local_ctrl localwd,
    pls_restart_if.local_ctrl restart,
    pls_event_if.seq seq_events,
    pls_event_if.local_ctrl local_events
);

  logic    seq_illegal;
  logic    local_illegal;

  // SEQUENCER
  msg_tx_t seq_tx_flit;
  msg_tx_t local_tx_flit;

  pls_quiesce_seq #(
      .NUM_SOCKETS (NUM_SOCKETS),
      .GROUP_ENABLE(GROUP_ENABLE)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .socket_id       (socket_id),
      .master_socket   (master_socket),
      .children        (children),
      .relays          (relays),
      .socket_group    (socket_group),
      .group_masters   (group_masters),
      .init_limit      (watch.init_limit),
      .rx_valid        (msg_rx.valid),
      .rx_msg          (msg_rx.msg),
      .tx_valid        (seq_msg_tx.valid),
      .tx_ready        (seq_msg_tx.ready),
      .tx_flit         (seq_tx_flit),
      .pick_valid      (grant.pick_valid),
      .pick_requester  (grant.pick_requester),
      .pick_tenant     (grant.pick_tenant),
      .pick_class      (grant.pick_class),
      .take            (grant.take),
      .drop_valid      (grant.drop_valid),
      .drop_socket     (grant.drop_socket),
      .grant_valid     (budget.grant_valid),
      .grant_tenant    (budget.grant_tenant),
      .tenure_valid    (budget.tenure_valid),
      .tenure_tenant   (budget.tenure_tenant),
      .tenure_cycles   (budget.tenure_cycles),
      .phase           (watch.phase),
      .epoch           (watch.epoch),
      .holder          (watch.holder),
      .flush_again     (watch.flush_again),
      .abort_req       (watch.abort_req),
      .abort_cause     (watch.abort_cause),
      .link_up         (linkstat.link_up),
      .local_limit     (watch.local_limit),
      .link_limit      (watch.link_limit),
      .hold_limit      (watch.hold_limit),
      .holder_clear    (watch.holder_clear),
      .stop_latch      (watch.stop_latch),
      .grant_sent      (watch.grant_sent),
      .stale           (seq_events.seq_stale),
      .unexpected      (seq_events.seq_unexpected),
      .abort_sent      (seq_events.abort_valid),
      .abort_sent_cause(seq_events.abort_cause),
      .rx_illegal      (seq_illegal)
  );

  assign seq_msg_tx.flit = seq_tx_flit;

  // LOCAL STOP CONTROLLER
  logic [NumStopAgents-1:0] stop;
  logic [NumStopAgents-1:0] flush;
  logic [NumStopAgents-1:0] ack;
  logic [NumStopAgents-1:0] flush_done;
  logic [NumStopAgents-1:0] agent_debt;

  for (genvar a = 0; a < NumStopAgents; a++) begin : g_agent
    assign agent_stop[a].stop = stop[a];
    assign agent_stop[a].flush = flush[a];
    assign ack[a] = agent_stop[a].ack;
    assign flush_done[a] = agent_stop[a].flush_done;
    assign agent_debt[a] = agent_stop[a].debt;
  end

  pls_quiesce_local #(
      .GROUP_ENABLE(GROUP_ENABLE)
  ) u_local (
      .clk             (clk),
      .rst_n           (rst_n),
      .socket_id       (socket_id),
      .master_socket   (GROUP_ENABLE ? local_master : master_socket),
      .link_timeout    (timers.link_timeout),
      .relay_active    (relay_active),
      .rx_valid        (msg_rx.valid),
      .rx_msg          (msg_rx.msg),
      .tx_valid        (local_msg_tx.valid),
      .tx_ready        (local_msg_tx.ready),
      .tx_flit         (local_tx_flit),
      .stop            (stop),
      .flush           (flush),
      .ack             (ack),
      .flush_done      (flush_done),
      .holder_idle     (holder.idle),
      .abort_done      (holder.abort_done),
      .abort_committed (holder.abort_committed),
      .abort_debt      (holder.abort_debt || (|agent_debt)),
      .abort_epoch     (holder.abort_epoch),
      .release_agents  (localwd.release_agents),
      .stopped         (localwd.stopped),
      .agent_ack       (localwd.agent_ack),
      .init_taken      (localwd.init_taken),
      .link_limit      (restart.link_limit),
      .stale_event     (local_events.local_stale),
      .unexpected_event(local_events.local_unexpected),
      .rx_illegal      (local_illegal)
  );

  assign local_msg_tx.flit = local_tx_flit;

  // INITACK FIELDS
  // Order debt of a root port counts as for AbortAck
  assign restart.init_committed = holder.init_committed;
  assign restart.init_debt = holder.init_debt || (|agent_debt);

  // The flags and the timers are read by the bound checker. The timers
  // themselves run in the recovery unit.
  logic unused;
  assign unused = ^{seq_illegal, local_illegal, timers};

  // The executor may hand over a result held for a Resume that will not come
  assign holder.watchdog_release = localwd.release_agents;

endmodule

// Flat-port wrapper of the quiesce unit for equivalence runs.
module pls_quiesce_eqy
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  socket_t                            socket_id,
    input  socket_t                            master_socket,
    input  timer_cfg_t                         timers,
    input  logic           [   MaxSockets-1:0] rx_valid,
    input  lock_msg_t      [   MaxSockets-1:0] rx_msg,
    output logic                               seq_tx_valid,
    input  logic                               seq_tx_ready,
    output msg_tx_t                            seq_tx_flit,
    output logic                               local_tx_valid,
    input  logic                               local_tx_ready,
    output msg_tx_t                            local_tx_flit,
    input  logic                               pick_valid,
    input  requester_t                         pick_requester,
    input  tenant_t                            pick_tenant,
    input  lock_class_e                        pick_class,
    output logic                               take,
    output logic                               drop_valid,
    output socket_t                            drop_socket,
    output logic                               grant_valid,
    output tenant_t                            grant_tenant,
    output logic                               tenure_valid,
    output tenant_t                            tenure_tenant,
    output qcount_t                            tenure_cycles,
    output seq_phase_e                         phase,
    output epoch_t                             epoch,
    output requester_t                         holder,
    output logic                               flush_again,
    output logic                               stop_latch,
    input  logic                               abort_req,
    input  abort_cause_e                       abort_cause,
    input  timer_t                             local_limit,
    input  timer_t                             init_limit,
    input  socket_mask_t                       link_up,
    output logic           [NumStopAgents-1:0] stop,
    output logic           [NumStopAgents-1:0] flush,
    input  logic           [NumStopAgents-1:0] ack,
    input  logic           [NumStopAgents-1:0] flush_done,
    input  logic           [NumStopAgents-1:0] agent_debt,
    input  logic                               holder_idle,
    input  logic                               abort_done,
    input  logic                               abort_committed,
    input  logic                               abort_debt,
    input  epoch_t                             abort_epoch,
    output logic                               watchdog_release,
    output logic                               stopped,
    output logic           [NumStopAgents-1:0] agent_ack,
    input  logic                               release_agents,
    output logic           [              2:0] seq_stale,
    output logic           [              2:0] seq_unexpected,
    output logic                               abort_valid,
    output abort_cause_e                       abort_sent_cause,
    output logic                               local_stale,
    output logic                               local_unexpected,
    input  socket_t                            group_local_master,
    input  logic                               group_relay_active,
    input  socket_mask_t                       group_children,
    input  socket_mask_t                       group_relays,
    input  group_map_t                         group_map,
    input  group_masters_t                     group_masters
);

  pls_msg_rx_if msg_rx ();
  pls_chan_if #(.T(msg_tx_t)) seq_msg_tx ();
  pls_chan_if #(.T(msg_tx_t)) local_msg_tx ();
  pls_grant_if grant ();
  pls_budget_if budget ();
  pls_watch_if watch ();
  pls_linkstat_if linkstat ();
  pls_stop_if agent_stop[NumStopAgents] ();
  pls_holder_if holder_port ();
  pls_localwd_if localwd ();
  pls_event_if events ();

  assign msg_rx.valid = rx_valid;
  assign msg_rx.msg = rx_msg;
  assign seq_tx_valid = seq_msg_tx.valid;
  assign seq_tx_flit = seq_msg_tx.flit;
  assign seq_msg_tx.ready = seq_tx_ready;
  assign local_tx_valid = local_msg_tx.valid;
  assign local_tx_flit = local_msg_tx.flit;
  assign local_msg_tx.ready = local_tx_ready;

  assign grant.pick_valid = pick_valid;
  assign grant.pick_requester = pick_requester;
  assign grant.pick_tenant = pick_tenant;
  assign grant.pick_class = pick_class;
  assign take = grant.take;
  assign drop_valid = grant.drop_valid;
  assign drop_socket = grant.drop_socket;

  assign grant_valid = budget.grant_valid;
  assign grant_tenant = budget.grant_tenant;
  assign tenure_valid = budget.tenure_valid;
  assign tenure_tenant = budget.tenure_tenant;
  assign tenure_cycles = budget.tenure_cycles;

  assign phase = watch.phase;
  assign epoch = watch.epoch;
  assign holder = watch.holder;
  assign flush_again = watch.flush_again;
  assign stop_latch = watch.stop_latch;
  assign watch.abort_req = abort_req;
  assign watch.abort_cause = abort_cause;
  assign watch.local_limit = local_limit;
  assign watch.init_limit = init_limit;

  assign linkstat.replay_valid = 1'b0;
  assign linkstat.replay_socket = '0;
  assign linkstat.replay_type = MsgLockReq;
  assign linkstat.replay_epoch = '0;
  assign linkstat.link_up = link_up;
  assign linkstat.send_room = '0;

  for (genvar a = 0; a < NumStopAgents; a++) begin : g_agent
    assign stop[a] = agent_stop[a].stop;
    assign flush[a] = agent_stop[a].flush;
    assign agent_stop[a].ack = ack[a];
    assign agent_stop[a].flush_done = flush_done[a];
    assign agent_stop[a].debt = agent_debt[a];
  end

  assign holder_port.idle = holder_idle;
  assign holder_port.access_idle = 1'b0;
  assign holder_port.abort_done = abort_done;
  assign holder_port.abort_committed = abort_committed;
  assign holder_port.abort_debt = abort_debt;
  assign holder_port.abort_epoch = abort_epoch;
  assign watchdog_release = holder_port.watchdog_release;

  assign stopped = localwd.stopped;
  assign agent_ack = localwd.agent_ack;
  assign localwd.release_agents = release_agents;

  assign seq_stale = events.seq_stale;
  assign seq_unexpected = events.seq_unexpected;
  assign abort_valid = events.abort_valid;
  assign abort_sent_cause = events.abort_cause;
  assign local_stale = events.local_stale;
  assign local_unexpected = events.local_unexpected;

  // The reference has no group inputs, and the design must not read them
  // in the default build, so they stay free.
`ifdef PLS_BEFORE_GROUPS
  logic unused;
  assign unused = ^{
    group_local_master, group_relay_active, group_children, group_relays, group_map, group_masters
  };

  pls_quiesce #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_quiesce (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .timers       (timers),
      .msg_rx       (msg_rx),
      .seq_msg_tx   (seq_msg_tx),
      .local_msg_tx (local_msg_tx),
      .grant        (grant),
      .budget       (budget),
      .watch        (watch),
      .linkstat     (linkstat),
      .agent_stop   (agent_stop),
      .holder       (holder_port),
      .localwd      (localwd),
      .seq_events   (events),
      .local_events (events)
  );
`else
  pls_quiesce #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_quiesce (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .local_master (group_local_master),
      .relay_active (group_relay_active),
      .children     (group_children),
      .relays       (group_relays),
      .socket_group (group_map),
      .group_masters(group_masters),
      .timers       (timers),
      .msg_rx       (msg_rx),
      .seq_msg_tx   (seq_msg_tx),
      .local_msg_tx (local_msg_tx),
      .grant        (grant),
      .budget       (budget),
      .watch        (watch),
      .linkstat     (linkstat),
      .agent_stop   (agent_stop),
      .holder       (holder_port),
      .localwd      (localwd),
      .seq_events   (events),
      .local_events (events)
  );
`endif

endmodule

// Flat-port wrapper of the recovery unit for equivalence runs.
module pls_ras_eqy
  import pls_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  socket_t                          socket_id,
    input  socket_t                          master_socket,
    input  timer_cfg_t                       timers,
    input  seq_phase_e                       phase,
    input  epoch_t                           epoch,
    input  requester_t                       holder,
    input  logic                             flush_again,
    input  logic                             stop_latch,
    output logic                             abort_req,
    output abort_cause_e                     abort_cause,
    output timer_t                           local_limit,
    output timer_t                           init_limit,
    input  logic                             stopped,
    input  logic         [NumStopAgents-1:0] agent_ack,
    output logic                             release_agents,
    input  logic                             replay_valid,
    input  socket_t                          replay_socket,
    input  msg_type_e                        replay_type,
    input  epoch_t                           replay_epoch,
    input  socket_mask_t                     link_up,
    input  logic                             access_idle,
    input  logic                             torn_valid,
    input  paddr_t                           torn_addr0,
    input  paddr_t                           torn_addr1,
    input  logic                             expired_valid,
    input  paddr_t                           expired_addr,
    input  logic         [   MaxSockets-1:0] rx_valid,
    input  lock_msg_t    [   MaxSockets-1:0] rx_msg,
    output logic                             error_valid,
    output err_entry_t                       error_entry,
    output logic         [              3:0] error_more,
    output logic                             error_fill,
    output logic                             error_abort,
    output logic                             err_valid,
    input  logic                             group_multi,
    input  socket_mask_t                     group_relays
);

  pls_watch_if watch ();
  pls_localwd_if localwd ();
  pls_linkstat_if linkstat ();
  pls_holder_if holder_port ();
  pls_msg_rx_if msg_rx ();
  pls_event_if events ();

  assign watch.phase = phase;
  assign watch.epoch = epoch;
  assign watch.holder = holder;
  assign watch.flush_again = flush_again;
  assign watch.stop_latch = stop_latch;
  assign abort_req = watch.abort_req;
  assign abort_cause = watch.abort_cause;
  assign local_limit = watch.local_limit;
  assign init_limit = watch.init_limit;

  assign localwd.stopped = stopped;
  assign localwd.agent_ack = agent_ack;
  assign release_agents = localwd.release_agents;

  assign linkstat.replay_valid = replay_valid;
  assign linkstat.replay_socket = replay_socket;
  assign linkstat.replay_type = replay_type;
  assign linkstat.replay_epoch = replay_epoch;
  assign linkstat.link_up = link_up;
  assign linkstat.send_room = '0;

  assign holder_port.access_idle = access_idle;
  assign holder_port.torn_valid = torn_valid;
  assign holder_port.torn_addr0 = torn_addr0;
  assign holder_port.torn_addr1 = torn_addr1;
  assign holder_port.expired_valid = expired_valid;
  assign holder_port.expired_addr = expired_addr;

  assign msg_rx.valid = rx_valid;
  assign msg_rx.msg = rx_msg;

  assign error_valid = events.error_valid;
  assign error_entry = events.error_entry;
  assign error_more = events.error_more;
  assign error_fill = events.error_fill;
  assign error_abort = events.error_abort;

  // The reference has no group inputs, and the design must not read them
  // in the default build, so they stay free.
`ifdef PLS_BEFORE_GROUPS
  logic unused;
  assign unused = ^{group_multi, group_relays};

  pls_ras u_ras (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .timers       (timers),
      .watch        (watch),
      .localwd      (localwd),
      .linkstat     (linkstat),
      .holder       (holder_port),
      .msg_rx       (msg_rx),
      .events       (events),
      .err_valid    (err_valid)
  );
`else
  pls_ras u_ras (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .multi_group  (group_multi),
      .relays       (group_relays),
      .timers       (timers),
      .watch        (watch),
      .localwd      (localwd),
      .linkstat     (linkstat),
      .holder       (holder_port),
      .msg_rx       (msg_rx),
      .events       (events),
      .err_valid    (err_valid)
  );
`endif

endmodule

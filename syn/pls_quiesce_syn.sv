// Synthesis shell of the sequencer and local stop controller with its message channels flattened.
module pls_quiesce_syn
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4
) (
    input logic       clk,
    input logic       rst_n,
    input socket_t    socket_id,
    input socket_t    master_socket,
    input timer_cfg_t timers,

    output logic    seq_msg_tx_valid,
    input  logic    seq_msg_tx_ready,
    output msg_tx_t seq_msg_tx_flit,
    output logic    local_msg_tx_valid,
    input  logic    local_msg_tx_ready,
    output msg_tx_t local_msg_tx_flit,

    pls_msg_rx_if.consumer    msg_rx,
    pls_grant_if.seq          grant,
    pls_budget_if.seq         budget,
    pls_watch_if.seq          watch,
    pls_linkstat_if.mon       linkstat,
    pls_stop_if.ctrl          agent_stop  [NumStopAgents],
    pls_holder_if.local_ctrl  holder,
    pls_localwd_if.local_ctrl localwd,
    pls_restart_if.local_ctrl restart,
    pls_event_if.seq          seq_events,
    pls_event_if.local_ctrl   local_events
);

  pls_chan_if #(.T(msg_tx_t)) seq_msg_tx ();
  pls_chan_if #(.T(msg_tx_t)) local_msg_tx ();

  assign seq_msg_tx_valid   = seq_msg_tx.valid;
  assign seq_msg_tx_flit    = seq_msg_tx.flit;
  assign seq_msg_tx.ready   = seq_msg_tx_ready;
  assign local_msg_tx_valid = local_msg_tx.valid;
  assign local_msg_tx_flit  = local_msg_tx.flit;
  assign local_msg_tx.ready = local_msg_tx_ready;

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
      .holder       (holder),
      .localwd      (localwd),
      .restart      (restart),
      .seq_events   (seq_events),
      .local_events (local_events)
  );

endmodule

// Synthesis shell of the relay with its message channel flattened.
module pls_group_syn
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = MaxSockets
) (
    input logic         clk,
    input logic         rst_n,
    input socket_t      socket_id,
    input socket_t      system_master,
    input socket_mask_t members,
    input logic         active,
    input timer_cfg_t   timers,

    pls_msg_rx_if.consumer msg_rx,
    pls_linkstat_if.mon    linkstat,

    output logic    msg_tx_valid,
    input  logic    msg_tx_ready,
    output msg_tx_t msg_tx_flit,

    input  logic         exec_idle,
    output socket_mask_t restart_links,
    output logic         hold_init_ack,
    output group_event_t events
);

  pls_chan_if #(.T(msg_tx_t)) msg_tx ();

  assign msg_tx_valid = msg_tx.valid;
  assign msg_tx_flit  = msg_tx.flit;
  assign msg_tx.ready = msg_tx_ready;

  pls_group #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_group (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .system_master(system_master),
      .members      (members),
      .active       (active),
      .timers       (timers),
      .msg_rx       (msg_rx),
      .linkstat     (linkstat),
      .msg_tx       (msg_tx),
      .exec_idle    (exec_idle),
      .restart_links(restart_links),
      .hold_init_ack(hold_init_ack),
      .events       (events)
  );

endmodule

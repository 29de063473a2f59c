// Synthesis shell of the messenger with its producer channels flattened.
module pls_xmsg_syn
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4
) (
    input logic       clk,
    input logic       rst_n,
    input socket_t    socket_id,
    input socket_t    master_socket,
    input logic       exec_idle,
    input timer_cfg_t timers,
    input timer_t     link_limit,
    input logic       init_committed,
    input logic       init_debt,

    input  logic    [NumMsgProducers-1:0] msg_tx_valid,
    output logic    [NumMsgProducers-1:0] msg_tx_ready,
    input  msg_tx_t [NumMsgProducers-1:0] msg_tx_flit,

    pls_msg_rx_if.xmsg   msg_rx,
    pls_linkstat_if.xmsg linkstat,

    output logic       [NUM_SOCKETS-1:0] link_tx_valid,
    output link_flit_t [NUM_SOCKETS-1:0] link_tx_flit,
    input  logic       [NUM_SOCKETS-1:0] link_rx_valid,
    input  link_flit_t [NUM_SOCKETS-1:0] link_rx_flit
);

  pls_restart_if restart ();

  assign restart.link_limit     = link_limit;
  assign restart.init_committed = init_committed;
  assign restart.init_debt      = init_debt;

  pls_chan_if #(.T(msg_tx_t)) msg_tx[NumMsgProducers] ();

  for (genvar p = 0; p < NumMsgProducers; p++) begin : g_producer
    assign msg_tx[p].valid = msg_tx_valid[p];
    assign msg_tx[p].flit  = msg_tx_flit[p];
    assign msg_tx_ready[p] = msg_tx[p].ready;
  end

  pls_xmsg #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_xmsg (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .exec_idle    (exec_idle),
      .timers       (timers),
      .link_peers   ('0),
      .restart_links('0),
      .hold_init_ack(1'b0),
      .msg_tx       (msg_tx),
      .msg_rx       (msg_rx),
      .linkstat     (linkstat),
      .restart      (restart),
      .link_tx_valid(link_tx_valid),
      .link_tx_flit (link_tx_flit),
      .link_rx_valid(link_rx_valid),
      .link_rx_flit (link_rx_flit)
  );

endmodule

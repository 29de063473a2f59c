// Flat-port wrapper of the lock messenger for equivalence runs.
module pls_xmsg_eqy
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4,
    localparam int unsigned NumLinks = (NUM_SOCKETS > 4) ? MaxLinks : NUM_SOCKETS
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  socket_t                                           socket_id,
    input  socket_t                                           master_socket,
    input  logic                                              exec_idle,
    input  timer_cfg_t                                        timers,
    input  logic         [NumMsgProducers-1:0]                tx_valid,
    output logic         [NumMsgProducers-1:0]                tx_ready,
    input  msg_tx_t      [NumMsgProducers-1:0]                tx_flit,
    output logic         [     MaxSockets-1:0]                rx_valid,
    output lock_msg_t    [     MaxSockets-1:0]                rx_msg,
    output logic                                              replay_valid,
    output socket_t                                           replay_socket,
    output msg_type_e                                         replay_type,
    output epoch_t                                            replay_epoch,
    output socket_mask_t                                      link_up,
    output logic         [     MaxSockets-1:0][SendRoomW-1:0] send_room,
    output logic         [       NumLinks-1:0]                link_tx_valid,
    output link_flit_t   [       NumLinks-1:0]                link_tx_flit,
    input  logic         [       NumLinks-1:0]                link_rx_valid,
    input  link_flit_t   [       NumLinks-1:0]                link_rx_flit
);

  pls_chan_if #(.T(msg_tx_t)) msg_tx[NumMsgProducers] ();
  pls_msg_rx_if msg_rx ();
  pls_linkstat_if linkstat ();

  for (genvar p = 0; p < NumMsgProducers; p++) begin : g_producer
    assign msg_tx[p].valid = tx_valid[p];
    assign msg_tx[p].flit  = tx_flit[p];
    assign tx_ready[p]     = msg_tx[p].ready;
  end

  assign rx_valid = msg_rx.valid;
  assign rx_msg = msg_rx.msg;
  assign replay_valid = linkstat.replay_valid;
  assign replay_socket = linkstat.replay_socket;
  assign replay_type = linkstat.replay_type;
  assign replay_epoch = linkstat.replay_epoch;
  assign link_up = linkstat.link_up;
  assign send_room = linkstat.send_room;

  // The messenger before the link straps, read as the reference of the
  // equivalence run, has no strap, relay or restart inputs. The restart port
  // gives the registers' link timeout and an InitAck without commit or debt,
  // as in a copy that has taken no StopReq and has no operation.
`ifndef PLS_XMSG_BEFORE_STRAPS
  pls_restart_if restart ();

  assign restart.link_limit = timers.link_timeout;
  assign restart.init_committed = 1'b0;
  assign restart.init_debt = 1'b0;
`endif

  pls_xmsg #(
      .NUM_SOCKETS(NUM_SOCKETS)
  ) u_xmsg (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .exec_idle    (exec_idle),
      .timers       (timers),
`ifndef PLS_XMSG_BEFORE_STRAPS
      .link_peers   ('0),
      .restart_links('0),
      .hold_init_ack(1'b0),
      .restart      (restart),
`endif
      .msg_tx       (msg_tx),
      .msg_rx       (msg_rx),
      .linkstat     (linkstat),
      .link_tx_valid(link_tx_valid),
      .link_tx_flit (link_tx_flit),
      .link_rx_valid(link_rx_valid),
      .link_rx_flit (link_rx_flit)
  );

endmodule

// Bound assertions of the lock messenger.
module pls_xmsg_chk
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4,
    parameter int unsigned NUM_LINKS = NUM_SOCKETS,
    parameter int unsigned NUM_PRODUCERS = NumMsgProducers,
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam bit Mapped = NUM_SOCKETS > 4,
    localparam int unsigned NumPeers = Mapped ? NUM_LINKS : NUM_SOCKETS - 1,
    localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned BufferCountW = $clog2(ReplayDepth + 1),
    localparam int unsigned NumReportSources = 2 * NumPeers
) (
    input logic        clk,
    input logic        rst_n,
    input socket_t     socket_id,
    // Read above four sockets only
    /* verilator lint_off UNUSEDSIGNAL */
    input link_peers_t link_peers,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic    [NUM_PRODUCERS-1:0] producer_valid,
    input logic    [NUM_PRODUCERS-1:0] producer_ready,
    input msg_tx_t [NUM_PRODUCERS-1:0] producer_flit,

    input logic         [ NUM_LINKS-1:0] link_tx_valid,
    input link_flit_t   [ NUM_LINKS-1:0] link_tx_flit,
    input logic         [MaxSockets-1:0] rx_valid,
    input socket_mask_t                  link_up,

    input logic       [NumPeers-1:0]                   peer_tx_valid,
    input link_flit_t [NumPeers-1:0]                   peer_tx_flit,
    input logic       [NumPeers-1:0]                   peer_link_up,
    input logic       [NumPeers-1:0][ QueueCountW-1:0] peer_queue_count,
    input logic       [NumPeers-1:0][BufferCountW-1:0] peer_buffer_count,
    input logic       [NumPeers-1:0][BufferCountW-1:0] peer_sent_count,

    input logic [NumReportSources-1:0] report_push,
    input logic [NumReportSources-1:0] report_room,
    input logic                        replay_valid
);

  // LINK PORTS
  // The far socket of every port, and the sockets reached through a port or
  // the loopback
  socket_t      port_socket[NUM_LINKS];
  socket_mask_t reachable;

  always_comb begin
    reachable = '0;
    reachable[socket_id] = 1'b1;
    for (int l = 0; l < NUM_LINKS; l++) begin
      port_socket[l] = Mapped ? link_peers[l] : socket_t'(l);
      reachable[port_socket[l]] = 1'b1;
    end
  end

  // PRODUCER HANDSHAKES
  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_producer
    assert property (@(posedge clk) disable iff (!rst_n)
        producer_valid[p] |-> (producer_flit[p].dst & ~reachable) == '0)
    else $error("producer %0d names a socket without a link port", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        producer_valid[p] && !producer_ready[p] |=> producer_valid[p] && $stable(
        producer_flit[p]
    ))
    else $error("producer %0d dropped or changed its message before it was taken", p);

    assert property (@(posedge clk) disable iff (!rst_n) producer_ready[p] |-> producer_valid[p]);
  end

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(producer_ready))
  else $error("more than one message taken in a cycle");

  // Nothing moves while the messenger is in reset. The outputs are
  // registered, so they are checked from the second cycle of a reset.
  logic [NumPeers-1:0] link_up_before;

  always_ff @(posedge clk) link_up_before <= peer_link_up;

  assert property (@(posedge clk) !rst_n |-> producer_ready == '0);
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> link_tx_valid == '0);
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> rx_valid == '0);

  // LINKS
  for (genvar s = NUM_SOCKETS; s < MaxSockets; s++) begin : g_absent
    assert property (@(posedge clk) disable iff (!rst_n) !rx_valid[s])
    else $error("delivery from socket %0d outside the system", s);
  end

  for (genvar s = 0; s < MaxSockets; s++) begin : g_unlinked
    assert property (@(posedge clk) disable iff (!rst_n) !reachable[s] |-> !rx_valid[s])
    else $error("delivery from socket %0d, which has no link port", s);

    assert property (@(posedge clk) disable iff (!rst_n) !reachable[s] |-> !link_up[s])
    else $error("link to socket %0d up without a link port", s);
  end

  for (genvar l = 0; l < NUM_LINKS; l++) begin : g_link
    assert property (@(posedge clk) disable iff (!rst_n)
        port_socket[l] == socket_id |-> !link_tx_valid[l])
    else $error("flit sent on the own or an unused link port %0d", l);

    assert property (@(posedge clk) disable iff (!rst_n)
        link_tx_valid[l] && link_tx_flit[l].msg_valid && link_tx_flit[l].msg.mtype == MsgInit
        |-> !link_tx_flit[l].ack_valid)
    else $error("Init on link port %0d carries an acknowledgement", l);
  end

  // WINDOWS AND QUEUES
  for (genvar p = 0; p < NumPeers; p++) begin : g_peer
    assert property (@(posedge clk) disable iff (!rst_n)
        peer_queue_count[p] <= QueueCountW'(QUEUE_DEPTH))
    else $error("transmit queue of peer %0d overflowed", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_buffer_count[p] <= BufferCountW'(ReplayDepth))
    else $error("replay buffer of peer %0d overflowed", p);

    assert property (@(posedge clk) disable iff (!rst_n) peer_sent_count[p] <= peer_buffer_count[p])
    else $error("peer %0d has more messages sent than buffered", p);

    // A lock message goes out for the first time only on a link that is up
    assert property (@(posedge clk) disable iff (!rst_n)
        peer_tx_valid[p] && peer_tx_flit[p].msg_valid && !peer_tx_flit[p].replayed &&
        peer_tx_flit[p].msg.mtype != MsgInit && peer_tx_flit[p].msg.mtype != MsgInitAck
        |-> link_up_before[p])
    else $error("message sent to peer %0d before its link was up", p);

    cover property (@(posedge clk) disable iff (!rst_n) peer_buffer_count[p] ==
        BufferCountW'(ReplayDepth));
    cover property (@(posedge clk) disable iff (!rst_n) $fell(peer_link_up[p]));
  end

  // REPLAY REPORTS
  assert property (@(posedge clk) disable iff (!rst_n) (report_push & ~report_room) == '0)
  else $error("replay report lost");

  cover property (@(posedge clk) disable iff (!rst_n) replay_valid);

endmodule

bind pls_xmsg pls_xmsg_chk #(
    .NUM_SOCKETS  (NUM_SOCKETS),
    .NUM_LINKS    (NUM_LINKS),
    .NUM_PRODUCERS(NUM_PRODUCERS),
    .QUEUE_DEPTH  (QueueDepth)
) u_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .socket_id        (socket_id),
    .link_peers       (link_peers),
    .producer_valid   (producer_valid),
    .producer_ready   (producer_ready),
    .producer_flit    (producer_flit),
    .link_tx_valid    (link_tx_valid),
    .link_tx_flit     (link_tx_flit),
    .rx_valid         (rx_valid),
    .link_up          (link_up),
    .peer_tx_valid    (peer_tx_valid),
    .peer_tx_flit     (peer_tx_flit),
    .peer_link_up     (peer_link_up),
    .peer_queue_count (peer_queue_count),
    .peer_buffer_count(peer_buffer_count),
    .peer_sent_count  (peer_sent_count),
    .report_push      (report_push),
    .report_room      (report_room),
    .replay_valid     (linkstat.replay_valid)
);

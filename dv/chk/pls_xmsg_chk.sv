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
    input logic                        replay_valid,

    input timer_t    link_limit,
    input logic      init_committed,
    input logic      init_debt,
    input lock_msg_t accept_msg,

    input logic       [NumPeers-1:0] peer_rx_valid,
    input link_flit_t                peer_rx_flit      [NumPeers],
    input logic       [NumPeers-1:0] peer_deliver_valid,
    input lock_msg_t                 peer_deliver_msg  [NumPeers],
    input logic       [NumPeers-1:0] peer_master,
    input logic       [NumPeers-1:0] peer_push,
    input logic       [NumPeers-1:0] peer_fence,
    input logic       [NumPeers-1:0] peer_fence_held,
    input logic       [NumPeers-1:0] peer_answer_build,
    input logic       [NumPeers-1:0] peer_init_in,
    input logic       [NumPeers-1:0] peer_link_lost,
    input logic       [NumPeers-1:0] peer_rx_up,
    input seq_t       [NumPeers-1:0] peer_rx_expected,
    input logic       [NumPeers-1:0] peer_ack_in_valid,
    input logic       [NumPeers-1:0] peer_round_start,
    input timer_t     [NumPeers-1:0] peer_round_age
);

  function automatic logic lock_message(link_flit_t flit);
    return flit.msg_valid && flit.msg.mtype != MsgInit && flit.msg.mtype != MsgInitAck;
  endfunction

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

  // LINK RESYNCHRONIZATION
  // A receiver that is not up delivers only Init and InitAck and ignores
  // acknowledgements. It comes up only on a fresh InitAck that names the last
  // Init sent on the port, and numbering starts again behind that InitAck.
  // An Init counts as sent from the cycle in which it is on the port, as in
  // the receiver. A restarted copy can take the answer to its earlier copy's
  // Init in the cycle in which its own Init of the same number leaves.
  for (genvar p = 0; p < NumPeers; p++) begin : g_resync
    logic       init_now;
    logic       init_known;
    seq_t       init_seq;
    logic       rx_valid_before;
    link_flit_t rx_flit_before;
    logic       init_before;
    seq_t       init_seq_before;

    assign init_now = peer_tx_valid[p] && peer_tx_flit[p].msg_valid &&
        !peer_tx_flit[p].replayed && peer_tx_flit[p].msg.mtype == MsgInit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        init_known <= 1'b0;
      end else if (init_now) begin
        init_known <= 1'b1;
        init_seq   <= peer_tx_flit[p].seq;
      end
    end

    // The flit of the previous cycle, kept by hand because $past of an
    // element of an unpacked struct array reads 0 in Verilator
    always_ff @(posedge clk) begin
      rx_valid_before <= peer_rx_valid[p];
      rx_flit_before  <= peer_rx_flit[p];
      init_before     <= init_known || init_now;
      init_seq_before <= init_now ? peer_tx_flit[p].seq : init_seq;
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_deliver_valid[p] && peer_deliver_msg[p].mtype != MsgInit &&
        peer_deliver_msg[p].mtype != MsgInitAck |-> $past(
        peer_rx_up[p]
    ))
    else $error("lock message from peer %0d delivered while its link was not up", p);

    assert property (@(posedge clk) disable iff (!rst_n) !peer_rx_up[p] |-> !peer_ack_in_valid[p])
    else $error("acknowledgement from peer %0d taken while its link was not up", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        !peer_rx_up[p] ##1 peer_rx_up[p] |-> rx_valid_before && rx_flit_before.msg_valid &&
        !rx_flit_before.replayed && rx_flit_before.msg.mtype == MsgInitAck && init_before &&
        rx_flit_before.ack == seq_t'(init_seq_before + 1'b1))
    else $error("link from peer %0d came up without the InitAck of its own Init", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        !peer_rx_up[p] ##1 peer_rx_up[p] |->
        peer_rx_expected[p] == seq_t'(rx_flit_before.seq + 1'b1))
    else $error("numbering from peer %0d did not restart behind its InitAck", p);
  end

  // MASTER FENCE
  // From the master's Init or the drop of its link until our InitAck has left,
  // no lock message leaves toward the master, and every message other than
  // LockReq is dropped on arrival.
  for (genvar p = 0; p < NumPeers; p++) begin : g_fence
    assert property (@(posedge clk) disable iff (!rst_n)
        peer_master[p] && (peer_init_in[p] || peer_link_lost[p]) |-> peer_fence[p])
    else $error("Init or drop of the master link %0d did not raise the fence", p);

    assert property (@(posedge clk) disable iff (!rst_n) !peer_master[p] |-> !peer_fence[p])
    else $error("fence raised on link %0d, which does not lead to the master", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_fence[p] |=> !(peer_tx_valid[p] && lock_message(
        peer_tx_flit[p]
    )))
    else $error("lock message sent to the master on link %0d inside the fence", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_master[p] && (peer_init_in[p] || peer_link_lost[p]) |=>
        peer_queue_count[p] <= QueueCountW'(1) && peer_fence_held[p])
    else $error("messages queued toward the master on link %0d survived its Init", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_fence_held[p] && !peer_init_in[p] && !peer_link_lost[p] && peer_push[p] &&
        accept_msg.mtype != MsgLockReq |=> peer_queue_count[p] == $past(
        peer_queue_count[p]
    ))
    else $error("message other than LockReq queued toward the master on link %0d", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_fence_held[p] ##1 !peer_fence_held[p] |->
        (peer_tx_valid[p] && peer_tx_flit[p].msg_valid && !peer_tx_flit[p].replayed &&
         peer_tx_flit[p].msg.mtype == MsgInitAck) || peer_link_up[p])
    else $error("fence on link %0d ended before the InitAck left", p);

    cover property (@(posedge clk) disable iff (!rst_n)
        peer_fence_held[p] && peer_push[p] && accept_msg.mtype != MsgLockReq);
    cover property (@(posedge clk) disable iff (!rst_n)
        peer_fence_held[p] && peer_push[p] && accept_msg.mtype == MsgLockReq);
  end

  // INITACK FIELDS
  // The answer to the master's Init carries committed and debt as they stood
  // when it was built. Answers to other sockets carry neither.
  for (genvar p = 0; p < NumPeers; p++) begin : g_answer
    logic built_committed;
    logic built_debt;

    always_ff @(posedge clk) begin
      if (peer_answer_build[p]) begin
        built_committed <= peer_master[p] && init_committed;
        built_debt      <= peer_master[p] && init_debt;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        peer_tx_valid[p] && peer_tx_flit[p].msg_valid && peer_tx_flit[p].msg.mtype == MsgInitAck
        |-> peer_tx_flit[p].msg.committed == built_committed &&
        peer_tx_flit[p].msg.debt == built_debt)
    else $error("InitAck on link %0d does not carry committed and debt as built", p);
  end

  // LINK TIMEOUT
  for (genvar p = 0; p < NumPeers; p++) begin : g_timeout
    assert property (@(posedge clk) disable iff (!rst_n)
        peer_round_start[p] |-> peer_round_age[p] > link_limit)
    else $error("replay on link %0d before the link limit in use", p);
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
    .clk               (clk),
    .rst_n             (rst_n),
    .socket_id         (socket_id),
    .link_peers        (link_peers),
    .producer_valid    (producer_valid),
    .producer_ready    (producer_ready),
    .producer_flit     (producer_flit),
    .link_tx_valid     (link_tx_valid),
    .link_tx_flit      (link_tx_flit),
    .rx_valid          (rx_valid),
    .link_up           (link_up),
    .peer_tx_valid     (peer_tx_valid),
    .peer_tx_flit      (peer_tx_flit),
    .peer_link_up      (peer_link_up),
    .peer_queue_count  (peer_queue_count),
    .peer_buffer_count (peer_buffer_count),
    .peer_sent_count   (peer_sent_count),
    .report_push       (report_push),
    .report_room       (report_room),
    .replay_valid      (linkstat.replay_valid),
    .link_limit        (restart.link_limit),
    .init_committed    (restart.init_committed),
    .init_debt         (restart.init_debt),
    .accept_msg        (accept_flit.msg),
    .peer_rx_valid     (peer_rx_valid),
    .peer_rx_flit      (peer_rx_flit),
    .peer_deliver_valid(peer_deliver_valid),
    .peer_deliver_msg  (peer_deliver_msg),
    .peer_master       (peer_master),
    .peer_push         (peer_push),
    .peer_fence        (peer_fence),
    .peer_fence_held   (peer_fence_held),
    .peer_answer_build (peer_answer_build),
    .peer_init_in      (peer_init_in),
    .peer_link_lost    (peer_link_lost),
    .peer_rx_up        (peer_rx_up),
    .peer_rx_expected  (peer_rx_expected),
    .peer_ack_in_valid (peer_ack_in_valid),
    .peer_round_start  (peer_round_start),
    .peer_round_age    (peer_round_age)
);

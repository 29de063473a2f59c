// Inter-socket lock messenger with one credited link per peer and a loopback.
module pls_xmsg
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS   = 4,
    parameter int unsigned NUM_LINKS     = (NUM_SOCKETS > 4) ? MaxLinks : NUM_SOCKETS,
    parameter int unsigned NUM_PRODUCERS = NumMsgProducers
) (
    input logic         clk,
    input logic         rst_n,
    input socket_t      socket_id,
    input socket_t      master_socket,
    input logic         exec_idle,      // the executor has no access outstanding or left to issue
    // The link timeout in use comes from the restart port
    /* verilator lint_off UNUSEDSIGNAL */
    input timer_cfg_t   timers,
    // Read above four sockets only
    input link_peers_t  link_peers,     // far socket of each link port, own if unused
    /* verilator lint_on UNUSEDSIGNAL */
    input socket_mask_t restart_links,  // start the links to these sockets over
    input logic         hold_init_ack,  // hold the InitAck to the master

    pls_chan_if.rx msg_tx[NUM_PRODUCERS],  // msg_tx_t from each producer
    pls_msg_rx_if.xmsg msg_rx,
    pls_linkstat_if.xmsg linkstat,
    pls_restart_if.xmsg restart,

    // LINKS, BY PEER SOCKET UP TO FOUR SOCKETS, BY STRAP ABOVE
    output logic       [NUM_LINKS-1:0] link_tx_valid,
    output link_flit_t [NUM_LINKS-1:0] link_tx_flit,
    input  logic       [NUM_LINKS-1:0] link_rx_valid,
    input  link_flit_t [NUM_LINKS-1:0] link_rx_flit
);

  localparam bit Mapped = NUM_SOCKETS > 4;
  localparam int unsigned NumPeers = Mapped ? NUM_LINKS : NUM_SOCKETS - 1;
  localparam int unsigned LinkIndexW = (NUM_LINKS > 2) ? $clog2(NUM_LINKS) : 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountW = $clog2(QueueDepth + 1);
  localparam int unsigned BufferCountW = $clog2(ReplayDepth + 1);
  localparam int unsigned ProducerW = $clog2(NUM_PRODUCERS);
  localparam int unsigned NumReportSources = 2 * NumPeers;
  localparam int unsigned ReportSourceW = (NumReportSources > 1) ? $clog2(NumReportSources) : 1;
  localparam int unsigned TxReportDepth = 2;
  localparam int unsigned RxReportDepth = ReplayDepth;

  typedef struct packed {
    socket_t   socket;
    msg_type_e mtype;
    epoch_t    epoch;
  } report_t;

  // PRODUCER PORTS
  logic    [NUM_PRODUCERS-1:0] producer_valid;
  logic    [NUM_PRODUCERS-1:0] producer_ready;
  msg_tx_t [NUM_PRODUCERS-1:0] producer_flit;

  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_producer
    assign producer_valid[p] = msg_tx[p].valid;
    assign producer_flit[p]  = msg_tx[p].flit;
    assign msg_tx[p].ready   = producer_ready[p];
  end

  // PEER NUMBERING
  // Up to four sockets peer p is the p-th socket after skipping our own, and
  // its link port is that socket's. Above four, peer p is link port p and its
  // far socket is strapped.
  socket_t                  peer_socket     [NumPeers];
  logic    [LinkIndexW-1:0] peer_link       [NumPeers];
  logic    [  NumPeers-1:0] peer_used;
  logic    [  NumPeers-1:0] peer_rst_n;
  logic    [  NumPeers-1:0] peer_room;
  logic    [  NumPeers-1:0] peer_fence_held;
  logic    [MaxSockets-1:0] socket_room;
  logic    [MaxSockets-1:0] socket_fenced;

  if (Mapped) begin : g_strapped
    if (NUM_LINKS > MaxLinks) begin : g_too_many
      $error("NUM_LINKS exceeds MaxLinks");
    end

    always_comb begin
      for (int p = 0; p < NumPeers; p++) begin
        peer_socket[p] = link_peers[p];
        peer_link[p]   = LinkIndexW'(p);
        peer_used[p]   = link_peers[p] != socket_id;
      end
    end
  end else begin : g_by_socket
    always_comb begin
      for (int p = 0; p < NumPeers; p++) begin
        peer_socket[p] = (socket_t'(p) >= socket_id) ? socket_t'(p + 1) : socket_t'(p);
        peer_link[p]   = LinkIndexW'(peer_socket[p]);
        peer_used[p]   = 1'b1;
      end
    end
  end

  // A port the straps leave unused is held in reset, so it sends nothing,
  // runs no timer and delivers nothing.
  assign peer_rst_n = rst_n ? peer_used : '0;

  always_comb begin
    socket_room   = '1;
    socket_fenced = '0;
    for (int p = 0; p < NumPeers; p++) begin
      if (peer_used[p]) begin
        socket_room[peer_socket[p]]   = peer_room[p];
        socket_fenced[peer_socket[p]] = peer_fence_held[p];
      end
    end
  end

  // PRODUCER ARBITER
  // A message is taken only when every destination link has queue room, so a
  // broadcast enters all of them in one cycle. A fenced link drops the
  // message instead, so it needs no room there.
  logic         [NUM_PRODUCERS-1:0] eligible;
  logic         [    ProducerW-1:0] rr_q;
  logic                             accept_valid;
  logic         [    ProducerW-1:0] accept_index;
  msg_tx_t                          accept_flit;
  socket_mask_t                     system_sockets;

  assign system_sockets = socket_mask_t'((1 << NUM_SOCKETS) - 1);

  for (genvar p = 0; p < NUM_PRODUCERS; p++) begin : g_eligible
    socket_mask_t dropped;

    assign dropped = (producer_flit[p].msg.mtype == MsgLockReq) ? '0 : socket_fenced;
    assign eligible[p] = rst_n && producer_valid[p] &&
        ((producer_flit[p].dst & system_sockets & ~socket_room & ~dropped) == '0);
  end

  always_comb begin
    logic [ProducerW:0] candidate;
    accept_valid = 1'b0;
    accept_index = rr_q;
    for (int i = 0; i < NUM_PRODUCERS; i++) begin
      candidate = (ProducerW + 1)'(rr_q) + (ProducerW + 1)'(i);
      if (candidate >= (ProducerW + 1)'(NUM_PRODUCERS)) begin
        candidate = candidate - (ProducerW + 1)'(NUM_PRODUCERS);
      end
      if (!accept_valid && eligible[candidate[ProducerW-1:0]]) begin
        accept_valid = 1'b1;
        accept_index = candidate[ProducerW-1:0];
      end
    end
  end

  assign accept_flit = producer_flit[accept_index];

  always_comb begin
    producer_ready = '0;
    if (accept_valid) producer_ready[accept_index] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rr_q <= '0;
    end else if (accept_valid) begin
      rr_q <= (accept_index == ProducerW'(NUM_PRODUCERS - 1)) ? '0 : accept_index + 1'b1;
    end
  end

  // LOOPBACK
  logic      loop_valid_q;
  lock_msg_t loop_msg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loop_valid_q <= 1'b0;
    end else begin
      loop_valid_q <= accept_valid && accept_flit.dst[socket_id];
    end
  end

  always_ff @(posedge clk) begin
    if (accept_valid) loop_msg_q <= accept_flit.msg;
  end

  // PEER LINKS
  timer_t                                      now_q;
  logic       [NumPeers-1:0]                   peer_tx_valid;
  link_flit_t [NumPeers-1:0]                   peer_tx_flit;
  logic       [NumPeers-1:0]                   peer_rx_valid;
  link_flit_t                                  peer_rx_flit       [NumPeers];
  logic       [NumPeers-1:0]                   peer_deliver_valid;
  lock_msg_t                                   peer_deliver_msg   [NumPeers];
  logic       [NumPeers-1:0]                   peer_link_up;

  logic       [NumPeers-1:0]                   tx_report_valid;
  msg_type_e                                   tx_report_type     [NumPeers];
  epoch_t                                      tx_report_epoch    [NumPeers];
  report_t                                     tx_report          [NumPeers];
  logic       [NumPeers-1:0]                   rx_report_valid;
  msg_type_e                                   rx_report_type     [NumPeers];
  epoch_t                                      rx_report_epoch    [NumPeers];
  report_t                                     rx_report          [NumPeers];

  logic       [NumPeers-1:0][ QueueCountW-1:0] peer_queue_count;
  logic       [NumPeers-1:0][BufferCountW-1:0] peer_buffer_count;
  logic       [NumPeers-1:0]                   peer_link_lost;

  // Link state read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [NumPeers-1:0][BufferCountW-1:0] peer_sent_count;
  logic       [NumPeers-1:0]                   peer_master;
  logic       [NumPeers-1:0]                   peer_push;
  logic       [NumPeers-1:0]                   peer_fence;
  logic       [NumPeers-1:0]                   peer_answer_build;
  logic       [NumPeers-1:0]                   peer_init_in;
  logic       [NumPeers-1:0]                   peer_rx_up;
  seq_t       [NumPeers-1:0]                   peer_rx_expected;
  logic       [NumPeers-1:0]                   peer_ack_in_valid;
  logic       [NumPeers-1:0]                   peer_round_start;
  timer_t     [NumPeers-1:0]                   peer_round_age;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar p = 0; p < NumPeers; p++) begin : g_peer
    logic up;
    seq_t expected;
    logic ack_now;
    logic ack_in_valid;
    seq_t ack_in;
    logic peer_init;
    seq_t peer_init_seq;
    logic peer_answered;
    logic delivering;
    logic init_wait;
    logic init_sent;
    seq_t init_answer;
    logic link_lost;
    logic start_over;
    logic push_valid;

    assign peer_rx_valid[p] = link_rx_valid[peer_link[p]];
    assign peer_rx_flit[p] = link_rx_flit[peer_link[p]];
    assign push_valid = accept_valid && accept_flit.dst[peer_socket[p]] && peer_used[p];
    assign peer_master[p] = peer_used[p] && peer_socket[p] == master_socket;

    assign peer_push[p] = push_valid;
    assign peer_init_in[p] = peer_init;
    assign peer_link_lost[p] = link_lost;
    assign peer_rx_up[p] = up;
    assign peer_rx_expected[p] = expected;
    assign peer_ack_in_valid[p] = ack_in_valid;

    assign tx_report[p] = '{
            socket: peer_socket[p],
            mtype: tx_report_type[p],
            epoch: tx_report_epoch[p]
        };
    assign rx_report[p] = '{
            socket: peer_socket[p],
            mtype: rx_report_type[p],
            epoch: rx_report_epoch[p]
        };

    pls_xmsg_rx u_rx (
        .clk          (clk),
        .rst_n        (peer_rst_n[p]),
        .peer_socket  (peer_socket[p]),
        .link_valid   (peer_rx_valid[p]),
        .link_flit    (peer_rx_flit[p]),
        .init_wait    (init_wait),
        .init_sent    (init_sent),
        .init_answer  (init_answer),
        .restart      (link_lost),
        .start_over   (start_over),
        .deliver_valid(peer_deliver_valid[p]),
        .deliver_msg  (peer_deliver_msg[p]),
        .up           (up),
        .expected     (expected),
        .ack_now      (ack_now),
        .ack_in_valid (ack_in_valid),
        .ack_in       (ack_in),
        .peer_init    (peer_init),
        .peer_init_seq(peer_init_seq),
        .peer_answered(peer_answered),
        .delivering   (delivering),
        .report_valid (rx_report_valid[p]),
        .report_type  (rx_report_type[p]),
        .report_epoch (rx_report_epoch[p])
    );

    pls_xmsg_tx #(
        .QUEUE_DEPTH(QueueDepth)
    ) u_tx (
        .clk              (clk),
        .rst_n            (peer_rst_n[p]),
        .socket_id        (socket_id),
        .link_timeout     (restart.link_limit),
        .ack_interval     (timers.ack_interval),
        .link_down_replays(timers.link_down_replays),
        .now              (now_q),
        .push_valid       (push_valid),
        .push_msg         (accept_flit.msg),
        .push_room        (peer_room[p]),
        .rx_up            (up),
        .rx_expect        (expected),
        .ack_now          (ack_now),
        .ack_in_valid     (ack_in_valid),
        .ack_in           (ack_in),
        .peer_init        (peer_init),
        .peer_init_seq    (peer_init_seq),
        .peer_answered    (peer_answered),
        .rx_delivering    (delivering),
        .answer_hold      (peer_master[p] && (!exec_idle || hold_init_ack)),
        .restart_link     (restart_links[peer_socket[p]]),
        .master_link      (peer_master[p]),
        .init_committed   (restart.init_committed),
        .init_debt        (restart.init_debt),
        .fence            (peer_fence[p]),
        .fence_held       (peer_fence_held[p]),
        .answer_build     (peer_answer_build[p]),
        .init_wait        (init_wait),
        .init_sent        (init_sent),
        .init_answer      (init_answer),
        .restart          (link_lost),
        .start_over       (start_over),
        .link_valid       (peer_tx_valid[p]),
        .link_flit        (peer_tx_flit[p]),
        .link_up          (peer_link_up[p]),
        .report_valid     (tx_report_valid[p]),
        .report_type      (tx_report_type[p]),
        .report_epoch     (tx_report_epoch[p]),
        .queue_count      (peer_queue_count[p]),
        .buffer_count     (peer_buffer_count[p]),
        .sent_count       (peer_sent_count[p]),
        .round_start      (peer_round_start[p]),
        .round_age        (peer_round_age[p])
    );
  end

  // Free-running time base for the replay timers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // LINK PORTS
  always_comb begin
    link_tx_valid = '0;
    link_tx_flit  = '0;
    for (int p = 0; p < NumPeers; p++) begin
      link_tx_valid[peer_link[p]] = peer_tx_valid[p];
      link_tx_flit[peer_link[p]]  = peer_tx_flit[p];
    end
  end

  // DELIVERY AND LINK STATE
  logic         [MaxSockets-1:0] rx_valid;
  lock_msg_t    [MaxSockets-1:0] rx_msg;
  logic         [MaxSockets-1:0] rx_replayed;
  socket_mask_t                  link_up;
  socket_mask_t                  link_down;

  // A receiver raises its replay report in the cycle it delivers the message,
  // so the report doubles as the delivery's replayed flag. A link counts as
  // going down only when it was up, because one whose Init stays unanswered
  // is declared down again after every round of replays.
  always_comb begin
    rx_valid             = '0;
    rx_msg               = '0;
    rx_replayed          = '0;
    link_up              = '0;
    link_down            = '0;
    linkstat.round_valid = '0;
    linkstat.round_type  = '{default: MsgLockReq};
    linkstat.round_epoch = '0;
    for (int p = 0; p < NumPeers; p++) begin
      if (peer_used[p]) begin
        linkstat.round_valid[peer_socket[p]] = tx_report_valid[p];
        linkstat.round_type[peer_socket[p]]  = tx_report_type[p];
        linkstat.round_epoch[peer_socket[p]] = tx_report_epoch[p];
        rx_valid[peer_socket[p]]             = peer_deliver_valid[p];
        rx_msg[peer_socket[p]]               = peer_deliver_msg[p];
        rx_replayed[peer_socket[p]]          = rx_report_valid[p];
        link_up[peer_socket[p]]              = peer_link_up[p];
        link_down[peer_socket[p]]            = peer_link_lost[p] && peer_link_up[p];
      end
    end
    rx_valid[socket_id] = loop_valid_q;
    rx_msg[socket_id]   = loop_msg_q;
    link_up[socket_id]  = 1'b1;
  end

  assign msg_rx.valid       = rx_valid;
  assign msg_rx.msg         = rx_msg;
  assign msg_rx.replayed    = rx_replayed;
  assign linkstat.link_up   = link_up;
  assign linkstat.link_down = link_down;

  // Send room and free credits per socket, for the relay's credits kept for
  // its acknowledgements
  always_comb begin
    for (int unsigned s = 0; s < MaxSockets; s++) begin
      linkstat.send_room[s]    = SendRoomW'(QueueDepth);
      linkstat.send_credits[s] = CreditW'(ReplayDepth);
    end
    for (int p = 0; p < NumPeers; p++) begin
      if (peer_used[p]) begin
        linkstat.send_room[peer_socket[p]] = SendRoomW'(QueueDepth) -
            SendRoomW'(peer_queue_count[p]);
        linkstat.send_credits[peer_socket[p]] =
            (int'(peer_queue_count[p]) + int'(peer_buffer_count[p]) >= ReplayDepth) ? '0 :
            CreditW'(ReplayDepth - int'(peer_queue_count[p]) - int'(peer_buffer_count[p]));
      end
    end
  end

  // REPLAY REPORTS
  // Sources 0 to NumPeers-1 are the senders, the rest the receivers. A
  // receiver can deliver a whole replay round on consecutive cycles, so its
  // queue holds one round.
  // Report pushes and room are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NumReportSources-1:0] report_push;
  logic    [NumReportSources-1:0] report_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [NumReportSources-1:0] report_ready;
  logic    [NumReportSources-1:0] report_pop;
  report_t                        report_head       [NumReportSources];
  logic    [   ReportSourceW-1:0] report_rr_q;
  logic                           report_pick_valid;
  logic    [   ReportSourceW-1:0] report_pick;
  logic                           replay_valid_q;
  report_t                        replay_report_q;

  for (genvar p = 0; p < NumPeers; p++) begin : g_report
    assign report_push[p]          = tx_report_valid[p];
    assign report_push[NumPeers+p] = rx_report_valid[p];

    pls_fifo #(
        .T    (report_t),
        .DEPTH(TxReportDepth)
    ) u_tx_report (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tx_report_valid[p]),
        .in_ready (report_room[p]),
        .in_data  (tx_report[p]),
        .out_valid(report_ready[p]),
        .out_ready(report_pop[p]),
        .out_data (report_head[p]),
        // The level is not needed, the room flag covers overflow
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    pls_fifo #(
        .T    (report_t),
        .DEPTH(RxReportDepth)
    ) u_rx_report (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rx_report_valid[p]),
        .in_ready (report_room[NumPeers+p]),
        .in_data  (rx_report[p]),
        .out_valid(report_ready[NumPeers+p]),
        .out_ready(report_pop[NumPeers+p]),
        .out_data (report_head[NumPeers+p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .count    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  always_comb begin
    logic [ReportSourceW:0] candidate;
    report_pick_valid = 1'b0;
    report_pick       = report_rr_q;
    for (int i = 0; i < NumReportSources; i++) begin
      candidate = (ReportSourceW + 1)'(report_rr_q) + (ReportSourceW + 1)'(i);
      if (candidate >= (ReportSourceW + 1)'(NumReportSources)) begin
        candidate = candidate - (ReportSourceW + 1)'(NumReportSources);
      end
      if (!report_pick_valid && report_ready[candidate[ReportSourceW-1:0]]) begin
        report_pick_valid = 1'b1;
        report_pick       = candidate[ReportSourceW-1:0];
      end
    end
  end

  always_comb begin
    report_pop = '0;
    if (report_pick_valid) report_pop[report_pick] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_rr_q    <= '0;
      replay_valid_q <= 1'b0;
    end else begin
      replay_valid_q <= report_pick_valid;
      if (report_pick_valid) begin
        report_rr_q <= (report_pick == ReportSourceW'(NumReportSources - 1)) ?
            '0 : report_pick + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_pick_valid) replay_report_q <= report_head[report_pick];
  end

  assign linkstat.replay_valid  = replay_valid_q;
  assign linkstat.replay_socket = replay_report_q.socket;
  assign linkstat.replay_type   = replay_report_q.mtype;
  assign linkstat.replay_epoch  = replay_report_q.epoch;

endmodule

`timescale 1ns / 1ps

module tb_pls_xmsg;
  import pls_pkg::*;

  // LIMITS
  localparam int unsigned NumSockets = MaxSockets;
  localparam int unsigned NumLinks = (NumSockets > 4) ? MaxLinks : NumSockets;
  localparam bit Strapped = NumSockets > 4;
  localparam int unsigned NumProducers = NumMsgProducers;
  localparam int unsigned WatchdogCycles = 120000;
  localparam int unsigned ReportBound = 32;
  localparam int unsigned AckSlack = 8;
  localparam int unsigned BroadcastSlack = 24;
  localparam int unsigned DrainBound = 30000;
  localparam int unsigned ProducerDepth = 4;
  localparam int unsigned IdBits = 17;
  localparam int unsigned DownSlack = 64;  // link timer expiry to the link-down pulse
  localparam int unsigned CreditLag = 3;  // cycles the credits may trail the links
  localparam int unsigned CreditQuiet = 16;

  typedef struct {
    link_flit_t      flit;
    longint unsigned due;
  } wire_t;

  typedef struct {
    int id;
    bit may_lose;
  } expect_t;

  typedef struct {
    socket_t         socket;
    msg_type_e       mtype;
    epoch_t          epoch;
    longint unsigned deadline;
    bit              required;
  } report_t;

  // CLOCK AND RESETS
  logic clk = 1'b0;
  always #1.5 clk = ~clk;
  logic rst_n[NumSockets];
  timer_cfg_t timers;
  socket_t master_socket = '0;
  socket_t master_of[NumSockets];  // each copy's own master
  logic exec_idle[NumSockets];
  logic hold_init_ack[NumSockets];
  socket_mask_t restart_links[NumSockets];
  timer_t stop_limit[NumSockets];  // link_limit of the last StopReq, 0 before the first
  logic init_committed[NumSockets];
  logic init_debt[NumSockets];

  // TESTBENCH SIDE OF EVERY COPY
  logic tx_valid[NumSockets][NumProducers];
  msg_tx_t tx_flit[NumSockets][NumProducers];
  logic tx_ready[NumSockets][NumProducers];
  logic [MaxSockets-1:0] rx_valid[NumSockets];
  lock_msg_t [MaxSockets-1:0] rx_msg[NumSockets];
  logic ls_valid[NumSockets];
  socket_t ls_socket[NumSockets];
  msg_type_e ls_type[NumSockets];
  epoch_t ls_epoch[NumSockets];
  socket_mask_t ls_link_up[NumSockets];
  socket_mask_t ls_link_down[NumSockets];
  logic [MaxSockets-1:0][CreditW-1:0] ls_credits[NumSockets];
  logic [MaxSockets-1:0] rx_replayed[NumSockets];
  logic [NumSockets-1:0] ltx_valid[NumSockets];
  link_flit_t [NumSockets-1:0] ltx_flit[NumSockets];
  logic [NumSockets-1:0] lrx_valid[NumSockets];
  link_flit_t [NumSockets-1:0] lrx_flit[NumSockets];

  // LINK PORTS
  // Up to four sockets port l is socket l. Above four the straps name the far
  // socket of each port, and a port strapped to the own socket is unused.
  link_peers_t straps[NumSockets];
  int port_of[NumSockets][NumSockets];  // port of copy a toward socket b, -1 without one
  bit linked[NumSockets][NumSockets];
  socket_mask_t reach[NumSockets];  // linked sockets and the own one
  logic [NumLinks-1:0] port_tx_valid[NumSockets];
  link_flit_t [NumLinks-1:0] port_tx_flit[NumSockets];
  logic [NumLinks-1:0] port_rx_valid[NumSockets];
  link_flit_t [NumLinks-1:0] port_rx_flit[NumSockets];
  logic [NumLinks-1:0] junk_valid[NumSockets];  // flits into unused ports
  link_flit_t [NumLinks-1:0] junk_flit[NumSockets];

  always_comb begin
    for (int c = 0; c < int'(NumSockets); c++) begin
      for (int b = 0; b < int'(NumSockets); b++) begin
        ltx_valid[c][b] = 1'b0;
        ltx_flit[c][b]  = '0;
        if (port_of[c][b] >= 0) begin
          ltx_valid[c][b] = port_tx_valid[c][port_of[c][b]];
          ltx_flit[c][b]  = port_tx_flit[c][port_of[c][b]];
        end
      end
      for (int l = 0; l < int'(NumLinks); l++) begin
        port_rx_valid[c][l] = junk_valid[c][l];
        port_rx_flit[c][l]  = junk_flit[c][l];
        if (int'(straps[c][l]) != c) begin
          port_rx_valid[c][l] = lrx_valid[c][straps[c][l]];
          port_rx_flit[c][l]  = lrx_flit[c][straps[c][l]];
        end
      end
    end
  end

  for (genvar c = 0; c < NumSockets; c++) begin : g_copy
    pls_chan_if #(.T(msg_tx_t)) producer[NumProducers] ();
    pls_msg_rx_if delivery ();
    pls_linkstat_if linkstat ();
    pls_restart_if restart ();

    assign restart.link_limit = (stop_limit[c] != '0 && stop_limit[c] < timers.link_timeout) ?
        stop_limit[c] : timers.link_timeout;
    assign restart.init_committed = init_committed[c];
    assign restart.init_debt = init_debt[c];

    for (genvar p = 0; p < NumProducers; p++) begin : g_producer
      assign producer[p].valid = tx_valid[c][p];
      assign producer[p].flit = tx_flit[c][p];
      assign tx_ready[c][p] = producer[p].ready;
    end
    assign rx_valid[c] = delivery.valid;
    assign rx_msg[c] = delivery.msg;
    assign rx_replayed[c] = delivery.replayed;
    assign ls_valid[c] = linkstat.replay_valid;
    assign ls_socket[c] = linkstat.replay_socket;
    assign ls_type[c] = linkstat.replay_type;
    assign ls_epoch[c] = linkstat.replay_epoch;
    assign ls_link_up[c] = linkstat.link_up;
    assign ls_link_down[c] = linkstat.link_down;
    assign ls_credits[c] = linkstat.send_credits;

    pls_xmsg #(
        .NUM_SOCKETS(NumSockets)
    ) dut (
        .clk          (clk),
        .rst_n        (rst_n[c]),
        .socket_id    (socket_t'(c)),
        .master_socket(master_of[c]),
        .exec_idle    (exec_idle[c]),
        .timers       (timers),
        .link_peers   (straps[c]),
        .restart_links(restart_links[c]),
        .hold_init_ack(hold_init_ack[c]),
        .msg_tx       (producer),
        .msg_rx       (delivery),
        .linkstat     (linkstat),
        .restart      (restart),
        .link_tx_valid(port_tx_valid[c]),
        .link_tx_flit (port_tx_flit[c]),
        .link_rx_valid(port_rx_valid[c]),
        .link_rx_flit (port_rx_flit[c])
    );
  end

  // RUN STATE
  string test_name = "deliver";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  bit failed = 1'b0;
  bit trace_on = 1'b0;
  bit reset_prev[NumSockets];  // a copy in reset at the previous edge
  longint unsigned reset_cycle[NumSockets];

  // Knobs
  bit traffic_on = 1'b0;
  int unsigned msg_pct = 8;  // per producer per cycle
  int unsigned own_pct = 25;  // share of destination masks with the own socket
  int unsigned drop_permille = 0;  // first transmissions of messages
  int unsigned ack_drop_permille = 0;  // flits without a message
  int unsigned dup_permille = 0;
  int unsigned latency[NumSockets][NumSockets];
  bit cut[NumSockets][NumSockets];
  bit check_link_up = 1'b1;
  bit allow_replay = 1'b0;  // a test without faults expects no replay at all
  bit [NumSockets-1:0] source_mask = '1;
  bit [NumSockets-1:0] dest_mask = '1;
  bit junk_on = 1'b0;  // random flits into every unused port

  // MODEL
  expect_t expect_q[NumSockets][NumSockets][NumProducers][$];
  lock_msg_t msg_of[int];
  socket_mask_t dst_of[int];
  int producer_of[int];
  socket_mask_t delivered_mask[int];
  socket_mask_t replay_carried[int];
  socket_mask_t dropped_first[int];
  longint unsigned accept_cycle[int];
  longint unsigned deliver_cycle[int];
  longint unsigned delivered_at[int];  // key is id times the socket count plus the receiver
  int next_id = 0;
  msg_tx_t producer_q[NumSockets][NumProducers][$];
  int init_seen[NumSockets][NumSockets];  // Init from a socket delivered at a socket
  bit init_expected[NumSockets][NumSockets];
  longint unsigned init_deadline[NumSockets][NumSockets];
  bit resync_wait[NumSockets][NumSockets];  // sender waits for the Init of its peer
  int init_arrived[NumSockets][NumSockets];  // Init flits reaching a copy out of reset
  int init_delivered[NumSockets][NumSockets];
  longint unsigned lose_until[NumSockets][NumSockets];  // messages accepted before may be lost
  bit init_wait_check = 1'b0;
  bit force_init_dup = 1'b0;  // next Init sent is doubled
  bit force_init_ack_drop = 1'b0;  // next InitAck sent is lost
  int init_drop_source = -1;  // next Init on this link is lost
  int init_drop_destination = -1;
  int resyncs = 0;
  longint unsigned init_ack_cycle[NumSockets][NumSockets];
  seq_t init_tx_seq[NumSockets][NumSockets];  // last Init sent from a to b
  longint unsigned init_tx_cycle[NumSockets][NumSockets];
  longint unsigned answer_arrival[NumSockets][NumSockets];  // last fresh InitAck from a at b
  seq_t answer_ack[NumSockets][NumSockets];
  longint unsigned init_named_cycle[NumSockets][NumSockets];  // InitAck from a naming b's last Init

  // A link restart timed from the arrival of the far end's Init
  bit restart_armed = 1'b0;
  bit restart_fired = 1'b0;
  int restart_relay = -1;
  int restart_peer = -1;
  int unsigned restart_delay = 0;
  longint unsigned restart_due = 0;
  bit init_ack_open[NumSockets][NumSockets];  // InitAck from a to b not yet acknowledged
  seq_t init_ack_seq[NumSockets][NumSockets];
  int deliveries = 0;
  int max_same_cycle_sources = 0;
  int replays_seen = 0;
  int reports_seen = 0;
  int init_acks_seen = 0;
  int junk_flits = 0;

  // Fence toward each copy's master, from the master's Init or the drop of
  // the link until the copy's InitAck leaves or, after a drop, the link is up
  bit fence_on[NumSockets];
  bit answer_due[NumSockets];  // an InitAck to the master is owed
  bit forbidden[int];  // key is id times the socket count plus the receiver
  int fence_drops = 0;
  longint unsigned init_ack_rx_cycle[NumSockets][NumSockets];  // InitAck from a delivered at b
  lock_msg_t init_ack_rx_msg[NumSockets][NumSockets];
  longint unsigned last_replay_gap[NumSockets][NumSockets];

  // Link model
  wire_t wire_q[NumSockets][NumSockets][$];
  longint unsigned wire_last_due[NumSockets][NumSockets];

  // Link monitor, per direction a to b
  bit mon_known[NumSockets][NumSockets];
  seq_t mon_next[NumSockets][NumSockets];
  bit mon_ack_known[NumSockets][NumSockets];
  seq_t mon_acked[NumSockets][NumSockets];
  int mon_id[NumSockets][NumSockets][256];
  longint unsigned mon_tx_time[NumSockets][NumSockets][256];
  int replay_events[NumSockets][NumSockets];
  bit mon_last_replayed[NumSockets][NumSockets];  // last message flit was a replay
  seq_t mon_last_seq[NumSockets][NumSockets];
  longint unsigned mon_lenient_until[NumSockets][NumSockets];
  int seq_of[int];
  longint unsigned seq_time[int];  // key is id times the socket count plus the receiver

  // Acknowledgements sent by receiver b to sender a, and those it owes
  bit ack_last_known[NumSockets][NumSockets];
  seq_t ack_last[NumSockets][NumSockets];
  bit ack_owed[NumSockets][NumSockets];
  seq_t ack_owed_seq[NumSockets][NumSockets];
  longint unsigned ack_owed_deadline[NumSockets][NumSockets];

  // Replay reports, expected and seen ahead of their cause
  report_t report_q[NumSockets][$];
  report_t unmatched_q[NumSockets][$];

  // Broadcast entry, per message the cycle it entered each link
  longint unsigned link_entry[int][NumSockets];

  // Replayed flag of the flit that brought each message to its receiver
  bit arrived_replayed[int];  // key is id times the socket count plus the receiver
  int replayed_deliveries = 0;
  int init_flag_errors = 0;
  string init_flag_first = "";

  // Replay rounds of each link since its last progress or restart
  int down_rounds[NumSockets][NumSockets];
  longint unsigned down_due[NumSockets][NumSockets];  // link-down pulse owed by, 0 for none
  longint unsigned down_grace[NumSockets][NumSockets];  // a pulse behind the Init allowed until
  bit down_replay_known[NumSockets][NumSockets];
  seq_t down_replay_seq[NumSockets][NumSockets];  // last replayed sequence number
  bit down_ack_known[NumSockets][NumSockets];
  seq_t down_ack[NumSockets][NumSockets];
  bit down_prev[NumSockets][NumSockets];
  int downs_seen[NumSockets][NumSockets];
  longint unsigned down_cycle[NumSockets][NumSockets];
  int link_downs = 0;

  // Send credits of each link, from the messages queued for it and those sent
  // and not yet acknowledged
  typedef struct {
    int id;
    longint unsigned accepted;
  } queued_t;
  typedef struct {
    seq_t seq;
    bit   control;  // Init or InitAck
  } unacked_t;
  queued_t credit_queue[NumSockets][NumSockets][$];
  unacked_t credit_sent[NumSockets][NumSockets][$];
  bit credit_known[NumSockets][NumSockets];
  bit credit_wait[NumSockets][NumSockets];  // own Init not yet answered, acks ignored
  seq_t credit_init_seq[NumSockets][NumSockets];
  longint unsigned credit_quiet[NumSockets][NumSockets];  // last message flit on the link
  int credit_history[NumSockets][NumSockets][$];
  int credit_checks = 0;
  int credit_empty_checks = 0;  // comparisons with every credit taken

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic timer_t limit_of(int c);
    return (stop_limit[c] != '0 && stop_limit[c] < timers.link_timeout) ? stop_limit[c] :
        timers.link_timeout;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic bit per_mille(int unsigned rate);
    return ($urandom % 1000) < rate;
  endfunction

  function automatic bit covers(seq_t ack, seq_t seq);
    seq_t distance;
    distance = ack - seq - seq_t'(1);
    return distance < 8'd128;
  endfunction

  function automatic void add_report(int c, int peer, msg_type_e mtype, epoch_t epoch,
                                     longint unsigned deadline, bit required);
    foreach (unmatched_q[c][i]) begin
      if (unmatched_q[c][i].socket == socket_t'(peer) && unmatched_q[c][i].mtype == mtype &&
          unmatched_q[c][i].epoch == epoch) begin
        unmatched_q[c].delete(i);
        return;
      end
    end
    report_q[c].push_back('{socket_t'(peer), mtype, epoch, deadline, required});
  endfunction

  // LINK-DOWN PULSES
  function automatic void rounds_clear(int a, int b);
    down_rounds[a][b] = 0;
    down_due[a][b] = 0;
    down_grace[a][b] = 0;
    down_replay_known[a][b] = 1'b0;
  endfunction

  // A replayed flit that does not follow the last replayed one starts a round.
  // A fresh Init after the programmed rounds is the one sent once the link went
  // down, and the pulse may trail it by a few cycles.
  function automatic void count_round(int a, int b, link_flit_t flit);
    if (flit.replayed) begin
      if (!(down_replay_known[a][b] && flit.seq == down_replay_seq[a][b] + 1'b1)) begin
        down_rounds[a][b]++;
        if (down_rounds[a][b] == int'(timers.link_down_replays))
          down_due[a][b] = cycle + limit_of(a) + DownSlack;
      end
      down_replay_known[a][b] = 1'b1;
      down_replay_seq[a][b]   = flit.seq;
    end else if (flit.msg.mtype == MsgInit) begin
      if (down_rounds[a][b] >= int'(timers.link_down_replays)) down_grace[a][b] = cycle + 4;
      down_rounds[a][b] = 0;
      down_replay_known[a][b] = 1'b0;
    end
  endfunction

  // An acknowledgement that moves, or the far end's Init or InitAck, is progress
  // for the link from b to a.
  function automatic void link_progress(int a, int b, link_flit_t flit);
    if (flit.msg_valid && from_messenger(flit.msg)) begin
      rounds_clear(b, a);
      down_ack_known[b][a] = 1'b0;
    end
    if (!flit.ack_valid || (down_ack_known[b][a] && flit.ack == down_ack[b][a])) return;
    down_ack_known[b][a] = 1'b1;
    down_ack[b][a] = flit.ack;
    down_rounds[b][a] = 0;
    down_due[b][a] = 0;
    down_replay_known[b][a] = 1'b0;
  endfunction

  function automatic void check_down(int c, int s);
    if (s == c || !linked[c][s]) begin
      fail($sformatf("socket %0d declared down its link to %0d, which has no port", c, s));
      return;
    end
    if (down_prev[c][s])
      fail($sformatf("link_down of socket %0d toward %0d high for two cycles", c, s));
    if (down_rounds[c][s] < int'(timers.link_down_replays) && cycle > down_grace[c][s])
      fail($sformatf(
           "socket %0d declared its link to %0d down after %0d replays without progress, programmed %0d",
           c,
           s,
           down_rounds[c][s],
           timers.link_down_replays
           ));
    downs_seen[c][s]++;
    down_cycle[c][s] = cycle;
    link_downs++;
    rounds_clear(c, s);
    credit_lost(c, s);
  endfunction

  // SEND CREDITS
  function automatic void credit_lost(int a, int b);
    credit_known[a][b] = 1'b0;
    credit_history[a][b].delete();
  endfunction

  // Lock messages of the old numbering leave the window when the far end
  // restarts, and Init and InitAck stay until they are acknowledged.
  function automatic void credit_drop_messages(int a, int b);
    credit_lost(a, b);
    for (int i = credit_sent[a][b].size() - 1; i >= 0; i--)
    if (!credit_sent[a][b][i].control) credit_sent[a][b].delete(i);
  endfunction

  function automatic void credit_restart(int a, int b);
    credit_lost(a, b);
    credit_sent[a][b].delete();
    credit_wait[a][b] = 1'b0;
  endfunction

  // A first transmission takes its message off the queue. Messages accepted
  // in an earlier cycle and still queued were dropped, because a link sends
  // in order.
  function automatic void credit_send(int a, int b, link_flit_t flit);
    int id;
    int found;
    credit_quiet[a][b] = cycle;
    if (flit.replayed) return;
    if (flit.msg.mtype == MsgInit) begin
      credit_restart(a, b);
      credit_wait[a][b] = 1'b1;
      credit_init_seq[a][b] = flit.seq;
    end
    if (flit.msg.mtype == MsgInitAck) credit_drop_messages(a, b);
    if (from_messenger(flit.msg)) begin
      credit_sent[a][b].push_back('{flit.seq, 1'b1});
      return;
    end
    id = id_of(flit.msg);
    found = -1;
    foreach (credit_queue[a][b][i]) if (credit_queue[a][b][i].id == id) found = i;
    if (found < 0) credit_lost(a, b);
    else
      for (int i = credit_queue[a][b].size() - 1; i >= 0; i--)
      if (i == found || credit_queue[a][b][i].accepted < credit_queue[a][b][found].accepted)
        credit_queue[a][b].delete(i);
    credit_sent[a][b].push_back('{flit.seq, 1'b0});
  endfunction

  // A copy that waits for the answer to its own Init ignores every
  // acknowledgement but the one of the InitAck that names that Init.
  function automatic void credit_acked(int a, int b, link_flit_t flit);
    if (credit_wait[a][b]) begin
      if (!(flit.msg_valid && flit.msg.mtype == MsgInitAck &&
            flit.ack == credit_init_seq[a][b] + 1'b1))
        return;
      credit_wait[a][b] = 1'b0;
    end
    if (!flit.ack_valid) return;
    for (int i = credit_sent[a][b].size() - 1; i >= 0; i--)
    if (covers(flit.ack, credit_sent[a][b][i].seq)) credit_sent[a][b].delete(i);
  endfunction

  function automatic int credits_of(int a, int b);
    int used;
    used = credit_queue[a][b].size() + credit_sent[a][b].size();
    return used >= int'(ReplayDepth) ? 0 : int'(ReplayDepth) - used;
  endfunction

  // The model takes a link up again once its window has emptied and nothing
  // has left for a while. A message still queued then was dropped, except
  // one that waits behind the fence toward the master.
  function automatic void credit_resync(int a, int b);
    if (!ls_link_up[a][b] || credit_sent[a][b].size() != 0 || credit_wait[a][b] ||
        cycle < credit_quiet[a][b] + CreditQuiet || (fence_on[a] && b == int'(master_of[a])))
      return;
    for (int i = credit_queue[a][b].size() - 1; i >= 0; i--)
    if (credit_queue[a][b][i].accepted + 4 < cycle) credit_queue[a][b].delete(i);
    if (credit_queue[a][b].size() != 0) return;
    credit_known[a][b] = 1'b1;
  endfunction

  // The credits may trail the model by a few cycles, so they must lie within
  // the model's values of the last cycles.
  function automatic void check_credits(int c);
    int low;
    int high;
    int value;
    if (int'(ls_credits[c][c]) != int'(ReplayDepth))
      fail($sformatf("socket %0d shows %0d credits toward itself", c, ls_credits[c][c]));
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!linked[c][b]) continue;
      if (!credit_known[c][b]) credit_resync(c, b);
      if (!credit_known[c][b]) continue;
      credit_history[c][b].push_back(credits_of(c, b));
      if (credit_history[c][b].size() > CreditLag + 1) void'(credit_history[c][b].pop_front());
      if (credit_history[c][b].size() <= CreditLag) continue;
      low   = credit_history[c][b].min() [0];
      high  = credit_history[c][b].max() [0];
      value = int'(ls_credits[c][b]);
      credit_checks++;
      if (high == 0) credit_empty_checks++;
      if (value < low || value > high)
        fail($sformatf(
             "socket %0d shows %0d credits toward %0d, expected %0d (%0d queued, %0d unacknowledged)",
             c,
             value,
             b,
             credits_of(
                 c, b
             ),
             credit_queue[c][b].size(),
             credit_sent[c][b].size()
             ));
    end
  endfunction

  // MESSAGE IDENTITY
  // The requester, tenant and stuck-agent fields carry a unique id
  function automatic int id_of(lock_msg_t msg);
    return int'({msg.stuck_agent, msg.tenant, msg.requester[5:0]});
  endfunction

  function automatic bit from_messenger(lock_msg_t msg);
    return msg.mtype == MsgInit || msg.mtype == MsgInitAck;
  endfunction

  function automatic msg_type_e producer_type(int producer);
    case (producer)
      ProducerIntake: return MsgLockReq;
      ProducerArb: return MsgDeny;
      ProducerSeq: begin
        case ($urandom % 5)
          0: return MsgStopReq;
          1: return MsgGrant;
          2: return MsgFlush;
          3: return MsgAbort;
          default: return MsgResume;
        endcase
      end
      ProducerLocal: begin
        case ($urandom % 3)
          0: return MsgStopAck;
          1: return MsgFlushAck;
          default: return MsgAbortAck;
        endcase
      end
      default: return MsgUnlock;
    endcase
  endfunction

  function automatic msg_tx_t make_message(int source, int producer, socket_mask_t dst);
    msg_tx_t tx;
    logic [IdBits-1:0] id;
    id = IdBits'(next_id++);
    tx = '0;
    tx.dst = dst;
    tx.msg.mtype = producer_type(producer);
    tx.msg.src = socket_t'(source);
    tx.msg.epoch = epoch_t'($urandom);
    tx.msg.requester = id[5:0];
    tx.msg.tenant = id[11:6];
    tx.msg.stuck_agent = id[16:12];
    tx.msg.lclass = lock_class_e'($urandom % NumLockClasses);
    tx.msg.committed = 1'($urandom);
    tx.msg.debt = 1'($urandom);
    msg_of[int'(id)] = tx.msg;
    dst_of[int'(id)] = dst;
    producer_of[int'(id)] = producer;
    delivered_mask[int'(id)] = '0;
    replay_carried[int'(id)] = '0;
    dropped_first[int'(id)] = '0;
    return tx;
  endfunction

  function automatic socket_mask_t random_dst(int source);
    socket_mask_t dst;
    socket_mask_t allowed;
    allowed = dest_mask & reach[source];
    do begin
      dst = socket_mask_t'($urandom) & allowed;
      if (!chance(own_pct)) dst[source] = 1'b0;
    end while (dst == '0 && allowed != '0 &&
               (allowed != socket_mask_t'(1 << source) || own_pct != 0));
    return dst;
  endfunction

  // A random socket linked to the source
  function automatic int pick_peer(int source);
    int peers[$];
    if (!Strapped) return (source + 1 + $urandom % (NumSockets - 1)) % NumSockets;
    for (int b = 0; b < int'(NumSockets); b++) if (linked[source][b]) peers.push_back(b);
    return peers[$urandom%peers.size()];
  endfunction

  // TOPOLOGY
  // Two groups of four with a group master each, and one of the two group
  // masters is the system master. Every member has one unused port, and each
  // copy's straps are shuffled.
  task automatic build_topology();
    int order[$];
    int group[NumSockets];
    int leader[2];
    int ports[$];
    for (int s = 0; s < int'(NumSockets); s++) order.push_back(s);
    order.shuffle();
    for (int i = 0; i < int'(NumSockets); i++) group[order[i]] = i / 4;
    leader[0] = order[$urandom%4];
    leader[1] = order[4+$urandom%4];
    master_socket = socket_t'(leader[$urandom%2]);
    for (int a = 0; a < int'(NumSockets); a++)
      for (int b = 0; b < int'(NumSockets); b++)
        linked[a][b] = a != b && (group[a] == group[b] || (a == leader[group[a]] && b == leader[group[b]]));
    for (int a = 0; a < int'(NumSockets); a++) begin
      master_of[a] = socket_t'(a == leader[group[a]] ? int'(master_socket) : leader[group[a]]);
      ports.delete();
      for (int b = 0; b < int'(NumSockets); b++) if (linked[a][b]) ports.push_back(b);
      while (ports.size() < int'(NumLinks)) ports.push_back(a);
      ports.shuffle();
      for (int l = 0; l < int'(NumLinks); l++) straps[a][l] = socket_t'(ports[l]);
    end
  endtask

  function automatic void set_ports();
    for (int a = 0; a < int'(NumSockets); a++) begin
      reach[a] = '0;
      reach[a][a] = 1'b1;
      for (int b = 0; b < int'(NumSockets); b++) begin
        port_of[a][b] = -1;
        if (linked[a][b]) reach[a][b] = 1'b1;
      end
      for (int l = 0; l < int'(NumLinks); l++)
      if (int'(straps[a][l]) != a || !Strapped) port_of[a][straps[a][l]] = l;
    end
  endfunction

  function automatic void queue_message(int source, int producer, socket_mask_t dst);
    producer_q[source][producer].push_back(make_message(source, producer, dst));
  endfunction

  // PRODUCER ACCEPT
  function automatic void accept(int source, int producer);
    msg_tx_t tx;
    int id;
    tx = producer_q[source][producer].pop_front();
    id = id_of(tx.msg);
    accept_cycle[id] = cycle;
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!tx.dst[b]) continue;
      if (fenced(source, b, tx.msg)) begin
        forbidden[id*NumSockets+b] = 1'b1;
        fence_drops++;
        continue;
      end
      expect_q[source][b][producer].push_back(
          '{id, b != source && (resync_wait[source][b] || cycle < lose_until[source][b])});
      if (b != source) credit_queue[source][b].push_back('{id, cycle});
    end
  endfunction

  function automatic bit fenced(int source, int b, lock_msg_t msg);
    return fence_on[source] && b == int'(master_of[source]) && b != source &&
        msg.mtype != MsgLockReq;
  endfunction

  // The master's Init, or the drop of the link to it, reached the copy in
  // the cycle before its delivery, and a message taken in that cycle is
  // already fenced.
  function automatic void fence_begin(int c, bit dropped);
    int m;
    m = int'(master_of[c]);
    fence_on[c] = 1'b1;
    credit_lost(c, m);
    answer_due[c] = !dropped;
    for (int p = 0; p < int'(NumProducers); p++) begin
      foreach (expect_q[c][m][p][i]) begin
        int id;
        id = expect_q[c][m][p][i].id;
        if (accept_cycle[id] + 1 == cycle && msg_of[id].mtype != MsgLockReq) begin
          expect_q[c][m][p][i].may_lose = 1'b1;
          forbidden[id*NumSockets+m] = 1'b1;
        end
      end
    end
  endfunction

  // After a drop the fence lasts for the first cycle in which the link is up again
  function automatic void fence_update();
    for (int c = 0; c < int'(NumSockets); c++)
    if (fence_on[c] && !answer_due[c] && ls_link_up[c][master_of[c]]) fence_on[c] = 1'b0;
  endfunction

  // DELIVERY
  // A delivery carries the replayed flag of the flit that brought it, and the
  // loopback never replays. A wrong flag on an Init or InitAck is counted and
  // fails the test at its end, so that the checks of the rest of the run still
  // apply.
  function automatic void check_replayed(int receiver, int source, lock_msg_t msg, bit replayed,
                                         bit expected);
    string reason;
    if (replayed) replayed_deliveries++;
    if (replayed == expected) return;
    reason = $sformatf(
        "cycle %0d: socket %0d delivered %s from %0d with replayed %0b, expected %0b",
        cycle,
        receiver,
        msg.mtype.name(),
        source,
        replayed,
        expected
    );
    if (!from_messenger(msg)) fail(reason);
    if (init_flag_errors++ == 0) init_flag_first = reason;
  endfunction

  function automatic void delivered(int receiver, int source, lock_msg_t msg, bit replayed);
    int id;
    int key;
    bit owes;
    int producer;
    expect_t head;
    if (msg.src != socket_t'(source))
      fail($sformatf(
           "message from socket %0d delivered at %0d with src %0d", source, receiver, msg.src));
    if (from_messenger(msg)) begin
      if (msg.mtype == MsgInit) begin
        bit dropped;
        // A link that went down reports its peer restarted without any Init arriving
        dropped = init_delivered[source][receiver] == init_arrived[source][receiver] &&
            (cut[receiver][source] || !ls_link_up[receiver][source]);
        if (dropped) init_arrived[source][receiver]++;
        // Every Init counts as a restart of its sender, so a replayed one is
        // not reported and its delivery carries no replayed flag.
        check_replayed(receiver, source, msg, replayed, 1'b0);
        if (source == int'(master_of[receiver]) && source != receiver)
          fence_begin(receiver, dropped);
        init_delivered[source][receiver]++;
        if (init_delivered[source][receiver] > init_arrived[source][receiver])
          fail($sformatf(
               "Init from socket %0d delivered at %0d more often than it arrived", source, receiver
               ));
        else if (!init_expected[source][receiver]) resync(source, receiver);
        init_expected[source][receiver] = 1'b0;
        init_seen[source][receiver]++;
        resync_wait[receiver][source] = 1'b0;
      end else begin
        check_replayed(receiver, source, msg, replayed, 1'b0);
        init_acks_seen++;
        init_ack_rx_cycle[source][receiver] = cycle;
        init_ack_rx_msg[source][receiver]   = msg;
      end
      return;
    end
    id = id_of(msg);
    if (!msg_of.exists(id)) begin
      fail($sformatf("unknown message delivered at %0d", receiver));
      return;
    end
    if (forbidden.exists(id * NumSockets + receiver))
      fail($sformatf(
           "message %0d (type %0d) from %0d delivered at its master %0d, taken inside the fence",
           id,
           msg.mtype,
           source,
           receiver
           ));

    // Nothing taken before a copy's reset reaches the new copy
    if (accept_cycle[id] < reset_cycle[receiver])
      fail($sformatf(
           "message %0d from %0d, taken at cycle %0d, delivered at %0d after its reset",
           id,
           source,
           accept_cycle[id],
           receiver
           ));
    if (msg != msg_of[id]) fail($sformatf("message %0d altered on its way to %0d", id, receiver));
    key = id * NumSockets + receiver;
    if (source != receiver && !arrived_replayed.exists(key))
      fail($sformatf("message %0d delivered at %0d before any flit brought it", id, receiver));
    check_replayed(receiver, source, msg, replayed, source != receiver && arrived_replayed.exists(
                   key) && arrived_replayed[key]);
    if (!dst_of[id][receiver])
      fail($sformatf("message %0d delivered at %0d, not a destination", id, receiver));
    if (delivered_mask[id][receiver])
      fail($sformatf("message %0d delivered twice at %0d", id, receiver));
    producer = producer_of[id];
    forever begin
      if (expect_q[source][receiver][producer].size() == 0) begin
        fail($sformatf(
             "message %0d from %0d delivered at %0d twice or before it was accepted",
             id,
             source,
             receiver
             ));
        return;
      end
      head = expect_q[source][receiver][producer].pop_front();
      if (head.id == id) break;
      if (!head.may_lose) begin
        fail($sformatf(
             "message %0d from %0d to %0d delivered ahead of %0d (lost or reordered)",
             id,
             source,
             receiver,
             head.id
             ));
        return;
      end
    end
    delivered_mask[id][receiver] = 1'b1;
    delivered_at[id*NumSockets+receiver] = cycle;
    deliver_cycle[id] = cycle;
    deliveries++;

    // The receiver owes an acknowledgement, and a report if only a replay carried the message.
    // Nothing is owed for a message sent before its sender was reset.
    key = id * NumSockets + receiver;
    owes = source != receiver && seq_of.exists(key) && seq_time[key] > reset_cycle[source] &&
        seq_time[key] > reset_cycle[receiver];
    if (owes && ack_last_known[receiver][source])
      owes = !covers(ack_last[receiver][source], seq_t'(seq_of[key]));
    if (owes) begin
      if (!ack_owed[receiver][source]) begin
        ack_owed[receiver][source] = 1'b1;
        ack_owed_deadline[receiver][source] = cycle + timers.ack_interval + AckSlack;
      end
      ack_owed_seq[receiver][source] = seq_t'(seq_of[id*NumSockets+receiver]);
    end
    if (dropped_first[id][receiver])
      add_report(receiver, source, msg.mtype, msg.epoch, cycle + ReportBound, 1'b1);
  endfunction

  // A repeated Init restarts the link in both directions, so what either end held may be lost
  function automatic void resync(int a, int b);
    longint unsigned settle;
    resyncs++;
    settle = cycle + 4 * timers.link_timeout + 4 * (latency[a][b] + latency[b][a]) + 64;
    for (int p = 0; p < int'(NumProducers); p++) begin
      foreach (expect_q[a][b][p][i]) expect_q[a][b][p][i].may_lose = 1'b1;
      foreach (expect_q[b][a][p][i]) expect_q[b][a][p][i].may_lose = 1'b1;
    end
    lose_until[a][b] = settle;
    lose_until[b][a] = settle;
    mon_lenient_until[a][b] = settle;
    mon_lenient_until[b][a] = settle;
    if (init_deadline[a][b] < settle) init_deadline[a][b] = settle;
    if (init_deadline[b][a] < settle) init_deadline[b][a] = settle;
    mon_ack_known[a][b] = 1'b0;
    mon_ack_known[b][a] = 1'b0;
    ack_owed[a][b] = 1'b0;
    ack_owed[b][a] = 1'b0;
    ack_last_known[a][b] = 1'b0;
    ack_last_known[b][a] = 1'b0;
    foreach (report_q[a][i]) report_q[a][i].required = 1'b0;
    foreach (report_q[b][i]) report_q[b][i].required = 1'b0;
  endfunction

  // Init and InitAck travel outside the credit window
  function automatic int unacked_messages(int a, int b, seq_t seq);
    int count;
    count = 0;
    for (seq_t s = mon_acked[a][b]; s != seq; s++) begin
      if (count > 255) break;
      if (mon_id[a][b][s] >= 0) count++;
    end
    return count;
  endfunction

  // A message still expected at its receiver, or one the model lets go missing
  function automatic bit may_lose(int source, int receiver, int id);
    foreach (expect_q[source][receiver][producer_of[id]][i])
    if (expect_q[source][receiver][producer_of[id]][i].id == id)
      return expect_q[source][receiver][producer_of[id]][i].may_lose;
    return 1'b1;
  endfunction

  // ACKNOWLEDGEMENT AFTER DELIVERY
  // Every flit from a to b is checked, the first after a reset and those inside a
  // resynchronisation included. This runs before the deliveries of the same edge
  // are recorded, so a message must have been delivered at an earlier edge. A
  // message that the model lets go missing is left out, because a restart drops
  // it and the numbering moves past it.
  function automatic void check_ack_covers(int a, int b, seq_t ack);
    int   id;
    int   key;
    seq_t seq;
    for (int back = 1; back <= int'(ReplayDepth); back++) begin
      seq = ack - seq_t'(back);
      id  = mon_id[b][a][seq];
      if (id < 0 || !msg_of.exists(id) || !dst_of[id][a]) continue;
      key = id * NumSockets + a;
      if (!seq_of.exists(key) || seq_t'(seq_of[key]) != seq) continue;
      if (delivered_mask[id][a] || may_lose(b, a, id)) continue;
      fail($sformatf(
           "socket %0d acknowledged seq %0d from %0d (message %0d) before delivering it",
           a,
           seq,
           b,
           id
           ));
    end
  endfunction

  // LINK MONITOR, SENDER SIDE
  function automatic void monitor_tx(int a, int b, link_flit_t flit);
    int   id;
    seq_t seq;
    seq_t behind;
    if (trace_on && flit.msg_valid)
      $display(
          "cycle %0d link %0d to %0d seq %0d replayed %0b type %0d epoch %0d ack %0b/%0d",
          cycle,
          a,
          b,
          flit.seq,
          flit.replayed,
          flit.msg.mtype,
          flit.msg.epoch,
          flit.ack_valid,
          flit.ack
      );
    if (flit.ack_valid) begin
      if (ack_owed[a][b] && covers(flit.ack, ack_owed_seq[a][b])) ack_owed[a][b] = 1'b0;
      check_ack_covers(a, b, flit.ack);
      ack_last[a][b] = flit.ack;
      ack_last_known[a][b] = 1'b1;
    end
    if (!flit.msg_valid) return;
    count_round(a, b, flit);
    credit_send(a, b, flit);

    // No lock message leaves while our own InitAck is unacknowledged
    if (flit.msg.mtype == MsgInitAck) begin
      init_ack_open[a][b] = 1'b1;
      init_ack_seq[a][b]  = flit.seq;
    end else if (flit.msg.mtype == MsgInit) begin
      init_ack_open[a][b] = 1'b0;
    end else if (init_ack_open[a][b]) begin
      fail($sformatf(
           "link %0d to %0d sent a lock message while its InitAck (seq %0d) is unacknowledged",
           a,
           b,
           init_ack_seq[a][b]
           ));
    end

    if (flit.msg.mtype == MsgInitAck && b == int'(master_of[a]) && init_wait_check) begin
      if (!exec_idle[a])
        fail($sformatf("socket %0d answered the master's Init with its executor busy", a));
      if (hold_init_ack[a])
        fail($sformatf("socket %0d answered the master's Init while told to hold it", a));
    end
    if (flit.msg.mtype == MsgInitAck) init_ack_cycle[a][b] = cycle;
    if (flit.msg.mtype == MsgInitAck && !flit.replayed && b == int'(master_of[a])) begin
      fence_on[a]   = 1'b0;
      answer_due[a] = 1'b0;
    end
    if (flit.msg.mtype == MsgInit && !flit.replayed) begin
      init_tx_seq[a][b]   = flit.seq;
      init_tx_cycle[a][b] = cycle;
    end
    if (flit.msg.mtype == MsgInitAck && !flit.replayed && flit.ack == init_tx_seq[b][a] + 1'b1)
      init_named_cycle[a][b] = cycle;
    seq = flit.seq;
    id  = from_messenger(flit.msg) ? -1 : id_of(flit.msg);
    if (id >= 0) begin
      if (!msg_of.exists(id)) fail($sformatf("unknown message on link %0d to %0d", a, b));
      if (forbidden.exists(id * NumSockets + b))
        fail($sformatf("message %0d sent to the master %0d, taken inside the fence", id, b));
      if (!dst_of[id][b]) fail($sformatf("message %0d sent on link %0d to %0d", id, a, b));
      if (!link_entry.exists(id)) for (int s = 0; s < int'(NumSockets); s++) link_entry[id][s] = 0;
      if (link_entry[id][b] == 0) link_entry[id][b] = cycle;
      if (flit.replayed) replay_carried[id][b] = 1'b1;
    end
    // Either end may report any replayed message
    if (flit.replayed) begin
      add_report(a, b, flit.msg.mtype, flit.msg.epoch, cycle + DrainBound, 1'b0);
      add_report(b, a, flit.msg.mtype, flit.msg.epoch, cycle + DrainBound, 1'b0);
    end
    if (!mon_known[a][b]) begin
      if (flit.replayed) return;
      mon_known[a][b] = 1'b1;
      mon_next[a][b]  = seq;
    end

    // Sequence number 0 is skipped once a link has been down
    if (!flit.replayed && mon_next[a][b] == 0 && seq == 1) mon_next[a][b] = 1;

    // Numbering may restart while a link resynchronises after a reset
    if (!flit.replayed && seq != mon_next[a][b] && cycle < mon_lenient_until[a][b]) begin
      mon_next[a][b] = seq;
      mon_ack_known[a][b] = 1'b0;
    end
    if (seq == mon_next[a][b]) begin
      mon_last_replayed[a][b] = 1'b0;
      if (flit.replayed)
        fail($sformatf("new message %0d on link %0d to %0d marked replayed", seq, a, b));
      if (id >= 0 && mon_ack_known[a][b] && unacked_messages(
              a, b, seq
          ) >= int'(ReplayDepth) && cycle >= mon_lenient_until[a][b])
        fail($sformatf(
             "link %0d to %0d sent a ninth unacknowledged message (seq %0d, acked %0d)",
             a,
             b,
             seq,
             mon_acked[a][b]
             ));
      mon_next[a][b] = seq + 1'b1;
      mon_id[a][b][seq] = id;
      mon_tx_time[a][b][seq] = cycle;
      if (id >= 0) begin
        seq_of[id*NumSockets+b]   = seq;
        seq_time[id*NumSockets+b] = cycle;
      end
      return;
    end
    behind = mon_next[a][b] - seq;
    if (behind == 0 || behind > seq_t'(ReplayDepth)) begin
      if (cycle < mon_lenient_until[a][b]) return;
      fail($sformatf(
           "link %0d to %0d sent seq %0d outside the window (next %0d)", a, b, seq, mon_next[a][b]
           ));
    end
    if (!flit.replayed)
      fail($sformatf("resent seq %0d on link %0d to %0d not marked replayed", seq, a, b));
    if (mon_id[a][b][seq] != id)
      fail($sformatf("replay of seq %0d on link %0d to %0d carries another message", seq, a, b));
    if (!allow_replay && cycle >= mon_lenient_until[a][b])
      fail($sformatf("replay on link %0d to %0d without any fault", a, b));
    // A replay starts at the oldest message; later flits of the same run continue it
    if (mon_ack_known[a][b] && seq == mon_acked[a][b] &&
        !(mon_last_replayed[a][b] && mon_last_seq[a][b] == seq - 1'b1)) begin
      last_replay_gap[a][b] = cycle - mon_tx_time[a][b][seq];
      if (last_replay_gap[a][b] <= limit_of(a))
        fail($sformatf(
             "replay on link %0d to %0d after %0d cycles, within the link limit",
             a,
             b,
             last_replay_gap[a][b]
             ));
      replay_events[a][b]++;
      replays_seen++;
      add_report(a, b, flit.msg.mtype, flit.msg.epoch, cycle + ReportBound, 1'b1);
    end
    mon_tx_time[a][b][seq] = cycle;
    mon_last_replayed[a][b] = 1'b1;
    mon_last_seq[a][b] = seq;
  endfunction

  // LINK MONITOR, RECEIVER SIDE
  function automatic void monitor_rx(int a, int b, link_flit_t flit);
    int id;
    if (flit.msg_valid && flit.msg.mtype == MsgInit) begin
      init_arrived[a][b]++;
      credit_drop_messages(b, a);
    end
    if (flit.msg_valid && flit.msg.mtype == MsgInitAck) begin
      credit_lost(b, a);
      if (!flit.replayed) begin
        answer_arrival[a][b] = cycle;
        answer_ack[a][b] = flit.ack;
      end
    end
    credit_acked(b, a, flit);
    link_progress(a, b, flit);
    if (flit.ack_valid && init_ack_open[b][a] && covers(flit.ack, init_ack_seq[b][a]))
      init_ack_open[b][a] = 1'b0;
    if (flit.ack_valid) begin
      if (mon_known[b][a] && seq_t'(mon_next[b][a] - flit.ack) > seq_t'(ReplayDepth) &&
          cycle >= mon_lenient_until[b][a])
        fail($sformatf(
             "ack %0d from %0d to %0d is beyond the messages sent (next %0d)",
             flit.ack,
             a,
             b,
             mon_next[b][a]
             ));
      if (!mon_ack_known[b][a] || seq_t'(flit.ack - mon_acked[b][a]) < 8'd128 ||
          cycle < mon_lenient_until[b][a])
        mon_acked[b][a] = flit.ack;
      mon_ack_known[b][a] = 1'b1;
    end
    if (!flit.msg_valid || from_messenger(flit.msg)) return;
    id = id_of(flit.msg);
    arrived_replayed[id*NumSockets+b] = flit.replayed;

    // A duplicate is acknowledged only by the copy that delivered the original
    if (msg_of.exists(
            id
        ) && delivered_mask[id][b] && !ack_owed[b][a] && delivered_at[id*NumSockets+b] >
            reset_cycle[b] && mon_tx_time[a][b][flit.seq] > reset_cycle[a] &&
            mon_tx_time[a][b][flit.seq] > reset_cycle[b]) begin
      ack_owed[b][a] = 1'b1;
      ack_owed_seq[b][a] = flit.seq;
      ack_owed_deadline[b][a] = cycle + timers.ack_interval + AckSlack;
    end
  endfunction

  // LINK MODEL
  // One flit per cycle leaves each link in order; a duplicate follows its original
  function automatic void link_send(int a, int b, link_flit_t flit);
    longint unsigned due;
    int id;
    if (cut[a][b]) return;
    if (force_init_ack_drop && flit.msg_valid && flit.msg.mtype == MsgInitAck) begin
      force_init_ack_drop = 1'b0;
      return;
    end
    if (a == init_drop_source && b == init_drop_destination && flit.msg_valid &&
        flit.msg.mtype == MsgInit) begin
      init_drop_source = -1;
      init_drop_destination = -1;
      return;
    end
    if (force_init_dup && flit.msg_valid && flit.msg.mtype == MsgInit) begin
      force_init_dup = 1'b0;
      due = cycle + latency[a][b];
      if (due <= wire_last_due[a][b]) due = wire_last_due[a][b] + 1;
      wire_q[a][b].push_back('{flit, due});
      wire_q[a][b].push_back('{flit, due + 1});
      wire_last_due[a][b] = due + 1;
      return;
    end
    if (flit.msg_valid && !flit.replayed && per_mille(drop_permille)) begin
      if (!from_messenger(flit.msg)) begin
        id = id_of(flit.msg);
        if (msg_of.exists(id)) dropped_first[id][b] = 1'b1;
      end
      return;
    end
    if (!flit.msg_valid && per_mille(ack_drop_permille)) return;
    due = cycle + latency[a][b];
    if (due <= wire_last_due[a][b]) due = wire_last_due[a][b] + 1;
    wire_q[a][b].push_back('{flit, due});
    wire_last_due[a][b] = due;
    if (per_mille(dup_permille)) begin
      wire_q[a][b].push_back('{flit, due + 1});
      wire_last_due[a][b] = due + 1;
    end
  endfunction

  task automatic drive_junk();
    link_flit_t flit;
    logic [127:0] bits;
    for (int c = 0; c < int'(NumSockets); c++) begin
      for (int l = 0; l < int'(NumLinks); l++) begin
        junk_valid[c][l] <= 1'b0;
        if (!junk_on || int'(straps[c][l]) != c || !chance(30)) continue;
        bits = {$urandom, $urandom, $urandom, $urandom};
        flit = bits[$bits(link_flit_t)-1:0];
        if (chance(30)) flit.msg.mtype = chance(50) ? MsgInit : MsgInitAck;
        junk_valid[c][l] <= 1'b1;
        junk_flit[c][l]  <= flit;
        junk_flits++;
      end
    end
  endtask

  task automatic drive_links();
    for (int a = 0; a < int'(NumSockets); a++) begin
      for (int b = 0; b < int'(NumSockets); b++) begin
        lrx_valid[b][a] <= 1'b0;
        lrx_flit[b][a]  <= '0;
        if (a == b || wire_q[a][b].size() == 0) continue;
        if (wire_q[a][b][0].due <= cycle + 1) begin
          if (restart_armed && a == restart_peer && b == restart_relay &&
              wire_q[a][b][0].flit.msg_valid && wire_q[a][b][0].flit.msg.mtype == MsgInit) begin
            restart_armed = 1'b0;
            restart_due   = cycle + restart_delay;
          end
          lrx_valid[b][a] <= 1'b1;
          lrx_flit[b][a]  <= wire_q[a][b][0].flit;
          void'(wire_q[a][b].pop_front());
        end
      end
    end

    // Set with the flits, a delay of 0 restarts the link in the cycle in which
    // the Init reaches its port.
    if (restart_relay >= 0) begin
      restart_links[restart_relay] <= '0;
      if (!restart_armed && !restart_fired && cycle == restart_due) begin
        restart_links[restart_relay][restart_peer] <= 1'b1;
        restart_model(restart_relay, restart_peer);
        restart_fired = 1'b1;
      end
    end
  endtask

  // RESET OF ONE COPY
  function automatic void model_reset(int r);
    reset_cycle[r] = cycle;
    fence_on[r] = 1'b0;
    answer_due[r] = 1'b0;
    for (int b = 0; b < int'(NumSockets); b++) begin
      rounds_clear(r, b);
      down_ack_known[r][b] = 1'b0;
      down_prev[r][b] = 1'b0;
      credit_restart(r, b);
      credit_queue[r][b].delete();
      credit_lost(b, r);
      for (int p = 0; p < int'(NumProducers); p++) begin
        foreach (expect_q[r][b][p][i]) expect_q[r][b][p][i].may_lose = 1'b1;
        foreach (expect_q[b][r][p][i]) expect_q[b][r][p][i].may_lose = 1'b1;
      end
      if (!linked[r][b]) continue;
      init_expected[r][b] = 1'b1;
      init_deadline[r][b] = 0;
      init_arrived[b][r] = 0;
      init_delivered[b][r] = 0;
      resync_wait[b][r] = 1'b1;
      mon_known[r][b] = 1'b0;
      mon_known[b][r] = 1'b0;
      mon_ack_known[r][b] = 1'b0;
      mon_ack_known[b][r] = 1'b0;
      ack_owed[r][b] = 1'b0;
      ack_owed[b][r] = 1'b0;
      ack_last_known[r][b] = 1'b0;
      ack_last_known[b][r] = 1'b0;
      init_ack_open[r][b] = 1'b0;
      init_ack_open[b][r] = 1'b0;
    end
    foreach (report_q[r][i]) report_q[r][i].required = 1'b0;
  endfunction

  function automatic void reset_released(int r);
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!linked[r][b]) continue;
      init_deadline[r][b] = cycle + 4 * timers.link_timeout + 4 * latency[r][b] + 64;
      mon_lenient_until[r][b] = cycle + 4 * timers.link_timeout;
      mon_lenient_until[b][r] = cycle + 4 * timers.link_timeout;
    end
  endfunction

  // CHECKS
  task automatic check_reports(int c);
    bit found;
    if (ls_valid[c] && trace_on)
      $display(
          "cycle %0d socket %0d report peer %0d type %0d epoch %0d",
          cycle,
          c,
          ls_socket[c],
          ls_type[c],
          ls_epoch[c]
      );
    if (ls_valid[c]) begin
      reports_seen++;
      found = 1'b0;
      for (int pass = 1; pass >= 0 && !found; pass--) begin
        foreach (report_q[c][i]) begin
          if (report_q[c][i].required == pass[0] && report_q[c][i].socket == ls_socket[c] &&
              report_q[c][i].mtype == ls_type[c] && report_q[c][i].epoch == ls_epoch[c]) begin
            report_q[c].delete(i);
            found = 1'b1;
            break;
          end
        end
      end
      if (!found)
        unmatched_q[c].push_back('{ls_socket[c], ls_type[c], ls_epoch[c], cycle + AckSlack, 1'b1});
    end
    foreach (unmatched_q[c][i])
      if (unmatched_q[c][i].deadline < cycle)
        fail($sformatf(
             "socket %0d reported a replay (peer %0d, type %0d, epoch %0d) that did not happen",
             c,
             unmatched_q[c][i].socket,
             unmatched_q[c][i].mtype,
             unmatched_q[c][i].epoch
             ));
    for (int i = report_q[c].size() - 1; i >= 0; i--) begin
      if (report_q[c][i].deadline < cycle) begin
        if (report_q[c][i].required)
          fail($sformatf(
               "socket %0d never reported the replay of type %0d epoch %0d with peer %0d",
               c,
               report_q[c][i].mtype,
               report_q[c][i].epoch,
               report_q[c][i].socket
               ));
        report_q[c].delete(i);
      end
    end
  endtask

  task automatic check_copy(int c);
    int sources;
    if (ltx_valid[c][c]) fail($sformatf("socket %0d drives its own link", c));
    for (int l = 0; l < int'(NumLinks); l++)
      if (Strapped && int'(straps[c][l]) == c && port_tx_valid[c][l])
        fail($sformatf("socket %0d sent a flit on its unused port %0d", c, l));
    sources = 0;
    for (int s = 0; s < int'(NumSockets); s++) begin
      if (s != c && !linked[c][s] && ls_link_up[c][s])
        fail($sformatf("socket %0d reports a link up to %0d, which has no port", c, s));
      if (ls_link_down[c][s]) check_down(c, s);
      down_prev[c][s] = ls_link_down[c][s];
      if (down_due[c][s] != 0 && cycle > down_due[c][s]) begin
        fail($sformatf(
             "socket %0d never declared its link to %0d down after %0d replays without progress",
             c,
             s,
             down_rounds[c][s]
             ));
        down_due[c][s] = 0;
      end
      if (rx_replayed[c][s] && !rx_valid[c][s])
        fail($sformatf("socket %0d flags a replayed delivery from %0d with none", c, s));
      if (!rx_valid[c][s]) continue;
      if (s != c && !linked[c][s])
        fail($sformatf("socket %0d delivered a message from %0d, which has no port", c, s));
      sources++;
      delivered(c, s, rx_msg[c][s], rx_replayed[c][s]);
    end
    if (sources > max_same_cycle_sources) max_same_cycle_sources = sources;
    check_reports(c);
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!linked[c][b]) continue;
      if (ack_owed[c][b] && cycle > ack_owed_deadline[c][b] && !cut[c][b] && rst_n[b])
        fail($sformatf("socket %0d owes an acknowledgement to %0d past the interval", c, b));
      if (init_expected[b][c] && init_deadline[b][c] != 0 && cycle > init_deadline[b][c])
        fail($sformatf("Init from socket %0d never delivered at %0d", b, c));
      if (check_link_up && !cut[c][b] && !cut[b][c] && cycle > init_deadline[c][b] &&
          cycle > init_deadline[b][c] && !init_expected[b][c] && !init_expected[c][b] &&
          !ls_link_up[c][b])
        fail($sformatf("socket %0d reports its link to %0d down", c, b));
    end
  endtask


  task automatic check_reset_transfers(int c);
    for (int p = 0; p < int'(NumProducers); p++)
      if (tx_valid[c][p] && tx_ready[c][p])
        fail($sformatf("socket %0d accepted a message in reset", c));
    if (ltx_valid[c] != '0) fail($sformatf("socket %0d sent a link flit in reset", c));
    if (rx_valid[c] != '0) fail($sformatf("socket %0d delivered a message in reset", c));
  endtask

  // STIMULUS
  task automatic drive_producers();
    for (int c = 0; c < int'(NumSockets); c++) begin
      for (int p = 0; p < int'(NumProducers); p++) begin
        if (traffic_on && source_mask[c] && producer_q[c][p].size() < ProducerDepth && chance(
                msg_pct
            ))
          queue_message(c, p, random_dst(c));
        tx_valid[c][p] <= producer_q[c][p].size() != 0;
        if (producer_q[c][p].size() != 0) tx_flit[c][p] <= producer_q[c][p][0];
      end
    end
  endtask

  task automatic step();
    cycle++;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");

    // Resets
    for (int c = 0; c < int'(NumSockets); c++) begin
      if (!rst_n[c]) begin
        if (!reset_prev[c]) model_reset(c);
        else check_reset_transfers(c);
        reset_prev[c] = 1'b1;
      end else if (reset_prev[c]) begin
        reset_prev[c] = 1'b0;
        reset_released(c);
      end
    end

    // Links as received, then as sent
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!rst_n[b]) continue;
      for (int a = 0; a < int'(NumSockets); a++)
      if (a != b && lrx_valid[b][a]) monitor_rx(a, b, lrx_flit[b][a]);
    end
    for (int a = 0; a < int'(NumSockets); a++) begin
      if (!rst_n[a]) continue;
      for (int b = 0; b < int'(NumSockets); b++) begin
        if (a == b || !ltx_valid[a][b]) continue;
        monitor_tx(a, b, ltx_flit[a][b]);
        link_send(a, b, ltx_flit[a][b]);
      end
    end

    // Deliveries, reports and acceptances
    for (int c = 0; c < int'(NumSockets); c++) begin
      if (!rst_n[c]) continue;
      check_copy(c);
      for (int p = 0; p < int'(NumProducers); p++)
      if (tx_valid[c][p] && tx_ready[c][p]) accept(c, p);
    end
    fence_update();
    for (int c = 0; c < int'(NumSockets); c++) if (rst_n[c]) check_credits(c);

    drive_links();
    if (Strapped) drive_junk();
    drive_producers();
  endtask

  always @(posedge clk) step();

  // SCENARIO HELPERS
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int outstanding();
    int count;
    count = 0;
    for (int a = 0; a < int'(NumSockets); a++)
    for (int b = 0; b < int'(NumSockets); b++)
    for (int p = 0; p < int'(NumProducers); p++)
    foreach (expect_q[a][b][p][i]) if (!expect_q[a][b][p][i].may_lose) count++;
    for (int c = 0; c < int'(NumSockets); c++)
    for (int p = 0; p < int'(NumProducers); p++) count += producer_q[c][p].size();
    return count;
  endfunction

  function automatic bit inits_pending();
    for (int a = 0; a < int'(NumSockets); a++)
    for (int b = 0; b < int'(NumSockets); b++)
    if (init_expected[a][b] && init_deadline[a][b] != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain();
    int unsigned waited;
    traffic_on = 1'b0;
    waited = 0;
    while (outstanding() != 0 || inits_pending()) begin
      cycles(1);
      if (++waited > DrainBound) fail($sformatf("%0d messages never delivered", outstanding()));
    end
    cycles(4 * timers.link_timeout);
    for (int a = 0; a < int'(NumSockets); a++)
      for (int b = 0; b < int'(NumSockets); b++)
        if (init_delivered[a][b] != init_arrived[a][b])
          fail($sformatf(
               "%0d Init flits from socket %0d reached %0d, %0d delivered",
               init_arrived[a][b],
               a,
               b,
               init_delivered[a][b]
               ));
  endtask

  task automatic reset_copy(int r, int unsigned length);
    if (trace_on) $display("cycle %0d reset of socket %0d", cycle, r);
    @(negedge clk);
    rst_n[r] = 1'b0;
    cycles(length);

    // Messages waiting on every producer for the first cycle after reset
    for (int p = 0; p < int'(NumProducers); p++)
      if (producer_q[r][p].size() == 0) queue_message(r, p, random_dst(r));
    cycles(1);
    rst_n[r] = 1'b1;
  endtask

  task automatic reset_pair(int first, int second, int unsigned length);
    if (trace_on) $display("cycle %0d reset of sockets %0d and %0d", cycle, first, second);
    @(negedge clk);
    rst_n[first]  = 1'b0;
    rst_n[second] = 1'b0;
    cycles(length);
    for (int p = 0; p < int'(NumProducers); p++) begin
      if (producer_q[first][p].size() == 0) queue_message(first, p, random_dst(first));
      if (producer_q[second][p].size() == 0) queue_message(second, p, random_dst(second));
    end
    cycles(1);
    rst_n[first]  = 1'b1;
    rst_n[second] = 1'b1;
  endtask

  task automatic wait_delivered(int id, int receiver, int unsigned bound);
    int unsigned waited;
    waited = 0;
    while (!delivered_mask[id][receiver]) begin
      cycles(1);
      if (++waited > bound) fail($sformatf("message %0d never delivered at %0d", id, receiver));
    end
  endtask

  task automatic wait_idle();
    int unsigned waited;
    waited = 0;
    while (outstanding() != 0) begin
      cycles(1);
      if (++waited > DrainBound) fail("system never went idle");
    end
    cycles(3 * timers.ack_interval + 2 * 40);
  endtask

  // DIRECTED SCENARIOS
  task automatic scenario_broadcast();
    int id;
    int source;
    int first;
    for (int round = 0; round < 8; round++) begin
      wait_idle();
      source = $urandom % NumSockets;
      first  = pick_peer(source);
      @(negedge clk);
      id = next_id;
      queue_message(source, ProducerSeq, reach[source]);
      for (int b = 0; b < int'(NumSockets); b++)
      if (reach[source][b]) wait_delivered(id, b, DrainBound);
      for (int b = 0; b < int'(NumSockets); b++)
      if (linked[source][b] && link_entry[id][b] != link_entry[id][first])
        fail($sformatf(
             "broadcast %0d entered link to %0d at cycle %0d, other links at %0d",
             id,
             b,
             link_entry[id][b],
             link_entry[id][first]
             ));
    end
  endtask

  // Fill the window of one slow link, then broadcast
  task automatic scenario_credits();
    int source;
    int slow;
    int fast;
    int id;
    int unsigned start;
    source = $urandom % NumSockets;
    slow = pick_peer(source);
    timers.link_timeout = 20'd1000;
    for (int round = 0; round < 3; round++) begin
      wait_idle();
      latency[source][slow] = 400;
      latency[slow][source] = 400;
      @(negedge clk);
      for (int i = 0; i < int'(ReplayDepth); i++)
      queue_message(source, i % 2 == 0 ? ProducerIntake : ProducerRmw, socket_mask_t'(1 << slow));
      cycles(30);
      if (ls_credits[source][slow] != '0)
        fail($sformatf(
             "socket %0d shows %0d credits toward %0d with its window full",
             source,
             ls_credits[source][slow],
             slow
             ));
      id = next_id;
      start = cycle;
      queue_message(source, ProducerSeq, reach[source]);
      for (int b = 0; b < int'(NumSockets); b++) begin
        if (b == slow || !reach[source][b]) continue;
        wait_delivered(id, b, 4 * timers.ack_interval + 100);
        if (deliver_cycle[id] - start > latency[source][b] + BroadcastSlack + ReplayDepth)
          fail($sformatf(
               "broadcast to %0d waited %0d cycles behind the slow link",
               b,
               deliver_cycle[id] - start
               ));
      end
      if (delivered_mask[id][slow]) fail("broadcast passed the exhausted link");
      wait_delivered(id, slow, DrainBound);
      latency[source][slow] = urange(2, 12);
      latency[slow][source] = latency[source][slow];
    end

    // Every credit back once the last acknowledgement has crossed the slow link
    cycles(400 + 4 * timers.ack_interval + 100);
    if (int'(ls_credits[source][slow]) != int'(ReplayDepth))
      fail($sformatf(
           "socket %0d shows %0d credits toward %0d with nothing queued or unacknowledged",
           source,
           ls_credits[source][slow],
           slow
           ));
    if (credit_empty_checks == 0) fail("the credits were never compared with a full window");
  endtask

  // One message, then silence: the receiver must acknowledge on its own
  task automatic scenario_idle_ack();
    int source;
    int receiver;
    int id;
    for (int round = 0; round < 6; round++) begin
      wait_idle();
      source   = $urandom % NumSockets;
      receiver = pick_peer(source);
      @(negedge clk);
      id = next_id;
      queue_message(source, ProducerLocal, socket_mask_t'(1 << receiver));
      wait_delivered(id, receiver, 400);
      cycles(timers.link_timeout + 2 * latency[source][receiver] + 20);
      if (!mon_ack_known[source][receiver] || !covers(
              mon_acked[source][receiver], seq_t'(seq_of[id*NumSockets+receiver])
          ))
        fail($sformatf(
             "message %0d from %0d to %0d never acknowledged on the idle link", id, source, receiver
             ));
    end
  endtask

  // Cut one direction and keep sending into it
  task automatic scenario_link_down();
    int source;
    int receiver;
    int unsigned waited;
    int replays_at_cut;
    int downs_at_cut;
    check_link_up = 1'b0;
    allow_replay  = 1'b1;
    wait_idle();
    source   = $urandom % NumSockets;
    receiver = pick_peer(source);
    if (!ls_link_up[source][receiver]) fail("link up missing before the cut");
    @(negedge clk);
    cut[source][receiver] = 1'b1;
    replays_at_cut = replay_events[source][receiver];
    downs_at_cut = downs_seen[source][receiver];
    for (int i = 0; i < 3; i++) queue_message(source, ProducerSeq, socket_mask_t'(1 << receiver));
    waited = 0;
    while (ls_link_up[source][receiver]) begin
      cycles(1);
      if (++waited > (timers.link_down_replays + 3) * (timers.link_timeout + 64))
        fail("link never reported down after replays without progress");
    end
    check_down_pulse(source, receiver, downs_at_cut);
    if (replay_events[source][receiver] - replays_at_cut < int'(timers.link_down_replays))
      fail($sformatf(
           "link down after %0d replays, programmed %0d",
           replay_events[source][receiver] - replays_at_cut,
           timers.link_down_replays
           ));
    for (int p = 0; p < int'(NumProducers); p++)
      foreach (expect_q[source][receiver][p][i]) expect_q[source][receiver][p][i].may_lose = 1'b1;

    // A link that is down counts as a restarted peer, so a new Init may follow
    init_expected[source][receiver] = 1'b1;
    init_expected[receiver][source] = 1'b1;
    init_deadline[source][receiver] = 0;
    init_deadline[receiver][source] = 0;

    // The source now waits for the answer to its own Init, which is numbered on
    // and lost on the cut wire. The receiver restarts meanwhile, so its Init
    // reaches an end whose oldest entry is not at sequence number 0.
    cycles(urange(20, 80));
    if (ls_link_up[source][receiver]) fail("link up again while its wire is cut");
    reset_copy(receiver, urange(2, 5));
    cycles(urange(40, 160));
    @(negedge clk);
    cut[source][receiver] = 1'b0;
    check_restarted_link(source, receiver);
  endtask

  // The link fell with exactly one link-down pulse, in the cycle it fell or
  // the one before
  task automatic check_down_pulse(int source, int receiver, int downs_before);
    longint unsigned fell;
    fell = cycle;
    cycles(2);
    if (downs_seen[source][receiver] - downs_before != 1)
      fail($sformatf(
           "socket %0d pulsed link_down %0d times toward %0d as the link fell",
           source,
           downs_seen[source][receiver] - downs_before,
           receiver
           ));
    else if (down_cycle[source][receiver] + 1 < fell || down_cycle[source][receiver] > fell)
      fail($sformatf(
           "link_down toward %0d pulsed at cycle %0d, the link fell at %0d",
           receiver,
           down_cycle[source][receiver],
           fell
           ));
  endtask

  // Wait for a restarted link to come up both ways, then send bursts both ways
  // that must arrive once and in order
  task automatic check_restarted_link(int first, int second);
    int unsigned bound;
    int unsigned waited;
    int first_ids[$];
    int second_ids[$];
    bound  = 4 * timers.link_timeout + 4 * (latency[first][second] + latency[second][first]) + 200;
    waited = 0;
    while (!(ls_link_up[first][second] && ls_link_up[second][first] &&
             !init_expected[first][second] && !init_expected[second][first])) begin
      cycles(1);
      if (++waited > bound)
        fail($sformatf("link between %0d and %0d never came up after the restart", first, second));
    end
    @(negedge clk);
    for (int i = 0; i < 2 * int'(ReplayDepth); i++) begin
      first_ids.push_back(next_id);
      queue_message(first, ProducerRmw, socket_mask_t'(1 << second));
      second_ids.push_back(next_id);
      queue_message(second, ProducerRmw, socket_mask_t'(1 << first));
    end
    foreach (first_ids[i]) wait_delivered(first_ids[i], second, DrainBound);
    foreach (second_ids[i]) wait_delivered(second_ids[i], first, DrainBound);
    for (int i = 1; i < first_ids.size(); i++)
      if (deliver_cycle[first_ids[i]] <= deliver_cycle[first_ids[i-1]] ||
          deliver_cycle[second_ids[i]] <= deliver_cycle[second_ids[i-1]])
        fail($sformatf(
             "messages between %0d and %0d delivered out of order after the restart", first, second
             ));
  endtask

  // The master restarts while every other executor is busy
  task automatic scenario_init_wait();
    int unsigned hold;
    int master;
    master = int'(master_socket);
    hold   = 2 * timers.link_timeout / 3;
    wait_idle();
    init_wait_check = 1'b1;
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (b != master) exec_idle[b] = 1'b0;
      init_ack_cycle[b][master] = 0;
    end
    reset_copy(master, 3);
    cycles(hold);
    for (int b = 0; b < int'(NumSockets); b++)
      if (linked[master][b] && init_delivered[master][b] == 0)
        fail($sformatf("Init of the master never reached socket %0d while its executor was busy", b
             ));
    for (int b = 0; b < int'(NumSockets); b++) exec_idle[b] = 1'b1;
    cycles(4 * timers.ack_interval + 4 * 12 + 20);
    for (int b = 0; b < int'(NumSockets); b++)
      if (linked[master][b] && init_ack_cycle[b][master] == 0)
        fail($sformatf("socket %0d never answered the master's Init once its executor was idle", b
             ));
    init_wait_check = 1'b0;
  endtask

  // Both ends of one link restart together while traffic flows
  task automatic scenario_both_restart();
    int first;
    int second;
    int unsigned bound;
    int unsigned waited;
    int first_ids[$];
    int second_ids[$];
    allow_replay = 1'b1;
    timers.link_timeout = 20'd700;
    for (int round = 0; round < 6; round++) begin
      first  = $urandom % NumSockets;
      second = pick_peer(first);
      cycles(urange(200, 400));

      // Variants: plain, slow link with a full window, first Init lost
      case (round % 3)
        1: begin
          latency[first][second] = 300;
          @(negedge clk);
          for (int i = 0; i < int'(ReplayDepth); i++)
          queue_message(first, ProducerIntake, socket_mask_t'(1 << second));
          cycles(40);
        end
        2: begin
          init_drop_source = first;
          init_drop_destination = second;
        end
        default: ;
      endcase
      reset_pair(first, second, urange(2, 5));

      // Link up in both directions
      bound = 4 * timers.link_timeout + 4 * (latency[first][second] + latency[second][first]) + 200;
      waited = 0;
      while (!(ls_link_up[first][second] && ls_link_up[second][first] &&
               !init_expected[first][second] && !init_expected[second][first])) begin
        cycles(1);
        if (++waited > bound)
          fail($sformatf(
               "link between %0d and %0d never came up after both restarted", first, second));
      end
      latency[first][second] = urange(2, 12);

      // Later messages arrive once and in order
      @(negedge clk);
      first_ids.delete();
      second_ids.delete();
      for (int i = 0; i < 2 * int'(ReplayDepth); i++) begin
        first_ids.push_back(next_id);
        queue_message(first, ProducerRmw, socket_mask_t'(1 << second));
        second_ids.push_back(next_id);
        queue_message(second, ProducerRmw, socket_mask_t'(1 << first));
      end
      foreach (first_ids[i]) wait_delivered(first_ids[i], second, DrainBound);
      foreach (second_ids[i]) wait_delivered(second_ids[i], first, DrainBound);
      for (int i = 1; i < first_ids.size(); i++)
      if (deliver_cycle[first_ids[i]] <= deliver_cycle[first_ids[i-1]] ||
            deliver_cycle[second_ids[i]] <= deliver_cycle[second_ids[i-1]])
        fail($sformatf(
             "messages between %0d and %0d delivered out of order after the restart", first, second
             ));
    end
  endtask

  // Every source sends a burst to one socket at once
  task automatic scenario_per_source();
    int target;
    int unsigned start;
    int last;
    int sources;
    int most;
    most = 0;
    for (int a = 0; a < int'(NumSockets); a++)
      for (int b = 0; b < int'(NumSockets); b++) latency[a][b] = 2;
    for (int round = 0; round < 4; round++) begin
      wait_idle();
      target  = $urandom % NumSockets;
      sources = 0;
      @(negedge clk);
      start = cycle;
      for (int a = 0; a < int'(NumSockets); a++) if (reach[a][target]) sources++;
      if (sources > most) most = sources;
      for (int i = 0; i < 10; i++)
      for (int a = 0; a < int'(NumSockets); a++)
      if (reach[a][target]) queue_message(a, i % NumProducers, socket_mask_t'(1 << target));
      last = next_id - 1;
      wait_delivered(last, target, 2000);
    end
    if (max_same_cycle_sources < most)
      fail($sformatf("at most %0d sources delivered in one cycle", max_same_cycle_sources));
  endtask

  // The relay restarts some of its links while traffic flows. Each restarted
  // peer takes one Init from it, the relay takes none back, and the other
  // links carry on.
  task automatic scenario_restart_links();
    int relay;
    int peer;
    int others[$];
    socket_mask_t mask;
    int seen[NumSockets];
    int back[NumSockets];
    int unsigned waited;
    int unsigned bound;
    allow_replay = 1'b1;
    for (int round = 0; round < 6; round++) begin
      cycles(urange(200, 400));
      relay = $urandom % NumSockets;
      mask = '0;
      peer = pick_peer(relay);
      mask[peer] = 1'b1;
      if (chance(50)) mask[pick_peer(relay)] = 1'b1;
      for (int b = 0; b < int'(NumSockets); b++) begin
        seen[b] = init_seen[relay][b];
        back[b] = init_delivered[b][relay];
      end
      check_link_up = 1'b0;
      @(negedge clk);
      restart_links[relay] = mask;
      for (int b = 0; b < int'(NumSockets); b++) if (mask[b]) restart_model(relay, b);
      @(negedge clk);
      restart_links[relay] = '0;
      cycles(1);

      // The relay's end acknowledges nothing until its link is up again, and
      // the far end's Init voids what it owed
      for (int b = 0; b < int'(NumSockets); b++) begin
        if (!mask[b]) continue;
        ack_owed[relay][b] = 1'b0;
        if (ls_link_up[relay][b])
          fail($sformatf("link from %0d to %0d still up after its restart", relay, b));
      end

      // Up again both ways, with one Init each way of the mask and none back
      bound  = 4 * timers.link_timeout + 200;
      waited = 0;
      while (1) begin
        bit up;
        up = 1'b1;
        for (int b = 0; b < int'(NumSockets); b++)
        if (mask[b] && !(ls_link_up[relay][b] && ls_link_up[b][relay] && !init_expected[relay][b]))
          up = 1'b0;
        if (up) break;
        cycles(1);
        if (++waited > bound)
          fail($sformatf("links of %0d never came up after the restart", relay));
      end
      check_link_up = 1'b1;
      for (int b = 0; b < int'(NumSockets); b++) begin
        if (!linked[relay][b]) continue;
        if (init_seen[relay][b] != seen[b] + int'(mask[b]))
          fail($sformatf(
               "socket %0d took %0d Init from %0d after restarting %b",
               b,
               init_seen[relay][b] - seen[b],
               relay,
               mask
               ));
        if (init_delivered[b][relay] != back[b])
          fail($sformatf("socket %0d was told that %0d restarted", relay, b));
      end

      // Later messages arrive once and in order
      traffic_on = 1'b0;
      for (int b = 0; b < int'(NumSockets); b++) if (mask[b]) check_restarted_link(relay, b);
      traffic_on = 1'b1;
    end
  endtask

  // The relay restarts the link to one of its members just after the member's
  // Init came in. The member does not send that Init again before its link
  // timeout, so the relay's new end must still answer it, with an InitAck that
  // names it, right behind its own Init.
  task automatic scenario_restart_answer();
    int relay;
    int peer;
    int peers[$];
    int relays[$];
    int arrived;
    int unsigned waited;
    int unsigned bound;
    longint unsigned restart_cycle;
    allow_replay = 1'b1;
    for (int b = 0; b < int'(NumSockets); b++)
      for (int c = 0; c < int'(NumSockets); c++)
        if (c != b && linked[b][c] && int'(master_of[c]) == b && !(b inside {relays}))
          relays.push_back(b);
    for (int round = 0; round < 8; round++) begin
      wait_idle();
      relay = relays[$urandom%relays.size()];
      peers.delete();
      for (int c = 0; c < int'(NumSockets); c++)
      if (c != relay && linked[relay][c] && int'(master_of[c]) == relay) peers.push_back(c);
      peer = peers[$urandom%peers.size()];
      arrived = init_delivered[peer][relay];
      check_link_up = 1'b0;
      restart_relay = relay;
      restart_peer = peer;
      restart_delay = round % 3;
      restart_fired = 1'b0;
      restart_armed = 1'b1;
      reset_copy(peer, urange(2, 5));
      waited = 0;
      while (!restart_fired) begin
        cycles(1);
        if (++waited > 2 * latency[peer][relay] + 64)
          fail($sformatf("Init of %0d never reached %0d after its reset", peer, relay));
      end
      restart_cycle = cycle;
      cycles(1);
      restart_relay = -1;

      // The member's own Init is answered within a round trip, far below the
      // link timeout after which it would send that Init again.
      bound = latency[relay][peer] + 24;
      if (bound >= timers.link_timeout) fail("link timeout too short for the answer bound");
      waited = 0;
      while (!ls_link_up[peer][relay]) begin
        cycles(1);
        if (++waited > bound) begin
          fail($sformatf(
               "socket %0d got no answer to its Init within %0d cycles of the restart by %0d",
               peer,
               bound,
               relay
               ));
          break;
        end
      end
      if (init_named_cycle[relay][peer] < reset_cycle[peer])
        fail($sformatf("no InitAck from %0d named the Init of %0d", relay, peer));
      if (init_delivered[peer][relay] != arrived + 1)
        fail($sformatf(
             "socket %0d took %0d Init from %0d, which restarted once",
             relay,
             init_delivered[peer][relay] - arrived,
             peer
             ));
      if (trace_on)
        $display(
            "cycle %0d link %0d to %0d up %0d cycles after its restart",
            cycle,
            peer,
            relay,
            cycle - restart_cycle
        );
      check_link_up = 1'b1;
      check_restarted_link(relay, peer);
    end
  endtask

  // The model of one link started over by its own end: what either side held
  // may be lost, the far end waits for the Init, and the near end reports nothing
  function automatic void restart_model(int near, int far);
    longint unsigned settle;
    settle = cycle + 4 * timers.link_timeout + 4 * (latency[near][far] + latency[far][near]) + 64;
    for (int p = 0; p < int'(NumProducers); p++) begin
      foreach (expect_q[near][far][p][i]) expect_q[near][far][p][i].may_lose = 1'b1;
      foreach (expect_q[far][near][p][i]) expect_q[far][near][p][i].may_lose = 1'b1;
    end
    lose_until[near][far]  = cycle + 2;
    resync_wait[far][near] = 1'b1;
    rounds_clear(near, far);
    credit_restart(near, far);
    credit_lost(far, near);
    mon_lenient_until[near][far] = settle;
    mon_lenient_until[far][near] = settle;
    mon_ack_known[near][far] = 1'b0;
    mon_ack_known[far][near] = 1'b0;
    ack_owed[near][far] = 1'b0;
    ack_owed[far][near] = 1'b0;
    ack_last_known[near][far] = 1'b0;
    ack_last_known[far][near] = 1'b0;
    init_expected[near][far] = 1'b1;
    init_deadline[near][far] = settle;
    foreach (report_q[near][i]) report_q[near][i].required = 1'b0;
    foreach (report_q[far][i]) report_q[far][i].required = 1'b0;
  endfunction

  // The master restarts while one of its children holds its InitAck. The
  // other children answer at once, and the held child still answers its own
  // children.
  task automatic scenario_hold_init_ack();
    int master;
    int held;
    int member;
    int unsigned hold;
    master = int'(master_socket);
    held   = pick_peer(master);
    for (int b = 0; b < int'(NumSockets); b++)
      for (int c = 0; c < int'(NumSockets); c++)
        if (linked[master][b] && c != b && int'(master_of[c]) == b) held = b;
    hold = timers.link_timeout / 2;
    allow_replay = 1'b1;
    wait_idle();
    init_wait_check = 1'b1;
    for (int b = 0; b < int'(NumSockets); b++) init_ack_cycle[b][master] = 0;
    hold_init_ack[held] = 1'b1;
    reset_copy(master, 3);
    cycles(hold);
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!linked[master][b]) continue;
      if (init_delivered[master][b] == 0)
        fail($sformatf("Init of the master never reached socket %0d", b));
      if (b != held && init_ack_cycle[b][master] == 0)
        fail($sformatf("socket %0d never answered the master's Init", b));
    end
    if (init_ack_cycle[held][master] != 0)
      fail($sformatf("socket %0d answered the master's Init while holding it", held));

    // A child of the held socket restarts and is answered
    member = -1;
    for (int b = 0; b < int'(NumSockets); b++)
      if (linked[held][b] && b != master && int'(master_of[b]) == held) member = b;
    if (member >= 0) begin
      init_ack_cycle[held][member] = 0;
      reset_copy(member, 3);
      cycles(hold);
      if (init_ack_cycle[held][member] == 0)
        fail($sformatf("socket %0d held its InitAck to %0d, which is not its master", held, member
             ));
    end
    if (init_ack_cycle[held][master] != 0)
      fail($sformatf("socket %0d answered the master's Init while holding it", held));

    @(negedge clk);
    hold_init_ack[held] = 1'b0;
    cycles(4 * timers.ack_interval + 4 * 12 + 20);
    if (init_ack_cycle[held][master] == 0)
      fail($sformatf("socket %0d never answered the master's Init once released", held));
    init_wait_check = 1'b0;
    check_restarted_link(held, master);
  endtask

  // RESTART OF THE MASTER
  // A copy and its master, where the copy is not the master itself
  function automatic int pick_child();
    int children[$];
    for (int c = 0; c < int'(NumSockets); c++)
    if (int'(master_of[c]) != c && linked[c][master_of[c]]) children.push_back(c);
    return children[$urandom%children.size()];
  endfunction

  task automatic wait_until_link_up(int a, int b, int unsigned bound, string what);
    int unsigned waited;
    waited = 0;
    while (!(ls_link_up[a][b] && ls_link_up[b][a])) begin
      cycles(1);
      if (++waited > bound) begin
        fail($sformatf("link between %0d and %0d never came up %s", a, b, what));
        return;
      end
    end

    // The monitor sees the delivery that raised the link at the next edge
    cycles(2);
  endtask

  // Send from a to b until the next new message on that link takes the target number
  task automatic advance_stream(int a, int b, seq_t target);
    int count;
    wait_idle();
    if (!mon_known[a][b]) begin
      queue_message(a, ProducerRmw, socket_mask_t'(1 << b));
      wait_idle();
    end
    count = int'(seq_t'(target - mon_next[a][b]));
    for (int i = 0; i < count; i++) queue_message(a, ProducerRmw, socket_mask_t'(1 << b));
    if (count > 0) wait_delivered(next_id - 1, b, DrainBound);
    wait_idle();
    if (mon_next[a][b] != target)
      fail($sformatf("link %0d to %0d stands at %0d, not at %0d", a, b, mon_next[a][b], target));
  endtask

  // The acknowledgement of one message reached its sender
  task automatic expect_acked(int a, int b, int id, int unsigned bound);
    int unsigned waited;
    seq_t seq;
    seq = seq_t'(seq_of[id*NumSockets+b]);
    waited = 0;
    while (!(mon_ack_known[a][b] && covers(
        mon_acked[a][b], seq
    ))) begin
      cycles(1);
      if (++waited > bound) begin
        fail($sformatf("message %0d (seq %0d) from %0d to %0d never acknowledged", id, seq, a, b));
        return;
      end
    end
  endtask

  // One end restarts while the other end's stream to it stands just before,
  // at and after the wrap. Old messages are queued, in replay and on the
  // wire. None of them reaches the new copy, and the InitAck and the message
  // after it are delivered and acknowledged.
  task automatic scenario_wrap_restart();
    seq_t targets[$];
    seq_t target;
    int sender;
    int restarted;
    int id;
    int replays;
    int unsigned waited;
    int unsigned slow;
    targets = '{8'd250, 8'd254, 8'd255, 8'd0, 8'd1, 8'd4, 8'd7, seq_t'($urandom)};
    allow_replay = 1'b1;
    slow = 30;
    foreach (targets[round]) begin
      target = targets[round];
      sender = pick_child();
      restarted = int'(master_of[sender]);
      if (round % 2 == 1) begin
        restarted = sender;
        sender = int'(master_of[restarted]);
      end
      advance_stream(sender, restarted, target - seq_t'(ReplayDepth));
      latency[sender][restarted] = slow;

      // A full window whose acknowledgements are lost, four more queued
      @(negedge clk);
      cut[restarted][sender] = 1'b1;
      for (int i = 0; i < int'(ReplayDepth) + 4; i++)
      queue_message(sender, i % 2 == 0 ? ProducerLocal : ProducerRmw,
                    socket_mask_t'(1 << restarted));
      replays = replay_events[sender][restarted];
      waited  = 0;
      while (replay_events[sender][restarted] == replays) begin
        cycles(1);
        if (++waited > 4 * limit_of(sender) + 4 * slow) begin
          fail("no replay before the restart");
          break;
        end
      end
      cycles(urange(0, 12));

      // The restart, with replayed flits still on the wire
      @(negedge clk);
      cut[restarted][sender] = 1'b0;
      reset_copy(restarted, 2);
      wait_until_link_up(sender, restarted,
                         4 * timers.link_timeout + 4 * (slow + latency[restarted][sender]) + 200,
                         "after the restart");
      if (init_ack_rx_cycle[sender][restarted] <= reset_cycle[restarted])
        fail($sformatf("InitAck of %0d never delivered at %0d after its reset", sender, restarted));
      if (init_ack_seq[sender][restarted] != target)
        fail($sformatf(
             "InitAck from %0d to %0d numbered %0d, not %0d",
             sender,
             restarted,
             init_ack_seq[sender][restarted],
             target
             ));

      // A new message follows the InitAck
      @(negedge clk);
      id = next_id;
      queue_message(sender, restarted == int'(master_of[sender]) ? ProducerIntake : ProducerSeq,
                    socket_mask_t'(1 << restarted));
      wait_delivered(id, restarted, 4 * timers.link_timeout + 400);
      if (seq_of[id*NumSockets+restarted] != int'(seq_t'(target + 1'b1)))
        fail($sformatf(
             "message after the InitAck numbered %0d, not %0d",
             seq_of[id*NumSockets+restarted],
             target + 1'b1
             ));
      if (deliver_cycle[id] <= init_ack_rx_cycle[sender][restarted])
        fail($sformatf("message %0d delivered before the InitAck", id));
      expect_acked(sender, restarted, id, timers.ack_interval + 4 * slow + 100);
      latency[sender][restarted] = urange(2, 12);
    end
  endtask

  // The master restarts while the copy's InitAck is held. An Unlock, a
  // StopAck and the master's copy of a broadcast offered in that time are
  // taken and never sent, and a LockReq leaves after the InitAck. In the
  // second variant the link to the master is dropped instead.
  task automatic scenario_init_fence();
    int child;
    int master;
    int other;
    int dropped_ids[$];
    int request;
    int broadcast;
    int seen;
    int unsigned waited;
    allow_replay = 1'b1;
    for (int round = 0; round < 4; round++) begin
      wait_idle();
      child  = pick_child();
      master = int'(master_of[child]);
      other  = -1;
      for (int b = 0; b < int'(NumSockets); b++) if (b != master && linked[child][b]) other = b;
      dropped_ids.delete();
      seen = init_delivered[master][child];
      @(negedge clk);
      if (round % 2 == 0) begin
        exec_idle[child] = 1'b0;
        reset_copy(master, 2);
      end else begin
        check_link_up = 1'b0;
        cut[child][master] = 1'b1;
        cut[master][child] = 1'b1;
        queue_message(child, ProducerRmw, socket_mask_t'(1 << master));
      end
      waited = 0;
      while (init_delivered[master][child] == seen) begin
        cycles(1);
        if (++waited > (timers.link_down_replays + 2) * (limit_of(child) + 64)) begin
          fail($sformatf("socket %0d never took the Init or drop of its master %0d", child, master
               ));
          break;
        end
      end
      // The drop discards what the copy held for its master
      if (round % 2 == 1) begin
        for (int p = 0; p < int'(NumProducers); p++)
        foreach (expect_q[child][master][p][i]) expect_q[child][master][p][i].may_lose = 1'b1;
        init_expected[child][master] = 1'b1;
        init_deadline[child][master] = 0;
      end
      cycles(urange(2, 20));

      // Offers toward the master inside the fence
      @(negedge clk);
      dropped_ids.push_back(next_id);
      queue_message(child, ProducerRmw, socket_mask_t'(1 << master));
      dropped_ids.push_back(next_id);
      queue_message(child, ProducerLocal, socket_mask_t'(1 << master));
      broadcast = -1;
      if (other >= 0) begin
        broadcast = next_id;
        dropped_ids.push_back(next_id);
        queue_message(child, ProducerSeq, socket_mask_t'((1 << master) | (1 << other)));
      end
      request = next_id;
      queue_message(child, ProducerIntake, socket_mask_t'(1 << master));
      cycles(12);
      for (int p = 0; p < int'(NumProducers); p++)
      if (producer_q[child][p].size() != 0)
        fail($sformatf(
             "socket %0d left a message of producer %0d untaken inside the fence", child, p));
      foreach (dropped_ids[i])
      if (!forbidden.exists(dropped_ids[i] * NumSockets + master))
        fail($sformatf("message %0d taken outside the fence", dropped_ids[i]));
      cycles(urange(60, 150));

      // End of the fence
      @(negedge clk);
      if (round % 2 == 0) begin
        exec_idle[child] = 1'b1;
      end else begin
        cut[child][master] = 1'b0;
        cut[master][child] = 1'b0;
      end
      wait_delivered(request, master, 6 * limit_of(child) + 400);
      if (round % 2 == 0 && deliver_cycle[request] <= init_ack_rx_cycle[child][master])
        fail($sformatf("LockReq %0d delivered before the InitAck of %0d", request, child));
      expect_acked(child, master, request, timers.ack_interval + 200);
      if (broadcast >= 0) wait_delivered(broadcast, other, 400);
      cycles(4 * timers.ack_interval + 100);
      foreach (dropped_ids[i])
      if (delivered_mask[dropped_ids[i]][master])
        fail($sformatf("message %0d dropped by the fence reached the master", dropped_ids[i]));
      check_link_up = 1'b1;
    end
  endtask

  // The answer to the master's Init carries committed and debt as they stand
  // when the held InitAck is let go, not as they stood at the Init
  task automatic scenario_init_ack_fields();
    int master;
    int children[$];
    bit committed[NumSockets];
    bit debt[NumSockets];
    int seen[NumSockets];
    int unsigned waited;
    allow_replay = 1'b1;
    init_wait_check = 1'b1;
    for (int round = 0; round < 4; round++) begin
      wait_idle();
      master = int'(master_of[pick_child()]);
      children.delete();
      for (int c = 0; c < int'(NumSockets); c++)
      if (c != master && int'(master_of[c]) == master && linked[c][master]) children.push_back(c);
      @(negedge clk);
      foreach (children[i]) begin
        exec_idle[children[i]] = 1'b0;
        init_committed[children[i]] = 1'($urandom);
        init_debt[children[i]] = 1'($urandom);
        seen[children[i]] = init_delivered[master][children[i]];
      end
      reset_copy(master, 2);
      cycles(2 * latency[master][children[0]] + 40);
      children.shuffle();
      foreach (children[i]) begin
        if (init_delivered[master][children[i]] == seen[children[i]])
          fail($sformatf("Init of %0d never reached %0d", master, children[i]));
        @(negedge clk);
        committed[children[i]] = round < 2 ? 1'b1 : 1'($urandom);
        debt[children[i]] = round % 2 == 0 ? 1'b1 : 1'($urandom);
        init_committed[children[i]] = committed[children[i]];
        init_debt[children[i]] = debt[children[i]];
        exec_idle[children[i]] = 1'b1;
        cycles(2);
        init_committed[children[i]] = !committed[children[i]];
        init_debt[children[i]] = !debt[children[i]];
        cycles(urange(3, 20));
      end
      foreach (children[i]) begin
        waited = 0;
        while (init_ack_rx_cycle[children[i]][master] <= reset_cycle[master]) begin
          cycles(1);
          if (++waited > 400) begin
            fail($sformatf("InitAck of %0d never delivered at %0d", children[i], master));
            break;
          end
        end
        if (init_ack_rx_msg[children[i]][master].committed != committed[children[i]] ||
            init_ack_rx_msg[children[i]][master].debt != debt[children[i]])
          fail($sformatf(
               "InitAck of %0d carries committed %0b debt %0b, expected %0b and %0b",
               children[i],
               init_ack_rx_msg[children[i]][master].committed,
               init_ack_rx_msg[children[i]][master].debt,
               committed[children[i]],
               debt[children[i]]
               ));
        init_committed[children[i]] = 1'b0;
        init_debt[children[i]] = 1'b0;
      end
    end
    init_wait_check = 1'b0;
  endtask

  // A link limit below the copy's own link timeout brings the replay and the
  // link down forward
  task automatic scenario_link_limit();
    int sender;
    int receiver;
    int replays;
    int downs_at_cut;
    int unsigned waited;
    int unsigned limit;
    longint unsigned start;
    allow_replay = 1'b1;
    for (int round = 0; round < 4; round++) begin
      wait_idle();
      sender = $urandom % NumSockets;
      receiver = pick_peer(sender);
      limit = urange(40, 150);
      @(negedge clk);
      stop_limit[sender] = timer_t'(limit);
      check_link_up = 1'b0;
      cut[sender][receiver] = 1'b1;
      replays = replay_events[sender][receiver];
      start = cycle;
      queue_message(sender, ProducerSeq, socket_mask_t'(1 << receiver));

      // First replay one limit after the message left
      waited = 0;
      while (replay_events[sender][receiver] == replays) begin
        cycles(1);
        if (++waited > 2 * limit + 100) begin
          fail($sformatf("no replay within twice the link limit %0d", limit));
          break;
        end
      end
      if (last_replay_gap[sender][receiver] > limit + 3)
        fail($sformatf(
             "replay %0d cycles after the message left, link limit %0d",
             last_replay_gap[sender][receiver],
             limit
             ));

      // Link down after the programmed replays at the same pace
      downs_at_cut = downs_seen[sender][receiver];
      waited = 0;
      while (ls_link_up[sender][receiver]) begin
        cycles(1);
        if (++waited > (timers.link_down_replays + 2) * (limit + 16)) begin
          fail("link never reported down at the link limit");
          break;
        end
      end
      check_down_pulse(sender, receiver, downs_at_cut);
      if (cycle - start > (timers.link_down_replays + 1) * (limit + 8) + 64)
        fail($sformatf("link down %0d cycles after the cut, link limit %0d", cycle - start, limit));
      if (replay_events[sender][receiver] - replays != int'(timers.link_down_replays))
        fail($sformatf(
             "link down after %0d replays, programmed %0d",
             replay_events[sender][receiver] - replays,
             timers.link_down_replays
             ));
      for (int p = 0; p < int'(NumProducers); p++)
      foreach (expect_q[sender][receiver][p][i]) expect_q[sender][receiver][p][i].may_lose = 1'b1;
      init_expected[sender][receiver] = 1'b1;
      init_deadline[sender][receiver] = 0;

      @(negedge clk);
      cut[sender][receiver] = 1'b0;
      stop_limit[sender] = '0;
      check_link_up = 1'b1;
      check_restarted_link(sender, receiver);
    end
  endtask

  // Reset a copy and wait until its Init is on the port of every peer
  task automatic restart_until_init(int child, int peers[$], int unsigned length, string what,
                                    output longint unsigned released);
    int unsigned waited;
    bit pending;
    rst_n[child] = 1'b0;
    cycles(length);
    rst_n[child] = 1'b1;
    released = cycle + 1;
    waited = 0;
    do begin
      cycles(1);
      pending = 1'b0;
      foreach (peers[i]) if (init_tx_cycle[child][peers[i]] < released) pending = 1'b1;
      if (++waited > 64) fail($sformatf("socket %0d sent no Init after %s", child, what));
    end while (pending);
  endtask

  // A child copy is reset, and reset again so that the Init of its second
  // copy is on every port in the cycle in which the InitAck messages to the
  // first copy's Init arrive. Both Init messages are numbered 0, so those
  // answers count for the second copy. Its links must come up and carry
  // messages in order both ways.
  task automatic scenario_double_restart();
    localparam int unsigned Latency = 8;
    localparam int unsigned SecondReset = 2;
    int child;
    int peers[$];
    int unsigned waited;
    bit pending;
    seq_t first_seq[NumSockets];
    longint unsigned released;
    longint unsigned first_init;
    longint unsigned lead;  // reset release to Init on the port
    longint unsigned arrival;
    longint unsigned second_start;
    wait_idle();
    child = pick_child();
    for (int b = 0; b < int'(NumSockets); b++) begin
      if (!linked[child][b]) continue;
      latency[child][b] = Latency;
      latency[b][child] = Latency;
      peers.push_back(b);
    end
    wait_idle();

    // First copy
    @(negedge clk);
    restart_until_init(child, peers, 3, "its reset", released);
    first_init = 0;
    foreach (peers[i]) begin
      first_seq[peers[i]] = init_tx_seq[child][peers[i]];
      if (init_tx_cycle[child][peers[i]] > first_init) first_init = init_tx_cycle[child][peers[i]];
    end
    lead = first_init - released;

    // Arrival of the answers, from the wire
    arrival = 0;
    waited = 0;
    do begin
      cycles(1);
      pending = 1'b0;
      foreach (peers[i]) begin
        longint unsigned due;
        due = 0;
        foreach (wire_q[peers[i]][child][k])
        if (wire_q[peers[i]][child][k].flit.msg_valid &&
            wire_q[peers[i]][child][k].flit.msg.mtype == MsgInitAck &&
            !wire_q[peers[i]][child][k].flit.replayed)
          due = wire_q[peers[i]][child][k].due;
        if (due == 0) pending = 1'b1;
        else if (arrival != 0 && due != arrival)
          fail($sformatf(
               "the answers to socket %0d arrive in cycles %0d and %0d", child, arrival, due));
        else arrival = due;
      end
      if (pending) arrival = 0;
      if (++waited > 4 * Latency + 64) fail($sformatf("no peer answered the Init of %0d", child));
    end while (pending);

    // Second copy, its Init on the ports as the answers arrive
    second_start = arrival - lead - SecondReset;
    if (second_start <= first_init || cycle + 1 >= second_start)
      fail($sformatf(
           "a reset from cycle %0d cannot follow the Init of cycle %0d and meet the answers in cycle %0d",
           second_start,
           first_init,
           arrival
           ));
    while (cycle + 1 < second_start) cycles(1);
    restart_until_init(child, peers, SecondReset, "its second reset", released);
    foreach (peers[i]) begin
      int b;
      b = peers[i];
      if (trace_on)
        $display(
            "cycle %0d socket %0d Init to %0d in cycles %0d and %0d, answer in cycle %0d",
            cycle,
            child,
            b,
            first_init,
            init_tx_cycle[child][b],
            answer_arrival[b][child]
        );
      if (init_tx_seq[child][b] != first_seq[b])
        fail($sformatf(
             "the two copies of %0d numbered their Init to %0d %0d and %0d",
             child,
             b,
             first_seq[b],
             init_tx_seq[child][b]
             ));
      if (answer_arrival[b][child] != init_tx_cycle[child][b] ||
          answer_ack[b][child] != first_seq[b] + 1'b1)
        fail($sformatf(
             "the answer of %0d to the first Init of %0d arrived in cycle %0d, not with the second Init in cycle %0d",
             b,
             child,
             answer_arrival[b][child],
             init_tx_cycle[child][b]
             ));
    end
    foreach (peers[i]) check_restarted_link(child, peers[i]);
  endtask

  // MAIN
  initial begin
    int victim;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));

    timers = TimerCfgDefault;
    master_socket = socket_t'($urandom % NumSockets);
    if (Strapped) begin
      build_topology();
    end else begin
      for (int a = 0; a < int'(NumSockets); a++) begin
        master_of[a] = master_socket;
        for (int b = 0; b < int'(NumSockets); b++) linked[a][b] = a != b;
        for (int l = 0; l < int'(NumLinks); l++) straps[a][l] = socket_t'(l);
      end
    end
    set_ports();
    for (int a = 0; a < int'(NumSockets); a++) begin
      hold_init_ack[a] = 1'b0;
      restart_links[a] = '0;
      stop_limit[a] = '0;
      init_committed[a] = 1'b0;
      init_debt[a] = 1'b0;
      fence_on[a] = 1'b0;
      answer_due[a] = 1'b0;
      junk_valid[a] = '0;
      junk_flit[a] = '0;
    end
    if (trace_on)
      for (int a = 0; a < int'(NumSockets); a++)
      $display("socket %0d straps %p master %0d", a, straps[a], master_of[a]);
    timers.ack_interval = 20'd12;
    timers.link_timeout = 20'd96;
    timers.link_down_replays = 4'd3;
    for (int a = 0; a < int'(NumSockets); a++) begin
      rst_n[a] = 1'b0;
      exec_idle[a] = 1'b1;
      reset_cycle[a] = 0;
      reset_prev[a] = 1'b0;
      for (int b = 0; b < int'(NumSockets); b++) begin
        latency[a][b] = urange(2, 12);
        cut[a][b] = 1'b0;
        wire_last_due[a][b] = 0;
        mon_lenient_until[a][b] = 0;
        init_expected[a][b] = 1'b0;
        init_deadline[a][b] = 0;
        resync_wait[a][b] = 1'b0;
        init_seen[a][b] = 0;
        init_arrived[a][b] = 0;
        init_delivered[a][b] = 0;
        lose_until[a][b] = 0;
        init_ack_cycle[a][b] = 0;
        init_tx_seq[a][b] = '0;
        init_tx_cycle[a][b] = 0;
        answer_arrival[a][b] = 0;
        answer_ack[a][b] = '0;
        init_named_cycle[a][b] = 0;
        init_ack_rx_cycle[a][b] = 0;
        last_replay_gap[a][b] = 0;
        ack_owed[a][b] = 1'b0;
        ack_last_known[a][b] = 1'b0;
        mon_known[a][b] = 1'b0;
        mon_ack_known[a][b] = 1'b0;
        replay_events[a][b] = 0;
        for (int s = 0; s < 256; s++) mon_id[a][b][s] = -1;
        down_rounds[a][b] = 0;
        down_due[a][b] = 0;
        down_grace[a][b] = 0;
        down_replay_known[a][b] = 1'b0;
        down_ack_known[a][b] = 1'b0;
        down_prev[a][b] = 1'b0;
        downs_seen[a][b] = 0;
        down_cycle[a][b] = 0;
        credit_known[a][b] = 1'b0;
        credit_wait[a][b] = 1'b0;
        credit_quiet[a][b] = 0;
      end
      for (int p = 0; p < int'(NumProducers); p++) tx_valid[a][p] = 1'b0;
    end
    for (int a = 0; a < int'(NumSockets); a++)
    for (int b = 0; b < int'(NumSockets); b++) begin
      lrx_valid[a][b] = 1'b0;
      lrx_flit[a][b]  = '0;
    end

    case (test_name)
      "loss": begin
        drop_permille = 30;
        ack_drop_permille = 30;
        allow_replay = 1'b1;
      end
      "dup": begin
        dup_permille = 50;
      end
      "replay": begin
        drop_permille = 10;
        allow_replay = 1'b1;
        msg_pct = 3;
      end
      "credits", "link_down": msg_pct = 4;
      "unused_port": begin
        junk_on = 1'b1;
        drop_permille = 10;
        allow_replay = 1'b1;
      end
      "init_wait", "hold_init_ack", "init_fence", "init_ack_fields": timers.link_timeout = 20'd400;
      "link_limit": timers.link_timeout = 20'd400;
      default: ;
    endcase

    // Power-on reset of every copy with messages waiting
    cycles(4);
    for (int c = 0; c < int'(NumSockets); c++)
    for (int p = 0; p < int'(NumProducers); p++) queue_message(c, p, random_dst(c));
    cycles(1);
    for (int c = 0; c < int'(NumSockets); c++) rst_n[c] = 1'b1;

    // Traffic, and one copy reset in its middle
    traffic_on = 1'b1;
    cycles(urange(600, 1200));
    victim = $urandom % NumSockets;
    force_init_dup = test_name == "dup";
    force_init_ack_drop = test_name == "loss";
    reset_copy(victim, urange(2, 5));
    cycles(urange(1500, 2500));

    case (test_name)
      "deliver", "loss", "dup", "replay", "unused_port": begin
        cycles(6000);
        if (test_name == "unused_port" && junk_flits == 0) fail("no flit reached an unused port");
        if (test_name == "replay" && replays_seen == 0) fail("no replay happened");
        if (test_name == "replay" && replayed_deliveries == 0)
          fail("no delivery was flagged as replayed");
        if ((test_name == "dup" || test_name == "loss") && resyncs == 0)
          fail("no repeated Init reached a running peer");
      end
      "broadcast": begin
        traffic_on = 1'b0;
        scenario_broadcast();
      end
      "credits": begin
        traffic_on = 1'b0;
        scenario_credits();
      end
      "idle_ack": begin
        traffic_on = 1'b0;
        scenario_idle_ack();
      end
      "link_down": begin
        traffic_on = 1'b0;
        scenario_link_down();
      end
      "per_source": begin
        traffic_on = 1'b0;
        scenario_per_source();
      end
      "init_wait": begin
        traffic_on = 1'b0;
        scenario_init_wait();
      end
      "both_restart": scenario_both_restart();
      "restart_links": scenario_restart_links();
      "restart_answer": begin
        traffic_on = 1'b0;
        scenario_restart_answer();
      end
      "hold_init_ack": begin
        traffic_on = 1'b0;
        scenario_hold_init_ack();
      end
      "wrap_restart": begin
        traffic_on = 1'b0;
        scenario_wrap_restart();
      end
      "init_fence": begin
        traffic_on = 1'b0;
        scenario_init_fence();
      end
      "init_ack_fields": begin
        traffic_on = 1'b0;
        scenario_init_ack_fields();
      end
      "link_limit": begin
        traffic_on = 1'b0;
        scenario_link_limit();
      end
      "double_restart": begin
        traffic_on = 1'b0;
        scenario_double_restart();
      end
      default: fail({"unknown test ", test_name});
    endcase

    drain();
    if (credit_checks == 0) fail("the credits were never compared with the model");
    if (init_flag_errors != 0)
      fail($sformatf(
           "%0d deliveries of Init or InitAck with a wrong replayed flag, the first at %s",
           init_flag_errors,
           init_flag_first
           ));
    if (!failed)
      $display(
          "RESULT PASS: %0d cycles, %0d messages, %0d deliveries, %0d replays, %0d reports, %0d InitAck, %0d repeated Init, %0d fenced, %0d replayed deliveries, %0d links down, %0d credit checks",
          cycle,
          next_id,
          deliveries,
          replays_seen,
          reports_seen,
          init_acks_seen,
          resyncs,
          fence_drops,
          replayed_deliveries,
          link_downs,
          credit_checks
      );
    $finish;
  end

endmodule

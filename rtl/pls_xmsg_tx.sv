// Transmit half of one messenger link with its queue, replay buffer and acknowledgements.
module pls_xmsg_tx
  import pls_pkg::*;
#(
    parameter int unsigned QUEUE_DEPTH = 4,
    localparam int unsigned QueueCountW = $clog2(QUEUE_DEPTH + 1),
    localparam int unsigned BufferCountW = $clog2(ReplayDepth + 1),
    localparam int unsigned RoundW = $bits(TimerCfgDefault.link_down_replays),
    localparam type round_t = logic [RoundW-1:0]
) (
    input logic    clk,
    input logic    rst_n,
    input socket_t socket_id,
    input timer_t  link_timeout,
    input timer_t  ack_interval,
    input round_t  link_down_replays,
    input timer_t  now,

    // PRODUCER SIDE
    input  logic      push_valid,
    input  lock_msg_t push_msg,
    output logic      push_room,

    // RECEIVE HALF OF THE SAME LINK
    input logic rx_up,
    input seq_t rx_expect,
    input logic ack_now,
    input logic ack_in_valid,
    input seq_t ack_in,
    input logic peer_init,
    input seq_t peer_init_seq,
    input logic peer_answered,
    input logic rx_delivering,
    input logic answer_hold,    // the answer to the master's Init waits for an idle executor
    input logic restart_link,   // start over as after link down, without reporting it

    // LINK TO THIS COPY'S MASTER
    input logic master_link,
    input logic init_committed,
    input logic init_debt,
    output logic fence,  // lock messages toward the master are held or dropped
    output logic fence_held,
    output logic answer_build,

    // OWN INIT, FOR THE RECEIVE HALF
    output logic init_wait,
    output logic init_sent,
    output seq_t init_answer,
    output logic restart,
    output logic start_over,

    // LINK
    output logic       link_valid,
    output link_flit_t link_flit,
    output logic       link_up,

    // REPLAY REPORT
    output logic      report_valid,
    output msg_type_e report_type,
    output epoch_t    report_epoch,

    // STATE FOR THE CHECKER
    output logic   [ QueueCountW-1:0] queue_count,
    output logic   [BufferCountW-1:0] buffer_count,
    output logic   [BufferCountW-1:0] sent_count,
    output logic                      round_start,
    output timer_t                    round_age
);

  localparam int unsigned IndexW = $clog2(ReplayDepth);
  localparam int unsigned QueuePtrW = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  typedef enum logic {
    ModeInit = 1'b0,  // waiting for the peer to answer our Init
    ModeUp   = 1'b1
  } tx_mode_e;

  typedef logic [QueuePtrW-1:0] queue_ptr_t;
  typedef logic [BufferCountW-1:0] buffer_count_t;

  // STATE
  tx_mode_e mode_q;
  logic init_owed_q;
  logic answer_owed_q;
  seq_t answer_of_q;  // sequence number after the Init being answered
  logic answer_open_q;  // an InitAck of ours is not yet acknowledged
  logic fence_q;  // the master's Init or a drop of its link, until our InitAck has left

  lock_msg_t entry_q[ReplayDepth];
  seq_t base_q;  // oldest unacknowledged message
  seq_t next_q;  // next message to send for the first time
  buffer_count_t count_q;

  lock_msg_t queue_q[QUEUE_DEPTH];
  queue_ptr_t queue_head_q;
  logic [QueueCountW-1:0] queue_count_q;

  timer_t stamp_q[ReplayDepth];  // last transmission
  logic replay_active_q;
  seq_t replay_ptr_q;
  logic [RoundW-1:0] rounds_q;

  timer_t quiet_q;
  logic ack_sent_known_q;
  seq_t ack_sent_q;
  logic ack_now_q;

  logic link_valid_q;
  link_flit_t link_flit_q;
  logic report_valid_q;
  msg_type_e report_type_q;
  epoch_t report_epoch_q;

  // NEXT STATE
  tx_mode_e mode_d;
  logic init_owed_d;
  logic answer_owed_d;
  seq_t answer_of_d;
  logic answer_open_d;
  logic fence_d;
  seq_t base_d;
  seq_t next_d;
  buffer_count_t count_d;
  queue_ptr_t queue_head_d;
  logic [QueueCountW-1:0] queue_count_d;
  logic replay_active_d;
  seq_t replay_ptr_d;
  logic [RoundW-1:0] rounds_d;
  timer_t quiet_d;
  logic ack_sent_known_d;
  seq_t ack_sent_d;
  logic ack_now_d;
  logic link_valid_d;
  link_flit_t link_flit_d;
  logic report_valid_d;
  msg_type_e report_type_d;
  epoch_t report_epoch_d;

  logic entry_write;
  logic [IndexW-1:0] entry_index;
  lock_msg_t entry_data;
  logic queue_write;
  queue_ptr_t queue_index;
  queue_ptr_t queue_tail;
  logic stamp_write;
  logic [IndexW-1:0] stamp_index;

  // SEND CHOICE
  seq_t sent;
  seq_t acked;
  logic ack_progress;
  timer_t oldest_age;
  logic timer_fire;
  logic link_lost;
  logic go_down;
  logic start_round;
  logic data_open;
  logic send_replay;
  logic send_pending;
  logic send_data;
  logic send_ack;
  logic bypass;
  lock_msg_t data_msg;
  logic ack_pending;
  logic fence_start;
  logic link_back;
  logic answer_leaves;
  logic push_take;
  logic replay_held;
  logic pending_held;
  lock_msg_t answer_msg;

  // The low bits of a sequence number select its buffer slot
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [IndexW-1:0] slot(seq_t seq);
    return seq[IndexW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic from_messenger(msg_type_e mtype);
    return mtype == MsgInit || mtype == MsgInitAck;
  endfunction

  // An InitAck entry keeps the number after the Init it answers in its unused
  // epoch field. The number leaves in the acknowledgement field of the first
  // transmission, and the epoch goes out as 0.
  function automatic lock_msg_t messenger_msg(msg_type_e mtype, socket_t src, seq_t answers,
                                              logic committed, logic debt);
    lock_msg_t msg;
    msg           = '0;
    msg.mtype     = mtype;
    msg.src       = src;
    msg.epoch     = epoch_t'(answers);
    msg.committed = committed;
    msg.debt      = debt;
    return msg;
  endfunction

  function automatic lock_msg_t on_link(lock_msg_t msg);
    lock_msg_t flit_msg;
    flit_msg = msg;
    if (msg.mtype == MsgInitAck) flit_msg.epoch = '0;
    return flit_msg;
  endfunction

  assign sent = next_q - base_q;
  assign acked = ack_in - base_q;
  assign ack_progress = ack_in_valid && acked != '0 && acked <= sent;

  // The oldest entry's age is taken from its last transmission, so a replay
  // round restarts it. Events that move the base this cycle hold the timer
  // off, and so does a delivery, because going down reports the peer as
  // restarted in the same delivery slot.
  assign oldest_age = now - stamp_q[slot(base_q)];
  assign timer_fire = !replay_active_q && sent != '0 && !ack_progress && !peer_init &&
      !peer_answered && !rx_delivering && oldest_age > link_timeout;
  assign link_lost = timer_fire && rounds_q >= link_down_replays;
  assign go_down = link_lost || restart_link;
  assign start_round = timer_fire && !go_down;

  // No data leaves while an InitAck of ours is unacknowledged. The peer's
  // acknowledgement shows that the copy which took the InitAck is the one whose
  // Init it answered, so nothing meant for an earlier copy of a peer that
  // restarted twice can reach a later one. Data and messenger messages
  // therefore never share the replay buffer, and the data window stays 8.
  assign data_open = mode_q == ModeUp && !init_owed_q && !answer_owed_q && !answer_open_q &&
      count_q < buffer_count_t'(ReplayDepth);
  assign ack_pending = !ack_sent_known_q || ack_sent_q != rx_expect;

  // MASTER FENCE
  // Lock messages produced toward the master between its Init (or the drop of
  // its link) and our InitAck belong to the master's old incarnation. They are
  // taken and dropped, except LockReq, which waits in the queue. In the cycle
  // of the Init the fence also holds back a message already leaving, because
  // a master whose receiver is still up would take it. A drop owes no
  // InitAck, so that fence ends once the link is up again. A restart by the
  // relay is no drop and raises no fence.
  assign fence_start = master_link && (peer_init || link_lost);
  assign link_back = mode_q == ModeUp && !answer_owed_q && !answer_open_q;
  assign fence = fence_start || fence_q;
  assign push_take = push_valid && !(fence && push_msg.mtype != MsgLockReq);
  assign replay_held = fence && !from_messenger(entry_q[slot(replay_ptr_q)].mtype);
  assign pending_held = fence && !from_messenger(entry_q[slot(next_q)].mtype);
  // Only the answer to the master reports the executor's commit and debt
  assign answer_msg = messenger_msg(
      MsgInitAck, socket_id, answer_of_q, master_link && init_committed, master_link && init_debt
  );

  // Priority: replay round, buffered message, new message, acknowledgement
  always_comb begin
    send_replay  = 1'b0;
    send_pending = 1'b0;
    send_data    = 1'b0;
    send_ack     = 1'b0;
    if (replay_active_q && !replay_held) begin
      send_replay = 1'b1;
    end else if (next_q != seq_t'(base_q + seq_t'(count_q)) && !pending_held) begin
      send_pending = 1'b1;
    end else if (data_open && !fence && (queue_count_q != '0 || push_valid)) begin
      send_data = 1'b1;
    end else if (rx_up && (ack_now_q || (ack_pending && quiet_q >= ack_interval))) begin
      send_ack = 1'b1;
    end
  end

  assign answer_leaves = send_pending && entry_q[slot(next_q)].mtype == MsgInitAck;

  assign bypass = send_data && queue_count_q == '0;
  assign data_msg = bypass ? push_msg : queue_q[queue_head_q];
  assign queue_tail = queue_ptr_t'(queue_head_q + queue_ptr_t'(queue_count_q));
  assign push_room = rst_n && queue_count_q < QueueCountW'(QUEUE_DEPTH);

  always_comb begin
    mode_d           = mode_q;
    init_owed_d      = init_owed_q;
    answer_owed_d    = answer_owed_q;
    answer_of_d      = answer_of_q;
    answer_open_d    = answer_open_q;
    fence_d          = fence_q && !answer_leaves && !link_back;
    base_d           = base_q;
    next_d           = next_q;
    count_d          = count_q;
    queue_head_d     = queue_head_q;
    queue_count_d    = queue_count_q;
    replay_active_d  = replay_active_q;
    replay_ptr_d     = replay_ptr_q;
    rounds_d         = rounds_q;
    quiet_d          = (quiet_q == '1) ? quiet_q : quiet_q + 1'b1;
    ack_sent_known_d = ack_sent_known_q;
    ack_sent_d       = ack_sent_q;
    ack_now_d        = ack_now_q;
    link_valid_d     = 1'b0;
    link_flit_d      = link_flit_q;
    report_valid_d   = 1'b0;
    report_type_d    = report_type_q;
    report_epoch_d   = report_epoch_q;
    entry_write      = 1'b0;
    entry_index      = slot(next_q);
    entry_data       = data_msg;
    queue_write      = 1'b0;
    queue_index      = queue_tail;
    stamp_write      = 1'b0;
    stamp_index      = slot(next_q);

    // Outgoing flit
    if (send_replay || send_pending || send_data || send_ack) begin
      link_valid_d          = 1'b1;
      link_flit_d           = '0;
      link_flit_d.ack_valid = rx_up;
      link_flit_d.ack       = rx_expect;
      quiet_d               = '0;
      stamp_write           = !send_ack;
      if (rx_up) begin
        ack_sent_known_d = 1'b1;
        ack_sent_d       = rx_expect;
        ack_now_d        = 1'b0;
      end
    end

    if (send_replay) begin
      link_flit_d.msg_valid = 1'b1;
      link_flit_d.replayed  = 1'b1;
      link_flit_d.seq       = replay_ptr_q;
      link_flit_d.msg       = on_link(entry_q[slot(replay_ptr_q)]);
      replay_ptr_d          = replay_ptr_q + 1'b1;
      stamp_index           = slot(replay_ptr_q);
      if (replay_ptr_d == next_q) replay_active_d = 1'b0;
    end

    if (send_pending) begin
      link_flit_d.msg_valid = 1'b1;
      link_flit_d.seq       = next_q;
      link_flit_d.msg       = on_link(entry_q[slot(next_q)]);
      next_d                = next_q + 1'b1;
      // The first InitAck names its Init in the acknowledgement field, which
      // is marked valid even while our receiver is still down
      if (entry_q[slot(next_q)].mtype == MsgInitAck) begin
        link_flit_d.ack_valid = 1'b1;
        link_flit_d.ack       = seq_t'(entry_q[slot(next_q)].epoch);
        ack_sent_d            = link_flit_d.ack;
      end
    end

    if (send_data) begin
      link_flit_d.msg_valid = 1'b1;
      link_flit_d.seq       = next_q;
      link_flit_d.msg       = data_msg;
      entry_write           = 1'b1;
      next_d                = next_q + 1'b1;
      count_d               = count_q + 1'b1;
      if (!bypass) begin
        queue_head_d  = queue_head_q + 1'b1;
        queue_count_d = queue_count_q - 1'b1;
      end
    end

    // Acknowledgement from the peer
    if (ack_progress) begin
      base_d   = ack_in;
      count_d  = count_d - buffer_count_t'(acked);
      rounds_d = '0;
      if (replay_active_d && seq_t'(replay_ptr_d - base_q) < acked) begin
        replay_ptr_d = ack_in;
      end
      if (replay_ptr_d == next_d) replay_active_d = 1'b0;
    end

    // Replay timer
    if (start_round) begin
      replay_active_d = 1'b1;
      replay_ptr_d    = base_q;
      rounds_d        = rounds_q + 1'b1;
      if (!from_messenger(entry_q[slot(base_q)].mtype)) begin
        report_valid_d = 1'b1;
        report_type_d  = entry_q[slot(base_q)].mtype;
        report_epoch_d = entry_q[slot(base_q)].epoch;
      end
    end

    // Queued messages
    if (push_take && !bypass) begin
      queue_write   = 1'b1;
      queue_count_d = queue_count_d + 1'b1;
    end

    if (ack_now) ack_now_d = 1'b1;

    // Peer answered our Init, which is always the oldest entry
    if (peer_answered) begin
      base_d   = base_q + 1'b1;
      count_d  = count_d - 1'b1;
      mode_d   = ModeUp;
      rounds_d = '0;
      if (replay_active_d && replay_ptr_d == base_q) replay_ptr_d = base_d;
      if (replay_ptr_d == next_d) replay_active_d = 1'b0;
    end

    // A new Init means the peer restarted or lost the link, and whatever we
    // still hold was meant for its old state. Numbering goes on. While our own
    // Init is unanswered only that Init and what was already sent are kept.
    if (peer_init) begin
      queue_count_d = '0;
      queue_write   = 1'b0;
      answer_owed_d = 1'b1;
      answer_of_d   = peer_init_seq + 1'b1;
      rounds_d      = '0;
      if (mode_q == ModeInit) begin
        count_d = (next_d == base_d && count_d != '0) ? buffer_count_t'(1) :
            buffer_count_t'(seq_t'(next_d - base_d));
      end else begin
        base_d          = next_d;
        count_d         = '0;
        replay_active_d = 1'b0;
      end
    end

    // A link without progress after its replays, or one the relay restarts,
    // starts over as after a reset. It numbers on from the messages it drops
    // but never uses 0, so its Init cannot be taken for that of a copy leaving
    // reset. A restart by the relay still answers the Init that the peer sent
    // before it, because the peer does not send that Init again until its
    // replay timer fires.
    if (go_down) begin
      mode_d          = ModeInit;
      init_owed_d     = 1'b1;
      answer_owed_d   = !link_lost && (answer_owed_d || answer_open_q);
      base_d          = (next_d == '0) ? seq_t'(1) : next_d;
      next_d          = base_d;
      count_d         = '0;
      queue_count_d   = '0;
      queue_write     = 1'b0;
      replay_active_d = 1'b0;
      rounds_d        = '0;
    end

    // A LockReq taken in the cycle of the master's Init or of the drop waits
    // behind the InitAck like any later one
    if (fence_start) begin
      fence_d = 1'b1;
      if (push_take) begin
        queue_write   = 1'b1;
        queue_index   = queue_head_q;
        queue_count_d = QueueCountW'(1);
      end
    end

    // Messenger messages enter the buffer directly, one per cycle
    if (!peer_init && !go_down && count_d < buffer_count_t'(ReplayDepth)) begin
      if (init_owed_q) begin
        entry_write = 1'b1;
        entry_index = slot(base_d + seq_t'(count_d));
        entry_data  = messenger_msg(MsgInit, socket_id, '0, 1'b0, 1'b0);
        count_d     = count_d + 1'b1;
        init_owed_d = 1'b0;
      end else if (answer_owed_q && !answer_hold) begin
        entry_write   = 1'b1;
        entry_index   = slot(base_d + seq_t'(count_d));
        entry_data    = answer_msg;
        count_d       = count_d + 1'b1;
        answer_owed_d = 1'b0;
        answer_open_d = 1'b1;
      end
    end

    // The buffer holds no data while an InitAck is in it, so it is acknowledged
    // once the buffer is empty.
    if (count_d == '0) answer_open_d = 1'b0;
  end

  // REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q           <= ModeInit;
      init_owed_q      <= 1'b1;
      answer_owed_q    <= 1'b0;
      answer_of_q      <= '0;
      answer_open_q    <= 1'b0;
      fence_q          <= 1'b0;
      base_q           <= '0;
      next_q           <= '0;
      count_q          <= '0;
      queue_head_q     <= '0;
      queue_count_q    <= '0;
      replay_active_q  <= 1'b0;
      replay_ptr_q     <= '0;
      rounds_q         <= '0;
      quiet_q          <= '0;
      ack_sent_known_q <= 1'b0;
      ack_sent_q       <= '0;
      ack_now_q        <= 1'b0;
      link_valid_q     <= 1'b0;
      report_valid_q   <= 1'b0;
    end else begin
      mode_q           <= mode_d;
      init_owed_q      <= init_owed_d;
      answer_owed_q    <= answer_owed_d;
      answer_of_q      <= answer_of_d;
      answer_open_q    <= answer_open_d;
      fence_q          <= fence_d;
      base_q           <= base_d;
      next_q           <= next_d;
      count_q          <= count_d;
      queue_head_q     <= queue_head_d;
      queue_count_q    <= queue_count_d;
      replay_active_q  <= replay_active_d;
      replay_ptr_q     <= replay_ptr_d;
      rounds_q         <= rounds_d;
      quiet_q          <= quiet_d;
      ack_sent_known_q <= ack_sent_known_d;
      ack_sent_q       <= ack_sent_d;
      ack_now_q        <= ack_now_d;
      link_valid_q     <= link_valid_d;
      report_valid_q   <= report_valid_d;
    end
  end

  // Payload registers carry no reset, valid bits qualify them
  always_ff @(posedge clk) begin
    link_flit_q    <= link_flit_d;
    report_type_q  <= report_type_d;
    report_epoch_q <= report_epoch_d;
    if (entry_write) entry_q[entry_index] <= entry_data;
    if (stamp_write) stamp_q[stamp_index] <= now;
    if (queue_write) queue_q[queue_index] <= push_msg;
  end

  // OUTPUTS
  assign link_valid   = link_valid_q;
  assign link_flit    = link_flit_q;
  assign link_up      = rx_up && mode_q == ModeUp;
  assign init_wait    = mode_q == ModeInit;
  assign init_sent    = sent != '0;
  assign init_answer  = base_q + 1'b1;
  assign restart      = link_lost;
  assign start_over   = go_down;
  assign report_valid = report_valid_q;
  assign report_type  = report_type_q;
  assign report_epoch = report_epoch_q;
  assign queue_count  = queue_count_q;
  assign buffer_count = count_q;
  assign sent_count   = BufferCountW'(sent);
  assign round_start  = start_round;
  assign round_age    = oldest_age;
  assign fence_held   = fence_q;
  assign answer_build = entry_write && entry_data.mtype == MsgInitAck;

endmodule

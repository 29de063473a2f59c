// Bound assertions of the relay.
module pls_group_chk
  import pls_pkg::*;
#(
    parameter int unsigned SLOTS = MaxGroupSockets,
    parameter int unsigned LOCKREQ_ROOM = 3,
    parameter int unsigned LOCKREQ_CREDITS = 3,
    parameter int unsigned ACK_DEPTH = 16,
    parameter int unsigned FAULT_LIMIT = 8
) (
    input logic    clk,
    input logic    rst_n,
    input logic    active,
    input socket_t system_master,

    input logic      [MaxSockets-1:0] rx_valid,
    input lock_msg_t [MaxSockets-1:0] rx_msg,
    input logic      [MaxSockets-1:0] rx_replayed,

    input socket_mask_t                  round_valid,
    input msg_type_e    [MaxSockets-1:0] round_type,

    input socket_t [SLOTS-1:0] slot_socket,
    input logic    [SLOTS-1:0] slot_used,
    input logic    [SLOTS-1:0] slot_own,
    input logic    [SLOTS-1:0] member_wait,

    input logic                                    tx_valid,
    input logic                                    tx_ready,
    input msg_tx_t                                 tx_flit,
    input logic    [MaxSockets-1:0][SendRoomW-1:0] send_room,
    input logic    [MaxSockets-1:0][  CreditW-1:0] send_credits,

    input logic [              SLOTS-1:0] down_overflow,
    input logic                           lockreq_overflow,
    input logic                           ack_overflow,
    input logic [$clog2(ACK_DEPTH+1)-1:0] ack_count,

    input logic         hold_init_ack,
    input socket_mask_t restart_links
);

  localparam int unsigned CountW = 16;
  localparam int unsigned SnapDepth = 4;

  typedef logic [CountW-1:0] count_t;

  logic      live;
  logic      sent;
  logic      sent_up;
  lock_msg_t sent_msg;
  logic      master_valid;
  lock_msg_t master_msg;
  logic      master_init;

  assign live         = rst_n && active;
  assign sent         = live && tx_valid && tx_ready;
  assign sent_msg     = tx_flit.msg;
  assign sent_up      = sent && tx_flit.dst[system_master];
  assign master_valid = live && rx_valid[system_master];
  assign master_msg   = rx_msg[system_master];
  assign master_init  = master_valid && master_msg.mtype == MsgInit;

  function automatic logic is_answer(msg_type_e mtype);
    return mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck};
  endfunction

  function automatic int unsigned answer_index(msg_type_e mtype);
    return (mtype == MsgStopAck) ? 0 : (mtype == MsgFlushAck) ? 1 : 2;
  endfunction

  function automatic logic has_epoch(msg_type_e mtype);
    return !(mtype inside {MsgLockReq, MsgDeny, MsgInit, MsgInitAck, MsgFault});
  endfunction

  // HANDSHAKE AND ACTIVITY
  // An offer is withdrawn only in the cycle of the master's Init
  assert property (@(posedge clk) disable iff (!rst_n) tx_valid && !tx_ready |=> master_init ||
      (tx_valid && $stable(
      tx_flit
  )))
  else $error("relay dropped or changed its message before the messenger took it");

  assert property (@(posedge clk) disable iff (!rst_n) master_init |-> !tx_valid)
  else $error("relay offered a message in the cycle of the master's Init");

  assert property (@(posedge clk) disable iff (!rst_n)
      !active |-> !tx_valid && restart_links == '0 && !hold_init_ack)
  else $error("relay acted while not active");

  // Only a broadcast goes to several members at once, never upward
  assert property (@(posedge clk) disable iff (!live) tx_valid |-> $onehot(
      tx_flit.dst
  ) || (tx_flit.dst != '0 && !tx_flit.dst[system_master] &&
        tx_flit.msg.mtype inside {MsgStopReq, MsgFlush, MsgAbort, MsgResume}))
  else
    $error("relay message without a destination, or a message other than a broadcast to several");

  // QUEUES
  for (genvar k = 0; k < SLOTS; k++) begin : g_down
    assert property (@(posedge clk) disable iff (!live) !down_overflow[k])
    else $error("downward queue of member slot %0d overflowed", k);
  end

  assert property (@(posedge clk) disable iff (!live) !lockreq_overflow)
  else $error("upward LockReq queue overflowed");

  assert property (@(posedge clk) disable iff (!live) !ack_overflow)
  else $error("upward acknowledgement queue overflowed");

  // UPWARD CREDITS
  // The messenger counts everything handed over before this cycle, so a
  // LockReq taken with three credits leaves two free at the link as well.
  assert property (@(posedge clk) disable iff (!live)
      sent && sent_msg.mtype == MsgLockReq |->
      tx_flit.dst[system_master] && send_credits[system_master] >= CreditW'(LOCKREQ_CREDITS))
  else $error("LockReq handed over with fewer than two credits left free toward the master");

  assert property (@(posedge clk) disable iff (!live)
      sent && sent_msg.mtype == MsgLockReq |->
      send_room[system_master] >= SendRoomW'(LOCKREQ_ROOM))
  else $error("LockReq handed over with fewer than two entries left free toward the master");

  cover property (@(posedge clk) disable iff (!live)
      sent && sent_msg.mtype == MsgLockReq &&
      send_credits[system_master] == CreditW'(LOCKREQ_CREDITS));

  assert property (@(posedge clk) disable iff (!live)
      sent_up && sent_msg.mtype == MsgFault |-> !hold_init_ack)
  else $error("Fault handed over while InitAck is owed to the master");

  // COLLECTION MODEL
  // An independent count of what each member has answered since the master
  // opened a collection. The relay may send answer T only as often as this
  // model has seen a collection of T complete.
  logic      [SLOTS-1:0] member_valid;
  lock_msg_t [SLOTS-1:0] member_msg;
  logic      [SLOTS-1:0] member_take;
  logic      [SLOTS-1:0] member_init;

  for (genvar k = 0; k < SLOTS; k++) begin : g_member
    assign member_valid[k] = live && slot_used[k] && rx_valid[slot_socket[k]];
    assign member_msg[k]   = rx_msg[slot_socket[k]];
    assign member_take[k]  = member_valid[k] && !member_wait[k];
    assign member_init[k]  = member_valid[k] && !slot_own[k] && member_msg[k].mtype == MsgInit;
  end

  logic                  open_q;
  msg_type_e             open_type_q;
  epoch_t                open_epoch_q;
  logic      [SLOTS-1:0] got_q;
  logic      [SLOTS-1:0] got_now;
  logic                  complete;
  count_t    [      2:0] completed_q;
  count_t    [      2:0] answered_q;
  epoch_t    [      2:0] last_epoch_q;

  always_comb begin
    got_now = got_q;
    for (int k = 0; k < SLOTS; k++) begin
      if (member_init[k] && open_type_q == MsgAbortAck) got_now[k] = 1'b0;
      if (member_take[k] && open_q && member_msg[k].mtype == open_type_q &&
          member_msg[k].epoch == open_epoch_q) begin
        got_now[k] = 1'b1;
      end
    end
  end

  assign complete = open_q && (got_now & slot_used) == slot_used;

  always_ff @(posedge clk) begin
    if (!live) begin
      open_q       <= 1'b0;
      open_type_q  <= MsgStopAck;
      got_q        <= '0;
      completed_q  <= '0;
      answered_q   <= '0;
      last_epoch_q <= '0;
    end else begin
      got_q <= got_now;
      if (complete) begin
        open_q <= 1'b0;
        completed_q[answer_index(open_type_q)] <= completed_q[answer_index(open_type_q)] + 1'b1;
      end
      if (sent_up && is_answer(sent_msg.mtype)) begin
        answered_q[answer_index(sent_msg.mtype)] <= answered_q[answer_index(sent_msg.mtype)] + 1'b1;
      end
      if (master_valid) begin
        unique case (master_msg.mtype)
          MsgStopReq, MsgFlush, MsgAbort: begin
            got_q <= '0;
            open_q <= 1'b1;
            open_epoch_q <= master_msg.epoch;
            open_type_q  <= (master_msg.mtype == MsgStopReq) ? MsgStopAck :
                (master_msg.mtype == MsgFlush) ? MsgFlushAck : MsgAbortAck;
            last_epoch_q[answer_index(
                (master_msg.mtype == MsgStopReq) ? MsgStopAck :
                (master_msg.mtype == MsgFlush) ? MsgFlushAck : MsgAbortAck
            )] <= master_msg.epoch;
          end
          MsgResume, MsgInit: begin
            got_q  <= '0;
            open_q <= 1'b0;
          end
          default: ;
        endcase
      end
    end
  end

  assert property (@(posedge clk) disable iff (!live) sent_up && is_answer(
      sent_msg.mtype
  ) |-> answered_q[answer_index(
      sent_msg.mtype
  )] < completed_q[answer_index(
      sent_msg.mtype
  )])
  else $error("answer sent before every member answered, or twice for one collection");

  assert property (@(posedge clk) disable iff (!live) sent_up && is_answer(
      sent_msg.mtype
  ) |-> sent_msg.epoch == last_epoch_q[answer_index(
      sent_msg.mtype
  )])
  else $error("answer sent for an epoch the master did not open");

  // UNLOCK BEFORE THE ANSWER THAT FOLLOWS IT
  // Unlocks are numbered as they arrive and as they leave. Each completed
  // collection notes the arrivals so far, and its answer may leave only once
  // every one of them has left. The master's Init drops both queues.
  count_t                       unlock_in_q;
  count_t                       unlock_out_q;
  count_t [      SnapDepth-1:0] snap_q;
  logic   [$clog2(SnapDepth):0] snap_count_q;
  count_t                       unlock_in_now;

  always_comb begin
    unlock_in_now = unlock_in_q;
    for (int k = 0; k < SLOTS; k++) begin
      if (member_take[k] && member_msg[k].mtype == MsgUnlock) unlock_in_now = unlock_in_now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!live || master_init) begin
      unlock_in_q  <= '0;
      unlock_out_q <= '0;
      snap_count_q <= '0;
    end else begin
      logic [$clog2(SnapDepth):0] level;
      level = snap_count_q;
      unlock_in_q <= unlock_in_now;
      if (sent_up && sent_msg.mtype == MsgUnlock) unlock_out_q <= unlock_out_q + 1'b1;
      if (sent_up && is_answer(sent_msg.mtype) && level != '0) begin
        for (int i = 0; i < SnapDepth - 1; i++) snap_q[i] <= snap_q[i+1];
        level = level - 1'b1;
      end
      if (complete && level < ($clog2(SnapDepth) + 1)'(SnapDepth)) begin
        snap_q[level] <= unlock_in_now;
        level = level + 1'b1;
      end
      snap_count_q <= level;
    end
  end

  assert property (@(posedge clk) disable iff (!live || master_init) sent_up && is_answer(
      sent_msg.mtype
  ) && snap_count_q != '0 |-> unlock_out_q >= snap_q[0])
  else $error("answer sent ahead of an Unlock that arrived before it");

  // FAULT AHEAD OF THE ANSWER
  // A member's replayed acknowledgement that completes a collection owes a
  // Fault that leaves before the answer. The Fault may be missing only while
  // InitAck is owed, or when the replays of the cycle can reach the limit.
  // Answers of the same type still queued at the completion leave first, so
  // they are counted off before the answer in question.
  logic      [SLOTS-1:0] replay_in;
  logic      [SLOTS-1:0] round_in;
  logic      [SLOTS-1:0] counted_now;
  logic      [SLOTS-1:0] fault_owed;
  logic                  refusable;
  msg_type_e             sent_lost;
  socket_t               sent_socket;

  assign sent_lost   = msg_lost_type(sent_msg);
  assign sent_socket = msg_fault_socket(sent_msg);

  // Answers that the collection counts in this cycle
  assign counted_now = got_now & ~got_q;

  always_comb begin
    int unsigned replays;
    replays = 0;
    for (int k = 0; k < SLOTS; k++) begin
      replay_in[k] = member_valid[k] && !slot_own[k] && rx_replayed[slot_socket[k]] &&
          has_epoch(member_msg[k].mtype);
      round_in[k] = live && slot_used[k] && !slot_own[k] && round_valid[slot_socket[k]] &&
          has_epoch(round_type[slot_socket[k]]);
      replays = replays + int'(replay_in[k]) + int'(round_in[k]);
    end
    refusable  = int'(ack_count) + replays > FAULT_LIMIT;
    fault_owed = counted_now & replay_in & {SLOTS{!hold_init_ack && !refusable}};
  end

  for (genvar t = 0; t < 3; t++) begin : g_fault_ahead
    localparam msg_type_e Answer = (t == 0) ? MsgStopAck : (t == 1) ? MsgFlushAck : MsgAbortAck;

    logic               pending_q;
    logic   [SLOTS-1:0] slots_q;  // Faults not yet sent
    epoch_t             epoch_q;
    count_t             skip_q;  // earlier answers of this type to leave first
    count_t             queued_q;
    logic               completes;
    logic               answer_sent;
    logic               fault_sent;
    count_t             queued_now;

    assign completes = complete && answer_index(open_type_q) == t;
    assign answer_sent = sent_up && is_answer(sent_msg.mtype) && answer_index(sent_msg.mtype) == t;
    assign fault_sent = sent_up && sent_msg.mtype == MsgFault && sent_lost == Answer &&
        sent_msg.epoch == epoch_q;
    assign queued_now = queued_q - count_t'(answer_sent && queued_q != '0);

    always_ff @(posedge clk) begin
      if (!live || master_init) begin
        pending_q <= 1'b0;
        queued_q  <= '0;
      end else begin
        queued_q <= queued_now + count_t'(completes);
        if (answer_sent && pending_q) begin
          if (skip_q != '0) skip_q <= skip_q - 1'b1;
          else pending_q <= 1'b0;
        end
        for (int k = 0; k < SLOTS; k++) begin
          if (fault_sent && sent_socket == slot_socket[k]) slots_q[k] <= 1'b0;
        end
        if (completes && fault_owed != '0 && !pending_q) begin
          pending_q <= 1'b1;
          slots_q   <= fault_owed;
          epoch_q   <= open_epoch_q;
          skip_q    <= queued_now;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!live || master_init)
        answer_sent && pending_q && skip_q == '0 |-> slots_q == '0)
    else $error("answer sent ahead of the Fault of a replayed acknowledgement it counts");
  end

endmodule

bind pls_group pls_group_chk #(
    .SLOTS(Slots)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .active          (active),
    .system_master   (system_master),
    .rx_valid        (msg_rx.valid),
    .rx_msg          (msg_rx.msg),
    .rx_replayed     (msg_rx.replayed),
    .round_valid     (linkstat.round_valid),
    .round_type      (linkstat.round_type),
    .slot_socket     (slot_socket_q),
    .slot_used       (slot_used_q),
    .slot_own        (slot_own_q),
    .member_wait     (wait_q),
    .tx_valid        (msg_tx.valid),
    .tx_ready        (msg_tx.ready),
    .tx_flit         (msg_tx.flit),
    .send_room       (linkstat.send_room),
    .send_credits    (linkstat.send_credits),
    .down_overflow   (down_overflow),
    .lockreq_overflow(lockreq_overflow),
    .ack_overflow    (ack_overflow),
    .ack_count       (ack_count),
    .hold_init_ack   (hold_init_ack),
    .restart_links   (restart_links)
);

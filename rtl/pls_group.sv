// Relay of the two-level lock master, the master of its group and a child of the system master.
module pls_group
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS = 4
) (
    input logic         clk,
    input logic         rst_n,
    input socket_t      socket_id,
    input socket_t      system_master,
    input socket_mask_t members,
    input logic         active,
    // Only the link timeout sets the init wait
    /* verilator lint_off UNUSEDSIGNAL */
    input timer_cfg_t   timers,
    /* verilator lint_on UNUSEDSIGNAL */

    pls_msg_rx_if.consumer msg_rx,
    pls_linkstat_if.mon    linkstat,
    pls_chan_if.tx         msg_tx,    // msg_tx_t

    input  logic         exec_idle,
    output socket_mask_t restart_links,
    output logic         hold_init_ack,
    output group_event_t events
);

  localparam int unsigned Slots = MaxGroupSockets;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned DownCountW = $clog2(GroupDownDepth + 1);
  localparam int unsigned InitWaitW = TimerW + 1;
  localparam int unsigned InitWaitBase = TailAccesses * AccessLimitMax;
  localparam int unsigned OwnSettle = 2;  // loopback delivery of the own Init
  localparam int unsigned LockReqRoom = 3;  // send queue entries, the LockReq and two kept free
  localparam int unsigned LockReqCredits = 3;  // link credits, the LockReq and two kept free
  localparam int unsigned LockReqDepth = Slots * NumClusters;
  localparam int unsigned AckDepth = 16;

  typedef logic [InitWaitW-1:0] init_wait_t;

  logic live;

  assign live = rst_n && active;

  // MEMBER SLOTS
  // Slot k is the k-th member in socket order. The straps hold still after
  // reset, so the map is registered to keep it off the message paths.
  socket_t      [Slots-1:0] slot_socket_q;
  logic         [Slots-1:0] slot_used_q;
  logic         [Slots-1:0] slot_own_q;
  socket_mask_t             member_mask_q;

  always_ff @(posedge clk) begin
    int unsigned used;
    used = 0;
    slot_socket_q <= '0;
    slot_used_q   <= '0;
    slot_own_q    <= '0;
    member_mask_q <= '0;
    for (int unsigned s = 0; s < NUM_SOCKETS; s++) begin
      if (members[s] && used < Slots) begin
        slot_socket_q[used] <= socket_t'(s);
        slot_used_q[used]   <= 1'b1;
        slot_own_q[used]    <= socket_t'(s) == socket_id;
        member_mask_q[s]    <= 1'b1;
        used = used + 1;
      end
    end
  end

  // INPUT DECODE
  logic                  master_valid;
  lock_msg_t             master_msg;
  logic                  master_init;
  logic                  master_phase;  // StopReq, Flush, Abort or Resume
  logic                  master_direct;  // Grant or Deny
  socket_t               direct_socket;
  logic      [Slots-1:0] member_valid;
  lock_msg_t [Slots-1:0] member_msg;
  logic      [Slots-1:0] member_init;
  logic      [Slots-1:0] member_answer;  // InitAck
  logic      [Slots-1:0] member_blocked;
  logic      [Slots-1:0] member_take;

  logic      [Slots-1:0] wait_q;  // member owes the answer to our Init
  logic                  owe_q;  // InitAck owed to the system master
  logic                  owe;

  assign master_valid = live && msg_rx.valid[system_master];
  assign master_msg = msg_rx.msg[system_master];
  assign master_init = master_valid && master_msg.mtype == MsgInit;
  assign master_phase = master_valid && (master_msg.mtype == MsgStopReq ||
      master_msg.mtype == MsgFlush || master_msg.mtype == MsgAbort ||
      master_msg.mtype == MsgResume);
  assign master_direct = master_valid &&
      (master_msg.mtype == MsgGrant || master_msg.mtype == MsgDeny);
  assign direct_socket = master_msg.requester[RequesterW-1-:SocketW];

  // A Fault is never sent while InitAck is owed, the cycle of the Init included
  assign owe = owe_q || master_init;

  function automatic logic is_upward(msg_type_e mtype);
    return mtype inside {MsgLockReq, MsgUnlock, MsgStopAck, MsgFlushAck, MsgAbortAck};
  endfunction

  // The loopback also returns the relay's own downward copies, which only
  // the own socket's units take.
  for (genvar k = 0; k < Slots; k++) begin : g_member
    assign member_valid[k] = live && slot_used_q[k] && msg_rx.valid[slot_socket_q[k]];
    assign member_msg[k] = msg_rx.msg[slot_socket_q[k]];
    assign member_init[k] = member_valid[k] && !slot_own_q[k] && member_msg[k].mtype == MsgInit;
    assign member_answer[k] = member_valid[k] && !slot_own_q[k] &&
        member_msg[k].mtype == MsgInitAck;
    assign member_blocked[k] = member_valid[k] && wait_q[k] && is_upward(member_msg[k].mtype);
    assign member_take[k] = member_valid[k] && !wait_q[k] && is_upward(member_msg[k].mtype);
  end

  // COLLECTION
  logic      [Slots-1:0] ack_valid;
  logic                  answer_valid;
  lock_msg_t             answer_msg;
  logic                  stale_ack;
  logic                  aborting;
  lock_msg_t             abort_msg;
  /* verilator lint_off UNUSEDSIGNAL */
  epoch_t                collect_epoch;
  logic      [Slots-1:0] collect_got;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < Slots; k++) begin : g_ack
    assign ack_valid[k] = member_take[k] && (member_msg[k].mtype == MsgStopAck ||
        member_msg[k].mtype == MsgFlushAck || member_msg[k].mtype == MsgAbortAck);
  end

  pls_group_collect #(
      .SLOTS(Slots)
  ) u_collect (
      .clk         (clk),
      .rst_n       (live),
      .socket_id   (socket_id),
      .slot_used   (slot_used_q),
      .master_valid(master_phase || master_init),
      .master_msg  (master_msg),
      .ack_valid   (ack_valid),
      .ack_msg     (member_msg),
      .member_init (member_init),
      .answer_valid(answer_valid),
      .answer_msg  (answer_msg),
      .stale_ack   (stale_ack),
      .aborting    (aborting),
      .abort_msg   (abort_msg),
      .epoch       (collect_epoch),
      .got         (collect_got)
  );

  // DOWNWARD
  logic                                  bypass;  // broadcast sent straight from msg_rx
  logic      [Slots-1:0]                 link_up_q;
  logic      [Slots-1:0]                 down_clear;
  logic      [Slots-1:0]                 resend_valid;
  logic      [Slots-1:0]                 forward_valid;
  logic      [Slots-1:0]                 down_open;
  logic                                  down_take;
  logic                                  down_pick_valid;
  logic      [SlotW-1:0]                 down_pick_slot;
  lock_msg_t                             down_pick_msg;
  logic      [Slots-1:0][DownCountW-1:0] down_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [Slots-1:0]                 down_overflow;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [Slots-1:0][ SendRoomW-1:0] slot_room;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Slots; k++) begin
      link_up_q[k] <= live && linkstat.link_up[slot_socket_q[k]];
    end
  end

  for (genvar k = 0; k < Slots; k++) begin : g_down
    assign down_clear[k] = master_init ||
        (slot_used_q[k] && link_up_q[k] && !linkstat.link_up[slot_socket_q[k]]);
    assign resend_valid[k] = member_init[k] && aborting && !master_init;
    assign forward_valid[k] = slot_used_q[k] && ((master_phase && !bypass) ||
        (master_direct && direct_socket == slot_socket_q[k]));
  end

  pls_group_down #(
      .SLOTS(Slots),
      .DEPTH(GroupDownDepth)
  ) u_down (
      .clk          (clk),
      .rst_n        (live),
      .clear        (down_clear),
      .resend_valid (resend_valid),
      .resend_msg   (abort_msg),
      .forward_valid(forward_valid),
      .forward_msg  (master_msg),
      .open         (down_open),
      .take         (down_take),
      .pick_valid   (down_pick_valid),
      .pick_slot    (down_pick_slot),
      .pick_msg     (down_pick_msg),
      .count        (down_count),
      .overflow     (down_overflow)
  );

  // UPWARD
  logic      [                 Slots-1:0] lockreq_valid;
  logic      [                 Slots-1:0] urgent_valid;
  lock_msg_t [                 Slots-1:0] urgent_msg;
  logic      [               2*Slots-1:0] replay_seen;  // deliveries, then round starts
  logic      [               2*Slots-1:0] replay_valid;
  lock_msg_t [               2*Slots-1:0] replay_msg;
  logic      [               2*Slots-1:0] replay_refused;
  logic                                   lockreq_head_valid;
  lock_msg_t                              lockreq_head;
  logic                                   lockreq_take;
  logic                                   lockreq_dropped;
  logic                                   ack_head_valid;
  lock_msg_t                              ack_head;
  logic                                   ack_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [$clog2(LockReqDepth+1)-1:0] lockreq_count;
  logic                                   lockreq_overflow;
  logic      [    $clog2(AckDepth+1)-1:0] ack_count;
  logic                                   ack_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic has_epoch(msg_type_e mtype);
    return !(mtype inside {MsgLockReq, MsgDeny, MsgInit, MsgInitAck, MsgFault});
  endfunction

  for (genvar k = 0; k < Slots; k++) begin : g_up
    assign lockreq_valid[k] = member_take[k] && member_msg[k].mtype == MsgLockReq;
    assign urgent_valid[k] = (member_take[k] && member_msg[k].mtype == MsgUnlock) ||
        (member_init[k] && !owe);
    assign urgent_msg[k] = member_init[k] ? fault_msg(
        socket_id, MsgInit, '0, slot_socket_q[k]
    ) : member_msg[k];
  end

  // REPLAY FAULTS
  // A member's replayed message is judged in the cycle it is delivered, so its
  // Fault is queued ahead of any answer it completes. A replay round toward a
  // member is judged in the cycle it starts. The messenger's queued reports of
  // both arrive later and are not read.
  for (genvar k = 0; k < Slots; k++) begin : g_replay
    socket_t   member_socket;
    msg_type_e round_type;
    epoch_t    round_epoch;

    assign member_socket = slot_socket_q[k];
    assign round_type = linkstat.round_type[member_socket];
    assign round_epoch = linkstat.round_epoch[member_socket];

    assign replay_seen[k] = member_valid[k] && !slot_own_q[k] && msg_rx.replayed[member_socket];
    assign replay_valid[k] = replay_seen[k] && has_epoch(member_msg[k].mtype) && !owe;
    assign replay_msg[k] = fault_msg(
        socket_id, member_msg[k].mtype, member_msg[k].epoch, member_socket
    );

    assign replay_seen[Slots+k] = live && slot_used_q[k] && !slot_own_q[k] &&
        linkstat.round_valid[member_socket];
    assign replay_valid[Slots+k] = replay_seen[Slots+k] && has_epoch(round_type) && !owe;
    assign replay_msg[Slots+k] = fault_msg(socket_id, round_type, round_epoch, member_socket);
  end

  pls_group_up #(
      .SLOTS        (Slots),
      .LOCKREQ_DEPTH(LockReqDepth),
      .ACK_DEPTH    (AckDepth)
  ) u_up (
      .clk               (clk),
      .rst_n             (live),
      .clear             (master_init),
      .lockreq_valid     (lockreq_valid),
      .lockreq_msg       (member_msg),
      .lockreq_head_valid(lockreq_head_valid),
      .lockreq_head      (lockreq_head),
      .lockreq_take      (lockreq_take),
      .lockreq_dropped   (lockreq_dropped),
      .member_valid      (urgent_valid),
      .member_msg        (urgent_msg),
      .replay_valid      (replay_valid),
      .replay_msg        (replay_msg),
      .answer_valid      (answer_valid),
      .answer_msg        (answer_msg),
      .replay_refused    (replay_refused),
      .ack_head_valid    (ack_head_valid),
      .ack_head          (ack_head),
      .ack_take          (ack_take),
      .lockreq_count     (lockreq_count),
      .lockreq_overflow  (lockreq_overflow),
      .ack_count         (ack_count),
      .ack_overflow      (ack_overflow)
  );

  // INIT OF THE GROUP
  logic                   own_init_q;  // Init for the own socket not yet handed over
  logic                   own_armed_q;  // own Init handed over, waiting for the executor
  logic       [      1:0] own_settle_q;
  logic                   own_answer;
  logic                   own_init_take;
  init_wait_t             init_left_q;
  logic                   init_done;
  logic                   init_expire;
  logic       [Slots-1:0] wait_next;

  assign own_answer = own_armed_q && own_settle_q == '0 && exec_idle;

  always_comb begin
    wait_next = wait_q;
    for (int k = 0; k < Slots; k++) begin
      if (member_init[k] || member_answer[k]) wait_next[k] = 1'b0;
      if (slot_own_q[k] && own_answer) wait_next[k] = 1'b0;
    end
    wait_next = wait_next & slot_used_q;
  end

  assign init_done   = owe_q && wait_next == '0;
  assign init_expire = owe_q && !init_done && init_left_q == init_wait_t'(1);

  always_ff @(posedge clk) begin
    if (!live) begin
      // Our copy restarted, and the messenger's Init goes to every other member
      wait_q        <= slot_used_q & ~slot_own_q;
      owe_q         <= 1'b0;
      own_init_q    <= 1'b0;
      own_armed_q   <= 1'b0;
      own_settle_q  <= '0;
      init_left_q   <= '0;
      restart_links <= '0;
    end else begin
      wait_q        <= wait_next;
      restart_links <= '0;
      if (init_done || init_expire) owe_q <= 1'b0;
      if (owe_q && init_left_q != '0) init_left_q <= init_left_q - 1'b1;

      if (own_init_take) begin
        own_init_q   <= 1'b0;
        own_armed_q  <= 1'b1;
        own_settle_q <= 2'(OwnSettle);
      end else if (own_settle_q != '0) begin
        own_settle_q <= own_settle_q - 1'b1;
      end
      if (own_answer) own_armed_q <= 1'b0;

      if (master_init) begin
        wait_q      <= slot_used_q;
        owe_q       <= 1'b1;
        own_init_q  <= 1'b1;
        own_armed_q <= 1'b0;
        init_left_q <= init_wait_t'(InitWaitBase) + init_wait_t'(timers.link_timeout) - 1'b1;
        for (int k = 0; k < Slots; k++) begin
          if (slot_used_q[k] && !slot_own_q[k]) restart_links[slot_socket_q[k]] <= 1'b1;
        end
      end
    end
  end

  assign hold_init_ack = owe;

  // SEND STAGE
  // The stage holds one message for the messenger. Room and credits are
  // counted net of the message in the stage, which the messenger counts only
  // from the cycle after it takes it.
  logic                                    out_valid_q;
  msg_tx_t                                 out_flit_q;
  logic                                    load;
  logic    [MaxSockets-1:0][SendRoomW-1:0] room;
  logic    [   CreditW-1:0]                up_credits;
  logic                                    up_open;
  logic                                    lockreq_open;
  logic                                    bypass_open;

  always_comb begin
    for (int s = 0; s < MaxSockets; s++) begin
      room[s] = linkstat.send_room[s];
      if (out_valid_q && out_flit_q.dst[s] && room[s] != '0) room[s] = room[s] - 1'b1;
    end
  end

  always_comb begin
    up_credits = linkstat.send_credits[system_master];
    if (out_valid_q && out_flit_q.dst[system_master] && up_credits != '0) begin
      up_credits = up_credits - 1'b1;
    end
  end

  for (genvar k = 0; k < Slots; k++) begin : g_open
    assign slot_room[k] = room[slot_socket_q[k]];
    assign down_open[k] = !wait_q[k] && slot_room[k] != '0;
  end

  // A LockReq also leaves two entries of the upward send queue free, so that
  // an answer finds room there while LockReqs wait in it for credits.
  assign up_open = room[system_master] != '0;
  assign lockreq_open = up_credits >= CreditW'(LockReqCredits) &&
      room[system_master] >= SendRoomW'(LockReqRoom) && linkstat.link_up[system_master];

  // A broadcast that finds every member queue empty and every member link
  // with room goes straight to the stage, to all members in one transfer.
  always_comb begin
    bypass_open = master_phase && !own_init_q && !(ack_head_valid && up_open);
    for (int k = 0; k < Slots; k++) begin
      if (slot_used_q[k] && (down_count[k] != '0 || wait_q[k] || slot_room[k] == '0 ||
                             resend_valid[k])) begin
        bypass_open = 1'b0;
      end
    end
  end

  // Nothing is loaded in the cycle of the master's Init, whose queues are cleared
  assign load = live && (!out_valid_q || msg_tx.ready) && !master_init;
  assign bypass = load && bypass_open;
  assign own_init_take = load && own_init_q;
  assign ack_take = load && !own_init_q && ack_head_valid && up_open;
  assign down_take = load && !own_init_q && !(ack_head_valid && up_open) && !bypass_open;
  assign lockreq_take = load && !own_init_q && !(ack_head_valid && up_open) && !bypass_open &&
      !down_pick_valid && lockreq_head_valid && lockreq_open;

  always_ff @(posedge clk) begin
    if (!live || master_init) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= own_init_q || (ack_head_valid && up_open) || bypass_open || down_pick_valid ||
          (lockreq_head_valid && lockreq_open);
    end else if (msg_tx.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      out_flit_q.dst <= '0;
      if (own_init_q) begin
        out_flit_q.dst[socket_id] <= 1'b1;
        out_flit_q.msg            <= '0;
        out_flit_q.msg.mtype      <= MsgInit;
        out_flit_q.msg.src        <= socket_id;
      end else if (ack_head_valid && up_open) begin
        out_flit_q.dst[system_master] <= 1'b1;
        out_flit_q.msg                <= ack_head;
      end else if (bypass_open) begin
        out_flit_q.dst <= member_mask_q;
        out_flit_q.msg <= master_msg;
      end else if (down_pick_valid) begin
        out_flit_q.dst[slot_socket_q[down_pick_slot]] <= 1'b1;
        out_flit_q.msg                                <= down_pick_msg;
      end else begin
        out_flit_q.dst[system_master] <= 1'b1;
        out_flit_q.msg                <= lockreq_head;
      end
    end
  end

  // The messenger empties its send queue toward the master in the cycle
  // before it delivers the master's Init. An offer still open in the cycle of
  // the Init is therefore withdrawn with the queues, or it would reach the
  // master's new copy after the InitAck.
  assign msg_tx.valid = out_valid_q && !master_init;
  assign msg_tx.flit  = out_flit_q;

  // EVENTS
  always_ff @(posedge clk) begin
    if (!live) begin
      events <= '0;
    end else begin
      events.stale_ack <= stale_ack;
      events.member_drop <= member_blocked != '0;
      events.lockreq_drop <= lockreq_dropped ||
          (master_init && out_valid_q && out_flit_q.msg.mtype == MsgLockReq);
      events.replay_logged <= (replay_seen & ~replay_valid) != '0 || replay_refused != '0 ||
          ((member_init & slot_used_q) != '0 && owe);
      events.init_expired <= init_expire;
    end
  end

endmodule

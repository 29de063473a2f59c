// Global lock sequencer, active on the master socket only.
module pls_quiesce_seq
  import pls_pkg::*;
#(
    parameter int unsigned NUM_SOCKETS  = 4,
    parameter bit          GROUP_ENABLE = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input socket_t        socket_id,
    input socket_t        master_socket,
    // Read only with GROUP_ENABLE
    /* verilator lint_off UNUSEDSIGNAL */
    input socket_mask_t   children,       // sockets on a link of the master, its own included
    input socket_mask_t   relays,         // group masters other than the master
    input group_map_t     socket_group,
    input group_masters_t group_masters,
    /* verilator lint_on UNUSEDSIGNAL */
    input timer_t         init_limit,     // init timeout in use

    // MESSAGES
    input  logic      [MaxSockets-1:0] rx_valid,
    input  lock_msg_t [MaxSockets-1:0] rx_msg,
    output logic                       tx_valid,
    input  logic                       tx_ready,
    output msg_tx_t                    tx_flit,

    // ARBITER
    input  logic        pick_valid,
    input  requester_t  pick_requester,
    input  tenant_t     pick_tenant,
    input  lock_class_e pick_class,
    output logic        take,
    output logic        drop_valid,
    output socket_t     drop_socket,

    // REGULATOR
    output logic    grant_valid,
    output tenant_t grant_tenant,
    output logic    tenure_valid,
    output tenant_t tenure_tenant,
    output qcount_t tenure_cycles,

    // RECOVERY
    output seq_phase_e   phase,
    output epoch_t       epoch,
    output requester_t   holder,
    output logic         flush_again,   // the flush phase is never aborted
    input  logic         abort_req,
    input  abort_cause_e abort_cause,
    input  socket_mask_t link_up,
    input  timer_t       local_limit,   // carried by StopReq
    input  timer_t       link_limit,    // carried by StopReq
    input  timer_t       hold_limit,    // carried by Grant
    input  logic         holder_clear,  // the wait for a cut-off holder has passed
    output logic         stop_latch,    // StopReq queued, the recovery unit latches its limits
    output logic         grant_sent,    // Grant left for the holder's socket

    // EVENTS
    output logic         [2:0] stale,             // dropped, epoch not open
    output logic         [2:0] unexpected,        // dropped, open epoch, wrong phase or sender
    output logic               abort_sent,
    output abort_cause_e       abort_sent_cause,
    output logic               rx_illegal         // a drop that the protocol never produces
);

  localparam socket_mask_t AllSockets = socket_mask_t'((1 << NUM_SOCKETS) - 1);

  typedef enum logic [3:0] {
    ActNone          = 4'd0,
    ActResumeAll     = 4'd1,
    ActResumeRestart = 4'd2,  // Resume to restarted peers while idle
    ActStopReq       = 4'd3,
    ActGrant         = 4'd4,
    ActFlush         = 4'd5,
    ActAbortAll      = 4'd6,
    ActAbortRestart  = 4'd7,  // Abort again to peers restarted during the abort
    ActFlushRestart  = 4'd8   // Flush again to peers restarted during a flush that is never aborted
  } action_e;

  logic         is_master;
  socket_mask_t answering;  // sockets whose acknowledgements are counted
  socket_mask_t peers;

  // With groups the master hears from its children only, and a relay answers
  // for its whole group.
  assign is_master = socket_id == master_socket;
  assign answering = GROUP_ENABLE ? children & AllSockets : AllSockets;
  assign peers = answering & ~(socket_mask_t'(1) << master_socket);

  // STATE
  seq_phase_e   phase_q;
  epoch_t       epoch_q;
  requester_t   holder_q;
  socket_mask_t got_q;  // acknowledgements of the current phase
  logic         unlock_q;  // Unlock of the open epoch seen, the commit
  logic         debt_q;
  logic         abort_debt_q;  // an AbortAck of the open epoch reported order debt
  logic         again_q;  // the flush runs after an abort or in the init phase, never aborted
  logic         init_debt_q;  // an InitAck of the init phase carried debt
  logic         granted_q;  // Grant of the open epoch queued
  logic         holder_lost_q;  // the holder's socket restarted or its link fell in this epoch
  logic         abort_owed_q;
  logic         loss_owed_q;  // a link-loss abort is owed, ahead of any completion
  abort_cause_e cause_q;
  logic         expired_q;  // abort-ack timeout, or the flush watchdog after an abort
  socket_mask_t restart_q;  // restarted peers owed a Resume or an Abort
  socket_mask_t asked_again_q;  // peers asked again during the abort of this epoch
  socket_mask_t drop_q;
  timer_t       init_count_q;
  socket_mask_t link_up_q;

  logic         epoch_open;
  socket_t      holder_socket;
  socket_t      holder_link;  // the child that forwards the holder's Unlock

  assign epoch_open = phase_q inside {PhaseStop, PhaseHold, PhaseFlush, PhaseAbort};
  assign holder_socket = holder_q[RequesterW-1-:SocketW];
  assign holder_link = GROUP_ENABLE && !children[holder_socket] ?
      group_masters[socket_group[holder_socket]] : holder_socket;

  // RECEIVE
  // Every message is taken in the cycle it arrives. Its effect is recorded
  // in the flags above and acted on by the action stage in a later cycle.
  socket_mask_t rx_stop_ack;
  socket_mask_t rx_flush_ack;
  socket_mask_t rx_abort_ack;
  socket_mask_t rx_init_ack;
  socket_mask_t rx_init_report;  // every InitAck of the init phase, a second one included
  socket_mask_t rx_unlock;
  socket_mask_t rx_abort_commit;  // committed AbortAck of the holder's socket
  socket_mask_t rx_init;
  socket_mask_t rx_stale;
  socket_mask_t rx_unexpected;
  socket_mask_t rx_bad;
  socket_mask_t rx_fault_init;  // a relay reports the restart of a member

  socket_mask_t rx_debt;

  // Read only with GROUP_ENABLE
  /* verilator lint_off UNUSEDSIGNAL */
  socket_t [MaxSockets-1:0] rx_fault_socket;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < MaxSockets; s++) begin : g_rx
    // Only the type, epoch and debt of a message matter here
    /* verilator lint_off UNUSEDSIGNAL */
    lock_msg_t msg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic      valid;
    logic      epoch_msg;
    logic      current;
    logic      taken;
    logic      legal;
    logic      lost_init;

    assign msg = rx_msg[s];
    assign valid = rx_valid[s] && is_master && AllSockets[s];
    assign epoch_msg = msg.mtype inside {MsgStopAck, MsgUnlock, MsgFlushAck, MsgAbortAck};
    assign current = epoch_open && msg.epoch == epoch_q;
    assign rx_debt[s] = msg.debt;

    assign rx_stop_ack[s] = valid && msg.mtype == MsgStopAck && current &&
        phase_q == PhaseStop && !got_q[s];
    assign rx_flush_ack[s] = valid && msg.mtype == MsgFlushAck && current &&
        phase_q == PhaseFlush && !got_q[s];
    assign rx_abort_ack[s] = valid && msg.mtype == MsgAbortAck && current &&
        phase_q == PhaseAbort && !got_q[s];
    assign rx_unlock[s] = valid && msg.mtype == MsgUnlock && current &&
        phase_q inside {PhaseHold, PhaseAbort} && !unlock_q && socket_t'(s) == holder_link;
    assign rx_abort_commit[s] = rx_abort_ack[s] && msg.committed && socket_t'(s) == holder_link;
    assign rx_init_report[s] = valid && msg.mtype == MsgInitAck && phase_q == PhaseInit && peers[s];
    assign rx_init_ack[s] = rx_init_report[s] && !got_q[s];
    assign rx_init[s] = valid && msg.mtype == MsgInit && peers[s];
    assign lost_init = msg_lost_type(msg) == MsgInit;
    assign rx_fault_init[s] = GROUP_ENABLE && valid && relays[s] && msg.mtype == MsgFault &&
        lost_init;
    assign rx_fault_socket[s] = msg_fault_socket(msg);

    assign taken = rx_stop_ack[s] || rx_flush_ack[s] || rx_abort_ack[s] || rx_unlock[s] ||
        rx_init_ack[s] || rx_init[s];
    assign rx_stale[s] = valid && epoch_msg && !current;
    // Only epoch messages count. An InitAck outside the init phase answers
    // the Init of a link that went down, or a doubled Init, and is ignored.
    assign rx_unexpected[s] = valid && epoch_msg && !taken && !rx_stale[s];

    // Acknowledgements of the stop or the flush still arrive after an abort
    // has overtaken them, and a socket answers both the interrupted flush and
    // the one run after the abort. A peer restarted during the abort can
    // answer both Aborts, the broadcast that was still queued when its Init
    // arrived and the one sent again.
    assign legal = ((phase_q == PhaseAbort || again_q) &&
                    msg.mtype inside {MsgStopAck, MsgFlushAck}) ||
        (msg.mtype == MsgAbortAck && asked_again_q[s]);
    assign rx_bad[s] = rx_unexpected[s] && !legal;
  end

  assign rx_illegal = |rx_bad;

  // RESTARTS
  // A falling link is handled like an Init from that peer. A member behind a
  // relay restarts through the relay's Fault, which aborts or resumes like a
  // restart, while the relay itself asks the member again during an abort.
  socket_mask_t link_fell;
  socket_mask_t restart_in;
  socket_mask_t fault_restart;
  logic         restart_now;
  abort_cause_e restart_cause;

  assign link_fell = link_up_q & ~link_up & peers;
  assign restart_in = (rx_init | link_fell) & {MaxSockets{is_master}};
  assign fault_restart = rx_fault_init;
  assign restart_now = restart_in != '0 || fault_restart != '0;
  assign restart_cause = |{rx_init, fault_restart} ? CausePeerRestart : CauseLinkLoss;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_up_q <= '0;
    end else begin
      link_up_q <= link_up;
    end
  end

  // ACTION
  // One message is queued per cycle, and only when the queue has room.
  logic    queue_ready;
  logic    all_got;
  logic    peers_got;
  logic    init_done;
  logic    flush_owed;
  logic    init_flush;
  logic    holder_wait;
  logic    resume_ok;
  action_e action;

  assign all_got = (got_q & answering) == answering;
  assign peers_got = (got_q & peers) == peers;
  assign init_done = peers_got || init_count_q >= init_limit;
  assign flush_owed = ((unlock_q && debt_q) || abort_debt_q) && !again_q;
  assign init_flush = init_debt_q || |(rx_init_report & rx_debt) || !peers_got;

  // A holder that was granted and then cut off may still commit, so the
  // Resume of its epoch waits out its deadline and tail unless its Unlock
  // came in. A flush owed by the epoch still runs in that time.
  assign holder_wait = granted_q && holder_lost_q && !unlock_q && !holder_clear;
  assign resume_ok = !holder_wait;

  always_comb begin
    action = ActNone;
    if (is_master && queue_ready) begin
      case (phase_q)
        // A debt reported in InitAck, or a peer that never answered, may
        // leave posted writes behind a completion, so every socket flushes
        // before the init phase's Resume.
        PhaseInit: begin
          if (init_done) action = init_flush ? ActFlush : ActResumeAll;
        end
        PhaseIdle: begin
          if (restart_q != '0) action = ActResumeRestart;
          else if (pick_valid) action = ActStopReq;
        end
        PhaseStop: begin
          if (loss_owed_q) action = ActAbortAll;
          else if (all_got) action = ActGrant;
          else if (abort_owed_q) action = ActAbortAll;
        end
        PhaseHold: begin
          if (unlock_q) action = debt_q ? ActFlush : ActResumeAll;
          else if (abort_owed_q) action = ActAbortAll;
        end
        PhaseFlush: begin
          if (loss_owed_q) action = ActAbortAll;
          else if (all_got || expired_q) action = resume_ok ? ActResumeAll : ActNone;
          else if (abort_owed_q) action = ActAbortAll;
          else if (restart_q != '0) action = ActFlushRestart;
        end
        // An abort may have cut a flush short while its writes were still in
        // flight, so every flush owed is run again in full after the last
        // AbortAck. The abort-ack timeout resumes at once, without a flush.
        PhaseAbort: begin
          if (expired_q && resume_ok) action = ActResumeAll;
          else if (all_got && !expired_q && flush_owed) action = ActFlush;
          else if (all_got && !expired_q && resume_ok) action = ActResumeAll;
          else if (restart_q != '0) action = ActAbortRestart;
        end
        default: action = ActNone;
      endcase
    end
  end

  assign take = action == ActStopReq;
  assign stop_latch = take;
  assign grant_valid = take;
  assign grant_tenant = pick_tenant;

  // OUTGOING MESSAGE
  msg_tx_t    queue_in;
  logic [1:0] queue_count;
  logic    queue_push;
  epoch_t  epoch_next;

  assign epoch_next = epoch_q + epoch_t'(1);
  assign queue_push = action != ActNone;

  always_comb begin
    queue_in = '0;
    queue_in.dst = AllSockets;
    queue_in.msg.src = socket_id;
    queue_in.msg.epoch = epoch_q;
    queue_in.msg.requester = holder_q;
    case (action)
      ActResumeAll: queue_in.msg.mtype = MsgResume;
      ActResumeRestart: begin
        queue_in.dst = restart_q;
        queue_in.msg.mtype = MsgResume;
      end
      ActStopReq: begin
        queue_in.msg.mtype = MsgStopReq;
        queue_in.msg.epoch = epoch_next;
        queue_in.msg.requester = pick_requester;
        queue_in.msg.tenant = pick_tenant;
        queue_in.msg.lclass = pick_class;
        queue_in.msg.local_limit = local_limit;
        queue_in.msg.link_limit = link_limit;
      end
      ActGrant: begin
        queue_in.dst = socket_mask_t'(1) << holder_socket;
        queue_in.msg.mtype = MsgGrant;
        queue_in.msg.local_limit = hold_limit;
      end
      ActFlush: queue_in.msg.mtype = MsgFlush;
      ActFlushRestart: begin
        queue_in.dst = restart_q;
        queue_in.msg.mtype = MsgFlush;
      end
      ActAbortAll: begin
        queue_in.msg.mtype = MsgAbort;
        queue_in.msg.cause = cause_q;
      end
      ActAbortRestart: begin
        queue_in.dst = restart_q;
        queue_in.msg.mtype = MsgAbort;
        queue_in.msg.cause = cause_q;
      end
      default: ;
    endcase
  end

  // Two entries let a broadcast and the message after it go back to back.
  pls_fifo #(
      .T    (msg_tx_t),
      .DEPTH(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_ready),
      .in_data  (queue_in),
      .out_valid(tx_valid),
      .out_ready(tx_ready),
      .out_data (tx_flit),
      .count    (queue_count)
  );

  // The level is read by the bound checker only
  logic unused;
  assign unused = ^queue_count;

  // PHASE
  logic leave_open;  // the open epoch ends or turns into an abort
  logic leave_abort;

  assign leave_open  = action inside {ActResumeAll, ActAbortAll};
  assign leave_abort = phase_q == PhaseAbort && action inside {ActResumeAll, ActFlush};
  assign grant_sent  = tx_valid && tx_ready && tx_flit.msg.mtype == MsgGrant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q  <= is_master ? PhaseInit : PhaseIdle;
      epoch_q  <= '0;
      holder_q <= '0;
    end else begin
      case (action)
        ActResumeAll: phase_q <= PhaseIdle;
        ActStopReq: begin
          phase_q  <= PhaseStop;
          epoch_q  <= epoch_next;
          holder_q <= pick_requester;
        end
        ActGrant: phase_q <= PhaseHold;
        ActFlush: phase_q <= PhaseFlush;
        ActAbortAll: phase_q <= PhaseAbort;
        default: ;
      endcase
    end
  end

  // ACKNOWLEDGEMENTS
  // A peer that restarts during the abort, or during a flush that is never
  // aborted, is asked again
  logic         got_clear;
  socket_mask_t got_lost;
  logic         asking_again;

  assign asking_again = phase_q == PhaseAbort || (phase_q == PhaseFlush && again_q);
  assign got_lost = asking_again ? restart_in : '0;
  assign got_clear = action inside {ActResumeAll, ActStopReq, ActGrant, ActFlush, ActAbortAll};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      got_q <= '0;
    end else if (got_clear) begin
      got_q <= '0;
    end else begin
      got_q <= (got_q | rx_stop_ack | rx_flush_ack | rx_abort_ack | rx_init_ack) & ~got_lost;
    end
  end

  // COMMIT, DEBT AND FLUSH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unlock_q     <= 1'b0;
      debt_q       <= 1'b0;
      abort_debt_q <= 1'b0;
      again_q      <= 1'b0;
      init_debt_q  <= 1'b0;
    end else if (action == ActStopReq || action == ActResumeAll) begin
      unlock_q     <= 1'b0;
      debt_q       <= 1'b0;
      abort_debt_q <= 1'b0;
      again_q      <= 1'b0;
      init_debt_q  <= 1'b0;
    end else begin
      if (|(rx_init_report & rx_debt)) begin
        init_debt_q <= 1'b1;
      end
      // Link resynchronization can drop the holder's Unlock, so its
      // committed AbortAck stands in for it
      if (|rx_unlock) begin
        unlock_q <= 1'b1;
        debt_q   <= |(rx_unlock & rx_debt);
      end else if (|rx_abort_commit && !unlock_q) begin
        unlock_q <= 1'b1;
        debt_q   <= |(rx_abort_commit & rx_debt);
      end
      if (|(rx_abort_ack & rx_debt)) begin
        abort_debt_q <= 1'b1;
      end
      if (action == ActFlush && phase_q inside {PhaseAbort, PhaseInit}) begin
        again_q <= 1'b1;
      end
    end
  end

  // ABORT REQUESTS
  // A request that arrives while the epoch is ending is dropped, because the
  // broadcast queued in the same cycle reaches every socket anyway. An abort
  // owed when the stop completes is carried into the hold. The flush run
  // after an abort is never aborted, so the epoch cannot cycle between the
  // two phases. A lost message there is only replayed, and a restarted peer
  // that never answers leaves it to the flush watchdog.
  logic in_open;
  logic abort_in;

  assign in_open  = phase_q inside {PhaseStop, PhaseHold} || (phase_q == PhaseFlush && !again_q);
  assign abort_in = in_open && (abort_req || restart_now) || (action == ActStopReq && restart_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_owed_q <= 1'b0;
      cause_q      <= CauseNone;
    end else if (leave_open) begin
      abort_owed_q <= 1'b0;
    end else if (abort_in && !abort_owed_q) begin
      abort_owed_q <= 1'b1;
      cause_q      <= abort_req && in_open ? abort_cause : restart_cause;
    end
  end

  // A link loss is requested in the cycle that the lost message is delivered,
  // one cycle before that message can complete the stop or the flush, so its
  // abort is put ahead of the Grant or the Resume.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_owed_q <= 1'b0;
    end else if (leave_open) begin
      loss_owed_q <= 1'b0;
    end else if (in_open && abort_req && abort_cause == CauseLinkLoss) begin
      loss_owed_q <= 1'b1;
    end
  end

  // A further request from the recovery unit during the abort is the
  // abort-ack timeout, and during the flush after it the flush watchdog.
  logic expiry_phase;

  assign expiry_phase = phase_q == PhaseAbort || (phase_q == PhaseFlush && again_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expired_q <= 1'b0;
    end else if (!expiry_phase || action inside {ActResumeAll, ActFlush}) begin
      expired_q <= 1'b0;
    end else if (abort_req) begin
      expired_q <= 1'b1;
    end
  end

  // RESTARTED PEERS
  // While idle a restarted peer gets Resume of the current epoch. During an
  // abort it gets the Abort again, and during a flush that is never aborted
  // the Flush again. A restart in the cycle of a StopReq aborts the new epoch
  // instead, because the StopReq may name a request that the restarted copy
  // has lost. The broadcast that ends a phase reaches a restarted peer after
  // its InitAck, so it needs no copy of its own.
  logic restart_sent;
  logic restart_kept;
  logic fault_kept;
  logic leave_flush;

  assign leave_flush = phase_q == PhaseFlush && action == ActResumeAll;
  assign restart_sent = action inside {ActResumeRestart, ActAbortRestart, ActFlushRestart} ||
      leave_abort || leave_flush;
  assign restart_kept = (phase_q == PhaseIdle && action != ActStopReq) ||
      (phase_q == PhaseAbort && !leave_abort) || (phase_q == PhaseFlush && again_q && !leave_flush);
  assign fault_kept = phase_q == PhaseIdle && action != ActStopReq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_q     <= '0;
      asked_again_q <= '0;
    end else begin
      restart_q <= (restart_sent ? '0 : restart_q) | (restart_kept ? restart_in : '0) |
          (fault_kept ? fault_restart : '0);
      if (action == ActResumeAll) begin
        asked_again_q <= '0;
      end else if (phase_q == PhaseAbort && !leave_abort) begin
        asked_again_q <= asked_again_q | restart_in;
      end
    end
  end

  // CUT-OFF HOLDER
  // A restart in the cycle of a StopReq counts against the new holder,
  // whose socket is not yet known here.
  logic holder_restart;
  logic holder_fault;

  if (GROUP_ENABLE) begin : g_holder_fault
    always_comb begin
      holder_fault = 1'b0;
      for (int unsigned s = 0; s < MaxSockets; s++) begin
        if (rx_fault_init[s] && rx_fault_socket[s] == holder_socket) holder_fault = 1'b1;
      end
    end
  end else begin : g_holder
    assign holder_fault = 1'b0;
  end

  assign holder_restart = (epoch_open && (restart_in[holder_link] || holder_fault)) ||
      (action == ActStopReq && restart_now);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      granted_q     <= 1'b0;
      holder_lost_q <= 1'b0;
    end else if (action == ActStopReq) begin
      granted_q     <= 1'b0;
      holder_lost_q <= holder_restart;
    end else if (action == ActResumeAll) begin
      granted_q     <= 1'b0;
      holder_lost_q <= 1'b0;
    end else begin
      granted_q     <= granted_q || action == ActGrant;
      holder_lost_q <= holder_lost_q || holder_restart;
    end
  end

  // Dropped requests reach the arbiter one socket per cycle. A relay's
  // restart drops its whole group, and a Fault the restarted member.
  socket_mask_t drop_in;
  socket_t      drop_next;

  if (GROUP_ENABLE) begin : g_group_drop
    always_comb begin
      drop_in = restart_in;
      for (int unsigned s = 0; s < MaxSockets; s++) begin
        if (rx_fault_init[s]) drop_in[rx_fault_socket[s]] = 1'b1;
        if (restart_in[s] && relays[s]) begin
          for (int unsigned m = 0; m < NUM_SOCKETS; m++) begin
            if (socket_group[m] == socket_group[s]) drop_in[m] = 1'b1;
          end
        end
      end
    end
  end else begin : g_drop
    assign drop_in = restart_in;
  end

  always_comb begin
    drop_next = '0;
    for (int s = MaxSockets - 1; s >= 0; s--) begin
      if (drop_q[s]) drop_next = socket_t'(s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      drop_q <= (drop_q & ~(socket_mask_t'(1) << drop_next)) | drop_in;
    end
  end

  assign drop_valid  = drop_q != '0;
  assign drop_socket = drop_next;

  // INIT TIMEOUT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_count_q <= '0;
    end else if (phase_q == PhaseInit && is_master && init_count_q < init_limit) begin
      init_count_q <= init_count_q + timer_t'(1);
    end
  end

  // TENURE
  // A tenure runs from the cycle the messenger takes StopReq to the cycle it
  // takes the broadcast Resume that closes it.
  logic    tx_fire;
  logic    tenure_open_q;
  qcount_t tenure_count_q;
  tenant_t tenure_tenant_q;
  logic    tenure_end;

  assign tx_fire = tx_valid && tx_ready;
  assign tenure_end = tx_fire && tx_flit.msg.mtype == MsgResume && tenure_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tenure_open_q  <= 1'b0;
      tenure_count_q <= '0;
      tenure_valid   <= 1'b0;
    end else begin
      tenure_valid <= tenure_end;
      if (tx_fire && tx_flit.msg.mtype == MsgStopReq) begin
        tenure_open_q  <= 1'b1;
        tenure_count_q <= qcount_t'(1);
      end else if (tenure_end) begin
        tenure_open_q <= 1'b0;
      end else if (tenure_open_q && tenure_count_q != '1) begin
        tenure_count_q <= tenure_count_q + qcount_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tx_fire && tx_flit.msg.mtype == MsgStopReq) begin
      tenure_tenant_q <= tx_flit.msg.tenant;
    end
    if (tenure_end) begin
      tenure_tenant <= tenure_tenant_q;
      tenure_cycles <= tenure_count_q;
    end
  end

  // EVENTS
  logic         [2:0] stale_now;
  logic         [2:0] unexpected_now;
  logic         [2:0] stale_q;
  logic         [2:0] unexpected_q;
  logic               abort_sent_q;
  abort_cause_e       abort_cause_q;

  always_comb begin
    stale_now = '0;
    unexpected_now = '0;
    for (int s = 0; s < MaxSockets; s++) begin
      stale_now = stale_now + 3'(rx_stale[s]);
      unexpected_now = unexpected_now + 3'(rx_unexpected[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= '0;
      unexpected_q <= '0;
      abort_sent_q <= 1'b0;
      abort_cause_q <= CauseNone;
    end else begin
      stale_q <= stale_now;
      unexpected_q <= unexpected_now;
      abort_sent_q <= action == ActAbortAll;
      abort_cause_q <= cause_q;
    end
  end

  assign stale = stale_q;
  assign unexpected = unexpected_q;
  assign abort_sent = abort_sent_q;
  assign abort_sent_cause = abort_cause_q;

  // PUBLISHED STATE
  assign phase = phase_q;
  assign flush_again = again_q;
  assign epoch = epoch_q;
  assign holder = holder_q;

endmodule

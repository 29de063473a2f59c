// An InitAck to a member's Init and the relay's own InitAck after its init wait
// leave within this many cycles, which covers a full replay buffer ahead of them.
localparam int unsigned RelayAnswerSlack = 64;
localparam int unsigned RelayInitSlack = 256;
// A message taken just before an Init that empties a member's queue may
// already be on its way out in the cycles after the Init is taken: one cycle
// in the relay, the messenger's send stage and the port register.
localparam int unsigned RelayForwardSlack = 4;
// Credits of the upward link that a LockReq leaves free
localparam int unsigned RelayKeptCredits = 2;

// Reference of the relay of a grouped build, from the messages on its links:
// what it forwards to each member, what it sends up, its collections and
// AbortAck fields, its Fault reports and its init wait. The relay's own socket
// reaches it through the loopback, so that socket's messages are not seen.
class tb_relay_ref;
  tb_env env;
  tb_cfg cfg;
  tb_ref model;
  int unsigned socket;

  // DOWNWARD
  lock_msg_t from_master[$];  // taken in this cycle, applied after the members' messages
  lock_msg_t down_q[MaxSockets][$];  // taken from the system master, not yet sent on
  lock_msg_t emptied_q[MaxSockets][$];  // down_q as an Init emptied it
  longint emptied_at[MaxSockets];
  bit member_wait[MaxSockets];  // the relay's Init sent, the member's InitAck not yet taken
  bit resend_abort[MaxSockets];  // member restarted while AbortAck was collected
  bit stop_open[MaxSockets];  // StopReq sent on, Resume not yet
  int stop_epoch[MaxSockets];

  // COLLECTION
  bit collecting = 1'b0;
  msg_type_e collect_type;
  int collect_epoch = -1;
  bit answered[MaxSockets];
  lock_msg_t member_ack[MaxSockets];
  int member_ack_epoch[MaxSockets];
  bit abort_taken[int];
  bit flush_after_abort[int];  // Flush taken after the epoch's Abort

  // UPWARD
  int unsigned lockreq_taken[int];  // by requester
  lock_msg_t unlock_taken[$];
  bit init_reported[MaxSockets];  // member's Init taken, its Fault not yet sent
  bit init_report_dropped[MaxSockets];  // pending at the system master's last Init
  bit replay_seen[string];  // member, type and epoch of every replay report
  longint init_answer_due[MaxSockets];  // InitAck owed to a member's Init, -1 for none

  // INIT WAIT
  bit init_owed = 1'b0;
  longint init_taken = -1;
  longint init_acked[MaxSockets];
  bit init_late_reported = 1'b0;

  // UPWARD WINDOW
  // Sequence numbers sent toward the system master and not yet covered by an
  // acknowledgement arriving at the relay's port
  seq_t up_unacked[$];
  seq_t up_last_ack = '0;
  int unsigned up_lockreqs = 0;
  int unsigned up_window_worst = 0;

  int unsigned forwarded = 0;
  int unsigned answers = 0;
  int unsigned faults = 0;
  int unsigned dropped_before_init_ack = 0;

  function new(tb_env env, tb_ref model);
    this.env = env;
    this.cfg = env.cfg;
    this.model = model;
    socket = cfg.relay;
    foreach (member_wait[m]) begin
      member_wait[m] = 1'b0;
      resend_abort[m] = 1'b0;
      stop_open[m] = 1'b0;
      stop_epoch[m] = -1;
      answered[m] = 1'b0;
      member_ack_epoch[m] = -1;
      init_reported[m] = 1'b0;
      init_report_dropped[m] = 1'b0;
      init_answer_due[m] = -1;
      init_acked[m] = -1;
      emptied_at[m] = -1;
    end
  endfunction

  // A member's Init report still pending when the relay takes its master's
  // Init is dropped with its queues, because the relay then starts every member
  // over and answers InitAck for the group. One already sent may still be on
  // its way to the port for a few cycles.
  function void drop_init_report(int unsigned member);
    init_report_dropped[member] = init_reported[member];
    init_reported[member] = 1'b0;
  endfunction

  function bit sent_before_master_init(int unsigned member);
    if (!init_report_dropped[member] || env.cycle > init_taken + RelayForwardSlack) return 1'b0;
    init_report_dropped[member] = 1'b0;
    return 1'b1;
  endfunction

  function void empty_queue(int unsigned member);
    emptied_q[member]  = down_q[member];
    emptied_at[member] = env.cycle;
    down_q[member].delete();
  endfunction

  // A message sent just after its queue was emptied, if it was the queue's head
  function bit sent_from_emptied(int unsigned member, lock_msg_t msg);
    if (emptied_at[member] < 0 || env.cycle > emptied_at[member] + RelayForwardSlack ||
        emptied_q[member].size() == 0 || !same_fields(
            msg, emptied_q[member][0]
        ))
      return 1'b0;
    void'(emptied_q[member].pop_front());
    return 1'b1;
  endfunction

  function string key_of(int unsigned member, msg_type_e mtype, epoch_t epoch);
    return $sformatf("%0d:%0d:%0d", member, mtype, epoch);
  endfunction

  function bit carries_epoch(msg_type_e mtype);
    return !(mtype inside {MsgLockReq, MsgDeny, MsgInit, MsgInitAck});
  endfunction

  // The relay forwards messages unchanged, so a forwarded message may keep the
  // socket of its first sender.
  function bit src_allowed(int unsigned source, int unsigned destination, lock_msg_t msg);
    if (source != socket) return 1'b0;
    if (destination == cfg.master) return cfg.in_group_of(int'(msg.src), socket);
    return int'(msg.src) == cfg.master;
  endfunction

  function void error(string message);
    env.error($sformatf("relay %0d: %s", socket, message));
  endfunction

  // FROM THE SYSTEM MASTER
  // The relay takes the messages of one cycle with every member's before the
  // system master's.
  function void taken(lock_msg_t msg);
    from_master.push_back(msg);
  endfunction

  function void apply_taken(lock_msg_t msg);
    int target;
    case (msg.mtype)
      MsgInit: begin
        init_owed = 1'b1;
        init_taken = env.cycle;
        init_late_reported = 1'b0;
        collecting = 1'b0;
        lockreq_taken.delete();
        for (int m = 0; m < cfg.num_sockets; m++) begin
          empty_queue(m);
          init_acked[m]   = -1;
          resend_abort[m] = 1'b0;
          drop_init_report(m);
          if (cfg.relayed_member(m)) member_wait[m] = 1'b1;
        end
      end
      MsgStopReq, MsgFlush, MsgAbort, MsgResume: begin
        for (int m = 0; m < cfg.num_sockets; m++)
        if (cfg.relayed_member(m)) down_q[m].push_back(msg);
        collecting = msg.mtype != MsgResume;
        collect_epoch = int'(msg.epoch);
        case (msg.mtype)
          MsgStopReq: collect_type = MsgStopAck;
          MsgFlush: collect_type = MsgFlushAck;
          default: collect_type = MsgAbortAck;
        endcase
        if (msg.mtype == MsgFlush && abort_taken.exists(int'(msg.epoch)))
          flush_after_abort[int'(msg.epoch)] = 1'b1;
        if (msg.mtype == MsgAbort) abort_taken[int'(msg.epoch)] = 1'b1;
        if (msg.mtype == MsgStopReq) begin
          abort_taken.delete(int'(msg.epoch));
          flush_after_abort.delete(int'(msg.epoch));
        end
        foreach (answered[m]) answered[m] = 1'b0;
      end
      MsgGrant, MsgDeny: begin
        target = int'(msg.requester) / NumClusters;
        if (!cfg.in_group_of(target, socket))
          error($sformatf(
                "took %s for requester %0d, outside its group", msg.mtype.name(), msg.requester));
        else if (target != socket) down_q[target].push_back(msg);
      end
      MsgInitAck: ;
      default: error($sformatf("took %s from the system master", msg.mtype.name()));
    endcase
  endfunction

  function bit same_fields(lock_msg_t sent, lock_msg_t expected);
    if (sent.mtype != expected.mtype) return 1'b0;
    case (sent.mtype)
      MsgStopReq:
      return sent.epoch == expected.epoch && sent.requester == expected.requester &&
          sent.tenant == expected.tenant && sent.local_limit == expected.local_limit;
      MsgGrant: return sent.epoch == expected.epoch && sent.requester == expected.requester;
      MsgDeny: return sent.requester == expected.requester;
      MsgAbort:
      return sent.epoch == expected.epoch && sent.cause == expected.cause &&
          sent.requester == expected.requester;
      default: return sent.epoch == expected.epoch;
    endcase
  endfunction

  // TO A MEMBER
  function void down_sent(int unsigned member, lock_msg_t msg);
    lock_msg_t expected;
    if (!cfg.relayed_member(member)) begin
      error($sformatf("sent %s to socket %0d, outside its group", msg.mtype.name(), member));
      return;
    end
    if (msg.mtype == MsgInit) begin
      member_wait[member] = 1'b1;
      return;
    end
    if (msg.mtype == MsgInitAck) begin
      init_answer_due[member] = -1;
      return;
    end
    if (sent_from_emptied(member, msg)) begin
      forwarded++;
      track_stop(member, msg);
      return;
    end
    if (member_wait[member]) begin
      error($sformatf(
            "sent %s %0d to member %0d before its InitAck", msg.mtype.name(), msg.epoch, member));
      return;
    end
    if (msg.mtype == MsgAbort && resend_abort[member] && int'(msg.epoch) == collect_epoch) begin
      resend_abort[member] = 1'b0;
      return;
    end
    if (down_q[member].size() == 0) begin
      error($sformatf(
            "sent %s %0d to member %0d, which the system master had not sent it",
            msg.mtype.name(),
            msg.epoch,
            member
            ));
      return;
    end
    expected = down_q[member].pop_front();
    forwarded++;
    if (!same_fields(msg, expected))
      error($sformatf(
            "sent %s %0d (requester %0d) to member %0d, expected %s %0d (requester %0d) next",
            msg.mtype.name(),
            msg.epoch,
            msg.requester,
            member,
            expected.mtype.name(),
            expected.epoch,
            expected.requester
            ));
    track_stop(member, msg);
  endfunction

  function void track_stop(int unsigned member, lock_msg_t msg);
    if (msg.mtype == MsgStopReq) begin
      stop_open[member]  = 1'b1;
      stop_epoch[member] = int'(msg.epoch);
    end
    if (msg.mtype == MsgResume) stop_open[member] = 1'b0;
  endfunction

  // FROM A MEMBER
  function void up_taken(int unsigned member, lock_msg_t msg);
    int epoch;
    epoch = int'(msg.epoch);
    if (!cfg.relayed_member(member)) begin
      error($sformatf("took %s from socket %0d, outside its group", msg.mtype.name(), member));
      return;
    end
    case (msg.mtype)
      MsgInit: begin
        empty_queue(member);
        member_wait[member] = 1'b0;
        if (init_acked[member] < 0) init_acked[member] = env.cycle;
        init_answer_due[member] = env.cycle + RelayAnswerSlack;
        if (!init_owed) init_reported[member] = 1'b1;
        if (collecting && collect_type == MsgAbortAck) begin
          answered[member] = 1'b0;
          resend_abort[member] = 1'b1;
        end
        return;
      end
      MsgInitAck: begin
        member_wait[member] = 1'b0;
        if (init_acked[member] < 0) init_acked[member] = env.cycle;
        return;
      end
      default: ;
    endcase
    if (member_wait[member]) begin
      dropped_before_init_ack++;
      return;
    end
    if (msg.mtype == MsgAbortAck && int'(msg_stuck_socket(msg)) != member)
      error($sformatf(
            "member %0d answered AbortAck %0d naming socket %0d in stuck_socket, not its own",
            member,
            epoch,
            msg_stuck_socket(
                msg
            )
            ));
    case (msg.mtype)
      MsgLockReq: begin
        if (!lockreq_taken.exists(int'(msg.requester))) lockreq_taken[int'(msg.requester)] = 0;
        lockreq_taken[int'(msg.requester)]++;
      end
      MsgUnlock: unlock_taken.push_back(msg);
      MsgStopAck, MsgFlushAck, MsgAbortAck: begin
        if (collecting && epoch == collect_epoch && msg.mtype == collect_type) begin
          answered[member] = 1'b1;
          member_ack[member] = msg;
          member_ack_epoch[member] = epoch;
        end
      end
      default:   error($sformatf("took %s from member %0d", msg.mtype.name(), member));
    endcase
  endfunction

  function void replay_report(int unsigned member, lock_msg_t msg);
    if (carries_epoch(msg.mtype)) replay_seen[key_of(member, msg.mtype, msg.epoch)] = 1'b1;
  endfunction

  // TO THE SYSTEM MASTER
  function void up_sent(lock_msg_t msg);
    int epoch;
    int owner;
    int unsigned member;
    epoch = int'(msg.epoch);
    owner = int'(msg.requester) / NumClusters;
    case (msg.mtype)
      MsgLockReq: begin
        if (!cfg.in_group_of(owner, socket))
          error($sformatf("sent LockReq of requester %0d, outside its group", msg.requester));
        else if (owner != socket) begin
          if (!lockreq_taken.exists(int'(msg.requester)) || lockreq_taken[int'(msg.requester)] == 0)
            error($sformatf("sent LockReq of requester %0d, which it had not taken", msg.requester
                  ));
          else lockreq_taken[int'(msg.requester)]--;
        end
      end
      MsgUnlock: begin
        if (owner != socket) begin
          int found;
          found = -1;
          foreach (unlock_taken[i])
          if (unlock_taken[i].epoch == msg.epoch && unlock_taken[i].requester == msg.requester)
          begin
            found = i;
            break;
          end
          if (found < 0)
            error($sformatf(
                  "sent Unlock %0d of requester %0d, which it had not taken", epoch, msg.requester
                  ));
          else begin
            if (unlock_taken[found].debt != msg.debt)
              error($sformatf(
                    "sent Unlock %0d with debt %0b, taken with %0b",
                    epoch,
                    msg.debt,
                    unlock_taken[found].debt
                    ));
            unlock_taken.delete(found);
          end
        end
      end
      MsgStopAck, MsgFlushAck, MsgAbortAck: begin
        answers++;
        // The flush that follows an abort is answered, so only a StopAck,
        // or a FlushAck before that flush, counts as sent after the Abort.
        if ((msg.mtype == MsgStopAck || (msg.mtype == MsgFlushAck && !flush_after_abort.exists(
                epoch
            ))) && abort_taken.exists(
                epoch
            ))
          error($sformatf("sent %s %0d after it took Abort %0d", msg.mtype.name(), epoch, epoch));
        if (!collecting || collect_epoch != epoch || collect_type != msg.mtype) begin
          error($sformatf("sent %s %0d with no collection of it open", msg.mtype.name(), epoch));
        end else begin
          for (int m = 0; m < cfg.num_sockets; m++)
          if (cfg.relayed_member(m) && !answered[m])
            error($sformatf("sent %s %0d before member %0d answered", msg.mtype.name(), epoch, m));
        end
        collecting = 1'b0;
      end
      MsgFault: begin
        faults++;
        member = int'(msg_fault_socket(msg));
        if (msg_lost_type(msg) == MsgInit) begin
          if (epoch != 0) error($sformatf("sent Fault of Init with epoch %0d", epoch));
          if (sent_before_master_init(member)) return;
          if (init_owed) error("sent Fault while it owed the system master InitAck");
          if (!init_reported[member])
            error($sformatf(
                  "sent Fault of Init for member %0d, whose Init it had not taken or had dropped at the system master's Init",
                  member
                  ));
          init_reported[member] = 1'b0;
        end else if (init_owed) begin
          error("sent Fault while it owed the system master InitAck");
        end else if (!replay_seen.exists(key_of(member, msg_lost_type(msg), msg.epoch))) begin
          msg_type_e lost;
          lost = msg_lost_type(msg);
          error($sformatf(
                "sent Fault of %s %0d for member %0d, with no such replay on the member's link",
                lost.name(),
                epoch,
                member
                ));
        end
      end
      MsgInitAck: if (init_owed) init_answered();
      MsgInit: ;
      default: error($sformatf("sent %s to the system master", msg.mtype.name()));
    endcase
  endfunction

  // INIT WAIT
  function int unsigned init_wait();
    return TailAccesses * AccessLimitMax + model.timer[socket]["TIMER_LINK"];
  endfunction

  function bit members_init_acked();
    for (int m = 0; m < cfg.num_sockets; m++)
    if (cfg.relayed_member(m) && init_acked[m] < 0) return 1'b0;
    return 1'b1;
  endfunction

  // The relay answers once every member has answered, or when its init wait
  // has run from the master's Init.
  function void init_answered();
    init_owed = 1'b0;
    if (!members_init_acked() && env.cycle < init_taken + init_wait())
      error($sformatf(
            "answered the system master's Init %0d cycles into its init wait of %0d, before every member's InitAck",
            env.cycle - init_taken,
            init_wait()
            ));
  endfunction

  // AGGREGATE ABORTACK
  // Committed and debt are the OR over the group, and the stuck agent is the
  // lowest-numbered member's that named one. The relay's own socket is the
  // lowest-numbered member and its answer is not seen, so a stuck agent of
  // that socket is taken on trust.
  function void check_group_abort_ack(int epoch, lock_msg_t msg);
    bit holder_here;
    bit debt_here;
    int first_stuck;
    if (model.stop_time.exists(epoch) && model.restart_of(socket) >= model.stop_time[epoch]) return;
    holder_here = model.epoch_holder.exists(epoch) &&
        cfg.in_group_of(int'(model.epoch_holder[epoch]) / NumClusters, socket);
    if (msg.committed != (holder_here && model.unlock_seen.exists(epoch)))
      error($sformatf(
            "AbortAck %0d says committed %0b, expected %0b",
            epoch,
            msg.committed,
            holder_here && model.unlock_seen.exists(
                epoch
            )
            ));
    debt_here = 1'b0;
    for (int s = 0; s < cfg.num_sockets; s++)
    if (cfg.in_group_of(
            s, socket
        ) && model.debt_socket.exists(
            epoch
        ) && model.debt_socket[epoch][s])
      debt_here = 1'b1;
    if (msg.debt != debt_here)
      error($sformatf("AbortAck %0d carries debt %0b, expected %0b", epoch, msg.debt, debt_here));
    first_stuck = -1;
    for (int m = 0; m < cfg.num_sockets && first_stuck < 0; m++)
    if (cfg.relayed_member(m) && member_ack_epoch[m] == epoch && member_ack[m].stuck_valid)
      first_stuck = m;
    if (first_stuck >= 0 && !msg.stuck_valid)
      error($sformatf(
            "AbortAck %0d names no stuck agent, but member %0d named agent %0d",
            epoch,
            first_stuck,
            member_ack[first_stuck].stuck_agent
            ));
    if (msg.stuck_valid && int'(msg_stuck_socket(msg)) != socket) begin
      if (int'(msg_stuck_socket(msg)) != first_stuck)
        error($sformatf(
              "AbortAck %0d names socket %0d for its stuck agent, expected %0d",
              epoch,
              msg_stuck_socket(
                  msg
              ),
              first_stuck
              ));
      else if (msg.stuck_agent != member_ack[first_stuck].stuck_agent)
        error($sformatf(
              "AbortAck %0d names agent %0d of socket %0d, which named agent %0d",
              epoch,
              msg.stuck_agent,
              first_stuck,
              member_ack[first_stuck].stuck_agent
              ));
    end
  endfunction

  // UPWARD CREDITS
  // A LockReq leaves only while two credits of the upward link stay free, so
  // it may find at most six messages unacknowledged, itself included. Init
  // and InitAck start the window over, and a replay takes no new credit.
  function void upward_sent(link_flit_t flit);
    if (flit.replayed) return;
    if (flit.msg.mtype inside {MsgInit, MsgInitAck}) up_unacked.delete();
    up_unacked.push_back(flit.seq);
    if (flit.msg.mtype != MsgLockReq) return;
    up_lockreqs++;
    if (up_unacked.size() > up_window_worst) up_window_worst = up_unacked.size();
    if (up_unacked.size() > ReplayDepth - RelayKeptCredits)
      error($sformatf(
            "sent LockReq of requester %0d with sequence %0d while %0d messages to the system master were unacknowledged, this one included, leaving %0d of %0d credits (last acknowledgement %0d)",
            flit.msg.requester,
            flit.seq,
            up_unacked.size(),
            int'(ReplayDepth) - int'(up_unacked.size()),
            ReplayDepth,
            up_last_ack
            ));
  endfunction

  // The relay drops what it had in replay when it takes the master's Init.
  function void upward_received(link_flit_t flit);
    if (flit.msg_valid && flit.msg.mtype == MsgInit) up_unacked.delete();
    if (!flit.ack_valid) return;
    up_last_ack = flit.ack;
    for (int i = up_unacked.size() - 1; i >= 0; i--)
    if (seq_t'(flit.ack - up_unacked[i] - 1'b1) < 8'd128) up_unacked.delete(i);
  endfunction

  // Sent flits are taken before the acknowledgements of the same cycle, which
  // the relay has not seen yet when it sends.
  function void watch_upward();
    int port;
    virtual tb_socket_if v;
    if (env.in_reset[socket]) begin
      up_unacked.delete();
      return;
    end
    port = cfg.port_of(socket, cfg.master);
    v = env.vif[socket];
    if (v.link_tx_valid_q[port] && v.link_tx_flit_q[port].msg_valid)
      upward_sent(v.link_tx_flit_q[port]);
    if (v.link_rx_valid[port]) upward_received(env.drive_link_rx[socket][port]);
  endfunction

  // RESETS
  // The relay's new copy sends Init to every member and starts over.
  function void socket_reset(int unsigned reset_socket);
    if (reset_socket != socket) return;
    init_owed  = 1'b0;
    collecting = 1'b0;
    from_master.delete();
    lockreq_taken.delete();
    unlock_taken.delete();
    abort_taken.delete();
    flush_after_abort.delete();
    for (int m = 0; m < cfg.num_sockets; m++) begin
      down_q[m].delete();
      resend_abort[m] = 1'b0;
      init_reported[m] = 1'b0;
      init_report_dropped[m] = 1'b0;
      init_answer_due[m] = -1;
      if (cfg.relayed_member(m)) member_wait[m] = 1'b1;
    end
  endfunction

  function void step();
    foreach (from_master[i]) apply_taken(from_master[i]);
    from_master.delete();
    watch_upward();
    for (int m = 0; m < cfg.num_sockets; m++)
    if (init_answer_due[m] >= 0 && env.cycle > init_answer_due[m] && !env.in_reset[socket]) begin
      error($sformatf("did not answer the Init of member %0d within %0d cycles", m, RelayAnswerSlack
            ));
      init_answer_due[m] = -1;
    end
    if (init_owed && !init_late_reported && !env.in_reset[socket] &&
        env.cycle > init_taken + init_wait() + RelayInitSlack) begin
      init_late_reported = 1'b1;
      error($sformatf(
            "owed the system master InitAck %0d cycles after its Init, past the init wait of %0d",
            env.cycle - init_taken,
            init_wait()
            ));
    end
  endfunction

  function void final_check();
    for (int m = 0; m < cfg.num_sockets; m++) begin
      if (!cfg.relayed_member(m)) continue;
      if (stop_open[m])
        error($sformatf("StopReq %0d to member %0d never ended in Resume", stop_epoch[m], m));
      if (down_q[m].size() != 0)
        error($sformatf(
              "never sent on %0d messages for member %0d, the first %s %0d",
              down_q[m].size(),
              m,
              down_q[m][0].mtype.name(),
              down_q[m][0].epoch
              ));
      if (init_reported[m]) error($sformatf("never reported the Init of member %0d", m));
    end
    if (init_owed) error("never answered the system master's Init");
    $display(
        "[%0d] relay %0d: %0d messages sent on, %0d answers for the group, %0d Faults, %0d member messages dropped before InitAck, %0d LockReq sent up with at most %0d unacknowledged",
        env.cycle, socket, forwarded, answers, faults, dropped_before_init_ack, up_lockreqs,
        up_window_worst);
  endfunction
endclass

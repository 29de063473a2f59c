// MESSAGES
function automatic lock_msg_t lock_message(msg_type_e mtype, int src, epoch_t e);
  lock_msg_t msg;
  msg = '0;
  msg.mtype = mtype;
  msg.src = socket_t'(src);
  msg.epoch = e;
  return msg;
endfunction

function automatic requester_t member_requester(int s, int cluster);
  return requester_of(socket_t'(s), cluster_t'(cluster));
endfunction

function automatic lock_msg_t stop_req(epoch_t e, requester_t holder);
  lock_msg_t msg;
  msg = lock_message(MsgStopReq, master, e);
  msg.requester = holder;
  msg.tenant = tenant_t'($urandom);
  msg.local_limit = timer_t'($urandom);
  return msg;
endfunction

function automatic lock_msg_t grant(epoch_t e, requester_t requester);
  lock_msg_t msg;
  msg = lock_message(MsgGrant, master, e);
  msg.requester = requester;
  return msg;
endfunction

function automatic lock_msg_t deny(requester_t requester);
  lock_msg_t msg;
  msg = lock_message(MsgDeny, master, '0);
  msg.requester = requester;
  msg.tenant = tenant_t'($urandom);
  return msg;
endfunction

function automatic lock_msg_t abort(epoch_t e, abort_cause_e cause, requester_t holder);
  lock_msg_t msg;
  msg = lock_message(MsgAbort, master, e);
  msg.cause = cause;
  msg.requester = holder;
  return msg;
endfunction

function automatic lock_msg_t lock_req(int s, int cluster);
  lock_msg_t msg;
  msg = lock_message(MsgLockReq, s, '0);
  msg.requester = member_requester(s, cluster);
  msg.tenant = tenant_t'($urandom);
  msg.lclass = lock_class_e'($urandom % NumLockClasses);
  return msg;
endfunction

function automatic lock_msg_t unlock(int s, epoch_t e, requester_t requester, bit debt);
  lock_msg_t msg;
  msg = lock_message(MsgUnlock, s, e);
  msg.requester = requester;
  msg.debt = debt;
  return msg;
endfunction

function automatic lock_msg_t abort_ack(int s, epoch_t e, bit committed, bit debt, bit stuck,
                                        int agent);
  lock_msg_t msg;
  msg = lock_message(MsgAbortAck, s, e);
  msg.committed = committed;
  msg.debt = debt;
  msg.stuck_valid = stuck;
  msg.stuck_agent = stuck ? agent_t'(agent) : '0;
  return msg_set_stuck_socket(msg, socket_t'(s));
endfunction

function automatic void send(int s, lock_msg_t msg);
  rx_outbox[s].push_back('{msg, 1'b0});
endfunction

// Delivered as a replay, with the messenger's queued report of it some cycles later
function automatic void send_replayed(int s, lock_msg_t msg);
  rx_outbox[s].push_back('{msg, 1'b1});
endfunction

// A master message that changes the collection never shares its cycle with a
// member's message, because the order of same-cycle arrivals is left open.
task automatic wait_members_quiet();
  bit busy;
  do begin
    busy = 1'b0;
    for (int s = 0; s < int'(NumSockets); s++)
    if (s != int'(master) && rx_outbox[s].size() != 0) busy = 1'b1;
    if (busy) cycles(1);
  end while (busy);
  cycles(1);
endtask

task automatic master_says(lock_msg_t msg);
  wait_members_quiet();
  send(master, msg);
  while (rx_outbox[master].size() != 0) cycles(1);
  cycles(1);
endtask

// The messenger starts a replay round toward socket s, whose oldest message is
// mtype of epoch e, and reports it again from its queue later
function automatic void round_start(int s, msg_type_e mtype, epoch_t e);
  round_outbox[s].push_back('{socket_t'(s), mtype, e});
endfunction

// SCENARIO HELPERS
task automatic cycles(int unsigned count);
  repeat (count) @(negedge clk);
endtask

function automatic int member_other_than(int avoid);
  int list [$];
  int pick;
  member_list(list);
  do pick = list[$urandom%list.size()]; while (pick == avoid || pick == int'(own));
  return pick;
endfunction

function automatic void shuffle(ref int list[$]);
  int j;
  int keep;
  for (int i = list.size() - 1; i > 0; i--) begin
    j = $urandom % (i + 1);
    keep = list[i];
    list[i] = list[j];
    list[j] = keep;
  end
endfunction

function automatic bit model_idle();
  for (int s = 0; s < int'(NumSockets); s++) begin
    foreach (down_q[s][i]) if (!down_q[s][i].optional) return 1'b0;
    if (rx_outbox[s].size() != 0 || round_outbox[s].size() != 0) return 1'b0;
  end
  foreach (lockreq_q[i]) if (!lockreq_q[i].optional) return 1'b0;
  foreach (answer_q[i]) if (!answer_q[i].optional) return 1'b0;
  return report_outbox.size() == 0 && !offer_held;
endfunction

task automatic settle();
  int unsigned waited;
  waited = 0;
  while (!model_idle()) begin
    cycles(1);
    if (++waited > DrainBound) begin
      fail($sformatf(
           "queues never drained: %0d LockReq and %0d upward due, members waiting %b",
           lockreq_q.size(),
           answer_q.size(),
           waiting_mask()
           ));
      return;
    end
  end
  cycles(12);
  check_events();
endtask

// Members answer the Init of the relay's new copy, and the master its own
longint unsigned initack_due[MaxSockets];
bit initack_hold[MaxSockets];

task automatic bring_up();
  int list[$];
  member_list(list);
  link_up_now[master] = 1'b1;
  send(master, lock_message(MsgInitAck, master, '0));
  foreach (list[i]) begin
    if (list[i] == int'(own)) continue;
    link_up_now[list[i]] = 1'b1;
    send(list[i], lock_message(MsgInitAck, list[i], '0));
  end
  cycles(6);
endtask

// The messenger starts a member's link over, and the member answers later
function automatic void restarted(int s);
  link_up_now[s] = 1'b0;
  clear_link(s);
  initack_due[s] = initack_hold[s] ? Never : cycle + urange(4, 60);
endfunction

function automatic void answer_init(int s);
  initack_hold[s] = 1'b0;
  initack_due[s]  = cycle;
endfunction

function automatic void messenger_step();
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (initack_due[s] > cycle) continue;
    initack_due[s] = Never;
    link_up_now[s] = 1'b1;
    send(s, lock_message(MsgInitAck, s, '0));
  end
endfunction

function automatic void link_down(int s);
  link_up_now[s] = 1'b0;
  clear_link(s);
endfunction

task automatic wait_release();
  int unsigned waited;
  waited = 0;
  while (owe || hold_init_ack) begin
    cycles(1);
    if (++waited > 2 * InitWaitBase + 4 * timers.link_timeout) begin
      fail("the relay never released its InitAck");
      return;
    end
  end
endtask

// RANDOM AGENTS
// Members answer what reaches them, and the master runs epochs from what
// reaches it. They only feed the relay, the model checks it.
typedef struct {
  lock_msg_t       msg;
  longint unsigned due;
} todo_t;

typedef enum int {
  MasterIdle,
  MasterStop,
  MasterHold,
  MasterFlush,
  MasterAbort,
  MasterAbortFlush,
  MasterInit
} master_phase_e;

todo_t member_todo[MaxSockets][$];
bit requester_busy[NumRequesters];
bit stop_open[MaxSockets];
epoch_t stop_epoch[MaxSockets];
master_phase_e master_phase = MasterIdle;
epoch_t master_epoch = '0;
requester_t master_holder;
longint unsigned master_since = 0;
bit master_answered = 1'b0;
bit master_unlocked = 1'b0;
bit master_debt = 1'b0;
requester_t master_requests[$];
longint unsigned quiet_until = 0;  // no member acknowledgement last_offer then
longint unsigned calm_until = 0;  // no member message and no master message last_offer then
int master_inits = 0;
int member_inits = 0;
int link_downs = 0;
int relay_resets = 0;
bit stimulus_on = 1'b0;

function automatic void agents_reset();
  for (int s = 0; s < int'(MaxSockets); s++) begin
    member_todo[s].delete();
    rx_outbox[s].delete();
    round_outbox[s].delete();
    stop_open[s] = 1'b0;
  end
  report_outbox.delete();
  for (int r = 0; r < int'(NumRequesters); r++) requester_busy[r] = 1'b0;
  master_requests.delete();
endfunction

function automatic void schedule(int s, lock_msg_t msg, int unsigned low, int unsigned high);
  member_todo[s].push_back('{msg, cycle + urange(low, high)});
endfunction

function automatic void member_delivered(int d, lock_msg_t msg);
  case (msg.mtype)
    MsgStopReq: begin
      stop_open[d]  = 1'b1;
      stop_epoch[d] = msg.epoch;
      schedule(d, lock_message(MsgStopAck, d, msg.epoch), 2, 80);
    end
    MsgFlush:  schedule(d, lock_message(MsgFlushAck, d, msg.epoch), 2, 80);
    MsgAbort: begin
      schedule(d, abort_ack(
               d,
               msg.epoch,
               socket_of(
                   msg.requester
               ) == socket_t'(d) && chance(
                   40
               ),
               chance(
                   25
               ),
               chance(
                   25
               ),
               $urandom % NumStopAgents
               ), 2, 80);
      if (stop_open[d] && stop_epoch[d] == msg.epoch && chance(40))
        schedule(d, lock_message(MsgStopAck, d, msg.epoch), 60, 120);
    end
    MsgGrant:  schedule(d, unlock(d, msg.epoch, msg.requester, chance(30)), 4, 60);
    MsgDeny:   requester_busy[msg.requester] = 1'b0;
    MsgResume: stop_open[d] = 1'b0;
    default:   ;
  endcase
endfunction

function automatic void master_seen(lock_msg_t msg);
  case (msg.mtype)
    MsgLockReq: master_requests.push_back(msg.requester);
    MsgStopAck, MsgFlushAck, MsgAbortAck: begin
      if (msg.epoch == master_epoch) begin
        master_answered = 1'b1;
        master_debt |= msg.mtype == MsgAbortAck && msg.debt;
      end
    end
    MsgUnlock: begin
      if (msg.epoch == master_epoch) begin
        master_unlocked = 1'b1;
        master_debt |= msg.debt;
      end
      requester_busy[msg.requester] = 1'b0;
    end
    default: ;
  endcase
endfunction

function automatic int down_backlog();
  int most = 0;
  for (int s = 0; s < int'(NumSockets); s++)
  if (member_mask[s] && down_q[s].size() > most) most = down_q[s].size();
  return most;
endfunction

function automatic void master_phase_to(master_phase_e phase);
  master_phase = phase;
  master_since = cycle;
  master_answered = 1'b0;
endfunction

function automatic void master_send(lock_msg_t msg);
  if (msg.mtype != MsgInit && permille(20)) send_replayed(master, msg);
  else send(master, msg);
  if (msg.mtype == MsgInit) quiet_until = cycle + 2;
endfunction

// Some of a member's messages arrive as replays
function automatic void member_send(int s, lock_msg_t msg);
  if (s != int'(own) && permille(40)) send_replayed(s, msg);
  else send(s, msg);
endfunction

function automatic void master_abort(abort_cause_e cause);
  master_send(abort(master_epoch, cause, master_holder));
  master_phase_to(MasterAbort);
  master_debt = 1'b0;
endfunction

function automatic void master_resume();
  master_send(lock_message(MsgResume, master, master_epoch));
  master_phase_to(MasterIdle);
endfunction

function automatic requester_t random_member_requester();
  int list[$];
  member_list(list);
  return member_requester(list[$urandom%list.size()], $urandom % NumClusters);
endfunction

function automatic void master_act();
  longint unsigned elapsed;
  int pick;
  if (rx_outbox[master].size() != 0 || down_backlog() > int'(GroupDownDepth) - 6) return;
  if (cycle <= calm_until) return;
  elapsed = cycle - master_since;
  case (master_phase)
    MasterIdle: begin
      if (!stimulus_on) return;
      if (master_requests.size() > 0 && permille(15)) begin
        pick = $urandom % master_requests.size();
        requester_busy[master_requests[pick]] = 1'b0;
        master_send(deny(master_requests[pick]));
        master_requests.delete(pick);
      end else if ((master_requests.size() > 0 && chance(6)) || permille(3)) begin
        if (master_requests.size() > 0) begin
          pick = $urandom % master_requests.size();
          master_holder = master_requests[pick];
          master_requests.delete(pick);
        end else begin
          master_holder = random_member_requester();
        end
        master_epoch++;
        master_unlocked = 1'b0;
        master_debt = 1'b0;
        master_send(stop_req(master_epoch, master_holder));
        master_phase_to(MasterStop);
      end
    end
    MasterStop: begin
      if (master_answered) begin
        master_send(grant(master_epoch, master_holder));
        master_phase_to(MasterHold);
      end else if (elapsed > 400 || permille(2)) begin
        master_abort(CauseStopTimeout);
      end
    end
    MasterHold: begin
      if (master_unlocked) begin
        if (master_debt) begin
          master_send(lock_message(MsgFlush, master, master_epoch));
          master_phase_to(MasterFlush);
        end else begin
          master_resume();
        end
      end else if (elapsed > 400 || permille(2)) begin
        master_abort(CauseHoldTimeout);
      end
    end
    MasterFlush: begin
      if (master_answered) master_resume();
      else if (elapsed > 400) master_abort(CauseFlushTimeout);
    end
    MasterAbort: begin
      if (master_answered && master_debt) begin
        master_send(lock_message(MsgFlush, master, master_epoch));
        master_phase_to(MasterAbortFlush);
      end else if (master_answered || elapsed > 700) begin
        master_resume();
      end
    end
    MasterAbortFlush: if (master_answered || elapsed > 400) master_resume();
    MasterInit: if (!owe && !hold_init_ack && elapsed > 20) master_resume();
    default: ;
  endcase
endfunction

function automatic bit member_may_send(int s, lock_msg_t msg);
  if (waiting[s] || cycle <= calm_until) return 1'b0;

  // The cycle in which the own socket's answer counts is left open
  if (s == int'(own) && (cycle < quiet_until + 2 || cycle < own_answer_step + 4)) return 1'b0;
  if (msg.mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck} && cycle <= quiet_until) return 1'b0;
  return 1'b1;
endfunction

function automatic void members_act();
  int list[$];
  int cluster;
  requester_t requester;
  lock_msg_t msg;
  member_list(list);
  foreach (list[k]) begin
    automatic int s = list[k];
    if (rx_outbox[s].size() != 0) continue;
    foreach (member_todo[s][i]) begin
      if (member_todo[s][i].due > cycle || !member_may_send(s, member_todo[s][i].msg)) continue;
      member_send(s, member_todo[s][i].msg);
      member_todo[s].delete(i);
      break;
    end
    if (rx_outbox[s].size() != 0 || !stimulus_on || !member_may_send(
            s, lock_message(MsgLockReq, s, '0)
        ))
      continue;
    if (chance(2)) begin
      cluster   = $urandom % NumClusters;
      requester = member_requester(s, cluster);
      if (!requester_busy[requester]) begin
        requester_busy[requester] = 1'b1;
        member_send(s, lock_req(s, cluster));
      end
    end else if (permille(3) && cycle > quiet_until) begin
      msg = lock_message(msg_type_e'(MsgStopAck + 2 * ($urandom % 4)), s,
                         master_epoch + epoch_t'(urange(1, 3)));
      if (msg.mtype == MsgUnlock) msg.mtype = MsgStopAck;
      if (msg.mtype == MsgAbortAck) msg = abort_ack(s, msg.epoch, 1'b0, chance(50), 1'b0, 0);
      member_send(s, msg);
    end
  end
endfunction

// Rare events keep clear of the cycles in which the master changes phase,
// because the order of same-cycle arrivals is left open.
function automatic void faults_act();
  int s;
  bit calm;
  calm = stimulus_on && !owe && cycle > quiet_until + 4 && rx_outbox[master].size() == 0 &&
      (!released || cycle > release_step + 8);
  if (!calm) return;
  s = member_other_than(-1);
  if (permille(4)) begin
    round_start(s, msg_type_e'($urandom % 13), epoch_t'($urandom));
  end else if (permille(1)) begin
    round_start(master, msg_type_e'($urandom % 13), epoch_t'($urandom));
  end else if (permille(1) && !waiting[s] && link_up_now[s] && rx_outbox[s].size() == 0) begin
    member_todo[s].delete();
    clear_link(s);
    send(s, lock_message(MsgInit, s, '0));
    member_inits++;
    calm_until = cycle + 3;
  end
endfunction

function automatic void agents_step();
  master_act();
  faults_act();
  members_act();
  if (!exec_idle_now && permille(20)) exec_idle_now = 1'b1;
  else if (exec_idle_now && permille(2)) exec_idle_now = 1'b0;
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (drain_stall[s] && permille(10)) drain_stall[s] = 1'b0;
    else if (!drain_stall[s] && permille(2) && stimulus_on) drain_stall[s] = 1'b1;
    if (ack_stall[s] && permille(10)) ack_stall[s] = 1'b0;
    else if (!ack_stall[s] && permille(2) && stimulus_on) ack_stall[s] = 1'b1;
  end
endfunction

// A member's link goes down and its peer's restart is reported in the next cycle
task automatic member_link_down(int s);
  @(negedge clk);
  calm_until = Never;
  member_todo[s].delete();
  link_down(s);
  cycles(1);
  send(s, lock_message(MsgInit, s, '0));
  calm_until = cycle + 3;
  link_downs++;
endtask

task automatic master_restart(bit by_link_down);
  @(negedge clk);
  clear_link(master);
  if (by_link_down) begin
    link_down(master);
    cycles(1);
  end
  master_requests.delete();
  for (int r = 0; r < int'(NumRequesters); r++) requester_busy[r] = 1'b0;
  master_send(lock_message(MsgInit, master, '0));
  calm_until = cycle + 3;
  master_phase_to(MasterInit);
  master_inits++;
endtask

task automatic random_faults();
  int s;
  repeat (6) begin
    cycles(urange(3000, 7000));
    while (owe || cycle <= quiet_until + 4 || rx_outbox[master].size() != 0) cycles(1);
    case ($urandom % 3)
      0: begin
        s = member_other_than(-1);
        if (!waiting[s]) member_link_down(s);
        cycles(urange(40, 300));
        link_up_now[s] = 1'b1;
      end
      1: master_restart(1'b0);
      default: begin
        master_restart(1'b1);
        wait_release();
        link_up_now[master] = 1'b1;
      end
    endcase
  end
endtask

// The relay's copy restarts, and the master aborts or resumes afterwards
task automatic relay_reset();
  @(negedge clk);
  rst_n = 1'b0;
  link_up_now = '0;
  cycles(4);
  rst_n = 1'b1;
  relay_resets++;
  cycles(urange(5, 40));
  bring_up();
  if (master_phase == MasterIdle) master_resume();
  else master_abort(CausePeerRestart);
endtask

// DIRECTED TESTS
epoch_t test_epoch = '0;

task automatic quiet_setup();
  quiet = 1'b1;
  strict_forward = 1'b1;
  ready_pct = 100;
  for (int s = 0; s < int'(MaxSockets); s++) drain_pct[s] = 100;
  ack_low  = 1;
  ack_high = 2;
endtask

task automatic test_broadcast();
  msg_type_e kinds[4] = '{MsgStopReq, MsgFlush, MsgAbort, MsgResume};
  quiet_setup();
  for (int round = 0; round < 10; round++) begin
    test_epoch++;
    foreach (kinds[k]) begin
      if (kinds[k] == MsgStopReq) send(master, stop_req(test_epoch, random_member_requester()));
      else if (kinds[k] == MsgAbort)
        send(master, abort(test_epoch, abort_cause_e'(urange(1, 7)), random_member_requester()));
      else send(master, lock_message(kinds[k], master, test_epoch));
      if (round % 2 == 0) cycles(urange(2, 5));
    end
    while (bcast_due > cycle) cycles(1);
    cycles(3);
  end
  settle();
endtask

task automatic test_grant();
  int list[$];
  quiet_setup();
  strict_forward = 1'b0;
  member_list(list);
  for (int round = 0; round < 20; round++) begin
    test_epoch++;
    foreach (list[i]) begin
      if (chance(50)) send(master, grant(test_epoch, member_requester(list[i], $urandom % 16)));
      else send(master, deny(member_requester(list[i], $urandom % 16)));
      if (round % 3 == 0) cycles(urange(1, 4));
    end
    cycles(urange(4, 12));
  end
  settle();
endtask

task automatic test_upward();
  int list[$];
  int cluster[MaxSockets];
  quiet_setup();
  member_list(list);
  foreach (list[i]) cluster[list[i]] = 0;
  for (int round = 0; round < 12; round++) begin
    test_epoch++;
    foreach (list[i]) begin
      send(list[i], lock_req(list[i], cluster[list[i]]));
      cluster[list[i]] = (cluster[list[i]] + 1) % NumClusters;
      if (round % 2 == 1) cycles(1);
    end
    send(list[0], unlock(list[0], test_epoch, member_requester(list[0], 3), chance(50)));
    cycles(urange(1, 8));
  end
  settle();
endtask

task automatic answer_all(msg_type_e mtype, epoch_t e, int skip);
  int list[$];
  member_list(list);
  shuffle(list);
  foreach (list[i]) begin
    if (list[i] == skip) continue;
    if (mtype == MsgAbortAck)
      send(list[i], abort_ack(list[i], e, chance(20), chance(30), chance(40), $urandom % 24));
    else send(list[i], lock_message(mtype, list[i], e));
    if (chance(60)) cycles(urange(1, 6));
  end
endtask

task automatic test_collect();
  quiet_setup();
  strict_forward = 1'b0;
  for (int round = 0; round < 24; round++) begin
    int path;
    int late;
    test_epoch++;
    path = round % 4;
    master_says(stop_req(test_epoch, random_member_requester()));
    cycles(3);
    if (path == 3) begin
      // The last StopAck in the cycle of the Abort still completes the stop
      late = member_other_than(-1);
      answer_all(MsgStopAck, test_epoch, late);
      wait_members_quiet();
      send(late, lock_message(MsgStopAck, late, test_epoch));
      send(master, abort(test_epoch, CauseHoldTimeout, random_member_requester()));
      cycles(3);
      answer_all(MsgAbortAck, test_epoch, -1);
      cycles(8);
    end else begin
      answer_all(MsgStopAck, test_epoch, -1);
      cycles(8);
      if (answers_sent == 0) fail("no StopAck answered");
    end
    if (path == 1) begin
      master_says(lock_message(MsgFlush, master, test_epoch));
      cycles(3);
      answer_all(MsgFlushAck, test_epoch, -1);
    end else if (path == 2) begin
      master_says(abort(test_epoch, CauseHoldTimeout, random_member_requester()));
      cycles(3);
      answer_all(MsgAbortAck, test_epoch, -1);
      cycles(8);
      master_says(lock_message(MsgFlush, master, test_epoch));
      cycles(3);
      answer_all(MsgFlushAck, test_epoch, -1);
    end
    cycles(8);
    master_says(lock_message(MsgResume, master, test_epoch));
    cycles(6);
  end
  settle();
  if (answers_sent != 48) fail($sformatf("%0d answers sent, expected 48", answers_sent));
endtask

task automatic test_stale();
  int list[$];
  int s;
  quiet_setup();
  strict_forward = 1'b0;
  member_list(list);
  for (int round = 0; round < 8; round++) begin
    test_epoch++;
    master_says(stop_req(test_epoch, random_member_requester()));
    cycles(3);

    // Other epochs and other kinds during the stop
    foreach (list[i]) begin
      send(list[i], lock_message(MsgStopAck, list[i], test_epoch - 1));
      cycles(1);
      send(list[i], lock_message(MsgFlushAck, list[i], test_epoch + 1));
      cycles(1);
      send(list[i], abort_ack(list[i], test_epoch + 2, 1'b1, 1'b1, 1'b1, 3));
      cycles(1);
    end
    s = list[$urandom%list.size()];
    send(s, lock_message(MsgFlushAck, s, test_epoch));
    cycles(2);
    send(s, abort_ack(s, test_epoch, 1'b1, 1'b0, 1'b0, 0));
    cycles(2);

    // Part of the group stops, then the abort
    answer_all(MsgStopAck, test_epoch, list[0]);
    cycles(4);
    master_says(abort(test_epoch, CauseStopTimeout, random_member_requester()));
    cycles(3);
    send(list[0], abort_ack(list[0], test_epoch, 1'b0, 1'b0, 1'b1, 7));
    cycles(1);
    send(list[0], lock_message(MsgStopAck, list[0], test_epoch));
    cycles(1);
    foreach (list[i]) begin
      send(list[i], lock_message(MsgStopAck, list[i], test_epoch ^ 8'h80));
      cycles(1);
    end
    answer_all(MsgAbortAck, test_epoch, list[0]);
    cycles(6);

    // After the answer, late StopAck and FlushAck of the aborted epoch
    foreach (list[i]) begin
      send(list[i], lock_message(round % 2 ? MsgStopAck : MsgFlushAck, list[i], test_epoch));
      cycles(1);
    end
    cycles(4);

    // The flush after the abort collects FlushAck of the same epoch
    if (round % 2 == 0) begin
      master_says(lock_message(MsgFlush, master, test_epoch));
      cycles(3);
      send(list[0], lock_message(MsgStopAck, list[0], test_epoch));
      cycles(1);
      answer_all(MsgFlushAck, test_epoch, -1);
      cycles(6);
    end
    master_says(lock_message(MsgResume, master, test_epoch));
    cycles(3);
    foreach (list[i]) send(list[i], lock_message(MsgStopAck, list[i], test_epoch + 5));
    cycles(6);
  end
  settle();
  if (ev_required[EvStale] < 8 * 4) fail("too few stale acknowledgements were made");
endtask

task automatic test_room();
  int list[$];
  int lockreqs_before;
  member_list(list);
  ready_pct = 100;
  drain_pct[master] = 100;
  ack_stall[master] = 1'b1;

  // Six LockReqs take the credits down to the two kept free
  for (int c = 0; c < 4; c++) foreach (list[i]) send(list[i], lock_req(list[i], 4 * c + i));
  cycles(40);
  if (lockreqs_sent != ReplayDepth - 2)
    fail($sformatf(
         "%0d LockReqs sent on a window of %0d without acknowledgements, expected %0d",
         lockreqs_sent,
         ReplayDepth,
         ReplayDepth - 2
         ));

  // The acknowledgements still pass
  test_epoch++;
  master_says(stop_req(test_epoch, random_member_requester()));
  cycles(3);
  answer_all(MsgStopAck, test_epoch, -1);
  cycles(12);
  if (answers_sent != 1 || free_credits(master) != 1)
    fail("the StopAck did not take one of the kept credits");
  send(list[0], unlock(list[0], test_epoch, member_requester(list[0], 0), 1'b0));
  cycles(12);
  if (unlocks_sent != 1 || free_credits(master) != 0)
    fail("the Unlock did not take the last kept credit");

  // One credit returns, and only the Fault takes it
  @(negedge clk);
  acknowledge(master, 1);
  lockreqs_before = lockreqs_sent;
  cycles(20);
  if (lockreqs_sent != lockreqs_before) fail("LockReq sent with one credit free");
  round_start(member_other_than(-1), MsgGrant, test_epoch);
  cycles(20);
  if (faults_sent != 1 || free_credits(master) != 0 || lockreqs_sent != lockreqs_before)
    fail("a returned credit did not go to the Fault alone");

  // Two free credits hold the LockReqs back, and a third lets one leave
  @(negedge clk);
  acknowledge(master, 2);
  cycles(20);
  if (lockreqs_sent != lockreqs_before) fail("LockReq sent with two credits free");
  @(negedge clk);
  acknowledge(master, 1);
  cycles(20);
  if (lockreqs_sent != lockreqs_before + 1)
    fail($sformatf(
         "%0d LockReqs sent once three credits were free, expected 1",
         lockreqs_sent - lockreqs_before
         ));
  ack_stall[master] = 1'b0;
  master_says(lock_message(MsgResume, master, test_epoch));
  settle();
endtask

task automatic test_ack_first();
  int list[$];
  member_list(list);
  ready_pct = 80;
  drain_pct[master] = 25;
  for (int round = 0; round < 12; round++) begin
    test_epoch++;
    for (int c = 0; c < 16; c += 2)
    foreach (list[i]) send(list[i], lock_req(list[i], c + round % 2));
    cycles(urange(2, 10));
    master_says(stop_req(test_epoch, random_member_requester()));
    cycles(3);
    answer_all(MsgStopAck, test_epoch, -1);
    round_start(member_other_than(-1), MsgStopReq, test_epoch);
    send(list[0], unlock(list[0], test_epoch, member_requester(list[0], 1), 1'b1));
    cycles(urange(1, 4));
    master_says(lock_message(MsgFlush, master, test_epoch));
    cycles(3);
    answer_all(MsgFlushAck, test_epoch, -1);
    cycles(urange(5, 20));
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (acks_past_lockreqs < 12)
    fail($sformatf("only %0d acknowledgements left while LockReqs waited", acks_past_lockreqs));
endtask

task automatic test_unlock_order();
  int list[$];
  int m;
  member_list(list);
  ready_pct = 100;
  for (int round = 0; round < 6; round++) begin
    m = list[$urandom%list.size()];
    test_epoch++;
    drain_stall[master] = 1'b1;
    occupancy[master]   = SendDepth;
    master_says(stop_req(test_epoch, member_requester(m, 2)));
    cycles(3);
    if (round % 2 == 0) begin
      answer_all(MsgStopAck, test_epoch, m);
      cycles(3);
      send(m, unlock(m, test_epoch, member_requester(m, 2), 1'b1));
      cycles(round % 4 == 0 ? 1 : 3);
      send(m, lock_message(MsgStopAck, m, test_epoch));
    end else begin
      answer_all(MsgStopAck, test_epoch, -1);
      cycles(4);
      master_says(abort(test_epoch, CauseHoldTimeout, member_requester(m, 2)));
      cycles(3);
      answer_all(MsgAbortAck, test_epoch, m);
      cycles(3);
      send(m, unlock(m, test_epoch, member_requester(m, 2), 1'b0));
      cycles(1);
      send(m, abort_ack(m, test_epoch, 1'b1, 1'b0, 1'b0, 0));
    end
    cycles(10);

    // Entries free one at a time
    repeat (4) begin
      @(negedge clk);
      if (occupancy[master] > 0) occupancy[master]--;
      cycles(6);
    end
    drain_stall[master] = 1'b0;
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (unlocks_sent != 6 || answers_sent < 6) fail("Unlocks or answers missing");
endtask

task automatic test_depth();
  int d;
  int sent;
  msg_type_e kinds[4] = '{MsgStopReq, MsgAbort, MsgFlush, MsgResume};
  ready_pct = 100;
  for (int s = 0; s < int'(MaxSockets); s++) drain_pct[s] = 60;
  d = member_other_than(-1);
  drain_stall[d] = 1'b1;

  // 16 Denies and 12 broadcasts: 4 in the send queue, 24 in the member's queue
  sent = 0;
  for (int k = 0; k < 28; k++) begin
    if (k % 7 == 3 || k % 7 == 6 || k >= 22) begin
      if (sent % 4 == 0) test_epoch++;
      if (kinds[sent%4] == MsgStopReq) send(master, stop_req(test_epoch, member_requester(d, 0)));
      else if (kinds[sent%4] == MsgAbort)
        send(master, abort(test_epoch, CauseStopTimeout, member_requester(d, 0)));
      else send(master, lock_message(kinds[sent%4], master, test_epoch));
      sent++;
    end else begin
      send(master, deny(member_requester(d, k - sent)));
    end
  end
  cycles(300);
  if (down_q[d].size() != int'(GroupDownDepth) || occupancy[d] != SendDepth)
    fail($sformatf(
         "%0d messages wait for socket %0d and %0d in its send queue, expected %0d and %0d",
         down_q[d].size(),
         d,
         occupancy[d],
         GroupDownDepth,
         SendDepth
         ));
  drain_stall[d] = 1'b0;
  settle();
endtask

task automatic test_member_init();
  int list[$];
  int d;
  int low;
  member_list(list);
  ready_pct = 90;
  low = -1;
  foreach (list[i]) if (list[i] != int'(own) && low < 0) low = list[i];

  // A restart while idle
  d = member_other_than(-1);
  send(d, lock_message(MsgInit, d, '0));
  cycles(20);
  if (faults_sent != 1) fail("no Fault(Init) for a member's restart");

  // A restart during the abort clears the member's answer. The own socket
  // answers last, so the collection is still open at the restart.
  for (int round = 0; round < 4; round++) begin
    test_epoch++;
    master_says(stop_req(test_epoch, member_requester(low, 1)));
    cycles(3);
    master_says(abort(test_epoch, CauseStopTimeout, member_requester(low, 1)));
    cycles(4);
    send(low, abort_ack(low, test_epoch, 1'b0, 1'b1, 1'b1, 5 + round));
    cycles(3);
    foreach (list[i]) begin
      if (list[i] == low || list[i] == int'(own)) continue;
      send(list[i], abort_ack(list[i], test_epoch, 1'b0, 1'b0, round % 2 == 1, 20 - round));
      cycles(1);
    end
    send(low, lock_message(MsgInit, low, '0));
    cycles(20);
    send(low, abort_ack(low, test_epoch, 1'b0, 1'b0, 1'b0, 0));
    cycles(2);
    send(own, abort_ack(own, test_epoch, 1'b0, 1'b0, 1'b0, 0));
    cycles(20);
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end

  // Messages waiting for the member stay queued across its restart
  drain_stall[d] = 1'b1;
  for (int c = 0; c < 10; c++) send(master, deny(member_requester(d, c)));
  cycles(30);
  send(d, lock_message(MsgInit, d, '0));
  @(negedge clk);
  occupancy[d] = 0;
  cycles(30);
  drain_stall[d] = 1'b0;
  settle();
endtask

task automatic test_replay();
  int list[$];
  int d;
  member_list(list);
  ready_pct = 90;

  // Every type in a replay round toward every member, and replayed deliveries
  // of every upward type
  foreach (list[i]) begin
    if (list[i] == int'(own)) continue;
    for (int t = 0; t <= int'(MsgInitAck); t++) begin
      round_start(list[i], msg_type_e'(t), epoch_t'($urandom));
      cycles(urange(1, 4));
    end
    send_replayed(list[i], lock_req(list[i], 3));
    send_replayed(list[i], unlock(list[i], test_epoch, member_requester(list[i], 3), 1'b0));
    send_replayed(list[i], lock_message(MsgStopAck, list[i], epoch_t'($urandom)));
    send_replayed(list[i], lock_message(MsgFlushAck, list[i], epoch_t'($urandom)));
    send_replayed(list[i], abort_ack(list[i], epoch_t'($urandom), 1'b0, 1'b1, 1'b0, 0));
    cycles(urange(1, 4));
  end

  // The upward link's replays are not the relay's to report
  for (int t = 0; t <= int'(MsgInitAck); t++) begin
    round_start(master, msg_type_e'(t), epoch_t'($urandom));
    queue_report(master, msg_type_e'(t), epoch_t'($urandom));
  end
  send_replayed(master, deny(member_requester(list[0], 2)));
  send_replayed(master, grant(test_epoch, member_requester(list[0], 3)));
  settle();

  // While InitAck is owed, the cycle of the master's Init included, replays
  // are only logged
  d = member_other_than(-1);
  initack_hold[d] = 1'b1;
  wait_members_quiet();
  send(master, lock_message(MsgInit, master, '0));
  foreach (list[i]) if (list[i] != int'(own)) round_start(list[i], MsgAbort, test_epoch);
  cycles(80);
  foreach (list[i]) begin
    if (list[i] == int'(own)) continue;
    round_start(list[i], MsgAbort, test_epoch);
    send_replayed(list[i], unlock(list[i], test_epoch, member_requester(list[i], 4), 1'b0));
    cycles(3);
  end
  cycles(20);
  if (!owe) fail("testbench: the relay no longer owes InitAck");
  answer_init(d);
  wait_release();
  cycles(10);
  send_replayed(d, lock_message(MsgFlushAck, d, test_epoch));
  settle();
endtask

// A member's replayed StopAck, FlushAck and AbortAck each complete the
// collection. The Fault of the replay leaves ahead of the group's answer.
int expect_ahead = 0;

function automatic lock_msg_t ack_of(msg_type_e mtype, int s, epoch_t e);
  if (mtype == MsgAbortAck)
    return abort_ack(s, e, chance(20), chance(30), chance(40), $urandom % NumStopAgents);
  return lock_message(mtype, s, e);
endfunction

task automatic replay_last(msg_type_e mtype, epoch_t e, int last, int round);
  int list[$];
  int partner;
  member_list(list);
  shuffle(list);
  partner = -1;
  foreach (list[i]) begin
    if (list[i] == last) continue;
    if (round % 4 == 2 && partner < 0) begin
      partner = list[i];
      continue;
    end
    if (round % 2 == 1 && list[i] != int'(own)) begin
      send_replayed(list[i], ack_of(mtype, list[i], e));
      expect_ahead++;
    end else begin
      send(list[i], ack_of(mtype, list[i], e));
    end
    cycles(urange(1, 3));
  end
  wait_members_quiet();

  // In one round in four another member's last answer arrives in the same
  // cycle, and in another a replay round toward a member starts with it
  send_replayed(last, ack_of(mtype, last, e));
  expect_ahead++;
  if (partner >= 0) send(partner, ack_of(mtype, partner, e));
  if (round % 4 == 1) round_start(member_other_than(-1), MsgGrant, e);
  cycles(12);
endtask

task automatic test_replay_answer();
  int last;
  quiet_setup();
  strict_forward = 1'b0;
  for (int round = 0; round < 8; round++) begin
    test_epoch++;
    last = member_other_than(-1);

    // With the upward link stalled the answer and its Fault wait together
    drain_stall[master] = round % 4 == 3;
    master_says(stop_req(test_epoch, member_requester(last, 0)));
    cycles(3);
    replay_last(MsgStopAck, test_epoch, last, round);
    master_says(lock_message(MsgFlush, master, test_epoch));
    cycles(3);
    replay_last(MsgFlushAck, test_epoch, last, round);
    master_says(abort(test_epoch, CauseLinkLoss, member_requester(last, 0)));
    cycles(3);
    replay_last(MsgAbortAck, test_epoch, last, round);
    drain_stall[master] = 1'b0;
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (answers_sent != 24 || faults_ahead != expect_ahead)
    fail($sformatf(
         "%0d answers and %0d behind the Fault of a replayed acknowledgement, expected 24 and %0d",
         answers_sent,
         faults_ahead,
         expect_ahead
         ));
endtask

// Replays of several members, and rounds toward several, in one cycle
task automatic test_replay_burst();
  int list[$];
  int others[$];
  int logged_before;
  int faults_before;
  member_list(list);
  foreach (list[i]) if (list[i] != int'(own)) others.push_back(list[i]);
  quiet_setup();
  strict_forward  = 1'b0;
  report_lag_low  = 10;
  report_lag_high = 30;
  for (int round = 0; round < 6; round++) begin
    test_epoch++;
    master_says(stop_req(test_epoch, member_requester(others[0], 1)));
    cycles(3);
    send(own, lock_message(MsgStopAck, own, test_epoch));
    wait_members_quiet();

    // Every other member's StopAck replayed in one cycle, the last of them
    // completing the stop, with a round toward each member and the master
    foreach (others[i]) begin
      send_replayed(others[i], lock_message(MsgStopAck, others[i], test_epoch));
      round_start(others[i], round % 2 ? MsgStopReq : MsgGrant, test_epoch);
    end
    round_start(master, MsgStopAck, test_epoch);
    expect_ahead += others.size();
    cycles(10);

    // A replayed Unlock, stale FlushAck and LockReq in one cycle
    send_replayed(others[0], unlock(others[0], test_epoch, member_requester(others[0], 1), 1'b1));
    if (others.size() > 1)
      send_replayed(others[1], lock_message(MsgFlushAck, others[1], test_epoch - 1));
    if (others.size() > 2) send_replayed(others[2], lock_req(others[2], 7));
    send_replayed(master, deny(member_requester(others[0], 9)));
    cycles(10);
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (faults_ahead != expect_ahead)
    fail($sformatf(
         "%0d answers behind the Fault of a replayed acknowledgement, expected %0d",
         faults_ahead,
         expect_ahead
         ));

  // With the upward link stalled, replays fill the acknowledgement queue to
  // the limit and the rest are refused, while answers and Unlocks still fit
  quiet = 1'b0;
  test_epoch++;
  master_says(stop_req(test_epoch, member_requester(others[0], 2)));
  cycles(3);
  drain_stall[master] = 1'b1;
  logged_before = ev_seen[EvReplayLogged];
  faults_before = faults_sent;
  for (int k = 0; k < 12; k++) begin
    foreach (others[i]) begin
      send_replayed(others[i], lock_message(MsgFlushAck, others[i], test_epoch + epoch_t'(k + 1)));
      round_start(others[i], MsgGrant, test_epoch);
    end
  end
  cycles(4);
  answer_all(MsgStopAck, test_epoch, -1);
  send(others[0], unlock(others[0], test_epoch, member_requester(others[0], 2), 1'b0));
  cycles(40);
  drain_stall[master] = 1'b0;
  master_says(lock_message(MsgResume, master, test_epoch));
  settle();
  if (ev_seen[EvReplayLogged] == logged_before)
    fail($sformatf("no replay refused after %0d with the upward link stalled", 24 * others.size()));
  if (faults_sent - faults_before < 8)
    fail($sformatf(
         "%0d Faults of %0d replays with the upward link stalled, expected at least 8",
         faults_sent - faults_before,
         24 * others.size()
         ));
endtask

// The Fault of a round follows the round start, not the messenger's queued
// report of it, which lags by up to 40 cycles here
task automatic test_replay_round();
  int list[$];
  int others[$];
  int due;
  msg_type_e kinds[6] = '{MsgStopReq, MsgFlush, MsgAbort, MsgResume, MsgGrant, MsgDeny};
  member_list(list);
  foreach (list[i]) if (list[i] != int'(own)) others.push_back(list[i]);
  quiet_setup();
  report_lag_low = 16;
  report_lag_high = 40;

  // Every type toward each member alone
  due = 0;
  foreach (others[i]) begin
    for (int t = 0; t <= int'(MsgInitAck); t++) begin
      round_start(others[i], msg_type_e'(t), epoch_t'($urandom));
      if (carries_epoch(msg_type_e'(t))) due++;
      cycles(urange(4, 8));
    end
  end
  settle();
  if (faults_sent != due) fail($sformatf("%0d Faults of %0d rounds", faults_sent, due));

  // Rounds toward every member in one cycle, with a member's replayed Unlock
  for (int k = 0; k < 8; k++) begin
    foreach (others[i]) round_start(others[i], kinds[$urandom%6], test_epoch + epoch_t'(k));
    send_replayed(
        others[k%others.size()], unlock(
        others[k%others.size()], test_epoch, member_requester(others[k%others.size()], k), 1'b0));
    round_start(master, MsgGrant, test_epoch);
    cycles(urange(1, 5));
  end
  settle();

  // While InitAck is owed, the cycle of the master's Init included, rounds
  // are only logged
  quiet = 1'b0;
  initack_hold[others[0]] = 1'b1;
  wait_members_quiet();
  send(master, lock_message(MsgInit, master, '0));
  foreach (others[i]) round_start(others[i], MsgAbort, test_epoch);
  cycles(40);
  foreach (others[i]) round_start(others[i], MsgFlush, test_epoch);
  cycles(10);
  if (!owe) fail("testbench: the relay no longer owes InitAck");
  due = faults_sent;
  answer_init(others[0]);
  wait_release();
  cycles(4);
  round_start(others[$], MsgResume, test_epoch);
  settle();
  if (faults_sent != due + 1)
    fail($sformatf("%0d Faults of one round after InitAck", faults_sent - due));
endtask

// The master restarts with work queued both ways
task automatic master_init_common(bit by_link_down);
  int list [$];
  int d;
  int late;
  member_list(list);
  ready_pct = 100;
  d = member_other_than(-1);
  late = list.size() < 3 ? d : member_other_than(d);

  drain_stall[master] = 1'b1;
  drain_stall[d] = 1'b1;
  foreach (list[i]) send(list[i], lock_req(list[i], 5));
  foreach (list[i]) send(list[i], lock_req(list[i], 6));
  for (int c = 0; c < 8; c++) send(master, deny(member_requester(d, c)));
  cycles(30);

  exec_idle_now = 1'b0;
  initack_hold[late] = 1'b1;
  wait_members_quiet();
  clear_link(master);
  if (by_link_down) begin
    link_down(master);
    cycles(1);
  end
  send(master, lock_message(MsgInit, master, '0));
  cycles(8);
  drain_stall[master] = 1'b0;
  drain_stall[d] = 1'b0;

  // Messages from a member that has not answered are dropped
  send(late, lock_req(late, 9));
  send(late, lock_message(MsgStopAck, late, test_epoch));
  send(late, unlock(late, test_epoch, member_requester(late, 9), 1'b0));
  send(own, lock_req(own, 11));
  cycles(100);

  // Messages for members wait last_offer each has answered
  foreach (list[i]) send(master, deny(member_requester(list[i], 12)));
  cycles(100);
  if (!owe || !hold_init_ack) fail("InitAck released before every member answered");
  answer_init(late);
  cycles(100);
  if (!owe || !hold_init_ack) fail("InitAck released before the own socket answered");
  foreach (list[i]) if (list[i] != int'(own)) send(list[i], lock_req(list[i], 13));
  exec_idle_now = 1'b1;
  wait_release();
  link_up_now[master] = 1'b1;
  master_says(lock_message(MsgResume, master, test_epoch));
  settle();
  if (restarts_seen != list.size() - 1) fail("not every member link was restarted");
endtask

// An upward message still offered on msg_tx when the master's Init arrives is
// dropped with the queues: a LockReq, then the Fault of a member's Init
task automatic test_init_offer();
  int d;
  int lockreqs_before;
  int faults_before;
  d = member_other_than(-1);
  lockreqs_before = lockreqs_sent;
  faults_before = faults_sent;
  for (int round = 0; round < 4; round++) begin
    ready_pct = 0;
    if (round % 2 == 0) send(d, lock_req(d, 4 + round));
    else send(d, lock_message(MsgInit, d, '0));
    cycles(6 + round);
    if (!offer_held || !held_flit.dst[master])
      fail($sformatf("testbench: nothing held for the system master in round %0d", round));
    send(master, lock_message(MsgInit, master, '0));
    cycles(3);
    ready_pct = 100;
    wait_release();
    link_up_now[master] = 1'b1;
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (lockreqs_sent != lockreqs_before || faults_sent != faults_before)
    fail($sformatf(
         "%0d LockReq and %0d Fault held at the master's Init were sent after it",
         lockreqs_sent - lockreqs_before,
         faults_sent - faults_before
         ));
endtask

task automatic test_init_wait();
  int list[$];
  timer_t limits[2];
  member_list(list);
  ready_pct = 100;
  limits[0] = timer_t'(512 + 7 * seed);
  limits[1] = timer_t'(40 + 13 * seed);
  for (int round = 0; round < 2; round++) begin
    timers.link_timeout = limits[round];
    timers.init_timeout = round == 0 ? timer_t'(100) : timer_t'(30000);
    foreach (list[i]) initack_hold[list[i]] = 1'b1;
    exec_idle_now = 1'b0;
    cycles(10);
    master_says(lock_message(MsgInit, master, '0));
    cycles(InitWaitBase + timers.link_timeout + 10);
    if (owe || hold_init_ack) fail("the init wait did not expire");

    // A stop after the expiry waits for every member that has not answered
    test_epoch++;
    master_says(stop_req(test_epoch, random_member_requester()));
    cycles(40);
    foreach (list[i]) begin
      if (list[i] == int'(own)) continue;
      answer_init(list[i]);
      cycles(20);
      send(list[i], lock_message(MsgStopAck, list[i], test_epoch));
      cycles(10);
    end
    exec_idle_now = 1'b1;
    cycles(10);
    send(own, lock_message(MsgStopAck, own, test_epoch));
    cycles(20);
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (ev_required[EvInitExpired] != 2) fail("testbench: the init wait did not expire twice");
endtask

task automatic test_member_down();
  int list[$];
  int d;
  member_list(list);
  ready_pct = 100;
  for (int round = 0; round < 4; round++) begin
    d = member_other_than(-1);
    drain_stall[d] = 1'b1;
    test_epoch++;
    master_says(stop_req(test_epoch, member_requester(d, 0)));
    for (int c = 0; c < 6; c++) send(master, deny(member_requester(d, c)));
    if (round % 2 == 0) master_says(abort(test_epoch, CauseStopTimeout, member_requester(d, 0)));
    cycles(30);
    member_link_down(d);
    cycles(urange(20, 100));
    drain_stall[d] = 1'b0;
    link_up_now[d] = 1'b1;
    cycles(20);
    if (round % 2 == 0) answer_all(MsgAbortAck, test_epoch, -1);
    cycles(20);
    master_says(lock_message(MsgResume, master, test_epoch));
    settle();
  end
  if (faults_sent != 4) fail($sformatf("%0d Faults for 4 member link losses", faults_sent));
endtask

task automatic test_random();
  int unsigned length;
  length = 60000;
  ready_pct = 75;
  for (int s = 0; s < int'(MaxSockets); s++) drain_pct[s] = urange(30, 90);
  agents_on   = 1'b1;
  stimulus_on = 1'b1;
  fork
    random_faults();
    begin
      cycles(length / 2);
      while (owe || cycle <= quiet_until + 4) cycles(1);
      relay_reset();
    end
  join
  cycles(length / 4);
  stimulus_on = 1'b0;
  for (int s = 0; s < int'(MaxSockets); s++) begin
    drain_stall[s] = 1'b0;
    ack_stall[s]   = 1'b0;
  end
  while (master_phase != MasterIdle || owe) cycles(1);
  for (int s = 0; s < int'(MaxSockets); s++) begin
    drain_stall[s] = 1'b0;
    ack_stall[s]   = 1'b0;
  end
  cycles(200);
  agents_on = 1'b0;
  settle();
  if (answers_sent < 20 || faults_sent < 3 || lockreqs_sent < 50 || unlocks_sent < 5)
    fail($sformatf(
         "random run too thin: %0d answers, %0d Faults, %0d LockReqs, %0d Unlocks",
         answers_sent,
         faults_sent,
         lockreqs_sent,
         unlocks_sent
         ));
endtask

// A copy that is not a relay stays silent
task automatic test_inactive();
  int list[$];
  member_list(list);
  for (int k = 0; k < 3000; k++) begin
    @(negedge clk);
    if (chance(10)) send(master, stop_req(epoch_t'(k), random_member_requester()));
    if (chance(5)) send(master, grant(epoch_t'(k), random_member_requester()));
    if (permille(5)) send(master, lock_message(MsgInit, master, '0));
    foreach (list[i]) begin
      if (chance(10)) send(list[i], lock_req(list[i], $urandom % 16));
      else if (chance(10)) send(list[i], lock_message(MsgStopAck, list[i], epoch_t'(k)));
      else if (permille(5) && list[i] != int'(own))
        send(list[i], lock_message(MsgInit, list[i], '0));
    end
    if (chance(3)) round_start(member_other_than(-1), MsgAbort, epoch_t'(k));
    if (chance(3)) begin
      automatic int r = member_other_than(-1);
      send_replayed(r, lock_message(MsgFlushAck, r, epoch_t'(k)));
    end
    if (chance(3)) link_up_now[list[$urandom%list.size()]] ^= 1'b1;
  end
  cycles(20);
  @(negedge clk);
  rst_n = 1'b0;
  active = 1'b1;
  link_up_now = '0;
  cycles(4);
  rst_n = 1'b1;
  cycles(4);
  bring_up();
  test_grant();
  if (sent_down == 0) fail("the active relay forwarded nothing");
endtask

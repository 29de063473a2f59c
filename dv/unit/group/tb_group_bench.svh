// LIMITS
localparam int unsigned GroupSockets = NumSockets / 2;
localparam int unsigned SendDepth = 4;  // messenger send queue toward one socket
localparam int unsigned LockReqCredits = 3;  // a LockReq leaves two credits of the link free
localparam int unsigned InitWaitBase = TailAccesses * AccessLimitMax;
localparam int unsigned AnswerLead = 2;  // steps from a cause to the first offer of its answer
localparam int unsigned RestartLag = 3;
localparam int unsigned HoldLag = 3;
localparam int unsigned ExpiryLag = 0;
localparam int unsigned QuietLag = 6;
localparam int unsigned AgeBound = 800;
localparam int unsigned DrainBound = 30000;
localparam longint unsigned WatchdogCycles = 800000;
localparam int unsigned NumEvents = 5;
localparam int unsigned ReplayRoomLow = 7;  // upward messages due from which a replay Fault may be refused
localparam int unsigned OwnInitLag = 3;  // the own socket's Init takes two cycles through the loopback
localparam longint unsigned Never = 64'hffff_ffff_ffff_ffff;

typedef struct {
  int              id;
  lock_msg_t       msg;
  longint unsigned since;       // step of its cause
  bit              optional;    // may be sent or dropped
  longint unsigned last_offer;  // optional: last offer start that may still carry it
  bit              own_init;    // Init to the relay's own socket, compared by type only
  int              member;      // Unlock: the member that sent it
} item_t;

typedef struct {
  socket_t   socket;
  msg_type_e mtype;
  epoch_t    epoch;
} report_t;

typedef struct {
  report_t         report;
  longint unsigned due;
} queued_report_t;

typedef struct {
  lock_msg_t msg;
  bit        replayed;
} delivery_t;

typedef enum int {
  CollectNone,
  CollectStop,
  CollectFlush,
  CollectAbort
} collect_e;

typedef enum int {
  EvStale,
  EvMemberDrop,
  EvLockReqDrop,
  EvReplayLogged,
  EvInitExpired
} event_e;

// CLOCK AND RESET
logic clk = 1'b0;
logic rst_n = 1'b0;
always #1.5 clk = ~clk;

// DUT
socket_t socket_id = '0;
socket_t system_master = '0;
socket_mask_t members = '0;
logic active = 1'b0;
timer_cfg_t timers = TimerCfgDefault;
logic exec_idle = 1'b1;
socket_mask_t restart_links;
logic hold_init_ack;
group_event_t events;

pls_msg_rx_if msg_rx ();
pls_linkstat_if linkstat ();
pls_chan_if #(.T(msg_tx_t)) msg_tx ();

// The messenger takes a message when every destination queue has room
logic ready_roll = 1'b0;
socket_mask_t room_mask = '1;
assign msg_tx.ready = ready_roll && ((msg_tx.flit.dst & ~room_mask) == '0);

pls_group #(
    .NUM_SOCKETS(NumSockets)
) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .socket_id    (socket_id),
    .system_master(system_master),
    .members      (members),
    .active       (active),
    .timers       (timers),
    .msg_rx       (msg_rx),
    .linkstat     (linkstat),
    .msg_tx       (msg_tx),
    .exec_idle    (exec_idle),
    .restart_links(restart_links),
    .hold_init_ack(hold_init_ack),
    .events       (events)
);

// RUN STATE
string test_name = "broadcast";
int unsigned seed = 1;
longint unsigned cycle = 0;
bit failed = 1'b0;
bit trace_on = 1'b0;
bit keep_going = 1'b0;
string plant = "";  // a fault planted in what the testbench sees, to show a check fires
bit planted = 1'b0;
logic hold_seen = 1'b0;

// Knobs
int unsigned ready_pct = 100;
int unsigned drain_pct[MaxSockets];
bit drain_stall[MaxSockets];
bit ack_stall[MaxSockets];  // the far end withholds its acknowledgements
int unsigned ack_low = 4;  // cycles from sending a message to its acknowledgement
int unsigned ack_high = 24;
int unsigned report_lag_low = 2;  // cycles from a replay to the messenger's queued report of it
int unsigned report_lag_high = 8;
bit quiet = 1'b0;  // tight forwarding bounds, used while little is in flight
bit strict_forward = 1'b0;  // a broadcast into empty queues leaves in the next cycle
bit agents_on = 1'b0;  // members and master answer what they get

// Stimulus
delivery_t rx_outbox[MaxSockets][$];
report_t round_outbox[MaxSockets][$];  // replay rounds toward each socket, one per cycle
queued_report_t report_outbox[$];
socket_mask_t link_up_now = '0;
logic exec_idle_now = 1'b1;
int unsigned occupancy[MaxSockets];
longint unsigned unacked[MaxSockets][$];  // acknowledgement step of each message on a link

// MODEL
socket_t own;
socket_t master;
socket_mask_t member_mask;
socket_mask_t master_bit;
item_t down_q[MaxSockets][$];
item_t lockreq_q[$];
item_t answer_q[$];  // Unlock, collection answers and Fault
longint unsigned counted_step[int];  // answer id and member to the step of the counted ack
int counted_fault[int];  // answer id and member to the Fault of the replayed ack it counts
int replay_fault_id = -1;  // Fault of the replayed message being taken
int ack_fault[MaxSockets];
int next_id = 0;

collect_e collect = CollectNone;
epoch_t epoch = '0;
lock_msg_t abort_msg;
bit got[MaxSockets];
lock_msg_t answer_of[MaxSockets];
longint unsigned answer_step[MaxSockets];
bit answer_loose = 1'b0;  // a member restarted after answering, so the answer is optional

bit owe = 1'b0;
longint unsigned init_step = 0;
longint unsigned init_wait = 0;
longint unsigned release_step = 0;
bit released = 1'b0;
bit released_by_expiry = 1'b0;
bit waiting[MaxSockets];
bit own_init_sent = 1'b0;
longint unsigned own_init_step = 0;
longint unsigned own_answer_step = 0;
socket_mask_t restart_left = '0;
bit restart_own_seen = 1'b0;
bit restart_open = 1'b0;
longint unsigned restart_from = 0;
longint unsigned restart_to = 0;
bit lockreq_drop_open = 1'b0;
longint unsigned master_fall_step = 0;
socket_mask_t link_prev = '0;

// Observation
bit offer_held = 1'b0;
msg_tx_t held_flit;
longint unsigned offer_start = 0;
logic offer_link_up = 1'b0;
longint unsigned last_move = 0;
longint unsigned bcast_due = 0;
lock_msg_t bcast_msg;
longint unsigned free_since[MaxSockets];
socket_mask_t sent_mask;

// Events: pulses seen, distinct steps with a required cause, and every cause
int ev_seen[NumEvents];
int ev_required[NumEvents];
int ev_possible[NumEvents];
longint unsigned ev_step[NumEvents];

// Results
int sent_down = 0;
int sent_up = 0;
int answers_sent = 0;
int faults_sent = 0;
int lockreqs_sent = 0;
int unlocks_sent = 0;
int restarts_seen = 0;
int acks_dropped = 0;
int members_dropped = 0;
int bcast_checked = 0;
int acks_past_lockreqs = 0;  // upward messages that left while a LockReq was due
int replays_seen = 0;
int faults_ahead = 0;  // answers that left behind the Fault of a replayed ack they count

// HELPERS
// With +keep_going a run goes on after its first failure and shows the later ones
function automatic void fail(string reason);
  if (failed) begin
    if (keep_going) $display("also at cycle %0d: %s", cycle, reason);
    return;
  end
  failed = 1'b1;
  $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
  if (!keep_going) $finish;
endfunction

function automatic int unsigned urange(int unsigned low, int unsigned high);
  return low + ($urandom % (high - low + 1));
endfunction

function automatic bit chance(int unsigned pct);
  return ($urandom % 100) < pct;
endfunction

function automatic bit permille(int unsigned rate);
  return ($urandom % 1000) < rate;
endfunction

function automatic socket_t socket_of(requester_t requester);
  return requester[RequesterW-1-:SocketW];
endfunction

function automatic bit carries_epoch(msg_type_e mtype);
  return !(mtype inside {MsgLockReq, MsgDeny, MsgInit, MsgInitAck});
endfunction

function automatic string describe(lock_msg_t msg);
  return $sformatf(
      "%s(epoch %0d, src %0d, requester %0d, tenant %0d)",
      msg.mtype.name(),
      msg.epoch,
      msg.src,
      msg.requester,
      msg.tenant
  );
endfunction

function automatic longint unsigned later(longint unsigned a, longint unsigned b);
  return a > b ? a : b;
endfunction

// Members in socket order
function automatic void member_list(ref int list[$]);
  list.delete();
  for (int s = 0; s < int'(NumSockets); s++) if (member_mask[s]) list.push_back(s);
endfunction

function automatic void event_cause(event_e which, bit required);
  ev_possible[which]++;
  if (required && ev_step[which] != cycle) begin
    ev_required[which]++;
    ev_step[which] = cycle;
  end
endfunction

function automatic item_t make_item(lock_msg_t msg);
  item_t item;
  item.id = next_id++;
  item.msg = msg;
  item.since = cycle;
  item.optional = 1'b0;
  item.last_offer = 0;
  item.own_init = 1'b0;
  item.member = -1;
  return item;
endfunction

// REFERENCE MODEL
function automatic void model_reset();
  for (int s = 0; s < int'(MaxSockets); s++) begin
    down_q[s].delete();
    got[s] = 1'b0;
    ack_fault[s] = -1;
    waiting[s] = member_mask[s] && s != int'(own);
    free_since[s] = cycle;
    clear_link(s);
  end
  lockreq_q.delete();
  answer_q.delete();
  collect = CollectNone;
  answer_loose = 1'b0;
  owe = 1'b0;
  released = 1'b0;
  released_by_expiry = 1'b0;
  own_init_sent = 1'b0;
  restart_open = 1'b0;
  restart_left = '0;
  lockreq_drop_open = 1'b0;
  offer_held = 1'b0;
  bcast_due = 0;
  link_prev = '0;
endfunction

function automatic bit all_got();
  for (int s = 0; s < int'(NumSockets); s++) if (member_mask[s] && !got[s]) return 1'b0;
  return 1'b1;
endfunction

function automatic void open_collection(collect_e kind, epoch_t e);
  collect = kind;
  epoch = e;
  answer_loose = 1'b0;
  for (int s = 0; s < int'(MaxSockets); s++) begin
    got[s] = 1'b0;
    ack_fault[s] = -1;
  end
endfunction

function automatic bit forward_idle();
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!member_mask[s]) continue;
    if (down_q[s].size() != 0 || waiting[s] || occupancy[s] >= SendDepth) return 1'b0;
  end
  return lockreq_q.size() == 0 && answer_q.size() == 0 && !offer_held;
endfunction

function automatic void push_down(int d, lock_msg_t msg);
  down_q[d].push_back(make_item(msg));
endfunction

function automatic void send_answer();
  lock_msg_t answer;
  item_t item;
  int list[$];
  answer = '0;
  answer.src = own;
  answer.epoch = epoch;
  case (collect)
    CollectStop: answer.mtype = MsgStopAck;
    CollectFlush: answer.mtype = MsgFlushAck;
    default: answer.mtype = MsgAbortAck;
  endcase
  member_list(list);
  if (collect == CollectAbort) begin
    foreach (list[i]) begin
      answer.committed |= answer_of[list[i]].committed;
      answer.debt |= answer_of[list[i]].debt;
    end
    foreach (list[i]) begin
      if (answer_of[list[i]].stuck_valid) begin
        answer.stuck_valid = 1'b1;
        answer.stuck_agent = answer_of[list[i]].stuck_agent;
        answer = msg_set_stuck_socket(answer, msg_stuck_socket(answer_of[list[i]]));
        break;
      end
    end
  end
  item = make_item(answer);
  item.optional = answer_loose;
  item.last_offer = Never;
  foreach (list[i]) begin
    counted_step[item.id*MaxSockets+list[i]] = answer_step[list[i]];
    if (ack_fault[list[i]] >= 0) counted_fault[item.id*MaxSockets+list[i]] = ack_fault[list[i]];
  end
  answer_q.push_back(item);
  collect = CollectNone;
endfunction

function automatic void collect_ack(int s, lock_msg_t msg, collect_e kind);
  if (collect == kind && msg.epoch == epoch && !got[s]) begin
    got[s] = 1'b1;
    ack_fault[s] = replay_fault_id;
    answer_of[s] = msg;
    answer_step[s] = cycle;
    if (all_got()) send_answer();
    return;
  end
  acks_dropped++;
  event_cause(EvStale, collect != CollectNone && msg.epoch != epoch);
endfunction

function automatic void push_fault(msg_type_e lost_type, epoch_t e, socket_t far);
  item_t item;
  item = make_item(fault_msg(own, lost_type, e, far));
  answer_q.push_back(item);
endfunction

// The system master restarted, or the upward link went down
function automatic void master_init();
  item_t item;
  owe = 1'b1;
  released = 1'b0;
  init_step = cycle;
  init_wait = InitWaitBase + timers.link_timeout;
  collect = CollectNone;
  answer_loose = 1'b0;
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!member_mask[s]) continue;
    foreach (down_q[s][i]) begin
      if (!down_q[s][i].optional || down_q[s][i].last_offer >= cycle) begin
        down_q[s][i].optional   = 1'b1;
        down_q[s][i].last_offer = cycle - 1;
      end
    end
    waiting[s] = 1'b1;
  end
  item = make_item('0);
  item.msg.mtype = MsgInit;
  item.own_init = 1'b1;
  down_q[own].push_back(item);
  own_init_sent = 1'b0;

  lockreq_drop_open = 1'b0;
  foreach (lockreq_q[i]) begin
    if (!lockreq_q[i].optional || lockreq_q[i].last_offer >= cycle) begin
      lockreq_q[i].optional = 1'b1;
      lockreq_q[i].last_offer = cycle - 1;
      lockreq_drop_open = 1'b1;
    end
  end
  event_cause(EvLockReqDrop, 1'b0);

  // The queues and the offer on msg_tx are dropped, so nothing taken before
  // the Init leaves after it
  foreach (answer_q[i]) begin
    answer_q[i].optional   = 1'b1;
    answer_q[i].last_offer = cycle - 1;
  end

  restart_open = 1'b1;
  restart_left = member_mask & ~(socket_mask_t'(1) << own);
  restart_own_seen = 1'b0;
  restart_from = cycle - master_fall_step <= 2 ? master_fall_step : cycle;
  restart_to = cycle + RestartLag;
endfunction

function automatic void member_init(int s);
  if (s == int'(own)) begin
    fail("testbench: Init from the relay's own socket");
    return;
  end
  waiting[s] = 1'b0;
  if (owe) event_cause(EvReplayLogged, 1'b0);
  else push_fault(MsgInit, '0, socket_t'(s));
  if (collect == CollectAbort) begin
    got[s] = 1'b0;
    ack_fault[s] = -1;
    push_down(s, abort_msg);
  end else if (collect != CollectNone && got[s]) begin
    answer_loose = 1'b1;
  end
endfunction

function automatic void master_message(lock_msg_t msg);
  int list[$];
  case (msg.mtype)
    MsgStopReq, MsgFlush, MsgAbort, MsgResume: begin
      if (strict_forward && forward_idle()) begin
        bcast_due = cycle + 1;
        bcast_msg = msg;
      end
      member_list(list);
      foreach (list[i]) push_down(list[i], msg);
      case (msg.mtype)
        MsgStopReq: open_collection(CollectStop, msg.epoch);
        MsgFlush: open_collection(CollectFlush, msg.epoch);
        MsgAbort: begin
          open_collection(CollectAbort, msg.epoch);
          abort_msg = msg;
        end
        default: collect = CollectNone;
      endcase
    end
    MsgGrant, MsgDeny: begin
      if (!member_mask[socket_of(msg.requester)])
        fail($sformatf("testbench: %s for another group", describe(msg)));
      push_down(socket_of(msg.requester), msg);
    end
    MsgInit: master_init();
    MsgInitAck: ;
    default: fail($sformatf("testbench: the system master sent %s", describe(msg)));
  endcase
endfunction

function automatic void member_message(int s, lock_msg_t msg);
  item_t item;
  if (waiting[s] && !(msg.mtype inside {MsgInit, MsgInitAck})) begin
    members_dropped++;
    event_cause(EvMemberDrop, 1'b1);
    return;
  end
  case (msg.mtype)
    MsgLockReq: lockreq_q.push_back(make_item(msg));
    MsgUnlock: begin
      item = make_item(msg);
      item.member = s;
      answer_q.push_back(item);
    end
    MsgStopAck: collect_ack(s, msg, CollectStop);
    MsgFlushAck: collect_ack(s, msg, CollectFlush);
    MsgAbortAck: collect_ack(s, msg, CollectAbort);
    MsgInit: begin
      member_init(s);
      check_release();
    end
    MsgInitAck: ;
    default: fail($sformatf("testbench: member %0d sent %s", s, describe(msg)));
  endcase
endfunction

// A replay on a member link is judged when the replayed message is delivered
// or when the replay round toward the member starts. The messenger's queued
// report of the same replay follows later and adds nothing.
function automatic void replay_report(report_t report);
  if (report.socket == master) return;
  if (!member_mask[report.socket] || report.socket == own)
    fail($sformatf("testbench: replay report for socket %0d", report.socket));
endfunction

// Returns the id of the Fault due, or -1
function automatic int replay_fault(report_t replay, bit owe_now);
  if (replay.socket == master) return -1;
  if (!member_mask[replay.socket] || replay.socket == own) begin
    fail($sformatf("testbench: replay on the link to socket %0d", replay.socket));
    return -1;
  end
  replays_seen++;
  if (!carries_epoch(replay.mtype) || owe_now) begin
    event_cause(EvReplayLogged, 1'b1);
    return -1;
  end
  if (answer_q.size() >= ReplayRoomLow) begin
    push_fault(replay.mtype, replay.epoch, replay.socket);
    answer_q[$].optional   = 1'b1;
    answer_q[$].last_offer = Never;
    event_cause(EvReplayLogged, 1'b0);
  end else begin
    push_fault(replay.mtype, replay.epoch, replay.socket);
  end
  return answer_q[$].id;
endfunction

function automatic void check_release();
  if (!owe) return;
  for (int s = 0; s < int'(NumSockets); s++) if (member_mask[s] && waiting[s]) return;
  owe = 1'b0;
  released = 1'b1;
  released_by_expiry = 1'b0;
  release_step = cycle;
endfunction

// The own socket answers once its Init has reached it and the executor is idle
function automatic void own_answer();
  if (!waiting[own] || !own_init_sent || !exec_idle || cycle < own_init_step + OwnInitLag) return;
  waiting[own] = 1'b0;
  own_answer_step = cycle;
  check_release();
endfunction

// InitAcks can open a member's queue in the cycle they arrive
function automatic void take_init_acks();
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!msg_rx.valid[s] || !member_mask[s] || s == int'(own)) continue;
    if (msg_rx.msg[s].mtype != MsgInitAck || !waiting[s]) continue;
    waiting[s] = 1'b0;
    check_release();
  end
endfunction

// Every member's message of a cycle is taken before the system master's. The
// Fault of a replayed message is due ahead of anything the message completes.
function automatic void take_inputs();
  bit owe_now;
  owe_now = owe || (msg_rx.valid[master] && msg_rx.msg[master].mtype == MsgInit);
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!msg_rx.valid[s] || s == int'(master)) continue;
    if (!member_mask[s]) begin
      fail($sformatf("testbench: message from socket %0d outside the group", s));
      continue;
    end
    replay_fault_id = -1;
    if (msg_rx.replayed[s])
      replay_fault_id = replay_fault(
          '{socket_t'(s), msg_rx.msg[s].mtype, msg_rx.msg[s].epoch}, owe_now
      );
    member_message(s, msg_rx.msg[s]);
    replay_fault_id = -1;
  end
  if (msg_rx.valid[master]) master_message(msg_rx.msg[master]);
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (linkstat.round_valid[s])
      void'(replay_fault(
          '{socket_t'(s), linkstat.round_type[s], linkstat.round_epoch[s]}, owe_now
      ));
  end
  if (linkstat.replay_valid)
    replay_report('{linkstat.replay_socket, linkstat.replay_type, linkstat.replay_epoch});

  // A member's queue empties when its link goes down
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!member_mask[s] || s == int'(own) || !link_prev[s] || linkstat.link_up[s]) continue;
    foreach (down_q[s][i]) begin
      if (!down_q[s][i].optional) begin
        down_q[s][i].optional   = 1'b1;
        down_q[s][i].last_offer = cycle + 1;
      end
    end
  end
  if (link_prev[master] && !linkstat.link_up[master]) master_fall_step = cycle;
  link_prev = linkstat.link_up;
endfunction

// An optional item outlives its window only as the offer already on msg_tx
function automatic bit still_offered(item_t item, int d);
  return offer_held && offer_start <= item.last_offer && held_flit.dst[d] &&
      (item.own_init ? held_flit.msg.mtype == MsgInit : held_flit.msg == item.msg);
endfunction

function automatic void purge_optional();
  bit dropped;
  for (int s = 0; s < int'(NumSockets); s++) begin
    for (int i = down_q[s].size() - 1; i >= 0; i--) begin
      if (down_q[s][i].optional && down_q[s][i].last_offer < cycle && !still_offered(
              down_q[s][i], s
          ))
        down_q[s].delete(i);
    end
  end
  dropped = 1'b0;
  for (int i = lockreq_q.size() - 1; i >= 0; i--) begin
    if (lockreq_q[i].optional && lockreq_q[i].last_offer < cycle && !still_offered(
            lockreq_q[i], master
        )) begin
      lockreq_q.delete(i);
      dropped = 1'b1;
    end
  end
  for (int i = answer_q.size() - 1; i >= 0; i--) begin
    if (answer_q[i].optional && answer_q[i].last_offer < cycle) answer_q.delete(i);
  end
  if (dropped && lockreq_drop_open) begin
    ev_required[EvLockReqDrop]++;
    lockreq_drop_open = 1'b0;
  end
endfunction

// TRANSFER CHECKS
function automatic bit down_match(item_t item, lock_msg_t msg);
  return item.own_init ? msg.mtype == MsgInit : msg == item.msg;
endfunction

function automatic bit up_match(lock_msg_t expected, lock_msg_t seen);
  if (expected.mtype != seen.mtype) return 1'b0;
  case (expected.mtype)
    MsgUnlock, MsgLockReq: return seen == expected;
    MsgStopAck, MsgFlushAck: return seen.src == expected.src && seen.epoch == expected.epoch;
    MsgAbortAck:
    return seen.src == expected.src && seen.epoch == expected.epoch &&
        seen.committed == expected.committed && seen.debt == expected.debt &&
        seen.stuck_valid == expected.stuck_valid &&
        (!expected.stuck_valid || (seen.stuck_agent == expected.stuck_agent &&
                                   msg_stuck_socket(
        seen
    ) == msg_stuck_socket(
        expected
    )));
    MsgFault:
    return seen.src == expected.src && seen.epoch == expected.epoch && msg_lost_type(
        seen
    ) == msg_lost_type(
        expected
    ) && msg_fault_socket(
        seen
    ) == msg_fault_socket(
        expected
    );
    default: return 1'b0;
  endcase
endfunction

function automatic string describe_up(lock_msg_t msg);
  case (msg.mtype)
    MsgAbortAck:
    return $sformatf(
        "AbortAck(epoch %0d, src %0d, committed %0b, debt %0b, stuck %0b socket %0d agent %0d)",
        msg.epoch,
        msg.src,
        msg.committed,
        msg.debt,
        msg.stuck_valid,
        msg_stuck_socket(
            msg
        ),
        msg.stuck_agent
    );
    MsgFault:
    return $sformatf(
        "Fault(%s, epoch %0d, socket %0d, src %0d)",
        msg_lost_type(
            msg
        ).name(),
        msg.epoch,
        msg_fault_socket(
            msg
        ),
        msg.src
    );
    default: return describe(msg);
  endcase
endfunction

function automatic void take_down(int d, lock_msg_t msg, socket_mask_t dst);
  item_t item;
  while (down_q[d].size() > 0 && down_q[d][0].optional &&
         !(down_q[d][0].last_offer >= offer_start && down_match(
      down_q[d][0], msg
  )))
  void'(down_q[d].pop_front());
  if (down_q[d].size() == 0) begin
    fail($sformatf("%s sent to socket %0d, nothing is due there", describe(msg), d));
    return;
  end
  item = down_q[d][0];
  if (!down_match(item, msg)) begin
    fail($sformatf("%s sent to socket %0d, expected %s", describe(msg), d, describe(item.msg)));
    return;
  end
  if (!item.optional && waiting[d] && !item.own_init) begin
    fail($sformatf("%s sent to socket %0d before it answered the relay's Init", describe(msg), d));
    return;
  end
  if (item.own_init && dst != socket_mask_t'(1) << own) begin
    fail($sformatf("Init for the own socket sent to mask %b", dst));
    return;
  end
  void'(down_q[d].pop_front());
  if (item.own_init) begin
    own_init_sent = 1'b1;
    own_init_step = cycle;
  end
  if (agents_on) member_delivered(d, msg);
endfunction

function automatic void take_lockreq(lock_msg_t msg);
  int unsigned credits;
  int index;
  longint unsigned head_since;
  bit have_head;
  if (!offer_link_up)
    fail($sformatf("LockReq of requester %0d offered while the upward link is down", msg.requester
         ));
  credits = free_credits(master);
  if (credits < LockReqCredits)
    fail($sformatf(
         "LockReq of requester %0d sent with %0d free credits, two must stay free",
         msg.requester,
         credits
         ));
  foreach (answer_q[i]) begin
    if (!answer_q[i].optional && answer_q[i].since + AnswerLead < offer_start)
      fail($sformatf(
           "LockReq of requester %0d offered from cycle %0d ahead of %s due since cycle %0d",
           msg.requester,
           offer_start,
           describe_up(
               answer_q[i].msg
           ),
           answer_q[i].since
           ));
  end

  // Same-cycle arrivals may leave in any order
  index = -1;
  have_head = 1'b0;
  head_since = 0;
  foreach (lockreq_q[i]) begin
    if (lockreq_q[i].optional) begin
      if (lockreq_q[i].last_offer >= offer_start && lockreq_q[i].msg == msg) begin
        index = i;
        break;
      end
      continue;
    end
    if (!have_head) begin
      have_head  = 1'b1;
      head_since = lockreq_q[i].since;
    end
    if (lockreq_q[i].since != head_since) break;
    if (lockreq_q[i].msg == msg) begin
      index = i;
      break;
    end
  end
  if (index < 0) begin
    fail($sformatf(
         "%s sent upward out of order or never queued (%0d queued)", describe(msg), lockreq_q.size()
         ));
    return;
  end
  lockreq_q.delete(index);
  lockreqs_sent++;
  if (agents_on) master_seen(msg);
endfunction

// The Fault of a replayed acknowledgement that an answer counts leaves ahead
// of the answer. One that is still due when the answer leaves was refused.
function automatic void check_fault_ahead(item_t item);
  int key;
  int refused[$];
  for (int s = 0; s < int'(NumSockets); s++) begin
    key = item.id * MaxSockets + s;
    if (!counted_fault.exists(key)) continue;
    refused.delete();
    foreach (answer_q[i]) begin
      if (answer_q[i].id != counted_fault[key]) continue;
      if (!answer_q[i].optional)
        fail($sformatf(
             "%s sent ahead of %s, the Fault of the replayed acknowledgement of socket %0d",
             describe_up(
                 item.msg
             ),
             describe_up(
                 answer_q[i].msg
             ),
             s
             ));
      refused.push_back(i);
    end
    if (refused.size() == 0) faults_ahead++;
    foreach (refused[i]) answer_q.delete(refused[i]);
    counted_fault.delete(key);
  end
endfunction

function automatic void take_answer(lock_msg_t msg);
  int index;
  item_t item;
  index = -1;
  foreach (answer_q[i]) begin
    if (up_match(answer_q[i].msg, msg)) begin
      index = i;
      break;
    end
  end
  if (index < 0) begin
    string due;
    due = "";
    foreach (answer_q[i]) due = {due, " ", describe_up(answer_q[i].msg)};
    fail($sformatf("%s sent upward, not expected (due:%s)", describe_up(msg), due));
    return;
  end
  item = answer_q[index];
  if (msg.mtype == MsgFault && owe)
    fail($sformatf(
         "%s sent %0d cycles after the master's Init, while InitAck is owed",
         describe_up(
             msg
         ),
         cycle - init_step
         ));
  if (msg.mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck}) begin
    foreach (answer_q[i]) begin
      if (answer_q[i].optional || answer_q[i].msg.mtype != MsgUnlock) continue;
      if (counted_step.exists(
              item.id * MaxSockets + answer_q[i].member
          ) && answer_q[i].since < counted_step[item.id*MaxSockets+answer_q[i].member])
        fail($sformatf(
             "%s sent ahead of %s from socket %0d, which arrived before its acknowledgement",
             describe_up(
                 msg
             ),
             describe(
                 answer_q[i].msg
             ),
             answer_q[i].member
             ));
    end
    answers_sent++;
  end
  foreach (lockreq_q[i]) begin
    if (!lockreq_q[i].optional) begin
      acks_past_lockreqs++;
      break;
    end
  end
  if (msg.mtype == MsgFault) faults_sent++;
  if (msg.mtype == MsgUnlock) unlocks_sent++;
  answer_q.delete(index);
  if (msg.mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck}) check_fault_ahead(item);
  if (agents_on) master_seen(msg);
endfunction

function automatic void take_transfer(msg_tx_t flit);
  last_move = cycle;
  if (flit.dst == '0) begin
    fail($sformatf("%s sent with no destination", describe(flit.msg)));
    return;
  end
  if ((flit.dst & ~(member_mask | master_bit)) != '0) begin
    fail($sformatf("%s sent to mask %b outside the group", describe(flit.msg), flit.dst));
    return;
  end
  if (flit.dst[master]) begin
    if (flit.dst != master_bit) begin
      fail($sformatf("%s sent to the system master and members at once", describe(flit.msg)));
      return;
    end
    sent_up++;
    if (flit.msg.mtype == MsgLockReq) take_lockreq(flit.msg);
    else if (flit.msg.mtype inside {MsgUnlock, MsgStopAck, MsgFlushAck, MsgAbortAck, MsgFault})
      take_answer(flit.msg);
    else fail($sformatf("%s sent to the system master", describe(flit.msg)));
    return;
  end
  sent_down++;
  for (int d = 0; d < int'(NumSockets); d++) if (flit.dst[d]) take_down(d, flit.msg, flit.dst);
endfunction

// OUTPUT CHECKS
function automatic void observe_tx();
  msg_tx_t flit;
  bit transfer;
  bit init_now;
  flit = msg_tx.flit;
  transfer = msg_tx.valid && msg_tx.ready;
  sent_mask = '0;
  if (plant == "epoch" && !planted && transfer && flit.dst == master_bit &&
      flit.msg.mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck}) begin
    flit.msg.epoch ^= 8'h01;
    planted = 1'b1;
  end
  // An offer is withdrawn in the cycle of the master's Init, and only then
  init_now = active && msg_rx.valid[master] && msg_rx.msg[master].mtype == MsgInit;
  if (init_now && msg_tx.valid)
    fail($sformatf("%s offered in the cycle of the master's Init", describe(flit.msg)));
  if (offer_held && !init_now && !(msg_tx.valid && flit == held_flit))
    fail($sformatf("msg_tx dropped or changed %s before it was taken", describe(held_flit.msg)));
  if (msg_tx.valid && !offer_held) begin
    offer_start   = cycle;
    offer_link_up = linkstat.link_up[master];
  end
  if (msg_tx.valid && !active)
    fail($sformatf("%s offered while active is low", describe(flit.msg)));
  if (bcast_due == cycle) begin
    bcast_checked++;
    if (!transfer || flit.msg != bcast_msg || flit.dst != member_mask)
      fail($sformatf(
           "%s not forwarded to every member (mask %b) in the cycle after it was taken",
           describe(
               bcast_msg
           ),
           member_mask
           ));
  end
  if (trace_on && msg_tx.valid)
    $display(
        "[%0d] msg_tx %s to %b%s", cycle, describe(flit.msg), flit.dst, transfer ? "" : " (held)"
    );
  if (plant == "lose" && !planted && transfer && flit.dst != master_bit && !flit.dst[own]) begin
    planted = 1'b1;
  end else if (transfer) begin
    take_transfer(flit);
  end
  if (transfer) sent_mask = flit.dst;
  offer_held = msg_tx.valid && !msg_tx.ready;
  held_flit  = flit;
endfunction

function automatic void observe_restart();
  socket_mask_t pulses;
  pulses = plant == "restart" ? '0 : restart_links;
  if (restart_open && cycle > restart_to) begin
    if (restart_left != '0)
      fail($sformatf("restart_links never named members %b after the master's Init", restart_left));
    restart_open = 1'b0;
  end
  if (pulses == '0) return;
  if (trace_on) $display("[%0d] restart_links %b", cycle, pulses);
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!pulses[s]) continue;
    if (!restart_open || cycle < restart_from) begin
      fail($sformatf("restart_links names socket %0d outside a restart of the master", s));
    end else if (s == int'(own)) begin
      if (restart_own_seen) fail("restart_links names the own socket twice");
      restart_own_seen = 1'b1;
    end else if (!restart_left[s]) begin
      fail($sformatf("restart_links names socket %0d twice or outside the group", s));
    end else begin
      restart_left[s] = 1'b0;
      restarts_seen++;
      restarted(s);
    end
  end
endfunction

function automatic void check_expiry();
  if (!owe || cycle < init_step + init_wait) return;
  if (trace_on) $display("[%0d] init wait of %0d cycles over", cycle, init_wait);
  owe = 1'b0;
  released = 1'b1;
  released_by_expiry = 1'b1;
  release_step = cycle;
  event_cause(EvInitExpired, 1'b1);
endfunction

function automatic void observe_hold();
  longint unsigned lag;
  logic hold;
  hold = hold_init_ack;
  if (plant == "hold" && owe && cycle == init_step + 5) hold = 1'b0;
  if (!active) begin
    if (hold) fail("hold_init_ack high while active is low");
    return;
  end
  if (owe) begin
    if (cycle >= init_step && !hold)
      fail($sformatf(
           "hold_init_ack low %0d cycles after the master's Init, members %b unanswered",
           cycle - init_step,
           waiting_mask()
           ));
    return;
  end
  // High already in the cycle the Init is delivered
  if (msg_rx.valid[master] && msg_rx.msg[master].mtype == MsgInit) begin
    if (!hold) fail("hold_init_ack low in the cycle of the master's Init");
    return;
  end
  lag = released_by_expiry ? ExpiryLag : HoldLag;
  if (hold && !(released && cycle < release_step + lag) && linkstat.link_up[master])
    fail(released ? $sformatf(
         "hold_init_ack still high %0d cycles after the %s",
         cycle - release_step,
         released_by_expiry ? "init wait expired" : "last member answered"
         ) : "hold_init_ack high without a master's Init");
endfunction

function automatic socket_mask_t waiting_mask();
  socket_mask_t mask = '0;
  for (int s = 0; s < int'(NumSockets); s++) mask[s] = waiting[s];
  return mask;
endfunction

function automatic void observe_events();
  logic [NumEvents-1:0] pulses;
  pulses = {
    events.init_expired,
    events.replay_logged,
    events.lockreq_drop,
    events.member_drop,
    events.stale_ack
  };
  if (plant == "event") pulses = '0;
  if (pulses != '0 && !active) fail($sformatf("events %b while active is low", pulses));
  if (trace_on && pulses != '0) $display("[%0d] events %b", cycle, pulses);
  if (trace_on && hold_init_ack != hold_seen)
    $display("[%0d] hold_init_ack %b", cycle, hold_init_ack);
  hold_seen = hold_init_ack;
  for (int i = 0; i < int'(NumEvents); i++) if (pulses[i]) ev_seen[i]++;
endfunction

function automatic void check_events();
  string names[NumEvents] = '{
      "stale_ack",
      "member_drop",
      "lockreq_drop",
      "replay_logged",
      "init_expired"
  };
  for (int i = 0; i < int'(NumEvents); i++) begin
    if (ev_seen[i] < ev_required[i])
      fail($sformatf(
           "event %s pulsed %0d times, expected at least %0d", names[i], ev_seen[i], ev_required[i]
           ));
    if (ev_seen[i] > ev_possible[i])
      fail($sformatf(
           "event %s pulsed %0d times, at most %0d causes", names[i], ev_seen[i], ev_possible[i]));
  end
endfunction

// Waits are measured from the last cycle in which the destination was blocked
function automatic void check_ages();
  longint unsigned start;
  longint unsigned bound;
  bound = quiet ? QuietLag : AgeBound;
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (!member_mask[s]) continue;
    foreach (down_q[s][i]) begin
      if (down_q[s][i].optional) continue;
      if (waiting[s] && !down_q[s][i].own_init) break;
      start = later(later(down_q[s][i].since, free_since[s]), quiet ? last_move : 0);
      if (cycle > start + bound)
        fail($sformatf(
             "%s for socket %0d waits since cycle %0d", describe(down_q[s][i].msg), s, start));
      break;
    end
  end
  foreach (answer_q[i]) begin
    if (answer_q[i].optional) continue;
    start = later(later(answer_q[i].since, free_since[master]), quiet ? last_move : 0);
    if (cycle > start + bound)
      fail($sformatf("%s waits since cycle %0d", describe_up(answer_q[i].msg), start));
  end
  foreach (lockreq_q[i]) begin
    if (lockreq_q[i].optional) continue;
    start = later(later(lockreq_q[i].since, free_since[master]), quiet ? last_move : 0);
    if (cycle > start + bound + (quiet ? answer_q.size() : 0))
      fail($sformatf("%s waits since cycle %0d", describe(lockreq_q[i].msg), start));
    break;
  end
endfunction

// MESSENGER SIDE
// Every message taken for a link holds one of its credits while it is queued
// and until the far end acknowledges it. Acknowledgements are cumulative.
function automatic int unsigned free_credits(int s);
  int unsigned used;
  if (s == int'(own)) return ReplayDepth;
  used = occupancy[s] + unacked[s].size();
  return used >= ReplayDepth ? 0 : ReplayDepth - used;
endfunction

function automatic void clear_link(int s);
  occupancy[s] = 0;
  unacked[s].delete();
endfunction

function automatic void acknowledge(int s, int unsigned count);
  repeat (count) if (unacked[s].size() > 0) void'(unacked[s].pop_front());
endfunction

function automatic void update_rooms();
  bit drain;
  for (int s = 0; s < int'(NumSockets); s++) begin
    if (s == int'(own)) begin
      clear_link(s);
      continue;
    end
    if (sent_mask[s]) occupancy[s]++;
    if (occupancy[s] > SendDepth) fail($sformatf("testbench: send queue %0d overflows", s));
    drain = occupancy[s] > 0 && link_up_now[s] && !drain_stall[s];
    if (drain && unacked[s].size() < ReplayDepth && chance(drain_pct[s])) begin
      occupancy[s]--;
      unacked[s].push_back(cycle + urange(ack_low, ack_high));
    end
    if (link_up_now[s] && !ack_stall[s])
      while (unacked[s].size() > 0 && unacked[s][0] <= cycle) void'(unacked[s].pop_front());
    if (drain_stall[s] || ack_stall[s] || (!link_up_now[s] && s != int'(own)))
      free_since[s] = cycle;
    if (waiting[s]) free_since[s] = cycle;
  end
endfunction

// The messenger queues its report of a replay and gives it some cycles later
function automatic void queue_report(int s, msg_type_e mtype, epoch_t e);
  longint unsigned due;
  due = cycle + urange(report_lag_low, report_lag_high);
  if (report_outbox.size() > 0) due = later(due, report_outbox[$].due);
  report_outbox.push_back('{'{socket_t'(s), mtype, e}, due});
endfunction

task automatic drive_inputs();
  report_t        report;
  queued_report_t queued;
  delivery_t      delivery;
  for (int s = 0; s < int'(MaxSockets); s++) begin
    if (s < int'(NumSockets) && rx_outbox[s].size() > 0) begin
      delivery = rx_outbox[s].pop_front();
      msg_rx.valid[s]    <= 1'b1;
      msg_rx.msg[s]      <= delivery.msg;
      msg_rx.replayed[s] <= delivery.replayed;
      if (delivery.replayed) queue_report(s, delivery.msg.mtype, delivery.msg.epoch);
      if (trace_on)
        $display(
            "[%0d] msg_rx from %0d: %s%s",
            cycle,
            s,
            describe(
                delivery.msg
            ),
            delivery.replayed ? " (replayed)" : ""
        );
    end else begin
      msg_rx.valid[s]    <= 1'b0;
      msg_rx.replayed[s] <= 1'b0;
    end
    if (s < int'(NumSockets) && round_outbox[s].size() > 0) begin
      report = round_outbox[s].pop_front();
      linkstat.round_valid[s] <= 1'b1;
      linkstat.round_type[s]  <= report.mtype;
      linkstat.round_epoch[s] <= report.epoch;
      queue_report(s, report.mtype, report.epoch);
      if (trace_on)
        $display(
            "[%0d] replay round to %0d from %s epoch %0d",
            cycle,
            s,
            report.mtype.name(),
            report.epoch
        );
    end else begin
      linkstat.round_valid[s] <= 1'b0;
    end
    linkstat.send_room[s] <= SendRoomW'(SendDepth - occupancy[s]);
    linkstat.send_credits[s] <= CreditW'(free_credits(s));
    if (plant == "room" && s == int'(master)) linkstat.send_credits[s] <= CreditW'(ReplayDepth);
    room_mask[s] <= s == int'(own) || occupancy[s] < SendDepth;
  end
  if (report_outbox.size() > 0 && report_outbox[0].due <= cycle) begin
    queued = report_outbox.pop_front();
    report = queued.report;
    if (trace_on)
      $display(
          "[%0d] replay report %s epoch %0d socket %0d",
          cycle,
          report.mtype.name(),
          report.epoch,
          report.socket
      );
    linkstat.replay_valid  <= 1'b1;
    linkstat.replay_socket <= report.socket;
    linkstat.replay_type   <= report.mtype;
    linkstat.replay_epoch  <= report.epoch;
  end else begin
    linkstat.replay_valid <= 1'b0;
  end
  linkstat.link_up <= link_up_now;
  exec_idle <= exec_idle_now;
  ready_roll <= chance(ready_pct);
endtask

// STEP
task automatic step();
  cycle++;
  if (cycle > WatchdogCycles) fail("cycle watchdog expired");
  if (!rst_n) begin
    model_reset();
    agents_reset();
    sent_mask = '0;
    drive_inputs();
    return;
  end

  if (!active) begin
    observe_tx();
    observe_restart();
    observe_hold();
    observe_events();
    update_rooms();
    drive_inputs();
    return;
  end

  take_init_acks();
  own_answer();
  observe_tx();
  observe_restart();
  check_expiry();
  observe_hold();
  observe_events();
  take_inputs();
  purge_optional();
  check_ages();

  messenger_step();
  if (agents_on) agents_step();
  update_rooms();
  drive_inputs();
endtask

always @(posedge clk) step();

// TESTS
`include "tb_group_tests.svh"

// Random straps: the relay's group, its own socket and a system master outside it
function automatic void choose_straps();
  int pool[$];
  for (int s = 0; s < int'(NumSockets); s++) pool.push_back(s);
  shuffle(pool);
  member_mask = '0;
  for (int i = 0; i < int'(GroupSockets); i++) member_mask[pool[i]] = 1'b1;
  own = socket_t'(pool[urange(0, GroupSockets-1)]);
  master = socket_t'(pool[urange(GroupSockets, NumSockets-1)]);
  master_bit = socket_mask_t'(1) << master;
  socket_id = own;
  system_master = master;
  members = member_mask;
endfunction

// MAIN
initial begin
  void'($value$plusargs("test=%s", test_name));
  void'($value$plusargs("seed=%d", seed));
  trace_on   = $test$plusargs("trace");
  keep_going = $test$plusargs("keep_going");
  void'($value$plusargs("plant=%s", plant));
  void'($urandom(seed));
  choose_straps();
  for (int s = 0; s < int'(MaxSockets); s++) begin
    drain_pct[s] = 70;
    drain_stall[s] = 1'b0;
    ack_stall[s] = 1'b0;
    occupancy[s] = 0;
    initack_due[s] = Never;
    initack_hold[s] = 1'b0;
    msg_rx.valid[s] = 1'b0;
    msg_rx.msg[s] = '0;
    msg_rx.replayed[s] = 1'b0;
    linkstat.round_valid[s] = 1'b0;
    linkstat.round_type[s] = MsgLockReq;
    linkstat.round_epoch[s] = '0;
    linkstat.send_room[s] = SendRoomW'(SendDepth);
    linkstat.send_credits[s] = CreditW'(ReplayDepth);
  end
  for (int i = 0; i < int'(NumEvents); i++) begin
    ev_seen[i] = 0;
    ev_required[i] = 0;
    ev_possible[i] = 0;
    ev_step[i] = 0;
  end
  linkstat.replay_valid = 1'b0;
  linkstat.replay_socket = '0;
  linkstat.replay_type = MsgLockReq;
  linkstat.replay_epoch = '0;
  linkstat.link_up = '0;
  test_epoch = epoch_t'($urandom);
  active = test_name != "inactive";

  case (test_name)
    "broadcast", "grant", "upward", "collect", "stale", "room", "ack_first", "unlock_order",
        "depth", "member_init", "replay", "replay_answer", "replay_burst", "replay_round",
        "master_init", "upward_down", "init_offer", "init_wait", "member_down", "inactive", "random":
    ;
    default: fail({"unknown test ", test_name});
  endcase
  $display("relay %0d, system master %0d, members %b", own, master, member_mask);

  cycles(5);
  rst_n = 1'b1;
  cycles(2);
  if (active) begin
    bring_up();
    settle();
  end

  case (test_name)
    "broadcast": test_broadcast();
    "grant": test_grant();
    "upward": test_upward();
    "collect": test_collect();
    "stale": test_stale();
    "room": test_room();
    "ack_first": test_ack_first();
    "unlock_order": test_unlock_order();
    "depth": test_depth();
    "member_init": test_member_init();
    "replay": test_replay();
    "replay_answer": test_replay_answer();
    "replay_burst": test_replay_burst();
    "replay_round": test_replay_round();
    "master_init": master_init_common(1'b0);
    "upward_down": master_init_common(1'b1);
    "init_offer": test_init_offer();
    "init_wait": test_init_wait();
    "member_down": test_member_down();
    "inactive": test_inactive();
    "random": test_random();
    default: ;
  endcase

  if (test_name == "broadcast" && bcast_checked < 30)
    fail($sformatf("only %0d broadcasts checked for the next cycle", bcast_checked));
  if (!failed)
    $display(
        "RESULT PASS: %0d cycles, %0d down and %0d up, %0d answers, %0d Faults, %0d LockReqs, %0d Unlocks, %0d restarts, %0d stale, %0d dropped",
        cycle,
        sent_down,
        sent_up,
        answers_sent,
        faults_sent,
        lockreqs_sent,
        unlocks_sent,
        restarts_seen,
        acks_dropped,
        members_dropped
    );
  if (!failed && test_name == "random")
    $display(
        "random events: %0d master restarts, %0d member restarts, %0d link losses, %0d resets, %0d replays, %0d answers behind a replay's Fault",
        master_inits,
        member_inits,
        link_downs,
        relay_resets,
        replays_seen,
        faults_ahead
    );
  $finish;
end

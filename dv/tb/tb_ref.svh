// The master socket sends its own LockReq messages through a loopback that is not
// seen at the ports, one per cycle, so only a window of arrival is known.
localparam int unsigned LocalArrivalSlack = NumClusters + 16;
// One cycle for the receiver to sample link_rx, then at most 2 to the ports
localparam int unsigned StopSlack = 3;
localparam int unsigned GrantSlack = 8;  // arbiter grant to StopReq on the link
localparam int unsigned FairnessTenures = 64;
// An MMIO read completing this close to the access timeout may go either way.
localparam int unsigned AccessSlack = 2;
// The flush watchdog starts when the master queues Flush, a few cycles before
// the link carries it.
localparam int unsigned FlushSlack = 8;
// The abort-ack timer starts when the master queues Abort, a few cycles before
// the link carries it.
localparam int unsigned AbortSlack = 8;
// An AbortAck's way back beyond the link latencies: the peer's stop controller,
// an acknowledgement interval and a message queued behind others
localparam int unsigned AbortAckSlack = 128;
// The specification gives no delay from the InitAck that brings a dropped link
// back to the intake, so a request taken this soon after may go either way.
localparam int unsigned LinkUpSlack = 4;
// A link drop shows on the link only when the socket's Init leaves, three cycles
// after the drop, and the intake may answer its waiting requests before that.
localparam int unsigned DropSeenSlack = 6;
// The init timer starts in the first cycle after the master's reset, and its
// Resume is queued a few cycles before the link carries it.
localparam int unsigned InitSlack = 8;
// The messenger's delivery of Grant is not seen at the ports. The deadline is
// taken from Grant's arrival on link_rx, or from the executor's first access
// when that comes sooner, and this slack covers the messenger's delivery and
// the executor's request waiting for the fabric's ready.
localparam int unsigned DeadlineSlack = 16;
// A commit seen at the executor port this close to the socket taking StopReq,
// Init or a link drop may fall on either side of it inside the copy.
localparam int unsigned CommitSlack = 16;
// The master queues Grant, Abort or Resume a few cycles before the link carries
// it, so one of them can follow a replay that the master sends by this much
// and still have been decided before the report.
localparam int unsigned ReportSlack = 8;
// The relay's Fault of a member's replay leaves a few cycles after the relay
// takes the replay, behind any answer that is already queued.
localparam int unsigned FaultSlack = 32;

// ACCESS LIMIT AND TAIL FLOOR
localparam int unsigned AccessLimitMax = 2048;  // hardware maximum of the access limit
localparam int unsigned TailAccesses = 6;  // timed accesses of a lock across two MMIO lines
localparam int unsigned LocalLimitMax = (1 << 20) - 1;

class tb_lock;
  int unsigned socket;
  int unsigned cluster;
  requester_t requester;
  fab_req_t req;
  int unsigned size_bytes;
  lock_class_e lclass;
  bit expect_error = 1'b0;
  longint accept_cycle;
  bit lockreq_sent = 1'b0;  // seen leaving on the link to the master
  bit arrived = 1'b0;
  longint arrival_min;
  longint arrival_max;
  int unsigned tenures_at_arrival;
  int unsigned grants_at_arrival;
  bit exact_arrival = 1'b0;
  bit granted = 1'b0;
  int epoch = -1;
  longint grant_cycle;
  bit lost = 1'b0;  // intake or master reset took it
  bit answer_owed = 1'b0;  // its core was not reset and must get a response
  bit init_crossed = 1'b0;  // no LockReq on the link when the master's Init came
  bit access_lost = 1'b0;  // an MMIO access of the executor expired
  bit down_edge = 1'b0;  // taken just as its socket's link to the master came back
  bit down_offer = 1'b0;  // offered before a link-down stop, taken once the link was back
  bit expect_trap = 1'b0;
  bit expect_deny = 1'b0;

  // execution
  line_addr_t lines[$];
  bit line_mmio[$];
  line_t old_line[line_addr_t];
  bit read_seen[line_addr_t];
  bit poison_seen = 1'b0;
  bit values_known = 1'b0;
  operand_t old_value;
  operand_t new_value;
  bit do_write;
  int unsigned writes_seen = 0;
  int unsigned writes_issued = 0;  // data writes, poison left out
  bit write_issued = 1'b0;
  bit mmio_read_issued = 1'b0;  // commit point of a lock with an MMIO line passed
  bit debt_taken = 1'b0;  // took a completion with debt
  longint first_access = -1;  // at the executor port
  longint grant_arrival = -1;  // Grant on the holder's link input, -1 through the loopback
  bit deadline_fault = 1'b0;  // ended at its commit deadline without committing
  int unsigned hold_smallest = HoldLimitMax;  // hold limit in use for its epoch
  int unsigned hold_largest = HoldLimitMax;
  int read_tag[line_addr_t];
  longint mmio_open[int];  // MMIO accesses taken by the fabric and not completed, by tag
  longint read_issue_cycle[line_addr_t];  // at the executor port
  longint read_return_cycle[line_addr_t];
  longint last_completion = -1;  // at the executor port
  bit write_done[line_addr_t];
  longint write_cycle[line_addr_t];  // at the home or the device
  int write_tag[line_addr_t];
  bit write_complete[line_addr_t];
  int unsigned confirms = 0;
  bit complete = 1'b0;
  longint commit_cycle = -1;  // commit point at the executor port
  longint settled_cycle = -1;  // last executor completion or expiry
endclass

// Transaction-level reference: lock protocol on the links, locked-operation
// results, grant order, and the hold invariants.
class tb_ref;
  tb_env env;
  tb_cfg cfg;

  tb_lock active[int];  // by requester
  tb_lock all_locks[$];
  tb_lock holder;  // lock whose executor is running
  int unsigned tenures = 0;
  int unsigned grants_since_reset = 0;  // rotates the socket priority
  longint last_stop_cycle = -1;
  int unsigned locks_ok = 0;
  int unsigned locks_faulted = 0;

  // GRANT STATISTICS
  // The 64-tenure bound and the age order across tenants hold only while every
  // tenant is eligible, so tests with limited budgets switch both checks off.
  bit check_grant_bound = 1'b1;
  bit check_age_all_tenants = 1'b1;
  bit check_age = 1'b1;
  int unsigned grant_bound = FairnessTenures;
  int unsigned worst_wait_tenures = 0;
  longint waiting_at_grant_sum = 0;
  int unsigned grants_measured = 0;

  // TENANT POLICY AND BUDGETS
  // Policies as written to each copy. A deny-mode tenant whose lock bucket never
  // refills has a known number of tokens, so its Deny answers are exact.
  int unsigned policy[MaxSockets][NumTenants][NumLockClasses];
  bit frozen_deny[NumTenants];
  int frozen_tokens[NumTenants];
  int unsigned trapped[MaxSockets][NumTenants];
  int unsigned counted[MaxSockets][NumTenants];
  int unsigned denied[MaxSockets][NumTenants];
  int unsigned granted[NumTenants];
  longint quiesced[NumTenants];  // StopReq to Resume, charged at Resume
  int unsigned epoch_tenant[int];
  int unsigned aborts_by_cause[int];
  int unsigned replays_on_link[MaxSockets][MaxSockets];

  // LINK MONITOR
  bit tx_synced[MaxSockets][MaxSockets];
  int unsigned tx_next[MaxSockets][MaxSockets];
  bit rx_synced[MaxSockets][MaxSockets];
  int unsigned rx_next[MaxSockets][MaxSockets];
  int unsigned replays = 0;
  int unsigned messages_sent[msg_type_e];

  // EPOCH STATE SEEN ON THE LINKS
  bit link_open[MaxSockets];  // master to peer: StopReq sent, Resume not yet
  int link_epoch[MaxSockets];
  bit stop_sent[int][MaxSockets];
  longint stop_delivery[int][MaxSockets];  // StopReq at the socket's link input
  bit resume_sent[int][MaxSockets];
  longint resume_cycle[int][MaxSockets];
  bit resume_delivered[int][MaxSockets];
  bit flush_sent[int][MaxSockets];
  bit flush_acked[int][MaxSockets];
  longint flush_cycle[int][MaxSockets];  // last Flush on the link to each peer
  longint abort_ack_last[int];  // last peer AbortAck delivered at the master
  int unsigned debt_seq[int][int];  // last completion with debt, by socket and root port
  bit abort_acked[int][MaxSockets];
  longint abort_time[int];  // first Abort on any link
  bit stop_acked[int][MaxSockets];
  bit aborted[int];
  bit restart_aborted[int];  // a peer restarted while the epoch was open
  abort_cause_e abort_cause_of[int];
  lock_msg_t abort_ack_msg[int][int];  // first transmission from each peer, by socket
  bit flushed[int];
  bit debt_owed[int];
  bit debt_socket[int][MaxSockets];  // executor or root port holding order debt in the epoch
  bit unlock_seen[int];
  longint unlock_cycle[int];  // delivered at the master
  requester_t epoch_holder[int];
  int open_epoch = -1;
  longint stop_time[int];
  longint resume_time[int];

  longint restart_cycle[MaxSockets];  // reset, or Init delivered at the master
  bit master_resync[MaxSockets];  // master's Init at the socket, its InitAck not yet sent
  bit old_session[MaxSockets];  // master reset, the socket's InitAck not yet sent

  // REPLAY REPORTS OF THE MASTER
  longint replay_report[int];  // first report of a message of the open epoch
  bit replay_received[int];  // that report is of a message the master delivered
  msg_type_e replay_type[int];
  int replay_member[int];  // relayed member whose replayed answer the relay took, or -1
  longint fault_report[int];  // relay's Fault of the open epoch taken by the system master
  msg_type_e fault_type[int];
  int fault_member[int];
  int unsigned member_reports_unchecked = 0;  // relay's upward window full at the report

  // ROOT-PORT ORDER DEBT
  longint port_debt_at[MaxSockets];  // last completion with debt, -1 once Resume cleared it
  longint port_debt_cleared[MaxSockets];

  // COMMIT RECORD
  // Last cycle in which the socket took StopReq, the master's Init or the drop
  // of its link to the master, or left its own reset
  longint commit_since[MaxSockets];
  longint socket_reset_at[MaxSockets];
  int unsigned commit_checks = 0;
  int unsigned commit_undecided = 0;  // too close to the window's start to tell

  // LINK LOSS
  // While a socket's link to the master is lost, its waiting requests may be
  // faulted, and a LockReq of a faulted entry may still reach the master.
  bit link_lossy[MaxSockets];
  bit stale_allowed[MaxSockets];
  int unsigned stale_lockreqs = 0;
  bit stale_grant[int];

  // LINK CUTS
  // Cycles in which a test cut either direction of a socket's link to the master
  longint cut_start[MaxSockets][$];
  longint cut_end[MaxSockets][$];  // -1 while the cut lasts
  bit cut_now[MaxSockets];

  // TIMERS AS WRITTEN OVER APB
  int unsigned timer[MaxSockets][string];  // by register name
  longint limit_changed = -1;  // last change of the master's abort-ack or local limit
  int unsigned limit_before;
  int unsigned local_before;
  int unsigned abort_ack_limit[int];  // by epoch, latched at StopReq
  int unsigned local_limit_sent[int];  // by epoch, as the first StopReq carried it
  int unsigned abort_link_timeout[MaxSockets];  // largest link timeout since the open abort began
  int unsigned stop_link_timeout[int];  // by epoch, the system master's as StopReq carries it
  int unsigned hold_before;
  int unsigned link_before;
  int unsigned hold_latched[int];  // by epoch, the hold limit in use at StopReq
  int unsigned hold_latched_alt[int];  // the value before a write just ahead of StopReq
  int unsigned link_limit_sent[int];  // by epoch, as the first StopReq carried it

  // INIT PHASE OF THE MASTER
  longint master_reset = -1;
  int unsigned init_limit;  // smallest init timeout in use since the master's reset
  bit init_open[MaxSockets];  // master reset, its first Resume to the socket not yet sent
  longint init_ack_cycle[MaxSockets];  // InitAck delivered at the master since its reset
  longint init_resume[MaxSockets];  // first Resume to the socket after the master's reset
  longint master_init_at[MaxSockets];  // master's Init or a link drop at the socket
  bit resumed_since_init[MaxSockets];
  longint master_down_at[MaxSockets];  // the master's end of the link went down
  // LINK DOWN AT A PEER
  // The socket's end of its link to the master went down. Its Init leaves two
  // cycles after its agents stop, and the link is back once the master's
  // InitAck of that Init reaches it.
  bit link_down[MaxSockets];
  seq_t down_init_seq[MaxSockets];
  longint down_stop[MaxSockets];
  longint link_up_at[MaxSockets];
  int unsigned down_offers_served = 0;
  int early_abort_index[$];  // waiting requests answered RspFaultAbort, drop not yet seen
  longint early_abort_cycle[$];
  int unsigned early_abort_socket[$];
  longint early_abort_accept[$];

  // SOCKET STOP WINDOWS
  bit socket_stopped[MaxSockets];
  longint socket_stop_start[MaxSockets];
  // The relay's own socket takes StopReq and Init from its member queue through
  // the loopback, with no fixed delay, so its stop start is known only once the
  // relay's answer for the group leaves.
  bit stop_start_unbounded[MaxSockets];
  int unsigned relay_stops_bounded[msg_type_e];  // by the relay's answer that bounded them
  int unsigned relay_stops_unbounded = 0;  // released with no bound
  bit socket_fresh[MaxSockets];  // stopped since reset, accepts any epoch
  int socket_stop_epoch[MaxSockets];  // epoch of the last StopReq delivered

  bit socket_drained[MaxSockets];  // StopAck sent, Resume not yet delivered
  int unsigned stop_acks_after_resume = 0;
  bit socket_flushing[MaxSockets];

  // HOLD WINDOW
  bit hold_open = 1'b0;
  int unsigned hold_socket;
  int unsigned rmw_open[MaxSockets];
  bit expired_tag[MaxSockets][int];  // executor accesses given up at the access timeout
  int unsigned late_dropped = 0;  // late executor completions dropped at a root port
  int unsigned stray_completions = 0;
  bit trace;  // print every lock message as it leaves
  tb_relay_ref relay;  // checks of the relay in a grouped build, null otherwise

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    trace = $test$plusargs("trace_messages");
    if (cfg.grouped) relay = new(env, this);
    foreach (tx_synced[i, j]) begin
      tx_synced[i][j] = 1'b0;
      rx_synced[i][j] = 1'b0;
    end
    foreach (link_open[i]) begin
      link_open[i] = 1'b0;
      socket_stopped[i] = 1'b1;
      socket_stop_start[i] = 0;
      stop_start_unbounded[i] = 1'b0;
      socket_fresh[i] = 1'b1;
      socket_stop_epoch[i] = -1;
      rmw_open[i] = 0;
      socket_drained[i] = 1'b0;
      socket_flushing[i] = 1'b0;
      restart_cycle[i] = -1;
      master_resync[i] = 1'b0;
      old_session[i] = 1'b0;
      link_lossy[i] = 1'b0;
      stale_allowed[i] = 1'b0;
      cut_now[i] = 1'b0;
      reset_timers(i);
      init_open[i] = 1'b0;
      init_ack_cycle[i] = -1;
      init_resume[i] = -1;
      master_init_at[i] = -1;
      resumed_since_init[i] = 1'b0;
      master_down_at[i] = -1;
      link_down[i] = 1'b0;
      down_stop[i] = -1;
      link_up_at[i] = -1;
      commit_since[i] = 0;
      socket_reset_at[i] = 0;
      port_debt_at[i] = -1;
      port_debt_cleared[i] = -1;
    end
    limit_before = abort_ack_limit_of_master();
    local_before = local_limit_of_master();
    hold_before  = hold_limit_of_master();
    link_before  = timer[master()]["TIMER_LINK"];
    foreach (policy[s, t, k]) policy[s][t][k] = PolicyAllow;
    foreach (frozen_deny[t]) begin
      frozen_deny[t] = 1'b0;
      frozen_tokens[t] = 0;
      granted[t] = 0;
      quiesced[t] = 0;
    end
    foreach (replays_on_link[s, d]) replays_on_link[s][d] = 0;
    foreach (trapped[s, t]) begin
      trapped[s][t] = 0;
      counted[s][t] = 0;
      denied[s][t]  = 0;
    end
  endfunction

  function int master();
    return int'(cfg.master);
  endfunction

  // Last restart of a socket, and for a relay of any socket of its group,
  // since the system master treats those as the relay's own
  function longint restart_of(int unsigned socket);
    longint last;
    last = restart_cycle[socket];
    if (cfg.is_relay(socket))
      for (int s = 0; s < cfg.num_sockets; s++)
      if (cfg.relayed_member(s) && restart_cycle[s] > last) last = restart_cycle[s];
    return last;
  endfunction

  // REGISTER TABLE
  function int reg_index(string name);
    for (int i = 0; i < TbNumRegs; i++) if (TbRegName[i] == name) return i;
    env.error($sformatf("register %s is not in the register table", name));
    return 0;
  endfunction

  // TIMERS
  function int unsigned reset_value(string name);
    return int'(TbRegReset[reg_index(name)]);
  endfunction

  function bit is_timer(string name);
    case (name)
      "TIMER_LINK", "TIMER_STOP", "TIMER_HOLD", "TIMER_FLUSH", "TIMER_ABORT_ACK", "TIMER_INIT",
          "TIMER_ACCESS":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function void reset_timers(int unsigned socket);
    for (int i = 0; i < TbNumRegs; i++)
    if (is_timer(TbRegName[i])) timer[socket][TbRegName[i]] = int'(TbRegReset[i]);
  endfunction

  function int unsigned larger(int unsigned a, int unsigned b);
    return a > b ? a : b;
  endfunction

  function int unsigned smaller(int unsigned a, int unsigned b);
    return a < b ? a : b;
  endfunction

  // Limit of each MMIO access of a socket's executor
  function int unsigned access_limit(int unsigned socket);
    return timer[socket]["TIMER_ACCESS"] < AccessLimitMax ? timer[socket]["TIMER_ACCESS"] :
        AccessLimitMax;
  endfunction

  // The floor holds whatever the other copies' access limits are, so it takes
  // only the master's link timeout. With two groups an answer crosses two
  // links, and the floor takes three link timeouts.
  function int unsigned tail_floor();
    return TailAccesses * AccessLimitMax + (cfg.grouped ? 3 : 1) * timer[master()]["TIMER_LINK"];
  endfunction

  function int unsigned abort_ack_limit_of_master();
    return larger(timer[master()]["TIMER_ABORT_ACK"], tail_floor());
  endfunction

  // A peer that took a Grant just before the master's reset may commit up to
  // the hold maximum after it and then run the whole tail. With two groups the
  // hierarchy's floor applies instead.
  function int unsigned init_floor();
    if (cfg.grouped) return tail_floor();
    return 2 * timer[master()]["TIMER_LINK"] + HoldLimitMax + TailAccesses * AccessLimitMax;
  endfunction

  function int unsigned init_limit_of_master();
    return larger(timer[master()]["TIMER_INIT"], init_floor());
  endfunction

  function int unsigned hold_limit_of_master();
    return timer[master()]["TIMER_HOLD"] < HoldLimitMax ? timer[master()]["TIMER_HOLD"] :
        HoldLimitMax;
  endfunction

  function int unsigned local_limit(int unsigned stop, int unsigned hold, int unsigned abort_ack,
                                    int unsigned flush, int unsigned link);
    longint sum;
    sum = longint'(stop) + longint'(hold) + longint'(abort_ack) + 2 * longint'(flush) +
        TailAccesses * AccessLimitMax + (cfg.grouped ? 9 : 4) * longint'(link);
    return sum > LocalLimitMax ? LocalLimitMax : int'(sum);
  endfunction

  function int unsigned local_limit_of_master();
    int m;
    m = master();
    return local_limit(
        timer[m]["TIMER_STOP"],
        hold_limit_of_master(),
        timer[m]["TIMER_ABORT_ACK"],
        timer[m]["TIMER_FLUSH"],
        timer[m]["TIMER_LINK"]
    );
  endfunction

  // A write that completed without PSLVERR, seen at the clock edge
  function void apb_write(int unsigned socket, int unsigned addr, logic [31:0] data,
                          logic [3:0] strb);
    logic [31:0] value;
    int unsigned old_limit;
    int unsigned old_local;
    int unsigned old_hold;
    int unsigned old_link;
    string name;
    name = "";
    for (int i = 0; i < TbNumRegs; i++) if (TbRegOffset[i] == addr) name = TbRegName[i];
    if (!is_timer(name)) return;
    value = 32'(timer[socket][name]);
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    value = value & 32'hfffff;
    old_limit = abort_ack_limit_of_master();
    old_local = local_limit_of_master();
    old_hold = hold_limit_of_master();
    old_link = timer[master()]["TIMER_LINK"];
    timer[socket][name] = int'(value);
    if (socket == master() && (abort_ack_limit_of_master() != old_limit ||
                               local_limit_of_master() != old_local ||
                               hold_limit_of_master() != old_hold ||
                               timer[master()]["TIMER_LINK"] != old_link)) begin
      limit_before  = old_limit;
      local_before  = old_local;
      hold_before   = old_hold;
      link_before   = old_link;
      limit_changed = env.cycle;
    end
    if (socket == master() && master_reset >= 0 && init_limit_of_master() < init_limit)
      init_limit = init_limit_of_master();
    if (name == "TIMER_LINK" && timer[socket][name] > abort_link_timeout[socket])
      abort_link_timeout[socket] = timer[socket][name];
  endfunction

  // The master latches the limit when it queues StopReq, a few cycles before the
  // link carries it, so a change in those cycles leaves the smaller one.
  function bit limit_recent();
    return limit_changed >= 0 && env.cycle <= limit_changed + GrantSlack + 2;
  endfunction

  function void latch_abort_ack_limit(int epoch);
    abort_ack_limit[epoch] = abort_ack_limit_of_master();
    if (limit_recent() && limit_before < abort_ack_limit[epoch])
      abort_ack_limit[epoch] = limit_before;
  endfunction

  // LINK TIMEOUT IN USE
  // In a grouped build StopReq carries the system master's link timeout, and a
  // copy that took it replays on its links after the smaller of that and its
  // own register. A larger register on a relay would otherwise delay the
  // replay of a lost message past the system master's stop watchdog.
  function int unsigned link_timeout_in_use(int unsigned socket, int epoch);
    int unsigned own;
    own = timer[socket]["TIMER_LINK"];
    if (!stop_link_timeout.exists(epoch)) return own;
    return stop_link_timeout[epoch] < own ? stop_link_timeout[epoch] : own;
  endfunction

  // Every copy of one StopReq carries the same local limit.
  function void check_local_limit(int epoch, int unsigned destination, lock_msg_t msg);
    int unsigned expected;
    if (local_limit_sent.exists(epoch)) begin
      if (msg.local_limit != local_limit_sent[epoch])
        env.error($sformatf(
                  "StopReq %0d to socket %0d carries local limit %0d, another copy %0d",
                  epoch,
                  destination,
                  msg.local_limit,
                  local_limit_sent[epoch]
                  ));
      return;
    end
    local_limit_sent[epoch] = msg.local_limit;
    expected = local_limit_of_master();
    if (msg.local_limit != expected && !(limit_recent() && msg.local_limit == local_before))
      env.error($sformatf(
                "StopReq %0d to socket %0d carries local limit %0d, expected %0d",
                epoch,
                destination,
                msg.local_limit,
                expected
                ));
  endfunction

  // StopReq carries the master's link timeout as latched, the same in every copy.
  function void check_link_limit(int epoch, int unsigned destination, lock_msg_t msg);
    int unsigned expected;
    if (link_limit_sent.exists(epoch)) begin
      if (msg.link_limit != link_limit_sent[epoch])
        env.error($sformatf(
                  "StopReq %0d to socket %0d carries link limit %0d, another copy %0d",
                  epoch,
                  destination,
                  msg.link_limit,
                  link_limit_sent[epoch]
                  ));
      return;
    end
    link_limit_sent[epoch] = msg.link_limit;
    expected = timer[master()]["TIMER_LINK"];
    if (msg.link_limit != expected && !(limit_recent() && msg.link_limit == link_before))
      env.error($sformatf(
                "StopReq %0d to socket %0d carries link limit %0d, expected the master's link timeout %0d",
                epoch,
                destination,
                msg.link_limit,
                expected
                ));
  endfunction

  function void latch_hold_limit(int epoch);
    hold_latched[epoch] = hold_limit_of_master();
    hold_latched_alt[epoch] = limit_recent() ? hold_before : hold_latched[epoch];
  endfunction

  // Grant carries the hold limit latched at the epoch's StopReq.
  function void check_grant_limit(int epoch, lock_msg_t msg);
    timer_t carried;
    carried = msg_hold_limit(msg);
    if (!hold_latched.exists(
            epoch
        ) || carried == timer_t'(hold_latched[epoch]) ||
            carried == timer_t'(hold_latched_alt[epoch]))
      return;
    env.error($sformatf(
              "Grant %0d carries hold limit %0d, expected %0d as latched at its StopReq",
              epoch,
              carried,
              hold_latched[epoch]
              ));
  endfunction

  function int unsigned abort_ack_limit_in_use(int epoch);
    return abort_ack_limit.exists(epoch) ? abort_ack_limit[epoch] : abort_ack_limit_of_master();
  endfunction

  // LOCK BYTES
  function paddr_t byte_address(tb_lock lock, int unsigned k);
    paddr_t first;
    paddr_t page_end;
    paddr_t address;
    first = lock.req.addr;
    page_end = {first[PaW-1:PageOffsetW] + 1'b1, 12'd0};
    address = first + k;
    if (address >= page_end) address = {lock.req.page_hi, 12'd0} + (address - page_end);
    return address;
  endfunction

  function void lock_accepted(int unsigned socket, int unsigned cluster, fab_req_t req);
    tb_lock lock;
    paddr_t last;
    int index;
    lock = new();
    lock.socket = socket;
    lock.cluster = cluster;
    lock.requester = requester_of(socket_t'(socket), cluster_t'(cluster));
    lock.req = req;
    lock.accept_cycle = env.cycle;
    index = int'(lock.requester);
    if (active.exists(index) && !active[index].lost)
      env.error($sformatf("requester %0d has two locked requests", index));
    if (link_lossy[socket]) lock.lost = 1'b1;
    if (master_resync[socket]) lock.init_crossed = 1'b1;
    // The InitAck is sampled in the cycle after the tracker sees it arrive.
    if (link_down[socket] || env.cycle == link_up_at[socket]) begin
      lock.lost = 1'b1;
      lock.answer_owed = 1'b1;
    end else if (link_up_at[socket] >= 0 && env.cycle <= link_up_at[socket] + LinkUpSlack) begin
      lock.down_edge = 1'b1;
    end
    if (!lock.lost && !lock.down_edge && link_up_at[socket] > down_stop[socket] &&
        env.lock_offered[socket][cluster] < down_stop[socket])
      lock.down_offer = 1'b1;

    // classification
    // The undefined attribute code is malformed in every class, and attr_hi
    // only in a page split, the one class that reads it.
    if (req.amo > AmoCas || req.size > Size16 || !tb_attr_defined(req.attr)) begin
      lock.expect_error = 1'b1;
    end else begin
      lock.size_bytes = tb_size_bytes(req.size);
      last = req.addr + lock.size_bytes - 1;
      if (last[PaW-1:PageOffsetW] != req.addr[PaW-1:PageOffsetW]) begin
        lock.lclass = ClassSplitPage;
        if (!tb_attr_defined(req.attr_hi)) lock.expect_error = 1'b1;
      end else if (last[PaW-1:LineOffsetW] != req.addr[PaW-1:LineOffsetW]) begin
        lock.lclass = ClassSplitLine;
      end else if (req.attr == AttrUncached || req.attr == AttrMmio) begin
        lock.lclass = ClassUncached;
      end else begin
        lock.expect_error = 1'b1;
      end
    end
    // policy of the requester's own copy, the undefined encoding trapping
    if (!lock.expect_error) begin
      case (policy[socket][req.tenant][lock.lclass])
        PolicyAllow: ;
        PolicyCount: counted[socket][req.tenant]++;
        default: begin
          lock.expect_trap = 1'b1;
          trapped[socket][req.tenant]++;
        end
      endcase
    end
    if (!lock.expect_error && !lock.expect_trap) begin
      for (int k = 0; k < lock.size_bytes; k++) begin
        line_addr_t line;
        bit seen;
        line = tb_line_of(byte_address(lock, k));
        seen = 1'b0;
        foreach (lock.lines[i]) if (lock.lines[i] == line) seen = 1'b1;
        if (!seen) begin
          lock.lines.push_back(line);
          lock.line_mmio.push_back(tb_region(tb_line_base(line)) == RegionMmio);
        end
      end
      if (socket == master()) begin
        lock.arrived = 1'b1;
        lock.arrival_min = env.cycle;
        lock.arrival_max = env.cycle + LocalArrivalSlack;
        lock.tenures_at_arrival = tenures;
      end
    end
    active[index] = lock;
    all_locks.push_back(lock);
  endfunction

  // Attribute the lock gives to one of its lines
  function mem_attr_e line_attr(tb_lock lock, line_addr_t line);
    paddr_t base;
    base = tb_line_base(line);
    if (lock.lclass == ClassSplitPage && base[PaW-1:PageOffsetW] == lock.req.page_hi)
      return lock.req.attr_hi;
    return lock.req.attr;
  endfunction

  function line_be_t line_bytes(tb_lock lock, line_addr_t line);
    line_be_t byte_en;
    byte_en = '0;
    for (int k = 0; k < lock.size_bytes; k++) begin
      paddr_t address;
      address = byte_address(lock, k);
      if (tb_line_of(address) == line) byte_en[address[5:0]] = 1'b1;
    end
    return byte_en;
  endfunction

  function void compute_values(tb_lock lock);
    operand_t old_value;
    old_value = '0;
    for (int k = 0; k < lock.size_bytes; k++) begin
      paddr_t address;
      address = byte_address(lock, k);
      old_value[k*8+:8] = tb_line_byte(lock.old_line[tb_line_of(address)], int'(address[5:0]));
    end
    lock.old_value = old_value;
    lock.new_value = tb_amo_apply(lock.req.amo, lock.size_bytes, old_value, lock.req.operand,
                                  lock.req.compare, lock.do_write);
    lock.values_known = 1'b1;
    if (!lock.do_write || lock.poison_seen) lock.complete = 1'b1;
  endfunction

  function tb_lock holder_for(node_t src);
    if (holder == null || holder.socket != src.socket) begin
      env.error($sformatf(
                "executor of socket %0d accessed memory with no lock held there", src.socket));
      return null;
    end
    return holder;
  endfunction

  // COMMIT DEADLINE
  // The commit point is the MMIO read of a lock with an MMIO line, and the
  // first write of any other.
  function bit committed(tb_lock lock);
    return lock.mmio_read_issued || lock.write_issued;
  endfunction

  function bit commit_access(tb_lock lock, fab_req_t req);
    if (committed(lock)) return 1'b0;
    if (req.op == OpWriteUnique || req.op == OpWriteNoSnoop) return 1'b1;
    return tb_region(req.addr) == RegionMmio && req.byte_en != '0;
  endfunction

  function int unsigned hold_in_use(tb_lock lock, bit largest);
    return largest ? lock.hold_largest : lock.hold_smallest;
  endfunction

  // Last cycle at the ports in which the commit point may still be seen. The
  // Grant was delivered before the first access and soon after it arrived.
  function longint deadline_last(tb_lock lock);
    longint delivered;
    delivered = lock.first_access;
    if (lock.grant_arrival >= 0 && (delivered < 0 || lock.grant_arrival + DeadlineSlack < delivered))
      delivered = lock.grant_arrival + DeadlineSlack;
    if (delivered < 0) return -1;
    return delivered + hold_in_use(lock, 1'b1) + DeadlineSlack - 1;
  endfunction

  // Earliest cycle in which the deadline may have passed. A Grant through the
  // master's loopback comes after the epoch's StopReq.
  function bit deadline_passed(tb_lock lock);
    longint delivered;
    delivered = lock.grant_arrival >= 0 ? lock.grant_arrival : lock.grant_cycle;
    return env.cycle >= delivered + hold_in_use(lock, 1'b0);
  endfunction

  function void check_deadline(tb_lock lock, fab_req_t req);
    longint last;
    if (!commit_access(lock, req)) return;
    last = deadline_last(lock);
    if (last >= 0 && env.cycle > last)
      env.error($sformatf(
                "executor of socket %0d passed its commit point with %s in cycle %0d, after the commit deadline of epoch %0d (cycle %0d at the latest)",
                lock.socket,
                req.op.name(),
                env.cycle,
                lock.epoch,
                last
                ));
  endfunction

  // A lock that ended at its deadline sends no Unlock.
  function void check_unlock_sent(int unsigned socket, int epoch);
    for (int i = all_locks.size() - 1; i >= 0; i--) begin
      tb_lock lock;
      lock = all_locks[i];
      if (lock.socket != socket || !lock.granted || lock.epoch != epoch) continue;
      if (lock.deadline_fault)
        env.error(
            $sformatf(
            "socket %0d sent Unlock %0d after its lock ended at the commit deadline", socket, epoch
            ));
      return;
    end
  endfunction

  // A committed operation that ends after its socket took the master's Init
  // keeps the core's result until the socket's next Resume.
  function void check_result_held(tb_lock lock, int index);
    longint taken;
    if (lock.socket == master() || !committed(lock)) return;
    taken = master_init_at[lock.socket];
    if (taken < 0 || taken < lock.grant_cycle || resumed_since_init[lock.socket]) return;
    if (lock.last_completion > taken + StopSlack)
      env.error($sformatf(
                "requester %0d answered before Resume, though its operation ended in cycle %0d after the master's Init reached socket %0d in cycle %0d",
                index,
                lock.last_completion,
                lock.socket,
                taken
                ));
  endfunction

  // EXECUTOR ACCESSES
  function void rmw_request(int unsigned socket, fab_req_t req);
    rmw_open[socket]++;
    foreach (rmw_open[s])
    if (s != socket && rmw_open[s] != 0)
      env.error($sformatf("executors of sockets %0d and %0d active together", s, socket));
    if (holder != null && holder.socket == socket && !hold_open) begin
      hold_open   = 1'b1;
      hold_socket = socket;
    end
    if (holder == null || holder.socket != socket) begin
      env.error($sformatf(
                "executor of socket %0d issued %s with no lock granted to it", socket, req.op.name()
                ));
      return;
    end
    if (holder.access_lost && !holder.lost)
      env.error($sformatf(
                "executor of socket %0d issued %s after an MMIO access of its lock expired",
                socket,
                req.op.name()
                ));
    if (holder.first_access < 0) holder.first_access = env.cycle;
    check_deadline(holder, req);
    if (commit_access(holder, req)) holder.commit_cycle = env.cycle;
    if (tb_region(req.addr) == RegionMmio) holder.mmio_open[int'(req.tag)] = env.cycle;
    if (req.op == OpWriteUnique || req.op == OpWriteNoSnoop) begin
      holder.write_issued = 1'b1;
      if (!req.poison) holder.writes_issued++;
    end else if (req.byte_en != '0 || req.op != OpReadNoSnoop) begin
      holder.read_tag[tb_line_of(req.addr)] = int'(req.tag);
      holder.read_issue_cycle[tb_line_of(req.addr)] = env.cycle;
      if (tb_region(req.addr) == RegionMmio) holder.mmio_read_issued = 1'b1;
    end
  endfunction

  // The executor gives up an MMIO read that its device never answers.
  function void rmw_access_lost(fab_req_t req);
    tb_lock lock;
    lock = holder_for(req.src);
    if (lock == null) return;
    if (rmw_open[lock.socket] != 0) rmw_open[lock.socket]--;
    lock.access_lost = 1'b1;
    lock.complete = 1'b1;
    lock.settled_cycle = env.cycle;
  endfunction

  // A root port drops the completion of an executor read given up before its
  // epoch's Resume. That is no stray, so only the expired access is closed.
  function void rmw_late_dropped(int unsigned socket, tag_t tag);
    expired_tag[socket].delete(int'(tag));
    late_dropped++;
  endfunction

  function void rmw_completion(int unsigned socket, tag_t tag);
    if (expired_tag[socket].exists(int'(tag))) begin
      expired_tag[socket].delete(int'(tag));
      stray_completions++;
      return;
    end
    if (rmw_open[socket] == 0)
      env.error($sformatf("executor of socket %0d got a completion with nothing open", socket));
    else rmw_open[socket]--;
    if (holder != null && holder.socket == socket) begin
      holder.last_completion = env.cycle;
      holder.settled_cycle   = env.cycle;
      holder.mmio_open.delete(int'(tag));
      foreach (holder.write_tag[line])
      if (holder.write_tag[line] == int'(tag)) holder.write_complete[line] = 1'b1;
      foreach (holder.read_tag[line])
      if (holder.read_tag[line] == int'(tag) && !holder.read_return_cycle.exists(line))
        holder.read_return_cycle[line] = env.cycle;
    end
  endfunction

  function void rmw_read(fab_req_t req, line_t prior, bit poison);
    tb_lock lock;
    line_addr_t line;
    bit known;
    lock = holder_for(req.src);
    if (lock == null) return;
    line  = tb_line_of(req.addr);
    known = 1'b0;
    foreach (lock.lines[i]) if (lock.lines[i] == line) known = 1'b1;
    if (!known) begin
      env.error($sformatf("executor read line %h outside its lock", line));
      return;
    end
    if (lock.read_seen.exists(line)) begin
      env.error($sformatf("executor read line %h twice", line));
      return;
    end
    if (lock.writes_seen != 0) env.error("executor read after its first write");
    if (line_attr(lock, line) != AttrWriteBack) begin
      if (req.op != OpReadNoSnoop)
        env.error($sformatf("executor read of uncached line %h with %s", line, req.op.name()));
      else if (req.byte_en != line_bytes(lock, line))
        env.error($sformatf(
                  "executor read of line %h enables %h, expected %h",
                  line,
                  req.byte_en,
                  line_bytes(
                      lock, line
                  )
                  ));
    end else if (req.op != OpReadUnique) begin
      env.error($sformatf("executor read of cacheable line %h with %s", line, req.op.name()));
    end
    lock.old_line[line]  = prior;
    lock.read_seen[line] = 1'b1;
    if (poison) lock.poison_seen = 1'b1;
    if (lock.read_seen.num() == lock.lines.size()) compute_values(lock);
  endfunction

  function void rmw_write(fab_req_t req);
    tb_lock lock;
    line_addr_t line;
    line_be_t expected_be;
    line_t expected_data;
    lock = holder_for(req.src);
    if (lock == null) return;
    line = tb_line_of(req.addr);
    if (!lock.values_known) begin
      env.error($sformatf("executor wrote line %h before reading every line", line));
      return;
    end
    if (req.poison) begin
      if (!under_abort(lock.epoch))
        env.error($sformatf("executor wrote poison to line %h outside an abort", line));
      else if (!torn_split(lock))
        env.error($sformatf("executor poisoned line %h of a lock that no abort tore", line));
      else if (line_attr(lock, line) != AttrWriteBack)
        env.error($sformatf("executor poisoned line %h, which is not cacheable", line));
      lock.write_done[line] = 1'b1;
      return;
    end
    if (!lock.do_write) env.error("compare-and-swap that failed wrote memory");
    if (req.op != ((line_attr(lock, line) == AttrWriteBack) ? OpWriteUnique : OpWriteNoSnoop))
      env.error($sformatf("executor wrote line %h with %s", line, req.op.name()));
    if (lock.poison_seen) env.error("executor wrote after reading poisoned data");
    if (lock.write_done.exists(line)) env.error($sformatf("executor wrote line %h twice", line));

    // lower line first, the second only after the first completed
    foreach (lock.lines[i]) begin
      if (lock.lines[i] < line && !lock.write_done.exists(lock.lines[i]))
        env.error("split lock wrote its higher line first");
      if (lock.lines[i] < line && lock.write_done.exists(
              lock.lines[i]
          ) && !lock.write_complete.exists(
              lock.lines[i]
          ))
        env.error("split lock started its second write before the first completed");
    end

    expected_be   = '0;
    expected_data = '0;
    for (int k = 0; k < lock.size_bytes; k++) begin
      paddr_t address;
      address = byte_address(lock, k);
      if (tb_line_of(address) == line) begin
        expected_be[address[5:0]] = 1'b1;
        expected_data[int'(address[5:0])*8+:8] = lock.new_value[k*8+:8];
      end
    end
    if (req.byte_en != expected_be)
      env.error($sformatf(
                "executor write to line %h enables %h, expected %h", line, req.byte_en, expected_be
                ));
    for (int b = 0; b < LineBytes; b++)
    if (expected_be[b] && req.data[b*8+:8] != expected_data[b*8+:8]) begin
      env.error($sformatf(
                "executor wrote %h at byte %0d of line %h, expected %h",
                req.data[b*8+:8],
                b,
                line,
                expected_data[b*8+:8]
                ));
      break;
    end
    if (tb_region(req.addr) != RegionMmio) begin
      env.mem.write_golden(line, expected_data, expected_be);
      lock.write_tag[line] = int'(req.tag);
    end
    lock.write_done[line]  = 1'b1;
    lock.write_cycle[line] = env.cycle;
    lock.writes_seen++;
    check_complete(lock);
  endfunction

  function void rmw_confirm(fab_req_t req);
    tb_lock lock;
    line_addr_t line;
    lock = holder_for(req.src);
    if (lock == null) return;
    line = tb_line_of(req.addr);
    if (!lock.write_done.exists(line))
      env.error($sformatf("zero-length read of line %h before the write it confirms", line));
    lock.confirms++;
    lock.write_complete[line] = 1'b1;
    check_device(lock, line);
    check_complete(lock);
  endfunction

  // The master aborts an open epoch when a peer restarts or its link goes down.
  // With two sockets that Abort travels only on the loopback and to the
  // restarting peer, so it may never be seen on a link.
  function bit under_abort(int epoch);
    return aborted.exists(epoch) || restart_aborted.exists(epoch);
  endfunction

  // A split lock without an MMIO line whose first write was issued and whose
  // second was not, as an abort leaves it
  function bit torn_split(tb_lock lock);
    if (lock.lines.size() != 2 || lock.writes_issued != 1) return 1'b0;
    foreach (lock.line_mmio[i]) if (lock.line_mmio[i]) return 1'b0;
    return 1'b1;
  endfunction

  // A result with order debt leaves only after Resume reached the holder's socket.
  function bit resumed_at_holder(tb_lock lock);
    if (lock.socket == master()) return resume_sent_all(lock.epoch);
    return resume_delivered.exists(lock.epoch) && resume_delivered[lock.epoch][lock.socket];
  endfunction

  function void check_complete(tb_lock lock);
    if (lock.write_done.num() == lock.lines.size()) lock.complete = 1'b1;
  endfunction

  // Writes by anyone but the executor, at their point of coherence
  function void note_write(line_addr_t line, node_t src);
    if (holder == null || !hold_open || holder.complete) return;
    foreach (holder.lines[i])
    if (holder.lines[i] == line && holder.read_seen.exists(line))
      env.error($sformatf(
                "node %0d.%0d wrote line %h between the locked read and write",
                src.socket,
                src.agent,
                line
                ));
  endfunction

  // The root port of the device keeps the debt, and the executor that takes the
  // completion reports it.
  function void note_debt(int unsigned socket);
    port_debt_at[socket] = env.cycle;
    if (holder != null) holder.debt_taken = 1'b1;
    if (open_epoch < 0) return;
    debt_owed[open_epoch] = 1'b1;
    debt_socket[open_epoch][socket] = 1'b1;
    if (holder != null && holder.epoch == open_epoch) debt_socket[open_epoch][holder.socket] = 1'b1;
  endfunction

  // Device order of the completion that passed held writes with debt
  function void note_debt_order(int unsigned socket, int unsigned port, int unsigned seq);
    if (open_epoch < 0) return;
    debt_seq[open_epoch][socket*NumRootPorts+port] = seq;
  endfunction

  // An offer made before the port saw stop stays open and may be taken later.
  function void check_accept(int unsigned socket, longint offered);
    if (socket_stopped[socket] && !stop_start_unbounded[socket] &&
        env.cycle > socket_stop_start[socket] && offered > socket_stop_start[socket])
      env.error($sformatf("socket %0d accepted a new request while stopped", socket));
  endfunction

  // CORE RESPONSES
  function void lock_response(int unsigned socket, int unsigned cluster, fab_req_t req,
                              fab_rsp_t rsp);
    tb_lock lock;
    int index;
    operand_t mask;
    index = int'(requester_of(socket_t'(socket), cluster_t'(cluster)));
    if (!active.exists(index)) begin
      env.error($sformatf("locked response to requester %0d with none outstanding", index));
      return;
    end
    lock = active[index];
    active.delete(index);
    if (holder == lock) holder = null;
    if (lock.down_edge && !lock.granted && rsp.status == RspFaultAbort) begin
      locks_faulted++;
      return;
    end
    if (lock.expect_trap || lock.expect_deny) begin
      if (rsp.status != (lock.expect_trap ? RspFaultTrap : RspFaultDeny))
        env.error($sformatf(
                  "locked request of requester %0d answered %s, expected %s",
                  index,
                  rsp.status.name(),
                  lock.expect_trap ? "RspFaultTrap" : "RspFaultDeny"
                  ));
      if (lock.expect_deny) denied[socket][lock.req.tenant]++;
      locks_faulted++;
      return;
    end
    if (lock.expect_error) begin
      if (rsp.status != RspError)
        env.error($sformatf(
                  "locked request of requester %0d answered %s, expected RspError",
                  index,
                  rsp.status.name()
                  ));
      return;
    end
    if (lock.access_lost) begin
      if (rsp.status != RspError)
        env.error($sformatf(
                  "requester %0d answered %s after an MMIO access expired, expected RspError",
                  index,
                  rsp.status.name()
                  ));
      if (rsp.result != '0)
        env.error($sformatf(
                  "requester %0d got result %h with RspError, expected 0", index, rsp.result));
      locks_faulted++;
      return;
    end
    if (lock.init_crossed && !lock.lockreq_sent && !lock.granted) begin
      if (rsp.status != RspFaultAbort)
        env.error($sformatf(
                  "requester %0d sent no LockReq across the master's restart but got %s",
                  index,
                  rsp.status.name()
                  ));
      locks_faulted++;
      return;
    end
    if (lock.lost && !lock.granted) begin
      if (rsp.status != RspFaultAbort)
        env.error($sformatf(
                  "requester %0d lost its lock to a reset but got %s", index, rsp.status.name()));
      locks_faulted++;
      return;
    end
    if (!lock.granted && rsp.status == RspFaultAbort) begin
      early_abort_index.push_back(index);
      early_abort_cycle.push_back(env.cycle);
      early_abort_socket.push_back(socket);
      early_abort_accept.push_back(lock.accept_cycle);
      locks_faulted++;
      return;
    end
    if (!lock.granted) begin
      env.error($sformatf("requester %0d answered %s without a grant", index, rsp.status.name()));
      return;
    end
    mask = tb_size_mask(lock.size_bytes);
    check_result_held(lock, index);
    if (rsp.status == RspFaultAbort && !committed(lock) && deadline_passed(lock))
      lock.deadline_fault = 1'b1;
    if (rsp.status == RspFaultAbort && !lock.lost && !under_abort(lock.epoch)) begin
      if (committed(lock))
        env.error($sformatf(
                  "requester %0d got RspFaultAbort after its commit point, with no abort", index));
      else if (!lock.deadline_fault)
        env.error($sformatf(
                  "requester %0d got RspFaultAbort with no abort, before its commit deadline", index
                  ));
      locks_faulted++;
      return;
    end
    if (lock.lost || (under_abort(lock.epoch) && !unlock_seen.exists(lock.epoch))) begin
      case (rsp.status)
        RspFaultAbort: begin
          if (lock.write_issued)
            env.error($sformatf("requester %0d got RspFaultAbort after a write was issued", index));
          if (lock.mmio_read_issued && !lock.lost)
            env.error($sformatf(
                      "requester %0d got RspFaultAbort after its MMIO read was issued", index));
        end
        RspFaultPoison:
        if (!lock.lost && !lock.poison_seen && !torn_split(lock))
          env.error($sformatf(
                    "requester %0d got RspFaultPoison with no poisoned read and no torn split write",
                    index
                    ));
        RspOk: begin
          if (!lock.complete)
            env.error($sformatf("requester %0d got RspOk for an incomplete aborted lock", index));
          if (debt_owed.exists(lock.epoch) && !resumed_at_holder(lock))
            env.error($sformatf(
                      "aborted lock of requester %0d with order debt answered before Resume", index
                      ));
        end
        default:
        env.error($sformatf("aborted lock of requester %0d answered %s", index, rsp.status.name()));
      endcase
      if (rsp.status == RspOk && (rsp.result & mask) != (lock.old_value & mask))
        env.error($sformatf(
                  "lock of requester %0d returned %h, expected %h",
                  index,
                  rsp.result & mask,
                  lock.old_value & mask
                  ));
      if (rsp.status == RspOk) check_result_width(index, lock, rsp);
      if (rsp.status == RspOk) locks_ok++;
      else locks_faulted++;
      return;
    end
    if (lock.poison_seen) begin
      if (rsp.status != RspFaultPoison)
        env.error($sformatf("requester %0d read poison but got %s", index, rsp.status.name()));
      return;
    end
    if (rsp.status != RspOk) begin
      env.error($sformatf(
                "lock of requester %0d answered %s, expected RspOk", index, rsp.status.name()));
      return;
    end
    if (!lock.complete) begin
      env.error($sformatf("lock of requester %0d answered before its write completed", index));
      return;
    end
    if ((rsp.result & mask) != (lock.old_value & mask))
      env.error($sformatf(
                "lock of requester %0d returned %h, expected %h",
                index,
                rsp.result & mask,
                lock.old_value & mask
                ));
    check_result_width(index, lock, rsp);
    if (debt_owed.exists(lock.epoch) && !resumed_at_holder(lock))
      env.error($sformatf("lock of requester %0d with order debt answered before Resume", index));
    if (lock.down_offer) begin
      down_offers_served++;
      env.fcov.hit("corner.offer_served_after_link_down");
    end
    foreach (lock.lines[i])
    if (lock.line_mmio[i] && lock.do_write) begin
      if (!lock.write_complete.exists(lock.lines[i]))
        env.error($sformatf(
                  "MMIO write of line %h not confirmed by a zero-length read", lock.lines[i]));
    end
    locks_ok++;
  endfunction

  function void check_result_width(int index, tb_lock lock, fab_rsp_t rsp);
    operand_t mask;
    mask = tb_size_mask(lock.size_bytes);
    if ((rsp.result & ~mask) != '0)
      env.error($sformatf(
                "lock of requester %0d returned %h, bits above %0d bytes not zero",
                index,
                rsp.result,
                lock.size_bytes
                ));
  endfunction

  function void check_device(tb_lock lock, line_addr_t line);
    paddr_t base;
    line_t  value;
    base  = tb_line_base(line);
    value = env.device_of(base).register_value(tb_reg_line_of(base));
    for (int k = 0; k < lock.size_bytes; k++) begin
      paddr_t address;
      address = byte_address(lock, k);
      if (tb_line_of(
              address
          ) == line && value[int'(address[5:0])*8+:8] != lock.new_value[k*8+:8]) begin
        env.error($sformatf(
                  "device register %h holds %h at byte %0d after the lock, expected %h",
                  base,
                  value[int'(address[5:0])*8+:8],
                  address[5:0],
                  lock.new_value[k*8+:8]
                  ));
        return;
      end
    end
  endfunction

  // The engine's results are checked at its port. Without it every atomic is unsupported.
  function void far_response(fab_req_t req, fab_rsp_t rsp);
    if (!env.cfg.far_enable && (rsp.status != RspUnsupported || rsp.result != '0))
      env.error($sformatf(
                "far atomic answered %s %h, expected RspUnsupported without the engine",
                rsp.status.name(),
                rsp.result
                ));
  endfunction

  // LINK MONITOR
  // A peer numbers on across the reset of the other end, so its sending side stays in step.
  // The relay delivers and passes on what a reset neighbour sent before its
  // reset, so the relay's receiver stays in step until the Init.
  function void link_reset(int unsigned socket);
    for (int i = 0; i < MaxSockets; i++) begin
      tx_synced[socket][i] = 1'b0;
      if (!cfg.is_relay(i)) rx_synced[socket][i] = 1'b0;
      rx_synced[i][socket] = 1'b0;
    end
  endfunction

  function void on_tx(int unsigned source, int unsigned destination, link_flit_t flit);
    if (!flit.msg_valid) return;
    if (count_sent(source, destination, flit) && source == master())
      replay_reported(flit.msg, 1'b0);
    if (destination == cfg.up_of(
            source
        ) && source != destination && flit.msg.mtype == MsgInit && flit.seq != '0)
      link_dropped(source, flit.seq);
    // The master treats its own end of a link going down as a restart of the peer.
    if (source == master() && cfg.is_child(
            destination
        ) && flit.msg.mtype == MsgInit && flit.seq != '0 && !flit.replayed) begin
      master_down_at[destination] = env.cycle;
      if (open_epoch >= 0) restart_aborted[open_epoch] = 1'b1;
    end

    // An end that sends Init has its receiver down until the peer's InitAck or
    // Init, and the peer may have numbered messages that it then dropped.
    if (flit.msg.mtype == MsgInit) rx_synced[destination][source] = 1'b0;
    if (flit.msg.src != socket_t'(source) && !(cfg.grouped && relay.src_allowed(
            source, destination, flit.msg
        )))
      env.error($sformatf("message from socket %0d names source %0d", source, flit.msg.src));
    // A session starts at Init or InitAck, and an Init is taken whatever its number.
    if (!tx_synced[source][destination] || flit.msg.mtype == MsgInit) begin
      if (flit.msg.mtype != MsgInit && flit.msg.mtype != MsgInitAck) return;
      tx_synced[source][destination] = 1'b1;
      tx_next[source][destination]   = int'(flit.seq);
    end
    if (int'(flit.seq) == tx_next[source][destination]) begin
      tx_next[source][destination] = (tx_next[source][destination] + 1) % 256;
      message_sent(source, destination, flit.msg);
    end else if (flit.replayed) begin
      replays++;
      replays_on_link[source][destination]++;
      if (relay != null && cfg.is_relay(source) && cfg.relayed_member(destination))
        relay.replay_report(destination, flit.msg);
    end else begin
      env.error($sformatf(
                "link %0d to %0d sent sequence %0d, expected %0d",
                source,
                destination,
                flit.seq,
                tx_next[source][destination]
                ));
    end
  endfunction

  // A message that a test held across a restart belongs to the old session,
  // and a receiver that follows the resynchronization rules never delivers it.
  // An InitAck names its Init in the ack field alone. A master whose own Init
  // crossed the socket's is still waiting with its receiver down, so it answers
  // with ack_valid clear.
  function void on_rx(int unsigned source, int unsigned destination, link_flit_t flit);
    bit from_member;
    if (!flit.msg_valid) return;
    if (env.links[source][destination].delivered_held) return;
    if (source == cfg.up_of(
            destination
        ) && link_down[destination] && flit.msg.mtype == MsgInitAck && !flit.replayed &&
            answers_init(
            flit.ack, down_init_seq[destination]
        )) begin
      link_down[destination]  = 1'b0;
      link_up_at[destination] = env.cycle;
    end
    if (!rx_synced[source][destination] || flit.msg.mtype == MsgInit) begin
      if (flit.msg.mtype != MsgInit && flit.msg.mtype != MsgInitAck) return;
      rx_synced[source][destination] = 1'b1;
      rx_next[source][destination]   = int'(flit.seq);
    end
    if (int'(flit.seq) != rx_next[source][destination]) return;
    rx_next[source][destination] = (rx_next[source][destination] + 1) % 256;
    from_member = relay != null && cfg.is_relay(destination) && cfg.relayed_member(source);
    if (from_member && flit.replayed) begin
      relay.replay_report(source, flit.msg);
      member_replay_reported(source, flit.msg);
    end
    if (flit.replayed && destination == master()) replay_reported(flit.msg, 1'b1);
    count_delivered(source, destination, flit);
    message_delivered(source, destination, flit.msg);
  endfunction

  // A peer whose link the master declared down since the epoch's StopReq
  // counts as restarted, and its Resume cannot leave on that link.
  function bit resume_sent_all(int epoch);
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.is_child(d)) continue;
      if (stop_time.exists(epoch) && master_down_at[d] >= stop_time[epoch]) continue;
      if (stop_sent.exists(
              epoch
          ) && stop_sent[epoch][d] && !(resume_sent.exists(
              epoch
          ) && resume_sent[epoch][d]))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit stop_arrived(int epoch, int unsigned socket);
    return stop_delivery.exists(epoch) && stop_delivery[epoch][socket] != 0;
  endfunction

  function void message_sent(int unsigned source, int unsigned destination, lock_msg_t msg);
    int epoch;
    epoch = int'(msg.epoch);
    if (trace)
      $display(
          "[%0d] %0d->%0d %s epoch %0d requester %0d cause %s committed %0b debt %0b stuck %0b/%0d",
          env.cycle,
          source,
          destination,
          msg.mtype.name(),
          epoch,
          msg.requester,
          msg.cause.name(),
          msg.committed,
          msg.debt,
          msg.stuck_valid,
          msg.stuck_agent
      );
    if (!messages_sent.exists(msg.mtype)) messages_sent[msg.mtype] = 0;
    messages_sent[msg.mtype]++;
    if (source == master()) begin
      case (msg.mtype)
        MsgStopReq: begin
          if (open_epoch != epoch && resume_time.exists(epoch)) recycle_epoch(epoch);
          if (link_open[destination])
            env.error($sformatf(
                      "StopReq %0d to socket %0d before Resume of epoch %0d",
                      epoch,
                      destination,
                      link_epoch[destination]
                      ));
          link_open[destination] = 1'b1;
          link_epoch[destination] = epoch;
          stop_sent[epoch][destination] = 1'b1;
          check_local_limit(epoch, destination, msg);
          check_link_limit(epoch, destination, msg);
          if (!epoch_holder.exists(epoch)) begin
            epoch_holder[epoch] = msg.requester;
            epoch_tenant[epoch] = int'(msg.tenant);
            latch_abort_ack_limit(epoch);
            latch_hold_limit(epoch);
            stop_link_timeout[epoch] = timer[master()]["TIMER_LINK"];
            stop_time[epoch] = env.cycle;
            grant_event(epoch, msg.requester);
            grants_since_reset++;
            last_stop_cycle = env.cycle;
            socket_stopped[master()] = 1'b1;
            socket_stop_start[master()] = env.cycle + StopSlack;
            socket_fresh[master()] = 1'b0;
          end else if (epoch_holder[epoch] != msg.requester) begin
            env.error($sformatf("StopReq %0d names two holders", epoch));
          end
        end
        MsgGrant: begin
          if (!epoch_holder.exists(epoch) || epoch_holder[epoch] != msg.requester)
            env.error($sformatf(
                      "Grant %0d names requester %0d, not the holder", epoch, msg.requester));
          for (int d = 0; d < cfg.num_sockets; d++)
          if (cfg.is_child(d) && !(stop_acked.exists(epoch) && stop_acked[epoch][d]))
            env.error($sformatf("Grant %0d before StopAck of socket %0d", epoch, d));
          if (aborted.exists(epoch)) env.error($sformatf("Grant %0d after its Abort", epoch));
          check_grant_limit(epoch, msg);
          check_replay_grant(epoch);
        end
        MsgFlush: begin
          flushed[epoch] = 1'b1;
          flush_sent[epoch][destination] = 1'b1;
          flush_cycle[epoch][destination] = env.cycle;
        end
        MsgAbort: begin
          if (open_epoch != epoch)
            env.error($sformatf("Abort of epoch %0d, which is not open", epoch));
          if (!aborted.exists(epoch)) begin
            aborts_by_cause[int'(msg.cause)]++;
            check_replay_cause(epoch, msg.cause);
          end
          aborted[epoch] = 1'b1;
          if (!abort_time.exists(epoch)) begin
            abort_time[epoch] = env.cycle;
            abort_cause_of[epoch] = msg.cause;
            foreach (abort_link_timeout[i]) abort_link_timeout[i] = timer[i]["TIMER_LINK"];
          end
        end
        MsgResume: begin
          if (init_open[destination]) check_init_resume(destination);
          if (aborted.exists(epoch) && open_epoch == epoch) check_abort_acked(epoch, destination);
          if (link_open[destination] && link_epoch[destination] != epoch)
            env.error($sformatf(
                      "Resume %0d to socket %0d closes epoch %0d",
                      epoch,
                      destination,
                      link_epoch[destination]
                      ));
          if (debt_owed.exists(epoch) && !aborted.exists(epoch)) check_flush_acked(epoch);
          if (aborted.exists(epoch) && open_epoch == epoch) check_abort_flush(epoch);
          if (!resume_sent.exists(epoch)) begin
            check_debt_visible(epoch);
            check_replay_abort(epoch);
          end
          check_resume_committed(epoch, destination);
          link_open[destination] = 1'b0;
          resume_sent[epoch][destination] = 1'b1;
          resume_cycle[epoch][destination] = env.cycle;
          if (resume_sent_all(epoch)) begin
            if (!resume_time.exists(epoch) && epoch_tenant.exists(epoch))
              quiesced[epoch_tenant[epoch]] += env.cycle - stop_time[epoch];
            resume_time[epoch] = env.cycle;
            if (open_epoch == epoch) open_epoch = -1;
            socket_stopped[master()] = 1'b0;
          end
        end
        default: ;
      endcase
      if (msg.mtype == MsgStopReq && open_epoch != epoch) open_epoch = epoch;
    end else begin
      if (cfg.is_relay(source) && cfg.relayed_member(destination))
        relay.down_sent(destination, msg);
      if (destination == cfg.up_of(source)) upward_sent(source, destination, msg);
    end
  endfunction

  // A message from a socket to its own master. The relay's answers to the
  // system master stand for its whole group.
  function void upward_sent(int unsigned source, int unsigned destination, lock_msg_t msg);
    int epoch;
    epoch = int'(msg.epoch);

    // The relay answers its master's Init before its init wait has run only
    // once its own socket has answered, which stops its agents first.
    if (msg.mtype == MsgInitAck && cfg.is_relay(source) && relay.init_owed) begin
      if (env.cycle < relay.init_taken + relay.init_wait()) bound_relay_stop(source, msg.mtype);
    end
    if (cfg.is_relay(source)) relay.up_sent(msg);
    if (msg.mtype == MsgLockReq && active.exists(
            int'(msg.requester)
        ) && int'(msg.requester) / NumClusters == source)
      note_lockreq(source, msg);
    if (msg.mtype == MsgInitAck) begin
      if (master_resync[source] && !cfg.is_relay(source)) check_init_ack(source);
      if (!cfg.is_relay(source)) check_committed(msg, source, -1);
      master_resync[source] = 1'b0;
      old_session[source]   = 1'b0;
    end
    if (msg.mtype == MsgStopAck && !old_session[source] && !stop_arrived(epoch, source))
      env.error(
          $sformatf(
          "StopAck %0d of socket %0d left before its StopReq %0d came in", epoch, source, epoch));

    // A StopAck can wait for link credits until after its Resume came in, and
    // then the ports may already be open, so only the sending is counted. The
    // next StopReq can have come in behind that Resume, and its stop is not the
    // one that the StopAck answers.
    if (msg.mtype == MsgStopAck && socket_stopped[source] && socket_stop_epoch[source] == epoch)
      begin
      bound_relay_stop(source, msg.mtype);
      env.check_socket_stopped(source);
      socket_drained[source] = 1'b1;
    end else if (msg.mtype == MsgStopAck) begin
      stop_acks_after_resume++;
    end
    if (cfg.grouped && msg.mtype == MsgAbortAck && destination == master() && !cfg.is_relay(
            source
        ) && int'(msg_stuck_socket(
            msg
        )) != source)
      env.error($sformatf(
                "AbortAck %0d of socket %0d names socket %0d in stuck_socket, not its own",
                epoch,
                source,
                msg_stuck_socket(
                    msg
                )
                ));
    if (msg.mtype == MsgAbortAck && !(abort_ack_msg.exists(
            epoch
        ) && abort_ack_msg[epoch].exists(
            source
        ))) begin
      abort_ack_msg[epoch][source] = msg;
      if (cfg.is_relay(source)) relay.check_group_abort_ack(epoch, msg);
      else check_abort_ack(epoch, source, msg);
    end
    if (msg.mtype == MsgUnlock) begin
      check_unlock_sent(source, epoch);
      unlock_seen[epoch] = 1'b1;
      if (msg.debt) debt_owed[epoch] = 1'b1;
    end
  endfunction

  // A StopReq or Init that a link brings stops the ports within StopSlack. The
  // relay's own socket takes it from its member queue instead, so a stop that
  // finds it running has no known start, and one that finds it stopped keeps
  // the start it had.
  function void stop_reached(int unsigned socket);
    if (!cfg.is_relay(socket)) socket_stop_start[socket] = env.cycle + StopSlack;
    else if (!socket_stopped[socket]) stop_start_unbounded[socket] = 1'b1;
    socket_stopped[socket] = 1'b1;
  endfunction

  // The relay's answer for its group waits for its own socket's, and that
  // socket closes its ports before it answers. So its ports were closed at the
  // edge on which the relay's answer left, and a request taken before it was
  // ahead of the stop.
  function void bound_relay_stop(int unsigned socket, msg_type_e mtype);
    if (!stop_start_unbounded[socket]) return;
    stop_start_unbounded[socket] = 1'b0;
    socket_stop_start[socket] = env.cycle - 1;
    if (!relay_stops_bounded.exists(mtype)) relay_stops_bounded[mtype] = 0;
    relay_stops_bounded[mtype]++;
  endfunction

  // A stop of the relay's own socket that ends before the relay's answer
  // bounded its start goes unchecked, and is counted.
  function void end_unbounded_stop(int unsigned socket);
    if (socket_stopped[socket] && stop_start_unbounded[socket]) relay_stops_unbounded++;
    stop_start_unbounded[socket] = 1'b0;
  endfunction

  // Epoch numbers wrap after 256 tenures, so a closed epoch's records are
  // dropped when its number is opened again.
  function void recycle_epoch(int epoch);
    stop_sent.delete(epoch);
    stop_delivery.delete(epoch);
    resume_sent.delete(epoch);
    resume_cycle.delete(epoch);
    flush_sent.delete(epoch);
    flush_acked.delete(epoch);
    flush_cycle.delete(epoch);
    abort_ack_last.delete(epoch);
    abort_ack_limit.delete(epoch);
    local_limit_sent.delete(epoch);
    stop_link_timeout.delete(epoch);
    hold_latched.delete(epoch);
    hold_latched_alt.delete(epoch);
    link_limit_sent.delete(epoch);
    debt_seq.delete(epoch);
    abort_acked.delete(epoch);
    abort_time.delete(epoch);
    stop_acked.delete(epoch);
    aborted.delete(epoch);
    restart_aborted.delete(epoch);
    flushed.delete(epoch);
    debt_owed.delete(epoch);
    debt_socket.delete(epoch);
    resume_delivered.delete(epoch);
    unlock_seen.delete(epoch);
    unlock_cycle.delete(epoch);
    epoch_holder.delete(epoch);
    epoch_tenant.delete(epoch);
    stop_time.delete(epoch);
    resume_time.delete(epoch);
    replay_report.delete(epoch);
    replay_received.delete(epoch);
    replay_type.delete(epoch);
    replay_member.delete(epoch);
    fault_report.delete(epoch);
    fault_type.delete(epoch);
    fault_member.delete(epoch);
  endfunction

  function void message_delivered(int unsigned source, int unsigned destination, lock_msg_t msg);
    int epoch;
    epoch = int'(msg.epoch);
    if (destination == master()) begin
      case (msg.mtype)
        MsgLockReq: lockreq_arrived(msg.requester);
        MsgStopAck: begin
          if (!(stop_sent.exists(epoch) && stop_sent[epoch][source]))
            env.error($sformatf("StopAck %0d from socket %0d that got no StopReq", epoch, source));
          stop_acked[epoch][source] = 1'b1;
        end
        MsgUnlock: unlock_cycle[epoch] = env.cycle;
        MsgFlushAck: flush_acked[epoch][source] = 1'b1;
        MsgAbortAck: begin
          abort_acked[epoch][source] = 1'b1;
          abort_ack_last[epoch] = env.cycle;
        end
        MsgInit: begin
          restart_cycle[source] = env.cycle;
          if (open_epoch >= 0) restart_aborted[open_epoch] = 1'b1;
        end
        MsgInitAck: begin
          if (master_reset >= 0 && init_ack_cycle[source] < 0) init_ack_cycle[source] = env.cycle;
        end
        MsgFault: fault_delivered(source, msg);
        default: ;
      endcase
    end else if (destination == cfg.up_of(source) && msg.mtype == MsgInit) begin
      restart_cycle[source] = env.cycle;
    end
    if (cfg.is_relay(destination) && source == master()) relay.taken(msg);
    if (cfg.is_relay(destination) && cfg.relayed_member(source)) relay.up_taken(source, msg);
    if (source == cfg.up_of(destination)) begin
      case (msg.mtype)
        MsgStopReq: begin
          stop_delivery[epoch][destination] = env.cycle;
          commit_since[destination] = env.cycle;
          stop_reached(destination);
          socket_stop_epoch[destination] = epoch;
          socket_fresh[destination] = 1'b0;
        end
        MsgGrant: grant_arrived(destination, msg);
        MsgResume: begin
          resume_delivered[epoch][destination] = 1'b1;
          if (port_debt_at[destination] >= 0) port_debt_cleared[destination] = env.cycle;
          port_debt_at[destination] = -1;
          resumed_since_init[destination] = 1'b1;
          end_unbounded_stop(destination);
          socket_stopped[destination]  = 1'b0;
          socket_drained[destination]  = 1'b0;
          socket_flushing[destination] = 1'b0;
        end
        MsgFlush: socket_flushing[destination] = 1'b1;
        MsgInit:  master_init_delivered(destination);
        default:  ;
      endcase
    end
  endfunction

  function void grant_arrived(int unsigned socket, lock_msg_t msg);
    tb_lock lock;
    if (!active.exists(int'(msg.requester))) return;
    lock = active[int'(msg.requester)];
    if (lock.socket == socket && lock.granted && lock.epoch == int'(msg.epoch) &&
        lock.grant_arrival < 0)
      lock.grant_arrival = env.cycle;
  endfunction

  // The system master treats a Fault of a member's Init as that member's
  // restart, and any other Fault as a replay report in the Fault's epoch.
  function void fault_delivered(int unsigned source, lock_msg_t msg);
    int unsigned member;
    member = int'(msg_fault_socket(msg));
    if (!cfg.is_relay(source) || !cfg.relayed_member(member)) begin
      env.error(
          $sformatf(
          "Fault from socket %0d names socket %0d, which is no member of its group", source, member
          ));
      return;
    end
    if (msg_lost_type(msg) == MsgInit) begin
      restart_cycle[member] = env.cycle;
      if (open_epoch >= 0) restart_aborted[open_epoch] = 1'b1;
      return;
    end
    fault_reported(member, msg);
  endfunction

  // Only peers are checked because the master's own AbortAck stays in its loopback.
  // A peer that restarted during the abort may leave its AbortAck out. Otherwise
  // the master waits for every AbortAck until the abort-ack limit in use. Past
  // that limit only an AbortAck that a cut link kept back is excused, because no
  // model in this testbench holds an executor access anywhere near that long,
  // so a timeout with the link up means a lost answer.
  function void check_abort_acked(int epoch, int unsigned destination);
    longint due;
    due = abort_time[epoch] + abort_ack_limit_in_use(epoch);
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.is_child(d)) continue;
      if (abort_acked.exists(epoch) && abort_acked[epoch][d]) continue;
      if (restart_of(d) >= abort_time[epoch]) continue;
      if (env.cycle + AbortSlack < due)
        env.error($sformatf(
                  "Resume %0d to socket %0d before AbortAck %0d of socket %0d and %0d cycles before the abort-ack limit",
                  epoch,
                  destination,
                  epoch,
                  d,
                  due - env.cycle
                  ));
      else if (!abort_ack_cut_off(epoch, d))
        env.error($sformatf(
                  "Resume %0d to socket %0d before AbortAck %0d of socket %0d, whose link to the master was up",
                  epoch,
                  destination,
                  epoch,
                  d
                  ));
      else if (destination == d)
        $display(
            "[%0d] Resume %0d to socket %0d without its AbortAck, which a cut link kept back",
            env.cycle,
            epoch,
            d
        );
    end
  endfunction

  // Without an abort an epoch ends only after its holder's Unlock reached the
  // master. The Unlock of a holder on the master's own socket stays in the
  // loopback and is not seen.
  function void check_resume_committed(int epoch, int unsigned destination);
    if (under_abort(epoch) || !epoch_holder.exists(epoch) || stale_grant.exists(epoch)) return;
    if (int'(epoch_holder[epoch]) / NumClusters == master() || unlock_cycle.exists(epoch)) return;
    env.error($sformatf(
              "Resume %0d to socket %0d before the holder's Unlock %0d reached the master",
              epoch,
              destination,
              epoch
              ));
  endfunction

  // After its own reset the master releases the sockets once every peer has
  // answered its Init, or once the init timeout in use has run from the
  // reset. A peer that restarted since is left out, because the master treats
  // it as a restarted peer.
  function void check_init_resume(int unsigned destination);
    longint due;
    init_open[destination] = 1'b0;
    init_resume[destination] = env.cycle;
    due = env.reset_release[master()] + init_limit;
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.is_child(d) || init_ack_cycle[d] >= 0 || restart_of(d) > master_reset) continue;
      if (env.cycle + InitSlack < due)
        env.error($sformatf(
                  "Resume to socket %0d after the master's reset, before InitAck of socket %0d and %0d cycles before the init timeout in use (%0d)",
                  destination,
                  d,
                  due - env.cycle,
                  init_limit
                  ));
    end
  endfunction

  // A socket answers the master's Init only once its executor is idle, and an
  // operation past its MMIO commit point has ended first. An access about to
  // expire in the model may already have expired in the copy.
  function void check_init_ack(int unsigned socket);
    bit expiring;
    bit tail_open;
    expiring  = 1'b0;
    tail_open = 1'b0;
    if (holder != null && holder.socket == socket) begin
      foreach (holder.mmio_open[tag])
      if (env.cycle + AccessSlack >= holder.mmio_open[tag] + access_limit(socket)) expiring = 1'b1;
      tail_open = holder.mmio_read_issued && !holder.complete && !holder.access_lost &&
          restart_cycle[socket] < holder.grant_cycle;
    end
    if ((rmw_open[socket] != 0 && !expiring) || tail_open)
      env.error($sformatf(
                "socket %0d answered the master's Init while its executor was busy (%0d accesses open%s)",
                socket,
                rmw_open[socket],
                tail_open ? ", MMIO lock not ended" : ""
                ));
  endfunction

  function int unsigned link_latency_bound(int unsigned socket);
    int unsigned bound;
    bound = cfg.link_latency_max;
    if (cfg.link_latency_fixed[socket][master()] > bound)
      bound = cfg.link_latency_fixed[socket][master()];
    if (cfg.link_latency_fixed[master()][socket] > bound)
      bound = cfg.link_latency_fixed[master()][socket];
    return bound;
  endfunction

  // An AbortAck is kept back by a cut of either direction of the socket's link
  // that began before the answer would have arrived on a working link, and that
  // lasts until now or ended too recently for the replays to have brought the
  // answer. After the cut, the master replays the Abort within its link timeout
  // and the socket replays an AbortAck lost in the cut within its own, so the
  // answer arrives within both link timeouts and two link latencies.
  function bit abort_ack_cut_off(int epoch, int unsigned socket);
    longint answered;
    longint back;
    answered = abort_time[epoch] + 2 * link_latency_bound(socket) + AbortAckSlack;
    back = abort_link_timeout[master()] + abort_link_timeout[socket] +
        2 * link_latency_bound(socket) + AbortAckSlack;
    foreach (cut_start[socket][i])
    if (cut_start[socket][i] <= answered &&
        (cut_end[socket][i] < 0 || cut_end[socket][i] + back > env.cycle))
      return 1'b1;
    return 1'b0;
  endfunction

  // REPLAY REPORTS OF THE MASTER
  // The master reports each replay round that it sends, with the epoch of the
  // round's first message, and each replayed message that it delivers. A report
  // of a message of the open epoch aborts that epoch with CauseLinkLoss. In a
  // grouped build the reports of the system master's own links are not held to
  // this here. A relayed member's loss reaches it as the relay's Fault.
  function void replay_reported(lock_msg_t msg, bit received);
    int epoch;
    epoch = int'(msg.epoch);
    if (cfg.grouped || epoch != open_epoch || replay_report.exists(epoch)) return;
    if (msg.mtype inside {MsgLockReq, MsgDeny, MsgUnlock, MsgInit, MsgInitAck, MsgFault}) return;
    if (under_abort(epoch) || resume_sent.exists(epoch)) return;
    replay_report[epoch] = env.cycle;
    replay_received[epoch] = received;
    replay_type[epoch] = msg.mtype;
    replay_member[epoch] = -1;
  endfunction

  // A member's StopAck or FlushAck that the relay delivers as a replay was lost
  // on the member link, and the relay's answer for the group waits for it. The
  // relay reports it as a Fault, so the epoch must end in an Abort with
  // CauseLinkLoss, whether the relay's answer or the Fault reaches the system
  // master first. A report that finds the relay's upward window full may be
  // logged without a Fault, so it is not checked.
  function void member_replay_reported(int unsigned member, lock_msg_t msg);
    int epoch;
    epoch = int'(msg.epoch);
    if (!(msg.mtype inside {MsgStopAck, MsgFlushAck})) return;
    if (epoch != open_epoch || replay_report.exists(epoch)) return;
    if (under_abort(epoch) || resume_sent.exists(epoch) || relay.init_owed) return;
    if (!relay.collecting || relay.collect_epoch != epoch || relay.collect_type != msg.mtype ||
        relay.answered[member])
      return;
    if (relay.up_unacked.size() >= ReplayDepth) begin
      member_reports_unchecked++;
      return;
    end
    replay_report[epoch] = env.cycle;
    replay_received[epoch] = 1'b1;
    replay_type[epoch] = msg.mtype;
    replay_member[epoch] = int'(member);
  endfunction

  // Every other Fault is a replay report of lost_type in the Fault's epoch.
  function void fault_reported(int unsigned member, lock_msg_t msg);
    int epoch;
    msg_type_e lost;
    epoch = int'(msg.epoch);
    lost  = msg_lost_type(msg);
    if (lost inside {MsgLockReq, MsgDeny, MsgUnlock, MsgInitAck, MsgFault}) return;
    if (epoch != open_epoch || fault_report.exists(epoch)) return;
    if (under_abort(epoch) || resume_sent.exists(epoch)) return;
    fault_report[epoch] = env.cycle;
    fault_type[epoch]   = lost;
    fault_member[epoch] = int'(member);
  endfunction

  // A delivered replay is a message that the phase still waited for, so no
  // Grant or Resume of the epoch can have been decided before it.
  function longint replay_decided(int epoch);
    return replay_report[epoch] + (replay_received[epoch] ? 0 : ReportSlack);
  endfunction

  // Last cycle in which an Abort of the epoch may still carry another cause.
  // The relay's Fault of a member's replay first crosses the upward link.
  function longint replay_cause_free(int epoch);
    longint last;
    last = -1;
    if (replay_report.exists(epoch)) begin
      last = replay_report[epoch] + ReportSlack;
      if (replay_member[epoch] >= 0) last += link_latency_bound(cfg.relay) + FaultSlack;
    end
    if (fault_report.exists(epoch) && (last < 0 || fault_report[epoch] + ReportSlack < last))
      last = fault_report[epoch] + ReportSlack;
    return last;
  endfunction

  function string replay_text(int epoch);
    if (replay_member[epoch] >= 0)
      return $sformatf(
          "the relay's delivery of the replayed %s %0d of member %0d in cycle %0d",
          replay_type[epoch].name(),
          epoch,
          replay_member[epoch],
          replay_report[epoch]
      );
    return $sformatf(
        "the master's report of the replayed %s %0d in cycle %0d",
        replay_type[epoch].name(),
        epoch,
        replay_report[epoch]
    );
  endfunction

  function string fault_text(int epoch);
    return $sformatf(
        "the relay's Fault of %s %0d of member %0d, taken in cycle %0d",
        fault_type[epoch].name(),
        epoch,
        fault_member[epoch],
        fault_report[epoch]
    );
  endfunction

  function string report_text(int epoch);
    return replay_report.exists(epoch) ? replay_text(epoch) : fault_text(epoch);
  endfunction

  // First cycle after which no Grant or Resume of the epoch can have been
  // decided without the report, or -1. The relay's answer may reach the system
  // master ahead of its Fault, so a member's replay bars Grant only once the
  // Fault is in.
  function longint report_decided(int epoch, bit grant);
    if (replay_report.exists(epoch) && !(grant && replay_member[epoch] >= 0))
      return replay_decided(epoch);
    if (fault_report.exists(epoch)) return fault_report[epoch] + ReportSlack;
    return -1;
  endfunction

  function void check_replay_grant(int epoch);
    longint decided;
    decided = report_decided(epoch, 1'b1);
    if (decided < 0 || env.cycle <= decided) return;
    env.error($sformatf("Grant %0d left in cycle %0d after %s", epoch, env.cycle, report_text(epoch)
              ));
  endfunction

  function void check_replay_cause(int epoch, abort_cause_e cause);
    longint last;
    if (cause == CauseLinkLoss) return;
    last = replay_cause_free(epoch);
    if (last < 0 || env.cycle <= last) return;
    env.error($sformatf(
              "Abort %0d with %s in cycle %0d, expected CauseLinkLoss after %s",
              epoch,
              cause.name(),
              env.cycle,
              report_text(
                  epoch
              )
              ));
  endfunction

  function void check_replay_abort(int epoch);
    longint decided;
    decided = report_decided(epoch, 1'b0);
    if (under_abort(epoch) || decided < 0 || env.cycle <= decided) return;
    env.error(
        $sformatf(
        "Resume %0d left in cycle %0d with no Abort after %s", epoch, env.cycle, report_text(epoch)
        ));
  endfunction

  // FLUSH BEFORE RESUME
  function bit peers_flush_acked(int epoch);
    for (int d = 0; d < cfg.num_sockets; d++)
    if (cfg.is_child(d) && !(flush_acked.exists(epoch) && flush_acked[epoch][d])) return 1'b0;
    return 1'b1;
  endfunction

  function bit all_abort_acked(int epoch);
    for (int d = 0; d < cfg.num_sockets; d++)
    if (cfg.is_child(d) && !(abort_acked.exists(epoch) && abort_acked[epoch][d])) return 1'b0;
    return 1'b1;
  endfunction

  // First Flush of the epoch sent after the last AbortAck, or -1
  function longint repeated_flush(int epoch);
    longint first;
    first = -1;
    if (!flush_cycle.exists(epoch) || !abort_ack_last.exists(epoch)) return -1;
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.is_child(d)) continue;
      if (!flush_sent[epoch][d] || flush_cycle[epoch][d] <= abort_ack_last[epoch]) return -1;
      if (first < 0 || flush_cycle[epoch][d] < first) first = flush_cycle[epoch][d];
    end
    return first;
  endfunction

  function bit flush_watchdog_ran(int epoch);
    longint start;
    start = repeated_flush(epoch);
    return start >= 0 && env.cycle + FlushSlack >= start + cfg.flush_timeout;
  endfunction

  // Without an abort, the flush watchdog would have aborted the epoch, so every
  // peer must have answered.
  function void check_flush_acked(int epoch);
    if (!flushed.exists(epoch))
      env.error($sformatf("Resume %0d without the flush that its order debt needs", epoch));
    else if (!peers_flush_acked(epoch))
      env.error($sformatf("Resume %0d before every FlushAck %0d", epoch, epoch));
  endfunction

  // With order debt and every AbortAck in, the master flushes again after the last
  // AbortAck, also when a flush had begun before the abort, because writes of the
  // cut flush can still be in the fabric. Resume then waits for a FlushAck from
  // every peer or for the flush watchdog. A FlushAck answering the cut flush
  // counts, since a socket answers only once its flush is done.
  function void check_abort_flush(int epoch);
    if (!all_abort_acked(epoch) || !debt_owed.exists(epoch)) return;
    if (repeated_flush(epoch) < 0)
      env.error($sformatf(
                "Resume %0d after an abort with order debt, without a Flush after the last AbortAck",
                epoch
                ));
    else if (!peers_flush_acked(epoch) && !flush_watchdog_ran(epoch))
      env.error($sformatf(
                "Resume %0d after an abort before every FlushAck %0d and before the flush watchdog",
                epoch,
                epoch
                ));
  endfunction

  // At the first Resume of an epoch with debt, every posted write that a root port
  // took ahead of its last completion with debt has completed. Not checked after
  // an abort that ended without every AbortAck or by the flush watchdog, nor for a
  // socket restarted during the epoch.
  function void check_debt_visible(int epoch);
    if (!debt_seq.exists(epoch)) return;
    if (aborted.exists(epoch) && (!all_abort_acked(epoch) || flush_watchdog_ran(epoch))) return;
    foreach (debt_seq[epoch][key]) begin
      int unsigned s;
      int unsigned r;
      tb_device device;
      s = key / NumRootPorts;
      r = key % NumRootPorts;
      if (stop_time.exists(epoch) && restart_cycle[s] >= stop_time[epoch]) continue;
      device = env.devices[s][r];
      foreach (device.posted[i])
      if (device.posted[i].seq < debt_seq[epoch][key] && device.posted[i].accepted &&
            !device.posted[i].completed) begin
        env.error($sformatf(
                  "Resume %0d left with a posted write of root port %0d.%0d (stamp %0d) not yet visible",
                  epoch,
                  s,
                  r,
                  device.posted[i].tlp.stamp
                  ));
        break;
      end
    end
  endfunction

  // Debt is owed by the holder's executor and by a root port that delivered a
  // completion with debt. A socket restarted since the StopReq has lost it.
  function void check_abort_ack(int epoch, int unsigned source, lock_msg_t msg);
    bit debt_here;
    check_committed(msg, source, epoch);
    if (stop_time.exists(epoch) && restart_of(source) >= stop_time[epoch]) return;
    debt_here = debt_socket.exists(epoch) && debt_socket[epoch][source];
    if (msg.debt != debt_here)
      env.error($sformatf(
                "AbortAck %0d of socket %0d carries debt %0b, expected %0b",
                epoch,
                source,
                msg.debt,
                debt_here
                ));
  endfunction

  // Whether the socket's executor committed, or sent Unlock, in an operation of
  // the epoch since the socket's commit record was last cleared: 0 clear, 1
  // set, 2 too close to tell. The Unlock leaves the executor right after its
  // last completion, and the messenger can drop it, so that completion stands
  // for it. A split lock that an abort tore sends no Unlock and is not
  // committed. For InitAck (epoch -1) any epoch counts, and so does a
  // committed operation whose result the executor still holds, because the
  // Init found it.
  function int unsigned commit_expected(int unsigned socket, int epoch);
    longint since;
    longint settled;
    int index;
    since = commit_since[socket];
    for (int i = all_locks.size() - 1; i >= 0; i--) begin
      tb_lock lock;
      lock = all_locks[i];
      if (lock.socket != socket || !lock.granted) continue;
      if (lock.grant_cycle < socket_reset_at[socket] || !committed(lock) || torn_split(lock))
        return 0;
      if (epoch >= 0 && lock.epoch != epoch) return 0;
      index = int'(requester_of(socket_t'(lock.socket), cluster_t'(lock.cluster)));
      if (epoch < 0 && active.exists(index) && active[index] == lock) return 1;
      settled = lock.settled_cycle < 0 ? env.cycle : lock.settled_cycle;
      if (lock.commit_cycle >= since + CommitSlack || settled >= since + CommitSlack) return 1;
      if (settled + CommitSlack < since) return 0;
      return 2;
    end
    return 0;
  endfunction

  function void check_committed(lock_msg_t msg, int unsigned source, int epoch);
    int unsigned expected;
    string what;
    what = epoch < 0 ? "InitAck" : $sformatf("AbortAck %0d", epoch);
    expected = commit_expected(source, epoch);
    commit_checks++;
    if (expected == 2) commit_undecided++;
    else if (msg.committed != expected[0])
      env.error($sformatf(
                "%s of socket %0d says committed %0b, expected %0b from its executor since cycle %0d",
                what,
                source,
                msg.committed,
                expected[0],
                commit_since[source]
                ));
  endfunction

  // Debt that the socket's InitAck must carry: 0 clear, 1 set, 2 too close to
  // a Resume that cleared its root ports' debt to tell. The executor's debt
  // counts only for the operation that the Init found.
  function int unsigned init_debt_expected(int unsigned socket);
    tb_lock lock;
    int unsigned found;
    if (port_debt_at[socket] >= 0) return 1;
    lock = null;
    for (int i = all_locks.size() - 1; i >= 0 && lock == null; i--)
    if (all_locks[i].socket == socket && all_locks[i].granted) lock = all_locks[i];
    found = commit_expected(socket, -1);
    if (lock != null && lock.debt_taken && found != 0) return found;
    if (port_debt_cleared[socket] >= 0 && env.cycle <= port_debt_cleared[socket] + CommitSlack)
      return 2;
    return 0;
  endfunction

  // A link numbers on after a drop and skips 0.
  function bit answers_init(seq_t ack, seq_t init);
    seq_t next;
    next = init + 1'b1;
    return ack == next || (next == '0 && ack == seq_t'(1));
  endfunction

  // A waiting request answered RspFaultAbort before its socket's link drop
  // showed on the link. The answer may come from the cycle of the drop on and
  // precedes the Init that the tracker sees two cycles after the stop.
  function bit early_abort_covered(int i);
    longint stop;
    stop = down_stop[early_abort_socket[i]];
    return stop >= 0 && early_abort_cycle[i] >= stop - 2 && early_abort_cycle[i] <= stop + 2 &&
        early_abort_accept[i] < early_abort_cycle[i];
  endfunction

  function void check_early_aborts();
    for (int i = 0; i < early_abort_index.size(); i++) begin
      bit covered;
      covered = early_abort_covered(i);
      if (!covered && env.cycle <= early_abort_cycle[i] + DropSeenSlack) continue;
      if (!covered)
        env.error($sformatf(
                  "requester %0d answered RspFaultAbort in cycle %0d without a grant or a link drop",
                  early_abort_index[i],
                  early_abort_cycle[i]
                  ));
      early_abort_index.delete(i);
      early_abort_cycle.delete(i);
      early_abort_socket.delete(i);
      early_abort_accept.delete(i);
      i--;
    end
  endfunction

  // LINK DROP AT A PEER
  // Every request still waiting for a grant is answered RspFaultAbort, and so is
  // every one taken until the link is back. A request whose Deny the master has
  // sent may get the Deny or, if the drop lost it, RspFaultAbort. The first
  // Init of the drop leaves in the cycle after the agents stop, and the tracker
  // saw it leave one cycle ago.
  function void link_dropped(int unsigned socket, seq_t seq);
    down_init_seq[socket] = seq;
    if (link_down[socket]) return;
    link_down[socket] = 1'b1;
    down_stop[socket] = env.cycle - 2;
    master_init_at[socket] = down_stop[socket];
    commit_since[socket] = down_stop[socket];
    resumed_since_init[socket] = 1'b0;
    foreach (active[index]) begin
      tb_lock lock;
      lock = active[index];
      if (lock.socket != socket || lock.expect_trap || lock.expect_error) continue;
      if (lock.expect_deny) begin
        lock.down_edge = 1'b1;
        continue;
      end
      lock.lost = 1'b1;
      lock.answer_owed = 1'b1;
    end
  endfunction

  // MASTER RESTART
  // Every locked request of the socket is answered, because only the master was
  // reset. A waiting request whose LockReq left before the master's Init came in
  // is answered RspFaultAbort. The socket's messenger sends no lock message between
  // taking the Init and its InitAck, and the master's receiver drops every flit
  // before that InitAck, so a LockReq seen on the link in between was handed over
  // before the Init was taken and is faulted as well. A request with no LockReq on
  // the link yet may have crossed the Init inside the copy: it is either faulted
  // without a LockReq or queued and sent after the InitAck.
  function void master_init_delivered(int unsigned socket);
    foreach (active[index]) begin
      tb_lock lock;
      lock = active[index];
      if (lock.socket != socket) continue;
      if (lock.granted) begin
        lock.answer_owed = 1'b1;
      end else if (lock.lost) begin
        continue;
      end else if (lock.lockreq_sent) begin
        lock.lost = 1'b1;
        lock.answer_owed = 1'b1;
      end else if (!lock.expect_error && !lock.expect_trap) begin
        lock.init_crossed = 1'b1;
      end
    end
    master_resync[socket] = 1'b1;
    master_init_at[socket] = env.cycle;
    commit_since[socket] = env.cycle;
    resumed_since_init[socket] = 1'b0;
    stop_reached(socket);
    socket_fresh[socket] = 1'b1;
    socket_drained[socket] = 1'b0;
    socket_flushing[socket] = 1'b0;
  endfunction

  function void note_lockreq(int unsigned socket, lock_msg_t msg);
    tb_lock lock;
    lock = active[int'(msg.requester)];
    lock.lockreq_sent = 1'b1;
    if (master_resync[socket] && !lock.lost) begin
      lock.lost = 1'b1;
      lock.answer_owed = 1'b1;
    end
  endfunction

  // ARBITRATION
  function void lockreq_arrived(requester_t requester);
    int index;
    tb_lock lock;
    index = int'(requester);
    if (!active.exists(index) && stale_allowed[index/NumClusters]) begin
      stale_lockreqs++;
      return;
    end
    if (!active.exists(index)) begin
      env.error($sformatf("LockReq of requester %0d with no locked request outstanding", index));
      return;
    end
    lock = active[index];
    if (lock.lost) return;
    if (lock.expect_trap) begin
      env.error($sformatf("trapped request of requester %0d sent LockReq", index));
      return;
    end
    if (lock.expect_error) begin
      env.error($sformatf("malformed request of requester %0d sent LockReq", index));
      return;
    end
    if (frozen_deny[lock.req.tenant] && frozen_tokens[lock.req.tenant] <= 0)
      lock.expect_deny = 1'b1;
    if (lock.arrived) begin
      env.error($sformatf("second LockReq of requester %0d", index));
      return;
    end
    lock.arrived = 1'b1;
    lock.arrival_min = env.cycle;
    lock.arrival_max = env.cycle;
    lock.tenures_at_arrival = tenures;
    lock.grants_at_arrival = grants_since_reset;
    lock.exact_arrival = 1'b1;
  endfunction

  // Rank of a socket under the rotating priority, 0 first
  function int unsigned socket_rank(int unsigned socket, int unsigned grants);
    return (socket + cfg.num_sockets - grants % cfg.num_sockets) % cfg.num_sockets;
  endfunction

  function void grant_event(int epoch, requester_t requester);
    tb_lock lock;
    int index;
    tenures++;
    env.count_open_traffic();
    index = int'(requester);
    if (!active.exists(index) && stale_allowed[index/NumClusters]) begin
      stale_grant[epoch] = 1'b1;
      holder = null;
      hold_open = 1'b0;
      return;
    end
    if (!active.exists(index)) begin
      env.error($sformatf("StopReq %0d for requester %0d with no locked request", epoch, index));
      return;
    end
    lock = active[index];
    if (lock.expect_error) env.error($sformatf("invalid locked request of %0d was granted", index));
    if (lock.expect_trap || lock.expect_deny)
      env.error($sformatf(
                "requester %0d granted although %s",
                index,
                lock.expect_trap ? "trapped" : "its tenant was exhausted in deny mode"
                ));
    granted[lock.req.tenant]++;
    if (frozen_deny[lock.req.tenant]) frozen_tokens[lock.req.tenant]--;
    if (lock.granted) env.error($sformatf("requester %0d granted twice", index));
    if (!lock.arrived)
      env.error($sformatf("requester %0d granted before its LockReq arrived", index));
    if (tenures - lock.tenures_at_arrival > worst_wait_tenures)
      worst_wait_tenures = tenures - lock.tenures_at_arrival;
    grants_measured++;
    if (check_grant_bound && tenures - lock.tenures_at_arrival > grant_bound)
      env.error($sformatf(
                "requester %0d waited %0d tenures", index, tenures - lock.tenures_at_arrival));
    foreach (active[other]) begin
      tb_lock waiting;
      waiting = active[other];
      if (waiting == lock || waiting.granted || !waiting.arrived || waiting.expect_error ||
          waiting.lost)
        continue;
      waiting_at_grant_sum++;
      if (!check_age_all_tenants && waiting.req.tenant != lock.req.tenant) continue;
      if (check_age && waiting.arrival_max < lock.arrival_min)
        env.error($sformatf(
                  "epoch %0d granted requester %0d (arrived %0d) ahead of requester %0d (arrived %0d)",
                  epoch,
                  index,
                  lock.arrival_min,
                  other,
                  waiting.arrival_max
                  ));

      // Same-cycle arrivals, skipped when a grant falls too close to tell its order
      if (!cfg.grouped && waiting.exact_arrival && lock.exact_arrival &&
          waiting.arrival_min == lock.arrival_min && waiting.socket != lock.socket &&
          waiting.grants_at_arrival == lock.grants_at_arrival &&
          !(last_stop_cycle >= lock.arrival_min - longint'(GrantSlack) &&
            last_stop_cycle <= lock.arrival_min + longint'(GrantSlack)) &&
          socket_rank(
              waiting.socket, waiting.grants_at_arrival
          ) < socket_rank(
              lock.socket, lock.grants_at_arrival
          ))
        env.error($sformatf(
                  "epoch %0d granted socket %0d ahead of socket %0d, which ranked first in cycle %0d",
                  epoch,
                  lock.socket,
                  waiting.socket,
                  lock.arrival_min
                  ));
    end
    if (holder != null && !holder.complete && !holder.lost && !under_abort(holder.epoch))
      env.error(
          $sformatf(
          "requester %0d granted while requester %0d still holds the lock", index, holder.requester
          ));
    lock.granted = 1'b1;
    lock.epoch = epoch;
    lock.grant_cycle = env.cycle;
    if (hold_latched.exists(epoch)) begin
      lock.hold_smallest = smaller(hold_latched[epoch], hold_latched_alt[epoch]);
      lock.hold_largest  = larger(hold_latched[epoch], hold_latched_alt[epoch]);
    end
    holder = lock;
    hold_open = 1'b0;
  endfunction

  // An MMIO access of the executor (read, write or confirming read) with no
  // completion within its socket's access limit is given up, and its late
  // completion is a stray. A reset of the master does not stop the holder.
  function void expire_accesses();
    if (holder == null || holder.access_lost) return;
    if (holder.lost && restart_cycle[holder.socket] >= holder.grant_cycle) return;
    foreach (holder.mmio_open[tag])
    if (env.cycle > holder.mmio_open[tag] + access_limit(holder.socket) + AccessSlack) begin
      expired_tag[holder.socket][tag] = 1'b1;
      holder.mmio_open.delete(tag);
      if (rmw_open[holder.socket] != 0) rmw_open[holder.socket]--;
      holder.access_lost = 1'b1;
      holder.complete = 1'b1;
      return;
    end
  endfunction

  function void track_cuts();
    for (int d = 0; d < cfg.num_sockets; d++) begin
      bit cut;
      if (!cfg.is_child(d)) continue;
      cut = cfg.link_cut[d][master()] || cfg.link_cut[master()][d] ||
          cfg.message_cut[d][master()] || cfg.message_cut[master()][d];
      if (cut && !cut_now[d]) begin
        cut_start[d].push_back(env.cycle);
        cut_end[d].push_back(-1);
      end
      if (!cut && cut_now[d]) cut_end[d][cut_end[d].size()-1] = env.cycle;
      cut_now[d] = cut;
    end
  endfunction

  // Every peer of the epoch was excused by its link going down, so no Resume
  // shows on a link and the master's release is seen only at its own ports.
  function void master_released_alone();
    if (open_epoch < 0 || !socket_stopped[master()] || !stop_time.exists(open_epoch)) return;
    for (int d = 0; d < cfg.num_sockets; d++)
    if (cfg.is_child(d) && master_down_at[d] < stop_time[open_epoch]) return;
    if (!env.in_reset[master()] && env.vif[master()].hs_stop == '0) socket_stopped[master()] = 1'b0;
  endfunction

  // Hold window closes once the executor is done
  function void step();
    track_cuts();
    master_released_alone();
    if (relay != null) relay.step();
    expire_accesses();
    check_early_aborts();
    if (hold_open && holder != null && rmw_open[hold_socket] == 0 && holder.complete)
      hold_open = 1'b0;
    if (hold_open && holder != null && under_abort(holder.epoch) && rmw_open[hold_socket] == 0)
      hold_open = 1'b0;
    if (hold_open && holder != null && !committed(
            holder
        ) && deadline_last(
            holder
        ) >= 0 && env.cycle > deadline_last(
            holder
        ))
      hold_open = 1'b0;
  endfunction

  // RESET OF ONE SOCKET
  function void socket_reset(int unsigned socket);
    clear_counts(socket);
    link_reset(socket);
    reset_timers(socket);
    if (socket == master()) limit_changed = -1;
    socket_stopped[socket] = 1'b1;
    socket_stop_start[socket] = env.cycle;
    end_unbounded_stop(socket);
    socket_fresh[socket] = 1'b1;
    socket_stop_epoch[socket] = -1;
    socket_drained[socket] = 1'b0;
    socket_flushing[socket] = 1'b0;
    rmw_open[socket] = 0;
    port_debt_at[socket] = -1;
    expired_tag[socket].delete();
    restart_cycle[socket] = env.cycle;
    commit_since[socket] = env.cycle;
    socket_reset_at[socket] = env.cycle;
    master_resync[socket] = 1'b0;
    master_init_at[socket] = -1;
    resumed_since_init[socket] = 1'b0;
    link_down[socket] = 1'b0;
    foreach (active[index])
    if (active[index].socket == socket) begin
      active[index].lost = 1'b1;
      active[index].answer_owed = 1'b0;
    end
    if (socket != master() && open_epoch >= 0) restart_aborted[open_epoch] = 1'b1;
    if (relay != null) relay.socket_reset(socket);
    if (socket == master()) begin
      master_reset = env.cycle;
      init_limit   = init_limit_of_master();
      for (int d = 0; d < MaxSockets; d++) begin
        init_open[d] = cfg.is_child(d);
        init_ack_cycle[d] = -1;
        init_resume[d] = -1;
      end
      foreach (old_session[i]) old_session[i] = 1'b1;
      if (holder != null) holder.lost = 1'b1;
      grants_since_reset = 0;
      aborted.delete();
      restart_aborted.delete();
      abort_cause_of.delete();
      abort_ack_msg.delete();
      stale_grant.delete();

      // A restarted master numbers epochs afresh.
      stop_sent.delete();
      stop_delivery.delete();
      resume_sent.delete();
      resume_cycle.delete();
      flush_sent.delete();
      flush_acked.delete();
      flush_cycle.delete();
      abort_ack_last.delete();
      abort_ack_limit.delete();
      local_limit_sent.delete();
      stop_link_timeout.delete();
      hold_latched.delete();
      hold_latched_alt.delete();
      link_limit_sent.delete();
      debt_seq.delete();
      abort_acked.delete();
      abort_time.delete();
      stop_acked.delete();
      flushed.delete();
      debt_owed.delete();
      debt_socket.delete();
      resume_delivered.delete();
      unlock_seen.delete();
      unlock_cycle.delete();
      epoch_holder.delete();
      replay_report.delete();
      replay_received.delete();
      replay_type.delete();
      replay_member.delete();
      fault_report.delete();
      fault_type.delete();
      fault_member.delete();
      open_epoch = -1;
      foreach (link_open[i]) link_open[i] = 1'b0;
    end
  endfunction

  // STOP CONTROLLER EPOCHS
  // Messages to a socket's stop controller whose epoch is not the socket's own,
  // from the lock messages its link delivered (the environment's log of them).
  // Its epoch is that of the last StopReq it took, and it has none after its
  // reset. From its link drop or its reset (down_at), or a delivered Init of
  // the master, it takes StopReq, Resume and Abort of any epoch until a StopReq
  // or Resume reaches it or its local watchdog releases it (released_at, -1 for
  // none). Stopped since its reset, it takes a Flush as well. While its end is
  // down it takes nothing until the master's InitAck or Init, and then only
  // messages in sequence. Messages up to count_from are taken but not counted.
  function int unsigned stale_local_count(int unsigned socket, longint down_at, bit reset,
                                          longint released_at, longint count_from, string what);
    int unsigned stale;
    int current;
    int next_seq;
    bit any_epoch;
    bit since_reset;
    bit receiver_down;
    bit dropped;
    bit released;
    stale = 0;
    current = -1;
    next_seq = -1;
    any_epoch = 1'b0;
    since_reset = 1'b0;
    receiver_down = 1'b0;
    dropped = 1'b0;
    released = 1'b0;
    foreach (env.rx_log[socket][i]) begin
      link_flit_t flit;
      lock_msg_t msg;
      int epoch;
      bit counted;
      flit = env.rx_log[socket][i];
      msg = flit.msg;
      epoch = int'(msg.epoch);
      counted = env.rx_log_cycle[socket][i] > count_from;
      if (msg.src != socket_t'(master())) continue;
      if (!dropped && env.rx_log_cycle[socket][i] > down_at) begin
        dropped = 1'b1;
        receiver_down = 1'b1;
        any_epoch = 1'b1;
        if (reset) begin
          since_reset = 1'b1;
          current = -1;
        end
      end
      if (dropped && !released && released_at > down_at &&
          env.rx_log_cycle[socket][i] > released_at) begin
        released = 1'b1;
        any_epoch = 1'b0;
        since_reset = 1'b0;
      end

      // Link restart
      if (msg.mtype inside {MsgInit, MsgInitAck}) begin
        if (msg.mtype == MsgInit) any_epoch = 1'b1;
        receiver_down = 1'b0;
        next_seq = (int'(flit.seq) + 1) % 256;
        continue;
      end
      if (receiver_down) continue;
      if (next_seq >= 0 && int'(flit.seq) != next_seq) continue;
      next_seq = (int'(flit.seq) + 1) % 256;

      // Stop controller
      case (msg.mtype)
        MsgStopReq: begin
          current = epoch;
          any_epoch = 1'b0;
          since_reset = 1'b0;
        end
        MsgResume: begin
          if (!any_epoch && epoch != current && counted) stale++;
          any_epoch   = 1'b0;
          since_reset = 1'b0;
        end
        MsgAbort: if (!any_epoch && epoch != current && counted) stale++;
        MsgFlush: if (!(any_epoch && since_reset) && epoch != current && counted) stale++;
        default:  ;
      endcase
      $display("%s: socket %0d took %s %0d at %0d, its epoch %0d, %0d stale", what, socket,
               msg.mtype.name(), epoch, env.rx_log_cycle[socket][i], current, stale);
    end
    return stale;
  endfunction

  // EVENT COUNTS SEEN ON THE LINKS
  // A sender reports a replay once per round, and a receiver reports every
  // replayed message that it delivers in sequence. Init and InitAck restart a
  // link rather than replay it, so they are left out.
  int unsigned replay_rounds[MaxSockets][MaxSockets];  // by sender, then receiver
  int unsigned replays_delivered[MaxSockets][MaxSockets];  // by sender, then receiver
  bit round_open[MaxSockets][MaxSockets];
  seq_t round_seq[MaxSockets][MaxSockets];
  int unsigned seq_stale = 0;  // sequencer messages of an epoch the master has closed
  int unsigned stale_denies = 0;  // LockReqs of answered requests that the master will deny
  int unsigned stale_at_intake[msg_type_e];  // StopReq, Grant, Deny and Abort naming no entry
  int unsigned stale_intake[MaxSockets];  // the same, by receiving socket since its reset

  function bit restarts_link(lock_msg_t msg);
    return msg.mtype inside {MsgInit, MsgInitAck};
  endfunction

  // Whether the flit starts a replay round
  function bit count_sent(int unsigned source, int unsigned destination, link_flit_t flit);
    bit continued;
    bit round;
    continued = round_open[source][destination] && flit.seq == round_seq[source][destination] + 1'b1;
    round = flit.replayed && !continued && !restarts_link(flit.msg);
    if (round) replay_rounds[source][destination]++;
    round_open[source][destination] = flit.replayed;
    round_seq[source][destination]  = flit.seq;
    return round;
  endfunction

  // The master closes an epoch a few cycles before its Resume shows on the
  // links, so a sequencer message delivered in those cycles is counted open here.
  function void count_delivered(int unsigned source, int unsigned destination, link_flit_t flit);
    int requester;
    tenant_t tenant;
    bit answered;
    requester = int'(flit.msg.requester);
    tenant = flit.msg.tenant;
    answered = !active.exists(requester);
    if (flit.replayed && !restarts_link(flit.msg)) replays_delivered[source][destination]++;

    // Stale LockReqs out, their StopReq, Grant and Deny back
    if (destination == master() && stale_allowed[source] && flit.msg.mtype == MsgLockReq &&
        answered && frozen_deny[tenant] && frozen_tokens[tenant] <= 0)
      stale_denies++;
    if (source == master() && requester / NumClusters == destination &&
        ((stale_allowed[destination] && answered &&
          flit.msg.mtype inside {MsgStopReq, MsgGrant, MsgDeny}) ||
         (flit.msg.mtype == MsgAbort && stale_abort(
            destination, requester, int'(flit.msg.epoch)
        )))) begin
      if (!stale_at_intake.exists(flit.msg.mtype)) stale_at_intake[flit.msg.mtype] = 0;
      stale_at_intake[flit.msg.mtype]++;
      stale_intake[destination]++;
    end

    if (destination != master() ||
        !(flit.msg.mtype inside {MsgStopAck, MsgUnlock, MsgFlushAck, MsgAbortAck}))
      return;
    if (open_epoch != int'(flit.msg.epoch)) seq_stale++;
  endfunction

  // An Abort finds its requester's entry while the entry is selected or granted
  // in the Abort's epoch, or executing. An entry accepted before its copy's last
  // reset is gone. The model's holder stands for the executing entry until its
  // operation is complete.
  function bit stale_abort(int unsigned socket, int requester, int epoch);
    tb_lock lock;
    if (!active.exists(requester)) return 1'b1;
    lock = active[requester];
    if (lock.accept_cycle < env.reset_release[socket]) return 1'b1;
    if (lock.granted && lock.epoch == epoch) return 1'b0;
    return !(lock == holder && !lock.complete);
  endfunction

  function int unsigned stale_delivered(msg_type_e mtype);
    return stale_at_intake.exists(mtype) ? stale_at_intake[mtype] : 0;
  endfunction

  function int unsigned stale_intake_count(int unsigned socket);
    return stale_intake[socket];
  endfunction

  function int unsigned replay_reports(int unsigned socket, int unsigned peer);
    return replay_rounds[socket][peer] + replays_delivered[peer][socket];
  endfunction

  // A copy's counters start from zero at its reset.
  function void clear_counts(int unsigned socket);
    for (int i = 0; i < MaxSockets; i++) begin
      replay_rounds[socket][i] = 0;
      replays_delivered[i][socket] = 0;
      round_open[socket][i] = 1'b0;
    end
    stale_intake[socket] = 0;
    if (socket == master()) seq_stale = 0;
  endfunction

  // END OF TEST
  function void report_relay_stops();
    int unsigned by_stop_ack;
    int unsigned by_init_ack;
    by_stop_ack = relay_stops_bounded.exists(MsgStopAck) ? relay_stops_bounded[MsgStopAck] : 0;
    by_init_ack = relay_stops_bounded.exists(MsgInitAck) ? relay_stops_bounded[MsgInitAck] : 0;
    end_unbounded_stop(cfg.relay);
    $display(
        "[%0d] relay %0d: own socket's ports checked from %0d StopAck and %0d InitAck of the relay, %0d stops left unchecked",
        env.cycle, cfg.relay, by_stop_ack, by_init_ack, relay_stops_unbounded);
  endfunction

  function void final_check();
    if (commit_checks != 0)
      $display(
          "[%0d] committed field of %0d AbortAck and InitAck messages checked, %0d undecided",
          env.cycle,
          commit_checks,
          commit_undecided
      );
    foreach (early_abort_index[i])
    if (!early_abort_covered(i))
      env.error($sformatf(
                "requester %0d answered RspFaultAbort without a grant or a link drop",
                early_abort_index[i]
                ));
    foreach (active[index])
    if (!active[index].lost || active[index].answer_owed)
      env.error($sformatf("locked request of requester %0d never answered", index));
    for (int d = 0; d < cfg.num_sockets; d++)
    if (cfg.is_child(d) && link_open[d])
      env.error($sformatf("epoch %0d to socket %0d never ended in Resume", link_epoch[d], d));
    if (relay != null) begin
      relay.final_check();
      report_relay_stops();
    end
    if (hold_open) env.error("hold window still open at the end");
    if (stop_acks_after_resume != 0)
      $display(
          "[%0d] ports not checked at %0d StopAck messages that left after their Resume came in",
          env.cycle,
          stop_acks_after_resume
      );
  endfunction
endclass

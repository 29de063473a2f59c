`timescale 1ns / 1ps

module tb_pls_arb;
  import pls_pkg::*;

  // LIMITS
  localparam int unsigned NumSockets = 4;
  localparam int unsigned WatchdogCycles = 60000;
  localparam int unsigned PickLag = 2;  // the pick may lag an arrival or a take by two cycles
  localparam int unsigned History = PickLag + 2;
  localparam int unsigned GrantBound = 64;  // takes between arrival and grant
  localparam int unsigned DenyBound = 400;
  localparam int unsigned DrainBound = 20000;

  typedef struct {
    requester_t      requester;
    tenant_t         tenant;
    lock_class_e     lclass;
    longint unsigned takes_at_arrival;
  } slot_t;

  typedef struct {
    bit          valid;
    requester_t  requester;
    tenant_t     tenant;
    lock_class_e lclass;
  } pick_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  socket_t socket_id = '0;
  socket_t master_socket = '0;

  pls_msg_rx_if msg_rx ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx ();
  pls_grant_if grant ();
  pls_budget_if budget ();

  pls_arb #(
      .NUM_SOCKETS(NumSockets)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .socket_id    (socket_id),
      .master_socket(master_socket),
      .msg_rx       (msg_rx),
      .msg_tx       (msg_tx),
      .grant        (grant),
      .budget       (budget)
  );

  // RUN STATE
  string test_name = "order";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  bit reset_prev = 1'b1;
  bit power_on = 1'b1;
  bit failed = 1'b0;
  bit is_master = 1'b1;
  bit bound_applies = 1'b0;
  bit trace_on = 1'b0;  // every tenant eligible for the whole test

  // Knobs
  bit traffic_on = 1'b0;
  bit takes_on = 1'b0;
  bit noise_on = 1'b1;
  int unsigned arrival_pct = 10;  // per socket per cycle
  int unsigned deny_pct = 0;  // share of tenants in deny
  int unsigned ineligible_pct = 0;  // share of tenants not eligible
  int unsigned budget_every = 60;
  int unsigned tenure_min = 3;
  int unsigned tenure_max = 30;
  int unsigned drop_pct = 0;  // per thousand cycles
  int unsigned init_pct = 0;
  int unsigned sink_ready_pct = 60;
  int unsigned tenant_span = NumTenants;

  // MODEL
  slot_t queue[$];
  int unsigned priority_socket = 0;
  longint unsigned takes_total = 0;
  bit queued[NumRequesters];
  int deny_wait[NumRequesters];  // 0 none, 1 expected, 2 optional after a drop
  longint unsigned deny_since[NumRequesters];
  bit [NumTenants-1:0] eligible_now = '1;
  bit [NumTenants-1:0] deny_now = '0;
  pick_t expected_hist[History];
  pick_t comb_pick;
  int denies_seen = 0;
  int grants_seen = 0;
  int multi_arrival_cycles = 0;
  longint unsigned max_wait_takes = 0;

  // Stimulus state
  int tenure_left = 0;
  logic take_want = 1'b0;
  bit init_now = 1'b0;
  bit budget_change_next = 1'b0;
  int drop_next = -1;
  longint unsigned last_take_cycle = 0;
  longint unsigned quiet_until[NumSockets];  // no arrival of a socket before this cycle
  bit hold_msg_tx = 1'b0;
  msg_tx_t prev_msg_tx;

  // The sequencer takes the pick shown in the same cycle
  assign grant.take = take_want && grant.pick_valid;

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic socket_t socket_of(requester_t requester);
    return requester[RequesterW-1-:SocketW];
  endfunction

  // REFERENCE PICK
  function automatic pick_t oldest_eligible(bit [NumTenants-1:0] eligible);
    pick_t pick;
    pick = '{valid: 1'b0, requester: '0, tenant: '0, lclass: ClassUncached};
    foreach (queue[i]) begin
      if (eligible[queue[i].tenant]) begin
        pick = '{
            valid: 1'b1,
            requester: queue[i].requester,
            tenant: queue[i].tenant,
            lclass: queue[i].lclass
        };
        break;
      end
    end
    return pick;
  endfunction

  function automatic int find_slot(requester_t requester);
    foreach (queue[i]) if (queue[i].requester == requester) return i;
    return -1;
  endfunction

  function automatic void forget_socket(socket_t socket);
    for (int i = queue.size() - 1; i >= 0; i--) begin
      if (socket_of(queue[i].requester) == socket) begin
        queued[queue[i].requester] = 1'b0;
        queue.delete(i);
      end
    end
    for (int r = 0; r < int'(NumRequesters); r++)
    if (socket_of(requester_t'(r)) == socket && deny_wait[r] == 1) deny_wait[r] = 2;
  endfunction

  function automatic void model_reset();
    queue.delete();
    priority_socket = 0;
    for (int r = 0; r < int'(NumRequesters); r++) begin
      queued[r] = 1'b0;
      deny_wait[r] = 0;
    end
    for (int i = 0; i < int'(History); i++) expected_hist[i] = '{1'b0, '0, '0, ClassUncached};
    tenure_left = 0;
  endfunction

  // CHECKS
  task automatic check_pick();
    bit match;
    bit must;
    int slot;
    comb_pick = oldest_eligible(budget.eligible);
    if (!grant.pick_valid) begin
      must = comb_pick.valid;
      for (int i = 0; i < int'(History) - 1; i++)
      must &= expected_hist[i].valid && find_slot(expected_hist[i].requester) >= 0;
      if (must && is_master) fail("no pick offered although an eligible request is queued");
      return;
    end
    if (!is_master) fail("pick offered on a socket that is not the master");
    slot = find_slot(grant.pick_requester);
    if (slot < 0) begin
      fail($sformatf(
           "pick of requester %0d, which is not queued (stale or dropped)", grant.pick_requester));
      return;
    end
    match = comb_pick.valid && comb_pick.requester == grant.pick_requester;
    for (int i = 0; i < int'(History) - 1; i++)
      match |= expected_hist[i].valid && expected_hist[i].requester == grant.pick_requester;
    if (!match)
      fail($sformatf(
           "pick of requester %0d, expected %0d (oldest eligible)",
           grant.pick_requester,
           expected_hist[0].requester
           ));
    if (queue[slot].tenant != grant.pick_tenant || queue[slot].lclass != grant.pick_class)
      fail($sformatf("pick of requester %0d carries the wrong tenant or class", grant.pick_requester
           ));
  endtask

  task automatic take_pick();
    int slot;
    longint unsigned waited;
    slot = find_slot(grant.pick_requester);
    if (slot < 0) return;
    waited = takes_total + 1 - queue[slot].takes_at_arrival;
    if (waited > max_wait_takes) max_wait_takes = waited;
    if (bound_applies && waited > GrantBound)
      fail($sformatf("requester %0d granted after %0d takes", grant.pick_requester, waited));
    queued[grant.pick_requester] = 1'b0;
    queue.delete(slot);
    takes_total++;
    grants_seen++;
    priority_socket = (priority_socket + 1) % NumSockets;
  endtask

  task automatic take_deny();
    msg_tx_t tx;
    requester_t requester;
    tx = msg_tx.flit;
    requester = tx.msg.requester;
    if (!is_master) fail("message sent by a socket that is not the master");
    if (tx.msg.mtype != MsgDeny) fail($sformatf("arbiter sent message type %0d", tx.msg.mtype));
    if (trace_on) $display("cycle %0d Deny requester %0d", cycle, requester);
    if (deny_wait[requester] == 0) fail($sformatf("Deny to requester %0d not expected", requester));
    if (tx.dst != socket_mask_t'(1 << socket_of(requester)))
      fail($sformatf("Deny to requester %0d sent to mask %b", requester, tx.dst));
    if (tx.msg.src != socket_id) fail($sformatf("Deny carries src %0d", tx.msg.src));
    deny_wait[requester] = 0;
    denies_seen++;
  endtask

  // Same-cycle arrivals are queued in priority order, starting at the priority socket
  task automatic take_arrivals();
    socket_t socket;
    lock_msg_t msg;
    int arrivals;
    arrivals = 0;
    for (int k = 0; k < int'(NumSockets); k++) begin
      socket = socket_t'((priority_socket + k) % NumSockets);
      if (!msg_rx.valid[socket]) continue;
      msg = msg_rx.msg[socket];
      if (!is_master) continue;
      if (msg.mtype == MsgInit) begin
        forget_socket(socket);
      end else if (msg.mtype == MsgLockReq) begin
        arrivals++;
        if (trace_on)
          $display(
              "cycle %0d LockReq requester %0d tenant %0d deny %0b",
              cycle,
              msg.requester,
              msg.tenant,
              budget.deny[msg.tenant]
          );
        if (budget.deny[msg.tenant]) begin
          deny_wait[msg.requester]  = 1;
          deny_since[msg.requester] = cycle;
        end else begin
          queue.push_back('{msg.requester, msg.tenant, msg.lclass, takes_total});
          queued[msg.requester] = 1'b1;
        end
      end
    end
    if (arrivals > 1) multi_arrival_cycles++;
  endtask

  task automatic check_deny_age();
    for (int r = 0; r < int'(NumRequesters); r++)
      if (deny_wait[r] == 1 && cycle - deny_since[r] > DenyBound)
        fail($sformatf("Deny to requester %0d never sent", r));
  endtask

  // STIMULUS
  function automatic lock_msg_t lock_request(socket_t socket);
    lock_msg_t msg;
    int cluster;
    int requester;
    msg = '0;
    cluster = $urandom % NumClusters;
    for (int i = 0; i < int'(NumClusters); i++) begin
      requester = socket * NumClusters + (cluster + i) % NumClusters;
      if (!queued[requester] && deny_wait[requester] == 0) begin
        msg.mtype = MsgLockReq;
        msg.src = socket;
        msg.requester = requester_t'(requester);
        msg.tenant = tenant_t'($urandom % tenant_span);
        msg.lclass = lock_class_e'($urandom % NumLockClasses);
        msg.epoch = epoch_t'($urandom);
        return msg;
      end
    end
    msg.mtype = MsgStopAck;
    msg.src   = socket;
    return msg;
  endfunction

  function automatic lock_msg_t noise(socket_t socket);
    lock_msg_t msg;
    msg_type_e types[8] = '{
        MsgStopAck,
        MsgUnlock,
        MsgFlushAck,
        MsgAbortAck,
        MsgInitAck,
        MsgDeny,
        MsgResume,
        MsgGrant
    };
    msg = lock_msg_t'({$urandom, $urandom});
    msg.mtype = types[$urandom%8];
    msg.src = socket;
    return msg;
  endfunction

  // Only arrivals that the spec orders unambiguously are sent: none from a socket around its
  // drop, and several in one cycle only away from a take.
  task automatic drive_arrivals();
    int senders;
    bit near_take;
    near_take = (takes_on && tenure_left <= 1) || cycle < last_take_cycle + PickLag + 1;
    senders   = 0;
    for (int s = 0; s < int'(NumSockets); s++) begin
      msg_rx.valid[s] <= 1'b0;
      msg_rx.msg[s]   <= noise(socket_t'(s));
      if (!traffic_on || cycle < quiet_until[s] || drop_next == s) continue;
      if (chance(arrival_pct) && !(near_take && senders > 0)) begin
        msg_rx.valid[s] <= 1'b1;
        msg_rx.msg[s]   <= lock_request(socket_t'(s));
        senders++;
      end else if (noise_on && chance(5)) begin
        msg_rx.valid[s] <= 1'b1;
      end
    end
  endtask

  task automatic drive_budget();
    if (!budget_change_next) begin
      budget.eligible <= eligible_now;
      budget.deny <= deny_now;
      budget_change_next = traffic_on && ($urandom % budget_every) == 0;
      return;
    end
    for (int t = 0; t < int'(NumTenants); t++) begin
      eligible_now[t] = !chance(ineligible_pct);
      deny_now[t] = chance(deny_pct);
    end
    budget.eligible <= eligible_now;
    budget.deny <= deny_now;
    budget_change_next = 1'b0;
    if (trace_on) $display("cycle %0d budget change, deny %h", cycle, deny_now);
  endtask

  // No take in a cycle that drops a socket
  task automatic drive_take();
    if (grant.take) tenure_left = urange(tenure_min, tenure_max);
    else if (tenure_left > 0) tenure_left--;
    take_want <= takes_on && is_master && tenure_left == 0 && drop_next < 0 && !init_now &&
        !grant.take;
  endtask

  task automatic drive_drop();
    socket_t socket;
    grant.drop_valid <= 1'b0;
    if (drop_next >= 0) begin
      grant.drop_valid  <= 1'b1;
      grant.drop_socket <= socket_t'(drop_next);
      drop_next = -1;
      return;
    end
    if (traffic_on && ($urandom % 1000) < drop_pct) begin
      socket = socket_t'($urandom % NumSockets);
      drop_next = socket;
      quiet_until[socket] = cycle + PickLag + 3;
    end
  endtask

  function automatic lock_msg_t init_message(socket_t socket);
    lock_msg_t msg;
    msg = '0;
    msg.mtype = MsgInit;
    msg.src = socket;
    return msg;
  endfunction

  task automatic drive_init();
    int socket;
    init_now = 1'b0;
    if (!traffic_on || ($urandom % 1000) >= init_pct) return;
    socket = $urandom % NumSockets;
    if (cycle < quiet_until[socket] || drop_next == socket) return;
    msg_rx.valid[socket] <= 1'b1;
    msg_rx.msg[socket]   <= init_message(socket_t'(socket));
    quiet_until[socket] = cycle + PickLag + 3;
    init_now = 1'b1;
  endtask

  task automatic step();
    pick_t fresh;
    cycle++;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");

    if (!rst_n) begin
      if (!reset_prev) model_reset();
      else if (!power_on && msg_tx.valid && msg_tx.ready) fail("msg_tx transfer during reset");
      power_on = 1'b0;
      reset_prev = 1'b1;
      hold_msg_tx = 1'b0;
      msg_tx.ready <= chance(sink_ready_pct);
      take_want <= 1'b0;
      grant.drop_valid <= 1'b0;
      drop_next = -1;
      for (int s = 0; s < int'(NumSockets); s++) begin
        msg_rx.valid[s] <= traffic_on;
        msg_rx.msg[s]   <= lock_request(socket_t'(s));
      end
      budget.eligible <= eligible_now;
      budget.deny <= deny_now;
      return;
    end
    reset_prev = 1'b0;

    if (trace_on)
      $display(
          "cycle %0d pick %0b/%0d take %0b expect %0b/%0d %0b/%0d %0b/%0d queue %0d head %0d arrivals %b",
          cycle,
          grant.pick_valid,
          grant.pick_requester,
          grant.take,
          expected_hist[0].valid,
          expected_hist[0].requester,
          expected_hist[1].valid,
          expected_hist[1].requester,
          expected_hist[2].valid,
          expected_hist[2].requester,
          queue.size(),
          queue.size() ? queue[0].requester : 0,
          msg_rx.valid
      );

    // Output checks against the state before this edge
    if (hold_msg_tx && !(msg_tx.valid && msg_tx.flit == prev_msg_tx))
      fail("msg_tx dropped valid or changed its flit before ready");
    check_pick();
    if (grant.take) take_pick();
    if (msg_tx.valid && msg_tx.ready) take_deny();
    hold_msg_tx = msg_tx.valid && !msg_tx.ready;
    prev_msg_tx = msg_tx.flit;

    // Inputs of this edge
    if (grant.drop_valid) forget_socket(grant.drop_socket);
    take_arrivals();
    check_deny_age();
    if (grant.take) last_take_cycle = cycle;

    fresh = oldest_eligible(budget.eligible);
    for (int i = int'(History) - 1; i > 0; i--) expected_hist[i] = expected_hist[i-1];
    expected_hist[0] = fresh;

    // Next inputs
    msg_tx.ready <= chance(sink_ready_pct);
    drive_budget();
    drive_drop();
    drive_arrivals();
    drive_init();
    drive_take();
  endtask

  always @(posedge clk) step();

  // SCENARIO HELPERS
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int pending_denies();
    int count;
    count = 0;
    for (int r = 0; r < int'(NumRequesters); r++) if (deny_wait[r] == 1) count++;
    return count;
  endfunction

  task automatic drain();
    int unsigned waited;
    traffic_on = 1'b0;
    takes_on = 1'b1;
    ineligible_pct = 0;
    deny_pct = 0;
    eligible_now = '1;
    deny_now = '0;
    budget_change_next = 1'b0;
    waited = 0;
    while ((is_master && queue.size() != 0) || pending_denies() != 0) begin
      cycles(1);
      if (++waited > DrainBound)
        fail($sformatf(
             "queue did not drain: %0d queued, %0d denies pending", queue.size(), pending_denies()
             ));
    end
    cycles(10);
  endtask

  task automatic reset_arb(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(length);
    rst_n = 1'b1;
  endtask

  // Same-cycle arrivals from every socket, then one take each, across several rotations
  task automatic scenario_same_cycle();
    lock_msg_t msg;
    traffic_on = 1'b0;
    takes_on = 1'b0;
    eligible_now = '1;
    deny_now = '0;
    for (int round = 0; round < 12; round++) begin
      cycles(PickLag + 3);
      @(negedge clk);
      for (int s = 0; s < int'(NumSockets); s++) begin
        if ($urandom % 4 == 0 && s != 0) continue;
        msg = lock_request(socket_t'(s));
        msg_rx.valid[s] = 1'b1;
        msg_rx.msg[s] = msg;
      end
      @(negedge clk);
      for (int s = 0; s < int'(NumSockets); s++) msg_rx.valid[s] = 1'b0;
      cycles(PickLag + 2);
      takes_on = 1'b1;
      cycles(urange(1, 40));
      takes_on = 1'b0;
    end
    drain();
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    master_socket = socket_t'($urandom % NumSockets);
    socket_id = master_socket;
    if (test_name == "non_master") socket_id = master_socket + 2'd1;
    is_master = socket_id == master_socket;
    for (int s = 0; s < int'(NumSockets); s++) begin
      msg_rx.valid[s] = 1'b0;
      quiet_until[s]  = 0;
    end
    grant.drop_valid = 1'b0;
    grant.drop_socket = '0;
    budget.eligible = '1;
    budget.deny = '0;
    msg_tx.ready = 1'b0;

    case (test_name)
      "order", "non_master": begin
        deny_pct = 10;
        ineligible_pct = 20;
        drop_pct = 2;
        init_pct = 2;
        arrival_pct = 15;
      end
      "deny": begin
        deny_pct = 50;
        arrival_pct = 25;
        sink_ready_pct = 30;
      end
      "eligible": begin
        ineligible_pct = 60;
        budget_every = 30;
        tenant_span = 8;
      end
      "drop_init": begin
        drop_pct = 8;
        init_pct = 8;
        arrival_pct = 25;
      end
      "fairness": begin
        arrival_pct = 60;
        tenure_min  = 3;
        tenure_max  = 6;
      end
      "back_to_back": begin
        arrival_pct = 40;
        tenure_min  = 2;
        tenure_max  = 3;
      end
      default: ;
    endcase

    bound_applies = ineligible_pct == 0 && deny_pct == 0;

    // Power-on reset with arrivals pending, then arrivals in the first cycle after it
    traffic_on = 1'b1;
    cycles(5);
    rst_n = 1'b1;
    takes_on = 1'b1;
    cycles(urange(300, 800));

    // Reset in mid-traffic
    reset_arb(urange(2, 5));
    cycles(urange(200, 400));

    case (test_name)
      "order", "deny", "eligible", "drop_init", "non_master": cycles(5000);
      "fairness": begin
        eligible_now = '1;
        deny_now = '0;
        cycles(8000);
      end
      "back_to_back": cycles(4000);
      "same_cycle": scenario_same_cycle();
      default: fail({"unknown test ", test_name});
    endcase

    drain();
    if (is_master && grants_seen == 0) fail("no grant was made");
    if (test_name == "deny" && denies_seen == 0) fail("no Deny was sent");
    if (test_name == "same_cycle" && multi_arrival_cycles == 0) fail("no same-cycle arrivals");
    $display(
        "RESULT PASS: %0d cycles, %0d grants, %0d denies, %0d same-cycle arrivals, longest wait %0d takes",
        cycle, grants_seen, denies_seen, multi_arrival_cycles, max_wait_takes);
    $finish;
  end

endmodule

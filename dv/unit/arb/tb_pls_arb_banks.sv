`timescale 1ns / 1ps

module tb_pls_arb_banks;
  import pls_pkg::*;

  // LIMITS
  localparam int unsigned NumSockets = 8;
  localparam int unsigned BankSockets = 4;
  localparam int unsigned WaitW = 8;
  localparam int unsigned WaitMax = (1 << WaitW) - 1;
  localparam int unsigned PickLag = 3;  // from the inputs of an edge to the pick they produce
  localparam int unsigned GrantBound = 128;  // tenures from arrival to grant
  localparam int unsigned DenyBound = 1000;
  localparam int unsigned DrainBound = 40000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam tenant_t ThrottledTenant = '0;

  if (MaxSockets != NumSockets) begin : g_bad_build
    $error("tb_pls_arb_banks: build with +define+PLS_MAX_SOCKETS=8");
  end

  typedef struct {
    requester_t  requester;
    tenant_t     tenant;
    lock_class_e lclass;
    int unsigned waited;     // takes seen while queued
    bit          throttled;  // its tenant was not eligible at some point while it waited
  } request_t;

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
  socket_t socket_id;
  socket_t master_socket;

  pls_msg_rx_if msg_rx ();
  pls_chan_if #(.T(msg_tx_t)) msg_tx ();
  pls_grant_if grant ();
  pls_budget_if budget ();

  pls_arb #(
      .NUM_SOCKETS(NumSockets),
      .WAIT_W     (WaitW)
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
  string test_name = "saturate";
  int unsigned seed = 1;
  longint unsigned cycle = 0;
  bit failed = 1'b0;

  // Knobs
  bit traffic_on = 1'b0;
  bit takes_on = 1'b0;
  int unsigned arrival_pct = 70;  // per socket per cycle, while a requester is free
  int unsigned tenure_min = 3;
  int unsigned tenure_max = 10;
  int unsigned hold_max = 20;  // cycles from a grant to the requester's next LockReq
  int unsigned deny_pct = 0;
  int unsigned ineligible_pct = 0;
  int unsigned budget_every = 0;  // mean cycles between budget changes, 0 for none
  int unsigned drop_pct = 0;  // per thousand cycles
  int unsigned init_pct = 0;
  int unsigned sink_ready_pct = 60;

  // MODEL
  request_t bank_queue[2][$];
  int unsigned priority_socket = 0;
  int last_bank = 1;
  bit queued[NumRequesters];
  int deny_wait[NumRequesters];  // 0 none, 1 expected, 2 optional after a drop
  longint unsigned deny_since[NumRequesters];
  tenant_t deny_tenant[NumRequesters];
  longint unsigned free_at[NumRequesters];  // no LockReq before this cycle
  tenant_t tenant_of[NumRequesters];  // tenant of each requester's next LockReq
  bit [NumTenants-1:0] eligible_now = '1;
  bit [NumTenants-1:0] deny_now = '0;
  pick_t expected_hist[PickLag];
  int unsigned hold_left = 0;  // cycles in which the pick is withheld

  // Results
  int grants_seen = 0;
  int denies_seen = 0;
  int throttled_grants = 0;
  int unsigned max_wait = 0;
  int last_grant_bank = -1;
  requester_t last_grant;
  tenant_t last_grant_tenant;

  // Stimulus state
  int tenure_left = 0;
  logic take_want = 1'b0;
  int drop_next = -1;
  bit clear_now = 1'b0;
  longint unsigned quiet_until[NumSockets];
  bit hold_msg_tx = 1'b0;
  msg_tx_t prev_msg_tx;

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

  function automatic int bank_of(requester_t requester);
    return socket_of(requester) >= BankSockets ? 1 : 0;
  endfunction

  function automatic int unsigned saturated(int unsigned waited);
    return waited < WaitMax ? waited : WaitMax;
  endfunction

  // REFERENCE PICK
  // Each bank offers its oldest eligible request. The one that has waited more
  // tenures wins, counting to WaitMax only, and a tie goes to the bank that
  // did not have the last grant.
  function automatic int bank_head(int bank, bit [NumTenants-1:0] eligible);
    foreach (bank_queue[bank][i]) begin
      if (eligible[bank_queue[bank][i].tenant]) return i;
    end
    return -1;
  endfunction

  function automatic pick_t reference_pick(bit [NumTenants-1:0] eligible);
    int head[2];
    int bank;
    int unsigned wait_low;
    int unsigned wait_high;
    request_t chosen;
    head[0] = bank_head(0, eligible);
    head[1] = bank_head(1, eligible);
    if (head[0] < 0 && head[1] < 0) return '{1'b0, '0, '0, ClassUncached};
    if (head[1] < 0) begin
      bank = 0;
    end else if (head[0] < 0) begin
      bank = 1;
    end else begin
      wait_low  = saturated(bank_queue[0][head[0]].waited);
      wait_high = saturated(bank_queue[1][head[1]].waited);
      if (wait_low != wait_high) bank = wait_high > wait_low ? 1 : 0;
      else bank = 1 - last_bank;
    end
    chosen = bank_queue[bank][head[bank]];
    return '{1'b1, chosen.requester, chosen.tenant, chosen.lclass};
  endfunction

  function automatic int find_request(int bank, requester_t requester);
    foreach (bank_queue[bank][i]) if (bank_queue[bank][i].requester == requester) return i;
    return -1;
  endfunction

  function automatic int unsigned longest_wait(int bank, tenant_t tenant);
    int unsigned longest = 0;
    foreach (bank_queue[bank][i]) begin
      if (bank_queue[bank][i].tenant != tenant && bank_queue[bank][i].waited > longest)
        longest = bank_queue[bank][i].waited;
    end
    return longest;
  endfunction

  function automatic void forget_socket(socket_t socket);
    for (int bank = 0; bank < 2; bank++) begin
      for (int i = bank_queue[bank].size() - 1; i >= 0; i--) begin
        if (socket_of(bank_queue[bank][i].requester) == socket) begin
          queued[bank_queue[bank][i].requester] = 1'b0;
          bank_queue[bank].delete(i);
        end
      end
    end
    for (int r = 0; r < int'(NumRequesters); r++) begin
      if (socket_of(requester_t'(r)) == socket && deny_wait[r] == 1) begin
        deny_wait[r]  = 2;
        deny_since[r] = cycle;
      end
    end
  endfunction

  function automatic void model_reset();
    bank_queue[0].delete();
    bank_queue[1].delete();
    priority_socket = 0;
    last_bank = 1;
    for (int r = 0; r < int'(NumRequesters); r++) begin
      queued[r] = 1'b0;
      deny_wait[r] = 0;
      free_at[r] = 0;
    end
    for (int i = 0; i < int'(PickLag); i++) expected_hist[i] = '{1'b0, '0, '0, ClassUncached};
    hold_left = 0;
  endfunction

  // CHECKS
  // The pick shown now was computed from the inputs of PickLag edges ago. A
  // take, a drop or an Init withholds it for the next PickLag - 1 cycles.
  task automatic check_pick();
    pick_t expected;
    expected = expected_hist[PickLag-1];
    if (hold_left > 0) begin
      if (grant.pick_valid) fail("pick offered while withheld after a take, drop or Init");
      return;
    end
    if (grant.pick_valid != expected.valid) begin
      fail($sformatf(
           "pick valid %0b, expected %0b (requester %0d)",
           grant.pick_valid,
           expected.valid,
           expected.requester
           ));
      return;
    end
    if (!expected.valid) return;
    if (grant.pick_requester != expected.requester)
      fail($sformatf("pick of requester %0d, expected %0d", grant.pick_requester, expected.requester
           ));
    else if (grant.pick_tenant != expected.tenant || grant.pick_class != expected.lclass)
      fail($sformatf("pick of requester %0d carries the wrong tenant or class", grant.pick_requester
           ));
  endtask

  task automatic take_pick();
    int bank;
    int slot;
    request_t request;
    bank = bank_of(grant.pick_requester);
    slot = find_request(bank, grant.pick_requester);
    if (slot < 0) begin
      fail($sformatf("take of requester %0d, which is not queued", grant.pick_requester));
      return;
    end
    request = bank_queue[bank][slot];
    if (request.waited + 1 > max_wait) max_wait = request.waited + 1;
    if (!request.throttled && request.waited + 1 > GrantBound)
      fail($sformatf(
           "requester %0d granted in tenure %0d after its arrival",
           request.requester,
           request.waited + 1
           ));
    bank_queue[bank].delete(slot);
    queued[request.requester] = 1'b0;
    for (int b = 0; b < 2; b++) foreach (bank_queue[b][i]) bank_queue[b][i].waited++;
    free_at[request.requester] = cycle + urange(1, hold_max);
    last_bank = bank;
    priority_socket = (priority_socket + 1) % NumSockets;
    if (request.tenant == ThrottledTenant) throttled_grants++;
    last_grant_bank = bank;
    last_grant = request.requester;
    last_grant_tenant = request.tenant;
    grants_seen++;
  endtask

  task automatic take_deny();
    msg_tx_t tx;
    requester_t requester;
    tx = msg_tx.flit;
    requester = tx.msg.requester;
    if (tx.msg.mtype != MsgDeny) fail($sformatf("arbiter sent message type %0d", tx.msg.mtype));
    if (deny_wait[requester] == 0) fail($sformatf("Deny to requester %0d not expected", requester));
    if (tx.dst != socket_mask_t'(1 << socket_of(requester)))
      fail($sformatf("Deny to requester %0d sent to mask %b", requester, tx.dst));
    if (tx.msg.src != socket_id) fail($sformatf("Deny carries src %0d", tx.msg.src));
    if (tx.msg.tenant != deny_tenant[requester])
      fail($sformatf("Deny to requester %0d carries tenant %0d", requester, tx.msg.tenant));
    deny_wait[requester] = 0;
    free_at[requester]   = cycle + urange(1, hold_max);
    denies_seen++;
  endtask

  // Same-cycle arrivals are queued in priority order, starting at the priority socket
  task automatic take_arrivals();
    socket_t socket;
    lock_msg_t msg;
    int bank;
    for (int k = 0; k < int'(NumSockets); k++) begin
      socket = socket_t'((priority_socket + k) % NumSockets);
      if (!msg_rx.valid[socket]) continue;
      msg = msg_rx.msg[socket];
      if (msg.mtype == MsgInit) begin
        forget_socket(socket);
      end else if (msg.mtype == MsgLockReq) begin
        if (budget.deny[msg.tenant]) begin
          deny_wait[msg.requester]   = 1;
          deny_since[msg.requester]  = cycle;
          deny_tenant[msg.requester] = msg.tenant;
        end else begin
          bank = bank_of(msg.requester);
          bank_queue[bank].push_back('{msg.requester, msg.tenant, msg.lclass, 0, 1'b0});
          queued[msg.requester] = 1'b1;
        end
      end
    end
  endtask

  // A request loses its bound once its tenant is seen ineligible, allowing for
  // the lag of the pick.
  task automatic mark_throttled(bit [NumTenants-1:0] eligible);
    for (int b = 0; b < 2; b++) begin
      foreach (bank_queue[b][i]) begin
        if (!eligible[bank_queue[b][i].tenant]) bank_queue[b][i].throttled = 1'b1;
      end
    end
  endtask

  task automatic check_deny_age();
    for (int r = 0; r < int'(NumRequesters); r++) begin
      if (deny_wait[r] == 1 && cycle - deny_since[r] > DenyBound)
        fail($sformatf("Deny to requester %0d never sent", r));
      if (deny_wait[r] == 2 && cycle - deny_since[r] > DenyBound) deny_wait[r] = 0;
    end
  endtask

  // STIMULUS
  function automatic lock_msg_t lock_request(socket_t socket);
    lock_msg_t msg;
    int first;
    int requester;
    msg   = '0;
    first = $urandom % NumClusters;
    for (int i = 0; i < int'(NumClusters); i++) begin
      requester = socket * NumClusters + (first + i) % NumClusters;
      if (!queued[requester] && deny_wait[requester] == 0 && cycle >= free_at[requester]) begin
        msg.mtype = MsgLockReq;
        msg.src = socket;
        msg.requester = requester_t'(requester);
        msg.tenant = tenant_of[requester];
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
    msg_type_e types[6] = '{MsgStopAck, MsgUnlock, MsgFlushAck, MsgAbortAck, MsgInitAck, MsgGrant};
    msg = lock_msg_t'({$urandom, $urandom, $urandom});
    msg.mtype = types[$urandom%6];
    msg.src = socket;
    return msg;
  endfunction

  task automatic drive_arrivals();
    lock_msg_t msg;
    for (int s = 0; s < int'(NumSockets); s++) begin
      msg_rx.valid[s] <= 1'b0;
      msg_rx.msg[s]   <= noise(socket_t'(s));
      if (!traffic_on || cycle < quiet_until[s] || drop_next == s) continue;
      if (chance(arrival_pct)) begin
        msg = lock_request(socket_t'(s));
        msg_rx.valid[s] <= 1'b1;
        msg_rx.msg[s]   <= msg;
      end else if (chance(3)) begin
        msg_rx.valid[s] <= 1'b1;
      end
    end
  endtask

  task automatic drive_budget();
    budget.eligible <= eligible_now;
    budget.deny <= deny_now;
    if (!traffic_on || budget_every == 0 || ($urandom % budget_every) != 0) return;
    for (int t = 1; t < int'(NumTenants); t++) begin
      eligible_now[t] = !chance(ineligible_pct);
      deny_now[t] = chance(deny_pct);
    end
  endtask

  task automatic drive_take();
    if (grant.take) tenure_left = urange(tenure_min, tenure_max);
    else if (tenure_left > 0) tenure_left--;
    take_want <= takes_on && tenure_left == 0 && drop_next < 0 && !clear_now && !grant.take;
  endtask

  function automatic lock_msg_t init_message(socket_t socket);
    lock_msg_t msg;
    msg = '0;
    msg.mtype = MsgInit;
    msg.src = socket;
    return msg;
  endfunction

  // Drops and Inits keep the socket quiet around them, and no take shares their cycle
  task automatic drive_clear();
    int socket;
    grant.drop_valid <= 1'b0;
    clear_now = 1'b0;
    if (drop_next >= 0) begin
      grant.drop_valid  <= 1'b1;
      grant.drop_socket <= socket_t'(drop_next);
      drop_next = -1;
      clear_now = 1'b1;
      return;
    end
    if (!traffic_on) return;
    if (($urandom % 1000) < drop_pct) begin
      drop_next = $urandom % NumSockets;
      quiet_until[drop_next] = cycle + PickLag + 3;
    end else if (($urandom % 1000) < init_pct) begin
      socket = $urandom % NumSockets;
      if (cycle < quiet_until[socket]) return;
      msg_rx.valid[socket] <= 1'b1;
      msg_rx.msg[socket]   <= init_message(socket_t'(socket));
      quiet_until[socket] = cycle + PickLag + 3;
      clear_now = 1'b1;
    end
  endtask

  task automatic step();
    bit cleared;
    cycle++;
    if (cycle > WatchdogCycles) fail("cycle watchdog expired");

    if (!rst_n) begin
      model_reset();
      hold_msg_tx = 1'b0;
      msg_tx.ready <= chance(sink_ready_pct);
      take_want <= 1'b0;
      grant.drop_valid <= 1'b0;
      drop_next = -1;
      for (int s = 0; s < int'(NumSockets); s++) msg_rx.valid[s] <= 1'b0;
      budget.eligible <= eligible_now;
      budget.deny <= deny_now;
      return;
    end

    // Outputs against the state before this edge
    if (hold_msg_tx && !(msg_tx.valid && msg_tx.flit == prev_msg_tx))
      fail("msg_tx dropped valid or changed its flit before ready");
    check_pick();
    if (hold_left > 0) hold_left--;
    if (grant.take) take_pick();
    if (msg_tx.valid && msg_tx.ready) take_deny();
    hold_msg_tx = msg_tx.valid && !msg_tx.ready;
    prev_msg_tx = msg_tx.flit;

    // Inputs of this edge
    cleared = grant.drop_valid;
    if (grant.drop_valid) forget_socket(grant.drop_socket);
    for (int s = 0; s < int'(NumSockets); s++)
      if (msg_rx.valid[s] && msg_rx.msg[s].mtype == MsgInit) cleared = 1'b1;
    take_arrivals();
    mark_throttled(budget.eligible);
    check_deny_age();
    if (grant.take || cleared) hold_left = PickLag - 1;

    for (int i = int'(PickLag) - 1; i > 0; i--) expected_hist[i] = expected_hist[i-1];
    expected_hist[0] = reference_pick(budget.eligible);

    // Next inputs
    msg_tx.ready <= chance(sink_ready_pct);
    drive_budget();
    drive_arrivals();
    drive_clear();
    drive_take();
  endtask

  always @(posedge clk) step();

  // SCENARIO HELPERS
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int pending_denies();
    int count = 0;
    for (int r = 0; r < int'(NumRequesters); r++) if (deny_wait[r] == 1) count++;
    return count;
  endfunction

  task automatic drain();
    int unsigned waited = 0;
    traffic_on = 1'b0;
    takes_on = 1'b1;
    eligible_now = '1;
    deny_now = '0;
    while (bank_queue[0].size() + bank_queue[1].size() != 0 || pending_denies() != 0) begin
      cycles(1);
      if (++waited > DrainBound)
        fail($sformatf(
             "queues did not drain: %0d and %0d queued, %0d denies pending",
             bank_queue[0].size(),
             bank_queue[1].size(),
             pending_denies()
             ));
    end
    cycles(10);
  endtask

  // Every grant from now on until count grants of the throttled tenant
  task automatic wait_throttled_grants(int count);
    int unsigned waited = 0;
    while (throttled_grants < count) begin
      cycles(1);
      if (++waited > DrainBound) fail("throttled requests not granted");
    end
  endtask

  // A throttled request waits in bank 0 until its count saturates, then its
  // tenant becomes eligible while bank 1 offers fresh heads. It must be the
  // next grant.
  task automatic scenario_stale_head();
    requester_t  stale;
    int unsigned grants_before;
    stale = requester_t'(1 * NumClusters + 5);
    tenant_of[stale] = ThrottledTenant;
    eligible_now[ThrottledTenant] = 1'b0;
    traffic_on = 1'b1;
    takes_on = 1'b1;
    while (find_request(
        0, stale
    ) < 0 || bank_queue[0][find_request(
        0, stale
    )].waited < WaitMax + 20)
      cycles(1);
    if (longest_wait(1, ThrottledTenant) >= WaitMax) fail("bank 1 holds a saturated request");
    eligible_now[ThrottledTenant] = 1'b1;
    cycles(PickLag + 1);
    grants_before = grants_seen;
    while (grants_seen == grants_before) cycles(1);
    if (last_grant != stale)
      fail($sformatf("requester %0d granted before the saturated requester %0d", last_grant, stale
           ));
    tenant_of[stale] = tenant_t'(1 + stale % (NumTenants - 1));
    cycles(3000);
  endtask

  // Saturated requests in both banks take turns
  task automatic scenario_stale_both();
    requester_t stale[6];
    int bank_before;
    int unsigned grants_before;
    stale = '{
        requester_t'(0 * NumClusters + 3),
        requester_t'(2 * NumClusters + 9),
        requester_t'(3 * NumClusters + 14),
        requester_t'(4 * NumClusters + 1),
        requester_t'(6 * NumClusters + 7),
        requester_t'(7 * NumClusters + 12)
    };
    foreach (stale[i]) tenant_of[stale[i]] = ThrottledTenant;
    eligible_now[ThrottledTenant] = 1'b0;
    traffic_on = 1'b1;
    takes_on = 1'b1;
    cycles(200);
    foreach (stale[i]) begin
      while (find_request(bank_of(stale[i]), stale[i]) < 0 || bank_queue[bank_of(stale[i])][
             find_request(bank_of(stale[i]), stale[i])].waited < WaitMax) cycles(1);
    end
    cycles(100);
    foreach (stale[i]) tenant_of[stale[i]] = tenant_t'(1 + stale[i] % (NumTenants - 1));
    eligible_now[ThrottledTenant] = 1'b1;
    cycles(PickLag + 1);
    bank_before = -1;
    for (int k = 0; k < 6; k++) begin
      grants_before = grants_seen;
      while (grants_seen == grants_before) cycles(1);
      if (last_grant_tenant != ThrottledTenant)
        fail($sformatf("requester %0d granted before a saturated request", last_grant));
      if (last_grant_bank == bank_before)
        fail($sformatf("saturated requests of bank %0d granted back to back", last_grant_bank));
      bank_before = last_grant_bank;
    end
    cycles(3000);
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    master_socket = socket_t'($urandom % NumSockets);
    socket_id = master_socket;
    for (int s = 0; s < int'(NumSockets); s++) begin
      msg_rx.valid[s] = 1'b0;
      quiet_until[s]  = 0;
    end
    for (int r = 0; r < int'(NumRequesters); r++)
    tenant_of[r] = tenant_t'(1 + r % (NumTenants - 1));
    grant.drop_valid = 1'b0;
    grant.drop_socket = '0;
    budget.eligible = '1;
    budget.deny = '0;
    msg_tx.ready = 1'b0;

    case (test_name)
      "saturate", "stale_head", "stale_both": ;
      "mixed": begin
        deny_pct = 10;
        ineligible_pct = 20;
        budget_every = 200;
        drop_pct = 2;
        init_pct = 2;
        arrival_pct = 30;
        tenure_max = 30;
      end
      default: fail({"unknown test ", test_name});
    endcase

    cycles(5);
    rst_n = 1'b1;

    case (test_name)
      "saturate": begin
        traffic_on = 1'b1;
        takes_on   = 1'b1;
        cycles(40000);
      end
      "mixed": begin
        traffic_on = 1'b1;
        takes_on   = 1'b1;
        cycles(10000);
        @(negedge clk);
        rst_n = 1'b0;
        cycles(3);
        rst_n = 1'b1;
        cycles(10000);
      end
      "stale_head": scenario_stale_head();
      "stale_both": scenario_stale_both();
      default: ;
    endcase

    drain();
    if (grants_seen == 0) fail("no grant was made");
    if (test_name == "saturate" && max_wait < GrantBound - 16)
      fail($sformatf("longest wait of %0d tenures, the queues never filled", max_wait));
    if (test_name == "mixed" && denies_seen == 0) fail("no Deny was sent");
    $display("RESULT PASS: %0d cycles, %0d grants, %0d denies, longest wait %0d tenures", cycle,
             grants_seen, denies_seen, max_wait);
    $finish;
  end

endmodule

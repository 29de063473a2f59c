// Directed tests of corners that the other tests reach only by chance: a
// throttled tenant passed over at the grant, a Deny lost or repeated on its
// link, a snoop alone in flight at StopReq, the undefined attribute code,
// LockReqs still queued in the messenger when the master's Init comes in, and
// locked requests offered before a link-down stop and taken after the link
// came back
class tb_test_corner;
  localparam int unsigned ThrottledTenant = 30;
  localparam int unsigned FreeTenant = 31;
  localparam int unsigned DeniedTenant = 40;
  localparam int unsigned TrappingTenant = 44;
  localparam int unsigned CountingTenant = 45;
  localparam mem_attr_e AttrUndefined = mem_attr_e'(2'd3);

  tb_env  env;
  tb_cfg  cfg;
  tb_test base;

  function new(tb_test base);
    this.base = base;
    this.env  = base.env;
    this.cfg  = base.cfg;
  endfunction

  function void configure();
    case (cfg.test_name)
      "throttle", "deny_fault", "lock_bad_attr", "restart_unsent": cfg.max_cycles = 60000;
      "offer_link_back": begin
        cfg.max_cycles = 60000;
        cfg.valid_gap_pct = 0;
        cfg.link_latency_fixed[base.non_master(0)][cfg.master] = 1;
        cfg.link_latency_fixed[cfg.master][base.non_master(0)] = 1;
      end
      "stop_snoop": begin
        cfg.max_cycles = 60000;
        cfg.scrub_permille = 0;
      end
      default: ;
    endcase
  endfunction

  function fab_req_t uncached_lock(int unsigned socket, int unsigned line, int unsigned tenant);
    fab_req_t req;
    req = base.locked(tb_mem_addr(RegionUncached, socket, line, 8), AttrUncached, AmoAdd, Size8,
                      128'h1, '0);
    req.tenant = tenant_t'(tenant);
    return req;
  endfunction

  task wait_no_epoch();
    while (env.model.open_epoch >= 0 && !env.finished) env.wait_cycles(1);
  endtask

  // THROTTLE
  // The throttled tenant's quiesce bucket holds 4 cycles and refills 16 cycles
  // per 64, so one tenure leaves it ineligible for several hundred cycles. Its
  // next request waits while a younger one of a tenant with no budget is granted.
  task throttle();
    tb_cluster   limited;
    tb_cluster   free;
    int unsigned granted_before;
    limited = env.clusters[base.non_master(0)][2];
    free = env.clusters[base.non_master(0)][3];
    env.model.check_age_all_tenants = 1'b0;
    env.model.check_grant_bound = 1'b0;
    env.wait_cycles(1200);
    base.regs.set_buckets(ThrottledTenant, 0, 0, 1024, 4, 0, 1);
    env.wait_cycles(200);

    // first tenure drives the level below zero
    limited.push_locked(uncached_lock(limited.socket, 1, ThrottledTenant));
    base.wait_locks(limited, 1, 20000);
    wait_no_epoch();
    env.wait_cycles(100);

    limited.push_locked(uncached_lock(limited.socket, 2, ThrottledTenant));
    env.wait_cycles(60);
    granted_before = env.model.granted[ThrottledTenant];
    free.push_locked(uncached_lock(free.socket, 3, FreeTenant));
    base.wait_locks(free, 1, 20000);
    if (limited.locks_done != 1)
      env.error("the throttled tenant's request was answered before the younger free one");
    if (env.model.granted[ThrottledTenant] != granted_before)
      env.error("the throttled tenant was granted while its quiesce level was below zero");
    base.wait_locks(limited, 2, 20000);
    if (limited.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "the throttled tenant's second lock got %s once it was eligible",
                limited.last_lock_rsp.status.name()
                ));
  endtask

  // DENY ON A FAULTY LINK
  // A tenant in deny mode with an empty lock bucket and no refill is denied every
  // request. The first Deny to the requester's socket is lost (replayed) or
  // repeated (dropped as a duplicate), and neither aborts anything.
  task deny_fault();
    tb_cluster requester;
    cfg.fault_enable = 1'b1;
    cfg.fault_type = MsgDeny;
    cfg.fault_duplicate = $test$plusargs("fault_dup");
    cfg.fault_source = cfg.master;
    cfg.fault_destination = base.non_master(0);
    requester = env.clusters[base.non_master(0)][6];
    env.wait_cycles(1200);
    env.model.frozen_deny[DeniedTenant]   = 1'b1;
    env.model.frozen_tokens[DeniedTenant] = 0;
    base.regs.set_buckets(DeniedTenant, 0, 0, 0, 0, 2, 0);
    env.wait_cycles(10);
    for (int i = 0; i < 3; i++) begin
      requester.push_locked(uncached_lock(requester.socket, i, DeniedTenant));
      base.wait_locks(requester, i + 1, 20000);
      if (requester.last_lock_rsp.status != RspFaultDeny)
        env.error(
            $sformatf(
            "request %0d of the denied tenant got %s", i, requester.last_lock_rsp.status.name()));
    end
    requester.push_locked(uncached_lock(requester.socket, 4, DeniedTenant + 1));
    base.wait_locks(requester, 4, 20000);
    if (requester.last_lock_rsp.status != RspOk)
      env.error(
          $sformatf(
          "a lock of another tenant after the fault got %s", requester.last_lock_rsp.status.name()
          ));
    if (env.links[cfg.fault_source][cfg.fault_destination].dropped +
        env.links[cfg.fault_source][cfg.fault_destination].duplicated != 1)
      env.error("the first Deny was not faulted exactly once");
    if (env.model.aborted.num() != 0) env.error("a faulted Deny aborted an epoch");
  endtask

  // SNOOP OPEN AT StopReq
  // A cluster of the peer owns a dirty line homed on the master's socket, and a
  // master cluster reads it. Once the home has sent its snoop across the link, a
  // master cluster asks for a lock, so StopReq leaves while the snoop is out and
  // no writeback or I/O read is open.
  task stop_snoop();
    tb_cluster   owner;
    tb_cluster   reader;
    tb_cluster   requester;
    int unsigned snoops_before;
    int unsigned writebacks_before;
    int unsigned io_before;
    int unsigned alone;
    owner = env.clusters[base.non_master(0)][8];
    reader = env.clusters[cfg.master][3];
    requester = env.clusters[cfg.master][4];
    alone = 0;
    env.wait_cycles(1200);
    for (int round = 0; round < 3; round++) begin
      line_addr_t line;
      tb_home home;
      fab_req_t req;
      int unsigned waited;
      line = tb_line_of(tb_mem_addr(RegionCacheable, cfg.master, 40 + 4 * round, 0));
      home = env.homes[cfg.master][tb_slice_of(tb_line_base(line))];

      req = owner.blank_req();
      req.op = OpReadUnique;
      req.attr = AttrWriteBack;
      req.addr = tb_line_base(line);
      req.byte_en = '1;
      void'(owner.issue(TxnStore, req));
      waited = 0;
      while (!(owner.cache_owned.exists(
          line
      ) && owner.cache_owned[line]) && waited < 2000 && !env.finished) begin
        env.wait_cycles(1);
        waited++;
      end
      if (waited >= 2000) env.error($sformatf("cluster never took line %h for writing", line));
      env.wait_quiet(4000);

      req = reader.blank_req();
      req.op = OpReadShared;
      req.attr = AttrWriteBack;
      req.addr = tb_line_base(line);
      req.byte_en = '1;
      void'(reader.issue(TxnLoad, req));
      waited = 0;
      while (home.snoop_owner.num() == 0 && waited < 500 && !env.finished) begin
        env.wait_cycles(1);
        waited++;
      end

      snoops_before = env.open_snoops_at_stop;
      writebacks_before = env.open_writebacks_at_stop;
      io_before = env.open_io_at_stop;
      requester.push_locked(uncached_lock(cfg.master, 8 + round, FreeTenant));
      base.wait_locks(requester, round + 1, 20000);
      if (env.open_snoops_at_stop != snoops_before && env.open_writebacks_at_stop == writebacks_before
          && env.open_io_at_stop == io_before)
        alone++;
      env.wait_quiet(4000);
    end
    if (alone == 0) env.error("no StopReq left with a snoop alone in flight");
  endtask

  // UNDEFINED ATTRIBUTE
  function fab_req_t attr_lock(int unsigned socket, lock_class_e lclass, int unsigned line,
                               mem_attr_e attr, mem_attr_e attr_hi, int unsigned tenant);
    fab_req_t req;
    paddr_t   high;
    case (lclass)
      ClassUncached:
      req = base.locked(tb_mem_addr(RegionUncached, socket, line, 8), attr, AmoAdd, Size8, 128'h1,
                        '0);
      ClassSplitLine:
      req = base.locked(tb_mem_addr(RegionUncached, socket, line, 60), attr, AmoAdd, Size8, 128'h1,
                        '0);
      default: begin
        req = base.locked(tb_mem_addr(RegionUncached, socket, 63, 60), attr, AmoAdd, Size8, 128'h1,
                          '0);
        high = tb_mem_addr(RegionUncached, socket, 128, 0);
        req.page_hi = high[PaW-1:PageOffsetW];
      end
    endcase
    req.attr_hi = attr_hi;
    req.tenant  = tenant_t'(tenant);
    return req;
  endfunction

  function int unsigned lockreqs_sent();
    return env.model.messages_sent.exists(MsgLockReq) ? env.model.messages_sent[MsgLockReq] : 0;
  endfunction

  task attr_lock_wait(tb_cluster requester, fab_req_t req, rsp_status_e status, string what);
    int unsigned done;
    done = requester.locks_done;
    requester.push_locked(req);
    base.wait_locks(requester, done + 1, 20000);
    if (requester.locks_done > done && requester.last_lock_rsp.status != status)
      env.error($sformatf(
                "%s, tenant %0d: answered %s, expected %s",
                what,
                req.tenant,
                requester.last_lock_rsp.status.name(),
                status.name()
                ));
  endtask

  // LOCKREQ QUEUED AT THE MASTER'S RESTART
  // The master's acknowledgements to one socket are dropped, so that socket's
  // window fills with LockReqs of a throttled tenant that the master never
  // grants, and the LockReqs after them wait in the messenger's transmit queue.
  // The master is then reset. Its Init empties that queue, so some requests are
  // faulted although no LockReq of theirs reached the link, and the reference
  // model holds every request to the specification's answer.
  task restart_unsent();
    localparam int unsigned Requests = 14;
    int unsigned socket;
    int unsigned on_link;
    int unsigned faulted;
    socket = base.non_master(0);
    env.model.check_age_all_tenants = 1'b0;
    env.model.check_grant_bound = 1'b0;
    env.wait_cycles(1200);
    base.regs.set_buckets(ThrottledTenant, 0, 0, 0, 0, 1, 0);
    env.wait_cycles(10);
    cfg.ack_drop_source = cfg.master;
    cfg.ack_drop_destination = socket;
    cfg.ack_drop = 1'b1;
    for (int c = 0; c < Requests; c++)
      env.clusters[socket][c].push_locked(uncached_lock(socket, c, ThrottledTenant));

    // The socket's end replays its window every link timeout and goes down at
    // its eighth replay, so the reset comes well before that.
    env.wait_cycles(300);
    on_link = 0;
    foreach (env.model.active[index])
      if (env.model.active[index].socket == socket && env.model.active[index].lockreq_sent)
        on_link++;
    $display("restart_unsent: %0d of %0d LockReqs on the link before the master's reset", on_link,
             Requests);
    cfg.ack_drop = 1'b0;
    env.reset_socket(cfg.master, 8);
    for (int c = 0; c < Requests; c++) base.wait_locks(env.clusters[socket][c], 1, 30000);
    faulted = env.fcov.hits["restart.faulted_without_lockreq"];
    $display("restart_unsent: %0d requests faulted with no LockReq on the link", faulted);
    if (faulted == 0)
      env.error(
          "no request whose LockReq had not reached the link was faulted across the master's Init");
  endtask

  // The undefined code in attr of every class and in attr_hi of a page split is
  // answered RspError before the policy, so each such request is sent for a
  // trapping, a counting and an allowing tenant. attr_hi outside a page split
  // is not read, and those locks run as usual.
  task bad_attr();
    tb_cluster requester;
    int unsigned socket;
    int unsigned tenants[3];
    int unsigned tenures;
    int unsigned lockreqs;
    int unsigned leaks;
    bit watching;
    socket = base.non_master(0);
    requester = env.clusters[socket][9];
    tenants = '{TrappingTenant, CountingTenant, FreeTenant};
    env.wait_cycles(1200);
    base.regs.set_policy(socket, TrappingTenant, PolicyTrap, PolicyTrap, PolicyTrap);
    base.regs.set_policy(socket, CountingTenant, PolicyCount, PolicyCount, PolicyCount);
    env.wait_cycles(10);

    // Nothing of a malformed request may leave the socket.
    tenures = env.model.tenures;
    lockreqs = lockreqs_sent();
    leaks = 0;
    watching = 1'b1;
    fork
      while (watching && !env.finished) begin
        env.wait_cycles(1);
        for (int s = 0; s < cfg.num_sockets; s++)
        if (env.vif[s].hs_stop != '0 || env.vif[s].rmw_req_valid != '0) leaks++;
        if (env.vif[socket].link_tx_valid_q[cfg.master] &&
            env.vif[socket].link_tx_flit_q[cfg.master].msg_valid &&
            env.vif[socket].link_tx_flit_q[cfg.master].msg.mtype == MsgLockReq)
          leaks++;
      end
    join_none

    foreach (tenants[t]) begin
      attr_lock_wait(requester, attr_lock(
                     socket, ClassUncached, 1, AttrUndefined, AttrWriteBack, tenants[t]), RspError,
                     "undefined attr, one line");
      attr_lock_wait(requester, attr_lock(
                     socket, ClassSplitLine, 2, AttrUndefined, AttrWriteBack, tenants[t]), RspError,
                     "undefined attr, split line");
      attr_lock_wait(requester, attr_lock(
                     socket, ClassSplitPage, 0, AttrUndefined, AttrUncached, tenants[t]), RspError,
                     "undefined attr, split page");
      attr_lock_wait(requester, attr_lock(
                     socket, ClassSplitPage, 0, AttrUncached, AttrUndefined, tenants[t]), RspError,
                     "undefined attr_hi, split page");
    end
    env.wait_cycles(100);
    watching = 1'b0;
    if (leaks != 0)
      env.error(
          $sformatf(
          "malformed requests: %0d cycles with a stop, an executor request or a LockReq", leaks));
    if (env.model.tenures != tenures)
      env.error($sformatf("malformed requests ran %0d tenures", env.model.tenures - tenures));
    if (lockreqs_sent() != lockreqs) env.error("a malformed request sent LockReq");

    tenures = env.model.tenures;
    attr_lock_wait(requester, attr_lock(
                   socket, ClassUncached, 3, AttrUncached, AttrUndefined, FreeTenant), RspOk,
                   "undefined attr_hi, one line");
    attr_lock_wait(requester, attr_lock(
                   socket, ClassSplitLine, 4, AttrUncached, AttrUndefined, FreeTenant), RspOk,
                   "undefined attr_hi, split line");
    attr_lock_wait(requester, attr_lock(
                   socket, ClassSplitPage, 0, AttrUncached, AttrUncached, FreeTenant), RspOk,
                   "page split after the malformed requests");
    if (env.model.tenures != tenures + 3)
      env.error($sformatf("three well-formed locks ran %0d tenures", env.model.tenures - tenures));
    base.regs.check_all_tenant_counts("undefined attribute");
  endtask

  // OFFERS HELD ACROSS A LINK-DOWN STOP
  // One cluster's LockReq is lost while the socket's link to the master is cut
  // in that direction only, until the socket's end goes down. The cadence of its
  // replays gives the cycle of the stop, and the other 15 clusters present a
  // locked request in the cycle before it. The intake takes one request per
  // cycle, and with a link of one cycle each way the master's InitAck comes back
  // while some of the offers still wait at their ports. The reference model
  // requires RspFaultAbort for a request taken before the link is back and the
  // usual service after, and counts the offers served.
  task offer_link_back();
    string what;
    int unsigned socket;
    int unsigned waited;
    int unsigned replays_to_down;
    int unsigned offer_delay;
    int unsigned served_before;
    longint pushed_at;
    longint sent_at;
    longint stop_expected;
    longint stop_at;
    longint replayed_at[$];
    bit watching;
    tb_cluster first;
    what = "offers held across a link-down stop";
    socket = base.non_master(0);
    first = env.clusters[socket][0];
    replays_to_down = int'(TbRegReset[base.regs.reg_index("LINK_DOWN_REPLAYS")]);
    env.wait_cycles(1200);
    served_before = env.model.down_offers_served;

    // LockReq and its replays as sent
    sent_at = -1;
    watching = 1'b1;
    fork
      while (watching && !env.finished) begin
        link_flit_t flit;
        env.wait_cycles(1);
        flit = env.vif[socket].link_tx_flit_q[cfg.master];
        if (!env.vif[socket].link_tx_valid_q[cfg.master] || !flit.msg_valid) continue;
        if (flit.msg.mtype == MsgLockReq && !flit.replayed && sent_at < 0) sent_at = env.cycle;
        if (flit.msg.mtype == MsgLockReq && flit.replayed) replayed_at.push_back(env.cycle);
      end
    join_none

    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    pushed_at = env.cycle;
    first.push_locked(uncached_lock(socket, 16, 1));
    waited = 0;
    while (replayed_at.size() < replays_to_down && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    watching = 1'b0;
    if (replayed_at.size() < replays_to_down || sent_at < 0) begin
      env.error($sformatf(
                "%s: %0d replays of the LockReq seen, expected %0d",
                what,
                replayed_at.size(),
                replays_to_down
                ));
      cfg.link_cut[socket][cfg.master] = 1'b0;
      return;
    end

    // The last replay is lost too, and the Init that follows the drop must pass.
    env.wait_cycles(2);
    cfg.link_cut[socket][cfg.master] = 1'b0;
    offer_delay = int'(env.lock_offered[socket][0] - pushed_at);
    stop_expected = replayed_at[$] + (replayed_at[$] - replayed_at[$-1]);
    while (env.cycle + offer_delay < stop_expected - 1 && !env.finished) env.wait_cycles(1);
    for (int c = 1; c < NumClusters; c++)
      env.clusters[socket][c].push_locked(uncached_lock(socket, 16 + c, 1));

    for (int c = 0; c < NumClusters; c++) base.wait_locks(env.clusters[socket][c], 1, 20000);
    env.wait_cycles(2000);
    env.model.stale_allowed[socket] = 1'b0;

    stop_at = env.init_left[socket][cfg.master] - 1;
    $display(
        "%s: LockReq sent at %0d, stop expected at %0d, agents stopped at %0d, link back at %0d",
        what, sent_at, stop_expected, stop_at, env.model.link_up_at[socket]);
    if (env.init_left[socket][cfg.master] < pushed_at || env.model.down_stop[socket] != stop_at)
      env.error($sformatf("%s: socket %0d sent no Init after its last replay", what, socket));
    if (env.model.link_up_at[socket] < stop_at)
      env.error($sformatf("%s: the link of socket %0d never came back", what, socket));
    for (int c = 0; c < NumClusters; c++) begin
      longint offered;
      longint taken;
      offered = env.lock_offered[socket][c];
      taken   = env.lock_taken[socket][c];
      $display("%s: cluster %0d offered at stop%s%0d, taken at link back%s%0d, answered %s", what,
               c, offered < stop_at ? "" : "+", offered - stop_at,
               taken < env.model.link_up_at[socket] ? "" : "+",
               taken - env.model.link_up_at[socket],
               env.clusters[socket][c].last_lock_rsp.status.name());
    end
    $display("%s: %0d offers made before the stop were served after the link came back", what,
             env.model.down_offers_served - served_before);
    if (env.model.down_offers_served == served_before)
      env.error($sformatf(
                "%s: no offer made before the stop was taken after the link came back", what));
    base.recovery.expect_lock_ok(env.clusters[socket][3], tb_mem_addr(RegionUncached, socket, 40, 0
                                 ), what);
  endtask
endclass

class tb_test_crossing;
  tb_env env;
  tb_cfg cfg;
  tb_test base;
  tb_test_recovery recovery;

  function new(tb_test base);
    this.base = base;
    this.env = base.env;
    this.cfg = base.cfg;
    this.recovery = base.recovery;
  endfunction

  // Cycles from pushing a locked request on an idle cluster to its LockReq
  // leaving the socket's link to the master
  task lockreq_lead(tb_cluster requester, paddr_t addr, output int lead);
    int unsigned port;
    int unsigned done;
    longint pushed;
    lead = -1;
    port = cfg.port_of(requester.socket, cfg.master);
    done = requester.locks_done;
    requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h3, '0));
    pushed = env.cycle;
    while (lead < 0 && env.cycle < pushed + 2000 && !env.finished) begin
      env.wait_cycles(1);
      if (env.vif[requester.socket].link_tx_valid_q[port] &&
          env.vif[requester.socket].link_tx_flit_q[port].msg_valid &&
          env.vif[requester.socket].link_tx_flit_q[port].msg.mtype == MsgLockReq)
        lead = int'(env.cycle - pushed);
    end
    base.wait_locks(requester, done + 1, 20000);
  endtask

  // LOCKREQ AT THE MASTER'S INIT
  // The master is reset and a locked request is pushed on the peer at a swept
  // offset from the master's reset release, with a fixed link latency. Early
  // pushes hand their LockReq to the messenger before it takes the master's
  // Init and are answered RspFaultAbort. Later ones wait behind the InitAck
  // and are served. Every offset in between is tried, so one LockReq is
  // handed over in exactly the cycle in which the Init is taken. The reference
  // model rejects a LockReq that arrives for a request already answered, and
  // the intake checker an answer to a request whose LockReq the messenger
  // kept.
  task init_crossing();
    localparam int unsigned Sweep = 6;
    localparam int unsigned ResetCycles = 8;
    string what;
    int unsigned peer;
    int unsigned latency;
    int unsigned done;
    int lead;
    int init_lead;
    int centre;
    int faulted;
    int served;
    tb_cluster requester;
    paddr_t addr;
    what = "LockReq handed over at the master's Init";
    peer = base.non_master(0);
    requester = env.clusters[peer][5];
    addr = tb_mem_addr(RegionUncached, peer, 30, 0);
    latency = cfg.link_latency_min;
    cfg.link_latency_fixed[cfg.master][peer] = latency;
    cfg.link_latency_fixed[peer][cfg.master] = latency;
    recovery.prepare();

    // Lead of the LockReq, and of the master's Init after its reset
    lockreq_lead(requester, addr, lead);
    if (lead < 0) begin
      env.error($sformatf("%s: no LockReq left socket %0d", what, peer));
      return;
    end
    env.reset_socket(cfg.master, ResetCycles);
    wait_init_phase(peer);
    init_lead = int'(env.init_left[cfg.master][peer] - env.reset_release[cfg.master]);
    centre = init_lead + int'(latency) - lead;
    faulted = 0;
    served = 0;

    for (int offset = centre - Sweep; offset <= centre + Sweep && !env.finished; offset++) begin
      done = requester.locks_done;
      fork
        env.reset_socket(cfg.master, ResetCycles);
      join_none
      env.wait_cycles(ResetCycles + offset);
      requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h5, '0));
      base.wait_locks(requester, done + 1, 30000);
      $display("%s: offset %0d, lock answered %s", what, offset,
               requester.last_lock_rsp.status.name());
      if (requester.last_lock_rsp.status == RspOk) served++;
      else if (requester.last_lock_rsp.status == RspFaultAbort) faulted++;
      else
        env.error($sformatf(
                  "%s: offset %0d answered %s, expected RspOk or RspFaultAbort",
                  what,
                  offset,
                  requester.last_lock_rsp.status.name()
                  ));
      wait_init_phase(peer);
    end

    // Both answers bound the cycle of the Init, so the sweep crossed it
    $display("%s: LockReq lead %0d, Init lead %0d, link latency %0d, %0d served, %0d faulted",
             what, lead, init_lead, latency, served, faulted);
    if (served == 0 || faulted == 0)
      env.error(
          $sformatf(
          "%s: the sweep did not cross the Init (%0d served, %0d faulted)", what, served, faulted));
    cfg.link_latency_fixed[cfg.master][peer] = 0;
    cfg.link_latency_fixed[peer][cfg.master] = 0;
    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, peer, 31, 0), what);
  endtask

  task wait_init_phase(int unsigned peer);
    int unsigned waited;
    waited = 0;
    while (env.model.init_resume[peer] < 0 && waited < 60000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    if (env.model.init_resume[peer] < 0)
      env.error($sformatf("the restarted master never released socket %0d", peer));
    env.wait_cycles(2000);
  endtask
endclass

class tb_test_resync;
  tb_env env;
  tb_cfg cfg;
  tb_test base;
  tb_test_recovery recovery;

  // link fault placed from a side process around the master's reset
  int unsigned fault_peer;
  bit link_was_down = 1'b0;

  function new(tb_test base);
    this.base = base;
    this.env = base.env;
    this.cfg = base.cfg;
    this.recovery = base.recovery;
  endfunction

  // HELPERS
  function tb_lock holder_of(tb_cluster requester);
    tb_lock lock;
    lock = env.model.holder;
    if (lock != null && (lock.socket != requester.socket || lock.cluster != requester.index))
      return null;
    return lock;
  endfunction

  // The data of the lock's read is held in the fabric for the given number of
  // cycles. The home serves the read at once, so a write by anyone else that
  // lands before the lock's own write is caught as an intervening write.
  task slow_read(tb_cluster requester, int unsigned cycles, output tb_lock lock);
    int unsigned fabric_min;
    int unsigned fabric_max;
    int unsigned waited;
    lock   = null;
    waited = 0;
    while ((lock == null || lock.read_issue_cycle.num() == 0) && waited < 20000 && !env.finished)
    begin
      env.wait_cycles(1);
      waited++;
      lock = holder_of(requester);
    end
    if (lock == null || lock.read_issue_cycle.num() == 0) return;
    fabric_min = cfg.fabric_latency_min;
    fabric_max = cfg.fabric_latency_max;
    cfg.fabric_latency_min = cycles;
    cfg.fabric_latency_max = cycles;
    while (lock.read_seen.num() == 0 && waited < 40000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    cfg.fabric_latency_min = fabric_min;
    cfg.fabric_latency_max = fabric_max;
  endtask

  // An uncached write of a cluster to a locked line, held at its port while
  // the socket is stopped
  function void issue_write(tb_cluster writer, paddr_t addr);
    fab_req_t req;
    req = writer.blank_req();
    req.op = OpWriteNoSnoop;
    req.attr = AttrUncached;
    req.addr = addr;
    req.byte_en = 64'hff;
    req.data = writer.random_line();
    void'(writer.issue(TxnUcWrite, req));
  endfunction

  task wait_quiet(tb_cluster cluster, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!cluster.quiet() && waited < limit && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
  endtask

  function void cut(int unsigned peer, bit on);
    cfg.link_cut[cfg.master][peer] = on;
    cfg.link_cut[peer][cfg.master] = on;
  endfunction

  // OLD MESSAGE ACROSS THE MASTER'S RESTART
  // The peer's Unlock or StopAck of the first epoch leaves the wire just
  // before the master is reset. It comes back once the restarted master has
  // opened the same epoch number with its holder on that peer, in the window
  // in which the master waits for the real message. The master must drop it.
  task resync_old(msg_type_e kind);
    localparam int unsigned ReadWait = 1500;
    string what;
    int unsigned peer;
    int unsigned done;
    int unsigned waited;
    int old_epoch;
    bit matched;
    tb_cluster requester;
    tb_cluster writer;
    tb_link link;
    tb_lock lock;
    paddr_t addr;
    what = $sformatf("old %s delayed across the master's restart", kind.name());
    peer = base.non_master(0);
    requester = env.clusters[peer][4];
    writer = env.clusters[cfg.master][6];
    link = env.links[peer][cfg.master];
    addr = tb_mem_addr(RegionUncached, peer, 26, 8);
    recovery.prepare();

    // Old incarnation
    done = requester.locks_done;
    link.hold_next(kind);
    requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h7, '0));
    waited = 0;
    while (!link.holding && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!link.holding) begin
      env.error($sformatf("%s: socket %0d sent no %s to hold", what, peer, kind.name()));
      return;
    end
    old_epoch = int'(link.held.msg.epoch);
    env.reset_socket(cfg.master, 8);
    base.wait_locks(requester, done + 1, 30000);
    waited = 0;
    while (env.model.init_resume[peer] < 0 && waited < 60000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    if (env.model.init_resume[peer] < 0) begin
      env.error($sformatf("%s: the restarted master never released socket %0d", what, peer));
      return;
    end

    // New incarnation, up to the same epoch number
    matched = 1'b0;
    for (int round = 0; round < 4 && !matched && !env.finished; round++) begin
      done = requester.locks_done;
      requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h10 + round, '0));
      waited = 0;
      while (env.model.open_epoch < 0 && requester.locks_done == done && waited < 20000 &&
             !env.finished) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.model.open_epoch == old_epoch && holder_of(requester) != null) begin
        matched = 1'b1;
        if (kind == MsgStopAck) begin
          link.release_held(env.cycle);
          issue_write(writer, addr);
        end else begin
          fork
            begin
              tb_lock slow;
              slow_read(requester, ReadWait, slow);
            end
          join_none
          while (holder_of(
              requester
          ) != null && holder_of(
              requester
          ).read_issue_cycle.num() == 0 && !env.finished)
          env.wait_cycles(1);
          link.release_held(env.cycle);
          issue_write(writer, addr);
        end
        lock = holder_of(requester);
      end
      base.wait_locks(requester, done + 1, 30000);
    end
    wait_quiet(writer, 20000);
    env.wait_cycles(500);

    if (!matched) begin
      env.error($sformatf("%s: the restarted master never opened epoch %0d again", what, old_epoch
                ));
      return;
    end
    if (link.released != 1) env.error($sformatf("%s: the held message was never released", what));
    $display("%s: epoch %0d, held in cycle %0d, released with sequence %0d", what, old_epoch,
             link.held_at, link.held.seq);
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: the lock of epoch %0d was answered %s, expected RspOk",
                what,
                old_epoch,
                requester.last_lock_rsp.status.name()
                ));
    if (lock != null && !lock.complete)
      env.error($sformatf("%s: the lock of epoch %0d never wrote its line", what, old_epoch));
    if (!writer.quiet())
      env.error($sformatf("%s: the write of the master's cluster never completed", what));
    recovery.expect_lock_ok(writer, tb_mem_addr(RegionUncached, peer, 29, 0), what);
  endtask

  // OLD COMMIT ACROSS THE MASTER'S RESTART
  // The peer commits the first epoch and its Unlock is held on the wire while
  // the master is reset. The master's end of the link to the peer is then cut
  // from the peer's InitAck on, so the init phase's Resume and the StopReq of
  // the new epoch of the same number never arrive, and the master declares the
  // link down and aborts that epoch. The peer takes the master's Init and then
  // the Abort. Its AbortAck must not report the old commit, because the master
  // would take it as the commit of the new epoch, held by its own cluster.
  task restart_old_commit();
    string what;
    int unsigned peer;
    int unsigned done;
    int unsigned new_done;
    int unsigned waited;
    int unsigned downs;
    int old_epoch;
    int next_epoch;
    tb_cluster requester;
    tb_cluster holder;
    tb_link link;
    tb_lock lock;
    paddr_t addr;
    what = "old commit reported across the master's restart";
    peer = base.non_master(0);
    requester = env.clusters[peer][5];
    holder = env.clusters[cfg.master][7];
    link = env.links[peer][cfg.master];
    addr = tb_mem_addr(RegionUncached, peer, 30, 0);
    recovery.prepare();

    // Old incarnation commits
    done = requester.locks_done;
    link.hold_next(MsgUnlock);
    requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h9, '0));
    waited = 0;
    while (!link.holding && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!link.holding) begin
      env.error($sformatf("%s: socket %0d sent no Unlock to hold", what, peer));
      return;
    end
    old_epoch = int'(link.held.msg.epoch);
    downs = env.links[cfg.master][peer].down_inits;
    env.reset_socket(cfg.master, 8);

    // Cut the master's end once the peer has answered its Init
    waited = 0;
    while (env.model.init_ack_cycle[peer] < 0 && waited < 40000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.model.init_ack_cycle[peer] < 0) begin
      env.error($sformatf("%s: socket %0d never answered the master's Init", what, peer));
      return;
    end
    cfg.message_cut[cfg.master][peer] = 1'b1;
    base.wait_locks(requester, done + 1, 30000);
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: the committed lock of epoch %0d was answered %s, expected RspOk",
                what,
                old_epoch,
                requester.last_lock_rsp.status.name()
                ));

    // New epoch of the same number, held by the master's cluster
    new_done = holder.locks_done;
    holder.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 31, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0));
    waited = 0;
    while (env.model.open_epoch < 0 && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    lock = env.model.holder;
    if (env.model.open_epoch != old_epoch || lock == null || lock.socket != cfg.master ||
        lock.cluster != holder.index) begin
      env.error($sformatf(
                "%s: the restarted master opened epoch %0d, expected epoch %0d for cluster %0d.%0d",
                what,
                env.model.open_epoch,
                old_epoch,
                cfg.master,
                holder.index
                ));
      cfg.message_cut[cfg.master][peer] = 1'b0;
      return;
    end

    // The master declares the link down, then the cut ends
    waited = 0;
    while (env.links[cfg.master][peer].down_inits == downs && waited < 40000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.links[cfg.master][peer].down_inits == downs)
      env.error($sformatf("%s: the master never declared its link to socket %0d down", what, peer));
    cfg.message_cut[cfg.master][peer] = 1'b0;
    base.wait_locks(holder, new_done + 1, 40000);
    recovery.wait_resume(old_epoch);
    env.wait_cycles(2000);

    // Outcome of the new epoch
    $display("%s: epoch %0d, Unlock held in cycle %0d, master's Init at socket %0d in cycle %0d",
             what, old_epoch, link.held_at, peer, env.model.master_init_at[peer]);
    if (link.released != 0) env.error($sformatf("%s: the old Unlock was released", what));
    recovery.expect_lock_answer(holder, new_done, RspFaultAbort, what);
    if (lock.write_issued)
      env.error($sformatf(
                "%s: the executor of the aborted epoch %0d wrote its line", what, old_epoch));
    if (!env.model.aborted.exists(old_epoch))
      env.error($sformatf("%s: epoch %0d of the restarted master was not aborted", what, old_epoch
                ));
    recovery.expect_committed(old_epoch, peer, 1'b0, what);
    if (!(env.model.resume_delivered.exists(
            old_epoch
        ) && env.model.resume_delivered[old_epoch][peer]))
      env.error($sformatf("%s: Resume %0d never reached socket %0d", what, old_epoch, peer));
    recovery.expect_resumed(old_epoch, what);

    // The aborted request is answered once and not served again
    next_epoch = (old_epoch + 1) % 256;
    if (holder.locks_done != new_done + 1 || env.model.epoch_holder.exists(next_epoch))
      env.error($sformatf(
                "%s: the arbiter served again after epoch %0d (%0d answers to cluster %0d.%0d)",
                what,
                old_epoch,
                holder.locks_done - new_done,
                cfg.master,
                holder.index
                ));
    recovery.expect_lock_ok(holder, tb_mem_addr(RegionUncached, cfg.master, 31, 8), what);
    recovery.expect_lock_ok(requester, addr, what);
  endtask

  // LOCKREQ ACROSS THE MASTER'S INIT
  // The master is reset once per round, and a cluster of the peer offers a
  // locked request one cycle later in each round, across the cycle in which
  // the restarted master's Init reaches the peer. A request taken before the
  // Init whose LockReq has not left yet may be queued behind the InitAck, and
  // it must then be served. Every request gets exactly one answer.
  task lockreq_across_init();
    localparam int unsigned Before = 16;  // offers before the Init's arrival
    localparam int unsigned After = 8;
    string what;
    int unsigned peer;
    int unsigned done;
    int unsigned waited;
    int unsigned crossed;
    int unsigned served;
    int unsigned index;
    longint arrival;
    longint offer_at;
    tb_cluster requester;
    tb_lock lock;
    paddr_t addr;
    what = "locked request taken across the master's Init";
    peer = base.non_master(0);
    requester = env.clusters[peer][7];
    index = int'(requester_of(socket_t'(peer), cluster_t'(7)));
    addr = tb_mem_addr(RegionUncached, peer, 30, 0);
    crossed = 0;
    served = 0;
    recovery.prepare();

    // Calibration: the Init's arrival after the end of the master's reset
    env.reset_socket(cfg.master, 8);
    while (env.model.master_init_at[peer] < env.reset_release[cfg.master] && !env.finished)
      env.wait_cycles(1);
    arrival = env.model.master_init_at[peer] - env.reset_release[cfg.master];
    while (env.model.init_resume[peer] < 0 && !env.finished) env.wait_cycles(8);
    env.wait_cycles(200);

    for (int unsigned round = 0; round < Before + After && !env.finished; round++) begin
      done = requester.locks_done;
      env.reset_socket(cfg.master, 8);
      offer_at = env.reset_release[cfg.master] + arrival - Before + round;
      while (env.cycle < offer_at && !env.finished) env.wait_cycles(1);
      requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h40 + round, '0));

      // Keep the model's record of the request before it is retired
      lock   = null;
      waited = 0;
      while (lock == null && waited < 20000 && !env.finished) begin
        env.wait_cycles(1);
        waited++;
        if (env.model.active.exists(index)) lock = env.model.active[index];
      end
      base.wait_locks(requester, done + 1, 30000);
      while (env.model.init_resume[peer] < 0 && !env.finished) env.wait_cycles(8);
      while (env.model.open_epoch >= 0 && !env.finished) env.wait_cycles(8);
      env.wait_cycles(200);

      if (requester.locks_done != done + 1) begin
        env.error($sformatf(
                  "%s: round %0d left the locked request of cluster %0d.7 with %0d answers",
                  what,
                  round,
                  peer,
                  requester.locks_done - done
                  ));
        return;
      end
      if (lock != null)
        $display(
            "%s: round %0d offered at %0d, taken at %0d, Init at the peer at %0d, LockReq %0s, answered %s",
            what,
            round,
            offer_at,
            lock.accept_cycle,
            env.model.master_init_at[peer],
            lock.lockreq_sent ? "sent" : "not sent",
            requester.last_lock_rsp.status.name()
        );
      if (lock != null && lock.accept_cycle < env.model.master_init_at[peer] && lock.lockreq_sent &&
          !lock.lost) begin
        crossed++;
        if (requester.last_lock_rsp.status == RspOk) served++;
      end
    end
    $display(
        "%s: Init reaches socket %0d %0d cycles after the master's reset, %0d LockReq queued across it, %0d served",
        what, peer, arrival, crossed, served);
    if (crossed == 0)
      env.error($sformatf("%s: no round queued a LockReq across the master's Init", what));
  endtask

  // MASTER'S INIT LOST OR LINK DOWN IN A COMMITTED TAIL
  // The init_floor scenario, with the master's first Init to the committed
  // peer dropped, or with that link cut in both directions from the master's
  // reset until the master declares it down and sends Init afresh.
  task init_floor_fault(bit link_down);
    int unsigned downs;
    fault_peer = base.non_master(0);
    downs = env.links[cfg.master][fault_peer].down_inits;
    fork
      begin
        int unsigned waited;
        while (!env.in_reset[cfg.master] && !env.finished) env.wait_cycles(1);
        if (!link_down) begin
          cfg.fault_source = cfg.master;
          cfg.fault_destination = fault_peer;
          cfg.fault_type = MsgInit;
          cfg.fault_duplicate = 1'b0;
          cfg.fault_occurrence = 1;
          cfg.fault_enable = 1'b1;
        end else begin
          cut(fault_peer, 1'b1);
          waited = 0;
          while (env.links[cfg.master][fault_peer].down_inits == downs && waited < 40000 &&
                 !env.finished) begin
            env.wait_cycles(1);
            waited++;
          end
          link_was_down = env.links[cfg.master][fault_peer].down_inits != downs;
          cut(fault_peer, 1'b0);
        end
      end
    join_none
    recovery.init_floor();
    if (!link_down && env.links[cfg.master][fault_peer].dropped != 1)
      env.error($sformatf(
                "master's Init lost in a committed tail: %0d Init messages to socket %0d dropped, expected one",
                env.links[cfg.master][fault_peer].dropped,
                fault_peer
                ));
    if (link_down && !link_was_down)
      env.error($sformatf(
                "link down in a committed tail: the master never declared its link to socket %0d down",
                fault_peer
                ));
    cfg.fault_enable = 1'b0;
    if (link_down) grant_before_reset();
  endtask

  // GRANT TAKEN JUST BEFORE THE MASTER'S RESET
  // The master is reset as soon as the holder has its Grant, and the holder's
  // link is cut both ways from then until just after the lock's write is
  // issued. No Init reaches the holder before that write, its commit point,
  // which comes after the tail floor but within the raised hold limit. The
  // write itself is slow, so it lands after the tail floor and the flush limit
  // that follows it. A write of the master's cluster to the same line, held at
  // its port since the reset, must land after the lock's write.
  task grant_before_reset();
    localparam int unsigned HoldLimit = 16000;
    localparam int unsigned ReadWait = 13500;
    localparam int unsigned WriteWait = 5000;
    localparam int unsigned CutLength = 14500;  // past the commit, short of the holder's own link loss
    string what;
    int unsigned peer;
    int unsigned done;
    int unsigned waited;
    longint reset_at;
    bit limit_set;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t addr;
    what = "holder cut off from the master's reset just after its Grant";
    peer = base.non_master(0);
    requester = env.clusters[peer][6];
    writer = env.clusters[cfg.master][5];
    addr = tb_mem_addr(RegionUncached, peer, 31, 0);
    recovery.set_hold_limit(HoldLimit, limit_set);
    if (!limit_set) return;

    // Reset and cut at the Grant
    done = requester.locks_done;
    requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h31, '0));
    lock   = null;
    waited = 0;
    while ((lock == null || lock.grant_arrival < 0) && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = holder_of(requester);
    end
    if (lock == null || lock.grant_arrival < 0) begin
      env.error($sformatf("%s: no Grant reached socket %0d", what, peer));
      return;
    end
    cut(peer, 1'b1);
    cfg.rmw_write_latency = WriteWait;
    fork
      begin
        tb_lock slow;
        slow_read(requester, ReadWait, slow);
      end
    join_none
    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master];
    issue_write(writer, addr);
    while (env.cycle < reset_at + CutLength && !env.finished) env.wait_cycles(8);
    cut(peer, 1'b0);

    base.wait_locks(requester, done + 1, 40000);
    wait_quiet(writer, 40000);
    cfg.rmw_write_latency = 0;
    $display(
        "%s: Grant at %0d, master out of reset at %0d, lock's write at %0d, master's port took the write at %0d",
        what, lock.grant_arrival, reset_at, lock.last_completion, writer.last_accept_cycle);
    if (requester.locks_done != done + 1)
      env.error($sformatf(
                "%s: the lock got %0d answers, expected one", what, requester.locks_done - done));
    if (!lock.write_issued)
      env.error(
          $sformatf(
          "%s: the lock never wrote its line, though its write fell within the hold limit", what));
    if (!writer.quiet())
      env.error($sformatf("%s: the write of the master's cluster never completed", what));
    else if (lock.write_issued && writer.last_accept_cycle <= lock.last_completion)
      env.error($sformatf(
                "%s: the master's cluster port took a write in cycle %0d, before the lock's write ended in cycle %0d",
                what,
                writer.last_accept_cycle,
                lock.last_completion
                ));
    recovery.set_hold_limit(4096, limit_set);
    env.wait_cycles(2000);
    recovery.expect_lock_ok(requester, addr, what);
  endtask

  // COMMIT DEADLINE
  // The lock's read returns well past the small hold limit of the master, so
  // its write would come after the deadline. The core must get RspFaultAbort
  // with nothing written and no Unlock. The master's link to the holder is cut
  // from the Grant until after the read has returned, so that the master's
  // Abort cannot end the operation first.
  task commit_deadline();
    localparam int unsigned HoldLimit = 1000;
    localparam int unsigned ReadWait = 3000;
    localparam int unsigned CutLength = ReadWait + 500;
    string what;
    int unsigned peer;
    int unsigned done;
    int unsigned waited;
    int epoch;
    bit limit_set;
    tb_cluster requester;
    tb_lock lock;
    paddr_t addr;
    what = "lock whose read returns past the commit deadline";
    peer = base.non_master(0);
    requester = env.clusters[peer][2];
    addr = tb_mem_addr(RegionUncached, peer, 27, 0);
    recovery.prepare();
    recovery.set_hold_limit(HoldLimit, limit_set);
    if (!limit_set) return;

    done = requester.locks_done;
    requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h15, '0));
    lock   = null;
    waited = 0;
    while ((lock == null || lock.grant_arrival < 0) && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = holder_of(requester);
    end
    if (lock == null || lock.grant_arrival < 0) begin
      env.error($sformatf("%s: no Grant reached socket %0d", what, peer));
      return;
    end
    // Only the master's direction is cut, so that the Grant is acknowledged
    // and the epoch ends on the hold watchdog, not on a replay
    cfg.link_cut[cfg.master][peer] = 1'b1;
    fork
      begin
        env.wait_cycles(CutLength);
        cfg.link_cut[cfg.master][peer] = 1'b0;
      end
    join_none
    slow_read(requester, ReadWait, lock);
    if (lock == null) begin
      env.error($sformatf("%s: the lock issued no read", what));
      return;
    end
    epoch = lock.epoch;
    base.wait_locks(requester, done + 1, 30000);
    recovery.expect_lock_answer(requester, done, RspFaultAbort, what);
    if (lock.write_issued) env.error($sformatf("%s: the executor wrote the line", what));
    if (env.model.unlock_seen.exists(epoch))
      env.error($sformatf("%s: socket %0d sent Unlock %0d", what, peer, epoch));
    recovery.expect_abort(epoch, CauseHoldTimeout, what);
    recovery.expect_committed(epoch, peer, 1'b0, what);
    recovery.expect_resumed(epoch, what);
    recovery.set_hold_limit(4096, limit_set);
    recovery.expect_lock_ok(requester, addr, what);
  endtask

  // COMMIT DEADLINE WITH THE HOLDER CUT OFF
  // Both directions of the holder's link are cut once its Grant has arrived,
  // and its read returns long after the small hold limit. The holder must give
  // up at its deadline, and the master's agents stay stopped until then. A
  // cluster of the master writes the locked line as soon as its port opens.
  task commit_deadline_cut();
    localparam int unsigned HoldLimit = 1000;
    // After the master's release for an unreachable holder, before the hardware maximum
    localparam int unsigned ReadWait = 15500;
    string what;
    int unsigned peer;
    int unsigned done;
    int unsigned waited;
    longint holder_stop;
    bit limit_set;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t addr;
    what = "holder cut off after its Grant with a small hold limit";
    peer = base.non_master(0);
    requester = env.clusters[peer][3];
    writer = env.clusters[cfg.master][8];
    addr = tb_mem_addr(RegionUncached, peer, 28, 0);
    recovery.prepare();
    recovery.set_hold_limit(HoldLimit, limit_set);
    if (!limit_set) return;

    // Cut at the Grant
    done = requester.locks_done;
    requester.push_locked(base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h23, '0));
    lock   = null;
    waited = 0;
    while ((lock == null || lock.grant_arrival < 0) && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = holder_of(requester);
    end
    if (lock == null || lock.grant_arrival < 0) begin
      env.error($sformatf("%s: no Grant reached socket %0d", what, peer));
      return;
    end
    cut(peer, 1'b1);
    issue_write(writer, addr);
    slow_read(requester, ReadWait, lock);
    if (lock == null) begin
      env.error($sformatf("%s: the lock issued no read", what));
      cut(peer, 1'b0);
      return;
    end

    // Both ends give up on their own
    base.wait_locks(requester, done + 1, 40000);
    wait_quiet(writer, 60000);
    holder_stop = lock.write_issued ? lock.last_completion : lock.grant_arrival + HoldLimit;
    $display("%s: Grant at %0d, holder stopped by %0d, master's port took the write at %0d", what,
             lock.grant_arrival, holder_stop, writer.last_accept_cycle);
    recovery.expect_lock_answer(requester, done, RspFaultAbort, what);
    if (lock.write_issued) env.error($sformatf("%s: the executor wrote the line", what));
    if (!writer.quiet())
      env.error($sformatf("%s: the master never released its own cluster", what));
    else if (writer.last_accept_cycle <= holder_stop)
      env.error($sformatf(
                "%s: the master's cluster port took a write in cycle %0d, before the holder stopped in cycle %0d",
                what,
                writer.last_accept_cycle,
                holder_stop
                ));

    // The link comes back and the holder's socket locks again
    cut(peer, 1'b0);
    recovery.set_hold_limit(4096, limit_set);
    waited = 0;
    while (env.vif[peer].hs_stop != '0 && waited < 60000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    env.wait_cycles(2000);
    recovery.expect_lock_ok(requester, addr, what);
  endtask

  // COPY RESET TWICE BEFORE ITS FIRST INIT IS ANSWERED
  // A peer of the master is reset, and reset again so that the Init of its
  // second copy is on the port in the cycle in which the InitAck messages to
  // the first copy's Init arrive. Both Init messages are numbered 0, so those
  // InitAck messages count as answers and the links come up on them.
  bit   ack_seen[MaxSockets][MaxSockets];
  seq_t ack_last[MaxSockets][MaxSockets];

  // Last acknowledgement on each link of the socket, as it leaves the port
  task watch_acks(int unsigned socket);
    foreach (ack_seen[s, d]) ack_seen[s][d] = 1'b0;
    while (!env.finished) begin
      env.wait_cycles(1);
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int d = 0; d < cfg.num_sockets; d++) begin
        int port;
        if ((s != socket && d != socket) || !cfg.linked(s, d) || env.in_reset[s]) continue;
        port = cfg.port_of(s, d);
        if (env.vif[s].link_tx_valid_q[port] && env.vif[s].link_tx_flit_q[port].ack_valid) begin
          ack_seen[s][d] = 1'b1;
          ack_last[s][d] = env.vif[s].link_tx_flit_q[port].ack;
        end
      end
    end
  endtask

  // InitAck from the peer that reached the socket in the given cycle, or the
  // first one after it when exact is clear
  function int init_ack_at(int unsigned socket, int unsigned peer, longint cycle, bit exact);
    foreach (env.rx_log[socket][i]) begin
      link_flit_t flit;
      flit = env.rx_log[socket][i];
      if (flit.msg.mtype != MsgInitAck || flit.replayed || int'(flit.msg.src) != peer) continue;
      if (exact ? env.rx_log_cycle[socket][i] == cycle : env.rx_log_cycle[socket][i] > cycle)
        return i;
    end
    return -1;
  endfunction

  task double_restart();
    localparam int unsigned FirstReset = 19;
    localparam int unsigned SecondReset = 5;
    string what;
    int unsigned target;
    int unsigned waited;
    int unsigned done[MaxSockets];
    int answer;
    int later;
    bit pending;
    longint first_start;
    longint second_start;
    longint first_init;
    longint lead;  // reset release to Init on the port
    longint arrival;
    what   = "copy reset twice before its first Init is answered";
    target = base.non_master(0);
    env.wait_cycles(1200);
    env.keep_rx[target] = 1'b1;

    // First copy, until its peers' answers are on the wire
    first_start = env.cycle;
    env.reset_socket(target, FirstReset);
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      pending = 1'b0;
      for (int d = 0; d < cfg.num_sockets; d++)
      if (cfg.linked(target, d) && env.init_left[target][d] <= first_start) pending = 1'b1;
    end while (pending && waited < 1000 && !env.finished);
    if (pending) begin
      env.error($sformatf("%s: socket %0d sent no Init after its first reset", what, target));
      return;
    end
    first_init = -1;
    for (int d = 0; d < cfg.num_sockets; d++)
      if (cfg.linked(target, d) && env.init_left[target][d] > first_init)
        first_init = env.init_left[target][d];
    lead = first_init - env.reset_release[target];

    arrival = -1;
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      pending = 1'b0;
      for (int d = 0; d < cfg.num_sockets; d++) begin
        longint due;
        if (!cfg.linked(d, target)) continue;
        due = -1;
        foreach (env.links[d][target].wire_q.items[i])
        if (env.links[d][target].wire_q.items[i].msg_valid &&
            env.links[d][target].wire_q.items[i].msg.mtype == MsgInitAck &&
            !env.links[d][target].wire_q.items[i].replayed)
          due = env.links[d][target].wire_q.due[i];
        if (due < 0) pending = 1'b1;
        else if (arrival >= 0 && due != arrival) begin
          env.error($sformatf(
                    "%s: the InitAck messages to socket %0d arrive in cycles %0d and %0d",
                    what,
                    target,
                    arrival,
                    due
                    ));
          return;
        end else arrival = due;
      end
      if (pending) arrival = -1;
    end while (pending && waited < 1000 && !env.finished);
    if (pending) begin
      env.error($sformatf("%s: the peers never answered the Init of socket %0d", what, target));
      return;
    end

    // Second copy, timed so that its Init leaves as those answers arrive
    second_start = arrival - lead - SecondReset;
    if (second_start <= first_init || env.cycle > second_start) begin
      env.error($sformatf(
                "%s: a second reset in cycle %0d cannot follow the Init of cycle %0d and meet the InitAck arrival in cycle %0d",
                what,
                second_start,
                first_init,
                arrival
                ));
      return;
    end
    while (env.cycle < second_start && !env.finished) env.wait_cycles(1);
    env.reset_socket(target, SecondReset);
    fork
      watch_acks(target);
    join_none
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
      pending = 1'b0;
      for (int d = 0; d < cfg.num_sockets; d++)
      if (cfg.linked(target, d) && env.init_left[target][d] <= second_start) pending = 1'b1;
    end while (pending && waited < 1000 && !env.finished);
    if (pending) begin
      env.error($sformatf("%s: socket %0d sent no Init after its second reset", what, target));
      return;
    end

    // The alignment aimed for, then the peers' answers to the second Init
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.linked(target, d)) continue;
      answer = init_ack_at(target, d, env.init_left[target][d], 1'b1);
      $display("%s: socket %0d Init to %0d in cycles %0d and %0d, answer to the first in cycle %0d",
               what, target, d, first_init, env.init_left[target][d], arrival);
      if (answer < 0) begin
        env.error($sformatf(
                  "%s: no InitAck from socket %0d reached socket %0d in cycle %0d with its second Init, so the case was missed",
                  what,
                  d,
                  target,
                  env.init_left[target][d]
                  ));
        continue;
      end
      if (env.rx_log[target][answer].ack != seq_t'(1))
        env.error($sformatf(
                  "%s: the InitAck from socket %0d in cycle %0d names %0d, not the Init numbered 0",
                  what,
                  d,
                  env.init_left[target][d],
                  env.rx_log[target][answer].ack
                  ));
    end
    env.wait_cycles(1000);
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.linked(target, d)) continue;
      answer = init_ack_at(target, d, env.init_left[target][d], 1'b1);
      if (answer < 0) continue;
      later = init_ack_at(target, d, env.init_left[target][d], 1'b0);
      if (later < 0)
        env.error($sformatf(
                  "%s: socket %0d never answered the second Init of socket %0d", what, d, target));
      else if (env.rx_log[target][later].seq != env.rx_log[target][answer].seq + 1'b1)
        env.error($sformatf(
                  "%s: the answer of socket %0d to the second Init is numbered %0d after %0d",
                  what,
                  d,
                  env.rx_log[target][later].seq,
                  env.rx_log[target][answer].seq
                  ));
    end

    // Every socket locks once more, and each lock is answered once
    for (int s = 0; s < cfg.num_sockets; s++) begin
      done[s] = env.clusters[s][2].locks_done;
      recovery.expect_lock_ok(env.clusters[s][2], tb_mem_addr(RegionUncached, s, 20, 0), what);
    end
    env.wait_cycles(2000);
    for (int s = 0; s < cfg.num_sockets; s++)
      if (env.clusters[s][2].locks_done != done[s] + 1)
        env.error($sformatf(
                  "%s: cluster %0d.2 got %0d answers to one lock",
                  what,
                  s,
                  env.clusters[s][2].locks_done - done[s]
                  ));

    // Both ends of every link of the restarted socket in step, with every
    // message numbered on it acknowledged
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.linked(target, d)) continue;
      for (int way = 0; way < 2; way++) begin
        int unsigned source;
        int unsigned sink;
        source = way == 0 ? target : d;
        sink   = way == 0 ? d : target;
        $display("%s: link %0d to %0d next %0d, delivered up to %0d, acknowledged %0d", what,
                 source, sink, env.model.tx_next[source][sink], env.model.rx_next[source][sink],
                 ack_seen[sink][source] ? int'(ack_last[sink][source]) : -1);
        if (!env.model.tx_synced[source][sink] || !env.model.rx_synced[source][sink] ||
            env.model.tx_next[source][sink] != env.model.rx_next[source][sink])
          env.error($sformatf(
                    "%s: link %0d to %0d sent up to %0d and delivered up to %0d",
                    what,
                    source,
                    sink,
                    env.model.tx_next[source][sink],
                    env.model.rx_next[source][sink]
                    ));
        else if (!ack_seen[sink][source] ||
                 int'(ack_last[sink][source]) != env.model.tx_next[source][sink])
          env.error($sformatf(
                    "%s: socket %0d last acknowledged %0d from socket %0d, which sent up to %0d",
                    what,
                    sink,
                    ack_seen[sink][source] ? int'(ack_last[sink][source]) : -1,
                    source,
                    env.model.tx_next[source][sink]
                    ));
      end
    end
  endtask

  // CONFIGURATION
  function void configure();
    case (cfg.test_name)
      "resync_old_unlock", "resync_old_stopack", "restart_old_commit", "resync_lockreq": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 100;
        cfg.scrub_permille = 0;
        cfg.max_cycles = 150000;
      end
      "init_floor_lost_init", "init_floor_link_down": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 200;
        cfg.max_cycles = 180000;
      end
      "commit_deadline": begin
        cfg.scrub_permille = 0;
        cfg.max_cycles = 80000;
      end
      "commit_deadline_cut": begin
        cfg.scrub_permille = 0;
        cfg.max_cycles = 200000;
      end
      "resync_double_restart": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 8;
        cfg.scrub_permille = 0;
      end
      default: ;
    endcase
  endfunction

  task run_test();
    case (cfg.test_name)
      "resync_old_unlock": resync_old(MsgUnlock);
      "resync_old_stopack": resync_old(MsgStopAck);
      "restart_old_commit": restart_old_commit();
      "resync_lockreq": lockreq_across_init();
      "init_floor_lost_init": init_floor_fault(1'b0);
      "init_floor_link_down": init_floor_fault(1'b1);
      "commit_deadline": commit_deadline();
      "commit_deadline_cut": commit_deadline_cut();
      "resync_double_restart": double_restart();
      default: env.error($sformatf("unknown resynchronization test %s", cfg.test_name));
    endcase
  endtask
endclass

class tb_test_initphase;
  localparam int unsigned AccessLimit = 2000;
  localparam int unsigned DeviceWait = 1900;
  localparam int unsigned TailAccessMax = 6 * 2048;  // six accesses at the access maximum
  localparam int unsigned ReadWait = 600;  // locked MMIO read of the debt test
  localparam int unsigned ResumeSlack = 8;  // Resume queued to Resume on the link
  localparam int unsigned ReplaySlack = 64;  // link timer expiry to the replay on the wire
  localparam int unsigned SlowHoldLimit = 12000;
  localparam int unsigned ReadRelease = 1500;  // slow read returns this long before the deadline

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

  // HELPERS
  // First InitAck of a socket delivered at the master from a cycle on
  function bit init_ack_of(int unsigned socket, longint since, output lock_msg_t msg);
    for (int i = 0; i < env.rx_log[cfg.master].size(); i++) begin
      link_flit_t flit;
      flit = env.rx_log[cfg.master][i];
      if (env.rx_log_cycle[cfg.master][i] < since) continue;
      if (flit.msg.mtype != MsgInitAck || int'(flit.msg.src) != socket) continue;
      msg = flit.msg;
      return 1'b1;
    end
    msg = '0;
    return 1'b0;
  endfunction

  // The master renumbers its epochs at its reset and the model forgets the
  // old ones, so any record left is of the new incarnation.
  function bit flush_acked_since_reset(int unsigned socket);
    foreach (env.model.flush_acked[epoch]) if (env.model.flush_acked[epoch][socket]) return 1'b1;
    return 1'b0;
  endfunction

  function bit resume_delivered_since_reset(int unsigned socket);
    foreach (env.model.resume_delivered[epoch])
    if (env.model.resume_delivered[epoch][socket]) return 1'b1;
    return 1'b0;
  endfunction

  // Earliest Resume of an epoch on any link
  function longint first_resume(int epoch);
    longint first;
    first = -1;
    if (!env.model.resume_cycle.exists(epoch)) return -1;
    for (int d = 0; d < cfg.num_sockets; d++) begin
      longint sent;
      if (d == cfg.master) continue;
      sent = env.model.resume_cycle[epoch][d];
      if (sent != 0 && (first < 0 || sent < first)) first = sent;
    end
    return first;
  endfunction

  function bit tail_over(tb_lock lock, int unsigned holder, int epoch);
    return lock.complete && env.model.rmw_open[holder] == 0 && first_resume(epoch) >= 0;
  endfunction

  task raise_access_limit(int unsigned socket, output bit done);
    logic [31:0] rdata;
    bit error;
    recovery.apb_access(socket, 1'b1, RegTimerAccess, 32'(AccessLimit), rdata, error);
    if (error) env.error("the access limit cannot be raised over APB");
    done = !error;
  endtask

  // The test's last Resume trails its lock's answer by a link latency, which is
  // longer than the settling time at the end of a test on 200-cycle links.
  task wait_epoch_closed();
    int unsigned waited;
    waited = 0;
    while (env.model.open_epoch >= 0 && waited < 4000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
  endtask

  task wait_quiet_cluster(tb_cluster cluster, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!cluster.quiet() && waited < limit && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
  endtask

  // MASTER RESET AFTER A LOCKED READ PASSED HELD WRITES
  task init_debt_flush();
    tb_device device;
    tb_cluster requester;
    tb_lock lock;
    lock_msg_t ack;
    int unsigned peer;
    int unsigned done;
    int unsigned last_seq;
    int unsigned waited;
    longint reset_at;
    longint resumed_at;
    longint answered_at;
    string what;
    what = "master reset while a peer's locked MMIO read passes held DMA writes";
    peer = base.non_master(0);
    device = env.devices[peer][0];
    requester = env.clusters[peer][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    env.keep_rx[cfg.master] = 1'b1;
    recovery.prepare();

    // Locked read issued, then DMA writes held behind the stop
    done = requester.locks_done;
    cfg.rmw_mmio_latency = ReadWait;
    requester.push_locked(base.locked(
                          tb_mmio_addr(peer, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h61, '0));
    recovery.wait_mmio_read(requester, lock);
    if (lock == null || !lock.mmio_read_issued) begin
      env.error($sformatf("%s: the lock issued no MMIO read within 4000 cycles", what));
      return;
    end
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, peer, DmaLineBase + i, 0), '1,
                           device.random_line());
    last_seq = device.next_seq;
    env.wait_cycles(50);

    // The completion comes back after the reset
    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master];
    resumed_at = -1;
    waited = 0;
    while (requester.locks_done == done && waited < 40000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      if (resumed_at < 0 && env.model.init_resume[peer] >= 0) begin
        resumed_at = env.model.init_resume[peer];
        for (int d = 0; d < cfg.num_sockets; d++)
        if (d != cfg.master && !flush_acked_since_reset(d))
          env.error($sformatf(
                    "%s: the init phase sent Resume with no FlushAck of socket %0d", what, d));
      end
    end
    answered_at = env.cycle;
    cfg.rmw_mmio_latency = 0;

    // Result after Resume, with the older writes visible
    if (requester.locks_done == done) begin
      env.error($sformatf("%s: the lock was never answered", what));
      return;
    end
    if (!resume_delivered_since_reset(peer))
      env.error($sformatf(
                "%s: the core got its result before the init phase's Resume reached socket %0d",
                what,
                peer
                ));
    if (recovery.posted_open_below(device, last_seq) != 0)
      env.error($sformatf(
                "%s: the core got its result with %0d older posted writes not yet visible",
                what,
                recovery.posted_open_below(
                    device, last_seq
                )
                ));
    recovery.expect_lock_answer(requester, done, RspOk, what);

    // InitAck reports the commit and its debt
    if (!init_ack_of(peer, reset_at, ack))
      env.error($sformatf("%s: socket %0d never answered the master's Init", what, peer));
    else if (!ack.committed || !ack.debt)
      env.error($sformatf(
                "%s: InitAck of socket %0d carries committed %0b and debt %0b, expected both set",
                what,
                peer,
                ack.committed,
                ack.debt
                ));
    $display("%s: master out of reset at %0d, Resume to socket %0d at %0d, answered at %0d", what,
             reset_at, peer, resumed_at, answered_at);
    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, peer, 18, 0), what);
  endtask

  // THIRD SOCKET RESTARTS IN THE INIT PHASE
  task init_third_restart();
    tb_device device;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t second_line;
    line_t written;
    int unsigned peer;
    int unsigned third;
    int unsigned done;
    int unsigned reads;
    int unsigned writes;
    int unsigned waited;
    longint tail_end;
    longint phase_end;
    bit done_setup;
    int unsigned delay;
    bit delayed;
    string what;
    delayed = $value$plusargs("restart_delay=%d", delay);
    what = "third socket reset during the master's init phase";
    if (cfg.num_sockets < 3) begin
      env.error($sformatf("%s: needs at least three sockets", what));
      return;
    end
    peer = base.non_master(0);
    third = base.non_master(1);
    device = env.devices[peer][1];
    requester = env.clusters[peer][5];
    writer = env.clusters[third][7];
    second_line = tb_mmio_addr(peer, 1, 5, 0);
    recovery.prepare();
    raise_access_limit(peer, done_setup);
    if (!done_setup) return;

    // Split lock across two device lines, up to its first MMIO read
    reads  = device.mmio_reads;
    writes = device.mmio_writes;
    done   = requester.locks_done;
    recovery.device_latencies(DeviceWait);
    requester.push_locked(base.locked(
                          tb_mmio_addr(peer, 1, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0202, '0));
    recovery.wait_mmio_read(requester, lock);
    if (lock == null || !lock.mmio_read_issued) begin
      env.error($sformatf("%s: the lock issued no MMIO read within 4000 cycles", what));
      return;
    end

    // Master reset, then the third socket after a given delay or once it has
    // answered
    env.reset_socket(cfg.master, 8);
    if (delayed) begin
      env.wait_cycles(delay);
    end else begin
      waited = 0;
      while (env.model.init_ack_cycle[third] < 0 && waited < 4000 && !env.finished) begin
        env.wait_cycles(1);
        waited++;
      end
      if (env.model.init_ack_cycle[third] < 0) begin
        env.error($sformatf("%s: socket %0d never answered the master's Init", what, third));
        return;
      end
      env.wait_cycles(200);
    end
    for (int d = 0; d < cfg.num_sockets; d++)
      if (env.model.init_resume[d] >= 0) begin
        env.error($sformatf(
                  "%s: the init phase ended at %0d, before the third socket's reset",
                  what,
                  env.model.init_resume[d]
                  ));
        return;
      end
    env.reset_socket(third, 8);
    written = recovery.issue_mmio_write(writer, second_line);

    base.wait_locks(requester, done + 1, 40000);
    wait_quiet_cluster(writer, 30000);
    recovery.device_latencies(0);
    env.wait_cycles(500);

    // One answer and the full tail
    recovery.expect_lock_answer(requester, done, RspOk, what);
    if (!lock.values_known || !lock.complete)
      env.error($sformatf("%s: the lock never read both lines or never wrote both", what));
    recovery.expect_split_mmio_accesses(device, reads, writes, what);

    // No socket released before the phase ends on the peer's InitAck
    tail_end  = lock.last_completion;
    phase_end = env.model.init_ack_cycle[peer];
    if (phase_end < 0) env.error($sformatf("%s: socket %0d never answered InitAck", what, peer));
    else if (phase_end <= tail_end)
      env.error($sformatf(
                "%s: socket %0d answered InitAck in cycle %0d, before its tail ended in cycle %0d",
                what,
                peer,
                phase_end,
                tail_end
                ));
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (d == cfg.master) continue;
      if (env.model.init_resume[d] < 0)
        env.error($sformatf("%s: socket %0d got no Resume after the master's reset", what, d));
      else if (env.model.init_resume[d] <= tail_end || env.model.init_resume[d] < phase_end)
        env.error($sformatf(
                  "%s: Resume to socket %0d in cycle %0d, before the init phase ended (tail %0d, InitAck %0d)",
                  what,
                  d,
                  env.model.init_resume[d],
                  tail_end,
                  phase_end
                  ));
    end
    if (!writer.quiet())
      env.error($sformatf("%s: the write of socket %0d never completed", what, third));
    else if (writer.last_accept_cycle <= tail_end)
      env.error($sformatf(
                "%s: socket %0d took its cluster's write in cycle %0d, before the tail ended in cycle %0d",
                what,
                third,
                writer.last_accept_cycle,
                tail_end
                ));
    recovery.expect_write_after_lock(lock, device, writer, second_line, written, what);
    $display("%s: tail ended at %0d, InitAck of socket %0d at %0d, Resume to socket %0d at %0d",
             what, tail_end, peer, phase_end, third, env.model.init_resume[third]);
    recovery.expect_lock_ok(writer, tb_mem_addr(RegionUncached, third, 19, 0), what);
    wait_epoch_closed();
  endtask

  // HOLDER CUT OFF AFTER ITS GRANT
  task unreachable_holder();
    tb_device device;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t second_line;
    line_t written;
    int unsigned holder;
    int unsigned other;
    int unsigned port;
    int unsigned done;
    int unsigned waited;
    int unsigned hold_in_use;
    int unsigned link_timeout;
    int epoch;
    longint grant_at;
    longint bound;
    longint resumed_at;
    longint delivered_at;
    fab_req_t req;
    line_addr_t stalled;
    bit done_setup;
    bit slow;
    string what;
    slow = $test$plusargs("slow_read");
    what = "holder cut off after its Grant while another socket restarts";
    if (slow) what = {what, ", its first read slow"};
    if (cfg.num_sockets < 3) begin
      env.error($sformatf("%s: needs at least three sockets", what));
      return;
    end
    holder = base.non_master(0);
    other = base.non_master(1);
    device = env.devices[holder][1];
    requester = env.clusters[holder][5];
    writer = env.clusters[cfg.num_sockets>3?base.non_master(2) : cfg.master][7];
    second_line = tb_mmio_addr(holder, 1, 5, 0);
    port = cfg.port_of(cfg.master, holder);
    recovery.prepare();
    raise_access_limit(holder, done_setup);
    if (!done_setup) return;

    // Grant, then the first MMIO read of a split lock. With a slow read the
    // first line is uncached and stays at its home until shortly before the
    // commit deadline.
    done = requester.locks_done;
    recovery.device_latencies(DeviceWait);
    req = base.locked(tb_mmio_addr(holder, 1, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0303, '0);
    if (slow) begin
      recovery.set_hold_limit(SlowHoldLimit, done_setup);
      if (!done_setup) return;
      req = base.locked(tb_mem_addr(RegionUncached, holder, 63, 60), AttrUncached, AmoAdd, Size8,
                        128'h0303, '0);
      req.attr_hi = AttrMmio;
      second_line = tb_mmio_addr(holder, 1, 0, 0);
      req.page_hi = second_line[PaW-1:PageOffsetW];
      stalled = tb_line_of(req.addr);
      env.line_stalled[stalled] = 1'b1;
    end
    requester.push_locked(req);
    grant_at = -1;
    lock = null;
    waited = 0;
    while (!(lock != null && grant_at >= 0 && (slow || lock.mmio_read_issued)) && waited < 4000 &&
           !env.finished) begin
      link_flit_t flit;
      env.wait_cycles(1);
      waited++;
      flit = env.vif[cfg.master].link_tx_flit_q[port];
      if (grant_at < 0 && env.vif[cfg.master].link_tx_valid_q[port] && flit.msg_valid &&
          flit.msg.mtype == MsgGrant && !flit.replayed)
        grant_at = env.cycle - 1;
      lock = env.model.holder;
      if (lock != null && (lock.socket != holder || lock.cluster != requester.index)) lock = null;
    end
    if (lock == null || grant_at < 0) begin
      env.error($sformatf("%s: no Grant and MMIO read within 4000 cycles", what));
      if (slow) env.line_stalled.delete(stalled);
      return;
    end

    // Cut only once the Grant is in
    delivered_at = grant_at + cfg.link_latency_fixed[cfg.master][holder];
    while (env.cycle < delivered_at + 4 && !env.finished) env.wait_cycles(1);
    epoch = lock.epoch;
    hold_in_use = env.model.timer[cfg.master]["TIMER_HOLD"];
    if (hold_in_use > HoldLimitMax) hold_in_use = HoldLimitMax;
    link_timeout = env.model.timer[cfg.master]["TIMER_LINK"];
    bound = grant_at + 2 * longint'(link_timeout) + hold_in_use + TailAccessMax;

    // Holder cut off, another copy restarts, a cluster write waits at its port
    cfg.link_cut[holder][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][holder] = 1'b1;
    env.reset_socket(other, 8);
    written = recovery.issue_mmio_write(writer, second_line);
    if (slow) begin
      while (env.cycle < delivered_at + SlowHoldLimit - ReadRelease && !env.finished)
      env.wait_cycles(1);
      env.line_stalled.delete(stalled);
    end

    // Tail ends and the others resume, then the link comes back
    waited = 0;
    while (!tail_over(
        lock, holder, epoch
    ) && waited < 40000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    resumed_at = first_resume(epoch);
    env.wait_cycles(500);
    cfg.link_cut[holder][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][holder] = 1'b0;
    base.wait_locks(requester, done + 1, 40000);
    wait_quiet_cluster(writer, 30000);
    recovery.device_latencies(0);
    if (slow) recovery.set_hold_limit(4096, done_setup);
    env.wait_cycles(500);

    // Resume not before the bound, and the write after the lock's
    recovery.expect_abort(epoch, CausePeerRestart, what);
    if (resumed_at < 0) env.error($sformatf("%s: epoch %0d never ended in Resume", what, epoch));
    else if (resumed_at + ResumeSlack < bound)
      env.error($sformatf(
                "%s: Resume %0d left in cycle %0d, %0d cycles before the bound of cycle %0d (Grant at %0d)",
                what,
                epoch,
                resumed_at,
                bound - resumed_at,
                bound,
                grant_at
                ));
    if (!lock.complete)
      env.error($sformatf("%s: the holder never finished its committed lock", what));
    recovery.expect_lock_answer(requester, done, RspOk, what);
    if (!writer.quiet())
      env.error(
          $sformatf(
          "%s: the write of cluster %0d.%0d never completed", what, writer.socket, writer.index));
    recovery.expect_write_after_lock(lock, device, writer, second_line, written, what);
    $display("%s: Grant %0d at %0d, tail ended at %0d, first Resume at %0d, bound %0d", what,
             epoch, grant_at, lock.last_completion, resumed_at, bound);
    recovery.expect_lock_ok(writer, tb_mem_addr(RegionUncached, writer.socket, 20, 0), what);
    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, holder, 21, 0), what);
    wait_epoch_closed();
  endtask

  // STOP MESSAGE LOST TO A PEER WITH A LONGER LINK TIMEOUT
  // One lock with one message lost, its replay and the abort on link loss
  task lose_one(msg_type_e lost_type, int unsigned source, int unsigned destination,
                int unsigned peer, int unsigned peer_timeout, tb_cluster requester, int row,
                string what);
    int unsigned in_use;
    int unsigned replays_before;
    int unsigned waited;
    int unsigned stop_requests;
    int unsigned done;
    int unsigned dropped_before;
    tb_link lost_link;
    rsp_status_e status;
    int epoch;
    longint lost_at;
    longint replayed_at;
    cfg.fault_type = lost_type;
    cfg.fault_source = source;
    cfg.fault_destination = destination;
    cfg.fault_occurrence = 1;
    cfg.fault_enable = 1'b1;
    lost_link = env.links[source][destination];
    dropped_before = lost_link.dropped;

    // Lost message and its replay
    done = requester.locks_done;
    requester.push_locked(base.locked(
                          tb_mem_addr(
                              RegionUncached, requester.socket, row, 0
                          ),
                          AttrUncached,
                          AmoAdd,
                          Size8,
                          128'h23,
                          '0
                          ));
    lost_at = -1;
    replayed_at = -1;
    replays_before = env.model.replays_on_link[source][destination];
    waited = 0;
    while (replayed_at < 0 && waited < 3 * peer_timeout && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      if (lost_at < 0 && lost_link.dropped != dropped_before) lost_at = env.cycle;
      if (lost_at >= 0 && env.model.replays_on_link[source][destination] != replays_before)
        replayed_at = env.cycle;
    end
    base.wait_locks(requester, done + 1, 40000);
    cfg.fault_enable = 1'b0;
    status = requester.last_lock_rsp.status;
    epoch = int'(lost_link.fault_epoch);
    if (lost_at < 0) begin
      env.error(
          $sformatf(
          "%s: no %s left socket %0d for socket %0d", what, lost_type.name(), source, destination));
      return;
    end

    // Replay within the smaller link timeout
    in_use = env.model.timer[cfg.master]["TIMER_LINK"];
    if (replayed_at < 0) env.error($sformatf("%s: it was never replayed", what));
    else if (replayed_at > lost_at + in_use + ReplaySlack)
      env.error($sformatf(
                "%s: replayed %0d cycles after it was lost, above the master's link timeout of %0d",
                what,
                replayed_at - lost_at,
                in_use
                ));

    // Every StopReq carries the master's link timeout
    stop_requests = 0;
    for (int i = 0; i < env.rx_log[peer].size(); i++) begin
      link_flit_t flit;
      flit = env.rx_log[peer][i];
      if (flit.msg.mtype != MsgStopReq || int'(flit.msg.src) != cfg.master) continue;
      stop_requests++;
      if (int'(flit.msg.link_limit) != in_use)
        env.error($sformatf(
                  "%s: StopReq %0d to socket %0d carries link limit %0d, expected %0d",
                  what,
                  flit.msg.epoch,
                  peer,
                  flit.msg.link_limit,
                  in_use
                  ));
    end
    if (stop_requests == 0) env.error($sformatf("%s: socket %0d received no StopReq", what, peer));

    // Abort on link loss, not on the stop watchdog
    if (status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort", what, status.name()));
    recovery.expect_abort(epoch, CauseLinkLoss, what);
    recovery.expect_resumed(epoch, what);
    recovery.expect_logged(cfg.master, CauseLinkLoss, epoch, -1, what);
    $display("%s: lost at %0d, replayed at %0d, epoch %0d", what, lost_at, replayed_at, epoch);
  endtask

  // Only the master sends StopReq, and it replays one on its own link timeout,
  // so a lost StopReq is followed by a lost StopAck of the peer in the next
  // epoch. The peer replays that StopAck on its link timeout in use.
  task link_limit_stopreq();
    int unsigned type_code;
    int unsigned peer;
    int unsigned peer_timeout;
    tb_cluster requester;
    msg_type_e lost_type;
    logic [31:0] rdata;
    bit error;
    string what;
    if (!$value$plusargs("fault_type=%d", type_code)) type_code = MsgStopReq;
    lost_type = msg_type_e'(type_code);
    peer = base.non_master(0);
    requester = env.clusters[base.non_master(1)][6];
    peer_timeout = 2 * cfg.stop_timeout;
    what = $sformatf("%s lost on the link of a peer with a longer link timeout", lost_type.name());
    env.keep_rx[peer] = 1'b1;
    recovery.prepare();
    base.regs.write_reg(peer, "TIMER_LINK", peer_timeout);
    env.wait_cycles(200);

    if (lost_type == MsgStopAck)
      lose_one(lost_type, peer, cfg.master, peer, peer_timeout, requester, 2, what);
    else lose_one(lost_type, cfg.master, peer, peer, peer_timeout, requester, 2, what);

    // Second epoch with the peer's StopAck lost
    if (lost_type == MsgStopReq) begin
      env.wait_cycles(500);
      recovery.apb_access(cfg.master, 1'b1, RegErrStatus, 32'h1, rdata, error);
      recovery.apb_access(cfg.master, 1'b1, RegIrqStatus, 32'h3, rdata, error);
      what = "StopAck lost after a lost StopReq on the link of a peer with a longer link timeout";
      lose_one(MsgStopAck, peer, cfg.master, peer, peer_timeout, requester, 4, what);
    end

    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 3, 0), what);
    recovery.expect_lock_ok(env.clusters[peer][6], tb_mem_addr(RegionUncached, peer, 3, 0), what);
  endtask

  // PEER'S LOCAL WATCHDOG RESTARTED BY THE MASTER'S INIT
  // A home slice of the master never acknowledges the stop, so the peer stays
  // stopped from its StopReq until the master is reset. The master's timers
  // that add up to the StopReq's local limit are lowered, so that limit counted
  // from the StopReq would run out inside the init phase. The peer's messages
  // to the master are cut from the reset until the init timeout in use has
  // expired, so the init phase ends on that timeout and flushes at every
  // socket. The peer must count its watchdog again from the first Init and stay
  // stopped until the init phase's Resume.
  // The master's link sends nothing but Init until a fresh InitAck arrives, so
  // the peer gets its Flush and Resume only after it has answered a later Init.
  // The link timeout of both copies is raised before the StopReq, which carries
  // it, so that the peer's own bound covers that wait and its end of the link
  // stays up through the cut.
  task init_local_restart();
    localparam int unsigned StopLimit = 11000;  // outlasts the wait before the reset
    localparam int unsigned ShortTimer = 1024;
    localparam int unsigned LinkTimeout = 2560;  // 16 rounds outlast the init phase
    localparam int unsigned MostReplays = 15;
    localparam int unsigned ResetDelay = 10000;  // StopReq at the peer to the master's reset
    localparam int unsigned LogPoll = 128;
    string what;
    int unsigned peer;
    int unsigned local_limit;
    int unsigned init_limit;
    int unsigned flush_limit;
    int unsigned log_entries;
    int epoch;
    tb_cluster requester;
    longint stopped_at;
    longint reset_at;
    longint released_at;
    longint resume_at;
    longint next_poll;
    bit error;
    bit watchdog_logged;
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] rdata;
    what = "peer stopped across the master's reset, its InitAck cut until the init timeout";
    peer = base.non_master(0);
    requester = env.clusters[cfg.master][3];
    recovery.prepare();

    // Timers
    base.regs.write_reg(peer, "TIMER_LINK", LinkTimeout);
    base.regs.write_reg(peer, "LINK_DOWN_REPLAYS", MostReplays);
    base.regs.write_reg(cfg.master, "TIMER_LINK", LinkTimeout);
    base.regs.write_reg(cfg.master, "TIMER_STOP", StopLimit);
    base.regs.write_reg(cfg.master, "TIMER_HOLD", ShortTimer);
    base.regs.write_reg(cfg.master, "TIMER_ABORT_ACK", ShortTimer);
    base.regs.write_reg(cfg.master, "TIMER_FLUSH", ShortTimer);

    // Stop held open by the master's own home slice
    env.homes[cfg.master][2].refuse_stop = 1'b1;
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 9, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0));
    epoch = -1;
    while (epoch < 0 && env.cycle < 20000 && !env.finished) begin
      env.wait_cycles(1);
      if (env.model.open_epoch >= 0 && env.model.stop_delivery.exists(
              env.model.open_epoch
          ) && env.model.stop_delivery[env.model.open_epoch][peer] > 0)
        epoch = env.model.open_epoch;
    end
    if (epoch < 0) begin
      env.error($sformatf("%s: no StopReq reached socket %0d", what, peer));
      env.homes[cfg.master][2].refuse_stop = 1'b0;
      return;
    end
    stopped_at  = env.model.stop_delivery[epoch][peer];
    local_limit = env.model.local_limit_sent[epoch];
    if (env.model.timer[peer]["TIMER_LOCAL"] > local_limit)
      local_limit = env.model.timer[peer]["TIMER_LOCAL"];

    // Master reset with the peer still stopped
    while (env.cycle < stopped_at + ResetDelay && !env.finished) env.wait_cycles(1);
    if (env.vif[peer].hs_stop == '0 || env.model.aborted.num() != 0) begin
      env.error($sformatf("%s: the stop of epoch %0d ended before the master's reset", what, epoch
                ));
      env.homes[cfg.master][2].refuse_stop = 1'b0;
      return;
    end
    recovery.apb_access(peer, 1'b1, RegErrStatus, 32'h1, rdata, error);
    cfg.message_cut[peer][cfg.master] = 1'b1;
    env.homes[cfg.master][2].refuse_stop = 1'b0;
    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master];
    init_limit = env.model.init_limit_of_master();
    flush_limit = env.model.timer[cfg.master]["TIMER_FLUSH"];

    // The peer's error log is read and cleared while it is stopped, because
    // the log keeps only its first entry and the cut link is logged too.
    watchdog_logged = 1'b0;
    log_entries = 0;
    next_poll = env.cycle;
    released_at = -1;
    while (env.cycle < reset_at + 2 * (init_limit + flush_limit) && !env.finished) begin
      env.wait_cycles(1);
      if (released_at < 0 && env.vif[peer].hs_stop == '0) released_at = env.cycle;
      if (env.cycle >= reset_at + init_limit + InitSlack) cfg.message_cut[peer][cfg.master] = 1'b0;
      if (released_at < 0 && env.cycle < next_poll) continue;
      next_poll = env.cycle + LogPoll;
      recovery.apb_access(peer, 1'b0, RegErrStatus, '0, status, error);
      if (!error && status[0]) begin
        recovery.apb_access(peer, 1'b0, RegErrInfo, '0, info, error);
        recovery.apb_access(peer, 1'b1, RegErrStatus, 32'h1, rdata, error);
        log_entries++;
        if (info[2:0] == CauseLocalWatchdog) watchdog_logged = 1'b1;
      end
      if (released_at >= 0) break;
    end
    resume_at = env.model.init_resume[peer];
    cfg.message_cut[peer][cfg.master] = 1'b0;
    $display(
        "%s: StopReq at %0d, local limit %0d, master out of reset at %0d, InitAck at %0d, Resume sent at %0d, socket %0d released at %0d",
        what, stopped_at, local_limit, reset_at, env.model.init_ack_cycle[peer], resume_at, peer,
        released_at);
    $display("%s: init timeout in use %0d, flush limit %0d, %0d error log entries read", what,
             init_limit, flush_limit, log_entries);

    // Released by the init phase's Resume only
    if (released_at < 0) begin
      env.error($sformatf("%s: socket %0d was never released", what, peer));
      return;
    end
    if (resume_at < 0 || released_at <= resume_at)
      env.error($sformatf(
                "%s: socket %0d was released %0d cycles after the master's reset, before the init phase's Resume",
                what,
                peer,
                released_at - reset_at
                ));
    if (watchdog_logged)
      env.error($sformatf("%s: the local watchdog of socket %0d released its agents", what, peer));
    if (env.model.init_ack_cycle[peer] >= 0 &&
        env.model.init_ack_cycle[peer] < reset_at + init_limit)
      env.error($sformatf("%s: InitAck of socket %0d reached the master through the cut", what, peer
                ));
    if (released_at <= stopped_at + local_limit)
      env.error($sformatf(
                "%s: the init phase ended %0d cycles after the StopReq, within the local limit %0d",
                what,
                released_at - stopped_at,
                local_limit
                ));

    // Both sockets lock again
    env.wait_cycles(3000);
    recovery.expect_lock_ok(env.clusters[peer][4], tb_mem_addr(RegionUncached, peer, 23, 0), what);
    recovery.expect_lock_ok(env.clusters[cfg.master][5], tb_mem_addr(
                            RegionUncached, cfg.master, 24, 0), what);
  endtask

  // CONFIGURATION
  function void configure();
    case (cfg.test_name)
      "init_debt_flush": cfg.max_cycles = 80000;
      "init_third_restart", "unreachable_holder": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 200;
        cfg.max_cycles = 120000;
      end
      "link_limit_stopreq": cfg.max_cycles = 80000;
      "init_local_restart": cfg.max_cycles = 100000;
      default: ;
    endcase
  endfunction
endclass

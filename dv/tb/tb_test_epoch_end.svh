class tb_test_epoch_end;
  localparam int unsigned LinkLatency = 6;
  localparam int unsigned PhaseLimit = 4000;  // wait for one phase of the lock protocol
  localparam int unsigned ReadWait = 400;  // device time of the locked MMIO read
  localparam int unsigned ResetDelay = 50;  // master reset after the lock's read or grant
  localparam int unsigned DmaWrites = 4;

  tb_env env;
  tb_cfg cfg;
  tb_test base;
  tb_test_recovery recovery;

  // InitAck messages at a peer's link port, with the model's expectations
  bit watching = 1'b0;
  lock_msg_t answers[$];
  longint answered_at[$];
  int unsigned committed_expected[$];
  int unsigned debt_expected[$];

  function new(tb_test base);
    this.base = base;
    this.env = base.env;
    this.cfg = base.cfg;
    this.recovery = base.recovery;
  endfunction

  static task run(tb_test base);
    tb_test_epoch_end test;
    test = new(base);
    case (base.cfg.test_name)
      "replay_flush_ack": test.replay_last_answer(MsgFlushAck);
      "replay_stop_ack": test.replay_last_answer(MsgStopAck);
      "init_idle_executor": test.init_idle_executor();
      default: base.env.error($sformatf("unknown epoch test %s", base.cfg.test_name));
    endcase
  endtask

  // LINK PORTS
  // First message of a type and epoch from one socket at the link input of
  // another, from a cycle on, and its cycle, or -1
  function longint arrival(int unsigned to, int unsigned from, msg_type_e mtype, int epoch,
                           longint since, output link_flit_t found, input bit replayed = 1'b0);
    foreach (env.rx_log[to][i]) begin
      link_flit_t flit;
      flit = env.rx_log[to][i];
      if (env.rx_log_cycle[to][i] < since || int'(flit.msg.src) != from) continue;
      if (flit.msg.mtype != mtype || int'(flit.msg.epoch) != epoch) continue;
      if (replayed && !flit.replayed) continue;
      found = flit;
      return env.rx_log_cycle[to][i];
    end
    found = '0;
    return -1;
  endfunction

  function longint arrived(int unsigned to, int unsigned from, msg_type_e mtype, int epoch,
                           longint since);
    link_flit_t unused;
    return arrival(to, from, mtype, epoch, since, unused);
  endfunction

  task watch_init_acks(int unsigned peer);
    int unsigned port;
    port = cfg.port_of(peer, cfg.master);
    watching = 1'b1;
    fork
      while (watching && !env.finished) begin
        link_flit_t flit;
        env.wait_cycles(1);
        flit = env.vif[peer].link_tx_flit_q[port];
        if (!env.vif[peer].link_tx_valid_q[port] || !flit.msg_valid || flit.replayed ||
            flit.msg.mtype != MsgInitAck)
          continue;
        answers.push_back(flit.msg);
        answered_at.push_back(env.cycle);
        committed_expected.push_back(env.model.commit_expected(peer, -1));
        debt_expected.push_back(env.model.init_debt_expected(peer));
      end
    join_none
  endtask

  // ERROR LOG AND ABORT COUNT
  task expect_link_loss_logged(int epoch, int unsigned far_ends[$], string what);
    logic [31:0] status;
    logic [31:0] info;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      base.regs.read_reg(s, "ERR_STATUS", status);
      base.regs.read_reg(s, "ERR_INFO", info);
      if (!status[0]) begin
        env.error($sformatf("%s: the error log of socket %0d is empty", what, s));
        continue;
      end
      if (info[2:0] != CauseLinkLoss || info[23:16] != epoch_t'(epoch))
        env.error($sformatf(
                  "%s: socket %0d logged cause %0d in epoch %0d, expected CauseLinkLoss in %0d",
                  what,
                  s,
                  info[2:0],
                  info[23:16],
                  epoch
                  ));
      if (s == cfg.master && !(int'(info[5:4]) inside {far_ends}))
        env.error($sformatf(
                  "%s: the master logged socket %0d, expected %p at the far end of the replay",
                  what,
                  info[5:4],
                  far_ends
                  ));
    end
  endtask

  // REPLAYED LAST ANSWER
  // A stalled DMA write keeps the device's flush the last one. The StopAck of
  // two idle sockets leaves in the same cycle, so both replays reach the
  // master together and one report waits behind the other.
  task replay_last_answer(msg_type_e lost_type);
    string what;
    bit flush;
    int unsigned senders[$];
    int unsigned holder;
    int unsigned done;
    int epoch;
    tb_device device;
    tb_cluster requester;
    tb_lock lock;
    line_addr_t stalled;
    longint replayed_at[$];
    longint report_at;
    longint granted_at;
    longint last_abort_ack;
    longint last_answer;
    longint lost_at;
    logic [31:0] aborts_before;
    logic [31:0] aborts_after;
    link_flit_t flit;
    bit ok;

    flush = lost_type == MsgFlushAck;
    holder = base.non_master(2);
    device = env.devices[base.non_master(1)][0];
    requester = env.clusters[holder][9];
    if (flush) begin
      what = "last FlushAck of a flush lost and replayed";
      senders = {device.socket};
    end else begin
      what = "last StopAck lost and replayed beside another link's replay";
      senders = {base.non_master(0), base.non_master(1)};
    end
    if (cfg.num_sockets < 4) begin
      env.error($sformatf("%s: needs four sockets", what));
      return;
    end

    // Setup
    foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = LinkLatency;
    cfg.scrub_permille = 0;
    cfg.stop_ack_delay_max = 0;
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    foreach (env.keep_rx[s]) env.keep_rx[s] = 1'b1;
    recovery.prepare();
    base.regs.read_reg(cfg.master, "ABORT_LINK_LOSS", aborts_before);

    // The first answer of the type on each sender's link is held and never
    // released, so it is lost.
    foreach (senders[i]) env.links[senders[i]][cfg.master].hold_next(lost_type);

    // Lock
    done = requester.locks_done;
    if (flush)
      requester.push_locked(
          base.locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h77, '0));
    else
      requester.push_locked(
          base.locked(
          tb_mem_addr(RegionUncached, holder, 11, 0), AttrUncached, AmoAdd, Size8, 128'h77, '0));
    lock = null;
    for (int waited = 0; lock == null && waited < PhaseLimit && !env.finished; waited++) begin
      env.wait_cycles(1);
      lock = recovery.lock_of(requester);
      if (lock != null && !lock.granted) lock = null;
    end
    if (lock == null) begin
      env.error($sformatf("%s: the lock was never granted", what));
      return;
    end
    epoch = lock.epoch;

    // Held DMA writes, one of them stalled
    if (flush) begin
      for (int waited = 0; !lock.mmio_read_issued && waited < PhaseLimit && !env.finished; waited++)
      env.wait_cycles(1);
      stalled = tb_line_of(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + 1, 0));
      env.line_stalled[stalled] = 1'b1;
      for (int i = 0; i < DmaWrites; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
      ok = 1'b0;
      for (int waited = 0; !ok && waited < PhaseLimit && !env.finished; waited++) begin
        env.wait_cycles(1);
        ok = 1'b1;
        for (int s = 0; s < cfg.num_sockets; s++)
        if (s != cfg.master && s != device.socket && arrived(
                cfg.master, s, MsgFlushAck, epoch, 0
            ) < 0)
          ok = 1'b0;
      end
      env.wait_cycles(20);
      env.line_stalled.delete(stalled);
      if (!ok) begin
        env.error($sformatf("%s: the other sockets never answered Flush %0d", what, epoch));
        return;
      end
    end

    // Loss and replay
    ok = 1'b0;
    for (int waited = 0; !ok && waited < PhaseLimit && !env.finished; waited++) begin
      env.wait_cycles(1);
      ok = 1'b1;
      foreach (senders[i])
      if (arrival(cfg.master, senders[i], lost_type, epoch, 0, flit, 1'b1) < 0) ok = 1'b0;
    end
    foreach (senders[i]) begin
      tb_link link;
      link = env.links[senders[i]][cfg.master];
      if (!link.holding || int'(link.held.msg.epoch) != epoch) begin
        env.error($sformatf(
                  "%s: no %s %0d of socket %0d was lost", what, lost_type.name(), epoch, senders[i]
                  ));
        return;
      end
      replayed_at.push_back(arrival(cfg.master, senders[i], lost_type, epoch, 0, flit, 1'b1));
      if (replayed_at[i] < 0) begin
        env.error(
            $sformatf(
            "%s: socket %0d never replayed its %s %0d", what, senders[i], lost_type.name(), epoch));
        return;
      end
      $display("%s: %s %0d of socket %0d lost in cycle %0d, replay at the master in cycle %0d",
               what, lost_type.name(), epoch, senders[i], link.held_at, replayed_at[i]);
    end
    lost_at = env.links[senders[0]][cfg.master].held_at;

    // Lost answer was the last
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint answered;
      if (s == cfg.master || s inside {senders}) continue;
      answered = arrived(cfg.master, s, lost_type, epoch, 0);
      if (answered < 0 || answered > lost_at + LinkLatency)
        env.error($sformatf(
                  "%s: %s %0d of socket %0d came in cycle %0d, not before the lost one of cycle %0d",
                  what,
                  lost_type.name(),
                  epoch,
                  s,
                  answered,
                  lost_at
                  ));
    end
    if (replayed_at.size() == 2 && replayed_at[0] != replayed_at[1])
      env.error($sformatf(
                "%s: the two replays reached the master in cycles %0d and %0d, not in one round",
                what,
                replayed_at[0],
                replayed_at[1]
                ));
    report_at = replayed_at[0];
    foreach (replayed_at[i]) if (replayed_at[i] < report_at) report_at = replayed_at[i];

    // Answer and end of the epoch
    base.wait_locks(requester, done + 1, 2 * PhaseLimit);
    recovery.wait_resume(epoch);
    env.wait_cycles(200);

    // Abort in place of Grant or Resume
    granted_at = flush ? -1 : arrived(holder, cfg.master, MsgGrant, epoch, 0);
    if (granted_at >= 0)
      env.error($sformatf(
                "%s: Grant %0d reached socket %0d in cycle %0d, after the replayed StopAck of cycle %0d",
                what,
                epoch,
                holder,
                granted_at,
                report_at
                ));
    ok = 1'b1;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint aborted_at;
      longint resumed_at;
      if (s == cfg.master) continue;
      aborted_at = arrival(s, cfg.master, MsgAbort, epoch, report_at, flit);
      resumed_at = arrived(s, cfg.master, MsgResume, epoch, 0);
      if (aborted_at < 0) begin
        env.error($sformatf(
                  "%s: no Abort %0d reached socket %0d after the replay of cycle %0d (Resume %0d in cycle %0d)",
                  what,
                  epoch,
                  s,
                  report_at,
                  epoch,
                  resumed_at
                  ));
        ok = 1'b0;
      end else if (flit.msg.cause != CauseLinkLoss) begin
        env.error($sformatf(
                  "%s: Abort %0d to socket %0d carries %s, expected CauseLinkLoss",
                  what,
                  epoch,
                  s,
                  flit.msg.cause.name()
                  ));
        ok = 1'b0;
      end else if (resumed_at >= 0 && resumed_at < aborted_at) begin
        env.error($sformatf(
                  "%s: Resume %0d reached socket %0d in cycle %0d, before its Abort",
                  what,
                  epoch,
                  s,
                  resumed_at
                  ));
        ok = 1'b0;
      end
    end
    if (!ok) return;

    // Every AbortAck
    last_abort_ack = -1;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint acked;
      if (s == cfg.master) continue;
      acked = arrived(cfg.master, s, MsgAbortAck, epoch, report_at);
      if (acked < 0) begin
        env.error($sformatf("%s: socket %0d sent no AbortAck %0d", what, s, epoch));
        return;
      end
      if (acked > last_abort_ack) last_abort_ack = acked;
    end

    // Flush again after the last AbortAck
    last_answer = last_abort_ack;
    if (flush)
      for (int s = 0; s < cfg.num_sockets; s++) begin
        longint flushed;
        longint answered;
        if (s == cfg.master) continue;
        flushed  = arrived(s, cfg.master, MsgFlush, epoch, last_abort_ack);
        answered = flushed < 0 ? -1 : arrived(cfg.master, s, MsgFlushAck, epoch, flushed);
        if (flushed < 0) begin
          env.error($sformatf(
                    "%s: no Flush %0d reached socket %0d after the last AbortAck of cycle %0d",
                    what,
                    epoch,
                    s,
                    last_abort_ack
                    ));
          ok = 1'b0;
        end else if (answered < 0) begin
          env.error($sformatf("%s: socket %0d never answered the second Flush %0d", what, s, epoch
                    ));
          ok = 1'b0;
        end else if (answered > last_answer) begin
          last_answer = answered;
        end
      end
    if (!ok) return;

    // Resume after every answer
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint resumed_at;
      if (s == cfg.master) continue;
      resumed_at = arrived(s, cfg.master, MsgResume, epoch, 0);
      if (resumed_at < 0)
        env.error($sformatf("%s: no Resume %0d reached socket %0d", what, epoch, s));
      else if (resumed_at <= last_answer)
        env.error($sformatf(
                  "%s: Resume %0d reached socket %0d in cycle %0d, before the last %s of cycle %0d",
                  what,
                  epoch,
                  s,
                  resumed_at,
                  flush ? "FlushAck" : "AbortAck",
                  last_answer
                  ));
    end

    // Core, abort count and log
    recovery.expect_lock_answer(requester, done, flush ? RspOk : RspFaultAbort, what);
    base.regs.read_reg(cfg.master, "ABORT_LINK_LOSS", aborts_after);
    if (aborts_after != aborts_before + 1)
      env.error($sformatf(
                "%s: ABORT_LINK_LOSS of the master went from %0d to %0d, expected one more",
                what,
                aborts_before,
                aborts_after
                ));
    expect_link_loss_logged(epoch, senders, what);
    $display("%s: epoch %0d, replay at %0d, last AbortAck at %0d, last answer at %0d", what, epoch,
             report_at, last_abort_ack, last_answer);
    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, holder, 12, 0), what);
  endtask

  // SECOND MASTER INIT WITH THE EXECUTOR IDLE
  task init_idle_executor();
    string what;
    int unsigned peer;
    int unsigned done;
    tb_device device;
    tb_cluster requester;
    tb_cluster local_requester;
    tb_lock lock;
    tb_lock local_lock;
    longint reset_at[2];
    bit ok;
    what = "second master Init with the peer's executor idle";
    peer = base.non_master(2);
    device = env.devices[peer][0];
    requester = env.clusters[peer][1];
    local_requester = env.clusters[cfg.master][2];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    recovery.prepare();

    watch_init_acks(peer);

    // Committed lock with debt, reset after its read
    done = requester.locks_done;
    cfg.rmw_mmio_latency = ReadWait;
    requester.push_locked(base.locked(
                          tb_mmio_addr(peer, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h91, '0));
    recovery.wait_mmio_read(requester, lock);
    if (lock == null || !lock.mmio_read_issued) begin
      env.error($sformatf("%s: the lock issued no MMIO read within 4000 cycles", what));
      watching = 1'b0;
      return;
    end
    for (int i = 0; i < DmaWrites; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, peer, DmaLineBase + i, 0), '1,
                           device.random_line());
    env.wait_cycles(ResetDelay);
    env.reset_socket(cfg.master, 8);
    reset_at[0] = env.reset_release[cfg.master];
    base.wait_locks(requester, done + 1, 3 * PhaseLimit);
    cfg.rmw_mmio_latency = 0;
    recovery.expect_lock_answer(requester, done, RspOk, what);
    if (!lock.debt_taken)
      env.error($sformatf("%s: the locked read took no completion with debt", what));

    // Master's own lock, reset after its grant
    local_requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 13, 0), AttrUncached, AmoAdd, Size8, 128'h92, '0));
    local_lock = null;
    for (int waited = 0; local_lock == null && waited < PhaseLimit && !env.finished; waited++) begin
      env.wait_cycles(1);
      local_lock = recovery.lock_of(local_requester);
      if (local_lock != null && !local_lock.granted) local_lock = null;
    end
    if (local_lock == null) begin
      env.error($sformatf("%s: the master's own lock was never granted", what));
      watching = 1'b0;
      return;
    end
    env.wait_cycles(ResetDelay);
    if (env.model.rmw_open[peer] != 0)
      env.error($sformatf("%s: the executor of socket %0d was busy at the second reset", what, peer
                ));
    env.reset_socket(cfg.master, 8);
    reset_at[1] = env.reset_release[cfg.master];
    ok = 1'b0;
    for (int waited = 0; !ok && waited < PhaseLimit && !env.finished; waited++) begin
      env.wait_cycles(1);
      ok = env.model.init_resume[peer] >= 0;
    end
    env.wait_cycles(20);
    watching = 1'b0;

    // One answer to each Init
    foreach (reset_at[r]) begin
      int index;
      bit expected;
      index = -1;
      foreach (answers[i])
      if (index < 0 && answered_at[i] > reset_at[r] && (r == 1 || answered_at[i] < reset_at[1]))
        index = i;
      if (index < 0) begin
        env.error($sformatf(
                  "%s: socket %0d never answered the master's Init after reset %0d", what, peer, r
                  ));
        continue;
      end
      expected = r == 0;
      $display(
          "%s: InitAck %0d of socket %0d in cycle %0d carries committed %0b and debt %0b, the model expects %0d and %0d",
          what, r, peer, answered_at[index], answers[index].committed, answers[index].debt,
          committed_expected[index], debt_expected[index]);
      if (answers[index].committed != expected || answers[index].debt != expected)
        env.error($sformatf(
                  "%s: InitAck %0d of socket %0d carries committed %0b and debt %0b, expected %0b and %0b",
                  what,
                  r,
                  peer,
                  answers[index].committed,
                  answers[index].debt,
                  expected,
                  expected
                  ));
      if (committed_expected[index] != 2 && answers[index].committed != committed_expected[index][0])
        env.error($sformatf(
                  "%s: InitAck %0d of socket %0d says committed %0b against the model's %0d",
                  what,
                  r,
                  peer,
                  answers[index].committed,
                  committed_expected[index]
                  ));
      if (debt_expected[index] != 2 && answers[index].debt != debt_expected[index][0])
        env.error($sformatf(
                  "%s: InitAck %0d of socket %0d says debt %0b against the model's %0d",
                  what,
                  r,
                  peer,
                  answers[index].debt,
                  debt_expected[index]
                  ));
    end
    if (!ok)
      env.error($sformatf("%s: the second init phase sent socket %0d no Resume", what, peer));
    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, peer, 14, 0), what);
  endtask
endclass

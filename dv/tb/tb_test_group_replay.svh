// A relayed member's last answer to the relay lost on its link and replayed
class tb_test_group_replay;
  localparam int unsigned LinkLatency = 6;
  localparam int unsigned HomeLatency = 150;
  localparam int unsigned PhaseTimer = 1500;  // stop, hold and flush watchdogs of the system master
  localparam int unsigned PhaseLimit = 6000;  // wait for one phase of the lock protocol
  localparam int unsigned DmaWrites = 4;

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

  static task run(tb_test base);
    tb_test_group_replay test;
    int unsigned type_code;
    test = new(base);
    if (!base.cfg.grouped) begin
      base.env.error($sformatf("%s needs a grouped build", base.cfg.test_name));
      return;
    end
    if (!$value$plusargs("lost_type=%d", type_code)) type_code = MsgFlushAck;
    case (base.cfg.test_name)
      "group_replay_answer": test.replay_answer(msg_type_e'(type_code));
      default: base.env.error($sformatf("unknown test %s", base.cfg.test_name));
    endcase
  endtask

  static function void configure(tb_test base);
    tb_cfg cfg;
    cfg = base.cfg;
    if (cfg.test_name != "group_replay_answer") return;
    foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = LinkLatency;
    cfg.home_latency_min = HomeLatency;
    cfg.home_latency_max = HomeLatency;
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    cfg.scrub_permille = 0;
    cfg.stop_ack_delay_max = 0;
    cfg.max_cycles = 60000;
  endfunction

  // LINK PORTS
  // First message of a type and epoch from one socket at the link input of
  // another, from a cycle on, and its cycle, or -1. A forwarded message keeps
  // the system master as its source.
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

  // Socket whose answers a socket's messages from the system master reach
  function int unsigned collector_of(int unsigned socket);
    return cfg.relayed_member(socket) ? cfg.relay : cfg.master;
  endfunction

  function bit answers_master(int unsigned socket);
    return cfg.is_child(socket) || cfg.relayed_member(socket);
  endfunction

  // REPLAYED LAST ANSWER
  // The holder is a cluster of the system master's group. With +lost_type=3
  // its lock is uncacheable and the member's StopAck is lost. With 7 its lock
  // is an MMIO add to a root port of the member that holds posted writes taken
  // after the stop, so Unlock carries debt, and the member's FlushAck is lost.
  // With 9 the same lock is aborted by the loss of the relay's Flush to the
  // member, and the member's AbortAck is lost.
  task replay_answer(msg_type_e lost_type);
    string what;
    bit debt;
    int unsigned member;
    int unsigned holder;
    int unsigned done;
    int unsigned last_seq;
    int unsigned older_open;
    int unsigned errors_before;
    int epoch;
    tb_device device;
    tb_cluster requester;
    tb_lock lock;
    tb_link lost_link;
    tb_link trigger_link;
    link_flit_t flit;
    longint lost_at;
    longint report_at;
    longint answer_at;
    longint aborted_since;
    longint last_abort_ack;
    longint last_answer;
    logic [31:0] aborts_before;
    logic [31:0] aborts_after;
    logic [31:0] info;
    string expected;
    bit ok;

    member = base.group.relayed_member();
    holder = base.group.master_member();
    device = env.devices[member][0];
    requester = env.clusters[holder][12];
    lost_link = env.links[member][cfg.relay];
    trigger_link = env.links[cfg.relay][member];
    debt = lost_type != MsgStopAck;
    errors_before = env.errors;
    case (lost_type)
      MsgStopAck: what = "member's last StopAck lost and replayed to the relay";
      MsgFlushAck:
      what = "member's last FlushAck of a flush with debt lost and replayed to the relay";
      MsgAbortAck: what = "member's last AbortAck lost and replayed to the relay";
      default: begin
        env.error($sformatf("lost_type %0d names no answer of a member", lost_type));
        return;
      end
    endcase

    // SETUP
    foreach (env.keep_rx[s]) env.keep_rx[s] = 1'b1;
    recovery.prepare();
    base.regs.write_reg(cfg.master, "TIMER_STOP", PhaseTimer);
    base.regs.write_reg(cfg.master, "TIMER_HOLD", PhaseTimer);
    base.regs.write_reg(cfg.master, "TIMER_FLUSH", PhaseTimer);
    base.group.set_local_timeouts();
    cfg.stop_timeout  = PhaseTimer;
    cfg.flush_timeout = PhaseTimer;
    base.regs.read_reg(cfg.master, "ABORT_LINK_LOSS", aborts_before);

    // The first copy of each chosen message is held and never released, so
    // it is lost and its sender replays it after the link timeout.
    lost_link.hold_next(lost_type);
    if (lost_type == MsgAbortAck) trigger_link.hold_next(MsgFlush);

    // LOCK
    done = requester.locks_done;
    if (debt)
      requester.push_locked(base.locked(
                            tb_mmio_addr(member, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h77, '0));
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

    // Posted writes taken by the stopped root port, which the lock's MMIO
    // completion passes
    last_seq = device.next_seq;
    if (debt) begin
      for (int waited = 0; !lock.mmio_read_issued && waited < PhaseLimit && !env.finished; waited++)
      env.wait_cycles(1);
      if (!lock.mmio_read_issued) begin
        env.error($sformatf("%s: the lock's MMIO read was never issued", what));
        return;
      end
      for (int i = 0; i < DmaWrites; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, member, DmaLineBase + i, 0), '1,
                           device.random_line());
      last_seq = device.next_seq;
    end

    // LOSS AND REPLAY
    report_at = -1;
    for (int waited = 0; report_at < 0 && waited < PhaseLimit && !env.finished; waited++) begin
      env.wait_cycles(1);
      report_at = arrival(cfg.relay, member, lost_type, epoch, 0, flit, 1'b1);
    end
    if (!lost_link.holding || int'(lost_link.held.msg.epoch) != epoch) begin
      env.error($sformatf(
                "%s: no %s %0d of socket %0d was lost", what, lost_type.name(), epoch, member));
      return;
    end
    if (lost_type == MsgAbortAck &&
        (!trigger_link.holding || int'(trigger_link.held.msg.epoch) != epoch)) begin
      env.error($sformatf("%s: no Flush %0d to socket %0d was lost", what, epoch, member));
      return;
    end
    if (report_at < 0) begin
      env.error($sformatf(
                "%s: socket %0d never replayed its %s %0d", what, member, lost_type.name(), epoch));
      return;
    end
    lost_at = lost_link.held_at;
    $display("%s: %s %0d of socket %0d lost in cycle %0d, replay at the relay in cycle %0d", what,
             lost_type.name(), epoch, member, lost_at, report_at);

    // The replay completes the relay's collection.
    answer_at = -1;
    for (int waited = 0; answer_at < 0 && waited < PhaseLimit && !env.finished; waited++) begin
      answer_at = arrived(cfg.master, cfg.relay, lost_type, epoch, 0);
      if (answer_at < 0) env.wait_cycles(1);
    end
    if (answer_at < 0) begin
      env.error($sformatf("%s: the relay never sent its %s %0d", what, lost_type.name(), epoch));
      return;
    end
    if (answer_at <= report_at)
      env.error($sformatf(
                "%s: the relay's %s %0d reached the system master in cycle %0d, before the member's replay reached the relay in cycle %0d",
                what,
                lost_type.name(),
                epoch,
                answer_at,
                report_at
                ));

    if (debt && !env.model.debt_owed.exists(epoch))
      env.error($sformatf("%s: Unlock %0d carried no debt", what, epoch));

    // ANSWER AND END OF THE EPOCH
    while (requester.locks_done == done && env.cycle < answer_at + 4 * PhaseLimit && !env.finished)
      env.wait_cycles(1);
    older_open = recovery.posted_open_below(device, last_seq);
    recovery.wait_resume(epoch);
    env.wait_cycles(200);

    // Abort with CauseLinkLoss at every socket before its Resume. The abort of
    // a lost answer follows that answer's replay, and the abort of +lost_type=9
    // follows the replayed Flush.
    aborted_since = report_at;
    if (lost_type == MsgAbortAck) aborted_since = trigger_link.held_at;
    ok = 1'b1;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      longint aborted_at;
      longint resumed_at;
      if (!answers_master(s)) continue;
      aborted_at = arrival(s, cfg.master, MsgAbort, epoch, aborted_since, flit);
      resumed_at = arrived(s, cfg.master, MsgResume, epoch, 0);
      if (aborted_at < 0) begin
        env.error($sformatf(
                  "%s: no Abort %0d reached socket %0d after cycle %0d (Resume %0d in cycle %0d)",
                  what,
                  epoch,
                  s,
                  aborted_since,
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

    // Every AbortAck, the group's own after the member's replay
    last_abort_ack = -1;
    for (int s = 0; s < cfg.num_sockets && ok; s++) begin
      longint acked;
      if (!answers_master(s)) continue;
      acked = arrived(collector_of(s), s, MsgAbortAck, epoch, aborted_since);
      if (acked < 0) begin
        env.error($sformatf("%s: socket %0d sent no AbortAck %0d", what, s, epoch));
        ok = 1'b0;
      end else if (cfg.is_child(s) && acked > last_abort_ack) begin
        last_abort_ack = acked;
      end
    end
    if (ok && lost_type == MsgAbortAck && last_abort_ack <= report_at)
      env.error($sformatf(
                "%s: the last AbortAck %0d reached the system master in cycle %0d, not after the member's replay in cycle %0d",
                what,
                epoch,
                last_abort_ack,
                report_at
                ));

    // The flush of an epoch with debt runs again in full after the last
    // AbortAck, and an epoch without debt has none.
    last_answer = last_abort_ack;
    for (int s = 0; s < cfg.num_sockets && ok; s++) begin
      longint flushed;
      longint answered;
      if (!answers_master(s)) continue;
      flushed  = arrived(s, cfg.master, MsgFlush, epoch, debt ? last_abort_ack : 0);
      answered = flushed < 0 ? -1 : arrived(collector_of(s), s, MsgFlushAck, epoch, flushed);
      if (!debt) begin
        if (flushed >= 0)
          env.error($sformatf(
                    "%s: Flush %0d reached socket %0d in cycle %0d, and the epoch has no debt",
                    what,
                    epoch,
                    s,
                    flushed
                    ));
      end else if (flushed < 0) begin
        env.error($sformatf(
                  "%s: no Flush %0d reached socket %0d after the last AbortAck of cycle %0d",
                  what,
                  epoch,
                  s,
                  last_abort_ack
                  ));
        ok = 1'b0;
      end else if (answered < 0) begin
        env.error($sformatf("%s: socket %0d never answered the second Flush %0d", what, s, epoch));
        ok = 1'b0;
      end else if (cfg.is_child(s) && answered > last_answer) begin
        last_answer = answered;
      end
    end

    // Resume after every answer
    for (int s = 0; s < cfg.num_sockets && ok; s++) begin
      longint resumed_at;
      if (!answers_master(s)) continue;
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
                  debt ? "FlushAck" : "AbortAck",
                  last_answer
                  ));
    end
    recovery.expect_resumed(epoch, what);

    // CORE, ABORT COUNT AND LOG
    // The uncacheable lock commits only if Grant beat the Abort to its
    // executor. The MMIO lock committed before the loss and keeps its result
    // until the posted writes ahead of it are visible.
    if (debt || env.model.committed(lock))
      recovery.expect_lock_answer(requester, done, RspOk, what);
    else recovery.expect_lock_answer(requester, done, RspFaultAbort, what);
    if (debt && requester.locks_done != done && older_open != 0)
      env.error($sformatf(
                "%s: the core got its result with %0d older posted writes not yet visible",
                what,
                older_open
                ));
    base.regs.read_reg(cfg.master, "ABORT_LINK_LOSS", aborts_after);
    if (aborts_after != aborts_before + 1)
      env.error($sformatf(
                "%s: ABORT_LINK_LOSS of the system master went from %0d to %0d, expected one more",
                what,
                aborts_before,
                aborts_after
                ));
    base.group.expect_relay_faults(1, what);
    recovery.expect_logged(cfg.master, CauseLinkLoss, epoch, -1, what);
    base.regs.read_reg(cfg.master, "ERR_INFO", info);
    if (int'(info[6:4]) != member)
      env.error($sformatf(
                "%s: the system master logged socket %0d, expected %0d", what, info[6:4], member));
    expected = "CauseLinkLoss, one more abort, then Resume";
    if (debt) expected = "CauseLinkLoss, one more abort, the flush run again, then Resume";
    $display(
        "FIGURE %s at %0d sockets: epoch %0d %s, ABORT_LINK_LOSS %0d to %0d, last AbortAck at %0d, last answer at %0d (expected %s): %s",
        what, cfg.num_sockets, epoch, base.group.cause_of(epoch), aborts_before, aborts_after,
        last_abort_ack, last_answer, expected, base.group.verdict(env.errors == errors_before));

    recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, holder, 12, 0), what);
    recovery.expect_lock_ok(env.clusters[member][12], tb_mem_addr(RegionUncached, member, 12, 0),
                            what);
  endtask
endclass

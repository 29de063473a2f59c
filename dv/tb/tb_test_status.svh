// Top-level tests that read the error log, the interrupt and the event counters over APB
class tb_test_status;
  tb_env env;
  tb_cfg cfg;
  tb_test base;
  tb_apb apb;

  // Counter values each copy must hold. A name that is absent reads zero.
  int unsigned expected[MaxSockets][string];
  bit ignored[MaxSockets][string];  // counts the stimulus does not fix
  bit from_model[MaxSockets][string];  // counts taken from the links at each check
  logic [1:0] irq_enable[MaxSockets];

  localparam int DontCare = -2;
  localparam int NoAgent = -1;

  function new(tb_test base);
    this.base = base;
    this.env = base.env;
    this.cfg = base.cfg;
    apb = new(env);
    foreach (irq_enable[s]) irq_enable[s] = 2'b00;
  endfunction

  static task run(tb_test base);
    tb_test_status test;
    test = new(base);
    case (base.cfg.test_name)
      "status_stop_timeout": test.stop_timeout();
      "status_flush_timeout": test.flush_timeout();
      "status_access_timeout": test.access_timeout();
      "status_link_loss": test.link_loss();
      "status_peer_restart": test.peer_restart();
      "status_link_down": test.link_down();
      "status_stale": test.stale();
      "status_stale_intake": test.stale_intake();
      "status_down_abort": test.down_abort();
      "status_running_abort": test.running_abort();
      "status_stale_resume": test.stale_resume();
      "status_stale_flush": test.stale_flush();
      "status_local_watchdog": test.local_watchdog(1'b0);
      "status_late_resume": test.local_watchdog(1'b1);
      "status_late_stop_ack": test.late_stop_ack();
      "status_stale_stop_ack": test.stale_stop_ack();
      "status_far": test.far_statuses();
      "status_replay_stuck": test.replay_stuck();
      "status_relay_replays": test.relay_replays();
      default: base.env.error($sformatf("unknown status test %s", base.cfg.test_name));
    endcase
  endtask

  // REGISTER ACCESS
  // Names are looked up in the register table through the register tests.
  function int unsigned reg_reset(string name);
    return int'(TbRegReset[base.regs.reg_index(name)]);
  endfunction

  task read_reg(int unsigned socket, string name, output logic [31:0] data);
    apb.read_ok(socket, base.regs.offset(name), data);
  endtask

  task write_reg(int unsigned socket, string name, logic [31:0] data);
    apb.write_ok(socket, base.regs.offset(name), data);
  endtask

  task enable_irq(int unsigned socket, logic [1:0] enable);
    write_reg(socket, "IRQ_ENABLE", 32'(enable));
    irq_enable[socket] = enable;
  endtask

  // Every copy with both interrupt sources enabled
  task prepare();
    env.wait_cycles(1200);
    for (int s = 0; s < cfg.num_sockets; s++) enable_irq(s, 2'b11);
  endtask

  // The recovery tests enable the error source only
  function void recovery_enables();
    for (int s = 0; s < cfg.num_sockets; s++) irq_enable[s] = 2'b01;
  endfunction

  // COUNTERS
  function void counter_names(ref string names[$]);
    names = {
      "ABORT_STOP_TIMEOUT",
      "ABORT_HOLD_TIMEOUT",
      "ABORT_FLUSH_TIMEOUT",
      "ABORT_LINK_LOSS",
      "ABORT_PEER_RESTART",
      "STALE_INTAKE",
      "STALE_SEQ",
      "STALE_LOCAL",
      "UNEXPECTED_SEQ",
      "UNEXPECTED_LOCAL",
      "STRAY_COMPLETIONS"
    };
    for (int n = 0; n < MaxSockets; n++) names.push_back($sformatf("REPLAY_COUNT[%0d]", n));
    for (int n = 0; n < MaxSockets; n++) names.push_back($sformatf("LINK_DOWN_COUNT[%0d]", n));
    for (int n = 0; n < NumHomeSlices; n++) names.push_back($sformatf("FAR_SLICE_COUNT[%0d]", n));
    for (int n = 0; n <= int'(RspUnsupported); n++)
    names.push_back($sformatf("FAR_STATUS_COUNT[%0d]", n));
  endfunction

  function int unsigned expected_count(int unsigned socket, string name);
    return expected[socket].exists(name) ? expected[socket][name] : 0;
  endfunction

  // Replay reports and stale intake and sequencer messages as the model saw
  // them on the links, unless the test fixed them itself
  function void expect_link_counts();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int n = 0; n < cfg.num_sockets; n++)
      if (n != s)
        expect_from_model(s, $sformatf("REPLAY_COUNT[%0d]", n), env.model.replay_reports(s, n));
      expect_from_model(s, "STALE_INTAKE", env.model.stale_intake_count(s));
    end
    expect_from_model(cfg.master, "STALE_SEQ", env.model.seq_stale);
  endfunction

  function void expect_from_model(int unsigned socket, string name, int unsigned count);
    if (expected[socket].exists(name) && !from_model[socket].exists(name)) return;
    expected[socket][name]   = count;
    from_model[socket][name] = 1'b1;
  endfunction

  // Each counter is read twice, so a count that a read clears shows as well.
  task check_counters(string what);
    string names[$];
    logic [31:0] first;
    logic [31:0] second;
    counter_names(names);
    expect_link_counts();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      string moved;
      moved = "";
      foreach (names[i])
      if (expected_count(s, names[i]) != 0)
        moved = {moved, $sformatf(" %s=%0d", names[i], expected_count(s, names[i]))};
      $display("%s: socket %0d expects%s", what, s, moved == "" ? " every counter at zero" : moved);
    end
    for (int s = 0; s < cfg.num_sockets; s++)
      foreach (names[i]) begin
        int unsigned low;
        int unsigned high;
        expect_link_counts();
        low = expected_count(s, names[i]);
        read_reg(s, names[i], first);
        read_reg(s, names[i], second);

        // A replay between the reads moves a count taken from the links.
        expect_link_counts();
        high = expected_count(s, names[i]);
        if (from_model[s].exists(names[i]) && high != low) begin
          if (first < low || second < first || second > high)
            env.error($sformatf(
                      "%s: %s of socket %0d read %0d, then %0d, while the links moved it from %0d to %0d",
                      what,
                      names[i],
                      s,
                      first,
                      second,
                      low,
                      high
                      ));
          continue;
        end
        if (second !== first)
          env.error($sformatf(
                    "%s: %s of socket %0d read %0d, then %0d", what, names[i], s, first, second));
        if (ignored[s].exists(names[i])) begin
          $display("%s: %s of socket %0d reads %0d (not fixed by the stimulus)", what, names[i], s,
                   first);
          continue;
        end
        if (first !== 32'(expected_count(s, names[i])))
          env.error($sformatf(
                    "%s: %s of socket %0d read %0d, expected %0d",
                    what,
                    names[i],
                    s,
                    first,
                    expected_count(
                        s, names[i]
                    )
                    ));
      end
  endtask

  // ERROR LOG
  // A field given as DontCare is printed, not checked.
  task check_log(int unsigned socket, abort_cause_e cause, int epoch, int requester, int agent,
                 int agent_socket, longint addr, int count, string what);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    logic [31:0] later;
    paddr_t logged_addr;
    read_reg(socket, "ERR_STATUS", status);
    read_reg(socket, "ERR_INFO", info);
    read_reg(socket, "ERR_ADDR_LO", addr_lo);
    read_reg(socket, "ERR_ADDR_HI", addr_hi);
    read_reg(socket, "ERR_COUNT", later);
    logged_addr = paddr_t'({addr_hi[19:0], addr_lo});
    $display(
        "%s: socket %0d log valid %0b cause %0d socket %0d requester %0d epoch %0d agent %0d (valid %0b) address %h, %0d later",
        what, socket, status[0], info[2:0], info[5:4], info[13:8], info[23:16], info[28:24],
        info[31], logged_addr, later);
    if (status !== 32'h1) begin
      env.error(
          $sformatf(
          "%s: ERR_STATUS of socket %0d reads %h, expected a logged error", what, socket, status));
      return;
    end
    if (info[2:0] != cause)
      env.error(
          $sformatf(
          "%s: socket %0d logged cause %0d, expected %s", what, socket, info[2:0], cause.name()));
    if (epoch != DontCare && info[23:16] != epoch_t'(epoch))
      env.error($sformatf(
                "%s: socket %0d logged epoch %0d, expected %0d", what, socket, info[23:16], epoch));
    if (requester != DontCare && info[13:8] != requester_t'(requester))
      env.error(
          $sformatf(
          "%s: socket %0d logged requester %0d, expected %0d", what, socket, info[13:8], requester
          ));
    if (agent == NoAgent && info[31])
      env.error($sformatf(
                "%s: socket %0d logged agent %0d, expected none", what, socket, info[28:24]));
    if (agent >= 0 && (!info[31] || info[28:24] != agent_t'(agent)))
      env.error($sformatf(
                "%s: socket %0d logged agent %0d (valid %0b), expected %0d",
                what,
                socket,
                info[28:24],
                info[31],
                agent
                ));
    if (agent_socket != DontCare && info[5:4] != socket_t'(agent_socket))
      env.error(
          $sformatf(
          "%s: socket %0d logged socket %0d, expected %0d", what, socket, info[5:4], agent_socket));
    if (addr != DontCare && logged_addr != paddr_t'(addr))
      env.error(
          $sformatf(
          "%s: socket %0d logged address %h, expected %h", what, socket, logged_addr, paddr_t'(addr)
          ));
    if ({addr_hi[31:20], info[30:29], info[15:14], info[7:6], info[3]} != '0)
      env.error($sformatf("%s: socket %0d error log has bits set outside its fields", what, socket
                ));
    if (count != DontCare && later != 32'(count))
      env.error($sformatf(
                "%s: ERR_COUNT of socket %0d reads %0d, expected %0d", what, socket, later, count));
  endtask

  task check_log_empty(int unsigned socket, string what);
    logic [31:0] data;
    string names[4] = '{"ERR_STATUS", "ERR_INFO", "ERR_ADDR_LO", "ERR_COUNT"};
    foreach (names[i]) begin
      read_reg(socket, names[i], data);
      if (data !== '0)
        env.error(
            $sformatf(
            "%s: %s of socket %0d reads %h, expected an empty log", what, names[i], socket, data));
    end
  endtask

  // Status bits compared where mask is set
  task check_irq(int unsigned socket, logic [1:0] status, logic [1:0] mask, string what);
    logic [31:0] seen;
    logic [31:0] pending;
    read_reg(socket, "IRQ_STATUS", seen);
    read_reg(socket, "IRQ_PENDING", pending);
    if ((seen[1:0] & mask) != (status & mask) || seen[31:2] != '0)
      env.error($sformatf(
                "%s: IRQ_STATUS of socket %0d reads %h, expected %b", what, socket, seen, status));
    if (pending !== (seen & 32'(irq_enable[socket])))
      env.error($sformatf(
                "%s: IRQ_PENDING of socket %0d reads %h with status %h and enable %b",
                what,
                socket,
                pending,
                seen,
                irq_enable[socket]
                ));
    if (env.vif[socket].irq !== (pending != 0))
      env.error($sformatf(
                "%s: irq_o of socket %0d is %b with IRQ_PENDING %h",
                what,
                socket,
                env.vif[socket].irq,
                pending
                ));
  endtask

  // A zero write leaves both write-one-to-clear registers alone, a one clears them
  task clear_status(int unsigned socket, string what);
    logic [31:0] old_value;
    logic [31:0] new_value;
    read_reg(socket, "ERR_STATUS", old_value);
    write_reg(socket, "ERR_STATUS", 32'h0);
    read_reg(socket, "ERR_STATUS", new_value);
    if (new_value !== old_value)
      env.error($sformatf(
                "%s: writing zero to ERR_STATUS of socket %0d changed it from %h to %h",
                what,
                socket,
                old_value,
                new_value
                ));
    read_reg(socket, "IRQ_STATUS", old_value);
    write_reg(socket, "IRQ_STATUS", 32'h0);
    read_reg(socket, "IRQ_STATUS", new_value);
    if (new_value !== old_value)
      env.error($sformatf(
                "%s: writing zero to IRQ_STATUS of socket %0d changed it from %h to %h",
                what,
                socket,
                old_value,
                new_value
                ));

    write_reg(socket, "ERR_STATUS", 32'h1);
    check_log_empty(socket, {what, ", after the clear"});
    write_reg(socket, "IRQ_STATUS", 32'h3);
    env.wait_cycles(2);
    check_irq(socket, 2'b00, 2'b11, {what, ", after the clear"});
  endtask

  // The whole status of every copy, cleared, and the counters again
  task check_all(string what, logic [1:0] irq_status[MaxSockets], logic [1:0] irq_mask[MaxSockets]);
    for (int s = 0; s < cfg.num_sockets; s++) check_irq(s, irq_status[s], irq_mask[s], what);
    check_counters(what);
    for (int s = 0; s < cfg.num_sockets; s++) clear_status(s, what);
    check_counters({what, ", after the clear"});
  endtask

  // HELPERS
  function int only_abort(string what);
    int epochs[$];
    foreach (env.model.aborted[epoch]) epochs.push_back(epoch);
    if (epochs.size() != 1) begin
      env.error($sformatf("%s: %0d epochs aborted, expected one", what, epochs.size()));
      return epochs.size() == 0 ? -1 : epochs[0];
    end
    return epochs[0];
  endfunction

  function int holder_of(int epoch);
    if (epoch < 0 || !env.model.epoch_holder.exists(epoch)) return DontCare;
    return int'(env.model.epoch_holder[epoch]);
  endfunction

  function void expect_aborts();
    expected[cfg.master]["ABORT_STOP_TIMEOUT"] = count_of_cause(CauseStopTimeout);
    expected[cfg.master]["ABORT_HOLD_TIMEOUT"] = count_of_cause(CauseHoldTimeout);
    expected[cfg.master]["ABORT_FLUSH_TIMEOUT"] = count_of_cause(CauseFlushTimeout);
    expected[cfg.master]["ABORT_LINK_LOSS"] = count_of_cause(CauseLinkLoss);
    expected[cfg.master]["ABORT_PEER_RESTART"] = count_of_cause(CausePeerRestart);
  endfunction

  function int unsigned count_of_cause(abort_cause_e cause);
    return env.model.aborts_by_cause.exists(int'(cause)) ? env.model.aborts_by_cause[int'(cause)] :
        0;
  endfunction

  // TESTS
  // Two home slices of one socket never acknowledge the stop
  task stop_timeout();
    string what;
    int epoch;
    int holder;
    int unsigned victim;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what   = "stop timeout";
    victim = base.non_master(0);
    base.recovery.stop_stuck(2);
    recovery_enables();
    epoch  = only_abort(what);
    holder = holder_of(epoch);
    if (count_of_cause(CauseStopTimeout) != 1)
      env.error(
          $sformatf(
          "%s: the links carried %0d stop timeout aborts", what, count_of_cause(CauseStopTimeout)));
    expect_aborts();

    // The master fills the agent named by the AbortAck into its own entry.
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (s == cfg.master)
        check_log(s, CauseStopTimeout, epoch, holder, AgentHomeBase + 1, victim, 0, DontCare, what);
      else check_log(s, CauseStopTimeout, epoch, holder, NoAgent, DontCare, 0, 0, what);
      irq_status[s] = 2'b01;
      irq_mask[s]   = 2'b11;
    end
    check_all(what, irq_status, irq_mask);
  endtask

  // A home slice of one socket acknowledges the stop just before the stop
  // watchdog fires, so that socket's StopAck reaches the master after the
  // Abort has left. Every link takes 100 cycles, which keeps the StopAck
  // ahead of the Abort at the socket and behind it at the master.
  task late_stop_ack();
    localparam int unsigned StopLimit = 4096;
    localparam int unsigned ReleaseLead = 60;
    string what;
    tb_cluster requester;
    int unsigned victim;
    int epoch;
    int holder;
    int unsigned late;
    longint sent_at;
    longint delivered[$];
    bit watching;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "StopAck after the stop timeout";
    victim = base.non_master(0);
    requester = env.clusters[base.non_master(1)][3];
    foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 100;
    prepare();

    env.homes[victim][1].refuse_stop = 1'b1;
    requester.push_locked(base.locked(
                          tb_mem_addr(
                              RegionUncached, requester.socket, 2, 0
                          ),
                          AttrUncached,
                          AmoAdd,
                          Size8,
                          128'h15,
                          '0
                          ));
    epoch = -1;
    while (epoch < 0 && !env.finished) begin
      env.wait_cycles(1);
      if (env.model.open_epoch >= 0 && env.model.stop_sent.exists(
              env.model.open_epoch
          ) && env.model.stop_sent[env.model.open_epoch][victim])
        epoch = env.model.open_epoch;
    end
    sent_at  = env.cycle;

    // StopAck deliveries at the master, timed against the Abort afterwards
    watching = 1'b1;
    fork
      while (watching && !env.finished) begin
        env.wait_cycles(1);
        if (env.vif[cfg.master].link_rx_valid[victim] &&
            env.vif[cfg.master].link_rx_flit[victim].msg_valid &&
            env.vif[cfg.master].link_rx_flit[victim].msg.mtype == MsgStopAck &&
            env.vif[cfg.master].link_rx_flit[victim].msg.epoch == epoch_t'(epoch))
          delivered.push_back(env.cycle);
      end
    join_none

    while (env.cycle < sent_at + StopLimit - ReleaseLead && !env.finished) env.wait_cycles(1);
    env.homes[victim][1].refuse_stop = 1'b0;
    base.wait_locks(requester, 1, 20000);
    base.recovery.wait_resume(epoch);
    env.wait_cycles(200);
    watching = 1'b0;
    if (requester.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort",
                what,
                requester.last_lock_rsp.status.name()
                ));
    base.recovery.expect_abort(epoch, CauseStopTimeout, what);
    if (!env.model.abort_time.exists(epoch)) return;

    late = 0;
    foreach (delivered[i]) if (delivered[i] > env.model.abort_time[epoch]) late++;
    $display("%s: StopAck %0d delivered at %p, Abort left at %0d", what, epoch, delivered,
             env.model.abort_time[epoch]);
    if (late == 0)
      env.error($sformatf(
                "%s: no StopAck of socket %0d reached the master after the Abort", what, victim));
    expected[cfg.master]["UNEXPECTED_SEQ"] = late;
    expect_aborts();

    holder = holder_of(epoch);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (s == cfg.master)
        check_log(s, CauseStopTimeout, epoch, holder, DontCare, DontCare, 0, DontCare, what);
      else check_log(s, CauseStopTimeout, epoch, holder, NoAgent, DontCare, 0, 0, what);
      irq_status[s] = 2'b01;
      irq_mask[s]   = 2'b11;
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 3, 0),
                                 what);
  endtask

  function bit stop_ack_at_master(int unsigned source, int epoch);
    virtual tb_socket_if v;
    v = env.vif[cfg.master];
    return v.link_rx_valid[source] && v.link_rx_flit[source].msg_valid &&
        v.link_rx_flit[source].msg.mtype == MsgStopAck &&
        v.link_rx_flit[source].msg.epoch == epoch_t'(epoch);
  endfunction

  // The stuck home slice of one socket acknowledges the stop only after that
  // socket has answered the Abort, so its StopAck follows its AbortAck and
  // reaches the master after the Resume has left. Every link takes 100 cycles,
  // so the StopAck arrives about 60 cycles before the Resume reaches the socket.
  task stale_stop_ack();
    localparam int unsigned ReleaseDelay = 40;
    localparam int unsigned EdgeMargin = 16;
    string what;
    tb_cluster requester;
    int unsigned victim;
    int epoch;
    int holder;
    int unsigned stale;
    int unsigned unexpected;
    longint delivered[$];
    longint closed_at;
    bit watching;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "StopAck after the Resume";
    victim = base.non_master(0);
    requester = env.clusters[base.non_master(1)][3];
    foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 100;
    prepare();

    env.homes[victim][1].refuse_stop = 1'b1;
    requester.push_locked(base.locked(
                          tb_mem_addr(
                              RegionUncached, requester.socket, 6, 0
                          ),
                          AttrUncached,
                          AmoAdd,
                          Size8,
                          128'h17,
                          '0
                          ));
    epoch = -1;
    while (epoch < 0 && !env.finished) begin
      env.wait_cycles(1);
      epoch = env.model.open_epoch;
    end

    watching = 1'b1;
    fork
      while (watching && !env.finished) begin
        env.wait_cycles(1);
        if (stop_ack_at_master(victim, epoch)) delivered.push_back(env.cycle);
      end
    join_none

    // Release the home once the socket's AbortAck has left
    while (!(env.model.abort_ack_msg.exists(
        epoch
    ) && env.model.abort_ack_msg[epoch].exists(
        victim
    )) && !env.finished)
      env.wait_cycles(1);
    env.wait_cycles(ReleaseDelay);
    env.homes[victim][1].refuse_stop = 1'b0;
    base.wait_locks(requester, 1, 20000);
    base.recovery.wait_resume(epoch);
    env.wait_cycles(400);
    watching = 1'b0;
    if (requester.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort",
                what,
                requester.last_lock_rsp.status.name()
                ));
    base.recovery.expect_abort(epoch, CauseStopTimeout, what);
    if (!env.model.resume_time.exists(epoch) || !env.model.abort_time.exists(epoch)) return;

    // Deliveries near the Resume could fall on either side of the epoch's close.
    closed_at = env.model.resume_time[epoch];
    stale = 0;
    unexpected = 0;
    foreach (delivered[i]) begin
      if (delivered[i] > closed_at - EdgeMargin && delivered[i] <= closed_at + EdgeMargin)
        env.error($sformatf(
                  "%s: StopAck %0d delivered at %0d, too close to the Resume at %0d",
                  what,
                  epoch,
                  delivered[i],
                  closed_at
                  ));
      else if (delivered[i] > closed_at) stale++;
      else if (delivered[i] > env.model.abort_time[epoch]) unexpected++;
    end
    $display("%s: StopAck %0d delivered at %p, Abort left at %0d, Resume at %0d", what, epoch,
             delivered, env.model.abort_time[epoch], closed_at);
    if (stale == 0)
      env.error($sformatf(
                "%s: no StopAck of socket %0d reached the master after the Resume", what, victim));
    if (env.model.seq_stale != stale)
      env.error($sformatf(
                "%s: the model counted %0d stale sequencer messages, the link shows %0d",
                what,
                env.model.seq_stale,
                stale
                ));
    expected[cfg.master]["UNEXPECTED_SEQ"] = unexpected;
    expect_aborts();

    // The socket's AbortAck left before its home acknowledged, so it names that home.
    holder = holder_of(epoch);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (s == cfg.master)
        check_log(s, CauseStopTimeout, epoch, holder, AgentHomeBase + 1, victim, 0, DontCare, what);
      else check_log(s, CauseStopTimeout, epoch, holder, NoAgent, DontCare, 0, 0, what);
      irq_status[s] = 2'b01;
      irq_mask[s]   = 2'b11;
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 7, 0),
                                 what);
  endtask

  // The peer's acknowledgements to the master are dropped, so the master
  // replays its StopReq and that replay aborts the epoch. A home slice of the
  // peer never acknowledges the stop, so the peer's AbortAck names it. The
  // master's first entry is its own replay report, not an Abort, so the stuck
  // agent is only counted there. A second epoch ends in a stop timeout alone,
  // and the slice is filled into the master's logged Abort.
  task replay_stuck();
    string what;
    tb_cluster requester;
    tb_lock lock;
    link_flit_t flit;
    int unsigned victim;
    int unsigned waited;
    int unsigned reports;
    int epoch;
    bit replayed;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "stuck agent after a replay";
    victim = base.non_master(0);
    requester = env.clusters[cfg.master][5];
    prepare();

    env.homes[victim][1].refuse_stop = 1'b1;
    cfg.ack_drop_source = victim;
    cfg.ack_drop_destination = cfg.master;
    cfg.ack_drop = 1'b1;
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 14, 0), AttrUncached, AmoAdd, Size8, 128'h51, '0));

    // Acknowledgements flow again from the replay on, so the Abort behind it is
    // acknowledged and never replayed.
    replayed = 1'b0;
    waited   = 0;
    while (!replayed && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      flit = env.vif[cfg.master].link_tx_flit_q[victim];
      replayed = env.vif[cfg.master].link_tx_valid_q[victim] && flit.msg_valid && flit.replayed;
    end
    cfg.ack_drop = 1'b0;
    if (!replayed) begin
      env.error($sformatf("%s: the master replayed nothing to socket %0d", what, victim));
      return;
    end
    if (flit.msg.mtype != MsgStopReq)
      env.error($sformatf(
                "%s: the master replayed %s, expected StopReq", what, flit.msg.mtype.name()));
    epoch = int'(flit.msg.epoch);

    base.wait_locks(requester, 1, 20000);
    if (requester.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort",
                what,
                requester.last_lock_rsp.status.name()
                ));
    lock = base.recovery.lock_of(requester);
    if (lock == null || lock.epoch != epoch)
      env.error($sformatf("%s: the lock was not granted in the replayed epoch %0d", what, epoch));
    base.recovery.expect_abort(epoch, CauseLinkLoss, what);
    base.recovery.expect_abort_acks(epoch, victim, AgentHomeBase + 1, what);
    env.wait_cycles(200);
    expect_aborts();

    // The master logs its replay rounds, the Abort it takes and the stuck agent.
    reports = 0;
    for (int n = 0; n < cfg.num_sockets; n++)
      if (n != cfg.master) reports += env.model.replay_reports(cfg.master, n);
    if (env.model.replay_reports(cfg.master, victim) == 0)
      env.error($sformatf("%s: the model saw no replay report of the master", what));
    check_log(cfg.master, CauseLinkLoss, epoch, DontCare, NoAgent, victim, 0, int'(reports) + 1,
              what);
    reports = env.model.replay_reports(victim, cfg.master);
    check_log(victim, CauseLinkLoss, epoch, reports == 0 ? holder_of(epoch) : DontCare, NoAgent,
              cfg.master, 0, int'(reports), what);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_status[s] = 2'b01;
      irq_mask[s]   = 2'b11;
    end
    check_all(what, irq_status, irq_mask);

    // The same slice stays stuck through a second epoch with no fault.
    what = "stuck agent filled into the logged Abort";
    reports = env.model.replay_reports(victim, cfg.master);
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 15, 0), AttrUncached, AmoAdd, Size8, 128'h53, '0));
    base.wait_locks(requester, 2, 20000);
    if (requester.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort",
                what,
                requester.last_lock_rsp.status.name()
                ));
    lock  = base.recovery.lock_of(requester);
    epoch = lock == null ? -1 : lock.epoch;
    base.recovery.expect_abort(epoch, CauseStopTimeout, what);
    if (epoch < 0) return;
    base.recovery.expect_abort_acks(epoch, victim, AgentHomeBase + 1, what);
    env.wait_cycles(200);
    expect_aborts();

    // Whether the filled report also counts is left open, so the count is only printed.
    check_log(cfg.master, CauseStopTimeout, epoch, holder_of(epoch), AgentHomeBase + 1, victim, 0,
              DontCare, what);
    check_log(victim, CauseStopTimeout, epoch, holder_of(epoch), NoAgent, cfg.master, 0,
              int'(env.model.replay_reports(victim, cfg.master) - reports), what);
    check_all(what, irq_status, irq_mask);

    env.homes[victim][1].refuse_stop = 1'b0;
    env.wait_cycles(500);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, cfg.master, 16, 0), what);
  endtask

  // REPLAYS WITHOUT A COUNTER
  // Number of entries of a counter block in the register table
  function int unsigned block_entries(string name);
    int unsigned entries;
    entries = 0;
    for (int i = 0; i < TbNumRegs; i++)
    if (TbRegName[i] == $sformatf("%s[%0d]", name, entries)) entries++;
    return entries;
  endfunction

  // The relay's StopAck to the system master is lost in two epochs, and each
  // replay aborts its epoch. With eight sockets the link to the relay has no
  // counter on the master, so its replays must not show in any entry there.
  task relay_replays();
    localparam int unsigned Epochs = 2;
    string what;
    string name;
    tb_cluster requester;
    tb_link link;
    fab_req_t request;
    rsp_status_e status;
    int epoch;
    int unsigned readers[2];
    int unsigned master_reports;
    int unsigned relay_reports;
    int unsigned expected_value;
    logic [31:0] data;
    what = "relay's StopAck lost in two epochs";
    if (!cfg.grouped || cfg.num_sockets <= MaxGroupSockets) begin
      env.error($sformatf("%s: needs eight sockets in two groups", what));
      return;
    end
    requester = env.clusters[base.group.master_member()][5];
    link = env.links[cfg.relay][cfg.master];
    prepare();
    base.group.set_local_timeouts();

    // Losses and replays
    for (int i = 0; i < Epochs; i++) begin
      link.hold_next(MsgStopAck);
      request = base.locked(
          tb_mem_addr(
              RegionUncached, requester.socket, 24 + i, 0
          ),
          AttrUncached,
          AmoAdd,
          Size8,
          128'h61 + i,
          '0
      );
      base.recovery.run_lock(requester, request, 30000, status, epoch);
      if (link.dropped != i + 1 || !link.holding || int'(link.held.msg.epoch) != epoch) begin
        env.error(
            $sformatf(
            "%s: StopAck %0d of the relay was not lost (%0d lost so far)", what, epoch, link.dropped
            ));
        return;
      end
      if (status != RspFaultAbort)
        env.error($sformatf(
                  "%s: the lock of epoch %0d was answered %s, expected RspFaultAbort",
                  what,
                  epoch,
                  status.name()
                  ));
      base.recovery.expect_abort(epoch, CauseLinkLoss, what);
      base.recovery.wait_resume(epoch);
      $display("%s: StopAck %0d lost in cycle %0d, answer %s", what, epoch, link.held_at,
               status.name());
    end
    env.wait_cycles(200);
    master_reports = env.model.replay_reports(cfg.master, cfg.relay);
    relay_reports  = env.model.replay_reports(cfg.relay, cfg.master);
    if (master_reports < Epochs || relay_reports < Epochs)
      env.error($sformatf(
                "%s: the links show %0d replay reports on the master and %0d on the relay, expected at least %0d",
                what,
                master_reports,
                relay_reports,
                Epochs
                ));

    // Counters of both ends of the link
    readers = '{cfg.master, cfg.relay};
    foreach (readers[r]) begin
      for (int n = 0; n < block_entries("LINK_DOWN_COUNT"); n++) begin
        name = $sformatf("LINK_DOWN_COUNT[%0d]", n);
        read_reg(readers[r], name, data);
        if (data !== '0)
          env.error(
              $sformatf(
              "%s: %s of socket %0d reads %0d, but no link went down", what, name, readers[r], data
              ));
      end
      for (int n = 0; n < block_entries("REPLAY_COUNT"); n++) begin
        name = $sformatf("REPLAY_COUNT[%0d]", n);
        expected_value = env.model.replay_reports(readers[r], n);
        read_reg(readers[r], name, data);
        $display("%s: %s of socket %0d reads %0d, expected %0d", what, name, readers[r], data,
                 expected_value);
        if (data !== 32'(expected_value))
          env.error($sformatf(
                    "%s: %s of socket %0d reads %0d, expected %0d",
                    what,
                    name,
                    readers[r],
                    data,
                    expected_value
                    ));
      end
      read_reg(readers[r], "IRQ_STATUS", data);
      if (data[1])
        env.error($sformatf(
                  "%s: IRQ_STATUS of socket %0d reads %h with LINK_DOWN set", what, readers[r], data
                  ));
    end
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 26, 0),
                                 what);
  endtask

  // A posted write forwarded by the flush never completes
  task flush_timeout();
    string what;
    int epoch;
    int holder;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "flush timeout";
    base.recovery.flush_stuck();
    recovery_enables();
    epoch  = only_abort(what);
    holder = holder_of(epoch);
    if (count_of_cause(CauseFlushTimeout) != 1)
      env.error(
          $sformatf(
          "%s: the links carried %0d flush timeout aborts", what, count_of_cause(CauseFlushTimeout)
          ));
    expect_aborts();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      check_log(s, CauseFlushTimeout, epoch, holder, NoAgent, DontCare, 0, 0, what);
      irq_status[s] = 2'b01;
      irq_mask[s]   = 2'b11;
    end
    check_all(what, irq_status, irq_mask);
  endtask

  // The device answers the locked read after the access timeout. The core gets
  // RspError and the holder logs the line. The late completion is a stray if it
  // reaches the executor before Resume, and the port drops it uncounted after.
  task access_timeout();
    string what;
    tb_device device;
    tb_cluster requester;
    paddr_t addr;
    rsp_status_e status;
    int epoch;
    int unsigned waited;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "MMIO access timeout";
    device = env.devices[base.non_master(0)][2];
    requester = env.clusters[base.non_master(1)][11];
    addr = tb_mmio_addr(device.socket, 2, 2, 0);  // line aligned, so line and access agree
    prepare();

    cfg.rmw_mmio_latency = 1600;
    base.recovery.run_lock(requester, base.locked(addr, AttrMmio, AmoAdd, Size8, 128'h9, '0), 30000,
                           status, epoch);
    waited = 0;
    while (env.model.stray_completions + env.model.late_dropped == 0 && waited < 4000 &&
           !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    cfg.rmw_mmio_latency = 0;
    env.wait_cycles(100);

    if (status != RspError)
      env.error($sformatf("%s: the lock was answered %s, expected RspError", what, status.name()));
    if (requester.last_lock_rsp.result != '0)
      env.error($sformatf("%s: RspError carried result %h", what, requester.last_lock_rsp.result));
    if (env.model.stray_completions + env.model.late_dropped != 1)
      env.error($sformatf(
                "%s: %0d late completions reached the executor, %0d dropped at the port",
                what,
                env.model.stray_completions,
                env.model.late_dropped
                ));
    if (env.model.aborted.num() != 0) env.error($sformatf("%s: an epoch was aborted", what));
    expected[requester.socket]["STRAY_COMPLETIONS"] = env.model.stray_completions;

    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (s == requester.socket) begin
        check_log(s, CauseAccessTimeout, epoch, int'(requester_of(
                  socket_t'(requester.socket), cluster_t'(requester.index))), NoAgent,
                  requester.socket, longint'(tb_line_base(tb_line_of(addr))), 0, what);
        irq_status[s] = 2'b01;
      end else begin
        check_log_empty(s, what);
        irq_status[s] = 2'b00;
      end
      irq_mask[s] = 2'b11;
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 12, 0),
                                 what);
  endtask

  // One StopAck is lost on the link to the master. Its replay aborts the epoch.
  task link_loss();
    string what;
    tb_cluster requester;
    tb_link link;
    rsp_status_e status;
    int epoch;
    int holder;
    int unsigned sender;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "lost StopAck";
    sender = base.non_master(0);
    requester = env.clusters[base.non_master(1)][5];
    prepare();

    cfg.fault_enable = 1'b1;
    cfg.fault_type = MsgStopAck;
    cfg.fault_duplicate = 1'b0;
    cfg.fault_occurrence = 1;
    cfg.fault_source = sender;
    cfg.fault_destination = cfg.master;
    base.recovery.run_lock(
        requester, base.locked(
        tb_mem_addr(RegionUncached, requester.socket, 4, 0), AttrUncached, AmoAdd, Size8, 128'h7, '0
        ), 30000, status, epoch);
    link = env.links[sender][cfg.master];
    if (link.dropped != 1) begin
      env.error($sformatf("%s: %0d StopAck dropped from socket %0d", what, link.dropped, sender));
      return;
    end
    epoch  = int'(link.fault_epoch);
    holder = holder_of(epoch);
    base.recovery.expect_abort(epoch, CauseLinkLoss, what);
    if (status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort", what, status.name()));
    base.recovery.wait_resume(epoch);
    env.wait_cycles(200);
    expect_aborts();

    // The sender and the master log the replay itself, which carries no requester.
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (s == cfg.master || s == sender)
        check_log(s, CauseLinkLoss, epoch, DontCare, NoAgent, DontCare, 0, DontCare, what);
      else check_log(s, CauseLinkLoss, epoch, holder, NoAgent, DontCare, 0, 0, what);
      irq_status[s] = 2'b01;
      irq_mask[s]   = 2'b11;
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 5, 0),
                                 what);
  endtask

  // Another copy is reset while the master's own cluster holds the lock
  task peer_restart();
    string what;
    tb_cluster requester;
    int unsigned target;
    int epoch;
    int holder;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "peer restart";
    requester = env.clusters[cfg.master][7];
    target = base.non_master(0);
    prepare();

    cfg.rmw_write_latency = 2500;
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 7, 8), AttrUncached, AmoAdd, Size8, 128'h23, '0));
    while (!(env.model.holder != null && env.model.holder.write_issued) && !env.finished)
      env.wait_cycles(1);
    epoch  = env.model.holder.epoch;
    holder = holder_of(epoch);
    env.reset_socket(target, 8);
    base.wait_locks(requester, 1, 30000);
    cfg.rmw_write_latency = 0;
    if (requester.last_lock_rsp.status != RspOk)
      env.error(
          $sformatf(
          "%s: the committed lock was answered %s", what, requester.last_lock_rsp.status.name()));
    base.recovery.expect_abort(epoch, CausePeerRestart, what);
    base.recovery.wait_resume(epoch);
    env.wait_cycles(500);
    expect_aborts();
    irq_enable[target] = 2'b00;

    // The reset copy may have taken the Abort after its reset, and how a copy
    // stopped since its reset counts an Abort is not fixed, so its stale and
    // unexpected counts and its log are only printed.
    ignored[target]["STALE_LOCAL"] = 1'b1;
    ignored[target]["UNEXPECTED_LOCAL"] = 1'b1;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b01;
      if (s == target) begin
        irq_mask[s] = 2'b10;
        check_log(s, CausePeerRestart, DontCare, DontCare, DontCare, DontCare, DontCare, DontCare, {
                  what, ", reset copy"});
      end else if (s == cfg.master)
        check_log(s, CausePeerRestart, epoch, holder, DontCare, DontCare, 0, DontCare, what);
      else check_log(s, CausePeerRestart, epoch, holder, NoAgent, DontCare, 0, 0, what);
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(env.clusters[target][3], tb_mem_addr(RegionUncached, target, 8, 0),
                                 what);
  endtask

  // Both directions of one socket's link to the master are cut while its
  // LockReq waits for acknowledgement, until that socket's end goes down.
  task link_down();
    string what;
    tb_cluster requester;
    int unsigned socket;
    int unsigned waited;
    bit init_seen;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "link down";
    socket = base.non_master(0);
    requester = env.clusters[socket][4];
    prepare();

    env.model.link_lossy[socket] = 1'b1;
    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, socket, 9, 0), AttrUncached, AmoAdd, Size8, 128'h31, '0));

    // The Init sent after the drop marks the end going down. The cut ends
    // before that Init is replayed, so the link goes down exactly once.
    init_seen = 1'b0;
    waited = 0;
    while (!init_seen && waited < 30000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      init_seen = env.vif[socket].link_tx_valid_q[cfg.master] &&
          env.vif[socket].link_tx_flit_q[cfg.master].msg_valid &&
          env.vif[socket].link_tx_flit_q[cfg.master].msg.mtype == MsgInit;
    end
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    env.model.link_lossy[socket] = 1'b0;
    if (!init_seen) begin
      env.error($sformatf("%s: socket %0d sent no Init within 30000 cycles of the cut", what, socket
                ));
      return;
    end
    $display("%s: socket %0d sent Init %0d cycles after the cut", what, socket, waited);

    base.wait_locks(requester, 1, 20000);
    if (requester.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort",
                what,
                requester.last_lock_rsp.status.name()
                ));
    env.wait_cycles(6000);
    env.model.stale_allowed[socket] = 1'b0;
    expect_aborts();
    expected[socket][$sformatf("LINK_DOWN_COUNT[%0d]", cfg.master)] = 1;

    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b00;
      if (s == socket) begin
        check_log(s, CauseLinkLoss, DontCare, DontCare, NoAgent, DontCare, DontCare, DontCare,
                  what);
        irq_status[s] = 2'b11;
      end else if (s == cfg.master) begin
        // The master takes the restored link's Init as a restart and may log its replay.
        irq_mask[s] = 2'b10;
      end else begin
        check_log_empty(s, what);
      end
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(env.clusters[socket][6], tb_mem_addr(RegionUncached, socket, 10, 0
                                 ), what);
  endtask

  // The master's Resume to one socket is lost after that socket's StopAck has
  // been acknowledged, so the socket has nothing to replay and logs nothing
  // before its local watchdog releases it. With late_resume the master's link
  // timeout and replay count are raised, so its end stays up and its replayed
  // Resume reaches the socket after the release.
  task local_watchdog(bit late_resume);
    localparam int unsigned ReleaseSlack = 64;
    string what;
    tb_cluster requester;
    int unsigned target;
    int unsigned link_timeout;
    int unsigned limit;
    int unsigned waited;
    int epoch;
    longint stopped_at;
    longint released_at;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = late_resume ? "Resume after the local watchdog" : "local watchdog";
    target = base.non_master(0);
    requester = env.clusters[cfg.master][2];
    prepare();

    link_timeout = 512;
    // Fifteen replays of 4,096 cycles outlast the local limit StopReq carries
    // with that link timeout (49,152 cycles at the other reset values).
    if (late_resume) begin
      link_timeout = 4096;
      write_reg(cfg.master, "TIMER_LINK", link_timeout);
      write_reg(cfg.master, "LINK_DOWN_REPLAYS", 15);
    end

    // The socket's own limit is lowered below the one StopReq carries, and the
    // larger one holds. The model gives the master's, with every timer but the
    // link timeout at its reset value.
    write_reg(target, "TIMER_LOCAL", 8192);
    limit = env.model.local_limit_of_master();
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 11, 0), AttrUncached, AmoAdd, Size8, 128'h41, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    epoch = env.model.holder.epoch;
    env.wait_cycles(100);
    cfg.link_cut[cfg.master][target] = 1'b1;
    base.wait_locks(requester, 1, 20000);
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: the lock was answered %s", what, requester.last_lock_rsp.status.name()));

    waited = 0;
    while (env.vif[target].hs_stop != '0 && waited < 2 * limit && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    released_at = env.cycle;
    stopped_at  = env.model.stop_delivery[epoch][target];
    $display("%s: socket %0d stopped at %0d, released at %0d, local limit %0d", what, target,
             stopped_at, released_at, limit);
    if (env.vif[target].hs_stop != '0) begin
      env.error($sformatf("%s: socket %0d was never released", what, target));
      return;
    end
    if (released_at < stopped_at + limit || released_at > stopped_at + limit + ReleaseSlack)
      env.error($sformatf(
                "%s: socket %0d released %0d cycles after StopReq, limit %0d",
                what,
                target,
                released_at - stopped_at,
                limit
                ));
    env.wait_cycles(50);

    // Nothing reaches the released socket before the link is restored.
    check_log(target, CauseLocalWatchdog, DontCare, DontCare, NoAgent, DontCare, 0, 0, what);
    check_irq(target, 2'b01, 2'b11, what);
    if (!late_resume) ignored[cfg.master][$sformatf("LINK_DOWN_COUNT[%0d]", target)] = 1'b1;
    expect_aborts();
    check_counters({what, ", link still cut"});

    cfg.link_cut[cfg.master][target] = 1'b0;
    if (late_resume) begin
      waited = 0;
      while (!(env.model.resume_delivered.exists(
          epoch
      ) && env.model.resume_delivered[epoch][target]) && waited < 3 * link_timeout &&
          !env.finished) begin
        env.wait_cycles(8);
        waited += 8;
      end
      if (!(env.model.resume_delivered.exists(
              epoch
          ) && env.model.resume_delivered[epoch][target])) begin
        env.error($sformatf(
                  "%s: the replayed Resume %0d never reached socket %0d", what, epoch, target));
        return;
      end
      env.wait_cycles(100);
      expected[target]["UNEXPECTED_LOCAL"] = 1;
    end else begin
      env.wait_cycles(4000);
    end
    expect_aborts();

    // The master's own replays are logged there as link loss.
    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b00;
      if (s == target) begin
        check_log(s, CauseLocalWatchdog, DontCare, DontCare, NoAgent, DontCare, 0, DontCare, what);
        irq_status[s] = 2'b01;
      end else if (s == cfg.master) begin
        irq_mask[s] = late_resume ? 2'b10 : 2'b00;
      end else begin
        check_log_empty(s, what);
      end
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(env.clusters[target][6], tb_mem_addr(RegionUncached, target, 13, 0
                                 ), what);
  endtask

  // Locks of one socket issued back to back while its link to the master is
  // cut. A Grant of an entry the intake has already answered is counted.
  task stale();
    string what;
    int unsigned socket;
    what   = "stale Grant";
    socket = base.non_master(0);
    base.recovery.link_loss_stale();
    recovery_enables();
    env.wait_cycles(200);
    expect_aborts();
    $display("%s: %0d StopReq and %0d Grant found no waiting entry", what,
             env.model.stale_delivered(MsgStopReq), env.model.stale_delivered(MsgGrant));

    // The cut lasts a fixed time, so how often each end went down is not fixed.
    ignored[socket][$sformatf("LINK_DOWN_COUNT[%0d]", cfg.master)] = 1'b1;
    ignored[cfg.master][$sformatf("LINK_DOWN_COUNT[%0d]", socket)] = 1'b1;
    check_counters(what);
  endtask

  // One cluster's LockReq waits unacknowledged while the socket's link to the
  // master is cut both ways. The end goes down at the link timeout after its
  // last replay, and the cadence of the replays tells that cycle. Fifteen more
  // clusters then ask, one per cycle, so that their LockReqs reach the
  // messenger from 7 cycles before the drop to 7 after it. One taken in the
  // cycle of the drop or just after leaves once the link is back, although the
  // intake has answered its request. The odd clusters use a tenant in deny mode
  // with an empty bucket, so the master answers such a LockReq with Deny, and
  // the others with a stop and a Grant. Each of those finds no entry.
  // A request first offered once the socket has stopped its agents waits at its
  // port and is served after the Resume, so its answer is Deny or Ok.
  task stale_intake();
    localparam int unsigned DenyTenant = 9;
    localparam int unsigned Spread = 7;
    string what;
    int unsigned socket;
    int unsigned waited;
    int unsigned answered;
    int unsigned replays_to_down;
    longint pushed_at;
    longint sent_at;
    longint drop_at;
    longint init_at;
    longint replayed_at[$];
    longint stop_at;
    longint link_back_at;
    longint resume_at;
    int unsigned served;
    bit watching;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "stale Grant and Deny";
    socket = base.non_master(0);
    replays_to_down = reg_reset("LINK_DOWN_REPLAYS");
    cfg.valid_gap_pct = 0;
    prepare();
    base.regs.set_buckets(DenyTenant, 0, 0, 0, 0, 2, 0);
    env.model.frozen_deny[DenyTenant]   = 1'b1;
    env.model.frozen_tokens[DenyTenant] = 0;
    env.wait_cycles(10);

    // LockReq, replays and Init of the socket's end, as sent
    sent_at  = -1;
    init_at  = -1;
    watching = 1'b1;
    fork
      while (watching && !env.finished) begin
        link_flit_t flit;
        env.wait_cycles(1);
        flit = env.vif[socket].link_tx_flit_q[cfg.master];
        if (!env.vif[socket].link_tx_valid_q[cfg.master] || !flit.msg_valid) continue;
        if (flit.msg.mtype == MsgLockReq && !flit.replayed && sent_at < 0) sent_at = env.cycle;
        if (flit.msg.mtype == MsgLockReq && flit.replayed) replayed_at.push_back(env.cycle);
        if (flit.msg.mtype == MsgInit && init_at < 0) init_at = env.cycle;
      end
    join_none

    // STALE_INTAKE read right after each StopReq that names no waiting request,
    // which shows whether the intake counts that StopReq as well
    fork
      int unsigned stop_reqs;
      stop_reqs = 0;
      while (watching && !env.finished) begin
        logic [31:0] data;
        env.wait_cycles(1);
        if (env.model.stale_delivered(MsgStopReq) == stop_reqs) continue;
        stop_reqs = env.model.stale_delivered(MsgStopReq);
        env.wait_cycles(2);
        read_reg(socket, "STALE_INTAKE", data);
        $display(
            "%s: STALE_INTAKE reads %0d after stale StopReq %0d, with %0d Grant and %0d Deny of answered requests delivered",
            what, data, stop_reqs, env.model.stale_delivered(MsgGrant), env.model.stale_delivered(
            MsgDeny));
      end
    join_none

    env.model.link_lossy[socket] = 1'b1;
    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    env.rx_log[socket].delete();
    env.rx_log_cycle[socket].delete();
    env.keep_rx[socket] = 1'b1;
    pushed_at = env.cycle;
    env.clusters[socket][0].push_locked(stale_lock(socket, 0, 1));
    waited = 0;
    while (replayed_at.size() < replays_to_down && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (replayed_at.size() < replays_to_down || sent_at < 0) begin
      env.error($sformatf(
                "%s: %0d replays of the LockReq seen, expected %0d",
                what,
                replayed_at.size(),
                replays_to_down
                ));
      return;
    end

    drop_at = replayed_at[$] + (replayed_at[$] - replayed_at[$-1]);
    for (int k = 1; k < NumClusters; k++) begin
      while (env.cycle + (sent_at - pushed_at) < drop_at - Spread + k - 1 && !env.finished)
      env.wait_cycles(1);
      env.clusters[socket][k].push_locked(stale_lock(socket, k, k % 2 ? DenyTenant : 1));
    end

    waited = 0;
    while (init_at < 0 && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    env.model.link_lossy[socket] = 1'b0;
    $display("%s: LockReq sent at %0d, replays at %p, drop expected at %0d, Init at %0d", what,
             sent_at, replayed_at, drop_at, init_at);
    if (init_at < 0) begin
      env.error($sformatf("%s: socket %0d sent no Init after its last replay", what, socket));
      watching = 1'b0;
      return;
    end

    // The socket's Init leaves in the cycle after its agents stop.
    stop_at = env.init_left[socket][cfg.master] - 1;
    $display("%s: socket %0d stopped its agents at %0d, home-slice stop rose at %0d", what, socket,
             stop_at, env.stop_rose[socket]);
    if (env.init_left[socket][cfg.master] < pushed_at) begin
      env.error($sformatf("%s: no Init of socket %0d seen at its port", what, socket));
      watching = 1'b0;
      return;
    end
    if (env.stop_rose[socket] != stop_at)
      env.error($sformatf(
                "%s: the home-slice stop of socket %0d rose at %0d, expected %0d with its agents",
                what,
                socket,
                env.stop_rose[socket],
                stop_at
                ));

    for (int c = 0; c < NumClusters; c++) base.wait_locks(env.clusters[socket][c], 1, 20000);
    env.wait_cycles(6000);
    watching = 1'b0;
    env.keep_rx[socket] = 1'b0;

    // First message and first Resume that reached the socket after the stop
    link_back_at = -1;
    resume_at = -1;
    foreach (env.rx_log[socket][i]) begin
      if (env.rx_log_cycle[socket][i] <= stop_at) continue;
      if (link_back_at < 0) link_back_at = env.rx_log_cycle[socket][i];
      if (resume_at < 0 && env.rx_log[socket][i].msg.mtype == MsgResume)
        resume_at = env.rx_log_cycle[socket][i];
    end

    // Expected answers from the offer cycle at each port
    served = 0;
    for (int c = 0; c < NumClusters; c++) begin
      rsp_status_e expected_status;
      longint offered;
      longint taken;
      string seen;
      offered = env.lock_offered[socket][c];
      taken = env.lock_taken[socket][c];
      seen = env.clusters[socket][c].last_lock_rsp.status.name();
      if (offered < stop_at && link_back_at >= 0 && taken >= link_back_at) begin
        // Served if the link was back when the intake took it. The reference
        // model holds the answer to the cycle in which the InitAck came in.
        $display(
            "%s: cluster %0d offered at stop-%0d, taken at %0d with the link back at %0d, answered %s",
            what, c, stop_at - offered, taken, link_back_at, seen);
        continue;
      end else if (offered < stop_at) begin
        expected_status = RspFaultAbort;
      end else begin
        expected_status = c % 2 ? RspFaultDeny : RspOk;
        served++;
        if (resume_at < 0 || taken < resume_at)
          env.error($sformatf(
                    "%s: cluster %0d, offered at the stop or later, was taken at %0d before any Resume reached the socket (%0d)",
                    what,
                    c,
                    taken,
                    resume_at
                    ));
      end
      $display("%s: cluster %0d offered at stop%s%0d, taken at %0d, answered %s, expected %s",
               what, c, offered < stop_at ? "" : "+", offered - stop_at, taken, seen,
               expected_status.name());
      if (env.clusters[socket][c].last_lock_rsp.status != expected_status)
        env.error(
            $sformatf(
            "%s: cluster %0d was answered %s, expected %s", what, c, seen, expected_status.name()));
    end
    $display("%s: %0d requests waited at their ports, link back at %0d, first Resume at %0d", what,
             served, link_back_at, resume_at);
    env.model.stale_allowed[socket] = 1'b0;
    answered = env.model.stale_grant.num() + env.model.stale_denies;
    $display("%s: %0d LockReqs of answered requests reached the master, %0d granted, %0d denied",
             what, env.model.stale_lockreqs, env.model.stale_grant.num(), env.model.stale_denies);
    $display("%s: delivered to the intake for answered requests: %0d StopReq, %0d Grant, %0d Deny",
             what, env.model.stale_delivered(MsgStopReq), env.model.stale_delivered(MsgGrant),
             env.model.stale_delivered(MsgDeny));
    if (answered == 0)
      env.error($sformatf("%s: no LockReq of an answered request reached the master", what));
    if (answered != env.model.stale_lockreqs)
      env.error($sformatf(
                "%s: %0d stale LockReqs, but %0d Grant and Deny messages expected",
                what,
                env.model.stale_lockreqs,
                answered
                ));
    expect_aborts();
    expected[socket][$sformatf("LINK_DOWN_COUNT[%0d]", cfg.master)] = 1;

    // The master takes the restored link's Init as a restart of the socket.
    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b00;
      if (s == socket) begin
        check_log(s, CauseLinkLoss, DontCare, DontCare, NoAgent, DontCare, DontCare,
                  replays_to_down - 1, what);
        irq_status[s] = 2'b11;
      end else if (s == cfg.master) begin
        irq_mask[s] = 2'b10;
      end else begin
        check_log_empty(s, what);
      end
    end
    check_all(what, irq_status, irq_mask);
    base.regs.set_buckets(DenyTenant, 0, 0, 0, 0, 0, 0);
    env.model.frozen_deny[DenyTenant] = 1'b0;
    base.recovery.expect_lock_ok(env.clusters[socket][3], tb_mem_addr(RegionUncached, socket, 31, 0
                                 ), what);
  endtask

  // The socket's link to the master is cut both ways while one of its
  // LockReqs waits, and its end goes down. The master's own cluster then asks,
  // so the StopReq of that epoch is lost in the cut. The master takes the
  // socket's Init as a restart, aborts the epoch and sends the socket its Abort
  // after the InitAck. The socket never took that epoch, and its STALE_LOCAL is
  // compared with what the lock messages delivered to it predict.
  task down_abort();
    string what;
    int unsigned socket;
    int unsigned waited;
    int epoch;
    longint cut_at;
    longint stop_at;
    tb_cluster waiting;
    tb_cluster holder;
    tb_lock lock;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "Abort after a link drop";
    socket = base.non_master(0);
    waiting = env.clusters[socket][4];
    holder = env.clusters[cfg.master][7];
    prepare();

    // The master's link timeout is raised so that its end replays nothing
    // before the socket's Init reaches it.
    write_reg(cfg.master, "TIMER_LINK", 4096);
    env.rx_log[socket].delete();
    env.rx_log_cycle[socket].delete();
    env.keep_rx[socket] = 1'b1;
    base.recovery.expect_lock_ok(env.clusters[socket][2], tb_mem_addr(RegionUncached, socket, 40, 0
                                 ), {what, ", first lock"});
    waited = 0;
    while (env.vif[socket].hs_stop != '0 && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(200);

    // Cut until the socket's end goes down
    env.model.link_lossy[socket] = 1'b1;
    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    cut_at = env.cycle;
    waiting.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, socket, 41, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0));
    waited = 0;
    while (env.init_left[socket][cfg.master] < cut_at && waited < 30000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.init_left[socket][cfg.master] < cut_at) begin
      env.error($sformatf("%s: socket %0d sent no Init within 30000 cycles of the cut", what, socket
                ));
      return;
    end
    stop_at = env.init_left[socket][cfg.master] - 1;

    // A lock of the master's own cluster, whose StopReq to the socket is lost
    holder.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 42, 0), AttrUncached, AmoAdd, Size8, 128'h6, '0));
    epoch  = -1;
    waited = 0;
    while (epoch < 0 && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = base.recovery.lock_of(holder);
      if (lock != null && lock.accept_cycle > cut_at && lock.epoch >= 0 &&
          env.model.stop_sent.exists(
              lock.epoch
          ) && env.model.stop_sent[lock.epoch][socket])
        epoch = lock.epoch;
    end
    if (epoch < 0) begin
      env.error($sformatf("%s: the master sent no StopReq within 2000 cycles", what));
      return;
    end
    env.wait_cycles(20);
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    env.model.link_lossy[socket] = 1'b0;
    $display("%s: socket %0d stopped at %0d, StopReq %0d sent during the cut, cut ended at %0d",
             what, socket, stop_at, epoch, env.cycle);

    base.wait_locks(waiting, 1, 20000);
    base.wait_locks(holder, 1, 20000);
    if (waiting.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock of socket %0d was answered %s, expected RspFaultAbort",
                what,
                socket,
                waiting.last_lock_rsp.status.name()
                ));
    if (holder.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the master's lock was answered %s, expected RspFaultAbort",
                what,
                holder.last_lock_rsp.status.name()
                ));
    base.recovery.wait_resume(epoch);
    base.recovery.expect_abort(epoch, CausePeerRestart, what);
    env.wait_cycles(2000);
    env.keep_rx[socket] = 1'b0;
    env.model.stale_allowed[socket] = 1'b0;

    // The master sends the restarted socket the Abort again and waits for its answer.
    if (!(env.model.abort_acked.exists(epoch) && env.model.abort_acked[epoch][socket]))
      env.error($sformatf("%s: socket %0d never answered Abort %0d", what, socket, epoch));
    expect_aborts();
    expected[socket]["STALE_LOCAL"] =
        env.model.stale_local_count(socket, stop_at, 1'b0, -1, -1, what);
    expected[socket][$sformatf("LINK_DOWN_COUNT[%0d]", cfg.master)] = 1;

    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b00;
      if (s == socket) begin
        check_log(s, CauseLinkLoss, DontCare, DontCare, NoAgent, DontCare, DontCare, DontCare,
                  what);
        irq_status[s] = 2'b11;
      end else if (s == cfg.master) begin
        check_log(s, CausePeerRestart, epoch, holder_of(epoch), DontCare, DontCare, 0, DontCare,
                  what);
        irq_status[s] = 2'b01;
      end else begin
        check_log_empty(s, what);
      end
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(env.clusters[socket][6], tb_mem_addr(RegionUncached, socket, 43, 0
                                 ), what);
  endtask

  // As down_abort, but the cut lasts until the socket's local watchdog has
  // released it, so the Abort of the epoch whose StopReq was lost reaches a
  // running socket. The master's abort-ack limit is raised above the local
  // watchdog's init phase bound to keep that epoch open. The socket must answer
  // with AbortAck and keep running, and the master must resume before its
  // abort-ack limit.
  task running_abort();
    localparam int unsigned AbortAckLimit = 80000;
    localparam int unsigned ReleaseBound = 100000;
    string what;
    int unsigned socket;
    int unsigned waited;
    int epoch;
    longint cut_at;
    longint due;
    tb_cluster waiting;
    tb_cluster holder;
    what = "Abort to a running socket";
    socket = base.non_master(0);
    waiting = env.clusters[socket][4];
    holder = env.clusters[cfg.master][7];
    prepare();

    // The master's end must stay up through the cut, or its Init would stop
    // the socket again: 15 replays of 4,096 cycles outlast the release.
    write_reg(cfg.master, "TIMER_LINK", 4096);
    write_reg(cfg.master, "LINK_DOWN_REPLAYS", 15);
    base.recovery.expect_lock_ok(env.clusters[socket][2], tb_mem_addr(RegionUncached, socket, 40, 0
                                 ), {what, ", first lock"});
    env.wait_cycles(200);

    // Written after the first lock, so that the local limit carried by its
    // StopReq, which arms the socket's watchdog, stays at the default
    write_reg(cfg.master, "TIMER_ABORT_ACK", AbortAckLimit);

    // Cut until the socket's end goes down
    env.model.link_lossy[socket] = 1'b1;
    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    cut_at = env.cycle;
    waiting.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, socket, 41, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0));
    waited = 0;
    while (env.init_left[socket][cfg.master] < cut_at && waited < 30000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.init_left[socket][cfg.master] < cut_at) begin
      env.error($sformatf("%s: socket %0d sent no Init within 30000 cycles of the cut", what, socket
                ));
      return;
    end

    // A lock of the master's own cluster, whose StopReq to the socket is lost
    holder.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 42, 0), AttrUncached, AmoAdd, Size8, 128'h6, '0));
    epoch  = -1;
    waited = 0;
    while (epoch < 0 && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      if (env.model.stop_sent.exists(
              env.model.open_epoch
          ) && env.model.stop_sent[env.model.open_epoch][socket])
        epoch = env.model.open_epoch;
    end
    if (epoch < 0) begin
      env.error($sformatf("%s: the master sent no StopReq within 2000 cycles", what));
      return;
    end

    // The cut ends once the socket's local watchdog has released it
    waited = 0;
    while (env.vif[socket].hs_stop != '0 && waited < ReleaseBound && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.vif[socket].hs_stop != '0) begin
      env.error($sformatf("%s: socket %0d was not released by its local watchdog", what, socket));
      return;
    end
    env.wait_cycles(20);
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    env.model.link_lossy[socket] = 1'b0;
    $display("%s: StopReq %0d sent during the cut, socket %0d released, cut ended at %0d", what,
             epoch, socket, env.cycle);

    waited = 0;
    while (!env.model.resume_time.exists(
        epoch
    ) && waited < 40000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      if (env.vif[socket].hs_stop != '0) begin
        env.error($sformatf("%s: socket %0d stopped again before Resume %0d", what, socket, epoch));
        return;
      end
    end
    if (!env.model.resume_time.exists(epoch)) begin
      env.error($sformatf("%s: epoch %0d never ended in Resume", what, epoch));
      return;
    end
    if (!(env.model.abort_acked.exists(epoch) && env.model.abort_acked[epoch][socket]))
      env.error($sformatf("%s: socket %0d never answered Abort %0d", what, socket, epoch));
    due = env.model.abort_time[epoch] + env.model.abort_ack_limit_in_use(epoch);
    if (env.model.resume_time[epoch] >= due)
      env.error($sformatf(
                "%s: Resume %0d at %0d, not before the abort-ack limit at %0d",
                what,
                epoch,
                env.model.resume_time[epoch],
                due
                ));
    env.wait_cycles(2000);
    env.model.stale_allowed[socket] = 1'b0;
  endtask

  // The socket's link to the master is cut both ways while one of its
  // LockReqs waits, and its end goes down, which stops its agents as the
  // master's Init would. The cut outlasts the socket's local limit, so its
  // watchdog releases it, and meanwhile the master opens and aborts an epoch
  // whose StopReq never reaches the socket. Once the link is back, the master
  // takes the socket's Init as a restart with no epoch open and sends it
  // Resume at once. That Resume reaches a running socket whose own epoch is
  // that of its earlier lock.
  task stale_resume();
    localparam int unsigned ReleaseSlack = 64;
    string what;
    int unsigned socket;
    int unsigned waited;
    int unsigned limit;
    int unsigned stale;
    int first_epoch;
    int epoch;
    longint cut_at;
    longint stop_at;
    longint released_at;
    longint restored_at;
    tb_cluster waiting;
    tb_cluster holder;
    tb_lock lock;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "Resume after a release during a link drop";
    socket = base.non_master(0);
    waiting = env.clusters[socket][4];
    holder = env.clusters[cfg.master][7];
    prepare();
    env.rx_log[socket].delete();
    env.rx_log_cycle[socket].delete();
    env.keep_rx[socket] = 1'b1;

    // First lock of the socket, whose StopReq gives it its own epoch
    base.recovery.expect_lock_ok(env.clusters[socket][2], tb_mem_addr(RegionUncached, socket, 44, 0
                                 ), {what, ", first lock"});
    lock = base.recovery.lock_of(env.clusters[socket][2]);
    first_epoch = (lock == null) ? -1 : lock.epoch;
    waited = 0;
    while (env.vif[socket].hs_stop != '0 && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(200);

    // The socket's watchdog uses the larger of its own limit and the one its
    // last StopReq carried, which was sent with every timer at its reset value.
    limit = env.model.local_limit_of_master();
    if (reg_reset("TIMER_LOCAL") > limit) limit = reg_reset("TIMER_LOCAL");

    // Fifteen replays of 4,096 cycles keep the master's end up through the
    // cut. The stop limit is raised above that link timeout, so the replay of
    // the lost StopReq aborts the epoch.
    write_reg(cfg.master, "TIMER_LINK", 4096);
    write_reg(cfg.master, "LINK_DOWN_REPLAYS", 15);
    write_reg(cfg.master, "TIMER_STOP", 8192);

    // Cut until the socket's end goes down
    env.model.link_lossy[socket] = 1'b1;
    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    cut_at = env.cycle;
    waiting.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, socket, 45, 0), AttrUncached, AmoAdd, Size8, 128'h7, '0));
    waited = 0;
    while (env.init_left[socket][cfg.master] < cut_at && waited < 30000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.init_left[socket][cfg.master] < cut_at) begin
      env.error($sformatf("%s: socket %0d sent no Init within 30000 cycles of the cut", what, socket
                ));
      return;
    end
    stop_at = env.init_left[socket][cfg.master] - 1;

    // The socket's Init is replayed slowly, so that its end stays in this
    // drop until the watchdog has released it. A second drop would stop the
    // agents again.
    write_reg(socket, "TIMER_LINK", 8192);

    // A lock of the master's own cluster, whose StopReq to the socket is lost
    holder.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, cfg.master, 46, 0), AttrUncached, AmoAdd, Size8, 128'h8, '0));
    epoch  = -1;
    waited = 0;
    while (epoch < 0 && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = base.recovery.lock_of(holder);
      if (lock != null && lock.accept_cycle > cut_at && lock.epoch >= 0 &&
          env.model.stop_sent.exists(
              lock.epoch
          ) && env.model.stop_sent[lock.epoch][socket])
        epoch = lock.epoch;
    end
    if (epoch < 0) begin
      env.error($sformatf("%s: the master sent no StopReq within 2000 cycles", what));
      return;
    end
    base.wait_locks(waiting, 1, 20000);
    base.wait_locks(holder, 1, 20000);
    if (waiting.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock of socket %0d was answered %s, expected RspFaultAbort",
                what,
                socket,
                waiting.last_lock_rsp.status.name()
                ));
    if (holder.last_lock_rsp.status != RspFaultAbort)
      env.error($sformatf(
                "%s: the master's lock was answered %s, expected RspFaultAbort",
                what,
                holder.last_lock_rsp.status.name()
                ));
    base.recovery.wait_resume(epoch);
    if (!env.model.resume_time.exists(epoch)) begin
      env.error($sformatf("%s: epoch %0d did not end in Resume during the cut", what, epoch));
      return;
    end
    base.recovery.expect_abort(epoch, CauseLinkLoss, what);

    // Released by the local watchdog while the link is still cut
    while (env.vif[socket].hs_stop != '0 && env.cycle < stop_at + 2 * limit && !env.finished)
      env.wait_cycles(1);
    released_at = env.cycle;
    $display("%s: socket %0d stopped at %0d, released at %0d, local limit %0d, epoch %0d aborted",
             what, socket, stop_at, released_at, limit, epoch);
    if (env.vif[socket].hs_stop != '0) begin
      env.error($sformatf("%s: socket %0d was never released", what, socket));
      return;
    end
    if (released_at + StopSlack < stop_at + limit || released_at > stop_at + limit + ReleaseSlack)
      env.error($sformatf(
                "%s: socket %0d released %0d cycles after its stop, limit %0d",
                what,
                socket,
                released_at - stop_at,
                limit
                ));

    // The link is restored, and the socket's next Init reaches the master.
    env.wait_cycles(50);
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    env.model.link_lossy[socket] = 1'b0;
    restored_at = env.cycle;
    write_reg(socket, "TIMER_LINK", reg_reset("TIMER_LINK"));
    waited = 0;
    while (env.model.restart_cycle[socket] < restored_at && waited < 20000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    if (env.model.restart_cycle[socket] < restored_at) begin
      env.error(
          $sformatf(
          "%s: the Init of socket %0d did not reach the master within 20000 cycles", what, socket));
      return;
    end
    $display("%s: cut ended at %0d, the master took the Init of socket %0d at %0d", what,
             restored_at, socket, env.model.restart_cycle[socket]);
    env.wait_cycles(2000);
    env.keep_rx[socket] = 1'b0;
    env.model.stale_allowed[socket] = 1'b0;

    stale = env.model.stale_local_count(socket, stop_at, 1'b0, released_at, -1, what);
    if (stale == 0)
      env.error($sformatf(
                "%s: no message of another epoch than %0d reached the running socket %0d",
                what,
                first_epoch,
                socket
                ));
    expect_aborts();
    expected[socket]["STALE_LOCAL"] = stale;
    expected[socket][$sformatf("LINK_DOWN_COUNT[%0d]", cfg.master)] = 1;

    // The socket's first entry is its own replay, and its release is a later error.
    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b01;
      if (s == socket) begin
        check_log(s, CauseLinkLoss, DontCare, DontCare, NoAgent, DontCare, DontCare, DontCare,
                  what);
        irq_status[s] = 2'b11;
      end else if (s == cfg.master) begin
        check_log(s, CauseLinkLoss, epoch, DontCare, NoAgent, DontCare, 0, DontCare, what);
      end else begin
        check_log(s, CauseLinkLoss, epoch, holder_of(epoch), NoAgent, DontCare, 0, 0, what);
      end
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(env.clusters[socket][6], tb_mem_addr(RegionUncached, socket, 47, 0
                                 ), what);
  endtask

  // A lock of the master's own cluster commits with order debt while another
  // socket restarts, so the abort for that restart ends in a flush. Once the
  // socket's AbortAck has reached the master, its link is cut both ways, and
  // the master resumes at the flush watchdog without the socket's FlushAck.
  // The socket has taken no StopReq since its reset, so its local watchdog
  // releases it with no epoch of its own, and the Flush and Resume replayed to
  // it once the link is back are stale. How a copy stopped since its reset
  // counts the Abort is not fixed, so only the increase of STALE_LOCAL from the
  // release on is checked.
  task stale_flush();
    localparam int unsigned ReleaseSlack = 64;
    localparam int unsigned LinkTimeout = 4096;
    string what;
    int unsigned socket;
    int unsigned waited;
    int unsigned limit;
    int unsigned stale;
    int epoch;
    bit flush_taken;
    longint down_at;
    longint cut_at;
    longint released_at;
    logic [31:0] stale_before;
    logic [31:0] stale_after;
    logic [31:0] unexpected_before;
    logic [31:0] unexpected_after;
    tb_device device;
    tb_cluster holder;
    tb_lock lock;
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "Flush after a release since reset";
    socket = base.non_master(0);
    device = env.devices[cfg.master][0];
    holder = env.clusters[cfg.master][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    prepare();

    // Fifteen replays of 4,096 cycles keep the master's end up through the cut.
    write_reg(cfg.master, "TIMER_LINK", LinkTimeout);
    write_reg(cfg.master, "LINK_DOWN_REPLAYS", 15);
    base.recovery.expect_lock_ok(env.clusters[socket][2], tb_mem_addr(RegionUncached, socket, 48, 0
                                 ), {what, ", first lock"});

    // Order debt, and the restart before Unlock
    holder.push_locked(base.locked(
                       tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h61, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    lock = env.model.holder;
    while (env.model.rmw_open[cfg.master] == 0 && !env.finished) env.wait_cycles(1);
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
    while (lock != null && !lock.write_issued && !env.finished) env.wait_cycles(1);
    epoch = lock.epoch;
    env.reset_socket(socket, 8);
    down_at = env.cycle - 1;
    env.rx_log[socket].delete();
    env.rx_log_cycle[socket].delete();
    env.keep_rx[socket] = 1'b1;
    irq_enable[socket]  = 2'b00;

    // The socket's own end stays up through the cut as well.
    write_reg(socket, "TIMER_LINK", LinkTimeout);
    write_reg(socket, "LINK_DOWN_REPLAYS", 15);
    waited = 0;
    while (!(env.model.abort_acked.exists(
        epoch
    ) && env.model.abort_acked[epoch][socket]) && waited < 20000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (!(env.model.abort_acked.exists(epoch) && env.model.abort_acked[epoch][socket])) begin
      env.error($sformatf(
                "%s: socket %0d never answered Abort %0d after its restart", what, socket, epoch));
      return;
    end
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    cut_at = env.cycle;

    // The Flush after the abort is lost, and the flush watchdog ends the epoch.
    base.wait_locks(holder, 1, 30000);
    if (holder.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: the committed lock was answered %s", what, holder.last_lock_rsp.status.name()
                ));
    base.recovery.wait_resume(epoch);
    if (!env.model.resume_time.exists(epoch)) begin
      env.error($sformatf("%s: epoch %0d did not end in Resume during the cut", what, epoch));
      return;
    end
    if (!(env.model.flush_sent.exists(
            epoch
        ) && env.model.flush_sent[epoch][socket] &&
            env.model.flush_cycle[epoch][socket] > cut_at)) begin
      env.error($sformatf("%s: no Flush %0d left for socket %0d during the cut", what, epoch, socket
                ));
      return;
    end

    // Released by the local watchdog, with its own limit since the reset
    limit = reg_reset("TIMER_LOCAL");
    while (env.vif[socket].hs_stop != '0 && env.cycle < down_at + 2 * limit && !env.finished)
      env.wait_cycles(1);
    released_at = env.cycle;
    $display(
        "%s: socket %0d reset until %0d, cut at %0d, released at %0d, epoch %0d resumed at %0d",
        what, socket, down_at, cut_at, released_at, epoch, env.model.resume_time[epoch]);
    if (env.vif[socket].hs_stop != '0) begin
      env.error($sformatf("%s: socket %0d was never released", what, socket));
      return;
    end
    if (released_at + StopSlack < down_at + limit || released_at > down_at + limit + ReleaseSlack)
      env.error($sformatf(
                "%s: socket %0d released %0d cycles after its reset, limit %0d",
                what,
                socket,
                released_at - down_at,
                limit
                ));

    // The link is restored, and the master's next replay round reaches the socket.
    env.wait_cycles(50);
    read_reg(socket, "STALE_LOCAL", stale_before);
    read_reg(socket, "UNEXPECTED_LOCAL", unexpected_before);
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    waited = 0;
    while (!(env.model.resume_delivered.exists(
        epoch
    ) && env.model.resume_delivered[epoch][socket]) && waited < 3 * LinkTimeout &&
        !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    if (!(env.model.resume_delivered.exists(
            epoch
        ) && env.model.resume_delivered[epoch][socket])) begin
      env.error($sformatf(
                "%s: the replayed Resume %0d never reached socket %0d", what, epoch, socket));
      return;
    end
    env.wait_cycles(200);
    env.keep_rx[socket] = 1'b0;

    flush_taken = 1'b0;
    foreach (env.rx_log[socket][i])
      if (env.rx_log_cycle[socket][i] > released_at && env.rx_log[socket][i].msg.mtype == MsgFlush &&
        int'(env.rx_log[socket][i].msg.epoch) == epoch)
        flush_taken = 1'b1;
    if (!flush_taken)
      env.error($sformatf(
                "%s: no Flush %0d reached socket %0d after its release", what, epoch, socket));
    stale = env.model.stale_local_count(socket, down_at, 1'b1, released_at, released_at, what);
    read_reg(socket, "STALE_LOCAL", stale_after);
    read_reg(socket, "UNEXPECTED_LOCAL", unexpected_after);
    $display("%s: STALE_LOCAL of socket %0d went from %0d to %0d, %0d stale messages expected",
             what, socket, stale_before, stale_after, stale);
    if (stale_after - stale_before != 32'(stale))
      env.error($sformatf(
                "%s: STALE_LOCAL of socket %0d rose by %0d after its release, expected %0d",
                what,
                socket,
                stale_after - stale_before,
                stale
                ));
    if (unexpected_after != unexpected_before)
      env.error($sformatf(
                "%s: UNEXPECTED_LOCAL of socket %0d rose by %0d after its release, expected 0",
                what,
                socket,
                unexpected_after - unexpected_before
                ));

    // The restarted copy's stale and unexpected totals include the Abort.
    expect_aborts();
    ignored[socket]["STALE_LOCAL"] = 1'b1;
    ignored[socket]["UNEXPECTED_LOCAL"] = 1'b1;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      irq_mask[s]   = 2'b11;
      irq_status[s] = 2'b01;
      if (s == socket)
        check_log(s, CausePeerRestart, DontCare, DontCare, DontCare, DontCare, DontCare, DontCare, {
                  what, ", reset copy"});
      else if (s == cfg.master)
        check_log(s, CausePeerRestart, epoch, holder_of(epoch), DontCare, DontCare, 0, DontCare,
                  what);
      else check_log(s, CausePeerRestart, epoch, holder_of(epoch), NoAgent, DontCare, 0, 0, what);
    end
    check_all(what, irq_status, irq_mask);
    base.recovery.expect_lock_ok(env.clusters[socket][6], tb_mem_addr(RegionUncached, socket, 49, 0
                                 ), what);
  endtask

  function fab_req_t stale_lock(int unsigned socket, int unsigned cluster, int unsigned tenant);
    fab_req_t req;
    req = base.locked(
        tb_mem_addr(
            RegionUncached, socket, 16 + cluster, 0
        ),
        AttrUncached,
        AmoAdd,
        Size8,
        128'h1,
        '0
    );
    req.tenant = tenant_t'(tenant);
    return req;
  endfunction

  // FAR-ATOMIC STATUS
  // Status of an injected atomic by the specification's rules
  function rsp_status_e far_status(fab_req_t req, bit poisoned);
    int unsigned bytes;
    if (!cfg.far_enable) return RspUnsupported;
    if (int'(req.amo) > int'(AmoCas) || int'(req.size) > int'(Size16)) return RspError;
    bytes = 1 << int'(req.size);
    if (int'(req.addr[5:0]) % bytes != 0) return RspError;
    if (req.size == Size16 && req.amo != AmoCas) return RspUnsupported;
    if (poisoned) return RspFaultPoison;
    return RspOk;
  endfunction

  // Every status the engine can give, at every slice of every copy, in
  // numbers that differ per slice and per status
  task far_statuses();
    string what;
    int unsigned by_status[MaxSockets][rsp_status_e];
    line_addr_t poisoned_lines[$];
    logic [1:0] irq_status[MaxSockets];
    logic [1:0] irq_mask[MaxSockets];
    what = "far-atomic statuses";
    prepare();

    for (int s = 0; s < cfg.num_sockets; s++)
      for (int h = 0; h < NumHomeSlices; h++) begin
        fab_req_t requests[$];
        paddr_t   good;
        paddr_t   bad;
        tb_home   home;
        good = base.far.far_addr(s, h, 0, 8);
        bad  = base.far.far_addr(s, h, 1, 16);
        home = env.homes[s][h];
        home.far_home_write(tb_line_of(bad), env.mem.read_actual(tb_line_of(bad)), 1'b1);
        poisoned_lines.push_back(tb_line_of(bad));

        for (int i = 0; i < 2 + h + s; i++)
        requests.push_back(base.far.atomic(good, AmoAdd, Size8, operand_t'(i + 1), '0));
        for (int i = 0; i < 1 + (h + s) % 2; i++)
        requests.push_back(base.far.atomic(good + 4, AmoAdd, Size8, operand_t'(1), '0));
        requests.push_back(base.far.atomic(good, amo_op_e'(4'd12), Size4, operand_t'(1), '0));
        requests.push_back(base.far.atomic(good, AmoAdd, amo_size_e'(3'd5), operand_t'(1), '0));
        for (int i = 0; i < 1 + h % 2; i++)
        requests.push_back(base.far.atomic(good - 8, AmoAdd, Size16, operand_t'(1), '0));
        for (int i = 0; i < 1 + s; i++)
        requests.push_back(base.far.atomic(bad, AmoOr, Size4, operand_t'(i + 1), '0));

        foreach (requests[i]) begin
          rsp_status_e status;
          status = far_status(requests[i], tb_line_of(requests[i].addr) == tb_line_of(bad));
          if (!by_status[s].exists(status)) by_status[s][status] = 0;
          by_status[s][status]++;
          base.far.inject(requests[i], env.cycle + 1 + i);
        end
        expected[s][$sformatf("FAR_SLICE_COUNT[%0d]", h)] = requests.size();
      end
    base.far.wait_far_quiet(20000);
    env.wait_cycles(100);

    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int n = 0; n <= int'(RspUnsupported); n++)
      if (by_status[s].exists(rsp_status_e'(n)))
        expected[s][$sformatf("FAR_STATUS_COUNT[%0d]", n)] = by_status[s][rsp_status_e'(n)];
      check_log_empty(s, what);
      irq_status[s] = 2'b00;
      irq_mask[s]   = 2'b11;
    end
    base.far.summary();
    check_all(what, irq_status, irq_mask);

    // The home rewrites the poisoned lines so that memory ends clean.
    foreach (poisoned_lines[i]) begin
      tb_home home;
      home = env.homes[tb_socket_of(tb_line_base(poisoned_lines[i]))][
          tb_slice_of(tb_line_base(poisoned_lines[i]))];
      home.far_home_write(poisoned_lines[i], {16{$urandom}}, 1'b0);
    end
  endtask
endclass

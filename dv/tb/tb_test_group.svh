// Tests of a grouped build, with the system master's group and one relayed group
class tb_test_group;
  localparam int unsigned ReplaySlack = 64;  // link timer expiry to the replay on the wire

  tb_env  env;
  tb_cfg  cfg;
  tb_test base;

  function new(tb_test base);
    this.base = base;
    this.env  = base.env;
    this.cfg  = base.cfg;
  endfunction

  // SOCKETS OF THE TWO GROUPS
  function int unsigned master_member();  // a member of the system master's group
    return 1;
  endfunction

  function int unsigned relayed_member();  // a member of the relayed group other than the relay
    return cfg.relay + 1;
  endfunction

  function int unsigned epoch_count(int unsigned group);
    int unsigned count;
    count = 0;
    foreach (env.model.all_locks[i])
    if (env.model.all_locks[i].granted && cfg.group_of[env.model.all_locks[i].socket] == group)
      count++;
    return count;
  endfunction

  function void expect_both_groups(string what);
    for (int g = 0; g < MaxGroups; g++)
    if (epoch_count(g) == 0) env.error($sformatf("%s: no lock of group %0d was granted", what, g));
    $display("%s: %0d grants in the system master's group, %0d in the relayed group", what,
             epoch_count(0), epoch_count(1));
  endfunction

  // Every cluster gets the same lock budget, so eight sockets bring twice the
  // locks of four and the waits grow with them.
  function int unsigned scaled_to_sockets(int unsigned four_socket_cycles);
    return four_socket_cycles * cfg.num_sockets / 4;
  endfunction

  function string verdict(bit passed);
    return passed ? "pass" : "fail";
  endfunction

  function string cause_of(int epoch);
    if (epoch < 0 || !env.model.aborted.exists(epoch)) return "no abort";
    return env.model.abort_cause_of[epoch].name();
  endfunction

  function void expect_relay_faults(int unsigned at_least, string what);
    if (env.model.relay.faults < at_least)
      env.error($sformatf(
                "%s: the relay sent %0d Faults, expected at least %0d",
                what,
                env.model.relay.faults,
                at_least
                ));
  endfunction

  // With two groups every copy's local watchdog must outlast the local limit
  // plus twelve link latencies.
  task set_local_timeouts();
    int unsigned latency;
    int unsigned cycles;
    logic [31:0] rdata;
    bit error;
    latency = cfg.link_latency_max;
    foreach (cfg.link_latency_fixed[i, j])
      if (cfg.link_latency_fixed[i][j] > latency) latency = cfg.link_latency_fixed[i][j];
    cycles = env.model.local_limit_of_master() + 12 * latency + 1;
    for (int s = 0; s < cfg.num_sockets; s++)
      base.recovery.apb_access(s, 1'b1, RegTimerLocal, 32'(cycles), rdata, error);
    $display("local watchdog set to %0d cycles on every copy%s", cycles,
             error ? ", refused without the register file" : "");
  endtask

  // A LOCK FROM EACH GROUP
  // Each socket in turn, the relayed member first, to a line of its own
  task group_lock();
    int unsigned order[4];
    order = '{relayed_member(), master_member(), cfg.relay, cfg.master};
    base.recovery.prepare();
    foreach (order[i])
      base.recovery.expect_lock_ok(env.clusters[order[i]][2+i], tb_mem_addr(
                                   RegionUncached, order[i], 20 + i, 8), $sformatf(
                                   "lock from socket %0d", order[i]));
    if (env.model.relay.forwarded == 0) env.error("the relay sent nothing on to its members");
  endtask

  // CONTENTION ACROSS THE GROUPS
  task group_contention();
    env.wait_cycles(1200);
    base.random_traffic(0, 2);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(cfg.max_cycles);
    env.set_traffic(1'b0);
    expect_both_groups("contention");
  endtask

  // STUCK AGENT IN THE RELAYED GROUP
  // Two home slices of the relayed member never acknowledge the stop. The
  // relay's AbortAck and the system master's error log name that member.
  task group_stuck();
    int unsigned victim;
    int unsigned expected;
    tb_cluster requester;
    rsp_status_e status;
    int epoch;
    string what;
    lock_msg_t answer;
    logic [31:0] info;
    bit error;
    int unsigned errors_before;
    errors_before = env.errors;
    info = '0;
    victim = relayed_member();
    expected = AgentHomeBase + 1;
    requester = env.clusters[master_member()][3];
    what = "stuck home slice in the relayed group";
    base.recovery.prepare();
    env.homes[victim][3].refuse_stop = 1'b1;
    env.homes[victim][1].refuse_stop = 1'b1;
    env.wait_cycles(300);

    base.recovery.run_lock(
        requester, base.locked(
        tb_mem_addr(RegionUncached, requester.socket, 2, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0
        ), 30000, status, epoch);
    if (status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort", what, status.name()));
    base.recovery.expect_abort(epoch, CauseStopTimeout, what);
    if (epoch >= 0) begin
      base.recovery.wait_resume(epoch);
      if (!(env.model.abort_ack_msg.exists(
              epoch
          ) && env.model.abort_ack_msg[epoch].exists(
              cfg.relay
          ))) begin
        env.error($sformatf("%s: the relay sent no AbortAck(%0d)", what, epoch));
      end else begin
        answer = env.model.abort_ack_msg[epoch][cfg.relay];
        if (!answer.stuck_valid || int'(msg_stuck_socket(
                answer
            )) != victim || answer.stuck_agent != agent_t'(expected))
          env.error($sformatf(
                    "%s: the relay's AbortAck(%0d) names agent %0d of socket %0d (valid %0b), expected agent %0d of socket %0d",
                    what,
                    epoch,
                    answer.stuck_agent,
                    msg_stuck_socket(
                        answer
                    ),
                    answer.stuck_valid,
                    expected,
                    victim
                    ));
      end
      base.recovery.expect_resumed(epoch, what);
    end
    base.recovery.expect_logged(cfg.master, CauseStopTimeout, epoch, expected, what);
    base.recovery.apb_access(cfg.master, 1'b0, RegErrInfo, '0, info, error);
    if (!error && int'(info[6:4]) != victim)
      env.error($sformatf(
                "%s: the system master logged socket %0d, expected %0d", what, info[6:4], victim));

    for (int h = 0; h < NumHomeSlices; h++) env.homes[victim][h].refuse_stop = 1'b0;
    env.wait_cycles(500);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 3, 0),
                                 what);
    $display(
        "FIGURE use case 6 stuck home slices of socket %0d at %0d sockets: %s, logged socket %0d agent %0d (expected CauseStopTimeout, socket %0d agent %0d, then a lock RspOk): %s",
        victim, cfg.num_sockets, cause_of(epoch), info[6:4], info[28:24], victim, expected,
        verdict(env.errors == errors_before));
  endtask

  // LOST MESSAGE
  // One message lost on the relayed member's link or on the link between the
  // group masters, downward or, with +fault_up, upward
  task group_loss(bit member_link);
    int unsigned type_code;
    int unsigned lower;
    int unsigned upper;
    int unsigned errors_before;
    tb_link link;
    string fault;
    errors_before = env.errors;
    if (!$value$plusargs("fault_type=%d", type_code)) type_code = MsgStopReq;
    lower = member_link ? relayed_member() : cfg.relay;
    upper = member_link ? cfg.relay : cfg.master;
    cfg.fault_enable = 1'b1;
    cfg.fault_type = msg_type_e'(type_code);
    cfg.fault_duplicate = $test$plusargs("fault_dup");
    cfg.fault_source = $test$plusargs("fault_up") ? lower : upper;
    cfg.fault_destination = $test$plusargs("fault_up") ? upper : lower;
    env.wait_cycles(1200);
    cfg.active_clusters = 4;
    base.random_traffic(60, 3);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(scaled_to_sockets(120000));
    env.set_traffic(1'b0);
    base.recovery.check_link_fault();
    if (member_link && !cfg.fault_duplicate && cfg.fault_type != MsgLockReq)
      expect_relay_faults(1, "loss on the member's link");
    expect_both_groups("loss");
    link  = env.links[cfg.fault_source][cfg.fault_destination];
    fault = "lost";
    if (cfg.fault_duplicate) fault = "repeated";
    $display(
        "FIGURE use case 6 %s %s from socket %0d to %0d at %0d sockets: epoch %0d %s, %0d Faults from the relay (expected the replay's abort rule, then a lock RspOk): %s",
        fault, cfg.fault_type.name(), cfg.fault_source, cfg.fault_destination, cfg.num_sockets,
        link.fault_epoch, link.dropped + link.duplicated == 0 ? "not faulted" : cause_of(
        int'(link.fault_epoch)), env.model.relay.faults, verdict(env.errors == errors_before));
  endtask

  // RESTART
  // One copy is reset in mid-traffic while a lock of the relayed member is
  // held or waiting.
  task group_reset(int unsigned target);
    tb_cluster   requester;
    int unsigned errors_before;
    int unsigned aborts_before;
    errors_before = env.errors;
    aborts_before = env.model.aborted.num();
    env.wait_cycles(1200);
    cfg.active_clusters = 6;
    base.random_traffic(80, 4);
    base.dma_budget(20);
    env.set_traffic(1'b1);
    requester = env.clusters[relayed_member()][0];
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, requester.socket, 5, 0), AttrUncached, AmoAdd, Size8, 128'h1, '0
        ));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    env.wait_cycles(5);
    env.reset_socket(target, 8);
    env.clusters[target][14].push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, target, 6, 0), AttrUncached, AmoAdd, Size4, 128'h2, '0));
    env.wait_cycles(6000);
    base.wait_lock_budgets(scaled_to_sockets(100000));
    env.set_traffic(1'b0);
    if (target == relayed_member()) expect_relay_faults(1, "restart of the relayed member");
    base.recovery.expect_lock_ok(env.clusters[relayed_member()][13], tb_mem_addr(
                                 RegionUncached, relayed_member(), 7, 0), "after the restart");
    base.recovery.expect_lock_ok(env.clusters[master_member()][13], tb_mem_addr(
                                 RegionUncached, master_member(), 7, 0), "after the restart");
    $display(
        "FIGURE use case 6 restart of socket %0d at %0d sockets: %0d aborts, %0d Faults from the relay, %0d locks ok (expected every stop ended in Resume, then a lock RspOk in each group): %s",
        target, cfg.num_sockets, env.model.aborted.num() - aborts_before, env.model.relay.faults,
        env.model.locks_ok, verdict(env.errors == errors_before));
  endtask

  // CREDITS BETWEEN THE GROUP MASTERS
  // Acknowledgements from the relay are lost until the system master's window
  // toward it holds back the Resume broadcast after an Unlock. The Resume to
  // the master's own group must not wait for it.
  task group_credits();
    tb_cluster requester;
    int starved_epoch;
    requester = env.clusters[relayed_member()][3];
    starved_epoch = -1;
    env.wait_cycles(1200);
    cfg.ack_drop_source = cfg.relay;
    cfg.ack_drop_destination = cfg.master;
    cfg.ack_drop = 1'b1;
    for (int i = 0; i < 6 && starved_epoch < 0; i++) begin
      requester.push_locked(base.locked(
                            tb_mem_addr(
                                RegionUncached, requester.socket, 3, 8 * i
                            ),
                            AttrUncached,
                            AmoAdd,
                            Size8,
                            128'h40 + i,
                            '0
                            ));
      while (requester.locks_done < i + 1 && !env.finished) begin
        int epoch;
        epoch = env.model.open_epoch;
        env.wait_cycles(1);
        if (starved_epoch < 0 && epoch >= 0 && env.model.unlock_cycle.exists(
                epoch
            ) && !(env.model.resume_sent.exists(
                epoch
            ) && env.model.resume_sent[epoch][cfg.relay]) &&
                env.cycle - env.model.unlock_cycle[epoch] > 64) begin
          starved_epoch = epoch;
          cfg.ack_drop  = 1'b0;
        end
      end
    end
    cfg.ack_drop = 1'b0;
    env.wait_cycles(3000);

    if (starved_epoch < 0) begin
      env.error("Resume to the relay was never held back by credits");
      return;
    end
    if (!(env.model.resume_sent.exists(
            starved_epoch
        ) && env.model.resume_sent[starved_epoch][cfg.relay]))
      env.error($sformatf(
                "Resume %0d never reached the relay after acknowledgements resumed", starved_epoch
                ));
    if (!(env.model.resume_delivered.exists(
            starved_epoch
        ) && env.model.resume_delivered[starved_epoch][relayed_member()]))
      env.error(
          $sformatf(
          "Resume %0d never reached socket %0d through the relay", starved_epoch, relayed_member()
          ));
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (!cfg.is_child(d) || d == cfg.relay) continue;
      if (!(env.model.resume_cycle.exists(
              starved_epoch
          ) && env.model.resume_cycle[starved_epoch][d] != 0))
        env.error($sformatf("Resume %0d never left for socket %0d", starved_epoch, d));
      else if (env.model.resume_cycle[starved_epoch][d] - env.model.unlock_cycle[starved_epoch] > 64)
        env.error($sformatf(
                  "Resume %0d to socket %0d waited %0d cycles behind the starved link",
                  starved_epoch,
                  d,
                  env.model.resume_cycle[starved_epoch][d] - env.model.unlock_cycle[starved_epoch]
                  ));
    end
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 4, 0),
                                 "after the starved Resume");
  endtask

  // LINK TIMEOUT OF A RELAY
  // The relay's link timeout register is set above the system master's stop
  // watchdog, and the relay's StopReq to its member is lost. The relay must
  // replay it after the system master's link timeout, which StopReq carries,
  // so the epoch aborts on the relay's Fault and not on the stop watchdog.
  task group_link_timeout();
    int unsigned member;
    int unsigned relay_timeout;
    int unsigned in_use;
    int unsigned errors_before;
    tb_cluster requester;
    tb_link lost_link;
    rsp_status_e status;
    int epoch;
    longint lost_at;
    longint replayed_at;
    int unsigned replays_before;
    int unsigned waited;
    logic [31:0] info;
    bit error;
    string what;
    errors_before = env.errors;
    member = relayed_member();
    requester = env.clusters[master_member()][6];
    lost_link = env.links[cfg.relay][member];
    what = "StopReq lost behind the relay's longer link timeout";
    base.recovery.prepare();
    relay_timeout = 2 * cfg.stop_timeout;
    base.regs.write_reg(cfg.relay, "TIMER_LINK", relay_timeout);
    cfg.fault_enable = 1'b1;
    cfg.fault_type = MsgStopReq;
    cfg.fault_source = cfg.relay;
    cfg.fault_destination = member;
    cfg.fault_occurrence = 1;
    env.wait_cycles(200);

    requester.push_locked(base.locked(
                          tb_mem_addr(
                              RegionUncached, requester.socket, 2, 0
                          ),
                          AttrUncached,
                          AmoAdd,
                          Size8,
                          128'h21,
                          '0
                          ));
    lost_at = -1;
    replayed_at = -1;
    replays_before = env.model.replays_on_link[cfg.relay][member];
    waited = 0;
    while (replayed_at < 0 && waited < 3 * relay_timeout && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      if (lost_at < 0 && lost_link.dropped != 0) lost_at = env.cycle;
      if (lost_at >= 0 && env.model.replays_on_link[cfg.relay][member] != replays_before)
        replayed_at = env.cycle;
    end
    base.wait_locks(requester, 1, 40000);
    status = requester.last_lock_rsp.status;
    epoch  = int'(lost_link.fault_epoch);
    if (lost_at < 0) begin
      env.error($sformatf("%s: no StopReq left the relay for socket %0d", what, member));
      return;
    end

    in_use = env.model.link_timeout_in_use(cfg.relay, epoch);
    if (replayed_at < 0) env.error($sformatf("%s: the relay never replayed it", what));
    else if (replayed_at > lost_at + in_use + ReplaySlack)
      env.error($sformatf(
                "%s: replayed %0d cycles after it was lost, above the link timeout in use of %0d",
                what,
                replayed_at - lost_at,
                in_use
                ));
    if (status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort", what, status.name()));
    base.recovery.expect_abort(epoch, CauseLinkLoss, what);
    expect_relay_faults(1, what);
    base.recovery.expect_resumed(epoch, what);
    base.recovery.expect_logged(cfg.master, CauseLinkLoss, epoch, -1, what);
    base.recovery.apb_access(cfg.master, 1'b0, RegErrInfo, '0, info, error);
    if (!error && int'(info[6:4]) != member)
      env.error($sformatf(
                "%s: the system master logged socket %0d, expected %0d", what, info[6:4], member));
    $display(
        "FIGURE link timeout of a relay at %0d against %0d: StopReq to socket %0d replayed after %0d cycles, epoch %0d %s (expected within %0d + %0d cycles, CauseLinkLoss): %s",
        relay_timeout, env.model.timer[cfg.master]["TIMER_LINK"], member,
        replayed_at < 0 ? -1 : replayed_at - lost_at, epoch, cause_of(epoch), in_use, ReplaySlack,
        verdict(env.errors == errors_before));

    cfg.fault_enable = 1'b0;
    base.recovery.expect_lock_ok(env.clusters[member][6], tb_mem_addr(RegionUncached, member, 3, 0),
                                 "after the replayed StopReq");
  endtask

  // EIGHT SOCKETS
  // Use case 1 from a member of the relayed group, every link at 100 cycles.
  // Its path crosses two links each way, hence 12 link latencies plus 200.
  task group8_latency();
    tb_cluster requester;
    longint accepted;
    longint latency;
    int unsigned done;
    int unsigned limit;
    string kind;
    requester = env.clusters[relayed_member()][5];
    limit = 12 * 100 + 200;
    env.wait_cycles(2000);
    for (int i = 0; i < 2; i++) begin
      done = requester.locks_done;
      kind = i == 0 ? "single-line" : "split-line";
      requester.push_locked(base.locked(
                            tb_mem_addr(
                                RegionUncached, requester.socket, 3 + i, i == 0 ? 16 : 60
                            ),
                            AttrUncached,
                            AmoAdd,
                            Size8,
                            128'd7 + i,
                            '0
                            ));
      while (!(requester.outstanding.num() != 0 && requester.req_q.size() == 0) && !env.finished)
      env.wait_cycles(1);
      accepted = requester.last_accept_cycle;
      base.wait_locks(requester, done + 1, 12000);
      env.wait_cycles(2000);
      latency = base.release_latency(accepted);
      $display(
          "FIGURE use case 1 %s lock from socket %0d at %0d sockets, links 100 cycles: %0d cycles (limit 12 x 100 + 200 = %0d): %s",
          kind, requester.socket, cfg.num_sockets, latency, limit, verdict(
          latency >= 0 && latency <= limit));
      if (latency < 0 || latency > limit)
        env.error(
            $sformatf(
            "lock from socket %0d took %0d cycles, above %0d", requester.socket, latency, limit));
    end
  endtask

  // Use case 2 with every requester of both groups asking again as soon as it
  // is answered and every tenant eligible, measured as the four-socket
  // fairness test measures it
  task group8_saturate();
    int unsigned locks_per_cluster;
    int unsigned requesters;
    int unsigned bound;
    longint started;
    longint quiesced;
    real mean_waiting;
    bit saturated;
    locks_per_cluster = 4;
    void'($value$plusargs("locks=%d", locks_per_cluster));
    requesters = cfg.num_sockets * NumClusters;
    bound = env.model.grant_bound;
    env.wait_cycles(1200);
    started = env.cycle;
    base.random_traffic(0, locks_per_cluster);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(cfg.max_cycles);
    env.set_traffic(1'b0);
    expect_both_groups("saturation");

    quiesced = 0;
    foreach (env.model.quiesced[t]) quiesced += env.model.quiesced[t];
    mean_waiting = env.model.grants_measured == 0 ? 0.0 :
        real'(env.model.waiting_at_grant_sum) / real'(env.model.grants_measured);
    saturated = mean_waiting >= 0.75 * real'(requesters);
    $display(
        "saturation: requesters %0d, grants %0d, worst wait %0d tenures, bound %0d, mean waiting at grant %0.1f, quiesced %0.1f%% of %0d cycles",
        requesters, env.model.grants_measured, env.model.worst_wait_tenures, bound, mean_waiting,
        100.0 * real'(quiesced) / real'(env.cycle - started), env.cycle - started);
    $display(
        "FIGURE use case 2 worst wait at %0d sockets: %0d tenures (limit %0d), %0d grants to %0d requesters, %0.1f waiting at a grant on average (at least %0.1f): %s",
        cfg.num_sockets, env.model.worst_wait_tenures, bound, env.model.grants_measured,
        requesters, mean_waiting, 0.75 * real'(requesters), verdict(
        env.model.worst_wait_tenures <= bound && saturated));
    if (env.model.grants_measured < requesters * locks_per_cluster)
      env.error($sformatf(
                "only %0d of %0d locks were granted",
                env.model.grants_measured,
                requesters * locks_per_cluster
                ));
    if (env.model.worst_wait_tenures > bound)
      env.error($sformatf(
                "worst wait of %0d tenures is above %0d", env.model.worst_wait_tenures, bound));
    if (!saturated)
      env.error($sformatf(
                "only %0.1f requests waited at a grant on average, not saturated", mean_waiting));
  endtask

  // Use case 2 weighted shares, run by the four-socket test on all 128
  // requesters
  task group8_share();
    base.regs.weighted_share();
    $display(
        "FIGURE use case 2 weighted shares at %0d sockets: worst error %0.2f%% of the programmed share (limit 5%%): %s",
        cfg.num_sockets, base.regs.share_error_worst, verdict(base.regs.share_error_worst <= 5.0));
  endtask

  // Use case 3 with the aggressor in the relayed group and the victim in the
  // system master's
  task group8_isolation();
    base.regs.isolation(relayed_member(), master_member());
    $display(
        "FIGURE use case 3 victim of socket %0d beside an aggressor of socket %0d at %0d sockets: %0.2f%% of alone on a 1%% budget (limit 97%%), %0.2f%% with no budget (below 97%%): %s",
        master_member(), relayed_member(), cfg.num_sockets, base.regs.isolation_budgeted,
        base.regs.isolation_unbudgeted, verdict(
        base.regs.isolation_budgeted >= 97.0 && base.regs.isolation_unbudgeted < 97.0));
    $display(
        "FIGURE use case 3 trapped split locks at %0d sockets: %0.2f%% of alone, %0d tenures (limit 97%%, 0 tenures): %s",
        cfg.num_sockets, base.regs.isolation_trapped, base.regs.isolation_trapped_tenures, verdict(
        base.regs.isolation_trapped >= 97.0 && base.regs.isolation_trapped_tenures == 0));
  endtask

  task run_test();
    if (!cfg.grouped) begin
      env.error($sformatf("%s needs a grouped build", cfg.test_name));
      return;
    end
    set_local_timeouts();
    case (cfg.test_name)
      "group_lock": group_lock();
      "group_contention": group_contention();
      "group_stuck": group_stuck();
      "group_loss_member": group_loss(1'b1);
      "group_loss_masters": group_loss(1'b0);
      "group_reset_member": group_reset(relayed_member());
      "group_reset_relay": group_reset(cfg.relay);
      "group_reset_master": group_reset(cfg.master);
      "group_credits": group_credits();
      "group_link_timeout": group_link_timeout();
      "group8_latency": group8_latency();
      "group8_saturate": group8_saturate();
      "group8_share": group8_share();
      "group8_isolation": group8_isolation();
      default: env.error($sformatf("unknown test %s", cfg.test_name));
    endcase
  endtask

  function void configure();
    case (cfg.test_name)
      "group_contention": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.lock_permille = 500;
        cfg.lock_mmio = 1'b0;
        cfg.max_cycles = 200000;
      end
      "group8_saturate", "group8_share": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.lock_permille = 1000;
        cfg.lock_mmio = 1'b0;
        cfg.lock_tenants = cfg.test_name == "group8_share" ? 4 : NumTenants;
        cfg.max_cycles = 400000;
      end
      "group8_isolation": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.max_cycles = 400000;
      end
      "group_loss_member", "group_loss_masters", "group_reset_member", "group_reset_relay",
          "group_reset_master": begin
        cfg.lock_permille = 20;
        cfg.dma_permille = 10;
        cfg.max_cycles = scaled_to_sockets(200000);
      end
      "group_stuck", "group_lock", "group_credits", "group_link_timeout": cfg.max_cycles = 80000;
      "group8_latency": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 100;
        cfg.fabric_latency_min = 1;
        cfg.fabric_latency_max = 1;
        cfg.home_latency_min = 16;
        cfg.home_latency_max = 16;
        cfg.device_latency_min = 16;
        cfg.device_latency_max = 16;
        cfg.ready_pct = 100;
        cfg.valid_gap_pct = 0;
        cfg.scrub_permille = 0;
        cfg.stop_ack_delay_max = 0;
        cfg.max_cycles = 40000;
      end
      default: ;
    endcase
    // With 128 requesters the two-bank arbiter bounds a wait at 128 tenures,
    // and it ranks the heads of its banks by their wait, not their age.
    if (cfg.num_sockets > MaxGroupSockets) begin
      cfg.active_sockets_mask = (1 << cfg.num_sockets) - 1;
      env.model.grant_bound = 2 * FairnessTenures;
      env.model.check_age = 1'b0;
    end
  endfunction
endclass

// Tests of a grouped build, with the system master's group and one relayed group
class tb_test_group;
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
    if (!error && int'(info[5:4]) != victim)
      env.error($sformatf(
                "%s: the system master logged socket %0d, expected %0d", what, info[5:4], victim));

    for (int h = 0; h < NumHomeSlices; h++) env.homes[victim][h].refuse_stop = 1'b0;
    env.wait_cycles(500);
    base.recovery.expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 3, 0),
                                 what);
  endtask

  // LOST MESSAGE
  // One message lost on the relayed member's link or on the link between the
  // group masters, downward or, with +fault_up, upward
  task group_loss(bit member_link);
    int unsigned type_code;
    int unsigned lower;
    int unsigned upper;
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
    base.wait_lock_budgets(120000);
    env.set_traffic(1'b0);
    base.recovery.check_link_fault();
    if (member_link && !cfg.fault_duplicate && cfg.fault_type != MsgLockReq)
      expect_relay_faults(1, "loss on the member's link");
    expect_both_groups("loss");
  endtask

  // RESTART
  // One copy is reset in mid-traffic while a lock of the relayed member is
  // held or waiting.
  task group_reset(int unsigned target);
    tb_cluster requester;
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
    base.wait_lock_budgets(100000);
    env.set_traffic(1'b0);
    if (target == relayed_member()) expect_relay_faults(1, "restart of the relayed member");
    base.recovery.expect_lock_ok(env.clusters[relayed_member()][13], tb_mem_addr(
                                 RegionUncached, relayed_member(), 7, 0), "after the restart");
    base.recovery.expect_lock_ok(env.clusters[master_member()][13], tb_mem_addr(
                                 RegionUncached, master_member(), 7, 0), "after the restart");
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

  // EIGHT SOCKETS
  // Use case 1 from a member of the relayed group, every link at 100 cycles.
  // Its path crosses two links each way, hence 12 link latencies plus 200.
  task group8_latency();
    tb_cluster requester;
    longint accepted;
    longint latency;
    int unsigned done;
    int unsigned limit;
    requester = env.clusters[relayed_member()][5];
    limit = 12 * 100 + 200;
    env.wait_cycles(2000);
    for (int i = 0; i < 2; i++) begin
      done = requester.locks_done;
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
      $display("latency %s from socket %0d: %0d cycles (limit 12 x 100 + 200 = %0d)",
               i == 0 ? "single-line" : "split-line", requester.socket, latency, limit);
      if (latency < 0 || latency > limit)
        env.error(
            $sformatf(
            "lock from socket %0d took %0d cycles, above %0d", requester.socket, latency, limit));
    end
  endtask

  // Every requester of both groups keeps locks outstanding.
  task group8_saturate();
    env.wait_cycles(1200);
    base.random_traffic(0, 4);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(cfg.max_cycles);
    env.set_traffic(1'b0);
    expect_both_groups("saturation");
    $display("saturation: longest wait %0d tenures", env.model.worst_wait_tenures);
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
      "group8_latency": group8_latency();
      "group8_saturate": group8_saturate();
      default: env.error($sformatf("unknown test %s", cfg.test_name));
    endcase
  endtask

  function void configure();
    case (cfg.test_name)
      "group_contention", "group8_saturate": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.lock_permille = 500;
        cfg.lock_mmio = 1'b0;
        cfg.max_cycles = 200000;
      end
      "group_loss_member", "group_loss_masters", "group_reset_member", "group_reset_relay",
          "group_reset_master": begin
        cfg.lock_permille = 20;
        cfg.dma_permille = 10;
        cfg.max_cycles = 200000;
      end
      "group_stuck", "group_lock", "group_credits": cfg.max_cycles = 80000;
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

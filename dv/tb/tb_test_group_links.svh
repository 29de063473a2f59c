// Link state after a fault-free power-up and the relay's LockReq window
class tb_test_group_links;
  localparam int unsigned PowerUpCycles = 300;
  localparam int unsigned BurstLimit = 60000;

  tb_env  env;
  tb_cfg  cfg;
  tb_test base;

  function new(tb_test base);
    this.base = base;
    this.env  = base.env;
    this.cfg  = base.cfg;
  endfunction

  static task run(tb_test base);
    tb_test_group_links test;
    test = new(base);
    if (!base.cfg.grouped) begin
      base.env.error($sformatf("%s needs a grouped build", base.cfg.test_name));
      return;
    end
    case (base.cfg.test_name)
      "group_power_up": test.power_up();
      "group_lockreq_window": test.lockreq_window();
      default: base.env.error($sformatf("unknown test %s", base.cfg.test_name));
    endcase
  endtask

  // LINK LATENCIES
  // One latency per link, the same both ways. Links that cross the groups
  // take the longer range.
  static function void set_latencies(tb_cfg cfg, int unsigned inside_min, int unsigned inside_max,
                                     int unsigned across_min, int unsigned across_max);
    int unsigned latency;
    for (int a = 0; a < cfg.num_sockets; a++)
    for (int b = a + 1; b < cfg.num_sockets; b++) begin
      if (cfg.in_group_of(a, b)) latency = $urandom_range(inside_max, inside_min);
      else latency = $urandom_range(across_max, across_min);
      cfg.link_latency_fixed[a][b] = latency;
      cfg.link_latency_fixed[b][a] = latency;
    end
  endfunction

  static function void configure(tb_test base);
    tb_cfg cfg;
    cfg = base.cfg;
    case (cfg.test_name)
      "group_power_up": begin
        set_latencies(cfg, 2, 3, 13, 17);
        base.env.keep_rx[cfg.relay] = 1'b1;
        cfg.max_cycles = 20000;
      end
      "group_lockreq_window": begin
        set_latencies(cfg, 2, 3, 2, 3);
        cfg.valid_gap_pct = 0;
        cfg.max_cycles = 120000;
      end
      default: ;
    endcase
  endfunction

  // POWER-UP WITHOUT A FAULT
  // The relay answers its members' Init and brings their links up, then takes
  // the system master's Init and starts every member link over. No link went
  // down, so nothing may be counted or raised.
  task power_up();
    longint start;
    longint master_init;
    longint answered;
    int index;
    logic [31:0] value;
    int unsigned errors_before;
    start = env.cycle;
    errors_before = env.errors;
    fork
      base.group_cex.watch();
    join_none
    base.group.set_local_timeouts();
    while (env.cycle < start + PowerUpCycles && !env.finished) env.wait_cycles(1);

    // STIMULUS REACHED
    master_init = base.group_cex.delivered_at(cfg.relay, cfg.master, MsgInit, start);
    if (master_init < 0) env.error("the system master's Init never reached the relay");
    for (int m = 0; m < cfg.num_sockets && master_init >= 0; m++) begin
      if (!cfg.relayed_member(m)) continue;
      answered = base.group_cex.delivered_at(cfg.relay, m, MsgInitAck, start);
      if (answered < 0 || answered >= master_init)
        env.error($sformatf(
                  "the link from the relay to socket %0d was not up before the system master's Init reached the relay",
                  m
                  ));
      index = base.group_cex.find_sent(cfg.relay, m, MsgInit, master_init);
      if (index < 0)
        env.error(
            $sformatf(
            "the relay did not start its link to socket %0d over after the system master's Init", m
            ));
    end

    // REGISTERS OF EVERY COPY
    for (int s = 0; s < cfg.num_sockets; s++) begin
      base.regs.read_reg(s, "IRQ_STATUS", value);
      if (value != '0)
        env.error($sformatf(
                  "IRQ_STATUS of socket %0d reads %0h after a fault-free power-up", s, value));
      for (int n = 0; n < MaxGroupSockets; n++) begin
        base.regs.read_reg(s, $sformatf("LINK_DOWN_COUNT[%0d]", n), value);
        if (value != '0)
          env.error($sformatf(
                    "LINK_DOWN_COUNT[%0d] of socket %0d reads %0d after a fault-free power-up",
                    n,
                    s,
                    value
                    ));
      end
    end
    $display(
        "FIGURE power-up of two groups at %0d sockets: system master's Init at the relay in cycle %0d, IRQ_STATUS and LINK_DOWN_COUNT read on every copy (expected 0): %s",
        cfg.num_sockets, master_init - start, base.group.verdict(env.errors == errors_before));
  endtask

  // LOCKREQ BURST INTO THE RELAY
  // Every requester of the relayed group, or of both groups with
  // +all_requesters, offers one lock in the same cycle. The relay's window
  // toward the system master is checked by the reference model.
  task lockreq_window();
    tb_cluster clusters[$];
    int unsigned relayed;
    int unsigned errors_before;
    int unsigned waited;
    bit pending;
    bit all;
    longint offered;
    errors_before = env.errors;
    all = $test$plusargs("all_requesters");
    base.group.set_local_timeouts();
    env.wait_cycles(1200);

    relayed = 0;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (!all && cfg.group_of[s] != cfg.group_of[cfg.relay]) continue;
      for (int c = 0; c < NumClusters; c++) begin
        clusters.push_back(env.clusters[s][c]);
        env.clusters[s][c].push_locked(
            base.locked(
            tb_mem_addr(RegionUncached, s, 32 + c, 8), AttrUncached, AmoAdd, Size8, 128'h1, '0));
      end
      if (cfg.group_of[s] == cfg.group_of[cfg.relay]) relayed += NumClusters;
    end

    waited = 0;
    do begin
      env.wait_cycles(16);
      waited += 16;
      pending = 1'b0;
      foreach (clusters[i]) if (clusters[i].locks_done == 0) pending = 1'b1;
    end while (pending && waited < BurstLimit && !env.finished);

    // One offer cycle for the whole burst
    offered = env.lock_offered[clusters[0].socket][clusters[0].index];
    foreach (clusters[i]) begin
      if (clusters[i].locks_done == 0) begin
        env.error($sformatf(
                  "the lock of cluster %0d.%0d was not answered within %0d cycles",
                  clusters[i].socket,
                  clusters[i].index,
                  BurstLimit
                  ));
        continue;
      end
      if (clusters[i].last_lock_rsp.status != RspOk)
        env.error($sformatf(
                  "the lock of cluster %0d.%0d was answered %s",
                  clusters[i].socket,
                  clusters[i].index,
                  clusters[i].last_lock_rsp.status.name()
                  ));
      if (env.lock_offered[clusters[i].socket][clusters[i].index] != offered)
        env.error($sformatf(
                  "cluster %0d.%0d first offered its lock in cycle %0d, the burst in %0d",
                  clusters[i].socket,
                  clusters[i].index,
                  env.lock_offered[clusters[i].socket][clusters[i].index],
                  offered
                  ));
    end
    if (env.model.relay.up_lockreqs < relayed)
      env.error($sformatf(
                "the relay sent %0d LockReq to the system master, expected at least %0d",
                env.model.relay.up_lockreqs,
                relayed
                ));
    $display(
        "FIGURE LockReq burst of %0d requesters at %0d sockets: %0d LockReq sent up by the relay, at most %0d of %0d credits unacknowledged at a LockReq (limit %0d): %s",
        clusters.size(), cfg.num_sockets, env.model.relay.up_lockreqs,
        env.model.relay.up_window_worst, ReplayDepth, ReplayDepth - RelayKeptCredits,
        base.group.verdict(env.errors == errors_before));
  endtask
endclass

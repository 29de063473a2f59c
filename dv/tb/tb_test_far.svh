// Top-level tests of the far-atomics engines
class tb_test_far;
  tb_env env;
  tb_cfg cfg;
  int unsigned next_key[MaxSockets][NumHomeSlices];

  localparam int unsigned FarLineBase = 8192;  // above the DMA buffers
  localparam int unsigned NumDirectKeys = 1024;  // root-port nodes, which issue no atomics

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    foreach (next_key[s, h]) next_key[s][h] = 0;
  endfunction

  function int unsigned non_master(int unsigned pick);
    return (cfg.master + 1 + pick % (cfg.num_sockets - 1)) % cfg.num_sockets;
  endfunction

  // A line homed on the given socket and slice
  function paddr_t far_addr(int unsigned socket, int unsigned slice, int unsigned index,
                            int unsigned offset);
    return
        tb_mem_addr(RegionCacheable, socket, FarLineBase + index * NumHomeSlices + slice, offset);
  endfunction

  function fab_req_t atomic(paddr_t addr, amo_op_e amo, amo_size_e size, operand_t operand,
                            operand_t compare);
    fab_req_t req;
    req = '0;
    req.op = OpAtomic;
    req.attr = AttrWriteBack;
    req.addr = addr;
    req.amo = amo;
    req.size = size;
    req.operand = operand;
    req.compare = compare;
    req.tenant = tenant_t'($urandom);
    return req;
  endfunction

  // An atomic placed at its home with a root-port requester and a free tag
  function void inject(fab_req_t req, longint when = 0);
    int unsigned socket;
    int unsigned slice;
    socket = tb_socket_of(req.addr);
    slice  = tb_slice_of(req.addr);
    for (int i = 0; i < NumDirectKeys; i++) begin
      int unsigned key;
      key = (next_key[socket][slice] + i) % NumDirectKeys;
      req.src = node_of(socket_t'(key % 16 / 4), AgentRootPortBase + key % 4);
      req.tag = tag_t'(key / 16);
      if (env.far_direct[socket][slice].exists(tb_far_ref::key_of(req.src, req.tag))) continue;
      next_key[socket][slice] = (key + 1) % NumDirectKeys;
      if (when <= env.cycle) when = env.cycle + 1;
      env.far_inject(socket, slice, req, when);
      return;
    end
    env.error("no free tag for an injected far atomic");
  endfunction

  task issue(tb_cluster cluster, fab_req_t req);
    while (!cluster.issue(TxnAtomic, req) && !env.finished) env.wait_cycles(1);
  endtask

  function operand_t random_operand();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function fab_req_t random_atomic(paddr_t line_base);
    int unsigned size_log;
    int unsigned bytes;
    fab_req_t req;
    size_log = $urandom_range(4);
    bytes = 1 << size_log;
    req = atomic(
        line_base + paddr_t'(($urandom_range(
            63
        ) / bytes) * bytes),
        amo_op_e'($urandom_range(
            9
        )),
        amo_size_e'(size_log),
        random_operand(),
        random_operand()
    );
    if (size_log == 4) req.amo = AmoCas;
    return req;
  endfunction

  function void edge_values(int unsigned bytes, ref operand_t values[$]);
    operand_t mask;
    mask = tb_far_ref::size_mask(bytes);
    values.delete();
    values.push_back('0);
    values.push_back(operand_t'(1));
    values.push_back(mask);
    values.push_back(mask >> 1);
    values.push_back((mask >> 1) + 1);
    values.push_back(random_operand() & mask);
  endfunction

  function operand_t dirty(operand_t value, int unsigned bytes);
    return value | (random_operand() & ~tb_far_ref::size_mask(bytes));
  endfunction

  task wait_far_quiet(int unsigned limit);
    int unsigned waited;
    bit quiet;
    waited = 0;
    do begin
      quiet = 1'b1;
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int h = 0; h < NumHomeSlices; h++)
      if (env.far_req_q[s][h].size() != 0 || !env.homes[s][h].far_quiet()) quiet = 1'b0;
      if (!quiet) begin
        env.wait_cycles(8);
        waited += 8;
      end
    end while (!quiet && waited < limit && !env.finished);
    if (!quiet) begin
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int h = 0; h < NumHomeSlices; h++) begin
        if (env.far_req_q[s][h].size() != 0)
          $display(
              "[%0d] home %0d.%0d: %0d far atomics not delivered",
              env.cycle,
              s,
              h,
              env.far_req_q[s][h].size()
          );
        env.homes[s][h].far_describe();
      end
      env.error($sformatf("far atomics still open %0d cycles on", limit));
    end
  endtask

  task wait_data(tb_home home, line_addr_t line, output longint when);
    int unsigned waited;
    waited = 0;
    while (!(home.far_data_sent.exists(
        line
    ) && home.far_data_sent[line]) && waited < 2000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= 2000) env.error($sformatf("no read data for line %h within 2000 cycles", line));
    when = env.cycle - 1;
  endtask

  function bit need_engine(bit present);
    if (cfg.far_enable == present) return 1'b1;
    env.error(
        present ? "this test needs the far-atomics engine (FAR_ENABLE at 1)" :
                        "this test needs the build with FAR_ENABLE at 0");
    return 1'b0;
  endfunction

  function int unsigned status_total(rsp_status_e status);
    int unsigned total;
    total = 0;
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int h = 0; h < NumHomeSlices; h++)
    if (env.homes[s][h].far_model.status_count.exists(status))
      total += env.homes[s][h].far_model.status_count[status];
    return total;
  endfunction

  function void summary();
    int unsigned accepted;
    int unsigned reads;
    int unsigned write_backs;
    int unsigned pulses;
    int unsigned by_home;
    accepted = 0;
    reads = 0;
    write_backs = 0;
    pulses = 0;
    by_home = 0;
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int h = 0; h < NumHomeSlices; h++) begin
      accepted += env.homes[s][h].far_model.accepted;
      reads += env.homes[s][h].far_reads;
      write_backs += env.homes[s][h].far_write_backs;
      pulses += env.homes[s][h].far_pulses;
      by_home += env.homes[s][h].far_model.answered_by_home;
    end
    $display(
        "[%0d] far: %0d accepted, %0d reads, %0d write-backs, %0d line_wanted, %0d answered by the home",
        env.cycle, accepted, reads, write_backs, pulses, by_home);
    $display("[%0d] far: %0d ok, %0d error, %0d unsupported, %0d poison", env.cycle, status_total(
             RspOk), status_total(RspError), status_total(RspUnsupported), status_total(
             RspFaultPoison));
  endfunction

  // TESTS
  // One atomic per cycle on distinct lines at every slice of one socket
  task far_rate();
    int unsigned count;
    int unsigned socket;
    int unsigned sent[NumHomeSlices];
    bit more;
    count  = 2000;
    socket = non_master(0);
    if (!need_engine(1'b1)) return;
    env.wait_cycles(200);
    for (int h = 0; h < NumHomeSlices; h++) begin
      env.homes[socket][h].far_measure = 1'b1;
      sent[h] = 0;
    end
    do begin
      more = 1'b0;
      for (int h = 0; h < NumHomeSlices; h++) begin
        while (env.far_req_q[socket][h].size() < 64 && sent[h] < count) begin
          inject(random_atomic(far_addr(socket, h, sent[h], 0)), env.cycle + 1);
          sent[h]++;
        end
        if (sent[h] < count) more = 1'b1;
      end
      env.wait_cycles(1);
    end while (more && !env.finished);
    wait_far_quiet(20000);
    for (int h = 0; h < NumHomeSlices; h++) begin
      tb_home home;
      longint span;
      home = env.homes[socket][h];
      home.far_measure = 1'b0;
      if (home.far_accepts.size() < count) begin
        env.error(
            $sformatf(
            "slice %0d.%0d accepted %0d of %0d atomics", socket, h, home.far_accepts.size(), count
            ));
        continue;
      end
      span = home.far_accepts[count-1] - home.far_accepts[0] + 1;
      $display("RATE far_rate socket=%0d slice=%0d atomics=%0d cycles=%0d per_cycle=%.3f", socket,
               h, count, span, real'(count) / real'(span));
      if (span != count)
        env.error($sformatf(
                  "slice %0d.%0d took %0d cycles for %0d atomics on distinct lines",
                  socket,
                  h,
                  span,
                  count
                  ));
      if (home.far_both == 0)
        env.error($sformatf(
                  "slice %0d.%0d never took a read and a write-back in one cycle", socket, h));
    end
    summary();
  endtask

  // Back-to-back adds to one line at every slice of one socket, one every 2 cycles
  task far_chain();
    int unsigned count;
    int unsigned skip;
    int unsigned socket;
    count  = 1000;
    skip   = 100;  // trackers fill while the first read is out
    socket = non_master(0);
    if (!need_engine(1'b1)) return;
    env.wait_cycles(200);
    for (int h = 0; h < NumHomeSlices; h++) env.homes[socket][h].far_measure = 1'b1;
    for (int i = 0; i < count && !env.finished; i++) begin
      for (int h = 0; h < NumHomeSlices; h++)
      inject(atomic(far_addr(socket, h, 0, 8), AmoAdd, Size8, operand_t'(i + 1), '0));
      while (env.far_req_q[socket][0].size() > 128 && !env.finished) env.wait_cycles(1);
    end
    wait_far_quiet(20000);
    for (int h = 0; h < NumHomeSlices; h++) begin
      tb_home home;
      longint span;
      home = env.homes[socket][h];
      home.far_measure = 1'b0;
      if (home.far_accepts.size() < count) begin
        env.error(
            $sformatf(
            "slice %0d.%0d accepted %0d of %0d adds", socket, h, home.far_accepts.size(), count));
        continue;
      end
      span = home.far_accepts[count-1] - home.far_accepts[skip];
      $display("RATE far_chain socket=%0d slice=%0d atomics=%0d cycles_per_atomic=%.3f", socket, h,
               count, real'(span) / real'(count - 1 - skip));
      if (span > 2 * (count - 1 - skip))
        env.error($sformatf(
                  "slice %0d.%0d ran adds to one line slower than one every 2 cycles", socket, h));
    end
    summary();
  endtask

  // Every operation at every size with edge operands, from clusters on every socket
  task far_ops();
    int unsigned index;
    operand_t values[$];
    tb_cluster cluster;
    paddr_t addr;
    tb_home home;
    if (!need_engine(1'b1)) return;
    env.wait_cycles(1200);
    index = 0;
    for (int size_log = 0; size_log < 4; size_log++) begin
      int unsigned bytes;
      bytes = 1 << size_log;
      edge_values(bytes, values);
      for (int op = 0; op <= int'(AmoCas); op++) begin
        int unsigned offset;
        offset = amo_op_e'(op) == AmoAdd ? LineBytes - bytes : ($urandom_range(63) / bytes) * bytes;
        cluster = env.clusters[(index+1)%cfg.num_sockets][index%NumClusters];
        addr = far_addr(index % cfg.num_sockets, index % NumHomeSlices, index, offset);
        index++;
        fork
          automatic tb_cluster fork_cluster = cluster;
          automatic paddr_t fork_addr = addr;
          automatic int unsigned fork_size = size_log;
          automatic int unsigned fork_op = op;
          pairs(fork_cluster, fork_addr, fork_size, fork_op);
        join_none
      end
    end
    wait fork;

    // 16 bytes: the home places each old value between chains
    edge_values(16, values);
    cluster = env.clusters[non_master(0)][5];
    addr = far_addr(cfg.master, 1, index, 32);
    home = env.homes[cfg.master][1];
    foreach (values[m])
      foreach (values[o]) begin
        wait_far_quiet(4000);
        home.far_home_write(tb_line_of(addr), home.far_model.insert(
                            env.mem.read_actual(tb_line_of(addr)), addr, 16, values[m]), 1'b0);
        issue(cluster, atomic(addr, AmoCas, Size16, values[o], values[m] ^ (operand_t'(1) << o)));
        issue(cluster, atomic(addr, AmoCas, Size16, values[o], values[m]));
      end
    wait_far_quiet(20000);
    summary();
    if (status_total(RspOk) < 3000) env.error("fewer far atomics succeeded than were sent");
  endtask

  // The old value m is placed with a swap, then the operation runs with operand o.
  task pairs(tb_cluster cluster, paddr_t addr, int unsigned size_log, int unsigned op);
    operand_t values[$];
    int unsigned bytes;
    bytes = 1 << size_log;
    edge_values(bytes, values);
    foreach (values[m])
      foreach (values[o]) begin
        issue(cluster, atomic(
              addr, AmoSwap, amo_size_e'(size_log), dirty(values[m], bytes), random_operand()));
        if (amo_op_e'(op) == AmoCas) begin
          issue(cluster, atomic(
                addr,
                AmoCas,
                amo_size_e'(size_log),
                dirty(
                    values[o], bytes
                ),
                dirty(
                    values[m] ^ operand_t'(1), bytes)
                ));
          issue(
              cluster, atomic(
              addr, AmoCas, amo_size_e'(size_log), dirty(values[o], bytes), dirty(values[m], bytes)
              ));
        end else begin
          issue(
              cluster, atomic(
              addr, amo_op_e'(op), amo_size_e'(size_log), dirty(values[o], bytes), random_operand()
              ));
        end
      end
  endtask

  // Random atomics from clusters with home events and plain reads of their lines
  task far_random();
    if (!need_engine(1'b1)) return;
    env.wait_cycles(1200);
    cfg.traffic_permille = 120;
    env.set_traffic(1'b1);
    for (int i = 0; i < 300 && !env.finished; i++) begin
      tb_cluster reader;
      fab_req_t  req;
      env.wait_cycles(50);
      reader = env.clusters[$urandom_range(cfg.num_sockets-1)][$urandom_range(NumClusters-1)];
      req = reader.blank_req();
      req.op = OpReadNoSnoop;
      req.attr = AttrUncached;
      req.addr = tb_mem_addr(
          RegionCacheable,
          $urandom_range(
              cfg.num_sockets - 1
          ),
          cfg.cacheable_pool + $urandom_range(
              7
          ),
          0
      );
      req.byte_en = 64'hff;
      if (reader.line_free(tb_line_of(req.addr))) void'(reader.issue(TxnUcRead, req));
    end
    env.set_traffic(1'b0);
    cfg.far_probe_pct = 0;
    cfg.far_poison_permille = 0;
    cfg.far_scrub_permille = 0;
    env.wait_quiet(40000);
    summary();
    check_exercised();
  endtask

  function void check_exercised();
    int unsigned pulses;
    pulses = 0;
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int h = 0; h < NumHomeSlices; h++) pulses += env.homes[s][h].far_pulses;
    if (pulses == 0) env.error("no line_wanted was exercised");
    if (status_total(RspFaultPoison) == 0) env.error("no poisoned read was exercised");
  endfunction

  // Far atomics from local and remote clusters in flight while locks quiesce
  task far_quiesce();
    bit pending;
    if (!need_engine(1'b1)) return;
    env.wait_cycles(1200);
    cfg.traffic_permille = 120;
    for (int s = 0; s < cfg.num_sockets; s++)
      for (int c = 0; c < NumClusters; c++)
        if (c < cfg.active_clusters) env.clusters[s][c].lock_budget = 2;
    env.set_traffic(1'b1);
    env.wait_cycles(12000);
    do begin
      pending = 1'b0;
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int c = 0; c < NumClusters; c++)
      if (env.clusters[s][c].lock_budget != 0 || env.clusters[s][c].lock_outstanding)
        pending = 1'b1;
      if (pending) env.wait_cycles(64);
    end while (pending && !env.finished);
    env.set_traffic(1'b0);
    cfg.far_probe_pct = 0;
    env.wait_quiet(40000);
    summary();
    $display("[%0d] far atomics accepted while a stop was open: %0d", env.cycle,
             env.far_during_stop);
    if (env.model.aborted.num() != 0)
      env.error("a stop with far atomics in flight ended in an abort");
    if (env.model.tenures == 0) env.error("no lock quiesced the system");
    if (env.far_during_stop == 0) env.error("no far atomic was accepted while a stop was open");
  endtask

  // An atomic arriving around the cycle its chain closes, and reads meeting
  // write-backs in one cycle
  task far_close();
    int unsigned socket;
    int unsigned index;
    tb_home home;
    paddr_t addr;
    longint data_at;
    if (!need_engine(1'b1)) return;
    socket = non_master(0);
    home   = env.homes[socket][2];
    env.wait_cycles(200);
    index = 0;

    // close forced by line_wanted after the read data
    for (int offset = -4; offset <= 10; offset++) begin
      addr = far_addr(socket, 2, 100 + index++, 0);
      inject(atomic(addr, AmoAdd, Size8, operand_t'(1), '0));
      inject(atomic(addr, AmoAdd, Size8, operand_t'(16), '0));
      wait_data(home, tb_line_of(addr), data_at);
      env.wait_cycles(1);
      home.far_probe(tb_line_of(addr));
      inject(atomic(addr, AmoAdd, Size8, operand_t'(256), '0), data_at + 1 + offset);
      inject(atomic(addr, AmoXor, Size8, operand_t'(64'hff00), '0), data_at + 2 + offset);
      wait_far_quiet(4000);
    end

    // close because nothing waits
    for (int offset = 0; offset <= 14; offset++) begin
      addr = far_addr(socket, 2, 100 + index++, 4);
      inject(atomic(addr, AmoAdd, Size4, operand_t'(3), '0));
      wait_data(home, tb_line_of(addr), data_at);
      inject(atomic(addr, AmoAdd, Size4, operand_t'(5), '0), data_at + offset);
      inject(atomic(addr, AmoSmax, Size4, operand_t'(32'h8000_0000), '0), data_at + offset);
      wait_far_quiet(4000);
    end

    // a stream of adds while the home keeps wanting the line
    addr = far_addr(socket, 2, 100 + index++, 16);
    for (int i = 0; i < 400; i++) inject(atomic(addr, AmoAdd, Size2, operand_t'(i + 1), '0));
    for (int i = 0; i < 20; i++) begin
      env.wait_cycles(30);
      home.far_probe(tb_line_of(addr));
    end
    wait_far_quiet(8000);

    // distinct lines at fixed latency on every slice, so reads meet write-backs
    for (int i = 0; i < 300; i++)
      for (int h = 0; h < NumHomeSlices; h++)
        inject(random_atomic(far_addr(socket, h, 1000 + i, 0)), env.cycle + 1 + i);
    wait_far_quiet(8000);
    for (int h = 0; h < NumHomeSlices; h++)
      if (env.homes[socket][h].far_both == 0)
        env.error($sformatf(
                  "slice %0d.%0d never took a read and a write-back in one cycle", socket, h));
    if (home.far_bound_checked == 0)
      env.error("no write-back bound after line_wanted was measured");
    $display("RATE far_close wanted_to_write_back longest=%0d bound=16", home.far_bound_max);
    summary();
  endtask

  // Injected atomics answered and their lines written back, while cluster
  // traffic may keep other lines busy
  task wait_injected_done(int unsigned socket, line_addr_t lines[$], int unsigned limit);
    int unsigned waited;
    bit done;
    waited = 0;
    do begin
      done = 1'b1;
      for (int h = 0; h < NumHomeSlices; h++) if (env.far_direct[socket][h].num() != 0) done = 1'b0;
      foreach (lines[i])
      if (env.homes[socket][tb_slice_of(tb_line_base(lines[i]))].far_is_held(lines[i])) done = 1'b0;
      if (!done) begin
        env.wait_cycles(8);
        waited += 8;
      end
    end while (!done && waited < limit && !env.finished);
    if (!done) begin
      for (int h = 0; h < NumHomeSlices; h++) env.homes[socket][h].far_describe();
      env.error($sformatf(
                "injected far atomics of socket %0d still open %0d cycles on", socket, limit));
    end
  endtask

  // Reset of one copy during chains and cluster traffic
  task far_reset();
    int unsigned target;
    int unsigned other;
    line_addr_t victim;
    line_addr_t lines[$];
    bit own_line[line_addr_t];
    bit found;
    bit first_cycle;
    int unsigned waited;
    int unsigned by_home;
    longint reset_end;
    paddr_t addr;
    tb_home home;
    if (!need_engine(1'b1)) return;
    target = non_master(0);
    other  = non_master(1);
    for (int i = 0; i < 12; i++)
      for (int h = 0; h < NumHomeSlices; h++) begin
        line_addr_t line;
        line = tb_line_of(far_addr(target, h, i, 0));
        own_line[line] = 1'b1;
        lines.push_back(line);
      end
    env.wait_cycles(1200);
    cfg.traffic_permille = 60;
    env.set_traffic(1'b1);
    for (int i = 0; i < 300; i++)
      for (int h = 0; h < NumHomeSlices; h++) begin
        inject(random_atomic(far_addr(target, h, i % 12, 0)));
        if (other != target) inject(random_atomic(far_addr(other, h, i % 12, 0)));
      end

    // A line of the injected set, held and still waiting for its data
    found  = 1'b0;
    waited = 0;
    while (!found && waited < 4000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      for (int h = 0; h < NumHomeSlices; h++)
      foreach (env.homes[target][h].far_held[line])
      if (!found && own_line.exists(
              line
          ) && env.homes[target][h].far_held[line] &&
              !env.homes[target][h].far_data_sent[line]) begin
        found  = 1'b1;
        victim = line;
      end
    end
    if (!found) begin
      env.error($sformatf("no chain was open on socket %0d to reset", target));
      return;
    end
    env.reset_socket(target, 8);

    // The injected queues are still full, so an atomic waits at every slice
    // in the first cycle after the reset. The bound allows one cycle more,
    // because this task and the environment step share a clock edge and may
    // run in either order.
    reset_end = env.cycle;
    env.wait_cycles(4);
    first_cycle = 1'b0;
    for (int h = 0; h < NumHomeSlices; h++)
      if (env.homes[target][h].far_reset_accept >= 0 &&
          env.homes[target][h].far_reset_accept <= reset_end + 1)
        first_cycle = 1'b1;
    if (!first_cycle)
      env.error(
          $sformatf(
          "no far atomic was accepted in the first cycle after the reset of socket %0d", target));

    wait_injected_done(target, lines, 20000);
    if (!env.mem.poisoned.exists(victim))
      env.error($sformatf("line %h held at the reset was not poisoned", victim));

    // The line reads as poisoned until the home rewrites it, then atomics succeed.
    addr = tb_line_base(victim);
    home = env.homes[tb_socket_of(addr)][tb_slice_of(addr)];
    inject(atomic(addr, AmoAdd, Size8, operand_t'(5), '0));
    wait_injected_done(target, lines, 4000);
    if (!home.far_between_chains(victim))
      env.error($sformatf("line %h is still in a chain after its atomics", victim));
    home.far_home_write(victim, {16{$urandom}}, 1'b0);
    inject(atomic(addr, AmoAdd, Size8, operand_t'(6), '0));
    wait_injected_done(target, lines, 4000);
    if (env.mem.poisoned.exists(victim))
      env.error($sformatf("line %h is still poisoned after the home rewrote it", victim));

    env.set_traffic(1'b0);
    wait_far_quiet(20000);
    env.wait_quiet(40000);
    summary();
    by_home = 0;
    for (int h = 0; h < NumHomeSlices; h++)
      by_home += env.homes[target][h].far_model.answered_by_home;
    if (by_home == 0) env.error("the reset found no unfinished atomic");
    for (int s = 0; s < cfg.num_sockets; s++)
      for (int h = 0; h < NumHomeSlices; h++)
        if (s != target && env.homes[s][h].far_model.answered_by_home != 0)
          env.error($sformatf("slice %0d.%0d lost atomics to the reset of socket %0d", s, h, target
                    ));
  endtask

  // Without the engine every atomic is unsupported and memory is untouched
  task far_off();
    int unsigned socket;
    if (!need_engine(1'b0)) return;
    socket = non_master(0);
    env.wait_cycles(1200);
    cfg.traffic_permille = 100;
    env.set_traffic(1'b1);
    for (int i = 0; i < 200; i++)
      for (int h = 0; h < NumHomeSlices; h++) begin
        fab_req_t req;
        req = random_atomic(far_addr(socket, h, i % 8, 0));
        if (i % 10 == 3) req.addr[0] = 1'b1;
        inject(req);
      end
    env.wait_cycles(3000);
    env.set_traffic(1'b0);
    env.wait_quiet(40000);
    summary();
    if (status_total(RspUnsupported) < 800)
      env.error($sformatf("only %0d atomics were answered unsupported", status_total(RspUnsupported)
                ));
  endtask

  function void configure();
    case (cfg.test_name)
      "far_rate", "far_chain": begin
        cfg.home_latency_min = 16;
        cfg.home_latency_max = 16;
        cfg.ready_pct = 100;
        cfg.valid_gap_pct = 0;
        cfg.scrub_permille = 0;
        cfg.max_cycles = 60000;
      end
      "far_close": begin
        cfg.home_latency_min = 8;
        cfg.home_latency_max = 8;
        cfg.ready_pct = 100;
        cfg.valid_gap_pct = 0;
        cfg.max_cycles = 80000;
      end
      "far_random": begin
        cfg.weight_atomic = 60;
        cfg.home_latency_min = 2;
        cfg.home_latency_max = 40;
        cfg.far_probe_pct = 2;
        cfg.far_poison_permille = 3;
        cfg.far_scrub_permille = 4;
        cfg.max_cycles = 120000;
      end
      "far_quiesce": begin
        cfg.weight_atomic = 40;
        cfg.lock_permille = 4;
        cfg.dma_permille = 10;
        cfg.active_clusters = 8;
        cfg.far_probe_pct = 1;
        cfg.max_cycles = 150000;
      end
      "far_reset": begin
        cfg.weight_atomic = 40;
        cfg.home_latency_min = 20;
        cfg.home_latency_max = 40;
        cfg.max_cycles = 120000;
      end
      "far_ops", "far_off": begin
        cfg.weight_atomic = 40;
        cfg.max_cycles = 120000;
      end
      default: ;
    endcase
  endfunction
endclass

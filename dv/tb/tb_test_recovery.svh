// Recovery and review-fix tests, chosen by name from tb_test
// Registers of the register map used here
localparam logic [ApbAddrW-1:0] RegTimerHold = 12'h010;
localparam logic [ApbAddrW-1:0] RegTimerLocal = 12'h01C;
localparam logic [ApbAddrW-1:0] RegTimerAccess = 12'h028;
localparam logic [ApbAddrW-1:0] RegIrqStatus = 12'h040;
localparam logic [ApbAddrW-1:0] RegIrqEnable = 12'h044;
localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h050;
localparam logic [ApbAddrW-1:0] RegErrInfo = 12'h054;
localparam abort_cause_e AccessTimeoutCause = abort_cause_e'(3'd7);  // an expired MMIO access

class tb_test_recovery;
  tb_env env;
  tb_cfg cfg;
  tb_test base;

  // eviction storm state, shared with its process
  bit storm_on = 1'b0;
  int unsigned evictions = 0;

  // locks issued back to back by one socket's clusters
  bit issue_on = 1'b0;
  int unsigned issued_locks = 0;

  function new(tb_test base);
    this.base = base;
    this.env  = base.env;
    this.cfg  = base.cfg;
  endfunction

  // HELPERS
  function tb_lock lock_of(tb_cluster cluster);
    for (int i = env.model.all_locks.size() - 1; i >= 0; i--)
    if (env.model.all_locks[i].socket == cluster.socket &&
        env.model.all_locks[i].cluster == cluster.index)
      return env.model.all_locks[i];
    return null;
  endfunction

  // One locked request, waited for, and its response status
  task run_lock(tb_cluster cluster, fab_req_t req, int unsigned limit, output rsp_status_e status,
                output int epoch);
    int unsigned done;
    tb_lock lock;
    done = cluster.locks_done;
    cluster.push_locked(req);
    base.wait_locks(cluster, done + 1, limit);
    status = cluster.last_lock_rsp.status;
    lock   = lock_of(cluster);
    epoch  = (lock == null) ? -1 : lock.epoch;
  endtask

  // Lock whose first write stays at the home past the hold limit. Later writes,
  // poison included, take the usual latency.
  task run_slow_write(tb_cluster cluster, fab_req_t req, output rsp_status_e status,
                      output int epoch);
    int unsigned done;
    tb_lock lock;
    done = cluster.locks_done;
    cfg.rmw_write_latency = 6000;
    cluster.push_locked(req);
    lock = null;
    while ((lock == null || !lock.write_issued) && cluster.locks_done == done && !env.finished) begin
      env.wait_cycles(1);
      lock = env.model.holder;
      if (lock != null && (lock.socket != cluster.socket || lock.cluster != cluster.index))
        lock = null;
    end
    env.wait_cycles(100);
    cfg.rmw_write_latency = 0;
    base.wait_locks(cluster, done + 1, 30000);
    status = cluster.last_lock_rsp.status;
    lock   = lock_of(cluster);
    epoch  = (lock == null) ? -1 : lock.epoch;
  endtask

  // The holder of a lock of this cluster, once its first MMIO read is issued,
  // within 4,000 cycles
  task wait_mmio_read(tb_cluster requester, output tb_lock lock);
    int unsigned waited;
    lock   = null;
    waited = 0;
    while ((lock == null || !lock.mmio_read_issued) && waited < 4000 && !env.finished) begin
      env.wait_cycles(1);
      waited++;
      lock = env.model.holder;
      if (lock != null && (lock.socket != requester.socket || lock.cluster != requester.index))
        lock = null;
    end
  endtask

  // Device accesses of a lock across two MMIO lines
  function void expect_split_mmio_accesses(tb_device device, int unsigned reads,
                                           int unsigned writes, string what);
    localparam int unsigned LockReads = 2;
    if (device.mmio_reads - reads != 2 * LockReads || device.mmio_writes - writes != LockReads + 1)
      env.error($sformatf(
                "%s: the device saw %0d reads and %0d writes, expected two locked reads, their zero-length reads and three writes",
                what,
                device.mmio_reads - reads,
                device.mmio_writes - writes
                ));
  endfunction

  function void device_latencies(int unsigned cycles);
    cfg.rmw_mmio_latency = cycles;
    cfg.rmw_confirm_latency = cycles;
    cfg.rmw_post_latency = cycles;
  endfunction

  function void expect_lock_answer(tb_cluster cluster, int unsigned done, rsp_status_e status,
                                   string what);
    if (cluster.locks_done != done + 1)
      env.error($sformatf(
                "%s: the core of %0d.%0d got %0d answers, expected one",
                what,
                cluster.socket,
                cluster.index,
                cluster.locks_done - done
                ));
    else if (cluster.last_lock_rsp.status != status)
      env.error(
          $sformatf(
          "%s: answered %s, expected %s", what, cluster.last_lock_rsp.status.name(), status.name()
          ));
  endfunction

  // A cluster's write to a line of the lock lands after the lock's last write
  // and stays.
  function void expect_write_after_lock(tb_lock lock, tb_device device, tb_cluster writer,
                                        paddr_t line, line_t written, string what);
    longint lock_written;
    longint landed;
    line_t  value;
    lock_written = -1;
    foreach (lock.write_cycle[l])
    if (lock.write_cycle[l] > lock_written) lock_written = lock.write_cycle[l];
    landed = -1;
    foreach (device.write_source[i])
    if (device.write_source[i] == writer.node && device.write_address[i] == line)
      landed = device.write_cycle[i];
    if (landed < 0) env.error($sformatf("%s: the cluster's write never reached the device", what));
    else if (landed <= lock_written)
      env.error($sformatf(
                "%s: the write of cluster %0d.%0d landed in cycle %0d, before the lock's last write in cycle %0d",
                what,
                writer.socket,
                writer.index,
                landed,
                lock_written
                ));
    value = device.register_value(tb_reg_line_of(line));
    if (value[63:0] != written[63:0])
      env.error($sformatf(
                "%s: the line holds %h in its first eight bytes, expected the cluster's %h",
                what,
                value[63:0],
                written[63:0]
                ));
  endfunction

  // An MMIO write of a cluster, held at its port while the socket is stopped
  function line_t issue_mmio_write(tb_cluster writer, paddr_t line);
    fab_req_t req;
    req = writer.blank_req();
    req.op = OpWriteNoSnoop;
    req.attr = AttrMmio;
    req.addr = line;
    req.byte_en = 64'hff;
    req.data = writer.random_line();
    void'(writer.issue(TxnMmioWrite, req));
    return req.data;
  endfunction

  task expect_lock_ok(tb_cluster cluster, paddr_t addr, string what);
    rsp_status_e status;
    int epoch;
    int unsigned aborts;
    aborts = env.model.aborted.num();
    run_lock(cluster, base.locked(addr, AttrUncached, AmoAdd, Size8, 128'h3, '0), 20000, status,
             epoch);
    if (status != RspOk)
      env.error($sformatf("%s: the next lock was answered %s, expected RspOk", what, status.name()
                ));
    if (env.model.aborted.num() != aborts)
      env.error($sformatf("%s: the next lock ended in an abort", what));
  endtask

  function void expect_abort(int epoch, abort_cause_e cause, string what);
    if (epoch < 0) begin
      env.error($sformatf("%s: the lock was never granted", what));
      return;
    end
    if (!env.model.aborted.exists(epoch)) begin
      env.error($sformatf("%s: epoch %0d was not aborted", what, epoch));
      return;
    end
    if (env.model.abort_cause_of[epoch] != cause)
      env.error($sformatf(
                "%s: epoch %0d aborted with %s, expected %s",
                what,
                epoch,
                env.model.abort_cause_of[epoch].name(),
                cause.name()
                ));
  endfunction

  // AbortAck of every peer, with the stuck agent expected of one socket (or
  // none). The core's response and AbortAck are not ordered, so both checks
  // wait for the Resume that follows the last AbortAck.
  task expect_abort_acks(int epoch, int stuck_socket, int stuck_agent, string what);
    wait_resume(epoch);
    for (int s = 0; s < cfg.num_sockets; s++) begin
      lock_msg_t msg;
      if (s == cfg.master) continue;
      if (!(env.model.abort_ack_msg.exists(
              epoch
          ) && env.model.abort_ack_msg[epoch].exists(
              s
          ))) begin
        env.error($sformatf("%s: socket %0d sent no AbortAck(%0d)", what, s, epoch));
        continue;
      end
      msg = env.model.abort_ack_msg[epoch][s];
      if (s == stuck_socket && stuck_agent >= 0) begin
        if (!msg.stuck_valid || msg.stuck_agent != agent_t'(stuck_agent))
          env.error($sformatf(
                    "%s: AbortAck(%0d) of socket %0d names agent %0d (valid %0b), expected %0d",
                    what,
                    epoch,
                    s,
                    msg.stuck_agent,
                    msg.stuck_valid,
                    stuck_agent
                    ));
      end else if (msg.stuck_valid) begin
        env.error($sformatf(
                  "%s: AbortAck(%0d) of socket %0d names agent %0d, but every agent acknowledged",
                  what,
                  epoch,
                  s,
                  msg.stuck_agent
                  ));
      end
    end
  endtask

  task expect_committed(int epoch, int unsigned socket, bit committed, string what);
    if (socket == cfg.master) return;
    wait_resume(epoch);
    if (!(env.model.abort_ack_msg.exists(epoch) && env.model.abort_ack_msg[epoch].exists(socket)))
      env.error($sformatf("%s: holder socket %0d sent no AbortAck(%0d)", what, socket, epoch));
    else if (env.model.abort_ack_msg[epoch][socket].committed != committed)
      env.error($sformatf(
                "%s: AbortAck(%0d) of the holder says committed %0b, expected %0b",
                what,
                epoch,
                env.model.abort_ack_msg[epoch][socket].committed,
                committed
                ));
  endtask

  // The master sends Resume only after every AbortAck or the abort-ack timeout
  task wait_resume(int epoch);
    int unsigned waited;
    waited = 0;
    while (!env.model.resume_time.exists(
        epoch
    ) && waited < 20000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
  endtask

  // Resume reaches every socket and every agent opens again. The fabric drops
  // its ready at random, so a cluster port counts as open once its cl_req_ready
  // has been seen high. The intake raises ready only for a request it has
  // picked, so a port whose last flit was a locked request shows instead that
  // its writeback channel, closed through the stop, is open again.
  task expect_resumed(int epoch, string what);
    int unsigned waited;
    bit closed;
    bit [NumClusters-1:0] opened[MaxSockets];
    wait_resume(epoch);
    if (!env.model.resume_time.exists(epoch)) begin
      env.error($sformatf("%s: epoch %0d never ended in Resume", what, epoch));
      return;
    end
    foreach (opened[s]) opened[s] = '0;
    waited = 0;
    do begin
      closed = 1'b0;
      for (int s = 0; s < cfg.num_sockets; s++) begin
        bit [NumClusters-1:0] locked_flit;
        for (int c = 0; c < NumClusters; c++)
        locked_flit[c] = !env.vif[s].cl_req_valid[c] && env.vif[s].cl_req_flit[c].op == OpLocked;
        opened[s] |= env.vif[s].cl_req_ready | (env.vif[s].cl_wb_ready & locked_flit);
        if (opened[s] != '1 || env.vif[s].hs_stop != '0) closed = 1'b1;
      end
      if (closed) begin
        env.wait_cycles(1);
        waited++;
      end
    end while (closed && waited < 2000 && !env.finished);
    for (int s = 0; s < cfg.num_sockets && closed; s++)
      if (opened[s] != '1 || env.vif[s].hs_stop != '0)
        env.error($sformatf(
                  "%s: socket %0d kept agents stopped after Resume %0d (clusters never open %h, home stop %b)",
                  what,
                  s,
                  epoch,
                  ~opened[s],
                  env.vif[s].hs_stop
                  ));
  endtask

  // ERROR LOG
  // The first error is read from the register file. A build without one answers
  // PSLVERR, and there the interrupt follows the first logged error, so only the
  // interrupt is checked.
  task expect_logged(int unsigned socket, abort_cause_e cause, int epoch, int agent, string what);
    logic [31:0] status;
    logic [31:0] info;
    bit error;
    if (!env.vif[socket].irq)
      env.error($sformatf("%s: the interrupt of socket %0d did not rise", what, socket));
    apb_access(socket, 1'b0, RegErrStatus, '0, status, error);
    if (error) begin
      $display("%s: no register file, the error log is checked through the interrupt", what);
      return;
    end
    apb_access(socket, 1'b0, RegErrInfo, '0, info, error);
    if (error || !status[0]) begin
      env.error($sformatf("%s: the error log of socket %0d is empty", what, socket));
      return;
    end
    if (info[2:0] != cause)
      env.error(
          $sformatf(
          "%s: socket %0d logged cause %0d, expected %s", what, socket, info[2:0], cause.name()));
    if (epoch >= 0 && info[23:16] != epoch_t'(epoch))
      env.error($sformatf(
                "%s: socket %0d logged epoch %0d, expected %0d", what, socket, info[23:16], epoch));
    if (agent >= 0 && (!info[31] || info[28:24] != agent_t'(agent)))
      env.error($sformatf(
                "%s: socket %0d logged agent %0d (valid %0b), expected %0d",
                what,
                socket,
                info[28:24],
                info[31],
                agent
                ));
  endtask

  // The master latches its hold limit at the next StopReq.
  task set_hold_limit(int unsigned cycles, output bit done);
    logic [31:0] rdata;
    bit error;
    apb_access(cfg.master, 1'b1, RegTimerHold, 32'(cycles), rdata, error);
    if (error)
      env.error($sformatf(
                "the hold limit cannot be set to %0d: APB answers PSLVERR without the register file",
                cycles
                ));
    done = !error;
  endtask

  // Start of every test: the error interrupt is enabled where a register file exists.
  task prepare();
    logic [31:0] rdata;
    bit error;
    env.wait_cycles(1200);
    for (int s = 0; s < cfg.num_sockets; s++)
      apb_access(s, 1'b1, RegIrqEnable, 32'h1, rdata, error);
  endtask

  task apb_access(int unsigned socket, bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata,
                  output logic [31:0] rdata, output bit error);
    virtual tb_socket_if v;
    int unsigned waited;
    v = env.vif[socket];
    v.psel = 1'b1;
    v.penable = 1'b0;
    v.pwrite = write;
    v.paddr = addr;
    v.pwdata = wdata;
    v.pstrb = write ? 4'hf : 4'h0;
    env.wait_cycles(1);
    v.penable = 1'b1;
    waited = 0;
    do begin
      env.wait_cycles(1);
      waited++;
    end while (!v.apb_done_q && waited < 16);
    rdata = v.apb_rdata_q;
    error = v.apb_error_q || !v.apb_done_q;
    v.psel = 1'b0;
    v.penable = 1'b0;
    v.pwrite = 1'b0;
  endtask

  // Posted writes of a device with a stamp below seq that have not completed
  function int unsigned posted_open_below(tb_device device, int unsigned seq);
    int unsigned count;
    count = 0;
    foreach (device.posted[i])
    if (device.posted[i].seq < seq && !device.posted[i].completed) count++;
    return count;
  endfunction

  // STOP TIMEOUT
  // Two agents of one socket never acknowledge the stop: clusters whose reads
  // never complete, root ports whose DMA reads never complete, or home slices.
  task stop_stuck(int unsigned kind);
    int unsigned victim;
    int expected;
    tb_cluster requester;
    rsp_status_e status;
    int epoch;
    string what;
    line_addr_t stalled[$];
    victim = base.non_master(0);
    requester = env.clusters[base.non_master(1)][3];
    what = $sformatf("stuck %s", kind == 0 ? "cluster" : kind == 1 ? "root port" : "home slice");
    prepare();

    case (kind)
      0: begin
        int unsigned order[2] = '{9, 5};
        foreach (order[i]) begin
          tb_cluster cluster;
          fab_req_t  req;
          cluster = env.clusters[victim][order[i]];
          req = cluster.blank_req();
          req.op = OpReadNoSnoop;
          req.attr = AttrUncached;
          req.addr = tb_mem_addr(RegionUncached, victim, 6 + i, 0);
          req.byte_en = 64'hff;
          stalled.push_back(tb_line_of(req.addr));
          env.line_stalled[tb_line_of(req.addr)] = 1'b1;
          void'(cluster.issue(TxnUcRead, req));
        end
        expected = 5;
      end
      1: begin
        int unsigned order[2] = '{3, 1};
        foreach (order[i]) begin
          paddr_t addr;
          addr = tb_mem_addr(RegionCacheable, victim, DmaLineBase + 20 + i, 0);
          stalled.push_back(tb_line_of(addr));
          env.line_stalled[tb_line_of(addr)] = 1'b1;
          void'(env.devices[victim][order[i]].new_dma_read(addr));
        end
        expected = AgentRootPortBase + 1;
      end
      default: begin
        env.homes[victim][3].refuse_stop = 1'b1;
        env.homes[victim][1].refuse_stop = 1'b1;
        expected = AgentHomeBase + 1;
      end
    endcase
    env.wait_cycles(300);

    run_lock(
        requester, base.locked(
        tb_mem_addr(RegionUncached, requester.socket, 2, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0
        ), 20000, status, epoch);
    if (status != RspFaultAbort)
      env.error($sformatf(
                "%s: the lock was answered %s, expected RspFaultAbort", what, status.name()));
    expect_abort(epoch, CauseStopTimeout, what);
    if (epoch >= 0) begin
      expect_abort_acks(epoch, victim, expected, what);
      expect_resumed(epoch, what);
    end
    expect_logged(cfg.master, CauseStopTimeout, epoch, expected, what);

    // the agent recovers
    foreach (stalled[i]) env.line_stalled.delete(stalled[i]);
    for (int h = 0; h < NumHomeSlices; h++) env.homes[victim][h].refuse_stop = 1'b0;
    env.wait_cycles(500);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 3, 0), what);
  endtask

  // HOLD TIMEOUT
  // The executor's write stays at the home past the hold limit. A single write
  // commits, and a split lock cut after its first write poisons its lines.
  task hold_stuck(bit split);
    tb_cluster requester;
    fab_req_t req;
    rsp_status_e status;
    int epoch;
    tb_lock lock;
    string what;
    requester = env.clusters[base.non_master(0)][6];
    what = split ? "split lock held past the limit" : "single write held past the limit";
    prepare();
    if (split)
      req = base.locked(
          tb_mem_addr(
              RegionCacheable, requester.socket, 40, 60
          ),
          AttrWriteBack,
          AmoAdd,
          Size8,
          128'h0102_0304_0506_0708,
          '0
      );
    else
      req = base.locked(
          tb_mem_addr(
              RegionUncached, requester.socket, 9, 8
          ),
          AttrUncached,
          AmoAdd,
          Size8,
          128'h77,
          '0
      );
    run_slow_write(requester, req, status, epoch);
    lock = lock_of(requester);
    expect_abort(epoch, CauseHoldTimeout, what);

    if (!split) begin
      if (status != RspOk)
        env.error($sformatf("%s: answered %s, expected RspOk after the write", what, status.name()
                  ));
      if (epoch >= 0) expect_committed(epoch, requester.socket, 1'b1, what);
    end else begin
      if (status != RspFaultPoison)
        env.error($sformatf("%s: answered %s, expected RspFaultPoison", what, status.name()));
      if (epoch >= 0) expect_committed(epoch, requester.socket, 1'b0, what);
      if (lock != null) begin
        if (lock.writes_seen != 1)
          env.error($sformatf(
                    "%s: %0d lines written, expected the first only", what, lock.writes_seen));
        foreach (lock.lines[i])
        if (!env.mem.poisoned.exists(lock.lines[i]))
          env.error($sformatf("%s: cacheable line %h of the pair not poisoned", what, lock.lines[i]
                    ));
      end
    end
    if (epoch >= 0) expect_resumed(epoch, what);
    expect_logged(cfg.master, CauseHoldTimeout, epoch, -1, what);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 10, 0), what);
  endtask

  // LOST LINK MESSAGE
  // A lost message aborts its epoch only while the epoch is open, and a repeated
  // one never aborts. Called at the end of the link fault test.
  task check_link_fault();
    tb_link link;
    int epoch;
    bit open_at_replay;
    link = env.links[cfg.fault_source][cfg.fault_destination];
    if (link.dropped + link.duplicated == 0) begin
      env.error($sformatf(
                "no %s was sent from socket %0d to socket %0d to fault",
                cfg.fault_type.name(),
                cfg.fault_source,
                cfg.fault_destination
                ));
      return;
    end
    epoch = int'(link.fault_epoch);

    // The epoch of a lost StopReq, StopAck or Grant is still waiting for it when
    // the replay comes, and so is that of a lost Flush or FlushAck unless the
    // flush is the one that follows an abort. A lost Unlock is known to the
    // master only when its replay delivers it, and that is the commit. A lost
    // Resume belongs to an epoch that has ended. Messages sent behind the lost
    // one are replayed with it, and one of an open epoch aborts that epoch too.
    case (cfg.fault_type)
      MsgStopReq, MsgStopAck, MsgGrant: open_at_replay = 1'b1;
      MsgFlush, MsgFlushAck:
      open_at_replay = env.model.stop_time.exists(epoch) &&
          env.model.stop_time[epoch] < link.fault_at &&
          !(env.model.resume_time.exists(epoch) && env.model.resume_time[epoch] < link.fault_at) &&
          !(env.model.abort_time.exists(epoch) && env.model.abort_time[epoch] < link.fault_at);
      default: open_at_replay = 1'b0;
    endcase
    if (cfg.fault_duplicate) open_at_replay = 1'b0;
    if (open_at_replay) expect_abort(epoch, CauseLinkLoss, {"lost ", cfg.fault_type.name()});
    foreach (env.model.aborted[aborted_epoch]) begin
      if (open_at_replay && aborted_epoch == epoch) continue;
      if (env.model.abort_cause_of[aborted_epoch] != CauseLinkLoss || !link.replayed_epoch.exists(
              aborted_epoch
          ))
        env.error($sformatf(
                  "%s %s ended in an abort of epoch %0d",
                  cfg.fault_duplicate ? "a repeated" : "a lost",
                  cfg.fault_type.name(),
                  aborted_epoch
                  ));
    end
    expect_lock_ok(env.clusters[base.non_master(1)][12], tb_mem_addr(
                   RegionUncached, base.non_master(1), 4, 0), "after the link fault");
  endtask

  // LINK LOSS WITHOUT A RESTART
  // Both directions of one socket's link to the master are cut until the link
  // goes down, while the socket's clusters issue locks back to back. A LockReq
  // of an entry that the intake has already faulted may still reach the master
  // once the link is back. It must never be executed: its Grant is answered with
  // an Unlock that touched nothing, and no core gets a second response.
  task start_issuing(int unsigned socket, int unsigned clusters);
    issue_on = 1'b1;
    fork
      begin
        while (issue_on && !env.finished) begin
          for (int c = 0; c < clusters; c++) begin
            tb_cluster cluster;
            cluster = env.clusters[socket][c];
            if (cluster.lock_outstanding || cluster.directed_q.size() != 0) continue;
            cluster.push_locked(base.locked(
                                tb_mem_addr(
                                    RegionUncached, socket, 2 * c + issued_locks % 2, 8
                                ),
                                AttrUncached,
                                AmoAdd,
                                Size8,
                                128'h1,
                                '0
                                ));
            issued_locks++;
          end
          env.wait_cycles(1);
        end
      end
    join_none
  endtask

  task wait_idle(int unsigned socket, int unsigned clusters, int unsigned limit);
    int unsigned waited;
    bit busy;
    waited = 0;
    do begin
      busy = 1'b0;
      for (int c = 0; c < clusters; c++)
      if (env.clusters[socket][c].lock_outstanding || env.clusters[socket][c].directed_q.size() != 0)
        busy = 1'b1;
      if (busy || env.model.open_epoch >= 0) begin
        env.wait_cycles(4);
        waited += 4;
      end
    end while ((busy || env.model.open_epoch >= 0) && waited < limit && !env.finished);
    if (busy)
      env.error($sformatf("locks of socket %0d still open after %0d cycles", socket, limit));
  endtask

  task link_loss_stale();
    int unsigned socket;
    int unsigned grants;
    socket = base.non_master(0);
    prepare();

    start_issuing(socket, 8);
    env.wait_cycles(2000);
    issue_on = 1'b0;
    wait_idle(socket, 8, 20000);

    env.model.link_lossy[socket] = 1'b1;
    env.model.stale_allowed[socket] = 1'b1;
    cfg.link_cut[socket][cfg.master] = 1'b1;
    cfg.link_cut[cfg.master][socket] = 1'b1;
    start_issuing(socket, 8);
    env.wait_cycles(8000);
    issue_on = 1'b0;

    // A link that went down counts as a restart of the master, so the socket
    // stays stopped until the master resumes it over the restored link. Locks
    // still waiting at its ports are accepted after that Resume as usual.
    cfg.link_cut[socket][cfg.master] = 1'b0;
    cfg.link_cut[cfg.master][socket] = 1'b0;
    env.model.link_lossy[socket] = 1'b0;
    wait_idle(socket, 8, 20000);
    env.wait_cycles(6000);
    env.model.stale_allowed[socket] = 1'b0;

    grants = 0;
    foreach (env.model.stale_grant[epoch]) begin
      grants++;
      if (!env.model.unlock_seen.exists(epoch))
        env.error($sformatf(
                  "Grant %0d found no waiting entry and was not answered with Unlock", epoch));
      if (!env.model.resume_time.exists(epoch))
        env.error($sformatf("epoch %0d of a faulted entry never ended in Resume", epoch));
    end
    $display(
        "link loss: %0d locks issued, %0d LockReqs of faulted entries reached the master, %0d granted",
        issued_locks, env.model.stale_lockreqs, grants);
    expect_lock_ok(env.clusters[socket][9], tb_mem_addr(RegionUncached, socket, 30, 0),
                   "after the link loss");
  endtask

  // FLUSH TIMEOUT
  // A posted write forwarded by the flush never completes (DR9).
  task flush_stuck();
    tb_device device;
    tb_cluster requester;
    rsp_status_e status;
    int epoch;
    int unsigned done;
    line_addr_t stalled;
    string what;
    what = "flush write that never completes";
    device = env.devices[base.non_master(0)][0];
    requester = env.clusters[base.non_master(1)][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    stalled = tb_line_of(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + 1, 0));
    prepare();

    done = requester.locks_done;
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h41, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    while (env.model.rmw_open[requester.socket] == 0 && !env.finished) env.wait_cycles(1);
    env.line_stalled[stalled] = 1'b1;
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
    base.wait_locks(requester, done + 1, 30000);
    status = requester.last_lock_rsp.status;
    epoch  = lock_of(requester).epoch;

    if (status != RspOk)
      env.error($sformatf("%s: the committed lock was answered %s", what, status.name()));
    if (!env.model.flushed.exists(epoch))
      env.error($sformatf("%s: epoch %0d ran no flush", what, epoch));
    expect_abort(epoch, CauseFlushTimeout, what);
    expect_resumed(epoch, what);
    expect_logged(cfg.master, CauseFlushTimeout, epoch, -1, what);

    env.line_stalled.delete(stalled);
    env.wait_cycles(500);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 1, 0), what);
  endtask

  // FLUSH CUT BY AN ABORT
  // The lock's MMIO completion passes held DMA writes, and one of the writes
  // that the flush forwards stays at its home. The flush is cut by a lost
  // Flush to the device's socket (link loss) or by its own watchdog, and the
  // write completes later. The writes must be visible before Resume and
  // before the core sees its result.
  task flush_abort(bit timeout);
    localparam int unsigned StallAfterAbort = 1000;
    tb_device device;
    tb_cluster requester;
    int unsigned done;
    int unsigned last_seq;
    int epoch;
    longint released;
    bit resume_checked;
    line_addr_t stalled;
    string what;
    what = timeout ? "flush cut by its watchdog" : "flush cut by a lost Flush";
    device = env.devices[base.non_master(0)][0];
    requester = env.clusters[base.non_master(1)][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    stalled = tb_line_of(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + 1, 0));
    if (!timeout) begin
      cfg.fault_enable = 1'b1;
      cfg.fault_type = MsgFlush;
      cfg.fault_source = cfg.master;
      cfg.fault_destination = device.socket;
    end
    prepare();

    done = requester.locks_done;
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h71, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    while (env.model.rmw_open[requester.socket] == 0 && !env.finished) env.wait_cycles(1);
    epoch = env.model.holder.epoch;
    env.line_stalled[stalled] = 1'b1;
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
    last_seq = device.next_seq;

    // The stalled write completes some time after the abort
    while (!env.model.aborted.exists(
        epoch
    ) && requester.locks_done == done && !env.finished)
      env.wait_cycles(1);
    if (!env.model.aborted.exists(epoch)) begin
      env.error($sformatf("%s: epoch %0d was not aborted", what, epoch));
      env.line_stalled.delete(stalled);
      return;
    end
    resume_checked = 1'b0;
    released = env.cycle + StallAfterAbort;
    while (requester.locks_done == done && !env.finished) begin
      env.wait_cycles(1);
      if (env.cycle == released) env.line_stalled.delete(stalled);
      if (!resume_checked && env.model.resume_sent.exists(epoch)) begin
        resume_checked = 1'b1;
        $display("flush_abort: epoch %0d aborted at %0d, write held until %0d, first Resume at %0d",
                 epoch, env.model.abort_time[epoch], released, env.cycle);
        if (posted_open_below(device, last_seq) != 0)
          env.error($sformatf(
                    "%s: Resume %0d left with %0d older posted writes not yet visible",
                    what,
                    epoch,
                    posted_open_below(
                        device, last_seq
                    )
                    ));
      end
      if (env.cycle > released + 30000) break;
    end
    env.line_stalled.delete(stalled);
    if (requester.locks_done == done) begin
      env.error($sformatf("%s: the lock was never answered", what));
      return;
    end
    if (posted_open_below(device, last_seq) != 0)
      env.error($sformatf(
                "%s: the core got its result with %0d older posted writes not yet visible",
                what,
                posted_open_below(
                    device, last_seq
                )
                ));
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: answered %s, expected RspOk", what, requester.last_lock_rsp.status.name()));
    expect_abort(epoch, timeout ? CauseFlushTimeout : CauseLinkLoss, what);
    if (!(env.model.flush_acked.exists(epoch) && env.model.flush_acked[epoch][device.socket]))
      env.error(
          $sformatf(
          "%s: socket %0d never finished its flush before Resume %0d", what, device.socket, epoch));
    expect_resumed(epoch, what);
    expect_logged(cfg.master, timeout ? CauseFlushTimeout : CauseLinkLoss, epoch, -1, what);
    cfg.fault_enable = 1'b0;
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 15, 0), what);
  endtask

  // LONGEST COMMITTED TAIL
  // A lock across two lines of one device is aborted by the hold watchdog
  // just after its first MMIO read. The reads, and both writes' confirming
  // reads, each take almost the access timeout, so the tail outlasts the
  // programmed abort-ack limit. Resume must still wait for the holder's
  // AbortAck, which follows the last access.
  task abort_tail();
    localparam int unsigned AccessLimit = 2000;
    localparam int unsigned DeviceWait = 1900;
    localparam int unsigned AbortAckLimit = 4096;
    tb_device device;
    tb_cluster requester;
    int unsigned done;
    int unsigned reads;
    int unsigned writes;
    int epoch;
    bit limit_set;
    bit error;
    bit answered_at_resume;
    logic [31:0] rdata;
    string what;
    what = "abort of a committed lock across two device lines";
    device = env.devices[base.non_master(0)][1];
    requester = env.clusters[device.socket][5];
    prepare();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      apb_access(s, 1'b1, RegTimerAccess, 32'(AccessLimit), rdata, error);
      if (error) begin
        env.error("the access limit cannot be raised over APB");
        return;
      end
    end
    set_hold_limit(700, limit_set);
    if (!limit_set) return;

    reads = device.mmio_reads;
    writes = device.mmio_writes;
    done = requester.locks_done;
    cfg.rmw_mmio_latency = DeviceWait;
    cfg.rmw_confirm_latency = DeviceWait;
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 1, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0101, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    epoch = env.model.holder.epoch;

    // the core's answer must come before any Resume of the epoch
    answered_at_resume = 1'b0;
    while (!env.model.resume_sent.exists(
        epoch
    ) && !env.finished) begin
      env.wait_cycles(1);
      if (env.cycle > requester.last_accept_cycle + 40000) break;
    end
    answered_at_resume = requester.locks_done != done;
    base.wait_locks(requester, done + 1, 40000);
    cfg.rmw_mmio_latency = 0;
    cfg.rmw_confirm_latency = 0;
    set_hold_limit(4096, limit_set);

    if (!answered_at_resume)
      env.error($sformatf("%s: Resume %0d left while the executor was still busy", what, epoch));
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: answered %s, expected RspOk", what, requester.last_lock_rsp.status.name()));
    expect_abort(epoch, CauseHoldTimeout, what);
    expect_committed(epoch, requester.socket, 1'b1, what);
    if (device.mmio_reads - reads != 4 || device.mmio_writes - writes != 2)
      env.error($sformatf(
                "%s: the device saw %0d reads and %0d writes, expected two locked reads, two writes and their zero-length reads",
                what,
                device.mmio_reads - reads,
                device.mmio_writes - writes
                ));
    if (env.model.abort_time.exists(
            epoch
        ) && env.model.resume_time.exists(
            epoch
        ) && env.model.resume_time[epoch] - env.model.abort_time[epoch] <= AbortAckLimit)
      env.error($sformatf(
                "%s: the abort took %0d cycles, not past the programmed abort-ack limit",
                what,
                env.model.resume_time[epoch] - env.model.abort_time[epoch]
                ));
    if (env.model.abort_time.exists(epoch) && env.model.resume_time.exists(epoch))
      $display(
          "abort_tail: epoch %0d, abort to last Resume %0d cycles",
          epoch,
          env.model.resume_time[epoch] - env.model.abort_time[epoch]
      );
    expect_resumed(epoch, what);
    expect_logged(cfg.master, CauseHoldTimeout, epoch, -1, what);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 16, 0), what);

    // Unlock and Resume take 200 cycles each way here, after the core's answer
    while (env.model.open_epoch >= 0 && !env.finished) env.wait_cycles(8);
  endtask

  // MASTER RESET IN A COMMITTED TAIL
  // A peer holds a lock across two lines of one device when the master is
  // reset just after the first MMIO read. The peer's access limit is above the
  // master's and the device takes every access 1,900 cycles, so the tail
  // outlasts the programmed init timeout. The master's Resume must wait for
  // the peer's InitAck, and a write of the master's own cluster to the second
  // line, held at its port since the reset, must land after the lock's writes.
  task init_floor();
    localparam int unsigned AccessLimit = 2000;
    localparam int unsigned DeviceWait = 1900;
    tb_device device;
    tb_cluster requester;
    tb_cluster writer;
    tb_lock lock;
    paddr_t second_line;
    line_t written;
    int unsigned done;
    int unsigned reads;
    int unsigned writes;
    int unsigned waited;
    int unsigned peer;
    int epoch;
    longint tail_end;
    bit write_done;
    bit error;
    logic [31:0] rdata;
    string what;
    what = "master reset in the committed tail of a lock across two device lines";
    peer = base.non_master(0);
    device = env.devices[peer][1];
    requester = env.clusters[peer][5];
    writer = env.clusters[cfg.master][7];
    second_line = tb_mmio_addr(device.socket, 1, 5, 0);
    prepare();
    apb_access(peer, 1'b1, RegTimerAccess, 32'(AccessLimit), rdata, error);
    if (error) begin
      env.error("the access limit cannot be raised over APB");
      return;
    end

    // Lock up to its first MMIO read
    reads  = device.mmio_reads;
    writes = device.mmio_writes;
    done   = requester.locks_done;
    device_latencies(DeviceWait);
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 1, 4, 60), AttrMmio, AmoAdd, Size8, 128'h0101, '0));
    wait_mmio_read(requester, lock);
    if (lock == null || !lock.mmio_read_issued) begin
      env.error($sformatf("%s: the lock issued no MMIO read within 4000 cycles", what));
      return;
    end
    epoch = lock.epoch;

    // Master reset, then a write of its own cluster held at the closed port
    env.reset_socket(cfg.master, 8);
    written = issue_mmio_write(writer, second_line);

    base.wait_locks(requester, done + 1, 30000);
    waited = 0;
    while (!writer.quiet() && waited < 30000 && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    write_done = writer.quiet();
    device_latencies(0);
    env.wait_cycles(500);

    // One answer, the old value from the model
    expect_lock_answer(requester, done, RspOk, what);
    if (!lock.values_known || !lock.complete)
      env.error($sformatf("%s: the lock never read both lines or never wrote both", what));
    expect_split_mmio_accesses(device, reads, writes, what);

    // Resume after the executor's last access, on the peer's InitAck
    tail_end = lock.last_completion;
    if (env.model.init_resume[peer] < 0)
      env.error($sformatf("%s: the master sent socket %0d no Resume after its reset", what, peer));
    else if (env.model.init_resume[peer] <= tail_end)
      env.error($sformatf(
                "%s: Resume to socket %0d in cycle %0d, before the executor's last access ended in cycle %0d",
                what,
                peer,
                env.model.init_resume[peer],
                tail_end
                ));
    else if (env.model.init_ack_cycle[peer] < 0 ||
             env.model.init_ack_cycle[peer] > env.model.init_resume[peer])
      env.error($sformatf(
                "%s: Resume to socket %0d left before its InitAck came in, on the init timeout",
                what,
                peer
                ));
    if (!write_done)
      env.error($sformatf("%s: the write of the master's cluster never completed", what));
    else if (writer.last_accept_cycle <= tail_end)
      env.error($sformatf(
                "%s: the master's cluster port took the write in cycle %0d, before the executor's last access ended in cycle %0d",
                what,
                writer.last_accept_cycle,
                tail_end
                ));

    // The cluster's write lands last and stays
    expect_write_after_lock(lock, device, writer, second_line, written, what);
    $display(
        "init_floor: epoch %0d, master reset to Resume %0d cycles, tail ended at %0d, InitAck at %0d, Resume at %0d, init timeout in use %0d",
        epoch, env.model.init_resume[peer] - env.reset_release[cfg.master], tail_end,
        env.model.init_ack_cycle[peer], env.model.init_resume[peer], env.model.init_limit);
    expect_lock_ok(writer, tb_mem_addr(RegionUncached, peer, 17, 0), what);
  endtask

  // MASTER RESET WITH A PEER IN RESET
  // The master and one peer are reset in the same cycle, and the peer is held
  // in reset well past the master's init timeout in use, so no InitAck can
  // come. The expired init timeout owes a flush at every socket, which the
  // peer never answers, so the master must release its own agents at the
  // flush watchdog after that timeout, and not before. Both sockets lock again
  // after the peer's reset.
  task init_timeout();
    localparam int unsigned PeerReset = 40000;  // above the init floor and the flush limit
    localparam int unsigned ReleaseSlack = 64;
    string what;
    int unsigned peer;
    int unsigned limit;
    int unsigned flush_limit;
    longint reset_at;
    longint released_at;
    longint due;
    bit error;
    logic [31:0] status;
    logic [31:0] info;
    what = "master reset with a peer held in reset";
    peer = base.non_master(0);
    prepare();

    // Both resets start together, and the peer's outlasts the init timeout
    fork
      env.reset_socket(peer, PeerReset);
    join_none
    env.reset_socket(cfg.master, 8);
    reset_at = env.reset_release[cfg.master];
    limit = env.model.init_limit_of_master();
    flush_limit = env.model.timer[cfg.master]["TIMER_FLUSH"];
    due = reset_at + limit + flush_limit;
    while (env.vif[cfg.master].hs_stop == '0 && env.cycle < reset_at + 16 && !env.finished)
      env.wait_cycles(1);
    if (env.vif[cfg.master].hs_stop == '0) begin
      env.error($sformatf("%s: the master left reset with its home slices running", what));
      return;
    end
    while (env.vif[cfg.master].hs_stop != '0 && env.cycle < reset_at + 2 * limit && !env.finished)
      env.wait_cycles(1);
    released_at = env.cycle;
    $display(
        "%s: master out of reset at %0d, released at %0d, init timeout in use %0d, flush limit %0d",
        what, reset_at, released_at, limit, flush_limit);
    if (env.vif[cfg.master].hs_stop != '0) begin
      env.error($sformatf("%s: the master never released its own agents", what));
      return;
    end
    if (released_at < due || released_at > due + ReleaseSlack)
      env.error($sformatf(
                "%s: the master released its agents %0d cycles after its reset, expected %0d (init timeout in use %0d and flush limit %0d)",
                what,
                released_at - reset_at,
                limit + flush_limit,
                limit,
                flush_limit
                ));

    // The init phase bound covers the flush, so no local watchdog release is logged
    apb_access(cfg.master, 1'b0, RegErrStatus, '0, status, error);
    if (!error) apb_access(cfg.master, 1'b0, RegErrInfo, '0, info, error);
    if (!error && status[0] && info[2:0] == CauseLocalWatchdog)
      env.error($sformatf("%s: the master's local watchdog released its agents", what));
    if (!env.in_reset[peer])
      env.error($sformatf("%s: socket %0d left reset before the master's release", what, peer));

    // Locks on both sockets once the peer is back
    while (env.in_reset[peer] && !env.finished) env.wait_cycles(8);
    env.wait_cycles(2000);
    expect_lock_ok(env.clusters[peer][3], tb_mem_addr(RegionUncached, peer, 21, 0), what);
    expect_lock_ok(env.clusters[cfg.master][4], tb_mem_addr(RegionUncached, cfg.master, 22, 0),
                   what);
  endtask

  // OFFER OPEN AT STOP
  // A cluster with nothing outstanding offers an uncached write to the locked
  // line around the cycle the stop arrives, while the fabric holds ready low (DR12).
  task stop_offer();
    tb_cluster victim;
    tb_cluster requester;
    paddr_t target;
    int unsigned held_across = 0;
    victim = env.clusters[base.non_master(0)][7];
    requester = env.clusters[base.non_master(1)][2];
    target = tb_mem_addr(RegionUncached, victim.socket, 3, 0);
    prepare();

    for (int round = 0; round < 8; round++) begin
      int offset;
      int epoch;
      longint delivery;
      longint arrival;
      longint offered;
      longint entered;
      fab_req_t req;
      offset = round - 4;
      requester.push_locked(base.locked(target, AttrUncached, AmoAdd, Size8, 128'h10 + round, '0));
      epoch = -1;
      while (epoch < 0 && !env.finished) begin
        env.wait_cycles(1);
        if (env.model.open_epoch >= 0 && env.model.stop_sent.exists(
                env.model.open_epoch
            ) && env.model.stop_sent[env.model.open_epoch][victim.socket])
          epoch = env.model.open_epoch;
      end
      delivery = env.cycle + cfg.link_latency_fixed[cfg.master][victim.socket];
      while (env.cycle < delivery - 6 && !env.finished) env.wait_cycles(1);
      env.fc_req_hold[victim.socket][victim.index] = 1'b1;
      while (env.cycle < delivery + offset && !env.finished) env.wait_cycles(1);
      req = victim.blank_req();
      req.op = OpWriteNoSnoop;
      req.attr = AttrUncached;
      req.addr = target;
      req.byte_en = 64'hff00;
      req.data = victim.random_line();
      void'(victim.issue(TxnUcWrite, req));

      // Fabric ready returns once the lock has read the line, or after a wait
      // that a correct stop spends waiting for the offer. No request is staged
      // in the port, so the write moves on cl_req and fc_req in one cycle.
      offered = -1;
      while (!env.finished && env.cycle < delivery + 400) begin
        env.wait_cycles(1);
        if (offered < 0 && env.vif[victim.socket].fc_req_valid[victim.index]) offered = env.cycle;
        if (env.model.holder != null && env.model.holder.epoch == epoch &&
            env.model.holder.read_seen.num() != 0)
          break;
      end
      env.fc_req_hold[victim.socket][victim.index] = 1'b0;
      while (victim.req_q.size() != 0 && !env.finished) begin
        env.wait_cycles(1);
        if (offered < 0 && env.vif[victim.socket].fc_req_valid[victim.index]) offered = env.cycle;
      end
      entered = env.cycle;

      // The port sees stop no earlier than the cycle after StopReq reaches its link input.
      arrival = -1;
      if (env.model.stop_delivery.exists(
              epoch
          ) && env.model.stop_delivery[epoch][victim.socket] > 0)
        arrival = env.model.stop_delivery[epoch][victim.socket];
      $display("stop_offer round %0d: epoch %0d, StopReq at %0d, offered at %0d, entered at %0d",
               round, epoch, arrival, offered, entered);
      if (arrival >= 0 && offered >= 0 && offered <= arrival && entered > arrival + StopSlack)
        held_across++;
      base.wait_locks(requester, round + 1, 20000);
      while (victim.outstanding.num() != 0 && !env.finished) env.wait_cycles(1);
      env.wait_cycles(200);
    end
    if (held_across == 0)
      env.error("no uncached write was offered before the stop and held at the fabric across it");
    if (env.model.aborted.num() != 0) env.error("an offer held open at the stop caused an abort");
  endtask

  // EVICTION THROUGH A STOP
  // Clusters evict in every cycle while locks run. The stop completes without a
  // timeout, and no writeback enters the fabric after the acknowledgement.
  task evict_storm();
    tb_cluster requester;
    tb_cluster storm[$];
    int unsigned stops_entered[MaxSockets];
    int unsigned lapsed = 0;  // storm cycles of a stopping socket without an offer
    int unsigned offered_in_stop = 0;
    int unsigned taken_in_stop = 0;
    requester = env.clusters[base.non_master(1)][10];
    for (int c = 0; c < 4; c++) storm.push_back(env.clusters[base.non_master(0)][c]);
    for (int c = 4; c < 6; c++) storm.push_back(env.clusters[cfg.master][c]);
    foreach (stops_entered[s]) stops_entered[s] = 0;
    prepare();

    // Each storm cluster keeps two evictions waiting, so its port sees a
    // writeback offered in every cycle. The watch runs from the cycle StopReq
    // reaches the socket to its StopAck.
    storm_on  = 1'b1;
    evictions = 0;
    fork
      begin
        int unsigned next_line = 0;
        bit was_stopping[MaxSockets];
        foreach (was_stopping[s]) was_stopping[s] = 1'b0;
        while (storm_on && !env.finished) begin
          foreach (storm[i]) begin
            tb_wb_entry entry;
            int tag;
            if (storm[i].wb_q.size() >= 2) continue;
            tag = storm[i].tag_alloc();
            if (tag < 0) continue;
            entry = new();
            entry.line =
                tb_line_of(tb_mem_addr(RegionCacheable, storm[i].socket, 200 + next_line % 16, 0));
            entry.req = storm[i].blank_req();
            entry.req.op = OpEvict;
            entry.req.attr = AttrWriteBack;
            entry.req.tag = tag_t'(tag);
            entry.req.addr = tb_line_base(entry.line);
            storm[i].wb_q.push_back(entry);
            next_line++;
            evictions++;
          end
          env.wait_cycles(1);

          for (int s = 0; s < cfg.num_sockets; s++) begin
            bit stopping;
            stopping = env.model.socket_stopped[s] && !env.model.socket_drained[s] &&
                env.model.open_epoch >= 0;
            if (stopping && !was_stopping[s]) stops_entered[s]++;
            was_stopping[s] = stopping;
          end
          foreach (storm[i]) begin
            if (!was_stopping[storm[i].socket]) continue;
            if (env.vif[storm[i].socket].cl_wb_valid[storm[i].index]) offered_in_stop++;
            else lapsed++;
            if (env.vif[storm[i].socket].cl_wb_fire_q[storm[i].index]) taken_in_stop++;
          end
        end
      end
    join_none

    for (int i = 0; i < 3; i++) begin
      rsp_status_e status;
      int epoch;
      run_lock(requester, base.locked(
               tb_mem_addr(
                   RegionUncached, requester.socket, 5, 8 * i
               ),
               AttrUncached,
               AmoAdd,
               Size8,
               128'h20 + i,
               '0
               ), 20000, status, epoch);
      if (status != RspOk)
        env.error($sformatf("lock %0d under an eviction storm was answered %s", i, status.name()));
    end
    storm_on = 1'b0;
    env.wait_cycles(10);
    $display("evict_storm: %0d evictions, %0d offer cycles and %0d writebacks taken while stopping",
             evictions, offered_in_stop, taken_in_stop);
    if (env.model.aborted.num() != 0) env.error("a stop under an eviction storm ended in an abort");
    foreach (storm[i])
      if (stops_entered[storm[i].socket] < 3)
        env.error($sformatf(
                  "socket %0d entered %0d stops during the storm, expected 3",
                  storm[i].socket,
                  stops_entered[storm[i].socket]
                  ));
    if (lapsed != 0)
      env.error($sformatf("storm clusters offered no writeback in %0d cycles of a stop", lapsed));
  endtask

  // MMIO COMMIT POINT
  // The hold timeout fires between the locked read of a read-to-clear register
  // and its completion. The lock still completes: one read, one write, the core
  // gets its result and AbortAck says committed (DR13).
  task mmio_commit();
    tb_device device;
    tb_cluster requester;
    rsp_status_e status;
    int epoch;
    int unsigned reads;
    int unsigned writes;
    string what;
    bit limit_set;
    what = "hold timeout after the locked MMIO read";
    device = env.devices[base.non_master(0)][3];
    requester = env.clusters[device.socket][11];
    prepare();
    set_hold_limit(700, limit_set);
    if (!limit_set) return;
    reads = device.mmio_reads;
    writes = device.mmio_writes;
    cfg.rmw_mmio_latency = 900;
    run_lock(
        requester, base.locked(
        tb_mmio_addr(device.socket, 3, RegReadClear, 4), AttrMmio, AmoOr, Size4, 128'h8000_0001, '0
        ), 30000, status, epoch);
    cfg.rmw_mmio_latency = 0;
    set_hold_limit(4096, limit_set);
    if (status != RspOk)
      env.error($sformatf("%s: answered %s, expected RspOk", what, status.name()));
    expect_abort(epoch, CauseHoldTimeout, what);
    if (epoch >= 0) expect_committed(epoch, requester.socket, 1'b1, what);
    if (device.mmio_reads - reads != 2 || device.mmio_writes - writes != 1)
      env.error($sformatf(
                "%s: the device saw %0d reads and %0d writes, expected the locked read, the write and its zero-length read",
                what,
                device.mmio_reads - reads,
                device.mmio_writes - writes
                ));
    if (epoch >= 0) expect_resumed(epoch, what);
    expect_logged(cfg.master, CauseHoldTimeout, epoch, -1, what);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 11, 0), what);
  endtask

  // A device that never answers the locked read: the access timeout gives the
  // core an error status, nothing is written, and the next lock succeeds (DR13).
  task mmio_dead();
    tb_device device;
    tb_cluster requester;
    rsp_status_e status;
    int epoch;
    int unsigned writes;
    string what;
    what = "device that never answers the locked read";
    device = env.devices[base.non_master(0)][2];
    requester = env.clusters[base.non_master(1)][11];
    prepare();
    writes = device.mmio_writes;
    cfg.rmw_mmio_dead = 1'b1;
    run_lock(requester, base.locked(
             tb_mmio_addr(device.socket, 2, 2, 0), AttrMmio, AmoAdd, Size8, 128'h9, '0), 30000,
             status, epoch);
    cfg.rmw_mmio_dead = 1'b0;
    if (device.mmio_writes != writes) env.error($sformatf("%s: the device was written", what));
    if (epoch >= 0) expect_resumed(epoch, what);
    expect_logged(requester.socket, AccessTimeoutCause, -1, -1, what);

    // The device model forgets the read it never answered.
    for (int i = 0; i < device.targets.size(); i++)
      if (is_rmw_node(device.targets[i].req.src) && device.targets[i].sent) begin
        device.targets.delete(i);
        i--;
      end
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 12, 0), what);
  endtask

  // Order debt of a committed lock under an abort: the posted writes held behind
  // the lock's MMIO completion are flushed before Resume, and the core sees its
  // result only after they are visible (DR14).
  task mmio_debt_abort();
    tb_device device;
    tb_cluster requester;
    int unsigned done;
    int unsigned last_seq;
    int epoch;
    string what;
    bit limit_set;
    what = "committed MMIO lock with debt under an abort";
    device = env.devices[base.non_master(0)][0];
    requester = env.clusters[device.socket][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    prepare();
    set_hold_limit(700, limit_set);
    if (!limit_set) return;

    done = requester.locks_done;
    cfg.rmw_confirm_latency = 900;
    requester.push_locked(
        base.locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h51, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    while (env.model.rmw_open[requester.socket] == 0 && !env.finished) env.wait_cycles(1);
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
    last_seq = device.next_seq;

    // producer-consumer order at the moment the core sees its result
    while (requester.locks_done == done && !env.finished) begin
      env.wait_cycles(1);
      if (env.cycle > requester.last_accept_cycle + 30000) break;
    end
    cfg.rmw_confirm_latency = 0;
    set_hold_limit(4096, limit_set);
    epoch = lock_of(requester).epoch;
    if (requester.locks_done == done) begin
      env.error($sformatf("%s: the lock was never answered", what));
      return;
    end
    if (posted_open_below(device, last_seq) != 0)
      env.error($sformatf(
                "%s: the core got its result with %0d older posted writes not yet visible",
                what,
                posted_open_below(
                    device, last_seq
                )
                ));
    if (!env.model.resume_sent_all(epoch))
      env.error($sformatf("%s: the result left before Resume %0d", what, epoch));
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf(
                "%s: answered %s, expected RspOk", what, requester.last_lock_rsp.status.name()));
    expect_abort(epoch, CauseHoldTimeout, what);
    expect_committed(epoch, requester.socket, 1'b1, what);
    for (int s = 0; s < cfg.num_sockets; s++)
      if (s != cfg.master && !(env.model.flush_acked.exists(
              epoch
          ) && env.model.flush_acked[epoch][s]))
        env.error($sformatf("%s: socket %0d never flushed before Resume %0d", what, s, epoch));
    expect_resumed(epoch, what);
    expect_logged(cfg.master, CauseHoldTimeout, epoch, -1, what);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 13, 0), what);
  endtask

  // Page-split lock of a cacheable line into a device register (DR15). A hold
  // timeout after the first write completes both writes and poisons nothing. A
  // poisoned cacheable read stops the lock before the register is read.
  task split_mmio(bit poisoned);
    tb_cluster requester;
    fab_req_t req;
    paddr_t high;
    rsp_status_e status;
    int epoch;
    tb_lock lock;
    line_addr_t low_line;
    line_addr_t high_line;
    string what;
    requester = env.clusters[base.non_master(0)][4];
    what = poisoned ? "cacheable-to-MMIO split lock with a poisoned read" :
        "cacheable-to-MMIO split lock held past the limit";
    prepare();
    req = base.locked(
        tb_mem_addr(
            RegionCacheable, requester.socket, 63, 60
        ),
        AttrWriteBack,
        AmoAdd,
        Size8,
        128'h0a0b_0c0d_0e0f_1011,
        '0
    );
    req.attr_hi = AttrMmio;
    high = tb_mmio_addr(requester.socket, 1, 3, 0);
    req.page_hi = high[PaW-1:PageOffsetW];
    low_line = tb_line_of(req.addr);
    high_line = tb_line_of(high);

    if (poisoned) begin
      env.mem.poisoned[low_line] = 1'b1;
      run_lock(requester, req, 30000, status, epoch);
    end else begin
      run_slow_write(requester, req, status, epoch);
    end
    lock = lock_of(requester);
    if (lock == null) return;

    if (lock.read_issue_cycle.exists(
            high_line
        ) && !(lock.read_return_cycle.exists(
            low_line
        ) && lock.read_issue_cycle[high_line] > lock.read_return_cycle[low_line]))
      env.error($sformatf("%s: the MMIO line was read before the cacheable read returned", what));
    if (poisoned) begin
      if (status != RspFaultPoison)
        env.error($sformatf("%s: answered %s, expected RspFaultPoison", what, status.name()));
      if (lock.read_seen.exists(high_line))
        env.error($sformatf("%s: the device register was read", what));
      if (lock.writes_seen != 0) env.error($sformatf("%s: a line was written", what));
      env.mem.poisoned.delete(low_line);
    end else begin
      if (status != RspOk)
        env.error($sformatf("%s: answered %s, expected RspOk", what, status.name()));
      if (lock.writes_seen != 2)
        env.error($sformatf("%s: %0d lines written, expected both", what, lock.writes_seen));
      if (env.mem.poisoned.exists(low_line))
        env.error($sformatf("%s: the cacheable line was poisoned", what));
      expect_abort(epoch, CauseHoldTimeout, what);
      if (epoch >= 0) expect_committed(epoch, requester.socket, 1'b1, what);
      expect_logged(cfg.master, CauseHoldTimeout, epoch, -1, what);
    end
    if (epoch >= 0) expect_resumed(epoch, what);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, requester.socket, 14, 0), what);
  endtask

  // Raised hold limit on the master, another copy reset alone, then a long hold:
  // the reset copy is not released before Resume (DR16). The reset copy's own
  // local limit is lowered below the hold, so only the limit carried by StopReq
  // keeps it stopped. A hold longer than the default local limit would take
  // over two minutes at four sockets.
  task hold_limit_reset();
    localparam int unsigned OwnLocalLimit = 8192;
    localparam int unsigned HoldCycles = 12000;
    bit limit_set;
    bit error;
    logic [31:0] rdata;
    int unsigned target;
    int epoch;
    longint stopped_from;
    tb_cluster requester;
    target = base.non_master(0);
    requester = env.clusters[(cfg.num_sockets>2)?base.non_master(1) : cfg.master][2];
    prepare();
    set_hold_limit(2 * HoldCycles, limit_set);
    if (!limit_set) return;

    env.reset_socket(target, 8);
    env.wait_cycles(3000);
    apb_access(target, 1'b1, RegTimerLocal, 32'(OwnLocalLimit), rdata, error);
    if (error) begin
      env.error("the local limit of the reset copy cannot be lowered over APB");
      return;
    end
    cfg.active_sockets_mask = 1 << target;
    base.random_traffic(100, 0);
    env.set_traffic(1'b1);
    cfg.rmw_write_latency = HoldCycles;
    requester.push_locked(
        base.locked(
        tb_mem_addr(RegionUncached, target, 1, 0), AttrUncached, AmoAdd, Size8, 128'h61, '0));
    while (!(env.model.holder != null && env.model.holder.write_issued) && !env.finished)
      env.wait_cycles(1);
    if (env.model.holder == null) begin
      env.error("the long hold never reached its write");
      return;
    end
    epoch = env.model.holder.epoch;
    stopped_from = env.model.stop_time[epoch];
    env.wait_cycles(100);
    cfg.rmw_write_latency = 0;

    // The reset copy stays stopped until Resume.
    while (!(env.model.resume_sent.exists(
        epoch
    ) && env.model.resume_sent[epoch][target]) && !env.finished) begin
      env.wait_cycles(1);
      if (env.vif[target].cl_req_ready != '0) begin
        env.error($sformatf("socket %0d was released during the hold of epoch %0d", target, epoch));
        break;
      end
    end
    if (env.cycle - stopped_from <= OwnLocalLimit)
      env.error($sformatf(
                "socket %0d was stopped for %0d cycles only, not past its own local limit",
                target,
                env.cycle - stopped_from
                ));
    base.wait_locks(requester, 1, 4 * HoldCycles);
    env.set_traffic(1'b0);
    if (requester.last_lock_rsp.status != RspOk)
      env.error($sformatf("the long hold was answered %s", requester.last_lock_rsp.status.name()));
    if (env.model.aborted.num() != 0) env.error("the long hold ended in an abort");
  endtask

  // MMIO READ DROPPED BY A RESET OF ITS TARGET
  // A cluster's MMIO read is taken by a root port of another copy, which is then
  // reset, alone or as the master while its own cluster's lock is stopping the
  // system. Until the fabric answers the read, the cluster's port cannot drain.
  // With the answer at the end of its window, the first stop after the restart
  // times out and names the port, the fabric's RspError comes after that stop's
  // Resume, and the lock after it completes without an abort. With the answer
  // aimed inside that first stop, before the stop limit, the stop completes
  // once the answer has come and the lock is served without an abort.
  task reset_mmio_target(bit master_holds, bit answer_in_stop);
    localparam int unsigned Port = 2;
    localparam int unsigned ReadySlack = 64;  // valid gaps and random ready at the port
    // The StopAck and the Grant must still fit before the stop limit.
    localparam int unsigned StopTail = 400;
    int unsigned reader_socket;
    int unsigned target;
    int unsigned waited;
    int epoch;
    int tag;
    tb_cluster reader;
    tb_cluster requester;
    tb_device device;
    fab_req_t req;
    rsp_status_e status;
    logic [31:0] rdata;
    bit error;
    longint accepted;
    longint stop_start;
    longint aimed;
    longint answered_at;
    longint lock_done_at;
    string what;

    // A stuck port on a peer is seen in its AbortAck on the link. Two sockets
    // have one peer, so there a reset peer leaves the master's own cluster
    // waiting.
    if (master_holds) begin
      target = cfg.master;
      reader_socket = base.non_master(2);
      what = "MMIO read dropped by a reset of the holding master";
    end else if (cfg.num_sockets > 2) begin
      target = base.non_master(1);
      reader_socket = base.non_master(0);
      what = "MMIO read dropped by a reset of its target";
    end else begin
      target = base.non_master(0);
      reader_socket = cfg.master;
      what = "MMIO read dropped by a reset of its target";
    end
    if (answer_in_stop) what = {what, ", answered during the next stop"};
    reader = env.clusters[reader_socket][2];
    requester = env.clusters[reader_socket][7];
    device = env.devices[target][Port];
    prepare();

    // READ TAKEN, THEN THE TARGET RESETS
    req = reader.blank_req();
    req.op = OpReadNoSnoop;
    req.attr = AttrMmio;
    req.addr = tb_mmio_addr(target, Port, 3, 0);
    req.byte_en = 64'hff;
    if (!reader.issue(TxnMmioRead, req)) begin
      env.error($sformatf("%s: cluster %0d.%0d has no free tag", what, reader_socket, reader.index
                ));
      return;
    end
    waited = 0;
    while (!(device.targets.size() != 0 && device.targets[0].sent) && waited < 2000 &&
           !env.finished) begin
      env.wait_cycles(1);
      waited++;
    end
    if (device.targets.size() == 0 || !device.targets[0].sent) begin
      env.error($sformatf("%s: root port %0d.%0d never sent the read", what, target, Port));
      return;
    end
    tag = int'(device.targets[0].req.tag);
    accepted = reader.outstanding[tag].accept_cycle;
    if (master_holds) begin
      tb_cluster holder;
      holder = env.clusters[cfg.master][5];
      holder.push_locked(
          base.locked(
          tb_mem_addr(RegionUncached, cfg.master, 6, 0), AttrUncached, AmoAdd, Size8, 128'h11, '0));
      while (!(env.model.holder != null && env.model.holder.socket == cfg.master) &&
             env.cycle < accepted + 1000 && !env.finished)
      env.wait_cycles(1);
      if (env.model.holder == null || env.model.holder.socket != cfg.master) begin
        env.error($sformatf("%s: the master's own lock was never selected", what));
        return;
      end
      if (device.targets.size() == 0) begin
        env.error($sformatf("%s: the read completed before the reset", what));
        return;
      end
    end
    env.reset_socket(target, 8);
    env.wait_cycles(1500);

    // The reset copy's interrupt enable is back at zero.
    for (int s = 0; s < cfg.num_sockets; s++) begin
      apb_access(s, 1'b1, RegErrStatus, 32'h1, rdata, error);
      apb_access(s, 1'b1, RegIrqStatus, 32'h3, rdata, error);
      apb_access(s, 1'b1, RegIrqEnable, 32'h1, rdata, error);
    end

    if (answer_in_stop) begin
      // FABRIC ANSWERS INSIDE THE FIRST STOP
      tb_lock lock;
      int unsigned done;
      int unsigned in_stop;
      longint limit_at;
      done = requester.locks_done;
      in_stop = env.owed_in_stop;
      requester.push_locked(
          base.locked(
          tb_mem_addr(RegionUncached, reader_socket, 4, 0), AttrUncached, AmoAdd, Size8, 128'h9, '0
          ));
      epoch  = -1;
      waited = 0;
      while (waited < 4000 && !env.finished) begin
        lock = lock_of(requester);
        if (lock != null && lock.epoch >= 0 && env.stopping_in(reader_socket, lock.epoch)) begin
          epoch = lock.epoch;
          break;
        end
        env.wait_cycles(1);
        waited++;
      end
      if (epoch < 0) begin
        env.error($sformatf("%s: the lock's StopReq never reached socket %0d", what, reader_socket
                  ));
        return;
      end
      stop_start = env.model.stop_time[epoch];
      limit_at   = stop_start + cfg.stop_timeout - StopTail;
      if (limit_at > accepted + cfg.completion_timeout)
        limit_at = accepted + cfg.completion_timeout;
      if (limit_at <= env.cycle + 1) begin
        env.error($sformatf(
                  "%s: no cycle left inside the stop of epoch %0d before its limit", what, epoch));
        return;
      end
      aimed = longint'($urandom_range(int'(limit_at - env.cycle - 1))) + env.cycle + 1;
      if (!env.aim_owed(reader.node, tag_t'(tag), aimed)) return;

      base.wait_locks(requester, done + 1, 20000);
      lock_done_at = env.cycle;
      status = requester.last_lock_rsp.status;
      answered_at = reader.last_fabric_error;
      if (status != RspOk)
        env.error(
            $sformatf(
            "%s: the lock of epoch %0d was answered %s, expected RspOk", what, epoch, status.name()
            ));
      if (env.model.aborted.exists(epoch))
        env.error(
            $sformatf(
            "%s: epoch %0d was aborted with %s", what, epoch, env.model.abort_cause_of[epoch].name()
            ));
      if (reader.outstanding.exists(tag) || reader.fabric_errors != 1)
        env.error($sformatf(
                  "%s: the reader got %0d error completions by the end of the lock, expected 1",
                  what,
                  reader.fabric_errors
                  ));
      else if (answered_at < aimed || answered_at > aimed + ReadySlack)
        env.error($sformatf(
                  "%s: the error completion reached the reader in cycle %0d, aimed at %0d",
                  what,
                  answered_at,
                  aimed
                  ));
      else if (answered_at >= lock_done_at)
        env.error($sformatf(
                  "%s: the lock was answered in cycle %0d, before the reader's port had drained (%0d)",
                  what,
                  lock_done_at,
                  answered_at
                  ));
      if (env.owed_in_stop != in_stop + 1)
        env.error(
            $sformatf(
            "%s: the answer did not land inside the stop of epoch %0d before its limit", what, epoch
            ));
      $display(
          "%s: read of cluster %0d.%0d taken in cycle %0d, stop %0d from cycle %0d, limit at %0d, RspError aimed at %0d and seen in %0d, lock answered in %0d",
          what, reader_socket, reader.index, accepted, epoch, stop_start,
          stop_start + cfg.stop_timeout, aimed, answered_at, lock_done_at);
      expect_resumed(epoch, what);
      expect_lock_ok(requester, tb_mem_addr(RegionUncached, reader_socket, 5, 0), what);
      return;
    end

    // FIRST STOP TIMES OUT ON THE READER
    run_lock(
        requester, base.locked(
        tb_mem_addr(RegionUncached, reader_socket, 4, 0), AttrUncached, AmoAdd, Size8, 128'h9, '0),
        20000, status, epoch);
    if (status != RspFaultAbort)
      env.error($sformatf(
                "%s: the first lock was answered %s, expected RspFaultAbort", what, status.name()));
    expect_abort(epoch, CauseStopTimeout, what);
    if (epoch >= 0) begin
      expect_abort_acks(epoch, reader_socket, reader.index, what);
      expect_resumed(epoch, what);
    end
    expect_logged(cfg.master, CauseStopTimeout, epoch, reader.index, what);
    if (!reader.outstanding.exists(tag))
      env.error($sformatf(
                "%s: the read was answered before the stop timed out, at cycle %0d",
                what,
                reader.last_fabric_error
                ));

    // FABRIC ANSWERS, THEN A CLEAN LOCK
    waited = 0;
    while (reader.outstanding.exists(
        tag
    ) && waited < cfg.completion_timeout && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    if (reader.fabric_errors != 1)
      env.error($sformatf(
                "%s: the reader got %0d error completions from the fabric, expected 1",
                what,
                reader.fabric_errors
                ));
    else if (reader.last_fabric_error > accepted + cfg.completion_timeout + ReadySlack)
      env.error($sformatf(
                "%s: the error completion came %0d cycles after the read, above the completion timeout",
                what,
                reader.last_fabric_error - accepted
                ));
    $display(
        "%s: read of cluster %0d.%0d taken in cycle %0d, epoch %0d aborted, RspError in cycle %0d",
        what, reader_socket, reader.index, accepted, epoch, reader.last_fabric_error);
    expect_lock_ok(requester, tb_mem_addr(RegionUncached, reader_socket, 5, 0), what);
  endtask

  // SNOOP OF A BLOCKED WRITEBACK
  // A cluster evicts a dirty line after its port has drained. The executor's read
  // snoops it, the snoop is answered with the data from the blocked writeback, and
  // the home discards the writeback after Resume (R2).
  task snoop_blocked_wb();
    tb_cluster owner;
    tb_cluster requester;
    tb_home home;
    tb_wb_entry entry;
    fab_req_t req;
    line_addr_t line;
    rsp_status_e status;
    int epoch;
    int unsigned discarded;
    int unsigned socket;
    socket = base.non_master(0);
    owner = env.clusters[socket][8];
    requester = env.clusters[base.non_master(1)][12];
    line = tb_line_of(tb_mem_addr(RegionCacheable, socket, 44, 0));
    home = env.homes[socket][tb_slice_of(tb_line_base(line))];
    prepare();

    req = owner.blank_req();
    req.op = OpReadUnique;
    req.attr = AttrWriteBack;
    req.addr = tb_line_base(line);
    req.byte_en = '1;
    void'(owner.issue(TxnStore, req));
    while (!(owner.cache_owned.exists(
        line
    ) && owner.cache_owned[line]) && !env.finished)
      env.wait_cycles(1);
    discarded = home.discarded;

    requester.push_locked(base.locked(
                          tb_mem_addr(
                              RegionCacheable, socket, 44, 60
                          ),
                          AttrWriteBack,
                          AmoAdd,
                          Size8,
                          128'h0606_0606_0606_0606,
                          '0
                          ));
    while (!env.model.socket_drained[socket] && !env.finished) env.wait_cycles(1);

    entry = new();
    entry.line = line;
    entry.req = owner.blank_req();
    entry.req.op = OpWriteBack;
    entry.req.attr = AttrWriteBack;
    entry.req.addr = tb_line_base(line);
    entry.req.byte_en = '1;
    entry.req.data = owner.cache_data[line];
    entry.req.tag = tag_t'(owner.tag_alloc());
    owner.cache_owned.delete(line);
    owner.cache_data.delete(line);
    owner.wb_q.push_back(entry);

    base.wait_locks(requester, 1, 20000);
    status = requester.last_lock_rsp.status;
    epoch  = lock_of(requester).epoch;
    if (status != RspOk)
      env.error($sformatf("snoop of a blocked writeback: lock answered %s", status.name()));
    if (!entry.snooped)
      env.error("the executor's snoop was not answered from the writeback blocked at the port");
    while (!owner.quiet() && !env.finished) env.wait_cycles(1);
    if (home.discarded != discarded + 1)
      env.error($sformatf(
                "the home discarded %0d writebacks after Resume, expected the one snooped",
                home.discarded - discarded
                ));
    if (env.model.aborted.num() != 0) env.error("snoop of a blocked writeback: a stop aborted");
  endtask

  // DIRECTORY OVERFLOW DURING A STOP
  // Home slices with a two-entry directory back-invalidate for the reads that
  // are in flight when they stop (R4).
  task dir_overflow_stop();
    int unsigned forced;
    prepare();
    base.random_traffic(150, 3);
    env.set_traffic(1'b1);
    env.wait_cycles(6000);
    base.wait_lock_budgets(60000);
    env.set_traffic(1'b0);
    forced = 0;
    for (int s = 0; s < cfg.num_sockets; s++)
      for (int h = 0; h < NumHomeSlices; h++) forced += env.homes[s][h].stopped_back_invalidations;
    $display("back-invalidations needed by a request while the slice was stopped: %0d", forced);
    if (forced == 0) env.error("no back-invalidation was needed while a home slice was stopped");
    if (env.model.aborted.num() != 0)
      env.error("a directory overflow during a stop caused an abort");
  endtask

  // CONFIGURATION
  function void configure();
    case (cfg.test_name)
      "stop_stuck_cluster", "stop_stuck_root_port", "stop_stuck_home", "hold_stuck_single",
          "hold_stuck_split", "flush_stuck", "mmio_commit", "mmio_dead", "mmio_debt_abort",
          "split_mmio_abort", "split_mmio_poison", "link_loss_stale", "flush_abort",
          "init_timeout":
      cfg.max_cycles = 60000;
      "abort_tail", "init_floor": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 200;
        cfg.max_cycles = 80000;
      end
      "hold_limit_reset": begin
        cfg.lock_permille = 0;
        cfg.max_cycles = 80000;
      end
      "reset_mmio_target", "reset_mmio_master", "reset_mmio_in_stop": begin
        cfg.device_latency_min = 300;
        cfg.device_latency_max = 300;
        cfg.max_cycles = 80000;
      end
      "stop_offer": begin
        foreach (cfg.link_latency_fixed[i, j]) cfg.link_latency_fixed[i][j] = 60;
        cfg.valid_gap_pct = 0;
        cfg.scrub_permille = 0;
        cfg.max_cycles = 60000;
      end
      "evict_storm": begin
        cfg.valid_gap_pct = 0;
        cfg.max_cycles = 60000;
      end
      "dir_overflow_stop": begin
        cfg.dir_capacity = 2;
        cfg.lock_permille = 20;
        cfg.lock_mmio = 1'b0;
        cfg.active_clusters = 8;
        cfg.weight_uc_read = 0;
        cfg.weight_uc_write = 0;
        cfg.weight_mmio_read = 0;
        cfg.weight_mmio_write = 0;
        cfg.max_cycles = 100000;
      end
      default: ;
    endcase
  endfunction
endclass

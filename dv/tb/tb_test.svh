// Top-level tests, chosen by name
class tb_test;
  tb_env env;
  tb_cfg cfg;
  tb_test_far far;
  tb_test_recovery recovery;
  tb_test_resync resync;
  tb_test_initphase initphase;
  tb_test_crossing crossing;
  tb_test_regs regs;
  tb_test_corner corner;
  tb_test_group group;
  tb_test_group_cex group_cex;

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    far = new(env);
    recovery = new(this);
    resync = new(this);
    initphase = new(this);
    crossing = new(this);
    regs = new(this);
    corner = new(this);
    group = new(this);
    group_cex = new(this);
  endfunction

  function int unsigned non_master(int unsigned pick);
    return (cfg.master + 1 + pick % (cfg.num_sockets - 1)) % cfg.num_sockets;
  endfunction

  function fab_req_t locked(paddr_t addr, mem_attr_e attr, amo_op_e amo, amo_size_e size,
                            logic [127:0] operand, logic [127:0] compare);
    fab_req_t req;
    req = '0;
    req.op = OpLocked;
    req.attr = attr;
    req.addr = addr;
    req.amo = amo;
    req.size = size;
    req.operand = operand;
    req.compare = compare;
    req.tenant = 6'd1;
    return req;
  endfunction

  task wait_locks(tb_cluster cluster, int unsigned count, int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (cluster.locks_done < count && waited < limit && !env.finished) begin
      env.wait_cycles(8);
      waited += 8;
    end
    if (cluster.locks_done < count)
      env.error($sformatf(
                "locked request of cluster %0d.%0d not answered within %0d cycles",
                cluster.socket,
                cluster.index,
                limit
                ));
  endtask

  task wait_lock_budgets(int unsigned limit);
    int unsigned waited;
    bit pending;
    waited = 0;
    do begin
      pending = 1'b0;
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int c = 0; c < NumClusters; c++)
      if (env.clusters[s][c].lock_budget != 0 || env.clusters[s][c].lock_outstanding)
        pending = 1'b1;
      if (pending) begin
        env.wait_cycles(64);
        waited += 64;
      end
    end while (pending && waited < limit && !env.finished);
    if (pending) env.error($sformatf("random locked requests still open after %0d cycles", limit));
  endtask

  // Cycles from the accepted request to the last cluster port opening again
  function longint release_latency(longint accepted);
    longint last;
    last = 0;
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int c = 0; c < NumClusters; c++)
    if (env.ready_rise[s][c] > last) last = env.ready_rise[s][c];
    if (last <= accepted) return -1;
    return last + 1 - accepted;
  endfunction

  task measure_lock(tb_cluster cluster, fab_req_t req, string label, bit checked);
    longint accepted;
    longint latency;
    int unsigned done;
    done = cluster.locks_done;
    cluster.push_locked(req);
    while (!(cluster.outstanding.num() != 0 && cluster.req_q.size() == 0) && !env.finished)
      env.wait_cycles(1);
    accepted = cluster.last_accept_cycle;
    wait_locks(cluster, done + 1, 8000);
    env.wait_cycles(1000);
    latency = release_latency(accepted);
    if (checked) begin
      $display("latency %s: %0d cycles (limit 6 x 100 + 120 = 720)", label, latency);
      if (latency < 0 || latency > 720)
        env.error($sformatf("%s lock took %0d cycles, above 720", label, latency));
    end else begin
      $display("latency %s: %0d cycles (reported only)", label, latency);
    end
  endtask

  function void random_traffic(int unsigned permille, int unsigned locks_per_cluster);
    cfg.traffic_permille = permille;
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int c = 0; c < NumClusters; c++)
    if (c < cfg.active_clusters && cfg.lock_permille != 0)
      env.clusters[s][c].lock_budget = locks_per_cluster;
  endfunction

  function void dma_budget(int unsigned count);
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int r = 0; r < NumRootPorts; r++) env.devices[s][r].dma_budget = count;
  endfunction

  // TESTS
  task smoke_lock();
    tb_cluster requester;
    tb_cluster local_requester;
    requester = env.clusters[non_master(0)][3];
    local_requester = env.clusters[cfg.master][0];
    env.wait_cycles(1200);
    requester.push_locked(locked(
                          tb_mem_addr(
                              RegionUncached, requester.socket, 2, 8
                          ),
                          AttrUncached,
                          AmoAdd,
                          Size8,
                          128'h1_0000_0001,
                          '0
                          ));
    wait_locks(requester, 1, 20000);
    local_requester.push_locked(locked(
                                tb_mem_addr(
                                    RegionUncached, requester.socket, 2, 8
                                ),
                                AttrUncached,
                                AmoCas,
                                Size4,
                                128'h5a5a_5a5a,
                                '0
                                ));
    wait_locks(local_requester, 1, 20000);
  endtask

  task latency();
    tb_cluster   requester;
    int unsigned socket;
    int unsigned remote;
    socket = non_master(1);
    remote = non_master(2);
    requester = env.clusters[socket][5];
    env.wait_cycles(2000);
    measure_lock(requester, locked(
                 tb_mem_addr(RegionUncached, socket, 3, 16), AttrUncached, AmoAdd, Size8, 128'd7, '0
                 ), "uncached single-line", 1'b1);
    measure_lock(requester, locked(
                 tb_mem_addr(RegionUncached, socket, 4, 60), AttrUncached, AmoAdd, Size8, 128'd9, '0
                 ), "uncached split-line", 1'b1);
    measure_lock(
        requester, locked(
        tb_mem_addr(RegionUncached, remote, 5, 16), AttrUncached, AmoAdd, Size8, 128'd11, '0),
        $sformatf("remote-home single-line (home on socket %0d)", remote), 1'b0);
    measure_lock(
        requester, locked(
        tb_mem_addr(RegionUncached, remote, 6, 60), AttrUncached, AmoAdd, Size8, 128'd13, '0),
        $sformatf("remote-home split-line (home on socket %0d)", remote), 1'b0);
  endtask

  task traffic_quiesce();
    env.wait_cycles(1200);
    random_traffic(120, 2);
    dma_budget(60);
    env.set_traffic(1'b1);
    env.wait_cycles(12000);
    wait_lock_budgets(60000);
    env.set_traffic(1'b0);
    if (env.model.aborted.num() != 0) env.error("a stop under traffic ended in an abort");
    if (env.open_reads_at_stop == 0 || env.open_writebacks_at_stop == 0 ||
        env.open_snoops_at_stop == 0 || env.open_io_at_stop == 0)
      env.error("some kind of traffic was never open at a StopReq");
  endtask

  task contention();
    env.wait_cycles(1200);
    random_traffic(0, 2);
    env.set_traffic(1'b1);
    wait_lock_budgets(cfg.max_cycles);
    env.set_traffic(1'b0);
  endtask

  // A second socket's lock arrives while the first one's stop is running
  task lock_mid_quiesce();
    tb_cluster first;
    tb_cluster second;
    first  = env.clusters[non_master(0)][1];
    second = env.clusters[non_master(1)][2];
    env.wait_cycles(1200);
    random_traffic(80, 0);
    env.set_traffic(1'b1);
    first.push_locked(
        locked(
        tb_mem_addr(RegionUncached, first.socket, 1, 0), AttrUncached, AmoOr, Size4, 128'hf0, '0));
    while (env.model.open_epoch < 0 && !env.finished) env.wait_cycles(1);
    env.wait_cycles(3);
    second.push_locked(
        locked(
        tb_mem_addr(RegionUncached, first.socket, 1, 2), AttrUncached, AmoXor, Size4, 128'h0f0f, '0
        ));
    wait_locks(first, 1, 20000);
    wait_locks(second, 1, 20000);
    env.set_traffic(1'b0);
  endtask

  // Page-split lock whose second page is a device register
  task split_cache_mmio();
    tb_cluster requester;
    fab_req_t req;
    paddr_t high;
    requester = env.clusters[non_master(0)][4];
    env.wait_cycles(1200);
    random_traffic(150, 0);
    env.set_traffic(1'b1);
    env.wait_cycles(800);
    req = locked(
        tb_mem_addr(
            RegionCacheable, requester.socket, 63, 60
        ),
        AttrWriteBack,
        AmoAdd,
        Size8,
        128'h0102_0304_0506_0708,
        '0
    );
    req.attr_hi = AttrMmio;
    high = tb_mmio_addr(requester.socket, 1, 0, 0);
    req.page_hi = high[PaW-1:PageOffsetW];
    requester.push_locked(req);
    wait_locks(requester, 1, 20000);
    req.addr = tb_mem_addr(RegionCacheable, requester.socket, 63, 62);
    req.amo  = AmoSwap;
    req.size = Size4;
    requester.push_locked(req);
    wait_locks(requester, 2, 20000);
    env.set_traffic(1'b0);
  endtask

  // A device sends a DMA read and then DMA writes just before a stop
  task posted_behind_np();
    tb_device  device;
    tb_cluster requester;
    device = env.devices[non_master(0)][2];
    requester = env.clusters[non_master(1)][6];
    env.wait_cycles(1200);
    for (int i = 0; i < 4; i++) begin
      void'(device.new_dma_read(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0)));
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + 8 + i, 0), '1,
                           device.random_line());
    end
    requester.push_locked(
        locked(
        tb_mem_addr(RegionUncached, requester.socket, 0, 0), AttrUncached, AmoAdd, Size2, 128'h3, '0
        ));
    wait_locks(requester, 1, 20000);
  endtask

  // A device posts writes and then completes a core's MMIO read across a stop
  task posted_cpl_stop();
    tb_device  device;
    tb_cluster reader;
    tb_cluster requester;
    fab_req_t  req;
    device = env.devices[non_master(0)][1];
    reader = env.clusters[device.socket][7];
    requester = env.clusters[non_master(1)][8];
    cfg.device_latency_min = 150;
    cfg.device_latency_max = 250;
    env.wait_cycles(1200);
    for (int round = 0; round < 4; round++) begin
      req = reader.blank_req();
      req.op = OpReadNoSnoop;
      req.attr = AttrMmio;
      req.addr = tb_mmio_addr(device.socket, 1, 2, 0);
      req.byte_en = 64'hff;
      void'(reader.issue(TxnMmioRead, req));
      env.wait_cycles(60 + 20 * round);
      for (int i = 0; i < 6; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
      requester.push_locked(locked(
                            tb_mem_addr(
                                RegionUncached, requester.socket, 0, 0
                            ),
                            AttrUncached,
                            AmoAdd,
                            Size4,
                            128'h1,
                            '0
                            ));
      wait_locks(requester, round + 1, 20000);
    end
  endtask

  // The lock's own MMIO read completes behind posted writes held during the hold
  task locked_mmio_flush();
    tb_device  device;
    tb_cluster requester;
    device = env.devices[non_master(0)][0];
    requester = env.clusters[non_master(1)][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    env.wait_cycles(1200);
    for (int round = 0; round < 3; round++) begin
      requester.push_locked(
          locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h11, '0));
      while (env.model.holder == null && !env.finished) env.wait_cycles(1);
      while (env.model.rmw_open[requester.socket] == 0 && !env.finished) env.wait_cycles(1);
      for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
      wait_locks(requester, round + 1, 20000);
      if (!env.model.flushed.exists(env.model.all_locks[$].epoch) && cfg.num_sockets > 1)
        env.error($sformatf(
                  "locked MMIO read behind held posted writes ran no flush (epoch %0d)",
                  env.model.all_locks[$].epoch
                  ));
    end
  endtask

  // Writeback buffers full when the stop arrives
  task full_wb_stop();
    env.wait_cycles(1200);
    cfg.cache_lines = 2;
    cfg.wb_depth = 2;
    cfg.weight_store = 80;
    cfg.ready_pct = 40;
    random_traffic(300, 1);
    env.set_traffic(1'b1);
    env.wait_cycles(6000);
    wait_lock_budgets(60000);
    env.set_traffic(1'b0);
    if (env.model.aborted.num() != 0)
      env.error("a full writeback buffer at StopReq caused an abort");
  endtask

  // Locked read of a read-to-clear register, then a core reads it back
  task confirm_rc();
    tb_cluster requester;
    tb_cluster reader;
    fab_req_t  req;
    tb_device  device;
    requester = env.clusters[non_master(0)][10];
    reader = env.clusters[cfg.master][11];
    device = env.devices[non_master(0)][3];
    env.wait_cycles(1200);
    requester.push_locked(
        locked(
        tb_mmio_addr(device.socket, 3, RegReadClear, 4), AttrMmio, AmoOr, Size4, 128'h8000_0001, '0
        ));
    wait_locks(requester, 1, 20000);
    env.wait_cycles(200);
    req = reader.blank_req();
    req.op = OpReadNoSnoop;
    req.attr = AttrMmio;
    req.addr = tb_mmio_addr(device.socket, 3, RegReadClear, 0);
    req.byte_en = 64'hff;
    void'(reader.issue(TxnMmioRead, req));
  endtask

  // DMA writes stream while a core's MMIO read is outstanding at StopReq
  task dma_fill_posted();
    tb_device  device;
    tb_cluster reader;
    tb_cluster requester;
    fab_req_t  req;
    device = env.devices[non_master(0)][2];
    reader = env.clusters[device.socket][12];
    requester = env.clusters[non_master(1)][13];
    cfg.device_latency_min = 300;
    cfg.device_latency_max = 300;
    env.wait_cycles(1200);
    req = reader.blank_req();
    req.op = OpReadNoSnoop;
    req.attr = AttrMmio;
    req.addr = tb_mmio_addr(device.socket, 2, 3, 0);
    req.byte_en = 64'hf;
    void'(reader.issue(TxnMmioRead, req));
    env.wait_cycles(40);
    for (int i = 0; i < 40; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + (i % 16), 0),
                           '1, device.random_line());
    requester.push_locked(
        locked(
        tb_mem_addr(RegionUncached, requester.socket, 1, 0), AttrUncached, AmoAdd, Size8, 128'h5, '0
        ));
    wait_locks(requester, 1, 20000);
    if (env.model.aborted.num() != 0) env.error("the DMA stream at StopReq caused an abort");
  endtask

  // The hold watchdog fires around the moment the holder commits
  task abort_unlock();
    tb_cluster requester;
    int unsigned offsets[6] = '{3900, 3980, 4020, 4050, 4080, 4140};
    requester = env.clusters[non_master(0)][2];
    env.wait_cycles(1200);
    foreach (offsets[i]) begin
      cfg.rmw_write_latency = offsets[i];
      requester.push_locked(locked(
                            tb_mem_addr(
                                RegionUncached, requester.socket, 7, 8
                            ),
                            AttrUncached,
                            AmoAdd,
                            Size8,
                            128'h100 + i,
                            '0
                            ));
      wait_locks(requester, i + 1, 30000);
      env.wait_cycles(500);
    end
    cfg.rmw_write_latency = 0;
    requester.push_locked(
        locked(
        tb_mem_addr(RegionUncached, requester.socket, 7, 8), AttrUncached, AmoAdd, Size8, 128'h1, '0
        ));
    wait_locks(requester, $size(offsets) + 1, 30000);
    if (env.model.aborted.num() == 0)
      env.error("no hold timeout fired, the abort and Unlock never crossed");
  endtask

  // One lost or repeated link message
  task link_fault();
    int unsigned type_code;
    if (!$value$plusargs("fault_type=%d", type_code)) type_code = MsgStopReq;
    cfg.fault_enable = 1'b1;
    cfg.fault_type = msg_type_e'(type_code);
    cfg.fault_duplicate = $test$plusargs("fault_dup");
    case (cfg.fault_type)
      MsgLockReq, MsgStopAck, MsgUnlock, MsgFlushAck, MsgAbortAck: begin
        cfg.fault_source = non_master(0);
        cfg.fault_destination = cfg.master;
      end
      default: begin
        cfg.fault_source = cfg.master;
        cfg.fault_destination = non_master(0);
      end
    endcase
    env.wait_cycles(1200);
    cfg.active_clusters = 4;
    random_traffic(60, 3);
    env.set_traffic(1'b1);
    wait_lock_budgets(120000);
    env.set_traffic(1'b0);
    recovery.check_link_fault();
  endtask

  // Reset of one socket alone in mid-traffic, with an access right after it
  task reset_one(int unsigned target_kind);
    int unsigned target;
    tb_cluster   requester;
    env.wait_cycles(1200);
    cfg.active_clusters = 6;
    random_traffic(80, 4);
    dma_budget(20);
    env.set_traffic(1'b1);
    requester = env.clusters[non_master(0)][0];
    requester.push_locked(
        locked(
        tb_mem_addr(RegionUncached, requester.socket, 5, 0), AttrUncached, AmoAdd, Size8, 128'h1, '0
        ));
    case (target_kind)
      0: target = cfg.master;
      1: begin
        while (env.model.holder == null && !env.finished) env.wait_cycles(1);
        target = env.model.holder.socket;
      end
      default: begin
        while (env.model.holder == null && !env.finished) env.wait_cycles(1);
        target = (env.model.holder.socket == non_master(1)) ? non_master(2) : non_master(1);
      end
    endcase
    env.wait_cycles(5);
    env.reset_socket(target, 8);
    begin
      tb_cluster first;
      tb_cluster reader;
      fab_req_t  req;
      first  = env.clusters[target][14];
      reader = env.clusters[target][15];
      first.push_locked(
          locked(tb_mem_addr(RegionUncached, target, 6, 0), AttrUncached, AmoAdd, Size4, 128'h2, '0
          ));
      req = reader.blank_req();
      req.op = OpReadNoSnoop;
      req.attr = AttrUncached;
      req.addr = tb_mem_addr(RegionUncached, target, 6, 0);
      req.byte_en = 64'hff;
      void'(reader.issue(TxnUcRead, req));
    end
    env.wait_cycles(6000);
    wait_lock_budgets(100000);
    env.set_traffic(1'b0);
  endtask

  // The holder commits with debt while another socket restarts
  task flush_restart();
    tb_device device;
    tb_cluster requester;
    tb_lock lock;
    int unsigned target;
    int unsigned ok_before;
    int epoch;
    device = env.devices[cfg.master][0];
    requester = env.clusters[cfg.master][9];
    target = non_master(0);
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    env.wait_cycles(1200);
    ok_before = env.model.locks_ok;
    requester.push_locked(
        locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h21, '0));
    while (env.model.holder == null && !env.finished) env.wait_cycles(1);
    lock = env.model.holder;
    while (env.model.rmw_open[requester.socket] == 0 && !env.finished) env.wait_cycles(1);
    for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());

    // The restart must reach the master before Unlock, so it starts with the write.
    while (lock != null && !lock.write_issued && !env.finished) env.wait_cycles(1);
    env.reset_socket(target, 8);
    wait_locks(requester, 1, 30000);
    env.wait_cycles(2000);

    // Unlock travels in the loopback, so the commit shows only as the flush.
    epoch = lock.epoch;
    if (env.model.locks_ok != ok_before + 1)
      env.error("the lock with its write issued before the abort was not answered RspOk");
    if (!env.model.debt_owed.exists(epoch))
      env.error($sformatf("lock of epoch %0d carried no order debt", epoch));
    else if (!env.model.aborted.exists(epoch))
      env.error($sformatf("restart of socket %0d did not abort epoch %0d", target, epoch));
    else if (!env.model.flushed.exists(epoch))
      env.error($sformatf("commit with debt during the abort of epoch %0d ran no flush", epoch));
    else if (!(env.model.flush_sent.exists(epoch) && env.model.flush_sent[epoch][target]))
      env.error($sformatf("Flush %0d never reached the restarted socket %0d", epoch, target));
    else if (!(env.model.flush_acked.exists(epoch) && env.model.flush_acked[epoch][target]))
      env.error($sformatf("restarted socket %0d never answered Flush %0d", target, epoch));
    for (int d = 0; d < cfg.num_sockets; d++)
      if (d != cfg.master && !(env.model.resume_sent.exists(
              epoch
          ) && env.model.resume_sent[epoch][d]))
        env.error($sformatf("epoch %0d sent no Resume to socket %0d", epoch, d));
  endtask

  // One lost or repeated Flush, FlushAck, Abort or AbortAck
  task fault_flush_abort();
    int unsigned type_code;
    tb_device device;
    tb_cluster requester;
    int unsigned done;
    if (!$value$plusargs("fault_type=%d", type_code)) type_code = MsgFlush;
    cfg.fault_enable = 1'b1;
    cfg.fault_type = msg_type_e'(type_code);
    cfg.fault_duplicate = $test$plusargs("fault_dup");
    if (cfg.fault_type == MsgFlushAck || cfg.fault_type == MsgAbortAck) begin
      cfg.fault_source = non_master(0);
      cfg.fault_destination = cfg.master;
    end else begin
      cfg.fault_source = cfg.master;
      cfg.fault_destination = non_master(0);
    end
    device = env.devices[non_master(0)][0];
    requester = env.clusters[non_master(1)][9];
    cfg.device_latency_min = 60;
    cfg.device_latency_max = 80;
    env.wait_cycles(1200);

    // debt, so Flush and FlushAck
    for (int round = 0; round < 2; round++) begin
      requester.push_locked(
          locked(tb_mmio_addr(device.socket, 0, 1, 8), AttrMmio, AmoAdd, Size8, 128'h31, '0));
      while (env.model.holder == null && !env.finished) env.wait_cycles(1);
      while (env.model.rmw_open[requester.socket] == 0 && !env.finished) env.wait_cycles(1);
      for (int i = 0; i < 4; i++)
      device.new_dma_write(tb_mem_addr(RegionCacheable, device.socket, DmaLineBase + i, 0), '1,
                           device.random_line());
      wait_locks(requester, round + 1, 30000);
    end

    // hold timeout, so Abort and AbortAck
    cfg.rmw_write_latency = 4500;
    requester.push_locked(
        locked(
        tb_mem_addr(RegionUncached, requester.socket, 7, 8), AttrUncached, AmoAdd, Size8, 128'h5, '0
        ));
    wait_locks(requester, 3, 40000);
    cfg.rmw_write_latency = 0;
    done = requester.locks_done;
    requester.push_locked(
        locked(
        tb_mem_addr(RegionUncached, requester.socket, 7, 8), AttrUncached, AmoAdd, Size8, 128'h1, '0
        ));
    wait_locks(requester, done + 1, 30000);

    if (env.model.flushed.num() == 0) env.error("no flush ran");
    if (env.model.aborted.num() == 0) env.error("no hold timeout fired");
    if (env.links[cfg.fault_source][cfg.fault_destination].dropped +
        env.links[cfg.fault_source][cfg.fault_destination].duplicated == 0)
      env.error($sformatf(
                "no %s was sent from socket %0d to socket %0d to fault",
                cfg.fault_type.name(),
                cfg.fault_source,
                cfg.fault_destination
                ));
  endtask

  // Acknowledgements lost on one link until its window holds back a Resume
  task resume_credits();
    tb_cluster requester;
    int unsigned starved;
    int starved_epoch;
    longint first_resume;
    starved = non_master(0);
    requester = env.clusters[starved][3];
    starved_epoch = -1;
    env.wait_cycles(1200);
    cfg.ack_drop_source = starved;
    cfg.ack_drop_destination = cfg.master;
    cfg.ack_drop = 1'b1;
    for (int i = 0; i < 6 && starved_epoch < 0; i++) begin
      requester.push_locked(locked(
                            tb_mem_addr(
                                RegionUncached, starved, 3, 8 * i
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
            ) && env.model.resume_sent[epoch][starved]) &&
                env.cycle - env.model.unlock_cycle[epoch] > 64) begin
          starved_epoch = epoch;
          cfg.ack_drop  = 1'b0;
        end
      end
    end
    cfg.ack_drop = 1'b0;
    env.wait_cycles(3000);

    if (starved_epoch < 0) begin
      env.error($sformatf("Resume to socket %0d was never held back by credits", starved));
      return;
    end
    if (!(env.model.resume_sent.exists(
            starved_epoch
        ) && env.model.resume_sent[starved_epoch][starved]))
      env.error($sformatf(
                "Resume %0d never reached socket %0d after acknowledgements resumed",
                starved_epoch,
                starved
                ));
    first_resume = -1;
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (d == cfg.master || d == starved) continue;
      if (!(env.model.resume_cycle.exists(
              starved_epoch
          ) && env.model.resume_cycle[starved_epoch][d] != 0)) begin
        env.error($sformatf("Resume %0d never left for socket %0d", starved_epoch, d));
        continue;
      end
      if (env.model.resume_cycle[starved_epoch][d] - env.model.unlock_cycle[starved_epoch] > 64)
        env.error($sformatf(
                  "Resume %0d to socket %0d waited %0d cycles behind the starved link",
                  starved_epoch,
                  d,
                  env.model.resume_cycle[starved_epoch][d] - env.model.unlock_cycle[starved_epoch]
                  ));
      if (first_resume < 0) first_resume = env.model.resume_cycle[starved_epoch][d];
      else if (env.model.resume_cycle[starved_epoch][d] != first_resume)
        env.error($sformatf(
                  "Resume %0d left on the unstarved links in different cycles", starved_epoch));
    end
  endtask

  task run();
    configure();
    env.reset_all();
    case (cfg.test_name)
      "smoke_lock": smoke_lock();
      "latency": latency();
      "traffic_quiesce": traffic_quiesce();
      "contention": contention();
      "lock_mid_quiesce": lock_mid_quiesce();
      "split_cache_mmio": split_cache_mmio();
      "posted_behind_np": posted_behind_np();
      "posted_cpl_stop": posted_cpl_stop();
      "locked_mmio_flush": locked_mmio_flush();
      "full_wb_stop": full_wb_stop();
      "confirm_rc": confirm_rc();
      "dma_fill_posted": dma_fill_posted();
      "abort_unlock": abort_unlock();
      "link_fault": link_fault();
      "reset_master": reset_one(0);
      "reset_holder": reset_one(1);
      "reset_other": reset_one(2);
      "flush_restart": flush_restart();
      "fault_flush_abort": fault_flush_abort();
      "resume_credits": resume_credits();
      "far_rate": far.far_rate();
      "far_chain": far.far_chain();
      "far_ops": far.far_ops();
      "far_random": far.far_random();
      "far_quiesce": far.far_quiesce();
      "far_close": far.far_close();
      "far_reset": far.far_reset();
      "far_off": far.far_off();
      "stop_stuck_cluster": recovery.stop_stuck(0);
      "stop_stuck_root_port": recovery.stop_stuck(1);
      "stop_stuck_home": recovery.stop_stuck(2);
      "hold_stuck_single": recovery.hold_stuck(1'b0);
      "hold_stuck_split": recovery.hold_stuck(1'b1);
      "flush_stuck": recovery.flush_stuck();
      "stop_offer": recovery.stop_offer();
      "evict_storm": recovery.evict_storm();
      "mmio_commit": recovery.mmio_commit();
      "mmio_dead": recovery.mmio_dead();
      "mmio_debt_abort": recovery.mmio_debt_abort();
      "split_mmio_abort": recovery.split_mmio(1'b0);
      "split_mmio_poison": recovery.split_mmio(1'b1);
      "hold_limit_reset": recovery.hold_limit_reset();
      "reset_mmio_target": recovery.reset_mmio_target(1'b0, 1'b0);
      "reset_mmio_master": recovery.reset_mmio_target(1'b1, 1'b0);
      "reset_mmio_in_stop": recovery.reset_mmio_target(1'b0, 1'b1);
      "snoop_blocked_wb": recovery.snoop_blocked_wb();
      "dir_overflow_stop": recovery.dir_overflow_stop();
      "link_loss_stale": recovery.link_loss_stale();
      "flush_abort": recovery.flush_abort($test$plusargs("flush_timeout"));
      "abort_tail": recovery.abort_tail();
      "init_floor": recovery.init_floor();
      "init_timeout": recovery.init_timeout();
      "resync_old_unlock", "resync_old_stopack", "init_floor_lost_init", "init_floor_link_down",
          "commit_deadline", "commit_deadline_cut", "restart_old_commit", "resync_lockreq",
          "resync_double_restart":
      resync.run_test();
      "init_debt_flush": initphase.init_debt_flush();
      "init_third_restart": initphase.init_third_restart();
      "unreachable_holder": initphase.unreachable_holder();
      "link_limit_stopreq": initphase.link_limit_stopreq();
      "init_local_restart": initphase.init_local_restart();
      "replay_flush_ack", "replay_stop_ack", "init_idle_executor": tb_test_epoch_end::run(this);
      "init_crossing": crossing.init_crossing();
      "fairness": regs.fairness();
      "regs_reset_rw": regs.regs_reset_rw();
      "regs_refused": regs.regs_refused();
      "policy": regs.policy();
      "deny": regs.deny();
      "weighted_share": regs.weighted_share();
      "isolation": regs.isolation();
      "counters_irq": regs.counters_irq();
      "reg_off": regs.reg_off();
      "status_stop_timeout": tb_test_status::run(this);
      "status_flush_timeout": tb_test_status::run(this);
      "status_access_timeout": tb_test_status::run(this);
      "status_link_loss": tb_test_status::run(this);
      "status_peer_restart": tb_test_status::run(this);
      "status_link_down": tb_test_status::run(this);
      "status_stale": tb_test_status::run(this);
      "status_stale_intake": tb_test_status::run(this);
      "status_down_abort": tb_test_status::run(this);
      "status_running_abort": tb_test_status::run(this);
      "status_stale_resume": tb_test_status::run(this);
      "status_stale_flush": tb_test_status::run(this);
      "status_local_watchdog": tb_test_status::run(this);
      "status_late_resume": tb_test_status::run(this);
      "status_late_stop_ack": tb_test_status::run(this);
      "status_stale_stop_ack": tb_test_status::run(this);
      "status_far": tb_test_status::run(this);
      "status_replay_stuck": tb_test_status::run(this);
      "status_relay_replays": tb_test_status::run(this);
      "counter_first_read": regs.counter_first_read();
      "throttle": corner.throttle();
      "deny_fault": corner.deny_fault();
      "stop_snoop": corner.stop_snoop();
      "lock_bad_attr": corner.bad_attr();
      "restart_unsent": corner.restart_unsent();
      "offer_link_back": corner.offer_link_back();
      "group_lock", "group_contention", "group_stuck", "group_loss_member", "group_loss_masters",
          "group_reset_member", "group_reset_relay", "group_reset_master", "group_credits",
          "group_link_timeout", "group8_latency", "group8_saturate", "group8_share",
          "group8_isolation":
      group.run_test();
      "group_ack_after_abort", "group_relay_unlock", "group_member_stale", "group_master_grant",
          "group_master_own", "group_init_floor", "group_deny_burst", "group_lockreq_burst":
      group_cex.run_test();
      "group_power_up", "group_lockreq_window": tb_test_group_links::run(this);
      "group_replay_answer": tb_test_group_replay::run(this);
      default: env.error($sformatf("unknown test %s", cfg.test_name));
    endcase
    // Home scrubs are background traffic too. One that starts after the quiet
    // point would still be moving snoop data when memory is compared.
    env.set_traffic(1'b0);
    cfg.scrub_permille = 0;
    env.wait_quiet(40000);
    env.wait_cycles(200);
    env.final_check();
    env.report();
  endtask

  function void configure();
    case (cfg.test_name)
      "latency": begin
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
      "contention": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.lock_permille = 500;
        cfg.lock_mmio = 1'b0;
        cfg.max_cycles = 150000;
      end
      "traffic_quiesce", "full_wb_stop": begin
        cfg.lock_permille = 4;
        cfg.dma_permille = 20;
        cfg.active_clusters = 8;
        cfg.max_cycles = 150000;
      end
      "abort_unlock", "fault_flush_abort": begin
        cfg.max_cycles = 120000;
      end
      "flush_restart": begin
        cfg.max_cycles = 80000;
      end
      "status_stale_resume", "status_stale_flush": begin
        cfg.max_cycles = 120000;
      end
      "status_relay_replays": begin
        cfg.link_latency_min = 3;
        cfg.link_latency_max = 6;
        cfg.max_cycles = 80000;
      end
      "resume_credits": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 16;
        cfg.max_cycles = 80000;
      end
      "posted_cpl_stop", "dma_fill_posted": begin
        cfg.strict_posted = 1'b1;
        cfg.max_cycles = 80000;
      end
      "link_fault", "reset_master", "reset_holder", "reset_other": begin
        cfg.lock_permille = 20;
        cfg.dma_permille = 10;
        cfg.max_cycles = 200000;
      end
      default: cfg.max_cycles = 80000;
    endcase
    far.configure();
    recovery.configure();
    resync.configure();
    initphase.configure();
    regs.configure();
    corner.configure();
    group.configure();
    group_cex.configure();
    tb_test_group_links::configure(this);
    tb_test_group_replay::configure(this);
    void'($value$plusargs("max_cycles=%d", cfg.max_cycles));
    void'($value$plusargs("lock_permille=%d", cfg.lock_permille));
    void'($value$plusargs("dma_permille=%d", cfg.dma_permille));
    void'($value$plusargs("ready_pct=%d", cfg.ready_pct));
    if ($test$plusargs("strict_posted")) cfg.strict_posted = 1'b1;
    if ($test$plusargs("owed_random")) cfg.owed_random = 1'b1;
    if ($value$plusargs("weight_mmio=%d", cfg.weight_mmio_read))
      cfg.weight_mmio_write = cfg.weight_mmio_read;
  endfunction
endclass

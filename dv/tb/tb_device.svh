class tb_posted;
  int unsigned seq;
  pcie_tlp_t tlp;
  bit accepted = 1'b0;
  bit forwarded = 1'b0;
  bit completed = 1'b0;
  int fabric_tag = -1;
endclass

class tb_nonposted;
  int unsigned seq;
  pcie_tlp_t tlp;
  bit accepted = 1'b0;
  bit forwarded = 1'b0;
  bit data_seen = 1'b0;
  bit delivered = 1'b0;
  int fabric_tag = -1;
  line_t data;
endclass

class tb_target;
  fab_req_t req;
  bit sent = 1'b0;  // left on the device side
  longint taken;  // on fr_tgt
  int shim_tag = -1;
  bit completion_created = 1'b0;
  bit completion_accepted = 1'b0;
  bit late = 1'b0;  // executor read at the port in an open cycle
  int unsigned cpl_seq;
  pcie_tlp_t cpl;
endclass

// Root port and its device: DMA traffic with order stamps, MMIO registers with
// a read-to-clear register and a FIFO port, and completions of MMIO reads.
class tb_device;
  tb_env env;
  tb_cfg cfg;
  int unsigned socket;
  int unsigned index;
  node_t node;

  // REGISTERS
  line_t reg_line[int];
  longint fifo_next = 1;

  // INBOUND CLASSES
  pcie_tlp_t p_q[$];
  pcie_tlp_t np_q[$];
  pcie_tlp_t cpl_q[$];
  int unsigned p_seq[$];
  int unsigned np_seq[$];
  int unsigned cpl_seq[$];
  tb_delay_q #(tb_target) cpl_wait;
  int unsigned next_seq = 0;
  int unsigned consumed = 0;

  // ORDERING RECORDS
  tb_posted posted[$];
  tb_nonposted nonposted[$];
  tb_nonposted dma_tag[int];
  tb_target targets[$];
  bit traffic_on = 1'b0;
  int unsigned dma_budget = 0;
  bit stop_seen = 1'b1;  // port stop in the cycle before the last edge

  // STATISTICS
  int unsigned dma_writes = 0;
  int unsigned dma_reads = 0;
  int unsigned mmio_reads = 0;
  int unsigned mmio_writes = 0;

  // MMIO WRITES AS THEY REACH THE DEVICE
  longint write_cycle[$];
  node_t write_source[$];
  paddr_t write_address[$];

  function new(tb_env env, int unsigned socket, int unsigned index);
    this.env = env;
    this.cfg = env.cfg;
    this.socket = socket;
    this.index = index;
    this.node = node_of(socket_t'(socket), AgentRootPortBase + index);
    cpl_wait = new();
  endfunction

  function line_t register_value(int reg_index);
    if (!reg_line.exists(reg_index))
      reg_line[reg_index] = tb_initial_line(line_addr_t'({socket, index, reg_index}));
    return reg_line[reg_index];
  endfunction

  // Register read with its side effect. A read with no byte enabled has none.
  function line_t register_read(paddr_t addr, line_be_t byte_en);
    int reg_index;
    line_t value;
    reg_index = tb_reg_line_of(addr);
    value = register_value(reg_index);
    if (byte_en == '0) return value;
    if (reg_index == RegReadClear) begin
      reg_line[reg_index] = tb_line_merge(value, '0, byte_en);
    end else if (reg_index == RegFifo) begin
      value = '0;
      value[63:0] = fifo_next;
      fifo_next++;
    end
    return value;
  endfunction

  function void register_write(paddr_t addr, line_t data, line_be_t byte_en);
    int reg_index;
    reg_index = tb_reg_line_of(addr);
    if (reg_index == RegFifo) begin
      if (byte_en[0]) fifo_next = data[63:0];
      return;
    end
    reg_line[reg_index] = tb_line_merge(register_value(reg_index), data, byte_en);
  endfunction

  function stamp_t take_stamp(output int unsigned seq);
    seq = next_seq;
    next_seq++;
    return stamp_t'(seq);
  endfunction

  function bit stamp_room();
    return next_seq - consumed < 120;
  endfunction

  // DMA GENERATION
  function void new_dma_write(paddr_t addr, line_be_t byte_en, line_t data);
    tb_posted record;
    pcie_tlp_t tlp;
    int unsigned seq;
    tlp = '0;
    tlp.stamp = take_stamp(seq);
    tlp.addr = addr;
    tlp.byte_en = byte_en;
    tlp.data = data;
    record = new();
    record.seq = seq;
    record.tlp = tlp;
    posted.push_back(record);
    p_q.push_back(tlp);
    p_seq.push_back(seq);
    dma_writes++;
  endfunction

  function bit new_dma_read(paddr_t addr);
    tb_nonposted record;
    pcie_tlp_t tlp;
    int unsigned seq;
    int tag;
    tag = -1;
    for (int i = 0; i < NumTags; i++)
    if (!dma_tag.exists(i)) begin
      tag = i;
      break;
    end
    if (tag < 0) return 1'b0;
    tlp = '0;
    tlp.stamp = take_stamp(seq);
    tlp.addr = addr;
    tlp.tag = tag_t'(tag);
    tlp.byte_en = '1;
    record = new();
    record.seq = seq;
    record.tlp = tlp;
    nonposted.push_back(record);
    dma_tag[tag] = record;
    np_q.push_back(tlp);
    np_seq.push_back(seq);
    dma_reads++;
    return 1'b1;
  endfunction

  function paddr_t dma_address();
    int unsigned target;
    target = cfg.remote_traffic ? $urandom_range(cfg.num_sockets - 1) : socket;
    return tb_mem_addr(RegionCacheable, target, DmaLineBase + $urandom_range(15), 0);
  endfunction

  function line_t random_line();
    line_t line;
    for (int i = 0; i < LineW / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  // INBOUND PORT EVENTS
  function void on_in_p_fire();
    int unsigned seq;
    void'(p_q.pop_front());
    seq = p_seq.pop_front();
    foreach (posted[i]) if (posted[i].seq == seq) posted[i].accepted = 1'b1;
    consumed++;
  endfunction

  function void on_in_np_fire();
    int unsigned seq;
    void'(np_q.pop_front());
    seq = np_seq.pop_front();
    foreach (nonposted[i]) if (nonposted[i].seq == seq) nonposted[i].accepted = 1'b1;
    consumed++;
  endfunction

  // The completion offered to the shim, if it is for anyone but an executor,
  // pushes the posted writes older than it, also after the socket's StopAck.
  // It stays at the head of the queue until those writes have completed.
  function bit push_pending();
    if (cpl_q.size() == 0) return 1'b0;
    foreach (targets[i])
    if (targets[i].completion_created && targets[i].cpl_seq == cpl_seq[0])
      return !is_rmw_node(targets[i].req.src) && older_posted_held(cpl_seq[0]);
    return 1'b0;
  endfunction

  // The port drops the completion of an executor read that was queued or out
  // in one of its open cycles, because the executor gave that read up before
  // its epoch's Resume.
  function void on_in_cpl_fire();
    int unsigned seq;
    void'(cpl_q.pop_front());
    seq = cpl_seq.pop_front();
    consumed++;
    foreach (targets[i]) begin
      if (targets[i].completion_created && targets[i].cpl_seq == seq) begin
        if (targets[i].late) begin
          env.model.rmw_late_dropped(targets[i].req.src.socket, targets[i].req.tag);
          targets.delete(i);
        end else begin
          targets[i].completion_accepted = 1'b1;
        end
        return;
      end
    end
  endfunction

  // Every posted write older than seq has completed in the fabric
  function bit older_posted_complete(int unsigned seq);
    foreach (posted[i]) if (posted[i].seq < seq && !posted[i].completed) return 1'b0;
    return 1'b1;
  endfunction

  function bit older_posted_held(int unsigned seq);
    foreach (posted[i]) if (posted[i].seq < seq && !posted[i].forwarded) return 1'b1;
    return 1'b0;
  endfunction

  // FABRIC SIDE EVENTS
  function void on_fabric_request(fab_req_t req);
    if (req.src != node)
      env.error($sformatf(
                "root port %0d.%0d: DMA request names node %0d.%0d",
                socket,
                index,
                req.src.socket,
                req.src.agent
                ));
    if (req.op == OpWriteUnique) begin
      foreach (posted[i]) begin
        if (!posted[i].forwarded) begin
          if (!posted[i].accepted || posted[i].tlp.addr != req.addr ||
              posted[i].tlp.byte_en != req.byte_en || posted[i].tlp.data != req.data)
            env.error($sformatf(
                      "root port %0d.%0d: DMA write forwarded out of stamp order or altered (stamp %0d)",
                      socket,
                      index,
                      posted[i].tlp.stamp
                      ));
          posted[i].forwarded  = 1'b1;
          posted[i].fabric_tag = int'(req.tag);
          return;
        end
      end
      env.error($sformatf(
                "root port %0d.%0d: DMA write with no posted write behind it", socket, index));
    end else if (req.op == OpReadShared) begin
      foreach (nonposted[i]) begin
        if (!nonposted[i].forwarded) begin
          if (!nonposted[i].accepted || tb_line_of(nonposted[i].tlp.addr) != tb_line_of(req.addr))
            env.error($sformatf(
                      "root port %0d.%0d: DMA read forwarded out of stamp order (stamp %0d)",
                      socket,
                      index,
                      nonposted[i].tlp.stamp
                      ));
          if (!older_posted_complete(nonposted[i].seq))
            env.error($sformatf(
                      "root port %0d.%0d: DMA read stamp %0d passed a posted write that had not completed",
                      socket,
                      index,
                      nonposted[i].tlp.stamp
                      ));
          nonposted[i].forwarded  = 1'b1;
          nonposted[i].fabric_tag = int'(req.tag);
          return;
        end
      end
      env.error($sformatf("root port %0d.%0d: DMA read with no request behind it", socket, index));
    end else begin
      env.error($sformatf(
                "root port %0d.%0d: unexpected DMA opcode %s", socket, index, req.op.name()));
    end
  endfunction

  function void on_fabric_rsp(fab_rsp_t rsp);
    foreach (posted[i]) begin
      if (posted[i].forwarded && !posted[i].completed && posted[i].fabric_tag == int'(rsp.tag)) begin
        posted[i].completed = 1'b1;
        return;
      end
    end
    env.error(
        $sformatf(
        "root port %0d.%0d: completion with tag %0d matches no DMA write", socket, index, rsp.tag));
  endfunction

  function void on_fabric_data(fab_data_t data);
    foreach (nonposted[i]) begin
      if (nonposted[i].forwarded && !nonposted[i].data_seen &&
          nonposted[i].fabric_tag == int'(data.tag)) begin
        nonposted[i].data_seen = 1'b1;
        nonposted[i].data = data.data;
        return;
      end
    end
    env.error(
        $sformatf(
        "root port %0d.%0d: read data with tag %0d matches no DMA read", socket, index, data.tag));
  endfunction

  function void on_out_cpl(pcie_tlp_t tlp);
    tb_nonposted record;
    if (tlp.stamp != '0 || tlp.addr != '0)
      env.error($sformatf(
                "root port %0d.%0d: DMA completion leaves with stamp %0d address %h",
                socket,
                index,
                tlp.stamp,
                tlp.addr
                ));
    if (!dma_tag.exists(int'(tlp.tag))) begin
      env.error(
          $sformatf(
          "root port %0d.%0d: DMA completion with tag %0d not outstanding", socket, index, tlp.tag
          ));
      return;
    end
    record = dma_tag[int'(tlp.tag)];
    if (!record.data_seen)
      env.error($sformatf(
                "root port %0d.%0d: DMA completion before its data came back", socket, index));
    else if (tlp.data != record.data)
      env.error($sformatf("root port %0d.%0d: DMA completion data altered", socket, index));
    dma_tag.delete(int'(tlp.tag));
    foreach (nonposted[i]) if (nonposted[i] == record) nonposted.delete(i);
  endfunction

  // MMIO TARGET
  function void on_target(fab_req_t req);
    tb_target target;
    target = new();
    target.req = req;
    target.taken = env.cycle;
    targets.push_back(target);
    if (req.op != OpReadNoSnoop && req.op != OpWriteNoSnoop)
      env.error($sformatf("root port %0d.%0d: MMIO %s", socket, index, req.op.name()));
  endfunction

  function void on_out_p(pcie_tlp_t tlp);
    if (tlp.stamp != '0 || tlp.tag != '0)
      env.error($sformatf(
                "root port %0d.%0d: MMIO write leaves with stamp %0d tag %0d",
                socket,
                index,
                tlp.stamp,
                tlp.tag
                ));
    foreach (targets[i]) begin
      if (!targets[i].sent && targets[i].req.op == OpWriteNoSnoop) begin
        if (targets[i].req.addr != tlp.addr || targets[i].req.byte_en != tlp.byte_en ||
            targets[i].req.data != tlp.data)
          env.error($sformatf(
                    "root port %0d.%0d: MMIO write sent out of order or altered", socket, index));
        targets[i].sent = 1'b1;
        if (is_rmw_node(targets[i].req.src)) env.model.rmw_write(targets[i].req);
        else env.model.note_write(tb_line_of(tlp.addr), targets[i].req.src);
        register_write(tlp.addr, tlp.data, tlp.byte_en);
        write_cycle.push_back(env.cycle);
        write_source.push_back(targets[i].req.src);
        write_address.push_back(tlp.addr);
        mmio_writes++;
        return;
      end
    end
    env.error($sformatf("root port %0d.%0d: MMIO write with no request behind it", socket, index));
  endfunction

  function void on_out_np(pcie_tlp_t tlp);
    if (tlp.stamp != '0)
      env.error($sformatf(
                "root port %0d.%0d: MMIO read leaves with stamp %0d", socket, index, tlp.stamp));
    foreach (targets[i]) begin
      if (!targets[i].sent && targets[i].req.op == OpReadNoSnoop &&
          targets[i].req.addr == tlp.addr && targets[i].req.byte_en == tlp.byte_en) begin
        line_t prior;
        targets[i].sent = 1'b1;
        if (is_rmw_node(targets[i].req.src) && !stop_seen) targets[i].late = 1'b1;
        targets[i].shim_tag = int'(tlp.tag);
        prior = register_value(tb_reg_line_of(tlp.addr));
        if (is_rmw_node(targets[i].req.src)) begin
          if (tlp.byte_en == '0) env.model.rmw_confirm(targets[i].req);
          else env.model.rmw_read(targets[i].req, prior, 1'b0);
        end
        targets[i].cpl = '0;
        targets[i].cpl.addr = tlp.addr;
        targets[i].cpl.tag = tlp.tag;
        targets[i].cpl.byte_en = tlp.byte_en;
        targets[i].cpl.data = register_read(tlp.addr, tlp.byte_en);
        mmio_reads++;
        if (is_rmw_node(targets[i].req.src) && tlp.byte_en != '0 && cfg.rmw_mmio_dead) begin
          env.model.rmw_access_lost(targets[i].req);
          return;
        end
        cpl_wait.push(targets[i], env.cycle + completion_latency(targets[i].req, tlp));
        return;
      end
    end
    env.error($sformatf(
              "root port %0d.%0d: MMIO read %h matches no request", socket, index, tlp.addr));
  endfunction

  function int unsigned completion_latency(fab_req_t req, pcie_tlp_t tlp);
    if (is_rmw_node(req.src) && tlp.byte_en != '0 && cfg.rmw_mmio_latency != 0)
      return cfg.rmw_mmio_latency;
    if (is_rmw_node(req.src) && tlp.byte_en == '0 && cfg.rmw_confirm_latency != 0)
      return cfg.rmw_confirm_latency;
    return $urandom_range(cfg.device_latency_max, cfg.device_latency_min);
  endfunction

  // A device short of posted credits takes an executor's MMIO write only
  // once it has waited at the port for the set latency.
  function bit post_ready();
    if (cfg.rmw_post_latency == 0) return 1'b1;
    foreach (targets[i])
    if (!targets[i].sent && targets[i].req.op == OpWriteNoSnoop)
      return !is_rmw_node(
          targets[i].req.src
      ) || env.cycle >= targets[i].taken + cfg.rmw_post_latency;
    return 1'b1;
  endfunction

  function tb_target find_target(node_t dst, tag_t tag, fab_op_e op);
    foreach (targets[i])
    if (targets[i].req.src == dst && targets[i].req.tag == tag && targets[i].req.op == op)
      return targets[i];
    return null;
  endfunction

  function void drop_target(tb_target target);
    foreach (targets[i])
    if (targets[i] == target) begin
      targets.delete(i);
      return;
    end
  endfunction

  function void on_target_rsp(fab_rsp_t rsp);
    tb_target target;
    target = find_target(rsp.dst, rsp.tag, OpWriteNoSnoop);
    if (target == null) begin
      env.error($sformatf(
                "root port %0d.%0d: MMIO write completion for %0d.%0d tag %0d matches no request",
                socket,
                index,
                rsp.dst.socket,
                rsp.dst.agent,
                rsp.tag
                ));
      return;
    end
    if (!target.sent)
      env.error($sformatf(
                "root port %0d.%0d: MMIO write completed before it was sent", socket, index));
    if (rsp.status != RspOk)
      env.error($sformatf(
                "root port %0d.%0d: MMIO write completed with %s", socket, index, rsp.status.name()
                ));
    drop_target(target);
  endfunction

  // Producer-consumer order is checked where the completion leaves for its requester.
  function void on_target_data(fab_data_t data);
    tb_target target;
    target = find_target(data.dst, data.tag, OpReadNoSnoop);
    if (target == null) begin
      env.error($sformatf(
                "root port %0d.%0d: MMIO read data for %0d.%0d tag %0d matches no request",
                socket,
                index,
                data.dst.socket,
                data.dst.agent,
                data.tag
                ));
      return;
    end
    if (!target.completion_accepted) begin
      env.error($sformatf(
                "root port %0d.%0d: MMIO read data before the device completed it", socket, index));
    end else begin
      for (int b = 0; b < LineBytes; b++)
      if (target.req.byte_en[b] && data.data[b*8+:8] != target.cpl.data[b*8+:8]) begin
        env.error($sformatf(
                  "root port %0d.%0d: MMIO read data altered at byte %0d", socket, index, b));
        break;
      end
      if (is_rmw_node(data.dst)) begin
        if (!data.debt && !older_posted_complete(target.cpl_seq))
          env.error($sformatf(
                    "root port %0d.%0d: locked MMIO completion passed a posted write without debt",
                    socket,
                    index
                    ));
        if (older_posted_held(target.cpl_seq) && !data.debt)
          env.error($sformatf(
                    "root port %0d.%0d: debt not set on a locked MMIO completion", socket, index));
        // An expired read's completion is stray at the executor, and no core
        // waits behind its debt.
        if (data.debt && !env.model.expired_tag[data.dst.socket].exists(int'(data.tag)))
          env.model.note_debt(socket);
      end else begin
        if (!older_posted_complete(target.cpl_seq))
          env.error($sformatf(
                    "root port %0d.%0d: completion stamp %0d delivered before an older posted write completed",
                    socket,
                    index,
                    target.cpl.stamp
                    ));
        if (data.debt)
          env.error($sformatf("root port %0d.%0d: debt set on a core's completion", socket, index));
      end
    end
    drop_target(target);
  endfunction

  // CYCLE
  function void step();
    if (!stop_seen)
      foreach (targets[i])
      if (targets[i].req.op == OpReadNoSnoop && is_rmw_node(
              targets[i].req.src
          ) && !targets[i].completion_accepted)
        targets[i].late = 1'b1;
    stop_seen = env.vif[socket].hs_stop[0];
    while (cpl_wait.ready(
        env.cycle
    )) begin
      tb_target target;
      int unsigned seq;
      target = cpl_wait.front();
      cpl_wait.pop();
      target.cpl.stamp = take_stamp(seq);
      target.cpl_seq = seq;
      target.completion_created = 1'b1;
      cpl_q.push_back(target.cpl);
      cpl_seq.push_back(seq);
    end
    if (traffic_on && dma_budget != 0 && stamp_room() && posted.size() < 96 && $urandom_range(
            999
        ) < cfg.dma_permille) begin
      if ($urandom_range(99) < cfg.dma_read_pct) begin
        if (new_dma_read(dma_address())) dma_budget--;
      end else begin
        new_dma_write(dma_address(), '1, random_line());
        dma_budget--;
      end
    end
    while (posted.size() != 0 && posted[0].completed) void'(posted.pop_front());
  endfunction

  // A completion is presented only after every earlier posted write was taken.
  function bit cpl_presentable();
    if (cpl_q.size() == 0) return 1'b0;
    if (!cfg.strict_posted) return 1'b1;
    foreach (posted[i]) if (posted[i].seq < cpl_seq[0] && !posted[i].accepted) return 1'b0;
    return 1'b1;
  endfunction

  function bit quiet();
    return p_q.size() == 0 && np_q.size() == 0 && cpl_q.size() == 0 && cpl_wait.size() == 0 &&
        posted.size() == 0 && dma_tag.num() == 0 && targets.size() == 0;
  endfunction
endclass

// Functional coverage bins of the system testbench, sampled from the ports,
// the links and the models, and printed as one FCOV line per bin.
localparam int unsigned FcovIdleWait = 128;  // cycles a throttled request waits with no lock held
localparam int unsigned FcovWindow = 8;  // replay buffer entries per link

class tb_fcov;
  tb_env env;
  tb_cfg cfg;
  int unsigned hits[string];
  string bin_names[$];

  // REGISTER SHADOWS FROM APB WRITES
  int unsigned tenant_index[MaxSockets];
  logic [5:0] policy_code[MaxSockets][NumTenants];
  logic [1:0] lock_mode[MaxSockets][NumTenants];
  logic [1:0] quiesce_mode[MaxSockets][NumTenants];

  // LOCKED REQUESTS BY REQUESTER
  fab_req_t lock_req[int];
  lock_class_e lock_class[int];
  int unsigned lock_policy[int];
  bit throttle_noted[int];

  // LINK STATE
  bit tx_known[MaxSockets][MaxSockets];
  int unsigned tx_next[MaxSockets][MaxSockets];
  bit ack_known[MaxSockets][MaxSockets];
  int unsigned ack_in[MaxSockets][MaxSockets];  // acknowledgement the sender has received
  bit stop_open = 1'b0;
  int stop_epoch = -1;
  int abort_epoch = -1;
  int resume_epoch = -1;
  int credits_epoch = -1;
  longint last_resume = 0;

  // FAR ATOMICS
  fab_req_t far_pending[MaxSockets][NumHomeSlices][int];
  line_t chain_values[MaxSockets][NumHomeSlices][line_addr_t][$];

  bit was_in_reset[MaxSockets];
  bit stop_before[MaxSockets];

  function new(tb_env env);
    this.env = env;
    this.cfg = env.cfg;
    foreach (was_in_reset[s]) begin
      was_in_reset[s] = 1'b1;
      stop_before[s]  = 1'b1;
      clear_registers(s);
    end
    foreach (tx_known[s, d]) begin
      tx_known[s][d]  = 1'b0;
      ack_known[s][d] = 1'b0;
    end
    declare_bins();
  endfunction

  // BINS
  function void declare(string name);
    hits[name] = 0;
    bin_names.push_back(name);
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) begin
      env.error($sformatf("coverage bin %s was never declared", name));
      return;
    end
    hits[name]++;
  endfunction

  function string class_name(lock_class_e lclass);
    case (lclass)
      ClassUncached: return "uncached";
      ClassSplitLine: return "split_line";
      default: return "split_page";
    endcase
  endfunction

  function string policy_name(int unsigned code);
    case (code)
      0: return "allow";
      1: return "count";
      default: return "trap";
    endcase
  endfunction

  function string amo_name(amo_op_e amo);
    case (amo)
      AmoAdd:  return "add";
      AmoAnd:  return "and";
      AmoOr:   return "or";
      AmoXor:  return "xor";
      AmoSmin: return "smin";
      AmoSmax: return "smax";
      AmoUmin: return "umin";
      AmoUmax: return "umax";
      AmoSwap: return "swap";
      default: return "cas";
    endcase
  endfunction

  function void declare_bins();
    string causes[5] = '{
        "stop_timeout",
        "hold_timeout",
        "flush_timeout",
        "link_loss",
        "peer_restart"
    };
    string messages[11] = '{
        "LockReq",
        "Deny",
        "StopReq",
        "StopAck",
        "Grant",
        "Unlock",
        "Flush",
        "FlushAck",
        "Abort",
        "AbortAck",
        "Resume"
    };
    amo_op_e ops[10] = '{
        AmoAdd,
        AmoAnd,
        AmoOr,
        AmoXor,
        AmoSmin,
        AmoSmax,
        AmoUmin,
        AmoUmax,
        AmoSwap,
        AmoCas
    };

    declare("corner.lock_mid_quiesce");
    declare("corner.split_cache_mmio");
    declare("corner.posted_behind_np_at_stop");
    declare("corner.credits_out_at_resume");
    declare("corner.hold_timeout_split_written");
    declare("corner.fabric_error_in_stop");
    declare("corner.offer_served_after_link_down");
    declare("lock.poisoned_read");

    declare("stop.snoop_only");
    declare("stop.writeback_only");
    declare("stop.io_read_only");
    declare("stop.all_three");

    for (int k = 0; k < NumLockClasses; k++)
    for (int code = 0; code < 3; code++)
    declare($sformatf("policy.%s.%s", class_name(lock_class_e'(k)), policy_name(code)));
    declare("bucket.off");
    declare("bucket.throttle");
    declare("bucket.deny");

    foreach (causes[i]) declare({"abort.", causes[i]});
    declare("stuck.cluster");
    declare("stuck.root_port");
    declare("stuck.home_slice");

    foreach (messages[i]) begin
      declare({"link.lost.", messages[i]});
      declare({"link.duplicated.", messages[i]});
    end
    declare("restart.master");
    declare("restart.non_master");
    declare("restart.faulted_without_lockreq");

    foreach (ops[i])
    for (int size = 0; size < 4; size++)
    declare($sformatf("far.%s.%0d", amo_name(ops[i]), 1 << size));
    declare("far.cas.16");
    declare("far.cas8.hit");
    declare("far.cas8.miss");
    declare("far.cas16.hit");
    declare("far.cas16.miss");
    declare("far.poisoned_read");
    declare("far.chain.1");
    declare("far.chain.2_7");
    declare("far.chain.8_plus");
  endfunction

  // REGISTERS
  function void clear_registers(int unsigned s);
    tenant_index[s] = 0;
    for (int t = 0; t < NumTenants; t++) begin
      policy_code[s][t]  = '0;
      lock_mode[s][t]    = '0;
      quiesce_mode[s][t] = '0;
    end
  endfunction

  // A write that completed without PSLVERR, seen at the clock edge
  function void apb_write(int unsigned s, int unsigned addr, logic [31:0] data, logic [3:0] strb);
    int unsigned tenant;
    tenant = tenant_index[s];
    if (addr == 'h080 && strb[0]) tenant_index[s] = int'(data[5:0]);
    if (addr == 'h094 && cfg.reg_enable) begin
      if (strb[0]) lock_mode[s][tenant] = data[1:0];
      if (strb[1]) quiesce_mode[s][tenant] = data[9:8];
    end
    if (addr >= 'h100 && addr < 'h200 && addr % 4 == 0 && strb[0])
      policy_code[s][(addr-'h100)/4] = data[5:0];
  endfunction

  function bit mode_off(logic [1:0] mode);
    return mode == 2'd0 || mode == 2'd3;
  endfunction

  function bit throttled_tenant(int unsigned tenant);
    return lock_mode[cfg.master][tenant] == 2'd1 || quiesce_mode[cfg.master][tenant] == 2'd1;
  endfunction

  function bit regulator_engaged();
    for (int t = 0; t < NumTenants; t++)
    if (!mode_off(lock_mode[cfg.master][t]) || !mode_off(quiesce_mode[cfg.master][t])) return 1'b1;
    return 1'b0;
  endfunction

  // LOCKED REQUESTS
  function void lock_accepted(int unsigned s, int unsigned c, fab_req_t req);
    int index;
    paddr_t last;
    lock_class_e lclass;
    index = int'(requester_of(socket_t'(s), cluster_t'(c)));
    lock_req.delete(index);
    lock_class.delete(index);
    lock_policy.delete(index);
    throttle_noted.delete(index);
    if (req.amo > AmoCas || req.size > Size16 || !tb_attr_defined(req.attr)) return;
    last = req.addr + tb_size_bytes(req.size) - 1;
    if (last[PaW-1:PageOffsetW] != req.addr[PaW-1:PageOffsetW]) begin
      if (!tb_attr_defined(req.attr_hi)) return;
      lclass = ClassSplitPage;
    end else if (last[PaW-1:LineOffsetW] != req.addr[PaW-1:LineOffsetW]) lclass = ClassSplitLine;
    else if (req.attr == AttrUncached || req.attr == AttrMmio) lclass = ClassUncached;
    else return;
    lock_req[index]   = req;
    lock_class[index] = lclass;
    case (lclass)
      ClassUncached: lock_policy[index] = int'(policy_code[s][req.tenant][1:0]);
      ClassSplitLine: lock_policy[index] = int'(policy_code[s][req.tenant][3:2]);
      default: lock_policy[index] = int'(policy_code[s][req.tenant][5:4]);
    endcase
  endfunction

  function void cluster_response(int unsigned s, int unsigned c, fab_rsp_t rsp);
    tb_cluster cluster;
    tb_lock lock;
    int index;
    cluster = env.clusters[s][c];
    if (!cluster.outstanding.exists(
            int'(rsp.tag)
        ) || cluster.outstanding[int'(rsp.tag)].kind != TxnLocked)
      return;
    index = int'(requester_of(socket_t'(s), cluster_t'(c)));
    lock  = env.model.active.exists(index) ? env.model.active[index] : null;
    if (rsp.status == RspFaultDeny) hit("bucket.deny");
    if (rsp.status == RspFaultPoison && lock != null && lock.poison_seen) hit("lock.poisoned_read");
    // No LockReq had left on the link when the master's Init came in.
    if (rsp.status == RspFaultAbort && lock != null && lock.init_crossed && !lock.lockreq_sent &&
        !lock.granted)
      hit("restart.faulted_without_lockreq");
    if (!lock_req.exists(index)) return;

    // The policy counts only where the outcome shows it acted.
    if (lock_policy[index] >= 2 ? rsp.status == RspFaultTrap :
        !(rsp.status inside {RspFaultTrap, RspError}))
      hit($sformatf("policy.%s.%s", class_name(lock_class[index]), policy_name(lock_policy[index])
          ));
    if (rsp.status == RspOk && lock_class[index] == ClassSplitPage &&
        lock_req[index].attr == AttrWriteBack && lock_req[index].attr_hi == AttrMmio)
      hit("corner.split_cache_mmio");
    lock_req.delete(index);
  endfunction

  // LINKS
  function void link_sent(int unsigned s, int unsigned d, link_flit_t flit);
    if (!flit.msg_valid) return;
    if (flit.msg.mtype == MsgInit) ack_known[s][d] = 1'b0;
    if (!flit.replayed) begin
      tx_known[s][d] = 1'b1;
      tx_next[s][d]  = (int'(flit.seq) + 1) % 256;
    end
    if (flit.replayed) return;
    if (s == cfg.master) begin
      case (flit.msg.mtype)
        MsgStopReq: if (!stop_open || int'(flit.msg.epoch) != stop_epoch) stop_sent(flit.msg);
        MsgAbort: if (int'(flit.msg.epoch) != abort_epoch) abort_sent(flit.msg);
        MsgResume:
        if (stop_open && int'(flit.msg.epoch) == stop_epoch && resume_epoch != stop_epoch) begin
          resume_epoch = stop_epoch;
          stop_open = 1'b0;
          last_resume = env.cycle;
        end
        default: ;
      endcase
    end else if (d == cfg.master && flit.msg.mtype == MsgAbortAck && flit.msg.stuck_valid) begin
      if (flit.msg.stuck_agent < NumClusters) hit("stuck.cluster");
      else if (flit.msg.stuck_agent < AgentHomeBase) hit("stuck.root_port");
      else hit("stuck.home_slice");
    end
  endfunction

  // Called before the model takes the flit, so its expected number tells a
  // first delivery from a duplicate.
  function void link_received(int unsigned s, int unsigned d, link_flit_t flit);
    int epoch;
    if (flit.ack_valid) begin
      ack_known[d][s] = 1'b1;
      ack_in[d][s] = int'(flit.ack);
    end
    if (!flit.msg_valid || flit.msg.mtype != MsgLockReq || d != cfg.master) return;
    if (!env.model.rx_synced[s][d] || int'(flit.seq) != env.model.rx_next[s][d]) return;
    epoch = env.model.open_epoch;
    if (epoch >= 0 && env.model.epoch_holder.exists(
            epoch
        ) && int'(env.model.epoch_holder[epoch]) / NumClusters != s)
      hit("corner.lock_mid_quiesce");
  endfunction

  function int unsigned window(int unsigned s, int unsigned d);
    if (!tx_known[s][d] || !ack_known[s][d]) return 0;
    return (tx_next[s][d] + 256 - ack_in[s][d]) % 256;
  endfunction

  function void stop_sent(lock_msg_t msg);
    int index;
    tb_lock granted;
    bit snoop;
    bit writeback;
    bit io_read;
    stop_open = 1'b1;
    stop_epoch = int'(msg.epoch);
    abort_epoch = -1;

    // traffic open at StopReq
    snoop = 1'b0;
    writeback = 1'b0;
    io_read = 1'b0;
    for (int s = 0; s < cfg.num_sockets; s++) begin
      for (int h = 0; h < NumHomeSlices; h++)
      if (env.homes[s][h].snoop_owner.num() != 0) snoop = 1'b1;
      for (int c = 0; c < NumClusters; c++)
      if (env.clusters[s][c].wb_flight.num() != 0 || env.clusters[s][c].wb_q.size() != 0)
        writeback = 1'b1;
      for (int r = 0; r < NumRootPorts; r++) begin
        if (env.devices[s][r].dma_tag.num() != 0) io_read = 1'b1;
        foreach (env.devices[s][r].targets[i])
        if (env.devices[s][r].targets[i].req.op inside {OpReadNoSnoop, OpReadShared})
          io_read = 1'b1;
      end
    end
    if (snoop && !writeback && !io_read) hit("stop.snoop_only");
    if (!snoop && writeback && !io_read) hit("stop.writeback_only");
    if (!snoop && !writeback && io_read) hit("stop.io_read_only");
    if (snoop && writeback && io_read) hit("stop.all_three");

    // regulator at the grant
    index = int'(msg.requester);
    if (!env.model.active.exists(index)) return;
    granted = env.model.active[index];
    if (mode_off(
            lock_mode[cfg.master][granted.req.tenant]
        ) && mode_off(
            quiesce_mode[cfg.master][granted.req.tenant]
        ) && regulator_engaged())
      hit("bucket.off");
    foreach (env.model.active[other]) begin
      tb_lock waiting;
      waiting = env.model.active[other];
      if (waiting == granted || !waiting_lock(waiting) || throttle_noted.exists(other)) continue;
      if (waiting.req.tenant != granted.req.tenant && throttled_tenant(
              waiting.req.tenant
          ) && waiting.arrival_max < granted.arrival_min) begin
        throttle_noted[other] = 1'b1;
        hit("bucket.throttle");
      end
    end
  endfunction

  function bit waiting_lock(tb_lock lock);
    return lock.arrived && !lock.granted && !lock.lost && !lock.expect_error &&
        !lock.expect_trap && !lock.expect_deny;
  endfunction

  function void abort_sent(lock_msg_t msg);
    tb_lock holder;
    abort_epoch = int'(msg.epoch);
    case (msg.cause)
      CauseStopTimeout: hit("abort.stop_timeout");
      CauseHoldTimeout: hit("abort.hold_timeout");
      CauseFlushTimeout: hit("abort.flush_timeout");
      CauseLinkLoss: hit("abort.link_loss");
      CausePeerRestart: hit("abort.peer_restart");
      default: ;
    endcase
    holder = env.model.holder;
    if (msg.cause == CauseHoldTimeout && holder != null && holder.lines.size() == 2 &&
        holder.writes_issued >= 1)
      hit("corner.hold_timeout_split_written");
  endfunction

  // FAR ATOMICS
  function void far_accepted(int unsigned s, int unsigned h, fab_req_t req);
    tb_far_ref  model;
    line_addr_t line;
    far_pending[s][h][tb_far_ref::key_of(req.src, req.tag)] = req;
    model = env.homes[s][h].far_model;
    line = req.addr[PaW-1:LineOffsetW];
    if (model.classify(req) == RspOk && !model.poisoned[line])
      chain_values[s][h][line].push_back(model.image[line]);
  endfunction

  function void far_response(int unsigned s, int unsigned h, fab_rsp_t rsp);
    fab_req_t req;
    int key;
    int unsigned bytes;
    operand_t mask;
    key = tb_far_ref::key_of(rsp.dst, rsp.tag);
    if (!far_pending[s][h].exists(key)) return;
    req = far_pending[s][h][key];
    far_pending[s][h].delete(key);
    if (rsp.status == RspFaultPoison) hit("far.poisoned_read");
    if (rsp.status != RspOk) return;
    bytes = 1 << int'(req.size);
    hit($sformatf("far.%s.%0d", amo_name(req.amo), bytes));
    if (req.amo == AmoCas && bytes >= 8) begin
      mask = tb_far_ref::size_mask(bytes);
      if ((rsp.result & mask) == (req.compare & mask)) hit($sformatf("far.cas%0d.hit", bytes));
      else hit($sformatf("far.cas%0d.miss", bytes));
    end
  endfunction

  // The chain's length is the shortest prefix of the line's atomics since the
  // last write-back that gives the written data. Atomics that leave the line
  // unchanged at the end of a chain are therefore not counted.
  function void far_write_back(int unsigned s, int unsigned h, far_wb_t wb);
    int length;
    if (wb.poison || !chain_values[s][h].exists(wb.line)) return;
    length = 0;
    foreach (chain_values[s][h][wb.line][i])
    if (chain_values[s][h][wb.line][i] == wb.data) begin
      length = i + 1;
      break;
    end
    if (length == 0) return;
    repeat (length) void'(chain_values[s][h][wb.line].pop_front());
    if (length == 1) hit("far.chain.1");
    else if (length < 8) hit("far.chain.2_7");
    else hit("far.chain.8_plus");
  endfunction

  // EVERY CYCLE
  function void sample ();
    for (int s = 0; s < cfg.num_sockets; s++) begin
      if (env.in_reset[s] && !was_in_reset[s]) socket_reset(s);
      was_in_reset[s] = env.in_reset[s];
      if (!env.in_reset[s] && env.vif[s].hs_stop[0] && !stop_before[s]) stop_raised(s);
      stop_before[s] = env.in_reset[s] || env.vif[s].hs_stop[0];
    end
    credits_at_resume();
    if (env.model.open_epoch < 0 && regulator_engaged()) idle_throttle();
  endfunction

  function void socket_reset(int unsigned s);
    if (s == cfg.master) hit("restart.master");
    else hit("restart.non_master");
    clear_registers(s);
    for (int d = 0; d < MaxSockets; d++) begin
      tx_known[s][d]  = 1'b0;
      ack_known[s][d] = 1'b0;
      ack_known[d][s] = 1'b0;
    end
    if (s == cfg.master) begin
      stop_open = 1'b0;
      resume_epoch = -1;
      credits_epoch = -1;
    end
    for (int h = 0; h < NumHomeSlices; h++) begin
      far_pending[s][h].delete();
      chain_values[s][h].delete();
    end
  endfunction

  // A device with a posted write behind an unfinished non-posted request when
  // its socket stops
  function void stop_raised(int unsigned s);
    for (int r = 0; r < NumRootPorts; r++) begin
      tb_device device;
      device = env.devices[s][r];
      foreach (device.nonposted[i])
      if (!device.nonposted[i].delivered)
        foreach (device.posted[j])
        if (!device.posted[j].completed && device.posted[j].seq > device.nonposted[i].seq) begin
          hit("corner.posted_behind_np_at_stop");
          return;
        end
    end
  endfunction

  // A link to a peer has no credit while the Resume that follows an Unlock is due
  function void credits_at_resume();
    int epoch;
    epoch = env.model.open_epoch;
    if (epoch < 0 || epoch == credits_epoch || !env.model.unlock_cycle.exists(
            epoch
        ) || env.model.aborted.exists(
            epoch
        ))
      return;
    if (env.model.debt_owed.exists(epoch) && !env.model.peers_flush_acked(epoch)) return;
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (d == cfg.master) continue;
      if (env.model.resume_sent.exists(epoch) && env.model.resume_sent[epoch][d]) continue;
      if (window(cfg.master, d) >= FcovWindow) begin
        credits_epoch = epoch;
        hit("corner.credits_out_at_resume");
        return;
      end
    end
  endfunction

  // A request of a throttled tenant waits while no lock is held
  function void idle_throttle();
    foreach (env.model.active[index]) begin
      tb_lock lock;
      lock = env.model.active[index];
      if (!waiting_lock(lock) || throttle_noted.exists(index) || !throttled_tenant(lock.req.tenant))
        continue;
      if (env.cycle > lock.arrival_max + FcovIdleWait && env.cycle > last_resume + FcovIdleWait) begin
        throttle_noted[index] = 1'b1;
        hit("bucket.throttle");
      end
    end
  endfunction

  // END OF TEST
  // Deliberate single-message faults only, not cut links or lost acknowledgements
  function void link_faults();
    string name;
    if (!cfg.fault_enable) return;
    name = cfg.fault_type.name();
    name = name.substr(3, name.len() - 1);
    for (int s = 0; s < cfg.num_sockets; s++)
    for (int d = 0; d < cfg.num_sockets; d++) begin
      if (env.links[s][d].dropped != 0) hit({"link.lost.", name});
      if (env.links[s][d].duplicated != 0) hit({"link.duplicated.", name});
    end
  endfunction

  function void report();
    link_faults();
    $display("FCOV_TABLE %0d", bin_names.size());
    foreach (bin_names[i]) $display("FCOV %s %0d", bin_names[i], hits[bin_names[i]]);
  endfunction
endclass

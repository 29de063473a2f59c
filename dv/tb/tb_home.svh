typedef struct packed {
  logic      has_data;
  fab_rsp_t  rsp;
  fab_data_t data;
} tb_snoop_answer_t;

typedef enum int {
  HomeDirectory,
  HomeSnoop,
  HomeWait,
  HomeMemory,
  HomeFill
} tb_home_phase_e;

class tb_home_txn;
  fab_req_t req;
  line_addr_t line;
  tb_home_phase_e phase = HomeDirectory;
  int timer = 0;
  int pending = 0;
  bit wait_wb = 1'b0;
  node_t wait_node;
  bit back_invalidate = 1'b0;
  bit voluntary = 1'b0;
  snp_op_e snoop_op;
endclass

typedef struct {
  line_addr_t line;
  far_id_t    id;
  longint     since;
} tb_far_wait_t;

typedef struct {
  far_rdata_t rdata;
  line_addr_t line;
  longint     due;
} tb_far_return_t;

// Far-atomics reference of one slice, on the system memory image
class tb_far_top_ref extends tb_far_ref;
  tb_env env;

  function new(tb_env env, string name, node_t engine);
    super.new(name, engine);
    this.env = env;
  endfunction

  virtual function void error(string message);
    env.error($sformatf("%s: %s", name, message));
  endfunction

  virtual function line_t initial_line(line_addr_t line);
    return env.mem.coherent_value(line);
  endfunction

  virtual function void line_changed(line_addr_t line, line_t value, bit poison);
    env.mem.golden[line] = value;
  endfunction
endclass

// Home slice: memory, a small directory that overflows into back-invalidations,
// snoops for cacheable lines and the stop handshake.
class tb_home;
  tb_env env;
  tb_cfg cfg;
  int unsigned socket;
  int unsigned slice;
  node_t node;

  tb_delay_q #(fab_req_t) in_q;
  tb_delay_q #(tb_snoop_answer_t) answer_q;
  fab_req_t blocked[$];
  bit busy[line_addr_t];
  tb_home_txn txns[$];
  tb_home_txn snoop_owner[int];
  int unsigned next_snoop_tag = 0;

  // DIRECTORY
  bit owner_valid[line_addr_t];
  node_t owner[line_addr_t];
  bit [NumRequesters-1:0] sharers[line_addr_t];
  bit back_invalidate_busy = 1'b0;

  // STOP HANDSHAKE
  bit stop_ack = 1'b0;
  bit refuse_stop = 1'b0;  // never acknowledges a stop
  int stop_timer = -1;
  int unsigned voluntary_open = 0;

  // FAR-ATOMICS ENGINE SIDE
  tb_far_top_ref far_model;
  bit far_held[line_addr_t];
  bit far_data_sent[line_addr_t];
  tb_far_wait_t far_waits[$];  // engine reads behind another access
  tb_far_return_t far_returns[$];
  bit far_id_busy[int];
  line_addr_t far_wanted_q[$];
  int unsigned far_probes[line_addr_t];  // the home's own accesses waiting for a held line
  bit far_signalled[int];  // blocked requests already named on line_wanted
  longint far_wanted_at[line_addr_t];
  int far_wanted_key[line_addr_t];  // last atomic accepted before line_wanted
  int far_wanted_same[line_addr_t];  // one accepted in the cycle of line_wanted, which may join
  int far_last_key[line_addr_t];
  longint far_rsp_first[int];
  bit far_rsp_pending = 1'b0;
  bit far_wb_pending = 1'b0;
  bit far_starved[line_addr_t];
  longint far_accepts[$];  // acceptance cycles while measuring
  bit far_measure = 1'b0;
  bit far_was_reset = 1'b0;
  longint far_reset_accept = -1;  // first transfer on hs_far_req after the last reset
  int unsigned far_reads = 0;
  int unsigned far_write_backs = 0;
  int unsigned far_both = 0;
  int unsigned far_pulses = 0;
  int unsigned far_bound_checked = 0;
  int unsigned far_bound_max = 0;

  // STATISTICS
  int unsigned requests = 0;
  int unsigned snoops_sent = 0;
  int unsigned back_invalidations = 0;
  int unsigned discarded = 0;
  int unsigned stopped_back_invalidations = 0;  // needed by a request while stopped

  function new(tb_env env, int unsigned socket, int unsigned slice);
    this.env = env;
    this.cfg = env.cfg;
    this.socket = socket;
    this.slice = slice;
    this.node = node_of(socket_t'(socket), AgentHomeBase + slice);
    in_q = new();
    answer_q = new();
    far_model = new(
        env,
        $sformatf(
            "far engine %0d.%0d", socket, slice
        ),
        node_of(
            socket_t'(socket), AgentFarBase + slice
        )
    );
    far_model.far_enable = env.cfg.far_enable;
  endfunction

  function int unsigned holder_index(node_t holder);
    return int'(holder.socket) * NumClusters + int'(holder.agent);
  endfunction

  function bit tracked(line_addr_t line);
    return (owner_valid.exists(line) && owner_valid[line]) ||
        (sharers.exists(line) && sharers[line] != '0);
  endfunction

  function int unsigned directory_size();
    int unsigned count;
    count = 0;
    foreach (owner_valid[line]) if (tracked(line)) count++;
    return count;
  endfunction

  function void cleanup(line_addr_t line);
    if (!tracked(line)) begin
      owner_valid.delete(line);
      owner.delete(line);
      sharers.delete(line);
    end
  endfunction

  function void ensure_entry(line_addr_t line);
    if (!owner_valid.exists(line)) begin
      owner_valid[line] = 1'b0;
      owner[line] = '0;
      sharers[line] = '0;
    end
  endfunction

  function int unsigned latency();
    return $urandom_range(cfg.home_latency_max, cfg.home_latency_min);
  endfunction

  // ARRIVALS
  function void accept(fab_req_t req);
    line_addr_t line;
    fab_rsp_t   rsp;
    line = tb_line_of(req.addr);
    requests++;
    case (req.op)
      OpWriteBack, OpEvict: begin
        ensure_entry(line);
        if (req.op == OpWriteBack && owner_valid[line] && owner[line] == req.src) begin
          if (req.data != env.mem.coherent_value(line))
            env.error(
                $sformatf(
                "home %0d.%0d: writeback of line %h differs from the reference", socket, slice, line
                ));
          env.mem.write_actual(line, req.data, '1);
          owner_valid[line] = 1'b0;
          foreach (txns[i])
          if (txns[i].wait_wb && txns[i].line == line && txns[i].wait_node == req.src)
            txns[i].wait_wb = 1'b0;
        end else if (req.op == OpWriteBack) begin
          discarded++;
        end else begin
          if (req.src.agent < NumClusters) sharers[line][holder_index(req.src)] = 1'b0;
          if (owner_valid[line] && owner[line] == req.src) owner_valid[line] = 1'b0;
        end
        cleanup(line);
        rsp = '0;
        rsp.dst = req.src;
        rsp.src = node;
        rsp.tag = req.tag;
        rsp.status = RspOk;
        env.send_rsp(socket, rsp, latency());
      end
      OpAtomic: env.far_deliver(socket, slice, req);
      default:  blocked.push_back(req);
    endcase
  endfunction

  function void start_blocked();
    bit seen[line_addr_t];
    for (int i = 0; i < blocked.size(); i++) begin
      line_addr_t line;
      line = tb_line_of(blocked[i].addr);
      if (far_is_held(line)) begin
        int key;
        key = tb_far_ref::key_of(blocked[i].src, blocked[i].tag);
        if (!far_signalled.exists(key)) begin
          far_signalled[key] = 1'b1;
          far_wanted_q.push_back(line);
        end
        seen[line] = 1'b1;
        continue;
      end
      if (!busy.exists(line) && !seen.exists(line)) begin
        tb_home_txn txn;
        far_signalled.delete(tb_far_ref::key_of(blocked[i].src, blocked[i].tag));
        txn = new();
        txn.req = blocked[i];
        txn.line = line;
        busy[line] = 1'b1;
        txns.push_back(txn);
        blocked.delete(i);
        i--;
      end else begin
        seen[line] = 1'b1;
      end
    end
  endfunction

  // SNOOPS
  function void send_snoop(tb_home_txn txn, node_t target, snp_op_e op);
    fab_snp_t snp;
    int tag;
    tag = -1;
    for (int i = 0; i < NumTags; i++) begin
      int candidate;
      candidate = (next_snoop_tag + i) % NumTags;
      if (!snoop_owner.exists(candidate)) begin
        tag = candidate;
        break;
      end
    end
    if (tag < 0) begin
      env.error($sformatf("home %0d.%0d: out of snoop tags", socket, slice));
      return;
    end
    next_snoop_tag = (tag + 1) % NumTags;
    snp.op = op;
    snp.line = txn.line;
    snp.src = node;
    snp.tag = tag_t'(tag);
    snoop_owner[tag] = txn;
    txn.pending++;
    snoops_sent++;
    env.send_snoop(socket, target, snp);
  endfunction

  function void issue_snoops(tb_home_txn txn);
    node_t requester;
    bit cluster_requester;
    bit invalidate;
    requester = txn.req.src;
    cluster_requester = !txn.back_invalidate && requester.agent < NumClusters;
    if (txn.back_invalidate) invalidate = 1'b1;
    else
      case (txn.req.op)
        OpReadShared: invalidate = 1'b0;
        OpReadUnique, OpWriteUnique: invalidate = 1'b1;
        default: return;
      endcase
    txn.snoop_op = invalidate ? SnpInvalidate : SnpShared;
    if (!owner_valid.exists(txn.line)) return;
    if (owner_valid[txn.line] && !(cluster_requester && owner[txn.line] == requester))
      send_snoop(txn, owner[txn.line], txn.snoop_op);
    if (invalidate) begin
      for (int i = 0; i < NumRequesters; i++) begin
        node_t target;
        if (!sharers[txn.line][i]) continue;
        target = node_of(socket_t'(i / NumClusters), i % NumClusters);
        if (owner_valid[txn.line] && owner[txn.line] == target) continue;
        if (cluster_requester && target == requester) continue;
        send_snoop(txn, target, SnpInvalidate);
      end
    end
  endfunction

  function void answer(tb_snoop_answer_t item);
    tb_home_txn txn;
    node_t from;
    int tag;
    line_addr_t line;
    tag  = item.has_data ? int'(item.data.tag) : int'(item.rsp.tag);
    from = item.has_data ? item.data.src : item.rsp.src;
    if (!snoop_owner.exists(tag)) begin
      env.error(
          $sformatf(
          "home %0d.%0d: snoop answer with tag %0d that is not outstanding", socket, slice, tag));
      return;
    end
    txn = snoop_owner[tag];
    snoop_owner.delete(tag);
    txn.pending--;
    line = txn.line;
    ensure_entry(line);
    if (item.has_data) begin
      if (item.data.data != env.mem.coherent_value(line))
        env.error($sformatf(
                  "home %0d.%0d: snoop data of line %h from %0d.%0d differs from the reference",
                  socket,
                  slice,
                  line,
                  from.socket,
                  from.agent
                  ));
      env.mem.write_actual(line, item.data.data, '1);
      if (owner_valid[line] && owner[line] == from) owner_valid[line] = 1'b0;
      if (txn.snoop_op == SnpShared) sharers[line][holder_index(from)] = 1'b1;
      else sharers[line][holder_index(from)] = 1'b0;
    end else begin
      if (owner_valid[line] && owner[line] == from) begin
        txn.wait_wb   = 1'b1;
        txn.wait_node = from;
      end
      if (txn.snoop_op == SnpInvalidate) sharers[line][holder_index(from)] = 1'b0;
    end
    cleanup(line);
  endfunction

  // MEMORY ACCESS
  function void complete(tb_home_txn txn);
    fab_req_t req;
    line_addr_t line;
    line_t prior;
    req  = txn.req;
    line = txn.line;
    if (txn.back_invalidate) return;
    prior = env.mem.read_actual(line);
    // A far line's reference runs ahead of memory by the atomics of the next chain.
    if (!(owner_valid.exists(
            line
        ) && owner_valid[line]) && !far_model.image.exists(
            line
        ) && prior != env.mem.coherent_value(
            line
        ))
      env.error($sformatf(
                "home %0d.%0d: line %h differs from the reference at %s",
                socket,
                slice,
                line,
                req.op.name()
                ));
    case (req.op)
      OpReadShared, OpReadUnique, OpReadNoSnoop: begin
        fab_data_t data;
        data = '0;
        data.kind = DataRead;
        data.dst = req.src;
        data.src = node;
        data.tag = req.tag;
        data.data = prior;
        data.byte_en = (req.op == OpReadNoSnoop) ? req.byte_en : '1;
        data.poison = env.mem.poisoned.exists(line);
        if (is_rmw_node(req.src))
          env.model.rmw_read(req, env.mem.coherent_value(line), data.poison);
        if (req.src.agent < NumClusters) begin
          ensure_entry(line);
          if (req.op == OpReadShared) sharers[line][holder_index(req.src)] = 1'b1;
          if (req.op == OpReadUnique) begin
            owner_valid[line] = 1'b1;
            owner[line] = req.src;
            sharers[line] = '0;
          end
          cleanup(line);
        end else if (req.op == OpReadUnique && owner_valid.exists(line)) begin
          owner_valid[line] = 1'b0;
          sharers[line] = '0;
          cleanup(line);
        end
        env.send_data(socket, data, 0);
      end
      OpWriteUnique, OpWriteNoSnoop: begin
        fab_rsp_t rsp;
        env.mem.write_actual(line, req.data, req.byte_en);
        if (is_rmw_node(req.src)) env.model.rmw_write(req);
        else begin
          env.mem.write_golden(line, req.data, req.byte_en);
          env.model.note_write(line, req.src);
        end
        if (req.poison) env.mem.poisoned[line] = 1'b1;
        rsp = '0;
        rsp.dst = req.src;
        rsp.src = node;
        rsp.tag = req.tag;
        rsp.status = RspOk;
        env.send_rsp(socket, rsp, 0);
      end
      default: begin
        fab_rsp_t rsp;
        env.error($sformatf("home %0d.%0d: unexpected %s", socket, slice, req.op.name()));
        rsp = '0;
        rsp.dst = req.src;
        rsp.src = node;
        rsp.tag = req.tag;
        rsp.status = RspError;
        env.send_rsp(socket, rsp, 0);
      end
    endcase
  endfunction

  function bit needs_entry(tb_home_txn txn);
    if (txn.back_invalidate || txn.req.src.agent >= NumClusters) return 1'b0;
    if (txn.req.op != OpReadShared && txn.req.op != OpReadUnique) return 1'b0;
    return !tracked(txn.line);
  endfunction

  function void start_back_invalidate(bit voluntary);
    line_addr_t candidates[$];
    tb_home_txn txn;
    foreach (owner_valid[line]) if (tracked(line) && !busy.exists(line)) candidates.push_back(line);
    if (candidates.size() == 0) return;
    txn = new();
    txn.line = candidates[$urandom_range(candidates.size()-1)];
    txn.back_invalidate = 1'b1;
    txn.voluntary = voluntary;
    txn.req = '0;
    busy[txn.line] = 1'b1;
    back_invalidate_busy = 1'b1;
    if (voluntary) voluntary_open++;
    back_invalidations++;
    txns.push_back(txn);
  endfunction

  // CYCLE
  function void step(bit stop);
    while (in_q.ready(
        env.cycle
    )) begin
      accept(in_q.front());
      in_q.pop();
    end
    while (answer_q.ready(
        env.cycle
    )) begin
      answer(answer_q.front());
      answer_q.pop();
    end
    start_blocked();

    for (int i = 0; i < txns.size(); i++) begin
      tb_home_txn txn;
      txn = txns[i];
      case (txn.phase)
        HomeDirectory: begin
          if (needs_entry(txn) && directory_size() >= cfg.dir_capacity) begin
            if (!back_invalidate_busy) begin
              start_back_invalidate(1'b0);
              if (stop && back_invalidate_busy) stopped_back_invalidations++;
            end
          end else begin
            txn.phase = HomeSnoop;
          end
        end
        HomeSnoop: begin
          issue_snoops(txn);
          txn.phase = HomeWait;
        end
        HomeWait: begin
          if (txn.pending == 0 && !txn.wait_wb) begin
            txn.phase = HomeMemory;
            txn.timer = txn.back_invalidate ? 0 : latency();
            if (cfg.rmw_write_latency != 0 && is_rmw_node(
                    txn.req.src
                ) && (txn.req.op == OpWriteNoSnoop || txn.req.op == OpWriteUnique))
              txn.timer = cfg.rmw_write_latency;
          end
        end
        HomeFill: begin
        end
        HomeMemory: begin
          if (txn.timer > 0) txn.timer--;
          else if (!env.line_stalled.exists(txn.line)) begin
            complete(txn);
            // The line stays busy until the cluster has its fill, so that
            // no snoop overtakes the data.
            if (!txn.back_invalidate && txn.req.src.agent < NumClusters &&
                (txn.req.op == OpReadShared || txn.req.op == OpReadUnique)) begin
              txn.phase = HomeFill;
              continue;
            end
            busy.delete(txn.line);
            if (txn.back_invalidate) begin
              back_invalidate_busy = 1'b0;
              if (txn.voluntary) voluntary_open--;
            end
            txns.delete(i);
            i--;
          end
        end
      endcase
    end

    far_step();
    far_events();

    // Scrubs are the home's own traffic and stop with the slice.
    if (!stop && !stop_ack && !back_invalidate_busy && $urandom_range(999) < cfg.scrub_permille)
      start_back_invalidate(1'b1);

    if (!stop) begin
      stop_ack   = 1'b0;
      stop_timer = -1;
    end else if (!stop_ack && voluntary_open == 0 && !refuse_stop) begin
      if (stop_timer < 0) stop_timer = $urandom_range(cfg.stop_ack_delay_max);
      else if (stop_timer == 0) stop_ack = 1'b1;
      else stop_timer--;
    end
  endfunction

  function bit fill_delivered(node_t requester, tag_t tag);
    foreach (txns[i])
    if (txns[i].phase == HomeFill && txns[i].req.src == requester && txns[i].req.tag == tag) begin
      busy.delete(txns[i].line);
      txns.delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit quiet();
    return in_q.size() == 0 && answer_q.size() == 0 && blocked.size() == 0 && txns.size() == 0 &&
        far_quiet();
  endfunction

  // FAR-ATOMICS ENGINE SIDE
  function bit far_is_held(line_addr_t line);
    return far_held.exists(line) && far_held[line];
  endfunction

  function bit far_quiet();
    foreach (far_held[line]) if (far_held[line]) return 1'b0;
    return far_waits.size() == 0 && far_returns.size() == 0 && far_model.open.num() == 0;
  endfunction

  function void far_grant(line_addr_t line, far_id_t id);
    tb_far_return_t item;
    far_held[line] = 1'b1;
    far_data_sent[line] = 1'b0;
    item.line = line;
    item.rdata.id = id;
    item.rdata.data = env.mem.read_actual(line);
    item.rdata.poison = env.mem.poisoned.exists(line);
    item.due = env.cycle + latency();
    far_returns.push_back(item);
  endfunction

  function void far_accept(fab_req_t req, longint cycle);
    tb_far_expect_t item;
    int key;
    item = far_model.accept(req, cycle);
    key  = tb_far_ref::key_of(req.src, req.tag);
    far_rsp_first.delete(key);
    if (item.ordered) begin
      far_last_key[item.line] = key;
      if (far_wanted_at.exists(item.line) && far_wanted_at[item.line] == cycle)
        far_wanted_same[item.line] = key;
    end
    if (far_was_reset && far_reset_accept < 0) far_reset_accept = cycle;
    if (far_measure) far_accepts.push_back(cycle);
  endfunction

  function void far_read(far_rd_t rd);
    tb_far_wait_t item;
    far_reads++;
    if (far_id_busy.exists(int'(rd.id)))
      env.error($sformatf("home %0d.%0d: far read id %0d reused while open", socket, slice, rd.id));
    far_id_busy[int'(rd.id)] = 1'b1;
    if (!far_model.ordered_count.exists(rd.line) || far_model.ordered_count[rd.line] == 0)
      env.error($sformatf(
                "home %0d.%0d: far read of line %h, which no accepted atomic names",
                socket,
                slice,
                rd.line
                ));
    item.line  = rd.line;
    item.id    = rd.id;
    item.since = env.cycle;
    far_waits.push_back(item);
    far_step();
  endfunction

  // The write-back ends the hold. Accesses that waited are served in the next step.
  function void far_write_back(far_wb_t wb);
    far_write_backs++;
    if (!far_is_held(wb.line)) begin
      env.error($sformatf(
                "home %0d.%0d: far write-back of line %h, which the engine does not hold",
                socket,
                slice,
                wb.line
                ));
      return;
    end
    if (!far_data_sent[wb.line])
      env.error(
          $sformatf(
          "home %0d.%0d: far write-back of line %h before its read data", socket, slice, wb.line));
    far_model.write_back(wb);
    env.mem.write_actual(wb.line, wb.data, '1);
    if (wb.poison) env.mem.poisoned[wb.line] = 1'b1;
    else env.mem.poisoned.delete(wb.line);
    far_held.delete(wb.line);
    far_probes.delete(wb.line);
    far_wanted_at.delete(wb.line);
    far_wanted_key.delete(wb.line);
    far_wanted_same.delete(wb.line);
    far_starved.delete(wb.line);
  endfunction

  // Engine reads start in arrival order once no other access has the line.
  function void far_step();
    bit seen[line_addr_t];
    for (int i = 0; i < far_waits.size(); i++) begin
      line_addr_t line;
      line = far_waits[i].line;
      if (!seen.exists(line) && !far_is_held(line) && !busy.exists(line)) begin
        bit earlier;
        earlier = 1'b0;
        foreach (blocked[j]) if (tb_line_of(blocked[j].addr) == line) earlier = 1'b1;
        if (!earlier) begin
          far_grant(line, far_waits[i].id);
          far_waits.delete(i);
          i--;
        end
      end
      seen[line] = 1'b1;
    end
    foreach (far_held[line])
    if (far_wanted_at.exists(
            line
        ) && env.cycle - far_wanted_at[line] > 2000 && !far_starved.exists(
            line
        )) begin
      far_starved[line] = 1'b1;
      env.error($sformatf(
                "home %0d.%0d: an access to line %h waited 2000 cycles for the engine",
                socket,
                slice,
                line
                ));
    end
  endfunction

  function void far_events();
    line_addr_t lines[$];
    if (cfg.far_probe_pct != 0 && $urandom_range(99) < cfg.far_probe_pct) begin
      foreach (far_held[line]) if (far_held[line]) lines.push_back(line);
      if (lines.size() != 0) far_probe(lines[$urandom_range(lines.size()-1)]);
    end
    if ($urandom_range(999) < cfg.far_poison_permille + cfg.far_scrub_permille) begin
      line_addr_t line;
      lines.delete();
      foreach (far_model.image[candidate]) lines.push_back(candidate);
      if (lines.size() == 0) return;
      line = lines[$urandom_range(lines.size()-1)];
      if (!far_between_chains(line)) return;
      if ($urandom_range(
              cfg.far_poison_permille + cfg.far_scrub_permille - 1
          ) < cfg.far_poison_permille)
        far_home_write(line, env.mem.read_actual(line), 1'b1);
      else far_home_write(line, {16{$urandom}}, 1'b0);
    end
  endfunction

  // The home's own access to a held line, which waits for the write-back
  function void far_probe(line_addr_t line);
    if (!far_is_held(line)) return;
    if (!far_probes.exists(line)) far_probes[line] = 0;
    far_probes[line]++;
    far_wanted_q.push_back(line);
  endfunction

  function bit far_rdata_next(output far_rdata_t rdata, input bit gap);
    int pick;
    pick = -1;
    if (gap) return 1'b0;
    foreach (far_returns[i])
    if (far_returns[i].due <= env.cycle && (pick < 0 || far_returns[i].due < far_returns[pick].due))
      pick = i;
    if (pick < 0) return 1'b0;
    rdata = far_returns[pick].rdata;
    return 1'b1;
  endfunction

  function void far_rdata_taken(far_rdata_t rdata);
    foreach (far_returns[i])
    if (far_returns[i].rdata.id == rdata.id) begin
      far_data_sent[far_returns[i].line] = 1'b1;
      far_returns.delete(i);
      break;
    end
    far_id_busy.delete(int'(rdata.id));
  endfunction

  function bit far_wanted_next(output line_addr_t line);
    while (far_wanted_q.size() != 0) begin
      line = far_wanted_q.pop_front();
      if (!far_is_held(line)) continue;
      far_pulses++;
      if (!far_wanted_at.exists(line)) begin
        far_wanted_at[line]  = env.cycle;
        far_wanted_key[line] = far_last_key.exists(line) ? far_last_key[line] : -1;
      end
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Output flits presented in this cycle, for the write-back bound after line_wanted
  function void far_watch(bit rsp_valid, fab_rsp_t rsp, bit wb_valid, far_wb_t wb);
    if (rsp_valid && !far_rsp_pending) begin
      far_rsp_pending = 1'b1;
      far_rsp_first[tb_far_ref::key_of(rsp.dst, rsp.tag)] = env.cycle;
    end
    if (wb_valid && !far_wb_pending) begin
      longint base;
      int key;
      far_wb_pending = 1'b1;
      if (!far_wanted_at.exists(wb.line)) return;
      base = far_wanted_at[wb.line];
      key  = far_wanted_key[wb.line];
      if (far_wanted_same.exists(wb.line) && far_rsp_first.exists(far_wanted_same[wb.line]))
        key = far_wanted_same[wb.line];
      if (key >= 0) begin
        if (!far_rsp_first.exists(key)) return;
        if (far_rsp_first[key] > base) base = far_rsp_first[key];
      end
      far_bound_checked++;
      if (env.cycle - base > far_bound_max) far_bound_max = int'(env.cycle - base);
      if (env.cycle - base > 16)
        env.error($sformatf(
                  "home %0d.%0d: write-back of line %h came %0d cycles after line_wanted and its last atomic",
                  socket,
                  slice,
                  wb.line,
                  env.cycle - base
                  ));
    end
  endfunction

  // Reset duty: poison and release the held lines. The open atomics are answered
  // by the environment, which knows where each one came from.
  function void far_reset();
    foreach (far_held[line]) if (far_held[line]) env.mem.poisoned[line] = 1'b1;
    far_held.delete();
    far_data_sent.delete();
    far_waits.delete();
    far_returns.delete();
    far_id_busy.delete();
    far_wanted_q.delete();
    far_probes.delete();
    far_wanted_at.delete();
    far_wanted_key.delete();
    far_wanted_same.delete();
    far_rsp_pending  = 1'b0;
    far_wb_pending   = 1'b0;
    far_was_reset    = 1'b1;
    far_reset_accept = -1;
    far_model.reset_answer();
    foreach (far_model.image[line])
    far_model.home_write(line, env.mem.read_actual(line), env.mem.poisoned.exists(line));
  endfunction

  // What keeps the engine side from going quiet
  function void far_describe();
    foreach (far_held[line])
    if (far_held[line])
      $display(
          "[%0d] home %0d.%0d: far line %h held, data %s",
          env.cycle,
          socket,
          slice,
          line,
          far_data_sent[line] ? "sent" : "not sent"
      );
    foreach (far_waits[i])
    $display(
        "[%0d] home %0d.%0d: far read id %0d of line %h waits since %0d",
        env.cycle,
        socket,
        slice,
        far_waits[i].id,
        far_waits[i].line,
        far_waits[i].since
    );
    foreach (far_returns[i])
    $display(
        "[%0d] home %0d.%0d: far data id %0d of line %h due %0d",
        env.cycle,
        socket,
        slice,
        far_returns[i].rdata.id,
        far_returns[i].line,
        far_returns[i].due
    );
    foreach (far_model.open[key])
    $display(
        "[%0d] home %0d.%0d: far atomic %0d.%0d tag %0d at %h open since %0d",
        env.cycle,
        socket,
        slice,
        far_model.open[key].req.src.socket,
        far_model.open[key].req.src.agent,
        far_model.open[key].req.tag,
        far_model.open[key].req.addr,
        far_model.open[key].accepted
    );
  endfunction

  // A line that no chain holds and no atomic waits for may be changed by the home.
  function bit far_between_chains(line_addr_t line);
    if (far_is_held(line) || busy.exists(line)) return 1'b0;
    foreach (far_waits[i]) if (far_waits[i].line == line) return 1'b0;
    foreach (far_model.open[key])
    if (far_model.open[key].ordered && far_model.open[key].line == line) return 1'b0;
    return 1'b1;
  endfunction

  function void far_home_write(line_addr_t line, line_t data, bit poison);
    env.mem.write_actual(line, data, '1);
    if (poison) env.mem.poisoned[line] = 1'b1;
    else env.mem.poisoned.delete(line);
    far_model.home_write(line, data, poison);
  endfunction

  function void far_final();
    foreach (far_model.image[line])
    far_model.final_line(line, env.mem.read_actual(line), env.mem.poisoned.exists(line));
    far_model.final_open();
  endfunction
endclass

typedef enum int {
  TxnLoad,
  TxnStore,
  TxnUcRead,
  TxnUcWrite,
  TxnMmioRead,
  TxnMmioWrite,
  TxnAtomic,
  TxnLocked,
  TxnWriteBack,
  TxnEvict
} tb_txn_kind_e;

class tb_cl_txn;
  tb_txn_kind_e kind;
  fab_req_t req;
  line_addr_t line;
  longint issue_cycle;
  bit accepted = 1'b0;
  longint accept_cycle;
  bit fabric_error = 1'b0;  // target copy reset, the fabric owes RspError
endclass

class tb_wb_entry;
  line_addr_t line;
  fab_req_t req;
  bit snooped = 1'b0;  // ownership handed to a snoop while waiting at the port
endclass

// Core cluster: small cache, writeback buffer, uncached, MMIO, far-atomic and
// locked traffic, and snoop answers.
class tb_cluster;
  tb_env env;
  tb_cfg cfg;
  int unsigned socket;
  int unsigned index;
  node_t node;

  // CACHE
  bit cache_owned[line_addr_t];
  line_t cache_data[line_addr_t];

  // TRANSACTIONS
  tb_cl_txn outstanding[int];
  bit busy_line[line_addr_t];
  fab_req_t req_q[$];
  tb_wb_entry wb_q[$];  // waiting at the writeback port
  tb_wb_entry wb_flight[int];  // accepted, by tag
  fab_rsp_t snprsp_q[$];
  fab_data_t dout_q[$];
  fab_snp_t snoop_q[$];
  bit lock_outstanding = 1'b0;
  int unsigned next_tag = 0;
  longint last_accept_cycle = 0;

  // directed locked requests waiting for issue
  fab_req_t directed_q[$];

  // STATISTICS
  int unsigned issued = 0;
  int unsigned completed = 0;
  int unsigned snoops = 0;
  int unsigned locks_done = 0;
  int unsigned fabric_errors = 0;  // RspError of the fabric after a target's reset
  longint last_fabric_error = 0;
  fab_rsp_t last_lock_rsp;
  bit traffic_on = 1'b0;
  int unsigned lock_budget = 0;  // random locked requests still to issue

  function new(tb_env env, int unsigned socket, int unsigned index);
    this.env = env;
    this.cfg = env.cfg;
    this.socket = socket;
    this.index = index;
    this.node = node_of(socket_t'(socket), index);
  endfunction

  function int tag_alloc();
    for (int i = 0; i < NumTags; i++) begin
      int candidate;
      candidate = (next_tag + i) % NumTags;
      if (!outstanding.exists(
              candidate
          ) && !wb_flight.exists(
              candidate
          ) && !wb_tag_waiting(
              candidate
          )) begin
        next_tag = (candidate + 1) % NumTags;
        return candidate;
      end
    end
    return -1;
  endfunction

  function bit wb_tag_waiting(int tag);
    foreach (wb_q[i]) if (int'(wb_q[i].req.tag) == tag) return 1'b1;
    return 1'b0;
  endfunction

  function int unsigned open_count();
    return outstanding.num() + wb_flight.num() + wb_q.size();
  endfunction

  function fab_req_t blank_req();
    fab_req_t req;
    req = '0;
    req.src = node;
    return req;
  endfunction

  // ISSUE
  function bit issue(tb_txn_kind_e kind, fab_req_t req);
    tb_cl_txn txn;
    int tag;
    tag = tag_alloc();
    if (tag < 0) return 1'b0;
    req.tag = tag_t'(tag);
    req.src = node;
    txn = new();
    txn.kind = kind;
    txn.req = req;
    txn.line = tb_line_of(req.addr);
    txn.issue_cycle = env.cycle;
    outstanding[tag] = txn;
    if (kind != TxnLocked) busy_line[txn.line] = 1'b1;
    else lock_outstanding = 1'b1;
    req_q.push_back(req);
    issued++;
    return 1'b1;
  endfunction

  function bit line_free(line_addr_t line);
    if (busy_line.exists(line)) return 1'b0;
    foreach (wb_q[i]) if (wb_q[i].line == line) return 1'b0;
    foreach (wb_flight[t]) if (wb_flight[t].line == line) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned pick_socket();
    int unsigned target;
    if (!cfg.remote_traffic) return socket;
    target = $urandom_range(cfg.num_sockets - 1);
    return target;
  endfunction

  function void random_request();
    int unsigned total;
    int unsigned pick;
    fab_req_t req;
    line_addr_t line;
    paddr_t addr;
    total = cfg.weight_load + cfg.weight_store + cfg.weight_uc_read + cfg.weight_uc_write +
        cfg.weight_mmio_read + cfg.weight_mmio_write + cfg.weight_atomic;
    pick = $urandom_range(total - 1);
    req = blank_req();

    if (pick < cfg.weight_load + cfg.weight_store) begin
      bit is_store;
      is_store = pick >= cfg.weight_load;
      addr = tb_mem_addr(RegionCacheable, pick_socket(), $urandom_range(cfg.cacheable_pool - 1), 0);
      line = tb_line_of(addr);
      if (!line_free(line)) return;
      if (cache_owned.exists(line) && (cache_owned[line] || !is_store)) begin
        if (is_store) local_store(line);
        return;
      end
      req.op = is_store ? OpReadUnique : OpReadShared;
      req.attr = AttrWriteBack;
      req.addr = addr;
      req.byte_en = '1;
      void'(issue(is_store ? TxnStore : TxnLoad, req));
      return;
    end
    pick -= cfg.weight_load + cfg.weight_store;

    if (pick < cfg.weight_uc_read + cfg.weight_uc_write) begin
      bit is_write;
      is_write = pick >= cfg.weight_uc_read;
      addr = tb_mem_addr(RegionUncached, pick_socket(), $urandom_range(cfg.uncached_pool - 1), 0);
      if (!line_free(tb_line_of(addr))) return;
      req.op = is_write ? OpWriteNoSnoop : OpReadNoSnoop;
      req.attr = AttrUncached;
      req.addr = addr;
      req.byte_en = random_byte_enable();
      if (is_write) req.data = random_line();
      void'(issue(is_write ? TxnUcWrite : TxnUcRead, req));
      return;
    end
    pick -= cfg.weight_uc_read + cfg.weight_uc_write;

    if (pick < cfg.weight_mmio_read + cfg.weight_mmio_write) begin
      bit is_write;
      int unsigned reg_line;
      is_write = pick >= cfg.weight_mmio_read;
      case ($urandom_range(
          9
      ))
        0: reg_line = RegReadClear;
        1: reg_line = RegFifo;
        default: reg_line = $urandom_range(cfg.mmio_pool - 1);
      endcase
      addr = tb_mmio_addr(pick_socket(), $urandom_range(NumRootPorts - 1), reg_line, 0);
      if (!line_free(tb_line_of(addr))) return;
      req.op = is_write ? OpWriteNoSnoop : OpReadNoSnoop;
      req.attr = AttrMmio;
      req.addr = addr;
      req.byte_en = ($urandom_range(9) == 0) ? '0 : random_byte_enable();
      if (is_write) begin
        if (req.byte_en == '0) req.byte_en = 64'hff;
        req.data = random_line();
      end
      void'(issue(is_write ? TxnMmioWrite : TxnMmioRead, req));
      return;
    end

    // far atomic, naturally aligned
    begin
      int unsigned size_log;
      size_log = $urandom_range(4);
      req.op   = OpAtomic;
      req.attr = AttrWriteBack;
      req.amo  = amo_op_e'($urandom_range(9));
      if (size_log == 4) req.amo = AmoCas;
      req.size = amo_size_e'(size_log);
      addr = tb_mem_addr(
          RegionCacheable,
          pick_socket(),
          cfg.cacheable_pool + $urandom_range(
              7
          ),
          ($urandom_range(
              63) >> size_log) << size_log
      );
      req.addr = addr;
      req.operand = {$urandom(), $urandom(), $urandom(), $urandom()};
      req.compare = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (!line_free(tb_line_of(addr))) return;
      void'(issue(TxnAtomic, req));
    end
  endfunction

  function line_be_t random_byte_enable();
    line_be_t byte_en;
    byte_en = {$urandom(), $urandom()};
    if (byte_en == '0) byte_en[0] = 1'b1;
    return byte_en;
  endfunction

  function line_t random_line();
    line_t line;
    for (int i = 0; i < LineW / 32; i++) line[i*32+:32] = $urandom();
    return line;
  endfunction

  // Store into an owned line. The owner's cache is the point of coherence.
  function void local_store(line_addr_t line);
    line_t data;
    int unsigned offset;
    data = cache_data[line];
    offset = $urandom_range(7) * 8;
    data[offset*8+:64] = {$urandom(), $urandom()};
    cache_data[line] = data;
    env.mem.cluster_store(line, data, node);
  endfunction

  // LOCKED REQUESTS
  function fab_req_t random_locked();
    fab_req_t req;
    int unsigned size_log;
    int unsigned size_bytes;
    int unsigned target;
    int unsigned choice;
    req = blank_req();
    req.op = OpLocked;
    req.amo = amo_op_e'($urandom_range(9));
    size_log = $urandom_range(4);
    size_bytes = 1 << size_log;
    req.size = amo_size_e'(size_log);
    req.operand = {$urandom(), $urandom(), $urandom(), $urandom()};
    req.compare = {$urandom(), $urandom(), $urandom(), $urandom()};
    req.tenant = tenant_t'($urandom_range(cfg.lock_tenants - 1));
    target = pick_socket();
    choice = $urandom_range(9);
    if (!cfg.lock_split && choice >= 6) choice = 0;
    if (!cfg.lock_mmio && (choice == 4 || choice == 5 || choice == 9)) choice = 1;
    case (choice)
      0, 1, 2, 3: begin
        req.attr = AttrUncached;
        req.addr = tb_mem_addr(
            RegionUncached,
            target,
            $urandom_range(
                cfg.uncached_pool - 1
            ),
            $urandom_range(
                LineBytes - size_bytes)
        );
      end
      4, 5: begin
        req.attr = AttrMmio;
        req.addr = tb_mmio_addr(
            target,
            $urandom_range(
                NumRootPorts - 1
            ),
            (choice == 5) ? RegReadClear : $urandom_range(
                cfg.mmio_pool - 1
            ),
            $urandom_range(
                LineBytes - size_bytes)
        );
      end
      6, 7: begin
        if (size_bytes == 1) begin
          size_log   = 1 + $urandom_range(3);
          size_bytes = 1 << size_log;
          req.size   = amo_size_e'(size_log);
        end
        req.attr = (choice == 6) ? AttrWriteBack : AttrUncached;
        req.addr = tb_mem_addr(
            (choice == 6) ? RegionCacheable : RegionUncached,
            target,
            $urandom_range(
                ((choice == 6) ? cfg.cacheable_pool : cfg.uncached_pool) - 2
            ),
            LineBytes - 1 - $urandom_range(
                size_bytes - 2)
        );
      end
      default: begin
        paddr_t high;
        if (size_bytes == 1) begin
          size_log   = 1 + $urandom_range(3);
          size_bytes = 1 << size_log;
          req.size   = amo_size_e'(size_log);
        end
        req.attr = ($urandom_range(1) == 0) ? AttrWriteBack : AttrUncached;
        req.addr = tb_mem_addr(
            (req.attr == AttrWriteBack) ? RegionCacheable : RegionUncached,
            target,
            63,
            LineBytes - 1 - $urandom_range(
                size_bytes - 2)
        );
        if (choice == 9) begin
          req.attr_hi = AttrMmio;
          high = tb_mmio_addr(target, $urandom_range(NumRootPorts - 1), 0, 0);
        end else begin
          req.attr_hi = AttrUncached;
          high = tb_mem_addr(RegionUncached, target, 128, 0);
        end
        req.page_hi = high[PaW-1:PageOffsetW];
      end
    endcase
    return req;
  endfunction

  function void push_locked(fab_req_t req);
    directed_q.push_back(req);
  endfunction

  // PORT EVENTS
  function void on_req_fire();
    fab_req_t req;
    req = req_q.pop_front();
    last_accept_cycle = env.cycle;
    if (!outstanding.exists(int'(req.tag))) begin
      env.error($sformatf("cluster %0d.%0d: accepted request has no record", socket, index));
      return;
    end
    outstanding[int'(req.tag)].accepted = 1'b1;
    outstanding[int'(req.tag)].accept_cycle = env.cycle;
    if (req.op == OpLocked) env.model.lock_accepted(socket, index, req);
  endfunction

  function void on_wb_fire();
    tb_wb_entry entry;
    entry = wb_q.pop_front();
    wb_flight[int'(entry.req.tag)] = entry;
  endfunction

  function void on_snprsp_fire();
    void'(snprsp_q.pop_front());
  endfunction

  function void on_dout_fire();
    void'(dout_q.pop_front());
  endfunction

  function void on_snp(fab_snp_t snp);
    snoops++;
    snoop_q.push_back(snp);
  endfunction

  function void on_rsp(fab_rsp_t rsp);
    int tag;
    tb_cl_txn txn;
    tag = int'(rsp.tag);
    if (rsp.dst != node)
      env.error(
          $sformatf(
          "cluster %0d.%0d: response for node %0d.%0d", socket, index, rsp.dst.socket, rsp.dst.agent
          ));
    if (wb_flight.exists(tag)) begin
      wb_flight.delete(tag);
      completed++;
      return;
    end
    if (!outstanding.exists(tag)) begin
      env.error($sformatf(
                "cluster %0d.%0d: response with tag %0d that is not outstanding", socket, index, tag
                ));
      return;
    end
    txn = outstanding[tag];
    if (!txn.accepted)
      env.error($sformatf("cluster %0d.%0d: response before the request was accepted", socket, index
                ));
    outstanding.delete(tag);
    completed++;
    if (txn.fabric_error) begin
      busy_line.delete(txn.line);
      fabric_errors++;
      last_fabric_error = env.cycle;
      if (rsp.status != RspError)
        env.error($sformatf(
                  "cluster %0d.%0d: tag %0d, dropped by a reset, completed with %s instead of RspError",
                  socket,
                  index,
                  tag,
                  rsp.status.name()
                  ));
      return;
    end
    case (txn.kind)
      TxnLocked: begin
        lock_outstanding = 1'b0;
        locks_done++;
        last_lock_rsp = rsp;
        env.model.lock_response(socket, index, txn.req, rsp);
      end
      TxnAtomic: begin
        busy_line.delete(txn.line);
        env.model.far_response(txn.req, rsp);
      end
      TxnLoad, TxnStore, TxnUcRead, TxnMmioRead: begin
        busy_line.delete(txn.line);
        if (rsp.status == RspOk)
          env.error($sformatf(
                    "cluster %0d.%0d: read tag %0d completed without data", socket, index, tag));
      end
      default: begin
        busy_line.delete(txn.line);
        if (rsp.status != RspOk)
          env.error($sformatf(
                    "cluster %0d.%0d: write tag %0d completed with status %s",
                    socket,
                    index,
                    tag,
                    rsp.status.name()
                    ));
      end
    endcase
  endfunction

  function void on_din(fab_data_t data);
    int tag;
    tb_cl_txn txn;
    tag = int'(data.tag);
    if (data.kind != DataRead || data.dst != node) begin
      env.error($sformatf(
                "cluster %0d.%0d: data flit of kind %s for node %0d.%0d",
                socket,
                index,
                data.kind.name(),
                data.dst.socket,
                data.dst.agent
                ));
      return;
    end
    if (!outstanding.exists(tag)) begin
      env.error(
          $sformatf(
          "cluster %0d.%0d: read data with tag %0d that is not outstanding", socket, index, tag));
      return;
    end
    txn = outstanding[tag];
    outstanding.delete(tag);
    busy_line.delete(txn.line);
    completed++;
    if (txn.fabric_error)
      env.error($sformatf(
                "cluster %0d.%0d: read data for tag %0d, which a reset of its target dropped",
                socket,
                index,
                tag
                ));
    case (txn.kind)
      TxnLoad, TxnStore: begin
        if (data.data != env.mem.coherent_value(txn.line))
          env.error(
              $sformatf(
              "cluster %0d.%0d: fill of line %h differs from the reference", socket, index, txn.line
              ));
        cache_data[txn.line]  = data.data;
        cache_owned[txn.line] = (txn.kind == TxnStore);
        if (txn.kind == TxnStore) local_store(txn.line);
      end
      TxnUcRead, TxnMmioRead: begin
      end
      default:
      env.error($sformatf(
                "cluster %0d.%0d: read data for a %s request", socket, index, txn.kind.name()));
    endcase
  endfunction

  // SNOOPS
  function void process_snoop();
    fab_snp_t snp;
    fab_rsp_t rsp;
    fab_data_t data;
    bit answered_with_data;
    if (snoop_q.size() == 0) return;
    snp = snoop_q[0];

    void'(snoop_q.pop_front());

    answered_with_data = 1'b0;
    data = '0;
    data.kind = DataSnoop;
    data.dst = snp.src;
    data.src = node;
    data.tag = snp.tag;
    data.byte_en = '1;
    if (cache_owned.exists(snp.line)) begin
      if (cache_owned[snp.line]) begin
        data.data = cache_data[snp.line];
        answered_with_data = 1'b1;
      end
      if (snp.op == SnpInvalidate) begin
        cache_owned.delete(snp.line);
        cache_data.delete(snp.line);
      end else begin
        cache_owned[snp.line] = 1'b0;
      end
    end else begin
      foreach (wb_q[i]) begin
        if (wb_q[i].line == snp.line && wb_q[i].req.op == OpWriteBack && !wb_q[i].snooped) begin
          data.data = wb_q[i].req.data;
          wb_q[i].snooped = 1'b1;
          answered_with_data = 1'b1;
        end
      end
    end
    if (answered_with_data) begin
      dout_q.push_back(data);
    end else begin
      rsp = '0;
      rsp.dst = snp.src;
      rsp.src = node;
      rsp.tag = snp.tag;
      rsp.status = RspOk;
      snprsp_q.push_back(rsp);
    end
  endfunction

  // EVICTION
  function void evict_one(bit forced);
    line_addr_t victims[$];
    line_addr_t victim;
    tb_wb_entry entry;
    int tag;
    if (wb_q.size() >= cfg.wb_depth) return;
    if (!forced && cache_owned.num() <= cfg.cache_lines) return;
    foreach (cache_owned[line]) if (!busy_line.exists(line)) victims.push_back(line);
    if (victims.size() == 0) return;
    victim = victims[$urandom_range(victims.size()-1)];
    tag = tag_alloc();
    if (tag < 0) return;
    entry = new();
    entry.line = victim;
    entry.req = blank_req();
    entry.req.tag = tag_t'(tag);
    entry.req.addr = tb_line_base(victim);
    entry.req.attr = AttrWriteBack;
    if (cache_owned[victim]) begin
      entry.req.op = OpWriteBack;
      entry.req.data = cache_data[victim];
      entry.req.byte_en = '1;
    end else begin
      entry.req.op = OpEvict;
    end
    cache_owned.delete(victim);
    cache_data.delete(victim);
    wb_q.push_back(entry);
  endfunction

  // CYCLE
  function void step();
    process_snoop();
    evict_one(1'b0);
    if (traffic_on && $urandom_range(999) < 20) evict_one(1'b1);
    if (req_q.size() != 0) return;
    if (directed_q.size() != 0 && !lock_outstanding) begin
      if (issue(TxnLocked, directed_q[0])) void'(directed_q.pop_front());
      return;
    end
    if (!traffic_on || open_count() >= cfg.max_outstanding) return;
    if (lock_budget != 0 && !lock_outstanding && $urandom_range(999) < cfg.lock_permille) begin
      if (issue(TxnLocked, random_locked())) lock_budget--;
      return;
    end
    if ($urandom_range(999) < cfg.traffic_permille) random_request();
  endfunction

  function bit quiet();
    return outstanding.num() == 0 && wb_q.size() == 0 && wb_flight.num() == 0 &&
        req_q.size() == 0 && snoop_q.size() == 0 && snprsp_q.size() == 0 && dout_q.size() == 0 &&
        directed_q.size() == 0;
  endfunction
endclass

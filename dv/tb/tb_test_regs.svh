// Top-level tests of the regulator, the register file and the use cases on tenant budgets
class tb_test_regs;
  localparam int unsigned CounterLatency = 4;  // request taken to the setup of a read that counts it

  tb_env env;
  tb_cfg cfg;
  tb_test base;
  tb_apb apb;

  // Register image each copy should hold, for the registers that only software
  // changes. A window register has one image per tenant.
  logic [31:0] shadow[MaxSockets][TbNumRegs];
  logic [31:0] window_shadow[MaxSockets][NumTenants][TbNumRegs];

  // FIGURES OF THE LAST USE CASE RUN
  real share_error_worst = 0.0;  // largest relative share error, percent
  real isolation_budgeted = 0.0;  // victim throughput, percent of alone
  real isolation_unbudgeted = 0.0;
  real isolation_trapped = 0.0;
  int unsigned isolation_trapped_tenures = 0;

  function new(tb_test base);
    this.base = base;
    this.env = base.env;
    this.cfg = base.cfg;
    apb = new(env);
    foreach (shadow[s]) reset_image(s);
  endfunction

  // REGISTER TABLE
  function int reg_index(string name);
    return env.model.reg_index(name);
  endfunction

  function int unsigned offset(string name);
    return TbRegOffset[reg_index(name)];
  endfunction

  function bit is_window(int i);
    return TbRegFlags[i][0];
  endfunction

  function bit is_regulator(int i);
    return TbRegFlags[i][1];
  endfunction

  function bit is_volatile(int i);
    return TbRegFlags[i][2];
  endfunction

  function logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // IMAGE
  function void reset_image(int unsigned socket);
    foreach (shadow[socket][i]) shadow[socket][i] = TbRegReset[i];
    foreach (window_shadow[socket][t, i]) window_shadow[socket][t][i] = TbRegReset[i];
  endfunction

  function int unsigned selected(int unsigned socket);
    return shadow[socket][reg_index("TENANT_INDEX")] % NumTenants;
  endfunction

  function logic [31:0] image(int unsigned socket, int i);
    if (is_window(i)) return window_shadow[socket][selected(socket)][i];
    return shadow[socket][i];
  endfunction

  function void set_image(int unsigned socket, int i, logic [31:0] value);
    if (is_window(i)) window_shadow[socket][selected(socket)][i] = value;
    else shadow[socket][i] = value;
  endfunction

  // Value a register reads on this build, given what software last left in it
  function logic [31:0] expected_value(int unsigned socket, int i);
    if (is_regulator(i) && !cfg.reg_enable) return '0;
    return image(socket, i);
  endfunction

  // ACCESS HELPERS
  task write_reg(int unsigned socket, string name, logic [31:0] data);
    int i;
    i = reg_index(name);
    apb.write_ok(socket, TbRegOffset[i], data);
    if (TbRegAccess[i] == 0) set_image(socket, i, data & TbRegWritable[i]);
  endtask

  task read_reg(int unsigned socket, string name, output logic [31:0] data);
    apb.read_ok(socket, offset(name), data);
  endtask

  task select_tenant(int unsigned socket, int unsigned tenant);
    write_reg(socket, "TENANT_INDEX", tenant);
  endtask

  task window_read(int unsigned socket, int unsigned tenant, string name, output logic [31:0] data);
    select_tenant(socket, tenant);
    read_reg(socket, name, data);
  endtask

  // TENANT COUNTERS
  // Grants and quiesced cycles count only on the master. The quiesce count is
  // taken inside the master and the model's from the links, so each tenure may
  // differ by a few cycles.
  task check_tenant_counts(int unsigned socket, int unsigned tenant, string what);
    logic [31:0] data;
    logic [31:0] low;
    logic [31:0] high;
    longint counted;
    longint quiesced;
    int unsigned grants;
    grants   = socket == cfg.master ? env.model.granted[tenant] : 0;
    quiesced = socket == cfg.master ? env.model.quiesced[tenant] : 0;
    select_tenant(socket, tenant);
    read_reg(socket, "TENANT_GRANTED", data);
    if (data != grants)
      env.error($sformatf(
                "%s: TENANT_GRANTED of tenant %0d on socket %0d read %0d, expected %0d",
                what,
                tenant,
                socket,
                data,
                grants
                ));
    read_reg(socket, "TENANT_DENIED", data);
    if (data != env.model.denied[socket][tenant])
      env.error($sformatf(
                "%s: TENANT_DENIED of tenant %0d on socket %0d read %0d, expected %0d",
                what,
                tenant,
                socket,
                data,
                env.model.denied[socket][tenant]
                ));
    read_reg(socket, "TENANT_TRAPPED", data);
    if (data != env.model.trapped[socket][tenant])
      env.error($sformatf(
                "%s: TENANT_TRAPPED of tenant %0d on socket %0d read %0d, expected %0d",
                what,
                tenant,
                socket,
                data,
                env.model.trapped[socket][tenant]
                ));
    read_reg(socket, "TENANT_COUNTED", data);
    if (data != env.model.counted[socket][tenant])
      env.error($sformatf(
                "%s: TENANT_COUNTED of tenant %0d on socket %0d read %0d, expected %0d",
                what,
                tenant,
                socket,
                data,
                env.model.counted[socket][tenant]
                ));
    read_reg(socket, "TENANT_QUIESCED_LO", low);
    read_reg(socket, "TENANT_QUIESCED_HI", high);
    counted = longint'({high, low});
    if (counted < quiesced - 8 * grants || counted > quiesced + 8 * grants)
      env.error($sformatf(
                "%s: TENANT_QUIESCED of tenant %0d on socket %0d reads %0d, the links show %0d over %0d tenures",
                what,
                tenant,
                socket,
                counted,
                quiesced,
                grants
                ));
  endtask

  task check_all_tenant_counts(string what);
    for (int s = 0; s < cfg.num_sockets; s++)
      for (int t = 0; t < NumTenants; t++) check_tenant_counts(s, t, what);
    for (int s = 0; s < cfg.num_sockets; s++) select_tenant(s, 0);
  endtask

  // Policy codes per class, with the model told before the first request sees them
  task set_policy(int unsigned socket, int unsigned tenant, int unsigned uncached,
                  int unsigned split_line, int unsigned split_page);
    write_reg(socket, $sformatf("POLICY[%0d]", tenant),
              32'(uncached) | 32'(split_line) << 2 | 32'(split_page) << 4);
    env.model.policy[socket][tenant][ClassUncached]  = uncached;
    env.model.policy[socket][tenant][ClassSplitLine] = split_line;
    env.model.policy[socket][tenant][ClassSplitPage] = split_page;
  endtask

  // Buckets of one tenant on the master, where the regulator acts
  task set_buckets(int unsigned tenant, int unsigned lock_rate, int unsigned lock_depth,
                   int unsigned quiesce_rate, int unsigned quiesce_depth, int unsigned lock_mode,
                   int unsigned quiesce_mode);
    select_tenant(cfg.master, tenant);
    write_reg(cfg.master, "LOCK_RATE", lock_rate);
    write_reg(cfg.master, "LOCK_DEPTH", lock_depth);
    write_reg(cfg.master, "QUIESCE_RATE", quiesce_rate);
    write_reg(cfg.master, "QUIESCE_DEPTH", quiesce_depth);
    write_reg(cfg.master, "BUCKET_MODE", 32'(lock_mode) | 32'(quiesce_mode) << 8);
  endtask

  function fab_req_t lock_of_class(int unsigned socket, lock_class_e lclass, int unsigned tenant,
                                   int unsigned line);
    fab_req_t req;
    paddr_t   high;
    case (lclass)
      ClassUncached:
      req = base.locked(tb_mem_addr(RegionUncached, socket, line % 6, 8), AttrUncached, AmoAdd,
                        Size8, 128'h1, '0);
      ClassSplitLine:
      req = base.locked(tb_mem_addr(RegionUncached, socket, line % 6, 60), AttrUncached, AmoAdd,
                        Size8, 128'h1, '0);
      default: begin
        req = base.locked(tb_mem_addr(RegionUncached, socket, 63, 60), AttrUncached, AmoAdd, Size8,
                          128'h1, '0);
        req.attr_hi = AttrUncached;
        high = tb_mem_addr(RegionUncached, socket, 128, 0);
        req.page_hi = high[PaW-1:PageOffsetW];
      end
    endcase
    req.tenant = tenant_t'(tenant);
    return req;
  endfunction

  task lock_and_wait(tb_cluster cluster, fab_req_t req);
    int unsigned done;
    done = cluster.locks_done;
    cluster.push_locked(req);
    base.wait_locks(cluster, done + 1, 30000);
  endtask

  function void configure();
    case (cfg.test_name)
      "fairness", "weighted_share": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.lock_permille = 1000;
        cfg.lock_mmio = 1'b0;
        cfg.lock_tenants = cfg.test_name == "weighted_share" ? 4 : NumTenants;
        cfg.max_cycles = 400000;
      end
      "isolation": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.max_cycles = 400000;
      end
      "regs_reset_rw": cfg.max_cycles = 300000;
      "counters_irq", "reg_off": begin
        cfg.link_latency_min = 8;
        cfg.link_latency_max = 24;
        cfg.lock_mmio = 1'b0;
        cfg.max_cycles = 200000;
      end
      default: ;
    endcase
  endfunction

  // USE CASE 2, FAIRNESS
  // Every cluster of every socket asks again as soon as its lock is answered.
  task fairness();
    int unsigned locks_per_cluster;
    real mean_waiting;
    longint quiesced;
    longint started;
    locks_per_cluster = 8;
    void'($value$plusargs("locks=%d", locks_per_cluster));
    env.wait_cycles(1200);
    started = env.cycle;
    base.random_traffic(0, locks_per_cluster);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(cfg.max_cycles);
    env.set_traffic(1'b0);

    quiesced = 0;
    foreach (env.model.quiesced[t]) quiesced += env.model.quiesced[t];
    mean_waiting = env.model.grants_measured == 0 ? 0.0 :
        real'(env.model.waiting_at_grant_sum) / real'(env.model.grants_measured);
    $display(
        "fairness: requesters %0d, grants %0d, worst wait %0d tenures, bound %0d, mean waiting at grant %0.1f, quiesced %0.1f%% of %0d cycles",
        cfg.num_sockets * NumClusters, env.model.grants_measured, env.model.worst_wait_tenures,
        FairnessTenures, mean_waiting, 100.0 * real'(quiesced) / real'(env.cycle - started),
        env.cycle - started);
    $display("FIGURE use case 2 worst wait: %0d tenures (limit %0d), %0d grants to %0d requesters",
             env.model.worst_wait_tenures, FairnessTenures, env.model.grants_measured,
             cfg.num_sockets * NumClusters);
    if (env.model.grants_measured < cfg.num_sockets * NumClusters * locks_per_cluster)
      env.error($sformatf(
                "only %0d of %0d locks were granted",
                env.model.grants_measured,
                cfg.num_sockets * NumClusters * locks_per_cluster
                ));
    if (env.model.worst_wait_tenures > FairnessTenures)
      env.error(
          $sformatf(
          "worst wait of %0d tenures is above %0d", env.model.worst_wait_tenures, FairnessTenures));

    // The bound means little unless nearly every requester is waiting.
    if (mean_waiting < 0.75 * real'(cfg.num_sockets * NumClusters))
      env.error($sformatf(
                "only %0.1f requests waited at a grant on average, not saturated", mean_waiting));
  endtask

  // REGISTER ACCESS
  // Every mapped register against its reset value, window registers for a few tenants
  task check_all(int unsigned socket, bit include_volatile, string when);
    logic [31:0] data;
    int unsigned tenants[3];
    tenants = '{0, 1 + $urandom_range(61), 63};
    foreach (tenants[k]) begin
      select_tenant(socket, tenants[k]);
      for (int i = 0; i < TbNumRegs; i++) begin
        if (TbRegName[i] == "TENANT_INDEX") continue;
        if (k != 0 && !is_window(i)) continue;
        if (is_volatile(i) && !include_volatile) continue;
        apb.read_ok(socket, TbRegOffset[i], data);
        if (data !== expected_value(socket, i))
          env.error($sformatf(
                    "%s of socket %0d (tenant %0d) read %h %s, expected %h",
                    TbRegName[i],
                    socket,
                    tenants[k],
                    data,
                    when,
                    expected_value(
                        socket, i
                    )
                    ));
      end
    end
    select_tenant(socket, 0);
  endtask

  // Write every writable register with random data and strobes, and read it back
  task write_sweep(int unsigned socket);
    logic [31:0] data;
    logic [31:0] value;
    logic [ 3:0] strb;
    for (int i = 0; i < TbNumRegs; i++) begin
      if (TbRegAccess[i] == 1 || TbRegName[i] == "TENANT_INDEX") continue;
      for (int round = 0; round < 3; round++) begin
        bit error;
        value = $urandom;
        strb  = round == 0 ? 4'hf : 4'($urandom_range(15));
        apb.write(socket, TbRegOffset[i], value, error, strb);
        if (error)
          env.error($sformatf("write of %s on socket %0d got PSLVERR", TbRegName[i], socket));
        if (TbRegAccess[i] == 0)
          set_image(socket, i, (image(socket, i) & ~strobe_mask(strb)) | (value & strobe_mask(strb
                    ) & TbRegWritable[i]));
        else
          set_image(socket, i, image(socket, i) & ~(value & strobe_mask(strb) & TbRegWritable[i]));
        apb.read_ok(socket, TbRegOffset[i], data);
        if (data !== expected_value(socket, i))
          env.error($sformatf(
                    "%s of socket %0d read %h after writing %h with strobes %b, expected %h",
                    TbRegName[i],
                    socket,
                    data,
                    value,
                    strb,
                    expected_value(
                        socket, i
                    )
                    ));
      end
    end
  endtask

  // Back to the reset image, so the lock path runs on default timers afterwards
  task restore(int unsigned socket);
    for (int i = 0; i < TbNumRegs; i++) begin
      if (TbRegAccess[i] != 0 || TbRegName[i] == "TENANT_INDEX") continue;
      if (is_window(i)) continue;
      apb.write_ok(socket, TbRegOffset[i], TbRegReset[i]);
      set_image(socket, i, TbRegReset[i]);
    end
    for (int t = 0; t < NumTenants; t++) begin
      select_tenant(socket, t);
      for (int i = 0; i < TbNumRegs; i++)
      if (is_window(i) && TbRegAccess[i] == 0) begin
        apb.write_ok(socket, TbRegOffset[i], TbRegReset[i]);
        set_image(socket, i, TbRegReset[i]);
      end
    end
    select_tenant(socket, 0);
  endtask

  // Unmapped and unaligned addresses and writes to read-only registers
  task error_sweep(int unsigned socket);
    bit mapped[int unsigned];
    logic [31:0] data;
    bit error;
    int unsigned errors_seen;
    errors_seen = 0;
    for (int i = 0; i < TbNumRegs; i++) mapped[TbRegOffset[i]] = 1'b1;
    for (int unsigned address = 0; address < (1 << ApbAddrW); address += 4) begin
      if (mapped.exists(address)) begin
        apb.read(socket, address + 1 + $urandom_range(2), data, error);
        if (!error || data !== '0)
          env.error($sformatf(
                    "unaligned read at %03h+ on socket %0d: PSLVERR %0b, data %h",
                    address,
                    socket,
                    error,
                    data
                    ));
        continue;
      end
      apb.read(socket, address, data, error);
      if (!error || data !== '0)
        env.error($sformatf(
                  "unmapped read at %03h on socket %0d: PSLVERR %0b, data %h",
                  address,
                  socket,
                  error,
                  data
                  ));
      apb.write(socket, address, $urandom, error, 4'($urandom_range(1, 15)));
      if (!error)
        env.error($sformatf("unmapped write at %03h on socket %0d took no PSLVERR", address, socket
                  ));
      errors_seen++;
    end
    for (int i = 0; i < TbNumRegs; i++) begin
      if (TbRegAccess[i] != 1) continue;
      apb.write(socket, TbRegOffset[i], $urandom, error);
      if (!error)
        env.error($sformatf(
                  "write to read-only %s on socket %0d took no PSLVERR", TbRegName[i], socket));
    end
    if (errors_seen == 0) env.error("no unmapped address was tried");
  endtask

  task regs_reset_rw();
    logic [31:0] data;
    int unsigned target;
    virtual tb_socket_if v;

    // An access in the first cycle after reset
    apb.read_ok(cfg.master, offset("TIMER_LINK"), data);
    if (data !== TbRegReset[reg_index("TIMER_LINK")])
      env.error($sformatf("TIMER_LINK read %h in the first cycle after reset", data));
    env.wait_cycles(1200);

    foreach (env.vif[s]) begin
      if (s >= cfg.num_sockets) continue;
      check_all(s, 1'b1, "after reset");
      write_sweep(s);
      check_all(s, 1'b0, "after the write sweep");
      error_sweep(s);
      check_all(s, 1'b0, "after the refused writes");
      restore(s);
    end

    // Reset of one copy in mid-traffic, with a write started inside the reset
    target = base.non_master(0);
    v = env.vif[target];
    write_reg(target, "IRQ_ENABLE", 32'h3);
    write_reg(target, "TIMER_SETTLE", 32'h500);
    write_reg(target, "POLICY[9]", 32'h15);
    base.random_traffic(100, 2);
    env.set_traffic(1'b1);
    env.wait_cycles(2000);
    v.rst_n = 1'b0;
    env.in_reset[target] = 1'b1;
    env.model.socket_reset(target);
    env.reset_losses(target);
    v.psel   = 1'b1;
    v.pwrite = 1'b1;
    v.paddr  = ApbAddrW'(offset("POLICY[5]"));
    v.pwdata = 32'h2a;
    v.pstrb  = 4'hf;
    env.wait_cycles(1);
    v.penable = 1'b1;
    env.wait_cycles(4);
    v.psel = 1'b0;
    v.penable = 1'b0;
    env.wait_cycles(3);
    v.rst_n = 1'b1;
    env.in_reset[target] = 1'b0;
    reset_image(target);
    apb.read_ok(target, offset("IRQ_ENABLE"), data);
    if (data !== '0)
      env.error($sformatf("IRQ_ENABLE read %h in the first cycle after a reset", data));
    check_all(target, 1'b0, "after a reset in mid-traffic");
    base.wait_lock_budgets(60000);
    env.set_traffic(1'b0);
  endtask

  // REFUSED WRITES
  // Counters, levels, the log and the interrupt are moved off zero first, so
  // that a refused write that clears a register shows as well as one that sets it.
  task regs_refused();
    tb_cluster requester;
    int unsigned socket;
    int unsigned master;
    logic [31:0] data;
    socket = base.non_master(0);
    master = cfg.master;
    requester = env.clusters[socket][4];
    env.wait_cycles(1200);

    // Tenant 5 counted and trapped on one copy, granted on the master
    set_policy(socket, 5, PolicyCount, PolicyTrap, PolicyAllow);
    lock_and_wait(requester, lock_of_class(socket, ClassUncached, 5, 0));
    lock_and_wait(requester, lock_of_class(socket, ClassSplitLine, 5, 1));

    // A hold timeout fills the log, and the interrupt is enabled on the master only
    write_reg(master, "IRQ_ENABLE", 32'h3);
    cfg.rmw_write_latency = 4500;
    lock_and_wait(requester, lock_of_class(socket, ClassUncached, 6, 2));
    cfg.rmw_write_latency = 0;

    // Tenant 7 buckets filled to their depth, then left with no refill
    set_buckets(7, 192, 3, 128, 2, 0, 0);
    env.wait_cycles(200);
    set_buckets(7, 0, 3, 0, 2, 0, 0);
    env.wait_cycles(200);

    if (cfg.far_enable) begin
      for (int i = 0; i < 3; i++)
      base.far.inject(base.far.atomic(base.far.far_addr(master, 2, i, 0), AmoAdd, Size8, 128'h1, '0
                      ));
      base.far.wait_far_quiet(20000);
    end
    env.wait_cycles(200);

    window_read(socket, 5, "TENANT_COUNTED", data);
    if (data != env.model.counted[socket][5] || data == 0)
      env.error(
          $sformatf(
          "TENANT_COUNTED of tenant 5 read %0d, expected %0d", data, env.model.counted[socket][5]));
    window_read(socket, 5, "TENANT_TRAPPED", data);
    if (data != env.model.trapped[socket][5] || data == 0)
      env.error(
          $sformatf(
          "TENANT_TRAPPED of tenant 5 read %0d, expected %0d", data, env.model.trapped[socket][5]));
    window_read(master, 7, "LOCK_LEVEL", data);
    if (data != 32'd192)
      env.error($sformatf("LOCK_LEVEL of tenant 7 read %0d, expected 192", data));
    read_reg(master, "QUIESCE_LEVEL", data);
    if (data != 32'd128)
      env.error($sformatf("QUIESCE_LEVEL of tenant 7 read %0d, expected 128", data));
    read_reg(master, "ABORT_HOLD_TIMEOUT", data);
    if (data != 1 || env.model.aborts_by_cause[int'(CauseHoldTimeout)] != 1)
      env.error($sformatf(
                "ABORT_HOLD_TIMEOUT read %0d, the links show %0d",
                data,
                env.model.aborts_by_cause[int'(CauseHoldTimeout)]
                ));

    for (int s = 0; s < cfg.num_sockets; s++) begin
      select_tenant(s, 5);
      refuse_read_only(s, 1'b0);
      select_tenant(s, 7);
      refuse_read_only(s, 1'b1);
      refuse_unmapped(s);
      select_tenant(s, 0);
    end
  endtask

  // Every register as it reads now, with the window on the selected tenant
  task snapshot(int unsigned socket, output logic [31:0] values[TbNumRegs]);
    for (int i = 0; i < TbNumRegs; i++) apb.read_ok(socket, TbRegOffset[i], values[i]);
  endtask

  task compare_snapshot(int unsigned socket, logic [31:0] values[TbNumRegs], string what);
    logic [31:0] data;
    for (int i = 0; i < TbNumRegs; i++) begin
      apb.read_ok(socket, TbRegOffset[i], data);
      if (data !== values[i])
        env.error(
            $sformatf(
            "%s: %s of socket %0d read %h, before %h", what, TbRegName[i], socket, data, values[i]
            ));
    end
  endtask

  // Each read-only register written with all 16 strobe patterns, the data
  // alternating between its inverse and all ones
  task refuse_read_only(int unsigned socket, bit window_only);
    logic [31:0] kept[TbNumRegs];
    logic [31:0] data;
    bit error;
    snapshot(socket, kept);
    for (int i = 0; i < TbNumRegs; i++) begin
      if (TbRegAccess[i] != 1) continue;
      if (window_only && !is_window(i)) continue;
      for (int strb = 0; strb < 16; strb++) begin
        apb.write(socket, TbRegOffset[i], strb % 2 ? ~kept[i] : '1, error, 4'(strb));
        if (!error)
          env.error($sformatf(
                    "write to read-only %s on socket %0d with strobes %b took no PSLVERR",
                    TbRegName[i],
                    socket,
                    4'(strb)
                    ));
        apb.read_ok(socket, TbRegOffset[i], data);
        if (data !== kept[i])
          env.error($sformatf(
                    "read-only %s on socket %0d read %h after a write with strobes %b, before %h",
                    TbRegName[i],
                    socket,
                    data,
                    4'(strb),
                    kept[i]
                    ));
      end
    end
    compare_snapshot(socket, kept, $sformatf(
                     "after the read-only writes, tenant %0d", selected(socket)));
  endtask

  // Addresses between and beyond the registers, and unaligned addresses of
  // registers that take writes, each with all 16 strobe patterns
  task refuse_unmapped(int unsigned socket);
    int unsigned unmapped[17] = '{
        'h02C,
        'h030,
        'h03C,
        'h04C,
        'h064,
        'h07C,
        'h0B8,
        'h0FC,
        'h214,
        'h21C,
        'h258,
        'h25C,
        'h28C,
        'h290,
        'h400,
        'h800,
        'hFFC
    };
    logic [31:0] kept[TbNumRegs];
    logic [31:0] data;
    bit error;
    snapshot(socket, kept);
    foreach (unmapped[k])
      for (int strb = 0; strb < 16; strb++) begin
        apb.write(socket, unmapped[k], $urandom, error, 4'(strb));
        if (!error)
          env.error($sformatf(
                    "write to unmapped %03h on socket %0d with strobes %b took no PSLVERR",
                    unmapped[k],
                    socket,
                    4'(strb)
                    ));
      end
    compare_snapshot(socket, kept, "after the unmapped writes");

    for (int i = 0; i < TbNumRegs; i++) begin
      if (TbRegAccess[i] == 1) continue;
      for (int strb = 0; strb < 16; strb++) begin
        int unsigned address;
        address = TbRegOffset[i] + 1 + strb % 3;
        apb.write(socket, address, TbRegAccess[i] == 2 ? '1 : ~kept[i], error, 4'(strb));
        if (!error)
          env.error($sformatf(
                    "unaligned write at %03h on socket %0d with strobes %b took no PSLVERR",
                    address,
                    socket,
                    4'(strb)
                    ));
      end
      apb.read_ok(socket, TbRegOffset[i], data);
      if (data !== kept[i])
        env.error($sformatf(
                  "%s of socket %0d read %h after unaligned writes, before %h",
                  TbRegName[i],
                  socket,
                  data,
                  kept[i]
                  ));
    end
    compare_snapshot(socket, kept, "after the unaligned writes");
  endtask

  // POLICY
  // Each class under allow, count and trap, then the undefined encoding
  task policy();
    int unsigned socket;
    int unsigned tenant;
    tb_cluster requester;
    int unsigned tenures;
    logic [31:0] data;
    socket = base.non_master(0);
    requester = env.clusters[socket][5];
    env.wait_cycles(1200);
    for (int k = 0; k < NumLockClasses; k++) begin
      lock_class_e lclass;
      lclass = lock_class_e'(k);
      for (int code = 0; code < 4; code++) begin
        int unsigned codes[NumLockClasses];
        tenant = 8 + 4 * k + code;
        codes = '{PolicyAllow, PolicyAllow, PolicyAllow};
        codes[k] = code;
        set_policy(socket, tenant, codes[0], codes[1], codes[2]);
        tenures = env.model.tenures;
        lock_and_wait(requester, lock_of_class(socket, lclass, tenant, code));
        if (code >= PolicyTrap && env.model.tenures != tenures)
          env.error($sformatf("trapped %s lock of tenant %0d ran a tenure", lclass.name(), tenant));
        if (code < PolicyTrap && env.model.tenures == tenures)
          env.error(
              $sformatf(
              "%s lock of tenant %0d under policy %0d ran no tenure", lclass.name(), tenant, code));

        // The other classes stay allowed.
        lock_and_wait(requester, lock_of_class(
                      socket, lock_class_e'((k + 1) % NumLockClasses), tenant, code));
      end
    end
    for (int t = 8; t < 8 + 4 * NumLockClasses; t++) begin
      window_read(socket, t, "TENANT_COUNTED", data);
      if (data != env.model.counted[socket][t])
        env.error($sformatf(
                  "TENANT_COUNTED of tenant %0d read %0d, expected %0d",
                  t,
                  data,
                  env.model.counted[socket][t]
                  ));
      window_read(socket, t, "TENANT_TRAPPED", data);
      if (data != env.model.trapped[socket][t])
        env.error($sformatf(
                  "TENANT_TRAPPED of tenant %0d read %0d, expected %0d",
                  t,
                  data,
                  env.model.trapped[socket][t]
                  ));
    end
    check_all_tenant_counts("policy");
  endtask

  // DENY
  // Tenant 20 gets two lock tokens and a rate of zero, then deny mode.
  task deny();
    tb_cluster victim;
    tb_cluster other;
    int unsigned socket;
    logic [31:0] data;
    socket = base.non_master(0);
    victim = env.clusters[socket][2];
    other  = env.clusters[base.non_master(1)][3];
    env.wait_cycles(1200);
    set_buckets(20, 128, 2, 0, 0, 0, 0);
    env.wait_cycles(200);
    set_buckets(20, 0, 2, 0, 0, 0, 0);
    env.wait_cycles(200);
    env.model.frozen_deny[20]   = 1'b1;
    env.model.frozen_tokens[20] = 2;
    set_buckets(20, 0, 2, 0, 0, 2, 0);
    env.wait_cycles(10);
    check_levels(20, "deny, before the locks");
    for (int i = 0; i < 5; i++) begin
      lock_and_wait(victim, lock_of_class(socket, ClassUncached, 20, i));
      lock_and_wait(other, lock_of_class(other.socket, ClassSplitLine, 21, i));
    end
    if (env.model.granted[20] != 2)
      env.error($sformatf("tenant 20 was granted %0d locks on two tokens", env.model.granted[20]));
    if (env.model.denied[socket][20] != 3)
      env.error($sformatf("tenant 20 was denied %0d of 5 locks", env.model.denied[socket][20]));
    window_read(socket, 20, "TENANT_DENIED", data);
    if (data != env.model.denied[socket][20])
      env.error($sformatf("TENANT_DENIED read %0d, expected %0d", data, env.model.denied[socket][20]
                ));
    window_read(cfg.master, 20, "TENANT_GRANTED", data);
    if (data != env.model.granted[20])
      env.error($sformatf("TENANT_GRANTED read %0d, expected %0d", data, env.model.granted[20]));
    check_levels(20, "deny, after the locks");
    check_all_tenant_counts("deny");
  endtask

  // A deny-mode lock bucket with no refill holds its tokens left, and a
  // quiesce bucket in mode off is never charged.
  task check_levels(int unsigned tenant, string what);
    logic [31:0] data;
    window_read(cfg.master, tenant, "LOCK_LEVEL", data);
    if (data != 32'(64 * env.model.frozen_tokens[tenant]))
      env.error($sformatf(
                "%s: LOCK_LEVEL of tenant %0d read %0d, expected %0d",
                what,
                tenant,
                $signed(
                    data
                ),
                64 * env.model.frozen_tokens[tenant]
                ));
    read_reg(cfg.master, "QUIESCE_LEVEL", data);
    if (data != 0)
      env.error($sformatf(
                "%s: QUIESCE_LEVEL of tenant %0d read %0d in mode off with no refill",
                what,
                tenant,
                $signed(
                    data
                )
                ));
  endtask

  // USE CASE 2, WEIGHTED SHARES
  // Four tenants share a quiesce budget (+budget_percent, 40% of all cycles by
  // default). Each requester asks for the lock again as soon as it is answered,
  // always for the same tenant, so every tenant has requests waiting and is held
  // to its rate. A tenant drawn at random per request would run out of waiting
  // requests once it is granted more often than a quarter of the time, and its
  // share would follow the demand instead of the budget.
  task weighted_share();
    int unsigned shares[4] = '{40, 25, 20, 15};
    int unsigned rates[4];
    int unsigned rate_sum;
    longint start[4];
    longint got[4];
    longint total;
    longint window;
    int unsigned budget_percent = 40;
    logic [31:0] low;
    logic [31:0] high;
    window = 200000;
    void'($value$plusargs("window=%d", window));
    env.model.check_grant_bound = 1'b0;
    env.model.check_age_all_tenants = 1'b0;
    env.wait_cycles(1200);
    void'($value$plusargs("budget_percent=%d", budget_percent));
    rate_sum = 0;

    // The budgets must bind, so their sum stays below the quiesced fraction
    // that saturating traffic reaches alone (about half the cycles at four
    // sockets). Above it every tenant stays eligible and the shares even out.
    foreach (shares[i]) begin
      rates[i] = (4096 * budget_percent / 100) * shares[i] / 100;
      rate_sum += rates[i];
      set_buckets(i, 0, 0, rates[i], 128, 0, 1);
    end
    keep_tenants_waiting(5000);
    foreach (start[i]) start[i] = env.model.quiesced[i];
    keep_tenants_waiting(window);
    total = 0;
    foreach (got[i]) begin
      got[i] = env.model.quiesced[i] - start[i];
      total += got[i];
    end
    $display("weighted_share: window %0d cycles, quiesced %0d cycles (%0.1f%%)", window, total,
             100.0 * real'(total) / real'(window));
    foreach (got[i]) begin
      real expected;
      real measured;
      expected = real'(rates[i]) / real'(rate_sum);
      measured = total == 0 ? 0.0 : real'(got[i]) / real'(total);
      $display(
          "FIGURE use case 2 share of tenant %0d over %0d cycles: %0.2f%% programmed %0.2f%%, error %0.2f%% (limit 5%%)",
          i, window, 100.0 * measured, 100.0 * expected, 100.0 * (measured - expected) / expected);
      if (100.0 * (measured - expected) / expected > share_error_worst)
        share_error_worst = 100.0 * (measured - expected) / expected;
      if (100.0 * (expected - measured) / expected > share_error_worst)
        share_error_worst = 100.0 * (expected - measured) / expected;
      if (measured < 0.95 * expected || measured > 1.05 * expected)
        env.error($sformatf(
                  "tenant %0d took %0.2f%% of the quiesced cycles, programmed %0.2f%%",
                  i,
                  100.0 * measured,
                  100.0 * expected
                  ));
    end

    // Drain with the budgets off, then the quiesce counters against the model
    foreach (shares[i]) set_buckets(i, 0, 0, 0, 0, 0, 0);
    env.wait_cycles(4);
    base.wait_lock_budgets(60000);
    env.wait_cycles(200);
    foreach (shares[i]) begin
      longint counted;
      window_read(cfg.master, i, "TENANT_QUIESCED_LO", low);
      read_reg(cfg.master, "TENANT_QUIESCED_HI", high);
      counted = longint'({high, low});
      if (counted < env.model.quiesced[i] - 8 * env.model.granted[i] ||
          counted > env.model.quiesced[i] + 8 * env.model.granted[i])
        env.error($sformatf(
                  "TENANT_QUIESCED of tenant %0d reads %0d, the links show %0d over %0d tenures",
                  i,
                  counted,
                  env.model.quiesced[i],
                  env.model.granted[i]
                  ));
    end
  endtask

  // Every requester keeps one lock of its own tenant waiting, with tenants 0 to
  // 3 spread evenly over the clusters of each socket.
  task keep_tenants_waiting(longint length);
    for (longint c = 0; c < length && !env.finished; c++) begin
      for (int s = 0; s < cfg.num_sockets; s++)
      for (int k = 0; k < int'(cfg.active_clusters); k++) begin
        tb_cluster requester;
        fab_req_t  req;
        requester = env.clusters[s][k];
        if (requester.lock_outstanding || requester.directed_q.size() != 0) continue;
        req = requester.random_locked();
        req.tenant = tenant_t'(k % 4);
        requester.push_locked(req);
      end
      env.wait_cycles(1);
    end
  endtask

  // USE CASE 3, ISOLATION
  // Victim throughput alone, beside an aggressor on a 1% quiesce budget, beside the
  // same aggressor without a budget, and with its split locks trapped. Every
  // window starts with both clusters idle and the victim's generator restarted,
  // so the victim offers the same requests in the same order in each. The
  // sockets default to the first two that are not the master.
  task isolation(int aggressor_socket = -1, int victim_socket = -1);
    const int unsigned aggressor_tenant = 30;
    const int unsigned victim_tenant = 31;
    tb_cluster aggressor;
    tb_cluster victim;
    longint window;
    real alone;
    real budgeted;
    real unbudgeted;
    real trapped;
    real alone_short;
    int unsigned tenures;
    window = 40000;
    void'($value$plusargs("window=%d", window));
    if (aggressor_socket < 0) aggressor_socket = base.non_master(0);
    if (victim_socket < 0) victim_socket = base.non_master(1);
    aggressor = env.clusters[aggressor_socket][1];
    victim = env.clusters[victim_socket][4];
    env.wait_cycles(1200);
    set_buckets(aggressor_tenant, 0, 0, 41, 256, 0, 1);
    set_buckets(victim_tenant, 0, 0, 0, 0, 0, 0);

    measure_victim(victim, null, window, alone);
    measure_victim(victim, aggressor, window, budgeted);
    set_buckets(aggressor_tenant, 0, 0, 0, 0, 0, 0);
    measure_victim(victim, aggressor, window, unbudgeted);
    set_policy(aggressor.socket, aggressor_tenant, PolicyAllow, PolicyTrap, PolicyTrap);
    tenures = env.model.tenures;
    measure_victim(victim, null, window / 4, alone_short);
    measure_victim(victim, aggressor, window / 4, trapped);
    if (env.model.tenures != tenures)
      env.error(
          $sformatf(
          "%0d tenures ran while every lock was a trapped split lock", env.model.tenures - tenures
          ));

    isolation_budgeted = 100.0 * budgeted / alone;
    isolation_unbudgeted = 100.0 * unbudgeted / alone;
    isolation_trapped = 100.0 * trapped / alone_short;
    isolation_trapped_tenures = env.model.tenures - tenures;
    $display("isolation: victim %0.4f requests per cycle alone over %0d cycles, %0.4f over %0d",
             alone, window, alone_short, window / 4);
    $display(
        "FIGURE use case 3 victim throughput beside a 1%% budget: %0.2f%% of alone (limit 97%%)",
        100.0 * budgeted / alone);
    $display("FIGURE use case 3 victim throughput beside no budget: %0.2f%% of alone",
             100.0 * unbudgeted / alone);
    $display(
        "FIGURE use case 3 victim throughput beside trapped split locks: %0.2f%% of alone, %0d tenures (limit 97%%, 0 tenures)",
        100.0 * trapped / alone_short, env.model.tenures - tenures);
    if (budgeted < 0.97 * alone)
      env.error(
          $sformatf(
          "victim kept %0.2f%% of its throughput beside a 1%% budget", 100.0 * budgeted / alone));
    if (trapped < 0.97 * alone_short)
      env.error($sformatf(
                "victim kept %0.2f%% of its throughput beside trapped locks",
                100.0 * trapped / alone_short
                ));

    // The aggressor must hurt when it is not held back, or the test shows nothing.
    if (unbudgeted >= 0.97 * alone)
      env.error("the aggressor without a budget did not slow the victim, so the test cannot fail");
  endtask

  // VICTIM STIMULUS
  // Uncached reads and writes with random byte enables on the victim's own
  // socket, drawn from a generator of the test's own. The simulator's shared
  // random stream is also drawn by the links and the other models, so it cannot
  // repeat the victim's requests once the aggressor runs.
  longint unsigned victim_state;
  fab_req_t victim_req;
  tb_txn_kind_e victim_kind;
  bit victim_drawn;

  function longint unsigned victim_draw();
    victim_state ^= victim_state << 13;
    victim_state ^= victim_state >> 7;
    victim_state ^= victim_state << 17;
    return victim_state;
  endfunction

  function void victim_restart();
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    victim_state = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed);
    victim_drawn = 1'b0;
  endfunction

  // A drawn request waits for a free slot and its line, and is never redrawn.
  function void victim_step(tb_cluster victim);
    if (!victim_drawn) begin
      longint unsigned pick;
      pick = victim_draw();
      victim_kind = pick[0] ? TxnUcWrite : TxnUcRead;
      victim_req = victim.blank_req();
      victim_req.op = pick[0] ? OpWriteNoSnoop : OpReadNoSnoop;
      victim_req.attr = AttrUncached;
      victim_req.addr =
          tb_mem_addr(RegionUncached, victim.socket, int'(pick[8:1] % cfg.uncached_pool), 0);
      victim_req.byte_en = line_be_t'(victim_draw());
      if (victim_req.byte_en == '0) victim_req.byte_en[0] = 1'b1;
      if (pick[0]) for (int i = 0; i < LineW / 64; i++) victim_req.data[i*64+:64] = victim_draw();
      victim_drawn = 1'b1;
    end
    if (victim.req_q.size() != 0 || victim.open_count() >= cfg.max_outstanding) return;
    if (!victim.line_free(tb_line_of(victim_req.addr))) return;
    if (victim.issue(victim_kind, victim_req)) victim_drawn = 1'b0;
  endfunction

  // Completed requests of the victim per cycle, with the aggressor issuing split
  // locks back to back when it is given
  task measure_victim(tb_cluster victim, tb_cluster aggressor, longint window, output real rate);
    int unsigned first;
    int unsigned line;
    while (victim.open_count() != 0 && !env.finished) env.wait_cycles(1);
    victim_restart();
    first = victim.completed;
    line  = 0;
    for (longint c = 0; c < window && !env.finished; c++) begin
      victim_step(victim);
      if (aggressor != null && !aggressor.lock_outstanding && aggressor.directed_q.size() == 0) begin
        aggressor.push_locked(
            lock_of_class(aggressor.socket, (line % 2) ? ClassSplitLine : ClassSplitPage, 30, line
            ));
        line++;
      end
      env.wait_cycles(1);
    end
    rate = real'(victim.completed - first) / real'(window);
    if (aggressor != null) begin
      while ((aggressor.lock_outstanding || aggressor.directed_q.size() != 0) && !env.finished)
      env.wait_cycles(16);
    end
  endtask

  // EVENT COUNTERS AND INTERRUPT
  task counters_irq();
    tb_cluster requester;
    int unsigned master;
    logic [31:0] data;
    logic [31:0] count;
    logic [31:0] low;
    logic [31:0] high;
    master = cfg.master;
    requester = env.clusters[base.non_master(0)][6];
    env.wait_cycles(1200);
    write_reg(master, "IRQ_ENABLE", 0);

    // A hold timeout logs the first error and raises the status, masked
    cfg.rmw_write_latency = 4500;
    lock_and_wait(requester, lock_of_class(requester.socket, ClassUncached, 3, 0));
    cfg.rmw_write_latency = 0;
    env.wait_cycles(100);
    read_reg(master, "ERR_STATUS", data);
    if (data[0] !== 1'b1) env.error("the hold timeout left no entry in the error log");
    read_reg(master, "ERR_INFO", data);
    if (data[2:0] != CauseHoldTimeout)
      env.error($sformatf("error log cause %0d, expected the hold timeout", data[2:0]));
    if (data[13:8] != requester_of(socket_t'(requester.socket), cluster_t'(requester.index)))
      env.error($sformatf("error log requester %0d", data[13:8]));
    read_reg(master, "IRQ_STATUS", data);
    if (data[0] !== 1'b1) env.error("IRQ_STATUS.ERROR not set by the logged error");
    read_reg(master, "IRQ_PENDING", data);
    if (data !== '0 || env.vif[master].irq !== 1'b0)
      env.error("a masked error raised the interrupt");
    write_reg(master, "IRQ_ENABLE", 1);
    env.wait_cycles(2);
    if (env.vif[master].irq !== 1'b1) env.error("the enabled error did not raise the interrupt");

    // A second error is counted
    cfg.rmw_write_latency = 4500;
    lock_and_wait(requester, lock_of_class(requester.socket, ClassUncached, 3, 1));
    cfg.rmw_write_latency = 0;
    env.wait_cycles(100);
    read_reg(master, "ERR_COUNT", count);
    if (count != 1)
      env.error($sformatf("ERR_COUNT read %0d after the second abort, expected 1", count));
    read_reg(master, "ERR_INFO", data);
    if (data[2:0] != CauseHoldTimeout) env.error("a later error replaced the first entry");
    read_reg(master, "ABORT_HOLD_TIMEOUT", data);
    if (data != env.model.aborts_by_cause[int'(CauseHoldTimeout)])
      env.error($sformatf(
                "ABORT_HOLD_TIMEOUT read %0d, the links show %0d",
                data,
                env.model.aborts_by_cause[int'(CauseHoldTimeout)]
                ));

    // Write one to clear
    apb.write_ok(master, offset("IRQ_STATUS"), 32'h1);
    env.wait_cycles(2);
    if (env.vif[master].irq !== 1'b0) env.error("clearing IRQ_STATUS left the interrupt high");
    apb.write_ok(master, offset("ERR_STATUS"), 32'h1);
    read_reg(master, "ERR_STATUS", data);
    if (data[0] !== 1'b0) env.error("ERR_STATUS.VALID stayed set after writing one");
    read_reg(master, "ERR_COUNT", data);
    if (data !== '0) env.error("ERR_COUNT kept its count after the clear");

    // Grant and quiesce counters of ordinary traffic. The lock rate is set
    // first because random_traffic() hands out no lock budget at a rate of zero.
    cfg.lock_permille = 200;
    cfg.lock_tenants  = 4;
    base.random_traffic(0, 3);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(80000);
    env.set_traffic(1'b0);
    env.wait_cycles(200);
    for (int t = 0; t < 4; t++) begin
      longint counted;
      window_read(master, t, "TENANT_GRANTED", data);
      if (data != env.model.granted[t])
        env.error(
            $sformatf(
            "TENANT_GRANTED of tenant %0d read %0d, expected %0d", t, data, env.model.granted[t]));
      if (env.model.granted[t] == 0) env.error($sformatf("tenant %0d was never granted", t));
      window_read(master, t, "TENANT_QUIESCED_LO", low);
      read_reg(master, "TENANT_QUIESCED_HI", high);
      counted = longint'({high, low});
      if (counted == 0 || counted < env.model.quiesced[t] - 8 * env.model.granted[t] ||
          counted > env.model.quiesced[t] + 8 * env.model.granted[t])
        env.error($sformatf(
                  "TENANT_QUIESCED of tenant %0d reads %0d, the links show %0d over %0d tenures",
                  t,
                  counted,
                  env.model.quiesced[t],
                  env.model.granted[t]
                  ));
    end

    check_all_tenant_counts("after the random locks");

    // Far atomics per slice and status, placed at the master's own slices
    if (cfg.far_enable) begin
      logic [31:0] slice_before[NumHomeSlices];
      logic [31:0] ok_before;
      int unsigned sent;
      sent = 0;
      for (int h = 0; h < NumHomeSlices; h++)
      read_reg(master, $sformatf("FAR_SLICE_COUNT[%0d]", h), slice_before[h]);
      read_reg(master, "FAR_STATUS_COUNT[0]", ok_before);
      for (int h = 0; h < NumHomeSlices; h++)
      for (int i = 0; i < 3 + 2 * h; i++) begin
        base.far.inject(base.far.atomic(
                        base.far.far_addr(master, h, i, 0), AmoAdd, Size8, 128'h1, '0));
        sent++;
      end
      base.far.wait_far_quiet(20000);
      env.wait_cycles(50);
      for (int h = 0; h < NumHomeSlices; h++) begin
        read_reg(master, $sformatf("FAR_SLICE_COUNT[%0d]", h), data);
        if (data - slice_before[h] != 32'(3 + 2 * h))
          env.error($sformatf(
                    "FAR_SLICE_COUNT[%0d] moved by %0d for %0d atomics",
                    h,
                    data - slice_before[h],
                    3 + 2 * h
                    ));
      end
      read_reg(master, "FAR_STATUS_COUNT[0]", data);
      if (data - ok_before != sent)
        env.error($sformatf(
                  "FAR_STATUS_COUNT[0] moved by %0d for %0d atomics answered RspOk",
                  data - ok_before,
                  sent
                  ));
    end

    // Replay reports per link, as the model saw them on the links
    for (int s = 0; s < cfg.num_sockets; s++)
      for (int d = 0; d < cfg.num_sockets; d++) begin
        if (s == d) continue;
        read_reg(s, $sformatf("REPLAY_COUNT[%0d]", d), data);
        if (data != env.model.replay_reports(s, d))
          env.error($sformatf(
                    "REPLAY_COUNT[%0d] of socket %0d reads %0d, expected %0d",
                    d,
                    s,
                    data,
                    env.model.replay_reports(
                        s, d
                    )
                    ));
      end
  endtask

  // FIRST COUNT AFTER RESET
  // A trapped request of a tenant with no count since reset, and a read of
  // TENANT_TRAPPED whose setup phase is sampled a set number of cycles after the
  // request is taken. The TENANT_INDEX write that selects the tenant runs right
  // before the read with no idle cycle, and the index it replaces alternates
  // between a tenant that was never counted and one that was.
  task counter_first_read();
    tb_cluster requester;
    int unsigned socket;
    int unsigned counted_tenant;
    int unsigned tenant;
    logic [31:0] data;
    socket = base.non_master(0);
    requester = env.clusters[socket][5];
    counted_tenant = 0;
    env.wait_cycles(1200);
    for (int offset = 4; offset <= CounterLatency + 3; offset++) begin
      int unsigned done;
      tenant = 40 + offset;
      set_policy(socket, tenant, PolicyTrap, PolicyTrap, PolicyTrap);
      select_tenant(socket, (offset % 2 == 0 || counted_tenant == 0) ? 63 : counted_tenant);
      env.wait_cycles(4);
      done = requester.locks_done;
      requester.push_locked(lock_of_class(socket, ClassUncached, tenant, offset));
      while (!env.vif[socket].cl_req_fire_q[requester.index] && !env.finished) env.wait_cycles(1);

      // The call at this negedge would be sampled one edge after the request.
      env.wait_cycles(offset - 4);
      select_tenant(socket, tenant);
      read_reg(socket, "TENANT_TRAPPED", data);
      $display(
          "counter_first_read: tenant %0d read %0d with its setup %0d cycles after the request",
          tenant, data, offset);
      if (offset >= CounterLatency && data !== 32'd1)
        env.error($sformatf(
                  "TENANT_TRAPPED of tenant %0d read %0d %0d cycles after its first trap, expected 1",
                  tenant,
                  data,
                  offset
                  ));
      base.wait_locks(requester, done + 1, 2000);
      if (env.model.trapped[socket][tenant] != 1)
        env.error($sformatf(
                  "the model saw %0d traps of tenant %0d", env.model.trapped[socket][tenant], tenant
                  ));
      counted_tenant = tenant;
    end
    select_tenant(socket, 0);
  endtask

  // BUILD WITHOUT THE REGULATOR
  // Every bucket set to throttle or deny with nothing in it, which would stop
  // every tenant with the regulator present. Every lock is still granted.
  task reg_off();
    logic [31:0] data;
    env.wait_cycles(1200);
    if (cfg.reg_enable) env.error("reg_off runs only on the build without the regulator");
    check_all(cfg.master, 1'b1, "without the regulator");
    for (int t = 0; t < 8; t++) begin
      set_buckets(t, 0, 1, 0, 1, t % 2 ? 2 : 1, t % 2 ? 1 : 2);
      window_read(cfg.master, t, "BUCKET_MODE", data);
      if (data !== '0)
        env.error($sformatf("BUCKET_MODE of tenant %0d reads %h without the regulator", t, data));
    end
    cfg.lock_tenants  = 8;
    cfg.lock_permille = 200;
    base.random_traffic(0, 3);
    env.set_traffic(1'b1);
    base.wait_lock_budgets(100000);
    env.set_traffic(1'b0);
    for (int t = 0; t < 8; t++)
      if (env.model.granted[t] == 0) env.error($sformatf("tenant %0d was never granted", t));
  endtask
endclass

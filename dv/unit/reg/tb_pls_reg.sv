`timescale 1ns / 1ps

module tb_pls_reg;
  import pls_pkg::*;
  import pls_reg_pkg::*;

  // LIMITS
  localparam int unsigned Sweep = NumTenants;  // cycles between two refills of one tenant
  localparam int unsigned Frac = 64;  // level units per token
  localparam int unsigned ViewLag = 2;  // view_tenant driven after one edge is sampled two edges later
  localparam int unsigned EventLagMax = 4;
  localparam int unsigned ModeSettle = 8;  // quiet cycles on a tenant after its mode is written
  localparam int unsigned SweepGuard = 8;  // no rate or depth write this close to the tenant's sweep
  localparam int unsigned Window = 4;  // eligibility may lead or lag the level by this much
  localparam int unsigned History = 2 * Window + 1;
  localparam int unsigned CfgSettle = 4;  // cycles before a written setting shows in the view
  localparam int unsigned RefillLag = 2;  // sweep read to the cycle its refill shows
  localparam longint LevelMax = 64'sd2147483647;
  localparam longint LevelMin = -64'sd2147483648;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = ~clk;

  // DUT
  pls_budget_if budget ();
  pls_regcfg_if regcfg ();
  pls_budget_if budget_off ();
  pls_regcfg_if regcfg_off ();

  pls_reg #(
      .ENABLE(1'b1)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .budget(budget),
      .regcfg(regcfg)
  );

  // The build without the regulator sees the same inputs.
  pls_reg #(
      .ENABLE(1'b0)
  ) dut_off (
      .clk   (clk),
      .rst_n (rst_n),
      .budget(budget_off),
      .regcfg(regcfg_off)
  );

  assign budget_off.grant_valid = budget.grant_valid;
  assign budget_off.grant_tenant = budget.grant_tenant;
  assign budget_off.tenure_valid = budget.tenure_valid;
  assign budget_off.tenure_tenant = budget.tenure_tenant;
  assign budget_off.tenure_cycles = budget.tenure_cycles;
  assign regcfg_off.write_valid = regcfg.write_valid;
  assign regcfg_off.write_tenant = regcfg.write_tenant;
  assign regcfg_off.write_field = regcfg.write_field;
  assign regcfg_off.write_data = regcfg.write_data;
  assign regcfg_off.view_tenant = regcfg.view_tenant;

  // MODEL STATE
  typedef struct {
    longint      level;
    int unsigned rate;
    int unsigned depth;
    int unsigned mode;        // effective mode
    int unsigned next_rate;   // written, loaded at the next sweep
    int unsigned next_depth;
    int unsigned shown_mode;  // written mode, as the view shows it
  } bucket_t;

  typedef struct {
    tenant_t       tenant;
    bucket_field_e field;
    logic [31:0]   data;
  } write_t;

  typedef struct {
    longint  cycle;   // sampled cycle in which the event reaches the level
    int      kind;    // 0 grant, 1 tenure
    tenant_t tenant;
    qcount_t cycles;
  } event_t;

  string test_name = "refill";
  int unsigned seed = 1;
  longint cycle = 0;
  longint release_cycle = 0;  // first cycle out of the last reset
  bit failed = 1'b0;
  bit checking = 1'b0;  // phases and lags are known
  bit calibrating = 1'b0;
  bit trace_on = 1'b0;
  longint checking_since = 0;
  longint watchdog_cycles = 200000;

  bucket_t bucket[NumTenants][NumBuckets];
  int phase[NumTenants];  // sampled cycle of each tenant's refill, modulo the sweep
  bit refilling[NumTenants];  // read by the sweep, refill not yet added
  longint refilled[NumTenants][NumBuckets];  // level as if refilled at the read
  int grant_lag = -1;
  int tenure_lag = -1;
  event_t pending[$];
  bit model_eligible[History][NumTenants];
  bit model_deny[History][NumTenants];
  logic [NumTenants-1:0] seen_eligible[History];
  logic [NumTenants-1:0] seen_deny[History];
  tenant_t view_history[ViewLag+1];
  longint quiet_until[NumTenants];  // no grant or charge before this cycle
  longint cfg_settle_until[NumTenants];
  longint mode_free_from[NumTenants];  // no mode write while a charge is on its way
  write_t directed[$];

  // Knobs
  bit events_on = 1'b0;
  bit writes_on = 1'b0;
  int unsigned grant_pct = 20;
  int unsigned tenure_pct = 10;
  int unsigned write_pct = 3;
  int unsigned tenure_max = 200;
  int unsigned big_tenure_pct = 0;
  int unsigned tenant_span = NumTenants;
  bit collide = 1'b0;  // aim events at the cycle of the tenant's sweep

  // Use case 2 schedule: one lock at a time, each tenure charged at its end
  localparam int unsigned ShareTenants = 4;
  localparam int unsigned ShareRequesters = 64;
  localparam real ShareTolerance = 0.05;
  bit share_on = 1'b0;
  bit share_random_demand = 1'b0;  // a requester draws a new tenant for every request
  int unsigned share_depth = 128;
  int unsigned share_window = 200000;
  int unsigned share_quiesce_min = 80;  // StopReq to Resume
  int unsigned share_quiesce_max = 160;
  int unsigned share_rates[ShareTenants] = '{262, 163, 131, 98};  // 40, 25, 20 and 15% of 16%
  int share_tenant_of[ShareRequesters];
  bit share_waiting[ShareRequesters];
  longint share_ready_at[ShareRequesters];
  longint share_arrived[ShareRequesters];
  int share_holder = -1;
  int unsigned share_length;
  longint share_resume_at = 0;
  longint share_free_at = 0;
  longint share_from = 0;
  longint share_to = 0;
  longint share_quiesced[ShareTenants];
  longint share_capped[ShareTenants];  // sweeps that found a waiting tenant at its depth

  // Statistics
  int unsigned grants = 0;
  int unsigned tenures = 0;
  int unsigned writes = 0;
  int unsigned views_checked = 0;
  int unsigned collisions = 0;
  int unsigned negative_seen = 0;
  int unsigned capped_seen = 0;
  int unsigned saturated_seen = 0;
  int unsigned ineligible_seen = 0;
  int unsigned deny_seen = 0;

  function automatic void fail(string reason);
    if (failed) return;
    failed = 1'b1;
    $display("RESULT FAIL: cycle %0d: %s", cycle, reason);
    $finish;
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom % 100) < pct;
  endfunction

  // MODEL
  function automatic bit charged(int unsigned mode);
    return mode == ModeThrottle || mode == ModeDeny;
  endfunction

  function automatic longint saturate(longint value);
    if (value > LevelMax) return LevelMax;
    if (value < LevelMin) return LevelMin;
    return value;
  endfunction

  function automatic int sweep_slot(longint at);
    return int'((at - release_cycle) % Sweep);
  endfunction

  function automatic void model_reset();
    for (int t = 0; t < int'(NumTenants); t++) begin
      for (int b = 0; b < int'(NumBuckets); b++) bucket[t][b] = '{0, 0, 0, 0, 0, 0, 0};
      quiet_until[t] = 0;
      cfg_settle_until[t] = 0;
      mode_free_from[t] = 0;
      refilling[t] = 1'b0;
    end
    pending.delete();
    directed.delete();
    for (int h = 0; h < int'(History); h++)
    for (int t = 0; t < int'(NumTenants); t++) begin
      model_eligible[h][t] = 1'b1;
      model_deny[h][t] = 1'b0;
    end
  endfunction

  // Sweep read of one tenant: the written rate and depth load first. The refill is
  // the rate or the room below the depth, which is negative above the depth.
  function automatic void sweep_read(int t);
    for (int b = 0; b < int'(NumBuckets); b++) begin
      longint cap;
      longint amount;
      bucket[t][b].rate = bucket[t][b].next_rate;
      bucket[t][b].depth = bucket[t][b].next_depth;
      cap = longint'(bucket[t][b].depth) * Frac;
      amount = longint'(bucket[t][b].rate);
      if (cap - bucket[t][b].level <= amount) begin
        amount = cap - bucket[t][b].level;
        if (amount >= 0) capped_seen++;
      end
      refilled[t][b] = bucket[t][b].level + amount;
      if (trace_on)
        $display(
            "cycle %0d tenant %0d bucket %0d read %0d refill %0d",
            cycle,
            t,
            b,
            bucket[t][b].level,
            amount
        );
    end
    refilling[t] = 1'b1;
  endfunction

  // The refill shows with every charge since the read taken from the refilled level.
  function automatic void sweep_add(int t);
    if (!refilling[t]) return;
    for (int b = 0; b < int'(NumBuckets); b++) bucket[t][b].level = refilled[t][b];
    refilling[t] = 1'b0;
  endfunction

  function automatic void apply_event(event_t item);
    int unsigned b;
    longint amount;
    b = item.kind == 0 ? BucketLock : BucketQuiesce;
    amount = item.kind == 0 ? longint'(Frac) : longint'(item.cycles) * Frac;
    if (!charged(bucket[item.tenant][b].mode)) return;
    bucket[item.tenant][b].level = saturate(bucket[item.tenant][b].level - amount);
    if (refilling[item.tenant])
      refilled[item.tenant][b] = saturate(refilled[item.tenant][b] - amount);
    if (trace_on)
      $display(
          "cycle %0d tenant %0d bucket %0d charged %0d to %0d",
          cycle,
          item.tenant,
          b,
          amount,
          bucket[item.tenant][b].level
      );
    if (bucket[item.tenant][b].level < 0) negative_seen++;
    if (bucket[item.tenant][b].level == LevelMin) saturated_seen++;
  endfunction

  // Level state of the sampled cycle. The read takes the level held through its
  // cycle, so a charge that lands in the cycle of the read is taken from the
  // refilled level like those of the next two cycles.
  function automatic void model_step();
    int slot;
    int read_slot;
    slot = sweep_slot(cycle);
    read_slot = sweep_slot(cycle + RefillLag);
    for (int t = 0; t < int'(NumTenants); t++) begin
      if (phase[t] == slot) begin
        foreach (pending[i]) if (pending[i].cycle == cycle && pending[i].tenant == t) collisions++;
      end
    end

    for (int t = 0; t < int'(NumTenants); t++) if (phase[t] == read_slot) sweep_read(t);

    // Charges that land now
    for (int i = 0; i < pending.size(); i++) begin
      if (pending[i].cycle == cycle) begin
        apply_event(pending[i]);
        pending.delete(i);
        i--;
      end
    end

    for (int t = 0; t < int'(NumTenants); t++) if (phase[t] == slot) sweep_add(t);
  endfunction

  function automatic void model_outputs(output bit eligible[NumTenants],
                                        output bit deny[NumTenants]);
    for (int t = 0; t < int'(NumTenants); t++) begin
      eligible[t] = 1'b1;
      deny[t] = 1'b0;
      for (int b = 0; b < int'(NumBuckets); b++) begin
        if (bucket[t][b].level > 0) continue;
        if (bucket[t][b].mode == ModeThrottle) eligible[t] = 1'b0;
        if (bucket[t][b].mode == ModeDeny) deny[t] = 1'b1;
      end
    end
  endfunction

  // CHECKS
  task automatic check_view();
    tenant_t t;
    t = view_history[ViewLag-1];
    if (trace_on)
      $display(
          "cycle %0d view %0d %0d %0d shows %0d/%0d",
          cycle,
          view_history[0],
          view_history[1],
          view_history[2],
          regcfg.view_level[0],
          regcfg.view_level[1]
      );
    for (int b = 0; b < int'(NumBuckets); b++) begin
      if (longint'(regcfg.view_level[b]) != bucket[t][b].level)
        fail($sformatf(
             "tenant %0d %s level %0d, expected %0d",
             t,
             b == BucketLock ? "lock" : "quiesce",
             regcfg.view_level[b],
             bucket[t][b].level
             ));
      if (cycle < cfg_settle_until[t]) continue;
      if (int'(regcfg.view_cfg[b].rate) != bucket[t][b].next_rate ||
          int'(regcfg.view_cfg[b].depth) != bucket[t][b].next_depth ||
          int'(regcfg.view_cfg[b].mode) != bucket[t][b].shown_mode)
        fail($sformatf(
             "tenant %0d %s settings read %0d/%0d/%0d, written %0d/%0d/%0d",
             t,
             b == BucketLock ? "lock" : "quiesce",
             regcfg.view_cfg[b].rate,
             regcfg.view_cfg[b].depth,
             regcfg.view_cfg[b].mode,
             bucket[t][b].next_rate,
             bucket[t][b].next_depth,
             bucket[t][b].shown_mode
             ));
    end
    views_checked++;
  endtask

  // The output of Window cycles ago must match the model somewhere in the window around it.
  task automatic check_eligibility();
    for (int t = 0; t < int'(NumTenants); t++) begin
      bit eligible_ok;
      bit deny_ok;
      eligible_ok = 1'b0;
      deny_ok = 1'b0;
      for (int h = 0; h <= 2 * int'(Window); h++) begin
        eligible_ok |= model_eligible[h][t] == seen_eligible[Window][t];
        deny_ok |= model_deny[h][t] == seen_deny[Window][t];
      end
      if (!eligible_ok)
        fail($sformatf(
             "tenant %0d eligible %0b, the model disagrees for %0d cycles",
             t,
             seen_eligible[Window][t],
             2 * Window + 1
             ));
      if (!deny_ok)
        fail($sformatf(
             "tenant %0d deny %0b, the model disagrees for %0d cycles",
             t,
             seen_deny[Window][t],
             2 * Window + 1
             ));
      if (!seen_eligible[Window][t]) ineligible_seen++;
      if (seen_deny[Window][t]) deny_seen++;
    end
  endtask

  task automatic check_off_build();
    if (budget_off.eligible !== '1 || budget_off.deny !== '0)
      fail("the build without the regulator blocked or denied a tenant");
    for (int b = 0; b < int'(NumBuckets); b++)
      if (regcfg_off.view_cfg[b] !== '0 || regcfg_off.view_level[b] !== '0)
        fail("the build without the regulator shows settings or levels");
  endtask

  // STIMULUS
  function automatic bit near_sweep(int t, longint at);
    int distance;
    distance = (sweep_slot(at) - phase[t] + int'(Sweep)) % int'(Sweep);
    return distance < int'(SweepGuard) || distance > int'(Sweep - SweepGuard);
  endfunction

  function automatic int unsigned random_rate();
    case ($urandom % 4)
      0: return 0;
      1: return urange(1, 64);
      2: return urange(64, 4096);
      default: return $urandom % (1 << RateW);
    endcase
  endfunction

  function automatic int unsigned random_depth();
    case ($urandom % 4)
      0: return urange(0, 2);
      1: return urange(1, 64);
      2: return urange(64, 20000);
      default: return $urandom % (1 << DepthW);
    endcase
  endfunction

  // One field write of one tenant, taken into the model with the spec's timing
  function automatic void write_field(tenant_t t, bucket_field_e field, logic [31:0] data);
    regcfg.write_valid  <= 1'b1;
    regcfg.write_tenant <= t;
    regcfg.write_field  <= field;
    regcfg.write_data   <= data;
    writes++;
    cfg_settle_until[t] = cycle + CfgSettle;
    if (trace_on) $display("cycle %0d tenant %0d write %s %h", cycle, t, field.name(), data);
    case (field)
      FieldLockRate: bucket[t][BucketLock].next_rate = int'(data[RateW-1:0]);
      FieldLockDepth: bucket[t][BucketLock].next_depth = int'(data[DepthW-1:0]);
      FieldQuiesceRate: bucket[t][BucketQuiesce].next_rate = int'(data[RateW-1:0]);
      FieldQuiesceDepth: bucket[t][BucketQuiesce].next_depth = int'(data[DepthW-1:0]);
      FieldMode: begin
        bucket[t][BucketLock].shown_mode = int'(data[1:0]);
        bucket[t][BucketQuiesce].shown_mode = int'(data[9:8]);
        bucket[t][BucketLock].mode = int'(data[1:0]);
        bucket[t][BucketQuiesce].mode = int'(data[9:8]);
        quiet_until[t] = cycle + ModeSettle;
      end
      default: ;
    endcase
  endfunction

  // Bits above a field are noise that the regulator must not take.
  function automatic void draw_write();
    tenant_t t;
    bucket_field_e field;
    t = tenant_t'($urandom % tenant_span);
    field = bucket_field_e'($urandom % 5);
    // The model takes a mode at once, and the refill can cross zero a cycle
    // later, so a mode is held off the sweep like a rate.
    if (near_sweep(t, cycle)) return;
    if (field == FieldMode) begin
      if (cycle < quiet_until[t] || cycle < mode_free_from[t]) return;
      write_field(t, field, $urandom);
      return;
    end
    if (field inside {FieldLockRate, FieldQuiesceRate})
      write_field(t, field, random_rate() | ($urandom << RateW));
    else write_field(t, field, random_depth() | ($urandom << DepthW));
  endfunction

  // Directed writes go first, and only away from their tenant's sweep.
  function automatic bit draw_directed();
    write_t head;
    if (directed.size() == 0) return 1'b0;
    head = directed[0];
    if (near_sweep(head.tenant, cycle)) return 1'b1;
    if (head.field == FieldMode &&
        (cycle < quiet_until[head.tenant] || cycle < mode_free_from[head.tenant]))
      return 1'b1;
    write_field(head.tenant, head.field, head.data);
    void'(directed.pop_front());
    return 1'b1;
  endfunction

  // Grants and charges, held off a tenant whose mode is settling
  function automatic void draw_events();
    tenant_t t;
    int unsigned extra;
    regcfg.write_valid   <= 1'b0;
    budget.grant_valid   <= 1'b0;
    budget.tenure_valid  <= 1'b0;
    budget.grant_tenant  <= tenant_t'($urandom);
    budget.tenure_tenant <= tenant_t'($urandom);
    budget.tenure_cycles <= qcount_t'($urandom);
    if (!draw_directed() && writes_on && chance(write_pct)) draw_write();
    if (!events_on) return;
    if (chance(grant_pct)) begin
      t = tenant_t'($urandom % tenant_span);
      if (collide) t = collision_tenant(grant_lag);
      if (cycle >= quiet_until[t]) begin
        budget.grant_valid  <= 1'b1;
        budget.grant_tenant <= t;
        pending.push_back('{cycle + 1 + grant_lag, 0, t, '0});
        mode_free_from[t] = cycle + ModeSettle;
        grants++;
      end
    end
    if (chance(tenure_pct)) begin
      qcount_t length;
      t = tenant_t'($urandom % tenant_span);
      if (collide) t = collision_tenant(tenure_lag);
      length = chance(big_tenure_pct) ? qcount_t'($urandom) : qcount_t'(urange(1, tenure_max));
      if (cycle >= quiet_until[t]) begin
        budget.tenure_valid  <= 1'b1;
        budget.tenure_tenant <= t;
        budget.tenure_cycles <= length;
        pending.push_back('{cycle + 1 + tenure_lag, 1, t, length});
        mode_free_from[t] = cycle + ModeSettle;
        tenures++;
      end
    end
  endfunction

  // Tenant whose sweep lands in the same cycle as an event presented now
  function automatic tenant_t collision_tenant(int lag);
    int slot;
    slot = sweep_slot(cycle + 1 + lag);
    for (int t = 0; t < int'(NumTenants); t++) if (phase[t] == slot) return tenant_t'(t);
    return tenant_t'($urandom);
  endfunction

  // A requester asks again some cycles after its tenure. The lock is granted to
  // the oldest waiting request whose tenant is eligible, and the tenure's
  // quiesced cycles are charged when it ends.
  function automatic void share_events();
    int oldest;
    tenant_t t;
    for (int r = 0; r < int'(ShareRequesters); r++) begin
      if (share_waiting[r] || r == share_holder || cycle < share_ready_at[r]) continue;
      share_waiting[r] = 1'b1;
      share_arrived[r] = cycle;
      if (share_random_demand) share_tenant_of[r] = int'($urandom % ShareTenants);
    end

    // Waiting tenants at their depth lose refill
    for (int k = 0; k < int'(ShareTenants); k++) begin
      bit waiting;
      waiting = 1'b0;
      for (int r = 0; r < int'(ShareRequesters); r++)
      if (share_waiting[r] && share_tenant_of[r] == k) waiting = 1'b1;
      if (waiting && phase[k] == sweep_slot(
              cycle
          ) && cycle >= share_from && cycle < share_to &&
              bucket[k][BucketQuiesce].level >= longint'(share_depth) * longint'(Frac))
        share_capped[k]++;
    end

    if (share_holder >= 0 && cycle == share_resume_at) begin
      t = tenant_t'(share_tenant_of[share_holder]);
      budget.tenure_valid  <= 1'b1;
      budget.tenure_tenant <= t;
      budget.tenure_cycles <= qcount_t'(share_length);
      pending.push_back('{cycle + 1 + tenure_lag, 1, t, qcount_t'(share_length)});
      mode_free_from[t] = cycle + ModeSettle;
      tenures++;
      if (cycle >= share_from && cycle < share_to) share_quiesced[t] += share_length;
      share_ready_at[share_holder] = cycle + urange(20, 60);
      share_holder = -1;
      share_free_at = cycle + urange(20, 40);
    end

    if (share_holder >= 0 || cycle < share_free_at) return;
    oldest = -1;
    for (int r = 0; r < int'(ShareRequesters); r++) begin
      if (!share_waiting[r] || !seen_eligible[0][share_tenant_of[r]]) continue;
      if (oldest < 0 || share_arrived[r] < share_arrived[oldest]) oldest = r;
    end
    if (oldest < 0) return;
    t = tenant_t'(share_tenant_of[oldest]);
    budget.grant_valid  <= 1'b1;
    budget.grant_tenant <= t;
    pending.push_back('{cycle + 1 + grant_lag, 0, t, '0});
    mode_free_from[t] = cycle + ModeSettle;
    grants++;
    share_waiting[oldest] = 1'b0;
    share_holder = oldest;
    share_length = urange(share_quiesce_min, share_quiesce_max);
    share_resume_at = cycle + urange(40, 70) + share_length;
  endfunction

  // CYCLE
  task automatic step();
    bit eligible_now[NumTenants];
    bit deny_now[NumTenants];
    cycle++;
    if (cycle > watchdog_cycles) fail("cycle watchdog expired");
    check_off_build();
    if (!rst_n) begin
      // Inputs during reset must change nothing.
      model_reset();
      return;
    end

    // Outputs of the cycle that ended at this edge
    for (int h = int'(History) - 1; h > 0; h--) begin
      seen_eligible[h] = seen_eligible[h-1];
      seen_deny[h] = seen_deny[h-1];
      model_eligible[h] = model_eligible[h-1];
      model_deny[h] = model_deny[h-1];
    end
    seen_eligible[0] = budget.eligible;
    seen_deny[0] = budget.deny;
    if (checking) begin
      model_step();
      check_view();
    end
    model_outputs(eligible_now, deny_now);
    model_eligible[0] = eligible_now;
    model_deny[0] = deny_now;
    if (checking && cycle > checking_since + 2 * History) check_eligibility();
    for (int i = ViewLag; i > 0; i--) view_history[i] = view_history[i-1];
    if (!calibrating) begin
      view_history[0] = tenant_t'($urandom % tenant_span);
      regcfg.view_tenant <= view_history[0];
      draw_events();
      if (share_on) share_events();
    end
  endtask

  always @(posedge clk) step();

  // SCENARIO HELPERS
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Drive one input change from the negedge, the way step() does from the edge
  task automatic quiet_inputs();
    regcfg.write_valid  = 1'b0;
    budget.grant_valid  = 1'b0;
    budget.tenure_valid = 1'b0;
  endtask

  task automatic write_now(tenant_t t, bucket_field_e field, logic [31:0] data);
    @(negedge clk);
    regcfg.write_valid  = 1'b1;
    regcfg.write_tenant = t;
    regcfg.write_field  = field;
    regcfg.write_data   = data;
    @(negedge clk);
    regcfg.write_valid = 1'b0;
  endtask

  // Sweep slot of each tenant and the lag of grants and charges, learnt through the
  // view once after reset: the spec fixes the period but not the order or the lag.
  task automatic calibrate();
    int unsigned rate;
    longint changed;
    longint start;
    calibrating = 1'b1;
    checking = 1'b0;
    events_on = 1'b0;
    writes_on = 1'b0;
    quiet_inputs();
    rate = 5;
    for (int t = 0; t < int'(NumTenants); t++) begin
      write_now(tenant_t'(t), FieldLockRate, rate);
      write_now(tenant_t'(t), FieldLockDepth, 32'h10_0000);
    end
    cycles(2 * Sweep);

    for (int t = 0; t < int'(NumTenants); t++) begin
      level_t previous;
      regcfg.view_tenant = tenant_t'(t);
      cycles(ViewLag + 1);
      previous = regcfg.view_level[BucketLock];
      changed = -1;
      start = cycle;
      while (cycle < start + Sweep + 2 && changed < 0) begin
        cycles(1);
        if (regcfg.view_level[BucketLock] != previous) begin
          if (regcfg.view_level[BucketLock] != previous + level_t'(rate))
            fail($sformatf(
                 "tenant %0d refilled by %0d, rate %0d",
                 t,
                 regcfg.view_level[BucketLock] - previous,
                 rate
                 ));
          changed = cycle;
        end
      end
      if (changed < 0) fail($sformatf("tenant %0d was not refilled in %0d cycles", t, Sweep + 2));

      // A value seen at the negedge after an edge is sampled by step() at the next edge.
      phase[t] = sweep_slot(changed + 1);
    end
    for (int t = 0; t < int'(NumTenants); t++)
      for (int u = 0; u < t; u++)
        if (phase[t] == phase[u])
          fail($sformatf("tenants %0d and %0d refill in the same cycle", u, t));

    // Lags of a grant and of a charge, on tenant 0 in throttle mode
    write_now('0, FieldMode, 32'h0000_0101);
    cycles(ModeSettle);
    measure_lag(0, grant_lag);
    measure_lag(1, tenure_lag);
    if (grant_lag < 0 || tenure_lag < 0) fail("a charge never reached the level");
    write_now('0, FieldMode, '0);
    cycles(ModeSettle);

    // Back to a blank table, checked from here on
    for (int t = 0; t < int'(NumTenants); t++) begin
      write_now(tenant_t'(t), FieldLockRate, 0);
      write_now(tenant_t'(t), FieldLockDepth, 0);
    end
    cycles(2 * Sweep);
    model_from_view();
    start_checking();
    calibrating = 1'b0;
  endtask

  task automatic start_checking();
    checking = 1'b1;
    checking_since = cycle;
  endtask

  // Samples from the edge that takes an event to the one whose view shows it
  task automatic measure_lag(int kind, output int lag);
    level_t previous;
    longint driven;
    regcfg.view_tenant = '0;
    while (near_sweep(0, cycle) || near_sweep(0, cycle + EventLagMax + ViewLag)) cycles(1);
    cycles(ViewLag + 1);
    previous = regcfg.view_level[kind==0?BucketLock : BucketQuiesce];
    @(negedge clk);
    if (kind == 0) begin
      budget.grant_valid  = 1'b1;
      budget.grant_tenant = '0;
    end else begin
      budget.tenure_valid  = 1'b1;
      budget.tenure_tenant = '0;
      budget.tenure_cycles = qcount_t'(3);
    end
    driven = cycle;
    @(negedge clk);
    quiet_inputs();
    lag = -1;
    for (int i = 0; i < int'(EventLagMax + ViewLag + 2) && lag < 0; i++) begin
      if (regcfg.view_level[kind==0?BucketLock : BucketQuiesce] != previous) begin
        if (previous - regcfg.view_level[kind == 0 ? BucketLock : BucketQuiesce] !=
            (kind == 0 ? level_t'(Frac) : level_t'(3 * Frac)))
          fail($sformatf(
               "%s charged %0d, expected %0d",
               kind == 0 ? "grant" : "tenure",
               previous - regcfg.view_level[kind==0?BucketLock : BucketQuiesce],
               kind == 0 ? Frac : 3 * Frac
               ));
        lag = int'(cycle - driven);
      end
      if (lag < 0) cycles(1);
    end
  endtask

  // After calibration the levels are whatever refills left, read once through the view.
  task automatic model_from_view();
    for (int t = 0; t < int'(NumTenants); t++) begin
      regcfg.view_tenant = tenant_t'(t);
      cycles(ViewLag + 1);
      for (int b = 0; b < int'(NumBuckets); b++) begin
        bucket[t][b] = '{longint'(regcfg.view_level[b]), 0, 0, 0, 0, 0, 0};
      end
    end
    for (int i = 0; i <= int'(ViewLag); i++) view_history[i] = tenant_t'(NumTenants - 1);
  endtask

  task automatic reset_reg(int unsigned length);
    @(negedge clk);
    rst_n = 1'b0;
    checking = 1'b0;
    // Writes and charges during reset, to be ignored
    regcfg.write_valid = 1'b1;
    regcfg.write_tenant = '0;
    regcfg.write_field = FieldMode;
    regcfg.write_data = 32'h0000_0101;
    budget.grant_valid = 1'b1;
    budget.tenure_valid = 1'b1;
    cycles(length);
    quiet_inputs();
    rst_n = 1'b1;
    release_cycle = cycle + 1;
  endtask

  // Out of reset every level is 0 and every bucket is off. A mode written in the
  // first cycle after reset must hold a tenant off until its first refill.
  task automatic first_cycle_access();
    regcfg.write_valid  = 1'b1;
    regcfg.write_tenant = tenant_t'(7);
    regcfg.write_field  = FieldMode;
    regcfg.write_data   = 32'h0000_0001;
    @(negedge clk);
    regcfg.write_valid = 1'b0;
    cycles(4);
    if (budget.eligible[7])
      fail("a throttle mode written in the first cycle after reset did not block");
    for (int t = 0; t < int'(NumTenants); t++)
      if (t != 7 && !budget.eligible[t]) fail($sformatf("tenant %0d blocked out of reset", t));
    write_now(tenant_t'(7), FieldMode, '0);
    cycles(4);
  endtask

  // Every setting of one tenant rewritten under traffic. The view and the
  // eligibility checks keep watching the other tenants against the model.
  task automatic reprogram_one();
    tenant_t target;
    target = tenant_t'($urandom % tenant_span);
    writes_on = 1'b0;
    directed.push_back('{target, FieldLockRate, random_rate()});
    directed.push_back('{target, FieldLockDepth, 1});
    directed.push_back('{target, FieldQuiesceRate, 4000});
    directed.push_back('{target, FieldQuiesceDepth, random_depth()});
    directed.push_back('{target, FieldMode, 32'h0000_0201});
    while (directed.size() != 0) cycles(1);
    cycles(2 * Sweep);
  endtask

  // Deep buckets, charged, that stay clear of their cap
  task automatic deep_buckets();
    for (int t = 0; t < int'(NumTenants); t++) begin
      directed.push_back('{tenant_t'(t), FieldLockRate, urange(1, 200)});
      directed.push_back('{tenant_t'(t), FieldLockDepth, 24'hff_ffff});
      directed.push_back('{tenant_t'(t), FieldQuiesceRate, urange(1, 200)});
      directed.push_back('{tenant_t'(t), FieldQuiesceDepth, 24'hff_ffff});
      directed.push_back('{tenant_t'(t), FieldMode, 32'h0000_0102});
    end
    while (directed.size() != 0) cycles(1);
    cycles(2 * Sweep);
  endtask

  // Quiesce buckets in throttle mode on the use case 2 rates, then the shares
  // of the quiesced cycles over the window against the programmed shares
  task automatic weighted_share();
    longint total;
    int unsigned rate_sum;
    for (int r = 0; r < int'(ShareRequesters); r++) begin
      share_tenant_of[r] = r % ShareTenants;
      share_waiting[r]   = 1'b0;
      share_ready_at[r]  = cycle + urange(0, 200);
    end
    rate_sum = 0;
    for (int k = 0; k < int'(ShareTenants); k++) begin
      directed.push_back('{tenant_t'(k), FieldQuiesceRate, share_rates[k]});
      directed.push_back('{tenant_t'(k), FieldQuiesceDepth, share_depth});
      directed.push_back('{tenant_t'(k), FieldMode, 32'h0000_0100});
      rate_sum += share_rates[k];
      share_quiesced[k] = 0;
      share_capped[k]   = 0;
    end
    while (directed.size() != 0) cycles(1);
    share_from = cycle + 5000;
    share_to   = share_from + share_window;
    share_on   = 1'b1;
    cycles(5000 + share_window);
    share_on = 1'b0;

    total = 0;
    for (int k = 0; k < int'(ShareTenants); k++) total += share_quiesced[k];
    $display("share: depth %0d, %s demand, quiesced %0d of %0d cycles (%0.2f%%)", share_depth,
             share_random_demand ? "random" : "backlogged", total, share_window,
             100.0 * real'(total) / real'(share_window));
    for (int k = 0; k < int'(ShareTenants); k++) begin
      real expected;
      real measured;
      expected = real'(share_rates[k]) / real'(rate_sum);
      measured = total == 0 ? 0.0 : real'(share_quiesced[k]) / real'(total);
      $display("share: tenant %0d %0.2f%%, programmed %0.2f%%, error %0.2f%%, %0d sweeps at depth",
               k, 100.0 * measured, 100.0 * expected, 100.0 * (measured - expected) / expected,
               share_capped[k]);
      if (measured < (1.0 - ShareTolerance) * expected ||
          measured > (1.0 + ShareTolerance) * expected)
        fail($sformatf(
             "tenant %0d took %0.2f%% of the quiesced cycles, programmed %0.2f%%",
             k,
             100.0 * measured,
             100.0 * expected
             ));
    end
  endtask

  // MAIN
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    trace_on = $test$plusargs("trace");
    void'($urandom(seed));
    quiet_inputs();
    regcfg.write_tenant = '0;
    regcfg.write_field = FieldLockRate;
    regcfg.write_data = '0;
    regcfg.view_tenant = '0;
    budget.grant_tenant = '0;
    budget.tenure_tenant = '0;
    budget.tenure_cycles = '0;
    model_reset();
    foreach (phase[t]) phase[t] = -1;

    case (test_name)
      "refill": begin
        grant_pct  = 0;
        tenure_pct = 0;
        write_pct  = 20;
      end
      "debit": begin
        grant_pct   = 40;
        tenure_pct  = 0;
        write_pct   = 5;
        tenant_span = 8;
      end
      "charge": begin
        grant_pct = 0;
        tenure_pct = 30;
        big_tenure_pct = 3;
        write_pct = 5;
        tenant_span = 8;
      end
      "eligibility": begin
        grant_pct   = 30;
        tenure_pct  = 20;
        tenure_max  = 40;
        write_pct   = 8;
        tenant_span = 4;
      end
      "collide": begin
        grant_pct = 60;
        tenure_pct = 60;
        write_pct = 0;
        collide = 1'b1;
      end
      "reprogram": begin
        grant_pct  = 20;
        tenure_pct = 10;
        write_pct  = 5;
      end
      "share": begin
        void'($value$plusargs("share_depth=%d", share_depth));
        void'($value$plusargs("share_window=%d", share_window));
        share_random_demand = $test$plusargs("share_random_demand");
        watchdog_cycles = share_window + 20000;
      end
      default: fail({"unknown test ", test_name});
    endcase

    // Power-on reset with inputs active, then an access in the first cycle after it
    reset_reg(5);
    first_cycle_access();
    calibrate();

    if (test_name == "share") begin
      weighted_share();
      if (views_checked == 0) fail("no level was checked");
      if (!failed)
        $display(
            "RESULT PASS: %0d cycles, %0d grants, %0d tenures, %0d views",
            cycle,
            grants,
            tenures,
            views_checked
        );
      $finish;
    end

    // The collision test needs deep buckets that stay clear of the cap.
    if (collide) deep_buckets();

    events_on = 1'b1;
    writes_on = !collide;
    cycles(urange(3000, 5000));
    if (test_name == "reprogram") begin
      reprogram_one();
      events_on = 1'b1;
      writes_on = 1'b1;
    end
    cycles(urange(2000, 4000));

    // Reset in mid-run, then the same again
    events_on = 1'b0;
    writes_on = 1'b0;
    reset_reg(urange(2, 6));
    first_cycle_access();
    model_reset();
    start_checking();
    if (collide) deep_buckets();
    writes_on = !collide;
    events_on = 1'b1;
    cycles(urange(3000, 5000));

    if (views_checked == 0) fail("no level was checked");
    case (test_name)
      "refill": if (capped_seen == 0) fail("no bucket reached its depth");
      "debit", "charge": if (negative_seen == 0) fail("no level went negative");
      "eligibility":
      if (ineligible_seen == 0 || deny_seen == 0) fail("no tenant was throttled and denied");
      "collide": if (collisions == 0) fail("no charge met the sweep on its tenant");
      default: ;
    endcase
    if (test_name == "charge" && saturated_seen == 0) fail("no level saturated");
    $display(
        "RESULT PASS: %0d cycles, %0d grants, %0d tenures, %0d writes, %0d views, %0d collisions, lags %0d/%0d",
        cycle, grants, tenures, writes, views_checked, collisions, grant_lag, tenure_lag);
    $finish;
  end

endmodule

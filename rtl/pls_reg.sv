// Per-tenant token buckets on granted locks and quiesced cycles.
module pls_reg
  import pls_pkg::*;
  import pls_reg_pkg::*;
  import pls_csr_map_pkg::*;
#(
    parameter bit ENABLE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    pls_budget_if.regulator budget,
    pls_regcfg_if.regulator regcfg
);

  if (ENABLE) begin : g_regulator
    // Two guard bits hold a level plus a refill and minus three charges
    typedef logic signed [LevelW+1:0] wide_t;
    typedef logic [LevelW-1:0] charge_t;  // two charges of up to 2^30 each

    localparam level_t LevelMax = {1'b0, {(LevelW - 1) {1'b1}}};
    localparam level_t LevelMin = {1'b1, {(LevelW - 1) {1'b0}}};
    localparam level_t LockCharge = level_t'(1) <<< LevelFracW;

    function automatic level_t saturate(wide_t value);
      if (value > wide_t'(LevelMax)) begin
        return LevelMax;
      end
      if (value < wide_t'(LevelMin)) begin
        return LevelMin;
      end
      return level_t'(value);
    endfunction

    function automatic logic mode_on(bucket_mode_e mode);
      return mode == ModeThrottle || mode == ModeDeny;
    endfunction

    // MODES AND LEVELS
    bucket_mode_e [NumBuckets-1:0][NumTenants-1:0] mode_q;
    level_t       [NumBuckets-1:0][NumTenants-1:0] level_q;
    logic         [NumBuckets-1:0][NumTenants-1:0] level_positive_q;  // level_q above zero

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        mode_q <= '0;
      end else if (regcfg.write_valid && regcfg.write_field == FieldMode) begin
        mode_q[BucketLock][regcfg.write_tenant] <=
            bucket_mode_e'(regcfg.write_data[BucketModeLockLsb+:BucketModeLockW]);
        mode_q[BucketQuiesce][regcfg.write_tenant] <=
            bucket_mode_e'(regcfg.write_data[BucketModeQuiesceLsb+:BucketModeQuiesceW]);
      end
    end

    // RATE AND DEPTH TABLES
    // Each field has its own pair of RAMs, one read by the sweep and one by the
    // window view, both written by every write of the field. The RAMs are not
    // cleared at reset, so a field reads zero until its first write after reset.
    tenant_t                                  sweep_q;
    logic    [NumBuckets-1:0]                 rate_write;
    logic    [NumBuckets-1:0]                 depth_write;
    logic    [NumBuckets-1:0][NumTenants-1:0] rate_written_q;
    logic    [NumBuckets-1:0][NumTenants-1:0] depth_written_q;
    rate_t   [NumBuckets-1:0]                 sweep_rate_data;
    depth_t  [NumBuckets-1:0]                 sweep_depth_data;
    rate_t   [NumBuckets-1:0]                 view_rate_data;
    depth_t  [NumBuckets-1:0]                 view_depth_data;

    assign rate_write[BucketLock] = regcfg.write_valid && regcfg.write_field == FieldLockRate;
    assign depth_write[BucketLock] = regcfg.write_valid && regcfg.write_field == FieldLockDepth;
    assign rate_write[BucketQuiesce] = regcfg.write_valid && regcfg.write_field == FieldQuiesceRate;
    assign depth_write[BucketQuiesce] =
        regcfg.write_valid && regcfg.write_field == FieldQuiesceDepth;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rate_written_q  <= '0;
        depth_written_q <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          if (rate_write[b]) begin
            rate_written_q[b][regcfg.write_tenant] <= 1'b1;
          end
          if (depth_write[b]) begin
            depth_written_q[b][regcfg.write_tenant] <= 1'b1;
          end
        end
      end
    end

    for (genvar b = 0; b < NumBuckets; b++) begin : g_table
      pls_ram_1r1w #(
          .WIDTH      (RateW),
          .DEPTH      (NumTenants),
          .FORCE_MACRO(1'b1)
      ) u_sweep_rate (
          .clk       (clk),
          .write_en  (rate_write[b]),
          .write_addr(regcfg.write_tenant),
          .write_data(rate_t'(regcfg.write_data)),
          .read_en   (1'b1),
          .read_addr (sweep_q),
          .read_data (sweep_rate_data[b])
      );

      pls_ram_1r1w #(
          .WIDTH      (DepthW),
          .DEPTH      (NumTenants),
          .FORCE_MACRO(1'b1)
      ) u_sweep_depth (
          .clk       (clk),
          .write_en  (depth_write[b]),
          .write_addr(regcfg.write_tenant),
          .write_data(regcfg.write_data),
          .read_en   (1'b1),
          .read_addr (sweep_q),
          .read_data (sweep_depth_data[b])
      );

      pls_ram_1r1w #(
          .WIDTH      (RateW),
          .DEPTH      (NumTenants),
          .FORCE_MACRO(1'b1)
      ) u_view_rate (
          .clk       (clk),
          .write_en  (rate_write[b]),
          .write_addr(regcfg.write_tenant),
          .write_data(rate_t'(regcfg.write_data)),
          .read_en   (1'b1),
          .read_addr (regcfg.view_tenant),
          .read_data (view_rate_data[b])
      );

      pls_ram_1r1w #(
          .WIDTH      (DepthW),
          .DEPTH      (NumTenants),
          .FORCE_MACRO(1'b1)
      ) u_view_depth (
          .clk       (clk),
          .write_en  (depth_write[b]),
          .write_addr(regcfg.write_tenant),
          .write_data(regcfg.write_data),
          .read_en   (1'b1),
          .read_addr (regcfg.view_tenant),
          .read_data (view_depth_data[b])
      );
    end

    // CHARGES
    // Registered here to keep the sequencer's paths short. A bucket that is
    // off is never charged.
    logic    grant_valid_q;
    tenant_t grant_tenant_q;
    logic    tenure_valid_q;
    tenant_t tenure_tenant_q;
    qcount_t tenure_cycles_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        grant_valid_q   <= 1'b0;
        grant_tenant_q  <= '0;
        tenure_valid_q  <= 1'b0;
        tenure_tenant_q <= '0;
        tenure_cycles_q <= '0;
      end else begin
        grant_valid_q   <= budget.grant_valid;
        grant_tenant_q  <= budget.grant_tenant;
        tenure_valid_q  <= budget.tenure_valid;
        tenure_tenant_q <= budget.tenure_tenant;
        tenure_cycles_q <= budget.tenure_cycles;
      end
    end

    logic    [NumBuckets-1:0] charge_on;
    tenant_t [NumBuckets-1:0] charge_tenant;
    level_t  [NumBuckets-1:0] charge_amount;

    assign charge_tenant[BucketLock] = grant_tenant_q;
    assign charge_amount[BucketLock] = LockCharge;
    assign charge_on[BucketLock] = grant_valid_q && mode_on(mode_q[BucketLock][grant_tenant_q]);

    assign charge_tenant[BucketQuiesce] = tenure_tenant_q;
    assign charge_amount[BucketQuiesce] = level_t'(tenure_cycles_q) <<< LevelFracW;
    assign charge_on[BucketQuiesce] = tenure_valid_q && mode_on(
        mode_q[BucketQuiesce][tenure_tenant_q]
    );

    // SWEEP
    // Sample one tenant, compute its refill a cycle later, and add it in the
    // third cycle. A charge that lands in between only lowers the level, so the
    // refill computed from the sample never lifts the level past the depth.
    logic                     sample_valid_q;
    tenant_t                  sample_tenant_q;
    level_t  [NumBuckets-1:0] sample_level_q;
    logic    [NumBuckets-1:0] sample_rate_written_q;
    logic    [NumBuckets-1:0] sample_depth_written_q;
    charge_t [NumBuckets-1:0] sample_charge_q;  // charges since the sample
    logic                     refill_valid_q;
    tenant_t                  refill_tenant_q;
    level_t  [NumBuckets-1:0] refill_base_q;
    level_t  [NumBuckets-1:0] refill_q;
    charge_t [NumBuckets-1:0] refill_charge_q;

    rate_t   [NumBuckets-1:0] sample_rate;
    depth_t  [NumBuckets-1:0] sample_depth;
    level_t  [NumBuckets-1:0] refill;
    charge_t [NumBuckets-1:0] sweep_charge;
    charge_t [NumBuckets-1:0] sample_charge;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        wide_t headroom;
        sample_rate[b] = sample_rate_written_q[b] ? sweep_rate_data[b] : '0;
        sample_depth[b] = sample_depth_written_q[b] ? sweep_depth_data[b] : '0;
        headroom = (wide_t'(sample_depth[b]) <<< LevelFracW) - wide_t'(sample_level_q[b]);
        refill[b] = (headroom < wide_t'(sample_rate[b])) ? level_t'(headroom) :
            level_t'(sample_rate[b]);
      end
    end

    // The refill lands on the sampled level less every charge to the tenant
    // since the sample, saturated once. Adding it to the stored level instead
    // would lose the part of a charge clipped at the minimum.
    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        sweep_charge[b] = (charge_on[b] && charge_tenant[b] == sweep_q) ?
            charge_t'(charge_amount[b]) : '0;
        sample_charge[b] = sample_charge_q[b] +
            ((charge_on[b] && charge_tenant[b] == sample_tenant_q) ?
            charge_t'(charge_amount[b]) : '0);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sweep_q                <= '0;
        sample_valid_q         <= 1'b0;
        sample_tenant_q        <= '0;
        sample_level_q         <= '0;
        sample_rate_written_q  <= '0;
        sample_depth_written_q <= '0;
        sample_charge_q        <= '0;
        refill_valid_q         <= 1'b0;
        refill_tenant_q        <= '0;
        refill_base_q          <= '0;
        refill_q               <= '0;
        refill_charge_q        <= '0;
      end else begin
        sweep_q         <= sweep_q + 1'b1;
        sample_valid_q  <= 1'b1;
        sample_tenant_q <= sweep_q;
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          sample_level_q[b]         <= level_q[b][sweep_q];
          sample_rate_written_q[b]  <= rate_written_q[b][sweep_q];
          sample_depth_written_q[b] <= depth_written_q[b][sweep_q];
        end
        sample_charge_q <= sweep_charge;
        refill_valid_q  <= sample_valid_q;
        refill_tenant_q <= sample_tenant_q;
        refill_base_q   <= sample_level_q;
        refill_q        <= refill;
        refill_charge_q <= sample_charge;
      end
    end

    // LEVEL UPDATE
    // A charge to the tenant being refilled joins the refill's adder, so the
    // two never write one level in the same cycle.
    logic   [NumBuckets-1:0] charge_joins;
    level_t [NumBuckets-1:0] refill_level;
    level_t [NumBuckets-1:0] charge_level;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        wide_t joined;
        charge_joins[b] = charge_on[b] && refill_valid_q && charge_tenant[b] == refill_tenant_q;
        joined = charge_joins[b] ? wide_t'(charge_amount[b]) : '0;
        refill_level[b] = saturate(wide_t'(refill_base_q[b]) + wide_t'(refill_q[b]) -
                                   wide_t'(refill_charge_q[b]) - joined);
        charge_level[b] =
            saturate(wide_t'(level_q[b][charge_tenant[b]]) - wide_t'(charge_amount[b]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level_q          <= '0;
        level_positive_q <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          if (refill_valid_q) begin
            level_q[b][refill_tenant_q]          <= refill_level[b];
            level_positive_q[b][refill_tenant_q] <= refill_level[b] > 0;
          end
          if (charge_on[b] && !charge_joins[b]) begin
            level_q[b][charge_tenant[b]]          <= charge_level[b];
            level_positive_q[b][charge_tenant[b]] <= charge_level[b] > 0;
          end
        end
      end
    end

    // ELIGIBILITY
    logic [NumTenants-1:0] eligible_q;
    logic [NumTenants-1:0] deny_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        eligible_q <= '1;
        deny_q     <= '0;
      end else begin
        for (int unsigned t = 0; t < NumTenants; t++) begin
          logic throttled;
          logic denied;
          throttled = 1'b0;
          denied    = 1'b0;
          for (int unsigned b = 0; b < NumBuckets; b++) begin
            if (!level_positive_q[b][t]) begin
              throttled |= mode_q[b][t] == ModeThrottle;
              denied |= mode_q[b][t] == ModeDeny;
            end
          end
          eligible_q[t] <= !throttled;
          deny_q[t]     <= denied;
        end
      end
    end

    assign budget.eligible = eligible_q;
    assign budget.deny = deny_q;

    // WINDOW VIEW
    bucket_mode_e [NumBuckets-1:0] view_mode_q;
    logic         [NumBuckets-1:0] view_rate_written_q;
    logic         [NumBuckets-1:0] view_depth_written_q;
    level_t       [NumBuckets-1:0] view_level_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        view_mode_q          <= '0;
        view_rate_written_q  <= '0;
        view_depth_written_q <= '0;
        view_level_q         <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          view_mode_q[b]          <= mode_q[b][regcfg.view_tenant];
          view_rate_written_q[b]  <= rate_written_q[b][regcfg.view_tenant];
          view_depth_written_q[b] <= depth_written_q[b][regcfg.view_tenant];
          view_level_q[b]         <= level_q[b][regcfg.view_tenant];
        end
      end
    end

    bucket_cfg_t [NumBuckets-1:0] view_cfg;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        view_cfg[b].mode  = view_mode_q[b];
        view_cfg[b].rate  = view_rate_written_q[b] ? view_rate_data[b] : '0;
        view_cfg[b].depth = view_depth_written_q[b] ? view_depth_data[b] : '0;
      end
    end

    assign regcfg.view_cfg   = view_cfg;
    assign regcfg.view_level = view_level_q;

  end else begin : g_bypass
    logic unused_inputs;

    assign unused_inputs = ^{
        clk,
        rst_n,
        budget.grant_valid,
        budget.grant_tenant,
        budget.tenure_valid,
        budget.tenure_tenant,
        budget.tenure_cycles,
        regcfg.write_valid,
        regcfg.write_tenant,
        regcfg.write_field,
        regcfg.write_data,
        regcfg.view_tenant
    };

    assign budget.eligible = '1;
    assign budget.deny = '0;
    assign regcfg.view_cfg = '0;
    assign regcfg.view_level = '0;
  end

endmodule

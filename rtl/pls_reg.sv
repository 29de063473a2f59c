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

    // PIPELINE SIGNALS
    tenant_t                                       sweep_q;
    logic                                          refill_valid_q;
    tenant_t                                       refill_tenant_q;
    level_t       [NumBuckets-1:0]                 refill_level;
    logic         [NumBuckets-1:0]                 charge_write;
    level_t       [NumBuckets-1:0]                 charge_level;

    // MODES
    bucket_mode_e [NumBuckets-1:0][NumTenants-1:0] mode_q;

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
    logic   [NumBuckets-1:0]                 rate_write;
    logic   [NumBuckets-1:0]                 depth_write;
    logic   [NumBuckets-1:0][NumTenants-1:0] rate_written_q;
    logic   [NumBuckets-1:0][NumTenants-1:0] depth_written_q;
    rate_t  [NumBuckets-1:0]                 sweep_rate_data;
    depth_t [NumBuckets-1:0]                 sweep_depth_data;
    rate_t  [NumBuckets-1:0]                 view_rate_data;
    depth_t [NumBuckets-1:0]                 view_depth_data;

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

    for (genvar b = 0; b < NumBuckets; b++) begin : g_setting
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
    tenant_t [NumBuckets-1:0] next_charge_tenant;  // charge_tenant one cycle early
    level_t  [NumBuckets-1:0] charge_amount;

    assign charge_tenant[BucketLock] = grant_tenant_q;
    assign next_charge_tenant[BucketLock] = budget.grant_tenant;
    assign charge_amount[BucketLock] = LockCharge;
    assign charge_on[BucketLock] = grant_valid_q && mode_on(mode_q[BucketLock][grant_tenant_q]);

    assign charge_tenant[BucketQuiesce] = tenure_tenant_q;
    assign next_charge_tenant[BucketQuiesce] = budget.tenure_tenant;
    assign charge_amount[BucketQuiesce] = level_t'(tenure_cycles_q) <<< LevelFracW;
    assign charge_on[BucketQuiesce] = tenure_valid_q && mode_on(
        mode_q[BucketQuiesce][tenure_tenant_q]
    );

    // LEVEL TABLES
    // A level is read by the sweep, the window view and its bucket's charge,
    // and written by the refill and the charge. Each reader has one RAM per
    // writer, and a pair of flags per level tells which writer was last or
    // that neither has written since reset.
    localparam int unsigned NumReaders = 3;
    localparam int unsigned ReaderSweep = 0;
    localparam int unsigned ReaderView = 1;
    localparam int unsigned ReaderCharge = 2;

    logic    [NumBuckets-1:0][NumTenants-1:0] level_written_q;
    logic    [NumBuckets-1:0][NumTenants-1:0] level_charged_q;  // last written by a charge
    logic    [NumBuckets-1:0][NumTenants-1:0] level_positive_q;
    tenant_t [NumBuckets-1:0][NumReaders-1:0] read_tenant;
    logic    [NumBuckets-1:0][NumReaders-1:0] read_written_q;
    logic    [NumBuckets-1:0][NumReaders-1:0] read_charged_q;
    level_t  [NumBuckets-1:0][NumReaders-1:0] refilled_data;
    level_t  [NumBuckets-1:0][NumReaders-1:0] charged_data;
    level_t  [NumBuckets-1:0][NumReaders-1:0] stored_level;

    for (genvar b = 0; b < NumBuckets; b++) begin : g_level
      assign read_tenant[b][ReaderSweep]  = sweep_q;
      assign read_tenant[b][ReaderView]   = regcfg.view_tenant;
      assign read_tenant[b][ReaderCharge] = next_charge_tenant[b];

      for (genvar r = 0; r < NumReaders; r++) begin : g_reader
        pls_ram_1r1w #(
            .WIDTH      (LevelW),
            .DEPTH      (NumTenants),
            .FORCE_MACRO(1'b1)
        ) u_refilled (
            .clk       (clk),
            .write_en  (refill_valid_q),
            .write_addr(refill_tenant_q),
            .write_data(refill_level[b]),
            .read_en   (1'b1),
            .read_addr (read_tenant[b][r]),
            .read_data (refilled_data[b][r])
        );

        pls_ram_1r1w #(
            .WIDTH      (LevelW),
            .DEPTH      (NumTenants),
            .FORCE_MACRO(1'b1)
        ) u_charged (
            .clk       (clk),
            .write_en  (charge_write[b]),
            .write_addr(charge_tenant[b]),
            .write_data(charge_level[b]),
            .read_en   (1'b1),
            .read_addr (read_tenant[b][r]),
            .read_data (charged_data[b][r])
        );
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_written_q <= '0;
        read_charged_q <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          for (int unsigned r = 0; r < NumReaders; r++) begin
            read_written_q[b][r] <= level_written_q[b][read_tenant[b][r]];
            read_charged_q[b][r] <= level_charged_q[b][read_tenant[b][r]];
          end
        end
      end
    end

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        for (int unsigned r = 0; r < NumReaders; r++) begin
          if (!read_written_q[b][r]) begin
            stored_level[b][r] = '0;
          end else if (read_charged_q[b][r]) begin
            stored_level[b][r] = charged_data[b][r];
          end else begin
            stored_level[b][r] = refilled_data[b][r];
          end
        end
      end
    end

    // CHARGE FORWARD
    // The charge reader addresses its RAMs a cycle before the charge, so a
    // write to that level in the same cycle is forwarded past the RAMs.
    logic   [NumBuckets-1:0] forward_refill;
    logic   [NumBuckets-1:0] forward_charge;
    logic   [NumBuckets-1:0] forward_valid_q;
    level_t [NumBuckets-1:0] forward_level_q;
    level_t [NumBuckets-1:0] charge_base;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        forward_refill[b] = refill_valid_q && refill_tenant_q == next_charge_tenant[b];
        forward_charge[b] = charge_write[b] && charge_tenant[b] == next_charge_tenant[b];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        forward_valid_q <= '0;
      end else begin
        forward_valid_q <= forward_refill | forward_charge;
      end
    end

    // Data only, qualified by forward_valid_q
    always_ff @(posedge clk) begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        forward_level_q[b] <= forward_charge[b] ? charge_level[b] : refill_level[b];
      end
    end

    for (genvar b = 0; b < NumBuckets; b++) begin : g_charge_base
      assign charge_base[b] = forward_valid_q[b] ? forward_level_q[b] :
          stored_level[b][ReaderCharge];
    end

    // SWEEP
    // Sample one tenant, compute its refill a cycle later, and add it in the
    // third cycle. A charge that lands in between only lowers the level, so the
    // refill computed from the sample never lifts the level past the depth.
    logic                     sample_valid_q;
    tenant_t                  sample_tenant_q;
    logic    [NumBuckets-1:0] sample_rate_written_q;
    logic    [NumBuckets-1:0] sample_depth_written_q;
    charge_t [NumBuckets-1:0] sample_charge_q;  // charges since the sample
    level_t  [NumBuckets-1:0] refill_base_q;
    level_t  [NumBuckets-1:0] refill_q;
    charge_t [NumBuckets-1:0] refill_charge_q;

    level_t  [NumBuckets-1:0] sample_level;
    rate_t   [NumBuckets-1:0] sample_rate;
    depth_t  [NumBuckets-1:0] sample_depth;
    level_t  [NumBuckets-1:0] refill;
    charge_t [NumBuckets-1:0] sweep_charge;
    charge_t [NumBuckets-1:0] sample_charge;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        wide_t headroom;
        sample_level[b] = stored_level[b][ReaderSweep];
        sample_rate[b] = sample_rate_written_q[b] ? sweep_rate_data[b] : '0;
        sample_depth[b] = sample_depth_written_q[b] ? sweep_depth_data[b] : '0;
        headroom = (wide_t'(sample_depth[b]) <<< LevelFracW) - wide_t'(sample_level[b]);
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
          sample_rate_written_q[b]  <= rate_written_q[b][sweep_q];
          sample_depth_written_q[b] <= depth_written_q[b][sweep_q];
        end
        sample_charge_q <= sweep_charge;
        refill_valid_q  <= sample_valid_q;
        refill_tenant_q <= sample_tenant_q;
        refill_base_q   <= sample_level;
        refill_q        <= refill;
        refill_charge_q <= sample_charge;
      end
    end

    // LEVEL UPDATE
    // A charge to the tenant being refilled joins the refill's adder, so the
    // two never write one level in the same cycle.
    logic [NumBuckets-1:0] charge_joins;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        wide_t joined;
        charge_joins[b] = charge_on[b] && refill_valid_q && charge_tenant[b] == refill_tenant_q;
        charge_write[b] = charge_on[b] && !charge_joins[b];
        joined = charge_joins[b] ? wide_t'(charge_amount[b]) : '0;
        refill_level[b] = saturate(wide_t'(refill_base_q[b]) + wide_t'(refill_q[b]) -
                                   wide_t'(refill_charge_q[b]) - joined);
        charge_level[b] = saturate(wide_t'(charge_base[b]) - wide_t'(charge_amount[b]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level_written_q  <= '0;
        level_charged_q  <= '0;
        level_positive_q <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          if (refill_valid_q) begin
            level_written_q[b][refill_tenant_q]  <= 1'b1;
            level_charged_q[b][refill_tenant_q]  <= 1'b0;
            level_positive_q[b][refill_tenant_q] <= refill_level[b] > 0;
          end
          if (charge_write[b]) begin
            level_written_q[b][charge_tenant[b]]  <= 1'b1;
            level_charged_q[b][charge_tenant[b]]  <= 1'b1;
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

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        view_mode_q          <= '0;
        view_rate_written_q  <= '0;
        view_depth_written_q <= '0;
      end else begin
        for (int unsigned b = 0; b < NumBuckets; b++) begin
          view_mode_q[b]          <= mode_q[b][regcfg.view_tenant];
          view_rate_written_q[b]  <= rate_written_q[b][regcfg.view_tenant];
          view_depth_written_q[b] <= depth_written_q[b][regcfg.view_tenant];
        end
      end
    end

    bucket_cfg_t [NumBuckets-1:0] view_cfg;
    level_t      [NumBuckets-1:0] view_level;

    always_comb begin
      for (int unsigned b = 0; b < NumBuckets; b++) begin
        view_cfg[b].mode  = view_mode_q[b];
        view_cfg[b].rate  = view_rate_written_q[b] ? view_rate_data[b] : '0;
        view_cfg[b].depth = view_depth_written_q[b] ? view_depth_data[b] : '0;
        view_level[b]     = stored_level[b][ReaderView];
      end
    end

    assign regcfg.view_cfg   = view_cfg;
    assign regcfg.view_level = view_level;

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

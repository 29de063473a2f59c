// Bound checks and a bucket model for the tenant regulator.
module pls_reg_chk
  import pls_pkg::*;
  import pls_reg_pkg::*;
#(
    parameter bit ENABLE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic    [NumTenants-1:0] eligible,
    input logic    [NumTenants-1:0] deny,
    input logic                     grant_valid,
    input tenant_t                  grant_tenant,
    input logic                     tenure_valid,
    input tenant_t                  tenure_tenant,
    input qcount_t                  tenure_cycles,

    input logic                           write_valid,
    input tenant_t                        write_tenant,
    input bucket_field_e                  write_field,
    input depth_t                         write_data,
    input tenant_t                        view_tenant,
    input bucket_cfg_t   [NumBuckets-1:0] view_cfg,
    input level_t        [NumBuckets-1:0] view_level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // LEFT OUT OF THE BUILD
  if (!ENABLE) begin : g_off
    a_all_eligible :
    assert property (eligible == '1 && deny == '0);

    a_view_zero :
    assert property (view_cfg == '0 && view_level == '0);
  end else begin : g_on
    // BUCKET MODEL
    // Written from the schedule in the design notes: the sweep samples tenant
    // n at cycle n mod 64 after reset, its refill lands two cycles later, and
    // a charge lands one cycle after the sequencer reports it. A charge that
    // lands from the sample to the refill is taken from the refilled level.
    localparam longint LevelMax = 64'sd2147483647;
    localparam longint LevelMin = -64'sd2147483648;

    rate_t                                         model_rate        [NumBuckets] [NumTenants];
    depth_t                                        model_depth       [NumBuckets] [NumTenants];
    bucket_mode_e [NumBuckets-1:0][NumTenants-1:0] model_mode;
    longint                                        model_level       [NumBuckets] [NumTenants];
    longint                                        refill_pipe       [         2] [NumBuckets];
    tenant_t                                       refill_tenant_pipe[         2];
    logic         [           1:0]                 refill_valid_pipe;
    tenant_t                                       sweep;
    logic                                          grant_q;
    tenant_t                                       grant_tenant_q;
    logic                                          tenure_q;
    tenant_t                                       tenure_tenant_q;
    qcount_t                                       tenure_cycles_q;
    tenant_t                                       view_tenant_q;
    logic                                          model_ready_q;

    function automatic logic is_on(bucket_mode_e mode);
      return mode == ModeThrottle || mode == ModeDeny;
    endfunction

    function automatic longint clamp(longint value);
      if (value > LevelMax) begin
        return LevelMax;
      end
      if (value < LevelMin) begin
        return LevelMin;
      end
      return value;
    endfunction

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int b = 0; b < NumBuckets; b++) begin
          for (int t = 0; t < NumTenants; t++) begin
            model_rate[b][t]  <= '0;
            model_depth[b][t] <= '0;
            model_mode[b][t]  <= ModeOff;
            model_level[b][t] <= 0;
          end
          refill_pipe[0][b] <= 0;
          refill_pipe[1][b] <= 0;
        end
        refill_valid_pipe <= '0;
        refill_tenant_pipe[0] <= '0;
        refill_tenant_pipe[1] <= '0;
        sweep <= '0;
        grant_q <= 1'b0;
        grant_tenant_q <= '0;
        tenure_q <= 1'b0;
        tenure_tenant_q <= '0;
        tenure_cycles_q <= '0;
        view_tenant_q <= '0;
        model_ready_q <= 1'b0;
      end else begin
        longint change[NumBuckets][NumTenants];
        logic touched[NumBuckets][NumTenants];
        longint charge[NumBuckets];
        tenant_t charge_tenant[NumBuckets];
        logic charge_on[NumBuckets];

        for (int b = 0; b < NumBuckets; b++) begin
          for (int t = 0; t < NumTenants; t++) begin
            change[b][t]  = 0;
            touched[b][t] = 1'b0;
          end
        end

        // Charges that land now
        charge_on[BucketLock] = grant_q && is_on(model_mode[BucketLock][grant_tenant_q]);
        charge_tenant[BucketLock] = grant_tenant_q;
        charge[BucketLock] = 64'(1) << LevelFracW;
        charge_on[BucketQuiesce] = tenure_q && is_on(model_mode[BucketQuiesce][tenure_tenant_q]);
        charge_tenant[BucketQuiesce] = tenure_tenant_q;
        charge[BucketQuiesce] = longint'(tenure_cycles_q) <<< LevelFracW;

        for (int b = 0; b < NumBuckets; b++) begin
          if (charge_on[b]) begin
            change[b][charge_tenant[b]] -= charge[b];
            touched[b][charge_tenant[b]] = 1'b1;
          end
        end

        for (int b = 0; b < NumBuckets; b++) begin
          for (int t = 0; t < NumTenants; t++) begin
            if (touched[b][t]) begin
              model_level[b][t] <= clamp(model_level[b][t] + change[b][t]);
            end
          end
        end

        // Refill that lands now, on the refilled sample less the charges
        // since the sample, with no clipping in between
        if (refill_valid_pipe[1]) begin
          for (int b = 0; b < NumBuckets; b++) begin
            longint landed;
            landed = refill_pipe[1][b];
            if (charge_on[b] && charge_tenant[b] == refill_tenant_pipe[1]) landed -= charge[b];
            model_level[b][refill_tenant_pipe[1]] <= clamp(landed);
          end
        end

        // Sampled level plus its refill, charged as it goes down the pipe
        for (int b = 0; b < NumBuckets; b++) begin
          longint room;
          longint refilled;
          room = (longint'(model_depth[b][sweep]) <<< LevelFracW) - model_level[b][sweep];
          refilled = model_level[b][sweep] + ((room < longint'(model_rate[b][sweep])) ? room :
              longint'(model_rate[b][sweep]));
          if (charge_on[b] && charge_tenant[b] == sweep) refilled -= charge[b];
          refill_pipe[0][b] <= refilled;
          refilled = refill_pipe[0][b];
          if (charge_on[b] && charge_tenant[b] == refill_tenant_pipe[0]) refilled -= charge[b];
          refill_pipe[1][b] <= refilled;
        end
        refill_tenant_pipe[0] <= sweep;
        refill_tenant_pipe[1] <= refill_tenant_pipe[0];
        refill_valid_pipe <= {refill_valid_pipe[0], 1'b1};
        sweep <= sweep + 1'b1;

        grant_q <= grant_valid;
        grant_tenant_q <= grant_tenant;
        tenure_q <= tenure_valid;
        tenure_tenant_q <= tenure_tenant;
        tenure_cycles_q <= tenure_cycles;
        view_tenant_q <= view_tenant;
        model_ready_q <= 1'b1;

        // Settings
        if (write_valid) begin
          unique case (write_field)
            FieldLockRate: model_rate[BucketLock][write_tenant] <= rate_t'(write_data);
            FieldLockDepth: model_depth[BucketLock][write_tenant] <= write_data;
            FieldQuiesceRate: model_rate[BucketQuiesce][write_tenant] <= rate_t'(write_data);
            FieldQuiesceDepth: model_depth[BucketQuiesce][write_tenant] <= write_data;
            FieldMode: begin
              model_mode[BucketLock][write_tenant] <= bucket_mode_e'(write_data[1:0]);
              model_mode[BucketQuiesce][write_tenant] <= bucket_mode_e'(write_data[9:8]);
            end
            default: ;
          endcase
        end
      end
    end

    // MODEL CHECKS
    // Eligibility and deny are registered from the levels and modes of the
    // previous cycle, and the view shows the previous cycle's tenant.
    logic [NumTenants-1:0] expect_eligible_q;
    logic [NumTenants-1:0] expect_deny_q;
    level_t [NumBuckets-1:0] expect_view_q;
    bucket_cfg_t [NumBuckets-1:0] expect_cfg_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_eligible_q <= '1;
        expect_deny_q     <= '0;
        expect_view_q     <= '0;
        expect_cfg_q      <= '0;
      end else begin
        for (int t = 0; t < NumTenants; t++) begin
          logic throttle;
          logic refuse;
          throttle = 1'b0;
          refuse   = 1'b0;
          for (int b = 0; b < NumBuckets; b++) begin
            if (model_level[b][t] <= 0) begin
              throttle |= model_mode[b][t] == ModeThrottle;
              refuse |= model_mode[b][t] == ModeDeny;
            end
          end
          expect_eligible_q[t] <= !throttle;
          expect_deny_q[t]     <= refuse;
        end
        for (int b = 0; b < NumBuckets; b++) begin
          expect_view_q[b] <= level_t'(model_level[b][view_tenant]);
          expect_cfg_q[b].rate <= model_rate[b][view_tenant];
          expect_cfg_q[b].depth <= model_depth[b][view_tenant];
          expect_cfg_q[b].mode <= model_mode[b][view_tenant];
        end
      end
    end

    a_eligible_model :
    assert property (model_ready_q |-> eligible == expect_eligible_q)
    else $error("pls_reg: eligible %h, model %h", eligible, expect_eligible_q);

    a_deny_model :
    assert property (model_ready_q |-> deny == expect_deny_q)
    else $error("pls_reg: deny %h, model %h", deny, expect_deny_q);

    a_view_level_model :
    assert property (model_ready_q |-> view_level == expect_view_q)
    else
      $error(
          "pls_reg: tenant %0d levels %0d %0d, model %0d %0d",
          view_tenant_q,
          view_level[BucketLock],
          view_level[BucketQuiesce],
          expect_view_q[BucketLock],
          expect_view_q[BucketQuiesce]
      );

    a_view_cfg_model :
    assert property (model_ready_q |-> view_cfg == expect_cfg_q);

    // A tenant whose buckets are both off is never held back
    for (genvar t = 0; t < NumTenants; t++) begin : g_tenant
      a_off_free :
      assert property (!is_on(
          model_mode[BucketLock][t]
      ) && !is_on(
          model_mode[BucketQuiesce][t]
      ) && $stable(
          model_mode[BucketLock][t]
      ) && $stable(
          model_mode[BucketQuiesce][t]
      ) |=> eligible[t] && !deny[t]);
    end

    c_joined_charge :
    cover property (grant_q && refill_valid_pipe[1] && grant_tenant_q == refill_tenant_pipe[1]);

    c_negative :
    cover property (model_level[BucketQuiesce][tenure_tenant_q] < 0);
  end

endmodule

bind pls_reg pls_reg_chk #(
    .ENABLE(ENABLE)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eligible     (budget.eligible),
    .deny         (budget.deny),
    .grant_valid  (budget.grant_valid),
    .grant_tenant (budget.grant_tenant),
    .tenure_valid (budget.tenure_valid),
    .tenure_tenant(budget.tenure_tenant),
    .tenure_cycles(budget.tenure_cycles),
    .write_valid  (regcfg.write_valid),
    .write_tenant (regcfg.write_tenant),
    .write_field  (regcfg.write_field),
    .write_data   (regcfg.write_data),
    .view_tenant  (regcfg.view_tenant),
    .view_cfg     (regcfg.view_cfg),
    .view_level   (regcfg.view_level)
);

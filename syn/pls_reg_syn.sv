// Flat-port shell of the tenant regulator for synthesis alone.
module pls_reg_syn
  import pls_pkg::*;
  import pls_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic    [NumTenants-1:0] eligible,
    output logic    [NumTenants-1:0] deny,
    input  logic                     grant_valid,
    input  tenant_t                  grant_tenant,
    input  logic                     tenure_valid,
    input  tenant_t                  tenure_tenant,
    input  qcount_t                  tenure_cycles,

    input  logic                           write_valid,
    input  tenant_t                        write_tenant,
    input  bucket_field_e                  write_field,
    input  depth_t                         write_data,
    input  tenant_t                        view_tenant,
    output bucket_cfg_t   [NumBuckets-1:0] view_cfg,
    output level_t        [NumBuckets-1:0] view_level
);

  pls_budget_if budget ();
  pls_regcfg_if regcfg ();

  assign eligible             = budget.eligible;
  assign deny                 = budget.deny;
  assign budget.grant_valid   = grant_valid;
  assign budget.grant_tenant  = grant_tenant;
  assign budget.tenure_valid  = tenure_valid;
  assign budget.tenure_tenant = tenure_tenant;
  assign budget.tenure_cycles = tenure_cycles;

  assign regcfg.write_valid   = write_valid;
  assign regcfg.write_tenant  = write_tenant;
  assign regcfg.write_field   = write_field;
  assign regcfg.write_data    = write_data;
  assign regcfg.view_tenant   = view_tenant;
  assign view_cfg             = regcfg.view_cfg;
  assign view_level           = regcfg.view_level;

  pls_reg u_reg (
      .clk   (clk),
      .rst_n (rst_n),
      .budget(budget),
      .regcfg(regcfg)
  );

endmodule

// Tenant eligibility from the regulator and the charges made against it.
interface pls_budget_if;
  import pls_pkg::*;

  logic    [NumTenants-1:0] eligible;  // may be granted
  logic    [NumTenants-1:0] deny;  // arriving requests are refused
  logic                     grant_valid;
  tenant_t                  grant_tenant;
  logic                     tenure_valid;
  tenant_t                  tenure_tenant;
  qcount_t                  tenure_cycles;  // StopReq to Resume

  modport regulator(
      output eligible,
      output deny,
      input grant_valid,
      input grant_tenant,
      input tenure_valid,
      input tenure_tenant,
      input tenure_cycles
  );
  modport arb(input eligible, input deny);
  modport csr(
      input grant_valid,
      input grant_tenant,
      input tenure_valid,
      input tenure_tenant,
      input tenure_cycles
  );
  modport seq(
      output grant_valid,
      output grant_tenant,
      output tenure_valid,
      output tenure_tenant,
      output tenure_cycles
  );
endinterface

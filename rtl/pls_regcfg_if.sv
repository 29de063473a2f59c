// Regulator settings written by the register file and the view of one tenant.
interface pls_regcfg_if;
  import pls_pkg::*;
  import pls_reg_pkg::*;

  // WINDOW WRITE
  logic                           write_valid;
  tenant_t                        write_tenant;
  bucket_field_e                  write_field;
  depth_t                         write_data;  // the widest field, merged with the old value

  // WINDOW VIEW
  tenant_t                        view_tenant;
  bucket_cfg_t   [NumBuckets-1:0] view_cfg;  // one cycle after view_tenant
  level_t        [NumBuckets-1:0] view_level;

  modport csr(
      output write_valid,
      output write_tenant,
      output write_field,
      output write_data,
      output view_tenant,
      input view_cfg,
      input view_level
  );
  modport regulator(
      input write_valid,
      input write_tenant,
      input write_field,
      input write_data,
      input view_tenant,
      output view_cfg,
      output view_level
  );
endinterface

// Accepted and classified requests from the intake's front end to its lock table.
interface pls_intake_front_if;
  import pls_pkg::*;
  import pls_intake_pkg::*;

  cluster_mask_t entry_busy;  // the table holds a request of that cluster
  cluster_mask_t accept;  // a request is taken on that cluster port

  // CLASSIFY STAGE
  logic          s1_valid;
  cluster_t      s1_cluster;
  payload_t      s1_payload;
  lock_class_e   s1_class;
  logic          s1_proceed;  // allowed or counted, the entry goes on to send LockReq
  rsp_status_e   s1_status;

  // POLICY EVENTS
  logic          count_valid;
  logic          trap_valid;
  tenant_t       policy_tenant;

  modport front(
      input entry_busy,
      output accept,
      output s1_valid,
      output s1_cluster,
      output s1_payload,
      output s1_class,
      output s1_proceed,
      output s1_status,
      output count_valid,
      output trap_valid,
      output policy_tenant
  );
  modport entries(
      output entry_busy,
      input accept,
      input s1_valid,
      input s1_cluster,
      input s1_payload,
      input s1_class,
      input s1_proceed,
      input s1_status,
      input count_valid,
      input trap_valid,
      input policy_tenant
  );
endinterface

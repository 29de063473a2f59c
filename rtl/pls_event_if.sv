// Event pulses of the lock path, counted by the register file.
interface pls_event_if;
  import pls_pkg::*;

  // INTAKE
  logic               trap_valid;  // locked request trapped by its tenant's policy
  tenant_t            trap_tenant;
  logic               count_valid;  // locked request counted by its tenant's policy
  tenant_t            count_tenant;
  logic               deny_valid;  // Deny turned into a fault response
  tenant_t            deny_tenant;
  logic               intake_stale;  // master message naming an entry it does not apply to

  // EXECUTOR
  logic         [1:0] rmw_stray;  // stray completions this cycle, response and data

  // SEQUENCER AND LOCAL STOP CONTROLLER
  logic         [2:0] seq_stale;  // messages of an epoch that is not open, this cycle
  logic         [2:0] seq_unexpected;  // open epoch, wrong phase or sender, this cycle
  logic               local_stale;
  logic               local_unexpected;
  logic               abort_valid;  // the master sent Abort
  abort_cause_e       abort_cause;

  // RECOVERY
  logic               error_valid;  // at least one error detected, first or later
  err_entry_t         error_entry;  // the highest-priority error of the cycle
  logic         [3:0] error_more;  // further errors of the same cycle, counted only
  logic               error_fill;  // error_entry names the stuck agent of its epoch's abort
  logic               error_abort;  // error_entry is an Abort received

  modport intake(
      output trap_valid,
      output trap_tenant,
      output count_valid,
      output count_tenant,
      output deny_valid,
      output deny_tenant,
      output intake_stale
  );
  modport rmw(output rmw_stray);
  modport seq(output seq_stale, output seq_unexpected, output abort_valid, output abort_cause);
  modport local_ctrl(output local_stale, output local_unexpected);
  modport ras(
      output error_valid,
      output error_entry,
      output error_more,
      output error_fill,
      output error_abort
  );
  modport csr(
      input trap_valid,
      input trap_tenant,
      input count_valid,
      input count_tenant,
      input deny_valid,
      input deny_tenant,
      input intake_stale,
      input rmw_stray,
      input seq_stale,
      input seq_unexpected,
      input local_stale,
      input local_unexpected,
      input abort_valid,
      input abort_cause,
      input error_valid,
      input error_entry,
      input error_more,
      input error_fill,
      input error_abort
  );
endinterface

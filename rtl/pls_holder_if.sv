// Executor state seen by the local stop controller.
interface pls_holder_if;
  import pls_pkg::*;

  logic   idle;  // no operation and no fabric access outstanding
  logic   access_idle;  // no access outstanding or left to issue, a held result or Unlock allowed
  logic   abort_done;  // pulse, the executor has settled after Abort
  logic   abort_committed;  // the aborted epoch's write had completed and Unlock was sent
  logic   abort_debt;  // the aborted epoch's operation took a completion with debt
  epoch_t abort_epoch;
  logic   torn_valid;  // pulse, a split write was cut between its lines and poisoned
  paddr_t torn_addr0;
  paddr_t torn_addr1;
  logic   expired_valid;  // pulse, an MMIO access expired
  paddr_t expired_addr;  // its line
  logic   init_committed;  // the operation found by the master's Init passed its commit point
  logic   init_debt;  // that operation took a completion with debt
  logic   watchdog_release;  // agents released by the local watchdog, no Resume will come

  modport rmw(
      output idle,
      output access_idle,
      output abort_done,
      output abort_committed,
      output abort_debt,
      output abort_epoch,
      output torn_valid,
      output torn_addr0,
      output torn_addr1,
      output expired_valid,
      output expired_addr,
      output init_committed,
      output init_debt,
      input watchdog_release
  );
  modport local_ctrl(
      input idle,
      input access_idle,
      input abort_done,
      input abort_committed,
      input abort_debt,
      input abort_epoch,
      input init_committed,
      input init_debt,
      output watchdog_release
  );
  modport mon(
      input access_idle,
      input torn_valid,
      input torn_addr0,
      input torn_addr1,
      input expired_valid,
      input expired_addr
  );
endinterface

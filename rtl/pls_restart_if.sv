// Link timeout in use and the fields of InitAck, from the local stop controller to the messenger.
interface pls_restart_if;
  import pls_pkg::*;

  timer_t link_limit;  // smaller of the own link timeout and the last StopReq's
  logic   init_committed;  // the operation found by the master's Init passed its commit point
  logic   init_debt;  // that operation took a debt completion, or a root port holds debt

  modport local_ctrl(output link_limit, output init_committed, output init_debt);
  modport xmsg(input link_limit, input init_committed, input init_debt);
endinterface

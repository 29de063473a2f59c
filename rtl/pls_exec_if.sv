// Granted locked operation handed from the intake to the executor, and its outcome.
interface pls_exec_if;
  import pls_pkg::*;

  logic       start_valid;
  logic       start_ready;
  lock_op_t   start_op;
  logic       done_valid;
  logic       done_ready;
  lock_done_t done;

  modport intake(
      output start_valid,
      output start_op,
      input start_ready,
      input done_valid,
      input done,
      output done_ready
  );
  modport rmw(
      input start_valid,
      input start_op,
      output start_ready,
      output done_valid,
      output done,
      input done_ready
  );
endinterface

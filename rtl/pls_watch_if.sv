// Sequencer phase watched by the recovery unit, and the abort it may request.
interface pls_watch_if;
  import pls_pkg::*;

  seq_phase_e   phase;
  epoch_t       epoch;
  requester_t   holder;
  logic         flush_again;  // the flush phase runs again after an abort
  logic         abort_req;
  abort_cause_e abort_cause;
  logic         stop_latch;  // StopReq queued, latch the limits of the epoch
  timer_t       local_limit;  // local watchdog limit that StopReq carries
  timer_t       init_limit;  // init timeout in use, floor applied

  modport seq(
      output phase,
      output epoch,
      output holder,
      output flush_again,
      output stop_latch,
      input abort_req,
      input abort_cause,
      input local_limit,
      input init_limit
  );
  modport ras(
      input phase,
      input epoch,
      input holder,
      input flush_again,
      input stop_latch,
      output abort_req,
      output abort_cause,
      output local_limit,
      output init_limit
  );
endinterface

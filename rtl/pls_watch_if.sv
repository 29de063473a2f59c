// Sequencer phase watched by the recovery unit, and the abort it may request.
interface pls_watch_if;
  import pls_pkg::*;

  seq_phase_e phase;
  epoch_t epoch;
  requester_t holder;
  logic flush_again;  // the flush phase is never aborted, after an abort or in the init phase
  logic abort_req;
  abort_cause_e abort_cause;
  logic stop_latch;  // StopReq queued, latch the limits of the epoch
  logic grant_sent;  // pulse, Grant of the open epoch left the sequencer
  timer_t local_limit;  // local watchdog limit that StopReq carries
  timer_t link_limit;  // link timeout that StopReq carries
  timer_t hold_limit;  // hold limit in use for the open epoch, carried by Grant
  timer_t init_limit;  // init timeout in use, floor applied
  logic holder_clear;  // a cut-off holder has had time to commit and end its tail

  modport seq(
      output phase,
      output epoch,
      output holder,
      output flush_again,
      output stop_latch,
      output grant_sent,
      input abort_req,
      input abort_cause,
      input local_limit,
      input link_limit,
      input hold_limit,
      input init_limit,
      input holder_clear
  );
  modport ras(
      input phase,
      input epoch,
      input holder,
      input flush_again,
      input stop_latch,
      input grant_sent,
      output abort_req,
      output abort_cause,
      output local_limit,
      output link_limit,
      output hold_limit,
      output init_limit,
      output holder_clear
  );
endinterface

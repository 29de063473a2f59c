// Sequencer phase watched by the recovery unit, and the abort it may request.
interface pls_watch_if;
  import pls_pkg::*;

  seq_phase_e   phase;
  epoch_t       epoch;
  requester_t   holder;
  logic         abort_req;
  abort_cause_e abort_cause;

  modport seq(
      output phase,
      output epoch,
      output holder,
      input abort_req,
      input abort_cause
  );
  modport ras(
      input phase,
      input epoch,
      input holder,
      output abort_req,
      output abort_cause
  );
endinterface

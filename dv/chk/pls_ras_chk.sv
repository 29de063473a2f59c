// Bound assertions for the recovery unit.
module pls_ras_chk
  import pls_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input socket_t    socket_id,
    input socket_t    master_socket,
    input timer_cfg_t timers,
    input logic       groups,         // the straps name sockets of both groups

    input seq_phase_e   phase,
    input epoch_t       epoch,
    input logic         flush_again,
    input logic         abort_req,
    input abort_cause_e abort_cause,
    input logic         stop_latch,
    input logic         grant_sent,
    input timer_t       local_limit,
    input timer_t       link_limit,
    input timer_t       hold_limit,
    input logic         holder_clear,

    input logic stopped,
    input logic init_taken,
    input logic release_agents,

    input logic      [MaxSockets-1:0] rx_valid,
    input lock_msg_t [MaxSockets-1:0] rx_msg,
    input logic      [MaxSockets-1:0] rx_replayed,

    input logic             err_valid,
    input logic             error_valid,
    input logic       [3:0] error_more,
    input logic             error_fill,
    input logic             error_abort,
    input err_entry_t       error_entry
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic   master;
  logic   phase_changed;
  logic   phase_timeout;
  timer_t phase_limit;
  timer_t abort_limit;
  timer_t phase_cycles_q;  // cycles the phase was shown before this one
  timer_t stopped_cycles_q;
  logic   raised_q;  // master before its first Resume, or a copy since the master's Init
  logic   requested_q;  // an abort was requested in the current phase

  assign master = socket_id == master_socket;
  assign phase_changed = phase != $past(phase) || epoch != $past(epoch);
  assign phase_timeout = abort_req && abort_cause != CauseLinkLoss;

  // The limits of an epoch are those set one cycle before its StopReq was queued
  timer_cfg_t timers_q;
  timer_cfg_t epoch_timers_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timers_q <= TimerCfgDefault;
      epoch_timers_q <= TimerCfgDefault;
    end else begin
      timers_q <= timers;
      if (stop_latch) begin
        epoch_timers_q <= timers_q;
      end
    end
  end

  // Six MMIO accesses at their maximum of 2,048 cycles
  localparam int unsigned TailCycles = 6 * 2048;
  localparam int unsigned HoldMax = 16384;

  function automatic timer_t hold_in_use(timer_t hold);
    return int'(hold) > HoldMax ? timer_t'(HoldMax) : hold;
  endfunction

  // The abort-ack limit in use is the larger of abort_ack_timeout and the tail
  // floor, which has two more link timeouts with groups
  int unsigned tail_cycles;
  int unsigned tail_links;
  int unsigned local_links;

  assign tail_links  = groups ? 3 : 1;
  assign local_links = groups ? 9 : 4;

  always_comb begin
    tail_cycles = TailCycles + tail_links * int'(epoch_timers_q.link_timeout);
    if (tail_cycles > int'(timer_t'('1))) tail_cycles = int'(timer_t'('1));
    abort_limit = epoch_timers_q.abort_ack_timeout;
    if (tail_cycles > int'(abort_limit)) abort_limit = timer_t'(tail_cycles);
  end

  always_comb begin
    unique case (phase)
      PhaseStop: phase_limit = epoch_timers_q.stop_timeout;
      PhaseHold: phase_limit = hold_in_use(epoch_timers_q.hold_timeout);
      PhaseFlush: phase_limit = epoch_timers_q.flush_timeout;
      default: phase_limit = abort_limit;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_cycles_q   <= '0;
      stopped_cycles_q <= '0;
      requested_q      <= 1'b0;
    end else begin
      requested_q <= abort_req || (requested_q && !phase_changed);
      phase_cycles_q <= phase_changed ? timer_t'(1) : phase_cycles_q + timer_t'(phase_cycles_q != '1);
      stopped_cycles_q <= stopped && !(init_taken && !raised_q) ?
          stopped_cycles_q + timer_t'(stopped_cycles_q != '1) : '0;
    end
  end

  // ABORT REQUESTS
  a_abort_master_only :
  assert property (abort_req |-> master);

  a_abort_watched_phase :
  assert property (abort_req |-> phase inside {PhaseStop, PhaseHold, PhaseFlush, PhaseAbort});

  a_abort_link_loss_phase :
  assert property (abort_req && abort_cause == CauseLinkLoss |->
                   phase inside {PhaseStop, PhaseHold, PhaseFlush} &&
                   !(phase == PhaseFlush && flush_again));

  // A second watchdog request needs a new phase or epoch
  a_abort_pulse :
  assert property (abort_req |=> !phase_timeout || phase_changed);

  // REPLAYED DELIVERY
  // A replayed StopAck, FlushAck or AbortAck of the open epoch aborts it in
  // the cycle of its delivery, and the stop or flush that it would complete
  // ends in the abort instead.
  logic replay_loss;
  logic loss_pending_q;

  always_comb begin
    replay_loss = 1'b0;
    for (int s = 0; s < MaxSockets; s++) begin
      if (rx_valid[s] && rx_replayed[s] && rx_msg[s].epoch == epoch &&
          rx_msg[s].mtype inside {MsgStopAck, MsgFlushAck, MsgAbortAck}) begin
        replay_loss = 1'b1;
      end
    end
    replay_loss = replay_loss && master &&
        (phase inside {PhaseStop, PhaseHold} || (phase == PhaseFlush && !flush_again));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loss_pending_q <= 1'b0;
    end else begin
      loss_pending_q <= replay_loss || (loss_pending_q && !phase_changed);
    end
  end

  a_replay_aborts :
  assert property (replay_loss |-> abort_req && abort_cause == CauseLinkLoss);

  a_replay_not_completed :
  assert property (loss_pending_q && phase_changed |-> phase == PhaseAbort);

  a_abort_cause :
  assert property (phase_timeout |->
                   (phase == PhaseStop && abort_cause == CauseStopTimeout) ||
                   (phase == PhaseHold && abort_cause == CauseHoldTimeout) ||
                   (phase == PhaseFlush && abort_cause == CauseFlushTimeout) ||
                   (phase == PhaseAbort && abort_cause == CauseNone));

  // A watchdog fires once the phase has lasted longer than its limit, and not before
  a_timeout_not_early :
  assert property (phase_timeout |-> !phase_changed && phase_cycles_q >= phase_limit);

  a_timeout_not_late :
  assert property (master && !phase_changed && phase_cycles_q == phase_limit && phase_limit != 0 &&
                   phase inside {PhaseStop, PhaseHold, PhaseFlush, PhaseAbort} &&
                   !requested_q |-> abort_req);

  // LOCAL WATCHDOG
  // StopReq carries stop + hold + 2 x flush + abort-ack + 6 x 2,048 + 4 x link,
  // or 9 x link with groups, saturated
  int unsigned carried_cycles;

  always_comb begin
    carried_cycles = int'(timers_q.stop_timeout) + int'(hold_in_use(timers_q.hold_timeout)) +
        2 * int'(timers_q.flush_timeout) + int'(timers_q.abort_ack_timeout) + TailCycles +
        local_links * int'(timers_q.link_timeout);
    if (carried_cycles > int'(timer_t'('1))) carried_cycles = int'(timer_t'('1));
  end

  a_local_limit_carried :
  assert property (stop_latch |-> local_limit == timer_t'(carried_cycles));

  // LIMITS FOR STOPREQ AND GRANT
  a_link_limit_carried :
  assert property (stop_latch |-> link_limit == timers_q.link_timeout);

  a_hold_limit_latched :
  assert property (phase inside {PhaseStop, PhaseHold} |-> hold_limit == hold_in_use(
      epoch_timers_q.hold_timeout
  ));

  // CUT-OFF HOLDER WAIT
  // Counted from the Grant of the open epoch, two link timeouts, the hold
  // limit and the tail as latched, with two more link timeouts over a relay
  logic        granted_q;
  int unsigned since_grant_q;
  int unsigned holder_bound;

  assign holder_bound = (groups ? 4 : 2) * int'(epoch_timers_q.link_timeout) + int'(hold_in_use(
      epoch_timers_q.hold_timeout
  )) + TailCycles;

  always_ff @(posedge clk) begin
    if (!rst_n || stop_latch) begin
      granted_q     <= 1'b0;
      since_grant_q <= 0;
    end else if (grant_sent) begin
      granted_q     <= 1'b1;
      since_grant_q <= 0;
    end else if (since_grant_q < 32'h7fff_ffff) begin
      since_grant_q <= since_grant_q + 1;
    end
  end

  a_holder_clear_late :
  assert property (holder_clear |-> granted_q && since_grant_q > holder_bound);

  a_holder_clear_bounded :
  assert property (granted_q && !grant_sent && !stop_latch && since_grant_q > holder_bound + 1 |->
                   holder_clear);

  a_release_pulse :
  assert property (release_agents |=> !release_agents);

  a_release_when_stopped :
  assert property (release_agents |-> stopped && stopped_cycles_q >= timers.local_timeout);

  // INIT PHASE BOUND
  // Init timeout in use + flush + link, with the link timeout in use and the
  // init floor of 2 x link + 16,384 + 6 x 2,048, or 4 x link with groups
  timer_t            link_carried_q;
  int unsigned       link_use;
  int unsigned       init_floor;
  int unsigned       init_bound;
  logic              stop_seen;
  logic        [3:0] settled_q;  // cycles since the timers or the link in use changed

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_carried_q <= '1;
    end else begin
      for (int s = 0; s < MaxSockets; s++) begin
        if (rx_valid[s] && rx_msg[s].mtype == MsgStopReq) link_carried_q <= rx_msg[s].link_limit;
      end
    end
  end

  always_comb begin
    stop_seen = 1'b0;
    for (int s = 0; s < MaxSockets; s++) begin
      if (rx_valid[s] && rx_msg[s].mtype == MsgStopReq) stop_seen = 1'b1;
    end
    link_use = int'(timers.link_timeout);
    if (int'(link_carried_q) < link_use) link_use = int'(link_carried_q);
    init_floor = (groups ? 4 : 2) * link_use + HoldMax + TailCycles;
    init_bound = int'(timers.init_timeout);
    if (init_floor > init_bound) init_bound = init_floor;
    init_bound += int'(timers.flush_timeout) + link_use;
    if (init_bound > int'(timer_t'('1))) init_bound = int'(timer_t'('1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raised_q  <= master;
      settled_q <= '0;
    end else begin
      raised_q  <= init_taken || (stopped && raised_q);
      settled_q <= timers != timers_q || stop_seen ? '0 : settled_q + 4'(settled_q != '1);
    end
  end

  // The design builds the bound over several cycles, so the checks wait
  // eight cycles after a timer write or a StopReq.
  a_local_init_master :
  assert property (release_agents && master && raised_q && settled_q >= 8 |->
                   stopped_cycles_q >= timer_t'(init_bound));

  a_local_init_copy :
  assert property (release_agents && !master && raised_q && settled_q >= 8 |->
                   stopped_cycles_q >= timer_t'(init_bound));

  // No release in the cycle of an Init or a link drop
  a_local_init_restart :
  assert property (init_taken |-> !release_agents);

  // ERROR REPORTS
  a_err_sticky :
  assert property (err_valid |=> err_valid);

  a_err_follows_report :
  assert property (error_valid |=> err_valid);

  a_err_needs_report :
  assert property ($rose(err_valid) |-> error_valid);

  a_more_needs_report :
  assert property (!error_valid |-> error_more == '0 && !error_fill);

  a_fill_names_agent :
  assert property (error_fill |-> error_entry.agent_valid);

  a_abort_is_report :
  assert property (error_abort |-> error_valid && !error_fill && !error_entry.agent_valid);

  // COVERAGE
  c_stop_timeout :
  cover property (abort_req && abort_cause == CauseStopTimeout);

  c_hold_timeout :
  cover property (abort_req && abort_cause == CauseHoldTimeout);

  c_flush_timeout :
  cover property (abort_req && abort_cause == CauseFlushTimeout);

  c_link_loss :
  cover property (abort_req && abort_cause == CauseLinkLoss);

  c_replay_abort :
  cover property (loss_pending_q && phase_changed);

  c_abort_ack_timeout :
  cover property (abort_req && $past(phase) == PhaseAbort);

  c_flush_again_timeout :
  cover property (abort_req && phase == PhaseFlush && flush_again);

  c_local_release :
  cover property (release_agents);

  c_local_init_master :
  cover property (release_agents && master && raised_q);

  c_local_init_copy :
  cover property (release_agents && !master && raised_q);

  c_local_init_restart :
  cover property (init_taken && stopped && stopped_cycles_q > 1000);

  c_agent_fill :
  cover property (error_fill);

  c_abort_report :
  cover property (error_abort);

  c_several_errors :
  cover property (error_more != '0);

endmodule

bind pls_ras pls_ras_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .socket_id     (socket_id),
    .master_socket (master_socket),
    .timers        (timers),
    .groups        (groups),
    .phase         (watch.phase),
    .epoch         (watch.epoch),
    .flush_again   (watch.flush_again),
    .abort_req     (watch.abort_req),
    .abort_cause   (watch.abort_cause),
    .stop_latch    (watch.stop_latch),
    .grant_sent    (watch.grant_sent),
    .local_limit   (watch.local_limit),
    .link_limit    (watch.link_limit),
    .hold_limit    (watch.hold_limit),
    .holder_clear  (watch.holder_clear),
    .stopped       (localwd.stopped),
    .init_taken    (localwd.init_taken),
    .release_agents(localwd.release_agents),
    .rx_valid      (msg_rx.valid),
    .rx_msg        (msg_rx.msg),
    .rx_replayed   (msg_rx.replayed),
    .err_valid     (err_valid),
    .error_valid   (events.error_valid),
    .error_more    (events.error_more),
    .error_fill    (events.error_fill),
    .error_abort   (events.error_abort),
    .error_entry   (events.error_entry)
);
